# ============================================================================
# test_aud_atf.py  Ring, credit and withdrawal tests of the scheduler
# ============================================================================

import cocotb

from unit.atf.atf_bench import (
    AC_DEFAULT, PRESENT_CYCLES, WITHDRAW_CYCLES, Bench, Lane, backlog_all)
from unit.atf.atf_model import AIR_FRAC, CURRENT, N_AC, N_RADIO, NEXT, RINGS

BE = 1
VI = 2
RING = (0, BE)

# Simulated-time watchdog of every test, well above its longest run
WATCHDOG_US = 400


def lifetime_cfg(lifetime):
    cfg = [dict(AC_DEFAULT) for _ in range(N_AC)]
    cfg[BE]["lifetime"] = lifetime
    return cfg


async def take_front(bench, radio, ac, sta):
    """Takes a station the ring presents now, and returns its candidate."""
    for slot, cand in enumerate(bench.slots[radio, ac]):
        if cand is not None and cand[0] == sta:
            bench.take(radio, ac, slot)
            await bench.cycles(1)
            return cand
    bench.fail(f"cycle {bench.cycle}: station {sta} not presented on ring ({radio}, {ac}), "
               f"seen {bench.presented(radio, ac)}")
    bench.check()


async def check_held_swap(bench, radio, ac, stimulus):
    """With the current list empty and a station taken, the ring must stay
    live and present nothing for the settle bound."""
    await bench.settle_all()
    ring = bench.model.rings[radio, ac]
    if ring.current or not ring.next or not ring.taken:
        bench.fail(f"setup: model lists {ring.current} {ring.next}, taken {ring.taken}")
    if bench.presented(radio, ac):
        bench.fail(f"cycle {bench.cycle}: ring ({radio}, {ac}) after {stimulus}: "
                   f"expected no candidate while the swap waits for the close, seen "
                   f"{bench.presented(radio, ac)}")
    if not bench.ring_live(radio, ac):
        bench.fail(f"cycle {bench.cycle}: ring ({radio}, {ac}) after {stimulus}: "
                   f"o_ring_live low with the next list {ring.next}")


async def take_close(bench, radio, ac, sta, delta):
    cand = await take_front(bench, radio, ac, sta)
    bench.close(radio, ac, sta, delta)
    await bench.step(f"take and close of station {sta} on ring ({radio}, {ac})")
    return cand


# ============================================================================
# Basic ring operation
# ============================================================================


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def basic(dut):
    """Link on backlog, present, take, close and swap, then nothing servable.
    The swap waits for the close of the last station of a round."""
    bench = Bench(dut, num_sta=16, seed=1)
    await bench.reset()
    bench.set_now(5000)

    # Nothing servable
    await bench.step("reset")
    for sta, weight in ((0, 1), (1, 2), (2, 3), (3, 1)):
        bench.commit(sta, enable=1, radios=0b001, weight=weight)
    await bench.step("commits without backlog")
    if any(bench.presented(*ring) for ring in RINGS) or bench.live:
        bench.fail("candidate or live ring with no backlog")

    # Link on backlog, then the first candidate within a few cycles of the link
    bench.qevt(0, 0, 1)
    await bench.until(lambda: bench.ring_live(*RING), bench.settle, "ring (0, BE) live")
    await bench.until(lambda: bench.front(*RING) == bench.model.front(*RING),
                      PRESENT_CYCLES, "station 0 presented after o_ring_live")
    bench.qevt(1, 3, 1)
    await bench.step("backlog of station 1")
    bench.qevt(2, 0, 1)
    bench.qevt(2, 3, 1)
    await bench.step("backlog of both BE TIDs of station 2")
    bench.qevt(3, 1, 1)
    await bench.step("backlog of station 3 on BK")

    # Take and close through several rounds
    tids = []
    held = 0
    quantum = AC_DEFAULT["quantum"] << AIR_FRAC
    ring = bench.model.rings[RING]
    for step in range(24):
        sta, tid, deficit = bench.presented(*RING)[0]
        if sta == 2:
            tids.append(tid)
        spend = quantum // 2 if step % 3 else deficit + quantum // 4
        await take_front(bench, *RING, sta)
        if not ring.current and ring.next:
            held += 1
            round_ = ring.round
            await check_held_swap(bench, *RING, f"take of station {sta}")
            if ring.round != round_:
                bench.fail(f"model: swap with station {sta} taken")
        bench.close(*RING, sta, -spend)
        await bench.step(f"take and close of station {sta} on ring {RING}")
    if ring.round < 3 or not held:
        bench.fail(f"{ring.round} swaps and {held} held swaps in 24 batches")
    if any(first == second for first, second in zip(tids, tids[1:])):
        bench.fail(f"station 2 TIDs do not alternate: {tids}")

    # Busy on one TID leaves the other
    bench.set_busy(2, 0, 1)
    await bench.step("busy of station 2 TID 0")
    for cand in bench.presented(*RING):
        if cand[0] == 2 and cand[1] != 3:
            bench.fail(f"station 2 presented with busy TID {cand[1]}")
    bench.set_busy(2, 0, 0)
    await bench.step("busy cleared")

    # Backlog gone clears the deficit
    for sta, tid in ((0, 0), (1, 3), (2, 0), (2, 3), (3, 1)):
        bench.qevt(sta, tid, 0)
    await bench.step("backlog gone")
    if any(bench.presented(*ring) for ring in RINGS) or bench.live:
        bench.fail("candidate or live ring after the backlog went")
    bench.qevt(1, 3, 1)
    await bench.step("backlog of station 1 again")
    bench.check()


