# ============================================================================
# test_rx_small.py  Random top-level traffic at reduced sizes
# ============================================================================

from array import array
from bisect import bisect_right
from collections import Counter
from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge, First

from rx_model.model import (LATE_SLACK, OP_STA_DEL, READ_BASE, RECEIVED, TENTATIVE_CYCLES, Entry,
                            Expectation, Model, ModelError, Msdu, Part)
from rx_model.records import (ANS_NO_CONTEXT, ANS_OK, DEFRAG_ERROR, DELIVERED, DUPLICATE,
                              FLUSHED, HALF, INVALID, LEN_MAX, MPDU, N_RADIO, NO_SPACE, NON_QOS,
                              RESERVE_MAX, STATUS_NAME, WIN_SIZE, Delivery, RxRecord, Sizes,
                              answer_beats, sn_add, sn_dist)
from rx_tb import regs
from rx_tb.env import SETTINGS, RxEnv

# ============================================================================
# Settings
# ============================================================================

TICK_DIV        = 32
REO_TICKS       = (50, 62)     # per TID, and TID 7 has the timeout off
DEFRAG_TICKS    = 52
BURST_CYCLES    = 1300         # records stop this long after the burst starts
STALL_END       = 1000         # a full host stall ends by then
SETTLE_LIMIT    = 12000
QUIET_CYCLES    = 300
INPUT_LIMIT     = 600          # cycles an offered record may wait
IDLE_LIMIT      = 128          # while the port idles this long with the host ready

# The pool of defragmentation contexts is shared and the order between radios
# is free, so only one radio opens contexts. The others send fragments whose
# first one was lost, which are discarded whatever the pool holds.
FRAGMENT_RADIO  = 0

NUM_STA         = 28
STATIONS        = range(1, 26)
DISABLED_STA    = 26           # below NUM_STA, never enabled
FAR_STA         = 30           # not below NUM_STA

# Scoreboard state sets
MERGE_AT        = 24
STATE_LIMIT     = 4096

# Records whose reservation decides nothing at the ports
MAYBE = "maybe"

# A reservation leaves this many slots free
SPARE_SLOTS = 1

RECORD_STEP, DELIVERY_STEP, QUERY_STEP, WRITE_STEP, READ_STEP, BARRIER_STEP, MARK_STEP = range(7)
RANK = {DELIVERY_STEP: 0, RECORD_STEP: 2, QUERY_STEP: 3, READ_STEP: 4, BARRIER_STEP: 5,
        MARK_STEP: 6}


def read_sizes():
    """Sizes from the plusargs that the test list sets next to the defines."""
    names = {"rx_n_slot": "slots", "rx_n_page": "pages", "rx_n_sctx": "sb_contexts",
             "rx_n_fctx": "defrag_contexts"}
    missing = [name for name in names if name not in cocotb.plusargs]
    if missing:
        raise AssertionError(f"sizes not given: +{', +'.join(missing)}")
    return Sizes(**{field: int(cocotb.plusargs[name]) for name, field in names.items()})


def free_order(seen):
    """Descriptors whose order the specification leaves free against their session."""
    if seen.status in (INVALID, DEFRAG_ERROR):
        return True
    return seen.status in (DUPLICATE, FLUSHED) and bool(seen.fn or seen.more)


# ============================================================================
# Host idle cycles
# ============================================================================


class HostIdle:
    """Cycles in which the host held the delivery port off, or was ready with nothing to take.

    The counts change only when dlv_tready or dlv_tvalid does, so they are kept at
    those changes rather than sampled in every cycle.
    """

    def __init__(self, dut):
        self.dut = dut
        self.cycles = array("q")
        self.idle = array("q")
        self.off = array("q")
        self.states = array("b")

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            cycle = int(dut.cycle.value)
            idle, off = self.totals(cycle)
            ready, valid = int(dut.dlv_tready.value), int(dut.dlv_tvalid.value)
            self.cycles.append(cycle)
            self.idle.append(idle)
            self.off.append(off)
            self.states.append(0 if not ready else 1 if not valid else 2)
            await First(dut.dlv_tready.value_change, dut.dlv_tvalid.value_change)

    def totals(self, cycle):
        """Idle and held-off cycles before this one."""
        index = bisect_right(self.cycles, cycle) - 1
        if index < 0:
            return 0, 0
        span = cycle - self.cycles[index]
        state = self.states[index]
        return (self.idle[index] + (span if state == 1 else 0),
                self.off[index] + (span if state == 0 else 0))

    def between(self, cycle):
        now = self.totals(int(self.dut.cycle.value))
        then = self.totals(cycle)
        return now[0] - then[0], now[1] - then[1]

    def since(self, cycle):
        """Cycles from this one on with the host ready and the delivery port idle."""
        return self.between(cycle)[0]

    def held_off(self, cycle):
        """Cycles from this one on with the host holding the delivery port off."""
        return self.between(cycle)[1]


# ============================================================================
# Scoreboard of one radio as a set of states
# ============================================================================
# A state is (contexts, freed). Contexts are in order of last use, oldest
# first, each (session, ws, win, ones, unknown), where bit k stands for ws + k
# and unknown marks the bits that an unseen reservation may have set.


