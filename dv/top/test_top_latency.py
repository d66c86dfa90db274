# ============================================================================
# test_top_latency.py  First MPDU latency around time-driven scheduler events
# ============================================================================

import math
from collections import Counter

import cocotb

from model.records import BE, NO_STATION
from model.sched import ESTIMATE_ERROR
from tb.env import start_env
from tb.service import (LATENCY_MAX, TU_US, Feeder, Requester, all_returned, announce,
                        lead_holds, lead_statement, now_us, reason, set_timing, station, statuses,
                        stop_all, wait_until_us)

RATE = 50000


async def wait_returned(env, descs, limit, what):
    start = env.cycle
    while not all_returned(env, descs):
        if env.cycle - start > limit:
            raise AssertionError(f"{what} not returned within {limit} cycles")
        await env.wait_cycles(256)


async def finish(env):
    await env.start_radios(acs=(BE,), txop=(60000, 60000), loss=0.0, ssn_shift=0.0)
    await env.drain(limit=400000)
    await env.check_quiescent()


def check_late(requesters, since=None):
    """The latency figure, checked last in each test so that every other check runs first.

    Its message opens with "N first MPDUs later than 40 cycles", which is what
    the known_failure of top_plan_latency matches.
    """
    late = [(requester.radio.index,) + entry for requester in requesters
            for entry in requester.late(since=since)]
    assert not late, (f"{len(late)} first MPDUs later than {LATENCY_MAX} cycles (radio, request"
                      f" cycle, latency, station): {late[:8]}")


def check_late_list(late):
    """The same figure for latencies the test gathered itself."""
    assert not late, (f"{len(late)} first MPDUs later than {LATENCY_MAX} cycles:"
                      f" {'; '.join(late[:8])}")


