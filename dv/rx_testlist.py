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

REO = ("dv/unit/rx_reo/tb_aud_rx_reo.f",)
REO_SIZE = ("AUD_RX_N_STA=16", "AUD_RX_N_SLOT=512", "AUD_RX_N_PAGE=128")

RX_TESTS += [
    Test("rx_reo_window", "tb_aud_rx_reo", REO, ("unit.rx_reo.test_reo_window",),
         defines=REO_SIZE),
    Test("rx_reo_timeout", "tb_aud_rx_reo", REO, ("unit.rx_reo.test_reo_timeout",),
         defines=REO_SIZE, seed=2),
    Test("rx_reo_commands", "tb_aud_rx_reo", REO, ("unit.rx_reo.test_reo_commands",),
         defines=REO_SIZE, seed=3),
    Test("rx_reo_random", "tb_aud_rx_reo", REO, ("unit.rx_reo.test_reo_random",),
         defines=REO_SIZE, seed=4, timeout=600),
    Test("rx_reo_random_seed5", "tb_aud_rx_reo", REO, ("unit.rx_reo.test_reo_random",),
         defines=REO_SIZE, seed=5, timeout=600),
    Test("rx_reo_rates", "tb_aud_rx_reo", REO, ("unit.rx_reo.test_reo_rates",),
         defines=REO_SIZE, seed=7),
    Test("rx_reo_park", "tb_aud_rx_reo", REO, ("unit.rx_reo.test_reo_park",),
         defines=REO_SIZE, seed=8),
    Test("rx_reo_random_init", "tb_aud_rx_reo", REO,
         ("unit.rx_reo.test_reo_window", "unit.rx_reo.test_reo_timeout",
          "unit.rx_reo.test_reo_commands"),
         defines=REO_SIZE + ("AUD_RAM_RANDOM_INIT",), seed=6, random_init=True),
]

# ============================================================================
# Proof checks in the simulator
# ============================================================================

# The concurrent form of each proof's properties, under random legal traffic
RX_TESTS += [
    Test("rx_formal_store_free", "rx_store_free_check", ("dv/rx_formal/rx_store_free_check.f",),
         ("rx_formal.test_rx_store_free",),
         defines=("AUD_RX_N_STA=1", "AUD_RX_N_SLOT=16", "AUD_RX_N_PAGE=8")),
]

# ============================================================================
# Top level
# ============================================================================

# Failure messages that the Aoudad-RX known issues waive (dv/testlist.py)
RX_LATE_DELIVERY = (r"^in-order descriptor sta \d+ tid \d+( non-QoS)? sn \d+ fn \d+ DELIVERED .*"
                    r" left \d+ cycles after its handshake, with \d+ descriptors that leave at"
                    r" once ahead of it")
RX_OLD_BEHIND = (r"^descriptor sta \d+ tid \d+ sn \d+ fn \d+ DELIVERED .* left ahead of sta \d+"
                 r" tid \d+ sn \d+ fn \d+ OLD .* of the same session$")
RX_TIMEOUT_LATE = (r"^reorder timeout of session \d+/\d+ sn \d+ (not seen by cycle \d+|seen at"
                   r" cycle \d+), due by \d+")

RX_TESTS += [
    rx_top_test("rx_top_smoke", "test_rx_smoke"),
    rx_top_test("rx_top_smoke_random_init", "test_rx_smoke", seed=2, random_init=True),
    rx_top_test("rx_top_reorder", "test_rx_reorder", seed=3),
    rx_top_test("rx_top_timeout", "test_rx_timeout", seed=4),
    rx_top_test("rx_top_commands", "test_rx_commands", seed=5),
    rx_top_test("rx_top_fragments", "test_rx_fragments", seed=6),
    rx_top_test("rx_top_input", "test_rx_input", seed=7),
    rx_top_test("rx_top_no_space", "test_rx_no_space", seed=8, timeout=900),
    rx_top_test("rx_top_traffic", "test_rx_traffic", seed=9),
    rx_top_test("rx_top_scoreboard", "test_rx_scoreboard", seed=10),
    rx_top_test("rx_top_registers", "test_rx_registers", seed=11),
    rx_top_test("rx_top_registers_random_init", "test_rx_registers", seed=12,
                random_init=True),
    rx_top_test("rx_top_reset", "test_rx_reset", seed=13, random_init=True),
    rx_top_test("rx_top_counter_copy", "test_rx_counters", seed=16),
    rx_top_test("rx_top_random", "test_rx_random", seed=14, timeout=900),
    rx_top_test("rx_top_random_seed2", "test_rx_random", seed=15, timeout=900,
                random_init=True),
    rx_top_test("rx_top_stress_engine", "test_rx_stress", seed=21, timeout=900),
    rx_top_test("rx_top_stress_engine_seed2", "test_rx_stress", seed=22, timeout=900),
    rx_top_test("rx_top_stress_engine_seed3", "test_rx_stress", seed=23, timeout=900,
                random_init=True),
]

# Further seeds of the step engine stress, taken from a run of seeds 24 to 47
RX_TESTS += [
    rx_top_test(f"rx_top_stress_engine_seed{index}", "test_rx_stress", seed=seed, timeout=900)
    for index, seed in ((4, 28), (5, 36), (6, 37), (7, 42))
]

# ============================================================================
# Targets and review findings
# ============================================================================

from rx_testlist_targets import RX_TARGET_TESTS  # noqa: E402

RX_TESTS += RX_TARGET_TESTS

# ============================================================================
# Findings of the protocol models
# ============================================================================

from rx_testlist_model import RX_MODEL_TESTS  # noqa: E402

RX_TESTS += RX_MODEL_TESTS

# ============================================================================
# Directed tests of mutant rows
# ============================================================================

from rx_testlist_mutants import RX_MUTANT_TESTS  # noqa: E402

RX_TESTS += RX_MUTANT_TESTS

# ============================================================================
# Directed cases of the scoreboards
# ============================================================================

from rx_testlist_score import RX_SCORE_TESTS  # noqa: E402

RX_TESTS += RX_SCORE_TESTS

# ============================================================================
# Directed cases of session order
# ============================================================================

from rx_testlist_order import RX_ORDER_TESTS  # noqa: E402

RX_TESTS += RX_ORDER_TESTS

# ============================================================================
# Reduced sizes
# ============================================================================

from rx_testlist_small import RX_SMALL_TESTS  # noqa: E402

RX_TESTS += RX_SMALL_TESTS

# ============================================================================
# Proof harnesses in the simulator
# ============================================================================

from rx_testlist_formal import RX_FORMAL_TESTS  # noqa: E402

RX_TESTS += RX_FORMAL_TESTS

# ============================================================================
# Directed cases of latency, timeout and counter copy bounds
# ============================================================================

from rx_testlist_bounds import RX_BOUND_TESTS  # noqa: E402

RX_TESTS += RX_BOUND_TESTS
