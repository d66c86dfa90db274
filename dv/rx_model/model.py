# ============================================================================
# model.py  Transaction-level reference model of the receive engine
# ============================================================================

from bisect import bisect_right
from collections import Counter, deque
from dataclasses import dataclass, field

from rx_tb import regs
from .records import (ANS_NO_CONTEXT, ANS_OK, BAR, CNT_MOD, DEFRAG_ERROR, DELIVERED, DUPLICATE,
                      FLUSHED, FRAGMENT_CYCLES, FULL_SIZES, HALF, INVALID, LEN_MAX, MPDU, N_RADIO,
                      N_TID, NO_SPACE, OLD, PAGE_SNS, RESERVE_MAX, TIME_MOD, WIN_SIZE, Delivery,
                      RxRecord, answer_beats, sn_add, sn_dist)

# ============================================================================
# Timing allowances
# ============================================================================

PIPE              = 64     # handshake to processing, for the race windows
SLOT_LAG          = 64     # cycles a delivered descriptor may still hold its slot
TENTATIVE_CYCLES  = 256    # a refused reservation shows as NO_SPACE within this
EXPIRY_LATE       = 512
SWEEP_BASE        = 64
SWEEP_PER_SESSION = 4
LATE_SLACK        = 64
SETTLE            = 3      # NUM_STA and STA_EN apply from the third cycle after the write
RADIO_SKEW        = 256    # records of two radios may be processed out of handshake order
COPY_AGE          = 16
READ_BASE         = 16     # a query reads its context for this plus one cycle per beat
COUNT_LAG         = 64     # handshake to an INVALID_COUNT or BAR_IGNORED_COUNT step
IRQ_SLACK         = 64
FOREVER           = 1 << 62

RECEIVED, CNT_DELIVERED, CNT_DUPLICATE, CNT_OLD, SKIPPED, CNT_NO_SPACE, CNT_DEFRAG = range(7)
COUNTER_NAME = ["RECEIVED", "DELIVERED", "DUPLICATE", "OLD", "SKIPPED", "NO_SPACE",
                "DEFRAG_ERROR"]
STATUS_COUNTER = {DELIVERED: CNT_DELIVERED, DUPLICATE: CNT_DUPLICATE, OLD: CNT_OLD,
                  NO_SPACE: CNT_NO_SPACE, DEFRAG_ERROR: CNT_DEFRAG}

IRQ_INVALID, IRQ_CMD_DONE, IRQ_NO_SPACE, IRQ_DEFRAG_ERROR = 1, 2, 4, 8
IRQ_BITS = 0xF
IRQ_LIST = (IRQ_INVALID, IRQ_CMD_DONE, IRQ_NO_SPACE, IRQ_DEFRAG_ERROR)

OP_ADD, OP_DEL, OP_STA_DEL = 1, 2, 3


class ModelError(AssertionError):
    """The design disagrees with the specification."""


class RaceError(AssertionError):
    """The test made a case whose outcome the model cannot decide."""


# ============================================================================
# Settings with a settling time
# ============================================================================


class Setting:
    """A value that applies for sure from one cycle and may apply from an earlier one."""

    def __init__(self, value):
        self.changes = [(-FOREVER, -FOREVER, value)]

    def set(self, maybe_from, sure_from, value):
        self.changes.append((maybe_from, sure_from, value))

    @property
    def now(self):
        return self.changes[-1][2]

    def values(self, cycle):
        sure = next(value for _, start, value in reversed(self.changes) if start <= cycle)
        maybe = next(value for start, _, value in reversed(self.changes) if start <= cycle)
        return sure, maybe


# ============================================================================
# State records
# ============================================================================


@dataclass
class Part:
    record: RxRecord
    radio: int
    cycle: int


@dataclass
class Msdu:
    sn: int
    parts: list
    hold_cycle: int
    tentative: bool = False


@dataclass
class Agreement:
    sta: int
    tid: int
    win: int
    start: int
    expect: int
    held: dict = field(default_factory=dict)
    blocks: Counter = field(default_factory=Counter)
    skip_bound: int = -FOREVER
    pages: int = 0


@dataclass
class Context:
    key: tuple
    sn: int
    last_fn: int
    parts: list
    opened: int


@dataclass
class Entry:
    delivery: Delivery
    queue: tuple
    handshake: int
    in_order: bool = False
    optional: bool = False
    following: int = None
    irq: int = 0
    irq_from: int = 0
    released: bool = False
    fragment: bool = False
    # Queued by the processing of a record, its own or, for collected fragments, the
    # fragment that completes or discards their context. Frames released from a hold and
    # contexts discarded by a delete or by the expiry sweep do not leave at once.
    at_once: bool = True


@dataclass
class ScoreContext:
    ws: int
    win: int
    mask: int
    last_use: tuple
    unsure: bool = False
    deferred: object = None


@dataclass
class Expectation:
    """Answers a query may get: (status, ssn, bitmap), or None for any."""
    choices: list
    query_cycle: int


class Board:
    def __init__(self):
        self.contexts = {}
        self.reading = {}
        self.evicted = {}
        self.freed = {}


# ============================================================================
# Model
# ============================================================================


