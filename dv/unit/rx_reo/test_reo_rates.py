# ============================================================================
# test_reo_rates.py  Pipeline slots taken by the sweep, timeouts and moves
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from unit.rx_reo.reo_bench import DESC, SESS_W, SLOT_W, Layout, sess_of, start

WATCHDOG_US = 600

WIN_64 = 0
WIN_1024 = 3

OP_MPDU, OP_GRP, OP_BAR, OP_ADD, OP_DEL, OP_CHECK, OP_FIND, OP_TIME = range(8)

# Bit of the pass flag of an operation, above the park time, replay, last, run, flush,
# win, slot, resv and status
PASS_BIT = 16 + 1 + 1 + 1 + 1 + 2 + SLOT_W + 1 + 3

# Top fields of an operation at the decide stage
OP_TOP = Layout(("kind", 3), ("sess", SESS_W), ("desc", DESC.width))

# In-order frames of this session measure the record rate
STREAM = (15, 7)

# Handshake to direct entry of an in-order frame: the 7 cycles of the stages,
# and up to three operations or paused issue cycles ahead of it
IN_ORDER_LIMIT = 10


class SlotCount:
    """Operations at the decide stage by kind, and the cycles that issue paused."""

    def __init__(self, dut):
        self.dut = dut
        self.kinds = {}
        self.requeued = 0
        self.paused = 0
        self.on = False

    async def run(self):
        step = self.dut.u_reo.u_step
        width = len(step.i_e_op)
        while True:
            await FallingEdge(self.dut.i_clk)
            await ReadOnly()
            if not self.on:
                continue
            self.paused += int(step.o_hold.value)
            if not int(step.i_e_valid.value):
                continue
            word = int(step.i_e_op.value)
            kind = word >> (width - 3)
            if kind == OP_CHECK and word >> PASS_BIT & 1:
                kind = "skip"
            self.kinds[kind] = self.kinds.get(kind, 0) + 1
            self.requeued += int(step.requeue.value)

    def get(self, kind):
        return self.kinds.get(kind, 0)