async def next_tu(env):
    """NOW_US of the next time-unit boundary, waited for."""
    value = await now_us(env)
    boundary = (value // TU_US + 1) * TU_US
    return boundary


# ============================================================================
# Expired runs ahead of fresh frames
# ============================================================================

HEAD_TICK_DIV = 40
HEAD_NUM_STA  = 64
HEAD_RUNS     = {60: 200, 61: 4, 62: 3, 63: 0}


@cocotb.test()
async def expired_head_latency(dut):
    """Runs of 200, 4 and 3 data frames expire on one tick ahead of fresh frames.

    The old frames are admitted with a lifetime of one unit and the radio
    starts asking 100 us before the tick on which they expire, so that they
    leave the ring through the lead time while requests run. Every first MPDU
    must come within 40 cycles, and no expired frame may be sent.
    """
    queues, frames = len([run for run in HEAD_RUNS.values() if run]), sum(HEAD_RUNS.values())
    reasons = [lead_statement(HEAD_TICK_DIV, HEAD_NUM_STA, queues, frames),
               "TICK_DIV 40 keeps a time unit at 40,960 cycles, so the run stays short, and"
               " NUM_STA 64 keeps the pass short enough that the lead still holds"]
    assert lead_holds(HEAD_TICK_DIV, HEAD_NUM_STA, queues, frames), reasons[0]
    env = await start_env(dut, watchdog_cycles=600000)
    announce(env, "expired_head_latency", reasons)
    await set_timing(env, HEAD_TICK_DIV, HEAD_NUM_STA)
    await env.configure_ac(BE, lifetime=1)
    for sta in HEAD_RUNS:
        await env.configure_station(sta, station(max_mpdus=16))
        await env.set_rate(0, sta, RATE)
    await env.rate_source.wait()

    # Old frames stamped just after a boundary expire two boundaries later
    boundary = await next_tu(env)
    await wait_until_us(env, boundary + 2, HEAD_TICK_DIV)
    old = [env.send(sta, 0, 300) for sta, count in HEAD_RUNS.items() for _ in range(count)]
    await env.ingress_idle()
    tick = boundary + 2 * TU_US
    await wait_until_us(env, tick - 150, HEAD_TICK_DIV)
    fresh = [env.send(sta, 0, 300) for sta in HEAD_RUNS for _ in range(10 if HEAD_RUNS[sta] < 10
                                                                        else 40)]
    await env.ingress_idle()
    await wait_until_us(env, tick - 100, HEAD_TICK_DIV)

    requester = Requester(env, 0, (BE,), delay=(10, 30)).start()
    everything = old + fresh
    await wait_returned(env, everything, 200000, "old and fresh frames")
    await stop_all([requester])
    sent_old = [frame for _, _, _, batch in requester.answers if batch is not None
                for frame in batch.frames if frame.desc.cookie in {desc.cookie for desc in old}]
    env.report("first MPDU around an expiry tick", [
        ("requests", requester.summary()),
        ("old frames sent before the lead point", len(sent_old)),
        ("old statuses", dict(statuses(env, old))),
        ("fresh statuses", dict(statuses(env, fresh))),
    ])
    assert set(statuses(env, old)) <= {"OK", "EXPIRED"}
    assert statuses(env, fresh) == Counter(OK=len(fresh)), \
        f"fresh frames {dict(statuses(env, fresh))}, every one must be acknowledged"
    await finish(env)
    check_late([requester])


# ============================================================================
# Heads that expire on the tick just before a request
# ============================================================================

TICK_TICK_DIV = 40
TICK_NUM_STA  = 64
TICK_DOOMED   = [10, 11, 12, 13]
TICK_ROUNDS   = 3


@cocotb.test()
async def tick_before_request(dut):
    """Heads expire on a tick, with one request 2 us before it and one 1 us after it.

    Both requests must be served by the backlogged station within 40 cycles,
    because the doomed heads left the ring a lead time before the tick.
    """
    reasons = [lead_statement(TICK_TICK_DIV, TICK_NUM_STA, len(TICK_DOOMED), len(TICK_DOOMED)),
               "a short time unit keeps the three rounds fast, and the lead covers the pass"]
    assert lead_holds(TICK_TICK_DIV, TICK_NUM_STA, len(TICK_DOOMED), len(TICK_DOOMED))
    env = await start_env(dut, watchdog_cycles=800000)
    announce(env, "tick_before_request", reasons)
    await set_timing(env, TICK_TICK_DIV, TICK_NUM_STA)
    await env.configure_ac(BE, lifetime=1)
    steady = 20
    for sta in TICK_DOOMED + [steady]:
        await env.configure_station(sta, station(max_mpdus=4))
        await env.set_rate(0, sta, RATE)
    await env.rate_source.wait()
    radio = env.radios[0]
    rows, problems, late = [], [], []
    doomed_all = []
    for round_index in range(TICK_ROUNDS):
        boundary = await next_tu(env)
        await wait_until_us(env, boundary + 2, TICK_TICK_DIV)
        doomed = [env.send(sta, 0, 300) for sta in TICK_DOOMED]
        doomed_all += doomed
        await env.ingress_idle()
        tick = boundary + 2 * TU_US
        await wait_until_us(env, tick - 200, TICK_TICK_DIV)
        steady_frames = [env.send(steady, tid, 300) for tid in (0, 3) for _ in range(6)]
        await env.ingress_idle()
        for offset in (-2, 1):
            await wait_until_us(env, tick + offset, TICK_TICK_DIV)
            request_cycle, beats, batch = await radio.request(BE, 60000)
            if batch is None:
                problems.append(f"round {round_index}, {offset:+d} us: reason {reason(beats)}")
                continue
            latency = beats[1][1] - request_cycle
            rows.append((f"round {round_index}, request {offset:+d} us from the tick",
                         f"station {batch.sta}, first MPDU after {latency} cycles"))
            if batch.sta != steady:
                problems.append(f"round {round_index}, {offset:+d} us: station {batch.sta},"
                                f" station {steady} expected")
            if latency > LATENCY_MAX:
                late.append(f"round {round_index}, {offset:+d} us: station {batch.sta},"
                            f" first MPDU after {latency} cycles")
            radio.complete(batch, lost=set())
        await wait_returned(env, doomed, 40 * TICK_TICK_DIV * TU_US, "doomed heads")
        while not all_returned(env, steady_frames):
            _, _, batch = await radio.request(BE, 60000)
            if batch is not None:
                radio.complete(batch, lost=set())
            await env.cycles(20)
    rows.append(("doomed statuses", dict(statuses(env, doomed_all))))
    env.report("requests next to an expiry tick", rows)
    assert not problems, "; ".join(problems)
    assert statuses(env, doomed_all) == Counter(EXPIRED=len(doomed_all))
    await finish(env)
    check_late_list(late)


# ============================================================================
# Candidate made busy by another radio
# ============================================================================

BUSY_ROUNDS = 150


@cocotb.test()
async def busy_by_other_radio(dut):
    """Radios 0 and 1 ask in the same cycle for stations they share, each with one TID.

    A radio that takes a candidate the other one opened first drops it and
    takes the next one. Every request answered with a batch must have its
    first MPDU within 40 cycles, which is stricter than section 7.4 asks, and
    the model judges every NO_STATION answer.
    """
    env = await start_env(dut, watchdog_cycles=400000)
    announce(env, "busy_by_other_radio", [
        "reset TICK_DIV, no lifetime, so no time-driven change meets a request",
        "stations 30 to 33 on radios 0 and 1 with TID 0 only, 40 on radio 0 and 41 on"
        " radio 1 with TIDs 0 and 3, so each ring has a candidate after a failed open",
        "NUM_STA 64, which keeps the settle bound short"])
    await env.set_num_sta(64)
    shared = [30, 31, 32, 33]
    for sta in shared:
        await env.configure_station(sta, station(radios=0b011, max_mpdus=4))
        await env.set_rates(sta, RATE)
    for sta, mask in ((40, 0b001), (41, 0b010)):
        await env.configure_station(sta, station(radios=mask, max_mpdus=4))
        await env.set_rates(sta, RATE)
    levels = {(sta, 0): 12 for sta in shared}
    levels.update({(sta, tid): 12 for sta in (40, 41) for tid in (0, 3)})
    feeder = Feeder(env, levels, length=300).start()
    await env.wait_cycles(2000)

    radios = env.radios[:2]
    latencies, problems, late, shared_takes = [], [], [], Counter()
    together, judged, empty = 0, [], Counter()
    for _ in range(BUSY_ROUNDS):
        tasks = [cocotb.start_soon(radio.request(BE, 60000)) for radio in radios]
        results = [await task for task in tasks]
        together += results[0][0] == results[1][0]
        for radio, (request_cycle, beats, batch) in zip(radios, results):
            # Section 7.4 allows NO_STATION while the only servable station is still
            # taken by the lane's previous batch. The model judges every NO_STATION
            # against the stations it counts servable, which excludes those.
            if batch is None:
                if reason(beats) == NO_STATION:
                    empty[radio.index] += 1
                else:
                    problems.append(f"radio {radio.index} at {request_cycle}:"
                                    f" reason {reason(beats)}")
                continue
            latency = beats[1][1] - request_cycle
            latencies.append(latency)
            if batch.sta in shared:
                shared_takes[radio.index] += 1
            judged.append(latency)
            if latency > LATENCY_MAX:
                late.append(f"radio {radio.index} at {request_cycle}: first MPDU after"
                            f" {latency} cycles, station {batch.sta}")
            radio.complete(batch, lost=set())
        await env.cycles(env.rng.randint(1, 30))
    feeder.stop()
    env.report("two radios asking together", [
        ("batches", len(latencies)),
        ("first MPDU", f"max {max(latencies)} cycles" if latencies else "none"),
        ("NO_STATION per radio", dict(empty)),
        ("batches of shared stations per radio", dict(shared_takes)),
        ("rounds with both handshakes in one cycle", f"{together} of {BUSY_ROUNDS}"),
    ])
    assert together >= BUSY_ROUNDS // 2, f"only {together} rounds asked in the same cycle"
    assert not problems, f"{len(problems)} problems, first: {'; '.join(problems[:6])}"
    assert judged, f"no batch at any of {2 * BUSY_ROUNDS} requests"
    await finish(env)
    check_late_list(late)


# ============================================================================
# Request right after a list swap
# ============================================================================

SWAP_QUANTUM  = 2000
SWAP_TXOP     = 8000
SWAP_CODE     = 2000
SWAP_LENGTH   = 1500
SWAP_BATCHES  = 300


@cocotb.test()
async def request_after_swap(dut):
    """Three stations spend their credit in one or two batches, so the lists swap every few takes.

    Requests follow each other back to back, so many of them meet the ring
    in the cycles after a swap. Every first MPDU must come within 40 cycles,
    and the airtime each station received must need 25 credits or more.
    """
    env = await start_env(dut, watchdog_cycles=600000)
    announce(env, "request_after_swap", [
        f"QUANTUM {SWAP_QUANTUM} and weight 1 against about 1,025 units for one {SWAP_LENGTH}"
        f" byte MPDU at code {SWAP_CODE} with the overhead, so a station spends its credit in"
        f" one or two batches and a round is a few takes",
        "reset TICK_DIV, NUM_STA 64, no lifetime"])
    await env.set_num_sta(64)
    await env.configure_ac(BE, quantum=SWAP_QUANTUM, txop=SWAP_TXOP)
    stations = [50, 51, 52]
    for sta in stations:
        await env.configure_station(sta, station(max_mpdus=64))
        await env.set_rate(0, sta, SWAP_CODE)
    await env.rate_source.wait()
    feeder = Feeder(env, {(sta, tid): 16 for sta in stations for tid in (0, 3)},
                    length=SWAP_LENGTH).start()
    await env.wait_cycles(1000)
    requester = Requester(env, 0, (BE,), txop=SWAP_TXOP, delay=(10, 30)).start()
    while sum(1 for answer in requester.answers if answer[3] is not None) < SWAP_BATCHES:
        await env.wait_cycles(2000)
    await stop_all([requester])
    feeder.stop()
    await env.wait_cycles(200)

    # Section 7.2 credits a station at most once per round and keeps its deficit,
    # which starts at zero, within the cap. The airtime charged to it, less the
    # corrections that raised it, thus needs this many credits and rounds at least.
    # The feeder keeps both TIDs backlogged, so no deficit is lost to an empty queue.
    batches = {sta: [batch for _, _, _, batch in requester.answers
                     if batch is not None and batch.sta == sta] for sta in stations}
    credits = {sta: credits_needed(batches[sta], SWAP_QUANTUM, SWAP_QUANTUM + SWAP_TXOP)
               for sta in stations}
    env.report("requests after list swaps", [
        ("requests", requester.summary()),
        ("batches per station", {sta: len(batches[sta]) for sta in stations}),
        ("MPDUs per station", {sta: sum(len(batch.frames) for batch in batches[sta])
                               for sta in stations}),
        ("credits the airtime needs per station", credits),
    ])
    assert min(credits.values()) >= SWAP_BATCHES // 12, \
        f"credits {credits}, too few rounds to have met swaps"
    await finish(env)
    check_late([requester])


def credits_needed(batches, credit, cap):
    """Fewest credits that pay for the airtime of these batches."""
    charged = sum(batch.estimate() * (1 - ESTIMATE_ERROR) - 1 for batch in batches)
    raised = sum(max(0, batch.estimate() * (1 + ESTIMATE_ERROR) + 1 - batch.measured)
                 for batch in batches if batch.measured is not None)
    return max(0, math.ceil((charged - raised - cap) / credit))


# ============================================================================
# TWT group ending together
# ============================================================================

TWT_TICK_DIV = 40
TWT_NUM_STA  = 64
TWT_GROUP    = list(range(32))
TWT_OTHERS   = [40, 41]
TWT_DURATION = 1500
TWT_INTERVAL = 1 << 20


@cocotb.test()
async def twt_group_end(dut):
    """32 stations at the front of the ring share a TWT period that ends during requests.

    They leave the ring a lead time before the end, so no batch of theirs
    comes after it and the other stations are served within 40 cycles.
    """
    pass_cycles = 4 * TWT_NUM_STA
    reasons = [f"TICK_DIV {TWT_TICK_DIV}, NUM_STA {TWT_NUM_STA}: lead 64 us ="
               f" {64 * TWT_TICK_DIV} cycles against a TWT sweep pass of {pass_cycles} and a"
               f" settle bound of {4 * TWT_NUM_STA + 64}",
               f"period of {TWT_DURATION} us, interval {TWT_INTERVAL} us, so one end falls"
               f" inside the run"]
    assert 64 * TWT_TICK_DIV > pass_cycles + 4 * TWT_NUM_STA + 64
    env = await start_env(dut, watchdog_cycles=600000)
    announce(env, "twt_group_end", reasons)
    await set_timing(env, TWT_TICK_DIV, TWT_NUM_STA)
    start = await now_us(env) + 400
    end = start + TWT_DURATION
    for sta in TWT_GROUP:
        await env.configure_station(sta, station(max_mpdus=4, twt_start=start,
                                                 twt_duration=TWT_DURATION,
                                                 twt_interval=TWT_INTERVAL))
        await env.set_rate(0, sta, RATE)
    for sta in TWT_OTHERS:
        await env.configure_station(sta, station(max_mpdus=4))
        await env.set_rate(0, sta, RATE)
    await env.rate_source.wait()
    levels = {(sta, tid): 8 for sta in TWT_GROUP for tid in (0, 3)}
    feeder = Feeder(env, levels, length=400).start()

    # The group is linked at the start of its period, ahead of the others
    await wait_until_us(env, start + 50, TWT_TICK_DIV)
    others = Feeder(env, {(sta, tid): 8 for sta in TWT_OTHERS for tid in (0, 3)},
                    length=400).start()
    await wait_until_us(env, end - 300, TWT_TICK_DIV)
    requester = Requester(env, 0, (BE,), delay=(10, 30)).start()
    await wait_until_us(env, end + 300, TWT_TICK_DIV)
    await stop_all([requester])
    feeder.stop()
    others.stop()
    end_cycle = env.model.us_base[0] - (env.model.us_base[1] - end) * TWT_TICK_DIV
    group = [(cycle, batch.sta) for cycle, _, _, batch in requester.answers
             if batch is not None and batch.sta in TWT_GROUP]
    after = [entry for entry in group if entry[0] >= end_cycle]
    last = max((cycle for cycle, _ in group), default=None)
    env.report("TWT group ending together", [
        ("requests", requester.summary()),
        ("group batches", len(group)),
        ("last group request before the end",
         f"{(end_cycle - last) / TWT_TICK_DIV:.1f} us" if last is not None else "none"),
    ])
    assert not after, f"group stations served after the end of their period: {after[:6]}"
    assert group, "no group station served before the end, the test saw no group end"
    for sta in TWT_GROUP:
        await env.configure_station(sta, station(max_mpdus=4))
    await finish(env)
    check_late([requester])


# ============================================================================
# 256 heads expiring on one tick
# ============================================================================

MASS_TICK_DIV = 360
MASS_NUM_STA  = 160
MASS_DOOMED   = list(range(128))
MASS_SURVIVOR = list(range(128, 160))


@cocotb.test()
async def heads_256_one_tick(dut):
    """256 head frames at the front of the ring expire on one tick, beside 32 backlogged stations.

    The radio asks back to back from 40 us before the tick to 200 us after
    it. Doomed heads may be sent while they are still good, none after the
    tick, and every first MPDU comes within 40 cycles.
    """
    doomed_queues = 2 * len(MASS_DOOMED)
    reasons = [lead_statement(MASS_TICK_DIV, MASS_NUM_STA, doomed_queues, doomed_queues),
               "NUM_STA 160 is the smallest that holds 256 doomed BE queues and 32 other"
               " stations, and TICK_DIV 360 is the smallest multiple of 40 for which the lead"
               " covers a pass that opens all 256 queues"]
    assert lead_holds(MASS_TICK_DIV, MASS_NUM_STA, doomed_queues, doomed_queues)
    tu_cycles = TU_US * MASS_TICK_DIV
    env = await start_env(dut, watchdog_cycles=7 * tu_cycles)
    announce(env, "heads_256_one_tick", reasons)
    await set_timing(env, MASS_TICK_DIV, MASS_NUM_STA)
    await env.configure_ac(BE, lifetime=1)
    for sta in MASS_DOOMED + MASS_SURVIVOR:
        await env.configure_station(sta, station(max_mpdus=4))
    for sta in MASS_DOOMED + MASS_SURVIVOR:
        await env.set_rate(0, sta, RATE)
    await env.rate_source.wait()

    boundary = await next_tu(env)
    await wait_until_us(env, boundary + 2, MASS_TICK_DIV)
    doomed = [env.send(sta, tid, 300) for sta in MASS_DOOMED for tid in (0, 3)]
    await env.ingress_idle()
    tick = boundary + 2 * TU_US
    await wait_until_us(env, tick - 120, MASS_TICK_DIV)
    feeder = Feeder(env, {(sta, tid): 4 for sta in MASS_SURVIVOR for tid in (0, 3)},
                    length=300).start()
    await wait_until_us(env, tick - 40, MASS_TICK_DIV)
    requester = Requester(env, 0, (BE,), delay=(10, 30)).start()
    await wait_until_us(env, tick + 200, MASS_TICK_DIV)
    await stop_all([requester])
    feeder.stop()
    tick_cycle = env.model.us_base[0] - (env.model.us_base[1] - tick) * MASS_TICK_DIV
    doomed_cookies = {desc.cookie for desc in doomed}
    sent = {frame.desc.cookie: (cycle, frame.desc.sta) for cycle, _, _, batch in requester.answers
            if batch is not None for frame in batch.frames if frame.desc.cookie in doomed_cookies}
    late_sent = [entry for entry in sent.values() if entry[0] >= tick_cycle]
    await wait_returned(env, doomed, 2 * tu_cycles, "doomed heads")
    env.report("256 heads expiring on one tick", [
        ("requests", requester.summary()),
        ("doomed heads sent while good", len(sent)),
        ("doomed statuses", dict(statuses(env, doomed))),
    ])
    assert not late_sent, f"doomed heads sent after the tick: {late_sent[:6]}"
    assert statuses(env, doomed)["EXPIRED"] + len(sent) == len(doomed)
    await finish(env)
    check_late([requester])
