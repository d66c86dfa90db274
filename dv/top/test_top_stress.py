# ============================================================================
# test_top_stress.py  Random stress of every mode change
# ============================================================================

import time
from collections import Counter
from dataclasses import replace

import cocotb
from cocotb.triggers import Timer

from model.aud_model import APB_SLACK, RETURNED, StationConfig
from model.records import (BE, BK, DATA, DROPPED, EXPIRED, INVALID, MGMT, N_RADIO, OK,
                           RETRY_LIMIT, STATUS_NAME, VI, VO)
from tb import regs
from tb.env import CLOCK_NS, start_env
from tb.service import lose_one_each
from tb.stress import Settings, Stress, trace_queue

# +stress=random for the seeds, +stress=cases for the reduced cases
SELECTED = cocotb.plusargs.get("stress")

# Marked heads against an expired queue
NUM_STA_MARKED  = 32
MARKED_STATIONS = tuple(range(1, 17))
MARKED_TIDS     = (4, 5)
MARKED_RUNS     = 8
MARKED_RUN      = 32
MARK_WAIT       = 30000
VICTIM          = 31
VICTIM_FRAMES   = 20
VICTIM_WAIT     = 20000


def stress_test(group):
    return cocotb.test(skip=SELECTED not in (None, group))


def settings_from_plusargs():
    settings = Settings()
    if "descriptors" in cocotb.plusargs:
        settings.descriptors = int(cocotb.plusargs["descriptors"])
    if "watchdog" in cocotb.plusargs:
        settings.watchdog = int(cocotb.plusargs["watchdog"])
    settings.fill = cocotb.plusargs.get("fill", "1") != "0"
    return settings


async def random_phase(stress, count, reset_after=None):
    """Traffic under mode changes; a reset ends it after reset_after descriptors."""
    env = stress.env
    base = stress.sent
    await stress.start(count)
    if reset_after is None:
        await stress.stop()
        return
    while stress.sent - base < reset_after and not stress.tasks[0].done():
        await env.wait_cycles(100)
    await stress.stop(wait_host=False)
    env.log.info("reset at cycle %d after %d descriptors: %s", env.cycle, stress.sent,
                 env.stats())
    await stress.reset_with_access()


async def quiescent_point(stress, name):
    env = stress.env
    await stress.settle()
    await stress.drain()
    await stress.check_tim_asleep()
    await stress.drain()
    returned = await stress.quiescent()
    env.log.info("%s: %d descriptors returned once each at cycle %d, %s", name, returned,
                 env.cycle, env.stats())


