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

# In-order latency while the reorder timeout sweep serves 48 sessions, and
# while the gaps of 48 sessions time out together
RX_TARGET_TESTS += [
    rx_top_test("rx_latency_sweep_load", "test_rx_sweep_latency", seed=421, timeout=600,
                plusargs=("+case=load",)),
    rx_top_test("rx_latency_sweep_burst", "test_rx_sweep_latency", seed=425, timeout=900,
                plusargs=("+case=burst",)),
]

# ============================================================================
# Latency and record rate after delivery backpressure
# ============================================================================

RX_BACKPRESSURE = (
    ("latency", 600),
    ("rate",    600),
)

# Cases that fail and are listed in the README's known issues: reason and the
# failure message expected
RX_BACKPRESSURE_KNOWN = {}

RX_TARGET_TESTS += [
    rx_top_test(f"rx_{name}_after_backpressure", "test_rx_backpressure", seed=421 + index,
                timeout=timeout, plusargs=(f"+case={name}",),
                known_issue=RX_BACKPRESSURE_KNOWN.get(name, ("", ""))[0],
                known_failure=RX_BACKPRESSURE_KNOWN.get(name, ("", ""))[1])
    for index, (name, timeout) in enumerate(RX_BACKPRESSURE)
]
