# ============================================================================
# test_top_take_race.py  Candidate takes against requests and events nearby
# ============================================================================

from collections import Counter
from dataclasses import replace
from itertools import product

import cocotb
from cocotb.triggers import Timer

from model.aud_model import APB_SLACK, BUSY_SLACK, STA_SETTLE
from model.records import BE, NO_STATION, REASON_NAME
from tb import regs
from tb.env import CLOCK_NS, start_env
from tb.service import LATENCY_MAX, announce, reason, station

# One testlist entry per group selects its tests with +race=<group>
SELECTED = cocotb.plusargs.get("race")

NUM_STA  = 16
CODE     = 2000
LENGTH   = 400
TXOP     = 16000
LEVEL    = 6
SETTLE   = BUSY_SLACK + 500      # after the last completion, before the next round
ANSWER   = 20000                 # cycles allowed for one round to be answered
DELAY    = (64, 200)             # cycles from a batch to its completion

# Station, radio mask and backlogged TIDs of AC BE
STATIONS = {
    1: (0b011, (0,)),
    2: (0b111, (0, 3)),
    3: (0b111, (0,)),
    4: (0b011, (3,)),
    5: (0b001, (0,)),
    6: (0b010, (0,)),
    7: (0b100, (3,)),
}
SHARED = [1, 2, 3, 4]


def race_test(group):
    return cocotb.test(skip=SELECTED not in (None, group))


def radios_of(sta):
    return [radio for radio in range(3) if STATIONS[sta][0] >> radio & 1]


# ============================================================================
# Round machinery
# ============================================================================