@stress_test("random")
async def stress_random(dut):
    """Every mode change interleaved with traffic, a full buffer and a reset."""
    settings = settings_from_plusargs()
    env = await start_env(dut, watchdog_cycles=settings.watchdog)
    stress = Stress(env, settings)
    if "trace" in cocotb.plusargs:
        words = cocotb.plusargs["trace"]
        trace_queue(env.model, *(map(int, words.split(",")) if words != "all" else ()))
    start = time.monotonic()
    await stress.setup()
    first = settings.descriptors // 2

    await random_phase(stress, first)
    await quiescent_point(stress, "first phase")

    if settings.fill:
        await stress.full_buffer()
        await quiescent_point(stress, "full buffer")

    # Reset in mid-traffic, then traffic again
    await random_phase(stress, first, reset_after=first // 3)
    await stress.setup()
    await random_phase(stress, settings.descriptors - first)
    await quiescent_point(stress, "last phase")

    stress.report()
    env.log.info("stress: %d cycles, %.0f s", env.cycle, time.monotonic() - start)
    assert not stress.failures, f"{len(stress.failures)} checks failed, first:" \
                                f" {stress.failures[0]}"


# ============================================================================
# Reduced cases
# ============================================================================


@stress_test("cases")
async def tim_sleepers_back_to_back(dut):
    """32 sleeping stations on every radio get their first frame in consecutive cycles.

    Every TIM bit of word 5 must be set on each radio. Up to 24 such stations
    passed, and with 32 some bits of the word were lost.
    """
    env = await start_env(dut, watchdog_cycles=200000)
    sleepers = list(range(160, 192))
    for sta in sleepers:
        await env.configure_station(sta, StationConfig(
            enable=True, radios=0b111, sleep=True, max_bytes=1 << 20, max_mpdus=64,
            win=(2,) * 8))
    await env.cycles(40)
    for sta in sleepers:
        env.send(sta, 0, 100)
    await env.ingress_idle()
    await env.cycles(200)
    await env.check_tim()


@stress_test("cases")
async def headroom_write_against_admission(dut):
    """HEADROOM goes from 16,383 to 0 and back under one data descriptor per cycle.

    With ALPHA at -8 nothing is admitted at 16,383 and up to 256 frames at 0. A
    sleeping station keeps every admitted frame, so the records that come back
    are the drops. No descriptor whose ingress handshake comes more than
    APB_SLACK cycles before the write may take the new value. The errors of
    the model's own admission check are collected and reported last.
    """
    env = await start_env(dut, watchdog_cycles=200000)
    env.model.keep_going = True
    await env.configure_station(7, StationConfig(enable=True, radios=0b001, sleep=True,
                                                 max_bytes=1 << 20, max_mpdus=64))
    await env.configure_ac(BE, alpha=-8)
    await env.set_headroom(16383)
    descs = [env.send(7, 0, 100) for _ in range(600)]
    await env.cycles(200)
    opened = await env.write(regs.HEADROOM, 0)
    env.model.set_headroom(opened, 0)
    await env.cycles(200)
    closed = await env.write(regs.HEADROOM, 16383)
    env.model.set_headroom(closed, 16383)
    await env.ingress_idle()
    await env.cycles(200)

    frames = [env.model.frames[desc.cookie] for desc in descs]
    admitted = [frame.cycle for frame in frames if frame.status != DROPPED]
    early = min(admitted) - opened
    late = max(admitted) - closed
    env.report("HEADROOM write against admission", [
        ("write to 0 at cycle", opened),
        ("first admitted handshake", f"{min(admitted)} ({early:+d})"),
        ("write to 16,383 at cycle", closed),
        ("last admitted handshake", f"{max(admitted)} ({late:+d})"),
    ])
    errors = list(env.model.errors)
    env.model.errors.clear()
    env.model.keep_going = False
    await env.delete_station(7)
    await env.wait_delete(7)
    await env.cycles(100)
    assert early >= -APB_SLACK and late <= APB_SLACK, \
        f"descriptors accepted {-early} cycles before the write to 0 were admitted, and" \
        f" {late} cycles after the write to 16,383"
    assert not errors, f"{len(errors)} model errors, first: {errors[0]}"


@stress_test("cases")
async def bad_start_sn_sets_proto_err(dut):
    """Matching completions whose start SN lies 1 to 2,047 after next_sn set PROTO_ERR0.

    The radio model sends these completions without bitmap beats, because the
    start SN lies past the last frame. Each batch fails as a whole and its
    frames are sent again.
    """
    env = await start_env(dut, watchdog_cycles=600000)
    await env.configure_station(9, StationConfig(enable=True, radios=0b001, max_bytes=1 << 23,
                                                 max_mpdus=1024, win=(2,) * 8))
    await env.configure_ac(BE, retry=15, txop=200000 - 1, quantum=60000)
    await env.set_rates(9, 60000)
    radio = env.radios[0]
    missed = []
    for size, offset in ((1, 1), (8, 2047), (64, 100), (300, 1), (1000, 1000), (1000, 2047),
                         (1000, 1)):
        for _ in range(size):
            env.send(9, 0, 40)
        await env.ingress_idle()
        await env.cycles(80)
        _, _, batch = await radio.request_batch(BE, 200000 - 1)
        assert batch is not None, f"no batch for {size} frames"
        next_sn = env.model.queue(9, 0).next_sn
        radio.complete(batch, ssn=(next_sn + offset) % 4096)
        await radio.ba.wait()
        await env.cycles(100)
        status = await env.read(regs.IRQ_STATUS)
        if not status & 1 << 4:
            missed.append((len(batch.frames), next_sn, offset))
        await env.write(regs.IRQ_STATUS, 1 << 4)
        env.model.irq_must &= ~(1 << 4)
        env.model.irq_may &= ~(1 << 4)
        env.log.info("%d MPDUs, next_sn %d, ssn offset %d: IRQ_STATUS %#x", len(batch.frames),
                     next_sn, offset, status)

    # Retries go out and are acknowledged
    radio.configure(acs=(BE,), txop=(200000 - 1, 200000 - 1), loss=0.0)
    radio.start()
    await env.drain(limit=100000)
    assert not missed, f"PROTO_ERR0 not set for (MPDUs, next_sn, ssn offset) {missed}"
    await env.check_quiescent()


@stress_test("cases")
async def open_with_expiring_heads(dut):
    """Sixteen stations on every radio, a lifetime of one unit and heavy egress backpressure.

    Data frames expire at the queue heads while the three radios request BE
    and BK. With the random sequence of seed 7 the queue-state assertion
    a_open_idle fired 53,089 cycles after reset. Without the lifetime it did
    not fire. A batch the model refuses is logged and the run goes on, so
    that the assertion is reached. The refusals fail the test at its end.
    """
    env = await start_env(dut, watchdog_cycles=600000)
    env.rng.seed(7)
    refused = []
    check_batch = env.model.batch

    def tolerant_batch(*args):
        try:
            return check_batch(*args)
        except Exception as error:
            if not refused:
                env.log.error("model: %s", error)
            refused.append(str(error))
            return None

    env.model.batch = tolerant_batch
    await env.set_tick_div(1)
    await env.configure_ac(BE, lifetime=1, retry=3)
    await env.configure_ac(BK, lifetime=1, retry=3)
    stations = list(range(16))
    for sta in stations:
        await env.configure_station(sta, StationConfig(enable=True, radios=0b111,
                                                       max_bytes=1 << 20, max_mpdus=4))
        for radio in range(N_RADIO):
            await env.set_rate(radio, sta, 2000)
    await env.cycles(100)
    env.backpressure(egress=0.9, mpdu=0.3, bar=0.6)
    await env.start_radios(acs=(BE, BK), txop=(2000, 20000), gap=(0, 10), loss=0.3,
                           delay=(10, 1500))
    for index in range(6000):
        env.send(env.rng.choice(stations), env.rng.choice((0, 1, 2, 3)),
                 env.rng.randint(100, 1500), MGMT if index % 23 == 0 else DATA)
        await Timer(CLOCK_NS * env.rng.randint(1, 30), unit="ns")
    await env.cycles(20000)
    assert not refused, f"{len(refused)} batches refused by the model, first: {refused[0]}"
    await env.drain(limit=300000)
    await env.check_quiescent()


@stress_test("cases")
async def free_blocks_before_records(dut):
    """Expired frames of a sleeping station while the egress port is stalled.

    The model counts a frame in its queue until its record leaves, so with no
    record out FREE_BLOCKS must stay at or below its upper bound.
    """
    env = await start_env(dut, watchdog_cycles=200000)
    await env.set_tick_div(1)
    await env.configure_ac(VI, lifetime=1)
    await env.configure_station(11, StationConfig(enable=True, radios=0b001, sleep=True,
                                                  max_bytes=1 << 20, max_mpdus=64))
    for _ in range(400):
        env.send(11, 4, 100)
    await env.ingress_idle()
    await env.cycles(100)
    before = await env.free_blocks()
    env.backpressure(egress=1.0)
    await env.wait_cycles(20000)
    stalled = await env.free_blocks()
    low, high = env.model.free_range(env.cycle)
    returned = env.model.returned
    env.report("FREE_BLOCKS with the egress port stalled", [
        ("after 400 frames", before),
        ("after the lifetime, no record out", stalled),
        ("model range", f"[{low}, {high}]"),
        ("records seen", returned),
    ])
    env.backpressure()
    await env.configure_station(11, StationConfig(enable=True, radios=0b001,
                                                  max_bytes=1 << 20, max_mpdus=64))
    env.radios[0].configure(acs=(VI,), txop=(30000, 30000), loss=0.0)
    env.radios[0].start()
    await env.drain(limit=100000)
    await env.check_quiescent()
    assert stalled <= high, f"FREE_BLOCKS {stalled} above the model's bound {high} before" \
                            f" any record of the expired frames left"


@stress_test("cases")
async def enable_commit_against_validation(dut):
    """A station is enabled under one descriptor per cycle to it.

    The station sleeps, so admitted frames stay and the records that come back
    are the INVALID ones. No descriptor whose ingress handshake comes more than
    APB_SLACK cycles before the commit may be admitted. The errors of the
    model's own validation check are collected and reported last.
    """
    env = await start_env(dut, watchdog_cycles=200000)
    env.model.keep_going = True
    cfg = StationConfig(enable=False, radios=0b001, sleep=True, max_bytes=1 << 20,
                        max_mpdus=64)
    await env.configure_station(5, cfg)
    descs = [env.send(5, 0, 100) for _ in range(300)]
    await env.cycles(150)
    await env.configure_station(5, replace(cfg, enable=True))
    committed = env.model.station(5).changes[-1][0]
    await env.ingress_idle()
    await env.cycles(200)

    frames = [env.model.frames[desc.cookie] for desc in descs]
    admitted = [frame.cycle for frame in frames if frame.status != INVALID]
    early = min(admitted) - committed
    env.report("station enable against validation", [
        ("commit at cycle", committed),
        ("first admitted handshake", f"{min(admitted)} ({early:+d})"),
    ])
    errors = list(env.model.errors)
    env.model.errors.clear()
    env.model.keep_going = False
    await env.delete_station(5)
    await env.wait_delete(5)
    await env.cycles(100)
    assert early >= -APB_SLACK, f"a descriptor accepted {-early} cycles before the commit" \
                                f" was admitted"
    assert not errors, f"{len(errors)} model errors, first: {errors[0]}"


# ============================================================================
# Directed cases of the soak findings
# ============================================================================


@stress_test("directed")
async def marked_heads_against_expired_queue(dut):
    """Lanes skipping marked heads must not keep an expired queue from the sweep.

    Sixteen sleeping stations hold 8 runs of one management frame and 31 VI
    data frames on each VI TID. With LIFETIME 1 the aging sweep marks every
    data frame, then LIFETIME is cleared and the stations wake. Each
    management frame is sent and the marked frame behind it is skipped, so
    the lanes skip on every VI queue in turn. The BK frames of a sleeping
    station expire meanwhile, and only a posted or a pass visit can release
    them, which must happen within VICTIM_WAIT cycles of their enqueue.
    """
    env = await start_env(dut, watchdog_cycles=2000000)
    await env.set_num_sta(NUM_STA_MARKED)
    await env.set_tick_div(1)
    await env.configure_ac(VI, lifetime=1)
    await env.configure_ac(BK, lifetime=1)
    sleeping = dict(enable=True, radios=0b111, sleep=True, max_bytes=(1 << 24) - 1,
                    max_mpdus=1024, win=(2,) * 8)
    for sta in MARKED_STATIONS + (VICTIM,):
        await env.configure_station(sta, StationConfig(**sleeping))
        await env.set_rates(sta, 4000)

    # Every VI data frame overdue and marked behind a management frame
    for _ in range(MARKED_RUNS):
        for sta in MARKED_STATIONS:
            for tid in MARKED_TIDS:
                env.send(sta, tid, 60, MGMT)
                for _ in range(MARKED_RUN - 1):
                    env.send(sta, tid, 60)
    await env.ingress_idle()
    await env.wait_cycles(MARK_WAIT)
    await env.configure_ac(VI, lifetime=0)
    for sta in MARKED_STATIONS:
        await env.configure_station(sta, StationConfig(**{**sleeping, "sleep": False}))
    await env.start_radios(acs=(VI,), txop=(40000, 40000), gap=(0, 4), loss=0.0,
                           delay=(10, 100))

    # BK frames that expire while the lanes skip
    victims = [env.send(VICTIM, 1, 100) for _ in range(VICTIM_FRAMES)]
    await env.ingress_idle()
    start = env.cycle
    frames = [env.model.frames[desc.cookie] for desc in victims]
    while any(frame.returned_cycle is None for frame in frames):
        if env.cycle - start > VICTIM_WAIT:
            break
        await env.wait_cycles(100)
    queued = sum(frame.returned_cycle is None for frame in frames)
    latest = max((frame.returned_cycle for frame in frames if frame.returned_cycle is not None),
                 default=None)
    marked_left = sum(1 for frame in env.model.frames.values()
                      if frame.desc.sta in MARKED_STATIONS and frame.returned_cycle is None)
    env.report("expired BK queue during skips of marked VI heads", [
        ("BK frames queued at cycle", start),
        ("last BK frame returned at", latest if latest is not None else "never"),
        ("BK frames still queued", queued),
        ("VI frames still queued then", marked_left),
    ])

    await env.configure_station(VICTIM, StationConfig(**{**sleeping, "sleep": False}))
    await env.start_radios(acs=(BK, BE, VI, VO), txop=(40000, 40000), gap=(0, 4), loss=0.0,
                           delay=(10, 100))
    await env.drain(limit=1000000)
    await env.check_quiescent()
    assert not queued, f"{queued} of {VICTIM_FRAMES} expired BK frames still queued" \
                       f" {VICTIM_WAIT} cycles after they were sent"


@stress_test("directed")
async def retry_limit_raised_at_completion(dut):
    """A retry limit raised just before a completion may keep a frame at the old limit.

    A VI frame fails twice, and RETRY_LIMIT goes from 2 to 3 in the cycles
    before the second completion arrives. The block may apply either limit,
    and with the new one it keeps the frame and sends it again. The model
    used to take a frame at only one of the limits as released whenever it
    had no other outcome pending, and then waited for a BlockAckReq that
    never came, as in stress seed 4 with the current aging sweep.
    """
    env = await start_env(dut, watchdog_cycles=400000)
    await env.configure_ac(VI, retry=2, lifetime=0)
    await env.configure_station(6, StationConfig(enable=True, radios=0b001, max_bytes=1 << 20,
                                                 max_mpdus=64))
    await env.set_rates(6, 4000)
    for _ in range(3):
        env.send(6, 4, 200)
    await env.ingress_idle()
    await env.cycles(80)
    radio = env.radios[0]

    _, _, batch = await radio.request_batch(VI, 60000)
    first = batch.sns[0]
    radio.complete(batch, lost={first}, ssn=first)
    await radio.ba.wait()
    await env.cycles(200)

    # The commit is staged, so that its write lands a few cycles before the completion
    _, _, batch = await radio.request_batch(VI, 60000)
    assert batch.sns[0] == first, f"retry of SN {first} not first in the batch {batch.sns}"
    cfg = replace(env.model.ac_cfg[VI].now, retry=3)
    await env.stage_ac(cfg)
    committed = await env.write(regs.AC_CMD, VI | regs.AC_COMMIT)
    env.model.ac_commit(VI, cfg, committed, False)
    radio.complete(batch, lost={first}, ssn=first)
    await radio.ba.wait()
    await env.cycles(400)

    frame = next(frame for frame in env.model.frames.values() if frame.desc.sta == 6
                 and frame.sn == first)
    radio.configure(acs=(VI,), txop=(60000, 60000), loss=0.0)
    radio.start()
    await env.drain(limit=100000)
    env.report("retry limit raised at a completion", [
        ("SN of the failed frame", first),
        ("its status", STATUS_NAME[frame.status]),
        ("BlockAckReq requests", [entry[3] for entry in env.model.bars_seen]),
    ])
    await env.check_quiescent()


@stress_test("directed")
async def retry_limit_raised_after_repeat_failure(dut):
    """A retry limit raised after a second failure on another radio keeps the frame.

    A VI frame fails on radio 0, then again on radio 1, where it reaches
    RETRY_LIMIT 2. The limit goes to 3 in the cycles after the second
    completion is queued, so the block applies 3 and keeps the frame. Both
    completions are still open in the model when the limit changes, and the
    model used to put the frame back under the first one, on radio 0, and
    then waited for the BlockAckReq of the second, as in stress seed 4 with
    the current aging sweep.
    """
    env = await start_env(dut, watchdog_cycles=400000)
    await env.configure_ac(VI, retry=2, lifetime=0)
    await env.configure_station(6, StationConfig(enable=True, radios=0b011, max_bytes=1 << 20,
                                                 max_mpdus=64))
    await env.set_rates(6, 4000)
    for _ in range(3):
        env.send(6, 4, 200)
    await env.ingress_idle()
    await env.cycles(80)

    _, _, batch = await env.radios[0].request_batch(VI, 60000)
    first = batch.sns[0]
    env.radios[0].complete(batch, lost={first}, ssn=first)
    await env.radios[0].ba.wait()
    await env.cycles(200)

    # The commit is staged, so that its write lands a few cycles after the completion
    _, _, batch = await env.radios[1].request_batch(VI, 60000)
    assert batch.sns[0] == first, f"retry of SN {first} not first in the batch {batch.sns}"
    cfg = replace(env.model.ac_cfg[VI].now, retry=3)
    await env.stage_ac(cfg)
    env.radios[1].complete(batch, lost={first}, ssn=first)
    committed = await env.write(regs.AC_CMD, VI | regs.AC_COMMIT)
    env.model.ac_commit(VI, cfg, committed, False)
    await env.radios[1].ba.wait()
    await env.cycles(400)

    frame = next(frame for frame in env.model.frames.values() if frame.desc.sta == 6
                 and frame.sn == first)
    for radio in env.radios[:2]:
        radio.configure(acs=(VI,), txop=(60000, 60000), loss=0.0)
        radio.start()
    await env.drain(limit=100000)
    env.report("retry limit raised after a repeated failure", [
        ("SN of the failed frame", first),
        ("its status", STATUS_NAME[frame.status]),
        ("BlockAckReq requests", [entry[3] for entry in env.model.bars_seen]),
    ])
    await env.check_quiescent()


# Failed completion behind a walk held by egress
HELD_FRAMES = 300
HELD_WAIT   = 30000
HELD_GAP    = 200

# Request owed after a delete
BAR_AFTER_DELETE_WAIT = 3000


@stress_test("held_walk")
async def failed_completion_behind_held_walk(dut):
    """A failed completion on radio 1 waits behind a walk whose records cannot leave.

    Station 2 gets a batch of 300 frames on radio 0 and station 3 one frame on
    radio 1. The egress port is stalled, radio 0 acknowledges every frame and
    radio 1 loses its frame. Radio 1 then asks every 200 cycles. Until the
    records of radio 0 leave, the walk of radio 1 may not have run, so
    station 3 need not be servable and NO_STATION is a valid answer. The
    model used to take the retry as servable soon after the completion, as in
    stress seed 1.
    """
    env = await start_env(dut, watchdog_cycles=400000)
    for sta, radios in ((2, 0b001), (3, 0b010)):
        await env.configure_station(sta, StationConfig(enable=True, radios=radios,
                                                       max_bytes=1 << 20, max_mpdus=1024,
                                                       win=(2,) * 8))
        await env.set_rates(sta, 20000)
    for _ in range(HELD_FRAMES):
        env.send(2, 0, 100)
    env.send(3, 0, 100)
    await env.ingress_idle()
    await env.cycles(80)

    _, _, held = await env.radios[0].request_batch(BE, 60000)
    _, _, lost = await env.radios[1].request_batch(BE, 60000)
    env.backpressure(egress=1.0)
    env.radios[0].complete(held, lost=set())
    await env.radios[0].ba.wait()
    await env.cycles(200)
    env.radios[1].complete(lost, lost=set(lost.sns))
    await env.radios[1].ba.wait()
    completed = env.cycle

    # NO_STATION answers are judged as they come
    answers = Counter()
    batch = None
    while batch is None and env.cycle - completed < HELD_WAIT:
        await env.cycles(HELD_GAP)
        _, beats, batch = await env.radios[1].request(BE, 60000)
        answers["batch" if batch else f"reason {beats[0][0] >> 15 & 7}"] += 1
    env.model._judge_no_station(final=True)
    if batch is not None:
        env.radios[1].complete(batch, lost=set())
    env.report("failed completion behind a held walk", [
        ("MPDUs in the held batch", len(held.frames)),
        ("requests on radio 1 after the failed completion", dict(answers)),
        ("last request after the completion", f"{env.cycle - completed} cycles"),
        ("completions accepted on radios 0 and 1", (env.radios[0].taken(held.ba_index),
                                                    env.radios[1].taken(lost.ba_index))),
        ("records out before the egress port is released", env.model.returned),
    ])

    env.backpressure()
    for radio in env.radios[:2]:
        radio.configure(acs=(BE,), txop=(60000, 60000), loss=0.0)
        radio.start()
    await env.drain(limit=200000)
    await env.check_quiescent()


@stress_test("directed")
async def retry_limit_raised_with_requests_waiting(dut):
    """A retry limit raised before the block takes a failed completion leaves nothing owed.

    RETRY_LIMIT 1 on BE. Stations 1 and 2 each lose one frame on radio 0,
    whose i_bar_ready is low, so their two BlockAckReq requests fill the
    radio. Station 4 then gets a batch of 300 frames and station 3 a batch of
    one, both on radio 0. With the egress port stalled, every frame of
    station 4 is acknowledged and station 3 loses its frame, which meets the
    limit in force when its completion is queued. The limit goes to 3 while
    the walk of station 4 is held, so the block applies 3, keeps the frame of
    station 3 and owes no request for it (sections 6.2 and 6.4).
    """
    env = await start_env(dut, watchdog_cycles=400000)
    await env.configure_ac(BE, retry=1, lifetime=0)
    for sta in (1, 2, 3):
        await env.configure_station(sta, StationConfig(enable=True, radios=0b001,
                                                       max_bytes=1 << 20, max_mpdus=16))
    await env.configure_station(4, StationConfig(enable=True, radios=0b001, max_bytes=1 << 20,
                                                 max_mpdus=1024, win=(2,) * 8))
    for sta in (1, 2, 3, 4):
        await env.set_rates(sta, 20000)
    radio = env.radios[0]

    # Two requests fill the radio
    await lose_one_each(env, (1, 2))
    limited = sorted(frame.desc.sta for frame in env.model.frames.values()
                     if frame.state == RETURNED and frame.status == RETRY_LIMIT)
    assert limited == [1, 2], f"RETRY_LIMIT returns of stations {limited}, 1 and 2 expected"

    # Station 3 fails behind the held walk of station 4
    for _ in range(HELD_FRAMES):
        env.send(4, 0, 100)
    env.send(3, 0, 200)
    await env.ingress_idle()
    await env.cycles(80)
    batches = {}
    for _ in range(2):
        _, _, batch = await radio.request_batch(BE, 60000)
        batches[batch.sta] = batch
    assert sorted(batches) == [3, 4], f"batches of stations {sorted(batches)}, 3 and 4 expected"
    env.backpressure(egress=1.0)
    radio.complete(batches[4], lost=set())
    radio.complete(batches[3], bitmap=[])
    await env.cycles(200)
    await env.configure_ac(BE, retry=3)
    await env.cycles(200)
    out_early = env.model.returned
    assert out_early == 2, f"{out_early} records out with the egress port stalled, 2 expected"

    env.backpressure()
    radio.bar.pause = False
    radio.configure(acs=(BE,), txop=(60000, 60000), loss=0.0)
    radio.start()
    await env.drain(limit=200000)
    frame = next(frame for frame in env.model.frames.values() if frame.desc.sta == 3)
    requests = sorted((sta, tid) for index, sta, tid, _, _ in env.model.bars_seen if index == 0)
    env.report("retry limit raised with requests waiting", [
        ("records out before the egress port is released", out_early),
        ("status of the frame of station 3", STATUS_NAME[frame.status]),
        ("BlockAckReq requests on radio 0 (sta, tid)", requests),
    ])
    assert frame.status == OK, f"frame of station 3 {STATUS_NAME[frame.status]}, OK expected"
    assert requests == [(1, 0), (2, 0)], f"BlockAckReq requests {requests}, stations 1 and 2" \
                                         f" expected"
    await env.check_quiescent()


@stress_test("bar_after_delete")
async def bar_after_delete_on_new_radio(dut):
    """A request owed after a delete goes to the radio of the queue's new batch.

    RETRY_LIMIT 1 on BE and i_bar_ready[0] low. Stations 1 to 3 on radio 0
    each lose one frame, so the request of station 3 waits for radio 0.
    Station 3 is deleted, which drops that request, and is enabled again on
    radio 1 only. Its next frame fails on radio 1, so one request is owed on
    radio 1, which has room (section 6.4). It must come while radio 0 is
    still stalled.
    """
    env = await start_env(dut, watchdog_cycles=400000)
    await env.configure_ac(BE, retry=1)
    for sta in (1, 2, 3):
        await env.configure_station(sta, StationConfig(enable=True, radios=0b001,
                                                       max_bytes=1 << 20, max_mpdus=8))
        await env.set_rates(sta, 20000)
    radio = env.radios[0]
    await lose_one_each(env, (1, 2, 3))

    # Delete, then the same queue on radio 1
    await env.delete_station(3)
    await env.wait_delete(3)
    await env.configure_station(3, StationConfig(enable=True, radios=0b010, max_bytes=1 << 20,
                                                 max_mpdus=8))
    await env.cycles(80)
    env.send(3, 0, 200)
    await env.ingress_idle()
    await env.cycles(80)
    _, _, batch = await env.radios[1].request_batch(BE, 60000)
    assert batch is not None and batch.sta == 3, "no batch of station 3 on radio 1"
    env.radios[1].complete(batch, bitmap=[])
    await env.radios[1].accepted(batch)
    await env.cycles(BAR_AFTER_DELETE_WAIT)
    on_radio1 = [entry for entry in env.model.bars_seen if entry[0] == 1]

    radio.bar.pause = False
    await env.wait_cycles(BAR_AFTER_DELETE_WAIT)
    env.report("request owed after a delete", [
        ("requests on radio 1 with radio 0 stalled", on_radio1),
        ("every request (radio, sta, tid, ssn, cycle)", env.model.bars_seen),
    ])
    await env.check_quiescent()


# Delete under traffic to the deleted station
DELETE_STATION = 5
DELETE_OTHERS  = (6, 7)
DELETE_WARMUP  = 5000
DELETE_LIMIT   = 100000


@stress_test("delete_traffic")
async def delete_under_traffic(dut):
    """A delete ends while the host keeps sending to the station through a slow egress port.

    Station 5 sleeps with 64 frames queued, and stations 6 and 7 are served
    on radio 0. One descriptor is sent every cycle, one in sixteen of them to
    station 5, and the egress port stalls nine cycles in ten on average.
    Descriptors to station 5 after the delete are INVALID, so none of them is
    left to flush, and the delete must end while they still come.
    """
    env = await start_env(dut, watchdog_cycles=600000)
    rng = env.rng
    await env.configure_station(DELETE_STATION, StationConfig(
        enable=True, radios=0b001, sleep=True, max_bytes=1 << 20, max_mpdus=64))
    for sta in DELETE_OTHERS:
        await env.configure_station(sta, StationConfig(enable=True, radios=0b001,
                                                       max_bytes=1 << 20, max_mpdus=64))
        await env.set_rates(sta, 20000)
    for _ in range(64):
        env.send(DELETE_STATION, 0, 100)
    await env.ingress_idle()

    running = True

    async def traffic():
        while running:
            sta = DELETE_STATION if rng.random() < 1 / 16 else rng.choice(DELETE_OTHERS)
            env.send(sta, 0, 100)
            await env.cycles(1)

    env.radios[0].configure(acs=(BE,), txop=(60000, 60000), loss=0.1)
    env.radios[0].start()
    env.backpressure(egress=0.9)
    task = cocotb.start_soon(traffic())
    await env.wait_cycles(DELETE_WARMUP)

    await env.delete_station(DELETE_STATION)
    start = env.cycle
    returned = env.model.returned
    finished = True
    try:
        await env.wait_delete(DELETE_STATION, limit=DELETE_LIMIT)
    except AssertionError:
        finished = False
    busy = env.cycle - start
    env.report("delete under traffic to the station", [
        ("delete busy", f"{busy} cycles{'' if finished else ', not finished'}"),
        ("records out meanwhile", env.model.returned - returned),
    ])

    running = False
    await task
    env.backpressure()
    if not finished:
        await env.wait_delete(DELETE_STATION, limit=DELETE_LIMIT)
    await env.drain(limit=400000)
    await env.check_quiescent()
    assert finished, f"delete of station {DELETE_STATION} still busy {DELETE_LIMIT} cycles" \
                     f" into traffic to it"