# ============================================================================
# Credits
# ============================================================================


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def last_of_round_credit(dut):
    """The last station of a round is taken with the next list waiting. The
    swap waits for its close. A close with credit left puts it back in the
    current list of the same round; a close that spends it all swaps the
    lists, with the station credited for the new round."""
    bench = Bench(dut, num_sta=16, seed=2)
    await bench.reset()
    other, last = 4, 7
    bench.commit(other, enable=1, radios=0b001, weight=1)
    bench.commit(last, enable=1, radios=0b001, weight=4)
    await bench.step("commits")
    for sta in (other, last):
        bench.qevt(sta, 0, 1)
        await bench.step(f"backlog of station {sta}")
    ring = bench.model.rings[RING]
    credit = (4 * AC_DEFAULT["quantum"]) << AIR_FRAC

    for remainder in (0, 700 << AIR_FRAC, 0):
        deficit = bench.model.deficit(other, *RING)
        await take_close(bench, *RING, other, -deficit)

        # Last of the round taken, swap held
        round_ = ring.round
        deficit = bench.model.deficit(last, *RING)
        await take_front(bench, *RING, last)
        await check_held_swap(bench, *RING, f"take of station {last}")

        # Credit left, same round
        bench.close(*RING, last, -(deficit - remainder))
        await bench.step(f"close of station {last} with {remainder} left")
        if remainder:
            if ring.round != round_ or bench.model.state(last, *RING) != CURRENT:
                bench.fail(f"model: round {ring.round} from {round_}, station {last} "
                           f"{bench.model.state(last, *RING)} with credit left")
            if bench.front(*RING) != {(last, remainder)}:
                bench.fail(f"cycle {bench.cycle}: expected station {last} with deficit "
                           f"{remainder} in the same round, seen {bench.presented(*RING)}")
            await take_close(bench, *RING, last, -remainder)

        # Spent, so the lists swap with the station credited
        if ring.round != round_ + 1:
            bench.fail(f"model: round {ring.round} after the close, expected {round_ + 1}")
        if bench.model.state(last, *RING) != CURRENT or \
                bench.model.deficit(last, *RING) != credit:
            bench.fail(f"model has station {last} {bench.model.state(last, *RING)} with "
                       f"deficit {bench.model.deficit(last, *RING)}")
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def overspent_after_swap(dut):
    """A station charged more than its deficit and one credit is still at or
    below zero when the swap puts it in the current list. It must be presented
    like the others, and the ring must keep presenting after a take right
    behind the swap."""
    bench = Bench(dut, num_sta=16, seed=16)
    await bench.reset()
    over, spent, late = 2, 9, 13
    for sta in (over, spent, late):
        bench.commit(sta, enable=1, radios=0b001, weight=1)
    await bench.drain_inputs()
    for sta in (over, spent, late):
        bench.qevt(sta, 0, 1)
        await bench.step(f"backlog of station {sta}", [RING])

    # Over-spent by two credits, so still below zero in the next round
    quantum = AC_DEFAULT["quantum"] << AIR_FRAC
    deficit = bench.model.deficit(over, *RING)
    await take_close(bench, *RING, over, -(deficit + 2 * quantum))
    deficit = bench.model.deficit(spent, *RING)
    await take_close(bench, *RING, spent, -deficit)

    # Last of the round closed with nothing left, which swaps the lists
    round_ = bench.model.rings[RING].round
    deficit = bench.model.deficit(late, *RING)
    await take_front(bench, *RING, late)
    bench.close(*RING, late, -deficit)
    await bench.until(lambda: bench.model.rings[RING].round == round_ + 1, 64,
                      "close of the last station")
    dut._log.info(f"after the swap: deficits "
                  f"{ {sta: bench.model.deficit(sta, *RING) for sta in (over, spent, late)} }")

    # Take whatever comes first, in its first cycle
    await bench.until(lambda: bench.presented(*RING), bench.settle, "candidate after the swap")
    first = bench.presented(*RING)[0][0]
    await take_front(bench, *RING, first)
    await bench.step(f"take of station {first} right after the swap", [RING])
    bench.close(*RING, first, 0)
    await bench.step(f"close of station {first}", [RING])
    await bench.drain_rings([RING])
    bench.check()


