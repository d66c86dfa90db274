# ============================================================================
# rx_testlist_score.py  Directed scoreboard tests of the receive engine
# ============================================================================

from rx_testlist import rx_top_test

RX_SCORE_CASES = (
    ("agr_del_after_query", 300),
    ("sta_del_after_query", 300),
)

RX_SCORE_TESTS = [
    rx_top_test(f"rx_score_{name}", "test_rx_score_cases", seed=361 + index, timeout=timeout,
                plusargs=(f"+case={name}",))
    for index, (name, timeout) in enumerate(RX_SCORE_CASES)
]
