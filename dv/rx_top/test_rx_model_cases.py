# ============================================================================
# test_rx_model_cases.py  Directed tests of the session model findings
# ============================================================================

import cocotb

from rx_model.records import (DELIVERED, NO_SPACE, OLD, PAGE_SNS, PAGES, RESERVE_MAX,
                              STATUS_NAME, Delivery, sn_add)
from rx_tb import regs
from rx_tb.env import RxEnv

# +model=NAME runs one case, and without it every case runs
SELECTED = cocotb.plusargs.get("model")

STA     = 1
SETTLE  = 128
LATER   = 200      # cycles between the first frame and the frames after it

# Reorder timeout of 400 cycles
TICK_DIV = 4
REO      = 100

# Timeout sweep with one session holding frames, and the way to the delivery port
SWEEP_LIMIT  = 4 + 64
OUTPUT_SLACK = 64

# Filler sessions of move_no_space, one frame per page
FILL_STATIONS = range(2, 34)
FILL_CODE     = 3
FILL_FRAMES   = 16


def model_case(function):
    return cocotb.test(skip=SELECTED not in (None, function.__name__))(function)


# ============================================================================
# Environment and checks
# ============================================================================


class CaseEnv(RxEnv):
    """Keeps every descriptor in the order it left, repeats included."""

    def __init__(self, dut, **options):
        super().__init__(dut, **options)
        self.order = []

    def delivery_seen(self, word, last, cycle):
        if not self.stale(cycle):
            self.order.append(Delivery.unpack(word))
        super().delivery_seen(word, last, cycle)


async def start(dut, num_sta=8, tick_div=480, reo_timeout=0, watchdog=30000):
    env = CaseEnv(dut, watchdog_cycles=watchdog)
    await env.start()
    await env.configure(num_sta=num_sta, stations=range(1, num_sta), tick_div=tick_div,
                        reo_timeout=reo_timeout)
    return env


def out(sn, skip=0, status=DELIVERED):
    return sn, skip, STATUS_NAME[status]


def left(env, records):
    addresses = {record.addr for record in records}
    return [out(seen.sn, seen.skip, seen.status) for seen in env.order
            if seen.addr in addresses]


def expect_left(env, records, expected, where):
    seen = left(env, records)
    assert seen == expected, f"{where}: left (sn, skip, status) {seen}, expected {expected}"


async def expect_used(env, slots, pages, where):
    # Poll, because a delivered descriptor may hold its slot for a few more cycles
    for _ in range(4):
        used = []
        for address in (regs.SLOTS_USED, regs.PAGES_USED):
            value, _ = await env.apb_read(address)
            used.append(value)
        if used == [slots, pages]:
            return
        await env.wait_cycles(32)
    raise AssertionError(f"{where}: SLOTS_USED {used[0]} and PAGES_USED {used[1]}, expected"
                         f" {slots} and {pages}")


async def finish(env, max_cycles=20000):
    await env.drain(max_cycles)
    await expect_used(env, 0, 0, "after the drain")
    await env.drain(max_cycles)


async def send_each(env, records, radio=0):
    for record in records:
        await env.send(radio, record)


async def wait_left(env, record, limit):
    start = env.cycle
    while env.status(record) is None:
        assert env.cycle - start < limit, f"sn {record.sn} still held after {limit} cycles"
        await env.wait_cycles(16)


def expect_timeout(env, record, where):
    """The frame left within the timeout bounds counted from its own handshake."""
    held = env.handshakes[record.addr]
    leave = env.latencies[record.addr][1] - held
    early = (REO - 1) * TICK_DIV + 1
    late = (REO + 1) * TICK_DIV + SWEEP_LIMIT + OUTPUT_SLACK
    assert early <= leave <= late, (f"{where}: sn {record.sn} left {leave} cycles after its"
                                    f" handshake, bounds {early} to {late}")


# ============================================================================
# Moves
# ============================================================================


@model_case
async def move_same_position(dut):
    """A move onto the position of a frame it releases holds the frame."""
    env = await start(dut)
    await env.agr_add(STA, 0, 3, 1)
    records = [env.mpdu(STA, 0, 2), env.mpdu(STA, 0, 1026)]

    await send_each(env, records)
    await env.settle(SETTLE)
    expect_left(env, records, [out(2, 1)], "at MPDU 1026")

    await env.send(0, env.bar(STA, 0, 1026))
    await env.settle(SETTLE)
    expect_left(env, records, [out(2, 1), out(1026, 1023)], "at BlockAckReq 1026")
    await finish(env)


