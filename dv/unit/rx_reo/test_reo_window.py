# ============================================================================
# test_reo_window.py  Window decisions, runs and moves of the session pipeline
# ============================================================================

import cocotb

from unit.rx_reo.reo_bench import start
from unit.rx_reo.reo_model import INVALID, SN_MOD

# Simulated-time watchdog of every test
WATCHDOG_US = 400

WIN_64 = 0
WIN_256 = 1
WIN_1024 = 3


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_decisions(dut):
    """Hold, fill, duplicate, old, no space, and frames outside agreements."""
    bench = await start(dut, 1)
    bench.add(1, 0, 100, WIN_64)
    await bench.settle()

    # gap at 100, held 101 and 103, duplicate of 101, then the fill
    bench.mpdu(1, 0, 101)
    bench.mpdu(1, 0, 103)
    bench.mpdu(1, 0, 101, retry=1)
    bench.mpdu(1, 0, 102, resv=False)
    bench.mpdu(1, 0, 100)
    bench.mpdu(1, 0, 99)
    bench.mpdu(1, 0, 102)
    bench.mpdu(1, 0, 104)

    # outside every agreement: other TID, non-QoS, pass records
    bench.mpdu(1, 1, 7)
    bench.mpdu(1, 0, 105, qos=0)
    bench.passed(2, 3, 9, INVALID)
    await bench.settle()
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_runs_across_pages(dut):
    """A fill releases a run of held frames across three pages."""
    bench = await start(dut, 2)
    bench.add(2, 5, 60, WIN_256)
    for seq in range(61, 200):
        bench.mpdu(2, 5, seq)
    bench.mpdu(2, 5, 60)
    bench.mpdu(2, 5, 200)
    await bench.settle()
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_move_17_pages(dut):
    """A move at window 1,024 across 17 pages and the wrap from 4,095 to 0."""
    bench = await start(dut, 3)
    start_sn = 4000
    bench.add(3, 2, start_sn, WIN_1024)
    held = [start_sn + 1] + [start_sn + 64 * block + 7 for block in range(1, 16)]
    held += [start_sn + 1023]
    for seq in held:
        bench.mpdu(3, 2, seq % SN_MOD)
    await bench.settle()

    # the frame at distance 2,047 releases everything and lands at the top
    bench.mpdu(3, 2, (start_sn + 2047) % SN_MOD)
    await bench.settle()
    bench.bar(3, 2, (start_sn + 2048) % SN_MOD)
    bench.mpdu(3, 2, (start_sn + 2048) % SN_MOD)
    await bench.settle()
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_wrap(dut):
    """Holds, runs and moves across the wrap at window 1,024."""
    bench = await start(dut, 4)
    bench.add(4, 1, 3900, WIN_1024)
    for seq in list(range(3905, 4096, 3)) + list(range(0, 300, 5)):
        bench.mpdu(4, 1, seq)
    for seq in range(3900, 4096):
        bench.mpdu(4, 1, seq)
    bench.mpdu(4, 1, 900)
    bench.mpdu(4, 1, 1400)
    for seq in range(380, 400):
        bench.mpdu(4, 1, seq)
    await bench.settle()
    bench.delete(4, 1)
    await bench.settle()
    bench.check()
    assert bench.cmd_done == 2, f"{bench.cmd_done} command completions, expected 2"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_rx01_move_on_released_position(dut):
    """RX-01: a move at 1,024 by a frame on a released position while the
    release queue is held, and two release entries on one page."""
    bench = await start(dut, 5)
    bench.add(5, 0, 10, WIN_1024)
    for seq in (11, 12, 20, 30, 40, 1033):
        bench.mpdu(5, 0, seq)
    await bench.settle()

    bench.hold_rel = True
    # 1,054 stands at the position of 30, which the move releases
    bench.mpdu(5, 0, 1054)
    bench.mpdu(5, 0, 1055)
    bench.mpdu(5, 0, 1056)
    await bench.cycles(300)
    assert bench.rel_entries == 0
    bench.hold_rel = False
    await bench.settle()

    # two release entries on one page: a run, then the rest of that page
    bench.mpdu(5, 0, 1040)
    bench.mpdu(5, 0, 1042)
    bench.mpdu(5, 0, 31)
    bench.mpdu(5, 0, 32)
    bench.bar(5, 0, 1041)
    bench.bar(5, 0, 1043)
    bench.mpdu(5, 0, 1043)
    await bench.settle()
    bench.delete(5, 0)
    await bench.settle()
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_rx05_top_of_window_kept(dut):
    """RX-05: a frame held at the top of the new window shares a page index
    with frames the move releases, and stays held."""
    bench = await start(dut, 6)
    bench.add(6, 4, 10, WIN_1024)
    for seq in (11, 15, 1033):
        bench.mpdu(6, 4, seq)
    await bench.settle()

    # the frame at 1,039 lands on the position of 15 and moves the start to 16
    bench.mpdu(6, 4, 1039)
    await bench.settle()
    state = bench.model.sessions[6 * 8 + 4]
    assert 1033 in state.held and 1039 in state.held
    bench.check()

    for seq in range(16, 1033):
        bench.mpdu(6, 4, seq)
    await bench.settle()
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_bar(dut):
    """BlockAckReqs before, at and after the start, and far ahead."""
    bench = await start(dut, 7)
    bench.add(7, 6, 500, WIN_64)
    for seq in (502, 503, 505, 540, 563):
        bench.mpdu(7, 6, seq)
    bench.bar(7, 6, 499)
    bench.bar(7, 6, 500)
    bench.bar(7, 6, 503)
    bench.bar(7, 6, 541)
    bench.mpdu(7, 6, 541)
    bench.bar(7, 6, 2500)
    bench.mpdu(7, 6, 2500)
    bench.mpdu(7, 6, 2502)
    bench.bar(7, 6, 2)
    bench.bar(8, 0, 5)
    await bench.settle()
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_groups(dut):
    """Completed fragment groups held, released and delivered directly."""
    bench = await start(dut, 10)
    bench.add(12, 2, 50, WIN_64)
    bench.group(12, 2, 52)
    bench.group(12, 2, 51)
    bench.group(12, 2, 53, resv=False)
    bench.group(12, 2, 49)
    bench.group(12, 3, 5)
    await bench.settle()
    bench.mpdu(12, 2, 50)
    await bench.settle()
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_back_to_back(dut):
    """Operations of one session in consecutive cycles, so every decision
    depends on state forwarded from the ones just before it."""
    bench = await start(dut, 11)
    bench.add(13, 0, 0, WIN_64)
    seq = 0
    for _ in range(60):
        burst = list(range(seq, seq + 8))
        bench.rng.shuffle(burst)
        for item in burst:
            bench.mpdu(13, 0, item % SN_MOD)
        if bench.rng.random() < 0.3:
            bench.mpdu(13, 0, (seq + bench.rng.randrange(8)) % SN_MOD)
        seq += 8
    await bench.settle()
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_latency(dut):
    """In-order frames leave on the direct queue within 10 cycles."""
    bench = await start(dut, 13)
    bench.add(15, 0, 0, WIN_64)
    await bench.settle()
    bench.latency = []
    for seq in range(200):
        bench.mpdu(15, 0, seq)
    await bench.settle()
    bench.check()
    worst = max(bench.latency)
    dut._log.info("input handshake to direct entry: %d cycles at most, %d frames",
                  worst, len(bench.latency))
    assert worst <= 10, f"direct entry {worst} cycles after the record"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_throughput(dut):
    """One record per cycle for holds, in-order frames, duplicates and old."""
    bench = await start(dut, 15)
    bench.add(15, 2, 0, WIN_1024)
    await bench.settle()
    for seq in range(1, 400):
        bench.mpdu(15, 2, seq)
    for seq in range(1, 100):
        bench.mpdu(15, 2, seq)
    bench.add(15, 3, 0, WIN_64)
    for seq in range(400):
        bench.mpdu(15, 3, seq)
    for seq in range(300):
        bench.mpdu(15, 3, seq)
    start_cycle = bench.cycle
    records = len(bench.recs)
    while bench.recs:
        await bench.cycles(1)
    spent = bench.cycle - start_cycle
    dut._log.info("%d records in %d cycles", records, spent)
    assert spent <= records + 16, f"{records} records took {spent} cycles"
    bench.mpdu(15, 2, 0)
    await bench.settle()
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_latency_beside_move(dut):
    """In-order frames of one session leave within 10 cycles while another
    session's frame moves a window of 1,024 across 17 blocks."""
    bench = await start(dut, 19)
    bench.add(15, 4, 0, WIN_64)
    bench.add(15, 5, 10, WIN_1024)
    for block in range(17):
        bench.mpdu(15, 5, 11 + 64 * block)
    await bench.settle()
    bench.latency = []
    bench.mpdu(15, 5, 10 + 2047)
    for seq in range(40):
        bench.mpdu(15, 4, seq)
    await bench.settle()
    bench.check()
    worst = max(bench.latency)
    dut._log.info("in-order frames beside a 17-block move: %d cycles at most to the direct "
                  "queue", worst)
    assert worst <= 10, f"direct entry {worst} cycles after the record beside a move"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_wait_after_move(dut):
    """A hold that finds no slot in its first cycle, decided after an
    operation that ended in a move, waits with its own window start."""
    bench = await start(dut, 23)
    bench.add(6, 0, 0, WIN_64)
    bench.add(7, 0, 2000, WIN_64)
    await bench.settle()

    # the fragment port keeps every slot but the one offered to the pipeline
    bench.hoard = True
    while int(dut.o_free_slots.value) > 1 or int(dut.o_frag_slot_valid.value):
        await bench.cycles(1)

    # the hold takes the last slot, and the BlockAckReq ends in a move
    bench.mpdu(6, 0, 20, resv=True)
    bench.bar(6, 0, 10)
    bench.mpdu(7, 0, 2005, resv=True)
    await bench.cycles(100)
    assert int(dut.u_reo.u_step.busy_r.value), "the hold did not wait for a slot"
    bench.release_hoard()

    for seq in range(2000, 2005):
        bench.mpdu(7, 0, seq)
    await bench.settle()
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_move_step_rate(dut):
    """A move across many mapped blocks steps one block per cycle.

    The session holds one frame in each of blocks 1 to 16 (the frame of
    block 0 leaves when the frame of block 16 moves the window by two), and
    a frame at 2057 then moves the window past blocks 1 to 15. Every block
    after the first is read ahead, so each step takes one cycle and only the
    first may wait for a restart of the reads (3 cycles). With the output
    unit taking an entry in every cycle, n release entries must leave within
    n + 6 cycles."""
    bench = await start(dut, 29)
    bench.add(15, 5, 10, WIN_1024)
    for block in range(17):
        bench.mpdu(15, 5, 11 + 64 * block)
    await bench.settle()
    bench.rel_cycles = []
    bench.mpdu(15, 5, 10 + 2047)
    await bench.settle()
    bench.check()
    count = len(bench.rel_cycles)
    span = bench.rel_cycles[-1] - bench.rel_cycles[0] + 1
    dut._log.info("move across %d blocks: %d release entries in %d cycles", count, count, span)
    assert count >= 15, f"{count} release entries, fewer than the 15 blocks passed"
    assert span <= count + 6, f"{count} block steps took {span} cycles"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_run_step_rate(dut):
    """A run that a move releases past its target steps one block per cycle.

    The session holds sequence numbers 1 to 440, blocks 0 to 6, behind the
    gap at 0. A frame at 1,088 moves the start to 65, and the run of held
    positions from 65 continues the release to 440. Each block the run fills
    into is read ahead, so each step takes one cycle (design document
    section 5.6), and one more cycle is allowed where the move reaches its
    target's block and the run begins. With the output unit taking an entry
    in every cycle, n release entries must leave within n + 1 cycles."""
    bench = await start(dut, 31)
    bench.add(14, 3, 0, WIN_1024)
    for seq in range(1, 441):
        bench.mpdu(14, 3, seq)
    await bench.settle()
    bench.rel_cycles = []
    bench.mpdu(14, 3, 1088)
    await bench.settle()
    bench.check()
    count = len(bench.rel_cycles)
    span = bench.rel_cycles[-1] - bench.rel_cycles[0] + 1
    dut._log.info("run across %d blocks: %d release entries in %d cycles", count, count, span)
    assert count >= 7, f"{count} release entries, fewer than the 7 blocks released"
    assert span <= count + 1, f"{count} block steps took {span} cycles"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_direct_behind_long_waiting_release(dut):
    """A direct entry leaves after an older release entry of its session, however
    many direct entries of other sessions passed that release while it waited."""
    bench = await start(dut, 11)
    bench.add(5, 0, 0, WIN_64)
    bench.mpdu(5, 0, 1)
    await bench.settle()

    bench.hold_rel = True
    bench.mpdu(5, 0, 0)
    for seq in range(40):
        bench.mpdu(7, 0, seq, qos=0)
    bench.mpdu(5, 0, 2)
    await bench.cycles(300)
    bench.hold_rel = False
    await bench.settle()
    bench.check()
