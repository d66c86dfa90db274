# ============================================================================
# test_top_targets.py  Measured performance targets
# ============================================================================

import math
import os
from fractions import Fraction

import cocotb
from cocotb.triggers import Timer

from model.aud_model import StationConfig
from model.records import BE, N_BLOCK, SLOTS, mpdu_cost
from tb.env import CLOCK_NS, start_env
from tb.probe import TXOP_MAX, Probe

CLOCK_MHZ = 480


def scale(default):
    """Descriptor counts can be scaled down with AUD_TARGET_SCALE for a quick run."""
    return max(1, int(default * float(os.environ.get("AUD_TARGET_SCALE", "1"))))


def period(pattern):
    while True:
        yield from pattern


@cocotb.test()
async def target_throughput(dut):
    """120 M enqueues/s and 120 M MPDU dequeues/s together, buffer about 90% full, loss on.

    256 stations on one TID each and three radios. The ingress offers exactly
    one descriptor every four cycles during the measurement window.
    """
    env = await start_env(dut, watchdog_cycles=2000000)
    stations = list(range(256))
    cfg = StationConfig(enable=True, radios=0b111, weight=2, max_bytes=1 << 20, max_mpdus=24,
                        win=(2,) * 8)
    for sta in stations:
        await env.configure_station(sta, cfg)
    for sta in stations:
        for radio in range(3):
            await env.set_rate(radio, sta, 40000)
    await env.rate_source.wait()
    await env.cycles(80)

    # Fill to 90%
    fill = scale(int(N_BLOCK * SLOTS * 0.9))
    for index in range(fill):
        env.send(stations[index % len(stations)], 0, 200)
    await env.ingress_idle()
    free = await env.free_blocks()
    env.log.info("filled %d descriptors, FREE_BLOCKS %d", fill, free)

    # Measurement window
    window = scale(24000)
    offered = window // 4
    env.ing.set_pause_generator(period([False, True, True, True]))
    for index in range(offered):
        env.send(stations[(index * 7) % len(stations)], 0, 200)
    await env.start_radios(acs=(BE,), txop=(20000, 20000), gap=(150, 200), loss=0.1,
                           delay=(10, 100))
    await env.cycles(400)
    start = env.cycle
    enq_start = len(env.ingress_cycles)
    deq_start = env.model.stats["mpdus"]
    await env.wait_cycles(window - 400)
    cycles = env.cycle - start
    enqueued = sum(1 for stamp in env.ingress_cycles[enq_start:] if stamp >= start)
    dequeued = env.model.stats["mpdus"] - deq_start
    free_end = await env.free_blocks()
    enq_rate, deq_rate = enqueued / cycles, dequeued / cycles
    fullness = 1 - free_end / N_BLOCK
    env.report("target (a): enqueue and dequeue together", [
        ("window (cycles)", cycles),
        ("enqueues per cycle", f"{enq_rate:.4f} ({enq_rate * CLOCK_MHZ:.1f} M/s)"),
        ("MPDU dequeues per cycle", f"{deq_rate:.4f} ({deq_rate * CLOCK_MHZ:.1f} M/s)"),
        ("buffer full at the end", f"{fullness:.1%}"),
        ("target", "0.25 per cycle each (120 M/s), buffer about 90% full"),
    ])
    env.ing.clear_pause_generator()
    await env.drain(limit=1500000)
    await env.check_quiescent(counters=False)
    assert enq_rate >= 0.245, f"enqueue rate {enq_rate:.4f} per cycle below 0.25"
    assert deq_rate >= 0.245, f"dequeue rate {deq_rate:.4f} per cycle below 0.25"
    assert fullness >= 0.85, f"buffer only {fullness:.1%} full during the window"


