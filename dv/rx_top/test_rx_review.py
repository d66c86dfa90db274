# ============================================================================
# test_rx_review.py  Directed tests of the receive engine review findings
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from rx_model.records import (ANS_NO_CONTEXT, DEFRAG_ERROR, DELIVERED, DUPLICATE, INVALID,
                              N_RADIO, PAGES, RESERVE_MAX, SLOTS, SN_MOD, WIN_SIZE, sn_add)
from rx_tb import regs
from rx_tb.env import HEADER_LIMIT, IN_ORDER_LIMIT, RxEnv
from rx_tb.radio import Group, HoldTracker, Originator, Radio
from rx_top.test_rx_targets import (TO_TICK_DIV, Background, QueryTimes, TickClock,
                                    answer_timing, count_between, finish_radios, holding_at,
                                    no_space_check, radio_answers, throughput_traffic,
                                    throughput_window)

# One test list entry per finding selects its test with +review=NAME
SELECTED = cocotb.plusargs.get("review")


def review(name):
    return cocotb.test(skip=SELECTED not in (None, name))


async def expect_register(env, address, value):
    seen, _ = await env.apb_read(address)
    assert seen == value, f"{regs.name(address)} reads {seen}, expected {value}"


async def send_in_order(env, radio, records):
    """Queue the records on one radio and wait for the last handshake."""
    pending = [env.send_nowait(radio, record) for record in records]
    if pending:
        await pending[-1].done.wait()


def left(env, records):
    return [record for record in records if env.status(record) is not None]


# ============================================================================
# RX-01 Window move onto released positions, two releases on one page
# ============================================================================

RX01_MOVES      = 12
RX01_PAGE_CASES = 64
RX01_FILL       = 253      # sessions of 16 pages each, 48 pages short of the total


