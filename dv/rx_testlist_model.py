# ============================================================================
# rx_testlist_model.py  Aoudad-RX tests of the protocol model findings
# ============================================================================

from rx_testlist import rx_top_test

# The cases share one entry, because each entry pays the simulator start-up of
# about 6 s and most cases run for 2 s. +model=NAME runs one case alone.
RX_MODEL_TESTS = [
    rx_top_test("rx_top_model", "test_rx_model_cases", seed=331, timeout=300),
]
