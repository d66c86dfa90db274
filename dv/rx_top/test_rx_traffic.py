# ============================================================================
# test_rx_traffic.py  Host backpressure and three radios at once
# ============================================================================

import cocotb

from rx_model.records import N_RADIO, WIN_SIZE
from rx_tb.env import RxEnv


def session_records(env, sta, tid, start, count, block=8, qos=1):
    """Frames of one session, shuffled within blocks so that every gap fills."""
    numbers = [(start + index) % 4096 for index in range(count)]
    records = []
    for first in range(0, count, block):
        part = numbers[first:first + block]
        env.rng.shuffle(part)
        for sn in part:
            records.append(env.mpdu(sta, tid, sn, qos=qos))
            if env.rng.random() < 0.05:
                records.append(env.mpdu(sta, tid, sn, qos=qos, retry=1))
    return records


def interleave(env, groups):
    """Merge lists at random, keeping the order within each list."""
    order = [index for index, group in enumerate(groups) for _ in group]
    env.rng.shuffle(order)
    cursors = [0] * len(groups)
    merged = []
    for index in order:
        merged.append(groups[index][cursors[index]])
        cursors[index] += 1
    return merged


async def feed(env, radio, records, gap=(0, 2)):
    for record in records:
        await env.send(radio, record)
        pause = env.rng.randint(*gap)
        if pause:
            await env.cycles(pause)


async def setup(env, agreements):
    await env.configure(num_sta=32, stations=range(1, 32), reo_timeout=0)
    for sta, tid, code, ssn in agreements:
        await env.agr_add(sta, tid, code, ssn)


@cocotb.test()
async def host_backpressure(dut):
    """Random and long stalls of the delivery port with traffic on every radio."""
    env = RxEnv(dut, watchdog_cycles=250000)
    await env.start()
    agreements = [(1, 0, 0, 4000), (1, 5, 1, 10), (2, 3, 2, 2000), (3, 7, 3, 4090)]
    await setup(env, agreements)

    starts = {(sta, tid): ssn for sta, tid, _, ssn in agreements}

    def plan(count):
        groups = [[] for _ in range(N_RADIO)]
        for index, (sta, tid, code, _) in enumerate(agreements):
            start = starts[(sta, tid)]
            groups[index % N_RADIO].append(session_records(env, sta, tid, start, count,
                                                           block=min(16, WIN_SIZE[code])))
            starts[(sta, tid)] = (start + count) % 4096
        groups[1].append(session_records(env, 5, 2, env.rng.randrange(4096), count))
        groups[2].append(session_records(env, 6, 0, env.rng.randrange(4096), count, qos=0))
        return [interleave(env, group) for group in groups]

    for setting in ("random", "stall", "light"):
        if setting == "random":
            env.host_ready_prob = 0.3
        elif setting == "stall":
            env.host_ready_prob = 1.0
            env.host_stall(True)
        else:
            env.host_ready_prob = 0.8
        tasks = [cocotb.start_soon(feed(env, radio, records))
                 for radio, records in enumerate(plan(150))]
        if setting == "stall":
            await env.wait_cycles(3000)
            env.host_stall(False)
        for task in tasks:
            await task
    env.host_ready_prob = 1.0
    await env.drain(60000)
    for sta, tid, _, _ in agreements:
        await env.check_counters(sta, tid)
    await env.check_counters(6, 8)


@cocotb.test()
async def three_radios(dut):
    """Every radio at full rate, and queries on all three while the host stalls."""
    env = RxEnv(dut, watchdog_cycles=150000)
    await env.start()
    agreements = [(radio + 1, tid, tid % 4, 100 * tid) for radio in range(N_RADIO)
                  for tid in range(4)]
    await setup(env, agreements)
    lists = [interleave(env, [session_records(env, sta, tid, ssn, 200, block=16)
                              for sta, tid, code, ssn in agreements if sta == radio + 1])
             for radio in range(N_RADIO)]

    start = env.cycle
    first = len(env.taken)
    tasks = [cocotb.start_soon(env.send_all([(radio, record) for record in records]))
             for radio, records in enumerate(lists)]
    await env.cycles(300)
    env.host_stall(True)
    queries = [cocotb.start_soon(env.query(radio, radio + 1, tid, tid % 4))
               for radio in range(N_RADIO) for tid in range(2)]
    for task in queries:
        await task
    await env.wait_cycles(500)
    env.host_stall(False)
    for task in tasks:
        await task
    took = env.cycle - start
    total = sum(len(records) for records in lists)
    env.log.info("%d records from three radios in %d cycles", total, took)

    # Round robin while all three offer
    window = [radio for _, radio in env.taken[first:first + 240]]
    shares = [window.count(radio) for radio in range(N_RADIO)]
    assert min(shares) >= 70, f"records taken per radio while all offered: {shares}"

    for radio in range(N_RADIO):
        for tid in range(4):
            await env.query(radio, radio + 1, tid, 3)
    await env.drain(30000)
    for sta, tid, _, _ in agreements[::3]:
        await env.check_counters(sta, tid)