# Cycles from a close that releases a held swap to the new head presented
CLOSE_SWAP_CYCLES = 12


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def close_releases_swap(dut):
    """The last station of a round is taken with the next list waiting and
    closed with its credit spent. Its close places it and releases the swap,
    and the next list's head must be presented within CLOSE_SWAP_CYCLES of
    the close, whatever the cycle the close comes in."""
    bench = Bench(dut, num_sta=16, seed=5)
    await bench.reset()
    stations = (3, 6)
    await bench.link_in_turn(stations, [RING])

    worst = 0
    for delay in range(8):
        first = bench.presented(*RING)[0][0]
        last = next(sta for sta in stations if sta != first)
        deficit = bench.model.deficit(first, *RING)
        await take_close(bench, *RING, first, -deficit)
        deficit = bench.model.deficit(last, *RING)
        await take_front(bench, *RING, last)
        await check_held_swap(bench, *RING, f"take of station {last}")
        await bench.cycles(delay)

        start = bench.cycle
        bench.close(*RING, last, -deficit)
        await bench.until(lambda: bench.presented(*RING), 4 * CLOSE_SWAP_CYCLES,
                          f"candidate after the close of station {last}")
        worst = max(worst, bench.cycle - start)
        await bench.step(f"close of station {last} after {delay} cycles", [RING])
    dut._log.info(f"close to the next head presented: at most {worst} cycles")
    if worst > CLOSE_SWAP_CYCLES:
        bench.fail(f"next head presented {worst} cycles after the close, bound "
                   f"{CLOSE_SWAP_CYCLES}")
    bench.check()


