# ============================================================================
# test_top_sched.py  Scheduler cases at scale and of the revision findings
# ============================================================================

from collections import Counter
from dataclasses import replace

import cocotb
from cocotb.triggers import RisingEdge, Timer

from model.aud_model import RETURNED
from model.records import (AC_TIDS, BE, BK, MGMT, N_RADIO, N_STA, NO_STATION, VI, VO,
                           airtime, byte_budget, mpdu_cost)
from tb import regs
from tb.env import CLOCK_NS, start_env
from tb.service import (LATENCY_MAX, Feeder, Requester, all_returned, announce, lead_holds,
                        lead_statement, now_us, reason, set_timing, station, stop_all,
                        wait_until_us)
from tb.traffic import share_errors

# One testlist entry per group selects its tests with +sched=<group>
SELECTED = cocotb.plusargs.get("sched")

RATE = 50000


def sched_test(group):
    return cocotb.test(skip=SELECTED not in (None, group))


async def finish(env, acs=(BE,)):
    await env.start_radios(acs=acs, txop=(60000, 60000), loss=0.0, ssn_shift=0.0)
    await env.drain(limit=1000000)
    await env.check_quiescent()


def check_late(requesters):
    late = [(requester.radio.index,) + entry for requester in requesters
            for entry in requester.late()]
    assert not late, (f"{len(late)} first MPDUs later than {LATENCY_MAX} cycles (radio, request"
                      f" cycle, latency, station): {late[:8]}")


# ============================================================================
# Latency at scale
# ============================================================================

SCALE_STEADY   = {0: [1000, 1001, 1002, 1003], 1: [1004, 1005], 2: [1006, 1007]}
SCALE_LIMITS   = [1, 2, 7, 64, 255, 1024]
SCALE_CYCLES   = 60000
SCALE_WAKE     = 16      # stations woken per wave
SCALE_PERIOD   = 600     # cycles between waves


