# ============================================================================
# test_top_open_race.py  Batch opens against a completion of the same queue
# ============================================================================

import itertools
from collections import Counter

import cocotb
from cocotb.triggers import FallingEdge

from model.aud_model import StationConfig
from model.records import BE, N_RADIO, SN_MOD, MpduBeat
from tb.env import start_env
from tb.radio import set_pause

# +race=<group> selects one test, as listed in dv/testlist.py
SELECTED = cocotb.plusargs.get("race")

TXOP      = 64000
NUM_STA   = 16
STATION   = 5
TID       = 0
LENGTH    = (60, 400)
MAX_MPDUS = 4
BACKLOG   = 6
OFFSETS   = range(-8, 9)
LATE      = range(28, 52)
KINDS     = ("some_lost", "none_lost", "no_bitmap", "all_lost")

# Random group
RANDOM_STATIONS = 12
RANDOM_FRAMES   = 2500
NO_BITMAP       = 0.1


def race_test(group):
    return cocotb.test(skip=SELECTED not in (None, group))


# ============================================================================
# Checks at the ports
# ============================================================================


class OpenChecker:
    """Checks every batch against the frames in flight, acknowledged and numbered so far.

    The checks are made from the MPDU beats and the completions sent, beside
    the reference model: no frame is in two batches at once or sent after its
    acknowledgement, the retries of a batch precede its new frames in sequence
    order, and the new frames of a queue carry consecutive sequence numbers.
    """

    def __init__(self, env):
        self.env = env
        self.model = env.model
        self.inflight = {}
        self.acked = set()
        self.next_new = {}
        self.batches = 0
        self.retries_sent = 0
        self.original_batch = self.model.batch
        self.original_completion = self.model.completion
        self.original_bar = self.model.bar
        self.model.batch = self.batch
        self.model.completion = self.completion
        self.model.bar = self.bar
        self.trace = "trace" in cocotb.plusargs

    def note(self, message, *values):
        if self.trace:
            self.env.log.info(message, *values)

    def fail(self, message):
        self.model.fail(message)

    def batch(self, radio, ac, txop, request_cycle, beats):
        record = self.original_batch(radio, ac, txop, request_cycle, beats)
        if record is None:
            return None
        self.batches += 1
        where = f"radio {radio} batch tag {record.tag} of station {record.sta} TID {record.tid}"
        key = (record.sta, record.tid)
        mpdus = [MpduBeat.decode(word) for word, _ in beats[1:]]
        ssn = beats[0][0] >> 18 & 0xFFF

        # Frames
        for frame in record.frames:
            cookie = frame.desc.cookie
            if cookie in self.inflight:
                self.fail(f"{where}: frame cookie {cookie:#x} also in flight in the batch of"
                          f" radio {self.inflight[cookie]}")
            if cookie in self.acked:
                self.fail(f"{where}: frame cookie {cookie:#x} sent after its acknowledgement")
            self.inflight[cookie] = radio

        # Retries first, in sequence order, then new frames in order
        seen_new = False
        last_offset = -1
        expected = self.next_new.get(key, 0)
        for position, mpdu in enumerate(mpdus):
            if mpdu.retry:
                if seen_new:
                    self.fail(f"{where}: retry sn {mpdu.sn} at MPDU {position} after a new frame")
                offset = (mpdu.sn - ssn) % SN_MOD
                if offset <= last_offset:
                    self.fail(f"{where}: retry sn {mpdu.sn} at MPDU {position} out of sequence"
                              f" order from ssn {ssn}")
                last_offset = offset
                self.retries_sent += 1
            else:
                seen_new = True
                if mpdu.sn != expected:
                    self.fail(f"{where}: new frame sn {mpdu.sn} at MPDU {position}, expected"
                              f" {expected}")
                expected = (mpdu.sn + 1) % SN_MOD
        self.next_new[key] = expected
        self.note("batch radio %d tag %d sta %d tid %d request %d header %d last %d sns %s"
                  " retry %s", radio, record.tag, record.sta, record.tid, request_cycle,
                  beats[0][1], beats[-1][1], record.sns, [mpdu.retry for mpdu in mpdus])
        if mpdus and ssn != mpdus[0].sn:
            self.fail(f"{where}: header ssn {ssn}, first MPDU sn {mpdus[0].sn}")
        return record

    def bar(self, radio, word, cycle):
        self.note("BlockAckReq radio %d word %#x cycle %d", radio, word, cycle)
        return self.original_bar(radio, word, cycle)

    def completion(self, batch, ssn, beats, bitmap, measured, cycle):
        failed = self.original_completion(batch, ssn, beats, bitmap, measured, cycle)
        failed_ids = {id(frame) for frame in failed}
        queue = self.model.queue(batch.sta, batch.tid)
        self.note("completion radio %d tag %d sent %d ssn %d beats %d failed %s states %s"
                  " window start %d retries %s deferred %s expected %s optional %s", batch.radio,
                  batch.tag, cycle, ssn, beats, [frame.sn for frame in failed],
                  [frame.state for frame in failed], queue.window_start(),
                  [frame.sn for frame in queue.retries], queue.bar_deferred,
                  self.model.bars_expected, self.model.bars_optional)
        for frame in batch.frames:
            self.inflight.pop(frame.desc.cookie, None)
            if id(frame) not in failed_ids:
                self.acked.add(frame.desc.cookie)
        return failed