@model_case
async def move_joins_run(dut):
    """The run of a move reaches the frame that moved the window."""
    env = await start(dut)
    await env.agr_add(STA, 0, 0, 0)
    held = [env.mpdu(STA, 0, sn) for sn in range(1, 64)]
    mover = env.mpdu(STA, 0, 64)

    await env.send_all([(0, record) for record in held])
    await env.settle(SETTLE)
    await expect_used(env, 63, 1, "with 1 to 63 held")

    await env.send(0, mover)
    await env.settle(SETTLE)
    expect_left(env, held + [mover], [out(1, 1)] + [out(sn) for sn in range(2, 65)],
                "at MPDU 64")
    await expect_used(env, 0, 0, "after MPDU 64")
    await finish(env)


@model_case
async def move_first_stale(dut):
    """A frame held by a move is compared with the first frame after the move."""
    env = await start(dut, tick_div=TICK_DIV, reo_timeout=REO)
    await env.agr_add(STA, 0, 0, 7)
    first, second, mover = records = [env.mpdu(STA, 0, sn) for sn in (8, 10, 71)]

    await send_each(env, [first, second])
    await env.wait_cycles(LATER)
    await env.send(0, mover)
    await env.settle(SETTLE)
    expect_left(env, records, [out(8, 1)], "at MPDU 71")

    # Each timeout runs from the handshake of its own frame
    limit = 2 * REO * TICK_DIV
    await wait_left(env, second, limit)
    expect_left(env, records, [out(8, 1), out(10, 1)], "at the timeout of 10")
    expect_timeout(env, second, "timeout of 10")
    await wait_left(env, mover, limit)
    expect_left(env, records, [out(8, 1), out(10, 1), out(71, 60)], "at the timeout of 71")
    expect_timeout(env, mover, "timeout of 71")
    await finish(env)


@model_case
async def move_keep_top(dut):
    """A frame at the top of the new window, in the page of the new start, stays held."""
    env = await start(dut)
    await env.agr_add(STA, 0, 3, 10)
    records = [env.mpdu(STA, 0, sn) for sn in (20, 1030, 1050)]

    await send_each(env, records)
    await env.settle(SETTLE)
    expect_left(env, records, [out(20, 10)], "at MPDU 1050")
    await expect_used(env, 2, 1, "with 1030 and 1050 held")

    await env.send(0, env.bar(STA, 0, 1030))
    await env.settle(SETTLE)
    expect_left(env, records, [out(20, 10), out(1030, 1009)], "at BlockAckReq 1030")

    await env.send(0, env.bar(STA, 0, 1050))
    await env.settle(SETTLE)
    expect_left(env, records, [out(20, 10), out(1030, 1009), out(1050, 19)],
                "at BlockAckReq 1050")
    await finish(env)


@model_case
async def move_pages(dut):
    """A move across several pages, one of them visited by both kinds of step."""
    env = await start(dut)
    await env.agr_add(STA, 0, 3, 0)
    held = [env.mpdu(STA, 0, sn) for sn in (100, 101, 300, 700)]
    mover = env.mpdu(STA, 0, 1124)
    records = held + [mover]

    await send_each(env, held)
    await env.settle(SETTLE)
    await expect_used(env, 4, 3, "before MPDU 1124")

    # 100 goes by the step before the new start, and 101 by the run on the same page
    await env.send(0, mover)
    await env.settle(SETTLE)
    expect_left(env, records, [out(100, 100), out(101)], "at MPDU 1124")
    await expect_used(env, 3, 3, "after MPDU 1124")

    await env.send(0, env.bar(STA, 0, 2000))
    await env.settle(SETTLE)
    expect_left(env, records, [out(100, 100), out(101), out(300, 198), out(700, 399),
                               out(1124, 423)], "at BlockAckReq 2000")
    await finish(env)


