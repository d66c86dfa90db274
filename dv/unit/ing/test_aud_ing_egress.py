# ============================================================================
# test_aud_ing_egress.py  Admission while the release port is held
# ============================================================================

import cocotb

from unit.ing.ing_model import CLASS_DATA, CLASS_MGMT
from unit.ing.test_aud_ing import WATCHDOG_US, Bench

# A descriptor that needs no release record is taken within this many cycles
TAKE_CYCLES = 4

# Cycles the release port stays held after the valid descriptors are offered
HOLD_CYCLES = 200


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def admitted_pass_held_release(dut):
    """Valid descriptors with blocks free are taken while the release port is held.

    Eight invalid descriptors fill the release queue behind a held release
    port. A valid management descriptor and a data descriptor to an empty
    queue are then admitted (section 4.3), so neither needs a release record
    and each must be taken within TAKE_CYCLES.
    """
    bench = Bench(dut, seed=17)
    await bench.reset(enable=[1])
    bench.num_sta = 16
    bench.ready_prob["rel"] = 0.0

    # Release queue filled by invalid descriptors (station 2 is not enabled)
    for tid in range(8):
        bench.send(bench.new_desc(2, tid, CLASS_DATA, 100))
    for _ in range(200):
        await bench.run(1)
        if bench.desc_hold is None and not bench.desc_queue:
            break
    await bench.run(8)

    # Valid descriptors, one at a time
    waits = {}
    for name, desc in (("management", bench.new_desc(1, 0, CLASS_MGMT, 100)),
                       ("data", bench.new_desc(1, 1, CLASS_DATA, 100))):
        bench.send(desc)
        for cycle in range(HOLD_CYCLES):
            await bench.run(1)
            if bench.desc_hold is None and not bench.desc_queue:
                waits[name] = cycle + 1
                break
        else:
            waits[name] = None
            break

    # Release port free again, every record checked against the model
    bench.ready_prob["rel"] = 1.0
    await bench.drain()
    dut._log.info("cycles to take with 8 invalid records held: %s", waits)
    assert bench.stats["invalid"] == 8, dict(bench.stats)
    assert bench.stats["admitted"] == len(waits), dict(bench.stats)

    late = [f"{name} {'over ' + str(HOLD_CYCLES) if wait is None else wait} cycles"
            for name, wait in waits.items() if wait is None or wait > TAKE_CYCLES]
    assert not late, \
        f"admitted descriptor held while the release queue was full: {', '.join(late)}," \
        f" at most {TAKE_CYCLES} expected"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def management_behind_invalid_records(dut):
    """A management descriptor after 1 to 11 INVALID ones, release port held.

    The release queue takes 8 INVALID records, so from the ninth on the
    INVALID descriptor itself is held, which section 6 allows. Whenever every
    INVALID one was taken, the management descriptor that follows needs no
    release record and must be taken within TAKE_CYCLES.
    """
    bench = Bench(dut, seed=18)
    await bench.reset(enable=[1])
    bench.num_sta = 16
    results = []
    for count in range(1, 12):
        bench.ready_prob["rel"] = 0.0
        for tid in range(count):
            bench.send(bench.new_desc(15, tid % 8, CLASS_DATA, 100))
        taken_before = bench.stats["accepted"]
        for _ in range(HOLD_CYCLES):
            await bench.run(1)
        taken = bench.stats["accepted"] - taken_before
        wait = None
        if taken == count:
            bench.send(bench.new_desc(1, 0, CLASS_MGMT, 100))
            for cycle in range(HOLD_CYCLES):
                await bench.run(1)
                if bench.desc_hold is None and not bench.desc_queue:
                    wait = cycle + 1
                    break
        results.append((count, taken, wait))
        bench.ready_prob["rel"] = 1.0
        await bench.drain()

    dut._log.info("INVALID offered, taken while held, cycles to take the management one: %s",
                  results)
    wrong = [entry for entry in results
             if entry[1] != min(entry[0], 8) or (entry[0] <= 8 and (entry[2] is None
                                                                     or entry[2] > TAKE_CYCLES))]
    assert not wrong, \
        f"management descriptor held behind INVALID records (offered, taken, cycles): {wrong}," \
        f" all of up to 8 taken and the management one within {TAKE_CYCLES} cycles expected"
