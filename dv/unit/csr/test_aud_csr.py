# ============================================================================
# test_aud_csr.py  Register unit tests through the APB port
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster

ID = 0x000
VERSION = 0x004
CTRL = 0x008
STATUS = 0x00C
NUM_STA = 0x010
TICK_DIV = 0x014
HEADROOM = 0x018
OVERHEAD0 = 0x01C
NOW_US = 0x028
FREE_BLOCKS = 0x02C
IRQ_STATUS = 0x030
IRQ_ENABLE = 0x034
AC_TXOP, AC_QUANTUM, AC_LIFETIME, AC_RETRY, AC_ALPHA, AC_CMD = 0x040, 0x044, 0x048, 0x04C, 0x050, 0x054
STA_CFG, STA_BYTES, STA_MPDUS, STA_WIN = 0x060, 0x064, 0x068, 0x06C
STA_START, STA_DUR, STA_INT, STA_CMD = 0x070, 0x074, 0x078, 0x07C
CNT_CMD = 0x080
CNT_REGS = [0x084, 0x088, 0x08C, 0x090, 0x094, 0x098]
TIM = 0x400

CNT_W = 48
WATCHDOG_CYCLES = 200_000

# sta_cfg_t packing, most significant field first
STA_FIELDS = [("enable", 1), ("radios", 3), ("sleep", 1), ("weight", 4), ("max_bytes", 24),
              ("max_mpdus", 11), ("win", 16), ("twt_start", 32), ("twt_duration", 32),
              ("twt_interval", 32)]
AC_FIELDS = [("txop_limit", 18), ("quantum", 16), ("lifetime", 15), ("retry_limit", 4), ("alpha", 4)]


def unpack(value, fields):
    out = {}
    shift = sum(width for _, width in fields)
    for name, width in fields:
        shift -= width
        out[name] = (value >> shift) & ((1 << width) - 1)
    return out


def pack_event(kind, sta, ac, amount):
    return (kind << (10 + 2 + 26)) | (sta << (2 + 26)) | (ac << 26) | amount


class Env:
    def __init__(self, dut):
        self.dut = dut
        bus = ApbBus(dut, None, signals={name: f"i_{name}" for name in
                                          ("psel", "pwrite", "paddr", "pwdata")} |
                     {"pready": "o_pready", "prdata": "o_prdata"},
                     optional_signals={"penable": "i_penable", "pstrb": "i_pstrb",
                                       "pprot": "i_pprot", "pslverr": "o_pslverr"})
        self.apb = ApbMaster(bus, dut.i_clk)
        self.apb.disable_logging()
        self.apb.return_int = True
        self.sta_writes = []
        self.del_pulses = []
        self.counts = {}

    async def reset(self):
        dut = self.dut
        for name in ("i_psel", "i_penable", "i_pwrite", "i_paddr", "i_pwdata", "i_pstrb",
                     "i_pprot", "i_del_done", "i_ing_cnt_valid", "i_ing_cnt",
                     "i_bat_cnt_valid", "i_bat_cnt", "i_tim_valid", "i_tim",
                     "i_evt_invalid", "i_evt_rate_err", "i_evt_proto_err", "i_init_done"):
            getattr(dut, name).value = 0
        dut.i_free_blocks.value = 16384
        dut.i_rst_n.value = 0
        await ClockCycles(dut.i_clk, 4)
        dut.i_rst_n.value = 1

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            if int(dut.o_sta_wr_valid.value):
                value = int(dut.o_sta_wr.value)
                cfg = unpack(value, STA_FIELDS)
                cfg["sta"] = value >> sum(w for _, w in STA_FIELDS)
                self.sta_writes.append(cfg)
            if int(dut.o_del_valid.value):
                self.del_pulses.append(int(dut.o_del_sta.value))

    async def wait_init(self):
        dut = self.dut
        dut.i_init_done.value = 1
        for _ in range(10000):
            await RisingEdge(dut.i_clk)
            if (await self.apb.read(STATUS)) & 1:
                return
        raise AssertionError("init never completed")


async def watchdog(dut):
    await ClockCycles(dut.i_clk, WATCHDOG_CYCLES)
    raise AssertionError(f"watchdog: test ran past {WATCHDOG_CYCLES} cycles")


