# ============================================================================
# test_rx_counter_copy.py  Counter copies taken while the row's records arrive
# ============================================================================

import bisect

import cocotb
from cocotb.triggers import Event

from rx_model.model import COPY_AGE, COUNTER_NAME, RECEIVED
from rx_model.records import SN_MOD
from rx_tb import regs
from rx_tb.env import RxEnv
from rx_top.test_rx_random import Originator

ROW_STA     = 1
ROW_TID     = 3
ROW_RADIO   = 1
OTHER_STA   = range(2, 10)   # without agreements, on radios 0 and 2
OTHER_GAP   = (0, 3)
ROW_GAP     = (0, 4)
ROW_RECORDS = 1500
COPY_GAP    = (20, 300)
READY       = float(cocotb.plusargs.get("ready", "0.3"))


async def other_traffic(env, radio, stations, done):
    sn = {sta: env.rng.randrange(SN_MOD) for sta in stations}
    while not done.is_set():
        sta = env.rng.choice(stations)
        sn[sta] = (sn[sta] + 1) % SN_MOD
        await env.send(radio, env.mpdu(sta, env.rng.randrange(8), sn[sta]))
        await env.cycles(env.rng.randint(*OTHER_GAP))


async def row_traffic(env, originator, done):
    """Losses, resends, repeats, old frames, jumps, BlockAckReqs and faulty fragments."""
    sent = 0
    while sent < ROW_RECORDS:
        for record in originator.records():
            await env.send(ROW_RADIO, record)
            sent += 1
            await env.cycles(env.rng.randint(*ROW_GAP))
    done.set()


async def copy_and_read(env, received_at):
    """One copy of the row and a read of every counter.

    Returns the problems of each counter against the model, and for RECEIVED the oldest
    record handed over 16 cycles or more before the completion that the copy leaves out.
    """
    await env.apb_write(regs.CNT_SEL, regs.cnt_sel(ROW_STA, ROW_TID))
    completion = env.last_apb_cycle
    env.flush(completion)
    problems = []
    values = []
    for index, address in enumerate(regs.CNT_ADDRESSES):
        value, _ = await env.apb_read(address, check=False)
        values.append(value)
        problem = env.model.counter_problem(index, value)
        if problem:
            problems.append(f"{problem}, read {value} (copy at cycle {completion})")

    # Handshakes of the row's records, from the testbench rather than the model
    handshakes = sorted(received_at())
    due = bisect.bisect_right(handshakes, completion - COPY_AGE)
    most = bisect.bisect_right(handshakes, completion)
    seen = values[RECEIVED]
    oldest = completion - handshakes[seen] if seen < due else None
    if seen > most:
        problems.append(f"RECEIVED read {seen} with {most} records handed over by the"
                        f" completion at cycle {completion}")
    return problems, (completion, seen, due, oldest)


@cocotb.test()
async def counter_copy(dut):
    """Every counter of a row copied while its records arrive, other radios busy."""
    env = RxEnv(dut, watchdog_cycles=600000)
    await env.start()
    await env.configure(num_sta=16, stations=range(1, 16), reo_timeout=0, defrag_timeout=0)
    start = env.rng.randrange(SN_MOD)
    await env.agr_add(ROW_STA, ROW_TID, 0, start)
    originator = Originator(env, ROW_STA, ROW_TID, ROW_RADIO, code=0, ssn=start)
    env.host_ready_prob = READY

    def received_at():
        return [cycle for addr, cycle in env.handshakes.items()
                if (env.sent[addr].sta, env.sent[addr].tidx) == (ROW_STA, ROW_TID)]

    done = Event()
    others = list(OTHER_STA)
    tasks = [cocotb.start_soon(other_traffic(env, radio, others[index::2], done))
             for index, radio in enumerate((0, 2))]
    tasks.append(cocotb.start_soon(row_traffic(env, originator, done)))
    problems = []
    copies = []
    while not done.is_set():
        await env.cycles(env.rng.randint(*COPY_GAP))
        found, copy = await copy_and_read(env, received_at)
        problems += found
        copies.append(copy)
    for task in tasks:
        await task

    # A clean MSDU ends any open context, and the delete releases the held frames
    await env.send(ROW_RADIO, env.fragments(ROW_STA, ROW_TID, originator.next, 2)[0])
    await env.send(ROW_RADIO, env.fragments(ROW_STA, ROW_TID, originator.next, 2)[1])
    await env.agr_del(ROW_STA, ROW_TID)
    env.host_ready_prob = 1.0
    await env.drain(100000)
    found, copy = await copy_and_read(env, received_at)
    problems += found
    copies.append(copy)

    short = [copy for copy in copies if copy[3] is not None]
    worst = max(short, key=lambda copy: copy[3]) if short else None
    totals = env.model.counters(ROW_STA, ROW_TID)
    env.log.info("%d copies with delivery ready %.0f%% of cycles, %d short of RECEIVED,"
                 " oldest record left out %s cycles before the completion; row totals %s",
                 len(copies), 100 * READY, len(short), worst[3] if worst else None,
                 dict(zip(COUNTER_NAME, totals)))
    assert not problems, (f"{len(problems)} counter reads outside the copy's range, first:"
                          f" {problems[:4]}; RECEIVED short in {len(short)} of {len(copies)}"
                          f" copies, worst (completion, read, due, oldest missing age)"
                          f" {worst}")