def context_step(ctx, n, is_bar):
    session, ws, win, ones, unknown = ctx
    d = sn_dist(n, ws)
    if is_bar:
        if 0 < d < HALF:
            return (session, n, win, ones >> d, unknown >> d)
        return ctx
    if d < win:
        bit = 1 << d
        return (session, ws, win, ones | bit, unknown & ~bit)
    if d < HALF:
        shift = d - win + 1
        top = 1 << (win - 1)
        return (session, sn_add(n, 1 - win), win, (ones >> shift) | top, (unknown >> shift) & ~top)
    return ctx


def context_answer(ctx, status, ssn, bitmap, size_bits):
    """The context refined by an answer that it allows, or None."""
    session, ws, win, ones, unknown = ctx
    if status != ANS_OK or ssn != ws:
        return None
    mask = (1 << min(win, size_bits)) - 1
    if bitmap & ~mask or (bitmap ^ ones) & mask & ~unknown:
        return None
    learned = unknown & mask
    return (session, ws, win, (ones & ~learned) | (bitmap & learned), unknown & ~mask)


def find(contexts, session):
    for index, ctx in enumerate(contexts):
        if ctx[0] == session:
            return index
    return None


class Scoreboards:
    def __init__(self, radio, capacity):
        self.radio = radio
        self.capacity = capacity
        self.states = {((), ())}
        self.reads = []
        self.lost = False
        self.peak = 1

    def being_read(self, session, cycle):
        return any(who == session and first <= cycle <= last for who, first, last in self.reads)

    def applied(self, state, session, win, n, is_bar, cycle):
        contexts, freed = state
        index = find(contexts, session)
        if index is not None:
            ctx = context_step(contexts[index], n, is_bar)
            return [(contexts[:index] + contexts[index + 1:] + (ctx,), freed)]
        if is_bar:
            fresh = (session, n, win, 0, 0)
        else:
            fresh = (session, sn_add(n, 1 - win), win, 1 << (win - 1), 0)
        if len(contexts) < self.capacity:
            return [(contexts + (fresh,), freed)]

        # A context that a query may still be reading may or may not be passed over
        results = []
        for index, ctx in enumerate(contexts):
            results.append((contexts[:index] + contexts[index + 1:] + (fresh,), freed))
            if not self.being_read(ctx[0], cycle):
                break
        return results

    def update(self, session, win, n, is_bar, cycle, certain):
        if self.lost:
            return
        self.reads = [read for read in self.reads if read[2] >= cycle]
        result = set()
        for state in self.states:
            result.update(self.applied(state, session, win, n, is_bar, cycle))
            if not certain:
                result.add(state)
        self.states = result
        self.shrink()

    def delete(self, session):
        if self.lost:
            return
        result = set()
        for contexts, freed in self.states:
            index = find(contexts, session)
            if index is None:
                result.add((contexts, freed))
                continue
            kept = tuple(ctx for ctx in freed if ctx[0] != session)
            result.add((contexts[:index] + contexts[index + 1:], kept + (contexts[index],)))
        self.states = result

    def command_done(self):
        if not self.lost:
            self.states = {(contexts, ()) for contexts, _ in self.states}

    def query(self, session, size, cycle, answer, deleting):
        """Keep the states that allow the answer; returns a problem or None."""
        self.reads.append((session, cycle, cycle + READ_BASE + answer_beats(size)))
        if self.lost:
            return None
        seen = (answer.status, answer.ssn, answer.bitmap)
        size_bits = WIN_SIZE[size]
        result = set()
        for contexts, freed in self.states:
            index = find(contexts, session)
            if index is None:
                if seen == (ANS_NO_CONTEXT, 0, 0):
                    result.add((contexts, freed))
                old = find(freed, session)
                if old is not None and context_answer(freed[old], *seen, size_bits):
                    result.add((contexts, freed))
                continue
            if deleting and seen == (ANS_NO_CONTEXT, 0, 0):
                result.add((contexts, freed))
            ctx = context_answer(contexts[index], *seen, size_bits)
            if ctx is not None:
                result.add((contexts[:index] + contexts[index + 1:] + (ctx,), freed))
        if not result:
            return self.describe(session, size, seen)
        self.states = result
        self.shrink()
        return None

    def describe(self, session, size, seen):
        status, ssn, bitmap = seen
        options = []
        for contexts, _ in list(self.states)[:3]:
            index = find(contexts, session)
            if index is None:
                options.append("NO_CONTEXT")
                continue
            _, ws, win, ones, unknown = contexts[index]
            mask = (1 << min(win, WIN_SIZE[size])) - 1
            options.append(f"SSN {ws} bits missing {positions(ones & mask & ~bitmap, ws)}"
                           f" extra {positions(bitmap & ~(ones | unknown), ws)}")
        return (f"radio {self.radio} answer to {session[0]}/{session[1]} size {size}:"
                f" status {status} SSN {ssn}, no scoreboard state allows it"
                f" ({len(self.states)} states, for example {'; '.join(options)})")

    def shrink(self):
        """Merge states that differ in their bits only, marking those bits unknown."""
        if len(self.states) > MERGE_AT:
            groups = {}
            for contexts, freed in self.states:
                shape = (tuple(ctx[:3] for ctx in contexts), freed)
                groups.setdefault(shape, []).append(contexts)
            merged = set()
            for (shape, freed), members in groups.items():
                contexts = []
                for index, head in enumerate(shape):
                    both = ~0
                    either = unknown = 0
                    for member in members:
                        both &= member[index][3]
                        either |= member[index][3]
                        unknown |= member[index][4]
                    unknown |= either & ~both
                    contexts.append(head + (both & ~unknown, unknown))
                merged.add((tuple(contexts), freed))
            self.states = merged
        self.peak = max(self.peak, len(self.states))
        if len(self.states) > STATE_LIMIT:
            self.lost = True
            self.states = set()

    def anchor(self, answers):
        """A new known state from answers of size 1,024 to every session, in query order."""
        contexts = tuple((session, answer.ssn, win, answer.bitmap & ((1 << win) - 1), 0)
                         for session, win, answer in answers if answer.status == ANS_OK)
        self.states = {(contexts, ())}
        self.lost = False


