# ============================================================================
# rx_testlist.py  Registry of the Aoudad-RX simulation tests
# ============================================================================

from testlist import Test

RX_TOP = ("dv/rx_top/tb_aud_rx_top.f",)


def rx_top_test(name, module, seed=1, timeout=600, **options):
    return Test(name, "tb_aud_rx_top", RX_TOP, (f"rx_top.{module}",), seed=seed,
                timeout=timeout, **options)


RX_TESTS = []

# ============================================================================
# Session pipeline unit
# ============================================================================

RX_TESTS += []

# ============================================================================
# Top level
# ============================================================================

RX_TESTS += []

# ============================================================================
# Targets and review findings
# ============================================================================

from rx_testlist_targets import RX_TARGET_TESTS  # noqa: E402

RX_TESTS += RX_TARGET_TESTS
