# ============================================================================
# test_rx_sweep_load.py  In-order latency under sweep and timeout load
# ============================================================================

from bisect import bisect_left, bisect_right

import cocotb
from cocotb.triggers import RisingEdge

from rx_model.records import N_RADIO
from rx_tb.env import IN_ORDER_LIMIT, RxEnv

# One test list entry per case selects its test with +case=NAME
SELECTED = cocotb.plusargs.get("case")


def case(name):
    return cocotb.test(skip=SELECTED not in (None, name))


NUM_STA        = 48
TID            = 0
WIN_CODE       = 3      # 1,024 positions
TICK_DIV       = 8
TIMEOUT        = int(cocotb.plusargs.get("timeout", "60"))
SKIP_PROB      = float(cocotb.plusargs.get("skip", "0.1"))
PER_RADIO      = int(cocotb.plusargs.get("records", "1500"))
TIMEOUT_CYCLES = 3      # pipeline slots of one applied timeout
TIMEOUT_BEFORE = 24     # cycles before the handshake from which timeouts count
PORT_AFTER     = 4      # decide stage to the delivery port, fewest cycles

# Fields of the pipeline's operation and record at full size, read for the log only
OP_ADDR_LSB  = 90
OP_PASS_BIT  = 40
OP_KIND_LSB  = 143
OP_CHECK     = 5
OP_TIME      = 7
REC_ADDR_LSB = 55
ADDR_MASK    = (1 << 40) - 1


async def start_env(dut, num_sta):
    env = RxEnv(dut, watchdog_cycles=600000)
    await env.start()
    await env.configure(num_sta=num_sta, stations=range(num_sta), tick_div=TICK_DIV,
                        reo_timeout=TIMEOUT, defrag_timeout=0)
    env.host_ready_prob = 1.0
    for sta in range(num_sta):
        await env.agr_add(sta, TID, WIN_CODE, 0)
    return env


async def watch_inside(env, entered, decided, skips):
    """Cycles of the session pipeline handshake and of the decide stage, by address, and
    of every skip and time operation decided."""
    unit_in = env.dut.u_dut.u_in
    reo = env.dut.u_dut.u_reo
    while True:
        await RisingEdge(env.dut.clk)
        cycle = env.cycle
        if int(unit_in.o_reo_valid.value) and int(unit_in.i_reo_ready.value):
            addr = int(unit_in.o_reo_rec.value) >> REC_ADDR_LSB & ADDR_MASK
            entered.setdefault(addr, cycle)
        if int(reo.retire.value) and int(reo.e_valid.value):
            op = int(reo.e_op.value)
            decided.setdefault(op >> OP_ADDR_LSB & ADDR_MASK, cycle)
            kind = op >> OP_KIND_LSB & 7
            if kind == OP_TIME or (kind == OP_CHECK and op >> OP_PASS_BIT & 1):
                skips.append((cycle, kind))


def row_allowance(env, radio_of, at_once, probe):
    """At-once descriptors that leave before the probe and after its handshake, handed
    over before it or, on another radio, after it."""
    handshake, left = env.latencies[probe]
    count = 0
    for other in at_once:
        if other == probe:
            continue
        other_handshake, other_left = env.latencies[other]
        if not handshake <= other_left < left:
            continue
        if other_handshake < handshake or radio_of[other] != radio_of[probe]:
            count += 1
    return count