class Race:
    """Rounds of requests fired at set offsets, with events of one station around them.

    Between rounds every batch is completed and its completion walked, the
    queues are topped up, and the block is left alone for longer than the
    settle bound, the close bound and the model's completion slack, so that
    each round starts from lists that have settled.
    """

    def __init__(self, env):
        self.env = env
        self.cfgs = {}
        self.previous = {radio: None for radio in range(3)}
        self.pending = []
        self.held = []
        self.hold = False
        self.late = []
        self.judged = 0
        self.strict = 0
        self.no_station = Counter()
        self.phases = Counter()
        self.events = Counter()
        self.batches = Counter()
        self.problems = []
        self.findings = []

    async def setup(self):
        env = self.env
        env.model.sched.strict = True
        await env.set_num_sta(NUM_STA)
        await env.configure_ac(BE, txop=TXOP)
        for sta, (mask, _) in STATIONS.items():
            self.cfgs[sta] = await env.configure_station(sta, station(radios=mask, max_mpdus=4))
            for radio in radios_of(sta):
                await env.set_rate(radio, sta, CODE)
        await env.rate_source.wait()
        await env.cycles(100)

    # Traffic
    def top_up(self, levels=None):
        env = self.env
        for sta, (_, tids) in STATIONS.items():
            for tid in tids:
                level = LEVEL if levels is None else levels.get((sta, tid), LEVEL)
                queue = env.model.queue(sta, tid)
                for _ in range(max(0, level - len(queue.fresh) - len(queue.retries))):
                    env.send(sta, tid, LENGTH)

    async def _complete(self, radio, batch, delay):
        await Timer(CLOCK_NS * delay, unit="ns")
        self.env.radios[radio].complete(batch)
        self.pending.append((radio, batch))

    def complete_later(self, radio, batch):
        cocotb.start_soon(self._complete(radio, batch, self.env.rng.randint(*DELAY)))

    async def settle(self, levels=None):
        """Every completion accepted, the queues topped up and the lists settled."""
        env = self.env
        while any(radio.pending or not radio.ba.idle() for radio in env.radios):
            await env.wait_cycles(50)
        for radio, batch in self.pending:
            await env.radios[radio].accepted(batch)
        self.pending = []

        # Every request is answered by one batch, so nothing may follow on the stream
        for radio in env.radios:
            if not radio.mpdu.empty():
                self.problems.append(f"radio {radio.index}: {radio.mpdu.count()} frames on the"
                                     f" MPDU stream after the round's answers")
                radio.mpdu.clear()
        for radio in range(3):
            env.model.servable(radio, BE, env.cycle)
        self.top_up(levels)
        await env.ingress_idle()
        await env.wait_cycles(SETTLE)

    # One round
    async def _request(self, radio, answers):
        env = self.env
        request_cycle, beats, batch = await env.radios[radio].request(BE, TXOP)
        answers.append((radio, request_cycle, beats, batch))
        env.log.info("radio %d request at %d: %s", radio, request_cycle,
                     f"station {batch.sta} TID {batch.tid}, first MPDU after"
                     f" {beats[1][1] - request_cycle}" if batch else REASON_NAME[reason(beats)])
        if batch is not None:
            if self.hold:
                self.held.append((radio, batch))
            else:
                env.radios[radio].pending += 1
                env.radios[radio].outstanding.append(batch)
                self.complete_later(radio, batch)

    async def round(self, requests, events=(), label=""):
        """Fire requests (radio, offset) and events (offset, coroutine, station).

        Offsets count cycles from the round's origin. Each event coroutine
        returns the cycle at which it reached the block. Returns the answers
        and the events as (cycle, station, kind).
        """
        env = self.env
        servable = {radio: env.model.servable(radio, BE, env.cycle) for radio in range(3)}
        timeline = sorted([(offset, 0, radio) for radio, offset in requests] +
                          [(offset, 1, index) for index, (offset, _, _) in enumerate(events)])
        answers, tasks, event_tasks = [], [], []
        env.log.info("round %s from cycle %d, servable %s", label, env.cycle, servable)
        now = timeline[0][0]
        for offset, kind, item in timeline:
            if offset > now:
                await env.cycles(offset - now)
                now = offset
            if kind == 0:
                tasks.append(cocotb.start_soon(self._request(item, answers)))
            else:
                _, coroutine, sta = events[item]
                event_tasks.append((cocotb.start_soon(coroutine()), sta, events[item]))

        start = env.cycle
        while not all(task.done() for task in tasks):
            if env.cycle - start > ANSWER:
                raise AssertionError(f"round {label}: {sum(1 for t in tasks if not t.done())}"
                                     f" requests unanswered after {ANSWER} cycles")
            if self.hold and env.cycle - start > 2000 and self.held:
                # A lane waits for a station whose batch is held, so let the batch go
                for radio, batch in self.held:
                    env.radios[radio].pending += 1
                    env.radios[radio].outstanding.append(batch)
                    self.complete_later(radio, batch)
                self.held = []
            await env.wait_cycles(8)
        landed = []
        for task, sta, event in event_tasks:
            while not task.done():
                await env.wait_cycles(4)
            landed.append((task.result(), sta, getattr(event[1], "kind", "event")))
        self.judge(answers, landed, servable, label)
        return answers, landed

    # Checks of one round
    def judge(self, answers, landed, servable, label):
        first = min(cycle for _, cycle, _, _ in answers)
        for event_cycle, _, kind in landed:
            self.events[(kind, event_cycle - first)] += 1
        for radio, cycle, beats, batch in answers:
            self.phases[(radio, cycle - first)] += 1
            where = f"round {label}, radio {radio} request at cycle {cycle}"
            # Station-TIDs that another lane took in an earlier cycle, or that a commit ended
            taken_before = {(other_batch.sta, other_batch.tid)
                            for other, other_cycle, _, other_batch in answers
                            if other != radio and other_batch is not None and other_cycle < cycle}
            unservable = {sta for event_cycle, sta, kind in landed
                          if kind == "commit" and event_cycle <= cycle + APB_SLACK}
            left = {(sta, tid) for sta, tid in servable[radio] - taken_before
                    if sta not in unservable}
            if batch is None:
                code = reason(beats)
                self.no_station[radio] += code == NO_STATION
                owed = {(sta, tid) for sta, tid in left if sta != self.previous[radio]}
                if code != NO_STATION:
                    self.problems.append(f"{where}: empty batch {REASON_NAME[code]}")
                elif owed:
                    self.strict += 1
                    self.findings.append(
                        f"{where}: NO_STATION on ring ({radio}, {BE}) while station-TIDs"
                        f" {sorted(owed)} were servable for the settle bound before the request,"
                        f" others taken in earlier cycles {sorted(taken_before)}")
                elif left:
                    self.strict += 1
                self.previous[radio] = None
                continue
            self.batches[(radio, batch.sta)] += 1
            self.previous[radio] = batch.sta
            if len({sta for sta, _ in left}) < 2:
                continue

            # Failed opens: other lanes whose ring shares a station, and every event
            sharing = [other for other, other_cycle, _, _ in answers if other != radio
                       and abs(other_cycle - cycle) <= LATENCY_MAX
                       and any(radio in radios_of(sta) and other in radios_of(sta)
                               for sta in STATIONS)]
            nearby = [sta for event_cycle, sta, _ in landed
                      if cycle - self.env.model.settle_bound() - STA_SETTLE <= event_cycle
                      <= cycle + LATENCY_MAX]
            if len(sharing) + len(nearby) > 1:
                continue
            self.judged += 1
            latency = beats[1][1] - cycle
            if latency > LATENCY_MAX:
                self.late.append((label, radio, cycle, latency, batch.sta))

    async def finish(self):
        env = self.env
        self.hold = False
        for radio, batch in self.held:
            env.radios[radio].pending += 1
            env.radios[radio].outstanding.append(batch)
            self.complete_later(radio, batch)
        self.held = []
        await self.settle(levels={key: 0 for key in self.all_queues()})
        await env.start_radios(acs=(BE,), txop=(TXOP, TXOP), loss=0.0, ssn_shift=0.0)
        await env.drain(limit=400000)
        await env.check_quiescent()

    def all_queues(self):
        return [(sta, tid) for sta, (_, tids) in STATIONS.items() for tid in tids]

    def report(self, name):
        self.env.report(name, [
            ("batches per (radio, station)", dict(sorted(self.batches.items()))),
            ("NO_STATION answers per radio", dict(self.no_station)),
            ("NO_STATION judged strictly", self.strict),
            ("NO_STATION while servable", len(self.findings)),
            ("requests per (radio, offset)", dict(sorted(self.phases.items()))),
            ("events per (kind, offset)", dict(sorted(self.events.items()))),
            ("first MPDU judged", self.judged),
        ])

    def check(self):
        assert not self.problems, f"{len(self.problems)} problems, first: " \
                                  f"{'; '.join(self.problems[:4])}"

    def model_fail(self, fail):
        """Keep the model's NO_STATION findings for the end, and stop at any other failure."""
        def judged(message):
            if "NO_STATION on ring" in message:
                self.findings.append(message)
                self.env.log.error("model: %s", message)
                return
            fail(message)
        return judged

    def check_figures(self):
        """Latency and NO_STATION figures last, so that every other check runs first.

        The latency message comes first, so that a waiver of NO_STATION answers
        never covers a late first MPDU.
        """
        figures = []
        if self.late:
            figures.append(f"{len(self.late)} first MPDUs later than {LATENCY_MAX} cycles"
                           f" (round, radio, request cycle, latency, station):"
                           f" {self.late[:8]}")
        if self.findings:
            figures.append(f"{len(self.findings)} NO_STATION findings while a station-TID was"
                           f" servable on the ring, first: {self.findings[0]}")
        assert not figures, "; ".join(figures)