# A commit reaches the rings one cycle after its handshake, and the failed
# candidate leaves the front in the cycle after that
GONE_CYCLES = 3


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def commit_withdraws_candidate(dut):
    """A presented station committed asleep, disabled or off the radio is
    withdrawn within GONE_CYCLES of the commit, ahead of the ring update of
    its station, so that a lane cannot take it and lose a start on its
    recheck. The other stations stay presented."""
    bench = Bench(dut, num_sta=16, seed=8)
    await bench.reset()
    stations = (2, 5, 11)
    await bench.link_in_turn(stations, [RING])

    worst = 0
    for change in (dict(sleep=1), dict(enable=0), dict(radios=0b010)):
        sta = bench.presented(*RING)[0][0]
        bench.commit(sta, **change)
        start = bench.cycle
        await bench.until(lambda: sta not in [cand[0] for cand in bench.presented(*RING)],
                          bench.settle, f"withdrawal of station {sta} after {change}")
        worst = max(worst, bench.cycle - start)
        await bench.step(f"commit of {change} for station {sta}", [RING])
        bench.commit(sta, enable=1, sleep=0, radios=0b001)
        await bench.step(f"station {sta} servable again", [RING])
    dut._log.info(f"commit to the withdrawal of the candidate: at most {worst} cycles")
    if worst > GONE_CYCLES:
        bench.fail(f"candidate withdrawn {worst} cycles after the commit, bound {GONE_CYCLES}")
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def taken_on_other_radio(dut):
    """A station-TID taken on radio 0 leaves the front of ring (1, BE) in the
    next cycle, and returns there with its deficit once its batch is over."""
    bench = Bench(dut, num_sta=16, seed=6)
    await bench.reset()
    shared, own = 2, 8
    bench.commit(shared, enable=1, radios=0b011, weight=2)
    bench.commit(own, enable=1, radios=0b010, weight=1)
    await bench.step("commits")
    for sta in (shared, own):
        bench.qevt(sta, 0, 1)
        await bench.step(f"backlog of station {sta}")
    other = (1, BE)
    deficit = bench.model.deficit(shared, *other)

    for trial in range(3):
        await take_front(bench, *RING, shared)
        await bench.until(lambda: shared not in [cand[0] for cand in bench.presented(*other)],
                          WITHDRAW_CYCLES + 1, f"withdrawal of station {shared} from ring {other}")
        bench.set_busy(shared, 0, 1)
        await bench.step(f"busy of station {shared}, trial {trial}")
        bench.close(*RING, shared, -(1000 << AIR_FRAC))
        bench.set_busy(shared, 0, 0)
        await bench.step(f"close of station {shared} and busy cleared")
        if bench.model.deficit(shared, *other) != deficit:
            bench.fail(f"model deficit of station {shared} on ring {other} changed from "
                       f"{deficit} to {bench.model.deficit(shared, *other)}")
        if shared not in [cand[0] for cand in bench.presented(*other)]:
            bench.fail(f"cycle {bench.cycle}: station {shared} not presented again on ring "
                       f"{other}, seen {bench.presented(*other)}")
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def two_radio_take(dut):
    """A station in ring (0, BE)'s next list taken on radio 1 returns to that
    next list without a second credit."""
    bench = Bench(dut, num_sta=16, seed=3)
    await bench.reset()
    first, dual = 1, 5
    bench.commit(first, enable=1, radios=0b001, weight=1)
    bench.commit(dual, enable=1, radios=0b011, weight=2)
    await bench.step("commits")
    bench.qevt(first, 0, 1)
    await bench.step("backlog of the first station")
    bench.qevt(dual, 0, 1)
    await bench.step("backlog of the two-radio station")

    # Over-spent on radio 0, so it waits in the next list with one credit
    deficit = bench.model.deficit(dual, *RING)
    await take_close(bench, *RING, dual, -(deficit + (500 << AIR_FRAC)))
    if bench.model.state(dual, *RING) != NEXT:
        bench.fail(f"model has station {dual} {bench.model.state(dual, *RING)}, not next")

    # Taken by radio 1, whose lane holds the TID busy until after the close
    await take_front(bench, 1, BE, dual)
    bench.set_busy(dual, 0, 1)
    await bench.step("take on radio 1 and busy")
    bench.close(1, BE, dual, -(2000 << AIR_FRAC))
    bench.set_busy(dual, 0, 0)
    await bench.step("close on radio 1 and busy cleared")
    if bench.model.state(dual, *RING) != NEXT:
        bench.fail(f"model has station {dual} {bench.model.state(dual, *RING)} after the close")

    # The swap brings it to the front with the deficit of a single credit
    deficit = bench.model.deficit(first, *RING)
    await take_close(bench, *RING, first, -(deficit + (100 << AIR_FRAC)))
    seen = {cand[0]: cand[2] for cand in bench.presented(*RING)}
    if dual not in seen:
        bench.fail(f"station {dual} not presented after the swap, seen {seen}")
    ring = bench.model.rings[RING]
    credits = {round_: count for (sta, round_), count in ring.credits.items() if sta == dual}
    dut._log.info(f"credits of station {dual} by round {credits}, deficit {seen.get(dual)}")
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def correction_any_state(dut):
    """Corrections reach the deficit while the station is taken, asleep or
    out of the mask, and never move it between lists."""
    bench = Bench(dut, num_sta=16, seed=10)
    await bench.reset()
    first, second = 6, 11
    for sta in (first, second):
        bench.commit(sta, enable=1, radios=0b001, weight=2)
        bench.qevt(sta, 3, 1)
        await bench.step(f"station {sta} backlogged")

    # Taken
    await take_front(bench, *RING, first)
    bench.correct(*RING, first, 1234 << AIR_FRAC)
    await bench.step("correction of a taken station")
    bench.close(*RING, first, -(800 << AIR_FRAC))
    await bench.step("close after the correction")

    # In the current list, pushed below zero
    deficit = bench.model.deficit(second, *RING)
    bench.correct(*RING, second, -(deficit + (50 << AIR_FRAC)))
    await bench.step("correction below zero in the current list")

    # Asleep, then out of the mask
    bench.commit(first, sleep=1)
    await bench.step("sleep")
    bench.correct(*RING, first, -(300 << AIR_FRAC))
    await bench.step("correction while asleep")
    bench.commit(first, sleep=0)
    await bench.step("wake")
    bench.commit(first, radios=0b010)
    await bench.step("radio 0 out of the mask")
    bench.correct(*RING, first, 77 << AIR_FRAC)
    bench.commit(first, radios=0b011)
    await bench.step("correction out of the mask, then radio 0 back")
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def tim_bits(dut):
    """TIM bits follow enable, sleep, the radio mask and the backlog, with one
    event per change."""
    bench = Bench(dut, num_sta=16, seed=11)
    await bench.reset()
    sta = 12
    steps = [
        ("enabled, awake", lambda: bench.commit(sta, enable=1, radios=0b101)),
        ("backlog", lambda: bench.qevt(sta, 6, 1)),
        ("asleep", lambda: bench.commit(sta, sleep=1)),
        ("second TID backlogged", lambda: bench.qevt(sta, 1, 1)),
        ("first TID empty", lambda: bench.qevt(sta, 6, 0)),
        ("mask changed", lambda: bench.commit(sta, radios=0b011)),
        ("second TID empty", lambda: bench.qevt(sta, 1, 0)),
        ("backlog while asleep", lambda: bench.qevt(sta, 0, 1)),
        ("awake", lambda: bench.commit(sta, sleep=0)),
        ("asleep again", lambda: bench.commit(sta, sleep=1)),
        ("deleted", lambda: bench.commit(sta, delete=True)),
        ("enabled again", lambda: bench.commit(sta, enable=1)),
    ]
    for name, action in steps:
        events = bench.tim_events
        action()
        await bench.step(name)
        bench.compare_tim()
        dut._log.info(f"{name}: {bench.tim_events - events} TIM events")
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def same_cycle_updates(dut):
    """Takes of one station on three radios in one cycle, then its closes and
    corrections, a close and a correction of one ring in the same cycle."""
    bench = Bench(dut, num_sta=16, seed=14)
    await bench.reset()
    sta, other = 8, 2
    bench.commit(sta, enable=1, radios=0b111, weight=3)
    bench.commit(other, enable=1, radios=0b111, weight=1)
    await bench.drain_inputs()
    bench.qevt(sta, 5, 1)
    bench.qevt(other, 4, 1)
    await bench.step("backlog")

    rings = [(radio, VI) for radio in range(N_RADIO)]
    for radio, ac in rings:
        slot = next(index for index, cand in enumerate(bench.slots[radio, ac])
                    if cand is not None and cand[0] == sta)
        bench.take(radio, ac, slot)
    await bench.cycles(1)
    for index, (radio, ac) in enumerate(rings):
        bench.close(radio, ac, sta, -((1000 + 2000 * index) << AIR_FRAC))
        bench.correct(radio, ac, sta, (300 * index - 200) << AIR_FRAC)
    await bench.step("closes and corrections of the three takes", rings)
    bench.check()


