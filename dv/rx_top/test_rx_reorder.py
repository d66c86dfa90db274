# ============================================================================
# test_rx_reorder.py  Window decisions, releases, skips and BlockAckReqs
# ============================================================================

import cocotb

from rx_model.records import ANS_OK, DELIVERED, DUPLICATE, OLD, WIN_SIZE, sn_add
from rx_tb import regs
from rx_tb.env import RxEnv


async def start(dut, watchdog=120000):
    env = RxEnv(dut, watchdog_cycles=watchdog)
    await env.start()
    await env.configure(num_sta=16, stations=range(1, 16), reo_timeout=0)
    return env


@cocotb.test()
async def in_order_and_out_of_order(dut):
    """Runs in order, shuffled blocks, and a duplicate of a held frame."""
    env = await start(dut)
    await env.agr_add(1, 0, 0, 0)
    await env.agr_add(1, 6, 1, 3000)
    expected = []

    # In order, back to back, one per cycle from one radio
    records = [env.mpdu(1, 0, sn) for sn in range(20)]
    await env.send_all([(0, record) for record in records])
    expected += [(record, DELIVERED) for record in records]
    cycles = [env.handshakes[record.addr] for record in records]
    assert cycles[-1] - cycles[0] == len(cycles) - 1, f"records taken at cycles {cycles}"
    await env.settle(64)
    env.check_latency(records)

    # A run of 600 released at one descriptor per cycle
    await env.agr_add(1, 7, 3, 0)
    held = [env.mpdu(1, 7, sn) for sn in range(1, 601)]
    await env.send_all([(2, record) for record in held])
    await env.settle(64)
    await env.send(2, env.mpdu(1, 7, 0))
    await env.settle(700)
    leaving = sorted(env.latencies[record.addr][1] for record in held)
    assert leaving[-1] - leaving[0] <= len(held) + 16, \
        f"run of {len(held)} left over {leaving[-1] - leaving[0]} cycles"
    expected += [(record, DELIVERED) for record in held]

    # Shuffled blocks inside the window, from another radio
    await env.radio_switch()
    for base in (20, 60):
        order = list(range(base, base + 40))
        env.rng.shuffle(order)
        records = [env.mpdu(1, 0, sn) for sn in order]
        await env.send_all([(1, record) for record in records])
        expected += [(record, DELIVERED) for record in records]
    answer = await env.query(1, 1, 0, 0)
    assert answer.status == ANS_OK and answer.ssn == sn_add(100, -64)

    # One session on each radio in turn, and a retry of a held frame
    order = list(range(3000, 3200))
    env.rng.shuffle(order)
    for index, sn in enumerate(order):
        if index % 50 == 0 and index:
            await env.radio_switch()
        record = env.mpdu(1, 6, sn)
        await env.send(index // 50 % 3, record)
        expected.append((record, DELIVERED))
        if index == 30:
            gap = next(sn for sn in range(3000, 3200) if sn not in order[:31])
            held = [sn for sn in order[:31] if sn > gap]
            retry = env.mpdu(1, 6, max(held), retry=1)
            await env.send(0, retry)
            expected.append((retry, DUPLICATE))

    await env.drain(20000)
    env.expect(expected)
    for tidx in (0, 6):
        await env.check_counters(1, tidx)


@cocotb.test()
async def window_moves(dut):
    """Moves at every window size, from starts that wrap past 4,095."""
    env = await start(dut)
    expected = []
    for code, size in enumerate(WIN_SIZE):
        sta, tid = 2, code
        start_sn = (4096 - size // 2) % 4096
        await env.agr_add(sta, tid, code, start_sn)
        radio = code % 3

        def at(offset):
            return sn_add(start_sn, offset)

        steps = [
            (at(1), 0, DELIVERED),
            (at(5), 0, DELIVERED),
            (at(size - 1), 0, DELIVERED),
            (at(5), 1, DUPLICATE),
            (at(size + 10), 0, DELIVERED),
            (at(11), 0, DELIVERED),
            (at(11 + 2047), 0, DELIVERED),
            (at(5), 0, OLD),
            (at(11 + 2047 - size + 1 + 2048), 0, OLD),
        ]
        for sn, retry, status in steps:
            record = env.mpdu(sta, tid, sn, retry=retry)
            await env.send(radio, record)
            expected.append((record, status))
        answer = await env.query(radio, sta, tid, code)
        assert answer.ssn == at(11 + 2047 - size + 1), f"window {size}: SSN {answer.ssn}"
        await env.send(radio, env.bar(sta, tid, at(11 + 2048)))

    # In order and shuffled across the wrap under 1,024
    await env.agr_add(3, 1, 3, 4080)
    order = [sn % 4096 for sn in range(4080, 4096 + 40)]
    records = [env.mpdu(3, 1, sn) for sn in order[:16]]
    tail = order[16:]
    env.rng.shuffle(tail)
    records += [env.mpdu(3, 1, sn) for sn in tail]
    await env.send_all([(0, record) for record in records])
    expected += [(record, DELIVERED) for record in records]

    await env.drain(20000)
    env.expect(expected)
    for tid in range(4):
        await env.check_counters(2, tid)
    await env.check_counters(3, 1)


@cocotb.test()
async def blockackreq(dut):
    """BlockAckReqs that move the window, that change nothing, and without an agreement."""
    env = await start(dut)
    await env.agr_add(3, 0, 1, 100)
    expected = []
    for sn in (102, 105, 300):
        record = env.mpdu(3, 0, sn)
        await env.send(0, record)
        expected.append((record, DELIVERED))

    for ssn in (100, 50, 104):
        await env.send(0, env.bar(3, 0, ssn))
    answer = await env.query(0, 3, 0, 1)
    assert answer.ssn == 104 and answer.bit(105) and answer.bit(300)
    await env.send(0, env.bar(3, 0, 106))
    await env.radio_switch()
    await env.send(1, env.bar(3, 0, 106 + 2047))
    await env.send(1, env.bar(3, 0, 106 + 2047 + 2048))
    answer = await env.query(1, 3, 0, 0)
    assert answer.ssn == 106 + 2047 and answer.bitmap == 0
    answer = await env.query(0, 3, 0, 1)
    assert answer.ssn == 106 and answer.bit(300), "radio 0 saw a BlockAckReq of radio 1"

    record = env.mpdu(3, 0, 106 + 2047)
    await env.send(1, record)
    expected.append((record, DELIVERED))

    # Without an agreement, and from a disabled station
    await env.send(2, env.bar(3, 5, 7))
    await env.send(2, env.bar(4, 0, 7))
    await env.enable_stations([4], on=False)
    await env.send(2, env.bar(4, 0, 9))
    await env.radio_switch()
    await env.send(2, env.bar(3, 0, 7))

    await env.drain(10000)
    env.expect(expected)
    assert env.results[expected[0][0].addr].skip == 2
    assert env.results[expected[1][0].addr].skip == 2
    await env.apb_read(regs.BAR_IGNORED_COUNT)
    await env.apb_read(regs.INVALID_COUNT)
    await env.check_counters(3, 0)