async def start_race(dut, name, lines, watchdog=3000000):
    env = await start_env(dut, watchdog_cycles=watchdog)
    announce(env, name, [
        f"NUM_STA {NUM_STA}, so the settle bound is {4 * NUM_STA + 64} cycles, reset"
        f" TICK_DIV, no lifetime, {LENGTH}-byte frames at code {CODE}, at most 4 MPDUs a"
        f" batch",
        "stations 1 and 4 on radios 0 and 1, 2 and 3 on all three, 5, 6 and 7 on one radio"
        " each"] + lines)
    race = Race(env)
    env.model.fail = race.model_fail(env.model.fail)
    await race.setup()
    race.top_up()
    await env.ingress_idle()
    await env.wait_cycles(SETTLE)
    return env, race


# ============================================================================
# Events
# ============================================================================

def enqueue_event(env, sta, tid, count):
    async def event():
        descs = [env.send(sta, tid, LENGTH) for _ in range(count)]
        await env.ing.wait()
        await env.cycles(2)
        return env.model.frames[descs[0].cookie].cycle
    event.kind = "enqueue"
    return event


def commit_event(env, sta, cfg):
    async def event():
        cycle = await env.write(regs.STA_CMD, sta | regs.STA_COMMIT)
        env.model.sta_commit(sta, cfg, cycle, False)
        return cycle
    event.kind = "commit"
    return event


def completion_event(env, radio, batch, race):
    async def event():
        env.radios[radio].pending += 1
        env.radios[radio].outstanding.append(batch)
        env.radios[radio].complete(batch)
        race.pending.append((radio, batch))
        return await env.radios[radio].accepted(batch)
    event.kind = "completion"
    return event


# ============================================================================
# Two and three radios for the same AC
# ============================================================================

RADIO_SETS = [(0, 1), (0, 2), (1, 2), (0, 1, 2)]


