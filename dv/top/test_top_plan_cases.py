# ============================================================================
# test_top_plan_cases.py  Directed top-level cases of the test plan
# ============================================================================

from collections import Counter
from dataclasses import replace
from fractions import Fraction

import cocotb
from cocotb.triggers import RisingEdge, Timer

from model.aud_model import RETURNED
from model.records import (BE, CLASS_RSVD, EAPOL, EXPIRED, MGMT, N_BLOCK, NO_STATION,
                           REASON_NAME, SN_MOD, STATUS_NAME, VI, VO, ba_header_word, mpdu_cost)
from tb.env import CLOCK_NS, start_env
from tb.probe import TXOP_MAX
from tb.service import reason, station

# One testlist entry per group selects its tests with +plan=<group>
SELECTED = cocotb.plusargs.get("plan")

RATE        = 50000
ALL_ONES    = (1 << 64) - 1
UNIT        = 1024      # cycles per lifetime unit at TICK_DIV 1
LATENCY_MAX = 40


def plan_test(group="main"):
    return cocotb.test(skip=SELECTED not in (None, group))


def frame_of(env, desc):
    return env.model.frames[desc.cookie]


def all_returned(env, descs):
    return all(frame_of(env, desc).state == RETURNED for desc in descs)


def statuses(env, descs):
    return Counter(STATUS_NAME[frame_of(env, desc).status] for desc in descs
                   if frame_of(env, desc).state == RETURNED)


def bars_of(env, sta, tid):
    return [entry[:4] for entry in env.model.bars_seen if entry[1:3] == (sta, tid)]


def quiet_radios(env):
    for radio in env.radios:
        radio.configure(loss=0.0, ssn_shift=0.0)


def overcharged_radios(env):
    """Radios that report more airtime than the estimate.

    The correction then leaves the deficit at or below zero, so the next
    batch of a station follows a new credit (section 7.2). A positive
    correction of a deficit lost with the backlog could cut that batch after
    its first MPDU, which section 5.2 allows, and these cases expect whole
    batches.
    """
    quiet_radios(env)
    for radio in env.radios:
        radio.measured = lambda batch: int(batch.estimate() * 1.1) + 16


async def serve(env, radio, ac, done, limit, txop=60000, lost=None, gap=16):
    """Request and complete batches on one radio until done() holds.

    Returns the batches as (request cycle, beats, batch) and the empty
    batches counted by reason.
    """
    start = env.cycle
    batches, empty = [], Counter()
    while not done():
        if env.cycle - start > limit:
            raise AssertionError(f"radio {radio.index} still serving after {limit} cycles,"
                                 f" {len(batches)} batches, empty {dict(empty)}")
        request_cycle, beats, batch = await radio.request(ac, txop)
        if batch is None:
            empty[REASON_NAME[reason(beats)]] += 1
            await env.cycles(gap)
            continue
        batches.append((request_cycle, beats, batch))
        radio.complete(batch, lost=lost(batch) if lost else set())
    return batches, empty


async def wait_for(env, condition, limit, what, step=16):
    start = env.cycle
    while not condition():
        if env.cycle - start > limit:
            raise AssertionError(f"{what} not seen within {limit} cycles")
        await env.cycles(step)
    return env.cycle - start


def record_returns(env):
    """Log (cycle, cookie, status) of every completion record as the model takes it."""
    returns = []
    egress = env.model.egress

    def logged(word, cycle):
        returns.append((cycle, word >> 96 & 0xFFFFFFFF, word >> 64 & 0xF))
        egress(word, cycle)

    env.model.egress = logged
    return returns


async def ba_drained(env, radio, limit=2000):
    await wait_for(env, radio.ba.idle, limit, f"completion drain on radio {radio.index}", step=4)


# ============================================================================
# Station staged for a radio that does not ask
# ============================================================================

SHARED_LIFETIME = 16   # units
HEAVY_QUANTUM   = 4266  # weight 15 gives 63,990, just below TXOP_LIMIT


