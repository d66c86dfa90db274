# ============================================================================
# test_rx_order_cases.py  Directed tests of complete MSDUs in session order
# ============================================================================

import cocotb
from cocotb.triggers import Event

from rx_model.records import OLD, WIN_SIZE
from rx_tb.env import RxEnv

# One test list entry per case selects its test with +case=NAME
SELECTED = cocotb.plusargs.get("case")


def case(name):
    return cocotb.test(skip=SELECTED not in (None, name))


async def send_at(env, radio, records, offsets):
    """Hand the records over at fixed cycle offsets from the call."""
    start = env.cycle
    for record, offset in zip(records, offsets):
        while env.cycle < start + offset:
            await env.cycles(1)
        await env.send(radio, record)


def check_order(env, records, where):
    """The records left in the order given."""
    missing = [(record.sn, record.fn) for record in records if record.addr not in env.latencies]
    if missing:
        raise AssertionError(f"{where}: records never left (sn, fn): {missing}")
    seen = sorted(records, key=lambda record: env.latencies[record.addr][1])
    if seen != records:
        order = [(record.sn, record.fn, env.latencies[record.addr][1]) for record in seen]
        raise AssertionError(f"{where}: records of one session left out of order"
                             f" (sn, fn, cycle): {order}")


# ============================================================================
# Last fragment beside a discarded one
# ============================================================================

RACE_SHIFTS   = range(-6, 7)
RACE_SN       = 3316
RACE_OTHER    = 693
RACE_MSDU_AT  = (0, 2, 4, 7, 9)    # four fragments, then the next MPDU
RACE_OTHER_AT = (6, 8, 10)         # FN 1 to 3 of an MSDU without FN 0
RACE_WAIT     = 300


@case("discard_beside_last")
async def discard_beside_last(dut):
    """Another radio's last fragment is discarded while an MSDU completes ahead of it."""
    env = RxEnv(dut, watchdog_cycles=400000)
    await env.start()
    await env.configure(num_sta=16, stations=range(1, 16), reo_timeout=0, defrag_timeout=0)

    for index, shift in enumerate(RACE_SHIFTS):
        opener, sta, other = 1 + 3 * (index % 4), 2 + 3 * (index % 4), 3 + 3 * (index % 4)
        if index >= 4:
            await env.drain(20000)
        else:
            await env.agr_add(sta, 0, 3, 213)
        env.model.barrier(env.cycle)

        # A context of another station stays open across the race
        held = env.fragments(opener, 5, 100 + index, 4)
        sn = RACE_SN + 2 * index
        msdu = env.fragments(sta, 0, sn, 4) + [env.mpdu(sta, 0, sn + 1)]
        orphans = [env.mpdu(other, 2, RACE_OTHER + index, fn=fn, more=int(fn < 3))
                   for fn in (1, 2, 3)]
        await send_at(env, 0, held[:3], (0, 2, 4))
        tasks = [cocotb.start_soon(send_at(env, 1, msdu, RACE_MSDU_AT)),
                 cocotb.start_soon(send_at(env, 2, orphans,
                                           [offset + shift for offset in RACE_OTHER_AT]))]
        for task in tasks:
            await task
        await env.wait_cycles(RACE_WAIT)
        check_order(env, msdu, f"shift {shift}")
        await env.send(0, held[3])
    await env.drain(20000)


# ============================================================================
# Record handed over before an MSDU, under a stalled host
# ============================================================================

STALL_SN      = 4057
STALL_FILLERS = range(6, 38, 2)
STALL_FILL    = 200
STALL_CYCLES  = 400


@case("record_before_msdu")
async def record_before_msdu(dut):
    """An OLD record waits at the session pipeline beside the MSDU completed after it."""
    env = RxEnv(dut, watchdog_cycles=400000)
    await env.start()
    await env.configure(num_sta=16, stations=range(1, 16), reo_timeout=0, defrag_timeout=0)

    filler_sn = 0
    for index, fillers in enumerate(STALL_FILLERS):
        sta, tid = 1 + index % 8, 5 + index // 8
        await env.agr_add(sta, tid, 3, STALL_SN)
        env.model.barrier(env.cycle)

        # Records of two other stations back the session pipeline up, and the OLD record
        # and the fragments of the window start follow them on radio 0
        env.host_stall(True)
        for count in range(fillers):
            env.send_nowait(1 + count % 2, env.mpdu(10 + count % 2, 0, filler_sn))
            filler_sn += 1
        await env.wait_cycles(STALL_FILL)
        old = env.mpdu(sta, tid, STALL_SN - 2, retry=1)
        msdu = env.fragments(sta, tid, STALL_SN, 4)
        for record in [old] + msdu:
            env.send_nowait(0, record)
        await env.wait_cycles(STALL_CYCLES)
        env.host_stall(False)
        await env.drain(20000)
        check_order(env, [old, msdu[0]], f"{fillers} records ahead")
    await env.drain(20000)


