# ============================================================================
# testlist.py  Registry of simulation tests
# ============================================================================

import os
from dataclasses import dataclass, field


# File lists name paths from the repository root, and modules are dotted
# paths below dv/. A test with a known_issue reason runs and is reported. Its
# mark waives one failure only: a run whose cocotb cases all passed but for
# failed checks whose every failure message (the failure or error element's
# message in results.xml) matches the known_failure regex (re.search). A
# time-out, a simulator error, a run without results, a build error, a failed
# check with any other message (an RTL assertion charged to the case among
# them) and a known_issue without known_failure still fail the regression.
@dataclass(frozen=True)
class Test:
    name: str
    top: str
    filelists: tuple
    modules: tuple
    params: dict = field(default_factory=dict)
    defines: tuple = ()
    plusargs: tuple = ()
    seed: int = 1
    random_init: bool = False
    timeout: int = 300
    known_issue: str = ""
    known_failure: str = ""


PRIMS = ("rtl/aud_prims.f",)
PRIMS_MACROS = ("dv/macros/prims_macros.f",)

TESTS = [
    # ========================================================================
    # Primitives
    # ========================================================================
    Test("fifo_d4", "aud_fifo", PRIMS, ("unit.prims.test_aud_fifo",),
         params={"DEPTH": 4, "WIDTH": 8}),
    Test("fifo_d1", "aud_fifo", PRIMS, ("unit.prims.test_aud_fifo",),
         params={"DEPTH": 1, "WIDTH": 8}, seed=2),
    Test("fifo_d5", "aud_fifo", PRIMS, ("unit.prims.test_aud_fifo",),
         params={"DEPTH": 5, "WIDTH": 16}, seed=3, random_init=True),
    Test("ram_sp_flops", "aud_ram_sp", PRIMS, ("unit.prims.test_aud_ram",),
         params={"DEPTH": 100, "WIDTH": 12}),
    Test("ram_sp_macros", "aud_ram_sp", PRIMS_MACROS, ("unit.prims.test_aud_ram",),
         params={"DEPTH": 5000, "WIDTH": 70}, defines=("AUD_RAM_MACROS",), seed=2),
    Test("ram_1r1w_flops", "aud_ram_1r1w", PRIMS, ("unit.prims.test_aud_ram",),
         params={"DEPTH": 64, "WIDTH": 40}, seed=3),
    Test("ram_1r1w_macros", "aud_ram_1r1w", PRIMS_MACROS, ("unit.prims.test_aud_ram",),
         params={"DEPTH": 300, "WIDTH": 70}, defines=("AUD_RAM_MACROS",), seed=4),
    Test("ram_1r1w_random_init", "aud_ram_1r1w", PRIMS, ("unit.prims.test_aud_ram",),
         params={"DEPTH": 32, "WIDTH": 8}, defines=("AUD_RAM_RANDOM_INIT",), seed=5,
         random_init=True),
]

# ============================================================================
# Register unit
# ============================================================================
TESTS += [
    Test("csr_regs", "aud_csr", ("rtl/aud_csr.f",), ("unit.csr.test_aud_csr",), timeout=600),
    Test("csr_reset_access", "aud_csr", ("rtl/aud_csr.f",), ("unit.csr.test_aud_csr_reset",)),
]

# ============================================================================
# Reciprocal and airtime arithmetic
# ============================================================================
TESTS += [
    Test("rcp_recip_exhaustive", "aud_rcp_recip", ("rtl/aud_rcp.f",),
         ("unit.rcp.test_aud_rcp_recip",), params={"USER_W": 16}),
    Test("rcp_unit", "aud_rcp", ("rtl/aud_rcp.f",), ("unit.rcp.test_aud_rcp",)),
    Test("rcp_unit_random_init", "aud_rcp", ("rtl/aud_rcp.f",), ("unit.rcp.test_aud_rcp",),
         seed=2, random_init=True),
]

