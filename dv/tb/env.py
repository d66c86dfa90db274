# ============================================================================
# env.py  Top-level testbench environment and checkers
# ============================================================================

import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.apb import Apb4Bus, ApbMaster
from cocotbext.axi import (AxiStreamBus, AxiStreamFrame, AxiStreamMonitor, AxiStreamSink,
                           AxiStreamSource)

from model.aud_model import (IRQ_INIT_DONE, AcConfig, Model, StationConfig, ac_refusal,
                             sta_refusal)
from model.records import DATA, N_BLOCK, N_RADIO, TID_TO_AC, Descriptor, rate_word

from . import regs
from .radio import Radio, pause_pattern, set_pause

CLOCK_NS = 2
INIT_CYCLES = 12288


class WatchdogExpired(AssertionError):
    pass


def quiet(*names):
    for name in names:
        logging.getLogger(name).setLevel(logging.WARNING)


class Env:
    def __init__(self, dut, watchdog_cycles, seed=None):
        self.dut = dut
        seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1")) if seed is None else seed
        self.rng = random.Random(seed)
        self.log = logging.getLogger("cocotb.tb")
        self.model = Model(self.log, keep_going=os.environ.get("AUD_KEEP_GOING") == "1")
        self.next_cookie = 1
        self.staged = {}
        self.touched = set()

        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        self.watchdog_cycles = watchdog_cycles

    async def build(self):
        """Start the drivers once reset has cleared the outputs of their X values."""
        dut = self.dut
        await ClockCycles(dut.clk, 3)
        reset = dict(reset=dut.rst_n, reset_active_level=False)

        # Host side
        self.ing = AxiStreamSource(AxiStreamBus.from_prefix(dut, "ing"), dut.clk, byte_lanes=1,
                                   **reset)
        self.ing_monitor = AxiStreamMonitor(AxiStreamBus.from_prefix(dut, "ingmon"), dut.clk,
                                            byte_lanes=1, **reset)
        self.egr = AxiStreamSink(AxiStreamBus.from_prefix(dut, "egr"), dut.clk, byte_lanes=1,
                                 **reset)
        self.rate_source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "rate"), dut.clk,
                                           byte_lanes=1, **reset)
        self.rate_monitor = AxiStreamMonitor(AxiStreamBus.from_prefix(dut, "ratemon"), dut.clk,
                                             byte_lanes=1, **reset)
        self.apb = ApbMaster(Apb4Bus.from_prefix(dut, "apb"), dut.clk)
        self.radios = [Radio(self, index) for index in range(N_RADIO)]
        self.model.completion_count = lambda radio: int(self.radios[radio].ba_count.value)
        quiet("cocotb.tb_aud_top", "cocotb.apb_host.apb", "cocotb.apb_host")
        for name in ("ing", "ingmon", "egr", "rate", "ratemon"):
            quiet(f"cocotb.tb_aud_top.{name}")
        self.apb.log.setLevel(logging.WARNING)

        self.egress_cycles = []
        self.ingress_cycles = []
        self.failure = None
        cocotb.start_soon(self._watchdog(self.watchdog_cycles))
        cocotb.start_soon(self._ingress_loop())
        cocotb.start_soon(self._egress_loop())
        cocotb.start_soon(self._rate_loop())

    # ========================================================================
    # Background loops
    # ========================================================================

    async def _watchdog(self, cycles):
        await Timer(cycles * CLOCK_NS, unit="ns")
        raise WatchdogExpired(f"watchdog expired after {cycles} cycles, model: "
                              f"{self.model.summary()}")

    async def _ingress_loop(self):
        while True:
            frame = await self.ing_monitor.recv(compact=False)

            # i_ing_tlast is ignored, so a frame of several beats is several descriptors
            for word, stamp in zip(frame.tdata, frame.tuser):
                self.ingress_cycles.append(stamp)
                self.model.ingress(word, stamp)

    async def _egress_loop(self):
        while True:
            frame = await self.egr.recv(compact=False)
            for word, stamp in zip(frame.tdata, frame.tuser):
                self.egress_cycles.append(stamp)
                self.model.egress(word, stamp)

    async def _rate_loop(self):
        while True:
            frame = await self.rate_monitor.recv(compact=False)
            word, stamp = frame.tdata[0], frame.tuser[0]
            self.model.rate_update(word >> 26 & 3, word >> 16 & 0x3FF, word & 0xFFFF, stamp)

    @property
    def cycle(self):
        return int(self.dut.cycle.value)

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    async def wait_cycles(self, count):
        """Wait without waking every cycle."""
        await Timer(count * CLOCK_NS, unit="ns")

    # ========================================================================
    # Reset
    # ========================================================================

    async def reset(self, cycles=8, check_outputs=True, wait_init=True, release=True,
                    during=None):
        """The coroutine function during, if given, is awaited at the falling edge
        where the reset is driven low and must return on a falling edge with the
        reset still low. The checked cycles follow it.
        """
        dut = self.dut
        for radio in self.radios:
            radio.abandon()
        self.ing.clear()
        self.rate_source.clear()
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0

        if during is not None:
            await during()
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if check_outputs:
                self.check_quiet_outputs(valid=True, ready=True, where="in reset")
            await FallingEdge(dut.clk)

        # A batch that ended just before the reset can still wait in a sink
        for radio in self.radios:
            radio.mpdu.clear()
        if not release:
            return
        await self.release(wait_init)

    async def release(self, wait_init=True):
        """Release the reset at a falling edge and restart the model with it."""
        self.dut.rst_n.value = 1
        self.release_cycle = self.cycle + 1
        self.model.reset(self.cycle)
        self.staged = {}
        self.touched = set()
        for radio in self.radios:
            radio.resync()
        if wait_init:
            await self.wait_init()

    def check_quiet_outputs(self, valid, ready, where):
        problem = self.loud_output(valid, ready)
        if problem:
            raise AssertionError(f"{problem} {where}")

    def loud_output(self, valid, ready):
        dut = self.dut
        signals = []
        if valid:
            signals += ["egr_tvalid", "irq"] + [f"{name}{r}_tvalid" for r in range(N_RADIO)
                                                for name in ("mpdu", "bar")]
        if ready:
            signals += ["ing_tready", "rate_tready"] + [
                f"{name}{r}_{suffix}" for r in range(N_RADIO)
                for name, suffix in (("req", "ready"), ("ba", "tready"))]
        for name in signals:
            value = getattr(dut, name).value
            if not value.is_resolvable or int(value) != 0:
                return f"{name} is {value}"
        return None

    async def wait_init(self):
        """Poll STATUS through the sweep and check the ready outputs stay low."""
        start = self.cycle
        while True:
            # Sample first, then judge by the STATUS read that follows
            problem = self.loud_output(valid=False, ready=True)
            status = await self.read(regs.STATUS)
            if status & regs.STATUS_INIT_DONE:
                break
            if problem:
                raise AssertionError(f"{problem} during the reset sweep")
            if self.cycle - start > INIT_CYCLES + 64:
                raise AssertionError(f"reset sweep still running after {self.cycle - start}"
                                     f" cycles")
            await self.cycles(32)
        self.init_cycles = self.cycle - start
        self.model.irq_must |= IRQ_INIT_DONE
        self.model.irq_may |= IRQ_INIT_DONE
        before = self.cycle
        now = await self.read(regs.NOW_US)
        after = self.cycle
        if self.model.tick_div.now == 480:
            low = (before - self.release_cycle) // 480
            high = (after - self.release_cycle) // 480 + 1
            assert low <= now <= high, f"NOW_US {now} {after - self.release_cycle} cycles" \
                                       f" after reset, expected {low} to {high}"
        self.model.calibrate(self.cycle, now)

    # ========================================================================
    # Register port
    # ========================================================================

    async def read(self, address, error=False):
        data = await self.apb.read(address, error_expected=error)
        return int.from_bytes(data, "little")

    async def write(self, address, value, error=False, strb=-1):
        await self.apb.write(address, value, strb=strb, error_expected=error)
        return self.cycle

    async def set_tick_div(self, value):
        await self.write(regs.TICK_DIV, value)
        self.model.tick_div.set(self.cycle, value)
        now = await self.read(regs.NOW_US)
        self.model.calibrate(self.cycle, now)

    async def set_headroom(self, value):
        cycle = await self.write(regs.HEADROOM, value)
        self.model.set_headroom(cycle, value)

    async def set_overhead(self, radio, value):
        cycle = await self.write(regs.OVERHEAD[radio], value)
        self.model.overhead[radio].set(cycle, value)

    async def set_num_sta(self, value):
        cycle = await self.write(regs.NUM_STA, value)
        self.model.num_sta.set(cycle, value)

    async def enable(self, on=True):
        cycle = await self.write(regs.CTRL, int(on))
        self.model.enable.set(cycle, bool(on))

    async def stage_ac(self, cfg):
        """Write the AC staging registers, without the commit."""
        for address, value in ((regs.AC_TXOP, cfg.txop), (regs.AC_QUANTUM, cfg.quantum),
                               (regs.AC_LIFETIME, cfg.lifetime), (regs.AC_RETRY, cfg.retry),
                               (regs.AC_ALPHA, cfg.alpha & 0xF)):
            await self.write(address, value)

    async def configure_ac(self, ac, **values):
        cfg = AcConfig(**{**self.model.ac_cfg[ac].now.__dict__, **values})
        await self.stage_ac(cfg)
        refused = ac_refusal(cfg) is not None
        cycle = await self.write(regs.AC_CMD, ac | regs.AC_COMMIT, error=refused)
        self.model.ac_commit(ac, cfg, cycle, refused)
        return cfg

    async def stage_station(self, cfg):
        """Write the staging registers of a station entry that differ from those staged."""
        words = {
            regs.STA_CFG:       regs.sta_cfg_word(cfg),
            regs.STA_BYTES:     cfg.max_bytes,
            regs.STA_MPDUS:     cfg.max_mpdus,
            regs.STA_WIN:       regs.win_word(cfg),
            regs.STA_TWT_START: cfg.twt_start,
            regs.STA_TWT_DUR:   cfg.twt_duration,
            regs.STA_TWT_INT:   cfg.twt_interval,
        }
        for address, value in words.items():
            if self.staged.get(address) != value:
                await self.write(address, value)
                self.staged[address] = value

    async def configure_station(self, sta, cfg=None, **values):
        """Stage and commit one station entry; the expected refusal comes from the model."""
        cfg = cfg or StationConfig(**{**self.model.station(sta).now.__dict__, **values})
        await self.stage_station(cfg)
        deleting = sta in self.model.deletes and self.model.deletes[sta][1] is None
        refused = sta_refusal(sta, cfg, self.model.num_sta.now, deleting) is not None
        cycle = await self.write(regs.STA_CMD, sta | regs.STA_COMMIT, error=refused)
        self.model.sta_commit(sta, cfg, cycle, refused)
        return cfg

    async def delete_station(self, sta, refused=False):
        cycle = await self.write(regs.STA_CMD, sta | regs.STA_DELETE, error=refused)
        self.model.delete(sta, cycle, refused)

    async def wait_delete(self, sta, limit=200000):
        start = self.cycle
        while True:
            status = await self.read(regs.STATUS)
            if not status & regs.STATUS_DEL_BUSY:
                break
            if self.cycle - start > limit:
                raise AssertionError(f"delete of station {sta} busy after {limit} cycles")
            await self.cycles(16)
        self.model.delete_done(sta, self.cycle)

    async def set_rate(self, radio, sta, code):
        await self.rate_source.send(AxiStreamFrame([rate_word(radio, sta, code)]))

    async def set_rates(self, sta, code):
        for radio in range(N_RADIO):
            await self.set_rate(radio, sta, code)
        await self.rate_source.wait()
        await self.cycles(70)

    async def snapshot(self, sta, ac):
        await self.write(regs.CNT_CMD, sta | ac << 10 | regs.CNT_SNAPSHOT)
        values = []
        for low, high in ((regs.CNT_ENQ_LO, regs.CNT_ENQ_HI), (regs.CNT_DROP_LO, regs.CNT_DROP_HI),
                          (regs.CNT_AIR_LO, regs.CNT_AIR_HI)):
            values.append(await self.read(low) | (await self.read(high) & 0xFFFF) << 32)
        return values

    async def clear_counters(self, sta, ac):
        await self.write(regs.CNT_CMD, sta | ac << 10 | regs.CNT_CLEAR)
        self.model.counter_clear(sta, ac)

    async def free_blocks(self):
        return await self.read(regs.FREE_BLOCKS) & 0x7FFF

    # ========================================================================
    # Traffic
    # ========================================================================

    def descriptor(self, sta, tid, length, cls=DATA):
        cookie = self.next_cookie
        self.next_cookie += 1
        addr = (cookie << 4 | self.rng.randrange(16)) & ((1 << 36) - 1)
        self.touched.add((sta, TID_TO_AC[tid]))
        return Descriptor(addr, length, sta, tid, cls, cookie)

    def send(self, sta, tid, length, cls=DATA):
        desc = self.descriptor(sta, tid, length, cls)
        self.ing.send_nowait(AxiStreamFrame([desc.word()]))
        return desc

    def send_word(self, word):
        self.ing.send_nowait(AxiStreamFrame([word]))

    def backpressure(self, ingress=0.0, egress=0.0, mpdu=0.0, bar=0.0):
        """Random stalls on every stream, as the probability of a stall cycle."""
        set_pause(self.ing, pause_pattern(self.rng, ingress) if ingress else None)
        set_pause(self.egr, pause_pattern(self.rng, egress) if egress else None)
        for radio in self.radios:
            radio.backpressure(mpdu, bar)

    async def ingress_idle(self):
        await self.ing.wait()
        await self.cycles(4)

    async def drain(self, limit, settle=400):
        """Run the radios until every descriptor has come back."""
        start = self.cycle
        await self.ingress_idle()
        while True:
            held = self.model.held_count()
            if not held and all(radio.idle() for radio in self.radios):
                break
            if self.cycle - start > limit:
                first = self.model.held()[:4]
                raise AssertionError(f"{held} descriptors still held {limit} cycles into"
                                     f" the drain, first {first}")
            await self.wait_cycles(200)
        for radio in self.radios:
            await radio.stop()
        await self.wait_cycles(settle)

    async def start_radios(self, **settings):
        for radio in self.radios:
            radio.configure(**settings)
            radio.start()

    # ========================================================================
    # Quiescent checks
    # ========================================================================

    async def check_quiescent(self, counters=True, free=True, tim=True, irq=True):
        self.model.check_drained()
        if free:
            value = await self.free_blocks()
            assert value == N_BLOCK, f"FREE_BLOCKS {value} with every descriptor returned," \
                                     f" {N_BLOCK - value} blocks pinned"
        if tim:
            await self.check_tim()
        if counters:
            await self.check_counters()
        if irq:
            await self.check_irq()

    async def check_counters(self, pairs=None):
        for sta, ac in sorted(pairs or self.touched):
            seen = await self.snapshot(sta, ac)
            expected = self.model.counter_expected(sta, ac)
            assert seen == expected, f"counters of station {sta} AC {ac} (enqueued, dropped," \
                                     f" airtime) {seen}, expected {expected}"

    async def check_tim(self):
        for radio in range(N_RADIO):
            expected = self.model.tim_expected(radio)
            for word in range(32):
                value = await self.read(regs.tim_address(radio, word))
                want = sum(1 << (sta - 32 * word) for sta in expected if sta // 32 == word)
                assert value == want, f"TIM radio {radio} word {word} {value:#010x}," \
                                      f" expected {want:#010x}"

    async def check_irq(self, clear=True):
        value = await self.read(regs.IRQ_STATUS) & 0x7F
        must, may = self.model.irq_must, self.model.irq_must | self.model.irq_may
        assert value & must == must, f"IRQ_STATUS {value:#x} misses bits {must & ~value:#x}"
        assert value & ~may == 0, f"IRQ_STATUS {value:#x} has unexpected bits {value & ~may:#x}"
        if clear and value:
            await self.write(regs.IRQ_STATUS, value)
            self.model.irq_must = 0
            self.model.irq_may = 0
        return value

    def report(self, name, rows):
        """Print a measured figure as an aligned table."""
        width = max(len(label) for label, _ in rows)
        self.log.info("%s", name)
        for label, value in rows:
            self.log.info("  %-*s  %s", width, label, value)

    def stats(self):
        return self.model.summary()


async def start_env(dut, watchdog_cycles, enable=True, reset=True):
    env = Env(dut, watchdog_cycles)
    await env.build()
    if reset:
        await env.reset()
        if enable:
            await env.enable(True)
    return env

