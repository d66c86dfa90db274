# ============================================================================
# test_rx_timeout.py  Reorder timeouts of sessions with different TIDs
# ============================================================================

import cocotb

from rx_model.records import DELIVERED, sn_add
from rx_tb.env import RxEnv

TICK_DIV = 16
REO = [20, 0, 24, 28, 32, 40, 36, 44]


async def wait_released(env, sessions, max_cycles):
    start = env.cycle
    while any(env.model.agreements[session].held for session in sessions):
        if env.cycle - start > max_cycles:
            raise AssertionError(f"frames still held {max_cycles} cycles on:"
                                 f" {env.model.holding()}")
        await env.wait_cycles(32)
        env.flush(env.cycle - 1)


@cocotb.test()
async def reorder_timeouts(dut):
    """Gaps skipped by the timeout of their TID, one gap after another."""
    env = RxEnv(dut, watchdog_cycles=120000)
    await env.start()
    await env.configure(num_sta=16, stations=range(1, 16), tick_div=TICK_DIV, reo_timeout=REO)
    await env.agr_add(5, 0, 0, 0)
    await env.agr_add(5, 5, 1, 0)
    await env.agr_add(6, 1, 0, 0)

    # Two gaps on TID 0, held 200 cycles apart, and one on TID 5
    first = [env.mpdu(5, 0, sn) for sn in (0, 2, 3)]
    first += [env.mpdu(5, 5, sn) for sn in (10, 11)]
    parked = env.mpdu(6, 1, 5)
    for record in first + [parked]:
        await env.send(0, record)
    await env.wait_cycles(200)
    later = env.mpdu(5, 0, 9)
    await env.send(0, later)
    await wait_released(env, [(5, 0), (5, 5)], 3000)
    skips = [env.results[record.addr].skip for record in first + [later]]
    assert skips == [0, 1, 0, 10, 0, 5], f"SKIP values {skips}"
    for record in first[1:]:
        handshake, leave = env.latencies[record.addr]
        env.log.info("sta %d tid %d sn %d held %d cycles", record.sta, record.tid, record.sn,
                     leave - handshake)

    # A gap filled well before its timeout is not skipped
    start = env.model.agreements[(5, 0)].start
    filled = [env.mpdu(5, 0, sn_add(start, 1)), env.mpdu(5, 0, start)]
    await env.send(0, filled[0])
    await env.wait_cycles(100)
    await env.send(0, filled[1])
    await env.settle(100)
    assert [env.results[record.addr].skip for record in filled] == [0, 0]

    # TID 1 has no timeout, so its frame waits for a BlockAckReq
    await env.wait_cycles(2000)
    assert env.status(parked) is None, "frame of a TID without timeout was released"
    await env.send(0, env.bar(6, 1, 6))
    await env.settle(100)
    assert env.results[parked.addr].skip == 5

    # Many sessions hold one frame each, so the sweep takes longer
    sessions = [(sta, tid) for sta in range(7, 12) for tid in range(8) if REO[tid]]
    for sta, tid in sessions:
        await env.agr_add(sta, tid, 0, 0)
    crowd = [env.mpdu(sta, tid, 1) for sta, tid in sessions]
    await env.send_all([(index % 3, record) for index, record in enumerate(crowd)])
    await wait_released(env, sessions, 3000)
    assert all(env.results[record.addr].skip == 1 for record in crowd)

    await env.drain(5000)
    env.expect([(record, DELIVERED) for record in first + [later, parked] + filled + crowd])
    for tidx in (0, 5):
        await env.check_counters(5, tidx)
    await env.check_counters(6, 1)