TESTS += [
    # ========================================================================
    # BlockAck tracker
    # ========================================================================
    Test("bat_unit", "aud_bat", ("rtl/aud_bat.f",), ("unit.bat.test_aud_bat",)),
    Test("bat_unit_random_init", "aud_bat", ("rtl/aud_bat.f",), ("unit.bat.test_aud_bat",),
         seed=2, defines=("AUD_RAM_RANDOM_INIT",), random_init=True),
    Test("bat_bar_waiting", "aud_bat", ("rtl/aud_bat.f",), ("unit.bat.test_aud_bat_bar",)),
]

TESTS += [
    # ========================================================================
    # Airtime scheduler
    # ========================================================================
    Test("atf_unit", "aud_atf", ("rtl/aud_atf.f",), ("unit.atf.test_aud_atf",), timeout=600),
    Test("atf_unit_random_init", "aud_atf", ("rtl/aud_atf.f",), ("unit.atf.test_aud_atf",),
         seed=2, random_init=True, timeout=600),
    Test("atf_fairness", "aud_atf", ("rtl/aud_atf.f",), ("unit.atf.test_aud_atf_fair",),
         timeout=600),
    Test("atf_smoke", "aud_atf", ("rtl/aud_atf.f",), ("unit.atf.test_atf_smoke",)),
    Test("atf_stress", "aud_atf", ("rtl/aud_atf.f",), ("unit.atf.test_aud_atf_stress",),
         seed=5, timeout=900),
]

TESTS += [
    # ========================================================================
    # A-MPDU builder
    # ========================================================================
    Test("agg_unit", "aud_agg", ("rtl/aud_agg.f",), ("unit.agg.test_aud_agg",), timeout=600),
    Test("agg_unit_random_init", "aud_agg", ("rtl/aud_agg.f",), ("unit.agg.test_aud_agg",),
         seed=2, random_init=True, timeout=600),
    Test("agg_sweep_lossless_head", "aud_agg", ("rtl/aud_agg.f",),
         ("unit.agg.test_aud_agg_floor",)),
]

# ============================================================================
# Admission
# ============================================================================
TESTS += [
    Test("ing_unit", "aud_ing", ("rtl/aud_ing.f",), ("unit.ing.test_aud_ing",)),
    Test("ing_unit_random_init", "aud_ing", ("rtl/aud_ing.f",), ("unit.ing.test_aud_ing",),
         seed=2, random_init=True),
    Test("ing_no_free_block", "aud_ing", ("rtl/aud_ing.f",), ("unit.ing.test_aud_ing_nofree",)),
    Test("ing_release_held", "aud_ing", ("rtl/aud_ing.f",), ("unit.ing.test_aud_ing_egress",)),
    Test("ing_release_invalidated", "aud_ing", ("rtl/aud_ing.f",),
         ("unit.ing.test_aud_ing_invalidated",)),
]

TESTS += [
    # ========================================================================
    # Descriptor buffer
    # ========================================================================
    Test("buf_unit", "aud_buf", ("rtl/aud_buf.f",), ("unit.buf.test_aud_buf",)),
    Test("buf_unit_random_init", "aud_buf", ("rtl/aud_buf.f",), ("unit.buf.test_aud_buf",),
         seed=2, random_init=True),
    Test("buf_full", "aud_buf", ("rtl/aud_buf.f",), ("unit.buf.test_aud_buf_full",), seed=3),
    Test("buf_floor_empty", "aud_buf", ("rtl/aud_buf.f",), ("unit.buf.test_aud_buf_floor",),
         seed=4),
]

# ============================================================================
# Top level
# ============================================================================

TOP = ("dv/top/tb_aud_top.f",)

# Failure messages of the figure checks that known issues waive, each checked
# last in its test so that every other check has passed before it
LATE  = r"^\d+ first MPDUs later than 40 cycles"
SHARE = r"^station \d+ share off by [+-]\d"


def top_test(name, module, seed=1, timeout=600, **options):
    return Test(name, "tb_aud_top", TOP, (f"top.{module}",), seed=seed, timeout=timeout,
                **options)


