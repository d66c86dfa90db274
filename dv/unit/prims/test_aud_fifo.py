# ============================================================================
# test_aud_fifo.py  Unit tests of the show-ahead FIFO
# ============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

CLOCK_NS = 2


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.depth = int(dut.DEPTH.value)
        self.width = int(dut.WIDTH.value)
        self.model = deque()
        dut.i_rst_n.value = 0
        dut.i_push.value = 0
        dut.i_pop.value = 0
        dut.i_data.value = 0
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))

    async def reset(self, cycles=2):
        """Reset from a falling edge, ending on the falling edge after release."""
        self.dut.i_rst_n.value = 0
        self.dut.i_push.value = 0
        self.dut.i_pop.value = 0
        await ClockCycles(self.dut.i_clk, cycles)
        await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        self.model.clear()

    def check(self):
        dut = self.dut
        count = len(self.model)
        assert int(dut.o_count.value) == count, f"count {int(dut.o_count.value)} != {count}"
        assert int(dut.o_empty.value) == (count == 0)
        assert int(dut.o_full.value) == (count == self.depth)
        if count:
            assert int(dut.o_data.value) == self.model[0], \
                f"head {int(dut.o_data.value):#x} != {self.model[0]:#x}"

    async def cycle(self, push, pop, data=0):
        """Check the outputs, then drive one cycle of push and pop."""
        dut = self.dut
        self.check()
        full = len(self.model) == self.depth
        empty = not self.model
        pop = pop and not empty
        push = push and (not full or pop)
        dut.i_push.value = int(push)
        dut.i_pop.value = int(pop)
        dut.i_data.value = data
        await FallingEdge(dut.i_clk)
        if pop:
            self.model.popleft()
        if push:
            self.model.append(data)
        return push, pop

    def word(self):
        return random.getrandbits(self.width)


# Simulated-time watchdog of every test, four times its longest run
WATCHDOG_US = 20


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def fill_and_drain(dut):
    bench = Bench(dut)
    await bench.reset()
    for _ in range(bench.depth):
        await bench.cycle(push=True, pop=False, data=bench.word())
    assert int(dut.o_full.value) == 1
    for _ in range(bench.depth):
        await bench.cycle(push=False, pop=True)
    bench.check()
    assert int(dut.o_empty.value) == 1


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def push_pop_when_full(dut):
    bench = Bench(dut)
    await bench.reset()
    for _ in range(bench.depth):
        await bench.cycle(push=True, pop=False, data=bench.word())
    for _ in range(3 * bench.depth):
        pushed, popped = await bench.cycle(push=True, pop=True, data=bench.word())
        assert pushed and popped
        bench.check()
        assert int(dut.o_full.value) == 1


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def no_bypass_when_empty(dut):
    bench = Bench(dut)
    await bench.reset()
    value = bench.word()
    # Pop is held off while empty, so the pushed word must not appear at once
    dut.i_push.value = 1
    dut.i_pop.value = 0
    dut.i_data.value = value
    assert int(dut.o_empty.value) == 1
    await FallingEdge(dut.i_clk)
    bench.model.append(value)
    dut.i_push.value = 0
    bench.check()
    assert int(dut.o_empty.value) == 0
    await bench.cycle(push=False, pop=True)
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_traffic(dut):
    bench = Bench(dut)
    await bench.reset()
    for phase in range(4):
        push_rate = [0.5, 0.8, 0.3, 0.6][phase]
        pop_rate = [0.5, 0.3, 0.8, 0.6][phase]
        for _ in range(500):
            await bench.cycle(push=random.random() < push_rate,
                              pop=random.random() < pop_rate, data=bench.word())


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_under_traffic(dut):
    bench = Bench(dut)
    await bench.reset()
    for _ in range(5):
        for _ in range(random.randint(1, 3 * bench.depth)):
            await bench.cycle(push=random.random() < 0.7, pop=random.random() < 0.4,
                              data=bench.word())
        await bench.reset(cycles=random.randint(1, 3))
        bench.check()
        # First cycle after reset
        value = bench.word()
        pushed, _ = await bench.cycle(push=True, pop=True, data=value)
        assert pushed
        bench.check()