# ============================================================================
# Set-up
# ============================================================================


async def setup(env, stations, masks, retry=7, lifetime=0, tick_div=None):
    await env.set_num_sta(NUM_STA)
    if tick_div is not None:
        await env.set_tick_div(tick_div)
    await env.configure_ac(BE, txop=TXOP, quantum=8000, retry=retry, lifetime=lifetime)
    for sta, mask in zip(stations, masks):
        await env.configure_station(sta, StationConfig(
            enable=True, radios=mask, weight=4, max_bytes=(1 << 24) - 1,
            max_mpdus=MAX_MPDUS, win=(0,) * 8))
    await env.cycles(40)


def top_up(env, sta, tid, count):
    queue = env.model.queue(sta, tid)
    for _ in range(max(0, count - len(queue.fresh))):
        env.send(sta, tid, env.rng.randint(*LENGTH))


def hold_for(stream, cycles):
    set_pause(stream, itertools.chain(itertools.repeat(True, cycles), itertools.repeat(False)))


async def drain(env, loss=0.0):
    await env.start_radios(acs=(BE,), txop=(TXOP, TXOP), gap=(0, 4), loss=loss, delay=(0, 40),
                           ssn_shift=0.0, idle_gap=16)
    await env.drain(limit=400000)
    env.backpressure()
    await env.check_quiescent()


# ============================================================================
# One race
# ============================================================================


class Race:
    """A batch on radio A whose completion meets a request of radio B."""

    def __init__(self, env, checker):
        self.env = env
        self.checker = checker
        self.lag = {}
        self.first = Counter()
        self.served = Counter()
        self.same_queue = Counter()
        self.rival_served = 0
        self.empty = Counter()
        self.kinds = Counter()

    def lost_for(self, kind, batch):
        sns = batch.sns
        if kind == "none_lost":
            return set()
        if kind in ("all_lost", "no_bitmap") or len(sns) == 1:
            return set(sns)
        count = self.env.rng.randint(1, len(sns) - 1)
        return set(self.env.rng.sample(sns, count))

    async def run(self, a, b, offset, kind, enqueue=0, hold_egress=0, hold_bar=0,
                  must_serve=True, tids=(TID,), rival=False):
        env = self.env
        first_radio, second_radio = env.radios[a], env.radios[b]

        # Batch in flight on radio A
        for tid in tids:
            top_up(env, STATION, tid, 2 * BACKLOG if rival else BACKLOG)
        _, _, batch = await first_radio.request_batch(BE, TXOP, gap=4)
        if batch is None:
            if must_serve:
                raise AssertionError(f"radio {a} got no batch with station {STATION}"
                                     f" backlogged")
            return
        if batch.sta != STATION:
            raise AssertionError(f"radio {a} served station {batch.sta}, the only one is"
                                 f" {STATION}")
        lost = self.lost_for(kind, batch)
        beats = 0 if kind == "no_bitmap" else None
        words = 1 if beats == 0 else 2

        # Completion and request B placed around one cycle
        lag = self.lag.get(words, words + 1)
        lead = offset + lag - 1
        await FallingEdge(env.dut.clk)
        accepted = []

        def since():
            return accepted[0] if accepted else None

        async def request():
            if lead > 0:
                await env.cycles(lead)
            result = await second_radio.request_batch(BE, TXOP, gap=1, since=since)
            if rival and result[2] is not None:
                second_radio.complete(result[2], lost=self.lost_for("some_lost", result[2]))
            return result

        # Radio A asks again at once, so both lanes meet at the freed queue
        async def rival_request():
            result = await first_radio.request_batch(BE, TXOP, gap=1, since=since)
            if result[2] is not None:
                self.rival_served += 1
                first_radio.complete(result[2], lost=self.lost_for("some_lost", result[2]))
            return result

        async def enqueue_around():
            for _ in range(enqueue):
                await env.cycles(env.rng.randint(0, 4))
                env.send(STATION, batch.tid, env.rng.randint(*LENGTH))

        request_task = cocotb.start_soon(request())
        if enqueue:
            cocotb.start_soon(enqueue_around())
        if lead < 0:
            await env.cycles(-lead)
            await FallingEdge(env.dut.clk)
        if hold_egress:
            hold_for(env.egr, hold_egress)
        if hold_bar:
            hold_for(first_radio.bar, hold_bar)
        sent = env.cycle
        first_radio.complete(batch, lost=lost, beats=beats)
        rival_task = cocotb.start_soon(rival_request()) if rival else None
        accepted.append(await first_radio.accepted(batch))
        self.lag[words] = accepted[0] - sent
        request_cycle, _, second = await request_task
        if rival_task is not None:
            await rival_task
        attempts = second_radio.attempts
        first_request = attempts[0][0] if attempts else request_cycle
        self.first[first_request - accepted[0]] += 1
        self.kinds[kind] += 1

        if second is None:
            if must_serve and not rival and env.model.queue(STATION, batch.tid).backlogged():
                raise AssertionError(f"radio {b} got no batch within the linking bound of the"
                                     f" completion accepted at {accepted[0]}, station"
                                     f" {STATION} backlogged")
            self.empty[kind] += 1
            return
        if second.sta != STATION:
            raise AssertionError(f"radio {b} served station {second.sta}, the only one is"
                                 f" {STATION}")
        self.served[request_cycle - accepted[0]] += 1
        if second.tid == batch.tid:
            self.same_queue[request_cycle - accepted[0]] += 1

        # Close the second batch with a random result
        if not rival:
            second_radio.complete(second, lost=self.lost_for(
                env.rng.choice(("some_lost", "none_lost")), second))
        await second_radio.accepted(second)

    def missing(self):
        return [offset for offset in list(OFFSETS) + list(LATE) if not self.first[offset]]

    def report(self, name):
        self.env.report(name, [
            ("first request offsets", dict(sorted(self.first.items()))),
            ("served request offsets", dict(sorted(self.served.items()))),
            ("same queue offsets", dict(sorted(self.same_queue.items()))),
            ("completion kinds", dict(self.kinds)),
            ("races with no batch", dict(self.empty)),
            ("batches of the rival", self.rival_served),
            ("batches checked", self.checker.batches),
            ("retries sent", self.checker.retries_sent),
            ("model", self.env.stats()),
        ])


