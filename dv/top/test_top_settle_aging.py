# ============================================================================
# test_top_settle_aging.py  Settle bound during waves of withheld heads
# ============================================================================

import math
from dataclasses import dataclass, field, replace

import cocotb
from cocotb.triggers import Lock, RisingEdge

from model.aud_model import LEAD_US, RETURNED
from model.records import AC_TIDS, BE, BK, EXPIRED, MGMT, NO_STATION, REASON_NAME, VI, VO
from tb import regs
from tb.env import start_env
from tb.service import announce, now_us, station, wait_until_us

# One testlist entry per row selects its settings with +settle=<NUM_STA>
SELECTED = cocotb.plusargs.get("settle")

# ============================================================================
# Interface figures
# ============================================================================

SETTLE_BASE = 64      # settle bound, fixed part
SETTLE_PER  = 4       # settle bound, cycles per station
VISIBLE     = 64      # admitted frame visible to the scheduler
PRESENTED   = 8       # linked at the head of an empty list until presented
COMMIT      = 16      # station commit until used by a request
TU_US       = 1024
SWEEP_READ  = 16      # aging pass, cycles per station read
SWEEP_OPEN  = 64      # aging pass, cycles per queue opened
SWEEP_FRAME = 2       # aging pass, cycles per frame read
TXOP        = 64000

# ============================================================================
# Stimulus
# ============================================================================

ACS         = (BK, BE, VI, VO)
LENGTH      = 100
RATE_TOP    = 65535
PROBES      = 16      # probe stations at the top of the station range
POLLS       = 16      # polls per bound
GIVE_UP     = 40      # bounds after which a probe is written off
SLEEP_FILL  = 8       # management frames added to the sleeper at a time


@dataclass(frozen=True)
class Row:
    num_sta: int
    tick_div: int
    waves: tuple
    reasons: tuple


ROWS = {
    "1024": Row(1024, 352, ("time",), (
        "NUM_STA 1,024: 1,008 stations hold one 100-byte data frame on each of their eight"
        " TIDs, 8,064 head frames, all admitted in one time unit on radio 0",
        "TICK_DIV 352: the lead of 64 us is 22,528 cycles, more than one aging pass with no"
        " queue opened (16,384) plus the settle bound (4,160), so every head of the wave is"
        " marked withheld in one pass before it expires; 352 is the smallest multiple of 32"
        " that leaves 1,984 cycles to spare, and keeps the wait from admission to the wave"
        " near 345,000 cycles",
        "LIFETIME 1 on every AC, so the heads become withheld 1,984 us into the time unit"
        " after the one of their admission",
        "one wave, because the wait of about one time unit before it sets the run time",
    )),
    "64": Row(64, 24, ("time", "commit_withheld", "commit_expired") * 2, (
        "NUM_STA 64: 48 stations hold one 100-byte data frame on each of their eight TIDs,"
        " 384 head frames, all admitted in one time unit on radio 0",
        "TICK_DIV 24: the lead of 64 us is 1,536 cycles, more than one aging pass with no"
        " queue opened (1,024) plus the settle bound (320), with 192 to spare",
        "six waves: heads that reach LIFETIME 1 with time, a commit of LIFETIME 1 on every AC"
        " 2 us after the heads would be withheld by it (withheld, not yet expired), and a"
        " commit 64 us after the heads would have expired, each twice",
    )),
}

COMMON_REASONS = (
    "twelve probe stations on radio 1, three per AC, take turns to get one management frame"
    " on an empty queue (the ring of radio 1 and that AC holds no other station); the radio"
    " asks every 1/16 of the bound from the enqueue on, and once exactly at 64 + settle"
    " bound + 8 cycles, and every later answer must be a batch",
    "one probe station on radio 2 holds management frames and is put to sleep and woken by"
    " turns: its TIM bit is read every 1/16 of the settle bound and must follow each commit"
    " within the settle bound, a request settle bound + 8 cycles after the sleep commit must"
    " not give it a batch, and requests from the wake commit on must get it from settle"
    " bound + 8 cycles on",
    "the probes run from two enqueue bounds before each wave until every frame of the wave"
    " has been returned",
    "TICK_DIV is 1 between waves, with no data frame held, to reach the end of a time unit"
    " for the next admission",
)


def settle_test(row):
    return cocotb.test(skip=SELECTED not in (None, row))