# ============================================================================
# Fragments of the next sequence number behind an MPDU
# ============================================================================

BEHIND_STA       = 1
BEHIND_TID       = 1
BEHIND_WIN_CODE  = 1               # window 256
BEHIND_FIRST     = 1000
BEHIND_ROUNDS    = 60
BEHIND_FRAGMENTS = (2, 5)
BEHIND_OTHERS    = range(2, 8)     # stations of radios 0 and 2, without agreements
BEHIND_GAP       = (0, 6)          # cycles between two records of radios 0 and 2
BEHIND_READY     = 0.1
MOVE_WIN_CODE    = 0               # window 64
MOVE_PAST        = (0, 3)          # sequence numbers the window start passes the MSDU by


async def others_traffic(env, radio, stations, done):
    """Records of other stations, at random gaps, until done is set."""
    sn = {sta: env.rng.randrange(4096) for sta in stations}
    while not done.is_set():
        sta = env.rng.choice(stations)
        sn[sta] = (sn[sta] + 1) % 4096
        await env.send(radio, env.mpdu(sta, env.rng.randrange(8), sn[sta]))
        await env.cycles(env.rng.randint(*BEHIND_GAP) + 1)


async def behind_run(env, rounds):
    """Radio 1 hands over the records of rounds, radios 0 and 2 other stations meanwhile."""
    done = Event()
    others = list(BEHIND_OTHERS)
    tasks = [cocotb.start_soon(others_traffic(env, radio, others[index::2], done))
             for index, radio in enumerate((0, 2))]
    session = [record for mpdu, msdu in rounds for record in [mpdu] + msdu]
    sent = [env.send_nowait(1, record) for record in session]
    await sent[-1].done.wait()
    done.set()
    for task in tasks:
        await task
    await env.drain(100000)
    env.host_ready_prob = 1.0
    return session


@case("fragments_behind_mpdu")
async def fragments_behind_mpdu(dut):
    """Every MPDU n leaves before the fragments of n + 1, all before the window."""
    env = RxEnv(dut, watchdog_cycles=400000)
    await env.start()
    await env.configure(num_sta=8, stations=range(1, 8), reo_timeout=0, defrag_timeout=0)
    await env.agr_add(BEHIND_STA, BEHIND_TID, BEHIND_WIN_CODE, BEHIND_FIRST - 2100)
    env.host_ready_prob = BEHIND_READY

    rounds = []
    for index in range(BEHIND_ROUNDS):
        sn = BEHIND_FIRST + 2 * index
        count = env.rng.randint(*BEHIND_FRAGMENTS)
        rounds.append((env.mpdu(BEHIND_STA, BEHIND_TID, sn),
                       env.fragments(BEHIND_STA, BEHIND_TID, sn + 1, count)))
    session = await behind_run(env, rounds)
    check_order(env, session, "MPDU and the fragments after it")
    env.expect([(record, OLD) for record in session])
    await env.check_counters(BEHIND_STA, BEHIND_TID)


@case("fragments_behind_move")
async def fragments_behind_move(dut):
    """An MPDU moves the window past the MSDU of fragments handed over after it."""
    env = RxEnv(dut, watchdog_cycles=400000)
    await env.start()
    await env.configure(num_sta=8, stations=range(1, 8), reo_timeout=0, defrag_timeout=0)
    start = BEHIND_FIRST
    await env.agr_add(BEHIND_STA, BEHIND_TID, MOVE_WIN_CODE, start)
    win = WIN_SIZE[MOVE_WIN_CODE]
    env.host_ready_prob = BEHIND_READY

    # Each MPDU lands past the window, and the MSDU sits between the old and the new start
    rounds = []
    for _ in range(BEHIND_ROUNDS):
        past = env.rng.randint(*MOVE_PAST)
        sn = start + win + past
        msdu_sn = start + env.rng.randint(0, past)
        count = env.rng.randint(*BEHIND_FRAGMENTS)
        rounds.append((env.mpdu(BEHIND_STA, BEHIND_TID, sn),
                       env.fragments(BEHIND_STA, BEHIND_TID, msdu_sn, count)))
        start = sn - win + 1
    await behind_run(env, rounds)
    env.expect([(record, OLD) for _, msdu in rounds for record in msdu])
    await env.check_counters(BEHIND_STA, BEHIND_TID)