async def sweep(dut, mask, kinds=KINDS, rounds=2, retry=7, lifetime=0, tick_div=None,
                enqueue=0, hold_egress=0, hold_bar=0, pause=0, tids=(TID,), rival=False,
                watchdog=3_000_000):
    env = await start_env(dut, watchdog)
    checker = OpenChecker(env)
    await setup(env, [STATION], [mask], retry=retry, lifetime=lifetime, tick_div=tick_div)
    radios = [radio for radio in range(N_RADIO) if mask >> radio & 1]
    race = Race(env, checker)
    must_serve = lifetime == 0

    async def one(offset, kind):
        if pause:
            await env.cycles(env.rng.randint(0, pause))
        a, b = env.rng.sample(radios, 2)
        await race.run(a, b, offset, kind, enqueue=enqueue,
                       hold_egress=env.rng.choice((0, hold_egress)),
                       hold_bar=env.rng.choice((0, hold_bar)), must_serve=must_serve,
                       tids=tids, rival=rival)

    # The late band places the first request of B around the cycle its lane can
    # first be given the station again, which the polling of the early band
    # reaches only every few cycles
    for _ in range(rounds):
        for kind in kinds:
            for offset in list(OFFSETS) + list(LATE):
                await one(offset, kind)

    # Offsets the calibration missed are tried again, aimed a cycle either side too
    for _ in range(4):
        missing = race.missing()
        if not missing:
            break
        for offset in missing:
            for aim in (offset, offset - 1, offset + 1):
                await one(aim, env.rng.choice(kinds))
    race.report("open race")
    missing = race.missing()
    assert not missing, f"request offsets {missing} from the completion never reached"
    await drain(env)


# ============================================================================
# Directed sweeps
# ============================================================================


@race_test("mask3")
async def open_race_mask3(dut):
    """Radios 0 and 1 of one station, the request of B swept from 8 cycles before the
    completion's acceptance to 8 after, for each completion kind.

    Left free by the specification and not judged: whether B's first requests
    get NO_STATION (the station becomes servable within the settle bound of the
    completion), and which cycle the batch of B opens in.
    """
    await sweep(dut, 0b011)


@race_test("mask7")
async def open_race_mask7(dut):
    """The same sweep with three radios in the mask, A and B drawn at random."""
    await sweep(dut, 0b111)


@race_test("two_tids")
async def open_race_two_tids(dut):
    """Both TIDs of the AC backlogged, so the station stays servable on B's ring while
    one of its queues is in flight, and B's lane is given it during the race.

    Left free: which TID each candidate carries, and whether B's lane gets the
    queue just completed or the other one.
    """
    await sweep(dut, 0b111, tids=(0, 3), retry=3, enqueue=1)