@cocotb.test()
async def target_batch_rate(dut):
    """First MPDU within 40 cycles and 0.8 MPDU per cycle, batches of 1 to 1,024, three radios.

    Loss of 10% makes the batch after each completion start with retries.
    """
    env = await start_env(dut, watchdog_cycles=600000)
    sizes = [1, 2, 3, 7, 64, 255, 1024]
    per_station = sum(sizes) * 2 + 64
    cfgs = {}
    for radio in range(3):
        sta = 100 + radio
        cfgs[sta] = await env.configure_station(sta, StationConfig(
            enable=True, radios=1 << radio, weight=15, max_bytes=(1 << 24) - 1,
            max_mpdus=1, win=(2,) * 8))
        await env.set_rate(radio, sta, 65535)
    await env.configure_ac(BE, txop=TXOP_MAX, quantum=65535)
    for index in range(per_station):
        for radio in range(3):
            env.send(100 + radio, 0, 100)
    await env.ingress_idle()

    rows = []
    worst_latency, worst_rate = 0, math.inf
    for size in sizes + sizes:
        for sta, cfg in cfgs.items():
            await env.configure_station(sta, cfg.__class__(**{**cfg.__dict__, "max_mpdus": size}))
        await env.cycles(40)
        tasks = [cocotb.start_soon(radio.request_batch(BE, TXOP_MAX)) for radio in env.radios]
        for radio, task in zip(env.radios, tasks):
            request_cycle, beats, batch = await task
            assert batch is not None, f"radio {radio.index} got an empty batch"
            count = len(batch.frames)
            latency = beats[1][1] - request_cycle
            span = beats[-1][1] - beats[1][1]
            allowed = math.ceil((count - 1) / 0.8)
            rate = (count - 1) / span if span else math.inf
            worst_latency = max(worst_latency, latency)
            if count > 1:
                worst_rate = min(worst_rate, rate)
            rows.append((f"radio {radio.index} {count:4d} MPDUs ({batch.frames[0].failures}"
                         f" retries first)", f"first MPDU {latency:3d} cycles,"
                         f" {'-' if count == 1 else f'{rate:.3f}'} MPDU/cycle"))
            assert latency <= 40, f"first MPDU {latency} cycles after the request"
            assert span <= allowed, f"{count} MPDUs took {span} cycles after the first," \
                                    f" 0.8 per cycle allows {allowed}"
            radio.complete(batch)
        await env.cycles(300)
    rows.append(("worst first MPDU (cycles)", worst_latency))
    rows.append(("worst MPDU rate (per cycle)", f"{worst_rate:.3f}"))
    env.report("target (b): batch latency and rate, three radios at once", rows)
    for radio in env.radios:
        radio.configure(acs=(BE,), txop=(TXOP_MAX, TXOP_MAX))
        radio.start()
    await env.drain(limit=200000)
    await env.check_quiescent()


