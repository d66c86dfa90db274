# ============================================================================
# rx_testlist_order.py  Directed tests of complete MSDUs in session order
# ============================================================================

from rx_testlist import rx_top_test

RX_ORDER_CASES = (
    ("discard_beside_last", 300, "", ""),
    ("record_before_msdu",  300, "", ""),
    ("fragments_behind_mpdu",  300, "", ""),
    ("fragments_behind_move",  300, "", ""),
)

RX_ORDER_TESTS = [
    rx_top_test(f"rx_order_{name}", "test_rx_order_cases", seed=361 + index, timeout=timeout,
                plusargs=(f"+case={name}",), known_issue=known_issue,
                known_failure=known_failure)
    for index, (name, timeout, known_issue, known_failure) in enumerate(RX_ORDER_CASES)
]
