# ============================================================================
# test_aud_buf.py  Unit tests of the descriptor buffer
# ============================================================================

import cocotb

from unit.buf.buf_bench import SWEEP, start
from unit.buf.buf_model import CLASS_DATA, CLASS_MGMT, N_BLOCK, head_of


# ============================================================================
# Tests
# ============================================================================


# Simulated-time watchdog of every test, four times its longest run
WATCHDOG_US = 200


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_directed(dut):
    """Enqueue, partial batch, compaction with keeps and releases, flush."""
    bench = await start(dut, 11)
    lane = bench.ctxs[0]

    bench.enq.add(5, 13)
    await bench.settle()
    bench.check_backlog()

    # Batch of 6 new frames, then keep failures 1, 3 and 4
    bench.walker.keep_rate = 0.5
    lane.start(5, consume=6, extra=2)
    await bench.settle()
    assert lane.done == 1
    bench.check_blocks()

    # Retries first, then the gap jump to the send pointer
    lane.start(5, consume=9, extra=0)
    await bench.settle()
    bench.check_blocks()

    # Everything acknowledged leaves only unsent frames
    bench.walker.keep_rate = 0.0
    lane.start(5, consume=2, extra=0)
    await bench.settle()
    bench.check_blocks()

    # A batch that takes every frame and releases them resets the queue
    lane.start(5, consume=100, extra=0)
    await bench.settle()
    assert bench.model.queue(5).live() == 0
    assert N_BLOCK - bench.free_blocks == bench.model.min_blocks(), "empty queue kept its blocks"
    bench.check_backlog()

    # Zero-slot commit and a walk of nothing
    bench.enq.add(6, 3)
    lane.start(6, consume=0, extra=1)
    await bench.settle()
    await bench.drain()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_random(dut):
    """Random enqueues, four contexts, walks with random decisions, marks, flushes."""
    bench = await start(dut, 23)
    rng = bench.rng
    queues = [3, 4, 9, 100, 101, 2048, 4095, 8191]
    bench.enq.rate = 0.5
    bench.peeker.queues = queues + [5, 6000]
    bench.peeker.rate = 0.2
    flushes = 0

    for round_index in range(80):
        sparse = round_index % 20 >= 10
        for queue in rng.sample(queues, 3):
            bench.enq.add(queue, rng.randint(1, 4 if sparse else 40))
        for agent in bench.ctxs:
            if agent.state == "idle":
                candidates = [q for q in queues if q not in bench.busy and q not in bench.deleting]
                if candidates:
                    agent.ready_rate = rng.choice([0.3, 0.8, 1.0])
                    agent.start(rng.choice(candidates))
        bench.walker.keep_rate = rng.choice([0.0, 0.2, 0.5, 0.9])
        await bench.run(rng.randint(50, 300))
        if rng.random() < 0.1:
            await bench.flush(rng.choice(queues))
            flushes += 1

    await bench.settle()
    bench.check_blocks()
    bench.check_backlog()
    dut._log.info("random: %d enqueues, %d walks, %d flushes, %d queue events, %d operations "
                  "checked, %d peeks (longest wait %d cycles)", bench.enq.accepted,
                  bench.walker.done, flushes, bench.qevts, bench.ops, bench.peeker.done,
                  bench.peeker.longest)
    assert bench.peeker.done > 100, "too few peeks"
    bench.peeker.rate = 0.0
    await bench.drain()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_reset_mid_traffic(dut):
    """Reset with batches, walks and enqueues in flight, then normal service."""
    bench = await start(dut, 59)
    rng = bench.rng
    bench.enq.rate = 0.7
    for queue in (30, 31, 32, 33):
        bench.enq.add(queue, 60)
    await bench.run(80)
    for ctx, agent in enumerate(bench.ctxs):
        agent.start(30 + ctx, consume=40)
    await bench.run(rng.randint(30, 60))
    assert bench.walker.active is not None or bench.walker.requests or \
        any(agent.state == "read" for agent in bench.ctxs), "no traffic at the reset"

    await bench.reset()
    bench.walker.keep_rate = 0.5
    for queue in (30, 31, 40):
        bench.enq.add(queue, 30)
    await bench.settle()
    for ctx, queue in enumerate((30, 31, 40, 1)):
        bench.ctxs[ctx].start(queue, consume=20)
    await bench.settle()
    bench.check_blocks()
    await bench.drain()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_reset_race(dut):
    """Empty-queue reset at walk end racing enqueues to the same queue."""
    bench = await start(dut, 37)
    rng = bench.rng
    lane = bench.ctxs[1]
    bench.walker.keep_rate = 0.0
    for round_index in range(40):
        queue = 77 + (round_index % 3)
        bench.enq.add(queue, rng.randint(1, 9))
        await bench.settle()
        lane.start(queue, consume=1000, extra=0)
        await bench.run_until(lambda: lane.state == "walk", 2000, "commit")
        # Enqueues land before, during and after the walk end
        await bench.run(rng.randint(0, 12))
        bench.enq.add(queue, rng.randint(1, 5))
        await bench.settle()
        bench.check_blocks()
        bench.check_backlog()
    await bench.drain()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_rate(dut):
    """Three lanes streaming while a walk and enqueue run."""
    bench = await start(dut, 41)
    lanes = [bench.ctxs[ctx] for ctx in range(3)]
    length = 400

    # Long queues for the lanes, and an outstanding batch for the walk
    for ctx in range(3):
        bench.enq.add(10 + ctx, length)
    bench.enq.add(20, length)
    await bench.settle()
    sweep = bench.ctxs[SWEEP]
    sweep.ready_rate = 1.0
    sweep.start(20, consume=length, extra=0)
    await bench.run_until(lambda: sweep.state == "commit", 5000, "sweep read")

    # The walk starts on the commit, then lanes and enqueue run beside it
    bench.walker.ready_rate = 1.0
    bench.walker.dec_rate = 1.0
    bench.walker.keep_rate = 0.5
    bench.enq.rate = 1.0
    for queue in range(200, 216):
        bench.enq.add(queue, 64)
    for lane in lanes:
        lane.ready_rate = 1.0
        lane.first_beat = None
        lane.start(lanes.index(lane) + 10, consume=length, extra=0)
    await bench.run(4)
    walk_beats = bench.walker.beats
    enqueued = bench.enq.accepted
    start_cycle = bench.cycle
    await bench.run_until(lambda: all(lane.state not in ("open", "info", "read") for lane in lanes),
                          5000, "lanes")
    rates = [length / (lane.last_beat - lane.first_beat + 1) for lane in lanes]
    walked = bench.walker.beats - walk_beats
    enqueued = bench.enq.accepted - enqueued
    span = bench.cycle - start_cycle
    dut._log.info("lane beat rates %s MPDU per cycle, walk %d beats and %d enqueues in %d cycles",
                  ", ".join(f"{rate:.3f}" for rate in rates), walked, enqueued, span)
    assert walked > 0.5 * span, "the walk did not run beside the lanes"
    for rate in rates:
        assert rate >= 0.8, f"lane rate {rate:.3f} below 0.8 MPDU per cycle"
    await bench.drain()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_enqueue_behind_batch(dut):
    """A batch takes every unsent frame it saw while an enqueue lands behind it.

    The commit leaves in front a frame that the lane never read, in the same
    block or in a block linked after the open, with both class orders. A
    second round keeps the sent frame as a retry, so the late frame becomes
    the head only when a later batch takes the retry.
    """
    bench = await start(dut, 71)
    lane = bench.ctxs[0]
    cases = [
        (CLASS_DATA, 1, CLASS_MGMT, 1),
        (CLASS_MGMT, 1, CLASS_DATA, 1),
        (CLASS_DATA, 4, CLASS_MGMT, 2),
        (CLASS_MGMT, 4, CLASS_DATA, 2),
        (CLASS_DATA, 3, CLASS_MGMT, 3),
    ]

    async def late_enqueue(queue, first_class, first_count, late_class, late_count, keep):
        bench.enq.add(queue, first_count, cls=first_class, ts=0x100 + queue)
        await bench.settle()
        bench.walker.keep_rate = keep
        lane.ready_rate = 0.0
        lane.start(queue, consume=first_count, extra=0)
        await bench.run_until(lambda: lane.state == "read", 200, "snapshot")
        bench.enq.add(queue, late_count, cls=late_class, ts=0x200 + queue)
        await bench.run_until(lambda: not bench.enq.pending and bench.enq.driving is None,
                              200, "late enqueue")
        lane.ready_rate = 1.0
        await bench.run_until(lambda: lane.state == "walk", 200, "commit")
        await bench.settle()
        return bench.model.queue(queue)

    for index, (first_class, first_count, late_class, late_count) in enumerate(cases):
        # Every frame the lane saw is sent and acknowledged
        queue = 300 + index
        state = await late_enqueue(queue, first_class, first_count, late_class, late_count, 0.0)
        expected = (1, head_of(state.fresh[0]))
        assert expected[1] == (0x200 + queue) << 1 | int(late_class != CLASS_DATA)
        assert bench.qevt_last.get(queue) == expected, \
            f"case {index}: last event {bench.qevt_last.get(queue)}, late frame {expected}"
        bench.peeker.request(queue)
        done = bench.peeker.done
        await bench.run_until(lambda: bench.peeker.done > done, 20, "peek")
        bench.peeker.rate = 0.0
        bench.check_backlog()

        # Every frame the lane saw fails and stays in front as a retry
        queue = 310 + index
        state = await late_enqueue(queue, first_class, first_count, late_class, late_count, 1.0)
        assert len(state.retries) == first_count
        assert bench.qevt_last.get(queue) == (1, head_of(state.retries[0]))
        bench.walker.keep_rate = 0.0
        lane.start(queue, consume=first_count, extra=0)
        await bench.settle()
        assert bench.qevt_last.get(queue) == (1, head_of(state.fresh[0]))
        assert head_of(state.fresh[0]) >> 1 == 0x200 + queue
        bench.check_backlog()

    dut._log.info("late enqueue: %d operations checked, %d queue events", bench.ops, bench.qevts)
    await bench.drain()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_peek_starvation(dut):
    """Peeks beside saturating enqueues, opens and commits are granted within 2 cycles."""
    bench = await start(dut, 83)
    queues = list(range(40, 48))
    bench.enq.rate = 1.0
    for queue in queues:
        bench.enq.add(queue, 200)
    bench.peeker.queues = queues
    bench.peeker.rate = 1.0
    for round_index in range(30):
        for agent in bench.ctxs:
            if agent.state == "idle":
                candidates = [q for q in queues if q not in bench.busy]
                agent.ready_rate = 1.0
                agent.start(bench.rng.choice(candidates), consume=bench.rng.randint(0, 3),
                            extra=0)
        await bench.run(20)
    bench.peeker.rate = 0.0
    dut._log.info("peeks: %d, longest wait %d cycles", bench.peeker.done, bench.peeker.longest)
    assert bench.peeker.done > 50
    await bench.drain()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_enqueue_rate_beside_peeks(dut):
    """Enqueues beside a peek in every cycle: every cycle alone, and 0.25 per cycle or more
    beside three lanes opening, committing and walking short batches."""
    bench = await start(dut, 89)
    queues = list(range(40, 48))
    bench.enq.rate = 1.0
    for queue in queues:
        bench.enq.add(queue, 250)
    bench.peeker.queues = queues
    bench.peeker.rate = 1.0

    # Enqueues and peeks only
    await bench.run(20)
    start_cycle, start_count = bench.cycle, bench.enq.accepted
    await bench.run(400)
    alone = (bench.enq.accepted - start_count) / (bench.cycle - start_cycle)

    # Lanes on the same queues
    start_cycle, start_count = bench.cycle, bench.enq.accepted
    for round_index in range(40):
        for agent in bench.ctxs[:SWEEP]:
            if agent.state == "idle":
                candidates = [q for q in queues if q not in bench.busy]
                agent.ready_rate = 1.0
                agent.start(bench.rng.choice(candidates), consume=bench.rng.randint(0, 3),
                            extra=0)
        await bench.run(20)
    beside = (bench.enq.accepted - start_count) / (bench.cycle - start_cycle)
    walks = bench.walker.done

    bench.peeker.rate = 0.0
    dut._log.info("enqueues per cycle: %.3f alone, %.3f beside %d walks; %d peeks, longest wait"
                  " %d cycles", alone, beside, walks, bench.peeker.done, bench.peeker.longest)
    assert alone >= 0.95, f"{alone:.3f} enqueues per cycle beside peeks alone"
    assert beside >= 0.25, f"{beside:.3f} enqueues per cycle beside peeks and lanes"
    await bench.settle()
    bench.check_blocks()
    await bench.drain()
