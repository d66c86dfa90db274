# ============================================================================
# test_top_close_hold.py  Station held by the lane's previous batch
# ============================================================================

import math
from collections import Counter
from dataclasses import dataclass, replace

import cocotb
from cocotb.triggers import ClockCycles, Timer

from model.aud_model import RELEASING, RETURNED
from model.records import AC_TIDS, BE, BK, DATA, EAPOL, MGMT, N_RADIO, NO_STATION, \
    REASON_NAME, VI, VO
from tb.env import CLOCK_NS, start_env
from tb.service import announce, settle_bound, station

# One testlist entry per load selects its test with +close=<load>
SELECTED = cocotb.plusargs.get("close")

# Cycles from a batch's last MPDU beat to the close of its station (section
# 7.4). A request later than that plus the settle bound must not get
# NO_STATION. The loads send completions and commits during the wait, which
# section 7.4 leaves without a fixed bound, so this check is stricter than the
# specification there and a failure is a figure to report, not a fault.
CLOSE_BOUND = 359

# ============================================================================
# Settings common to every load
# ============================================================================

TICK_DIV      = 2       # 1 TU = 2,048 cycles, so that lifetimes run out within the run
LIFETIMES     = {BK: 2, VI: 3}
UNAGED_TIDS   = AC_TIDS[BE] + AC_TIDS[VO]
RADIO         = 0
AC            = BE
TIDS          = AC_TIDS[BE]
LEVEL         = 96      # frames kept queued on each TID of the measured station
LENGTHS       = (100, 400)
MPDU_LIMIT    = 32
WINDOW_CODE   = 1       # 256
WEIGHT        = 4
RATE_CODE     = 65535
TXOP          = 64000
LOSS          = 0.1
COMPLETION    = (0, 40)  # cycles from the last beat to the completion
SWEEP_OFFSET  = 7       # largest wait before the first request of a sweep
OTHER_LENGTHS = (40, 1500)
LOSSLESS      = 0.05
OTHER_RATES   = (2000, 20000)
SLEEP_SHARE   = 0.25    # commits that toggle sleep, the rest change limits and mask
DRAIN_IDLE    = 128     # cycles a radio waits after an empty answer in the drain
VISIBLE       = 64      # ingress handshake until a frame is seen by the scheduler

# The specification bounds no completion walk, so a TID counts as servable
# only this long after its completion's handshake and its batch's last record.
WALK_BASE     = 64
WALK_PER_MPDU = 4


@dataclass(frozen=True)
class Load:
    num_sta: int
    sta: int
    enabled: int          # other stations enabled
    busy: int             # of them with host traffic
    request_gap: tuple    # cycles between requests of radios 1 and 2
    held: int             # descriptors the host keeps in the block at most
    burst: int
    period: int           # cycles between host bursts
    commit_gap: tuple     # cycles between station commits
    measured: int         # measured batches of radio 0
    reasons: tuple
    idle_gap: int = 1     # cycles radios 1 and 2 wait after an empty answer
    fill: int = None      # descriptors held before the run, held when None
    aged: int = None      # busy stations with BK and VI traffic, all when None


