# ============================================================================
# test_top_targets.py  Measured performance targets
# ============================================================================

import json
import math
import os
from fractions import Fraction

import cocotb
from cocotb.triggers import Timer

from model.aud_model import RELEASING, RETURNED, StationConfig
from model.records import BE, DROPPED, INVALID, N_BLOCK, N_STA, SLOTS, mpdu_cost
from tb.completions import CompletionTimes
from tb.env import CLOCK_NS, start_env
from tb.probe import TXOP_MAX, Probe
from tb.traffic import restore_rates, share_errors

CLOCK_MHZ = 480

# One testlist entry per target selects its test with +target=<name>
SELECTED = cocotb.plusargs.get("target")


def target(name):
    return cocotb.test(skip=SELECTED not in (None, name))


def scale():
    """Factor on the measured counts, below 1 only for a quick run."""
    return float(os.environ.get("AUD_TARGET_SCALE", "1"))


def scaled(count):
    return max(1, int(count * scale()))


def scale_note():
    return "" if scale() == 1 else f", counts scaled by {scale():g}"


def print_target(env, line):
    """The TARGET line goes to the log unprefixed, so that it can be copied as it is."""
    print(f"TARGET {line}", flush=True)
    env.log.info("TARGET %s", line)


def period(pattern):
    while True:
        yield from pattern


# ============================================================================
# (a) Enqueue and dequeue together
# ============================================================================

FILL        = 0.9
ENQ_RATE    = 0.25    # one descriptor every four cycles
DEQ_PACE    = 0.28    # dequeue demand, above the enqueue rate to offset the loss
WINDOW      = 40000   # cycles
SAMPLE      = 2000    # cycles between FREE_BLOCKS reads
# Descriptors the window may miss of the offered count: the one-in-four
# pattern can lose one slot at each edge of the window, and the window length
# is not a multiple of four (doc/testplan.rst)
EDGE        = 4
THROUGHPUT_MPDUS = 8  # MPDU limit, so that the window's batches go round every station


async def fill_buffer(env, goal, make, gain=0.9):
    """Send descriptors from make(index), radios off, until FREE_BLOCKS falls to goal.

    Each step sends gain x SLOTS descriptors per block still to fill. A queue
    holds up to three blocks more than its slots need, so a gain of 0.9
    overshoots the goal by a few percent; 0.5 stops within about 64
    descriptors of it.
    """
    fill = 0
    free = await env.free_blocks()
    while free > goal:
        step = max(64, min(4096, int((free - goal) * SLOTS * gain)))
        for _ in range(step):
            env.send(*make(fill))
            fill += 1
        await env.ingress_idle()
        await env.cycles(100)
        free = await env.free_blocks()
        env.log.info("filled %d descriptors at cycle %d, FREE_BLOCKS %d", fill, env.cycle, free)
    return fill, free


async def measure_window(env, window):
    """Run the measured window; its first and last cycle and the buffer fullness sampled."""
    start = env.cycle
    fullness = []
    while env.cycle - start < window:
        fullness.append(1 - await env.free_blocks() / N_BLOCK)
        await env.wait_cycles(SAMPLE)
    return start, env.cycle, fullness


def window_figures(env, start, end):
    """Handshakes, admitted descriptors, MPDUs dequeued and stations served in [start, end)."""
    handshakes = [stamp for stamp in env.ingress_cycles if start <= stamp < end]
    dropped = sum(1 for frame in env.model.frames.values()
                  if start <= frame.cycle < end and frame.state == RETURNED
                  and frame.status in (DROPPED, INVALID))
    batches = [batch for radio in env.radios for batch in radio.batches
               if start <= batch.beat_cycles[0] < end]
    dequeued = sum(1 for radio in env.radios for batch in radio.batches
                   for stamp in batch.beat_cycles[1:] if start <= stamp < end)
    served = {batch.sta for batch in batches}
    return len(handshakes), len(handshakes) - dropped, dequeued, served, len(batches)


