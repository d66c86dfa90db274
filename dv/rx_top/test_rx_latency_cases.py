# ============================================================================
# test_rx_latency_cases.py  In-order MPDUs behind window moves and timeouts
# ============================================================================

import cocotb
from cocotb.triggers import Event

from rx_model.records import SN_MOD, sn_add
from rx_tb.env import IN_ORDER_LIMIT, RxEnv

# One test list entry per case selects its test with +case=NAME
SELECTED = cocotb.plusargs.get("case")


def case(name):
    return cocotb.test(skip=SELECTED not in (None, name))


PROBE_STA = 1
PROBE_TID = 0
OTHER_STA = range(2, 32)
FREE_STA  = range(40, 48)    # stations without agreements
NUM_STA   = 48


async def start_env(dut, **settings):
    env = RxEnv(dut, watchdog_cycles=400000)
    await env.start()
    await env.configure(num_sta=NUM_STA, stations=range(1, NUM_STA), defrag_timeout=0,
                        **settings)
    env.host_ready_prob = 1.0
    return env


async def free_traffic(env, radios, gap, done):
    """At-once MPDUs of stations without agreements until done is set."""
    sn = [env.rng.randrange(SN_MOD) for _ in FREE_STA]
    while not done.is_set():
        index = env.rng.randrange(len(FREE_STA))
        sn[index] = sn_add(sn[index], 1)
        radio = radios[index % len(radios)]
        env.send_nowait(radio, env.mpdu(FREE_STA[index], 0, sn[index]))
        await env.cycles(env.rng.randint(*gap))


def report(env, name, probes):
    """Probes and every other in-order frame against 32 cycles plus the at-once
    descriptors ahead of it, all checked before the test fails."""
    rows = []
    for record in probes:
        handshake, delivered = env.latencies[record.addr]
        rows.append((delivered - handshake, env.allowances.get(record.addr), record.sta,
                     record.sn))
    probe_addresses = {record.addr for record in probes}
    for addr, allowance in env.allowances.items():
        if addr not in probe_addresses:
            handshake, delivered = env.latencies[addr]
            record = env.sent[addr]
            rows.append((delivered - handshake, allowance, record.sta, record.sn))
    over = [row for row in rows[:len(probes)] if row[1] is None]
    over += [row for row in rows if row[1] is not None and row[0] > IN_ORDER_LIMIT + row[1]]
    worst = max(rows[:len(probes)], key=lambda row: row[0] - (row[1] or 0))
    worst_all = max(rows, key=lambda row: row[0] - (row[1] or 0))
    env.log.info("%s: %d probes at their window start, worst %d cycles with an allowance of"
                 " %s for at-once descriptors ahead (sta %d sn %d); %d in-order frames in all,"
                 " worst %d cycles with an allowance of %s (sta %d sn %d); %d past the bound",
                 name, len(probes), *worst, len(rows), *worst_all, len(over))
    assert not over, (f"{name}: {len(over)} in-order MPDUs past 32 cycles plus the at-once"
                      f" descriptors ahead, or not taken as in order (cycles, allowance, sta,"
                      f" sn): {sorted(over, key=lambda row: -row[0])[:6]}")


# ============================================================================
# Window moves of the probe's own session
# ============================================================================

OWN_ROUNDS = 16
OWN_MOVES  = 4
OWN_GAP    = (40, 200)


@case("own_moves")
async def own_moves(dut):
    """Four frames each move the window by one and are held, then the start arrives."""
    env = await start_env(dut, reo_timeout=0)
    start = env.rng.randrange(SN_MOD)
    await env.agr_add(PROBE_STA, PROBE_TID, 3, start)

    probes = []
    for _ in range(OWN_ROUNDS):
        moves = [env.mpdu(PROBE_STA, PROBE_TID, sn_add(start, 1024 + index))
                 for index in range(OWN_MOVES)]
        probe = env.mpdu(PROBE_STA, PROBE_TID, sn_add(start, OWN_MOVES))
        for record in moves + [probe]:
            env.send_nowait(0, record)
        await env.inputs_idle()
        probes.append(probe)
        start = sn_add(start, OWN_MOVES + 1)
        await env.wait_cycles(env.rng.randint(*OWN_GAP))
    await env.agr_del(PROBE_STA, PROBE_TID)
    await env.drain(50000)
    report(env, "own moves", probes)