async def shared_stage(dut, variant):
    env = await start_env(dut, watchdog_cycles=150000)
    await env.set_tick_div(1)
    heavy = variant == "heavy"
    await env.configure_ac(BE, lifetime=SHARED_LIFETIME,
                           **({"quantum": HEAVY_QUANTUM} if heavy else {}))
    quiet_radios(env)
    shared, competitor, video = 10, 11, 12
    await env.configure_station(shared, station(radios=0b011, max_mpdus=8))
    await env.set_rates(shared, RATE)
    if variant in ("competitor", "heavy"):
        await env.configure_station(competitor, station(radios=0b010, max_mpdus=8,
                                                        weight=15 if heavy else 1))
        await env.configure_station(video, station(radios=0b001, max_mpdus=8))
        await env.set_rates(competitor, RATE)
        await env.set_rates(video, RATE)
        for _ in range(1000 if heavy else 96):
            env.send(competitor, 0, 400)
        for _ in range(40):
            env.send(video, 4, 400)

    frames = [env.send(shared, tid, 400) for tid in (0, 3) for _ in range(20)]
    await env.ingress_idle()
    await env.cycles(80)
    radio0, radio1 = env.radios[0], env.radios[1]

    # Radio 0 takes the station once, then asks for VI only
    if variant != "never":
        _, beats, batch = await radio0.request_batch(BE, 60000)
        assert batch is not None and batch.sta == shared, \
            f"radio 0 alone on the ring got no batch of station {shared}, reason {reason(beats)}"
        radio0.complete(batch, lost=set())
        await ba_drained(env, radio0)
    if variant in ("competitor", "heavy"):
        radio0.configure(acs=(VI,), txop=(60000, 60000), loss=0.0, ssn_shift=0.0)
        radio0.start()

    # Radio 1 must serve the station before its frames expire
    start = env.cycle
    limit = (SHARED_LIFETIME + 1) * UNIT
    batches, empty = await serve(env, radio1, BE, lambda: all_returned(env, frames), limit)
    served = [(request_cycle, batch) for request_cycle, _, batch in batches
              if batch.sta == shared]
    shares = Counter(batch.sta for _, _, batch in batches)
    env.report(f"shared staging, radio 0 {variant}", [
        ("first batch of the station on radio 1", f"{served[0][0] - start} cycles"
         if served else "none"),
        ("radio 1 batches per station", dict(shares)),
        ("radio 1 empty batches", dict(empty)),
        ("statuses of the station's frames", dict(statuses(env, frames))),
    ])
    assert served, f"station {shared} never served on radio 1"
    seen = statuses(env, frames)
    assert seen == Counter(OK=len(frames)), \
        f"station {shared} frames {dict(seen)}, every frame must be acknowledged"

    radio1.configure(acs=(BE,), txop=(60000, 60000), loss=0.1, ssn_shift=0.0)
    radio1.start()
    await env.drain(limit=100000)
    await env.check_quiescent()


@plan_test()
async def shared_stage_never_asked(dut):
    """Station on radios 0 and 1, radio 0 never asks for BE, radio 1 must serve it."""
    await shared_stage(dut, "never")


@plan_test()
async def shared_stage_stops_asking(dut):
    """Radio 0 serves the station once and stops asking for BE, radio 1 must serve it."""
    await shared_stage(dut, "stops")


@plan_test()
async def shared_stage_with_competitor(dut):
    """As shared_stage_stops_asking, with a backlogged station on radio 1 and VI on radio 0."""
    await shared_stage(dut, "competitor")


@plan_test()
async def shared_stage_heavy_competitor(dut):
    """As shared_stage_with_competitor, the other station with weight 15.

    Its credit of 63,990 lies just below TXOP_LIMIT, so it stays eligible for
    about 95 batches of a round, and the
    shared station can reach radio 1 only once that credit is spent. That is
    well inside the 16-unit lifetime.
    """
    await shared_stage(dut, "heavy")


# ============================================================================
# Fairness across the rate range
# ============================================================================

FAIR_OVERHEAD = 60000
FAIR_QUANTUM  = 65535
FAIR_WARMUP   = 60
FAIR_BATCHES  = 4000
FAIR_ERROR    = 0.03

# Station, weight, rate code, MPDU length, MPDU limit, frames kept per TID
FAIR_STATIONS = [
    (200, 4, 4,     1500, 4,  4),
    (201, 4, 65535, 1500, 16, 64),
    (202, 1, 1000,  1500, 4,  8),
    (203, 2, 300,   1000, 4,  8),
    (204, 3, 20000, 800,  4,  16),
]


