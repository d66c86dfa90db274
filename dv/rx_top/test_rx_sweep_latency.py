# ============================================================================
# test_rx_sweep_latency.py  In-order latency under the timeout sweep's load
# ============================================================================

from collections import deque

import cocotb

from rx_model.records import N_RADIO, sn_add
from rx_tb.env import IN_ORDER_LIMIT, RxEnv

# In-order bound of section 12 under this load. The row gives the timeout sweep
# no cycles of its own, so this is the bound of every in-order MPDU.
LATENCY_LIMIT = IN_ORDER_LIMIT

STATIONS    = 48
TID         = 0
WIN_CODE    = 3            # window 1,024
TICK_DIV    = 8
REO_TICKS   = 60
SKIP_SHARE  = 0.1
RUN_CYCLES  = 40000
QUEUE_DEPTH = 4            # records queued at each source, so that tvalid stays high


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


@cocotb.test()
async def sweep_load(dut):
    """Three radios keep the input full for 48 sessions whose gaps end by timeout."""
    env = RxEnv(dut)
    await env.start()
    await env.configure(num_sta=STATIONS, stations=range(STATIONS), tick_div=TICK_DIV,
                        reo_timeout=REO_TICKS)
    env.host_ready_prob = 1.0
    for sta in range(STATIONS):
        await env.agr_add(sta, TID, WIN_CODE, 0)

    next_sn = dict.fromkeys(range(STATIONS), 0)
    end = env.cycle + RUN_CYCLES
    radios = [cocotb.start_soon(offer(env, radio, next_sn, end)) for radio in range(N_RADIO)]
    for task in radios:
        await task
    await env.drain()

    # Figures, then the bound
    frames = env.in_order_frames()
    assert frames, "no MPDU was taken as in order"
    over = [row for row in frames if row[0] > LATENCY_LIMIT + row[1]]
    closest = max(frames, key=lambda row: row[0] - row[1])
    latest = max(frames)
    skips = sum(1 for delivery in env.results.values() if delivery.skip)
    env.log.info("sweep load: %d records, %d gaps skipped, at most %d sessions holding frames;"
                 " %d in-order MPDUs, closest to the bound %d cycles with an allowance of %d"
                 " (%s), latest %d cycles with an allowance of %d (%s); %d past %d cycles plus"
                 " the allowance", len(env.results), skips, env.model.holding_peak, len(frames),
                 closest[0], closest[1], env.results[closest[2]], latest[0], latest[1],
                 env.results[latest[2]], len(over), LATENCY_LIMIT)
    env.check_latency([env.sent[addr] for addr in env.allowances], limit=LATENCY_LIMIT)
