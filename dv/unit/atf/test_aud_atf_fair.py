# ============================================================================
# test_aud_atf_fair.py  Airtime fairness of the scheduler
# ============================================================================

import math

import cocotb

from unit.atf.atf_model import AC_TIDS, N_AC
from unit.atf.test_aud_atf import AC_DEFAULT, Bench, Lane


async def fairness(dut, stations, radios, batches, seed, stream=False, air_range=(100, 3000),
                   log_rates=False):
    ac = 1
    cfg = [dict(AC_DEFAULT) for _ in range(N_AC)]
    cfg[ac].update(txop_limit=16000, quantum=3000)
    bench = Bench(dut, ac_cfg=cfg, num_sta=stations, seed=seed)
    await bench.reset()
    rng = bench.rng
    weights = {sta: 1 + sta % 4 for sta in range(stations)}
    mpdu = {}
    for sta in range(stations):
        bench.commit(sta, enable=1, radios=(1 << radios) - 1, weight=weights[sta])
        # MPDU airtime in 1/16 us, at most weight x quantum
        low, high = air_range
        if log_rates:
            air = int(math.exp(rng.uniform(math.log(low), math.log(high))))
        else:
            air = rng.randrange(low, high)
        mpdu[sta] = air << 8
    await bench.drain()
    for sta in range(stations):
        for tid in AC_TIDS[ac]:
            if tid == AC_TIDS[ac][0] or sta % 2:
                bench.backlog(sta, tid, 1)
    await bench.drain()

    lanes = [Lane(bench, radio, ac, mpdu, complete_delay=12, stream=stream)
             for radio in range(radios)]
    idle = [0] * radios

    def count_idle(bench):
        for radio, lane in enumerate(lanes):
            if bench.cycle >= lane.busy_until and bench.cand(radio, ac) is None:
                idle[radio] += 1

    bench.hooks.append(count_idle)
    start = bench.cycle
    while sum(lane.batches for lane in lanes) < batches:
        await bench.cycles(100)
    airtime = {}
    for lane in lanes:
        for sta, value in lane.airtime.items():
            airtime[sta] = airtime.get(sta, 0) + value
    total = sum(airtime.values())
    weight_sum = sum(weights.values())
    worst = 0.0
    for sta in range(stations):
        share = airtime.get(sta, 0) / total
        target = weights[sta] / weight_sum
        error = share / target - 1
        worst = max(worst, abs(error))
        if abs(error) > 0.03:
            bench.fail(f"station {sta} weight {weights[sta]}: share {share:.4f}, "
                       f"target {target:.4f} ({error:+.2%})")
    elapsed = bench.cycle - start
    dut._log.info(f"{sum(lane.batches for lane in lanes)} batches of {stations} stations on "
                  f"{radios} radios in {elapsed} cycles, worst share error {worst:.2%}, failed "
                  f"opens {[lane.failed_opens for lane in lanes]}, lane cycles without a "
                  f"candidate {idle} ({sum(idle) / (elapsed * radios):.1%})")
    bench.check()


# Simulated-time watchdog of every test, four times its longest run
WATCHDOG_US = 500


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_fairness(dut):
    """Weighted shares of 16 stations on one radio over 4,000 batches."""
    await fairness(dut, stations=16, radios=1, batches=4000, seed=17)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_fairness_three_radios(dut):
    """Weighted shares of 32 multi-link stations on three radios at batch pace."""
    await fairness(dut, stations=32, radios=3, batches=4500, seed=18, stream=True)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_fairness_64(dut):
    """Weighted shares of 64 stations on one ring, rates from 20 to 3,000 units per MPDU."""
    await fairness(dut, stations=64, radios=1, batches=4000, seed=19, air_range=(20, 3000),
                   log_rates=True)
