# ============================================================================
# test_rx_engine_wait.py  In-order MPDUs beside other sessions' window moves
# ============================================================================

from cocotb.triggers import RisingEdge

from rx_model.records import SN_MOD, sn_add
from rx_tb.env import IN_ORDER_LIMIT, RxEnv
from rx_top.test_rx_latency_cases import case, ports_quiet


def check_in_order(env, name, probes):
    """Every in-order frame against 32 cycles plus the env's allowance, the probes first."""
    missing = [record for record in probes if record.addr not in env.allowances]
    assert not missing, (f"{name}: probes not taken as in order (sta, tid, sn):"
                         f" {[(record.sta, record.tid, record.sn) for record in missing[:6]]}")

    rows = []
    for addr, allowance in env.allowances.items():
        handshake, delivered = env.latencies[addr]
        rows.append((delivered - handshake - allowance, delivered - handshake, allowance, addr))
    probe_addresses = {record.addr for record in probes}
    worst_probe = max(row for row in rows if row[3] in probe_addresses)
    worst = max(rows)
    env.log.info("%s: %d probes, worst %d cycles with an allowance of %d (%s); %d in-order"
                 " frames, worst %d cycles with an allowance of %d (%s)", name, len(probes),
                 worst_probe[1], worst_probe[2], env.results[worst_probe[3]], len(rows),
                 worst[1], worst[2], env.results[worst[3]])

    over = [row for row in rows if row[0] > IN_ORDER_LIMIT]
    if over:
        _, cycles, allowance, addr = worst
        late_probes = sum(1 for row in over if row[3] in probe_addresses)
        raise AssertionError(
            f"in-order descriptor {env.results[addr]} left {cycles} cycles after its handshake,"
            f" with {env.backlogs[addr]} descriptors that leave at once handed over before it"
            f" still due (allowance {allowance}, bound {IN_ORDER_LIMIT + allowance} cycles);"
            f" {len(over)} of {len(rows)} in-order frames past the bound, {late_probes} of"
            f" them probes")


# ============================================================================
# Directed case
# ============================================================================

WAIT_NUM_STA  = 40
WAIT_PROBE    = (0, 0)           # station, TID
WAIT_HELD     = 70
WAIT_LEADING  = 63               # SNs 0 to 62 leave at once
WAIT_STA      = range(1, 31)
WAIT_TID      = 1
WAIT_AHEAD    = (1, 1000)
WAIT_PER_STA  = 3
WAIT_MOVE     = (1024, 2047)
WAIT_DELAY    = 10               # first BlockAckReq handshake to the probe's


def moving_radio(sta):
    return 1 if sta % 2 else 2


async def engine_wait(dut, name, held):
    env = RxEnv(dut, watchdog_cycles=200000)
    await env.start()
    await env.configure(num_sta=WAIT_NUM_STA, stations=range(WAIT_NUM_STA), reo_timeout=0)
    env.host_ready_prob = 1.0
    await env.agr_add(*WAIT_PROBE, 3, 0)
    for sta in WAIT_STA:
        await env.agr_add(sta, WAIT_TID, 3, 0)

    # Probe session: held frames on the next page, then the leading run
    for sn in held:
        env.send_nowait(0, env.mpdu(*WAIT_PROBE, sn))
    for sn in range(WAIT_LEADING):
        env.send_nowait(0, env.mpdu(*WAIT_PROBE, sn))

    # Three held frames per moving session
    for sta in WAIT_STA:
        for sn in env.rng.sample(range(WAIT_AHEAD[0], WAIT_AHEAD[1] + 1), WAIT_PER_STA):
            env.send_nowait(moving_radio(sta), env.mpdu(sta, WAIT_TID, sn))
    await ports_quiet(env)

    # BlockAckReqs back to back, the probe ten cycles after the first
    bars = [env.send_nowait(moving_radio(sta),
                            env.bar(sta, WAIT_TID, env.rng.randint(*WAIT_MOVE)))
            for sta in WAIT_STA]
    await bars[0].done.wait()
    first = bars[0].cycle
    # The source offers a record two cycles after the call
    while env.cycle < first + WAIT_DELAY - 2:
        await RisingEdge(dut.clk)
    probe = env.mpdu(*WAIT_PROBE, WAIT_LEADING)
    pending = env.send_nowait(0, probe)
    await pending.done.wait()
    assert pending.cycle == first + WAIT_DELAY, (
        f"{name}: probe handed over {pending.cycle - first} cycles after the first"
        f" BlockAckReq, not {WAIT_DELAY}")

    # Close the probe session past its held frames
    await ports_quiet(env)
    env.send_nowait(0, env.bar(*WAIT_PROBE, max(held) + 1))
    await env.drain(50000)
    check_in_order(env, name, [probe])


@case("engine_wait")
async def engine_wait_gap(dut):
    """SN 63 of a window of 1,024 with SN 70 held, ten cycles into 30 BlockAckReq moves."""
    await engine_wait(dut, "engine wait", held=(WAIT_HELD,))


@case("engine_wait_run")
async def engine_wait_run(dut):
    """As engine_wait with SN 64 held as well, so that SN 63 releases a run onto page 1."""
    await engine_wait(dut, "engine wait run", held=(WAIT_HELD, WAIT_LEADING + 1))