@plan_test("fairness")
async def fairness_rate_extremes(dut):
    """Airtime shares with stations at rate codes 4 and 65,535 sending 1,500-byte MPDUs.

    A 1,500-byte MPDU at code 4 lasts 192,512 units of 1/16 us, beyond what
    WEIGHT x QUANTUM reaches with weight 1 (QUANTUM is at most 65,535), so
    the two stations carry weight 4 and the rule of the weighted share holds
    with WEIGHT x QUANTUM 262,140 and TXOP_LIMIT 262,143. An overhead of
    60,000 units makes every batch long in airtime, so that a round of the
    ring takes about a dozen short batches.
    """
    env = await start_env(dut, watchdog_cycles=900000)
    await env.set_overhead(0, FAIR_OVERHEAD)
    await env.configure_ac(BE, txop=TXOP_MAX, quantum=FAIR_QUANTUM)
    weights, lengths, levels, codes = {}, {}, {}, {}
    for sta, weight, code, length, limit, level in FAIR_STATIONS:
        credit = weight * FAIR_QUANTUM
        largest = FAIR_OVERHEAD + Fraction(512 * mpdu_cost(length), code)
        assert largest <= credit <= TXOP_MAX, f"station {sta} breaks the fairness rule"
        weights[sta], lengths[sta], levels[sta], codes[sta] = weight, length, level, code
        await env.configure_station(sta, station(weight=weight, max_bytes=(1 << 24) - 1,
                                                 max_mpdus=limit))
        await env.set_rate(0, sta, code)
    await env.rate_source.wait()
    await env.cycles(80)

    async def feeder():
        while True:
            for sta, level in levels.items():
                for tid in (0, 3):
                    queue = env.model.queue(sta, tid)
                    for _ in range(max(0, level - len(queue.fresh) - len(queue.retries))):
                        env.send(sta, tid, lengths[sta])
            await Timer(CLOCK_NS * 100, unit="ns")

    feeding = cocotb.start_soon(feeder())
    await env.cycles(600)
    radio = env.radios[0]
    radio.configure(acs=(BE,), txop=(TXOP_MAX, TXOP_MAX), gap=(0, 0), loss=0.05,
                    delay=(10, 40), jitter=0.05, idle_gap=8)
    start = env.cycle
    radio.start()
    while len(radio.batches) < FAIR_WARMUP + FAIR_BATCHES:
        await env.wait_cycles(2000)
    radio.running = False
    cycles = env.cycle - start
    feeding.cancel()
    await radio.stop()
    measured = radio.batches[FAIR_WARMUP:FAIR_WARMUP + FAIR_BATCHES]

    # Shares of the measured airtime
    airtime = Counter()
    for batch in measured:
        airtime[batch.sta] += batch.measured
    total = sum(airtime.values())
    weight_sum = sum(weights.values())
    rows, errors = [], {}
    for sta in sorted(weights, key=lambda sta: codes[sta]):
        errors[sta] = airtime[sta] / total / (weights[sta] / weight_sum) - 1
        count = sum(1 for batch in measured if batch.sta == sta)
        mpdus = sum(len(batch.frames) for batch in measured if batch.sta == sta)
        rows.append((f"station {sta} weight {weights[sta]} code {codes[sta]:5d}",
                     f"{count:4d} batches, {mpdus:5d} MPDUs, share error {errors[sta]:+.2%}"))
    rows.append(("cycles per batch", f"{cycles / len(radio.batches):.1f}"))
    env.report(f"airtime shares over {len(measured)} batches", rows)
    worst = max(errors, key=lambda sta: abs(errors[sta]))
    radio.configure(acs=(BE,), txop=(TXOP_MAX, TXOP_MAX), gap=(0, 0), loss=0.0,
                    delay=(10, 40), idle_gap=8)
    radio.start()
    await env.drain(limit=100000)
    await env.check_quiescent()
    assert abs(errors[worst]) <= FAIR_ERROR, \
        f"airtime share of station {worst} off by {errors[worst]:+.2%}"


# ============================================================================
# BlockAckReq after an expired retry
# ============================================================================

SWEEP_WAIT = 100000


async def expired_retry(dut, wait_for_sweep):
    env = await start_env(dut, watchdog_cycles=250000)
    await env.set_tick_div(1)
    quiet_radios(env)
    sta, tid = 20, 0
    last, other = env.radios[1], env.radios[0]
    await env.configure_station(sta, station(radios=0b011, max_mpdus=64))
    await env.set_rates(sta, RATE)

    # Prefix takes SN 0 to 99
    prefix = [env.send(sta, tid, 200) for _ in range(100)]
    await env.ingress_idle()
    await serve(env, last, BE, lambda: all_returned(env, prefix), limit=20000)
    assert env.model.queue(sta, tid).next_sn == 100

    # SN 100 to 110 in one batch, the first lost
    await env.configure_ac(BE, lifetime=2)
    frames = [env.send(sta, tid, 200) for _ in range(11)]
    await env.ingress_idle()
    await env.cycles(80)
    _, beats, batch = await last.request_batch(BE, 60000)
    assert batch is not None and batch.sns == list(range(100, 111)), \
        f"batch {batch.sns if batch else reason(beats)}, expected SN 100 to 110"
    last.complete(batch, lost={100})
    await ba_drained(env, last)
    before = len(bars_of(env, sta, tid))
    head = frame_of(env, frames[0])
    await wait_for(env, lambda: env.model.expiry(head, env.cycle)[1], 5 * UNIT,
                   "expiry of the retry")

    # A request of the other radio finds no station, and the aging sweep releases the retry
    path = "aging sweep"
    if not wait_for_sweep and head.state != RETURNED:
        _, beats, empty = await other.request(BE, 60000)
        assert empty is None and reason(beats) == NO_STATION, \
            f"radio 0 got reason {reason(beats)} for a queue holding one expired retry"
        path = "aging sweep, after a request answered NO_STATION"
    waited = await wait_for(env, lambda: head.state == RETURNED, SWEEP_WAIT,
                            "EXPIRED record of SN 100", step=256)
    path += f", {waited} cycles after certain expiry"
    assert head.status == EXPIRED, f"SN 100 returned {STATUS_NAME[head.status]}"
    await wait_for(env, lambda: len(bars_of(env, sta, tid)) > before, 4000,
                   "BlockAckReq after the release")
    await env.cycles(3000)
    bars = bars_of(env, sta, tid)[before:]
    stamps = [entry[4] for entry in env.model.bars_seen if entry[1:3] == (sta, tid)][before:]
    env.report("BlockAckReq after an expired retry", [
        ("released by", path),
        ("requests (radio, sta, tid, ssn)", bars),
        ("EXPIRED record of SN 100", f"cycle {head.returned_cycle}"),
        ("request cycles", stamps),
    ])
    assert bars == [(1, sta, tid, 111)], \
        f"BlockAckReq requests {bars}, expected one on radio 1 with window start 111"

    # The queue goes on from SN 111
    await env.configure_ac(BE, lifetime=0)
    following = [env.send(sta, tid, 200) for _ in range(5)]
    await env.ingress_idle()
    await env.cycles(80)
    _, beats, batch = await other.request_batch(BE, 60000)
    assert batch is not None and batch.sns == list(range(111, 116)), \
        f"next batch {batch.sns if batch else reason(beats)}, expected SN 111 to 115"
    other.complete(batch, lost=set())
    await wait_for(env, lambda: all_returned(env, following), 4000, "records of SN 111 to 115")
    await env.drain(limit=20000)
    await env.check_quiescent()


