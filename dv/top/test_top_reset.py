# ============================================================================
# test_top_reset.py  Reset in mid-traffic and the first cycle after reset
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from model.records import BE, VI, Descriptor, ba_header_word, rate_word, request_word
from tb import regs
from tb.env import start_env
from tb.traffic import host_traffic, restore_rates, setup_stations

STATIONS = [1, 2, 3, 4, 9]


async def offer(dut, valid, ready):
    """Hold a valid driven by hand until its handshake."""
    while True:
        await RisingEdge(dut.clk)
        if int(getattr(dut, ready).value):
            getattr(dut, valid).value = 0
            return


async def traffic_phase(env, count):
    await setup_stations(env, STATIONS)
    env.backpressure(ingress=0.2, egress=0.3, mpdu=0.2, bar=0.3)
    await env.start_radios(acs=(BE, VI), txop=(3000, 30000), gap=(0, 20), loss=0.15,
                           delay=(10, 300))
    await host_traffic(env, STATIONS, count)


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with batches, completions and records in flight, then traffic again."""
    env = await start_env(dut, watchdog_cycles=300000)
    traffic = cocotb.start_soon(traffic_phase(env, 3000))
    await env.cycles(env.rng.randint(3000, 6000))
    traffic.cancel()
    env.log.info("reset at cycle %d: %s", env.cycle, env.stats())
    await env.reset()
    assert env.init_cycles <= 12288 + 64, f"sweep took {env.init_cycles} cycles"
    assert await env.free_blocks() == 16384, "free blocks after reset"

    await env.enable(True)
    await traffic_phase(env, 600)
    await restore_rates(env, STATIONS)
    await env.drain(limit=150000)
    await env.check_quiescent()


@cocotb.test()
async def access_first_cycle(dut):
    """Every port is offered a transfer in the first cycle after reset ends."""
    env = await start_env(dut, watchdog_cycles=60000, reset=False)
    radios = env.radios
    await FallingEdge(dut.clk)
    for index in range(4):
        await RisingEdge(dut.clk)
        if index:
            env.check_quiet_outputs(valid=True, ready=True, where="in reset")
    await FallingEdge(dut.clk)

    # Drive every input in the cycle that reset ends
    desc = env.descriptor(5, 0, 100)
    dut.rst_n.value = 1
    env.model.reset(env.cycle)
    for radio in radios:
        radio.resync()
    dut.ing_tdata.value = desc.word()
    dut.ing_tvalid.value = 1
    dut.rate_tdata.value = rate_word(1, 5, 400)
    dut.rate_tvalid.value = 1
    for radio in radios:
        radio.req_data.value = request_word(BE, 10000)
        radio.req_valid.value = 1
        getattr(dut, f"ba{radio.index}_tdata").value = ba_header_word(0, 0, 0, 0, 0, 10)
        getattr(dut, f"ba{radio.index}_tlast").value = 1
        getattr(dut, f"ba{radio.index}_tvalid").value = 1
        env.model.protocol_error(radio.index)
    for valid, ready in [("ing_tvalid", "ing_tready"), ("rate_tvalid", "rate_tready")] + [
            (f"ba{r}_tvalid", f"ba{r}_tready") for r in range(3)]:
        cocotb.start_soon(offer(dut, valid, ready))
    dut.apb_paddr.value = regs.ID
    dut.apb_pwrite.value = 0
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    await FallingEdge(dut.clk)
    assert int(dut.apb_pready.value) == 1, "APB access not answered at once after reset"
    assert int(dut.apb_pslverr.value) == 0, "APB read of ID refused after reset"
    assert int(dut.apb_prdata.value) == regs.ID_VALUE, "ID wrong in the first access"
    await RisingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0

    # Counter and command accesses are refused during the sweep
    status = await env.read(regs.STATUS)
    assert not status & regs.STATUS_INIT_DONE, "sweep ended within a few cycles"
    await env.read(regs.CNT_ENQ_LO, error=True)
    await env.read(regs.tim_address(1, 3), error=True)
    await env.write(regs.STA_CMD, 5 | regs.STA_COMMIT, error=True)
    await env.write(regs.HEADROOM, 64)

    # The transfers wait for the end of the sweep
    await env.wait_init()
    for radio in radios:
        _, beats, _ = await radio.finish_request(BE, 10000)
        assert (beats[0][0] >> 15) & 7 == 5, "request before ENABLE did not get DISABLED"
    await env.cycles(64)
    assert int(dut.ing_tvalid.value) == 0, "descriptor offered after reset never accepted"
    assert int(dut.rate_tvalid.value) == 0, "rate update offered after reset never accepted"
    for radio in radios:
        assert int(getattr(dut, f"ba{radio.index}_tvalid").value) == 0, \
            f"completion offered to radio {radio.index} after reset never accepted"
    assert Descriptor.decode(desc.word()).cookie in env.model.frames
    await env.check_quiescent(counters=False)