TESTS += [
    top_test("top_smoke", "test_top_smoke"),
    top_test("top_random", "test_top_random", seed=11, timeout=900),
    top_test("top_random_seed2", "test_top_random", seed=12, timeout=900, random_init=True),
    top_test("top_reset", "test_top_reset", seed=21, random_init=True),
    top_test("top_corners", "test_top_corners", seed=31, timeout=1500),
    top_test("top_review", "test_top_review", seed=41, timeout=900),
    top_test("top_target_throughput", "test_top_targets", seed=51, timeout=1800,
             plusargs=("+target=throughput",)),
    top_test("top_target_throughput_eager", "test_top_targets", seed=56, timeout=1800,
             plusargs=("+target=throughput_eager",)),
    top_test("top_target_throughput_eager_acs", "test_top_targets", seed=57, timeout=1800,
             plusargs=("+target=throughput_eager_acs",)),
    top_test("top_target_batch", "test_top_targets", seed=52, timeout=900,
             plusargs=("+target=batch",)),
    top_test("top_target_fairness", "test_top_targets", seed=53, timeout=900,
             plusargs=("+target=fairness",)),
    top_test("top_target_airtime", "test_top_targets", seed=54, timeout=900,
             plusargs=("+target=airtime",)),
    top_test("top_target_fairness_deploy", "test_top_targets", seed=55, timeout=7200,
             plusargs=("+target=fairness_deploy",),
             known_issue="a station's airtime share off by 15.5% of its weighted share",
             known_failure=r"^airtime share of station \d+ off by "),
]

TESTS += [
    top_test("top_plan_cases", "test_top_plan_cases", seed=61, timeout=900,
             plusargs=("+plan=main",)),
    top_test("top_plan_cases_fairness", "test_top_plan_cases", seed=62, timeout=600,
             plusargs=("+plan=fairness",)),
    top_test("top_plan_latency", "test_top_latency", seed=61, timeout=3600,
             known_issue="first MPDU up to 85 cycles (twt_group_end), 43 cycles "
                         "(busy_by_other_radio) and 42 cycles (request_after_swap)",
             known_failure=LATE),
]

# ============================================================================
# Scheduler at scale and the revision findings
# ============================================================================

TESTS += [
    top_test("top_sched_scale", "test_top_sched", seed=81, timeout=3600,
             plusargs=("+sched=scale",),
             known_issue="first MPDU up to 92 cycles after the request, while a wave of sleep "
                         "commits clears the front of ring (0, BE)",
             known_failure=LATE),
    top_test("top_sched_rv01", "test_top_sched", seed=82, timeout=2400,
             plusargs=("+sched=rv01",),
             known_issue="station 1 off by +40%: the cut station's TIDs wait for their "
                         "completions and other stations take its share",
             known_failure=SHARE),
    top_test("top_sched_out_at_close", "test_top_sched", seed=87, timeout=1200,
             plusargs=("+sched=outclose",),
             known_issue="station 1 off by +230%: the cut station's TIDs wait for completions held"
                         " 300 to 400 cycles and station 1 takes its share",
             known_failure=SHARE),
    top_test("top_sched_rv02", "test_top_sched", seed=83, timeout=2400,
             plusargs=("+sched=rv02",),
             known_issue="first MPDU up to 41 cycles",
             known_failure=LATE),
    top_test("top_sched_rv04", "test_top_sched", seed=84, timeout=1800,
             plusargs=("+sched=rv04",)),
    top_test("top_sched_rv05", "test_top_sched", seed=85, timeout=1800,
             plusargs=("+sched=rv05",)),
    top_test("top_sched_events", "test_top_sched", seed=86, timeout=3600,
             plusargs=("+sched=events",)),
    top_test("top_sched_events_toggle", "test_top_sched", seed=87, timeout=3600,
             plusargs=("+sched=events_toggle",)),
    top_test("top_sched_deficit_loss", "test_top_sched", seed=88, timeout=900,
             plusargs=("+sched=deficit_loss",)),
]

# ============================================================================
# Candidate takes against requests and events in the same cycles
# ============================================================================

# Failure messages of the take race checks that known issues waive
RACE_ISSUES = {
    ("single", seed): dict(
        known_issue="a lane that loses a multi-link station-TID to another radio's request in "
                    "the same cycle answers NO_STATION instead of waiting, and does so even "
                    "while the station's other TID of the AC stays servable on its ring",
        known_failure=r"^\d+ NO_STATION findings while a station-TID was servable on the ring")
    for seed in (1, 2, 3)
}