@review("rx01")
async def rx01_released_positions(dut):
    """Moves at 1,024 onto released positions under backpressure, two releases on one page."""
    env = RxEnv(dut, watchdog_cycles=400000)
    await env.start()
    stations = 2 + RX01_PAGE_CASES + RX01_FILL
    await env.configure(stations, range(stations))
    tracker = HoldTracker()

    # Window of 1,024 across the wrap
    start = 4000
    await env.agr_add(1, 0, 3, start)
    tracker.add(1, 0, 1024, start)
    records = [env.mpdu(1, 0, sn_add(start, offset)) for offset in range(1, 700)
               if offset % 9]
    await send_in_order(env, 0, records)
    for record in records:
        tracker.record(record)

    # Moves onto released positions
    env.host_ready_prob = 0.1
    movers = []
    for _ in range(RX01_MOVES):
        window = tracker.start_of(1, 0)
        held = sorted(tracker.held_of(1, 0), key=lambda sn: (sn - window) % SN_MOD)
        released = held[env.rng.randrange(min(40, len(held)))]
        record = env.mpdu(1, 0, sn_add(released, 1024))
        await env.send(0, record)
        tracker.record(record)
        movers.append(record)
        await env.cycles(env.rng.randint(1, 30))

    env.host_ready_prob = 1.0
    await env.settle(1000)

    # Two releases on one page
    page_sessions = []
    for index in range(RX01_PAGE_CASES):
        sta = 2 + index
        base = 64 * env.rng.randrange(SN_MOD // 64) + index
        await env.agr_add(sta, 1, 0, base)
        page_sessions.append((sta, base))
    for sta, base in page_sessions:
        await send_in_order(env, sta % N_RADIO, [env.mpdu(sta, 1, sn_add(base, offset))
                                                 for offset in (1, 2, 4, 5)])
    env.host_stall(True)
    pending = []
    for sta, base in page_sessions:
        if sta % 2:
            first, second = env.mpdu(sta, 1, base), env.mpdu(sta, 1, sn_add(base, 3))
        else:
            first, second = env.bar(sta, 1, sn_add(base, 3)), env.bar(sta, 1, sn_add(base, 6))
        # Hold on the emptied page
        again = env.mpdu(sta, 1, sn_add(base, 8))
        pending += [env.send_nowait(sta % N_RADIO, record) for record in (first, second, again)]
    await env.wait_cycles(3000)
    env.host_stall(False)
    env.host_ready_prob = 0.3
    for item in pending:
        await item.done.wait()
    env.host_ready_prob = 1.0

    # Exact counts when empty
    await env.agr_del(1, 0)
    for sta, base in page_sessions:
        await env.send(sta % N_RADIO, env.bar(sta, 1, sn_add(base, 9)))
    await env.drain(100000)
    await env.wait_cycles(100)
    await expect_register(env, regs.SLOTS_USED, 0)
    await expect_register(env, regs.PAGES_USED, 0)

    # Frames 64 apart never share a page, whatever the pages' alignment.
    fill = []
    for index in range(RX01_FILL):
        sta = 2 + RX01_PAGE_CASES + index
        base = env.rng.randrange(SN_MOD)
        await env.agr_add(sta, 2, 3, base)
        fill.append((sta, base))
    for sta, base in fill:
        for page in range(16):
            env.send_nowait(sta % N_RADIO, env.mpdu(sta, 2, sn_add(base, 1 + 64 * page)))
    await env.settle(200)
    count = 16 * RX01_FILL
    await expect_register(env, regs.PAGES_USED, count)
    await expect_register(env, regs.SLOTS_USED, count)
    no_space, irq = await no_space_check(env)
    assert not no_space and not irq, f"NO_SPACE with {count} pages in use"
    for sta, _ in fill:
        await env.agr_del(sta, 2)
    await env.drain(100000)
    await env.wait_cycles(100)
    await expect_register(env, regs.PAGES_USED, 0)

    moved = [record for record in movers if env.status(record) != DELIVERED]
    assert not moved, f"moving frames left with other statuses: {moved[:2]}"


# ============================================================================
# RX-02 Hold counts of the throughput setting and the full slot count
# ============================================================================

RX02_WINDOW   = 10000
RX02_SESSIONS = 32
RX02_HELD     = 1022


@review("rx02")
async def rx02_hold_counts(dut):
    """Throughput traffic holds without NO_SPACE, peaks cover the held frames, 32,704 held."""
    env = RxEnv(dut, watchdog_cycles=600000)
    await env.start()
    radios, tracker = await throughput_traffic(env)
    await throughput_window(env, radios, tracker, RX02_WINDOW)
    await finish_radios(radios)
    await env.drain(200000)
    slots_peak, _ = await env.apb_read(regs.SLOTS_PEAK)
    pages_peak, _ = await env.apb_read(regs.PAGES_PEAK)
    env.log.info("throughput traffic: SLOTS_PEAK %d, PAGES_PEAK %d, held at most %d on at least"
                 " %d pages", slots_peak, pages_peak, tracker.peak, tracker.pages_peak)
    assert tracker.peak <= slots_peak < SLOTS - RESERVE_MAX, \
        f"SLOTS_PEAK {slots_peak} with {tracker.peak} frames held"
    assert tracker.pages_peak <= pages_peak < PAGES - RESERVE_MAX, \
        f"PAGES_PEAK {pages_peak} with frames held on at least {tracker.pages_peak} pages"

    # All slots but 64 held
    sessions = []
    for sta in range(RX02_SESSIONS):
        tid, base = (sta + 4) % 8, env.rng.randrange(SN_MOD)
        await env.agr_add(sta, tid, 3, base)
        sessions.append((sta, tid, base))
    for sta, tid, base in sessions:
        for offset in range(1, RX02_HELD + 1):
            env.send_nowait(sta % N_RADIO, env.mpdu(sta, tid, sn_add(base, offset)))
    await env.settle(200)
    held = RX02_SESSIONS * RX02_HELD
    await expect_register(env, regs.SLOTS_USED, held)
    pages, _ = await env.apb_read(regs.PAGES_USED)
    assert 16 * RX02_SESSIONS <= pages <= 17 * RX02_SESSIONS, f"PAGES_USED {pages}"
    no_space, irq = await no_space_check(env)
    assert not no_space and not irq, f"{no_space} NO_SPACE descriptors, IRQ_STATUS bit {irq}"
    for sta, tid, _ in sessions:
        await env.agr_del(sta, tid)
    await env.drain(200000)
    await env.wait_cycles(100)
    await expect_register(env, regs.SLOTS_USED, 0)


# ============================================================================
# RX-03 In-order latency behind releases of other sessions
# ============================================================================

RX03_PROBES = 300


@review("rx03")
async def rx03_latency_behind_releases(dut):
    """MPDUs at their window start leave within 32 cycles of a run and a move of 1,024."""
    env = RxEnv(dut, watchdog_cycles=200000)
    await env.start()
    await env.configure(10, range(10))
    env.latency_check = False
    env.host_ready_prob = 1.0
    tracker = HoldTracker()
    backgrounds = []
    for sta in (0, 1):
        base = env.rng.randrange(SN_MOD)
        await env.agr_add(sta, 0, 3, base)
        tracker.add(sta, 0, 1024, base)
        backgrounds.append(Background(env, sta, [sta], tracker))
    probes = []
    for sta in range(2, 10):
        ssn = env.rng.randrange(SN_MOD)
        if sta < 6:
            await env.agr_add(sta, 0, 0, ssn)
        probes.append([sta, ssn, int(sta < 8)])

    # Run and move, probes at once
    probe_records = []
    for turn in range(2):
        fills = [cocotb.start_soon(background.fill(background.stations[0]))
                 for background in backgrounds]
        for task in fills:
            await task
        for index, background in enumerate(backgrounds):
            cocotb.start_soon(background.release(background.stations[0],
                                                 move=(index + turn) % 2 == 1))
        for index in range(RX03_PROBES):
            probe = probes[index % len(probes)]
            record = env.mpdu(probe[0], 0, probe[1], qos=probe[2])
            probe[1] = sn_add(probe[1], 1)
            probe_records.append(record)
            await env.send(2, record)
            await env.cycles(env.rng.randint(1, 6))
        await env.settle(2000)
    for sta in (0, 1):
        await env.agr_del(sta, 0)
    await env.drain(50000)

    out = sorted(env.latencies[addr][1] for background in backgrounds
                 for addr in background.addresses)
    rows = []
    for record in probe_records:
        handshake, delivered = env.latencies[record.addr]
        rows.append((delivered - handshake, count_between(out, handshake, delivered + 1)))
    worst = max(latency for latency, _ in rows)
    contended = sum(1 for _, count in rows if count)
    checked = [(record.addr, latency) for record, (latency, _) in zip(probe_records, rows)
               if record.addr in env.backlogs]
    behind = sum(1 for addr, latency in checked if latency > IN_ORDER_LIMIT + env.allowances[addr])
    env.log.info("RX-03: %d probes, worst %d cycles, %d met a release, %d of %d later than 32"
                 " cycles plus the descriptors due ahead of them", len(rows), worst, contended,
                 behind, len(checked))
    over = [latency for latency, _ in rows if latency > IN_ORDER_LIMIT]
    assert not over, f"{len(over)} in-order MPDUs later than 32 cycles, worst {worst}"
    assert contended >= len(rows) // 2, f"only {contended} of {len(rows)} probes met a release"


# ============================================================================
# RX-04 Answers while the delivery port stalls
# ============================================================================

RX04_LEAD   = 2000
RX04_STALL  = 10000
RX04_ROUNDS = 8


async def query_round(env, radio, sessions, answers):
    for sta, tid in sessions:
        for size in range(4):
            answers.append((radio, sta, tid, size, await env.query(radio, sta, tid, size)))


@review("rx04")
async def rx04_answers_while_stalled(dut):
    """Queries on all three radios at once, every size, delivery port stalled 10,000 cycles."""
    env = RxEnv(dut, watchdog_cycles=200000)
    await env.start()
    await env.configure(18, range(18))
    times = QueryTimes(env)
    groups = [[] for _ in range(N_RADIO)]
    for sta in range(12):
        ssn = env.rng.randrange(SN_MOD)
        await env.agr_add(sta, sta % 8, sta % 4, ssn)
        groups[sta // 4].append(Originator(sta, sta % 8, sta % 4, ssn))

    # Traffic without agreements
    for radio in range(N_RADIO):
        groups[radio].append(Originator(12 + 2 * radio, 5, ssn=env.rng.randrange(SN_MOD)))
        groups[radio].append(Originator(13 + 2 * radio, 0, ssn=env.rng.randrange(SN_MOD), qos=0,
                                        mgmt=1))
    radios = [Radio(env, index, Group(env.rng, groups[index], len(groups[index]),
                                      visit=(10 ** 6, 10 ** 6)),
                    duplicate=0.02, bar=0.02, wait_handover=False, fifo=256)
              for index in range(N_RADIO)]

    env.host_ready_prob = 1.0
    for radio in radios:
        radio.start()
    await env.wait_cycles(RX04_LEAD)
    env.host_stall(True)
    stall_start = env.cycle
    answers = []
    step = RX04_STALL // RX04_ROUNDS
    for _ in range(RX04_ROUNDS):
        await env.wait_cycles(step - 200)
        # Station 8 has no context on radio 0, nor station 0 on radios 1 and 2
        rounds = [cocotb.start_soon(query_round(
            env, radio.index,
            [(o.sta, o.tid) for o in radio.group.active if o.agreement]
            + [(8 * (radio.index == 0), 0)],
            answers)) for radio in radios]
        for task in rounds:
            await task
    stalled_until = env.cycle
    env.host_stall(False)
    await finish_radios(radios)
    await env.drain(200000)

    rows = answer_timing(answers + radio_answers(radios), times)
    worst = max(row[4] for row in rows)
    no_context = sum(1 for row in rows if row[6] == ANS_NO_CONTEXT)
    env.log.info("RX-04: %d answers from cycle %d to %d, worst header %d cycles, %d without"
                 " a context", len(rows), stall_start, stalled_until, worst, no_context)
    late = [row for row in rows if row[4] > HEADER_LIMIT]
    uneven = [row for row in rows if any(gap != 1 for gap in row[5])]
    answered = {(row[0], row[1], row[2]) for row in rows
                if row[6] != ANS_NO_CONTEXT and stall_start <= row[3] < stalled_until}
    missing = [(radio, sta, size) for radio in range(N_RADIO) for sta in range(4 * radio,
               4 * radio + 4) for size in range(4) if (radio, sta, size) not in answered]
    assert not late, f"{len(late)} headers later than 64 cycles, first {late[0][:5]}"
    assert not uneven, f"{len(uneven)} answers with gaps between beats, first {uneven[0]}"
    assert no_context, "no query found a session without a context"
    assert not missing, f"(radio, station, size) without an answer in the stall: {missing[:6]}"


# ============================================================================
# RX-05 Window move with a frame held at the top of the new window
# ============================================================================

RX05_CASES = [(3, 4000, 0.2), (3, 100, 1.0), (3, 2548, 1.0), (2, 3700, 1.0), (1, 4000, 0.5)]


@review("rx05")
async def rx05_move_keeps_top(dut):
    """Moves release only the frames before the new start, the top frame stays held."""
    env = RxEnv(dut, watchdog_cycles=200000)
    await env.start()
    await env.configure(len(RX05_CASES) + 1, range(len(RX05_CASES) + 1))
    for index, (code, base, ready) in enumerate(RX05_CASES):
        sta = index + 1
        window = WIN_SIZE[code]
        await env.agr_add(sta, 0, code, base)
        env.host_ready_prob = ready
        before = [env.mpdu(sta, 0, sn_add(base, offset)) for offset in range(1, 7)]
        kept = [env.mpdu(sta, 0, sn_add(base, offset)) for offset in range(8, 41)]
        top = env.mpdu(sta, 0, sn_add(base, window - 4))
        await send_in_order(env, 0, before + kept + [top])

        # Mover on a released position
        mover = env.mpdu(sta, 0, sn_add(base, window + 6))
        await env.send(0, mover)
        await env.wait_cycles(600)
        env.host_ready_prob = 1.0
        await env.wait_cycles(600)
        early = left(env, kept + [top, mover])
        assert not early, f"window {window} at {base}: frames left at the move: " \
                          f"{[record.sn for record in early]}"
        missing = [record.sn for record in before if env.status(record) != DELIVERED]
        assert not missing, f"window {window} at {base}: {missing} not released by the move"

        # Kept run, then top frame and mover
        await env.send(0, env.mpdu(sta, 0, sn_add(base, 7)))
        await env.wait_cycles(200)
        early = left(env, [top, mover])
        assert not early, f"window {window} at {base}: top frame or mover left with the run"
        await env.send(0, env.bar(sta, 0, sn_add(base, window + 7)))
        await env.drain(20000)
        first, second = env.latencies[top.addr][1], env.latencies[mover.addr][1]
        assert first < second, f"window {window} at {base}: mover left before the top frame"


# ============================================================================
# RX-06 Resent fragment under an agreement
# ============================================================================


@review("rx06")
async def rx06_resent_fragment(dut):
    """A retried copy of the last fragment leaves as a duplicate, and the MSDU once."""
    env = RxEnv(dut, watchdog_cycles=100000)
    await env.start()
    await env.configure(8, range(8))
    expect = []

    # Windows of 64 and 1,024, no agreement
    for sta, code, agreement in ((1, 0, True), (2, 3, True), (3, 0, False)):
        tid, radio = sta, sta % N_RADIO
        base = env.rng.randrange(SN_MOD)
        if agreement:
            await env.agr_add(sta, tid, code, base)

        # At the window start
        parts = env.fragments(sta, tid, base, 3)
        copy = parts[1].copy(addr=env.new_addr(), retry=1)
        await send_in_order(env, radio, [parts[0], parts[1], copy, parts[2]])
        expect += [(part, DELIVERED) for part in parts] + [(copy, DUPLICATE)]

        # Ahead of the window start
        ahead = sn_add(base, 2)
        parts = env.fragments(sta, tid, ahead, 3)
        copy = parts[1].copy(addr=env.new_addr(), retry=1)
        await send_in_order(env, radio, [parts[0], parts[1], copy, parts[2]])
        await env.wait_cycles(100)
        if agreement:
            early = left(env, parts)
            assert not early, f"session {sta}: fragments ahead of the window left early"
        gap = env.mpdu(sta, tid, sn_add(base, 1))
        await env.send(radio, gap)
        expect += [(part, DELIVERED) for part in parts] + [(copy, DUPLICATE), (gap, DELIVERED)]

        # Retried copy of fragment 0
        sn = sn_add(base, 3)
        parts = env.fragments(sta, tid, sn, 2)
        copy = parts[0].copy(addr=env.new_addr(), retry=1)
        await send_in_order(env, radio, [parts[0], copy, parts[1]])
        expect += [(part, DELIVERED) for part in parts] + [(copy, DUPLICATE)]

        # Copy without the retry bit
        sn = sn_add(base, 4)
        parts = env.fragments(sta, tid, sn, 3)
        copy = parts[1].copy(addr=env.new_addr())
        await send_in_order(env, radio, [parts[0], parts[1], copy, parts[2]])
        expect += [(parts[0], DEFRAG_ERROR), (parts[1], DEFRAG_ERROR), (copy, DEFRAG_ERROR),
                   (parts[2], DEFRAG_ERROR)]
        if agreement:
            answer = await env.query(radio, sta, tid, code)
            assert answer.bit(gap.sn) and not answer.bit(ahead), \
                f"session {sta}: scoreboard marked by a fragment or missing the frame"
    await env.drain(20000)
    env.expect(expect)


# ============================================================================
# RX-07 Reset with state held, then traffic before any agreement
# ============================================================================


async def first_cycle_read(env, address):
    """Release reset with an APB read already in its setup phase, and return its data."""
    dut = env.dut
    async with env.apb_lock:
        await env.release(wait_init=False)
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        dut.apb_paddr.value = address
        await RisingEdge(dut.clk)
        dut.apb_penable.value = 1
        for _ in range(64):
            await FallingEdge(dut.clk)
            if int(dut.apb_pready.value):
                break
        assert int(dut.apb_pready.value), "first APB access after reset not answered"
        data, error = int(dut.apb_prdata.value), int(dut.apb_pslverr.value)
        await RisingEdge(dut.clk)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
    return data, error


@review("rx07")
async def rx07_reset_with_state(dut):
    """Reset with frames held, fragments collected and descriptors queued, nothing stale."""
    env = RxEnv(dut, watchdog_cycles=100000)
    await env.start()
    await env.configure(16, [5, 6])
    await env.agr_add(5, 2, 1, 1000)
    await send_in_order(env, 0, [env.mpdu(5, 2, sn) for sn in range(1001, 1011)])
    await send_in_order(env, 1, env.fragments(5, 3, 300, 3)[:2])
    await send_in_order(env, 1, env.fragments(5, 0, 40, 2, qos=0)[:1])
    cached = env.mpdu(6, 0, 77)
    await env.send(2, cached)
    await env.settle(200)
    env.host_stall(True)
    await send_in_order(env, 2, [env.mpdu(6, 1, sn) for sn in range(10, 20)])
    await env.wait_cycles(50)

    # Reset, access in the first cycle
    await env.reset(release=False)
    env.host_stall(False)
    offered = env.send_nowait(0, env.mpdu(5, 2, 1000))
    data, error = await first_cycle_read(env, regs.VERSION)
    assert (data, error) == (regs.VERSION_VALUE, 0), \
        f"first read after reset gave {data:#x}, PSLVERR {error}"
    await env.apb_write(regs.CMD, regs.OP_ADD, expect=True)
    await env.apb_write(regs.CNT_SEL, 0, expect=True)
    await env.wait_init()
    await offered.done.wait()
    await env.drain(5000)
    assert env.status(offered.record) == INVALID, "record offered at reset not INVALID"
    for address in (regs.SLOTS_USED, regs.PAGES_USED, regs.NUM_STA):
        await expect_register(env, address, 0)

    # Traffic before any agreement
    await env.configure(16, [5, 6])
    gap = env.mpdu(5, 2, 1000)
    handshake = await env.send(0, gap)
    fragment = env.mpdu(5, 3, 300, fn=1, more=1)
    retried = cached.copy(addr=env.new_addr(), retry=1)
    await env.send(1, fragment)
    await env.send(2, retried)
    answer = await env.query(0, 5, 2, 1)
    await env.drain(5000)
    latency = env.latencies[gap.addr][1] - handshake
    assert latency <= IN_ORDER_LIMIT, f"frame after reset left {latency} cycles after handshake"
    env.expect([(gap, DELIVERED), (fragment, DEFRAG_ERROR), (retried, DELIVERED)])
    assert answer.status == ANS_NO_CONTEXT, "scoreboard context survived the reset"

    # New agreement starts empty
    await env.agr_add(5, 2, 1, 1001)
    await env.send(0, env.mpdu(5, 2, 1003))
    await env.wait_cycles(100)
    await expect_register(env, regs.SLOTS_USED, 1)
    await expect_register(env, regs.PAGES_USED, 1)
    await env.send(0, env.bar(5, 2, 1004))
    await env.drain(5000)


# ============================================================================
# RX-08 Two gaps of different ages
# ============================================================================

RX08_TIMEOUT = 400
RX08_CASES   = [(0, 0.9, 1.5), (3, 0.5, 1.2), (1, 0.9, None), (2, 0.5, None), (3, 0.95, 1.9)]


@review("rx08")
async def rx08_two_gap_ages(dut):
    """First gap skipped at its timeout, the second timed from its own first frame."""
    env = RxEnv(dut, watchdog_cycles=200000)
    await env.start()
    count = len(RX08_CASES)
    await env.configure(count, range(count), tick_div=TO_TICK_DIV, reo_timeout=RX08_TIMEOUT)
    env.host_ready_prob = 1.0
    clock = TickClock(TO_TICK_DIV)
    await clock.measure(env)
    period = RX08_TIMEOUT * TO_TICK_DIV

    sessions = []
    for sta, (code, age, retry_at) in enumerate(RX08_CASES):
        base = env.rng.randrange(SN_MOD)
        await env.agr_add(sta, 0, code, base)
        sessions.append((sta, base, age, retry_at))

    async def run(sta, base, age, retry_at):
        radio = sta % N_RADIO
        origin = env.cycle
        first = env.mpdu(sta, 0, sn_add(base, 1))
        await env.send(radio, first)
        await env.cycles(int(age * period))
        second = env.mpdu(sta, 0, sn_add(base, 3))
        await env.send(radio, second)
        retry = None
        if retry_at is not None:
            await env.cycles(max(0, origin + int(retry_at * period) - env.cycle))
            retry = env.mpdu(sta, 0, sn_add(base, 2), retry=1)
            await env.send(radio, retry)
        return first, second, retry

    tasks = [cocotb.start_soon(run(*session)) for session in sessions]
    results = [await task for task in tasks]
    await env.drain(4 * period)

    margin = clock.uncertainty
    records_by_session = {sta: [record for record in result if record is not None]
                          for sta, result in enumerate(results)}

    def bound(record):
        """(seen, earliest, latest) of the skip seen as this frame's delivery."""
        handshake, skipped = env.latencies[record.addr]
        expiry = clock.cycle_of(handshake, RX08_TIMEOUT)
        holding = holding_at(env, records_by_session, expiry)
        deadline = clock.cycle_of(handshake, RX08_TIMEOUT + 1) + 4 * holding + 64
        return skipped, expiry - margin, deadline + margin

    for (sta, base, age, retry_at), (first, second, retry) in zip(sessions, results):
        where = f"session {sta} (gap ages 0 and {age} of the timeout)"
        skipped, earliest, latest = bound(first)
        assert earliest <= skipped <= latest, \
            f"{where}: first gap skipped at {skipped}, bound {earliest} to {latest}"
        assert env.results[first.addr].skip == 1, f"{where}: SKIP of the first frame"
        if retry is not None:
            assert env.status(retry) == DELIVERED, \
                f"{where}: retry of the second gap left as {env.status(retry)}"
            assert env.results[second.addr].skip == 0, f"{where}: second gap skipped"
            assert env.latencies[second.addr][1] > env.latencies[retry.addr][1]
        else:
            skipped, earliest, latest = bound(second)
            assert earliest <= skipped <= latest, \
                f"{where}: second gap skipped at {skipped}, bound {earliest} to {latest}"
            assert env.results[second.addr].skip == 1, f"{where}: SKIP of the second frame"
