# ============================================================================
# test_rx_registers.py  Register access, refusals, counters and interrupts
# ============================================================================

import cocotb

from rx_model.records import NON_QOS
from rx_tb import regs
from rx_tb.env import RxEnv

UNLISTED = (0x002, 0x009, 0x038, 0x03C, 0x068, 0x06C, 0x090, 0x0FC, 0x3FC, 0x480, 0x800, 0xFFC)

LIMITS = [
    (regs.NUM_STA, 1024, 1025),
    (regs.TICK_DIV, 1, 0),
    (regs.DEFRAG_TIMEOUT, 32767, 32768),
    (regs.REO_TIMEOUT + 4 * 3, 32767, 32768),
    (regs.CNT_SEL, regs.cnt_sel(1023, 8), regs.cnt_sel(5, 9)),
    (regs.CNT_SEL, regs.cnt_sel(0, 0), regs.cnt_sel(5, 15)),
]


async def feed(env, records):
    for record in records:
        await env.send(0, record)
        await env.cycles(1)


async def irq_follows(env, expected):
    await env.cycles(4)
    seen = int(env.dut.irq.value)
    assert seen == expected, f"o_irq {seen}, expected {expected}"


@cocotb.test()
async def register_access(dut):
    """Reset values, read-write and read-only registers, and every refused access."""
    env = RxEnv(dut, watchdog_cycles=60000)
    await env.start()

    # Reset values
    resets = env.model.register_reset_values()
    for address, value in sorted(resets.items()):
        seen, pslverr = await env.apb_read(address)
        if address not in (regs.TIME, regs.STATUS):
            assert seen == value and not pslverr, \
                f"{regs.name(address)} reads {seen:#x} after reset, expected {value:#x}"
    status, _ = await env.apb_read(regs.STATUS)
    assert status == regs.STATUS_INIT_DONE

    # Wait states and PPROT
    await env.apb_read(regs.VERSION, prot=7)
    assert env.last_apb_length >= 2, "access completed without a wait state"
    await env.apb_write(regs.IRQ_ENABLE, 0x5, prot=5)
    await env.apb_read(regs.IRQ_ENABLE, prot=3)

    # Read-write registers
    for address, value in ((regs.NUM_STA, 700), (regs.TICK_DIV, 65535), (regs.TICK_DIV, 3),
                           (regs.DEFRAG_TIMEOUT, 0), (regs.IRQ_ENABLE, 0xF),
                           (regs.CMD_ARG, regs.cmd_arg(1023, 7, 3, 4095)),
                           (regs.CMD_ARG, regs.cmd_arg(5, 2, 1, 100)),
                           (regs.CNT_SEL, regs.cnt_sel(17, NON_QOS))):
        await env.apb_write(address, value)
        await env.apb_read(address)
    for tid in range(8):
        await env.apb_write(regs.REO_TIMEOUT + 4 * tid, 100 * tid)
        await env.apb_read(regs.REO_TIMEOUT + 4 * tid)
    for word in range(32):
        await env.apb_write(regs.STA_EN + 4 * word, env.rng.getrandbits(32))
    for word in range(32):
        await env.apb_read(regs.STA_EN + 4 * word)

    # Values above the limits
    for address, taken, refused in LIMITS:
        assert not await env.apb_write(address, taken, expect=False)
        assert await env.apb_write(address, refused, expect=True)
        await env.apb_read(address)

    # Writes to read-only registers change nothing and are not refused
    for address in regs.READ_ONLY:
        await env.apb_write(address, 0xFFFF_FFFF, expect=False)
        await env.apb_read(address)
    await env.apb_read(regs.CMD)

    # Partial strobes and unlisted addresses
    for strb in (0x0, 0x1, 0x7, 0xE):
        await env.apb_write(regs.NUM_STA, 5, strb=strb, expect=True)
        await env.apb_write(regs.CMD, regs.OP_STA_DEL, strb=strb, expect=True)
    await env.apb_read(regs.NUM_STA)
    for address in UNLISTED:
        await env.apb_write(address, 0x1234, expect=True)
        _, pslverr = await env.apb_read(address)
        assert pslverr, f"read of unlisted {address:#05x} not refused"

    # CMD with OP 0, and a copy of a counter row within 8 cycles
    await env.apb_write(regs.CMD, 0, expect=True)
    await env.apb_write(regs.CNT_SEL, regs.cnt_sel(3, 2))
    assert env.last_apb_length <= 8, f"CNT_SEL write took {env.last_apb_length} cycles"

    # TIME counts at TICK_DIV
    await env.apb_write(regs.TICK_DIV, 4)
    for _ in range(4):
        await env.apb_read(regs.TIME)
        await env.wait_cycles(env.rng.randrange(50, 400))
    await env.apb_write(regs.TICK_DIV, 480)