LOADS = {
    "light": Load(
        num_sta=1024, sta=517, enabled=32, busy=32, request_gap=(200, 600), held=2000, burst=4,
        period=64, commit_gap=(2000, 4000), measured=400,
        reasons=("light load: 32 other stations, radios 1 and 2 wait 200 to 600 cycles between"
                 " requests, a commit every 2,000 to 4,000 cycles, so that the figure shows the"
                 " hold while the scheduler is mostly idle",)),
    "heavy": Load(
        num_sta=1024, sta=777, enabled=1023, busy=640, request_gap=(0, 0), held=16000,
        burst=16, period=32, commit_gap=(100, 300), measured=300, idle_gap=200, fill=8000,
        aged=32,
        reasons=("heavy load: 1,023 other stations enabled and 640 of them with traffic, the"
                 " host offering up to the ingress limit of one descriptor per two cycles while"
                 " fewer than the held limit are queued, radios 1 and 2 asking again at once"
                 " after each batch, a commit every 100 to 300 cycles, so that the close"
                 " competes with queue, open, completion, commit and aging events",
                 "BK and VI traffic on 32 of the busy stations only, the rest on BE and VO:"
                 " an aging pass opens every queue that holds an expired frame, so expired"
                 " frames on every station would make the pass long enough for them to fill"
                 " the held limit and stop the host",
                 "radios 1 and 2 wait 200 cycles after an empty answer: three radios take"
                 " frames faster than the ingress limit brings them, so their rings run empty,"
                 " and the model judges every NO_STATION answer against every queue, which is"
                 " slow at 640 stations",
                 "8,000 descriptors queued before the run and at most 16,000 held, 300"
                 " measured batches, to keep the run near three minutes")),
    "sta64": Load(
        num_sta=64, sta=40, enabled=63, busy=63, request_gap=(0, 0), held=6000, burst=16,
        period=32, commit_gap=(100, 300), measured=400,
        reasons=("64 stations: NUM_STA 64 and every other station with traffic, otherwise as"
                 " the heavy load, so that the settle bound is 320 cycles instead of 4,160 and"
                 " the check against the close bound plus the settle bound is tight",)),
}


def close_test(name):
    return cocotb.test(skip=SELECTED not in (None, name))


def percentile(values, share):
    ordered = sorted(values)
    return ordered[max(0, math.ceil(share * len(ordered)) - 1)]


# ============================================================================
# Measured lane
# ============================================================================


class Lane:
    """Radio 0 and its one station, with the time each TID is servable again.

    A TID is taken to be servable again once its last batch's completion
    was accepted, every record that batch owes has left the egress port,
    and the walk allowance has passed, and once it holds a frame the
    scheduler has seen.
    """

    def __init__(self, env, sta):
        self.env = env
        self.sta = sta
        self.radio = env.radios[RADIO]
        self.radio.configure(acs=(AC,), txop=(TXOP, TXOP), loss=LOSS, delay=COMPLETION)
        self.handshakes = {}
        self.last = {tid: None for tid in TIDS}
        self.figures = []        # (largest d or None without NO_STATION, last beat) per batch
        self.answers = []        # (request, last beat, servable since, measured)
        self.spacing = []
        self.other = Counter()
        self.batches = 0
        self.watch = cocotb.start_soon(self._handshakes())

    async def _handshakes(self):
        count = int(self.radio.ba_count.value)
        while True:
            await self.radio.ba_count.value_change
            now = int(self.radio.ba_count.value)
            cycle = self.env.cycle + 1
            while count != now:
                count = (count + 1) % 65536
                self.handshakes[count] = cycle

    def done(self, batch):
        """Cycle by which a batch's completion has been walked, None while unknown."""
        if batch is None:
            return -math.inf
        if batch.ba_index is None:
            return None
        cycle = self.handshakes.get(batch.ba_index % 65536)
        if cycle is None:
            return None
        for frame in batch.frames:
            if frame.state == RELEASING:
                return None
            if frame.state == RETURNED:
                cycle = max(cycle, frame.returned_cycle)
        return cycle + WALK_BASE + WALK_PER_MPDU * len(batch.frames)

    def servable_since(self, tid):
        queue = self.env.model.queue(self.sta, tid)
        if queue.inflight is not None:
            return None
        done = self.done(self.last[tid])
        frames = [frame for frame in queue.order() if not frame.tentative]
        if done is None or not frames:
            return None
        return max(done, min(frame.cycle for frame in frames) + VISIBLE)

    def station_since(self):
        """Earliest cycle from which a TID of the station is servable, None if neither is."""
        cycles = [cycle for cycle in map(self.servable_since, TIDS) if cycle is not None]
        return min(cycles) if cycles else None

    async def ask(self, last_beat, measured):
        """Requests back to back until a batch comes; the largest d of a NO_STATION answer."""
        radio = self.radio
        largest = None
        previous = None
        while True:
            request_cycle, beats, batch = await radio.request(AC, TXOP)
            if previous is not None:
                self.spacing.append(request_cycle - previous)
            previous = request_cycle
            if batch is not None:
                return request_cycle, beats, batch, largest
            code = beats[0][0] >> 15 & 7
            if code != NO_STATION:
                self.other[REASON_NAME[code]] += 1
                continue
            self.answers.append((request_cycle, last_beat, self.station_since(), measured))
            if last_beat is not None:
                largest = request_cycle - last_beat

    async def wait_servable(self):
        """Until both TIDs are servable again, polled every 8 cycles."""
        while True:
            cycles = [self.servable_since(tid) for tid in TIDS]
            if None not in cycles and max(cycles) <= self.env.cycle:
                return
            await Timer(CLOCK_NS * 8, unit="ns")

    async def run(self, count):
        env = self.env
        radio = self.radio
        last_beat = None
        measured = False
        while len(self.figures) < count:
            if measured:
                await ClockCycles(env.dut.clk, env.rng.randint(0, SWEEP_OFFSET) + 1)
            else:
                await self.wait_servable()
            request_cycle, beats, batch, largest = await self.ask(last_beat, measured)
            if measured:
                self.figures.append((largest, last_beat))
                if len(self.figures) % 50 == 0:
                    env.log.info("%d measured batches by cycle %d", len(self.figures), env.cycle)
            assert batch.sta == self.sta, f"radio {RADIO} took station {batch.sta}"
            self.batches += 1

            # Measured when the other TID was servable before this batch took the station
            other = TIDS[1 - TIDS.index(batch.tid)]
            since = self.servable_since(other)
            measured = since is not None and since <= request_cycle
            self.last[batch.tid] = batch
            last_beat = beats[-1][1]
            radio.pending += 1
            radio.outstanding.append(batch)
            radio.tasks.append(cocotb.start_soon(radio._complete_later(batch)))

    def late(self, bound, settle):
        """NO_STATION answers after the close bound plus the settle bound."""
        late = []
        for request_cycle, last_beat, since, measured in self.answers:
            if since is None:
                continue
            start = since if last_beat is None else max(last_beat + bound, since)
            if request_cycle > start + settle:
                late.append((request_cycle, None if last_beat is None
                             else request_cycle - last_beat, measured))
        return late