@cocotb.test()
async def target_fairness(dut):
    """Airtime shares of 64 backlogged stations, weights 1 to 4, over 4,000 batches.

    Rates run from code 4 to 65,535. WEIGHT x QUANTUM is at least the airtime of
    every station's largest MPDU and at most TXOP_LIMIT.
    """
    env = await start_env(dut, watchdog_cycles=3000000)
    overhead, quantum, txop = 32, 1100, 4400
    await env.set_overhead(0, overhead)
    await env.configure_ac(BE, txop=txop, quantum=quantum)
    stations = list(range(200, 264))
    codes = [4, 65535] + [int(round(4 * (65535 / 4) ** (index / 61))) for index in range(62)]
    env.rng.shuffle(codes)
    lengths, weights = {}, {}
    for sta, code in zip(stations, codes):
        weight = env.rng.randint(1, 4)
        largest = (quantum - overhead) * code // 512 - 8
        lengths[sta] = max(1, min(11454, largest))
        assert overhead + Fraction(512 * mpdu_cost(lengths[sta]), code) <= quantum
        weights[sta] = weight
        await env.configure_station(sta, StationConfig(
            enable=True, radios=0b001, weight=weight, max_bytes=(1 << 24) - 1, max_mpdus=1024,
            win=(2,) * 8))
        await env.set_rate(0, sta, code)
    await env.rate_source.wait()
    await env.cycles(80)

    # Keep every station backlogged on both BE TIDs
    async def feeder():
        while True:
            for sta in stations:
                for tid in (0, 3):
                    queue = env.model.queue(sta, tid)
                    short = 24 - len(queue.fresh) - len(queue.retries)
                    for _ in range(max(0, short)):
                        env.send(sta, tid, lengths[sta])
            await Timer(CLOCK_NS * 200, unit="ns")

    feeding = cocotb.start_soon(feeder())
    await env.cycles(2000)
    radio = env.radios[0]
    radio.configure(acs=(BE,), txop=(TXOP_MAX, TXOP_MAX), gap=(0, 0), loss=0.05,
                    delay=(10, 60), jitter=0.05)
    radio.start()
    warmup, batches = 200, scale(4000)
    while len(radio.batches) < warmup + batches:
        await env.wait_cycles(2000)
    radio.running = False
    measured = radio.batches[warmup:warmup + batches]
    feeding.cancel()

    # Shares from the measured airtime of each batch
    await radio.stop()
    airtime = {sta: 0 for sta in stations}
    for batch in measured:
        airtime[batch.sta] += batch.measured
    total = sum(airtime.values())
    weight_sum = sum(weights.values())
    worst = 0.0
    rows = []
    for sta in stations:
        share = airtime[sta] / total
        target = weights[sta] / weight_sum
        error = share / target - 1
        worst = max(worst, abs(error))
        rows.append((f"station {sta} weight {weights[sta]} code {codes[stations.index(sta)]}",
                     f"{error:+.2%}"))
    rows.append(("batches measured", len(measured)))
    rows.append(("worst share error", f"{worst:.2%} (target 3%)"))
    env.report("target (c): airtime fairness", rows)
    await env.drain(limit=2000000)
    await env.check_quiescent(counters=False)
    assert worst <= 0.03, f"airtime share off by {worst:.2%}"


@cocotb.test()
async def target_airtime(dut):
    """Batch airtime estimate within 0.05% of the exact value, shown through the deficit.

    The second batch of a probe station is cut by B2, which brackets the deficit
    left by the first batch's estimate. Rates below about code 200 cannot be
    resolved to 0.05% this way and are left to the unit test of the reciprocal.
    """
    env = await start_env(dut, watchdog_cycles=800000)
    cases = [(65535, 11454, 8), (65535, 11454, 100), (20000, 11454, 40), (12345, 11454, 3),
             (4801, 11454, 20), (1000, 5000, 10), (200, 2000, 20)]
    rows = []
    failures = []
    for index, (code, length, count) in enumerate(cases):
        probe = Probe(env, sta=300 + index, code=code, big_length=length, big_count=count)
        await probe.setup()
        first = await probe.first_batch()
        await env.cycles(100)
        low, high = await probe.second_batch()
        exact = probe.estimate
        shown_low, shown_high = probe.credit - high, probe.credit - low
        error_low = float(shown_low / exact - 1)
        error_high = float(shown_high / exact - 1)
        rows.append((f"code {code:5d}, {probe.first_size:7d} bytes, "
                     f"{float(exact) / 16:8.1f} us", f"error in [{error_low:+.5%},"
                     f" {error_high:+.5%}]"))
        if error_high < -0.0005 or error_low > 0.0005:
            failures.append(f"code {code}: estimate error in [{error_low:+.5%},"
                            f" {error_high:+.5%}]")
        env.radios[0].complete(first, lost=set())
        env.radios[0].complete(probe.second, lost=set())
        env.radios[0].configure(acs=(2,), txop=(TXOP_MAX, TXOP_MAX), loss=0.0)
        env.radios[0].start()
        await env.drain(limit=200000)
    rows.append(("target", "within 0.05%"))
    env.report("target (d): batch airtime estimate", rows)
    await env.check_quiescent()
    assert not failures, "; ".join(failures)