@race_test("radios")
async def take_race_radios(dut):
    """Requests of two and three radios for ring BE, with every offset of 0 to 3 cycles.

    Every combination of radio set and offsets is fired once from settled
    lists, in random order, and each batch is completed 64 to 200 cycles
    after it. The model checks every batch (one station-TID in flight, order,
    retries first, window, budgets, the deficit ledger), and the end of the
    run checks that every descriptor came back once. A request is answered
    NO_STATION only when no station was servable on its ring, taking out the
    stations taken by another radio in an earlier cycle and the one of the
    lane's previous batch. Requests in the same cycle on a station that is
    linked on both rings leave that station servable for both at the
    request. The first MPDU is held to 40 cycles only where the ring had two
    stations settled and at most one open can fail (one other lane sharing a
    station nearby). Which station each radio gets, and which lane wins a
    station, is left free.
    """
    env, race = await start_race(dut, "take_race_radios", [
        "each combination of radio set and offsets 0 to 3 once, in random order"])
    plans = [list(zip(radios, offsets)) for radios in RADIO_SETS
             for offsets in product(range(4), repeat=len(radios))]
    env.rng.shuffle(plans)
    for index, plan in enumerate(plans):
        await race.round(plan, label=str(index))
        await race.settle()
    race.report("take race, radios")
    race.check()
    await race.finish()
    race.check_figures()


# ============================================================================
# One shared station alone on its rings
# ============================================================================

async def set_sleep(env, race, stations, sleep):
    for sta in stations:
        race.cfgs[sta] = await env.configure_station(sta, replace(race.cfgs[sta], sleep=sleep))


@race_test("single")
async def take_race_single(dut):
    """Two or three radios request in the cycles around each other for one shared station.

    Every station but one shared station sleeps, so the rings of its radios
    hold it alone. Before each round it sleeps too while each radio of the
    round gets a NO_STATION answer, so that no lane's previous batch holds
    it, and it is then woken and left to settle. Requests in the same cycle
    find it servable on every ring, so no lane may answer NO_STATION, and the
    lanes that lose it wait until its batch on another radio is completed.
    A lane whose request came a cycle or more after another lane's took the
    station may answer NO_STATION, because the spec leaves open when the
    other lane's open removes it from the ring.
    """
    env, race = await start_race(dut, "take_race_single", [
        "one shared station awake at a time, all radio sets of its mask, offsets all zero"
        " and two random sets of 0 to 3 cycles"])
    for sta in SHARED:
        await set_sleep(env, race, STATIONS, True)
        sets = [radios for radios in RADIO_SETS
                if all(radio in radios_of(sta) for radio in radios)]
        for radios in sets:
            plans = [[(radio, 0) for radio in radios]]
            plans += [[(radio, env.rng.randint(0, 3)) for radio in radios] for _ in range(2)]
            for plan in plans:
                await env.wait_cycles(SETTLE)
                await race.round([(radio, 0) for radio in radios], label=f"{sta} prime")
                await set_sleep(env, race, [sta], False)
                await race.settle()
                await race.round(plan, label=f"{sta} {plan}")
                await race.settle()
                await set_sleep(env, race, [sta], True)
    await set_sleep(env, race, STATIONS, False)
    race.report("take race, one station")
    race.check()
    await race.finish()
    race.check_figures()


# ============================================================================
# Queue events and the last frame leaving
# ============================================================================

QUEUE_ROUNDS  = 48
QUEUE_OFFSETS = range(-6, 7)


@race_test("queue")
async def take_race_queue(dut):
    """Frames enqueued for a shared station, and its last frame leaving, around a take.

    The shared stations hold one or two frames per queue, so that a batch
    takes the last frame of its queue. One radio of the station, or two
    requesting 0 to 3 cycles apart, ask while one to three frames of the
    station are enqueued from 6 cycles before the first request to 6 cycles
    after it. Whether a frame enqueued during the build joins the batch is
    left free, new frames must follow older ones and retries, and a station
    left without backlog loses its positive deficit (the ledger checks both
    readings while the evaluation time is not fixed). Two radios and an
    enqueue can fail two opens, so the first MPDU is judged in rounds of
    one radio only.
    """
    env, race = await start_race(dut, "take_race_queue", [
        "shared stations kept at one or two frames per queue, others at six",
        f"{QUEUE_ROUNDS} rounds of one or two radios of the station, an enqueue from -6 to"
        " +6 cycles"])
    for index in range(QUEUE_ROUNDS):
        levels = {(sta, tid): env.rng.randint(1, 2) for sta in SHARED
                  for tid in STATIONS[sta][1]}
        sta = env.rng.choice(SHARED)
        radios = env.rng.choice([(radio,) for radio in radios_of(sta)] + [
            radios for radios in RADIO_SETS[:3]
            if all(radio in radios_of(sta) for radio in radios)])
        plan = [(radio, env.rng.randint(0, 3) if position else 0)
                for position, radio in enumerate(radios)]
        tid = env.rng.choice(STATIONS[sta][1])
        offset = list(QUEUE_OFFSETS)[index % len(QUEUE_OFFSETS)]
        events = [(offset, enqueue_event(env, sta, tid, env.rng.randint(1, 3)), sta)]
        await race.round(plan, events, label=str(index))
        await race.settle(levels)
    race.report("take race, queue events")
    race.check()
    await race.finish()
    race.check_figures()


