# ============================================================================
# test_top_registers.py  Commits, counters, TIM and refused register accesses
# ============================================================================

import math
from collections import Counter
from dataclasses import replace

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from model.aud_model import APB_SLACK, QUEUED, RETRY, RETURNED, STA_SETTLE
from model.records import (BE, BK, INVALID, N_AC, N_RADIO, NO_STATION, OK, STATUS_NAME, VI, VO,
                           mpdu_cost)
from tb import regs
from tb.env import start_env
from tb.service import reason, station
from tb.traffic import host_traffic, setup_stations

RATE = 50000


def quiet_radios(env):
    for radio in env.radios:
        radio.configure(loss=0.0, ssn_shift=0.0, jitter=0.0)


def returned(env, descs):
    return all(env.model.frames[desc.cookie].state == RETURNED for desc in descs)


def status_of(env, desc):
    frame = env.model.frames[desc.cookie]
    return frame.status if frame.state == RETURNED else None


def statuses(env, descs):
    return Counter(STATUS_NAME[status_of(env, desc)] if status_of(env, desc) is not None
                   else "held" for desc in descs)


async def wait_for(env, condition, limit, what, step=16):
    start = env.cycle
    while not condition():
        if env.cycle - start > limit:
            raise AssertionError(f"{what} not seen within {limit} cycles")
        await env.cycles(step)


def backlogged(env, descs):
    return any(env.model.frames[desc.cookie].state in (QUEUED, RETRY) for desc in descs)


async def serve(env, radio, ac, descs, limit, txop=60000):
    """Request and acknowledge whole batches on one radio until descs have come back."""
    start = env.cycle
    while not returned(env, descs):
        if env.cycle - start > limit:
            raise AssertionError(f"radio {radio.index} still serving after {limit} cycles")
        if not backlogged(env, descs):
            await env.cycles(16)
            continue
        _, _, batch = await radio.request_batch(ac, txop)
        if batch is None:
            await env.cycles(16)
            continue
        radio.complete(batch, lost=set())


def release_backpressure(env):
    """Stop every random stall.

    Dropping a pause generator leaves the stream in its last pause state, so
    the pause flags are cleared by hand, or a stream can stay stalled.
    """
    env.backpressure()
    streams = [env.ing, env.egr] + [stream for radio in env.radios
                                    for stream in (radio.mpdu, radio.bar)]
    for stream in streams:
        stream.pause = False


async def settle_after(env, cycle, settle=STA_SETTLE + APB_SLACK):
    wait = cycle + settle - env.cycle
    if wait > 0:
        await env.cycles(wait)


# ============================================================================
# Commit during a batch
# ============================================================================

COMMIT_STA    = 8
COMMIT_CODE   = 5120   # 10 bytes per 1/16 us
COMMIT_FRAME  = 200    # costs 204 bytes
COMMIT_OLD    = 200    # MPDUs of the batch in progress
COMMIT_NEW    = 5      # MPDUs of the next batch
COMMIT_BYTES  = 1100   # five MPDUs fit, six do not
COMMIT_TXOP   = 750    # B1 = (750 - 640) x 10 = 1,100 bytes
COMMIT_BEAT   = 60     # beats of the batch before the commit
ROUND_FRAMES  = 210


async def commit_at_beat(env, radio, count, action):
    """Run action once the current batch on a radio has moved count beats."""
    dut = env.dut
    valid, ready, last = (getattr(dut, f"mpdu{radio}_{name}")
                          for name in ("tvalid", "tready", "tlast"))
    seen = 0
    while seen < count:
        await RisingEdge(dut.clk)
        if valid.value and ready.value:
            seen = 0 if last.value else seen + 1
    await action()
    return env.cycle


