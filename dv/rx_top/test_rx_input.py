# ============================================================================
# test_rx_input.py  Duplicate cache and invalid records
# ============================================================================

import cocotb

from rx_model.records import DELIVERED, DUPLICATE, INVALID, LEN_MAX, NON_QOS, OLD, RxRecord
from rx_tb import regs
from rx_tb.env import RxEnv


async def start(dut, num_sta=16, stations=range(1, 16)):
    env = RxEnv(dut, watchdog_cycles=60000)
    await env.start()
    await env.configure(num_sta=num_sta, stations=stations, reo_timeout=0)
    return env


@cocotb.test()
async def duplicate_cache(dut):
    """One entry per station and TID and one for the non-QoS class, none under an agreement."""
    env = await start(dut)
    await env.agr_add(2, 0, 0, 0)
    m = env.mpdu
    cases = [
        (m(1, 0, 0, retry=1), DELIVERED),
        (m(1, 0, 5), DELIVERED), (m(1, 0, 5, retry=1), DUPLICATE),
        (m(1, 0, 5, retry=1), DUPLICATE), (m(1, 0, 6, retry=1), DELIVERED),
        (m(1, 0, 5), DELIVERED), (m(1, 0, 5, retry=1), DUPLICATE),
        (m(1, 3, 5, retry=1), DELIVERED), (m(3, 0, 5, retry=1), DELIVERED),
        (m(1, 0, 9, qos=0), DELIVERED), (m(1, 0, 9, qos=0, mgmt=1, retry=1), DUPLICATE),
        (m(1, 5, 9, qos=0, retry=1), DUPLICATE), (m(1, 0, 9, retry=1), DELIVERED),
        (m(2, 0, 0), DELIVERED), (m(2, 0, 0, retry=1), OLD),
        (m(2, 0, 3), DELIVERED), (m(2, 0, 3, retry=1), DUPLICATE),
    ]
    for record, _ in cases:
        await env.send(record.sta % 3, record)
    await env.send(2, env.bar(2, 0, 4))
    await env.drain(5000)
    env.expect(cases)
    env.check_latency([record for record, _ in cases[:14]])
    for sta, tidx in ((1, 0), (1, 3), (1, NON_QOS), (2, 0), (3, 0)):
        await env.check_counters(sta, tidx)


@cocotb.test()
async def invalid_records(dut):
    """Every kind of invalid record, INVALID_COUNT and the INVALID interrupt."""
    env = await start(dut, num_sta=8, stations=[1, 2, 3, 9])
    m = env.mpdu
    valid = [m(1, 0, 1, length=LEN_MAX), m(1, 0, 2, length=1),
             m(2, 4, 7, spare=env.rng.getrandbits(39))]
    bad = [m(9, 0, 1), m(7, 0, 1), m(1, 0, 3, length=0), m(1, 0, 4, length=LEN_MAX + 1),
           m(1, 0, 5, mgmt=1), m(7, 2, 6, more=1, fn=2)]
    for index, record in enumerate(bad):
        await env.send(index % 3, record)
        if index < len(valid):
            await env.send(0, valid[index])
    await env.send(0, env.bar(7, 0, 100))
    await env.agr_add(7, 0, 0, 0)
    await env.send(0, env.bar(7, 0, 100))
    bad.append(m(7, 0, 0))
    await env.send(1, bad[-1])
    await env.settle(100)
    await env.apb_read(regs.INVALID_COUNT)

    # Interrupt output
    await env.apb_write(regs.IRQ_ENABLE, regs.IRQ_INVALID)
    await env.cycles(4)
    assert int(dut.irq.value) == 1, "o_irq low with INVALID set and enabled"
    await env.apb_write(regs.IRQ_STATUS, regs.IRQ_INVALID)
    await env.cycles(4)
    assert int(dut.irq.value) == 0, "o_irq high after INVALID was cleared"
    await env.send(2, m(1, 0, 6, qos=1, mgmt=1))
    await env.settle(40)
    assert int(dut.irq.value) == 1, "o_irq low after a new invalid record"
    await env.check_irq()

    # NUM_STA applies to later records
    await env.apb_write(regs.NUM_STA, 2)
    await env.cycles(4)
    late = [m(1, 0, 10), m(2, 0, 10), m(3, 0, 10)]
    for record in late:
        await env.send(0, record)

    # Reserved kinds leave as invalid records, whatever their other fields
    reserved = [RxRecord(kind=2, sta=1, tid=0, sn=22, length=100, addr=env.new_addr()),
                RxRecord(kind=3, sta=1, tid=4, sn=23, fn=1, more=1, retry=1, length=0,
                         addr=env.new_addr()),
                RxRecord(kind=2, sta=30, tid=0, sn=24, qos=0, length=200, addr=env.new_addr())]
    for record in reserved:
        await env.send(1, record)
    await env.drain(5000)
    await env.apb_read(regs.INVALID_COUNT)
    env.expect([(record, DELIVERED) for record in valid] +
               [(record, INVALID) for record in bad + reserved] +
               [(late[0], DELIVERED), (late[1], INVALID), (late[2], INVALID)])
    flags = [(env.results[record.addr].first, env.results[record.addr].last)
             for record in reserved]
    assert flags == [(1, 1)] * len(reserved), f"FIRST and LAST of reserved kinds {flags}"
    await env.check_counters(1, 0)
    await env.check_irq()
