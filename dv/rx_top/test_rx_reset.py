# ============================================================================
# test_rx_reset.py  Reset of the engine in mid-traffic, and the first cycle after it
# ============================================================================

import cocotb

from rx_model.records import ANS_NO_CONTEXT, DELIVERED, INVALID
from rx_tb import regs
from rx_tb.env import RxEnv

STATIONS = range(1, 16)


async def traffic(env, radio, sta, tid, numbers):
    for sn in numbers:
        await env.send(radio, env.mpdu(sta, tid, sn))


async def busy_engine(env):
    """Hold frames, collect fragments, stall the host and leave an answer waiting."""
    await env.configure(num_sta=16, stations=STATIONS, reo_timeout=0)
    await env.agr_add(1, 0, 3, 0)
    await env.agr_add(2, 4, 1, 100)
    for record in env.fragments(3, 2, 50, 3)[:2]:
        await env.send(0, record)
    numbers = list(range(1, 900, 3))
    env.rng.shuffle(numbers)
    tasks = [cocotb.start_soon(traffic(env, 0, 1, 0, numbers)),
             cocotb.start_soon(traffic(env, 1, 2, 4, range(101, 400))),
             cocotb.start_soon(traffic(env, 2, 4, 1, range(0, 4000)))]
    await env.cycles(200)
    env.host_stall(True)
    env.answer_pause(2, True)
    tasks.append(cocotb.start_soon(env.query(2, 1, 0, 3)))
    await env.cycles(300)
    return tasks


@cocotb.test()
async def reset_mid_traffic(dut):
    """Nothing from before the reset leaves, and only APB is served during the sweep."""
    env = RxEnv(dut, watchdog_cycles=150000)
    await env.start(random_reset_values=True)
    tasks = await busy_engine(env)

    for task in tasks:
        task.cancel()
    await env.reset(cycles=10, random_values=True, release=False)
    env.host_stall(False)
    env.answer_pause(2, False)

    # Every port is offered a transfer in the first cycle after reset
    early = env.mpdu(1, 0, 0)
    env.offer_record(0, early)
    env.offer_query(1, 2, 4, 0)
    dut.dlv_tready.value = 1
    first = cocotb.start_soon(env.apb_read(regs.VERSION, at_once=True))
    await env.release(wait_init=False)
    answer = cocotb.start_soon(env.query(1, 2, 4, 0, offered=True))
    value, pslverr = await first
    assert value == regs.VERSION_VALUE and not pslverr
    assert env.last_apb_length <= 4, f"first access took {env.last_apb_length} cycles"

    # Commands and counter copies are refused during the sweep
    await env.apb_write(regs.CMD_ARG, regs.cmd_arg(1, 0, 0, 0))
    await env.apb_write(regs.CMD, regs.OP_ADD, expect=True)
    await env.apb_write(regs.CNT_SEL, regs.cnt_sel(1, 0), expect=True)
    await env.apb_read(regs.NUM_STA)
    await env.wait_init()
    assert (await answer).status == ANS_NO_CONTEXT

    # The engine starts from its reset state
    for address in (regs.NUM_STA, regs.STA_EN, regs.SLOTS_USED, regs.PAGES_USED,
                    regs.INVALID_COUNT, regs.TICK_DIV, regs.REO_TIMEOUT):
        await env.apb_read(address)
    await env.configure(num_sta=16, stations=STATIONS, reo_timeout=0)
    await env.agr_add(1, 0, 0, 10)
    after = [env.mpdu(1, 0, sn) for sn in (12, 11, 10)] + [env.mpdu(4, 1, 0, retry=1)]
    await env.send_all([(0, record) for record in after])
    await env.drain(10000)
    env.expect([(early, INVALID)] + [(record, DELIVERED) for record in after])
    await env.check_counters(1, 0)
    await env.check_counters(4, 1)


@cocotb.test()
async def reset_twice(dut):
    """A second reset during the sweep of the first restarts it."""
    env = RxEnv(dut, watchdog_cycles=60000)
    await env.start()
    await env.configure(num_sta=4, stations=[1])
    await env.reset(cycles=3, wait_init=False)
    await env.wait_cycles(3000)
    await env.reset(cycles=2)
    record = env.mpdu(1, 0, 0)
    await env.send(0, record)
    await env.drain(2000)
    env.expect([(record, INVALID)])