@plan_test()
async def expired_retry_bar_lane(dut):
    """SN 100 to 110 sent, 100 lost and expired, met by a request of another radio.

    The station is not servable once its only frame is withheld, so the
    request gets NO_STATION and the aging sweep releases the retry.
    """
    await expired_retry(dut, wait_for_sweep=False)


@plan_test()
async def expired_retry_bar_sweep(dut):
    """As expired_retry_bar_lane, with the radios idle until the aging sweep releases it."""
    await expired_retry(dut, wait_for_sweep=True)


# ============================================================================
# Matching completion with an invalid start SN
# ============================================================================


@plan_test()
async def bad_start_sn(dut):
    """Start SN after next_sn on a matching completion, then a delete with one in flight."""
    env = await start_env(dut, watchdog_cycles=150000)
    quiet_radios(env)
    sta, tid = 30, 5
    radio = env.radios[2]
    proto = 1 << 6
    await env.configure_station(sta, station(radios=0b100, max_mpdus=8, win=(1,) * 8))
    await env.set_rates(sta, RATE)
    frames = [env.send(sta, tid, 300) for _ in range(20)]
    await env.ingress_idle()
    await env.cycles(80)
    _, beats, first = await radio.request_batch(VI, 60000)
    assert first is not None and first.sns == list(range(8)), \
        f"first batch {first.sns if first else reason(beats)}"
    next_sn = env.model.queue(sta, tid).next_sn
    rows = []

    # Offsets 1 and 2,047 are errors, 2,048 is a start before the batch
    cases = [
        (1,    1,  [ALL_ONES],      True),
        (2047, 16, [ALL_ONES] * 16, True),
        (2048, 1,  [ALL_ONES],      False),
    ]
    batch = first
    for offset, beats_count, bitmap, error in cases:
        ssn = (next_sn + offset) % SN_MOD
        radio.complete(batch, ssn=ssn, beats=beats_count, bitmap=bitmap)
        await ba_drained(env, radio)
        await env.cycles(100)
        irq = await env.check_irq()
        assert bool(irq & proto) == error, \
            f"start SN {ssn} (next_sn + {offset}): IRQ_STATUS {irq:#x}"
        _, beats, batch = await radio.request_batch(VI, 60000)
        assert batch is not None and (batch.sta, batch.tid) == (sta, tid), \
            f"station {sta} TID {tid} not served after start SN next_sn + {offset}," \
            f" reason {reason(beats)}"
        assert batch.sns == first.sns, \
            f"after start SN next_sn + {offset}: batch {batch.sns}, retries {first.sns}"
        rows.append((f"start SN next_sn + {offset}", f"PROTO_ERR {int(bool(irq & proto))},"
                     f" retries sent again {batch.sns[0]} to {batch.sns[-1]}"))

    # Delete with a batch in flight whose completion carries a bad start SN
    radio.complete(batch, lost={batch.sns[2]})
    await ba_drained(env, radio)
    await env.cycles(100)
    _, beats, batch = await radio.request_batch(VI, 60000)
    assert batch is not None and batch.sta == sta, \
        f"no batch after recovery, reason {reason(beats)}"
    await env.delete_station(sta)
    await env.cycles(40)
    queue = env.model.queue(sta, tid)
    radio.complete(batch, ssn=(queue.next_sn + 1) % SN_MOD, bitmap=[ALL_ONES])
    await ba_drained(env, radio)
    start = env.cycle
    await env.wait_delete(sta, limit=20000)
    rows.append(("delete after the bad completion", f"done in {env.cycle - start} cycles"))
    rows.append(("statuses", dict(statuses(env, frames))))
    env.report("completion with an invalid start SN", rows)
    await env.drain(limit=20000)
    await env.check_quiescent()


