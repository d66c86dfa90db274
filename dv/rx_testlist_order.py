# ============================================================================
# rx_testlist_order.py  Directed tests of complete MSDUs in session order
# ============================================================================

from rx_testlist import rx_top_test

RX_ORDER_CASES = (
    ("discard_beside_last", 300, ""),
    ("record_before_msdu",  300, ""),
    ("fragments_behind_mpdu",  300, ""),
    ("fragments_behind_move",  300,
     "the final drain waits for the 27 MPDUs that the last moves left held (sta 1 tid 1), "
     "which never leave with REO_TIMEOUT 0 and no BlockAckReq after them"),
)

# Failure messages that a known issue waives
RX_ORDER_FAILURES = {
    "fragments_behind_move": r"drain not done after 100000 cycles: 0 descriptors due, 27 held, ",
}

RX_ORDER_TESTS = [
    rx_top_test(f"rx_order_{name}", "test_rx_order_cases", seed=361 + index, timeout=timeout,
                plusargs=(f"+case={name}",), known_issue=known_issue,
                known_failure=RX_ORDER_FAILURES.get(name, ""))
    for index, (name, timeout, known_issue) in enumerate(RX_ORDER_CASES)
]
