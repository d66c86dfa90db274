# ============================================================================
# test_rx_timeout_chain.py  Chained gaps skipped by the reorder timeout
# ============================================================================

from collections import defaultdict

import cocotb

from rx_model.records import N_RADIO, SN_MOD, sn_add
from rx_tb.env import RxEnv
from rx_top.test_rx_targets import holding_most, holding_spans, send_schedule

TICK_DIV   = 8
TIMEOUTS   = [5, 10, 15, 20, 25, 30, 35, 40]
SESSIONS   = range(1, 21)
RUNS       = (1, 3)
RUN_FRAMES = (1, 4)
GAP        = (1, 2)
SPREAD     = 1500        # cycles over which the sessions start
RACE_ROOM  = 80          # cycles before the earliest timeout kept free of the session's runs


def session_plan(env, sta):
    """Runs of (cycle offset, [sequence numbers]), each behind a gap that is never sent.

    Later runs arrive before the first gap can time out, because a run that meets a
    timeout of its session has two outcomes that the model cannot choose between.
    """
    rng = env.rng
    start = rng.randrange(SN_MOD)
    room = max(0, (TIMEOUTS[sta % 8] - 1) * TICK_DIV - RACE_ROOM)
    first = rng.randrange(SPREAD)
    count = rng.randint(*RUNS)
    offsets = [first] + sorted(first + rng.randint(0, room) for _ in range(count - 1))
    sn = start
    runs = []
    for at in offsets:
        sn = sn_add(sn, rng.randint(*GAP))
        frames = rng.randint(*RUN_FRAMES)
        runs.append((at, [sn_add(sn, offset) for offset in range(frames)]))
        sn = sn_add(sn, frames)
    return start, runs


def gap_rows(env, records_by_session, gaps):
    """(sta, gap, sn, cycles past the bound, H) for the first frame held behind each gap."""
    spans = holding_spans(env, records_by_session)
    rows = []
    for sta, index, first in gaps:
        handshake, skipped = env.latencies[first.addr]
        most = holding_most(spans, handshake, skipped)
        bound = handshake + (TIMEOUTS[sta % 8] + 1) * TICK_DIV + 4 * most + 64
        rows.append((sta, index, first.sn, skipped - bound, most))
    return rows


@cocotb.test()
async def timeout_chain(dut):
    """Every gap of 1 to 3 in a row is skipped within the bound of its own first frame."""
    env = RxEnv(dut, watchdog_cycles=200000)
    await env.start()
    await env.configure(num_sta=max(SESSIONS) + 1, stations=SESSIONS, tick_div=TICK_DIV,
                        reo_timeout=TIMEOUTS, defrag_timeout=0)
    env.host_ready_prob = 1.0

    # Each skip is measured below against its own bound, so the model's coarser watchdog
    # on late timeouts is left out to let every gap report its figure.
    env.model.late = lambda cycle: []

    plans = {sta: session_plan(env, sta) for sta in SESSIONS}
    for sta in SESSIONS:
        await env.agr_add(sta, sta % 8, 0, plans[sta][0])

    origin = env.cycle + 100
    schedules = defaultdict(list)
    records_by_session = defaultdict(list)
    gaps = []
    for sta in SESSIONS:
        for index, (at, sns) in enumerate(plans[sta][1]):
            records = [env.mpdu(sta, sta % 8, sn) for sn in sns]
            schedules[sta % N_RADIO] += [(origin + at, record) for record in records]
            records_by_session[sta] += records
            gaps.append((sta, index, records[0]))
    tasks = [cocotb.start_soon(send_schedule(env, radio, items))
             for radio, items in schedules.items()]
    for task in tasks:
        await task
    await env.drain(50000)

    rows = gap_rows(env, records_by_session, gaps)
    worst = max(rows, key=lambda row: row[3])
    late = [row for row in rows if row[3] > 0]
    chained = [row for row in rows if row[1] > 0]
    env.log.info("%d gaps (%d after another gap of their session), worst %+d cycles against"
                 " the bound (sta %d, gap %d, sn %d, H %d), %d past it", len(rows),
                 len(chained), worst[3], worst[0], worst[1], worst[2], worst[4], len(late))
    assert not late, (f"{len(late)} gaps skipped past REO_TIMEOUT + 1 ticks plus 4H + 64 cycles"
                      f" from the handshake of their first held frame (sta, gap, sn, cycles"
                      f" past, H): {sorted(late, key=lambda row: -row[3])[:6]}")