@race_test("rival")
async def open_race_rival(dut):
    """Radio A asks again as soon as it has sent its completion, so the lanes of A and B
    both wait for the queue, and each batch is completed as soon as it ends.

    Left free: which lane is given the queue first. The other one may answer
    NO_STATION or wait, and is not judged when it gets nothing.
    """
    await sweep(dut, 0b011, retry=3, rival=True, watchdog=6_000_000)


@race_test("retry_limit")
async def open_race_retry_limit(dut):
    """Retry limit 2, so failed retries are returned RETRY_LIMIT and a BlockAckReq with
    the new window start is issued in the race.

    Left free: the order of the BlockAckReq against the batch of B, and which of
    two waiting requests leaves first.
    """
    await sweep(dut, 0b111, kinds=("some_lost", "all_lost", "no_bitmap"), retry=2)


@race_test("enqueue")
async def open_race_enqueue(dut):
    """Descriptors of the queue enqueued in the cycles around the race.

    Left free: whether a frame admitted while B's batch is built joins it. Only
    its order behind the frames admitted before it is checked.
    """
    await sweep(dut, 0b011, enqueue=3)


@race_test("held")
async def open_race_held(dut):
    """Egress and BlockAckReq ports held over the race at random, retry limit 2.

    Left free: when the held records and requests leave, within the rules of
    sections 4.3 and 6.4.
    """
    await sweep(dut, 0b111, kinds=("some_lost", "all_lost", "no_bitmap", "none_lost"),
                retry=2, enqueue=2, hold_egress=200, hold_bar=200)


@race_test("lifetime")
async def open_race_lifetime(dut):
    """One microsecond per cycle and a lifetime of one time unit, so frames of the queue
    expire while the race runs, with descriptors enqueued around it. A random wait
    of up to 1,200 cycles before each race lets the queued frames age.

    Left free: whether an expired retry leaves by the completion or by the aging
    sweep, and whether the header ssn counts expired head frames. B may find the
    queue empty, which is then not judged.
    """
    await sweep(dut, 0b111, kinds=("some_lost", "all_lost", "no_bitmap"), retry=3,
                lifetime=1, tick_div=1, enqueue=2, pause=1200)


# ============================================================================
# Random
# ============================================================================


def no_bitmap_now_and_then(env, complete):
    def wrapped(batch, **options):
        if not options and env.rng.random() < NO_BITMAP:
            options = dict(beats=0)
        return complete(batch, **options)
    return wrapped


@race_test("random")
async def open_race_random(dut):
    """Twelve multi-link stations on three radios with a Bernoulli loss of 10 to 50%, and
    completions returned 0 to 24 cycles after their batch, so that opens of
    another radio meet them. One completion in ten has no bitmap beats, and the
    egress and BlockAckReq ports stall at random in some seeds, and in some a
    lifetime of two time units at one microsecond per cycle expires frames.

    Left free: which station each radio is given, and NO_STATION answers within
    the settle bound.
    """
    env = await start_env(dut, 6_000_000)
    checker = OpenChecker(env)
    stations = list(range(1, RANDOM_STATIONS + 1))
    masks = [env.rng.choice((0b011, 0b110, 0b101, 0b111)) for _ in stations]
    lifetime = env.rng.choice((0, 2))
    await setup(env, stations, masks, retry=env.rng.randint(2, 7), lifetime=lifetime,
                tick_div=1 if lifetime else None)
    loss = env.rng.uniform(0.1, 0.5)
    env.log.info("loss %.2f, lifetime %d, masks %s", loss, lifetime,
                 [f"{mask:03b}" for mask in masks])

    for radio in env.radios:
        radio.complete = no_bitmap_now_and_then(env, radio.complete)
    env.backpressure(egress=env.rng.choice((0.0, 0.3)), bar=env.rng.choice((0.0, 0.5)))
    await env.start_radios(acs=(BE,), txop=(2000, TXOP), gap=(0, 3), loss=loss, delay=(0, 24),
                           ssn_shift=0.2, idle_gap=4)
    for _ in range(RANDOM_FRAMES):
        sta = env.rng.choice(stations)
        env.send(sta, env.rng.choice((0, 3)), env.rng.randint(*LENGTH))
        if env.rng.random() < 0.3:
            await env.ingress_idle()
            await env.cycles(env.rng.randint(0, 40))
    await env.drain(limit=600000)
    env.report("open race random", [
        ("batches checked", checker.batches),
        ("retries sent", checker.retries_sent),
        ("model", env.stats()),
    ])
    await env.check_quiescent()
