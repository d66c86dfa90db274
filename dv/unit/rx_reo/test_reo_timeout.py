# ============================================================================
# test_reo_timeout.py  Reorder timeout and skip counts of the session pipeline
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from unit.rx_reo.reo_bench import TIME_W, start

# Simulated-time watchdog of every test
WATCHDOG_US = 400

WIN_64 = 0
WIN_256 = 1
WIN_1024 = 3

OP_CHECK = 5
RUN_BIT = TIME_W + 2  # run flag of an operation, above the park time, replay and last


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_rx08_two_gaps(dut):
    """RX-08: the first gap is skipped at its timeout, and the second gap's
    timeout follows the frame held behind it, so its retry is delivered."""
    bench = await start(dut, 8)
    timeout = 40
    tick = 8
    bench.set_timeouts(timeout, tick)
    bench.add(9, 3, 0, WIN_64)
    await bench.settle()

    sess = 9 * 8 + 3
    bench.mpdu(9, 3, 2)
    await bench.cycles(10)
    held_first = bench.model.sessions[sess].times[2]
    await bench.cycles(int(0.9 * timeout * tick))
    bench.mpdu(9, 3, 5)
    await bench.cycles(10)
    held_second = bench.model.sessions[sess].times[5]

    # the first gap goes at its timeout, the second stays
    while not bench.out.get(sess):
        await bench.cycles(1)
    skipped_at = bench.now
    assert (skipped_at - held_first) >= timeout, f"gap skipped {skipped_at - held_first} ticks after"
    assert (skipped_at - held_first) <= timeout + 2, f"gap skipped late, at {skipped_at - held_first}"
    fired = bench.model.expire(sess, bench.now, timeout)
    assert fired == 1

    # retries of the second gap, before its own timeout
    await bench.cycles(int(0.5 * timeout * tick))
    assert bench.now - held_second < timeout
    bench.mpdu(9, 3, 3)
    bench.mpdu(9, 3, 4)
    await bench.settle()
    bench.check()
    assert [status for _, status, _ in bench.out[sess]] == [0, 0, 0, 0]

    # a gap that nothing fills goes after its own timeout
    bench.mpdu(9, 3, 8)
    await bench.cycles(10)
    held_third = bench.model.sessions[sess].times[8]
    while len(bench.out[sess]) < 5:
        await bench.cycles(1)
    assert bench.now - held_third >= timeout
    bench.model.expire(sess, bench.now, timeout)
    await bench.settle()
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_timeout_next_page(dut):
    """After a timeout skip the next first held frame is two pages on, and its
    own time starts the next timeout."""
    bench = await start(dut, 14)
    timeout = 30
    tick = 8
    bench.set_timeouts(timeout, tick)
    sess = 9 * 8 + 6
    bench.add(9, 6, 1000, WIN_256)
    bench.mpdu(9, 6, 1070)
    await bench.cycles(int(0.6 * timeout * tick))
    bench.mpdu(9, 6, 1200)
    await bench.cycles(10)
    held_second = bench.model.sessions[sess].times[1200]

    while not bench.out.get(sess):
        await bench.cycles(1)
    bench.model.expire(sess, bench.now, timeout)
    while len(bench.out[sess]) < 2:
        await bench.cycles(1)
    waited = bench.now - held_second
    assert timeout <= waited <= timeout + 2, f"second gap skipped {waited} ticks after its frame"
    bench.model.expire(sess, bench.now, timeout)
    await bench.settle()
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_skip_modulo(dut):
    """Model counterexample: two BlockAckReqs skip more than half the
    sequence space with no delivery between, and the next delivery carries
    the skip modulo 4,096."""
    bench = await start(dut, 12)
    bench.add(14, 1, 0, WIN_64)
    bench.mpdu(14, 1, 3)
    bench.bar(14, 1, 2000)
    bench.bar(14, 1, 4000)
    bench.mpdu(14, 1, 4000)
    await bench.settle()
    bench.check()
    assert bench.out[14 * 8 + 1][-1][2] == 4000 - 4 + 1 - 1


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_skip_bar_then_timeout(dut):
    """Model counterexample: a BlockAckReq skip and then a timeout skip add up
    to more than half the sequence space before the next delivery."""
    bench = await start(dut, 17)
    timeout = 20
    bench.set_timeouts(timeout, 4)
    sess = 14 * 8 + 2
    bench.add(14, 2, 100, WIN_64)
    bench.bar(14, 2, 2100)
    bench.mpdu(14, 2, 2150)
    while not bench.out.get(sess):
        await bench.cycles(1)
    bench.model.expire(sess, bench.now, timeout)
    await bench.settle()
    bench.check()
    assert bench.out[sess][0][2] == 2150 - 100


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_time_fill_with_queue_full(dut):
    """The next first held frame is found while the release queue is full,
    and its gap is skipped no earlier than its own timeout. The host holds
    the queue, so the upper bound of the skip does not apply."""
    bench = await start(dut, 18)
    timeout = 30
    bench.set_timeouts(timeout, 8)
    sess = 9 * 8 + 1
    bench.add(9, 1, 0, WIN_64)
    bench.add(9, 2, 0, WIN_64)
    bench.mpdu(9, 1, 2)
    bench.mpdu(9, 1, 5)
    bench.mpdu(9, 2, 1)
    await bench.settle()
    held_next = bench.model.sessions[sess].times[5]

    # this session's run takes one release queue entry and queues the find,
    # and the other session's run, decided after the find, takes the second
    bench.hold_rel = True
    bench.mpdu(9, 1, 0)
    bench.mpdu(9, 1, 1)
    for seq in range(6):
        bench.mpdu(9, 0, seq, qos=0)
    bench.mpdu(9, 2, 0)
    await bench.cycles(200)
    bench.hold_rel = False
    await bench.settle()

    while len(bench.out[sess]) < 4:
        await bench.cycles(1)
    waited = bench.now - held_next
    assert waited >= timeout, f"gap skipped {waited} ticks after its frame"
    bench.model.expire(sess, bench.now, timeout)
    await bench.settle()
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_rest_of_run_after_timeout(dut):
    """A frame at its window start whose run goes on into the next page is
    decided while BlockAckReqs of 12 other sessions hold the step engine, so
    the rest of its run parks. The frame at the new start times out and is
    released by its skip before the rest of the run is issued again, which
    then finds nothing to release."""
    bench = await start(dut, 16)
    timeout = 25
    tick = 4
    sta, tid = 9, 2
    sess = sta * 8 + tid
    bench.timeout = [0] * 8
    bench.timeout[tid] = timeout
    bench.tick_cycles = tick
    dut.i_timeout.value = timeout << (TIME_W * tid)

    movers = [(mover, 1) for mover in range(2, 14)]
    for mover in movers:
        bench.add(*mover, 0, WIN_1024)
        for offset in (5, 200, 400, 600, 800, 1000):
            bench.mpdu(*mover, offset)
    bench.add(sta, tid, 63, WIN_1024)
    await bench.settle()

    # decisions of the rest of a run: whether each released
    rests = []

    async def watch():
        step = dut.u_reo.u_step
        width = len(step.op)
        while True:
            await FallingEdge(dut.i_clk)
            await ReadOnly()
            word = int(step.op.value)
            if (int(step.act.value) and int(step.decide.value) and word >> (width - 3) == OP_CHECK
                    and word >> RUN_BIT & 1):
                rests.append((bench.cycle, int(step.released_step.value)))

    cocotb.start_soon(watch())
    bench.mpdu(sta, tid, 64)
    await bench.cycles(10)
    for index, mover in enumerate(movers):
        bench.bar(*mover, 1024 + 64 * index)
    while bench.recs:
        await bench.cycles(1)
    await bench.cycles(10)
    bench.mpdu(sta, tid, 63)
    released = None
    while released is None:
        await bench.cycles(1)
        if len(bench.out.get(sess, [])) >= 2:
            released = bench.cycle
    await bench.settle()
    bench.check()
    dut._log.info("frame at the new start released at cycle %d, rest of the run decided %s",
                  released, rests)
    assert rests, "the rest of the run was never decided"
    assert all(cycle > released and not step for cycle, step in rests), \
        f"the rest of the run released again or ran before the timeout: {rests}"
