# ============================================================================
# test_rx_fragments.py  Every fragment rule, with and without an agreement
# ============================================================================

from functools import partial

import cocotb

from rx_model.records import DEFRAG_ERROR, DELIVERED, DUPLICATE, NON_QOS, OLD
from rx_tb.env import RxEnv

TICK_DIV = 16
DEFRAG_TICKS = 20


async def start(dut, **settings):
    env = RxEnv(dut, watchdog_cycles=120000)
    await env.start()
    await env.configure(num_sta=32, stations=range(1, 32), reo_timeout=0, **settings)
    return env


def frag(env, sta, tid, sn, fn, more, **fields):
    return env.mpdu(sta, tid, sn, fn=fn, more=more, **fields)


async def run(env, radio, cases):
    """Send (record, status) pairs in order and return them for the final check."""
    for record, _ in cases:
        await env.send(radio, record)
    return cases


@cocotb.test()
async def fragment_rules(dut):
    """Rules 2 to 6 of the fragment list, without an agreement and under one."""
    env = await start(dut)
    await env.agr_add(2, 0, 0, 0)
    cases = []

    # Without an agreement, one key after another
    f = partial(frag, env, 1, 1)
    other = env.mpdu(1, 1, 14)
    retry_first = f(20, 0, 1, retry=1)
    cases += await run(env, 0, [
        (f(10, 0, 1), DELIVERED), (f(10, 1, 1), DELIVERED), (f(10, 2, 0), DELIVERED),
        (f(11, 0, 1), DEFRAG_ERROR), (f(11, 2, 0), DEFRAG_ERROR),
        (f(12, 0, 1), DELIVERED), (f(12, 1, 1), DELIVERED), (f(12, 1, 1, retry=1), DUPLICATE),
        (f(12, 2, 0), DELIVERED),
        (f(13, 0, 1), DELIVERED), (f(13, 1, 1), DELIVERED), (other, DELIVERED),
        (f(13, 1, 1, retry=1), DUPLICATE), (f(13, 2, 0), DELIVERED),
        (f(15, 0, 1), DEFRAG_ERROR), (f(15, 1, 1), DEFRAG_ERROR),
        (f(16, 0, 1), DELIVERED), (f(16, 1, 0), DELIVERED),
        (f(17, 1, 0), DEFRAG_ERROR),
        (f(18, 0, 1), DEFRAG_ERROR), (f(19, 1, 0), DEFRAG_ERROR),
        (f(20, 0, 1), DEFRAG_ERROR), (f(20, 1, 1), DEFRAG_ERROR), (retry_first, DELIVERED),
        (f(20, 1, 1), DELIVERED), (f(20, 2, 0), DELIVERED),
        (f(21, 0, 1), DELIVERED), (env.mpdu(1, 1, 22), DELIVERED),
        (f(21, 0, 1, retry=1), DUPLICATE), (f(21, 1, 0), DELIVERED),
        (f(23, 0, 1), DEFRAG_ERROR), (f(23, 0, 1), DELIVERED), (f(23, 1, 0), DELIVERED),
    ])

    # Non-QoS class, data and management share one key
    n = partial(frag, env, 1, 0, qos=0)
    cases += await run(env, 1, [
        (n(40, 0, 1), DELIVERED), (n(40, 1, 0), DELIVERED),
        (n(41, 0, 1), DEFRAG_ERROR), (n(42, 0, 1, mgmt=1), DELIVERED),
        (n(42, 1, 0, mgmt=1), DELIVERED),
    ])

    # Two keys interleaved
    a = [frag(env, 1, 2, 60, fn, int(fn < 2)) for fn in range(3)]
    b = [frag(env, 1, 3, 61, fn, int(fn < 2)) for fn in range(3)]
    cases += await run(env, 2, [(record, DELIVERED) for pair in zip(a, b) for record in pair])

    # Under the agreement: a held MSDU, rule 4, a repeated MSDU and an old one
    g = partial(frag, env, 2, 0)
    cases += await run(env, 0, [
        (g(1, 0, 1), DELIVERED), (g(1, 1, 1), DELIVERED), (g(1, 2, 0), DELIVERED),
        (g(5, 0, 1), DELIVERED), (g(5, 1, 0), DELIVERED),
        (g(5, 0, 1, retry=1), DUPLICATE), (g(5, 1, 0, retry=1), DUPLICATE),
        (env.mpdu(2, 0, 0), DELIVERED),
        (g(2, 0, 1), DELIVERED), (g(2, 1, 1), DELIVERED), (g(2, 1, 1, retry=1), DUPLICATE),
        (g(2, 2, 0), DELIVERED),
        (g(4000, 0, 1), OLD), (g(4000, 1, 0), OLD),
        (g(3, 1, 0), DEFRAG_ERROR),
        (g(7, 0, 1), DEFRAG_ERROR), (g(8, 1, 0), DEFRAG_ERROR),
        (g(9, 0, 1), DELIVERED), (g(9, 0, 1, retry=1), DUPLICATE), (g(9, 1, 0), DELIVERED),
    ])
    await env.send(0, env.bar(2, 0, 10))

    # A complete MSDU stays ahead of a record handed over right after it
    tight = env.fragments(1, 4, 30, 3) + [env.mpdu(1, 4, 31)]
    tight += env.fragments(2, 0, 10, 3) + [env.mpdu(2, 0, 11)]
    await env.send_all([(0, record) for record in tight])
    cases += [(record, DELIVERED) for record in tight]

    await env.drain(10000)
    env.expect(cases)
    first = env.results[cases[0][0].addr]
    assert (first.first, first.last) == (1, 0), "FIRST and LAST of fragment 0"
    for tidx in (1, 2, 3, NON_QOS):
        await env.check_counters(1, tidx)
    await env.check_counters(2, 0)
    await env.check_irq()


