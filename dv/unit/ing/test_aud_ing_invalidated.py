# ============================================================================
# test_aud_ing_invalidated.py  Lossless admission after stage-0 invalidations
# ============================================================================

import cocotb

from unit.ing.ing_model import CLASS_DATA, CLASS_MGMT
from unit.ing.test_aud_ing import WATCHDOG_US, Bench

# A valid lossless descriptor with a block free is taken within this many cycles
TAKE_CYCLES = 4


async def take(bench, desc, limit=200):
    bench.send(desc)
    for cycle in range(limit):
        await bench.run(1)
        if bench.desc_hold is None and not bench.desc_queue:
            return cycle + 1
    return None


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def lossless_after_two_stage0_invalidations(dut):
    """A valid lossless descriptor is taken after two NUM_STA writes made
    lossless descriptors invalid in stage 0 while the release port is held.

    Eight invalid and three dropped descriptors hold release records. Two
    management descriptors are each made invalid by a NUM_STA write in the
    cycle after their handshake. A third, valid, with two blocks free and the
    enqueue queue empty, must then be taken (section 4.3).
    """
    bench = Bench(dut, seed=5)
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

    # Two lossless descriptors made invalid in stage 0
    for station in (3, 2):
        assert await take(bench, bench.new_desc(station, 0, CLASS_MGMT, 100)) is not None
        bench.num_sta = station
        await bench.run(1)
    await bench.run(8)

    # Valid lossless descriptor on station 0
    wait = await take(bench, bench.new_desc(0, 0, CLASS_MGMT, 100), limit=500)
    dut._log.info("valid lossless descriptor taken after %s cycles", wait)
    assert wait is not None and wait <= TAKE_CYCLES, f"valid lossless descriptor held: {wait} cycles"