async def stream(bench, count, first=0):
    """In-order frames of the stream session, and the cycles they took to enter."""
    for seq in range(first, first + count):
        bench.mpdu(*STREAM, seq)
    start_cycle = bench.cycle
    while bench.recs:
        await bench.cycles(1)
    return bench.cycle - start_cycle


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_rate_sweep(dut):
    """Records while 32 sessions hold frames with a timeout that never comes due:
    the sweep takes at most one pipeline slot in four."""
    bench = await start(dut, 31)
    bench.set_timeouts(30000, 1000)
    count = SlotCount(dut)
    cocotb.start_soon(count.run())
    bench.add(*STREAM, 0, WIN_64)
    for sta in range(1, 5):
        for tid in range(8):
            bench.add(sta, tid, 100, WIN_64)
            bench.mpdu(sta, tid, 102)
    await bench.settle()

    count.on = True
    records = 800
    spent = await stream(bench, records)
    await bench.settle()
    count.on = False
    rate = records / spent
    dut._log.info("sweep of 32 sessions: %d records in %d cycles (%.2f per cycle), %d checks",
                  records, spent, rate, count.get(OP_CHECK))
    assert spent <= records * 4 // 3 + 16, f"{records} records took {spent} cycles"
    bench.check(drained=False)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_rate_timeouts(dut):
    """Records while a timeout is applied about every 19 cycles. Each applied
    timeout takes its skip and the time operation of the next held frame
    beside the sweep check that found it, and no cycle of the engine."""
    bench = await start(dut, 32)
    tick = 4
    timeout = 12
    bench.set_timeouts(timeout, tick)
    count = SlotCount(dut)
    cocotb.start_soon(count.run())
    bench.add(*STREAM, 0, WIN_64)
    await bench.settle()

    # Every 19 cycles one more session holds two frames behind gaps, so its
    # first gap comes due 19 cycles after the one before and its second gap
    # right after its first, while in-order frames keep the input busy
    timed = []
    for index in range(48):
        sta, tid = 1 + index // 8, index % 8
        bench.add(sta, tid, 200, WIN_64)
        timed.append((sta, tid))
    await bench.settle()
    count.on = True
    records = 0
    start_cycle = bench.cycle
    end = 19 * len(timed) + 4 * timeout * tick
    index = 0
    while bench.cycle - start_cycle < end:
        if index < len(timed) and bench.cycle - start_cycle >= 19 * index:
            bench.mpdu(*timed[index], 202)
            bench.mpdu(*timed[index], 205)
            index += 1
        while len(bench.recs) < 4:
            bench.mpdu(*STREAM, records)
            records += 1
        await bench.cycles(1)
    while bench.recs:
        await bench.cycles(1)
    spent = bench.cycle - start_cycle
    await bench.settle()
    count.on = False

    for sta, tid in timed:
        bench.model.expire(sta * 8 + tid, 65535, timeout)
    bench.check()
    applied = 2 * len(timed)
    slots = count.get("skip") + count.get(OP_TIME) + count.get(OP_FIND) + count.requeued
    dut._log.info("%d timeouts applied among %d records in %d cycles (%.2f records per cycle):"
                  " %d checks, %d skips, %d time and %d find operations, %d put back, %d"
                  " cycles of paused issue, %.2f slots per applied timeout beside the checks",
                  applied, records, spent, records / spent, count.get(OP_CHECK),
                  count.get("skip"), count.get(OP_TIME), count.get(OP_FIND), count.requeued,
                  count.paused, slots / applied)
    assert count.paused == 0, f"issue paused for {count.paused} cycles"
    assert slots <= 2 * applied, f"{slots} slots for {applied} applied timeouts"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_rate_moves(dut):
    """Frames past the window that move it by one position, held on their own
    page, are taken one per cycle, and an in-order frame behind four such
    moves of a window of 1,024 reaches the direct queue in 10 cycles."""
    bench = await start(dut, 33)
    count = SlotCount(dut)
    cocotb.start_soon(count.run())
    for tid in range(8):
        bench.add(4, tid, 0 if tid < 4 else 3000, WIN_64 if tid < 4 else WIN_1024)
    await bench.settle()

    count.on = True
    records = 0
    for offset in range(60):
        for tid in range(8):
            base = 0 if tid < 4 else 3000
            win = 64 if tid < 4 else 1024
            bench.mpdu(4, tid, (base + win + offset) % 4096)
            records += 1
    start_cycle = bench.cycle
    while bench.recs:
        await bench.cycles(1)
    spent = bench.cycle - start_cycle
    await bench.settle()
    count.on = False
    dut._log.info("%d frames that move their window by one in %d cycles, %d cycles of paused"
                  " issue", records, spent, count.paused)
    assert spent <= records + 16, f"{records} moves took {spent} cycles"

    bench.add(5, 0, 100, WIN_1024)
    await bench.settle()
    bench.latency = []
    for offset in range(4):
        bench.mpdu(5, 0, 100 + 1024 + offset)
    last = bench.mpdu(5, 0, 104)
    await bench.settle()
    worst = max(bench.latency)
    dut._log.info("in-order frame behind four moves: %d cycles to the direct queue", worst)
    assert worst <= 10, f"frame {last} reached the direct queue {worst} cycles after its record"
    bench.check(drained=False)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_rate_moves_past_gap(dut):
    """Frames that move their window by one position through lost positions,
    while a frame is held further on the start's page, are taken one per
    cycle, and the move that reaches the held frame releases it."""
    bench = await start(dut, 38)
    count = SlotCount(dut)
    cocotb.start_soon(count.run())
    for tid in range(8):
        bench.add(6, tid, 0, WIN_64)
        bench.mpdu(6, tid, 40)
    await bench.settle()

    count.on = True
    records = 0
    for offset in range(40):
        for tid in range(8):
            bench.mpdu(6, tid, 64 + offset)
            records += 1
    start_cycle = bench.cycle
    while bench.recs:
        await bench.cycles(1)
    spent = bench.cycle - start_cycle
    await bench.settle()
    count.on = False
    dut._log.info("%d frames that move their window by one past lost positions in %d cycles,"
                  " %d cycles of paused issue", records, spent, count.paused)
    assert spent <= records + 16, f"{records} moves took {spent} cycles"
    bench.check(drained=False)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_rate_bar_moves(dut):
    """In-order frames of one session while BlockAckReqs of 12 other sessions each
    move a window of 1,024 across pages that hold frames. The moves wait for the
    step engine one by one, and the frames pass them."""
    bench = await start(dut, 34)
    sessions = [(sta, 1) for sta in range(2, 14)]
    for sta, tid in sessions:
        bench.add(sta, tid, 0, WIN_1024)
        for offset in (5, 200, 400, 600, 800, 1000):
            bench.mpdu(sta, tid, offset)
    bench.add(*STREAM, 0, WIN_64)
    await bench.settle()

    bench.latency = []
    for index, (sta, tid) in enumerate(sessions):
        bench.bar(sta, tid, 1024 + 64 * index)
    for seq in range(12):
        bench.mpdu(*STREAM, seq)
        await bench.cycles(4)
    await bench.settle()
    worst = max(bench.latency)
    dut._log.info("in-order frames behind %d BlockAckReq moves: at most %d cycles to the"
                  " direct queue", len(sessions), worst)
    assert worst <= 10, f"an in-order frame reached the direct queue {worst} cycles after its record"
    bench.check()