@plan_test()
async def bad_start_sn_retry_limit(dut):
    """A start SN error on the last allowed try returns RETRY_LIMIT and asks for a BlockAckReq."""
    env = await start_env(dut, watchdog_cycles=100000)
    overcharged_radios(env)
    sta, tid = 31, 4
    radio = env.radios[2]
    await env.configure_ac(VI, retry=2)
    await env.configure_station(sta, station(radios=0b100, max_mpdus=8, win=(0,) * 8))
    await env.set_rates(sta, RATE)
    frames = [env.send(sta, tid, 300) for _ in range(6)]
    await env.ingress_idle()
    await env.cycles(80)
    _, beats, batch = await radio.request_batch(VI, 60000)
    assert batch is not None and batch.sns == list(range(6)), \
        f"first batch {batch.sns if batch else reason(beats)}"
    radio.complete(batch, lost=set(batch.sns))
    await ba_drained(env, radio)
    await env.cycles(100)
    _, beats, batch = await radio.request_batch(VI, 60000)
    assert batch is not None and batch.sns == list(range(6)), \
        f"retry batch {batch.sns if batch else reason(beats)}"

    radio.complete(batch, ssn=7, bitmap=[ALL_ONES])
    await ba_drained(env, radio)
    await wait_for(env, lambda: all_returned(env, frames), 4000, "RETRY_LIMIT records")
    await wait_for(env, lambda: bars_of(env, sta, tid), 4000, "BlockAckReq after RETRY_LIMIT")
    await env.cycles(1000)
    irq = await env.check_irq()
    bars = bars_of(env, sta, tid)
    env.report("start SN error on the last try", [
        ("statuses", dict(statuses(env, frames))),
        ("IRQ_STATUS", f"{irq:#x}"),
        ("requests (radio, sta, tid, ssn)", bars),
    ])
    assert statuses(env, frames) == Counter(RETRY_LIMIT=len(frames))
    assert irq & 1 << 6, f"IRQ_STATUS {irq:#x} without PROTO_ERR of radio 2"
    assert bars == [(2, sta, tid, 6)], f"BlockAckReq requests {bars}, expected (2, {sta}, {tid}, 6)"

    following = [env.send(sta, tid, 300) for _ in range(3)]
    await env.ingress_idle()
    await env.cycles(80)
    _, beats, batch = await radio.request_batch(VI, 60000)
    assert batch is not None and batch.sns == [6, 7, 8], \
        f"next batch {batch.sns if batch else reason(beats)}, expected SN 6 to 8"
    radio.complete(batch, lost=set())
    await wait_for(env, lambda: all_returned(env, following), 4000, "records of SN 6 to 8")
    await env.drain(limit=20000)
    await env.check_quiescent()


# ============================================================================
# EAPOL ahead of expired data on a sleeping station
# ============================================================================

SLEEP_UNITS = 16
WRAP_UNITS  = 1 << 16


@plan_test()
async def eapol_ahead_of_expired_data(dut):
    """EAPOL, data, management, data on a sleeping station, asleep for 16 lifetimes."""
    env = await start_env(dut, watchdog_cycles=150000)
    await env.set_tick_div(1)
    await env.configure_ac(VO, lifetime=1)
    quiet_radios(env)
    sta, tid = 40, 6
    radio = env.radios[0]
    cfg = await env.configure_station(sta, station(sleep=True, max_mpdus=32))
    await env.set_rates(sta, RATE)

    eapol = env.send(sta, tid, 120, EAPOL)
    data = [env.send(sta, tid, 500) for _ in range(12)]
    mgmt = env.send(sta, tid, 80, MGMT)
    data += [env.send(sta, tid, 500) for _ in range(12)]
    await env.ingress_idle()
    asleep = env.cycle
    await env.cycles(100)
    await env.check_tim()

    # Asleep: never scheduled
    for _ in range(4):
        _, beats, batch = await radio.request(VO, 60000)
        assert batch is None, f"sleeping station {sta} scheduled"
        await env.wait_cycles(UNIT)
    await env.wait_cycles(max(0, SLEEP_UNITS * UNIT - (env.cycle - asleep)))
    await env.check_tim()
    slept = env.cycle - asleep

    # Awake: both lossless frames leave, every data frame expires unsent
    await env.configure_station(sta, replace(cfg, sleep=False))
    await env.cycles(20)
    batches, empty = await serve(env, radio, VO, lambda: all_returned(env, data + [eapol, mgmt]),
                                 limit=30000)
    sent = [[frame.desc.cookie for frame in batch.frames] for _, _, batch in batches]
    env.report("EAPOL ahead of expired data", [
        ("asleep", f"{slept} cycles, {slept / UNIT:.1f} units, lifetime 1 unit"),
        ("time stamp wrap", f"not reached, {WRAP_UNITS} units need {WRAP_UNITS * UNIT} cycles"
                            f" at TICK_DIV 1"),
        ("batches after wake", sent),
        ("empty batches", dict(empty)),
        ("data statuses", dict(statuses(env, data))),
    ])
    assert sent[:2] == [[eapol.cookie], [mgmt.cookie]], \
        f"batches {sent}, expected the EAPOL frame alone, then the management frame alone"
    data_sent = {desc.cookie for desc in data} & {cookie for batch in sent for cookie in batch}
    assert not data_sent, f"expired data frames sent: {sorted(data_sent)}"
    assert statuses(env, data) == Counter(EXPIRED=len(data)), \
        f"data frames {dict(statuses(env, data))}, all must be EXPIRED"
    assert not any(frame_of(env, desc).sn is not None for desc in data)
    await env.drain(limit=20000)
    await env.check_quiescent()