async def fill_pages(env, sessions):
    """Hold one frame per page in the sessions until no page is free."""
    for sta, tid in sessions:
        await env.agr_add(sta, tid, FILL_CODE, 0)
    pages, _ = await env.apb_read(regs.PAGES_USED)

    # The sessions of the last frames go on radio 0, where they keep their scoreboard
    # contexts, because the model cannot place an undecided reservation without one.
    last = sessions[-RESERVE_MAX:]
    radios = {session: 0 if session in last else 1 + index % 2
              for index, session in enumerate(sessions)}
    fill = [(radios[sta, tid], env.mpdu(sta, tid, 1 + PAGE_SNS * page))
            for page in range(FILL_FRAMES) for sta, tid in sessions]
    final = fill[-RESERVE_MAX:]
    fill = fill[:PAGES - pages - RESERVE_MAX] + final

    # The last frames go one at a time, so that no reservation is still taken by a frame
    # in the pipeline when the pool runs low.
    await env.send_all(fill[:-RESERVE_MAX])
    for radio, record in final:
        await env.send(radio, record)
        await env.wait_cycles(64)

    # The model treats the last reservations as undecided until no NO_SPACE has left
    await env.wait_cycles(400)
    env.model.settle(env.cycle)
    refused = [record.sn for _, record in fill if env.status(record) is not None]
    assert not refused, f"{len(refused)} filler frames left, first sn {refused[:4]}"
    return len(fill), radios


@model_case
async def move_no_space(dut):
    """The frame that moved the window finds no page while its releases wait."""
    env = await start(dut, num_sta=40, watchdog=60000)
    await env.agr_add(STA, 0, 0, 0)
    held = [env.mpdu(STA, 0, sn) for sn in (1, 2, 3, 5)]
    mover = env.mpdu(STA, 0, 70)
    late = env.mpdu(STA, 0, 7)
    records = held + [mover, late]
    await send_each(env, held)

    # Page pool used up by other sessions
    sessions = [(sta, tid) for sta in FILL_STATIONS for tid in range(8)]
    filled, radios = await fill_pages(env, sessions)
    await expect_used(env, len(held) + filled, PAGES, "with the page pool full")

    # Move with the host port stalled
    env.host_stall(True)
    await env.send(0, mover)
    await env.wait_cycles(SETTLE)
    expect_left(env, records, [], "host port stalled")
    env.host_stall(False)
    await env.settle(SETTLE)
    expected = [out(1, 1), out(2), out(3), out(5, 1), out(70, 0, NO_SPACE)]
    expect_left(env, records, expected, "after MPDU 70")

    # The refused frame leaves the scoreboard where MPDU 5 put it
    answer = await env.query(0, STA, 0, 0)
    assert answer.ssn == sn_add(5, 1 - 64) and answer.bit(5), \
        f"scoreboard SSN {answer.ssn} after MPDU 70"

    await env.send(0, late)
    await env.settle(SETTLE)
    expect_left(env, records, expected + [out(7, 1)], "at MPDU 7")

    await env.send_all([(radios[sta, tid], env.bar(sta, tid, 1 + PAGE_SNS * FILL_FRAMES))
                        for sta, tid in sessions])
    await finish(env)


# ============================================================================
# Queue order and the search for the first held frame
# ============================================================================


async def stalled_send(env, records):
    """Offer records with the host port stalled, then let the host take them."""
    env.host_stall(True)
    pending = [env.send_nowait(0, record) for record in records]
    await env.wait_cycles(SETTLE)
    env.host_stall(False)
    for item in pending:
        await item.done.wait()
    await env.settle(SETTLE)


@model_case
async def direct_then_run(dut):
    """A release entry waits for the direct entry of its session pushed before it."""
    env = await start(dut)
    await env.agr_add(STA, 0, 0, 1)
    await env.agr_add(2, 0, 3, 0)

    first = [env.mpdu(STA, 0, sn) for sn in (2, 1)]
    await stalled_send(env, first)
    expect_left(env, first, [out(1), out(2)], "alone")

    # Release entries of another session queued ahead
    other = [env.mpdu(2, 0, 1 + PAGE_SNS * page) for page in range(8)]
    await send_each(env, other)
    await env.settle(SETTLE)
    second = [env.mpdu(STA, 0, sn) for sn in (4, 3)]
    await stalled_send(env, [env.bar(2, 0, 1 + PAGE_SNS * 8)] + second)
    expect_left(env, second, [out(3), out(4)], "behind release entries")
    expect_left(env, other, [out(1, 1)] + [out(1 + PAGE_SNS * page, 63) for page in range(1, 8)],
                "other session")

    # Direct entries of a session without an agreement queued ahead
    direct = [env.mpdu(3, 0, sn) for sn in range(40, 42)]
    third = [env.mpdu(STA, 0, sn) for sn in (6, 5)]
    await stalled_send(env, direct + third)
    expect_left(env, third, [out(5), out(6)], "behind direct entries")
    expect_left(env, direct, [out(40), out(41)], "session without an agreement")
    await finish(env)