async def commit_round(env, name, restore, lower, problems, rows):
    radio = env.radios[0]
    await restore()
    frames = [env.send(COMMIT_STA, 0, COMMIT_FRAME) for _ in range(ROUND_FRAMES)]
    await env.ingress_idle()
    await env.cycles(80)

    # Batch in progress, commit after COMMIT_BEAT beats
    watcher = cocotb.start_soon(commit_at_beat(env, 0, COMMIT_BEAT, lower))
    _, beats, batch = await radio.request_batch(BE, 60000)
    assert batch is not None, f"{name}: no batch for station {COMMIT_STA}, reason {reason(beats)}"
    commit = await watcher
    assert beats[0][1] < commit <= beats[-1][1] - STA_SETTLE, \
        f"{name}: commit at cycle {commit} not inside the batch of cycles {beats[0][1]} to" \
        f" {beats[-1][1]}"
    old_count = len(batch.frames)
    if old_count != COMMIT_OLD:
        problems.append(f"{name}: batch in progress at the commit has {old_count} MPDUs,"
                        f" {COMMIT_OLD} under the old values")
    radio.complete(batch, lost=set(), measured=math.ceil(batch.estimate()))
    await wait_for(env, lambda: returned(env, [frame.desc for frame in batch.frames]), 8000,
                   f"{name}: records of the first batch")

    # Next batch under the new values
    await settle_after(env, commit, STA_SETTLE + APB_SLACK + 4)
    request_cycle, beats, following = await radio.request_batch(BE, 60000)
    assert following is not None, f"{name}: no batch after the commit, reason {reason(beats)}"
    assert request_cycle - commit >= STA_SETTLE, "request too close to the commit"
    new_count = len(following.frames)
    if new_count != COMMIT_NEW:
        problems.append(f"{name}: batch requested {request_cycle - commit} cycles after the"
                        f" commit has {new_count} MPDUs, {COMMIT_NEW} under the new values")
    radio.complete(following, lost=set(), measured=math.ceil(following.estimate()))
    await wait_for(env, lambda: returned(env, [frame.desc for frame in following.frames]),
                   8000, f"{name}: records of the second batch")
    rows.append((name, f"commit after beat {COMMIT_BEAT} at cycle {commit}, batch in progress"
                       f" {old_count} MPDUs, next {new_count} MPDUs"))
    return frames


@cocotb.test()
async def commit_mid_batch(dut):
    """Station and AC commits that lower a limit while a long batch streams out.

    Radio 0 takes the MPDU stream with 80% stall cycles, so a batch of 200
    MPDUs lasts about a thousand cycles. Three rounds lower the MPDU limit,
    the byte limit and the AC's TXOP limit after 60 beats.
    """
    env = await start_env(dut, watchdog_cycles=150000)
    quiet_radios(env)
    env.radios[0].backpressure(mpdu=0.8, bar=0.0)
    base = station(weight=8, max_mpdus=COMMIT_OLD)
    await env.configure_station(COMMIT_STA, base)
    await env.set_rates(COMMIT_STA, COMMIT_CODE)
    assert COMMIT_NEW * mpdu_cost(COMMIT_FRAME) <= COMMIT_BYTES \
        < (COMMIT_NEW + 1) * mpdu_cost(COMMIT_FRAME)

    async def restore():
        await env.configure_ac(BE, txop=64000)
        await env.configure_station(COMMIT_STA, base)

    async def lower_mpdus():
        await env.configure_station(COMMIT_STA, replace(base, max_mpdus=COMMIT_NEW))

    async def lower_bytes():
        await env.configure_station(COMMIT_STA, replace(base, max_bytes=COMMIT_BYTES))

    async def lower_txop():
        await env.configure_ac(BE, txop=COMMIT_TXOP)

    problems, rows, frames = [], [], []
    for name, lower in (("MPDU limit", lower_mpdus), ("byte limit", lower_bytes),
                        ("TXOP limit", lower_txop)):
        frames += await commit_round(env, name, restore, lower, problems, rows)
    env.report("commit during a batch", rows)

    await restore()
    release_backpressure(env)
    await serve(env, env.radios[0], BE, frames, 20000)
    await env.drain(limit=20000)
    await env.check_quiescent()
    assert not problems, "; ".join(problems)


# ============================================================================
# Counters
# ============================================================================

COUNT_STATIONS = [6, 33, 300, 901]
UNUSED_STA     = 512

# Station, TID, descriptors sent back to back
BURSTS = [
    (6,   0, 350),
    (33,  4, 350),
    (300, 1, 300),
    (901, 6, 600),
]


