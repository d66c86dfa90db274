# ============================================================================
# rx_testlist_formal.py  Proof harnesses of Aoudad-RX in the simulator
# ============================================================================

from testlist import Test

REO_SIZES = ("AUD_RX_N_STA=1", "AUD_RX_N_SLOT=16", "AUD_RX_N_PAGE=4")

# The concurrent form of each proof's properties, under random legal traffic
RX_FORMAL_TESTS = [
    Test("rx_formal_frag", "rx_frag_check", ("dv/rx_formal/rx_frag_check.f",),
         ("rx_formal.test_rx_frag",),
         defines=("AUD_RX_N_STA=2", "AUD_RX_N_SLOT=32", "AUD_RX_N_FCTX=2")),
    Test("rx_formal_reo", "rx_reo_check", ("dv/rx_formal/rx_reo_check.f",),
         ("rx_formal.test_rx_reo",), seed=3, timeout=600, defines=REO_SIZES),
    Test("rx_formal_reo_seed2", "rx_reo_check", ("dv/rx_formal/rx_reo_check.f",),
         ("rx_formal.test_rx_reo",), seed=2, timeout=600, defines=REO_SIZES),
    Test("rx_formal_reo_sweep", "rx_reo_sweep_check", ("dv/rx_formal/rx_reo_sweep_check.f",),
         ("rx_formal.test_rx_reo_sweep",), seed=4, defines=("AUD_RX_N_STA=1",)),
]
