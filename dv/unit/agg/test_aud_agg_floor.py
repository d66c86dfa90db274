# ============================================================================
# test_aud_agg_floor.py  Aging sweep at queues with a lossless head
# ============================================================================

import cocotb

from unit.agg.agg_model import CLASS_DATA, CLASS_EAPOL, CLASS_MGMT
from unit.agg.test_aud_agg import WATCHDOG_US, Bench, fill

BEST_EFFORT = 1
PASS_CYCLES = 16 * 4
PASSES = 40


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
async def marked_runs_between_lossless_frames(dut):
    """Runs of marked frames between management frames are released one run
    per visit, and each visit reads no further than the frame behind its run."""
    bench = Bench(dut, seed=33, ready=0.8, sweep=True, num_sta=4)
    bench.ac_cfg[BEST_EFFORT]["lifetime"] = 1
    await bench.start()
    index = 1 << 3 | 0
    runs, run = 6, 8
    queue = fill(bench, index, runs * (run + 1), length=(100, 100), age=4)
    for position in range(0, runs * (run + 1), run + 1):
        queue.fresh[position].cls = CLASS_MGMT
    await run_passes(bench, PASSES)
    assert bench.sweep_visits == 1 and bench.marks == runs * run, \
        f"{bench.sweep_visits} sweep visits, {bench.marks} marks"
    assert queue.floor_valid and queue.floor_none

    # Each management head leaves as a lane would send it, then the sweep
    # releases the marked run behind it
    reads = []
    for visit in range(2, runs + 2):
        queue.fresh.pop(0)
        await run_passes(bench, PASSES)
        assert bench.sweep_visits == visit, f"{bench.sweep_visits} sweep visits, {visit} expected"
        reads.append(bench.visits[-1][1])
    assert not queue.fresh, f"{len(queue.fresh)} frames left"
    # The sweep takes one beat ahead of its decision to stop
    long_reads = [beats for beats in reads if beats > run + 2]
    assert not long_reads, f"sweep visits read {reads} frames, at most {run + 2} each expected"