# ============================================================================
# BlockAckReqs of other sessions ahead of the probe
# ============================================================================

BAR_ROUNDS = 8
BAR_HELD   = 2
BAR_MOVE   = (1024, 2047)
BAR_FREE   = (2, 8)


@case("bar_moves")
async def bar_moves(dut):
    """BlockAckReqs move 30 windows of 1,024 by 1,024 to 2,047 ahead of an in-order MPDU."""
    env = await start_env(dut, reo_timeout=0)
    probe_sn = env.rng.randrange(SN_MOD)
    await env.agr_add(PROBE_STA, PROBE_TID, 0, probe_sn)
    starts = {}
    for sta in OTHER_STA:
        starts[sta] = env.rng.randrange(SN_MOD)
        await env.agr_add(sta, PROBE_TID, 3, starts[sta])

    probes = []
    done = Event()
    background = cocotb.start_soon(free_traffic(env, (1, 2), BAR_FREE, done))
    for _ in range(BAR_ROUNDS):
        # Frames held ahead of each window start, then the moves and the probe
        for sta in OTHER_STA:
            for offset in env.rng.sample(range(1, 1024), BAR_HELD):
                env.send_nowait(0, env.mpdu(sta, PROBE_TID, sn_add(starts[sta], offset)))
        await env.inputs_idle()
        await env.wait_cycles(200)
        for sta in OTHER_STA:
            starts[sta] = sn_add(starts[sta], env.rng.randint(*BAR_MOVE))
            env.send_nowait(0, env.bar(sta, PROBE_TID, starts[sta]))
        probe = env.mpdu(PROBE_STA, PROBE_TID, probe_sn)
        probe_sn = sn_add(probe_sn, 1)
        env.send_nowait(0, probe)
        probes.append(probe)
        await env.inputs_idle()
        await env.wait_cycles(300)
    done.set()
    await background
    await env.drain(50000)
    report(env, "BlockAckReq moves", probes)


# ============================================================================
# Reorder timeouts of other sessions
# ============================================================================

TIMEOUT_TICK_DIV = 10
TIMEOUT_TICKS    = 20
TIMEOUT_SPACING  = 20         # cycles between the held frames, so between the timeouts
TIMEOUT_WAVES    = 3
TIMEOUT_PROBE    = (8, 24)
TIMEOUT_FREE     = (4, 12)


@case("timeouts")
async def timeouts(dut):
    """In-order MPDUs, every other one behind four moves of its own window, while reorder
    timeouts of other sessions fire about every 20 cycles."""
    reo = [0] + [TIMEOUT_TICKS] * 7
    env = await start_env(dut, reo_timeout=reo, tick_div=TIMEOUT_TICK_DIV)
    probe_sn = env.rng.randrange(SN_MOD)
    await env.agr_add(PROBE_STA, PROBE_TID, 3, probe_sn)
    starts = {}
    for sta in OTHER_STA:
        starts[sta] = env.rng.randrange(SN_MOD)
        await env.agr_add(sta, 1, 0, starts[sta])

    probes = []
    done = Event()
    background = cocotb.start_soon(free_traffic(env, (2,), TIMEOUT_FREE, done))
    span = TIMEOUT_TICK_DIV * TIMEOUT_TICKS + TIMEOUT_SPACING * len(OTHER_STA) + 200
    for _ in range(TIMEOUT_WAVES):
        # One frame behind a gap in each session, then probes while they time out
        first = env.cycle
        for sta in OTHER_STA:
            await env.send(1, env.mpdu(sta, 1, sn_add(starts[sta], 1)))
            starts[sta] = sn_add(starts[sta], 2)
            await env.cycles(TIMEOUT_SPACING - 1)
        while env.cycle < first + span:
            moves = OWN_MOVES if len(probes) % 2 else 0
            for index in range(moves):
                env.send_nowait(0, env.mpdu(PROBE_STA, PROBE_TID,
                                            sn_add(probe_sn, 1024 + index)))
            probe = env.mpdu(PROBE_STA, PROBE_TID, sn_add(probe_sn, moves))
            probe_sn = sn_add(probe_sn, moves + 1)
            await env.send(0, probe)
            probes.append(probe)
            await env.cycles(env.rng.randint(*TIMEOUT_PROBE))
        await env.wait_cycles(400)
    done.set()
    await background
    await env.agr_del(PROBE_STA, PROBE_TID)
    await env.drain(50000)
    report(env, "reorder timeouts", probes)