# ============================================================================
# Races
# ============================================================================


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def take_swap_busy_race(dut):
    """Take of the last station of a round while another station is taken, with
    a busy event and the other station's close in the cycles around it. The
    swap waits for both closes."""
    bench = Bench(dut, num_sta=64, seed=4)
    await bench.reset()
    next_sta = 0
    for busy_offset in range(-2, 3):
        for close_offset in (0, 1):
            last, over, spent, held = range(next_sta, next_sta + 4)
            next_sta += 4
            stations = (last, over, spent, held)
            for sta in stations:
                bench.commit(sta, enable=1, radios=0b011, weight=1 + sta % 3)
            await bench.drain_inputs()
            for sta in stations:
                bench.qevt(sta, 0, 1)
                await bench.step(f"backlog of station {sta}", [RING])

            # Current list holds the last station only, in whatever order the
            # ring presents the others
            ring = bench.model.rings[RING]
            for _ in range(3):
                sta = next(cand[0] for cand in bench.presented(*RING) if cand[0] != last)
                if sta == held:
                    await take_front(bench, *RING, held)
                    await bench.step("take of the held station", [RING])
                else:
                    deficit = bench.model.deficit(sta, *RING)
                    await take_close(bench, *RING, sta, -(deficit + (300 << AIR_FRAC)))
            if ring.current != [last] or not ring.next:
                bench.fail(f"setup: model lists {ring.current} {ring.next}")
                bench.check()

            # Race
            # A busy event ahead of the take may already have withdrawn the
            # station, and then no take is made.
            events = {}
            for offset, kind in ((0, "take"), (busy_offset, "busy"), (close_offset, "close")):
                events.setdefault(offset, []).append(kind)
            taken = False
            for offset in range(-2, 3):
                for kind in events.get(offset, []):
                    if kind == "take":
                        slot = next((index for index, cand in enumerate(bench.slots[RING])
                                     if cand is not None and cand[0] == last), None)
                        if slot is None and busy_offset >= 0:
                            bench.fail(f"race {busy_offset} {close_offset}: station {last} "
                                       f"not presented at the take")
                            bench.check()
                        if slot is not None:
                            bench.take(*RING, slot)
                            taken = True
                    elif kind == "busy":
                        bench.set_busy(last, 0, 1)
                    else:
                        bench.close(*RING, held, -(100 << AIR_FRAC))
                await bench.cycles(1)

            # The open fails on busy, so the lane drops the candidate
            if taken:
                bench.close(*RING, last, 0)
            await bench.cycles(8)
            bench.set_busy(last, 0, 0)
            await bench.settle_all()
            await bench.drain_rings([RING, (1, BE)])

            # Leave the rings empty for the next round of the race
            for sta in stations:
                bench.qevt(sta, 0, 0)
            await bench.step("backlog gone", [RING, (1, BE)])
    bench.check()