@cocotb.test()
async def counters_against_model(dut):
    """Counters after random traffic with tail drop, loss and retry limits.

    HEADROOM 8 and ALPHA -8 (-7 for VO) hold a station-TID to about 255 (511)
    descriptors, so the bursts of BURSTS are partly dropped. Each burst goes
    to a station that sleeps while the burst is admitted, because the radios
    could otherwise drain its queue as fast as it fills.
    """
    env = await start_env(dut, watchdog_cycles=400000)

    # Admission errors of the model are kept until the counters have been compared
    env.model.keep_going = True
    await env.set_headroom(8)
    for ac, alpha in ((BK, -8), (BE, -8), (VI, -8), (VO, -7)):
        await env.configure_ac(ac, alpha=alpha, **({"retry": 2} if ac == VI else {}))
    configs = await setup_stations(env, COUNT_STATIONS, rates=(400, 8000))

    # Random traffic and bursts
    env.backpressure(ingress=0.1, egress=0.2, mpdu=0.2, bar=0.2)
    await env.start_radios(acs=(BK, BE, VI, VO), txop=(4000, 40000), gap=(0, 40), loss=0.2,
                           delay=(10, 400), jitter=0.05)
    traffic = cocotb.start_soon(host_traffic(env, COUNT_STATIONS, 800, invalid=0.02))
    bursts = {}
    for sta, tid, count in BURSTS:
        await env.configure_station(sta, replace(configs[sta], sleep=True))
        await env.cycles(STA_SETTLE + APB_SLACK)
        bursts[(sta, tid)] = [env.send(sta, tid, env.rng.randint(60, 400))
                              for _ in range(count)]
        await env.ingress_idle()
        await env.configure_station(sta, configs[sta])
        await env.cycles(env.rng.randint(100, 600))
    await traffic
    await env.drain(limit=300000)
    admission = list(env.model.errors)
    env.model.errors.clear()
    env.model.keep_going = False

    rows = []
    for (sta, tid), descs in bursts.items():
        seen = statuses(env, descs)
        rows.append((f"burst station {sta} TID {tid}", dict(seen)))
        assert seen["DROPPED"], f"burst of {len(descs)} on station {sta} TID {tid} not dropped"

    # Snapshot, clear and snapshot again, pair by pair
    problems = []
    for sta in COUNT_STATIONS:
        for ac in range(N_AC):
            seen = await env.snapshot(sta, ac)
            expected = env.model.counter_expected(sta, ac)
            rows.append((f"station {sta} AC {ac}", f"enqueued {seen[0]}, dropped {seen[1]},"
                                                   f" airtime {seen[2]}"))
            if seen != expected:
                problems.append(f"station {sta} AC {ac} counters {seen}, expected {expected}")
            if any(seen):
                unused = await env.snapshot(UNUSED_STA, ac)
                if unused != [0, 0, 0]:
                    problems.append(f"unused station {UNUSED_STA} AC {ac} counters {unused}")
            await env.clear_counters(sta, ac)
            cleared = await env.snapshot(sta, ac)
            if cleared != [0, 0, 0]:
                problems.append(f"station {sta} AC {ac} counters {cleared} after CLEAR")
    env.report("counters against the model", rows)

    # Counting restarts from zero
    sta = COUNT_STATIONS[0]
    release_backpressure(env)
    for _ in range(12):
        env.send(sta, 0, 300)
    await env.start_radios(acs=(BE,), txop=(40000, 40000), loss=0.2)
    await env.drain(limit=60000)
    seen = await env.snapshot(sta, BE)
    expected = env.model.counter_expected(sta, BE)
    if seen != expected or seen[0] != 12:
        problems.append(f"station {sta} AC {BE} counters {seen} after CLEAR and 12 frames,"
                        f" expected {expected}")
    await env.check_quiescent()
    if admission:
        problems.append(f"{len(admission)} model errors in the traffic, first"
                        f" {'; '.join(admission[:3])}")
    assert not problems, "; ".join(problems)


# ============================================================================
# TIM
# ============================================================================

TIM_SETTLE = 64

# Station and radio mask
SLEEPERS = [
    (3,    0b001),
    (40,   0b011),
    (77,   0b111),
    (500,  0b100),
    (1023, 0b110),
]


