# ============================================================================
# test_reo_park.py  Copies of parked operations after delivery backpressure
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from unit.rx_reo.reo_bench import DESC, DIR, REC, Layout, start

WATCHDOG_US = 200

WIN_256 = 1

# Two radios of sessions without agreement, and in-order frames under one
RADIOS = ((4, 0), (5, 0))
ORDERED = (1, 3)
BURST = 20

# Spec in-order latency, handshake to the delivery port, before the cycles
# added for the descriptors ahead of the frame
IN_ORDER_LIMIT = 32

# Cycles after the release in which neither a copy is issued nor a record
# decided without parking:
#   5  direct queue left full, drained one entry per cycle
#   9  wait held by the engine, retried on a page read (ENG_WAIT refused
#      reads, one cycle of paused issue, three cycles of read)
#   6  head of the park queue held until that wait is done, then stages A
#      to E for the copy behind it to be decided
#   3  reads ahead of the park queue filled again after a refused copy
RELEASE_COST = 5 + 9 + 6 + 3

# Cycles without a record taken once the park queue is empty: the buffer
# entries still held by records that parked before it emptied
BUFFER_COST = 8


class Flow:
    """Copies issued, records taken and parked, and the delivery of each frame."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.copy_cycles = []
        self.take_cycles = {}
        self.parked = set()
        self.empty_cycles = []
        self.handed = {}
        self.ahead = {}
        self.left = {}
        self.open = set()
        step = dut.u_reo.u_step
        rest = len(step.i_e_op) - 3 - len(step.i_park_head_sess) - DESC.width
        self.op = Layout(("kind", 3), ("sess", len(step.i_park_head_sess)),
                         ("desc", DESC.width), ("rest", rest))

    async def run(self):
        dut = self.dut
        reo = dut.u_reo
        while True:
            await FallingEdge(dut.i_clk)
            await ReadOnly()
            self.cycle += 1
            if int(reo.u_issue.o_replay_take.value):
                self.copy_cycles.append(self.cycle)
            if int(reo.u_step.o_park.value):
                op = self.op.unpack(int(reo.u_step.i_e_op.value))
                self.parked.add(DESC.unpack(op["desc"])["addr"])
            if not int(reo.u_park.o_busy.value):
                self.empty_cycles.append(self.cycle)
            if int(dut.o_dir_valid.value) and int(dut.i_dir_ready.value):
                entry = DIR.unpack(int(dut.o_dir.value))
                frame = DESC.unpack(entry["desc"])["addr"]
                self.left[frame] = self.cycle
                self.open.discard(frame)
            if int(dut.i_rec_valid.value) and int(dut.o_rec_ready.value):
                word = REC.unpack(int(dut.i_rec.value))
                frame = DESC.unpack(word["desc"])["addr"]
                self.take_cycles[self.cycle] = frame
                self.handed[frame] = self.cycle
                self.ahead[frame] = len(self.open)
                self.open.add(frame)

    def copies(self, first, last):
        return sum(1 for cycle in self.copy_cycles if first <= cycle < last)

    def taken(self, first, last):
        return [frame for cycle, frame in self.take_cycles.items() if first <= cycle < last]


def burst(bench, next_seq):
    """Twenty frames of each radio, offered back to back, and one to five
    in-order frames under the agreement."""
    for _ in range(BURST):
        for sta, tid in RADIOS:
            bench.mpdu(sta, tid, next_seq[(sta, tid)] % 4096)
            next_seq[(sta, tid)] += 1
    for _ in range(bench.rng.randrange(1, 6)):
        bench.mpdu(*ORDERED, next_seq[ORDERED] % 4096)
        next_seq[ORDERED] += 1


async def release_round(dut, bench, flow, next_seq, bursts):
    """Backpressure for the given bursts, then the output unit ready in every
    cycle while twelve bursts come back to back. The release is taken when
    the park queue holds at least 32 operations, the direct queue is full
    and the engine holds an operation. Returns the failures of the round."""
    reo = dut.u_reo
    bench.dir_ready_rate = 0.3
    for _ in range(bursts):
        burst(bench, next_seq)
        while bench.recs:
            await bench.cycles(1)
        await bench.cycles(bench.rng.randrange(60))
    for _ in range(2000):
        if (int(reo.u_park.o_count.value) >= 32 and not int(reo.u_step.i_dir_room.value)
                and int(reo.u_step.busy_r.value)):
            break
        if not bench.recs:
            burst(bench, next_seq)
        await bench.cycles(1)
    else:
        return ["the park queue never held 32 operations under backpressure"]

    bench.dir_ready_rate = 1.0
    if bench.rec_item is not None:
        bench.rec_item["waited"] = 0
    await FallingEdge(dut.i_clk)
    release = flow.cycle + 1
    parked = int(reo.u_park.o_count.value)
    for _ in range(12):
        burst(bench, next_seq)
    while bench.recs or bench.rec_item is not None:
        await bench.cycles(1)
    end = flow.cycle
    await bench.settle()

    failures = []
    empty = next(cycle for cycle in flow.empty_cycles if cycle >= release)
    span = empty - release
    copies = flow.copies(release, empty)
    taken = flow.taken(release, empty)
    decided = [frame for frame in taken if frame not in flow.parked]
    after = len(flow.taken(empty, end + 1))
    dut._log.info("%d parked at the release, queue empty %d cycles later: %d copies, %d records"
                  " taken of which %d did not park; then %d records in %d cycles",
                  parked, span, copies, len(taken), len(decided), after, end + 1 - empty)
    if copies + len(decided) < span - RELEASE_COST:
        failures.append(f"{copies} copies and {len(decided)} records decided in the {span}"
                        f" cycles until the park queue emptied")
    if after < end + 1 - empty - BUFFER_COST:
        failures.append(f"{after} records taken in the {end + 1 - empty} cycles after the park"
                        f" queue emptied")

    late = []
    excess = []
    for frame, handed in flow.handed.items():
        if handed < release:
            continue
        latency = flow.left[frame] - handed
        excess.append(latency - flow.ahead[frame])
        if latency > IN_ORDER_LIMIT + flow.ahead[frame]:
            late.append((latency, flow.ahead[frame], frame))
    flow.handed = {}
    dut._log.info("frames handed over after the release left at most %d cycles after their"
                  " handshake beyond the frames ahead of them", max(excess))
    if late:
        latency, ahead, frame = max(late, key=lambda item: item[0] - item[1])
        failures.append(f"{len(late)} frames left later than {IN_ORDER_LIMIT} cycles plus those"
                        f" ahead, frame {frame} after {latency} cycles with {ahead} ahead")
    return failures


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_park_after_backpressure(dut):
    """Sessions park while the output unit takes entries at random. Once it
    takes one in every cycle, the parked operations are issued again at one
    copy per cycle, the records behind them are taken at one per cycle, and
    in-order frames keep the in-order latency."""
    bench = await start(dut, 41)
    flow = Flow(dut)
    cocotb.start_soon(flow.run())
    bench.add(*ORDERED, 0, WIN_256)
    await bench.settle()
    next_seq = {session: 0 for session in RADIOS + (ORDERED,)}

    failures = []
    for bursts in (16, 6, 10, 3):
        failures += await release_round(dut, bench, flow, next_seq, bursts)
    bench.check()
    assert not failures, "; ".join(failures)