@model_case
async def first_next_page(dut):
    """After a run stops at a gap, the next held frame is found in a later page."""
    env = await start(dut, tick_div=TICK_DIV, reo_timeout=REO)
    await env.agr_add(STA, 0, 3, 61)
    low, high, at_start = records = [env.mpdu(STA, 0, sn) for sn in (62, 200, 61)]

    # 200 is held well after 62, so that a timeout run from the time of 62 is seen early
    await env.send(0, low)
    await env.wait_cycles(LATER)
    await send_each(env, [high, at_start])
    await env.settle(SETTLE)
    expect_left(env, records, [out(61), out(62)], "at MPDU 61")

    await wait_left(env, high, 2 * REO * TICK_DIV)
    expect_left(env, records, [out(61), out(62), out(200, 137)], "at the timeout of 200")
    expect_timeout(env, high, "timeout of 200")
    await finish(env)


@model_case
async def release_slot_reuse(dut):
    """A release entry keeps the slot of its frame when the position is held again."""
    env = await start(dut)
    await env.agr_add(STA, 0, 3, 3)
    records = [env.mpdu(STA, 0, sn) for sn in (4, 1028)]

    await stalled_send(env, records + [env.bar(STA, 0, 1028)])
    expect_left(env, records, [out(4, 1), out(1028, 1023)], "after the stall")
    await finish(env)


# ============================================================================
# Commands
# ============================================================================


@model_case
async def add_over_agreement(dut):
    """An add to a session that has an agreement is refused and changes nothing."""
    env = await start(dut)
    await env.agr_add(STA, 0, 0, 1)
    frame = env.mpdu(STA, 0, 2)
    await env.send(0, frame)

    refused = await env.agr_add(STA, 0, 0, 0, expect=True)
    assert refused, "second add taken"

    await env.send(0, env.bar(STA, 0, 3))
    await env.settle(SETTLE)
    expect_left(env, [frame], [out(2, 1)], "at BlockAckReq 3")
    await env.agr_del(STA, 0)
    await finish(env)


@model_case
async def add_after_delete_queued(dut):
    """An add behind a delete whose releases are still queued starts from its own SSN."""
    env = await start(dut)
    await env.agr_add(STA, 0, 0, 0)
    old = [env.mpdu(STA, 0, sn) for sn in (2, 3)]
    new = env.mpdu(STA, 0, 100)
    records = old + [new]

    env.host_stall(True)
    await send_each(env, old)
    await env.agr_del(STA, 0)
    await env.agr_add(STA, 0, 0, 100)
    await env.send(0, new)
    await env.wait_cycles(SETTLE)
    expect_left(env, records, [], "host port stalled")
    env.host_stall(False)
    await env.settle(SETTLE)
    expect_left(env, records, [out(2, 2), out(3), out(100)], "after the stall")
    await finish(env)


# ============================================================================
# Sequence number arithmetic
# ============================================================================


@model_case
async def skip_wrap(dut):
    """Skip counts modulo 4,096 after BlockAckReqs move the start by 5,999."""
    env = await start(dut)
    await env.agr_add(STA, 0, 0, 0)
    first, last = records = [env.mpdu(STA, 0, sn) for sn in (0, 1904)]

    await env.send(0, first)
    await send_each(env, [env.bar(STA, 0, ssn) for ssn in (2000, 4000, 1904)])
    await env.send(0, last)
    await env.settle(SETTLE)
    expect_left(env, records, [out(0), out(1904, 1903)], "at MPDU 1904")
    await finish(env)


@model_case
async def half_space_edge(dut):
    """A sequence number half the space after the start is before it."""
    env = await start(dut)
    await env.agr_add(STA, 0, 0, 0)
    old, mover = records = [env.mpdu(STA, 0, sn) for sn in (2048, 2047)]

    # A BlockAckReq at the half space changes nothing either
    await env.send(0, env.bar(STA, 0, 2048))
    await send_each(env, records)
    await env.settle(SETTLE)
    expect_left(env, records, [out(2048, 0, OLD)], "at MPDU 2047")

    await env.send(0, env.bar(STA, 0, 2047))
    await env.settle(SETTLE)
    expect_left(env, records, [out(2048, 0, OLD), out(2047, 2047)], "at BlockAckReq 2047")
    await finish(env)