def positions(mask, ssn):
    found = []
    index = 0
    while mask and len(found) < 6:
        if mask & 1:
            found.append(sn_add(ssn, index))
        mask >>= 1
        index += 1
    return found


# ============================================================================
# Model that waits for the design's choice
# ============================================================================
# Below 49 free slots or 48 free pages the specification lets a reservation
# go either way, and at these sizes that is nearly always. Events are kept in
# cycle order and applied to the reference model one by one. A record whose
# reservation may have been refused, and whose outcome differs at the ports,
# holds up the events behind it until the design shows its choice: its own
# descriptor, the descriptor of a later record of its session (which a
# NO_SPACE would have preceded), or 256 cycles in which the host was ready and
# the delivery port idle. Either choice is accepted. Where the choice shows
# nowhere but in the scoreboard (a frame at its window start, old or
# repeated), both outcomes are kept in a set of scoreboard states, and answers
# narrow them down.


@dataclass
class Step:
    kind: int
    cycle: int
    rank: int
    args: tuple
    answer: object = None
    record: RxRecord = None
    seen: Delivery = None
    reserving: bool = False


class SmallModel(Model):
    def __init__(self, log, stalled, sizes, idle):
        self.idle_since = idle.since
        self.held_off = idle.held_off
        super().__init__(log, stalled, sizes)

    def reset(self, cycle):
        super().reset(cycle)
        self.steps = []
        self.head = 0
        self.scan_step = None
        self.scan_at = 0
        self.failure = None
        self.decision = True
        self.scoreboards = [Scoreboards(radio, self.sizes.sb_contexts) for radio in range(N_RADIO)]
        self.reserving = 0
        self.pages_mark = 0
        self.basis = {}
        self.stats = Counter()

    # ========================================================================
    # Event order
    # ========================================================================

    def add(self, kind, cycle, args, rank=None):
        step = Step(kind, cycle, RANK[kind] if rank is None else rank, args)
        if kind == RECORD_STEP:
            step.record = RxRecord.unpack(args[1])
        elif kind == DELIVERY_STEP:
            step.seen = Delivery.unpack(args[0])
        position = len(self.steps)
        while position > self.head and (self.steps[position - 1].cycle,
                                        self.steps[position - 1].rank) > (cycle, step.rank):
            position -= 1
        self.steps.insert(position, step)
        if self.scan_step is not None and position < self.scan_at:
            self.scan_at += 1
        self.advance()
        return step

    def record(self, radio, word, cycle):
        self.add(RECORD_STEP, cycle, (radio, word))

    def delivered(self, word, last, cycle):
        step = self.add(DELIVERY_STEP, cycle, (word, last))
        return Entry(step.seen, None, cycle)

    def query(self, radio, sta, tid, size, cycle):
        self.add(QUERY_STEP, cycle, (radio, sta, tid, size))
        return Expectation(None, cycle)

    def answered(self, radio, answer):
        for step in reversed(self.steps[self.head:]):
            if step.kind == QUERY_STEP and step.args[0] == radio and step.cycle == answer.asked:
                step.answer = answer
                self.advance()
                return
        raise AssertionError(f"radio {radio} answer to a query at cycle {answer.asked} that was"
                             f" not seen")

    def apb_write(self, address, value, strb, cycle, pslverr):
        rank = 1 if address in SETTINGS else 4
        self.add(WRITE_STEP, cycle, (address, value, strb, pslverr), rank)

    def apb_read(self, address, value, cycle, pslverr):
        self.add(READ_STEP, cycle, (address, value, pslverr))

    def barrier(self, cycle):
        self.add(BARRIER_STEP, cycle, ())

    def mark_quiet(self, cycle):
        self.add(MARK_STEP, cycle, ())

    def settle(self, cycle):
        self.advance()

    def advance(self):
        if self.failure is not None:
            return
        try:
            self._advance()
        except AssertionError as error:
            self.failure = error
            raise

    def _advance(self):
        while self.head < len(self.steps):
            step = self.steps[self.head]
            if step.kind == RECORD_STEP:
                decision = self.decide(step)
                if decision is None:
                    return
                self.apply_record(step, decision)
            elif step.kind == QUERY_STEP:
                if step.answer is None:
                    return
                self.apply_query(step)
            elif step.kind == DELIVERY_STEP:
                self.apply_delivery(step)
            elif step.kind == WRITE_STEP:
                problem = super().apb_write(*step.args[:3], step.cycle, step.args[3])
                if problem:
                    raise ModelError(problem)
            elif step.kind == READ_STEP:
                address, value, pslverr = step.args
                problem = super().apb_read(address, value, step.cycle, pslverr)
                if problem:
                    raise ModelError(problem)
            elif step.kind == BARRIER_STEP:
                super().barrier(step.cycle)
            elif step.kind == MARK_STEP:
                self.reserving = 0
                self.pages_mark = self.pages_upper
            self.head += 1
            if self.head > 8192:
                del self.steps[:self.head]
                self.scan_at -= self.head
                self.head = 0

    @property
    def behind(self):
        """Cycle of the first event not yet applied, or None."""
        return self.steps[self.head].cycle if self.head < len(self.steps) else None

    # ========================================================================
    # Reservations
    # ========================================================================

    def decide(self, step):
        """True or False for the reservation, MAYBE, or None while the design has not shown it."""
        rec = step.record
        if rec.kind != MPDU or rec.addr in self.unfinished or not self.valid(rec, step.cycle):
            return True
        agr = self.agreements.get((rec.sta, rec.tid)) if rec.qos else None
        if agr is None and not rec.fragment:
            return True
        step.reserving = True
        if agr is not None:
            self.check_timeout_race(agr, step.cycle)
        sure = self.sure(step)
        if sure:
            self.stats["sure"] += 1
            self.basis[rec.addr] = sure
            return True
        if self.held_slots + self.collected >= self.sizes.slots - SPARE_SLOTS or \
                self.pages_range()[0] >= self.sizes.pages:
            self.stats["no room"] += 1
            self.basis[rec.addr] = "no slot or no page was free"
            return False
        if rec.fragment:
            if agr is None and rec.retry and self.dup.get((rec.sta, rec.tidx)) == (rec.sn, rec.fn):
                return True
        elif not self.would_hold(agr, rec.sn):
            return MAYBE
        return self.evidence(step)

    def sure(self, step):
        """Why the reservation must be given, or None."""
        slots, pages = self.free_counts(step.cycle)
        if slots >= RESERVE_MAX + SPARE_SLOTS and pages >= RESERVE_MAX:
            return f"{slots} slots and {pages} pages free"

        # Since the last quiet point only records handed over since then can hold
        # reservations, and pages freed since then are not counted.
        pages = self.sizes.pages - max(self.pages_mark, self.pages_upper)
        busy = self.reserving
        index = self.head + 1
        while index < len(self.steps) and self.steps[index].cycle == step.cycle:
            busy += self.steps[index].kind == RECORD_STEP
            index += 1
        if busy < RESERVE_MAX and slots - busy >= 1 + SPARE_SLOTS and pages - busy >= 1:
            return f"{slots} slots and {pages} pages free with {busy} records being processed"
        return None

    def would_hold(self, agr, n):
        start = agr.start
        d = sn_dist(n, start)
        if d >= HALF:
            return False
        if d >= agr.win:
            start = sn_add(n, 1 - agr.win)
            while start in agr.held and start != n:
                start = sn_add(start, 1)
        return n != start and n not in agr.held

    def evidence(self, step):
        rec = step.record
        row = (rec.sta, rec.tidx)
        if self.scan_step is not step:
            self.scan_step = step
            self.scan_at = self.head + 1
        while self.scan_at < len(self.steps):
            other = self.steps[self.scan_at]
            self.scan_at += 1
            if other.kind != DELIVERY_STEP:
                continue
            seen = other.seen
            if seen.addr == rec.addr:
                self.stats["own"] += 1
                self.basis[rec.addr] = f"it left {STATUS_NAME[seen.status]} at cycle {other.cycle}"
                return seen.status != NO_SPACE
            if (seen.sta, seen.tidx) == row and self.handed_later(seen) and not free_order(seen):
                self.stats["later"] += 1
                self.basis[rec.addr] = (f"sn {seen.sn} of its session, handed over later, left"
                                        f" {STATUS_NAME[seen.status]} at cycle {other.cycle}"
                                        f" with no NO_SPACE before it")
                return True
        if self.idle_since(step.cycle) >= TENTATIVE_CYCLES:
            self.stats["idle"] += 1
            self.basis[rec.addr] = (f"no NO_SPACE in {TENTATIVE_CYCLES} cycles with the host"
                                    f" ready and the delivery port idle")
            return True
        return None

    def handed_later(self, seen):
        """A descriptor of a record after the one waiting; held frames and collected fragments
        are left out, because the waiting record may release or complete them itself."""
        addr = seen.addr
        return addr not in self.expected and addr not in self.held_index and \
            addr not in self.ctx_index

    def apply_record(self, step, decision):
        if step.reserving:
            self.reserving += 1
            self.stats[{True: "given", False: "refused", MAYBE: "unseen"}[decision]] += 1
        self.decision = decision
        try:
            super().record(*step.args, step.cycle)
        finally:
            self.decision = True

    def update_pages(self, agr):
        super().update_pages(agr)
        self.pages_mark = max(self.pages_mark, self.pages_upper)

    def pages_range(self):
        # Frames whose sequence numbers differ in bits 9 to 6 never share a page
        low = sum(len({sn >> 6 & 15 for sn in agr.held}) for agr in self.agreements.values())
        return low, self.pages_upper

    # ========================================================================
    # Records with the reservation decided
    # ========================================================================

    def mpdu(self, radio, rec, cycle):
        row = (rec.sta, rec.tidx)
        self.count(row, RECEIVED, cycle)
        agr = self.agreements.get((rec.sta, rec.tid)) if rec.qos else None
        part = Part(rec, radio, cycle)
        if agr is not None:
            self.check_timeout_race(agr, cycle)
        granted = self.decision
        if rec.fragment:
            self.fragment(part, agr, granted, cycle)
            return
        if agr is None:
            entry = self.dup.get(row)
            status = DUPLICATE if rec.retry and entry == (rec.sn, rec.fn) else DELIVERED
            if status == DELIVERED:
                self.dup[row] = (rec.sn, rec.fn)
            self.emit(Delivery.of(rec, radio, status), row, cycle)
            return
        self.window(agr, Msdu(rec.sn, [part], cycle), granted, cycle)
        if granted is not False:
            self.scoreboards[radio].update((agr.sta, agr.tid), agr.win, rec.sn, False, cycle,
                                           granted is True)

    def window(self, agr, msdu, granted, cycle):
        if granted is not False or not self.would_hold(agr, msdu.sn):
            return super().window(agr, msdu, True, cycle)
        n = msdu.sn
        if agr.win <= sn_dist(n, agr.start) < HALF:
            self.release_before(agr, sn_add(n, 1 - agr.win))
            self.release_run(agr)
        self.emit_msdu(msdu, NO_SPACE, 0, cycle)
        self.update_pages(agr)
        return "refused"

    def fragment(self, part, agr, granted, cycle):
        rec = part.record
        key = (rec.sta, rec.tidx)
        if granted is not False:
            if rec.fn == 0 and key not in self.contexts and \
                    len(self.contexts) >= self.sizes.defrag_contexts:
                self.stats["contexts full"] += 1
            super().fragment(part, agr, True, cycle)
            return
        if agr is None:
            if rec.retry and self.dup.get(key) == (rec.sn, rec.fn):
                self.emit(Delivery.of(rec, part.radio, DUPLICATE), key, cycle)
                return
            self.dup[key] = (rec.sn, rec.fn)
        self.emit(Delivery.of(rec, part.radio, NO_SPACE), key, cycle)

    def score(self, radio, agr, n, is_bar, cycle, certain, defer_for=None):
        self.scoreboards[radio].update((agr.sta, agr.tid), agr.win, n, is_bar, cycle, True)

    def end_agreement(self, agr, status, cycle):
        super().end_agreement(agr, status, cycle)
        for board in self.scoreboards:
            board.delete((agr.sta, agr.tid))

    def command_done(self, cycle):
        busy = self.cmd_busy is not None
        super().command_done(cycle)
        if busy:
            for board in self.scoreboards:
                board.command_done()

    # ========================================================================
    # Timeouts and expiries seen at the port
    # ========================================================================

    def check_timeout_late(self, agr, frame, latest, cycle):
        due = latest + self.allowance(frame.hold_cycle)
        if cycle > due:
            raise ModelError(f"reorder timeout of session {agr.sta}/{agr.tid} sn {frame.sn}"
                             f" seen at cycle {cycle}, due by {due}"
                             f"{self.note(frame.hold_cycle)}")

    def reveal_expiry(self, key, cycle):
        ctx = self.contexts[key]
        window = self.expiry_window(ctx)
        if window and cycle > window[2] + self.allowance(ctx.opened):
            raise ModelError(f"fragments of station {key[0]} TIDX {key[1]} expired at cycle"
                             f" {cycle}, due by {window[2] + self.allowance(ctx.opened)}"
                             f"{self.note(ctx.opened)}")
        super().reveal_expiry(key, cycle)

    def allowance(self, handshake):
        """Cycles after the bound: the descriptors due ahead, and twice every cycle in which the
        host held the port off since the handshake, which may have held up the record itself."""
        return LATE_SLACK + len(self.expected) + 2 * self.held_off(handshake)

    def note(self, handshake):
        holding = sum(1 for agr in self.agreements.values() if agr.held)
        return (f" (handshake at cycle {handshake}, {holding} sessions holding frames, at most"
                f" {self.holding_peak}, host held the port off for {self.held_off(handshake)}"
                f" cycles since)")

    # ========================================================================
    # Observations
    # ========================================================================

    def apply_delivery(self, step):
        seen = step.seen
        if seen.status == NO_SPACE and (seen.addr in self.held_index
                                        or seen.addr in self.ctx_index):
            raise ModelError(f"{seen} left NO_SPACE at cycle {step.cycle}, but its reservation"
                             f" was taken as given because {self.basis.get(seen.addr)}")
        super().delivered(*step.args, step.cycle)

    def apply_query(self, step):
        radio, sta, tid, size = step.args
        deleting = self.cmd_busy is not None and self.cmd_busy[0] == OP_STA_DEL and \
            self.cmd_busy[1] == sta
        answer = step.answer
        self.stats["answers"] += 1
        if answer.status == ANS_NO_CONTEXT:
            self.stats["no context"] += 1
        problem = self.scoreboards[radio].query((sta, tid), size, step.cycle, answer, deleting)
        if problem:
            raise ModelError(f"{problem} (query at cycle {step.cycle})")

    # ========================================================================
    # Checks over time
    # ========================================================================

    def late(self, cycle):
        behind = self.behind
        if behind is None:
            problems = []
            for agr in self.agreements.values():
                window = self.timeout_window(agr)
                if window and cycle > window[2] + self.allowance(window[0].hold_cycle):
                    problems.append(f"reorder timeout of session {agr.sta}/{agr.tid} sn"
                                    f" {window[0].sn} not seen by cycle {cycle}, due by"
                                    f" {window[2] + self.allowance(window[0].hold_cycle)}"
                                    f"{self.note(window[0].hold_cycle)}")
            for ctx in self.contexts.values():
                window = self.expiry_window(ctx)
                if window and cycle > window[2] + self.allowance(ctx.opened):
                    problems.append(f"fragments of station {ctx.key[0]} TIDX {ctx.key[1]} not"
                                    f" expired by cycle {cycle}{self.note(ctx.opened)}")
            return problems
        if cycle - behind > SETTLE_LIMIT:
            step = self.steps[self.head]
            what = step.record if step.kind == RECORD_STEP else f"event {step.kind}"
            return [f"no outcome shown by cycle {cycle} for {what} of cycle {behind}"]
        return []

    def idle(self):
        return self.behind is None and super().idle()

    def summary(self):
        return f"{super().summary()}, {len(self.steps) - self.head} events waiting"


