# ============================================================================
# test_aud_rcp.py  Unit tests of the rate table and airtime arithmetic
# ============================================================================

import random
from collections import deque
from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from unit.rcp.rcp_model import (
    AIR_MAX, AIRTIME_BOUND, BUDGET_MAX, BYTES_W, MANT_W, N_RADIO, N_STA, OP_AIRTIME, OP_BUDGET,
    OP_W, OVH_W, RATE_INIT, RATE_MIN, RATE_W, RECIP_BOUND, RECIP_W, RES_LATENCY, STA_W,
    TAB_LATENCY, TXOP_W, WRITE_DELAY, Op, exact_airtime, pack_lanes, pack_rate, recip_error,
    split_recip, unpack_lanes)

CLOCK_NS = 2
SWEEP_LIMIT = 1200


def lane_value(signal, lane, width):
    """One lane of a packed per-lane port, where other lanes may be unknown."""
    bits = str(signal.value)
    end = len(bits) - lane * width
    return int(bits[end - width:end], 2)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.now = 0
        self.overheads = [0] * N_RADIO
        self.table = [[RATE_INIT] * N_STA for _ in range(N_RADIO)]
        self.pending_writes = deque()     # (visible cycle, radio, sta, code)
        self.expected_err = deque()
        self.expected_tab = [deque() for _ in range(N_RADIO)]
        self.expected_res = [deque() for _ in range(N_RADIO)]
        self.op_hold = [None] * N_RADIO
        self.rate_hold = None
        self.read_req = [None] * N_RADIO
        self.last_grant = N_RADIO - 1
        self.recip_of = {}
        self.tab_answers = [[] for _ in range(N_RADIO)]
        self.results = [[] for _ in range(N_RADIO)]
        self.errors_seen = 0
        self.idle_inputs()
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))

    def idle_inputs(self):
        dut = self.dut
        dut.i_rate_valid.value = 0
        dut.i_rate.value = 0
        dut.i_tab_rd_valid.value = 0
        dut.i_tab_rd_sta.value = 0
        dut.i_op_valid.value = 0
        dut.i_op.value = 0
        dut.i_overhead.value = pack_lanes(self.overheads, OVH_W)

    # ========================================================================
    # Reset and init
    # ========================================================================

    async def reset(self, cycles=3, init_done=True):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_init_done.value = 0
        self.op_hold = [None] * N_RADIO
        self.rate_hold = None
        self.read_req = [None] * N_RADIO
        self.idle_inputs()
        await ClockCycles(dut.i_clk, cycles)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        self.clear_model()
        if init_done:
            await self.wait_init()

    def clear_model(self):
        self.table = [[RATE_INIT] * N_STA for _ in range(N_RADIO)]
        self.pending_writes.clear()
        self.expected_err.clear()
        for queue in self.expected_tab + self.expected_res:
            queue.clear()
        self.last_grant = N_RADIO - 1

    async def wait_init(self):
        """Run until the sweep ends, then raise the global init_done."""
        dut = self.dut
        for count in range(SWEEP_LIMIT):
            self.drive()
            await self.cycle()
            assert not dut.o_rate_ready.value, "rate port ready during the sweep"
            if dut.o_init_done.value:
                break
        else:
            raise AssertionError("reset sweep did not end")
        for _ in range(4):
            self.drive()
            await self.cycle()
            assert not dut.o_rate_ready.value, "rate port ready before i_init_done"
        dut.i_init_done.value = 1
        return count

    # ========================================================================
    # One cycle
    # ========================================================================

    async def cycle(self):
        """Take this cycle's transfers, step the clock and check the outputs."""
        dut = self.dut
        await ReadOnly()
        self.take_transfers()
        await FallingEdge(dut.i_clk)
        self.now += 1
        self.check_outputs()

    def take_transfers(self):
        dut = self.dut
        while self.pending_writes and self.pending_writes[0][0] <= self.now:
            _, radio, sta, code = self.pending_writes.popleft()
            self.table[radio][sta] = code

        op_valid = [hold is not None for hold in self.op_hold]
        ready = [int(bit) for bit in unpack_lanes(int(dut.o_op_ready.value), 1)]
        expected_grant = None
        for offset in range(1, N_RADIO + 1):
            lane = (self.last_grant + offset) % N_RADIO
            if op_valid[lane]:
                expected_grant = lane
                break
        for lane in range(N_RADIO):
            assert ready[lane] == int(lane == expected_grant), \
                f"grant {ready} with valid {op_valid}, last lane {self.last_grant}"
        if expected_grant is not None:
            op = self.op_hold[expected_grant]
            self.expected_res[expected_grant].append((self.now + RES_LATENCY, op,
                                                      op.expected(self.overheads)))
            self.op_hold[expected_grant] = None
            self.last_grant = expected_grant

        if self.rate_hold is not None and dut.o_rate_ready.value:
            radio, sta, code = self.rate_hold
            if code < RATE_MIN or radio >= N_RADIO:
                self.expected_err.append(self.now + 1)
            else:
                self.pending_writes.append((self.now + WRITE_DELAY, radio, sta, code))
            self.rate_hold = None

        for radio in range(N_RADIO):
            if self.read_req[radio] is not None:
                sta = self.read_req[radio]
                self.expected_tab[radio].append((self.now + TAB_LATENCY, sta,
                                                 self.table[radio][sta]))
                self.read_req[radio] = None

    def check_outputs(self):
        dut = self.dut
        res_valid = unpack_lanes(int(dut.o_res_valid.value), 1)
        for lane in range(N_RADIO):
            queue = self.expected_res[lane]
            if res_valid[lane]:
                assert queue, f"lane {lane}: result with no operation"
                due, op, value = queue.popleft()
                assert due == self.now, f"lane {lane}: result at {self.now}, due {due}"
                got = lane_value(dut.o_res, lane, 32)
                assert got == value, f"lane {lane}: {op} gave {got:#x}, expected {value:#x}"
                self.results[lane].append((op, got))
            else:
                assert not queue or queue[0][0] > self.now, f"lane {lane}: result missing"

        tab_valid = unpack_lanes(int(dut.o_tab_valid.value), 1)
        for radio in range(N_RADIO):
            queue = self.expected_tab[radio]
            if tab_valid[radio]:
                assert queue, f"radio {radio}: table answer with no read"
                due, sta, code = queue.popleft()
                assert due == self.now, f"radio {radio}: answer at {self.now}, due {due}"
                rate = lane_value(dut.o_tab_rate, radio, RATE_W)
                mant, exp = split_recip(lane_value(dut.o_tab_recip, radio, RECIP_W))
                assert rate == code, f"radio {radio} station {sta}: rate {rate}, expected {code}"
                self.check_recip(code, mant, exp)
                self.tab_answers[radio].append((sta, rate, mant, exp))
            else:
                assert not queue or queue[0][0] > self.now, f"radio {radio}: table answer missing"

        if dut.o_rate_err.value:
            assert self.expected_err and self.expected_err[0] == self.now, \
                f"unexpected rate error at {self.now}"
            self.expected_err.popleft()
            self.errors_seen += 1
        else:
            assert not self.expected_err or self.expected_err[0] > self.now, "rate error missing"

    def check_recip(self, code, mant, exp):
        assert (1 << (MANT_W - 1)) <= mant < (1 << MANT_W), f"code {code}: mant {mant:#x}"
        error = recip_error(code, mant, exp)
        assert error <= RECIP_BOUND, f"code {code}: error {float(error / RECIP_BOUND):.3f} x 2^-22"
        known = self.recip_of.setdefault(code, (mant, exp))
        assert known == (mant, exp), f"code {code}: reciprocal changed"

    # ========================================================================
    # Stimulus
    # ========================================================================

    def drive(self):
        """Put the held requests on the ports."""
        dut = self.dut
        valid = [hold is not None for hold in self.op_hold]
        dut.i_op_valid.value = pack_lanes([int(bit) for bit in valid], 1)
        dut.i_op.value = pack_lanes([hold.pack() if hold else 0 for hold in self.op_hold], OP_W)
        if self.rate_hold is not None:
            dut.i_rate_valid.value = 1
            dut.i_rate.value = pack_rate(*self.rate_hold)
        else:
            dut.i_rate_valid.value = 0
        reads = [sta is not None for sta in self.read_req]
        dut.i_tab_rd_valid.value = pack_lanes([int(bit) for bit in reads], 1)
        dut.i_tab_rd_sta.value = pack_lanes([sta or 0 for sta in self.read_req], STA_W)
        dut.i_overhead.value = pack_lanes(self.overheads, OVH_W)

    async def run(self, cycles):
        for _ in range(cycles):
            self.drive()
            await self.cycle()

    async def drain(self):
        while self.rate_hold is not None or any(self.op_hold) or any(
                hold is not None for hold in self.read_req):
            await self.run(1)
        for _ in range(WRITE_DELAY + RES_LATENCY + TAB_LATENCY + 2):
            self.drive()
            await self.cycle()
        assert not any(self.expected_res) and not any(self.expected_tab)
        assert not self.expected_err and not self.pending_writes

    async def read_entry(self, radio, sta):
        while self.read_req[radio] is not None:
            await self.run(1)
        self.read_req[radio] = sta
        await self.run(1)

    async def update(self, radio, sta, code):
        while self.rate_hold is not None:
            await self.run(1)
        self.rate_hold = (radio, sta, code)
        await self.run(1)
        while self.rate_hold is not None:
            await self.run(1)