@cocotb.test()
async def fragment_contexts_and_timeout(dut):
    """64 contexts in use, the 65th key refused, and contexts that expire."""
    env = await start(dut, tick_div=TICK_DIV, defrag_timeout=DEFRAG_TICKS)
    cases = []

    # Every context in use
    keys = [(sta, tid) for sta in range(3, 11) for tid in range(8)]
    await env.agr_add(3, 4, 1, 104)
    opened = [frag(env, sta, tid, 100 + index, 0, 1) for index, (sta, tid) in enumerate(keys)]
    await env.send_all([(index % 3, record) for index, record in enumerate(opened)])
    refused = frag(env, 11, 0, 300, 0, 1)
    await env.send(0, refused)
    closing = [frag(env, sta, tid, 100 + index, 1, 0) for index, (sta, tid) in enumerate(keys)]
    await env.send_all([(index % 3, record) for index, record in enumerate(closing)])
    cases += [(record, DELIVERED) for record in opened + closing]
    cases.append((refused, DEFRAG_ERROR))
    taken = [frag(env, 11, 0, 301, 0, 1), frag(env, 11, 0, 301, 1, 0)]
    cases += await run(env, 0, [(record, DELIVERED) for record in taken])

    # Left open until the timeout, one of them under an agreement
    left = [frag(env, 12, 0, 30, 0, 1), frag(env, 12, 0, 30, 1, 1),
            frag(env, 3, 4, 106, 0, 1)]
    cases += await run(env, 1, [(record, DEFRAG_ERROR) for record in left])
    limit = (DEFRAG_TICKS + 1) * TICK_DIV + 512 + 200
    await env.wait_cycles(limit)
    env.flush(env.cycle - 1)
    assert not env.model.contexts, f"contexts not expired: {list(env.model.contexts)}"

    # A fragment that comes after the timeout finds its context gone
    stale = frag(env, 12, 1, 40, 0, 1)
    await env.send(0, stale)
    await env.wait_cycles((DEFRAG_TICKS + 1) * TICK_DIV + 100)
    tail = frag(env, 12, 1, 40, 1, 0)
    await env.send(0, tail)
    cases += [(stale, DEFRAG_ERROR), (tail, DEFRAG_ERROR)]

    await env.drain(10000)
    env.expect(cases)
    await env.check_counters(12, 0)
    await env.check_counters(11, 0)
    await env.check_irq()
