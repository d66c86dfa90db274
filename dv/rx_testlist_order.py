# ============================================================================
# rx_testlist_order.py  Directed tests of complete MSDUs in session order
# ============================================================================

from rx_testlist import rx_top_test

RX_ORDER_CASES = (
    ("discard_beside_last", 300, ""),
    ("record_before_msdu",  300,
     "the session pipeline grants a waiting group ahead of an older record of its session "
     "(sta 2 tid 6, OLD sn 4055 leaves after the MSDU sn 4057)"),
    ("fragments_behind_mpdu",  300, ""),
    ("fragments_behind_move",  300, ""),
)

RX_ORDER_TESTS = [
    rx_top_test(f"rx_order_{name}", "test_rx_order_cases", seed=361 + index, timeout=timeout,
                plusargs=(f"+case={name}",), known_issue=known_issue)
    for index, (name, timeout, known_issue) in enumerate(RX_ORDER_CASES)
]