TESTS += [
    top_test(f"top_take_race_{group}_seed{seed}", "test_top_take_race",
             seed=190 + 10 * index + seed, timeout=900, plusargs=(f"+race={group}",),
             **RACE_ISSUES.get((group, seed), {}))
    for index, group in enumerate(("radios", "single", "queue", "commit", "completion"))
    for seed in (1, 2, 3)
]

# ============================================================================
# Settle bound while many head frames become withheld
# ============================================================================

TESTS += [
    top_test("top_settle_aging", "test_top_settle_aging", seed=94, timeout=900,
             plusargs=("+settle=1024",)),
    top_test("top_settle_aging_64", "test_top_settle_aging", seed=95, timeout=600,
             plusargs=("+settle=64",)),
]

# ============================================================================
# Airtime shares at deployment frame lengths
# ============================================================================

TESTS += [
    top_test("top_fair_deploy_burst", "test_top_fair", seed=89, timeout=1200,
             plusargs=("+fair=burst",),
             known_issue="station 7 off by -5.7% with requests back to back at deployment frame "
                         "lengths",
             known_failure=SHARE),
    top_test("top_fair_deploy_paced", "test_top_fair", seed=90, timeout=2400,
             plusargs=("+fair=paced",)),
]

# ============================================================================
# Defects of the 1.0 RTL, one entry per case (doc/testplan.rst, "Defect cases")
# ============================================================================

DEFECT_ISSUES = {
    "eager_completions": dict(
        known_issue="604 of 647 completions not taken within 500 cycles of being offered, "
                    "the longest after 1,942 cycles: one completion walk at a time falls "
                    "behind three radios",
        known_failure=r"^\d+ of \d+ completions not taken within 500 cycles of being offered"),
    "eager_completions_1024": dict(
        known_issue="562 completions taken for 958 batches in 12,000 cycles over 1,024 stations: "
                    "one completion walk at a time falls behind three radios. In the drain, full "
                    "close queues hold the takes of all three lanes and release them one per "
                    "cycle, and the lane released last finds the station-TIDs of its ring taken "
                    "by the other radios and answers NO_STATION (the take race)",
        known_failure=r"^(\d+ completions taken for \d+ batches in \d+ cycles, at most \d+ fewer "
                      r"allowed|radio \d batch at cycle \d+: NO_STATION on ring \(\d, 1\) while "
                      r"\d+ station-TIDs were servable for the settle bound before the request)"),
}

TESTS += [
    top_test(f"top_defect_{group}", "test_top_defects", seed=400 + index, timeout=timeout,
             plusargs=(f"+defect={group}",), **DEFECT_ISSUES.get(group, {}))
    for index, (group, timeout) in enumerate((
        ("lossless_mgmt", 600), ("lossless_eapol", 600), ("lossless_tick480", 1800),
        ("full_data", 1800), ("full_invalid", 1800), ("eager_completions", 900),
        ("bar_deferred", 600), ("reset_apb", 600), ("eager_completions_1024", 1800)))
]

# ============================================================================
# Station held by the lane's previous batch, one entry per load
# ============================================================================

TESTS += [
    top_test(f"top_close_hold_{load}", "test_top_close_hold", seed=131 + index, timeout=600,
             plusargs=(f"+close={load}",))
    for index, load in enumerate(("light", "heavy", "sta64"))
]

TESTS += [
    top_test("top_registers", "test_top_registers", seed=71, timeout=600),
    top_test("top_completion_rate", "test_top_completion", seed=72, timeout=600),
]

# ============================================================================
# Directed tests of the mutant campaign
# ============================================================================

TESTS += [
    Test("rcp_mutants", "aud_rcp", ("rtl/aud_rcp.f",), ("unit.rcp.test_rcp_mutants",)),
    Test("bat_mutants", "aud_bat", ("rtl/aud_bat.f",), ("unit.bat.test_bat_mutants",)),
    Test("buf_mutants", "aud_buf", ("rtl/aud_buf.f",), ("unit.buf.test_buf_mutants",)),
]

# ============================================================================
# Random stress of every mode change
# ============================================================================