# ============================================================================
# Load on the other radios
# ============================================================================


class Traffic:
    """Host traffic, station commits and the measured station's queues."""

    def __init__(self, env, load, others, busy):
        self.env = env
        self.load = load
        self.others = others
        self.busy = busy
        self.aged = set(busy if load.aged is None else busy[:load.aged])
        self.commits = Counter()
        self.sent = 0
        self.running = False

    def top_up(self):
        env = self.env
        for tid in TIDS:
            queue = env.model.queue(self.load.sta, tid)
            for _ in range(LEVEL - len(queue.fresh) - len(queue.retries)):
                env.send(self.load.sta, tid, env.rng.randint(*LENGTHS))

    def burst(self, size):
        env = self.env
        rng = env.rng
        for _ in range(size):
            cls = DATA if rng.random() >= LOSSLESS else rng.choice((MGMT, EAPOL))
            sta = rng.choice(self.busy)
            tid = rng.randrange(8) if sta in self.aged else rng.choice(UNAGED_TIDS)
            env.send(sta, tid, rng.randint(*OTHER_LENGTHS), cls)
            self.sent += 1

    async def host(self):
        env = self.env
        load = self.load
        while True:
            self.top_up()
            if env.model.held_count() < load.held and env.ing.count() < load.burst:
                self.burst(load.burst)
            await Timer(CLOCK_NS * load.period, unit="ns")

    async def fill(self):
        env = self.env
        goal = self.load.held if self.load.fill is None else self.load.fill
        while env.model.held_count() < goal:
            self.top_up()
            self.burst(min(256, goal - env.model.held_count()))
            await env.ingress_idle()

    async def control(self):
        env = self.env
        rng = env.rng
        while self.running:
            await Timer(CLOCK_NS * rng.randint(*self.load.commit_gap), unit="ns")
            sta = rng.choice(self.others)
            cfg = env.model.station(sta).now
            if rng.random() < SLEEP_SHARE:
                self.commits["sleep" if not cfg.sleep else "wake"] += 1
                await env.configure_station(sta, replace(cfg, sleep=not cfg.sleep))
            else:
                self.commits["limits"] += 1
                await env.configure_station(sta, replace(
                    cfg, radios=rng.randint(1, 3) << 1, weight=rng.randint(1, 4),
                    max_mpdus=rng.randint(8, 64), win=tuple(rng.randrange(3) for _ in range(8))))

    def start(self):
        self.running = True
        self.feeding = cocotb.start_soon(self.host())
        self.committing = cocotb.start_soon(self.control())

    async def stop(self):
        """End the host at once and the commits after the one under way."""
        self.feeding.cancel()
        self.running = False
        await self.committing