class EngineAtDecide:
    """State of the step engine and the park queue when a frame of one of the
    watched sessions first reaches the decide stage."""

    def __init__(self, dut, frames):
        self.dut = dut
        self.frames = frames  # (sess, seq)
        self.seen = {}

    async def run(self):
        step = self.dut.u_reo.u_step
        park = self.dut.u_reo.u_park
        below = len(step.i_e_op) - OP_TOP.width
        while True:
            await FallingEdge(self.dut.i_clk)
            await ReadOnly()
            if not int(step.i_e_valid.value):
                continue
            op = OP_TOP.unpack(int(step.i_e_op.value) >> below)
            key = (op["sess"], DESC.unpack(op["desc"])["seq"])
            if op["kind"] == OP_MPDU and key in self.frames and key not in self.seen:
                self.seen[key] = (int(step.busy_r.value), int(step.next_r.value),
                                  int(park.o_count.value))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_in_order_beside_engine(dut):
    """Frames at their window start whose run may go on into another mapped
    page, decided while BlockAckReqs of other sessions hold the step engine.
    First 12 BlockAckReqs keep one operation queued or others parked, then a
    single one holds the engine with nothing queued. Each frame reaches the
    direct queue within IN_ORDER_LIMIT cycles of its handshake, whether its
    next position lies on another page that holds a later frame only, or a
    run follows."""
    bench = await start(dut, 39)
    movers = [(sta, 1) for sta in range(2, 15)]
    for sta, tid in movers:
        bench.add(sta, tid, 0, WIN_1024)
        for offset in (5, 200, 400, 600, 800, 1000):
            bench.mpdu(sta, tid, offset)

    # (session, start, frames held, more engine operations ahead): the next
    # page holds a later frame only, a run on the next page, a run to the
    # end of the start's page and on, and a run on the next page beside one
    # move alone
    cases = [((15, 0), 63, (70,), True),
             ((15, 1), 127, (128, 129, 130, 200), True),
             ((15, 2), 300, tuple(range(301, 322)) + (400,), True),
             ((15, 3), 191, (192, 193, 260), False)]
    for (sta, tid), first, held, _ in cases:
        bench.add(sta, tid, first, WIN_1024)
        for seq in held:
            bench.mpdu(sta, tid, seq)
    await bench.settle()

    watch = EngineAtDecide(dut, {(sess_of(*key), first) for key, first, _, _ in cases})
    cocotb.start_soon(watch.run())
    for index, (sta, tid) in enumerate(movers[:-1]):
        bench.bar(sta, tid, 1024 + 64 * index)
    while bench.recs:
        await bench.cycles(1)
    frames = {}
    for key, first, _, crowded in cases:
        if crowded:
            await bench.cycles(20)
            frames[key] = bench.mpdu(*key, first)
    await bench.settle()
    bench.bar(*movers[-1], 1024)
    while bench.recs:
        await bench.cycles(1)
    await bench.cycles(4)
    for key, first, _, crowded in cases:
        if not crowded:
            frames[key] = bench.mpdu(*key, first)
    await bench.settle()
    bench.check()

    for key, first, held, _ in cases:
        dut._log.info("frame at window start %d of session %s, %d held: engine busy, queued,"
                      " parked %s at the decide stage, %s cycles to the direct queue",
                      first, key, len(held), watch.seen.get((sess_of(*key), first)),
                      bench.dir_wait.get(frames[key]))
    for key, first, _, crowded in cases:
        engine = watch.seen.get((sess_of(*key), first))
        wait = bench.dir_wait.get(frames[key])
        assert engine is not None and engine[0] and bool(engine[1] or engine[2]) == crowded, \
            f"frame {first} of session {key} did not meet the engine as intended: {engine}"
        assert wait is not None and wait <= IN_ORDER_LIMIT, \
            f"frame {first} of session {key} reached the direct queue {wait} cycles after its" \
            f" handshake"


