# ============================================================================
# test_rx_store_free.py  Random takes and frees under the store list checks
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

N_SLOT = 16
N_PAGE = 8
PHASES = 40
PHASE_CYCLES = 400

# Take and free rates of a phase, from a list that runs dry to one that fills
RATES = ((1.0, 0.1), (0.9, 0.5), (0.5, 0.5), (0.3, 0.9), (0.1, 1.0), (1.0, 1.0))


def bit(signal):
    return int(signal.value) & 1


def landing(free_list):
    """A refill read from the recycled FIFO reaches the cache in this cycle."""
    return bool(int(free_list.refill_r.value) & 2)


@cocotb.test()
async def random_takes_and_frees(dut):
    """Both lists drained and refilled at changing rates, the recycled FIFO in use."""
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
    for name in ("i_reo_slot_take", "i_frag_slot_take", "i_slot_free_valid", "i_slot_free",
                 "i_page_take", "i_page_free_valid", "i_page_free"):
        getattr(dut, name).value = 0
    dut.i_rst_n.value = 0
    await ClockCycles(dut.i_clk, 4)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1

    slots_out = set()
    pages_out = set()
    seen = {"recycled slots": 0, "recycled pages": 0, "no slot": 0, "no page": 0,
            "both slot takes": 0, "slot free as a refill lands": 0,
            "page free as a refill lands": 0}

    for phase in range(PHASES):
        take_rate, free_rate = random.choice(RATES)
        for _ in range(PHASE_CYCLES):
            await FallingEdge(dut.i_clk)

            # takes of offered entries
            reo_take = bit(dut.reo_slot_valid) and random.random() < take_rate
            frag_take = bit(dut.frag_slot_valid) and random.random() < take_rate
            page_take = bit(dut.page_valid) and random.random() < take_rate
            dut.i_reo_slot_take.value = int(reo_take)
            dut.i_frag_slot_take.value = int(frag_take)
            dut.i_page_take.value = int(page_take)

            # frees of outstanding entries
            slot_free = slots_out and random.random() < free_rate
            page_free = pages_out and random.random() < free_rate
            dut.i_slot_free_valid.value = int(bool(slot_free))
            dut.i_page_free_valid.value = int(bool(page_free))
            if slot_free:
                slot = random.choice(sorted(slots_out))
                dut.i_slot_free.value = slot
                slots_out.discard(slot)
            if page_free:
                page = random.choice(sorted(pages_out))
                dut.i_page_free.value = page
                pages_out.discard(page)
            if reo_take:
                slots_out.add(int(dut.reo_slot.value))
            if frag_take:
                slots_out.add(int(dut.frag_slot.value))
            if page_take:
                pages_out.add(int(dut.page.value))

            slot_list = dut.u_store.u_slot_free
            page_list = dut.u_store.u_page_free
            seen["recycled slots"] += int(slot_list.ram_count_r.value) != 0
            seen["recycled pages"] += int(page_list.ram_count_r.value) != 0
            seen["no slot"] += len(slots_out) == N_SLOT
            seen["no page"] += len(pages_out) == N_PAGE
            seen["both slot takes"] += reo_take and frag_take
            seen["slot free as a refill lands"] += bool(slot_free) and landing(slot_list)
            seen["page free as a refill lands"] += bool(page_free) and landing(page_list)

    await FallingEdge(dut.i_clk)
    for name in ("i_reo_slot_take", "i_frag_slot_take", "i_page_take", "i_slot_free_valid",
                 "i_page_free_valid"):
        getattr(dut, name).value = 0
    await ClockCycles(dut.i_clk, 4)

    dut._log.info("cycles with each case: %s", seen)
    assert all(count > 0 for count in seen.values()), f"a case was never reached: {seen}"
    assert int(dut.free_slots.value) == N_SLOT - len(slots_out)
    assert int(dut.free_pages.value) == N_PAGE - len(pages_out)