# ============================================================================
# Test
# ============================================================================


async def close_hold(dut, name):
    load = LOADS[name]
    env = await start_env(dut, watchdog_cycles=4000000)
    rng = env.rng
    settle = settle_bound(load.num_sta)
    announce(env, f"close_hold_{name}", [
        f"NUM_STA {load.num_sta}, settle bound {settle} cycles; measured station {load.sta}"
        f" on radio {RADIO} only, the one station of ring ({RADIO}, BE)",
        f"TICK_DIV {TICK_DIV} with LIFETIME 2 on BK and 3 on VI, so that the aging sweep"
        f" releases and marks frames during the run; BE has no lifetime, so no head frame of"
        f" the measured station is withheld",
        f"measured station: TIDs 0 and 3 kept at {LEVEL} frames of {LENGTHS[0]} to"
        f" {LENGTHS[1]} bytes, MPDU limit {MPDU_LIMIT}, window 256, weight {WEIGHT}, rate"
        f" code {RATE_CODE}, so that each TID is always backlogged and its batches end at the"
        f" MPDU limit",
        f"completions on every radio {COMPLETION[0]} to {COMPLETION[1]} cycles after the"
        f" batch's last beat with {LOSS:.0%} of the MPDUs lost; egress, MPDU and BlockAckReq"
        f" ports always ready, because the bound's conditions are not given yet",
        f"a batch is measured when its other TID was servable before its request; radio 0 then"
        f" asks again 1 to {SWEEP_OFFSET + 1} cycles after the last beat and back to back"
        f" until a batch comes, and otherwise waits until both TIDs are servable",
        f"a TID is servable {WALK_BASE} + {WALK_PER_MPDU} x MPDUs cycles after the later of"
        f" its completion's handshake and the last record of its batch",
        f"{load.measured} measured batches"] + list(load.reasons))

    # Registers, stations and rates
    await env.set_num_sta(load.num_sta)
    await env.set_tick_div(TICK_DIV)
    for ac, lifetime in LIFETIMES.items():
        await env.configure_ac(ac, lifetime=lifetime)
    await env.configure_station(load.sta, station(
        radios=1 << RADIO, weight=WEIGHT, max_mpdus=MPDU_LIMIT, max_bytes=1 << 20,
        win=(WINDOW_CODE,) * 8))
    await env.set_rate(RADIO, load.sta, RATE_CODE)
    others = [sta for sta in range(load.num_sta) if sta != load.sta][:load.enabled]
    for sta in others:
        await env.configure_station(sta, station(
            radios=rng.randint(1, 3) << 1, weight=rng.randint(1, 4),
            max_mpdus=rng.randint(8, 64), max_bytes=rng.randint(20000, 400000),
            win=tuple(rng.randrange(3) for _ in range(8))))
        for radio in range(1, N_RADIO):
            await env.set_rate(radio, sta, rng.randint(*OTHER_RATES))
    await env.rate_source.wait()
    await env.cycles(80)
    env.log.info("%d stations enabled by cycle %d", len(others) + 1, env.cycle)

    busy = rng.sample(others, load.busy)
    traffic = Traffic(env, load, others, busy)
    await traffic.fill()
    await env.cycles(VISIBLE + 16)
    env.log.info("%d descriptors held at cycle %d", env.model.held_count(), env.cycle)

    # Measured run
    lane = Lane(env, load.sta)
    for radio in env.radios[1:]:
        radio.configure(acs=(0, 1, 2, 3), txop=(2000, TXOP), gap=load.request_gap, loss=LOSS,
                        delay=COMPLETION, idle_gap=load.idle_gap)
        radio.start()
    traffic.start()
    start = env.cycle
    await lane.run(load.measured)
    cycles = env.cycle - start
    await traffic.stop()

    # Drain, every descriptor back once
    for sta in others:
        cfg = env.model.station(sta).now
        if cfg.sleep:
            await env.configure_station(sta, replace(cfg, sleep=False))
    for radio in env.radios:
        radio.configure(acs=(AC,) if radio.index == RADIO else (0, 1, 2, 3), txop=(TXOP, TXOP),
                        gap=(0, 0), loss=0.0, delay=COMPLETION, idle_gap=DRAIN_IDLE)
        radio.start()
    await env.drain(limit=1000000)
    await env.check_quiescent(counters=False)

    # Figures
    held = [figure for figure, _ in lane.figures if figure is not None]
    longest = sorted(((figure, beat) for figure, beat in lane.figures if figure is not None),
                     reverse=True)[:5]
    spacing = sorted(lane.spacing)
    rows = [
        ("cycles measured",                   cycles),
        ("radio 0 batches",                   lane.batches),
        ("measured batches",                  len(lane.figures)),
        ("measured with a NO_STATION answer", len(held)),
        ("measured, batch at first request",  len(lane.figures) - len(held)),
        ("NO_STATION answers of radio 0",     len(lane.answers)),
        ("other empty answers of radio 0",    dict(lane.other)),
        ("request spacing in a sweep",        f"median {spacing[len(spacing) // 2]}, max"
                                              f" {spacing[-1]}" if spacing else "none"),
        ("radio 1 and 2 batches",             sum(len(radio.batches) for radio in env.radios[1:])),
        ("radio 1 and 2 empty answers",       dict(sum((radio.empty for radio in env.radios[1:]),
                                                       Counter()))),
        ("descriptors sent to other stations", traffic.sent),
        ("station commits",                   dict(traffic.commits)),
    ]
    if held:
        rows += [("largest d with NO_STATION, max",  max(held)),
                 ("largest d with NO_STATION, 99th", percentile(held, 0.99)),
                 ("largest d with NO_STATION, median", percentile(held, 0.5)),
                 ("five largest (d, last beat cycle)", longest)]
    env.report(f"close hold, {name} load", rows)
    figure = (f"max {max(held)}, 99th percentile {percentile(held, 0.99)} cycles over"
              f" {len(held)} batches" if held else "no NO_STATION answer")
    line = (f"close hold {name}: largest d with NO_STATION {figure}, {len(lane.figures)}"
            f" measured batches, NUM_STA {load.num_sta}, settle bound {settle}")
    print(f"SUMMARY {line}", flush=True)
    env.log.info("SUMMARY %s", line)

    # Bound, checked last
    assert CLOSE_BOUND is not None, f"no bound given: {line}"
    late = lane.late(CLOSE_BOUND, settle)
    assert not late, (f"{len(late)} NO_STATION answers later than the close bound {CLOSE_BOUND}"
                      f" plus the settle bound {settle} (request, d, measured): {late[:8]};"
                      f" {line}")


@close_test("light")
async def close_hold_light(dut):
    """Hold of the measured station by radio 0's previous batch, scheduler mostly idle."""
    await close_hold(dut, "light")


@close_test("heavy")
async def close_hold_heavy(dut):
    """The same with 1,024 stations and the scheduler loaded on every side."""
    await close_hold(dut, "heavy")


@close_test("sta64")
async def close_hold_sta64(dut):
    """The same with NUM_STA 64, where the settle bound is 320 cycles."""
    await close_hold(dut, "sta64")