# ============================================================================
# Station commits
# ============================================================================

COMMIT_ROUNDS  = 60
COMMIT_OFFSETS = range(-24, 9)
COMMIT_KINDS   = ("sleep", "mask", "disable")


@race_test("commit")
async def take_race_commit(dut):
    """Sleep, radio mask and disable commits of a shared station landing around a take.

    The staging registers are written ahead, and the commit access is
    started so that it ends from 24 cycles before the first request to 8
    cycles after it. One or two radios request, the second 0 to 3 cycles
    after the first. The old entry is restored after the round. A batch must
    use an entry that allowed it in the 16 cycles before the request (the
    model's eligibility check), and a station made unservable before the
    request is taken out of the NO_STATION judgement. Whether a take within
    16 cycles of the commit gives a batch is left free.
    """
    env, race = await start_race(dut, "take_race_commit", [
        f"{COMMIT_ROUNDS} rounds, commit access ending from -24 to +8 cycles around the"
        " first request"])
    for index in range(COMMIT_ROUNDS):
        sta = env.rng.choice(SHARED)
        kind = COMMIT_KINDS[index % len(COMMIT_KINDS)]
        radios = radios_of(sta)
        radios = env.rng.sample(radios, env.rng.randint(1, 2))
        base = race.cfgs[sta]
        if kind == "sleep":
            cfg = replace(base, sleep=True)
        elif kind == "disable":
            cfg = replace(base, enable=False)
        else:
            cfg = replace(base, radios=base.radios & ~(1 << radios[0]))
        await env.stage_station(cfg)
        offset = list(COMMIT_OFFSETS)[index % len(COMMIT_OFFSETS)]
        plan = [(radio, env.rng.randint(0, 3) if position else 0)
                for position, radio in enumerate(radios)]
        # The write takes two cycles after it is started, and the request one
        events = [(offset - 1, commit_event(env, sta, cfg), sta)]
        await race.round(plan, events, label=f"{index} {kind}")
        await env.cycles(STA_SETTLE)
        await env.configure_station(sta, base)
        await race.settle()
    race.report("take race, station commits")
    race.check()
    await race.finish()
    race.check_figures()


# ============================================================================
# Completions
# ============================================================================

COMPLETION_ROUNDS  = 60
COMPLETION_OFFSETS = range(-8, 9)


@race_test("completion")
async def take_race_completion(dut):
    """Completions of the previous round's batches landing around the next take.

    The batches of each round are held, and each is completed in the next
    round at an offset from 8 cycles before its first request to 8 after,
    which puts the completion of a shared station's batch on one radio next
    to a take of its other TID on another radio, and other stations'
    completions next to takes. A lane that waits for a station whose batch
    is held gets it once the held batches are let go after 2,000 cycles. The
    order of a completion's deficit correction against the close of the same
    station is left free.
    """
    env, race = await start_race(dut, "take_race_completion", [
        f"{COMPLETION_ROUNDS} rounds of one to three radios, the previous round's batches"
        " completed from -8 to +8 cycles"])
    race.hold = True
    offsets = list(COMPLETION_OFFSETS)
    for index in range(COMPLETION_ROUNDS):
        radios = env.rng.choice([(0,), (1,), (2,)] + RADIO_SETS)
        plan = [(radio, env.rng.randint(0, 3)) for radio in radios]
        held, race.held = race.held, []
        events = [(offsets[(index + number) % len(offsets)],
                   completion_event(env, radio, batch, race), batch.sta)
                  for number, (radio, batch) in enumerate(held)]
        await race.round(plan, events, label=str(index))
        await race.settle()
    race.report("take race, completions")
    race.check()
    await race.finish()
    race.check_figures()
