# ============================================================================
# rx_testlist_bounds.py  Directed tests of latency, timeout and copy bounds
# ============================================================================

from rx_testlist import rx_top_test

RX_LATENCY_CASES = (
    ("own_moves", 300),
    ("bar_moves", 300),
    ("timeouts",  300),
)

RX_BOUND_TESTS = [
    rx_top_test(f"rx_latency_{name}", "test_rx_latency_cases", seed=381 + index,
                timeout=timeout, plusargs=(f"+case={name}",))
    for index, (name, timeout) in enumerate(RX_LATENCY_CASES)
]

RX_BOUND_TESTS += [
    rx_top_test(f"rx_timeout_chain{suffix}", "test_rx_timeout_chain", seed=seed, timeout=300)
    for suffix, seed in (("", 391), ("_seed2", 392), ("_seed3", 393))
]

RX_COPY_ORDER_ISSUE = (
    "a completed MSDU (sta 1 tid 3 sn 4020) leaves ahead of an OLD record of its session "
    "handed over before it (sn 4012), as in rx_order_record_before_msdu",
    r"sta 1 tid 3 sn 4020 fn 0 DELIVERED .* left ahead of sta 1 tid 3 sn 4012 fn 0 OLD ",
)

RX_BOUND_TESTS += [
    rx_top_test(f"rx_counter_copy{suffix}", "test_rx_counter_copy", seed=seed, timeout=600,
                plusargs=(f"+ready={ready}",), known_issue=issue[0], known_failure=issue[1])
    for suffix, seed, ready, issue in (("", 401, 0.3, ("", "")),
                                       ("_seed2", 402, 0.3, RX_COPY_ORDER_ISSUE),
                                       ("_ready", 403, 1.0, ("", "")))
]
