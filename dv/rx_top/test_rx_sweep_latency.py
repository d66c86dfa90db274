# ============================================================================
# test_rx_sweep_latency.py  In-order latency under the timeout sweep's load
# ============================================================================

from bisect import bisect_right
from collections import deque

import cocotb

from rx_model.records import N_RADIO, sn_add
from rx_tb.env import IN_ORDER_LIMIT, RxEnv

# One test list entry per case selects its test with +case=NAME
SELECTED = cocotb.plusargs.get("case")


def case(name):
    return cocotb.test(skip=SELECTED not in (None, name))


# Terms of the in-order row of section 12
TIMEOUT_CYCLES = 3         # added for each reorder timeout applied in the span
TIMEOUT_BEFORE = 24        # the span opens this many cycles before the handshake
PORT_AFTER     = 4         # fewest cycles from a skip's decision to its first descriptor

STATIONS    = 48
TID         = 0
WIN_CODE    = 3            # window 1,024
TICK_DIV    = 8
REO_TICKS   = 60
SKIP_SHARE  = 0.1
RUN_CYCLES  = 40000
QUEUE_DEPTH = 4            # records queued at each source, so that tvalid stays high


async def start_env(dut, stations):
    env = RxEnv(dut, watchdog_cycles=600000)
    await env.start()
    await env.configure(num_sta=stations, stations=range(stations), tick_div=TICK_DIV,
                        reo_timeout=REO_TICKS)
    env.host_ready_prob = 1.0
    for sta in range(stations):
        await env.agr_add(sta, TID, WIN_CODE, 0)
    return env


def check_bound(env, name):
    """Every in-order MPDU against the in-order row of section 12.

    A timeout is seen at the ports only through the descriptor that leaves with its SKIP,
    the first frame held behind the gap. It was applied no earlier than REO_TIMEOUT - 1
    ticks after that frame's handshake and no later than PORT_AFTER cycles before the
    descriptor left, and it is counted whenever that span meets the MPDU's span. Every TID
    has a timeout here, so the row's sweep term applies while any frame is held.
    """
    earliest = (REO_TICKS - 1) * TICK_DIV
    skips = sorted((env.latencies[addr][0] + earliest, env.latencies[addr][1] - PORT_AFTER)
                   for addr, delivery in env.results.items() if delivery.skip)
    skip_starts = [start for start, _ in skips]
    held = sorted(env.latencies[addr] for addr in env.sent if addr not in env.allowances)
    held_end = []
    for _, left in held:
        held_end.append(max(left, held_end[-1]) if held_end else left)

    rows = []
    for addr, allowance in env.allowances.items():
        handshake, left = env.latencies[addr]
        if env.stalled(handshake, left):
            continue
        timeouts = sum(1 for _, end in skips[:bisect_right(skip_starts, left)]
                       if end >= handshake - TIMEOUT_BEFORE)
        base = IN_ORDER_LIMIT + allowance + TIMEOUT_CYCLES * timeouts
        started = bisect_right(held, (left, float("inf")))
        holding = started > 0 and held_end[started - 1] >= handshake
        bound = base * 4 // 3 + 1 if holding else base
        record = env.sent[addr]
        rows.append((left - handshake - bound, left - handshake, bound, allowance, timeouts,
                     record.sta, record.sn))
    assert rows, f"{name}: no MPDU was taken as in order"
    rows.sort(reverse=True)
    late = [row for row in rows if row[0] > 0]
    latest = max(rows, key=lambda row: row[1])
    env.log.info("%s: %d records, %d gaps skipped, at most %d sessions holding frames; %d"
                 " in-order MPDUs, closest to the bound %d cycles against %d (at-once %d,"
                 " timeouts %d, sta %d sn %d), latest %d cycles against %d; %d past the bound",
                 name, len(env.results), len(skips), env.model.holding_peak, len(rows),
                 *rows[0][1:], latest[1], latest[2], len(late))
    assert not late, (f"{name}: {len(late)} in-order MPDUs past their section 12 bound"
                      f" (excess, cycles, bound, at-once, timeouts, sta, sn): {late[:6]}")


# ============================================================================
# Random load
# ============================================================================

async def offer(env, radio, next_sn, end):
    """MPDUs of the radio's stations at random until the end cycle, some numbers skipped."""
    stations = range(radio, STATIONS, N_RADIO)
    queued = deque()
    while env.cycle < end:
        while len(queued) < QUEUE_DEPTH:
            sta = env.rng.choice(stations)
            sn = next_sn[sta]
            while env.rng.random() < SKIP_SHARE:
                sn = sn_add(sn, 1)
            next_sn[sta] = sn_add(sn, 1)
            queued.append(env.send_nowait(radio, env.mpdu(sta, TID, sn)))
        await queued.popleft().done.wait()


@case("load")
async def sweep_load(dut):
    """Three radios keep the input full for 48 sessions whose gaps end by timeout."""
    env = await start_env(dut, STATIONS)
    next_sn = dict.fromkeys(range(STATIONS), 0)
    end = env.cycle + RUN_CYCLES
    radios = [cocotb.start_soon(offer(env, radio, next_sn, end)) for radio in range(N_RADIO)]
    for task in radios:
        await task
    await env.drain()
    check_bound(env, "sweep load")


# ============================================================================
# Timeouts of many sessions at once
# ============================================================================

BURST_STA   = range(0, 48)     # sessions whose gaps time out together
ORDER_STA   = range(48, 96)    # sessions that stay in order
BURST_HELD  = (1, 3, 5, 7)     # held frames, each behind a lost position
ORDER_COUNT = 1200             # in-order records per radio


@case("burst")
async def sweep_burst(dut):
    """Forty-eight sessions hold four frames, each behind a lost position, handed over
    together so that their timeouts fall due together and chain, while three radios
    offer in-order MPDUs of 48 other sessions in every cycle."""
    env = await start_env(dut, len(BURST_STA) + len(ORDER_STA))
    for index, sta in enumerate(BURST_STA):
        for sn in BURST_HELD:
            env.send_nowait(index % N_RADIO, env.mpdu(sta, TID, sn))
    await env.inputs_idle()

    next_sn = {}
    for radio in range(N_RADIO):
        stations = ORDER_STA[radio::N_RADIO]
        for _ in range(ORDER_COUNT):
            sta = env.rng.choice(stations)
            env.send_nowait(radio, env.mpdu(sta, TID, next_sn.get(sta, 0)))
            next_sn[sta] = next_sn.get(sta, 0) + 1
    await env.inputs_idle()
    await env.drain(200000)
    check_bound(env, "sweep burst")
