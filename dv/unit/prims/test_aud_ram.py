# ============================================================================
# test_aud_ram.py  Unit tests of the RAM wrappers
# ============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

CLOCK_NS = 2
READ_LATENCY = 2


class Bench:
    """Drives either wrapper on falling edges and checks o_rdata every cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.depth = int(dut.DEPTH.value)
        self.width = int(dut.WIDTH.value)
        self.dual = hasattr(dut, "i_rd_en")
        self.memory = {}
        self.pending = deque()
        self.expected = None
        self.cycle_index = 0
        self.checked = 0
        if self.dual:
            self.read_data = dut.o_rd_data
            dut.i_rd_en.value = 0
            dut.i_wr_en.value = 0
            dut.i_rd_addr.value = 0
            dut.i_wr_addr.value = 0
            dut.i_wr_data.value = 0
        else:
            self.read_data = dut.o_rdata
            dut.i_en.value = 0
            dut.i_we.value = 0
            dut.i_addr.value = 0
            dut.i_wdata.value = 0
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))

    def check(self):
        while self.pending and self.pending[0][0] + READ_LATENCY <= self.cycle_index:
            self.expected = self.pending.popleft()[1]
        if self.expected is not None:
            value = self.read_data.value
            assert value.is_resolvable, f"read data {value} unknown"
            assert int(value) == self.expected, f"read {int(value):#x} != {self.expected:#x}"
            self.checked += 1

    async def cycle(self, read=None, write=None):
        """One cycle with an optional read address and (address, data) write."""
        dut = self.dut
        self.check()
        if self.dual:
            dut.i_rd_en.value = int(read is not None)
            dut.i_rd_addr.value = read if read is not None else 0
            dut.i_wr_en.value = int(write is not None)
            dut.i_wr_addr.value = write[0] if write else 0
            dut.i_wr_data.value = write[1] if write else 0
        else:
            assert read is None or write is None
            dut.i_en.value = int(read is not None or write is not None)
            dut.i_we.value = int(write is not None)
            dut.i_addr.value = write[0] if write else (read if read is not None else 0)
            dut.i_wdata.value = write[1] if write else 0
        if read is not None:
            # Old data on a same-cycle collision: the read is taken first
            self.pending.append((self.cycle_index, self.memory.get(read)))
        if write is not None:
            self.memory[write[0]] = write[1]
        await FallingEdge(dut.i_clk)
        self.cycle_index += 1

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.cycle()

    def address(self):
        return random.randrange(self.depth)

    def word(self):
        return random.getrandbits(self.width)


async def start(dut):
    bench = Bench(dut)
    await ClockCycles(dut.i_clk, 2)
    await FallingEdge(dut.i_clk)
    return bench


# Simulated-time watchdog of every test, four times its longest run
WATCHDOG_US = 100


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def write_then_read_all(dut):
    bench = await start(dut)
    for address in range(bench.depth):
        await bench.cycle(write=(address, bench.word()))
    for address in range(bench.depth):
        await bench.cycle(read=address)
    await bench.idle(READ_LATENCY + 2)
    assert bench.checked >= bench.depth


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def read_latency_and_hold(dut):
    bench = await start(dut)
    await bench.cycle(write=(1, bench.word()))
    await bench.cycle(write=(bench.depth - 1, bench.word()))
    await bench.cycle(read=1)
    # One cycle after the read the old result must still be there
    await bench.cycle()
    await bench.idle(6)
    await bench.cycle(read=bench.depth - 1)
    await bench.cycle(write=(bench.depth - 1, bench.word()))
    await bench.idle(6)
    assert bench.checked > 0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_access(dut):
    bench = await start(dut)
    hot = [bench.address() for _ in range(8)]
    for _ in range(3000):
        address = random.choice(hot) if random.random() < 0.5 else bench.address()
        kind = random.random()
        if bench.dual:
            read = address if kind < 0.6 else None
            write = (random.choice(hot + [address]), bench.word()) if random.random() < 0.6 else None
            if read is not None and read not in bench.memory and write and write[0] != read:
                read = None
            await bench.cycle(read=read, write=write)
        elif kind < 0.4 and address in bench.memory:
            await bench.cycle(read=address)
        elif kind < 0.8:
            await bench.cycle(write=(address, bench.word()))
        else:
            await bench.cycle()
    await bench.idle(READ_LATENCY + 2)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def read_during_write(dut):
    bench = await start(dut)
    if not bench.dual:
        return
    address = bench.address()
    await bench.cycle(write=(address, bench.word()))
    # Same cycle gives old data, the next cycle the new data
    await bench.cycle(read=address, write=(address, bench.word()))
    await bench.cycle(read=address)
    await bench.idle(4)
    for _ in range(200):
        address = random.choice([0, bench.depth - 1, bench.address()])
        if address not in bench.memory:
            await bench.cycle(write=(address, bench.word()))
        await bench.cycle(read=address, write=(address, bench.word()))
    await bench.idle(4)