# ============================================================================
# BlockAckReq rounds on radios 1 and 2 beside in-order MPDUs on radio 0
# ============================================================================

ROUND_STA     = range(1, 31)
ROUND_TID     = 1
ROUND_COUNT   = 15
ROUND_HELD    = 3
ROUND_AHEAD   = (1, 1000)
ROUND_MOVE    = (1024, 2047)
ROUND_PROBES  = 12
ROUND_SPACING = 4
ROUND_NUM_STA = 40


async def ports_quiet(env):
    await env.inputs_idle()
    while True:
        await env.wait_cycles(64)
        env.flush(env.cycle - 1)
        if not env.model.expected:
            return


def at_once_ahead(env, probes):
    """Descriptors that leave at once, handed over before each probe and not yet left.

    Only the MPDUs of station 0 leave at once here. Every frame of stations 1 to 30
    is held and leaves by a release, and BlockAckReqs never leave, so none of them
    counts. A descriptor that leaves in the cycle of the probe's handshake is still
    counted as ahead.
    """
    rows = []
    for index, probe in enumerate(probes):
        handshake, delivered = env.latencies[probe.addr]
        ahead = sum(1 for earlier in probes[:index]
                    if env.latencies[earlier.addr][1] >= handshake)
        rows.append((delivered - handshake, ahead, env.backlogs.get(probe.addr), probe.sn))
    return rows


@case("bar_rounds")
async def bar_rounds(dut):
    """Thirty BlockAckReqs release three held frames each while station 0 hands over
    twelve MPDUs at its window start, fifteen rounds."""
    env = RxEnv(dut, watchdog_cycles=400000)
    await env.start()
    await env.configure(num_sta=ROUND_NUM_STA, stations=range(ROUND_NUM_STA), reo_timeout=0)
    env.host_ready_prob = 1.0
    await env.agr_add(0, 0, 0, 0)
    for sta in ROUND_STA:
        await env.agr_add(sta, ROUND_TID, 3, 0)

    starts = dict.fromkeys(ROUND_STA, 0)
    probe_sn = 0
    probes = []
    for _ in range(ROUND_COUNT):
        for sta in ROUND_STA:
            for offset in env.rng.sample(range(ROUND_AHEAD[0], ROUND_AHEAD[1] + 1), ROUND_HELD):
                env.send_nowait(1 + sta % 2, env.mpdu(sta, ROUND_TID,
                                                      sn_add(starts[sta], offset)))
        await ports_quiet(env)

        for sta in ROUND_STA:
            starts[sta] = sn_add(starts[sta], env.rng.randint(*ROUND_MOVE))
            env.send_nowait(1 + sta % 2, env.bar(sta, ROUND_TID, starts[sta]))
        for _ in range(ROUND_PROBES):
            probe = env.mpdu(0, 0, probe_sn)
            probe_sn = sn_add(probe_sn, 1)
            await env.send(0, probe)
            probes.append(probe)
            # send returns a cycle after the handshake, and the source offers a cycle
            # after the call, so handshakes are four cycles apart while the input takes them
            await env.cycles(ROUND_SPACING - 2)
        await ports_quiet(env)

    await env.drain(50000)
    rows = at_once_ahead(env, probes)
    over = [row for row in rows if row[0] > IN_ORDER_LIMIT + row[1]]
    worst = max(rows, key=lambda row: row[0] - row[1])
    env.log.info("BlockAckReq rounds: %d MPDUs of station 0, worst %d cycles with %d at-once"
                 " descriptors ahead (model backlog %s, sn %d); latest %d cycles; %d past"
                 " the bound", len(rows), *worst, max(row[0] for row in rows), len(over))
    assert not over, (f"BlockAckReq rounds: {len(over)} of {len(rows)} MPDUs of station 0"
                      f" past 32 cycles plus the at-once descriptors ahead (cycles, ahead,"
                      f" model backlog, sn): {sorted(over, key=lambda row: row[1] - row[0])[:6]}")