# ============================================================================
# Senders
# ============================================================================


class Sender:
    """Sequence numbers of one station-TID or non-QoS class, with their faults."""

    def __init__(self, test, sta, tid, radio, qos=1, mgmt=0):
        self.test = test
        self.env = test.env
        self.rng = test.env.rng
        self.sta = sta
        self.tid = tid
        self.radio = radio
        self.qos = qos
        self.mgmt = mgmt
        self.code = None
        self.next = self.rng.randrange(4096)
        self.lost = []
        self.recent = []
        self.enabled = True

    @property
    def win(self):
        return WIN_SIZE[self.code] if self.code is not None else 64

    @property
    def row(self):
        return (self.sta, self.tid if self.qos else NON_QOS)

    def restart(self, code, ssn):
        self.code = code
        self.next = ssn
        self.lost = []
        self.recent = []

    def mpdu(self, sn, **fields):
        return self.env.mpdu(self.sta, self.tid, sn, qos=self.qos, mgmt=self.mgmt, **fields)

    def ppdu(self):
        """Records of one PPDU and the sequence numbers it asks the scoreboard about."""
        rng = self.rng
        loss = self.test.loss
        records = []
        asked = []
        agreement = self.code is not None
        if agreement and rng.random() < 0.06:
            base = min(self.lost, key=lambda sn: sn_dist(sn, self.next)) if self.lost else \
                sn_add(self.next, -rng.randrange(12))
            records.append(self.env.bar(self.sta, self.tid, base))
        if agreement and rng.random() < 0.03:
            self.next = sn_add(self.next, rng.randrange(self.win, self.win + 300))
            self.lost = []

        # Frames lost before, sent again
        for _ in range(min(len(self.lost), rng.randint(0, 6))):
            sn = self.lost.pop(rng.randrange(len(self.lost)))
            records.append(self.mpdu(sn, retry=1))
            asked.append(sn)

        count = rng.randint(1, min(24, self.win // 2)) if agreement else rng.randint(1, 3)
        for _ in range(count):
            roll = rng.random()
            if roll < (0.12 if self.radio == FRAGMENT_RADIO else 0.06):
                records += self.msdu(rng.randint(2, 4))
                continue
            if roll < 0.07:
                records.append(self.mpdu(sn_add(self.next, -rng.randrange(self.win + 1, 2000))))
                continue
            if roll < 0.07 + 0.01 * (self.code or 0) and agreement:
                records.append(self.mpdu(sn_add(self.next, rng.randrange(self.win - 80,
                                                                         self.win))))
                continue
            if roll < 0.14 and self.recent:
                records.append(self.mpdu(rng.choice(self.recent), retry=1))
                continue
            sn = self.next
            self.next = sn_add(sn, 1)
            self.recent = (self.recent + [sn])[-8:]
            if rng.random() < loss:
                self.lost.append(sn)
                continue
            records.append(self.mpdu(sn))
            asked.append(sn)
        return records, asked

    def msdu(self, count):
        """Fragments of the next MSDU, sometimes with one missing or repeated, and without the
        first away from the radio that opens contexts."""
        rng = self.rng
        records = self.env.fragments(self.sta, self.tid, self.next, count, qos=self.qos,
                                     mgmt=self.mgmt)
        self.next = sn_add(self.next, 1)
        if self.radio != FRAGMENT_RADIO:
            return records[1:]
        spoil = rng.random()
        if spoil < 0.15:
            del records[rng.randrange(1, count)]
        elif spoil < 0.25:
            records.insert(2, records[1].copy(retry=1, addr=self.env.new_addr()))
        elif spoil < 0.32:
            records.insert(1, records[0].copy(retry=1, addr=self.env.new_addr()))
        elif spoil < 0.45:
            records = records[:-1]
        return records

    def absorb(self, answer, asked):
        """Frames whose bit the answer leaves clear are sent again."""
        if answer.status != ANS_OK:
            return
        size = WIN_SIZE[answer.header.size]
        for sn in asked:
            distance = sn_dist(sn, answer.ssn)
            if distance < min(size, self.win) and not answer.bit(sn) and sn not in self.lost:
                self.lost.append(sn)


def invalid_record(env):
    rng = env.rng
    choice = rng.randrange(5)
    if choice == 0:
        return env.mpdu(rng.choice([DISABLED_STA, FAR_STA]), 0, 5)
    if choice == 1:
        return env.mpdu(1, 2, 5, length=rng.choice([0, LEN_MAX + 1]))
    if choice == 2:
        return env.mpdu(rng.choice(STATIONS), rng.randrange(8), 5, kind=rng.choice([2, 3]))
    if choice == 3:
        return env.bar(FAR_STA, 1, 7)
    return env.mpdu(2, 3, 5, mgmt=1)


# ============================================================================
# Test
# ============================================================================


class SmallTest:
    def __init__(self, dut, bursts):
        self.sizes = read_sizes()
        self.bursts = bursts
        self.env = RxEnv(dut, watchdog_cycles=60000 + 7000 * bursts, sizes=self.sizes)
        self.idle = HostIdle(dut)
        self.model = SmallModel(self.env.log, self.env.stalled, self.sizes, self.idle)
        self.env.model = self.model
        self.rng = self.env.rng
        self.log = self.env.log
        self.loss = 0.1
        self.deadline = 0
        self.senders = []
        self.deleted = []

    @property
    def agreed(self):
        return [who for who in self.senders if who.code is not None and who.enabled]

    # ========================================================================
    # Set-up
    # ========================================================================

    async def setup(self):
        env = self.env
        rng = self.rng
        await env.start()
        cocotb.start_soon(self.idle.run())
        cocotb.start_soon(self.nudge())
        self.reo = [rng.randint(*REO_TICKS) for _ in range(7)] + [0]
        self.log.info("TICK_DIV %d, REO_TIMEOUT %s, DEFRAG_TIMEOUT %d", TICK_DIV, self.reo,
                      DEFRAG_TICKS)
        await env.configure(num_sta=NUM_STA, stations=STATIONS, tick_div=TICK_DIV,
                            reo_timeout=self.reo, defrag_timeout=DEFRAG_TICKS)
        await env.apb_write(regs.IRQ_ENABLE, 0xF)

        # Five to six agreements per radio, more than its scoreboard contexts, two
        # on each station
        for index in range(16):
            sta = 1 + index // 2
            if index % 2 == 0:
                tids = rng.sample(range(7), 2)
            tid = 7 if index % 5 == 4 else tids[index % 2]
            who = Sender(self, sta, tid, index % 3)
            await self.add(who, index % 4)
            self.senders.append(who)
        for index in range(5):
            self.senders.append(Sender(self, 10 + index, rng.randrange(8), index % 3))
        for index in range(3):
            self.senders.append(Sender(self, 15 + index, 0, index, qos=0, mgmt=int(index == 2)))

    async def add(self, who, code=None):
        code = self.rng.randrange(4) if code is None else code
        ssn = self.rng.randrange(4096)
        await self.env.agr_add(who.sta, who.tid, code, ssn)
        who.restart(code, ssn)

    async def nudge(self):
        """Apply decisions that time alone shows, and watch for an input that stops."""
        env = self.env
        offered_since = None
        while True:
            await env.wait_cycles(32)
            self.model.advance()

            # Records waiting while the delivery port idles with the host ready
            if not any(env.pending[radio] for radio in range(N_RADIO)):
                offered_since = None
                continue
            if offered_since is None:
                offered_since = env.cycle
            waited = env.cycle - max(env.last_record, offered_since)
            if waited > INPUT_LIMIT and self.idle.since(env.cycle - waited) > IDLE_LIMIT:
                raise ModelError(f"no record taken for {waited} cycles, while the delivery port"
                                 f" was idle with the host ready in"
                                 f" {self.idle.since(env.cycle - waited)} of them;"
                                 f" model: {self.model.summary()}")

    # ========================================================================
    # Radios and queries
    # ========================================================================

    async def ask(self, radio, sta, tid, size):
        answer = await self.env.query(radio, sta, tid, size)
        self.model.answered(radio, answer)
        return answer

    async def radio(self, radio):
        env = self.env
        rng = self.rng
        while env.cycle < self.deadline:
            mine = [who for who in self.senders if who.radio == radio]
            if not mine:
                return
            who = rng.choice(mine)
            records, asked = who.ppdu()
            if rng.random() < 0.03:
                records.insert(rng.randrange(len(records) + 1), invalid_record(env))
            for record in records:
                if env.cycle >= self.deadline:
                    return
                await env.send(radio, record)
                pause = rng.choice((0, 0, 0, 0, 1, 3))
                if pause:
                    await env.cycles(pause)
            if who.code is not None and rng.random() < 0.9:
                size = who.code if rng.random() < 0.5 else rng.randrange(4)
                answer = await self.ask(radio, who.sta, who.tid, size)
                who.absorb(answer, asked)
            if rng.random() < 0.08:
                other = rng.choice(self.senders)
                await self.ask(radio, other.sta, other.tid, rng.randrange(4))

    async def host(self, start):
        env = self.env
        rng = self.rng
        env.host_ready_prob = rng.choice((1.0, 0.85, 0.5, 0.25))
        stall = None
        if rng.random() < 0.35:
            await env.wait_cycles(rng.randrange(100, 500))
            stall = env.cycle
            env.host_stall(True)
            await env.wait_cycles(max(1, min(rng.randrange(200, 900),
                                             start + STALL_END - env.cycle)))
            env.host_stall(False)
            stall = (stall, env.cycle)
        self.log.info("burst from cycle %d: loss %.2f, host ready %.2f, stall %s", start,
                      self.loss, env.host_ready_prob, stall)

    # ========================================================================
    # Commands in mid-traffic
    # ========================================================================

    async def commands(self, burst):
        env = self.env
        rng = self.rng
        await env.wait_cycles(rng.randrange(100, 700))
        roll = 0.5 if burst == 1 else rng.random()
        if roll < 0.45 and self.agreed:
            who = rng.choice(self.agreed)
            await env.agr_del(who.sta, who.tid)
            who.code = None
            await env.wait_cycles(rng.randrange(1, 200))
            await self.add(who)
        elif roll < 0.65 and self.agreed:
            sta = rng.choice([who.sta for who in self.agreed])
            await env.sta_del(sta)
            for who in self.senders:
                if who.sta == sta:
                    who.enabled = False
            self.deleted.append(sta)
        elif roll < 0.8:
            plain = [who for who in self.senders if who.code is None and who.qos and who.enabled]
            if plain:
                await self.add(rng.choice(plain))

    async def restore(self):
        """Stations deleted in the last burst come back with their agreements."""
        env = self.env
        if not self.deleted:
            return
        await env.enable_stations(self.deleted)
        for who in self.senders:
            if who.sta in self.deleted:
                who.enabled = True
                if who.code is not None:
                    await self.add(who, who.code)
        self.deleted = []

    # ========================================================================
    # Between bursts
    # ========================================================================

    async def settle(self, limit=SETTLE_LIMIT):
        """Wait until every timeout and expiry has fired and nothing is due."""
        env = self.env
        model = self.model
        env.host_ready_prob = 1.0
        await env.inputs_idle()
        start = env.cycle
        while True:
            await env.wait_cycles(64)
            env.flush(env.cycle - 1)
            model.advance()
            waiting = [key for key, agr in model.agreements.items()
                       if agr.held and self.reo[key[1]]]
            if model.behind is None and not waiting and not model.contexts and not model.expected \
                    and env.cycle - env.last_record > QUIET_CYCLES:
                break
            if env.cycle - start > limit:
                raise AssertionError(f"not settled after {limit} cycles: {model.summary()},"
                                     f" holding {waiting[:4]}, {len(model.contexts)} contexts")
        model.barrier(env.cycle - QUIET_CYCLES)
        model.mark_quiet(env.cycle)

    async def check_space(self):
        env = self.env
        for address in (regs.SLOTS_USED, regs.PAGES_USED, regs.SLOTS_PEAK, regs.PAGES_PEAK,
                        regs.INVALID_COUNT, regs.BAR_IGNORED_COUNT):
            await env.apb_read(address)
        await env.check_irq()

    async def resync(self):
        """A scoreboard whose states grew too many is known again from a query of each session."""
        for radio, board in enumerate(self.model.scoreboards):
            if not board.lost:
                continue
            self.log.warning("radio %d scoreboard states over %d, answers taken unchecked",
                             radio, STATE_LIMIT)
            answers = []
            for who in self.agreed:
                answer = await self.ask(radio, who.sta, who.tid, 3)
                answers.append(((who.sta, who.tid), who.win, answer))
            self.model.stats["resync"] += 1
            board.anchor(answers)

    async def between(self, burst):
        env = self.env
        rng = self.rng
        await self.settle()

        # A sender whose window was moved ahead by a timeout learns the new start
        for who in self.agreed:
            agr = self.model.agreements.get((who.sta, who.tid))
            if agr is not None and 0 < sn_dist(agr.start, who.next) < HALF:
                who.next = agr.start
                who.lost = []

        # Every earlier record is processed, so senders may change radio now
        if burst % 3 == 2:
            for who in rng.sample(self.senders, 6):
                who.radio = rng.randrange(N_RADIO)

        await self.check_space()
        await self.resync()
        await self.restore()

        # Frames held where the timeout is off are freed now and then
        for who in self.agreed:
            if not self.reo[who.tid] and rng.random() < 0.4:
                await env.send(who.radio, env.bar(who.sta, who.tid, who.next))

    # ========================================================================
    # Run
    # ========================================================================

    async def run(self):
        env = self.env
        rng = self.rng
        await self.setup()
        for burst in range(self.bursts):
            start = env.cycle
            self.deadline = start + BURST_CYCLES
            self.loss = rng.choice((0.03, 0.1, 0.2))
            tasks = [cocotb.start_soon(self.radio(radio)) for radio in range(N_RADIO)]
            tasks.append(cocotb.start_soon(self.host(start)))
            tasks.append(cocotb.start_soon(self.commands(burst)))
            for task in tasks:
                await task
            await self.between(burst)
            self.log.info("burst %d done at cycle %d: %s", burst, env.cycle, self.model.summary())
        await self.finish()

    async def finish(self):
        env = self.env
        model = self.model
        for who in self.agreed:
            await env.agr_del(who.sta, who.tid)
        await env.drain(40000)
        await env.wait_cycles(100)
        await self.check_space()
        for who in self.senders:
            await env.check_counters(*who.row)
        await env.drain(1000)

        statuses = Counter(STATUS_NAME[seen.status] for seen in env.results.values())
        stats = model.stats
        peak = [board.peak for board in model.scoreboards]
        self.log.info("sizes %s", self.sizes)
        self.log.info("descriptors %s", dict(statuses))
        self.log.info("reservations %s", dict(stats))
        self.log.info("scoreboard states at most %s", peak)

        # The run must have reached the cases it is for
        reached = {"NO_SPACE descriptors": statuses["NO_SPACE"] >= 20,
                   "NO_CONTEXT answers": stats["no context"] >= 10,
                   "fragments refused for want of a context": stats["contexts full"] >= 1,
                   "FLUSHED descriptors": statuses["FLUSHED"] >= 1}
        missed = [name for name, hit in reached.items() if not hit]
        assert not missed, f"the run did not reach: {', '.join(missed)}"


@cocotb.test()
async def small_random(dut):
    """Bursts of traffic on three radios with the slots, pages and contexts run short."""
    bursts = int(cocotb.plusargs.get("bursts", "18"))
    await SmallTest(dut, bursts).run()