# ============================================================================
# Counterexamples of the protocol models
# ============================================================================


@plan_test()
async def cx_repeat_after_empty_batches(dut):
    """A repeated completion after 255 empty batches must not match the retry batch."""
    env = await start_env(dut, watchdog_cycles=100000)
    quiet_radios(env)
    sta, tid = 50, 0
    radio = env.radios[1]
    await env.configure_station(sta, station(radios=0b010))
    await env.set_rates(sta, RATE)
    env.send(sta, tid, 200)
    await env.ingress_idle()
    await env.cycles(80)
    _, beats, batch = await radio.request_batch(BE, 60000)
    assert batch is not None and len(batch.frames) == 1, f"no batch, reason {reason(beats)}"
    tag = batch.tag

    # Empty batches keep the tag, so 255 of them must not wrap it
    for _ in range(255):
        _, beats, empty = await radio.request(VO, 60000)
        assert empty is None and reason(beats) == NO_STATION, \
            f"VO request with no VO traffic got reason {reason(beats)}"
    radio.complete(batch, lost=set(batch.sns), ssn=batch.sns[0], beats=0)
    await ba_drained(env, radio)
    await env.cycles(100)
    _, beats, retry = await radio.request_batch(BE, 60000)
    assert retry is not None and retry.sns == batch.sns, \
        f"retry batch {retry.sns if retry else reason(beats)}, expected {batch.sns}"
    assert retry.tag == (tag + 1) % 256, f"retry batch tag {retry.tag}, first batch {tag}"

    # Repeat of the first completion
    radio.send_raw([ba_header_word(sta, tid, batch.sns[0], 0, tag, batch.measured)])
    await ba_drained(env, radio)
    await env.cycles(100)
    irq = await env.check_irq()
    assert irq & 1 << 5, f"IRQ_STATUS {irq:#x} without PROTO_ERR of radio 1"
    radio.complete(retry, lost=set())
    await ba_drained(env, radio)
    env.report("repeated completion after empty batches", [
        ("first batch tag", tag),
        ("retry batch tag", retry.tag),
        ("IRQ_STATUS after the repeat", f"{irq:#x}"),
    ])
    await env.drain(limit=20000)
    await env.check_quiescent()


# Spacers between two enqueues to one empty queue: count and kind
SPACINGS = [
    (0, None),
    (1, "invalid"),
    (1, "other"),
    (2, "invalid"),
    (2, "other"),
    (3, "invalid"),
]