@cocotb.test()
async def counters_and_interrupts(dut):
    """Counter rows after traffic, the space registers and the interrupt output."""
    env = RxEnv(dut, watchdog_cycles=80000)
    await env.start()
    await env.configure(num_sta=16, stations=range(1, 16), reo_timeout=0)
    await env.apb_write(regs.IRQ_ENABLE, 0)
    await env.check_irq()
    await irq_follows(env, 0)

    # Each interrupt source, one at a time
    await env.agr_add(1, 0, 0, 0)
    await env.apb_write(regs.IRQ_ENABLE, regs.IRQ_CMD_DONE)
    await irq_follows(env, 1)
    await env.apb_write(regs.IRQ_ENABLE, regs.IRQ_INVALID)
    await irq_follows(env, 0)
    await env.send(0, env.mpdu(20, 0, 0))
    await env.settle(40)
    await irq_follows(env, 1)
    await env.apb_write(regs.IRQ_STATUS, regs.IRQ_INVALID)
    await irq_follows(env, 0)
    await env.send(0, env.mpdu(2, 0, 7, fn=1))
    await env.settle(40)
    await env.apb_write(regs.IRQ_ENABLE, regs.IRQ_DEFRAG_ERROR)
    await irq_follows(env, 1)
    value = await env.check_irq()
    assert value == regs.IRQ_CMD_DONE | regs.IRQ_DEFRAG_ERROR, f"IRQ_STATUS {value:#x}"
    await irq_follows(env, 0)

    # Counters of every column
    m = env.mpdu
    records = [m(1, 0, 0), m(1, 0, 3), m(1, 0, 3, retry=1), m(1, 0, 3000), m(1, 0, 1),
               m(1, 0, 2), m(2, 5, 9), m(2, 5, 9, retry=1), m(2, 5, 11, qos=0),
               m(2, 5, 12, qos=0, mgmt=1), m(2, 6, 1, fn=1), m(1, 0, 70), m(1, 0, 69)]
    for record in records:
        await env.send(record.sta % 3, record)
    sample = await env.check_counters(1, 0)
    env.log.info("counters right after the traffic %s", sample)

    # Counter copies while records arrive at half rate and then at the full rate
    slow = cocotb.start_soon(feed(env, [m(3, 1, sn) for sn in range(300)]))
    await env.cycles(100)
    await env.check_counters(3, 1)
    assert env.last_apb_length <= 8, f"CNT_SEL write took {env.last_apb_length} cycles"
    await slow
    fast = cocotb.start_soon(env.send_all([(0, m(3, 1, sn)) for sn in range(300, 700)]))
    await env.cycles(100)
    await env.check_counters(3, 1)
    busy = max(env.last_record, env.last_delivery)
    env.log.info("CNT_SEL write at the full rate took %d cycles", env.last_apb_length)
    assert env.last_apb_cycle <= busy + 16, \
        f"CNT_SEL write completed at {env.last_apb_cycle}, last event at {busy}"
    await fast

    # Space in use with frames held, then the peaks
    held = [m(1, 0, sn) for sn in range(80, 200, 2)]
    await env.send_all([(1, record) for record in held])
    # Each frame moves the window in the engine, and the frames taken while
    # it works wait parked, so they are decided well after their handshakes
    await env.settle(600)
    for address in (regs.SLOTS_USED, regs.PAGES_USED, regs.SLOTS_PEAK, regs.PAGES_PEAK):
        await env.apb_read(address)
    await env.send(1, env.bar(1, 0, 300))
    await env.settle(200)
    await env.apb_write(regs.SLOTS_PEAK, 0)
    await env.apb_write(regs.PAGES_PEAK, 0)
    for address in (regs.SLOTS_USED, regs.PAGES_USED, regs.SLOTS_PEAK, regs.PAGES_PEAK):
        await env.apb_read(address)

    # A long command keeps CMD_BUSY set
    held = [m(1, 0, sn) for sn in range(302, 1000, 2)]
    await env.agr_del(1, 0)
    await env.agr_add(1, 0, 3, 300)
    await env.send_all([(1, record) for record in held])
    env.host_stall(True)
    await env.agr_del(1, 0, wait=False)
    status, _ = await env.apb_read(regs.STATUS)
    assert status & regs.STATUS_CMD_BUSY, "CMD_BUSY clear during a delete"
    env.host_stall(False)
    await env.wait_cmd()

    await env.drain(20000)
    for sta, tidx in ((1, 0), (2, 5), (2, NON_QOS), (2, 6)):
        await env.check_counters(sta, tidx)
    await env.apb_read(regs.INVALID_COUNT)
    await env.apb_read(regs.BAR_IGNORED_COUNT)
    await env.check_irq()
