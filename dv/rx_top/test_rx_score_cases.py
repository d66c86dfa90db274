# ============================================================================
# test_rx_score_cases.py  Directed scoreboard cases of the receive engine
# ============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from rx_model.records import ANS_NO_CONTEXT, ANS_OK, sn_add
from rx_tb import regs
from rx_tb.env import RxEnv

# One test list entry per case selects its test with +case=NAME
SELECTED = cocotb.plusargs.get("case")


def case(name):
    return cocotb.test(skip=SELECTED not in (None, name))


# ============================================================================
# Delete written just after a query
# ============================================================================

LATE_WINDOW  = 0           # code of a window of 64
LATE_SN      = 100
LATE_OFFSETS = range(-3, 6) # cycles from the query offer to the CMD write
LATE_NEEDED  = range(1, 5) # write completions after the query that must be covered


async def late_delete(env, sta, tid, op, offset):
    """Query a context while a record updates it, and write a delete of it.

    Returns the write's completion less the query's handshake, and the answer.
    """
    await env.agr_add(sta, tid, LATE_WINDOW, 0)
    await env.send(0, env.mpdu(sta, tid, LATE_SN))
    await env.settle(64)
    await env.apb_write(regs.CMD_ARG, regs.cmd_arg(sta, tid))

    async def ask():
        await env.cycles(max(0, -offset))
        env.send_nowait(0, env.mpdu(sta, tid, LATE_SN + 1))
        return await env.query(0, sta, tid, 0)

    async def delete():
        await env.cycles(max(0, offset))
        await env.apb_write(regs.CMD, op)
        return env.last_apb_cycle

    # The record's update is taken in the query's drain, so the lookup waits
    # for it while the delete passes the input
    await RisingEdge(env.dut.clk)
    query = cocotb.start_soon(ask())
    written = await delete()
    answer = await query
    await env.wait_cmd()

    again = await env.query(0, sta, tid, 0)
    assert again.status == ANS_NO_CONTEXT, \
        f"{sta}/{tid}: context still answers after the delete finished"
    return written - answer.asked, answer


async def late_deletes(dut, op):
    env = RxEnv(dut, watchdog_cycles=200000)
    await env.start()
    await env.configure(num_sta=64, stations=range(64), reo_timeout=0)

    ssn = sn_add(LATE_SN + 1, 1 - 64)
    covered = set()
    for index, offset in enumerate(LATE_OFFSETS):
        sta, tid = 1 + index, index % 8
        after, answer = await late_delete(env, sta, tid, op, offset)
        env.log.info("write %d cycles after the query, status %d SSN %d", after,
                     answer.header.status, answer.header.ssn)
        if after > 0:
            covered.add(after)
            assert (answer.header.status, answer.header.ssn) == (ANS_OK, ssn), \
                (f"{sta}/{tid}: delete written {after} cycles after the query, answer status"
                 f" {answer.header.status} SSN {answer.header.ssn}, expected OK SSN {ssn}")
    missed = [after for after in LATE_NEEDED if after not in covered]
    assert not missed, f"no write completed {missed} cycles after its query"
    await env.drain(20000)


@case("agr_del_after_query")
async def agr_del_after_query(dut):
    """An agreement delete written after a query leaves the query its context."""
    await late_deletes(dut, regs.OP_DEL)


@case("sta_del_after_query")
async def sta_del_after_query(dut):
    """A station delete written after a query leaves the query its context."""
    await late_deletes(dut, regs.OP_STA_DEL)