def blocks_bound(counts):
    return sum(-(-count // 4) + 3 for count in counts if count)


@plan_test()
async def cx_enqueue_two_behind(dut):
    """Two enqueues to an empty queue two cycles apart, with and without another queue between."""
    env = await start_env(dut, watchdog_cycles=100000)
    quiet_radios(env)
    radio = env.radios[0]
    stations = [80 + index for index in range(len(SPACINGS))]
    others = [90 + index for index in range(len(SPACINGS))]
    for sta in stations + others:
        await env.configure_station(sta, station())
        await env.set_rate(0, sta, RATE)
    await env.rate_source.wait()
    await env.cycles(80)

    rows, pairs, problems = [], [], []
    for sta, other, (count, kind) in zip(stations, others, SPACINGS):
        before = await env.free_blocks()
        first = len(env.ingress_cycles)
        pair = [env.send(sta, 0, 200)]
        for _ in range(count):
            if kind == "invalid":
                env.send(sta, 0, 200, cls=CLASS_RSVD)
            else:
                env.send(other, 0, 200)
        pair.append(env.send(sta, 0, 200))
        await env.ingress_idle()
        await env.cycles(100)
        used = before - await env.free_blocks()
        stamps = env.ingress_cycles[first:first + count + 2]
        gap = stamps[-1] - stamps[0]
        bound = blocks_bound([2, count if kind == "other" else 0])
        rows.append((f"station {sta}, {count} {kind or 'spacer'}",
                     f"enqueues {gap} cycles apart, {used} blocks taken (bound {bound})"))
        if gap != count + 1:
            problems.append(f"station {sta}: enqueues {gap} cycles apart, {count + 1} intended")
        if used > bound:
            problems.append(f"station {sta}: {used} blocks taken, at most {bound} allowed")
        pairs.append((sta, pair))

    everything = [desc for _, pair in pairs for desc in pair]
    batches, _ = await serve(env, radio, BE, lambda: all_returned(env, everything), 20000)
    for sta, pair in pairs:
        sent = next(([frame.desc.cookie for frame in batch.frames]
                     for _, _, batch in batches if batch.sta == sta), [])
        if sent != [desc.cookie for desc in pair]:
            problems.append(f"station {sta}: first batch sent cookies {sent}, expected"
                            f" {[desc.cookie for desc in pair]}")
    env.report("enqueues two cycles apart", rows)
    assert not problems, "; ".join(problems)
    await env.drain(limit=20000)
    await env.check_quiescent()


async def batch_of(env, radio, ac, sns, what):
    _, beats, batch = await radio.request_batch(ac, 60000)
    assert batch is not None and batch.sns == sns, \
        f"{what}: batch {batch.sns if batch else reason(beats)}, expected SN {sns}"
    return batch


async def blocks_after(env, radio, released=()):
    """Blocks in use once the released frames are back and their blocks free."""
    await ba_drained(env, radio)
    await wait_for(env, lambda: all_returned(env, released), 4000, "completion records")
    await env.cycles(100)
    return N_BLOCK - await env.free_blocks()


@plan_test()
async def cx_block_relinks(dut):
    """Walk and relink cases of the queue state model seen through batches and FREE_BLOCKS."""
    env = await start_env(dut, watchdog_cycles=100000)
    overcharged_radios(env)
    radio = env.radios[0]
    rows = []

    # Send pointer at the end of a full block
    sta = 70
    await env.configure_station(sta, station(max_mpdus=8))
    await env.set_rates(sta, RATE)
    descs = [env.send(sta, 0, 200) for _ in range(9)]
    await env.ingress_idle()
    await env.cycles(80)
    batch = await batch_of(env, radio, BE, list(range(8)), "blocks A and B")
    radio.complete(batch, lost={1})
    used = await blocks_after(env, radio, descs[:1] + descs[2:8])
    rows.append(("send pointer at a block end", f"{used} blocks for 2 frames, 2 expected"))
    assert used <= blocks_bound([2]), f"{used} blocks for 2 frames"
    batch = await batch_of(env, radio, BE, [1, 8], "retry then block C")
    radio.complete(batch, lost=set())
    await wait_for(env, lambda: all_returned(env, descs), 4000, "records of station 70")

    # Retries only after a walk
    sta = 71
    await env.configure_station(sta, station(max_mpdus=8))
    await env.set_rates(sta, RATE)
    descs = [env.send(sta, 0, 200) for _ in range(8)]
    await env.ingress_idle()
    await env.cycles(80)
    batch = await batch_of(env, radio, BE, list(range(8)), "blocks A and B")
    radio.complete(batch, lost={1})
    used_retry = await blocks_after(env, radio, descs[:1] + descs[2:])
    descs.append(env.send(sta, 0, 200))
    await env.ingress_idle()
    used_next = await blocks_after(env, radio)
    rows.append(("retries only after a walk", f"{used_retry} blocks for the retry, {used_next}"
                 f" with the next enqueue, 1 and 1 expected"))
    assert used_retry <= blocks_bound([1]) and used_next <= blocks_bound([2])
    batch = await batch_of(env, radio, BE, [1, 8], "retry then the next enqueue")
    radio.complete(batch, lost=set())
    await wait_for(env, lambda: all_returned(env, descs), 4000, "records of station 71")

    # Dead slots ahead of the front
    sta = 72
    cfg = await env.configure_station(sta, station(max_mpdus=2))
    await env.set_rates(sta, RATE)
    descs = [env.send(sta, 0, 200) for _ in range(7)]
    await env.ingress_idle()
    await env.cycles(80)
    batch = await batch_of(env, radio, BE, [0, 1], "first two")
    radio.complete(batch, lost=set())
    before = await blocks_after(env, radio, descs[:2])
    await env.configure_station(sta, replace(cfg, max_mpdus=5))
    await env.cycles(100)
    batch = await batch_of(env, radio, BE, [2, 3, 4, 5, 6], "five new frames")
    radio.complete(batch, lost=set(batch.sns))
    used = await blocks_after(env, radio)
    rows.append(("dead slots ahead of the front", f"{before} blocks for 5 unsent frames, {used}"
                 f" for 5 retries, 2 expected"))
    assert used <= blocks_bound([5]), f"{used} blocks for 5 retries"
    batch = await batch_of(env, radio, BE, [2, 3, 4, 5, 6], "five retries")
    radio.complete(batch, lost=set())
    await wait_for(env, lambda: all_returned(env, descs), 4000, "records of station 72")

    # Invalid start SN on SN 10 to 13
    sta = 73
    radio = env.radios[2]
    await env.configure_station(sta, station(radios=0b100, max_mpdus=10))
    await env.set_rates(sta, RATE)
    prefix = [env.send(sta, 0, 200) for _ in range(10)]
    await env.ingress_idle()
    await env.cycles(80)
    batch = await batch_of(env, radio, BE, list(range(10)), "prefix")
    radio.complete(batch, lost=set())
    await wait_for(env, lambda: all_returned(env, prefix), 4000, "records of the prefix")
    descs = [env.send(sta, 0, 200) for _ in range(4)]
    await env.ingress_idle()
    await env.cycles(80)
    batch = await batch_of(env, radio, BE, [10, 11, 12, 13], "SN 10 to 13")
    radio.complete(batch, ssn=20, bitmap=[ALL_ONES])
    await ba_drained(env, radio)
    await env.cycles(100)
    irq = await env.check_irq()
    assert irq & 1 << 6, f"IRQ_STATUS {irq:#x} without PROTO_ERR of radio 2"
    batch = await batch_of(env, radio, BE, [10, 11, 12, 13], "retries after start SN 20")
    radio.complete(batch, lost=set())
    await wait_for(env, lambda: all_returned(env, descs), 4000, "records of SN 10 to 13")
    retries = sorted(frame_of(env, desc).failures for desc in descs)
    rows.append(("start SN 20 on SN 10 to 13", f"PROTO_ERR set, retry counts {retries}"))
    env.report("queue state cases", rows)
    await env.drain(limit=20000)
    await env.check_quiescent()


async def enqueue_after_completion(env, radio, delay, sta, tid):
    """Enqueue one frame a set number of cycles after the last completion beat transfers."""
    dut = env.dut
    valid, ready, last = (getattr(dut, f"ba{radio.index}_{name}")
                          for name in ("tvalid", "tready", "tlast"))
    while True:
        await RisingEdge(dut.clk)
        if valid.value and ready.value and last.value:
            break
    handshake = env.cycle
    if delay:
        await env.cycles(delay)
    return handshake, env.send(sta, tid, 200)


RACE_DELAYS = range(0, 41)


async def batch_taking_last(env, radio, count, where):
    """Request batches until one takes the last of count queued frames.

    A station whose deficit is still above zero is served without a new
    credit, and a deficit below the airtime of two MPDUs stops the batch
    after the first one, so the frames may need two batches. Returns the
    last batch and the number of batches.
    """
    taken, batches = 0, 0
    while True:
        _, beats, batch = await radio.request_batch(BE, 60000)
        assert batch is not None, f"{where}: no batch, reason {reason(beats)}"
        taken += len(batch.frames)
        batches += 1
        assert taken <= count, f"{where}: {taken} frames sent of {count}"
        if taken == count:
            return batch, batches
        radio.complete(batch)
        await radio.accepted(batch)


@plan_test()
async def cx_relink_race(dut):
    """An enqueue close to the relink of a queue left with no unsent frame.

    The relink follows the completion by a number of cycles the ports do
    not show, so the enqueue is swept over 0 to 40 cycles after the last
    completion beat, once with every MPDU acknowledged (the queue empties)
    and once with one retry left.
    """
    env = await start_env(dut, watchdog_cycles=200000)
    quiet_radios(env)
    radio = env.radios[0]
    sta, tid = 74, 0
    await env.configure_station(sta, station())
    await env.set_rates(sta, RATE)
    offsets, split = Counter(), Counter()
    for mode in ("all acknowledged", "one retry"):
        for delay in RACE_DELAYS:
            descs = [env.send(sta, tid, 200) for _ in range(2)]
            await env.ingress_idle()
            await env.cycles(80)
            batch, count = await batch_taking_last(env, radio, 2, f"{mode}, delay {delay}")
            split[count] += 1
            late = cocotb.start_soon(enqueue_after_completion(env, radio, delay, sta, tid))
            radio.complete(batch, lost=set() if mode == "all acknowledged" else {batch.sns[0]})
            handshake, desc = await late
            await env.ingress_idle()
            offsets[env.ingress_cycles[-1] - handshake] += 1
            descs.append(desc)
            await serve(env, radio, BE, lambda: all_returned(env, descs), 4000)
    await env.cycles(100)
    free = await env.free_blocks()
    env.report("enqueue against the relink", [
        ("enqueue handshakes after the last completion beat (cycles)",
         f"{min(offsets)} to {max(offsets)}, {sum(offsets.values())} trials"),
        ("FREE_BLOCKS after the trials", free),
        ("trials by batches for the two frames", dict(sorted(split.items()))),
    ])
    await env.drain(limit=20000)
    await env.check_quiescent()
