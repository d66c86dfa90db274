# ============================================================================
# env.py  Aoudad-RX top-level testbench environment and checkers
# ============================================================================

import bisect
import heapq
import logging
import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, Lock, RisingEdge, Timer
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamMonitor, AxiStreamSink, \
    AxiStreamSource

from rx_model.model import RADIO_SKEW, Model, ModelError
from rx_model.records import (BAR, FRAGMENT_CYCLES, FULL_SIZES, MPDU, N_RADIO, STATUS_NAME,
                              Answer, AnswerHeader, Query, RxRecord, answer_beats)

from . import regs

CLOCK_NS = 2
INIT_LIMIT = 9300
HEADER_LIMIT = 64
IN_ORDER_LIMIT = 32
CHECK_PERIOD = 256
STUCK_CYCLES = 20000

# Event order within one cycle
SETTING, RECORD, QUERY, REGISTER = range(4)

# Applied ahead of the records of their cycle, which may see either value
SETTINGS = (regs.NUM_STA, *range(regs.STA_EN, regs.STA_EN + 128, 4))

COPY_QUIET_LIMIT = 8
APB_LIMIT = 1000
COPY_WAIT_LIMIT = 20000


class WatchdogExpired(AssertionError):
    pass


class DeliveryBus(AxiStreamBus):
    """Delivery port without tlast, so that every beat is a frame of its own."""
    _optional_signals = ["tvalid", "tready", "tuser"]


def pause_pattern(rng, busy):
    while True:
        yield rng.random() < busy


def quiet(*names):
    for name in names:
        logging.getLogger(name).setLevel(logging.WARNING)


class PendingSend:
    def __init__(self, radio, record):
        self.radio = radio
        self.record = record
        self.word = record.pack()
        self.cycle = None
        self.done = Event()


