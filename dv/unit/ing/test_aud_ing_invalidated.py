# ============================================================================
# test_aud_ing_invalidated.py  Lossless admission after stage-0 invalidations
# ============================================================================

import cocotb

from unit.ing.ing_model import CLASS_DATA, CLASS_MGMT
from unit.ing.test_aud_ing import WATCHDOG_US, Bench

# A valid lossless descriptor with a block free is taken within this many
# cycles of its offer, or of the first record that the port takes when it
# waits for a release entry
TAKE_CYCLES = 4

# Cycles the port stays held with the valid descriptor offered
HELD_CYCLES = 100


def count_records(bench):
    """Count the records that the release port takes, in bench.released."""
    bench.released = 0
    take_transfers = bench.take_transfers

    def counting():
        if bench.dut.o_rel_valid.value and bench.ready["rel"]:
            bench.released += 1
        take_transfers()

    bench.take_transfers = counting


async def take(bench, desc, limit=200):
    bench.send(desc)
    for cycle in range(limit):
        await bench.run(1)
        if bench.desc_hold is None and not bench.desc_queue:
            return cycle + 1
    return None


async def fill_release(bench, invalidations):
    """Hold the release port with eleven records, then make lossless
    descriptors invalid in stage 0 by NUM_STA writes in the cycle after their
    handshakes."""
    await bench.reset(enable=[0, 1, 2, 3])
    bench.num_sta = 16
    bench.free = 2
    bench.headroom = 64
    bench.ready_prob["rel"] = 0.0

    # Release records held: invalid (station 9) and dropped (station 1)
    for tid in range(8):
        assert await take(bench, bench.new_desc(9, tid, CLASS_DATA, 100)) is not None
    for tid in range(3):
        assert await take(bench, bench.new_desc(1, tid, CLASS_DATA, 100)) is not None
    await bench.run(8)

    for station in (3, 2)[:invalidations]:
        assert await take(bench, bench.new_desc(station, 0, CLASS_MGMT, 100)) is not None
        bench.num_sta = station
        await bench.run(1)
    await bench.run(8)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def lossless_after_one_stage0_invalidation(dut):
    """With eleven records held at the release port and one lossless
    descriptor made invalid in stage 0, a valid lossless descriptor is taken
    while the port stays held (section 4.3)."""
    bench = Bench(dut, seed=5)
    await fill_release(bench, 1)
    wait = await take(bench, bench.new_desc(0, 0, CLASS_MGMT, 100), limit=HELD_CYCLES)
    dut._log.info("valid lossless descriptor taken after %s cycles", wait)
    assert wait is not None and wait <= TAKE_CYCLES, f"valid lossless descriptor held: {wait} cycles"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def lossless_after_two_stage0_invalidations(dut):
    """After two lossless descriptors made invalid in stage 0 take the last
    release entries, a valid lossless descriptor may wait, and is taken once
    the port takes a record (section 4.3)."""
    bench = Bench(dut, seed=5)
    count_records(bench)
    await fill_release(bench, 2)

    desc = bench.new_desc(0, 0, CLASS_MGMT, 100)
    wait = await take(bench, desc, limit=HELD_CYCLES)
    dut._log.info("valid lossless descriptor taken after %s cycles with the port held", wait)
    if wait is not None:
        return

    before = bench.released
    bench.ready_prob["rel"] = 1.0
    first_record = None
    for cycle in range(HELD_CYCLES):
        await bench.run(1)
        if first_record is None and bench.released > before:
            first_record = cycle
        if bench.desc_hold is None and not bench.desc_queue:
            break
    assert first_record is not None, "no record taken after the port was freed"
    assert bench.desc_hold is None, "valid lossless descriptor held after the port took records"
    after = cycle - first_record
    dut._log.info("valid lossless descriptor taken %d cycles after the first record", after)
    assert after <= TAKE_CYCLES, (f"valid lossless descriptor taken {after} cycles after the port"
                                  f" took a record")