def check_bound(env, name, radio_of, entered, decided, inside_skips, offered, taken):
    """Each in-order MPDU against the in-order bound of section 12.

    The ports show a timeout only through the descriptor that leaves with its SKIP, the
    first frame held behind the gap. The timeout was applied no earlier than REO_TIMEOUT
    ticks after that frame's handshake and no later than PORT_AFTER cycles before the
    descriptor left, and it is counted whenever that span meets the MPDU's.
    """
    at_once = set(env.allowances)
    earliest = (TIMEOUT - 1) * TICK_DIV
    skips = sorted((env.latencies[addr][0] + earliest, env.latencies[addr][1] - PORT_AFTER)
                   for addr, delivery in env.results.items() if delivery.skip)
    skip_starts = [start for start, _ in skips]
    held = sorted(env.latencies[addr] for addr in env.sent if addr not in at_once)
    held_end = []
    for _, left in held:
        held_end.append(max(left, held_end[-1]) if held_end else left)

    rows = []
    for addr in at_once:
        handshake, left = env.latencies[addr]
        allowance = row_allowance(env, radio_of, at_once, addr)
        timeouts = sum(1 for start, end in skips[:bisect_right(skip_starts, left)]
                       if end >= handshake - TIMEOUT_BEFORE)
        base = IN_ORDER_LIMIT + allowance + TIMEOUT_CYCLES * timeouts
        started = bisect_right(held, (left, float("inf")))
        holding = TIMEOUT != 0 and started > 0 and held_end[started - 1] >= handshake
        bound = base * 4 // 3 + 1 if holding else base
        record = env.sent[addr]
        rows.append((left - handshake - bound, left - handshake, bound, allowance, timeouts,
                     record.sta, record.sn, radio_of[addr], handshake,
                     entered.get(addr, -1) - handshake, decided.get(addr, -1) - handshake))
    rows.sort(reverse=True)
    late = [row for row in rows if row[0] > 0]
    old = [row for row in rows if row[1] > IN_ORDER_LIMIT + row[3]]
    worst = max(rows, key=lambda row: row[1] - row[3])
    inside = [kind for cycle, kind in inside_skips
              if worst[8] - TIMEOUT_BEFORE <= cycle <= worst[8] + worst[1]]
    env.log.info("%s: %d records in %d cycles (%.3f per cycle), %d in-order MPDUs, %d"
                 " descriptors after a skip, %d past 32 cycles plus the at-once descriptors"
                 " ahead", name, offered, taken, offered / max(taken, 1), len(rows), len(skips),
                 len(old))
    env.log.info("  worst beyond its at-once allowance: %d cycles, at-once %d, timeouts %d,"
                 " bound %d, pipeline handshake %d, decide %d; %d skip and %d time operations"
                 " decided from %d cycles before its handshake until it left", worst[1],
                 worst[3], worst[4], worst[2], worst[9], worst[10], inside.count(OP_CHECK),
                 inside.count(OP_TIME), TIMEOUT_BEFORE)
    for row in rows[:8]:
        env.log.info("  %d cycles against %d (at-once %d, timeouts %d), sta %d sn %d radio %d"
                     " handshake %d, pipeline handshake %d, decide %d", *row[1:])
    assert not late, (f"{name}: {len(late)} in-order MPDUs past their section 12 bound"
                      f" (excess, cycles, bound, at-once, timeouts, sta, sn, radio, handshake):"
                      f" {late[:6]}")


# ============================================================================
# Random load
# ============================================================================

def stations_of(radio, first=0, count=NUM_STA):
    return list(range(first + radio, first + count, N_RADIO))


@case("load")
async def sweep_load(dut):
    """Three radios offer an MPDU in every cycle to 48 sessions with a reorder timeout
    set, 10% of the sequence numbers lost, host ready in every cycle."""
    env = await start_env(dut, NUM_STA)
    next_sn = [0] * NUM_STA
    radio_of = {}
    for radio in range(N_RADIO):
        for _ in range(PER_RADIO):
            sta = env.rng.choice(stations_of(radio))
            while env.rng.random() < SKIP_PROB:
                next_sn[sta] += 1
            record = env.mpdu(sta, TID, next_sn[sta])
            next_sn[sta] += 1
            radio_of[record.addr] = radio
            env.send_nowait(radio, record)

    entered = {}
    decided = {}
    inside_skips = []
    cocotb.start_soon(watch_inside(env, entered, decided, inside_skips))
    first = env.cycle
    await env.inputs_idle()
    taken = env.cycle - first
    if TIMEOUT == 0:
        # Without a timeout the lost positions hold their windows until a BlockAckReq
        for sta in range(NUM_STA):
            env.send_nowait(sta % N_RADIO, env.bar(sta, TID, next_sn[sta]))
    await env.drain(200000)
    check_bound(env, "sweep load", radio_of, entered, decided, inside_skips, N_RADIO * PER_RADIO, taken)


# ============================================================================
# Timeouts of many sessions at once
# ============================================================================

BURST_STA   = range(0, 48)      # sessions whose gaps time out together
ORDER_STA   = (48, 48)          # first and count of the stations that stay in order
BURST_HELD  = (1, 3, 5, 7)      # held frames, each behind a lost position
ORDER_COUNT = 1200              # in-order records per radio


@case("burst")
async def sweep_burst(dut):
    """Forty-eight sessions hold four frames, each behind a lost position, handed over
    together so that their timeouts fall due together and chain, while three radios
    offer in-order MPDUs of 48 other sessions in every cycle."""
    env = await start_env(dut, sum(ORDER_STA))
    radio_of = {}
    for index, sta in enumerate(BURST_STA):
        for sn in BURST_HELD:
            record = env.mpdu(sta, TID, sn)
            radio_of[record.addr] = index % N_RADIO
            env.send_nowait(index % N_RADIO, record)
    await env.inputs_idle()

    next_sn = {}
    for radio in range(N_RADIO):
        for _ in range(ORDER_COUNT):
            sta = env.rng.choice(stations_of(radio, *ORDER_STA))
            record = env.mpdu(sta, TID, next_sn.get(sta, 0))
            next_sn[sta] = next_sn.get(sta, 0) + 1
            radio_of[record.addr] = radio
            env.send_nowait(radio, record)

    entered = {}
    decided = {}
    inside_skips = []
    cocotb.start_soon(watch_inside(env, entered, decided, inside_skips))
    first = env.cycle
    await env.inputs_idle()
    taken = env.cycle - first
    await env.drain(200000)
    check_bound(env, "sweep burst", radio_of, entered, decided, inside_skips, N_RADIO * ORDER_COUNT, taken)