@sched_test("scale")
async def latency_at_scale(dut):
    """1,024 stations linked over time on ring (0, BE), three radios asking back to back.

    Most stations sleep, sit outside their TWT period or have spent their
    credit. Waves of sleeping stations are woken and put back to sleep, so
    every station is linked at some point. Each radio has steady stations of
    its own, with MPDU limits from 1 to 1,024, so that no request needs more
    than one failed open. Every batch must start within 40 cycles, and the
    model judges every NO_STATION answer.
    """
    env = await start_env(dut, watchdog_cycles=2000000)
    announce(env, "latency_at_scale", [
        "reset TICK_DIV (480) and NUM_STA (1,024), no lifetime, so the TWT lead holds",
        f"{SCALE_WAKE} stations woken every {SCALE_PERIOD} cycles and put to sleep again"])
    await env.configure_ac(BE, quantum=8000, txop=64000)
    steady = [sta for group in SCALE_STEADY.values() for sta in group]
    churn = [sta for sta in range(N_STA) if sta not in steady]
    now = await now_us(env)
    cfgs = {}
    for index, sta in enumerate(churn):
        if index % 4 == 3:
            # Outside its TWT period, which starts long after the run
            cfg = station(weight=1 + index % 4, max_mpdus=8, twt_start=now + 100000,
                          twt_duration=500, twt_interval=1 << 20)
        else:
            cfg = station(weight=1 + index % 4, max_mpdus=8, sleep=True)
        cfgs[sta] = await env.configure_station(sta, cfg)
    limits = {sta: SCALE_LIMITS[index % len(SCALE_LIMITS)] for index, sta in enumerate(steady)}
    for radio, group in SCALE_STEADY.items():
        for sta in group:
            cfgs[sta] = await env.configure_station(sta, station(
                radios=1 << radio, weight=4, max_mpdus=limits[sta], max_bytes=(1 << 24) - 1))
            await env.set_rate(radio, sta, 65535)
    for sta in churn:
        await env.set_rate(0, sta, RATE)
    await env.rate_source.wait()

    # Two frames for every other station, deep queues for the steady ones
    for sta in churn:
        env.send(sta, 0, 200)
        env.send(sta, 3, 200)
    levels = {(sta, tid): min(1100, 2 * limits[sta] + 4) for sta in steady for tid in (0, 3)}
    feeder = Feeder(env, levels, length=100, period=100).start()
    await env.ingress_idle()
    await env.wait_cycles(4000)
    # The steady queues at their levels before the first request, so that the
    # station with the MPDU limit of 1,024 can fill a batch of 1,024: the feeder
    # fills at well under one descriptor per cycle, and a request that came
    # sooner took the 735 frames then queued
    fill_start = env.cycle
    while any(len(env.model.queue(sta, tid).fresh) < level
              for (sta, tid), level in levels.items()):
        assert env.cycle - fill_start < 100000, "steady queues not filled in 100,000 cycles"
        await env.wait_cycles(500)

    async def waves():
        sleepers = [sta for sta in churn if cfgs[sta].sleep]
        position = 0
        while True:
            chosen = [sleepers[(position + step) % len(sleepers)] for step in range(SCALE_WAKE)]
            position += SCALE_WAKE
            for sta in chosen:
                await env.configure_station(sta, replace(cfgs[sta], sleep=False))
            await env.wait_cycles(SCALE_PERIOD // 2)
            for sta in chosen:
                await env.configure_station(sta, cfgs[sta])
                queue = env.model.queue(sta, 0)
                if not queue.fresh and not queue.retries:
                    env.send(sta, 0, 200)
            await env.wait_cycles(SCALE_PERIOD // 2)

    churning = cocotb.start_soon(waves())
    requesters = [Requester(env, radio, (BE,), txop=64000, delay=(10, 60)).start()
                  for radio in range(N_RADIO)]
    start = env.cycle
    while env.cycle - start < SCALE_CYCLES:
        await env.wait_cycles(5000)
    churning.cancel()
    await stop_all(requesters)
    feeder.stop()
    counts = Counter(len(batch.frames) for requester in requesters
                     for _, _, _, batch in requester.answers if batch is not None)
    woken = sum(1 for sta in churn if any(queue.takes for tid in (0, 3)
                                          for queue in [env.model.queue(sta, tid)]))
    env.report("latency at scale", [(f"radio {requester.radio.index}", requester.summary())
                                    for requester in requesters] + [
        ("batch sizes (MPDUs: count)", dict(sorted(counts.items()))),
        ("churning stations served", woken),
    ])
    assert max(counts) >= 1024 and min(counts) == 1, f"batch sizes {sorted(counts)}"
    for sta in churn:
        await env.configure_station(sta, replace(cfgs[sta], sleep=False, twt_duration=0))
    await finish(env)
    # The latency figure last, so that every other check has run
    check_late(requesters)


# ============================================================================
# RV-01: heavy station last in its round, batches cut by limits
# ============================================================================

CUT_QUANTUM = 3000
CUT_TXOP    = 16000
CUT_CODE    = 8000
CUT_LENGTH  = 200
CUT_BATCHES = 2400
CUT_WARMUP  = 200
CUT_ERROR   = 0.03


@sched_test("rv01")
async def rv01_cut_batches_heavy_last(dut):
    """Batches cut by window, byte and MPDU limits, with the weight-4 station last in the round.

    Stations 1 to 3 (weight 1) are cut by a window of 64, a byte limit of 32
    MPDUs and an MPDU limit of 16. Station 4 (weight 4) is cut by its window
    and joins the ring last, so that taking it empties the current list. Its
    airtime share must still be within 3% of its weighted share, and the model
    checks each station's credits against its deficit at every take.
    """
    env = await start_env(dut, watchdog_cycles=3000000)
    credit = CUT_QUANTUM
    mpdu_air = 640 + 512 * mpdu_cost(CUT_LENGTH) / CUT_CODE
    announce(env, "rv01", [
        f"QUANTUM {CUT_QUANTUM}, TXOP_LIMIT {CUT_TXOP}: weight x quantum {credit} to"
        f" {4 * credit}, one MPDU with the overhead {mpdu_air:.0f} units, so the fairness"
        f" rule holds",
        f"{CUT_LENGTH}-byte frames at code {CUT_CODE}, so a window of 64 or a cut of 32 or 16"
        f" MPDUs ends a batch well before the deficit does",
        f"shares over {CUT_BATCHES} batches after {CUT_WARMUP}, loss 0, 5% airtime jitter",
        "NUM_STA 16, so that the model judges NO_STATION answers against a short settle bound"])
    env.model.sched.strict = True
    await env.set_num_sta(16)
    await env.configure_ac(BE, quantum=CUT_QUANTUM, txop=CUT_TXOP)
    limits = {
        1: dict(win=(0,) * 8, max_mpdus=1024),
        2: dict(max_bytes=32 * mpdu_cost(CUT_LENGTH), max_mpdus=1024),
        3: dict(max_mpdus=16),
        4: dict(win=(0,) * 8, max_mpdus=1024, weight=4),
    }
    weights = {}
    for sta, values in limits.items():
        cfg = await env.configure_station(sta, station(**{**dict(max_bytes=1 << 20), **values}))
        weights[sta] = cfg.weight
        await env.set_rate(0, sta, CUT_CODE)
    await env.rate_source.wait()

    # The heavy station joins last. Two feeders would share the ingress, and
    # one that wakes while the other's refill is still queued skips its turn,
    # so a single feeder tops up all four stations.
    feeder = Feeder(env, {(sta, tid): 200 for sta in (1, 2, 3) for tid in (0, 3)},
                    length=CUT_LENGTH).start()
    await env.wait_cycles(3000)
    feeder.levels.update({(4, tid): 200 for tid in (0, 3)})
    await env.wait_cycles(1000)
    radio = env.radios[0]
    radio.configure(acs=(BE,), txop=(CUT_TXOP, CUT_TXOP), gap=(0, 0), loss=0.0,
                    delay=(10, 40), jitter=0.05, ssn_shift=0.0)
    radio.start()
    while len(radio.batches) < CUT_WARMUP + CUT_BATCHES:
        await env.wait_cycles(4000)
    radio.running = False
    await radio.stop()
    feeder.stop()
    measured = radio.batches[CUT_WARMUP:CUT_WARMUP + CUT_BATCHES]
    errors = share_errors(measured, weights)
    spread, pair = env.model.sched.credit_spread(0, BE, list(weights))
    env.report("RV-01 shares with cut batches", [
        (f"station {sta} weight {weights[sta]}",
         f"{sum(1 for batch in measured if batch.sta == sta)} batches, share error"
         f" {errors[sta]:+.2%}, credits {env.model.sched.credits(0, BE, sta)}")
        for sta in sorted(weights)] + [("largest credit lead", f"{spread} ({pair})")])
    worst = max(errors, key=lambda sta: abs(errors[sta]))
    assert spread <= 2, f"station {pair[0]} has {spread} credits more than station {pair[1]}"
    await finish(env)
    # The share figure last, so that every other check has run
    assert abs(errors[worst]) <= CUT_ERROR, \
        f"station {worst} share off by {errors[worst]:+.2%}"


# ============================================================================
# Cut station out of the lists at its close
# ============================================================================

OUT_BATCHES = 600
OUT_WARMUP  = 60
OUT_DELAY   = (300, 400)


@sched_test("outclose")
async def cut_station_out_at_close(dut):
    """A cut station whose other TID is still in flight at its close.

    Station 4 (weight 4) is cut at 16 MPDUs and needs about 14 batches for
    one credit. Station 1 (weight 1) spends its credit in one batch.
    Completions come 300 to 400 cycles after each batch, so when station 4
    closes a batch its other TID usually waits for a completion. It is then
    not servable and leaves the lists with credit left, the current list
    runs empty and the lists swap without it. Both stations meet the
    fairness rule, so station 4 must still get its weighted share.
    """
    env = await start_env(dut, watchdog_cycles=2000000)
    announce(env, "outclose", [
        f"QUANTUM {CUT_QUANTUM}, TXOP_LIMIT {CUT_TXOP}, {CUT_LENGTH}-byte frames at code"
        f" {CUT_CODE}",
        "station 1 weight 1 uncut, station 4 weight 4 cut at 16 MPDUs",
        f"completions {OUT_DELAY[0]} to {OUT_DELAY[1]} cycles after the batch, shares over"
        f" {OUT_BATCHES} batches after {OUT_WARMUP}"])
    await env.set_num_sta(16)
    await env.configure_ac(BE, quantum=CUT_QUANTUM, txop=CUT_TXOP)
    weights = {}
    for sta, values in ((1, dict(weight=1)), (4, dict(weight=4, max_mpdus=16))):
        cfg = await env.configure_station(sta, station(**{**dict(max_bytes=1 << 20,
                                                                 max_mpdus=1024), **values}))
        weights[sta] = cfg.weight
        await env.set_rate(0, sta, CUT_CODE)
    await env.rate_source.wait()

    feeder = Feeder(env, {(sta, tid): 200 for sta in weights for tid in (0, 3)},
                    length=CUT_LENGTH).start()
    await env.wait_cycles(2000)
    radio = env.radios[0]
    radio.configure(acs=(BE,), txop=(CUT_TXOP, CUT_TXOP), gap=(0, 0), loss=0.0,
                    delay=OUT_DELAY, jitter=0.05, ssn_shift=0.0)
    radio.start()
    while len(radio.batches) < OUT_WARMUP + OUT_BATCHES:
        await env.wait_cycles(2000)
    radio.running = False
    await radio.stop()
    feeder.stop()
    measured = radio.batches[OUT_WARMUP:OUT_WARMUP + OUT_BATCHES]
    errors = share_errors(measured, weights)
    env.report("cut station out of the lists at its close", [
        (f"station {sta} weight {weights[sta]}",
         f"{sum(1 for batch in measured if batch.sta == sta)} batches, share error"
         f" {errors[sta]:+.2%}")
        for sta in sorted(weights)])
    worst = max(errors, key=lambda sta: abs(errors[sta]))
    await finish(env)
    # The share figure last, so that every other check has run
    assert abs(errors[worst]) <= CUT_ERROR, \
        f"station {worst} share off by {errors[worst]:+.2%}"


# ============================================================================
# RV-02: two-radio stations made busy from the other radio
# ============================================================================

BUSY_QUANTUM = 4000
BUSY_TXOP    = 16000
BUSY_CODE    = 2000
BUSY_LENGTH  = 600
BUSY_BATCHES = 1500


@sched_test("rv02")
async def rv02_busy_from_other_radio(dut):
    """Two-radio stations with one TID leave ring (0, BE) whenever radio 1 takes them.

    Each of their batches on radio 1 makes them busy, so they leave ring
    (0, BE) and come back after the completion, often after a swap. The
    ledger checks the deficit bound and every deficit shown through B2, and
    no station may collect more than two credits over a station that never
    leaves the ring.
    """
    env = await start_env(dut, watchdog_cycles=3000000)
    announce(env, "rv02", [
        f"QUANTUM {BUSY_QUANTUM}, TXOP_LIMIT {BUSY_TXOP}, {BUSY_LENGTH}-byte frames at code"
        f" {BUSY_CODE}, so every batch on radio 0 is cut by B2 and shows the deficit",
        "stations 5 and 6 on radios 0 and 1 with TID 0 only, stations 7 and 8 on radio 0"
        " with TIDs 0 and 3, station 9 on radio 1",
        "NUM_STA 16, so that the model judges NO_STATION answers against a short settle bound"])
    env.model.sched.strict = True
    await env.set_num_sta(16)
    await env.configure_ac(BE, quantum=BUSY_QUANTUM, txop=BUSY_TXOP)
    shared, steady, other = [5, 6], [7, 8], 9
    weights = {5: 2, 6: 1, 7: 1, 8: 3}
    for sta in shared:
        await env.configure_station(sta, station(radios=0b011, weight=weights[sta],
                                                 max_mpdus=1024))
        await env.set_rates(sta, BUSY_CODE)
    for sta in steady:
        await env.configure_station(sta, station(weight=weights[sta], max_mpdus=1024))
        await env.set_rate(0, sta, BUSY_CODE)
    await env.configure_station(other, station(radios=0b010, max_mpdus=1024))
    await env.set_rate(1, other, BUSY_CODE)
    await env.rate_source.wait()
    levels = {(sta, 0): 160 for sta in shared}
    levels.update({(sta, tid): 160 for sta in steady + [other] for tid in (0, 3)})
    feeder = Feeder(env, levels, length=BUSY_LENGTH).start()
    await env.wait_cycles(3000)

    zero = Requester(env, 0, (BE,), txop=BUSY_TXOP, delay=(10, 40)).start()
    one = Requester(env, 1, (BE,), txop=BUSY_TXOP, gap=60, delay=(20, 400)).start()
    while sum(1 for answer in zero.answers if answer[3] is not None) < BUSY_BATCHES:
        await env.wait_cycles(4000)
    await stop_all([zero, one])
    feeder.stop()
    ledger = env.model.sched
    credits = {sta: ledger.credits(0, BE, sta) for sta in shared + steady}
    leads = {sta: credits[sta][0] - min(credits[ref][1] for ref in steady) for sta in shared}
    took_one = Counter(batch.sta for _, _, _, batch in one.answers if batch is not None)
    env.report("RV-02 credits on ring (0, BE)", [
        ("radio 0", zero.summary()),
        ("radio 1 batches per station", dict(took_one)),
        ("credits (least, most)", credits),
        ("credit lead of shared stations over the steady ones", leads),
        ("ledger mismatches", len(ledger.mismatches)),
    ])
    assert max(leads.values()) <= 2, f"shared stations credited more often than rounds: {leads}"
    await finish(env)
    # The two figures last, in one check, so that every other check has run
    figures = []
    if not all(took_one[sta] >= 20 for sta in shared):
        figures.append(f"radio 1 took the shared stations too rarely: {dict(took_one)}")
    try:
        check_late([zero, one])
    except AssertionError as error:
        figures.append(str(error).splitlines()[0])
    assert not figures, "; ".join(figures)


# ============================================================================
# Deficit lost by a station left without backlog
# ============================================================================

LOSS_QUANTUM = 4000
LOSS_WEIGHT  = 4
LOSS_CODE    = 2000
LOSS_LENGTH  = 600
LOSS_FIRST   = 4
LOSS_SECOND  = 200


@sched_test("deficit_loss")
async def deficit_lost_when_drained(dut):
    """A batch takes every frame of the station's only TID, then a backlog comes back.

    The station is alone on ring (0, BE). Its close finds no backlogged TID of
    the AC, so the deficit is set to zero, and when frames come back it is
    credited once for the next round. The second batch is cut by B2, so its
    size shows the deficit: WEIGHT x QUANTUM when the loss took place, and the
    deficit left by the first batch when it did not.
    """
    env = await start_env(dut, watchdog_cycles=400000)
    credit = LOSS_WEIGHT * LOSS_QUANTUM
    cost = mpdu_cost(LOSS_LENGTH)
    expected = byte_budget(credit, 640, LOSS_CODE) // cost
    left = credit - airtime(LOSS_FIRST * cost, LOSS_CODE, 640)
    kept = byte_budget(left, 640, LOSS_CODE) // cost
    announce(env, "deficit_loss", [
        f"QUANTUM {LOSS_QUANTUM}, weight {LOSS_WEIGHT}, TXOP_LIMIT 64,000, {LOSS_LENGTH}-byte"
        f" frames at code {LOSS_CODE}: a deficit of {credit} admits {expected} MPDUs through"
        f" B2, and the {float(left):.0f} left by a first batch of {LOSS_FIRST} would admit"
        f" {kept}",
        "NUM_STA 16, reset TICK_DIV, no lifetime, measured airtime equal to the estimate"])
    await env.set_num_sta(16)
    await env.configure_ac(BE, quantum=LOSS_QUANTUM, txop=64000)
    sta = 3
    await env.configure_station(sta, station(weight=LOSS_WEIGHT, max_mpdus=1024,
                                             max_bytes=(1 << 24) - 1))
    await env.set_rate(0, sta, LOSS_CODE)
    await env.rate_source.wait()
    radio = env.radios[0]

    # Drain the only TID
    for _ in range(LOSS_FIRST):
        env.send(sta, 0, LOSS_LENGTH)
    await env.ingress_idle()
    await env.cycles(env.model.settle_bound() + 100)
    _, beats, first = await radio.request_batch(BE, 64000)
    assert first is not None and len(first.frames) == LOSS_FIRST, \
        f"first batch {len(first.frames) if first else reason(beats)}, expected {LOSS_FIRST} MPDUs"
    radio.complete(first, lost=set(), measured=int(first.estimate()))
    await env.cycles(2000)

    # Backlog again
    for _ in range(LOSS_SECOND):
        env.send(sta, 0, LOSS_LENGTH)
    await env.ingress_idle()
    await env.cycles(env.model.settle_bound() + 100)
    _, beats, second = await radio.request_batch(BE, 64000)
    size = len(second.frames) if second else None
    env.report("deficit after a batch that left no backlog", [
        ("second batch", f"{size} MPDUs" if second else f"reason {reason(beats)}"),
        ("expected with the deficit lost", f"{expected} MPDUs"),
        ("expected with the deficit kept", f"{kept} MPDUs"),
    ])
    assert size == expected, f"second batch of {size} MPDUs, expected {expected} from a lost" \
                             f" deficit ({kept} would mean the deficit was kept)"
    radio.complete(second, lost=set(), measured=int(second.estimate()))
    await finish(env)


# ============================================================================
# RV-04: enqueue behind a batch that takes every frame it saw
# ============================================================================

HEAD_TICK_DIV = 80
HEAD_NUM_STA  = 64
HEAD_OFFSETS  = list(range(-6, 40, 2))


async def request_with_enqueue(env, radio, offset, sta, tid, cls):
    """One request, with a frame enqueued offset cycles after its handshake."""
    dut = env.dut
    task = cocotb.start_soon(radio.request(BE, 60000))
    if offset < 0:
        await env.cycles(-offset)
        desc = env.send(sta, tid, 300, cls)
        return await task, desc
    while True:
        await RisingEdge(dut.clk)
        if radio.req_valid.value and radio.req_ready.value:
            break
    if offset:
        await env.cycles(offset)
    desc = env.send(sta, tid, 300, cls)
    return await task, desc


@sched_test("rv04")
async def rv04_enqueue_behind_batch(dut):
    """A frame enqueued while a one-frame batch opens, in both class orders, then aged.

    Order data then management: once the data frame is acknowledged the
    management frame is the head, and it must still be sent after the data
    frame's lifetime has passed. Order management then data: the data frame
    becomes the head with its own time stamp, so it must expire unsent.
    """
    queues = len(HEAD_OFFSETS) * 2
    reasons = [lead_statement(HEAD_TICK_DIV, HEAD_NUM_STA, queues, queues),
               "one station per offset and order, each put to sleep after its batch, so"
               " that every request goes to the station being tried"]
    assert lead_holds(HEAD_TICK_DIV, HEAD_NUM_STA, queues, queues)
    env = await start_env(dut, watchdog_cycles=1500000)
    announce(env, "rv04", reasons)
    await set_timing(env, HEAD_TICK_DIV, HEAD_NUM_STA)
    await env.configure_ac(BE, lifetime=1)
    radio = env.radios[0]
    trials = []
    sta = 0
    for first_cls, second_cls in ((0, MGMT), (MGMT, 0)):
        for offset in HEAD_OFFSETS:
            cfg = await env.configure_station(sta, station(max_mpdus=8))
            await env.set_rate(0, sta, RATE)
            await env.rate_source.wait()
            head = env.send(sta, 0, 300, first_cls)
            await env.ingress_idle()
            await env.cycles(env.model.settle_bound() + 200)
            (request_cycle, beats, batch), behind = await request_with_enqueue(
                env, radio, offset, sta, 0, second_cls)
            assert batch is not None and batch.sta == sta, \
                f"station {sta}: no batch, reason {reason(beats)}"
            joined = len(batch.frames) > 1
            radio.complete(batch, lost=set())
            await env.cycles(150)
            await env.configure_station(sta, replace(cfg, sleep=True))
            await env.cycles(env.model.settle_bound() + 100)
            trials.append((sta, first_cls, offset, joined, head, behind))
            sta += 1

    # Age everything past the lifetime, then wake every station
    value = await now_us(env)
    await wait_until_us(env, (value // 1024 + 3) * 1024, HEAD_TICK_DIV)
    for sta, *_ in trials:
        await env.configure_station(sta, station(max_mpdus=8))
    requester = Requester(env, 0, (BE,), delay=(10, 30)).start()
    behind_all = [behind for *_, behind in trials]
    start = env.cycle
    while not all_returned(env, behind_all):
        if env.cycle - start > 200000:
            stuck = [sta for sta, *_, behind in trials
                     if env.model.frames[behind.cookie].state != RETURNED]
            raise AssertionError(f"frames behind the batch still held on stations {stuck}")
        await env.wait_cycles(1000)
    await stop_all([requester])
    rows, problems = [], []
    for sta, first_cls, offset, joined, head, behind in trials:
        frame = env.model.frames[behind.cookie]
        status = {0: "OK", 3: "EXPIRED"}.get(frame.status, str(frame.status))
        order = "data, management" if first_cls == 0 else "management, data"
        rows.append((f"station {sta:2d}, {order}, enqueue {offset:+3d} cycles",
                     f"{'joined the batch' if joined else 'behind the batch'}, {status}"))
        if not joined and first_cls == 0 and frame.status != 0:
            problems.append(f"station {sta}: management frame returned {status}")
        if not joined and first_cls == MGMT and frame.status != 3:
            problems.append(f"station {sta}: aged data frame returned {status}")
    env.report("RV-04 enqueue behind a batch", rows)
    behind_count = sum(1 for trial in trials if not trial[3])
    assert behind_count, "no trial left the new frame behind the batch"
    assert not problems, "; ".join(problems)
    await finish(env)


# ============================================================================
# RV-05: take against list swap and busy event
# ============================================================================

RACE_QUANTUM = 1500
RACE_ROUNDS  = 400
RACE_NUM_STA = 32


@sched_test("rv05")
async def rv05_take_swap_busy(dut):
    """Radios 0 and 1 take a shared station a few cycles apart while the lists swap.

    Station 20 (radios 0 and 1, TID 0 only) and 21 (radio 0) spend their
    credit in every batch, so taking the last station of the current list
    swaps the lists. Radio 1 takes station 20 from -8 to +8 cycles around
    radio 0's request, which makes it busy on ring (0, BE) while radio 0
    takes it or while it waits in a list. Every station must keep being
    served, every first MPDU must come within 40 cycles, and the ledger checks
    the credits.
    """
    env = await start_env(dut, watchdog_cycles=2000000)
    announce(env, "rv05", [
        f"QUANTUM {RACE_QUANTUM}, weight 1, 1,500-byte frames at code 2000: one MPDU"
        f" with the overhead is about 1,025 units, so each batch ends the credit",
        f"NUM_STA {RACE_NUM_STA}, so the settle bound is {4 * RACE_NUM_STA + 64} cycles and"
        f" the model judges NO_STATION answers closely, reset TICK_DIV, no lifetime"])
    env.model.sched.strict = True
    await env.set_num_sta(RACE_NUM_STA)
    await env.configure_ac(BE, quantum=RACE_QUANTUM, txop=8000)
    await env.configure_station(20, station(radios=0b011, max_mpdus=64))
    await env.configure_station(21, station(max_mpdus=64))
    await env.configure_station(22, station(radios=0b010, max_mpdus=64))
    for sta in (20, 21, 22):
        await env.set_rates(sta, 2000)
    feeder = Feeder(env, {(20, 0): 16, (21, 0): 16, (21, 3): 16, (22, 0): 16, (22, 3): 16},
                    length=1500).start()
    await env.wait_cycles(2000)
    zero, one = env.radios[0], env.radios[1]
    latencies, problems, served = [], [], Counter()
    for _ in range(RACE_ROUNDS):
        skew = env.rng.randint(-8, 8)
        if skew < 0:
            late = cocotb.start_soon(one.request(BE, 8000))
            await env.cycles(-skew)
            early = cocotb.start_soon(zero.request(BE, 8000))
        else:
            early = cocotb.start_soon(zero.request(BE, 8000))
            if skew:
                await env.cycles(skew)
            late = cocotb.start_soon(one.request(BE, 8000))
        for radio, task in ((zero, early), (one, late)):
            request_cycle, beats, batch = await task
            if batch is None:
                if reason(beats) != NO_STATION:
                    problems.append(f"radio {radio.index}: reason {reason(beats)}")
                continue
            served[(radio.index, batch.sta)] += 1
            latency = beats[1][1] - request_cycle
            latencies.append(latency)
            if latency > LATENCY_MAX:
                problems.append(f"radio {radio.index} at {request_cycle}: first MPDU after"
                                f" {latency} cycles")
            cocotb.start_soon(complete_later(env, radio, batch))
        await Timer(CLOCK_NS * env.rng.randint(1, 20), unit="ns")
    feeder.stop()
    await env.wait_cycles(2000)
    env.report("RV-05 take against swap and busy", [
        ("batches per (radio, station)", dict(sorted(served.items()))),
        ("first MPDU", f"max {max(latencies)} cycles over {len(latencies)} batches"),
        ("credits on ring (0, BE)", {sta: env.model.sched.credits(0, BE, sta)
                                     for sta in (20, 21)}),
    ])
    assert not problems, f"{len(problems)} problems, first: {'; '.join(problems[:6])}"
    for key in ((0, 20), (0, 21), (1, 20), (1, 22)):
        assert served[key] >= RACE_ROUNDS // 10, f"radio {key[0]} served station {key[1]}" \
                                                 f" only {served[key]} times"
    await finish(env)


async def complete_later(env, radio, batch):
    await Timer(CLOCK_NS * env.rng.randint(5, 60), unit="ns")
    radio.complete(batch, lost=set())


# ============================================================================
# Event stress
# ============================================================================

QUIET_ANSWER = 20000   # cycles allowed for a request at quiescence


async def quiesce_sleepers(env, sleeper_data, release, awake, cfgs):
    """Wait for the sleepers' data frames to be released, wake the awake group,
    check the TIM bitmaps and ask every ring once, so the model judges
    NO_STATION and a batch for a sleeper fails it."""
    limit = env.cycle + release
    while any(frame.state != RETURNED for frame in sleeper_data):
        assert env.cycle < limit, "sleeping stations' data frames not released by the sweep"
        await env.wait_cycles(5000)
    for sta in awake:
        cfgs[sta] = await env.configure_station(sta, replace(cfgs[sta], sleep=False))
    await env.wait_cycles(2 * env.model.settle_bound() + 2000)
    await env.check_tim()
    answers = await ask_every_ring(env)
    await env.wait_cycles(2000)
    env.model._judge_no_station(final=True)
    return answers


async def ask_every_ring(env):
    """One request on every ring, each answer awaited for at most QUIET_ANSWER cycles."""
    answers = []
    for radio in env.radios:
        for ac in (BK, BE, VI, VO):
            task = cocotb.start_soon(radio.request(ac, 60000))
            start = env.cycle
            while not task.done():
                assert env.cycle - start < QUIET_ANSWER, \
                    f"radio {radio.index} AC {ac}: request at quiescence not answered within" \
                    f" {QUIET_ANSWER} cycles, answers so far {answers}"
                await env.wait_cycles(100)
            request_cycle, beats, batch = task.result()
            answers.append((radio.index, ac, batch.sta if batch else f"reason {reason(beats)}"))
            if batch is not None:
                radio.complete(batch, lost=set())
    return answers


async def stop_requesters(env, requesters):
    """Stop the request loops, failing with the radio named when a request stays unanswered."""
    for requester in requesters:
        requester.running = False
    start = env.cycle
    for requester in requesters:
        while requester.task is not None and not requester.task.done():
            last = requester.answers[-1][0] if requester.answers else None
            radio = requester.radio
            state = (f"AC {int(radio.req_data.value) >> 18 & 3}, handshake"
                     f" {'waiting' if int(radio.req_valid.value) else 'done'}")
            assert env.cycle - start < QUIET_ANSWER, \
                f"radio {radio.index}: request not answered {env.cycle - start} cycles after" \
                f" the end of the run ({state}), last answered request at cycle {last}"
            await env.wait_cycles(100)


async def event_traffic(env, cfgs, sleeper_traffic, awake, twt, cycles, monitors=()):
    """Run the sleeper traffic beside mass sleep commits of the awake group, a
    backlog feeder and requests on every ring, and return the requesters once
    every request is answered."""
    async def mass_commits():
        asleep = False
        while True:
            await env.wait_cycles(6000)
            asleep = not asleep
            for sta in awake:
                cfgs[sta] = await env.configure_station(sta, replace(cfgs[sta], sleep=asleep))

    levels = {(sta, tid): 3 for sta in awake + twt[::8] for tid in (0, 4, 6)}
    feeder = Feeder(env, levels, length=200, period=400).start()
    tasks = [cocotb.start_soon(phase) for phase in (sleeper_traffic, mass_commits(), *monitors)]
    requesters = [Requester(env, radio, (BK, BE, VI, VO), gap=20, delay=(10, 80)).start()
                  for radio in range(N_RADIO)]
    start = env.cycle
    while env.cycle - start < cycles:
        await env.wait_cycles(5000)
    for task in tasks:
        task.cancel()
    await stop_requesters(env, requesters)
    feeder.stop()
    return requesters


STRESS_TICK_DIV = 16
STRESS_CYCLES   = 80000
STRESS_RELEASE  = 1500000  # cycles for the sweep to release 40,000 expired frames
STRESS_SLEEPERS = list(range(0, 256))
STRESS_AWAKE    = list(range(256, 320))
STRESS_TWT      = list(range(320, N_STA))


@sched_test("events")
async def event_stress(dut):
    """Backlog events of sleeping stations every cycle, mass sleep and wake, short TWT periods.

    Stations 0 to 255 sleep on all three radios and get one frame every
    cycle between them for the first half of the run, BK data frames that
    expire and are released by the aging sweep, and a management frame that
    stays. Stations 256 to 319 are
    put to sleep and woken 64 at a time. Stations 320 to 1,023 have TWT
    periods of 400 us every 1,000 us. The radios ask on every AC throughout.
    At quiescence the TIM bitmaps are read and every ring is asked once, so
    that the model judges ring membership from the answers.
    """
    env = await start_env(dut, watchdog_cycles=3000000)
    announce(env, "event_stress", [
        f"TICK_DIV {STRESS_TICK_DIV}: a time unit is 16,384 cycles, so BK frames of the"
        f" sleeping stations expire within the run, and a TWT sweep pass of 4,096 cycles is"
        f" 256 us, shorter than the 400 us periods",
        "BK lifetime 1, NUM_STA 1,024"])
    await env.set_tick_div(STRESS_TICK_DIV)
    await env.configure_ac(BK, lifetime=1)
    now = await now_us(env)
    cfgs = {}
    for sta in STRESS_SLEEPERS:
        cfgs[sta] = await env.configure_station(sta, station(radios=0b111, sleep=True))
    for sta in STRESS_AWAKE:
        cfgs[sta] = await env.configure_station(sta, station(radios=0b111, max_mpdus=8))
    for sta in STRESS_TWT:
        cfgs[sta] = await env.configure_station(sta, station(
            radios=0b111, max_mpdus=8, twt_start=now + 500 + sta % 10 * 100, twt_duration=400,
            twt_interval=1000))
    for sta in STRESS_SLEEPERS:
        env.send(sta, 7, 100, MGMT)
    await env.ingress_idle()

    async def sleeper_traffic():
        index = 0
        while index < STRESS_CYCLES // 2:
            sta = STRESS_SLEEPERS[index % len(STRESS_SLEEPERS)]
            env.send(sta, AC_TIDS[BK][index // len(STRESS_SLEEPERS) % 2], 100)
            index += 1
            await Timer(CLOCK_NS, unit="ns")

    requesters = await event_traffic(env, cfgs, sleeper_traffic(), STRESS_AWAKE, STRESS_TWT,
                                     STRESS_CYCLES)

    # Quiescence: data frames of the sleepers expire, management frames stay
    sleeper_data = [frame for frame in env.model.frames.values()
                    if frame.desc.sta in STRESS_SLEEPERS and frame.desc.cls == 0]
    answers = await quiesce_sleepers(env, sleeper_data, STRESS_RELEASE, STRESS_AWAKE, cfgs)
    env.report("event stress", [(f"radio {requester.radio.index}", requester.summary())
                                for requester in requesters] + [
        ("rings at quiescence (radio, AC, answer)", answers),
    ])
    for sta in STRESS_SLEEPERS + STRESS_TWT:
        await env.configure_station(sta, replace(cfgs[sta], sleep=False, twt_duration=0))
    await finish(env, acs=(BK, BE, VI, VO))


# ============================================================================
# Event stress with TIM bits set and cleared
# ============================================================================

TOGGLE_TICK_DIV = 4
TOGGLE_CYCLES   = 80000
TOGGLE_RELEASE  = 1500000
TOGGLE_SLEEPERS = list(range(0, 512))
TOGGLE_AWAKE    = list(range(512, 576))
TOGGLE_TWT      = list(range(576, N_STA))


@sched_test("events_toggle")
async def event_stress_toggle(dut):
    """Sleeping stations whose backlog comes and goes, under TWT periods on 960 stations.

    Stations 0 to 511 sleep on all three radios with BK data frames only, so
    each frame the aging sweep releases can clear a TIM bit. One frame goes to
    a sleeper every cycle, to one with no frame queued whenever there is such
    a station, so that TIM bits are set and cleared throughout. Stations 0 to
    511 and 576 to 1,023 have TWT periods of 400 us every 1,000 us. Stations
    512 to 575 are put to sleep and woken 64 at a time. The radios ask on
    every AC. At quiescence the TIM bitmaps are read and every ring is asked
    once.
    """
    env = await start_env(dut, watchdog_cycles=3000000)
    announce(env, "event_stress_toggle", [
        f"TICK_DIV {TOGGLE_TICK_DIV}: a time unit is 4,096 cycles, so a BK frame expires"
        f" within 8,192 cycles and the aging sweep pass decides when its TIM bit clears",
        "BK lifetime 1, NUM_STA 1,024, no lifetime on the other ACs",
        "stations 512 to 575 have no TWT period, so the model can judge NO_STATION answers"])
    await env.set_tick_div(TOGGLE_TICK_DIV)
    await env.configure_ac(BK, lifetime=1)
    now = await now_us(env)
    cfgs = {}

    def period(sta):
        return dict(twt_start=now + 500 + sta % 10 * 100, twt_duration=400, twt_interval=1000)

    for sta in TOGGLE_SLEEPERS:
        cfgs[sta] = await env.configure_station(sta, station(radios=0b111, sleep=True,
                                                             **period(sta)))
    for sta in TOGGLE_AWAKE:
        cfgs[sta] = await env.configure_station(sta, station(radios=0b111, max_mpdus=8))
    for sta in TOGGLE_TWT:
        cfgs[sta] = await env.configure_station(sta, station(radios=0b111, max_mpdus=8,
                                                             **period(sta)))

    def sleeper_empty(sta):
        return not any(env.model.queue(sta, tid).backlogged() for tid in AC_TIDS[BK])

    # Look a few sleepers ahead for an empty one, which keeps the search short
    async def sleeper_traffic():
        position = 0
        for index in range(TOGGLE_CYCLES // 2):
            chosen = TOGGLE_SLEEPERS[position % len(TOGGLE_SLEEPERS)]
            for step in range(32):
                sta = TOGGLE_SLEEPERS[(position + step) % len(TOGGLE_SLEEPERS)]
                if sleeper_empty(sta):
                    chosen = sta
                    break
            position = TOGGLE_SLEEPERS.index(chosen) + 1
            env.send(chosen, AC_TIDS[BK][index % 2], 100)
            await Timer(CLOCK_NS, unit="ns")

    async def tim_clears():
        """Count TIM bits of radio 0 seen set and later clear, one word per read."""
        seen, cleared, word = [0] * 16, 0, 0
        while True:
            value = await env.read(regs.tim_address(0, word))
            cleared += bin(seen[word] & ~value).count("1")
            seen[word] = value
            word = (word + 1) % 16
            counts["TIM bits seen clearing"] = cleared
            await env.wait_cycles(200)

    counts = Counter()
    requesters = await event_traffic(env, cfgs, sleeper_traffic(), TOGGLE_AWAKE, TOGGLE_TWT,
                                     TOGGLE_CYCLES, monitors=(tim_clears(),))

    # Quiescence: every data frame of the sleepers expires, so their TIM bits clear
    sleeper_data = [frame for frame in env.model.frames.values()
                    if frame.desc.sta in TOGGLE_SLEEPERS]
    answers = await quiesce_sleepers(env, sleeper_data, TOGGLE_RELEASE, TOGGLE_AWAKE, cfgs)
    env.report("event stress with TIM clears", [(f"radio {requester.radio.index}",
                                                 requester.summary())
                                                for requester in requesters] + [
        ("sleeper frames", len(sleeper_data)),
        ("TIM bits of words 0 to 15 seen clearing on radio 0", counts["TIM bits seen clearing"]),
        ("rings at quiescence (radio, AC, answer)", answers),
    ])
    assert counts["TIM bits seen clearing"] > 0, "no TIM bit of a sleeper was seen to clear"
    for sta in TOGGLE_SLEEPERS + TOGGLE_TWT:
        await env.configure_station(sta, replace(cfgs[sta], sleep=False, twt_duration=0))
    await finish(env, acs=(BK, BE, VI, VO))
