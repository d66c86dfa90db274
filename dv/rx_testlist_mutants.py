# ============================================================================
# rx_testlist_mutants.py  Directed tests of the receive engine mutant rows
# ============================================================================

from rx_testlist import rx_top_test

RX_MUTANT_CASES = (
    ("stalled_moves",         300),
    ("expiry_behind_release", 300),
    ("slot_offers",           300),
)

RX_MUTANT_TESTS = [
    rx_top_test(f"rx_mutants_{name}", "test_rx_mutants", seed=341 + index, timeout=timeout,
                plusargs=(f"+case={name}",))
    for index, (name, timeout) in enumerate(RX_MUTANT_CASES)
]