async def start(dut):
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
    cocotb.start_soon(watchdog(dut))
    env = Env(dut)
    await env.reset()
    cocotb.start_soon(env.monitor())
    return env


@cocotb.test()
async def test_reset_values_and_errors(dut):
    env = await start(dut)
    apb = env.apb

    # First cycle after reset: plain registers work, tables are refused
    assert await apb.read(ID) == 0x41554454
    assert await apb.read(VERSION) == 0x00010001
    assert await apb.read(STATUS) == 0
    assert await apb.read(NUM_STA) == 1024
    assert await apb.read(TICK_DIV) == 480
    assert await apb.read(HEADROOM) == 64
    for radio in range(3):
        assert await apb.read(OVERHEAD0 + 4 * radio) == 640
    assert await apb.read(FREE_BLOCKS) == 16384
    await apb.read(CNT_REGS[0], error_expected=True)
    await apb.read(TIM, error_expected=True)
    await apb.write(CNT_CMD, (1 << 16), error_expected=True)
    await apb.write(AC_CMD, (1 << 9), error_expected=True)

    # Address and access errors
    await apb.read(0x0A0, error_expected=True)
    await apb.read(0x012, error_expected=True)
    await apb.write(ID, 5, error_expected=True)
    await apb.write(CTRL, 1, strb=0x1, error_expected=True)
    assert await apb.read(CTRL) == 0
    await apb.write(NUM_STA, 0, error_expected=True)
    await apb.write(NUM_STA, 1025, error_expected=True)
    assert await apb.read(NUM_STA) == 1024
    await apb.write(TICK_DIV, 0, error_expected=True)
    await apb.write(TICK_DIV, 1024, error_expected=True)

    await env.wait_init()
    assert await apb.read(IRQ_STATUS) & 1
    await apb.write(IRQ_STATUS, 1)
    assert await apb.read(IRQ_STATUS) == 0
    assert await apb.read(CNT_CMD) == 0


@cocotb.test()
async def test_ac_and_station_commits(dut):
    env = await start(dut)
    apb = env.apb
    await env.wait_init()

    # AC defaults, staging, commit and load
    for ac in range(4):
        cfg = unpack(int(dut.o_ac_cfg.value) >> (57 * ac), AC_FIELDS)
        assert cfg == {"txop_limit": 64000, "quantum": 4000, "lifetime": 0,
                       "retry_limit": 7, "alpha": 0}
    await apb.write(AC_TXOP, 12345)
    await apb.write(AC_QUANTUM, 777)
    await apb.write(AC_LIFETIME, 99)
    await apb.write(AC_RETRY, 0)
    await apb.write(AC_ALPHA, 0xE)
    await apb.write(AC_CMD, 2 | (1 << 8), error_expected=True)
    await apb.write(AC_RETRY, 4)
    await apb.write(AC_CMD, 2 | (1 << 8))
    await apb.write(AC_CMD, 2 | (3 << 8), error_expected=True)
    cfg = unpack(int(dut.o_ac_cfg.value) >> (57 * 2), AC_FIELDS)
    assert cfg == {"txop_limit": 12345, "quantum": 777, "lifetime": 99,
                   "retry_limit": 4, "alpha": 0xE}
    await apb.write(AC_CMD, 1 | (1 << 9))
    assert await apb.read(AC_TXOP) == 64000
    assert await apb.read(AC_RETRY) == 7

    # Station commit
    await apb.write(NUM_STA, 100)
    await apb.write(STA_CFG, 1 | (5 << 1) | (1 << 4) | (3 << 8))
    await apb.write(STA_BYTES, 65535)
    await apb.write(STA_MPDUS, 64)
    await apb.write(STA_WIN, 0x2A15)
    await apb.write(STA_START, 1000)
    await apb.write(STA_DUR, 200)
    await apb.write(STA_INT, 5000)
    await apb.write(STA_CMD, 42 | (1 << 16))
    await ClockCycles(dut.i_clk, 2)
    assert env.sta_writes[-1] == {"sta": 42, "enable": 1, "radios": 5, "sleep": 1, "weight": 3,
                                  "max_bytes": 65535, "max_mpdus": 64, "win": 0x2A15,
                                  "twt_start": 1000, "twt_duration": 200, "twt_interval": 5000}
    writes = len(env.sta_writes)

    # Refused commits change nothing
    await apb.write(STA_CMD, 100 | (1 << 16), error_expected=True)
    await apb.write(STA_WIN, 0x3)
    await apb.write(STA_CMD, 1 | (1 << 16), error_expected=True)
    await apb.write(STA_WIN, 0)
    await apb.write(STA_MPDUS, 1025)
    await apb.write(STA_CMD, 1 | (1 << 16), error_expected=True)
    await apb.write(STA_MPDUS, 1)
    await apb.write(STA_INT, 100)
    await apb.write(STA_CMD, 1 | (1 << 16), error_expected=True)
    await apb.write(STA_DUR, 0)
    await apb.write(STA_CFG, 1)
    await apb.write(STA_CMD, 1 | (1 << 16), error_expected=True)
    await apb.write(STA_CFG, 1 | (1 << 8))
    await apb.write(STA_CMD, 3 << 16, error_expected=True)
    await ClockCycles(dut.i_clk, 2)
    assert len(env.sta_writes) == writes
    await apb.write(STA_CMD, 1 | (1 << 16))
    await ClockCycles(dut.i_clk, 2)
    assert len(env.sta_writes) == writes + 1