def random_recip(rng):
    return rng.randrange(1 << (MANT_W - 1), 1 << MANT_W), rng.randrange(0, 24)


def random_op(rng, radio):
    if rng.random() < 0.5:
        time = rng.choice([rng.randrange(1 << TXOP_W), rng.randrange(2048), (1 << TXOP_W) - 1])
        rate = rng.choice([rng.randrange(RATE_MIN, 1 << RATE_W), (1 << RATE_W) - 1, RATE_MIN])
        return Op(OP_BUDGET, radio, time=time, rate=rate)
    nbytes = rng.choice([rng.randrange(1 << BYTES_W), rng.randrange(1, 4096), (1 << BYTES_W) - 1])
    mant, exp = random_recip(rng)
    return Op(OP_AIRTIME, radio, nbytes=nbytes, mant=mant, exp=exp)


# ============================================================================
# Tests
# ============================================================================


# Simulated-time watchdog of every test, four times its longest run
WATCHDOG_US = 200


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def init_sweep(dut):
    """The sweep fills every entry with 6 Mb/s and holds the rate port until init_done."""
    bench = Bench(dut)
    await bench.reset(init_done=False)
    sweep = await bench.wait_init()
    dut._log.info("reset sweep took %d cycles", sweep + 1)
    assert sweep + 1 <= N_STA + 16
    await bench.run(1)
    assert dut.o_rate_ready.value
    for sta in range(N_STA):
        for radio in range(N_RADIO):
            bench.read_req[radio] = sta
        await bench.run(1)
    await bench.drain()
    assert all(len(answers) == N_STA for answers in bench.tab_answers)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def rate_updates(dut):
    """Updates, refused codes, and the cycle at which a write becomes visible."""
    rng = random.Random(11)
    bench = Bench(dut)
    await bench.reset()

    # Edges and refusals
    cases = [(0, 0, 4), (1, 1023, 65535), (2, 5, 3), (0, 7, 0), (3, 9, 1000), (2, 512, 32768),
             (1, 2, 1), (0, 3, 5), (2, 1000, 64000), (3, 4, 2)]
    for radio, sta, code in cases:
        await bench.update(radio, sta, code)
        if radio < N_RADIO:
            await bench.run(WRITE_DELAY)
            await bench.read_entry(radio, sta)
    await bench.drain()
    assert bench.errors_seen == 5

    # Visibility: a read in the cycle WRITE_DELAY - 1 after the transfer sees
    # the old entry, one in the cycle WRITE_DELAY after sees the new one.
    for delay in (WRITE_DELAY - 2, WRITE_DELAY - 1, WRITE_DELAY, WRITE_DELAY + 1):
        code = rng.randrange(RATE_MIN, 1 << RATE_W)
        bench.rate_hold = (1, 77, code)
        await bench.run(delay)
        bench.read_req[1] = 77
        await bench.run(1)
        await bench.drain()
        seen = bench.tab_answers[1][-1][1]
        assert (seen == code) == (delay >= WRITE_DELAY), f"read {delay} cycles after: {seen}"

    # Random updates at full rate with random reads on every lane
    for _ in range(3000):
        if bench.rate_hold is None and rng.random() < 0.9:
            radio = rng.choice([0, 1, 2, 2, 1, 0, 3])
            code = rng.choice([rng.randrange(RATE_MIN, 1 << RATE_W), rng.randrange(RATE_MIN),
                               rng.randrange(RATE_MIN, 64)])
            bench.rate_hold = (radio, rng.randrange(16), code)
        for radio in range(N_RADIO):
            if bench.read_req[radio] is None and rng.random() < 0.5:
                bench.read_req[radio] = rng.randrange(16)
        await bench.run(1)
    await bench.drain()
    dut._log.info("distinct codes read back: %d, refused updates: %d",
                  len(bench.recip_of), bench.errors_seen)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def operations_random(dut):
    """Random budget and airtime operations on three lanes against the contract."""
    rng = random.Random(23)
    bench = Bench(dut)
    await bench.reset()
    bench.overheads = [rng.randrange(1 << OVH_W) for _ in range(N_RADIO)]
    load = [0.9, 0.3, 0.6]
    for step in range(6000):
        if step % 1500 == 0:
            load = [rng.random() for _ in range(N_RADIO)]
            bench.overheads = [rng.choice([0, rng.randrange(1 << OVH_W), (1 << OVH_W) - 1])
                               for _ in range(N_RADIO)]
            await bench.drain()
        for lane in range(N_RADIO):
            if bench.op_hold[lane] is None and rng.random() < load[lane]:
                bench.op_hold[lane] = random_op(rng, lane)
        await bench.run(1)
    await bench.drain()
    counts = [len(results) for results in bench.results]
    dut._log.info("results per lane: %s", counts)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def edges_and_saturation(dut):
    """Largest and smallest rates, time below the overhead, saturation of both results."""
    bench = Bench(dut)
    await bench.reset()
    bench.overheads = [0, 700, (1 << OVH_W) - 1]
    top_mant = (1 << MANT_W) - 1
    ops = [
        Op(OP_BUDGET, 0, time=(1 << TXOP_W) - 1, rate=(1 << RATE_W) - 1),
        Op(OP_BUDGET, 1, time=699, rate=65535),
        Op(OP_BUDGET, 1, time=700, rate=65535),
        Op(OP_BUDGET, 1, time=701, rate=65535),
        Op(OP_BUDGET, 2, time=(1 << TXOP_W) - 1, rate=4),
        Op(OP_BUDGET, 0, time=1, rate=511),
        Op(OP_BUDGET, 0, time=1, rate=512),
        Op(OP_BUDGET, 0, time=256, rate=65535),
        Op(OP_AIRTIME, 0, nbytes=(1 << BYTES_W) - 1, mant=top_mant, exp=2),
        Op(OP_AIRTIME, 2, nbytes=(1 << BYTES_W) - 1, mant=top_mant, exp=16),
        Op(OP_AIRTIME, 2, nbytes=0, mant=top_mant, exp=2),
        Op(OP_AIRTIME, 0, nbytes=0, mant=1 << 23, exp=0),
        Op(OP_AIRTIME, 0, nbytes=1, mant=1 << 23, exp=16),
        Op(OP_AIRTIME, 0, nbytes=3, mant=1 << 23, exp=22),
        Op(OP_AIRTIME, 1, nbytes=4095, mant=1 << 23, exp=2),
        Op(OP_AIRTIME, 2, nbytes=1 << 20, mant=1 << 23, exp=2),
    ]
    got = []
    for index, op in enumerate(ops):
        bench.op_hold[op.radio] = op
        await bench.run(1)
        await bench.drain()
        got.append(bench.results[op.radio][-1][1])
        dut._log.info("edge %2d: %s -> %#x", index, op, got[-1])
    assert got[0] == BUDGET_MAX and got[4] == (((1 << TXOP_W) - 1 - 65535) * 4) // 512
    assert got[1:4] == [0, 0, 127] and got[5:8] == [0, 1, 32767]
    assert got[8] == AIR_MAX and got[10] == 65535 * 256 and got[11] == 0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def airtime_accuracy(dut):
    """Batch airtime from the rate table against the exact rational value."""
    rng = random.Random(37)
    bench = Bench(dut)
    await bench.reset()
    bench.overheads = [320, 640, 36 * 16]   # 20, 40 and 36 us

    codes = [4, 5, 6, 7, 24, 1000, 4095, 4096, 4097, 32767, 32768, 32769, 64000, 65534, 65535]
    codes += [rng.randrange(RATE_MIN, 1 << RATE_W) for _ in range(45)]
    for index, code in enumerate(codes):
        bench.rate_hold = (index % N_RADIO, index, code)
        await bench.run(1)
    await bench.run(WRITE_DELAY)
    for index in range(len(codes)):
        await bench.read_entry(index % N_RADIO, index)
    await bench.drain()

    worst = Fraction(0)
    worst_short = Fraction(0)
    shortest = None
    batches = 0
    for code in codes:
        mant, exp = bench.recip_of[code]
        sizes = [1, 40, 1500, rng.randrange(1, 1 << 16), rng.randrange(1, 1 << BYTES_W)]
        # Batches of 2 to 60 us of data at this rate
        sizes += [max(1, code * us // 32) for us in (2, 10, 30, 59)]
        for nbytes in sizes:
            nbytes = min(nbytes, (1 << BYTES_W) - 1)
            lane = rng.randrange(N_RADIO)
            op = Op(OP_AIRTIME, lane, nbytes=nbytes, mant=mant, exp=exp)
            bench.op_hold[lane] = op
            await bench.run(1)
            await bench.drain()
            got = bench.results[lane][-1][1]
            exact = exact_airtime(bench.overheads[lane], nbytes, code)
            if exact >= AIR_MAX:
                assert got == AIR_MAX
                continue
            error = abs(got - exact) / exact
            batches += 1
            worst = max(worst, error)
            if exact < 60 * 16 * 256:
                worst_short = max(worst_short, error)
                shortest = exact if shortest is None else min(shortest, exact)
            assert error <= AIRTIME_BOUND, \
                f"code {code}, {nbytes} bytes: {got} against {float(exact):.2f}"

    dut._log.info("airtime: %d batches, worst relative error %.3e (%.5f%%)",
                  batches, float(worst), float(worst * 100))
    dut._log.info("batches under 60 us: worst %.3e, shortest %.2f us",
                  float(worst_short), float(shortest / 4096))

    # With no overhead a tiny batch is below the resolution, so the error is
    # bounded in units instead: half a unit of rounding plus the reciprocal.
    bench.overheads = [0] * N_RADIO
    worst_units = Fraction(0)
    for code in codes:
        mant, exp = bench.recip_of[code]
        for nbytes in (1, 2, 3, 17, 40, 1500):
            bench.op_hold[0] = Op(OP_AIRTIME, 0, nbytes=nbytes, mant=mant, exp=exp)
            await bench.run(1)
            await bench.drain()
            got = bench.results[0][-1][1]
            exact = exact_airtime(0, nbytes, code)
            units = abs(got - exact)
            worst_units = max(worst_units, units)
            assert units <= Fraction(1, 2) + exact * RECIP_BOUND, f"code {code}, {nbytes} bytes"
    dut._log.info("no overhead: worst error %.4f units of 1/4096 us", float(worst_units))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_mid_traffic(dut):
    """Reset under traffic clears every pipeline, reruns the sweep, and the first
    cycle after reset takes an operation."""
    rng = random.Random(41)
    bench = Bench(dut)
    await bench.reset()
    bench.overheads = [100, 200, 300]

    for _ in range(3):
        for _ in range(rng.randrange(20, 60)):
            if bench.rate_hold is None:
                bench.rate_hold = (rng.randrange(N_RADIO), rng.randrange(4), rng.randrange(1 << 16))
            for lane in range(N_RADIO):
                if bench.op_hold[lane] is None and rng.random() < 0.7:
                    bench.op_hold[lane] = random_op(rng, lane)
                if bench.read_req[lane] is None and rng.random() < 0.5:
                    bench.read_req[lane] = rng.randrange(4)
            await bench.run(1)

        # Reset, with nothing answered afterwards
        dut.i_rst_n.value = 0
        dut.i_init_done.value = 0
        bench.op_hold = [None] * N_RADIO
        bench.rate_hold = None
        bench.read_req = [None] * N_RADIO
        bench.clear_model()
        for _ in range(rng.randrange(1, 4)):
            bench.drive()
            await bench.cycle()
        dut.i_rst_n.value = 1

        # First cycle after reset: an operation on every lane
        for lane in range(N_RADIO):
            bench.op_hold[lane] = random_op(rng, lane)
        bench.drive()
        assert not dut.o_rate_ready.value
        await bench.cycle()
        await bench.wait_init()
        await bench.drain()

        # Entries written before the reset are back at 6 Mb/s
        for sta in range(4):
            for radio in range(N_RADIO):
                bench.read_req[radio] = sta
            await bench.run(1)
        await bench.drain()
