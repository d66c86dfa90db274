# ============================================================================
# test_rx_commands.py  Agreement and station commands under traffic
# ============================================================================

import cocotb

from rx_model.records import (ANS_NO_CONTEXT, ANS_OK, DEFRAG_ERROR, DELIVERED, DUPLICATE,
                              FLUSHED, INVALID, NON_QOS)
from rx_tb import regs
from rx_tb.env import RxEnv


async def start(dut):
    env = RxEnv(dut, watchdog_cycles=150000)
    await env.start()
    await env.configure(num_sta=32, stations=range(1, 32), reo_timeout=0)
    return env


async def stream(env, radio, sta, tid, numbers, gap=(0, 3)):
    for sn in numbers:
        await env.send(radio, env.mpdu(sta, tid, sn))
        pause = env.rng.randint(*gap)
        if pause:
            await env.cycles(pause)


@cocotb.test()
async def agreement_add_delete_mid_traffic(dut):
    """Commands written while records of the same session are handed over."""
    env = await start(dut)
    await env.agr_add(3, 0, 1, 0)

    # Add while the session's frames arrive
    numbers = list(range(0, 300))
    traffic = [cocotb.start_soon(stream(env, 0, 4, 2, numbers)),
               cocotb.start_soon(stream(env, 1, 3, 0, range(0, 300))),
               cocotb.start_soon(stream(env, 2, 1, 5, range(0, 300)))]
    await env.cycles(200)
    await env.agr_add(4, 2, 2, 150)
    for task in traffic:
        await task

    # Delete while shuffled frames are held
    shuffled = list(range(300, 700))
    env.rng.shuffle(shuffled)
    traffic = [cocotb.start_soon(stream(env, 0, 4, 2, shuffled)),
               cocotb.start_soon(stream(env, 1, 3, 0, range(300, 600)))]
    await env.cycles(400)
    await env.agr_del(4, 2)
    for task in traffic:
        await task
    answer = await env.query(0, 4, 2, 2)
    assert answer.status == ANS_NO_CONTEXT, "context kept after the agreement delete"

    # Refusals: OP 0, an add for a session that has one, and a command while one is busy
    await env.apb_write(regs.CMD, 0, expect=True)
    await env.agr_add(3, 0, 0, 5, expect=True)
    await env.agr_add(6, 1, 3, 0)
    held = [env.mpdu(6, 1, sn) for sn in range(2, 1000, 2)]
    await env.send_all([(2, record) for record in held])
    await env.apb_write(regs.CMD_ARG, regs.cmd_arg(6, 1))
    await env.apb_write(regs.CMD, regs.OP_DEL)
    await env.apb_write(regs.CMD_ARG, regs.cmd_arg(6, 1, 0, 0))
    await env.apb_write(regs.CMD, regs.OP_ADD, expect=True)
    await env.wait_cmd()
    await env.agr_add(6, 1, 0, 0)
    await env.agr_del(6, 1)

    # A delete of a session without an agreement is a command that changes nothing
    await env.agr_del(7, 7)

    await env.drain(40000)
    env.expect([(record, DELIVERED) for record in held])
    assert env.results[held[0].addr].skip == 2 and env.results[held[1].addr].skip == 1
    for sta, tid in ((4, 2), (3, 0), (1, 5), (6, 1)):
        await env.check_counters(sta, tid)
    await env.check_irq()


@cocotb.test()
async def station_delete(dut):
    """Held frames and collected fragments leave FLUSHED, and the station is disabled."""
    env = await start(dut)
    await env.agr_add(5, 0, 0, 0)
    await env.agr_add(5, 3, 1, 1000)
    await env.agr_add(9, 0, 0, 0)

    held = [env.mpdu(5, 0, sn) for sn in (2, 4)] + [env.mpdu(5, 3, sn) for sn in (1005, 1010)]
    bystander = env.mpdu(9, 0, 3)
    collected = [env.mpdu(5, 6, 77, fn=0, more=1),
                 env.mpdu(5, 0, 9, fn=0, more=1),
                 env.mpdu(5, 1, 12, qos=0, fn=0, more=1),
                 env.mpdu(5, 1, 12, qos=0, fn=1, more=1)]
    cached = env.mpdu(5, 7, 30)
    for record in held + [bystander] + collected + [cached]:
        await env.send(0, record)
    answer = await env.query(0, 5, 0, 0)
    assert answer.status == ANS_OK

    await env.sta_del(5)
    value, _ = await env.apb_read(regs.STA_EN)
    assert not value >> 5 & 1, "STA_EN bit of a deleted station still set"
    answer = await env.query(0, 5, 0, 0)
    assert answer.status == ANS_NO_CONTEXT
    answer = await env.query(1, 9, 0, 0)
    assert answer.status == ANS_NO_CONTEXT

    # Disabled until enabled again, and the duplicate cache starts empty
    late = env.mpdu(5, 0, 5)
    await env.send(0, late)
    await env.enable_stations([5])
    again = env.mpdu(5, 7, 30, retry=1)
    await env.send(0, again)
    retry = env.mpdu(5, 7, 30, retry=1)
    await env.send(0, retry)
    resent = env.mpdu(5, 0, 2)
    await env.send(0, resent)

    await env.send(0, env.mpdu(9, 0, 0))
    await env.agr_del(9, 0)
    await env.drain(10000)
    env.expect([(record, FLUSHED) for record in held + collected] +
               [(cached, DELIVERED), (late, INVALID), (again, DELIVERED), (retry, DUPLICATE),
                (resent, DELIVERED), (bystander, DELIVERED)])
    skips = [env.results[record.addr].skip for record in held + collected]
    assert skips[:4] == [2, 1, 1005 - 1000, 4], f"SKIP of the flushed frames {skips}"
    for tidx in (0, 3, 6, 7, NON_QOS):
        await env.check_counters(5, tidx)
    assert DEFRAG_ERROR not in [env.status(record) for record in collected]
    await env.check_irq()
