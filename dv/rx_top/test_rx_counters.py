# ============================================================================
# test_rx_counters.py  Counter copies taken while every radio is busy
# ============================================================================

import cocotb

from rx_model.model import COPY_AGE
from rx_tb import regs
from rx_tb.env import RxEnv

ROW = (1, 3)
ROW_RADIO = 1
OTHERS = {0: (2, 3, 4, 5), 2: (6, 7, 8, 9)}
RECORDS = 500


def traffic(env):
    """Records of the row on its radio, other stations' records on the others."""
    row = [env.mpdu(ROW[0], ROW[1], sn) for sn in range(RECORDS)]
    sent = [env.send_nowait(ROW_RADIO, record) for record in row]
    for radio, stations in OTHERS.items():
        for index in range(RECORDS):
            sta = stations[index % len(stations)]
            env.send_nowait(radio, env.mpdu(sta, index % 8, index // len(stations)))
    return sent


async def copies(env, sent, gap, others=True):
    """Copies of the row at random moments, each RECEIVED checked against the handshakes."""
    lengths = []
    misses = []
    while not sent[-1].done.is_set():
        if gap:
            await env.wait_cycles(env.rng.randrange(*gap))
        await env.apb_write(regs.CNT_SEL, regs.cnt_sel(*ROW))
        done = env.last_apb_cycle
        lengths.append(env.last_apb_length)
        value, _ = await env.apb_read(regs.CNT_RECEIVED, check=False)
        cycles = [pending.cycle for pending in sent if pending.cycle is not None]
        low = sum(1 for cycle in cycles if cycle <= done - COPY_AGE)
        high = sum(1 for cycle in cycles if cycle <= done)
        if not low <= value <= high:
            oldest = done - sorted(cycles)[value] if value < low else None
            misses.append((done, value, low, high, oldest))
        if others:
            for address in regs.CNT_ADDRESSES[1:]:
                await env.apb_read(address)
    return lengths, misses


def report(env, lengths, misses):
    taken = len(lengths)
    env.log.info("%d copies of station %d TIDX %d, %d wrong, CNT_SEL writes of %d to %d"
                 " cycles", taken, *ROW, len(misses), min(lengths), max(lengths))
    if misses:
        worst = max((miss[4] for miss in misses if miss[4] is not None), default=None)
        done, value, low, high, _ = misses[0]
        raise AssertionError(
            f"{len(misses)} of {taken} copies wrong; first completed at cycle {done} read"
            f" RECEIVED {value}, expected {low} to {high}; oldest missing record handed over"
            f" {worst} cycles before the completion")


async def start(dut):
    env = RxEnv(dut, watchdog_cycles=120000)
    await env.start()
    await env.configure(num_sta=16, stations=range(1, 16), reo_timeout=0)
    return env


@cocotb.test()
async def copy_behind_backpressure(dut):
    """Delivery port ready in 30% of cycles: records wait in the input before their session."""
    env = await start(dut)
    env.host_ready_prob = 0.3
    sent = traffic(env)
    lengths, misses = await copies(env, sent, (20, 120))
    env.host_ready_prob = 1.0
    await env.drain(40000)
    await env.check_counters(*ROW)
    report(env, lengths, misses)


@cocotb.test()
async def copy_behind_other_radios(dut):
    """Delivery port always ready, the other two radios handing over records every cycle."""
    env = await start(dut)
    sent = traffic(env)
    lengths, misses = await copies(env, sent, (5, 60))
    await env.drain(40000)
    await env.check_counters(*ROW)
    report(env, lengths, misses)


@cocotb.test()
async def copies_back_to_back(dut):
    """Copies written one after the other while the three radios keep the input full."""
    env = await start(dut)
    sent = traffic(env)
    lengths, misses = await copies(env, sent, None, others=False)
    await env.drain(40000)
    await env.check_counters(*ROW)
    report(env, lengths, misses)
