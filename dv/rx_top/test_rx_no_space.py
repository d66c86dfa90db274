# ============================================================================
# test_rx_no_space.py  Reservations refused with the reorder pages used up
# ============================================================================

import cocotb

from rx_model.records import ANS_OK, DELIVERED, NO_SPACE, PAGES
from rx_tb import regs
from rx_tb.env import RxEnv

FRAMES = 16
LAST_SN = 1 + 64 * (FRAMES - 1)


async def settle(env, cycles=400):
    await env.inputs_idle()
    await env.wait_cycles(cycles)
    env.flush(env.cycle - 1)
    env.model.settle(env.cycle)


@cocotb.test()
async def no_space(dut):
    """260 sessions hold one frame per page of 64 sequence numbers, 4,160 in all.

    The last rounds are sent one per session, with a pause after each round,
    because the model cannot tell a refused reservation from a given one
    until the NO_SPACE descriptor has had time to leave.
    """
    env = RxEnv(dut, watchdog_cycles=400000)
    await env.start()
    await env.configure(num_sta=40, stations=range(0, 40), reo_timeout=0)
    sessions = [(sta, tid) for sta in range(0, 40) for tid in range(8)][:260]
    for sta, tid in sessions:
        await env.agr_add(sta, tid, 3, 0)
    bulk, last = sessions[:196], sessions[196:]

    # Bulk sessions on radios 1 and 2, all frames while space is certain
    items = []
    for index, (sta, tid) in enumerate(bulk):
        radio = 1 + index % 2
        items += [(radio, env.mpdu(sta, tid, 1 + 64 * k)) for k in range(FRAMES)]
    await env.send_all(items)
    sent = [record for _, record in items]

    # The last 64 sessions on radio 0, one frame each per round, highest first
    for round_index in range(FRAMES):
        sn = LAST_SN - 64 * round_index
        records = [env.mpdu(sta, tid, sn) for sta, tid in last]
        await env.send_all([(0, record) for record in records])
        sent += records
        if round_index >= 13:
            await settle(env)
    await settle(env)

    refused = [record for record in sent if env.status(record) == NO_SPACE]
    env.log.info("%d of %d frames refused", len(refused), len(sent))
    assert len(refused) >= len(sent) - PAGES, f"only {len(refused)} frames refused"
    assert all((record.sta, record.tid) in last for record in refused)
    for address in (regs.SLOTS_USED, regs.PAGES_USED, regs.SLOTS_PEAK, regs.PAGES_PEAK):
        await env.apb_read(address)
    await env.check_irq()

    # The scoreboard leaves a refused frame's bit clear
    checked = set()
    for record in refused:
        if (record.sta, record.tid) in checked:
            continue
        checked.add((record.sta, record.tid))
        answer = await env.query(0, record.sta, record.tid, 3)
        assert answer.status == ANS_OK and not answer.bit(record.sn), \
            f"bit of refused sn {record.sn} of session {record.sta}/{record.tid} set"

    # Free the bulk sessions, send the refused frames again, then release all
    await env.send_all([(1 + index % 2, env.bar(sta, tid, LAST_SN + 1))
                        for index, (sta, tid) in enumerate(bulk)])
    again = [env.mpdu(record.sta, record.tid, record.sn) for record in refused]
    await env.send_all([(0, record) for record in again])
    await env.send_all([(0, env.bar(sta, tid, LAST_SN + 1)) for sta, tid in last])
    await env.drain(40000)
    env.expect([(record, DELIVERED) for record in sent + again if record not in refused])
    await env.apb_read(regs.PAGES_USED)
    await env.apb_read(regs.SLOTS_USED)
    await env.check_counters(*last[-1])
