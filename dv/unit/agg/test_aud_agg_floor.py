# ============================================================================
# test_aud_agg_floor.py  Aging sweep at queues with a lossless head
# ============================================================================

import cocotb

from unit.agg.agg_model import CLASS_DATA, CLASS_EAPOL, CLASS_MGMT
from unit.agg.test_aud_agg import WATCHDOG_US, Bench, fill

BEST_EFFORT = 1
PASS_CYCLES = 16 * 4
PASSES = 40
RUNS = 12        # runs of data frames, each behind a management frame
RUN = 10         # data frames per run
READ_AHEAD = 2   # beats the sweep takes past the first frame it keeps


async def run_passes(bench, passes):
    for _ in range(passes * PASS_CYCLES):
        await bench.cycles(1)
        if bench.errors:
            break
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def lone_lossless_head(dut):
    """A lossless head older than the lifetime with nothing behind is never opened."""
    bench = Bench(dut, seed=31, ready=0.8, sweep=True, num_sta=4)
    bench.ac_cfg[BEST_EFFORT]["lifetime"] = 1
    await bench.start()
    queue = fill(bench, 1 << 3 | 0, 1, length=(3000, 3000), age=4)
    queue.fresh[0].cls = CLASS_MGMT
    await run_passes(bench, PASSES)
    assert bench.sweep_visits == 0, f"{bench.sweep_visits} sweep visits"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def marked_behind_lossless_head(dut):
    """Overdue frames behind a lossless head are marked at one visit, and new
    frames are visited again only once they are overdue."""
    bench = Bench(dut, seed=32, ready=0.8, sweep=True, num_sta=4)
    bench.ac_cfg[BEST_EFFORT]["lifetime"] = 1
    await bench.start()
    index = 1 << 3 | 0
    queue = fill(bench, index, 41, length=(100, 100), age=4)
    queue.fresh[0].cls = CLASS_EAPOL
    await run_passes(bench, PASSES)
    assert bench.sweep_visits == 1 and bench.marks == 40, \
        f"{bench.sweep_visits} sweep visits, {bench.marks} marks"

    # Young frames behind the marked ones, then old enough to mark. The first
    # one sets the floor, as the buffer does at its enqueue.
    assert queue.floor_valid and queue.floor_none
    for _ in range(5):
        queue.fresh.append(bench.frame(100, cls=CLASS_DATA))
    queue.floor_none = False
    queue.floor_ts = queue.fresh[-1].ts
    queue.marked = False
    await run_passes(bench, PASSES)
    assert bench.sweep_visits == 1, f"{bench.sweep_visits} sweep visits before the frames age"
    # Time moves with no peek in flight, because the bench judges a peek with
    # the time of its issue and the sweep with the time of its response
    bench.peek_ready = 0.0
    await bench.cycles(PASS_CYCLES)
    bench.now_us += 2 << 10
    bench.peek_ready = 1.0
    await run_passes(bench, PASSES)
    assert bench.sweep_visits == 2 and bench.marks == 45, \
        f"{bench.sweep_visits} sweep visits, {bench.marks} marks"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def marked_runs_between_lossless(dut):
    """A queue whose new data frames are all marked is read only as far as each release.

    Runs of ten overdue data frames lie between management frames. The first
    visit marks them all. Each time the management head is taken away, as a
    lane would send it, the next visit releases one run and reads one frame
    past it, the run-ahead of the reader aside.
    """
    bench = Bench(dut, seed=33, ready=0.8, sweep=True, num_sta=4)
    bench.ac_cfg[BEST_EFFORT]["lifetime"] = 1
    await bench.start()
    index = 1 << 3 | 0
    queue = fill(bench, index, RUNS * (RUN + 1), length=(100, 100), age=4)
    for run in range(RUNS):
        queue.fresh[run * (RUN + 1)].cls = CLASS_MGMT
    await run_passes(bench, PASSES)
    assert bench.sweep_visits == 1 and bench.marks == RUNS * RUN, \
        f"{bench.sweep_visits} sweep visits, {bench.marks} marks"
    assert queue.marked, "first visit left the queue without its marked flag"

    for run in range(1, RUNS):
        # The lane's commit that takes the head clears the floor, not the flag
        queue.fresh.pop(0)
        queue.floor_valid = False
        await run_passes(bench, PASSES)
        assert bench.sweep_visits == run + 1, f"{bench.sweep_visits} visits after run {run}"
        _, beats = bench.visits[-1]
        assert beats <= RUN + READ_AHEAD, \
            f"visit {run + 1} read {beats} frames to release {RUN}"
        assert queue.marked and bench.marks == RUNS * RUN
