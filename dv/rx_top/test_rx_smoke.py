# ============================================================================
# test_rx_smoke.py  A few frames of each kind through the engine
# ============================================================================

import cocotb

from rx_model.records import ANS_NO_CONTEXT, ANS_OK, NON_QOS
from rx_tb import regs
from rx_tb.env import RxEnv


@cocotb.test()
async def smoke(dut):
    """Frames with and without an agreement, a BlockAckReq, fragments and a bad record."""
    env = RxEnv(dut, watchdog_cycles=60000)
    await env.start()
    await env.configure(num_sta=16, stations=[1, 2, 3])
    await env.agr_add(1, 0, 0, ssn=100)

    # Without an agreement
    await env.send(0, env.mpdu(2, 0, 7, qos=0))
    await env.send(0, env.mpdu(2, 0, 8, qos=0, mgmt=1))
    await env.send(1, env.mpdu(3, 5, 40))

    # Under the agreement, in order then one gap
    for sn in (100, 101, 103):
        await env.send(0, env.mpdu(1, 0, sn))
    answer = await env.query(0, 1, 0, 0)
    assert answer.status == ANS_OK and answer.bit(103) and not answer.bit(102)
    await env.send(0, env.mpdu(1, 0, 102))

    # BlockAckReq over a held frame
    await env.send(0, env.mpdu(1, 0, 106))
    await env.send(0, env.bar(1, 0, 110))

    # Fragments without an agreement
    for record in env.fragments(3, 2, 500, 3):
        await env.send(2, record)

    # Invalid: disabled station
    await env.send(1, env.mpdu(4, 0, 1))

    answer = await env.query(1, 1, 0, 1)
    assert answer.status == ANS_NO_CONTEXT
    await env.drain(5000)

    for sta, tidx in ((1, 0), (2, NON_QOS), (3, 5), (3, 2)):
        await env.check_counters(sta, tidx)
    await env.apb_read(regs.INVALID_COUNT)
    await env.check_irq()
