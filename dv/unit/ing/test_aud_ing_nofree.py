# ============================================================================
# test_aud_ing_nofree.py  Admission with no free block
# ============================================================================

import cocotb

from unit.ing.ing_model import CLASS_DATA, CLASS_EAPOL, CLASS_MGMT, MPDU_LEN_MAX
from unit.ing.test_aud_ing import WATCHDOG_US, Bench

# A descriptor that needs no block is taken within this many cycles
TAKE_CYCLES = 4


async def taken_within(bench, desc, cycles):
    bench.send(desc)
    for _ in range(cycles):
        await bench.run(1)
        if bench.desc_hold is None and not bench.desc_queue:
            return True
    return False


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def data_and_invalid_pass(dut):
    """Data is dropped and invalid descriptors returned while no block is free."""
    bench = Bench(dut, seed=13)
    await bench.reset(enable=[1, 3])
    bench.num_sta = 16
    bench.consume = 0.0

    # HEADROOM 0 with the widest threshold, then the reset HEADROOM
    for headroom, alphas in ((0, [7, 7, 7, 7]), (64, [0, 0, 0, 0])):
        bench.headroom = headroom
        bench.alphas = alphas
        bench.free = 0
        await bench.run(8)
        dropped = bench.stats["dropped"]
        assert await taken_within(bench, bench.new_desc(3, 0, CLASS_DATA, 100), TAKE_CYCLES), \
            f"data descriptor held with no free block, HEADROOM {headroom}"
        await bench.drain()
        assert bench.stats["dropped"] == dropped + 1, dict(bench.stats)

    # Invalid descriptors of every class
    invalid = bench.stats["invalid"]
    cases = [bench.new_desc(2, 0, CLASS_DATA, 100),            # not enabled
             bench.new_desc(2, 1, CLASS_MGMT, 100),            # not enabled
             bench.new_desc(20, 2, CLASS_EAPOL, 100),          # not below NUM_STA
             bench.new_desc(1, 3, CLASS_MGMT, 0),              # no length
             bench.new_desc(1, 4, CLASS_EAPOL, MPDU_LEN_MAX + 1)]
    for desc in cases:
        assert await taken_within(bench, desc, TAKE_CYCLES), f"{desc} held with no free block"
    await bench.drain()
    assert bench.stats["invalid"] == invalid + len(cases), dict(bench.stats)

    # A valid lossless descriptor still waits, and data behind it with it
    admitted = bench.stats["admitted"]
    bench.send(bench.new_desc(1, 5, CLASS_MGMT, 100))
    bench.send(bench.new_desc(3, 6, CLASS_DATA, 100))
    await bench.run(40)
    assert bench.desc_hold is not None and bench.desc_hold.cls == CLASS_MGMT, \
        "lossless descriptor taken with no free block"
    bench.free = 1
    await bench.drain()
    assert bench.stats["admitted"] == admitted + 1, dict(bench.stats)