class InputLoss:
    """Cycles in which a record was offered and not taken."""

    def __init__(self, dut):
        self.dut = dut
        self.lost = 0
        self.taken = 0
        self.paused = 0
        self.copies = 0
        self.refused = 0
        self.on = False

    async def run(self):
        reo = self.dut.u_reo
        while True:
            await FallingEdge(self.dut.i_clk)
            await ReadOnly()
            if not self.on:
                continue
            self.paused += int(reo.u_step.o_hold.value)
            self.copies += int(reo.u_issue.o_replay_take.value)
            self.refused += int(reo.u_step.o_fail.value)
            if int(self.dut.i_rec_valid.value):
                if int(self.dut.o_rec_ready.value):
                    self.taken += 1
                else:
                    self.lost += 1


async def window_moves(dut, seed, released, moves=10, gap=300):
    """In-order frames of the stream in every cycle, while three sessions of
    window 64 take turns every gap cycles to move their window past the frames
    they hold, two pages before the moving frame, and hold as many again
    behind the new start. Returns the input cycles lost per move."""
    bench = await start(dut, seed)
    loss = InputLoss(dut)
    cocotb.start_soon(loss.run())
    movers = [(sta, 0) for sta in range(1, 4)]
    starts = {}
    for sta, tid in movers:
        starts[sta] = 0
        bench.add(sta, tid, 0, WIN_64)
        for offset in range(1, released + 1):
            bench.mpdu(sta, tid, offset)
    bench.add(*STREAM, 0, WIN_64)
    await bench.settle()

    records = 0
    loss.on = True
    for index in range(moves):
        sta, tid = movers[index % len(movers)]
        base = starts[sta]
        if released or index:
            bench.mpdu(sta, tid, (base + 200) % 4096)
            starts[sta] = (base + 137) % 4096
            for offset in range(1, released + 1):
                bench.mpdu(sta, tid, (starts[sta] + offset) % 4096)
        for _ in range(gap):
            while len(bench.recs) < 4:
                bench.mpdu(*STREAM, records % 4096)
                records += 1
            await bench.cycles(1)
    loss.on = False
    while bench.recs:
        await bench.cycles(1)
    await bench.settle()
    dut._log.info("%d moves releasing %d frames each: %d records taken, %d input cycles lost,"
                  " %.1f per move; %d cycles of paused issue, %d copies, %d refused", moves,
                  released, loss.taken, loss.lost, loss.lost / moves, loss.paused, loss.copies,
                  loss.refused)
    return loss.lost / moves


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_rate_window_moves(dut):
    """A window move that releases ten frames and runs in the engine, with ten
    frames of its session behind it, takes at most 16 input cycles."""
    lost = await window_moves(dut, 35, 10)
    assert lost <= 16, f"{lost:.1f} input cycles lost per move"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_rate_window_moves_one(dut):
    """The same with one frame released and one held behind each move."""
    lost = await window_moves(dut, 36, 1)
    assert lost <= 7, f"{lost:.1f} input cycles lost per move"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_rate_window_moves_thirty(dut):
    """The same with thirty frames released and thirty held behind each move."""
    lost = await window_moves(dut, 37, 30)
    assert lost <= 36, f"{lost:.1f} input cycles lost per move"
