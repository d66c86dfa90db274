# ============================================================================
# test_top_random.py  Random traffic with backpressure, loss and errors
# ============================================================================

import cocotb

from model.records import BE, BK, VI, VO
from tb.env import start_env
from tb.traffic import host_traffic, rate_traffic, restore_rates, setup_stations


async def random_run(dut, stations, count, backpressure, errors, invalid, lifetime):
    env = await start_env(dut, watchdog_cycles=400000)
    await env.set_tick_div(2)
    await env.configure_ac(BK, retry=3, lifetime=lifetime)
    await env.configure_ac(VO, txop=20000, quantum=1500)
    await env.configure_ac(VI, alpha=-1)
    stations = list(stations)
    await setup_stations(env, stations)

    env.backpressure(**backpressure)
    await env.start_radios(acs=(BK, BE, VI, VO), txop=(1500, 40000), gap=(0, 40), loss=0.1,
                           delay=(10, 600), jitter=0.05, errors=errors)
    rates = cocotb.start_soon(rate_traffic(env, stations, count // 40))
    await host_traffic(env, stations, count, invalid=invalid)
    await rates
    await restore_rates(env, stations)
    await env.drain(limit=300000)
    await env.check_quiescent()
    env.log.info("random traffic: %s", env.stats())
    return env


@cocotb.test()
async def random_traffic(dut):
    """12 stations on all radios and ACs, 10% loss, light backpressure, 2,000 descriptors."""
    await random_run(dut, range(2, 14), 2000,
                     dict(ingress=0.1, egress=0.1, mpdu=0.1, bar=0.2), errors=0.0,
                     invalid=0.03, lifetime=0)


@cocotb.test()
async def random_errors(dut):
    """Protocol-error completions, invalid descriptors, lifetimes and heavy backpressure.

    Scaled to 1,500 descriptors to stay near two minutes of simulation.
    """
    await random_run(dut, [5, 17, 100, 511, 512, 1023], 1500,
                     dict(ingress=0.3, egress=0.5, mpdu=0.4, bar=0.6), errors=0.1,
                     invalid=0.08, lifetime=2)