class Model:
    def __init__(self, log, stalled=None, sizes=FULL_SIZES):
        self.log = log
        self.sizes = sizes
        self.stalled = stalled or (lambda first, last: False)
        self.seq = 0
        self.reset(0)

    # ========================================================================
    # Reset and registers
    # ========================================================================

    def reset(self, cycle):
        self.reset_cycle = cycle
        self.now = cycle
        self.init_done = False
        self.agreements = {}
        self.contexts = {}
        self.dup = {}
        self.boards = [Board() for _ in range(N_RADIO)]
        self.queues = {}
        self.expected = {}
        self.held_index = {}
        self.ctx_index = {}
        self.open_group = None
        self.unfinished = {}
        self.last_radio = {}
        self.processed_by = cycle
        self.left = set()
        self.held_slots = 0
        self.collected = 0
        self.pages_upper = 0
        self.recent = deque()
        self.port_cycles = []
        self.port_load = [0]
        self.holding_peak = 0
        self.tentatives = {}
        self.rows = {}
        self.snapshot = None
        self.invalid_events = []
        self.bar_ignored_events = []
        self.irq_events = {bit: [] for bit in IRQ_LIST}
        self.irq_clears = {bit: -FOREVER for bit in IRQ_LIST}
        self.cmd_busy = None
        self.cmd_cycle = None
        self.delivered_count = 0

        self.num_sta = Setting(0)
        self.sta_en = [Setting(0) for _ in range(32)]
        self.tick_div = 480
        self.time_base = None
        self.defrag_timeout = 10000
        self.reo_timeout = [1000] * N_TID
        self.irq_enable = 0
        self.cmd_arg = 0
        self.cnt_sel = 0

    def mark_init_done(self, cycle):
        self.init_done = True
        self.init_cycle = cycle

    def register_reset_values(self):
        values = {regs.VERSION: regs.VERSION_VALUE, regs.STATUS: 0, regs.NUM_STA: 0,
                  regs.TICK_DIV: 480, regs.TIME: 0, regs.DEFRAG_TIMEOUT: 10000,
                  regs.SLOTS_USED: 0, regs.PAGES_USED: 0, regs.SLOTS_PEAK: 0,
                  regs.PAGES_PEAK: 0, regs.INVALID_COUNT: 0, regs.BAR_IGNORED_COUNT: 0,
                  regs.IRQ_STATUS: 0, regs.IRQ_ENABLE: 0, regs.CMD_ARG: 0, regs.CMD: 0,
                  regs.CNT_SEL: 0}
        values.update({regs.REO_TIMEOUT + 4 * tid: 1000 for tid in range(N_TID)})
        values.update({address: 0 for address in regs.CNT_ADDRESSES})
        values.update({regs.STA_EN + 4 * word: 0 for word in range(32)})
        return values

    def apb_write(self, address, value, strb, cycle, pslverr):
        """Check a completed write and apply it; returns a problem or None."""
        expected = self.write_refusal(address, value, strb, cycle)
        if expected is not None and expected != pslverr:
            return (f"write of {value:#x} to {regs.name(address)}"
                    f" {'refused' if pslverr else 'taken'}"
                    f", expected {'refusal' if expected else 'no refusal'}")
        if pslverr:
            return None
        self.apply_write(address, value, cycle)
        return None

    def write_refusal(self, address, value, strb, cycle):
        """True, False, or None where the specification allows both."""
        if not regs.listed(address) or strb != 0xF:
            return True
        if address == regs.NUM_STA:
            return value > 1024
        if address == regs.TICK_DIV:
            return True if value == 0 else (None if value > 0xFFFF else False)
        if address == regs.DEFRAG_TIMEOUT or regs.is_reo(address):
            return value >= 32768
        if address == regs.CNT_SEL:
            if value >> 16 & 0xF > 8:
                return True
            return self.sweep_state(cycle)
        if address == regs.CMD:
            return self.cmd_refusal(value & 3, cycle)
        return False

    def sweep_state(self, cycle):
        """Refusal expected for a write during the sweep, or None near its end."""
        if self.init_done:
            return False
        return None if cycle - self.reset_cycle > 9300 else True

    def cmd_refusal(self, op, cycle):
        sweep = self.sweep_state(cycle)
        if sweep:
            return True
        if op == 0:
            return True
        busy = self.cmd_busy is not None
        if op == OP_ADD:
            session = (self.cmd_arg & 0x3FF, self.cmd_arg >> 12 & 7)
            ending = busy and self.cmd_busy[0] in (OP_DEL, OP_STA_DEL) and \
                self.cmd_busy[1] == session[0]
            if session in self.agreements and not ending:
                return True
        if busy or sweep is None:
            return None
        return False

    def apply_write(self, address, value, cycle):
        if address == regs.NUM_STA:
            self.num_sta.set(cycle, cycle + SETTLE, value)
        elif address == regs.TICK_DIV:
            self.time_base = None
            self.tick_div = value & 0xFFFF
        elif address == regs.DEFRAG_TIMEOUT:
            self.defrag_timeout = value & 0xFFFF
        elif regs.is_reo(address):
            self.reo_timeout[(address - regs.REO_TIMEOUT) // 4] = value & 0xFFFF
        elif address == regs.IRQ_STATUS:
            for bit in self.irq_clears:
                if value & bit:
                    self.irq_clears[bit] = cycle
        elif address == regs.IRQ_ENABLE:
            self.irq_enable = value & IRQ_BITS
        elif address == regs.CMD_ARG:
            self.cmd_arg = value
        elif address == regs.CMD:
            if self.cmd_busy is not None:
                self.command_done(cycle)
            self.command(value & 3, self.cmd_arg, cycle)
        elif address == regs.CNT_SEL:
            self.cnt_sel = value
            self.take_snapshot(value & 0x3FF, value >> 16 & 0xF, cycle)
        elif regs.is_sta_en(address):
            word = (address - regs.STA_EN) // 4
            self.sta_en[word].set(cycle, cycle + SETTLE, value)

    def apb_read(self, address, value, cycle, pslverr):
        """Check a completed read; returns a problem or None."""
        if not regs.listed(address):
            return None if pslverr else f"read of unlisted address {address:#05x} not refused"
        if pslverr:
            return f"read of {address:#05x} refused"
        problem = self.read_problem(address, value, cycle)
        return f"{regs.name(address)} reads {value:#x}: {problem}" if problem else None

    def read_problem(self, address, value, cycle):
        exact = {regs.VERSION: regs.VERSION_VALUE, regs.CMD: 0,
                 regs.NUM_STA: self.num_sta.now, regs.TICK_DIV: self.tick_div,
                 regs.DEFRAG_TIMEOUT: self.defrag_timeout, regs.IRQ_ENABLE: self.irq_enable,
                 regs.CNT_SEL: self.cnt_sel & regs.CNT_SEL_MASK}
        if address in exact:
            return None if value == exact[address] else f"expected {exact[address]:#x}"
        if regs.is_reo(address):
            want = self.reo_timeout[(address - regs.REO_TIMEOUT) // 4]
            return None if value == want else f"expected {want}"
        if regs.is_sta_en(address):
            want = self.sta_en[(address - regs.STA_EN) // 4].now
            return None if value == want else f"expected {want:#x}"
        if address == regs.CMD_ARG:
            want = self.cmd_arg & regs.CMD_ARG_MASK
            return None if value & regs.CMD_ARG_MASK == want else f"fields expected {want:#x}"
        if address == regs.STATUS:
            return self.status_problem(value, cycle)
        if address == regs.TIME:
            return self.time_problem(value, cycle)
        if address == regs.IRQ_STATUS:
            must, may = self.irq_expected(cycle)
            if value & ~IRQ_BITS:
                return "reserved bits set"
            if value & must != must:
                return f"bits {must & ~value:#x} missing"
            if value & ~may:
                return f"bits {value & ~may:#x} unexpected"
            return None
        if address == regs.INVALID_COUNT:
            return self.count_problem(self.invalid_events, value, cycle)
        if address == regs.BAR_IGNORED_COUNT:
            return self.count_problem(self.bar_ignored_events, value, cycle)
        if address == regs.SLOTS_USED:
            low, high = self.slots_range(cycle)
            return None if low <= value <= high else f"expected {low} to {high}"
        if address == regs.PAGES_USED:
            low, high = self.pages_range()
            return None if low <= value <= high else f"expected {low} to {high}"
        if address == regs.SLOTS_PEAK:
            low = self.slots_range(cycle)[0]
            return None if low <= value <= self.sizes.slots else f"expected at least {low}"
        if address == regs.PAGES_PEAK:
            low = self.pages_range()[0]
            return None if low <= value <= self.sizes.pages else f"expected at least {low}"
        if address in regs.CNT_ADDRESSES:
            return self.counter_problem(regs.CNT_ADDRESSES.index(address), value)
        return None

    def status_problem(self, value, cycle):
        if value & ~3:
            return "reserved bits set"
        if self.init_done and not value & 1:
            return "INIT_DONE clear after the sweep"
        if not self.init_done and value & 1:
            self.mark_init_done(cycle)
        if value & 2:
            if self.cmd_busy is None:
                return "CMD_BUSY set with no command written"
        elif self.cmd_busy is not None:
            self.command_done(cycle)
        return None

    def time_problem(self, value, cycle):
        """TIME against the last read, at the rate of TICK_DIV."""
        previous = self.time_base
        self.time_base = (cycle, value)
        if previous is None:
            return None
        elapsed = cycle - previous[0]
        low = elapsed // self.tick_div - 1
        high = -(-elapsed // self.tick_div) + 1
        step = (value - previous[1]) % TIME_MOD
        if max(low, 0) <= step <= high:
            return None
        return f"{step} ticks in {elapsed} cycles at TICK_DIV {self.tick_div}"

    def count_problem(self, events, value, cycle):
        low = sum(1 for when in events if when <= cycle - COUNT_LAG)
        high = sum(1 for when in events if when <= cycle)
        span = (value - low) % CNT_MOD
        return None if span <= high - low else f"expected {low} to {high}"

    # ========================================================================
    # Interrupt status
    # ========================================================================

    def irq_event(self, bit, first, last):
        self.irq_events[bit].append((first, last))

    def irq_expected(self, cycle):
        must = may = 0
        for bit, events in self.irq_events.items():
            cleared = self.irq_clears[bit]
            for first, last in events:
                if first > cleared and last <= cycle - IRQ_SLACK:
                    must |= bit
                if last >= cleared - IRQ_SLACK and first <= cycle:
                    may |= bit
        return must, may

    # ========================================================================
    # Counters
    # ========================================================================

    def count(self, row, index, cycle, amount=1, most=None):
        most = amount if most is None else most
        if most:
            self.rows.setdefault(row, [[] for _ in COUNTER_NAME])[index].append(
                (cycle, amount, most))

    def take_snapshot(self, sta, tidx, cycle):
        events = self.rows.get((sta, tidx), [[] for _ in COUNTER_NAME])
        self.snapshot = ((sta, tidx), [
            (sum(low for when, low, _ in column if when <= cycle - COPY_AGE) % CNT_MOD,
             sum(high for when, _, high in column if when <= cycle) % CNT_MOD)
            for column in events])

    def counter_problem(self, index, value):
        if self.snapshot is None:
            return None if value == 0 else "expected 0 before any copy"
        row, ranges = self.snapshot
        low, high = ranges[index]
        span = (value - low) % CNT_MOD
        if span <= (high - low) % CNT_MOD:
            return None
        return f"{COUNTER_NAME[index]} of station {row[0]} TIDX {row[1]} expected {low}" + \
            (f" to {high}" if high != low else "")

    def counters(self, sta, tidx, cycle=FOREVER):
        """Lowest value of each counter of a row."""
        events = self.rows.get((sta, tidx), [[] for _ in COUNTER_NAME])
        return [sum(low for when, low, _ in column if when <= cycle) % CNT_MOD
                for column in events]

    # ========================================================================
    # Space
    # ========================================================================

    def slots_range(self, cycle):
        while self.recent and self.recent[0] < cycle - SLOT_LAG:
            self.recent.popleft()
        low = self.held_slots + self.collected
        return low, low + len(self.expected) + len(self.recent) + len(self.tentatives)

    def pages_range(self):
        low = 0
        for agr in self.agreements.values():
            low += cover_count(agr)
        return low, self.pages_upper

    def free_counts(self, cycle):
        """Fewest slots and pages that can be free."""
        return (self.sizes.slots - self.slots_range(cycle)[1],
                self.sizes.pages - self.pages_upper - len(self.tentatives))

    def reservation(self, cycle):
        """True when the reservation must be given, None when it may be refused."""
        slots_free, pages_free = self.free_counts(cycle)
        if slots_free >= RESERVE_MAX + 1 and pages_free >= RESERVE_MAX:
            return True
        return None

    def update_pages(self, agr):
        before = agr.pages
        agr.pages = min(len(agr.held), len(agr.blocks) + 1) if agr.held else 0
        self.pages_upper += agr.pages - before
        holding = sum(1 for other in self.agreements.values() if other.held)
        self.holding_peak = max(self.holding_peak, holding)

    # ========================================================================
    # Commands
    # ========================================================================

    def command(self, op, arg, cycle):
        self.now = cycle
        sta, tid, code, ssn = arg & 0x3FF, arg >> 12 & 7, arg >> 16 & 3, arg >> 20 & 0xFFF
        self.cmd_busy = (op, sta, tid)
        self.cmd_cycle = cycle
        self.seq += 1
        if op == OP_ADD:
            self.agreements[(sta, tid)] = Agreement(sta, tid, WIN_SIZE[code], ssn, ssn)
        elif op == OP_DEL:
            agr = self.agreements.get((sta, tid))
            # A timeout that fired first gives the same descriptors
            if agr:
                self.end_agreement(agr, DELIVERED, cycle)
        elif op == OP_STA_DEL:
            word = sta // 32
            enabled = self.sta_en[word].now & ~(1 << sta % 32)
            self.sta_en[word].set(cycle + 1, cycle + 1, enabled)
            for tid in range(N_TID):
                agr = self.agreements.get((sta, tid))
                if agr:
                    self.check_timeout_race(agr, cycle)
                    self.end_agreement(agr, FLUSHED, cycle)
            for key in [key for key in self.contexts if key[0] == sta]:
                ctx = self.contexts[key]
                if self.expiry_state(ctx, cycle) == "expired":
                    self.discard(ctx, DEFRAG_ERROR, cycle, expired=True, at_once=False)
                else:
                    self.discard(ctx, FLUSHED, cycle, at_once=False)
            for key in [key for key in self.dup if key[0] == sta]:
                del self.dup[key]

    def command_done(self, cycle):
        if self.cmd_busy is None:
            return
        self.irq_event(IRQ_CMD_DONE, self.cmd_cycle, cycle)
        self.cmd_busy = None
        for board in self.boards:
            board.freed.clear()

    def end_agreement(self, agr, status, cycle):
        if any(msdu.tentative for msdu in agr.held.values()):
            raise RaceError(f"delete of session {agr.sta}/{agr.tid} with an undecided"
                            f" reservation")
        for sn in sorted(agr.held, key=lambda sn: sn_dist(sn, agr.start)):
            self.release(agr, agr.held[sn], status)
        self.update_pages(agr)
        del self.agreements[(agr.sta, agr.tid)]
        for board in self.boards:
            ctx = board.contexts.pop((agr.sta, agr.tid), None)
            if ctx is not None:
                board.freed[(agr.sta, agr.tid)] = ctx

    # ========================================================================
    # Records
    # ========================================================================

    def record(self, radio, word, cycle):
        rec = RxRecord.unpack(word)
        self.now = cycle
        if rec.kind != BAR:
            if rec.addr in self.unfinished:
                raise RaceError(f"buffer address {rec.addr:#x} reused while in the engine")
            self.unfinished[rec.addr] = (rec, radio, cycle)
        if not self.valid(rec, cycle):
            self.invalid_events.append(cycle)
            if rec.kind != BAR:
                self.emit(Delivery.of(rec, radio, INVALID), None, cycle)
            else:
                self.irq_event(IRQ_INVALID, cycle, cycle + COUNT_LAG)
            return
        self.check_radio_skew(radio, rec, cycle)
        if rec.kind == BAR:
            self.bar(radio, rec, cycle)
        else:
            self.mpdu(radio, rec, cycle)

    def check_radio_skew(self, radio, rec, cycle):
        session = (rec.sta, rec.tid if rec.kind == BAR else rec.tidx)
        last = self.last_radio.get(session)
        self.last_radio[session] = (radio, cycle)
        if last is None or last[0] == radio or last[1] < self.processed_by:
            return
        if cycle - last[1] < RADIO_SKEW or self.stalled(last[1], cycle):
            raise RaceError(f"records of session {session} on radios {last[0]} and {radio} at"
                            f" cycles {last[1]} and {cycle}, whose order is free")

    def valid(self, rec, cycle):
        if rec.kind > BAR:
            return False
        if rec.kind == MPDU and not 0 < rec.length <= LEN_MAX:
            return False
        if rec.kind == MPDU and rec.qos and rec.mgmt:
            return False
        sure_num, maybe_num = self.num_sta.values(cycle)
        sure_en, maybe_en = self.sta_en[rec.sta // 32].values(cycle)
        bit = 1 << rec.sta % 32
        sure = rec.sta < sure_num and bool(sure_en & bit)
        maybe = rec.sta < maybe_num and bool(maybe_en & bit)
        if sure != maybe:
            raise RaceError(f"record of station {rec.sta} at cycle {cycle} races a write of"
                            f" NUM_STA or STA_EN")
        return sure

    def bar(self, radio, rec, cycle):
        agr = self.agreements.get((rec.sta, rec.tid))
        if agr is None:
            self.bar_ignored_events.append(cycle)
            return
        self.check_tentative(agr)
        self.score(radio, agr, rec.sn, True, cycle, True)
        if 0 < sn_dist(rec.sn, agr.start) < HALF:
            self.release_before(agr, rec.sn)
            self.release_run(agr)
            self.update_pages(agr)

    def mpdu(self, radio, rec, cycle):
        row = (rec.sta, rec.tidx)
        self.count(row, RECEIVED, cycle)
        agr = self.agreements.get((rec.sta, rec.tid)) if rec.qos else None
        part = Part(rec, radio, cycle)
        if agr is not None:
            self.check_tentative(agr)
            self.check_timeout_race(agr, cycle, None if rec.fragment else rec.sn)
        granted = self.reservation(cycle) if agr is not None or rec.fragment else True

        if rec.fragment:
            self.fragment(part, agr, granted, cycle)
            return
        if agr is None:
            entry = self.dup.get(row)
            if rec.retry and entry == (rec.sn, rec.fn):
                self.emit(Delivery.of(rec, radio, DUPLICATE), row, cycle, self.quiet(row))
            else:
                self.dup[row] = (rec.sn, rec.fn)
                self.emit(Delivery.of(rec, radio, DELIVERED), row, cycle, self.quiet(row))
            return

        outcome = self.window(agr, Msdu(rec.sn, [part], cycle), granted, cycle)
        if granted:
            self.score(radio, agr, rec.sn, False, cycle, True)
        elif outcome == "tentative":
            self.score(radio, agr, rec.sn, False, cycle, None, defer_for=rec.addr)
        else:
            # Given or not, the outcome looks the same, so the scoreboard stays unknown
            ctx = self.boards[radio].contexts.get((agr.sta, agr.tid))
            if ctx is None:
                raise RaceError(f"undecided reservation of a frame of session"
                                f" {agr.sta}/{agr.tid} without a scoreboard context")
            ctx.unsure = True

    def quiet(self, row):
        """No release of the session queued, which section 12 asks of an in-order frame."""
        return not any(self.expected[addr].released for addr in self.queues.get(row, ()))

    # ========================================================================
    # Window
    # ========================================================================

    def window(self, agr, msdu, granted, cycle):
        n = msdu.sn
        d = sn_dist(n, agr.start)
        if d >= HALF:
            self.emit_msdu(msdu, OLD, 0, cycle)
            return "old"
        if d >= agr.win:
            self.release_before(agr, sn_add(n, 1 - agr.win))
            self.release_run(agr)
            d = sn_dist(n, agr.start)
        if d == 0:
            skip = sn_dist(n, agr.expect)
            agr.expect = sn_add(n, 1)
            quiet = self.quiet((agr.sta, agr.tid)) and len(msdu.parts) == 1
            self.emit_msdu(msdu, DELIVERED, skip, cycle, quiet)
            agr.start = sn_add(n, 1)
            self.release_run(agr)
            self.update_pages(agr)
            return "delivered"
        if n in agr.held:
            self.emit_msdu(msdu, DUPLICATE, 0, cycle)
            self.update_pages(agr)
            return "duplicate"
        if granted is None:
            if len(msdu.parts) > 1:
                raise RaceError("undecided reservation of a complete MSDU")
            msdu.tentative = True
            rec = msdu.parts[0].record
            self.tentatives[rec.addr] = (agr, msdu, cycle)
            self.emit(Delivery.of(rec, msdu.parts[0].radio, NO_SPACE), (agr.sta, agr.tid),
                      cycle, optional=True)
        self.hold(agr, msdu)
        return "tentative" if granted is None else "held"

    def hold(self, agr, msdu):
        agr.held[msdu.sn] = msdu
        agr.blocks[msdu.sn // PAGE_SNS] += 1
        for part in msdu.parts:
            self.held_index[part.record.addr] = (agr.sta, agr.tid)
        self.held_slots += len(msdu.parts)
        self.update_pages(agr)

    def unhold(self, agr, msdu):
        del agr.held[msdu.sn]
        block = msdu.sn // PAGE_SNS
        agr.blocks[block] -= 1
        if not agr.blocks[block]:
            del agr.blocks[block]
        for part in msdu.parts:
            del self.held_index[part.record.addr]
        self.held_slots -= len(msdu.parts)

    def release(self, agr, msdu, status):
        if msdu.tentative:
            raise RaceError(f"release of session {agr.sta}/{agr.tid} over an undecided"
                            f" reservation")
        self.unhold(agr, msdu)
        skip = sn_dist(msdu.sn, agr.expect)
        agr.expect = sn_add(msdu.sn, 1)
        self.emit_msdu(msdu, status, skip, msdu.hold_cycle, released=True)

    def release_before(self, agr, target):
        limit = sn_dist(target, agr.start)
        for sn in sorted((sn for sn in agr.held if sn_dist(sn, agr.start) < limit),
                         key=lambda sn: sn_dist(sn, agr.start)):
            self.release(agr, agr.held[sn], DELIVERED)
        agr.start = target

    def release_run(self, agr):
        while agr.start in agr.held:
            self.release(agr, agr.held[agr.start], DELIVERED)
            agr.start = sn_add(agr.start, 1)

    # ========================================================================
    # Reorder timeout
    # ========================================================================

    def timeout_window(self, agr):
        reo = self.reo_timeout[agr.tid]
        if not reo or not agr.held:
            return None
        sn = min(agr.held, key=lambda sn: sn_dist(sn, agr.start))
        frame = agr.held[sn]
        div = self.tick_div
        spread = SWEEP_BASE + SWEEP_PER_SESSION * self.holding_peak
        earliest = frame.hold_cycle + (reo - 1) * div + 1
        latest = max(frame.hold_cycle + (reo + 1) * div, agr.skip_bound + div) + spread
        return frame, earliest, latest

    def check_timeout_race(self, agr, cycle, sn=None):
        """Apply the timeouts that must have fired before a request at this cycle."""
        while True:
            window = self.timeout_window(agr)
            if window is None:
                return
            frame, earliest, latest = window
            if cycle < earliest - PIPE:
                return
            if cycle > latest and not self.stalled(earliest, cycle):
                self.fire_timeout(agr, cycle)
                continue
            if sn is not None and self.after_held(agr, sn):
                return
            raise RaceError(f"request for session {agr.sta}/{agr.tid} at cycle {cycle} races"
                            f" the reorder timeout of sn {frame.sn} (cycles {earliest} to"
                            f" {latest})")

    def after_held(self, agr, sn):
        """A frame past every held frame leaves DELIVERED in the same order whether the due
        timeouts fire before it or after it, so it is taken as held."""
        d = sn_dist(sn, agr.start)
        return 0 < d < agr.win and all(sn_dist(held, agr.start) < d for held in agr.held)

    def fire_timeout(self, agr, cycle):
        frame = min(agr.held.values(), key=lambda msdu: sn_dist(msdu.sn, agr.start))
        if frame.tentative:
            raise RaceError("reorder timeout over an undecided reservation")
        agr.start = frame.sn
        self.release_run(agr)
        agr.skip_bound = cycle
        self.update_pages(agr)

    def reveal_timeout(self, agr, addr, cycle):
        while addr in self.held_index:
            window = self.timeout_window(agr)
            if window is None:
                raise ModelError(f"held frame {addr:#x} of session {agr.sta}/{agr.tid} left"
                                 f" with no reorder timeout running")
            frame, earliest, latest = window
            if cycle < earliest:
                raise ModelError(f"reorder timeout of session {agr.sta}/{agr.tid} sn"
                                 f" {frame.sn} fired by cycle {cycle}, earliest {earliest}")
            self.check_timeout_late(agr, frame, latest, cycle)
            self.fire_timeout(agr, cycle)

    def check_timeout_late(self, agr, frame, latest, cycle):
        """Hook for a lateness check of a timeout seen at the port; none here."""

    # ========================================================================
    # Fragments
    # ========================================================================

    def expiry_window(self, ctx):
        timeout = self.defrag_timeout
        if not timeout:
            return None
        div = self.tick_div
        earliest = ctx.opened + (timeout - 1) * div + 1
        sure = ctx.opened + (timeout + 1) * div
        return earliest, sure, sure + EXPIRY_LATE

    def expiry_state(self, ctx, cycle, arrival=False):
        """alive, expired or a race, for a request of the key at this cycle."""
        window = self.expiry_window(ctx)
        if window is None:
            return "alive"
        earliest, sure, latest = window
        if cycle < earliest - PIPE:
            return "alive"
        if cycle > (sure + PIPE if arrival else latest):
            return "expired"
        raise RaceError(f"request at cycle {cycle} races the expiry of the fragments of"
                        f" station {ctx.key[0]} TIDX {ctx.key[1]} (cycles {earliest} to"
                        f" {latest})")

    def fragment(self, part, agr, granted, cycle):
        rec = part.record
        key = (rec.sta, rec.tidx)
        if agr is None:
            entry = self.dup.get(key)
            if rec.retry and entry == (rec.sn, rec.fn):
                self.emit(Delivery.of(rec, part.radio, DUPLICATE), key, cycle)
                return
            self.dup[key] = (rec.sn, rec.fn)
        if granted is None:
            raise RaceError(f"fragment at cycle {cycle} with an undecided reservation")

        ctx = self.contexts.get(key)
        # Section 7 has this arrival discard the context, so its fragments leave at once
        if ctx is not None and self.expiry_state(ctx, cycle, arrival=True) == "expired":
            self.discard(ctx, DEFRAG_ERROR, cycle, expired=True)
            ctx = None

        # Repeated last fragment, fragment 0 included, leaves in free order
        if ctx is not None and rec.retry and rec.sn == ctx.sn and rec.fn == ctx.last_fn:
            self.emit(Delivery.of(rec, part.radio, DUPLICATE), None, cycle)
            return

        if rec.fn == 0:
            if ctx is not None:
                self.discard(ctx, DEFRAG_ERROR, cycle)
            elif len(self.contexts) >= self.sizes.defrag_contexts:
                for other in list(self.contexts.values()):
                    if self.expiry_state(other, cycle) == "expired":
                        self.discard(other, DEFRAG_ERROR, cycle, expired=True, at_once=False)
            if len(self.contexts) >= self.sizes.defrag_contexts:
                self.discard_alone(part, cycle)
                return
            self.contexts[key] = Context(key, rec.sn, 0, [part], cycle)
            self.ctx_index[rec.addr] = key
            self.collected += 1
            return

        if ctx is None:
            self.discard_alone(part, cycle)
            return
        if rec.sn == ctx.sn and rec.fn == ctx.last_fn + 1:
            ctx.parts.append(part)
            ctx.last_fn = rec.fn
            self.ctx_index[rec.addr] = key
            self.collected += 1
            if not rec.more:
                self.close_context(ctx)
                msdu = Msdu(rec.sn, ctx.parts, cycle)
                if agr is None:
                    self.emit_msdu(msdu, DELIVERED, 0, cycle)
                else:
                    self.window(agr, msdu, True, cycle)
            return
        self.discard(ctx, DEFRAG_ERROR, cycle)
        self.discard_alone(part, cycle)

    def close_context(self, ctx):
        del self.contexts[ctx.key]
        for part in ctx.parts:
            del self.ctx_index[part.record.addr]
        self.collected -= len(ctx.parts)

    def discard(self, ctx, status, cycle, expired=False, at_once=True):
        self.close_context(ctx)
        msdu = Msdu(ctx.sn, ctx.parts, cycle)
        since = self.expiry_window(ctx)[0] if expired else cycle
        self.emit_msdu(msdu, status, 0, cycle, queue=False, irq_from=since, at_once=at_once)

    def discard_alone(self, part, cycle):
        self.emit(Delivery.of(part.record, part.radio, DEFRAG_ERROR), None, cycle)

    def reveal_expiry(self, key, cycle):
        ctx = self.contexts[key]
        window = self.expiry_window(ctx)
        if window is None or cycle < window[0]:
            raise ModelError(f"fragments of station {key[0]} TIDX {key[1]} discarded by"
                             f" cycle {cycle} before their context expired")
        self.discard(ctx, DEFRAG_ERROR, cycle, expired=True, at_once=False)

    # ========================================================================
    # Undecided reservations
    # ========================================================================

    def check_tentative(self, agr):
        if any(msdu.tentative for msdu in agr.held.values()):
            raise RaceError(f"request for session {agr.sta}/{agr.tid} while a reservation of"
                            f" the session is undecided")

    def settle(self, cycle):
        """Reservations still undecided after a while were given."""
        wait = TENTATIVE_CYCLES + len(self.expected)
        for addr, (agr, msdu, when) in list(self.tentatives.items()):
            if cycle - when > wait and not self.stalled(when, cycle):
                self.grant(addr)

    def grant(self, addr):
        agr, msdu, _ = self.tentatives.pop(addr)
        msdu.tentative = False
        entry = self.expected.pop(addr)
        self.queues[entry.queue].remove(addr)
        self.apply_deferred(addr, True)

    def refuse(self, addr):
        agr, msdu, _ = self.tentatives.pop(addr)
        self.unhold(agr, msdu)
        self.update_pages(agr)
        self.apply_deferred(addr, False)

    def apply_deferred(self, addr, granted):
        for board in self.boards:
            for ctx in board.contexts.values():
                if ctx.deferred and ctx.deferred[0] == addr:
                    _, update, use = ctx.deferred
                    ctx.deferred = None
                    if granted:
                        update(ctx)
                        ctx.last_use = max(ctx.last_use, use)

    # ========================================================================
    # Scoreboards
    # ========================================================================

    def score(self, radio, agr, n, is_bar, cycle, certain, defer_for=None):
        board = self.boards[radio]
        session = (agr.sta, agr.tid)
        self.seq += 1
        use = (cycle, self.seq)
        ctx = board.contexts.get(session)

        def update(target):
            d = sn_dist(n, target.ws)
            if is_bar:
                if 0 < d < HALF:
                    target.mask >>= d
                    target.ws = n
            elif d < target.win:
                target.mask |= 1 << d
            elif d < HALF:
                shift = d - target.win + 1
                target.mask = (target.mask >> shift) | 1 << (target.win - 1)
                target.ws = sn_add(n, 1 - target.win)

        if ctx is None:
            if not certain:
                raise RaceError(f"undecided reservation of a frame of session"
                                f" {agr.sta}/{agr.tid} without a scoreboard context")
            if len(board.contexts) >= self.sizes.sb_contexts:
                victim = self.victim(board, radio, cycle)
                del board.contexts[victim]
                board.evicted[victim] = cycle
            if is_bar:
                board.contexts[session] = ScoreContext(n, agr.win, 0, use)
            else:
                board.contexts[session] = ScoreContext(sn_add(n, 1 - agr.win), agr.win,
                                                       1 << (agr.win - 1), use)
            return
        if ctx.deferred:
            raise RaceError(f"scoreboard update of session {agr.sta}/{agr.tid} behind an"
                            f" undecided reservation")
        if certain:
            update(ctx)
            ctx.last_use = use
        else:
            ctx.deferred = (defer_for, update, use)

    def victim(self, board, radio, cycle):
        """Least recently used context, which must not be one that a query may be reading."""
        for key in list(board.reading):
            board.reading[key] = [span for span in board.reading[key] if span[1] >= cycle]
            if not board.reading[key]:
                del board.reading[key]
        lru = min((ctx.last_use, key) for key, ctx in board.contexts.items())[1]
        if lru in board.reading:
            raise RaceError(f"radio {radio} replaces the context of session {lru} at cycle"
                            f" {cycle}, while a query may still be reading it")
        return lru

    def query(self, radio, sta, tid, size, cycle):
        board = self.boards[radio]
        session = (sta, tid)
        self.seq += 1
        if board.evicted.get(session) == cycle:
            raise RaceError(f"radio {radio} replaced the context of session {session} in the"
                            f" cycle of its query")
        ctx = board.contexts.get(session)
        choices = []

        def answer(target):
            width = min(target.win, WIN_SIZE[size])
            return (ANS_OK, target.ws, target.mask & ((1 << width) - 1))

        if ctx is None:
            choices.append((ANS_NO_CONTEXT, 0, 0))
            if session in board.freed:
                choices.append(answer(board.freed[session]))
        else:
            ctx.last_use = (cycle, self.seq)
            if ctx.unsure:
                return Expectation(None, cycle)
            choices.append(answer(ctx))
            if ctx.deferred:
                shadow = ScoreContext(ctx.ws, ctx.win, ctx.mask, ctx.last_use)
                ctx.deferred[1](shadow)
                choices.append(answer(shadow))
            if self.cmd_busy and self.cmd_busy[0] == OP_STA_DEL and self.cmd_busy[1] == sta:
                choices.append((ANS_NO_CONTEXT, 0, 0))
        if ctx is not None:
            board.reading.setdefault(session, []).append(
                (cycle, cycle + READ_BASE + answer_beats(size)))
        return Expectation(choices, cycle)

    # ========================================================================
    # Expected descriptors
    # ========================================================================

    def emit(self, delivery, queue, cycle, in_order=False, optional=False, irq_from=None,
             released=False, at_once=True):
        fragment = delivery.status != INVALID and bool(delivery.more or delivery.fn)
        entry = Entry(delivery, queue, cycle, in_order, optional, released=released,
                      fragment=fragment, at_once=at_once and not released)
        bit = {NO_SPACE: IRQ_NO_SPACE, DEFRAG_ERROR: IRQ_DEFRAG_ERROR,
               INVALID: IRQ_INVALID}.get(delivery.status, 0)
        if bit:
            entry.irq = bit
            entry.irq_from = cycle if irq_from is None else irq_from
            self.irq_event(bit, entry.irq_from, FOREVER)
        self.expected[delivery.addr] = entry
        if queue is not None:
            self.queues.setdefault(queue, deque()).append(delivery.addr)
        return entry

    def emit_msdu(self, msdu, status, skip, cycle, in_order=False, queue=True, irq_from=None,
                  released=False, at_once=True):
        entries = []
        count = len(msdu.parts)
        for index, part in enumerate(msdu.parts):
            delivery = Delivery.of(part.record, part.radio, status, first=int(index == 0),
                                   last=int(index == count - 1), skip=skip if index == 0 else 0)
            row = (part.record.sta, part.record.tidx)
            entries.append(self.emit(delivery, row if queue else None, cycle, in_order,
                                     irq_from=irq_from, released=released, at_once=at_once))
        for before, after in zip(entries, entries[1:]):
            before.following = after.delivery.addr

    def delivered(self, word, last, cycle):
        """Check one delivery beat; returns the matched entry."""
        self.now = cycle
        seen = Delivery.unpack(word)
        addr = seen.addr
        if self.open_group is not None and addr != self.open_group:
            raise ModelError(f"descriptor {seen} breaks an MSDU, expected {self.open_group:#x}"
                             f" next")
        if addr not in self.expected:
            if addr in self.held_index and seen.status == NO_SPACE:
                slots, pages = self.free_counts(cycle)
                raise ModelError(f"{seen} refused with at least {slots} slots and {pages} pages"
                                 f" free")
            if addr in self.held_index:
                self.reveal_timeout(self.agreements[self.held_index[addr]], addr, cycle)
            elif addr in self.ctx_index:
                self.reveal_expiry(self.ctx_index[addr], cycle)
            elif addr in self.tentatives:
                pass
            else:
                raise ModelError(f"unexpected descriptor at cycle {cycle}: {seen}" +
                                 (" (repeated)" if addr in self.left else ""))
        entry = self.expected[addr]

        if entry.queue is not None:
            queue = self.queues[entry.queue]
            while queue[0] != addr:
                head = self.expected[queue[0]]
                if not head.optional:
                    raise ModelError(f"descriptor {seen} left ahead of {head.delivery} of the"
                                     f" same session")
                self.grant(queue[0])
            queue.popleft()
            if not queue:
                del self.queues[entry.queue]
        if entry.optional:
            self.refuse(addr)
        del self.expected[addr]

        problems = seen.differences(entry.delivery)
        if last != seen.last:
            problems.append(f"tlast {last} with LAST {seen.last}")
        if problems:
            raise ModelError(f"descriptor at cycle {cycle}: {', '.join(problems)}; expected"
                             f" {entry.delivery}")
        self.open_group = entry.following

        self.unfinished.pop(addr, None)
        self.left.add(addr)
        self.recent.append(cycle)
        self.port_cycles.append(cycle)
        self.port_load.append(self.port_load[-1] + (FRAGMENT_CYCLES if entry.fragment else 1))
        self.delivered_count += 1
        row = (seen.sta, seen.tidx)
        if seen.status in STATUS_COUNTER:
            self.count(row, STATUS_COUNTER[seen.status], cycle)
        self.count(row, SKIPPED, cycle, seen.skip)
        if entry.irq:
            self.irq_event(entry.irq, entry.irq_from, cycle)
        return entry

    # ========================================================================
    # Checks over time
    # ========================================================================

    def port_since(self, cycle):
        """Delivery cycles taken by the descriptors that left after this cycle."""
        return self.port_load[-1] - self.port_load[bisect_right(self.port_cycles, cycle)]

    def late(self, cycle):
        """Timeouts and expiries overdue at this cycle, while the host takes every beat.

        The frames of a skip made at its latest time queue behind every descriptor due
        then. Those still due are counted, and so are those that have left since, because
        they include releases by other timeouts, which the model does not predict and so
        never holds as due. The bound holds only while the host takes every beat from the
        handshake on, because a stalled port can delay the processing of the frame itself,
        and with it the time at which it is held. An expiry is held to the stricter count
        of the descriptors still due alone."""
        problems = []
        slack = LATE_SLACK + len(self.expected)
        for agr in self.agreements.values():
            window = self.timeout_window(agr)
            if (window and cycle > window[2] + slack + self.port_since(window[2])
                    and not self.stalled(window[0].hold_cycle, cycle)):
                problems.append(f"reorder timeout of session {agr.sta}/{agr.tid} sn"
                                f" {window[0].sn} not seen by cycle {cycle}, due by {window[2]}")
        for ctx in self.contexts.values():
            window = self.expiry_window(ctx)
            if window and cycle > window[2] + slack and not self.stalled(window[0], cycle):
                problems.append(f"fragments of station {ctx.key[0]} TIDX {ctx.key[1]} not"
                                f" expired by cycle {cycle}, due by {window[2]}")
        return problems

    def barrier(self, cycle):
        """Every record handed over before this cycle has been processed."""
        self.processed_by = cycle

    def idle(self):
        return not (self.expected or self.held_index or self.ctx_index or self.tentatives)

    def summary(self):
        return (f"{len(self.expected)} descriptors due, {len(self.held_index)} held,"
                f" {len(self.ctx_index)} collected, {len(self.tentatives)} undecided,"
                f" {self.delivered_count} delivered, {len(self.agreements)} agreements")

    def holding(self):
        return {key: sorted(agr.held) for key, agr in self.agreements.items() if agr.held}


def cover_count(agr):
    """Fewest pages of 64 sequence numbers that cover the held frames."""
    count = 0
    end = None
    for sn in sorted(sn_dist(sn, agr.start) for sn in agr.held):
        if end is None or sn >= end:
            count += 1
            end = sn + PAGE_SNS
    return count