def settle_bound(num_sta):
    return SETTLE_PER * num_sta + SETTLE_BASE


def reason(beats):
    return beats[0][0] >> 15 & 7


@dataclass
class Probe:
    kind: str
    sta: int
    origin: int
    bound: int
    delay: int = None
    late: list = field(default_factory=list)


@dataclass
class Wave:
    kind: str
    start: int
    frames: list
    end: int = None
    asked: list = field(default_factory=list)


# ============================================================================
# Probes
# ============================================================================

class Probes:
    """Events on otherwise empty rings of radios 1 and 2, each timed at the ports."""

    def __init__(self, env, row):
        self.env = env
        self.row = row
        num_sta = row.num_sta
        self.settle = settle_bound(num_sta)
        self.enqueue_bound = VISIBLE + self.settle + PRESENTED
        self.wake_bound = self.settle + PRESENTED
        first = num_sta - PROBES
        self.rings = {ac: [first + 3 * index + turn for turn in range(3)]
                      for index, ac in enumerate(ACS)}
        self.sleeper = num_sta - 1
        self.sleeper_cfg = station(radios=0b100, weight=15, max_mpdus=1)
        self.probes = []
        self.wrong = []
        self.lock = Lock()
        self.running = False
        self.tasks = []

    async def setup(self):
        env = self.env
        for stations in self.rings.values():
            for sta in stations:
                await env.configure_station(sta, station(radios=0b010, weight=15))
                await env.set_rates(sta, RATE_TOP)
        await env.configure_station(self.sleeper, self.sleeper_cfg)
        await env.set_rates(self.sleeper, RATE_TOP)
        self.top_up()
        await env.ingress_idle()

    def stations(self):
        return [sta for group in self.rings.values() for sta in group] + [self.sleeper]

    def start(self):
        self.running = True
        self.tasks = [cocotb.start_soon(self.enqueue_loop(ac, stations))
                      for ac, stations in self.rings.items()]
        self.tasks.append(cocotb.start_soon(self.sleep_loop()))

    async def stop(self):
        self.running = False
        for task in self.tasks:
            await task
        self.tasks = []

    # ========================================================================
    # Port helpers
    # ========================================================================

    def forget_no_station(self, radio):
        # The test judges every answer of radios 1 and 2 against the bound itself and
        # reports all of them at the end, so the model's later verdict on the same
        # NO_STATION answers is taken out to keep it from stopping the run at the first
        self.env.model.no_station = [entry for entry in self.env.model.no_station
                                     if entry[1] != radio]

    async def access(self, address, write):
        """Cycle of the next completed APB access to an address."""
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            if int(dut.apb_psel.value) and int(dut.apb_penable.value) and \
                    int(dut.apb_pready.value) and int(dut.apb_paddr.value) == address and \
                    int(dut.apb_pwrite.value) == int(write):
                return int(dut.cycle.value)

    async def commit(self, cfg):
        watch = cocotb.start_soon(self.access(regs.STA_CMD, True))
        await self.env.configure_station(self.sleeper, cfg)
        return await watch

    async def tim_bit(self):
        address = regs.tim_address(2, self.sleeper // 32)
        watch = cocotb.start_soon(self.access(address, False))
        value = await self.env.read(address)
        return value >> self.sleeper % 32 & 1, await watch

    async def complete(self, radio, batch):
        env = self.env
        env.radios[radio].complete(batch, lost=set(), measured=math.ceil(batch.estimate()))
        limit = env.cycle + 20000
        while any(env.model.frames[frame.desc.cookie].state != RETURNED
                  for frame in batch.frames):
            assert env.cycle < limit, f"records of the batch of station {batch.sta} not" \
                                      f" returned within 20,000 cycles"
            await env.cycles(8)

    def offsets(self, bound, first=1):
        """Poll times from the event: every 1/16 of the bound, and once exactly at it."""
        step = max(1, bound // POLLS)
        offset = max(step, first)
        while offset < bound:
            yield offset
            offset += step
        offset = bound
        while True:
            yield offset
            offset += step

    async def until(self, cycle):
        wait = cycle - self.env.cycle
        if wait > 0:
            await self.env.wait_cycles(wait)

    # ========================================================================
    # Ring membership by requests
    # ========================================================================

    async def ask(self, radio, ac):
        port = self.env.radios[radio]
        if radio == 1:
            async with self.lock:
                answer = await port.request(ac, TXOP)
        else:
            answer = await port.request(ac, TXOP)
        if radio != 0:
            self.forget_no_station(radio)
        return answer

    async def poll(self, probe, radio, ac, first=1):
        """Requests until the probe station gets a batch, noting each NO_STATION past the bound."""
        for offset in self.offsets(probe.bound, first):
            await self.until(probe.origin + offset)
            request_cycle, beats, batch = await self.ask(radio, ac)
            waited = request_cycle - probe.origin
            if batch is not None:
                if batch.sta == probe.sta:
                    probe.delay = waited
                    return batch
                self.wrong.append(f"radio {radio} AC {ac}: batch for station {batch.sta} at"
                                  f" cycle {request_cycle}, only station {probe.sta} is"
                                  f" backlogged there")
                await self.complete(radio, batch)
                continue
            code = reason(beats)
            if code != NO_STATION:
                self.wrong.append(f"radio {radio} AC {ac}: {REASON_NAME[code]} at cycle"
                                  f" {request_cycle}")
            elif waited >= probe.bound:
                probe.late.append(waited)
            if waited > GIVE_UP * probe.bound:
                return None

    async def enqueue_loop(self, ac, stations):
        env = self.env
        tid = AC_TIDS[ac][0]
        turn = 0
        await env.wait_cycles(env.rng.randrange(self.enqueue_bound) + 1)
        while self.running:
            sta = stations[turn % len(stations)]
            turn += 1
            desc = env.send(sta, tid, LENGTH, MGMT)
            while desc.cookie not in env.model.frames:
                await env.cycles(1)
            probe = Probe(f"enqueue, AC {ac}", sta, env.model.frames[desc.cookie].cycle,
                          self.enqueue_bound)
            self.probes.append(probe)
            batch = await self.poll(probe, 1, ac)
            if batch is None:
                return
            await self.complete(1, batch)
            await env.wait_cycles(env.rng.randrange(self.enqueue_bound // 2) + 1)

    # ========================================================================
    # Sleep and wake
    # ========================================================================

    def top_up(self):
        env = self.env
        if len(env.model.queue(self.sleeper, 0).fresh) < SLEEP_FILL // 2:
            for _ in range(SLEEP_FILL):
                env.send(self.sleeper, 0, LENGTH, MGMT)

    async def watch_tim(self, probe, want):
        for offset in self.offsets(probe.bound):
            await self.until(probe.origin + offset)
            value, cycle = await self.tim_bit()
            waited = cycle - probe.origin
            if value == want:
                probe.delay = waited
                return
            if waited >= probe.bound:
                probe.late.append(waited)
            if waited > GIVE_UP * probe.bound:
                return

    async def asleep_request(self, origin):
        await self.until(origin + self.wake_bound)
        request_cycle, beats, batch = await self.ask(2, BE)
        if batch is not None:
            self.wrong.append(f"batch for station {batch.sta} at cycle {request_cycle},"
                              f" {request_cycle - origin} cycles after the commit that put"
                              f" station {self.sleeper} to sleep")
            await self.complete(2, batch)

    async def rings_cleared(self, wave):
        """Radio 0 asks on every AC once every head of the wave is withheld and settled."""
        await self.until(wave.start + SWEEP_READ * self.row.num_sta + self.wake_bound)
        for ac in ACS:
            request_cycle, beats, batch = await self.ask(0, ac)
            wave.asked.append((request_cycle - wave.start, REASON_NAME[reason(beats)]))
            if batch is not None:
                self.wrong.append(f"{wave.kind} wave: radio 0 AC {ac} gave station {batch.sta}"
                                  f" TID {batch.tid} a batch {request_cycle - wave.start}"
                                  f" cycles after the wave began, when every head of the"
                                  f" wave was withheld and settled")
                await self.complete(0, batch)

    async def sleep_loop(self):
        env = self.env
        await env.wait_cycles(env.rng.randrange(self.wake_bound) + 1)
        while self.running:
            self.top_up()
            await env.ingress_idle()

            # Sleep
            origin = await self.commit(replace(self.sleeper_cfg, sleep=True))
            tim = Probe("TIM set by sleep", self.sleeper, origin, self.settle)
            self.probes.append(tim)
            request = cocotb.start_soon(self.asleep_request(origin))
            await self.watch_tim(tim, 1)
            await request
            await env.wait_cycles(env.rng.randrange(self.settle) + 1)

            # Wake
            origin = await self.commit(self.sleeper_cfg)
            tim = Probe("TIM clear by wake", self.sleeper, origin, self.settle)
            wake = Probe("wake", self.sleeper, origin, self.wake_bound)
            self.probes += [tim, wake]
            clear = cocotb.start_soon(self.watch_tim(tim, 0))
            batch = await self.poll(wake, 2, BE, first=COMMIT + 4)
            await clear
            if batch is None:
                return
            await self.complete(2, batch)
            await env.wait_cycles(env.rng.randrange(self.settle) + 1)


# ============================================================================
# Waves
# ============================================================================

async def set_lifetime(env, value):
    """Commit one LIFETIME on every AC; returns the cycle of the last commit."""
    configs = [replace(env.model.ac_cfg[ac].now, lifetime=value) for ac in ACS]
    assert len(set(configs)) == 1, "the ACs differ in more than LIFETIME"
    await env.stage_ac(configs[0])
    cycle = None
    for ac in ACS:
        cycle = await env.write(regs.AC_CMD, ac | regs.AC_COMMIT)
        env.model.ac_commit(ac, configs[0], cycle, False)
    return cycle


async def admission_unit(env, row, frames):
    """Reach the end of a time unit with TICK_DIV 1, then set the row's TICK_DIV."""
    span = math.ceil(2 * frames / row.tick_div) + 8
    latest = TU_US - span - 8
    earliest = latest - 16
    now = await now_us(env)
    target = now // TU_US * TU_US + earliest
    if now % TU_US > earliest:
        target += TU_US
    await env.set_tick_div(1)
    await wait_until_us(env, target, 1)
    await env.set_tick_div(row.tick_div)
    now = await now_us(env)
    assert now % TU_US <= latest, f"admission would start {now % TU_US} us into its time" \
                                  f" unit, after {latest}"
    return now // TU_US


async def run_wave(env, row, probes, kind, wave_stations):
    await set_lifetime(env, 1 if kind == "time" else 0)
    unit = await admission_unit(env, row, 8 * len(wave_stations))
    frames = [env.send(sta, tid, LENGTH) for sta in wave_stations for tid in range(8)]
    await env.ingress_idle()
    after = await now_us(env)
    assert after // TU_US == unit, f"wave admission crossed into time unit {after // TU_US}"

    # Withheld by time, by a commit that withholds, or by a commit that expires
    withheld_us = (unit + 2) * TU_US - LEAD_US
    start_us = {"time": withheld_us, "commit_withheld": withheld_us + 2,
                "commit_expired": (unit + 2) * TU_US + LEAD_US}[kind]
    lead_us = math.ceil(2 * probes.enqueue_bound / row.tick_div)
    await wait_until_us(env, start_us - lead_us, row.tick_div)
    probes.start()
    await wait_until_us(env, start_us, row.tick_div)
    start = env.cycle if kind == "time" else await set_lifetime(env, 1)
    wave = Wave(kind, start, frames)
    cleared = None
    if kind != "commit_expired":
        cleared = cocotb.start_soon(probes.rings_cleared(wave))

    # Every frame of the wave released within two aging passes of its expiry
    queues = len(frames)
    sweep = SWEEP_READ * row.num_sta + SWEEP_OPEN * queues + SWEEP_FRAME * queues
    limit = start + LEAD_US * row.tick_div + 2 * sweep + 4000
    while not all(env.model.frames[desc.cookie].state == RETURNED for desc in frames):
        assert env.cycle < limit, f"{kind} wave: frames still held {limit - start} cycles" \
                                  f" after it began"
        await env.wait_cycles(200)
    wave.end = max(env.model.frames[desc.cookie].returned_cycle for desc in frames)
    if cleared is not None:
        await cleared
    await probes.stop()
    return wave


# ============================================================================
# Report
# ============================================================================

def phase(probe, waves, num_sta):
    """Where a probe lies against the waves: in the first aging pass, later, or outside."""
    for wave in waves:
        if probe.origin + probe.bound >= wave.start and \
                probe.origin <= wave.start + SWEEP_READ * num_sta:
            return "first pass"
        if wave.start <= probe.origin <= wave.end:
            return "releases"
    return "outside"


def report(env, row, probes, waves):
    rows = []
    for wave in waves:
        cycles = [env.model.frames[desc.cookie].returned_cycle - wave.start
                  for desc in wave.frames]
        statuses = {env.model.frames[desc.cookie].status for desc in wave.frames}
        rows.append((f"{wave.kind} wave at cycle {wave.start}",
                     f"{len(wave.frames)} frames returned {min(cycles)} to {max(cycles)}"
                     f" cycles after, statuses {sorted(statuses)}"))
        if wave.asked:
            rows.append((f"{wave.kind} wave, radio 0 (cycles after, answer)", wave.asked))
    kinds = sorted({probe.kind for probe in probes.probes})
    for kind in kinds:
        chosen = [probe for probe in probes.probes if probe.kind == kind]
        for where in ("first pass", "releases", "outside"):
            group = [probe for probe in chosen if phase(probe, waves, row.num_sta) == where]
            if not group:
                continue
            delays = [probe.delay for probe in group if probe.delay is not None]
            late = sum(1 for probe in group if probe.late or probe.delay is None)
            rows.append((f"{kind}, {where}",
                         f"{len(group)} probes, largest delay"
                         f" {max(delays) if delays else None}, bound {group[0].bound},"
                         f" {late} late"))
    env.report(f"settle bound, NUM_STA {row.num_sta}, TICK_DIV {row.tick_div}", rows)


def misses(probes):
    """The bound message: every probe seen late, grouped by kind, with the largest delay."""
    parts = []
    for kind in sorted({probe.kind for probe in probes.probes}):
        chosen = [probe for probe in probes.probes if probe.kind == kind]
        late = [probe for probe in chosen if probe.late or probe.delay is None]
        if not late:
            continue
        delays = [probe.delay for probe in late if probe.delay is not None]
        worst = f"largest delay {max(delays)} cycles" if delays else "none met"
        never = sum(1 for probe in late if probe.delay is None)
        parts.append(f"{kind} {len(late)} of {len(chosen)} ({worst}, bound {chosen[0].bound}"
                     f"{f', {never} never met' if never else ''})")
    return parts


# ============================================================================
# Test
# ============================================================================

async def settle_during_aging(dut, row_name):
    row = ROWS[row_name]
    env = await start_env(dut, watchdog_cycles=3000000)
    announce(env, f"settle_{row_name}", row.reasons + COMMON_REASONS)
    for radio in env.radios:
        radio.configure(loss=0.0, ssn_shift=0.0)
    if row.num_sta != 1024:
        await env.set_num_sta(row.num_sta)

    wave_stations = list(range(row.num_sta - PROBES))
    for sta in wave_stations:
        await env.configure_station(sta, station(radios=0b001))
    probes = Probes(env, row)
    await probes.setup()

    waves = []
    for kind in row.waves:
        waves.append(await run_wave(env, row, probes, kind, wave_stations))
    report(env, row, probes, waves)

    # Drain and the state at rest
    await env.set_tick_div(480)
    await env.start_radios(acs=ACS, txop=(TXOP, TXOP), loss=0.0, ssn_shift=0.0)
    await env.drain(limit=200000)
    await env.check_quiescent(counters=False)
    sample = probes.stations() + wave_stations[:8]
    await env.check_counters(pairs=[(sta, ac) for sta in sample for ac in ACS
                                    if (sta, ac) in env.touched])

    # Checks, the bound last
    assert not probes.wrong, "; ".join(probes.wrong[:6])
    expired = [desc for wave in waves for desc in wave.frames
               if env.model.frames[desc.cookie].status != EXPIRED]
    assert not expired, f"{len(expired)} wave frames not returned EXPIRED, first" \
                        f" {env.model.frames[expired[0].cookie]}"
    parts = misses(probes)
    assert not parts, "settle bound missed: " + "; ".join(parts)


@settle_test("1024")
async def settle_aging_1024(dut):
    """A wave of 8,064 head frames withheld at once, 1,008 stations on every TID."""
    await settle_during_aging(dut, "1024")


@settle_test("64")
async def settle_aging_64(dut):
    """Six waves of 384 withheld heads, by time and by LIFETIME commits."""
    await settle_during_aging(dut, "64")
