# ============================================================================
# test_atf_mutants.py  Directed scheduler tests from the mutant campaign
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge

from unit.atf.atf_model import N_RADIO
from unit.atf.test_aud_atf import Bench

# Long enough for the init sweep and every wait below, so that a stalled
# walker fails the test rather than the runner's wall time-out.
WATCHDOG_US = 400

# First credit of a station of weight 1 at the default quantum of 4,000 us
CREDIT = 4000 << 8


async def first_deficit(bench, radio, ac, sta, limit=2000):
    """Deficit of the station's first presentation on the ring."""
    for _ in range(limit):
        cand = bench.cand(radio, ac)
        if cand and cand[2] == sta:
            return cand[4]
        await bench.cycles(1)
    bench.fail(f"station {sta} not presented on ring ({radio}, {ac})")
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def join_every_radio(dut):
    """A backlogged station joins and is presented on each radio of its mask."""
    bench = Bench(dut, num_sta=16, seed=31)
    await bench.reset()
    bench.commit(3, enable=1, radios=0b111, weight=1)
    await bench.drain()
    bench.backlog(3, 0, 1)
    await bench.drain()
    for radio in range(N_RADIO):
        if not await bench.wait_presented(radio, 1, 3, 500):
            bench.fail(f"not presented on radio {radio}")
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def busy_keeps_round(dut):
    """A station whose only TID is busy holds the round, so it gets no new
    credit for the time it waited."""
    bench = Bench(dut, num_sta=8, seed=32)
    await bench.reset()
    bench.commit(2, enable=1, radios=0b001, weight=1)
    await bench.drain()
    bench.backlog(2, 0, 1)
    await bench.drain()
    before = await first_deficit(bench, 0, 1, 2)
    assert before == CREDIT, f"first credit {before}"

    bench.set_busy(2, 0, 1)
    await bench.drain()
    await bench.cycles(400)
    bench.set_busy(2, 0, 0)
    await bench.drain()
    after = await first_deficit(bench, 0, 1, 2)
    assert after == before, f"deficit {after} after the busy stretch, {before} before"
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def rejoin_with_one_unit(dut):
    """A station that rejoins in the same round with a deficit of exactly one
    unit counts as live, so the round does not end while it is presented."""
    bench = Bench(dut, num_sta=8, seed=33)
    await bench.reset()
    for sta in (2, 3, 4):
        bench.commit(sta, enable=1, radios=0b001, weight=1)
    await bench.drain()

    # Two members kept busy with credit hold the round open
    for sta in (2, 3):
        bench.backlog(sta, 0, 1)
        await bench.drain()
        assert await first_deficit(bench, 0, 1, sta) == CREDIT
        bench.set_busy(sta, 0, 1)
        await bench.drain()

    # Station 4 takes its credit, leaves, and is corrected to one unit
    bench.backlog(4, 0, 1)
    await bench.drain()
    assert await first_deficit(bench, 0, 1, 4) == CREDIT
    bench.backlog(4, 0, 0)
    await bench.drain()
    await bench.cycles(100)
    bench.correct(0, 1, 4, 1)
    await bench.drain()
    await bench.cycles(50)

    bench.backlog(4, 0, 1)
    await bench.drain()
    deficit = await first_deficit(bench, 0, 1, 4)
    assert deficit == 1, f"rejoined with deficit {deficit}"

    # Station 4 is now the only live member, and a new round would give
    # station 2 credit again. Station 4 goes busy to free the head slot.
    for sta in (2, 3):
        bench.charge(0, 1, sta, -(CREDIT + 1000))
    await bench.drain()
    await bench.cycles(50)
    bench.set_busy(4, 0, 1)
    await bench.drain()
    bench.set_busy(2, 0, 0)
    await bench.drain()
    if await bench.wait_presented(0, 1, 2, 300):
        bench.fail("round ended while a member with one unit of credit was presented")
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def twt_candidate_held(dut):
    """A candidate staged inside a service period stays presented until the
    period ends."""
    bench = Bench(dut, num_sta=8, seed=34)
    await bench.reset()
    bench.now = 1000
    bench.now_step = 4
    bench.commit(5, enable=1, radios=0b001, weight=1, twt_start=1010, twt_duration=100,
                 twt_interval=1000)
    await bench.drain()
    bench.backlog(5, 6, 1)
    await bench.drain()

    assert await bench.wait_presented(0, 3, 5, 600), "not presented in the service period"
    missing = 0
    while bench.now < 1100:
        cand = bench.cand(0, 3)
        if not cand or cand[2] != 5:
            missing += 1
        await bench.cycles(1)
    assert missing == 0, f"candidate missing for {missing} cycles inside the service period"
    await bench.cycles(60)
    assert bench.cand(0, 3) is None, "candidate kept past the service period"
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def repeated_join_throughput(dut):
    """Joins repeated while the first is in flight are dropped, so a queue that
    drains and refills every other cycle leaves the adjustment rate nearly
    whole."""
    bench = Bench(dut, num_sta=512, seed=35)
    await bench.reset()
    bench.commit(1, enable=1, radios=0b001, weight=1)
    await bench.drain()

    # About 1.15 cycles per charge when repeats are dropped, two when issued
    count = 200
    for index in range(count):
        bench.charge(1, 2, 100 + index, -1)
    for _ in range(count):
        bench.backlog(1, 0, 1)
        bench.backlog(1, 0, 0)
    start = bench.cycle
    while bench.charges:
        await bench.cycles(1)
    cycles = bench.cycle - start
    dut._log.info("%d charges taken in %d cycles", count, cycles)
    assert cycles <= count * 3 // 2, f"{count} charges took {cycles} cycles"
    await bench.drain()
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def sweep_within_station_count(dut):
    """The TWT sweep index stays below i_num_sta from reset on. The index is
    read inside the station pipeline, because a sweep out of range shows at
    the ports only as a one-cycle shift of later advances."""
    bench = Bench(dut, num_sta=6, seed=36)

    async def watch():
        while True:
            await FallingEdge(dut.i_clk)
            if int(dut.i_rst_n.value):
                index = int(dut.u_sta.sweep_sta_r.value)
                if index >= bench.num_sta:
                    bench.fail(f"sweep at station {index}, {bench.num_sta} stations")

    cocotb.start_soon(watch())
    await bench.reset()
    await bench.cycles(200)
    bench.check()
