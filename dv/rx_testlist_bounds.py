# ============================================================================
# rx_testlist_bounds.py  Directed tests of latency, timeout and copy bounds
# ============================================================================

from rx_testlist import RX_LATE_DELIVERY, rx_top_test

RX_LATENCY_CASES = (
    ("own_moves",  300),
    ("bar_moves",  300),
    ("timeouts",   300),
    ("bar_rounds", 300),
)

# Cases that fail and are listed in the README's known issues: reason and the
# failure message expected
RX_LATENCY_KNOWN = {
    "engine_wait_random": (
        "window moves of other sessions keep the step engine busy, the park queue fills and "
        "the session pipeline takes no record, so in-order MPDUs already taken by the input "
        "wait up to about 560 cycles before their decision",
        RX_LATE_DELIVERY),
}

RX_BOUND_TESTS = [
    rx_top_test(f"rx_latency_{name}", "test_rx_latency_cases", seed=381 + index,
                timeout=timeout, plusargs=(f"+case={name}",),
                known_issue=RX_LATENCY_KNOWN.get(name, ("", ""))[0],
                known_failure=RX_LATENCY_KNOWN.get(name, ("", ""))[1])
    for index, (name, timeout) in enumerate(RX_LATENCY_CASES)
]

RX_ENGINE_WAIT_CASES = (
    ("engine_wait",        300),
    ("engine_wait_run",    300),
    ("engine_wait_random", 600),
)

RX_BOUND_TESTS += [
    rx_top_test(f"rx_latency_{name}", "test_rx_engine_wait", seed=385 + index,
                timeout=timeout, plusargs=(f"+case={name}",),
                known_issue=RX_LATENCY_KNOWN.get(name, ("", ""))[0],
                known_failure=RX_LATENCY_KNOWN.get(name, ("", ""))[1])
    for index, (name, timeout) in enumerate(RX_ENGINE_WAIT_CASES)
]

RX_BOUND_TESTS += [
    rx_top_test(f"rx_timeout_chain{suffix}", "test_rx_timeout_chain", seed=seed, timeout=300)
    for suffix, seed in (("", 391), ("_seed2", 392), ("_seed3", 393))
]

RX_BOUND_TESTS += [
    rx_top_test(f"rx_counter_copy{suffix}", "test_rx_counter_copy", seed=seed, timeout=600,
                plusargs=(f"+ready={ready}",))
    for suffix, seed, ready in (("", 401, 0.3), ("_seed2", 402, 0.3), ("_ready", 403, 1.0))
]

# Cycles of record input that one window move in the step engine may take
# (section 12 of the specification). None reports the figures and checks only
# the rate without moves.
RX_RATE_LOST_PER_MOVE = 20

RX_RATE_CASES = (
    ("",           "+held=10"),
    ("_release10", "+release=10"),
    ("_release1",  "+release=1"),
    ("_release30", "+release=30"),
    ("_release0",  "+release=0"),
)

RX_RATE_LIMIT = (() if RX_RATE_LOST_PER_MOVE is None
                 else (f"+lost_per_move={RX_RATE_LOST_PER_MOVE}",))

RX_BOUND_TESTS += [
    rx_top_test(f"rx_rate_window_moves{suffix}", "test_rx_rate_cases", seed=411 + index,
                timeout=600, plusargs=(setting,) + RX_RATE_LIMIT)
    for index, (suffix, setting) in enumerate(RX_RATE_CASES)
]
