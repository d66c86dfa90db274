# ============================================================================
# test_rx_sweep_load.py  In-order latency under sweep and timeout load
# ============================================================================

from bisect import bisect_left, bisect_right

import cocotb
from cocotb.triggers import RisingEdge

from rx_model.records import N_RADIO
from rx_tb.env import IN_ORDER_LIMIT, RxEnv

NUM_STA    = 48
TID        = 0
WIN_CODE   = 3          # 1,024 positions
TICK_DIV   = 8
TIMEOUT    = 60
SKIP_PROB  = float(cocotb.plusargs.get("skip", "0.1"))
TIMEOUT    = int(cocotb.plusargs.get("timeout", TIMEOUT))
PER_RADIO  = int(cocotb.plusargs.get("records", "1500"))
TIMEOUT_CYCLES = 3      # pipeline slots of one applied timeout


def stations_of(radio):
    return list(range(radio, NUM_STA, N_RADIO))


def row_allowance(env, radio_of, at_once, probe):
    """At-once descriptors that leave before the probe and after its handshake, handed
    over before it or, on another radio, after it (section 12, in-order latency)."""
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


# Address bits of the descriptor within the pipeline's operation and record
OP_ADDR_LSB  = 90
REC_ADDR_LSB = 55
ADDR_MASK    = (1 << 40) - 1


async def watch_inside(env, entered, decided):
    """Cycles of the session pipeline handshake and of the decide stage, by address."""
    unit_in = env.dut.u_dut.u_in
    reo = env.dut.u_dut.u_reo
    while True:
        await RisingEdge(env.dut.clk)
        cycle = env.cycle
        if int(unit_in.o_reo_valid.value) and int(unit_in.i_reo_ready.value):
            addr = int(unit_in.o_reo_rec.value) >> REC_ADDR_LSB & ADDR_MASK
            entered.setdefault(addr, cycle)
        if int(reo.retire.value) and int(reo.e_valid.value):
            addr = int(reo.e_op.value) >> OP_ADDR_LSB & ADDR_MASK
            decided.setdefault(addr, cycle)


@cocotb.test()
async def sweep_load(dut):
    """Three radios offer an MPDU in every cycle to 48 sessions with a reorder timeout
    set, 10% of the sequence numbers lost, host ready in every cycle. Each in-order MPDU
    is checked against the in-order bound of section 12 with its sweep and timeout
    terms."""
    env = RxEnv(dut, watchdog_cycles=600000)
    await env.start()
    await env.configure(num_sta=NUM_STA, stations=range(NUM_STA), tick_div=TICK_DIV,
                        reo_timeout=TIMEOUT, defrag_timeout=0)
    env.host_ready_prob = 1.0
    for sta in range(NUM_STA):
        await env.agr_add(sta, TID, WIN_CODE, 0)

    per_radio = PER_RADIO
    next_sn = [0] * NUM_STA
    radio_of = {}
    for radio in range(N_RADIO):
        for _ in range(per_radio):
            sta = env.rng.choice(stations_of(radio))
            while env.rng.random() < SKIP_PROB:
                next_sn[sta] += 1
            record = env.mpdu(sta, TID, next_sn[sta])
            next_sn[sta] += 1
            radio_of[record.addr] = radio
            env.send_nowait(radio, record)

    entered = {}
    decided = {}
    cocotb.start_soon(watch_inside(env, entered, decided))
    first = env.cycle
    await env.inputs_idle()
    taken = env.cycle - first
    if TIMEOUT == 0:
        # Without a timeout the lost positions hold their windows until a BlockAckReq
        for sta in range(NUM_STA):
            env.send_nowait(sta % N_RADIO, env.bar(sta, TID, next_sn[sta]))
    await env.drain(200000)

    # Section 12 bound from what the ports showed. A timeout shows only through the
    # descriptor that leaves with its SKIP, so every such descriptor that leaves from 20
    # cycles before the handshake to 64 cycles after the departure is counted, which
    # takes in every timeout applied from 24 cycles before the handshake on.
    at_once = set(env.allowances)
    skips = sorted(env.latencies[addr][1] for addr, delivery in env.results.items()
                   if delivery.skip)
    held = sorted(env.latencies[addr] for addr in env.sent if addr not in at_once)
    held_end = []
    for _, left in held:
        held_end.append(max(left, held_end[-1]) if held_end else left)
    rows = []
    for addr in at_once:
        handshake, left = env.latencies[addr]
        allowance = row_allowance(env, radio_of, at_once, addr)
        timeouts = bisect_right(skips, left + 64) - bisect_left(skips, handshake - 20)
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
    env.log.info("sweep load: %d records in %d cycles (%.3f per cycle), %d in-order MPDUs,"
                 " %d descriptors after a skip", N_RADIO * per_radio, taken,
                 N_RADIO * per_radio / max(taken, 1), len(rows), len(skips))
    fixed = sorted(rows, key=lambda row: row[1] - row[3], reverse=True)
    env.log.info("  worst beyond its at-once allowance: %d cycles, allowance %d, %d timeouts",
                 fixed[0][1], fixed[0][3], fixed[0][4])
    for row in rows[:8]:
        env.log.info("  %d cycles against %d (at-once %d, timeouts %d), sta %d sn %d radio %d"
                     " handshake %d, pipeline handshake %d, decide %d", *row[1:])
    assert not late, (f"{len(late)} in-order MPDUs past their section 12 bound (excess,"
                      f" cycles, bound, at-once, timeouts, sta, sn, radio, handshake):"
                      f" {late[:6]}")