# ============================================================================
# Head expiry and TWT end
# ============================================================================


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def take_meets_own_job(dut):
    """Takes of a presented station at every cycle offset from an event of its
    own, with the event on either cycle parity, so that some take falls in the
    cycle of the station's ring update. A busy event unlinks the station
    there, and the last offset at which it is still presented is that cycle. A
    backlog on its second TID refreshes its candidate instead. The take must
    hold in both cases, and the ring must match the model after each close."""
    bench = Bench(dut, num_sta=16, seed=21)
    await bench.reset()
    sta = 5
    await bench.link_in_turn((sta,), [RING])

    for event in ("busy", "backlog"):
        for parity in (0, 1):
            last = None
            for offset in range(16):
                if sta not in [cand[0] for cand in bench.presented(*RING)]:
                    bench.fail(f"cycle {bench.cycle}: station {sta} not presented before the "
                               f"{event} event, seen {bench.presented(*RING)}")
                    break
                if bench.cycle % 2 != parity:
                    await bench.cycles(1)
                if event == "busy":
                    bench.set_busy(sta, 0, 1)
                else:
                    bench.qevt(sta, 3, 1)
                await bench.cycles(offset)
                slot = next((index for index, cand in enumerate(bench.slots[RING])
                             if cand is not None and cand[0] == sta), None)
                if slot is not None:
                    bench.take(*RING, slot)
                    last = offset
                    await bench.cycles(1)
                    bench.close(*RING, sta, -(500 << AIR_FRAC))
                if event == "busy":
                    bench.set_busy(sta, 0, 0)
                else:
                    bench.qevt(sta, 3, 0)
                await bench.step(f"{event} of station {sta} on parity {parity}, take "
                                 f"{offset} cycles after", [RING])
                if slot is None:
                    break
            dut._log.info(f"{event} on parity {parity}: last take {last} cycles after the event")
            if event == "busy" and (last is None or last == 15):
                bench.fail(f"station {sta} still presented 15 cycles after its busy event")
            if event == "backlog" and last != 15:
                bench.fail(f"station {sta} withdrawn {last} cycles after its second backlog")
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def head_expiry(dut):
    """A head withheld while presented leaves within one cycle; a head that has
    really expired is posted, a withheld one is not."""
    lifetime = 4
    bench = Bench(dut, num_sta=16, ac_cfg=lifetime_cfg(lifetime), seed=6)
    await bench.reset()
    bench.set_now(10 << 20)
    aged, lossless, fresh, busy_sta = 2, 3, 4, 5
    for sta in (aged, lossless, fresh, busy_sta):
        bench.commit(sta, enable=1, radios=0b001, weight=1)
    await bench.drain_inputs()
    start_tu = bench.tu()
    bench.qevt(aged, 0, 1, ts=start_tu)
    bench.qevt(lossless, 3, 1, ts=start_tu - 40, lossless=1)
    await bench.step("backlog")

    # Time runs until the aged head is withheld
    bench.now_step = 1
    await bench.until(lambda: bench.model.withheld(aged, 0, bench.now),
                      (lifetime + 2) << 10, "head withheld")
    withheld_at = bench.cycle
    await bench.cycles(WITHDRAW_CYCLES + 1)
    if any(cand[0] == aged for cand in bench.presented(*RING)):
        bench.fail(f"station {aged} still presented {bench.cycle - withheld_at} cycles after "
                   f"its head was withheld")
    bench.now_step = 0
    await bench.settle_all()
    posts = len(bench.posts)
    bench.pend(aged)
    await bench.settle_all()
    if len(bench.posts) != posts:
        bench.fail(f"post of a head withheld but not expired: {bench.posts[posts:]}")

    # Really expired
    bench.set_now(bench.now + (128 << 10) // 2)
    while not bench.model.expired(aged, 0, bench.now):
        bench.set_now(bench.now + 256)
        await bench.cycles(1)
    posts = len(bench.posts)
    bench.pend(aged)
    await bench.until(lambda: any(post[1:] == (aged, 0) for post in bench.posts[posts:]),
                      bench.settle, f"post of station {aged} TID 0 after a pend")

    # Queue events with an expired head, busy or not
    bench.set_busy(busy_sta, 4, 1)
    bench.qevt(fresh, 0, 1, ts=start_tu)
    bench.qevt(busy_sta, 4, 1, ts=start_tu)
    posts = len(bench.posts)
    await bench.settle_all()
    posted = {post[1:] for post in bench.posts[posts:]}
    if (fresh, 0) not in posted:
        bench.fail(f"no post of station {fresh} TID 0, whose event had an expired head")
    if (busy_sta, 4) in posted:
        bench.fail(f"post of busy station {busy_sta} TID 4")

    # A new head brings the station back
    bench.qevt(aged, 0, 1, ts=bench.tu())
    await bench.step("new head")
    if not any(cand[0] == aged for cand in bench.presented(*RING)):
        bench.fail(f"station {aged} not presented with a new head")
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def lifetime_commit(dut):
    """A LIFETIME commit that makes presented heads withheld withdraws them in
    the next cycle; the rings then hold only the stations still servable."""
    bench = Bench(dut, num_sta=32, seed=12)
    await bench.reset()
    bench.set_now(40 << 20)
    now_tu = bench.tu()
    for sta in range(24):
        bench.commit(sta, enable=1, radios=0b011, weight=1 + sta % 3)
    await bench.drain_inputs()
    for sta in range(24):
        bench.qevt(sta, 0, 1, ts=now_tu - 9 - sta, lossless=int(sta % 5 == 0))
    await bench.settle_all()
    bench.compare_fronts([RING, (1, BE)], "backlog with old heads")

    before = [cand[0] for ring in (RING, (1, BE)) for cand in bench.presented(*ring)]
    bench.commit_ac(BE, lifetime=8)
    await bench.cycles(WITHDRAW_CYCLES + 1)
    for ring in (RING, (1, BE)):
        for sta, tid, _ in bench.presented(*ring):
            if bench.model.withheld(sta, tid, bench.now):
                bench.fail(f"ring {ring}: station {sta} presented with a withheld head after "
                           f"the LIFETIME commit")
    withheld = [sta for sta in before if sta % 5]
    dut._log.info(f"presented at the commit {before}, withheld by it {withheld}")
    if not withheld:
        bench.fail("no presented candidate was withheld by the LIFETIME commit")
    for sta in range(24):
        bench.pend(sta)
    await bench.settle_all()
    expired = {(sta, 0) for sta in range(24) if bench.model.expired(sta, 0, bench.now)}
    posted = {post[1:] for post in bench.posts}
    if posted != expired:
        bench.fail(f"posts {sorted(posted)}, expired heads {sorted(expired)}")
    dut._log.info(f"{len(posted)} queues posted")
    await bench.drain_rings([RING, (1, BE)])
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def mask_change_while_taken(dut):
    """A station whose radio leaves its mask while taken is not placed again
    on that ring at its close, and keeps its deficit there."""
    bench = Bench(dut, num_sta=16, seed=13)
    await bench.reset()
    sta = 3
    bench.commit(sta, enable=1, radios=0b001, weight=2)
    bench.qevt(sta, 0, 1)
    await bench.step("backlog")
    await take_front(bench, *RING, sta)
    bench.commit(sta, radios=0b110)
    await bench.step("radio 0 removed while taken")
    bench.close(*RING, sta, -(1000 << AIR_FRAC))
    await bench.step("close on the removed radio")
    bench.commit(sta, radios=0b111)
    await bench.step("radio 0 back")
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def twt_end(dut):
    """Candidates leave within one cycle of the lead point before their TWT
    period ends, come back in the next period, and a period shorter than the
    lead time is never served."""
    bench = Bench(dut, num_sta=16, seed=7)
    await bench.reset()
    start = 1 << 20
    bench.set_now(start - 100)
    duration, interval = 300, 1000
    for sta in range(4):
        bench.commit(sta, enable=1, radios=0b111, weight=2, twt_start=start + 50 * sta,
                     twt_duration=duration, twt_interval=interval)

    # A period shorter than the lead time is never servable
    bench.commit(4, enable=1, radios=0b111, weight=2, twt_start=start, twt_duration=60,
                 twt_interval=200)
    await bench.drain_inputs()
    for sta in range(5):
        bench.qevt(sta, 4, 1)
    await bench.drain_inputs()

    # Past the first period, the starts are in the past and must be advanced
    bench.now_step = 2
    served = set()
    for _ in range(20_000):
        await bench.cycles(1)
        for radio, ac in RINGS:
            for sta, _, _ in bench.presented(radio, ac):
                served.add((sta, (bench.now - start - 50 * sta) // interval))
    if any(sta == 4 for sta, _ in served):
        bench.fail("station 4, whose period is shorter than the lead time, was presented")
    periods = len({period for sta, period in served if sta < 4})
    dut._log.info(f"{len(served)} station periods served, {periods} periods")
    if periods < 8:
        bench.fail(f"stations served in {periods} periods of about 10")

    # A far jump leaves many intervals to skip
    bench.now_step = 0
    bench.set_now(start + 1000 * interval + 10)
    await bench.settle_all(extra=4 * bench.num_sta)
    servable = {ring: bench.model.servable_set(*ring) for ring in RINGS}
    dut._log.info(f"servable after the jump {servable[0, VI]}")
    await bench.drain_rings()
    bench.check()


# ============================================================================
# Deficit bound
# ============================================================================


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def deficit_bound(dut):
    """Corrections and closes far beyond the bound saturate, also under load."""
    bench = Bench(dut, num_sta=16, seed=8)
    await bench.reset()
    for sta in range(3):
        bench.commit(sta, enable=1, radios=0b001, weight=2 + sta)
    await bench.drain_inputs()
    for sta in range(3):
        bench.qevt(sta, 0, 1)
        await bench.step(f"backlog of station {sta}", [RING])

    # Far positive correction of a presented station
    bench.correct(*RING, 0, (1 << 31) - 1)
    await bench.step("correction of +2^31 - 1", [RING])
    bench.correct(*RING, 0, -(1 << 31))
    await bench.step("correction of -2^31", [RING])
    bench.correct(*RING, 0, 1 << 30)
    await bench.step("correction of +2^30", [RING])

    # Far negative close
    await take_close(bench, *RING, 0, -(1 << 31))
    for sta in (1, 2):
        if bench.model.state(sta, *RING) == CURRENT:
            await take_close(bench, *RING, sta, -(1 << 30))
    await bench.step("closes", [RING])

    # Random traffic with corrections of either sign; the monitor checks
    # every presented deficit against the bound
    mpdu = {sta: 4000 << AIR_FRAC for sta in range(3)}
    lane = Lane(bench, 0, [BE], mpdu, hold=3)
    for _ in range(400):
        sta = bench.rng.randrange(3)
        bench.correct(*RING, sta, bench.rng.choice((1, -1)) * bench.rng.randrange(1 << 31))
        await bench.cycles(bench.rng.randrange(1, 8))
    lane.enabled = False
    await bench.until(lambda: not lane.busy_held(), 200, "lane idle")
    dut._log.info(f"{lane.batches} batches")
    bench.check()


# ============================================================================
# Reset
# ============================================================================


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_mid_traffic(dut):
    """Reset in the middle of traffic, then a commit and a queue event in the
    first cycle after o_init_done."""
    bench = Bench(dut, num_sta=64, seed=9)
    await bench.reset()
    bench.set_now(777_000)
    bench.now_step = 3
    rng = bench.rng
    for sta in range(48):
        bench.commit(sta, enable=1, radios=rng.randrange(1, 8), weight=rng.randrange(1, 5),
                     sleep=int(rng.random() < 0.2))
    await bench.drain_inputs()
    backlog_all(bench, range(48), range(N_AC), both=True)
    mpdu = {sta: rng.randrange(200, 3000) << AIR_FRAC for sta in range(48)}
    lanes = [Lane(bench, radio, range(N_AC), mpdu, hold=5, outstanding=2, use_busy=True)
             for radio in range(N_RADIO)]
    await bench.cycles(1500 + rng.randrange(100))
    busy_queue = bool(bench.closes or bench.busies)

    for lane in lanes:
        lane.enabled = False
    await bench.reset()
    sta = 9
    bench.commit(sta, enable=1, radios=0b100, weight=3)
    bench.qevt(sta, 5, 1)
    await bench.step("reset, then a commit and a queue event in the first cycle")
    if bench.tim_events:
        bench.fail(f"{bench.tim_events} TIM events after reset")
    dut._log.info(f"reset with close or busy events pending: {busy_queue}")
    bench.check()