@target("throughput")
async def target_throughput(dut):
    """120 M enqueues/s and 120 M MPDU dequeues/s together, 1,024 stations, buffer 90% full.

    The buffer is filled to 90% with the radios off. In the measured window
    the ingress offers exactly one descriptor every four cycles, spread over
    all 1,024 stations, and the three radios request batches whenever the
    MPDUs dequeued so far fall behind 0.28 per cycle. The radios lose 10% of
    the MPDUs, so about 0.25 descriptors per cycle are released and the fill
    stays near 90%. Every offered descriptor of the window but EDGE must be
    taken, as many MPDUs dequeued, and every station served in the window.
    """
    env = await start_env(dut, watchdog_cycles=1500000)
    rng = env.rng
    stations = list(range(N_STA))
    cfg = StationConfig(enable=True, radios=0b111, weight=1, max_bytes=1 << 20,
                        max_mpdus=THROUGHPUT_MPDUS, win=(1,) * 8)
    for sta in stations:
        await env.configure_station(sta, cfg)
    for sta in stations:
        for radio in range(3):
            await env.set_rate(radio, sta, 40000)
    await env.rate_source.wait()
    await env.cycles(80)

    # Fill with the radios off, in steps, until FREE_BLOCKS shows the fill
    fill, free_start = await fill_buffer(
        env, N_BLOCK * (1 - FILL * scale()),
        lambda index: (stations[index % N_STA], 0, rng.randint(60, 1500)), gain=0.5)

    # Offered load for the window and a little beyond
    window = scaled(WINDOW)
    env.ing.set_pause_generator(period([False, True, True, True]))
    for index in range(window // 4 + 1000):
        env.send(rng.choice(stations), 0, rng.randint(60, 1500))

    # Dequeue demand paced against the cycle count
    origin = env.cycle
    dequeued = env.model.stats

    def pace():
        return dequeued["mpdus"] < DEQ_PACE * (env.cycle - origin) + 32

    for radio in env.radios:
        radio.pace = pace
    await env.start_radios(acs=(BE,), txop=(20000, 20000), gap=(0, 0), loss=0.1,
                           delay=(10, 100), idle_gap=8)
    await env.cycles(500)

    # Measured window
    start, end, fullness = await measure_window(env, window)
    cycles = end - start
    enqueued, admitted, dequeued_window, served, batch_count = window_figures(env, start, end)
    offered = cycles // 4
    enq_rate, deq_rate = enqueued / cycles, dequeued_window / cycles
    low, high = min(fullness), max(fullness)

    env.report("target (a): enqueue and dequeue together", [
        ("stations enabled",            N_STA),
        ("stations served in window",   len(served)),
        ("batches in window",           batch_count),
        ("descriptors filled",          fill),
        ("buffer full before window",   f"{1 - free_start / N_BLOCK:.1%}"),
        ("window (cycles)",             cycles),
        ("offered in window",           offered),
        ("enqueues per cycle",          f"{enq_rate:.4f} ({enq_rate * CLOCK_MHZ:.1f} M/s),"
                                        f" {enqueued} taken, {admitted} admitted"),
        ("MPDU dequeues per cycle",     f"{deq_rate:.4f} ({deq_rate * CLOCK_MHZ:.1f} M/s)"),
        ("buffer full in window",       f"{low:.1%} to {high:.1%}"),
        ("radio loss",                  "10%"),
    ])
    print_target(env, f"(a) enqueue {enq_rate * CLOCK_MHZ:.1f} M/s and dequeue"
                      f" {deq_rate * CLOCK_MHZ:.1f} M/s concurrently at 480 MHz, buffer"
                      f" {low:.0%} to {high:.0%} full, {N_STA} stations, {len(served)} served,"
                      f" 10% loss, {cycles} cycles{scale_note()}"
                      f" (required 120 M/s each, buffer 90% full)")

    # Drain without pacing, then the ownership checks
    for radio in env.radios:
        radio.pace = None
    env.ing.clear_pause_generator()
    await env.drain(limit=600000)
    await env.check_quiescent(counters=False, tim=False)
    assert enqueued >= offered - EDGE, \
        f"{enqueued} descriptors taken in {cycles} cycles, offered {offered} (one every four" \
        f" cycles), at most {EDGE} fewer allowed"
    assert dequeued_window >= offered - EDGE, \
        f"{dequeued_window} MPDUs dequeued in {cycles} cycles, required {offered} (one every" \
        f" four cycles) less {EDGE}"
    assert admitted == enqueued, f"{enqueued - admitted} descriptors of the window dropped"
    if scale() == 1:
        assert len(served) == N_STA, f"{len(served)} of {N_STA} stations served in the window"
        assert 0.85 <= low and high <= 0.95, \
            f"buffer {low:.1%} to {high:.1%} full in the window, not about 90%"


# ============================================================================
# (a) with radios that ask whenever they may
# ============================================================================

EAGER_CODE    = 20000
EAGER_TXOP    = 64000
EAGER_LENGTHS = (40, 400)
EAGER_DELAY   = (0, 40)
EAGER_LOSS    = 0.1
EAGER_MPDUS   = 32


@target("throughput_eager")
async def target_throughput_eager(dut):
    """Target (a) with radios that request AC 1 whenever o_req_ready is high.

    All 1,024 stations on radios 0 to 2, weight 1, rate code 20,000, QUANTUM
    65,535 on every AC. The buffer is filled to 90% with 40 to 400-byte
    descriptors over random station-TIDs. For 40,000 cycles the host offers
    one descriptor every four cycles (best effort TIDs 0 and 3 of random
    stations), and each radio requests AC 1 with TXOP 64,000 whenever it may,
    returning each completion 0 to 40 cycles after the batch's last beat with
    10% of the MPDUs lost. Required: 0.25 per cycle admitted, 0.25 per cycle
    dequeued and 0.25 per cycle completed, each less EDGE.
    """
    await eager_window(dut, "radios asking whenever they may", "eager radios", acs=(BE,),
                       tids=(0, 3))


@target("throughput_eager_acs")
async def target_throughput_eager_acs(dut):
    """Target (a) with eager radios that draw the AC of each request at random.

    The settings of throughput_eager, except that the host offers to any TID
    of a random station and each request names a random AC, so that batches
    come from all four ACs and every TID.
    """
    await eager_window(dut, "eager radios on random ACs", "eager radios on random ACs",
                       acs=(0, 1, 2, 3), tids=tuple(range(8)))


async def eager_window(dut, title, label, acs, tids):
    env = await start_env(dut, watchdog_cycles=6000000)
    rng = env.rng
    stations = list(range(N_STA))
    for ac in range(4):
        await env.configure_ac(ac, quantum=65535)
    cfg = StationConfig(enable=True, radios=0b111, weight=1, max_bytes=1 << 20,
                        max_mpdus=EAGER_MPDUS, win=(1,) * 8)
    for sta in stations:
        await env.configure_station(sta, cfg)
    for sta in stations:
        for radio in range(3):
            await env.set_rate(radio, sta, EAGER_CODE)
    await env.rate_source.wait()
    await env.cycles(80)
    fill, free_start = await fill_buffer(
        env, N_BLOCK * (1 - FILL * scale()),
        lambda index: (rng.choice(stations), rng.randrange(8), rng.randint(*EAGER_LENGTHS)))

    window = scaled(WINDOW)
    env.ing.set_pause_generator(period([False, True, True, True]))
    for index in range(window // 4 + 1000):
        env.send(rng.choice(stations), rng.choice(tids), rng.randint(*EAGER_LENGTHS))
    times = CompletionTimes(env)
    await env.start_radios(acs=acs, txop=(EAGER_TXOP, EAGER_TXOP), gap=(0, 0),
                           loss=EAGER_LOSS, delay=EAGER_DELAY, idle_gap=4)
    await env.cycles(500)

    start, end, fullness = await measure_window(env, window)
    cycles = end - start
    enqueued, admitted, dequeued_window, served, batch_count = window_figures(env, start, end)
    completed = times.completed_mpdus(start, end)
    offered = cycles // 4
    low, high = min(fullness), max(fullness)
    stall = max(times.stalled.values())
    tready_low = max(times.tready_low.values())
    env.report(f"target (a), {title}", [
        ("stations enabled",            N_STA),
        ("stations served in window",   len(served)),
        ("batches in window",           batch_count),
        ("descriptors filled",          fill),
        ("buffer full before window",   f"{1 - free_start / N_BLOCK:.1%}"),
        ("window (cycles)",             cycles),
        ("offered in window",           offered),
        ("taken per cycle",             f"{enqueued / cycles:.4f}"),
        ("admitted per cycle",          f"{admitted / cycles:.4f}"),
        ("MPDUs dequeued per cycle",    f"{dequeued_window / cycles:.4f}"),
        ("MPDUs completed per cycle",   f"{completed / cycles:.4f}"),
        ("buffer full in window",       f"{low:.1%} to {high:.1%}"),
        ("longest o_ba_tready low with a completion offered",
         f"{stall[0]} cycles from cycle {stall[1]}"),
        ("longest o_ba_tready low",     f"{tready_low[0]} cycles from cycle {tready_low[1]}"),
    ])
    print_target(env, f"(a) {label}: admitted {admitted / cycles * CLOCK_MHZ:.1f} M/s,"
                      f" dequeued {dequeued_window / cycles * CLOCK_MHZ:.1f} M/s, completed"
                      f" {completed / cycles * CLOCK_MHZ:.1f} M/s at 480 MHz, {N_STA} stations,"
                      f" {len(served)} served, buffer {low:.0%} to {high:.0%} full, longest"
                      f" o_ba_tready low with a completion offered {stall[0]} cycles,"
                      f" {cycles} cycles{scale_note()} (required 120 M/s each)")
    figures = []
    for name, count in (("admitted", admitted), ("dequeued", dequeued_window),
                        ("completed", completed)):
        if count < offered - EDGE:
            figures.append(f"{count / cycles:.4f} per cycle {name} ({count} in {cycles}"
                           f" cycles)")
    assert not figures, "required 0.25 per cycle less " + str(EDGE) + ": " + "; ".join(figures)

    times.stop()
    env.ing.clear_pause_generator()
    await env.start_radios(acs=(0, 1, 2, 3), txop=(EAGER_TXOP, EAGER_TXOP), gap=(0, 0),
                           loss=0.0, delay=(10, 40), idle_gap=8)
    await env.drain(limit=3000000)
    await env.check_quiescent(counters=False, tim=False)


# ============================================================================
# (b) Batch latency and MPDU rate
# ============================================================================

LATENCY_MAX = 40
RATE_MIN    = 0.8
SIZES       = [1, 2, 3, 7, 64, 255, 1024]


class Eligibility:
    """When a station's previous batch stops holding it back, as seen at the ports.

    A station has no batch in flight once its completion was taken and every
    completion record of that batch has left the egress port. The cycle is
    the later of the completion handshake and the last of those records, and
    is None while either is still to come.
    """

    def __init__(self, radio, batch):
        self.batch = batch
        self.handshake = cocotb.start_soon(radio.accepted(batch))

    def __call__(self):
        if not self.handshake.done():
            return None
        frames = self.batch.frames
        if any(frame.state == RELEASING for frame in frames):
            return None
        records = [frame.returned_cycle for frame in frames if frame.returned_cycle is not None]
        return max([self.handshake.result()] + records)


@target("batch")
async def target_batch_rate(dut):
    """First MPDU within 40 cycles and 0.8 MPDU per cycle, batches of 1 to 1,024, three radios.

    Each radio has its own station. The MPDU limit sets the batch size, and
    the three radios request in the same cycle. The first pass is acknowledged
    in full, the second loses 10%, so that its batches start with retries.
    The bound on linking runs from when the station became servable again
    after its previous batch, which for large batches is well after the
    requests start, because the three completions share the egress port.
    """
    env = await start_env(dut, watchdog_cycles=400000)
    await env.configure_ac(BE, txop=TXOP_MAX, quantum=65535)
    cfgs = {}
    for radio in range(3):
        sta = 100 + radio
        cfgs[sta] = await env.configure_station(sta, StationConfig(
            enable=True, radios=1 << radio, weight=15, max_bytes=(1 << 24) - 1,
            max_mpdus=1, win=(2,) * 8))
        await env.set_rate(radio, sta, 65535)
    await env.rate_source.wait()
    per_station = sum(SIZES) * 2 + 64
    for _ in range(per_station):
        for radio in range(3):
            env.send(100 + radio, 0, 100)
    await env.ingress_idle()

    rows = []
    worst_latency, worst_rate, largest, worst_offer = 0, math.inf, 0, 0
    problems = []
    eligible = [None] * 3
    for loss, sizes in ((0.0, SIZES), (0.1, SIZES)):
        for size in sizes:
            for sta, cfg in cfgs.items():
                await env.configure_station(sta, cfg.__class__(**{**cfg.__dict__,
                                                                  "max_mpdus": size}))
            await env.cycles(40)
            env.log.info("batches of %d, loss %g, at cycle %d", size, loss, env.cycle)
            tasks = [cocotb.start_soon(radio.request_batch(BE, TXOP_MAX, since=eligible[index]))
                     for index, radio in enumerate(env.radios)]
            for radio, task in zip(env.radios, tasks):
                request_cycle, beats, batch = await task
                if batch is None:
                    # Keep measuring the batch once it comes, and fail at the end
                    problems.append(f"radio {radio.index}: no batch of {size} within the"
                                    f" linking bound, {len(radio.attempts)} requests answered with"
                                    f" reason {beats[0][0] >> 15 & 7}")
                    request_cycle, beats, batch = await radio.request_batch(BE, TXOP_MAX,
                                                                            bound=20000)
                    assert batch is not None, f"radio {radio.index} got no batch"
                # Wait from when both the station and the radio were ready
                since = eligible[radio.index]() if eligible[radio.index] else None
                asked = radio.attempts[0][0] if radio.attempts else request_cycle
                offer = max(0, request_cycle - max(asked, since if since is not None else asked))
                worst_offer = max(worst_offer, offer)
                count = len(batch.frames)
                latency = beats[1][1] - request_cycle
                span = beats[-1][1] - beats[1][1]
                rate = (count - 1) / span if span else math.inf
                worst_latency = max(worst_latency, latency)
                largest = max(largest, count)
                if count > 1:
                    worst_rate = min(worst_rate, rate)
                retries = sum(1 for frame in batch.frames if frame.failures)
                rows.append((f"radio {radio.index}, {count:4d} MPDUs, {retries:3d} retries",
                             f"first MPDU {latency:3d} cycles,"
                             f" {'-' if count == 1 else f'{rate:.3f}'} MPDU/cycle,"
                             f" linked {offer:4d} cycles after servable"))
                if latency > LATENCY_MAX:
                    problems.append(f"radio {radio.index}: first MPDU {latency} cycles after"
                                    f" the request")
                if count > 1 and span > (count - 1) / RATE_MIN:
                    problems.append(f"radio {radio.index}: {count} MPDUs at {rate:.3f} per"
                                    f" cycle")
                radio.complete(batch, lost={sn for sn in batch.sns if env.rng.random() < loss})
                eligible[radio.index] = Eligibility(radio, batch)
            await env.cycles(300)

    env.report("target (b): batch latency and rate, three radios at once", rows)
    late = sum(1 for problem in problems if "linking bound" in problem)
    bound = env.model.linked_bound()
    print_target(env, f"(b) first MPDU at most {worst_latency} cycles after the request,"
                      f" MPDU rate at least {worst_rate:.3f} per cycle, batches of 1 to"
                      f" {largest} MPDUs on three radios at once, servable station linked"
                      f" within {worst_offer} cycles, {late} of"
                      f" {2 * 3 * len(SIZES)} past the linking bound of {bound}"
                      f" (required 40 cycles or fewer and 0.8 per cycle or more)")
    for radio in env.radios:
        radio.configure(acs=(BE,), txop=(TXOP_MAX, TXOP_MAX), loss=0.0)
        radio.start()
    await env.drain(limit=200000)
    await env.check_quiescent()
    assert largest == 1024, f"largest batch {largest} MPDUs, 1,024 were asked for"
    assert not problems, "; ".join(problems)


# ============================================================================
# (c) Airtime fairness
# ============================================================================

FAIR_BATCHES = 4000
FAIR_WARMUP  = 300
FAIR_ERROR   = 0.03
FAIR_DEPTH   = 128     # most frames kept queued per TID


async def keep_backlogged(env, stations, depth, length_of):
    """Top up both BE TIDs of every station to its depth, for ever."""
    while True:
        # Top up only once the last frames were taken, which the model then counts
        if env.ing.empty():
            for sta in stations:
                for tid in (0, 3):
                    queue = env.model.queue(sta, tid)
                    short = depth[sta] - len(queue.fresh) - len(queue.retries)
                    for _ in range(max(0, short)):
                        env.send(sta, tid, length_of(sta))
        await Timer(CLOCK_NS * 100, unit="ns")


def shadow_rounds(batches, weights, quantum, txop):
    """Round number of every batch, from a shadow of the deficits.

    A station served with a shadow deficit of zero or less must have been
    credited since its last batch, which happens once per round. The round
    of a batch is the largest credit count so far. Measured airtime stands in
    for the estimate and its correction, so a decision near zero can differ
    from the block, which shifts a boundary by a batch or two.
    """
    deficit = {sta: 0 for sta in weights}
    credits = {sta: 0 for sta in weights}
    rounds, current = [], 0
    for batch in batches:
        credit = weights[batch.sta] * quantum
        if deficit[batch.sta] <= 0:
            deficit[batch.sta] += credit
            credits[batch.sta] += 1
            current = max(current, credits[batch.sta])
        limit = credit + txop
        deficit[batch.sta] = max(-limit, min(limit, deficit[batch.sta] - batch.measured))
        rounds.append(current)
    return rounds


@target("fairness")
async def target_fairness(dut):
    """Airtime shares of 64 backlogged stations, weights 1 to 4, rates 4 to 65,535.

    QUANTUM is 1,100 and TXOP_LIMIT 4,400, so WEIGHT x QUANTUM lies between
    QUANTUM and TXOP_LIMIT. Each station sends MPDUs of one length, the
    largest whose airtime with the overhead fits in QUANTUM, which is the
    limit the fairness rule allows. Shares come from the measured airtime
    returned by the radio, which has 5% jitter. A round takes about 120
    batches, so the window of 4,000 batches holds only about 33 whole rounds
    and cuts one at each end. A plain deficit round robin in Python with these
    settings reaches 3.8% to 5.6% over the window and 2.1% to 3.0% over the
    whole rounds inside it, over 20 seeds of jitter and ring order. The
    requirement is checked on the window, and the whole-round figure, with
    rounds found from a shadow of the deficits, is reported beside it.
    """
    env = await start_env(dut, watchdog_cycles=3000000)
    overhead, quantum, txop = 32, 1100, 4400
    await env.set_overhead(0, overhead)
    await env.configure_ac(BE, txop=txop, quantum=quantum)
    stations = list(range(200, 264))
    codes = [4, 65535] + [int(round(4 * (65535 / 4) ** (index / 61))) for index in range(62)]
    env.rng.shuffle(codes)
    code_of, lengths, weights, depth = {}, {}, {}, {}
    for sta, code in zip(stations, codes):
        largest = (quantum - overhead) * code // 512 - 8
        lengths[sta] = max(1, min(11454, largest))
        mpdu_air = Fraction(512 * mpdu_cost(lengths[sta]), code)
        assert overhead + mpdu_air <= quantum
        depth[sta] = min(FAIR_DEPTH, 2 * int((txop - overhead) / mpdu_air) + 8)
        weights[sta] = env.rng.randint(1, 4)
        code_of[sta] = code
        await env.configure_station(sta, StationConfig(
            enable=True, radios=0b001, weight=weights[sta], max_bytes=(1 << 24) - 1,
            max_mpdus=1024, win=(2,) * 8))
        await env.set_rate(0, sta, code)
    await env.rate_source.wait()
    await env.cycles(80)

    # Keep every station backlogged on both BE TIDs, with room for two full batches.
    # Deeper queues only lengthen the drain, which is slow for the low rates.
    # Every queue is full before the radio starts, so that no station joins late
    feeding = cocotb.start_soon(keep_backlogged(env, stations, depth, lengths.__getitem__))
    await env.cycles(10)
    await env.ingress_idle()
    await env.cycles(100)
    radio = env.radios[0]
    radio.configure(acs=(BE,), txop=(TXOP_MAX, TXOP_MAX), gap=(0, 0), loss=0.05,
                    delay=(10, 60), jitter=0.05)
    radio.start()
    batches = scaled(FAIR_BATCHES)
    while len(radio.batches) < FAIR_WARMUP + batches:
        await env.wait_cycles(2000)
        if env.cycle % 50000 < 2000:
            env.log.info("%d batches at cycle %d", len(radio.batches), env.cycle)
    radio.running = False
    measured = radio.batches[FAIR_WARMUP:FAIR_WARMUP + batches]
    feeding.cancel()
    await radio.stop()

    # Batch sequence beside the results, for study of the window edge
    results = os.environ.get("COCOTB_RESULTS_FILE")
    if results:
        with open(os.path.join(os.path.dirname(results), "fairness_batches.json"), "w") as handle:
            json.dump({"stations": {sta: [weights[sta], code_of[sta], lengths[sta]]
                                    for sta in stations},
                       "batches": [[batch.sta, batch.tid, len(batch.frames), batch.size,
                                    batch.measured] for batch in radio.batches]}, handle)

    # Shares over the window, and over the whole rounds inside it
    errors = share_errors(measured, weights)
    rounds = shadow_rounds(radio.batches, weights, quantum, txop)
    low, high = rounds[FAIR_WARMUP] + 1, rounds[FAIR_WARMUP + batches - 1] - 1
    inside = [batch for batch, number in zip(radio.batches[FAIR_WARMUP:FAIR_WARMUP + batches],
                                             rounds[FAIR_WARMUP:]) if low <= number <= high]
    round_errors = share_errors(inside, weights)
    worst_sta = max(stations, key=lambda sta: abs(errors[sta]))
    worst = abs(errors[worst_sta])
    round_sta = max(stations, key=lambda sta: abs(round_errors[sta]))
    rows = []
    for sta in sorted(stations, key=lambda sta: code_of[sta]):
        count = sum(1 for batch in measured if batch.sta == sta)
        rows.append((f"station {sta} weight {weights[sta]} code {code_of[sta]:5d}",
                     f"{count:3d} batches, share error {errors[sta]:+.2%}, over whole rounds"
                     f" {round_errors[sta]:+.2%}"))
    rows.append((f"whole rounds {low} to {high}", f"{len(inside)} batches, worst station"
                 f" {round_sta} at {round_errors[round_sta]:+.2%}"))
    env.report("target (c): airtime fairness", rows)
    print_target(env, f"(c) airtime share within {worst:.2%} of the weighted share over"
                      f" {len(measured)} batches, 64 stations, weights 1 to 4, codes 4 to"
                      f" 65,535{scale_note()} (required 3%), {abs(round_errors[round_sta]):.2%}"
                      f" over the {high - low + 1} whole rounds inside the window")

    # Drain at the top rate, because the slow stations send one MPDU per batch
    await restore_rates(env, stations, code=65535)
    radio.start()
    await env.drain(limit=2000000)
    await env.check_quiescent(counters=False)
    assert len(measured) == batches
    assert worst <= FAIR_ERROR, f"airtime share of station {worst_sta} off by {worst:.2%}"


# ============================================================================
# (c') Airtime fairness with deployment frame lengths
# ============================================================================

DEPLOY_QUANTUM  = 16000   # 1 ms
DEPLOY_TXOP     = 64000   # 4 ms, the reset value
DEPLOY_OVERHEAD = 640     # 40 us, the reset value
DEPLOY_BATCHES  = 4000
DEPLOY_WARMUP   = 300
DEPLOY_ERROR    = 0.03
DEPLOY_JITTER   = 0.05
DEPLOY_SEED     = 7       # weights and ring order, fixed before the first run


def deploy_length(code):
    """MPDU length that an access point sends at a rate code.

    Below code 52 (13 Mb/s, the DSSS and basic OFDM rates) the frames are
    short ones, TCP acknowledgements and management frames, 100 bytes with
    CCMP. From there to code 4,000 (1 Gb/s) each MPDU carries one 1,500-byte
    MSDU, 1,538 bytes with its header, LLC and FCS. At 1 Gb/s and above the
    MPDU is an A-MSDU of the largest size, 11,454 bytes.
    """
    if code < 52:
        return 100
    if code < 4000:
        return 1538
    return 11454


def deploy_plan():
    """Stations, weights, codes and lengths, and the quantization floor of each station."""
    import random
    rng = random.Random(DEPLOY_SEED)
    codes = [4, 65535] + [int(round(4 * (65535 / 4) ** (index / 61))) for index in range(62)]
    rng.shuffle(codes)
    stations = list(range(200, 264))
    plan = {}
    for sta, code in zip(stations, codes):
        length = deploy_length(code)
        mpdu_air = Fraction(512 * mpdu_cost(length), code)
        weight = rng.randint(1, 4)
        while DEPLOY_OVERHEAD + mpdu_air > weight * DEPLOY_QUANTUM:
            weight += 1
        plan[sta] = dict(code=code, length=length, weight=weight, mpdu_air=mpdu_air)

    # About one batch per station and round, so the window holds this many rounds
    batches_per_round = 0
    for entry in plan.values():
        credit_bytes = (entry["weight"] * DEPLOY_QUANTUM - DEPLOY_OVERHEAD) * entry["code"] / 512
        mpdus = max(1, credit_bytes / mpdu_cost(entry["length"]))
        batches_per_round += max(1, math.ceil(mpdus / 1024))
    rounds = DEPLOY_BATCHES / batches_per_round
    for entry in plan.values():
        share = rounds * entry["weight"] * DEPLOY_QUANTUM
        entry["floor_mpdu"] = float((DEPLOY_OVERHEAD + entry["mpdu_air"]) / share)
        entry["floor_credit"] = entry["weight"] * DEPLOY_QUANTUM / share
    return plan, rounds


@target("fairness_deploy")
async def target_fairness_deploy(dut):
    """Airtime shares of 64 backlogged stations at deployment frame lengths, rates 4 to 65,535.

    Settings, chosen before the first run and kept: QUANTUM 16,000 (1 ms),
    TXOP_LIMIT 64,000 (4 ms) and OVERHEAD 640 (40 us), the last two the reset
    values. The quantum is the smallest multiple of 1,000 for which a weight
    of 1 covers a 1,538-byte MPDU with the overhead at code 52, and weight x
    quantum stays within TXOP_LIMIT for weights up to 4, so the fairness rule
    holds for every station. Lengths follow deploy_length(). Weights are drawn
    from 1 to 4 with a fixed seed and raised only where the rule needs it.
    The radio asks for the whole TXOP_LIMIT, windows are 1,024 and the byte
    limit is the largest, so that B2 alone ends most batches and each station
    takes about one batch per round. Shares are measured over 4,000 batches
    after 300, from the measured airtime with 5% jitter and 5% loss.

    The quantization floor of a station is its largest MPDU airtime and its
    weight x quantum, each as a fraction of its weighted share over the
    window. With about one batch per station and round the window holds about
    60 rounds, so the weight x quantum floor is about 1.6% for every station,
    and the MPDU floor is at most that. Both are printed per station before
    the run.
    """
    plan, rounds = deploy_plan()
    floor_credit = max(entry["floor_credit"] for entry in plan.values())
    floor_mpdu = max(entry["floor_mpdu"] for entry in plan.values())
    settings = [
        f"QUANTUM {DEPLOY_QUANTUM}, TXOP_LIMIT {DEPLOY_TXOP}, OVERHEAD {DEPLOY_OVERHEAD},"
        f" {DEPLOY_BATCHES} batches after {DEPLOY_WARMUP}, seed {DEPLOY_SEED}",
        f"about {rounds:.1f} rounds in the window",
        f"quantization floor: weight x quantum at most {floor_credit:.2%}, largest MPDU"
        f" airtime at most {floor_mpdu:.2%} of the weighted share",
    ]
    for line in settings:
        print(f"SETTINGS fairness_deploy: {line}", flush=True)
    for sta, entry in sorted(plan.items(), key=lambda item: item[1]["code"]):
        print(f"SETTINGS fairness_deploy: station {sta} code {entry['code']:5d} length"
              f" {entry['length']:5d} weight {entry['weight']} floors"
              f" {entry['floor_mpdu']:.2%} (MPDU) {entry['floor_credit']:.2%} (credit)",
              flush=True)

    env = await start_env(dut, watchdog_cycles=8000000)
    await env.set_overhead(0, DEPLOY_OVERHEAD)
    await env.configure_ac(BE, txop=DEPLOY_TXOP, quantum=DEPLOY_QUANTUM)
    weights, depth = {}, {}
    for sta, entry in plan.items():
        assert DEPLOY_OVERHEAD + entry["mpdu_air"] <= entry["weight"] * DEPLOY_QUANTUM \
            <= DEPLOY_TXOP, f"station {sta} breaks the fairness rule"
        weights[sta] = entry["weight"]
        credit_bytes = (entry["weight"] * DEPLOY_QUANTUM - DEPLOY_OVERHEAD) * entry["code"] / 512
        depth[sta] = min(1100, int(credit_bytes / mpdu_cost(entry["length"])) + 4)
        await env.configure_station(sta, StationConfig(
            enable=True, radios=0b001, weight=entry["weight"], max_bytes=(1 << 24) - 1,
            max_mpdus=1024, win=(2,) * 8))
        await env.set_rate(0, sta, entry["code"])
    await env.rate_source.wait()
    await env.cycles(80)

    feeding = cocotb.start_soon(keep_backlogged(env, plan, depth,
                                                lambda sta: plan[sta]["length"]))
    await env.cycles(10)
    await env.ingress_idle()
    await env.cycles(100)
    radio = env.radios[0]
    radio.configure(acs=(BE,), txop=(DEPLOY_TXOP, DEPLOY_TXOP), gap=(0, 0), loss=0.05,
                    delay=(10, 60), jitter=DEPLOY_JITTER)
    radio.start()
    while len(radio.batches) < DEPLOY_WARMUP + DEPLOY_BATCHES:
        await env.wait_cycles(4000)
    radio.running = False
    measured = radio.batches[DEPLOY_WARMUP:DEPLOY_WARMUP + DEPLOY_BATCHES]
    feeding.cancel()
    await radio.stop()

    errors = share_errors(measured, weights)
    worst_sta = max(plan, key=lambda sta: abs(errors[sta]))
    worst = abs(errors[worst_sta])
    rows = []
    for sta in sorted(plan, key=lambda sta: plan[sta]["code"]):
        count = sum(1 for batch in measured if batch.sta == sta)
        rows.append((f"station {sta} weight {weights[sta]} code {plan[sta]['code']:5d}",
                     f"{count:3d} batches, share error {errors[sta]:+.2%}"))
    env.report("target (c'): airtime fairness at deployment frame lengths", rows)
    print_target(env, f"(c') airtime share within {worst:.2%} of the weighted share over"
                      f" {len(measured)} batches, 64 stations, weights 1 to 4, codes 4 to"
                      f" 65,535 at deployment frame lengths, quantization floor"
                      f" {floor_credit:.2%}{scale_note()} (required 3%)")
    await restore_rates(env, list(plan), code=65535)
    radio.start()
    await env.drain(limit=4000000)
    await env.check_quiescent(counters=False)
    assert worst <= DEPLOY_ERROR, f"airtime share of station {worst_sta} off by {worst:.2%}"


# ============================================================================
# (d) Batch airtime estimate
# ============================================================================

AIRTIME_ERROR = Fraction(5, 10000)

# Rate code, MPDU length and count of the measured batch. Each estimate is
# at least 4,000 units of 1/16 us, so that the whole-unit rounding of the
# deficit in B2 stays within half the tolerance. Below code 200 one tiny MPDU
# of the second batch is worth more than 0.05%, so slower rates are left to
# the reciprocal unit test.
AIRTIME_CASES = [
    (65535, 11454, 100),
    (65535, 11454, 60),
    (40000, 11454, 40),
    (20000, 11454, 30),
    (12345, 11454, 12),
    (4801,  11454, 8),
    (1000,  5000,  10),
    (200,   2000,  20),
]


@target("airtime")
async def target_airtime(dut):
    """Batch airtime estimate within 0.05% of the exact value, shown through the deficit.

    A probe station's first batch is cut by its byte limit and charged its
    estimate at close. Its second batch, on the other TID of the AC, is cut by
    B2, which brackets the deficit left by the estimate and so the estimate
    itself to about one unit of 1/16 us.
    """
    env = await start_env(dut, watchdog_cycles=1500000)
    rows = []
    failures = []
    worst = Fraction(0)
    for index, (code, length, count) in enumerate(AIRTIME_CASES):
        probe = Probe(env, sta=300 + index, code=code, big_length=length, big_count=count)
        await probe.setup()
        first = await probe.first_batch()
        await env.cycles(100)
        low, high = await probe.second_batch()
        exact = probe.estimate
        # floor(D) in [low, high) and D = credit - estimate
        shown_low, shown_high = probe.credit - high, probe.credit - low
        error_low, error_high = shown_low / exact - 1, shown_high / exact - 1
        closest = 0 if error_low <= 0 <= error_high else min(abs(error_low), abs(error_high))
        bound = max(abs(error_low), abs(error_high))
        worst = max(worst, bound)
        rows.append((f"code {code:5d}, {probe.first_size:7d} bytes, {float(exact) / 16:8.1f} us",
                     f"error in ({float(error_low):+.4%}, {float(error_high):+.4%}]"))
        if closest > AIRTIME_ERROR or bound > AIRTIME_ERROR:
            failures.append(f"code {code}: estimate error in ({float(error_low):+.4%},"
                            f" {float(error_high):+.4%}]")
        env.radios[0].complete(first, lost=set())
        env.radios[0].complete(probe.second, lost=set())
        env.radios[0].configure(acs=(2,), txop=(TXOP_MAX, TXOP_MAX), loss=0.0)
        env.radios[0].start()
        await env.drain(limit=200000)
    env.report("target (d): batch airtime estimate", rows)
    print_target(env, f"(d) batch airtime estimate within {float(worst):.4%} of the exact value"
                      f" for codes 200 to 65,535, bound set by the resolution of the deficit"
                      f" probe (required 0.05%)")
    await env.check_quiescent()
    assert not failures, "; ".join(failures)