@cocotb.test()
async def test_delete(dut):
    env = await start(dut)
    apb = env.apb
    await env.wait_init()
    await apb.write(IRQ_ENABLE, 0x2)

    await apb.write(STA_CMD, 7 | (2 << 16))
    await ClockCycles(dut.i_clk, 2)
    assert env.del_pulses == [7]
    assert env.sta_writes[-1]["sta"] == 7 and env.sta_writes[-1]["enable"] == 0
    assert await apb.read(STATUS) == 3
    await apb.write(STA_CMD, 8 | (2 << 16), error_expected=True)
    await apb.write(STA_CFG, 1 | (1 << 8))
    await apb.write(STA_MPDUS, 1)
    await apb.write(STA_CMD, 7 | (1 << 16), error_expected=True)
    await apb.write(STA_CMD, 6 | (1 << 16))
    assert int(dut.o_irq.value) == 0

    await RisingEdge(dut.i_clk)
    dut.i_del_done.value = 1
    await RisingEdge(dut.i_clk)
    dut.i_del_done.value = 0
    await ClockCycles(dut.i_clk, 2)
    assert await apb.read(STATUS) == 1
    assert await apb.read(IRQ_STATUS) & 2
    assert int(dut.o_irq.value) == 1
    await apb.write(IRQ_STATUS, 2)
    await ClockCycles(dut.i_clk, 2)
    assert int(dut.o_irq.value) == 0
    await apb.write(STA_CMD, 7 | (1 << 16))
    assert env.del_pulses == [7]


