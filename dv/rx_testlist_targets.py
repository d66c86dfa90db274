# ============================================================================
# rx_testlist_targets.py  Aoudad-RX target and review tests
# ============================================================================

from rx_testlist import rx_top_test

RX_TARGETS = (
    ("throughput", 1800),
    ("answer",     900),
    ("latency",    900),
    ("timeout",    600),
)

RX_REVIEWS = (
    ("rx01", 900),
    ("rx02", 1800),
    ("rx03", 600),
    ("rx04", 600),
    ("rx05", 600),
    ("rx06", 300),
    ("rx07", 300),
    ("rx08", 600),
)

# Tests that fail and are listed in the README's known issues
KNOWN_ISSUES = {}

RX_TARGET_TESTS = [
    rx_top_test(f"rx_target_{name}", "test_rx_targets", seed=301 + index, timeout=timeout,
                plusargs=(f"+target={name}",),
                known_issue=KNOWN_ISSUES.get(f"rx_target_{name}", ""))
    for index, (name, timeout) in enumerate(RX_TARGETS)
]

RX_TARGET_TESTS += [
    rx_top_test(f"rx_review_{name}", "test_rx_review", seed=311 + index, timeout=timeout,
                plusargs=(f"+review={name}",),
                known_issue=KNOWN_ISSUES.get(f"rx_review_{name}", ""))
    for index, (name, timeout) in enumerate(RX_REVIEWS)
]

# Three radios at full offer with the timeout sweep and applied timeouts
# taking session pipeline slots
RX_TARGET_TESTS += [
    rx_top_test(f"rx_latency_sweep_{name}_design", "test_rx_sweep_load", seed=421 + index,
                timeout=900, plusargs=(f"+case={name}",))
    for index, name in enumerate(("load", "burst"))
]
