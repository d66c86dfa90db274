# ============================================================================
# test_top_reset.py  Reset in mid-traffic and the first cycle after reset
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from model.aud_model import StationConfig
from model.records import BE, BK, DISABLED, N_BLOCK, N_RADIO, VI, VO, ba_header_word, \
    rate_word, request_word
from tb import regs
from tb.env import INIT_CYCLES, start_env
from tb.traffic import host_traffic, restore_rates, setup_stations

STATIONS = [1, 2, 3, 4, 9]


async def offer(dut, valid, ready):
    """Hold a valid driven by hand until its handshake."""
    while True:
        await RisingEdge(dut.clk)
        if int(getattr(dut, ready).value):
            getattr(dut, valid).value = 0
            return


async def release_with_access(env):
    """Release reset and offer a transfer on every port in the first cycle after it.

    Called at a falling edge with the reset asserted. The ready inputs are
    driven high by hand, because the stream sinks only take over at the
    following edge.
    """
    dut = env.dut
    radios = env.radios
    desc = env.descriptor(5, 0, 100)

    # Release and drive every input for the first cycle
    await env.release(wait_init=False)
    dut.egr_tready.value = 1
    dut.ing_tdata.value = desc.word()
    dut.ing_tvalid.value = 1
    dut.rate_tdata.value = rate_word(1, 5, 400)
    dut.rate_tvalid.value = 1
    for radio in radios:
        index = radio.index
        getattr(dut, f"mpdu{index}_tready").value = 1
        getattr(dut, f"bar{index}_tready").value = 1
        radio.req_data.value = request_word(BE, 10000)
        radio.req_valid.value = 1
        getattr(dut, f"ba{index}_tdata").value = ba_header_word(0, 0, 0, 0, 0, 10)
        getattr(dut, f"ba{index}_tlast").value = 1
        getattr(dut, f"ba{index}_tvalid").value = 1
    for valid, ready in [("ing_tvalid", "ing_tready"), ("rate_tvalid", "rate_tready")] + [
            (f"ba{r}_tvalid", f"ba{r}_tready") for r in range(N_RADIO)]:
        cocotb.start_soon(offer(dut, valid, ready))
    requests = [cocotb.start_soon(radio.finish_request(BE, 10000)) for radio in radios]
    dut.apb_paddr.value = regs.ID
    dut.apb_pwrite.value = 0
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0

    # APB access phase in the second cycle
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    await FallingEdge(dut.clk)
    assert int(dut.apb_pready.value) == 1, "APB access not answered at once after reset"
    assert int(dut.apb_pslverr.value) == 0, "APB read of ID refused after reset"
    assert int(dut.apb_prdata.value) == regs.ID_VALUE, "ID wrong in the first access"
    await RisingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0

    # Counter, TIM and command accesses are refused during the sweep
    status = await env.read(regs.STATUS)
    assert not status & regs.STATUS_INIT_DONE, "sweep ended within a few cycles"
    await env.read(regs.CNT_ENQ_LO, error=True)
    await env.read(regs.tim_address(1, 3), error=True)
    await env.write(regs.STA_CMD, 5 | regs.STA_COMMIT, error=True)
    await env.write(regs.HEADROOM, 64)

    # The transfers wait for the end of the sweep
    await env.wait_init()
    assert env.init_cycles <= INIT_CYCLES + 64, f"sweep took {env.init_cycles} cycles"
    for radio, request in zip(radios, requests):
        _, beats, _ = await request
        assert (beats[0][0] >> 15) & 7 == DISABLED, \
            f"radio {radio.index}: request before ENABLE did not get DISABLED"
    await env.cycles(64)
    assert int(dut.ing_tvalid.value) == 0, "descriptor offered after reset never accepted"
    assert int(dut.rate_tvalid.value) == 0, "rate update offered after reset never accepted"
    for radio in radios:
        assert int(getattr(dut, f"ba{radio.index}_tvalid").value) == 0, \
            f"completion offered to radio {radio.index} after reset never accepted"

    # The descriptor was for a disabled station and the completions match nothing
    assert desc.cookie in env.model.frames, "descriptor handshake not seen"
    for radio in radios:
        env.model.protocol_error(radio.index)
    await env.check_quiescent(counters=False)


async def traffic_phase(env, count):
    await setup_stations(env, STATIONS)
    env.backpressure(ingress=0.2, egress=0.3, mpdu=0.2, bar=0.3)
    await env.start_radios(acs=(BK, BE, VI, VO), txop=(3000, 30000), gap=(0, 20), loss=0.15,
                           delay=(10, 300))
    await host_traffic(env, STATIONS, count)


async def after_reset_batch(env):
    """Tags and sequence numbers restart at zero."""
    await env.enable(True)
    await env.configure_station(6, StationConfig(enable=True, radios=0b001, weight=1,
                                                 max_bytes=1 << 20, max_mpdus=8))
    await env.set_rates(6, 20000)
    for _ in range(3):
        env.send(6, 0, 500)
    await env.ingress_idle()
    _, beats, batch = await env.radios[0].request_batch(BE, 30000)
    assert batch is not None, "no batch after reset"
    assert batch.tag == 0 and batch.sns == [0, 1, 2], \
        f"first batch after reset has tag {batch.tag} and sequence numbers {batch.sns}"
    env.radios[0].complete(batch, lost=set())
    await env.drain(limit=20000)


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset alone, reset in mid-traffic with an access on every port as it ends, then traffic.

    The traffic before the reset leaves batches, completions and records in
    flight, which the reset discards.
    """
    env = await start_env(dut, watchdog_cycles=400000)

    # Reset alone, with counters and tables in use
    await traffic_phase(env, 300)
    await restore_rates(env, STATIONS)
    await env.drain(limit=100000)
    await env.check_quiescent()
    used = sorted(env.touched)
    await env.reset()
    assert await env.free_blocks() == N_BLOCK, "free blocks after reset"
    for sta, ac in used:
        counts = await env.snapshot(sta, ac)
        assert counts == [0, 0, 0], f"counters of station {sta} AC {ac} after reset {counts}"
    await env.check_tim()
    await after_reset_batch(env)
    await env.check_quiescent()

    # Reset in mid-traffic
    await env.enable(True)
    traffic = cocotb.start_soon(traffic_phase(env, 3000))
    await env.cycles(env.rng.randint(3000, 6000))
    traffic.cancel()
    env.log.info("reset at cycle %d: %s", env.cycle, env.stats())
    await env.reset(release=False)
    await release_with_access(env)
    assert await env.free_blocks() == N_BLOCK, "free blocks after reset"

    # Traffic again
    await env.enable(True)
    await traffic_phase(env, 600)
    await restore_rates(env, STATIONS)
    await env.drain(limit=150000)
    await env.check_quiescent()
    env.log.info("reset_mid_traffic: %s", env.stats())


@cocotb.test()
async def access_first_cycle(dut):
    """Every port is offered a transfer in the first cycle after the power-on reset."""
    env = await start_env(dut, watchdog_cycles=60000, reset=False)
    await FallingEdge(dut.clk)
    for _ in range(4):
        await RisingEdge(dut.clk)
        await ReadOnly()
        env.check_quiet_outputs(valid=True, ready=True, where="in reset")
    await FallingEdge(dut.clk)
    await release_with_access(env)
    await after_reset_batch(env)
    await env.check_quiescent()