@cocotb.test()
async def test_counters(dut):
    env = await start(dut)
    apb = env.apb
    await env.wait_init()
    rng = random.Random(11)
    expected = {}
    keys = [(rng.randrange(1024), rng.randrange(4)) for _ in range(6)]
    events = []
    for _ in range(400):
        sta, ac = rng.choice(keys)
        kind = rng.choice([0, 1, 2])
        amount = 1 if kind < 2 else rng.randrange(1 << 26)
        events.append((kind, sta, ac, amount, rng.random() < 0.3))

    async def drive(valid, data, ready, source):
        for kind, sta, ac, amount, _ in source:
            valid.value = 1
            data.value = pack_event(kind, sta, ac, amount)
            while True:
                await RisingEdge(dut.i_clk)
                if int(ready.value):
                    break
            entry = expected.setdefault((sta, ac), [0, 0, 0])
            entry[kind] = (entry[kind] + amount) % (1 << CNT_W)
            valid.value = 0
            if rng.random() < 0.2:
                await ClockCycles(dut.i_clk, rng.randrange(1, 4))

    ing = [e for e in events if not e[4]]
    bat = [e for e in events if e[4]]
    ing_task = cocotb.start_soon(drive(dut.i_ing_cnt_valid, dut.i_ing_cnt, dut.o_ing_cnt_ready, ing))
    bat_task = cocotb.start_soon(drive(dut.i_bat_cnt_valid, dut.i_bat_cnt, dut.o_bat_cnt_ready, bat))

    # Snapshots taken while events flow must never run ahead of the events sent
    for _ in range(20):
        sta, ac = rng.choice(keys)
        before = list(expected.get((sta, ac), [0, 0, 0]))
        await apb.write(CNT_CMD, sta | (ac << 10) | (1 << 16))
        values = [await apb.read(a) for a in CNT_REGS]
        seen = [values[0] | (values[1] << 32), values[2] | (values[3] << 32),
                values[4] | (values[5] << 32)]
        after = expected.get((sta, ac), [0, 0, 0])
        for k in range(3):
            assert before[k] <= seen[k] <= after[k] or before[k] > after[k], (sta, ac, k)

    await ing_task
    await bat_task
    await ClockCycles(dut.i_clk, 8)
    for (sta, ac), entry in expected.items():
        await apb.write(CNT_CMD, sta | (ac << 10) | (1 << 16))
        values = [await apb.read(a) for a in CNT_REGS]
        seen = [values[0] | (values[1] << 32), values[2] | (values[3] << 32),
                values[4] | (values[5] << 32)]
        assert seen == entry, (sta, ac, seen, entry)

    # Clear, then an untouched entry reads zero
    sta, ac = keys[0]
    await apb.write(CNT_CMD, sta | (ac << 10) | (2 << 16))
    await apb.write(CNT_CMD, sta | (ac << 10) | (1 << 16))
    assert [await apb.read(a) for a in CNT_REGS] == [0] * 6
    await apb.write(CNT_CMD, 1023 | (3 << 10) | (1 << 16))
    if (1023, 3) not in expected:
        assert [await apb.read(a) for a in CNT_REGS] == [0] * 6
    await apb.write(CNT_CMD, 3 << 16, error_expected=True)


@cocotb.test()
async def test_tim_irq_timebase(dut):
    env = await start(dut)
    apb = env.apb
    await env.wait_init()
    model = [[0] * 1024 for _ in range(3)]
    rng = random.Random(5)
    for _ in range(300):
        radio, sta, bit = rng.randrange(3), rng.randrange(1024), rng.randrange(2)
        dut.i_tim_valid.value = 1
        dut.i_tim.value = (radio << 11) | (sta << 1) | bit
        model[radio][sta] = bit
        await RisingEdge(dut.i_clk)
    dut.i_tim_valid.value = 0
    await RisingEdge(dut.i_clk)
    for radio in range(3):
        for word in range(32):
            expect = sum(model[radio][32 * word + b] << b for b in range(32))
            assert await apb.read(TIM + 0x80 * radio + 4 * word) == expect

    # Event bits and the level interrupt
    await apb.write(IRQ_STATUS, 0x7F)
    await apb.write(IRQ_ENABLE, 0x7C)
    for signal, bit in ((dut.i_evt_invalid, 2), (dut.i_evt_rate_err, 3)):
        signal.value = 1
        await RisingEdge(dut.i_clk)
        signal.value = 0
        await ClockCycles(dut.i_clk, 2)
        assert (await apb.read(IRQ_STATUS)) >> bit & 1
    dut.i_evt_proto_err.value = 0b101
    await RisingEdge(dut.i_clk)
    dut.i_evt_proto_err.value = 0
    await ClockCycles(dut.i_clk, 2)
    assert (await apb.read(IRQ_STATUS)) >> 4 == 0b101
    assert int(dut.o_irq.value) == 1
    await apb.write(IRQ_STATUS, 0x7F)
    await ClockCycles(dut.i_clk, 2)
    assert int(dut.o_irq.value) == 0

    # Microsecond tick
    await apb.write(TICK_DIV, 3)
    first = await apb.read(NOW_US)
    await ClockCycles(dut.i_clk, 300)
    second = await apb.read(NOW_US)
    assert 95 <= second - first <= 105, (first, second)
    await Timer(1, unit="ns")