TESTS += [
    top_test(f"top_stress_seed{index}", "test_top_stress", seed=80 + index, timeout=600,
             random_init=index in (2, 4),
             plusargs=("+stress=random", f"+descriptors={4000 if index in (1, 3) else 12000}",
                       f"+fill={int(index in (1, 3))}"))
    for index in range(1, 5)
]
TESTS += [
    top_test("top_stress_cases", "test_top_stress", seed=90, timeout=900,
             plusargs=("+stress=cases",)),
    top_test("top_stress_directed", "test_top_stress", seed=91, timeout=900,
             plusargs=("+stress=directed",)),
    top_test("top_stress_held_walk", "test_top_stress", seed=92, timeout=900,
             plusargs=("+stress=held_walk",)),
    top_test("top_stress_delete_traffic", "test_top_stress", seed=93, timeout=900,
             plusargs=("+stress=delete_traffic",)),
    top_test("top_stress_bar_after_delete", "test_top_stress", seed=94, timeout=600,
             plusargs=("+stress=bar_after_delete",)),
]

# Radios asking whenever they may, with completions overlapping, each phase
# drained to the bound written in the test
TESTS += [
    top_test(f"top_stress_eager_drain_seed{index}", "test_top_eager_drain", seed=170 + index,
             timeout=420)
    for index in range(1, 4)
]

# ============================================================================
# Interface rules at their limits, one entry per rule group
# ============================================================================

TESTS += [
    top_test(f"top_spec_{group}", "test_top_spec", seed=100 + index, timeout=900,
             plusargs=(f"+spec={group}",))
    for index, group in enumerate(("streams", "limits", "budget", "counters", "retry", "delete",
                                   "stations", "timebase", "validation", "registers", "twt", "bar",
                                   "counter_race", "blocks", "sweep",
                                   "sweep_traffic", "tail_drop", "bounds", "enable",
                                   "linking", "linking_load", "ingress", "egress_hold",
                                   "egress_admit", "egress_counters", "egress_reset",
                                   "egress_mgmt_wait"))
]


# ============================================================================
# Batch opens against a completion of the same queue
# ============================================================================

TESTS += [
    top_test(f"top_open_race_{group}", "test_top_open_race", seed=140 + index, timeout=600,
             plusargs=(f"+race={group}",))
    for index, group in enumerate(("mask3", "mask7", "retry_limit", "enqueue", "held",
                                   "lifetime", "two_tids", "rival"))
]
TESTS += [
    top_test(f"top_open_race_random_seed{index}", "test_top_open_race", seed=150 + index,
             timeout=600, plusargs=("+race=random",))
    for index in range(1, 7)
]


# ============================================================================
# Aoudad-RX
# ============================================================================

from rx_testlist import RX_TESTS  # noqa: E402

TESTS += RX_TESTS

# ============================================================================
# Coverage selection
# ============================================================================

# Long tests that make coverage leaves out. They were removed from a run of
# the whole list longest first, each only when the remaining tests still
# reached every line, branch and cover point that the whole list reached.
# top_target_throughput_eager and top_defect_lossless_tick480 came after the
# list already reached every one, so they are left out as long tests too.
# make test runs them as usual, and make coverage COVERAGE_ALL=1 runs them on
# Verilator too.
COVERAGE_SKIP = frozenset({
    "top_target_throughput", "top_plan_latency", "top_fair_deploy_paced",
    "top_target_fairness_deploy", "top_sched_scale", "top_sched_events",
    "top_sched_events_toggle", "top_stress_cases", "top_sched_rv01", "atf_smoke",
    "top_plan_cases_fairness", "top_sched_rv02", "top_target_fairness", "top_sched_rv04",
    "top_sched_out_at_close", "top_plan_cases", "rx_review_rx02", "rx_target_throughput",
    "rx_target_latency", "top_target_throughput_eager", "top_defect_lossless_tick480",
})

# Soak seeds, listed only for make soak
if os.environ.get("AUD_SOAK") == "1":
    TESTS += [
        top_test(f"top_soak_seed{index}", "test_top_stress", seed=180 + index, timeout=7200,
                 random_init=index % 2 == 0,
                 plusargs=("+stress=random", "+descriptors=100000", "+watchdog=20000000"))
        for index in range(1, 5)
    ]