def tim_expected(env, radio, word):
    return sum(1 << (sta % 32) for sta in env.model.tim_expected(radio) if sta // 32 == word)


async def tim_after(env, change, stations, what, problems):
    """Compare the TIM words with the model once 64 cycles have passed since a change.

    The words of the stations concerned are read first, at the bound itself,
    then every word of every radio.
    """
    await settle_after(env, change, TIM_SETTLE)
    words = sorted({sta // 32 for sta in stations})
    late = []
    for radio in range(N_RADIO):
        for word in words:
            value = await env.read(regs.tim_address(radio, word))
            want = tim_expected(env, radio, word)
            if value != want:
                late.append(f"radio {radio} word {word} {value:#010x}, expected {want:#010x}")
    for radio in range(N_RADIO):
        for word in range(32):
            value = await env.read(regs.tim_address(radio, word))
            want = tim_expected(env, radio, word)
            if value != want and word not in words:
                late.append(f"radio {radio} word {word} {value:#010x}, expected {want:#010x}")
    if late:
        problems.append(f"{what} (change at cycle {change}): {', '.join(late)}")


@cocotb.test()
async def tim_against_model(dut):
    """TIM words after sleep commits, mask changes, drains, refills, retries and a delete."""
    env = await start_env(dut, watchdog_cycles=200000)
    quiet_radios(env)
    cfgs = {}
    for sta, mask in SLEEPERS:
        cfgs[sta] = await env.configure_station(sta, station(radios=mask))
        for radio in range(N_RADIO):
            await env.set_rate(radio, sta, RATE)
    await env.rate_source.wait()
    await env.cycles(80)
    problems = []

    async def commit(sta, **values):
        cfgs[sta] = await env.configure_station(sta, replace(cfgs[sta], **values))
        return env.cycle

    # Backlog while awake
    descs = [env.send(sta, 0, 300) for sta, _ in SLEEPERS for _ in range(6)]
    descs += [env.send(77, 6, 300) for _ in range(4)]
    await env.ingress_idle()
    await tim_after(env, env.ingress_cycles[-1], [3], "backlog while awake", problems)

    # Sleep, one station at a time
    for sta, _ in SLEEPERS:
        change = await commit(sta, sleep=True)
        await tim_after(env, change, [sta], f"station {sta} asleep", problems)

    # Radio mask while asleep
    for sta, mask in ((77, 0b010), (3, 0b101), (1023, 0b001)):
        change = await commit(sta, radios=mask)
        await tim_after(env, change, [sta], f"station {sta} mask {mask:#05b}", problems)

    # Wake, then sleep and wake back to back
    change = await commit(40, sleep=False)
    await tim_after(env, change, [40], "station 40 awake", problems)
    await commit(40, sleep=True)
    change = await commit(40, sleep=False)
    await tim_after(env, change, [40], "station 40 asleep and awake at once", problems)
    await commit(500, sleep=False)
    change = await commit(500, sleep=True)
    await tim_after(env, change, [500], "station 500 awake and asleep at once", problems)

    # Drain while awake, sleep with empty queues, then refill
    radio = env.radios[0]
    own = [desc for desc in descs if desc.sta == 40]
    await serve(env, radio, BE, own, 20000)
    await env.cycles(TIM_SETTLE)
    change = await commit(40, sleep=True)
    await tim_after(env, change, [40], "station 40 asleep with empty queues", problems)
    refill = [env.send(40, 0, 300) for _ in range(3)]
    await env.ingress_idle()
    await tim_after(env, env.ingress_cycles[-1], [40], "station 40 refilled asleep", problems)

    # Failures put back while asleep
    change = await commit(40, sleep=False)
    await tim_after(env, change, [40], "station 40 awake with backlog", problems)
    _, beats, batch = await radio.request_batch(BE, 60000)
    assert batch is not None and batch.sta == 40 and len(batch.frames) == 3, \
        f"batch of the refill {batch.sns if batch else reason(beats)}"
    change = await commit(40, sleep=True)
    await tim_after(env, change, [40], "station 40 asleep, every frame in flight", problems)
    radio.complete(batch, lost=set(batch.sns[:2]))
    handshake = await radio.accepted(batch)
    await wait_for(env, lambda: returned(env, refill[2:]), 4000, "record of the acknowledged frame")
    change = max(handshake, env.model.frames[refill[2].cookie].returned_cycle)
    await tim_after(env, change, [40], "station 40 asleep with two retries", problems)
    change = await commit(40, sleep=False)
    await tim_after(env, change, [40], "station 40 awake with two retries", problems)
    await serve(env, radio, BE, refill, 20000)

    # Delete flushes the backlog of a sleeping station
    await env.delete_station(500)
    await env.wait_delete(500)
    await tim_after(env, env.cycle, [500], "station 500 deleted", problems)
    change = await commit(500, enable=True)
    await tim_after(env, change, [500], "station 500 enabled asleep", problems)
    env.send(500, 0, 300)
    await env.ingress_idle()
    await tim_after(env, env.ingress_cycles[-1], [500], "station 500 refilled", problems)

    # Wake everyone and drain
    for sta, _ in SLEEPERS:
        await commit(sta, sleep=False)
    await env.start_radios(acs=(BE, VO), txop=(60000, 60000))
    await env.drain(limit=60000)
    await tim_after(env, env.cycle, [sta for sta, _ in SLEEPERS], "drained", problems)
    await env.check_quiescent()
    assert not problems, "; ".join(problems)


# ============================================================================
# Refused register accesses
# ============================================================================

PLAIN = [
    regs.CTRL, regs.NUM_STA, regs.TICK_DIV, regs.HEADROOM, *regs.OVERHEAD, regs.IRQ_ENABLE,
    regs.AC_TXOP, regs.AC_QUANTUM, regs.AC_LIFETIME, regs.AC_RETRY, regs.AC_ALPHA,
    regs.STA_CFG, regs.STA_BYTES, regs.STA_MPDUS, regs.STA_WIN, regs.STA_TWT_START,
    regs.STA_TWT_DUR, regs.STA_TWT_INT,
]
COUNTERS = [regs.CNT_ENQ_LO, regs.CNT_ENQ_HI, regs.CNT_DROP_LO, regs.CNT_DROP_HI,
            regs.CNT_AIR_LO, regs.CNT_AIR_HI]
STABLE_RO = [regs.ID, regs.VERSION, regs.STATUS, regs.FREE_BLOCKS] + COUNTERS
TIM_SAMPLES = [regs.tim_address(0, 0), regs.tim_address(1, 5), regs.tim_address(2, 31)]
UNMAPPED = [0x038, 0x03C, 0x058, 0x05C, 0x09C, 0x0A0, 0x100, 0x3FC, 0x580, 0x7FC, 0xFFC]
AC_DEFAULTS = [64000, 4000, 0, 7, 0]
AC_STAGING = [regs.AC_TXOP, regs.AC_QUANTUM, regs.AC_LIFETIME, regs.AC_RETRY, regs.AC_ALPHA]

GOOD_STA    = 10
SPARE_STA   = 11
SWEEP_STA   = 5
DELETE_STA  = 12
SECOND_STA  = 13
LIMITED_STA = 200


class Port:
    """APB accesses driven by hand, so that every answer is seen rather than raised."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.problems = []
        self.count = 0

    async def access(self, address, value=None, strb=0xF):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_paddr.value = address
        dut.apb_pwrite.value = int(value is not None)
        dut.apb_pwdata.value = 0 if value is None else value & 0xFFFFFFFF
        dut.apb_pstrb.value = 0 if value is None else strb
        dut.apb_pprot.value = 0
        await RisingEdge(dut.clk)
        dut.apb_penable.value = 1
        await FallingEdge(dut.clk)
        ready = int(dut.apb_pready.value)
        error = int(dut.apb_pslverr.value)
        data = dut.apb_prdata.value
        cycle = self.env.cycle
        await RisingEdge(dut.clk)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        dut.apb_pstrb.value = 0

        # Leave a free edge for the master's next setup phase
        await FallingEdge(dut.clk)
        self.count += 1
        if not ready:
            self.problems.append(f"access to {address:#05x} not answered in its access phase")
        return bool(error), (int(data) if data.is_resolvable else None), cycle

    async def refused(self, what, address, value=None, strb=0xF):
        error, _, cycle = await self.access(address, value, strb)
        if not error:
            kind = "read" if value is None else f"write {value:#x} strobe {strb:#06b}"
            self.problems.append(f"{what}: {kind} at {address:#05x} not refused")
        return cycle


async def read_all(env, addresses):
    return {address: await env.read(address) for address in addresses}


def differences(before, after):
    return [f"{address:#05x} {before[address]:#x} -> {after[address]:#x}"
            for address in before if before[address] != after[address]]


async def stage_station(env, cfg):
    words = {
        regs.STA_CFG:       regs.sta_cfg_word(cfg),
        regs.STA_BYTES:     cfg.max_bytes,
        regs.STA_MPDUS:     cfg.max_mpdus,
        regs.STA_WIN:       regs.win_word(cfg),
        regs.STA_TWT_START: cfg.twt_start,
        regs.STA_TWT_DUR:   cfg.twt_duration,
        regs.STA_TWT_INT:   cfg.twt_interval,
    }
    for address, value in words.items():
        await env.write(address, value)
        env.staged[address] = value


async def stage_ac(env, values):
    for address, value in zip(AC_STAGING, values):
        await env.write(address, value & 0xFFFFFFFF if address != regs.AC_ALPHA else value & 0xF)


async def load_ac(env, ac):
    await env.write(regs.AC_CMD, ac | regs.AC_LOAD)
    return [await env.read(address) for address in AC_STAGING]


async def refused_sweep_accesses(env, port):
    """Command writes and counter and TIM reads before INIT_DONE."""
    await stage_station(env, station())
    await stage_ac(env, [1234, 567, 3, 4, -2])
    await port.refused("STA_CMD COMMIT in the sweep", regs.STA_CMD,
                       SWEEP_STA | regs.STA_COMMIT)
    await port.refused("STA_CMD DELETE in the sweep", regs.STA_CMD, 6 | regs.STA_DELETE)
    await port.refused("AC_CMD COMMIT in the sweep", regs.AC_CMD, 1 | regs.AC_COMMIT)
    await port.refused("AC_CMD LOAD in the sweep", regs.AC_CMD, 1 | regs.AC_LOAD)
    await port.refused("CNT_CMD SNAPSHOT in the sweep", regs.CNT_CMD, 1 | regs.CNT_SNAPSHOT)
    await port.refused("CNT_CMD CLEAR in the sweep", regs.CNT_CMD, 1 | regs.CNT_CLEAR)
    for address in COUNTERS + TIM_SAMPLES:
        await port.refused("counter or TIM read in the sweep", address)
    staged = [await env.read(address) for address in AC_STAGING]
    if staged != [1234, 567, 3, 4, 0xE]:
        port.problems.append(f"AC staging {staged} after a refused LOAD in the sweep")
    status = await env.read(regs.STATUS)
    assert not status & regs.STATUS_INIT_DONE, "sweep ended before the refused accesses"


async def refused_addresses(env, port):
    """Unmapped, misaligned, read-only and partial-strobe accesses change no register."""
    error, value, _ = await port.access(regs.ID)
    assert not error and value == regs.ID_VALUE, f"hand-driven read of ID: {error}, {value}"
    error, _, _ = await port.access(regs.HEADROOM, await env.read(regs.HEADROOM))
    assert not error, "hand-driven write of HEADROOM refused"
    before = await read_all(env, PLAIN + STABLE_RO + TIM_SAMPLES)
    flip = {address: before[address] ^ 0x01010101 for address in PLAIN}
    commands = {
        regs.STA_CMD: SPARE_STA | regs.STA_COMMIT,
        regs.AC_CMD:  2 | regs.AC_COMMIT,
        regs.CNT_CMD: GOOD_STA | BE << 10 | regs.CNT_CLEAR,
    }

    for address in UNMAPPED:
        await port.refused("unmapped address", address, 0xFFFFFFFF)
        await port.refused("unmapped address", address)
    for address in PLAIN + list(commands):
        value = flip.get(address, commands.get(address))
        for alias in (address | 0x800, address | 0xC00):
            await port.refused("unmapped alias", alias, value)

    for address in (regs.CTRL, regs.HEADROOM, regs.STA_MPDUS, regs.IRQ_ENABLE, *commands):
        value = flip.get(address, commands.get(address))
        for offset in (1, 2, 3):
            await port.refused("misaligned", address + offset, value)
            await port.refused("misaligned", address + offset)
    await port.refused("misaligned", regs.CNT_CMD + 2,
                       UNUSED_STA | BE << 10 | regs.CNT_SNAPSHOT)

    for address in STABLE_RO + TIM_SAMPLES:
        await port.refused("read-only", address, ~before[address])
    now = await env.read(regs.NOW_US)
    await port.refused("read-only", regs.NOW_US, 0x7FFFFF00)
    later = await env.read(regs.NOW_US)
    if not now <= later <= now + 4:
        port.problems.append(f"NOW_US {now} then {later} around a refused write")

    for address in (regs.CTRL, regs.NUM_STA, regs.HEADROOM, regs.AC_TXOP, regs.STA_MPDUS):
        for strb in (0b0000, 0b0001, 0b0111, 0b1110, 0b1000):
            await port.refused("partial strobe", address, flip[address], strb)
    for strb in (0b0111, 0b0101):
        await port.refused("partial strobe", regs.STA_CMD, commands[regs.STA_CMD], strb)
        await port.refused("partial strobe", regs.CNT_CMD, commands[regs.CNT_CMD], strb)
    for strb in (0b0011, 0b0111, 0b0010):
        await port.refused("partial strobe", regs.AC_CMD, commands[regs.AC_CMD], strb)
    await port.refused("partial strobe", regs.CNT_CMD,
                       UNUSED_STA | BE << 10 | regs.CNT_SNAPSHOT, 0b0111)

    after = await read_all(env, PLAIN + STABLE_RO + TIM_SAMPLES)
    changed = differences(before, after)
    if changed:
        port.problems.append(f"registers changed by refused accesses: {', '.join(changed)}")
        for address in PLAIN:
            if before[address] != after[address]:
                await env.write(address, before[address])
    for address in commands:
        value = await env.read(address)
        if value:
            port.problems.append(f"command register {address:#05x} reads {value:#x}")


async def refused_values(env, port):
    """Out-of-range settings and refused commits leave the values in force."""
    for value in (0, 1025):
        await port.refused("NUM_STA out of range", regs.NUM_STA, value)
    await port.refused("TICK_DIV 0", regs.TICK_DIV, 0)
    seen = [await env.read(regs.NUM_STA), await env.read(regs.TICK_DIV)]
    if seen != [LIMITED_STA, 480]:
        port.problems.append(f"NUM_STA and TICK_DIV {seen} after refused writes")

    # AC commits with a zero TXOP limit, quantum or retry limit
    for values in ([0, 2000, 9, 5, -1], [30000, 0, 9, 5, -1], [30000, 2000, 9, 0, -1]):
        await stage_ac(env, values)
        await port.refused(f"AC commit of {values}", regs.AC_CMD, 2 | regs.AC_COMMIT)
    loaded = await load_ac(env, 2)
    if loaded != AC_DEFAULTS:
        port.problems.append(f"AC 2 values {loaded} after refused commits")

    # Station commits, each with one bad field among changed ones
    changed = station(sleep=True, radios=0b010, weight=3, max_mpdus=7)
    bad = [
        ("weight 0",             dict(weight=0)),
        ("MPDU limit 0",         dict(max_mpdus=0)),
        ("MPDU limit 1,025",     dict(max_mpdus=1025)),
        ("window code 3",        dict(win=(2,) * 7 + (3,))),
        ("TWT interval 50 < 100", dict(twt_duration=100, twt_interval=50)),
    ]
    for what, values in bad:
        for sta in (GOOD_STA, SPARE_STA):
            await stage_station(env, replace(changed, **values))
            await port.refused(f"station {sta} commit with {what}", regs.STA_CMD,
                               sta | regs.STA_COMMIT)
    await stage_station(env, station())
    for sta in (LIMITED_STA, LIMITED_STA + 1, 1023):
        await port.refused(f"station {sta} commit at or above NUM_STA {LIMITED_STA}",
                           regs.STA_CMD, sta | regs.STA_COMMIT)


async def refused_deletes(env, port):
    """Enable during a delete and a second delete while one runs."""
    radio = env.radios[0]
    cfg = station(max_mpdus=8)
    await env.configure_station(DELETE_STA, cfg)
    await env.configure_station(SECOND_STA, cfg)
    await env.set_rates(DELETE_STA, RATE)
    await env.set_rates(SECOND_STA, RATE)
    frames = [env.send(DELETE_STA, 0, 300) for _ in range(4)]
    await env.ingress_idle()
    await env.cycles(80)
    _, beats, batch = await radio.request_batch(BE, 60000)
    assert batch is not None and batch.sta == DELETE_STA, \
        f"no batch for station {DELETE_STA}, reason {reason(beats)}"

    await env.delete_station(DELETE_STA)
    await stage_station(env, cfg)
    await port.refused("enable during the delete", regs.STA_CMD, DELETE_STA | regs.STA_COMMIT)
    await port.refused("second delete", regs.STA_CMD, SECOND_STA | regs.STA_DELETE)
    await port.refused("repeated delete", regs.STA_CMD, DELETE_STA | regs.STA_DELETE)
    status = await env.read(regs.STATUS)
    assert status & regs.STATUS_DEL_BUSY, "delete finished with its batch in flight"

    radio.complete(batch, lost={batch.sns[1]})
    await env.wait_delete(DELETE_STA)
    return frames


@cocotb.test()
async def apb_errors_no_side_effect(dut):
    """Every refused access answers PSLVERR and leaves registers and behaviour unchanged."""
    env = await start_env(dut, watchdog_cycles=150000, reset=False)
    await env.reset(wait_init=False)
    quiet_radios(env)
    port = Port(env)
    await refused_sweep_accesses(env, port)
    await env.wait_init()
    await env.enable(True)
    loaded = await load_ac(env, 1)
    if loaded != AC_DEFAULTS:
        port.problems.append(f"AC 1 values {loaded} after a commit refused in the sweep")

    # Counters of a served station, kept in the snapshot registers
    await env.set_num_sta(LIMITED_STA)
    await env.configure_station(GOOD_STA, station(weight=2, max_mpdus=3))
    await env.set_rates(GOOD_STA, RATE)
    first = [env.send(GOOD_STA, 0, 300) for _ in range(3)]
    await env.ingress_idle()
    await serve(env, env.radios[0], BE, first, 20000)
    await env.cycles(64)
    kept = await env.snapshot(GOOD_STA, BE)
    if kept != env.model.counter_expected(GOOD_STA, BE):
        port.problems.append(f"station {GOOD_STA} counters {kept}, expected"
                             f" {env.model.counter_expected(GOOD_STA, BE)}")
    await stage_station(env, station())
    await stage_ac(env, [30000, 2000, 9, 5, -1])

    await refused_addresses(env, port)
    loaded = await load_ac(env, 2)
    if loaded != AC_DEFAULTS:
        port.problems.append(f"AC 2 values {loaded} after refused AC_CMD accesses")
    for ac in range(N_AC):
        seen = await env.snapshot(GOOD_STA, ac)
        if seen != env.model.counter_expected(GOOD_STA, ac):
            port.problems.append(f"station {GOOD_STA} AC {ac} counters {seen} after refused"
                                 f" CNT_CMD accesses, expected"
                                 f" {env.model.counter_expected(GOOD_STA, ac)}")

    await refused_values(env, port)

    # Effects: disabled stations stay disabled, station 10 keeps its entry
    await env.set_num_sta(1024)
    await env.cycles(STA_SETTLE + APB_SLACK + 4)
    invalid = [env.send(sta, 0, 300) for sta in (SWEEP_STA, SPARE_STA, LIMITED_STA,
                                                  LIMITED_STA + 1, 1023)]
    second = [env.send(GOOD_STA, 0, 300) for _ in range(6)]
    await env.ingress_idle()
    await env.cycles(80)
    _, beats, batch = await env.radios[0].request_batch(BE, 60000)
    assert batch is not None and batch.sta == GOOD_STA, \
        f"station {GOOD_STA} not served on radio 0 after refused commits, reason {reason(beats)}"
    if len(batch.frames) != 3:
        port.problems.append(f"station {GOOD_STA} batch of {len(batch.frames)} MPDUs after"
                             f" refused commits, its limit is 3")
    env.radios[0].complete(batch, lost=set())
    _, beats, other = await env.radios[1].request(BE, 60000)
    if other is not None or reason(beats) != NO_STATION:
        port.problems.append(f"radio 1 request got {other.sta if other else reason(beats)},"
                             f" station {GOOD_STA} is on radio 0 only")
    await serve(env, env.radios[0], BE, second, 20000)

    # Deletes
    deleted = await refused_deletes(env, port)
    await env.cycles(STA_SETTLE + APB_SLACK + 4)
    late = env.send(DELETE_STA, 0, 300)
    kept_on = [env.send(SECOND_STA, 0, 300) for _ in range(4)]
    await env.ingress_idle()
    await serve(env, env.radios[0], BE, kept_on, 20000)

    await env.drain(limit=40000)
    await env.check_quiescent()
    for desc in invalid + [late]:
        if status_of(env, desc) != INVALID:
            port.problems.append(f"descriptor for station {desc.sta} returned"
                                 f" {STATUS_NAME[status_of(env, desc)]}, expected INVALID")
    if statuses(env, kept_on) != Counter(OK=len(kept_on)):
        port.problems.append(f"station {SECOND_STA} after a refused delete:"
                             f" {dict(statuses(env, kept_on))}")
    env.report("refused accesses", [
        ("accesses driven by hand", port.count),
        ("problems", len(port.problems)),
        (f"station {DELETE_STA} frames", dict(statuses(env, deleted))),
    ])
    assert not port.problems, "; ".join(port.problems)