class RxEnv:
    def __init__(self, dut, seed=None, watchdog_cycles=200000, sizes=FULL_SIZES):
        self.dut = dut
        seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1")) if seed is None else seed
        self.rng = random.Random(seed)
        self.log = logging.getLogger("cocotb.rx")
        self.model = Model(self.log, stalled=self.stalled, sizes=sizes)
        self.watchdog_cycles = watchdog_cycles
        self.built = False
        self.release_cycle = 0

        self.events = []
        self.serial = 0
        self.pending = [deque() for _ in range(N_RADIO)]
        self.queries = [deque() for _ in range(N_RADIO)]
        self.query_locks = [Lock() for _ in range(N_RADIO)]
        self.apb_lock = Lock()
        self.sent = {}
        self.handshakes = {}
        self.latencies = {}
        self.backlogs = {}
        self.allowances = {}
        self.departures = []
        self.departed = []
        self.results = {}
        self.taken = []
        self.last_record = 0
        self.last_delivery = 0
        self.trace = os.environ.get("RX_TRACE") == "1"
        self.next_address = 1
        self.intervals = []
        self.full_stalls = []
        self._ready_prob = 1.0
        self._stalled = False
        self.answer_paused = [False] * N_RADIO
        self.answer_pause_start = [None] * N_RADIO
        self.answer_end = [-1] * N_RADIO
        self.latency_check = False
        self.in_reset = True
        self.failure = None

        dut.rst_n.value = 0
        for radio in range(N_RADIO):
            getattr(dut, f"qry{radio}_valid").value = 0
            getattr(dut, f"qry{radio}_data").value = 0
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
            getattr(dut, f"apb_{name}").value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))

    # ========================================================================
    # Start
    # ========================================================================

    async def start(self, random_reset_values=False, reset_cycles=8):
        if not self.built:
            await ClockCycles(self.dut.clk, 2)
            self.build()
        await self.reset(reset_cycles, random_values=random_reset_values)

    def build(self):
        dut = self.dut
        reset = dict(reset=dut.rst_n, reset_active_level=False)
        quiet("cocotb.tb_aud_rx_top", "cocotb.tb_aud_rx_top.dlv", "py.warnings")
        for name in [f"{kind}{r}" for kind in ("rx", "rxmon", "ans") for r in range(N_RADIO)]:
            quiet(f"cocotb.tb_aud_rx_top.{name}")
        self.sources = [AxiStreamSource(AxiStreamBus.from_prefix(dut, f"rx{r}"), dut.clk,
                                        byte_lanes=1, **reset) for r in range(N_RADIO)]
        self.monitors = [AxiStreamMonitor(AxiStreamBus.from_prefix(dut, f"rxmon{r}"), dut.clk,
                                          byte_lanes=1, **reset) for r in range(N_RADIO)]
        self.host = AxiStreamSink(DeliveryBus.from_prefix(dut, "dlv"), dut.clk, byte_lanes=1,
                                  **reset)
        self.answers = [AxiStreamSink(AxiStreamBus.from_prefix(dut, f"ans{r}"), dut.clk,
                                      byte_lanes=1, **reset) for r in range(N_RADIO)]

        for radio in range(N_RADIO):
            cocotb.start_soon(self._record_loop(radio))
            cocotb.start_soon(self._answer_loop(radio))
        cocotb.start_soon(self._delivery_loop())
        cocotb.start_soon(self._check_loop())
        cocotb.start_soon(self._watchdog())
        self.built = True

    async def _watchdog(self):
        await Timer(self.watchdog_cycles * CLOCK_NS, unit="ns")
        raise WatchdogExpired(f"watchdog expired after {self.watchdog_cycles} cycles;"
                              f" model: {self.model.summary()}")

    @property
    def cycle(self):
        return int(self.dut.cycle.value)

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    async def wait_cycles(self, count):
        """Wait without waking every cycle, then align to a falling edge."""
        await Timer(count * CLOCK_NS, unit="ns")
        await FallingEdge(self.dut.clk)

    # ========================================================================
    # Reset
    # ========================================================================

    async def reset(self, cycles=8, random_values=False, release=True, wait_init=True):
        dut = self.dut
        self.in_reset = True
        for radio in range(N_RADIO):
            self.sources[radio].clear()
            for pending in self.pending[radio]:
                pending.done.set()
            self.pending[radio].clear()
            self.queries[radio].clear()
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for index in range(cycles):
            await FallingEdge(dut.clk)
            if random_values and index < cycles - 1:
                self.drive_random_inputs()
            self.check_quiet("in reset", pready=True)
        self.clear_inputs()
        self.events = []
        if not release:
            return
        await self.release(wait_init)

    async def release(self, wait_init=True):
        """Release the reset at a falling edge and wait for the sweep."""
        dut = self.dut
        dut.rst_n.value = 1
        self.release_cycle = self.cycle
        self.model.reset(self.release_cycle)
        self.sent = {}
        self.handshakes = {}
        self.departures = []
        self.departed = []
        self.answer_end = [-1] * N_RADIO
        self.in_reset = False
        if wait_init:
            await self.wait_init()

    def drive_random_inputs(self):
        dut = self.dut
        rng = self.rng
        for radio in range(N_RADIO):
            getattr(dut, f"rx{radio}_tvalid").value = rng.randrange(2)
            getattr(dut, f"rx{radio}_tdata").value = rng.getrandbits(128)
            getattr(dut, f"qry{radio}_valid").value = rng.randrange(2)
            getattr(dut, f"qry{radio}_data").value = rng.getrandbits(15)
            getattr(dut, f"ans{radio}_tready").value = rng.randrange(2)
        dut.dlv_tready.value = rng.randrange(2)

    def clear_inputs(self):
        dut = self.dut
        for radio in range(N_RADIO):
            getattr(dut, f"rx{radio}_tvalid").value = 0
            getattr(dut, f"qry{radio}_valid").value = 0

    def check_quiet(self, where, pready=False):
        dut = self.dut
        names = ["dlv_tvalid"] + [f"{name}{r}_{suffix}" for r in range(N_RADIO) for name, suffix
                                  in (("rx", "tready"), ("qry", "ready"), ("ans", "tvalid"))]
        if pready:
            names.append("apb_pready")
        for name in names:
            value = getattr(dut, name).value
            if not value.is_resolvable or int(value) != 0:
                raise AssertionError(f"{name} is {value} {where}")

    async def wait_init(self, period=32):
        """Poll STATUS through the sweep; no port may open before INIT_DONE reads 1."""
        closed_until = self.release_cycle
        while True:
            value, _ = await self.apb_read(regs.STATUS)
            done = self.last_apb_cycle
            if value & regs.STATUS_INIT_DONE:
                break
            closed_until = done
            if done - self.release_cycle > INIT_LIMIT + period:
                raise AssertionError(f"INIT_DONE still clear {done - self.release_cycle} cycles"
                                     f" after reset")
            await self.wait_cycles(period)
        opened = int(self.dut.open_cycle.value)
        if int(self.dut.open_seen.value) and opened <= closed_until:
            raise AssertionError(f"a port opened at cycle {opened - self.release_cycle} after"
                                 f" reset, while STATUS still read INIT_DONE clear at cycle"
                                 f" {closed_until - self.release_cycle}")
        if done - self.release_cycle > INIT_LIMIT + 16:
            raise AssertionError(f"sweep ended after {done - self.release_cycle} cycles")
        self.init_cycles = done - self.release_cycle
        self.model.mark_init_done(done)

    # ========================================================================
    # Configuration and commands
    # ========================================================================

    async def configure(self, num_sta, stations, tick_div=480, reo_timeout=None,
                        defrag_timeout=None):
        await self.apb_write(regs.NUM_STA, num_sta)
        words = {}
        for sta in stations:
            words[sta // 32] = words.get(sta // 32, 0) | 1 << (sta % 32)
        for word, value in sorted(words.items()):
            await self.apb_write(regs.STA_EN + 4 * word, value)
        if tick_div != self.model.tick_div:
            await self.apb_write(regs.TICK_DIV, tick_div)
        if reo_timeout is not None:
            values = reo_timeout if isinstance(reo_timeout, (list, tuple)) else [reo_timeout] * 8
            for tid, value in enumerate(values):
                await self.apb_write(regs.REO_TIMEOUT + 4 * tid, value)
        if defrag_timeout is not None:
            await self.apb_write(regs.DEFRAG_TIMEOUT, defrag_timeout)
        await self.cycles(4)

    async def enable_stations(self, stations, on=True):
        words = {}
        for sta in stations:
            words.setdefault(sta // 32, []).append(sta % 32)
        for word, positions in sorted(words.items()):
            value = self.model.sta_en[word].now
            for position in positions:
                value = value | 1 << position if on else value & ~(1 << position)
            await self.apb_write(regs.STA_EN + 4 * word, value)
        await self.cycles(4)

    async def command(self, op, sta, tid=0, win_code=0, ssn=0, wait=True, expect=None):
        await self.apb_write(regs.CMD_ARG, regs.cmd_arg(sta, tid, win_code, ssn))
        pslverr = await self.apb_write(regs.CMD, op, expect=expect)
        if wait and not pslverr:
            await self.wait_cmd()
        return pslverr

    async def agr_add(self, sta, tid, win_code, ssn, wait=True, expect=None):
        return await self.command(regs.OP_ADD, sta, tid, win_code, ssn, wait, expect)

    async def agr_del(self, sta, tid, wait=True, expect=None):
        return await self.command(regs.OP_DEL, sta, tid, wait=wait, expect=expect)

    async def sta_del(self, sta, wait=True, expect=None):
        return await self.command(regs.OP_STA_DEL, sta, wait=wait, expect=expect)

    async def wait_cmd(self, limit=200000, period=8):
        start = self.cycle
        while True:
            value, _ = await self.apb_read(regs.STATUS)
            if not value & regs.STATUS_CMD_BUSY:
                return self.last_apb_cycle
            if self.cycle - start > limit:
                raise AssertionError(f"CMD_BUSY still set after {limit} cycles")
            await self.wait_cycles(period)

    # ========================================================================
    # Register port
    # ========================================================================

    async def apb_access(self, write, address, value=0, strb=0xF, prot=0, at_once=False):
        """One access; returns (read data, pslverr, completion cycle, access cycles)."""
        dut = self.dut
        async with self.apb_lock:
            if not at_once:
                await RisingEdge(dut.clk)
            dut.apb_psel.value = 1
            dut.apb_penable.value = 0
            dut.apb_pwrite.value = int(write)
            dut.apb_paddr.value = address
            dut.apb_pwdata.value = value if write else 0
            dut.apb_pstrb.value = strb if write else 0
            dut.apb_pprot.value = prot
            await RisingEdge(dut.clk)
            dut.apb_penable.value = 1
            start = self.cycle
            limit = COPY_WAIT_LIMIT if write and address == regs.CNT_SEL else APB_LIMIT
            while True:
                await FallingEdge(dut.clk)
                if int(dut.apb_pready.value):
                    break
                if self.cycle - start > limit:
                    raise AssertionError(f"APB access to {address:#05x} not answered")
            cycle = self.cycle
            pslverr = bool(int(dut.apb_pslverr.value))
            data = int(dut.apb_prdata.value) if not write else 0
            await RisingEdge(dut.clk)
            dut.apb_psel.value = 0
            dut.apb_penable.value = 0
        self.last_apb_cycle = cycle
        self.last_apb_length = cycle - start + 1
        return data, pslverr, cycle, self.last_apb_length

    async def apb_write(self, address, value, strb=0xF, expect=None, prot=0):
        """Write and check PSLVERR against the model, or against expect when given."""
        _, pslverr, cycle, length = await self.apb_access(True, address, value, strb, prot)
        outcome = {}
        if address == regs.CNT_SEL and not pslverr and length > COPY_QUIET_LIMIT:
            busy = max(self.last_record, self.last_delivery)
            if busy < cycle - length - 2 * COPY_QUIET_LIMIT:
                raise ModelError(f"CNT_SEL write took {length} cycles with no record or"
                                 f" descriptor since cycle {busy}")

        def apply():
            if expect is not None and expect != pslverr:
                outcome["problem"] = (f"write of {value:#x} to {regs.name(address)}"
                                      f" {'refused' if pslverr else 'taken'}")
                self.model.apb_write(address, value, strb, cycle, pslverr)
            else:
                outcome["problem"] = self.model.apb_write(address, value, strb, cycle, pslverr)

        self.push(cycle, SETTING if address in SETTINGS else REGISTER, apply)
        await self.flush_now()
        if outcome.get("problem"):
            raise ModelError(outcome["problem"])
        return pslverr

    async def apb_read(self, address, check=True, prot=0, at_once=False):
        value, pslverr, cycle, _ = await self.apb_access(False, address, prot=prot,
                                                         at_once=at_once)
        outcome = {}

        def apply():
            outcome["problem"] = self.model.apb_read(address, value, cycle, pslverr)

        if check:
            self.push(cycle, REGISTER, apply)
            await self.flush_now()
            if outcome.get("problem"):
                raise ModelError(outcome["problem"])
        return value, pslverr

    async def check_counters(self, sta, tidx):
        await self.apb_write(regs.CNT_SEL, regs.cnt_sel(sta, tidx))
        values = []
        for address in regs.CNT_ADDRESSES:
            value, _ = await self.apb_read(address)
            values.append(value)
        return values

    async def check_irq(self, clear=True):
        value, _ = await self.apb_read(regs.IRQ_STATUS)
        if clear and value:
            await self.apb_write(regs.IRQ_STATUS, value)
        return value

    # ========================================================================
    # Event order
    # ========================================================================

    def push(self, cycle, order, action):
        heapq.heappush(self.events, (cycle, order, self.serial, action))
        self.serial += 1
        self.flush(cycle - 1)

    def flush(self, upto):
        while self.events and self.events[0][0] <= upto:
            _, _, _, action = heapq.heappop(self.events)
            action()

    async def flush_now(self):
        """Process every event up to the last cycle, once all of them are in."""
        await FallingEdge(self.dut.clk)
        self.flush(self.cycle - 1)

    # ========================================================================
    # Records
    # ========================================================================

    def new_addr(self):
        addr = (self.next_address << 6 | self.rng.randrange(64)) & ((1 << 40) - 1)
        self.next_address += 1
        return addr

    def mpdu(self, sta, tid=0, sn=0, **fields):
        fields.setdefault("length", self.rng.randrange(60, 1600))
        fields.setdefault("kind", MPDU)
        return RxRecord(sta=sta, tid=tid, sn=sn % 4096, addr=self.new_addr(), **fields)

    def bar(self, sta, tid, ssn):
        return RxRecord(kind=BAR, sta=sta, tid=tid, sn=ssn % 4096, length=0,
                        addr=self.new_addr())

    def fragments(self, sta, tid, sn, count, **fields):
        """The fragments of one MSDU, FN 0 up, MORE set on all but the last."""
        return [self.mpdu(sta, tid, sn, fn=index, more=int(index < count - 1), **fields)
                for index in range(count)]

    def send_nowait(self, radio, record):
        pending = PendingSend(radio, record)
        self.pending[radio].append(pending)
        self.sources[radio].send_nowait(AxiStreamFrame([pending.word]))
        return pending

    def status(self, record):
        """Status the record left with, or None while it has not left."""
        seen = self.results.get(record.addr)
        return None if seen is None else seen.status

    def expect(self, pairs):
        """Check (record, status) pairs after a drain, independently of the model."""
        wrong = [(record.sta, record.tid, record.sn, record.fn, STATUS_NAME[status],
                  STATUS_NAME[self.status(record)] if self.status(record) is not None else None)
                 for record, status in pairs if self.status(record) != status]
        if wrong:
            raise AssertionError(f"records left with other statuses (sta, tid, sn, fn,"
                                 f" expected, seen): {wrong[:6]}")

    def check_latency(self, records, limit=IN_ORDER_LIMIT):
        """Handshake to delivery of each record, against the in-order bound and its allowance."""
        late = [(record.sta, record.tid, record.sn, delivery - handshake,
                 self.allowances.get(record.addr, 0))
                for record in records
                for handshake, delivery in [self.latencies[record.addr]]
                if delivery - handshake > limit + self.allowances.get(record.addr, 0)]
        if late:
            raise ModelError(f"in-order frames later than {limit} cycles plus their allowance"
                             f" (sta, tid, sn, cycles, allowance): {late[:6]}")

    def in_order_frames(self):
        """(cycles from handshake to delivery, allowance, address) of each in-order frame
        whose host was ready from its handshake to its delivery."""
        return [(delivery - handshake, allowance, addr)
                for addr, allowance in self.allowances.items()
                for handshake, delivery in [self.latencies[addr]]
                if not self.stalled(handshake, delivery)]

    async def send(self, radio, record):
        pending = self.send_nowait(radio, record)
        await pending.done.wait()
        return pending.cycle

    async def send_all(self, items):
        """Queue (radio, record) pairs and wait for the last handshake of each radio."""
        last = {}
        for radio, record in items:
            last[radio] = self.send_nowait(radio, record)
        for pending in last.values():
            await pending.done.wait()

    async def inputs_idle(self):
        for radio in range(N_RADIO):
            while self.pending[radio]:
                await self.pending[radio][-1].done.wait()

    async def _record_loop(self, radio):
        monitor = self.monitors[radio]
        while True:
            frame = await monitor.recv(compact=False)
            for word, cycle in zip(frame.tdata, frame.tuser):
                self.record_seen(radio, word, cycle)

    def stale(self, cycle):
        """A transfer of before the last reset, seen after it."""
        return self.in_reset or cycle < self.release_cycle

    def record_seen(self, radio, word, cycle):
        if self.stale(cycle):
            return
        queue = self.pending[radio]
        if not queue or queue[0].word != word:
            head = RxRecord.unpack(queue[0].word) if queue else None
            raise AssertionError(f"radio {radio} input took a record that was not offered"
                                 f" at cycle {cycle}: {RxRecord.unpack(word)}, next offered"
                                 f" {head}")
        pending = queue.popleft()
        pending.cycle = cycle
        pending.done.set()
        record = pending.record

        self.taken.append((cycle, radio))
        self.last_record = cycle
        if self.trace:
            self.log.info("rx%d %6d %s", radio, cycle, record)
        if record.kind != BAR:
            self.sent[record.addr] = record
            self.handshakes[record.addr] = cycle
        self.push(cycle, RECORD, lambda: self.model.record(radio, word, cycle))

    # ========================================================================
    # Delivery port
    # ========================================================================

    @property
    def host_ready_prob(self):
        return self._ready_prob

    @host_ready_prob.setter
    def host_ready_prob(self, value):
        self._ready_prob = value
        self._update_host()

    def host_stall(self, on=True):
        self._stalled = on
        if on:
            self.full_stalls.append([self.cycle, None])
        elif self.full_stalls and self.full_stalls[-1][1] is None:
            self.full_stalls[-1][1] = self.cycle + 1
        self._update_host()

    def _update_host(self):
        busy = self._stalled or self._ready_prob < 1.0
        now = self.cycle
        if busy and (not self.intervals or self.intervals[-1][1] is not None):
            self.intervals.append([now, None])
        if not busy and self.intervals and self.intervals[-1][1] is None:
            self.intervals[-1][1] = now + 1
        if self._stalled:
            self.host.set_pause_generator(None)
            self.host.pause = True
        elif self._ready_prob < 1.0:
            self.host.set_pause_generator(pause_pattern(self.rng, 1.0 - self._ready_prob))
        else:
            self.host.set_pause_generator(None)
            self.host.pause = False

    def stalled(self, first, last):
        """The host may have held tready low at some cycle from first to last."""
        return any(start <= last and (end is None or end >= first)
                   for start, end in self.intervals)

    async def _delivery_loop(self):
        while True:
            frame = await self.host.recv(compact=False)
            for word, stamp in zip(frame.tdata, frame.tuser):
                self.delivery_seen(word, stamp >> 64 & 1, stamp & ((1 << 64) - 1))

    def delivery_seen(self, word, last, cycle):
        if self.stale(cycle):
            return
        self.flush(cycle - 1)
        self.last_delivery = cycle
        entry = self.model.delivered(word, last, cycle)
        addr = entry.delivery.addr
        self.results[addr] = entry.delivery
        if self.trace:
            self.log.info("dlv %6d %s", cycle, entry.delivery)
        handshake = self.handshakes.get(addr, entry.handshake)
        radio = entry.delivery.radio
        self.latencies[addr] = (handshake, cycle)
        if entry.in_order:
            ahead, fragments = self.at_once_ahead(handshake, radio)
            self.backlogs[addr] = ahead
            self.allowances[addr] = ahead + (FRAGMENT_CYCLES - 1) * fragments
        self.departures.append(cycle)
        self.departed.append((handshake, radio, entry.at_once, entry.fragment))
        if not entry.in_order:
            return
        limit = IN_ORDER_LIMIT + self.allowances[addr]
        late = cycle - handshake > limit and not self.stalled(handshake, cycle)
        if self.latency_check and late:
            raise ModelError(f"in-order descriptor {entry.delivery} left {cycle - handshake}"
                             f" cycles after its handshake, with {ahead} descriptors that"
                             f" leave at once ahead of it ({fragments} of them fragments,"
                             f" bound {limit} cycles)")

    def at_once_ahead(self, handshake, radio):
        """At-once descriptors, and how many of them are fragments, that left after an
        in-order frame's handshake and before the frame itself.

        One that left in the cycle of the handshake had left by then. One handed over after
        the frame counts only from another radio, whose order against the frame is free.
        """
        ahead = fragments = 0
        for index in range(bisect.bisect_right(self.departures, handshake),
                           len(self.departures)):
            other_handshake, other_radio, at_once, fragment = self.departed[index]
            if at_once and (other_handshake < handshake or other_radio != radio):
                ahead += 1
                fragments += fragment
        return ahead, fragments

    # ========================================================================
    # BlockAck queries
    # ========================================================================

    def answer_pause(self, radio, on=True):
        self.answers[radio].pause = on
        self.answer_paused[radio] = on
        if on:
            self.answer_pause_start[radio] = self.cycle

    def offer_query(self, radio, sta, tid, size_code):
        """Drive a query at once, for a query in the first cycle after reset."""
        getattr(self.dut, f"qry{radio}_data").value = Query(sta, tid, size_code).pack()
        getattr(self.dut, f"qry{radio}_valid").value = 1

    def offer_record(self, radio, record):
        """Drive a record at once; the source lowers tvalid after the handshake."""
        pending = PendingSend(radio, record)
        self.pending[radio].append(pending)
        getattr(self.dut, f"rx{radio}_tdata").value = pending.word
        getattr(self.dut, f"rx{radio}_tvalid").value = 1
        return pending

    async def query(self, radio, sta, tid, size_code, check=True, offered=False):
        dut = self.dut
        valid = getattr(dut, f"qry{radio}_valid")
        ready = getattr(dut, f"qry{radio}_ready")
        query = Query(sta, tid, size_code)
        async with self.query_locks[radio]:
            if not offered:
                await RisingEdge(dut.clk)
                self.offer_query(radio, sta, tid, size_code)
            while True:
                await FallingEdge(dut.clk)
                if int(ready.value):
                    break
            cycle = self.cycle
            await RisingEdge(dut.clk)
            valid.value = 0
            if not self.queries[radio] and cycle <= self.answer_end[radio]:
                raise ModelError(f"radio {radio} took a query at cycle {cycle}, before the last"
                                 f" beat of the previous answer left at {self.answer_end[radio]}")
            waiter = {"query": query, "cycle": cycle, "done": Event(), "check": check,
                      "paused": self.answer_paused[radio]}
            self.queries[radio].append(waiter)

            def ask():
                waiter["expect"] = self.model.query(radio, sta, tid, size_code, cycle)

            self.push(cycle, QUERY, ask)
        await waiter["done"].wait()
        if "error" in waiter:
            raise waiter["error"]
        return waiter["answer"]

    async def _answer_loop(self, radio):
        sink = self.answers[radio]
        while True:
            frame = await sink.recv(compact=False)
            if self.stale(frame.tuser[0]):
                continue
            if not self.queries[radio]:
                raise ModelError(f"radio {radio} answered with no query outstanding")
            waiter = self.queries[radio].popleft()
            first = frame.tuser[0]
            self.flush(first - 1)
            end = frame.tuser[-1]
            self.answer_end[radio] = end
            waiting = self.queries[radio]
            if waiting and waiting[0]["cycle"] <= end:
                raise ModelError(f"radio {radio} took a query at cycle {waiting[0]['cycle']},"
                                 f" before the last beat of the previous answer left at {end}")
            try:
                waiter["answer"] = self.check_answer(radio, waiter, frame)
            except AssertionError as error:
                waiter["error"] = error
                waiter["done"].set()
                raise
            waiter["done"].set()

    def check_answer(self, radio, waiter, frame):
        query = waiter["query"]
        where = f"radio {radio} answer to query of {query.sta}/{query.tid} size {query.size}"
        beats = list(frame.tdata)
        stamps = list(frame.tuser)
        header = AnswerHeader.unpack(beats[0])
        want = 1 + answer_beats(query.size)
        if len(beats) != want:
            raise ModelError(f"{where}: {len(beats)} beats with tlast on the last, expected"
                             f" {want}")
        paused = waiter["paused"] or self.answer_paused[radio] or (
            self.answer_pause_start[radio] is not None
            and self.answer_pause_start[radio] >= waiter["cycle"])
        if not paused:
            if stamps[0] - waiter["cycle"] > HEADER_LIMIT:
                raise ModelError(f"{where}: header {stamps[0] - waiter['cycle']} cycles after"
                                 f" the query")
            gaps = [later - earlier for earlier, later in zip(stamps, stamps[1:])]
            if any(gap != 1 for gap in gaps):
                raise ModelError(f"{where}: beats not one per cycle, gaps {gaps}")
        fields = (header.sta, header.tid, header.size, header.spare)
        if fields != (query.sta, query.tid, query.size, 0):
            raise ModelError(f"{where}: header {header} does not echo the query")
        bitmap = 0
        for index, beat in enumerate(beats[1:]):
            bitmap |= beat << (64 * index)
        answer = Answer(header, bitmap, stamps, waiter["cycle"])
        expect = waiter.get("expect")
        if waiter["check"] and expect is not None and expect.choices is not None:
            seen = (header.status, header.ssn, bitmap)
            if seen not in expect.choices:
                status, ssn, bits = expect.choices[0]
                missing = bits & ~bitmap
                extra = bitmap & ~bits
                raise ModelError(
                    f"{where}: status {header.status} SSN {header.ssn}, expected status"
                    f" {status} SSN {ssn}; bits missing {positions(missing, ssn)}, extra"
                    f" {positions(extra, ssn)}")
        return answer

    # ========================================================================
    # Drain and background checks
    # ========================================================================

    async def _check_loop(self):
        while True:
            await Timer(CHECK_PERIOD * CLOCK_NS, unit="ns")
            await FallingEdge(self.dut.clk)
            if self.in_reset:
                continue
            now = self.cycle
            self.flush(now - 1)
            self.model.settle(now)
            problems = self.model.late(now)
            if problems:
                raise ModelError("; ".join(problems[:4]))

            # Work waiting and nothing moving while the host takes beats
            moved = max(self.last_delivery, self.last_record, self.release_cycle)
            for _, end in self.full_stalls:
                moved = max(moved, now if end is None else end)
            offered = any(self.pending[radio] for radio in range(N_RADIO))
            if (self.model.expected or offered) and now - moved > STUCK_CYCLES:
                raise ModelError(f"no record taken and no descriptor delivered for"
                                 f" {now - moved} cycles; model: {self.model.summary()}")

    async def drain(self, max_cycles=100000):
        start = self.cycle
        await self.inputs_idle()
        while True:
            await self.wait_cycles(64)
            now = self.cycle
            self.flush(now - 1)
            self.model.settle(now)
            busy = any(self.queries[radio] for radio in range(N_RADIO))
            if self.model.idle() and not busy and self.model.open_group is None:
                break
            if now - start > max_cycles:
                held = dict(list(self.model.holding().items())[:4])
                raise AssertionError(f"drain not done after {max_cycles} cycles:"
                                     f" {self.model.summary()}; held {held}")
        self.model.barrier(now)
        missing = [addr for addr in self.sent if addr not in self.latencies]
        if missing or self.model.unfinished:
            raise ModelError(f"{len(missing)} records never left, first"
                             f" {[hex(addr) for addr in missing[:4]]}")

    async def radio_switch(self):
        """Wait until a session can move to another radio without a race."""
        await self.wait_cycles(RADIO_SKEW)

    async def settle(self, cycles=64):
        await self.inputs_idle()
        await self.wait_cycles(cycles)
        self.flush(self.cycle - 1)
        if not self.model.expected:
            self.model.barrier(self.cycle - cycles)


def positions(mask, ssn):
    found = []
    index = 0
    while mask and len(found) < 8:
        if mask & 1:
            found.append((ssn + index) % 4096)
        mask >>= 1
        index += 1
    return found
