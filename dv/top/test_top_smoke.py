# ============================================================================
# test_top_smoke.py  End-to-end smoke test and register access rules
# ============================================================================

import cocotb

from model.aud_model import StationConfig
from model.records import BE, MGMT, VI
from tb import regs
from tb.env import start_env


@cocotb.test()
async def smoke(dut):
    """One station, a few frames from host to radio and back."""
    env = await start_env(dut, watchdog_cycles=60000)
    await env.configure_station(1, StationConfig(enable=True, radios=0b001, weight=1,
                                                 max_bytes=65535, max_mpdus=64))
    await env.set_rates(1, 2000)

    for index in range(6):
        env.send(1, 0, 200 + 100 * index)
    env.send(1, 0, 60, MGMT)
    env.send(1, 4, 1500)
    await env.ingress_idle()

    radio = env.radios[0]
    radio.configure(acs=(BE, VI), txop=(20000, 20000), loss=0.0, ssn_shift=0.0,
                    delay=(10, 10))
    radio.start()
    await env.drain(limit=20000)
    await env.check_quiescent()
    env.log.info("smoke: %s", env.stats())


@cocotb.test()
async def register_rules(dut):
    """Reset values, refused accesses, command refusals and the interrupt output."""
    env = await start_env(dut, watchdog_cycles=40000, enable=False)

    # Reset values
    for address, value in regs.RESET_VALUES.items():
        seen = await env.read(address)
        assert seen == value, f"register {address:#05x} reads {seen:#x}, reset value {value:#x}"
    status = await env.read(regs.STATUS)
    assert status == regs.STATUS_INIT_DONE, f"STATUS {status:#x} after the sweep"
    for address in (regs.AC_CMD, regs.STA_CMD, regs.CNT_CMD):
        assert await env.read(address) == 0, f"command register {address:#05x} reads nonzero"

    # Refused accesses change nothing
    await env.write(regs.ID, 0, error=True)
    await env.write(regs.FREE_BLOCKS, 5, error=True)
    await env.write(regs.HEADROOM, 99, error=True, strb=0b0111)
    await env.read(regs.HEADROOM + 2, error=True)
    await env.write(regs.NUM_STA + 1, 5, error=True)
    await env.read(0x3F0, error=True)
    await env.read(0x0A0, error=True)
    assert await env.read(regs.HEADROOM) == 64
    assert await env.read(regs.NUM_STA) == 1024
    assert await env.read(regs.ID) == regs.ID_VALUE

    # Plain registers
    for address, value in ((regs.TICK_DIV, 7), (regs.OVERHEAD[1], 1234), (regs.CTRL, 1)):
        await env.write(address, value)
        assert await env.read(address) == value
    await env.write(regs.CTRL, 0)
    await env.write(regs.TICK_DIV, 480)
    await env.write(regs.OVERHEAD[1], 640)

    # AC staging, load and refusal
    await env.write(regs.AC_CMD, 2 | regs.AC_LOAD)
    loaded = [await env.read(address) for address in
              (regs.AC_TXOP, regs.AC_QUANTUM, regs.AC_LIFETIME, regs.AC_RETRY, regs.AC_ALPHA)]
    assert loaded == [64000, 4000, 0, 7, 0], f"AC 2 values after reset {loaded}"
    await env.configure_ac(2, txop=30000, quantum=2000, lifetime=3, retry=5, alpha=-2)
    await env.write(regs.AC_TXOP, 0)
    await env.write(regs.AC_CMD, 2 | regs.AC_LOAD)
    loaded = [await env.read(address) for address in
              (regs.AC_TXOP, regs.AC_QUANTUM, regs.AC_LIFETIME, regs.AC_RETRY, regs.AC_ALPHA)]
    assert loaded == [30000, 2000, 3, 5, 0xE], f"AC 2 values after commit {loaded}"
    await env.configure_ac(2, txop=0)
    await env.configure_ac(2, txop=30000, quantum=0)
    await env.configure_ac(2, quantum=2000, retry=0)
    await env.configure_ac(2, txop=64000, quantum=4000, lifetime=0, retry=7, alpha=0)

    # Station refusals
    good = StationConfig(enable=True, radios=1, weight=2, max_bytes=1000, max_mpdus=8)
    await env.configure_station(3, good)
    await env.configure_station(4, good.__class__(**{**good.__dict__, "weight": 0}))
    await env.configure_station(4, good.__class__(**{**good.__dict__, "max_mpdus": 0}))
    await env.configure_station(4, good.__class__(**{**good.__dict__, "max_mpdus": 1025}))
    await env.configure_station(4, good.__class__(**{**good.__dict__, "win": (0, 3) + (0,) * 6}))
    await env.configure_station(4, good.__class__(**{**good.__dict__, "twt_duration": 100,
                                                      "twt_interval": 50}))
    await env.set_num_sta(16)
    await env.configure_station(20, good)
    await env.set_num_sta(1024)

    # Interrupt output follows the enabled status bits
    await env.write(regs.IRQ_ENABLE, 0x7F)
    assert await env.read(regs.IRQ_ENABLE) == 0x7F
    await env.cycles(2)
    assert int(dut.irq.value) == 1, "o_irq low with INIT_DONE set and enabled"
    await env.write(regs.IRQ_ENABLE, 0x7E)
    await env.cycles(2)
    pending = await env.read(regs.IRQ_STATUS)
    assert int(dut.irq.value) == int(bool(pending & 0x7E)), \
        f"o_irq {int(dut.irq.value)} with IRQ_STATUS {pending:#x} and IRQ_ENABLE 0x7E"
    await env.check_irq()
    await env.write(regs.IRQ_ENABLE, 0)

    # A rate update with a code below 4 sets RATE_ERR
    await env.set_rate(0, 3, 2)
    await env.set_rate(3, 3, 100)
    await env.cycles(16)
    await env.check_irq()
    await env.check_quiescent(counters=False)
