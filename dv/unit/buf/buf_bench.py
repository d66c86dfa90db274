# ============================================================================
# buf_bench.py  Testbench agents for the descriptor buffer
# ============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer
from cocotb.types import LogicArray

from unit.buf.buf_model import (
    BEAT_BITS, COMMIT_BITS, INFO_BITS, N_BLOCK, N_CTX, N_QUEUE, QUEUE_W, SEG_OUT_NEW,
    SEG_OUT_RETRY, WALK_COMPLETE, WALK_FLUSH, Model, cookie_of, failed, make_slot, marked,
    pack_commit, pack_dec, pack_enq, pack_walk, unpack_beat, unpack_info, unpack_peek,
    unpack_qevt, unpack_state, unpack_wbeat)

CLOCK_NS = 2

# Cycles from the grant of a queue-state operation to its event, peek result
# and written state
QSTATE_LATENCY = 3
PEEK_GRANT_LIMIT = 1
PEEK_LATENCY = 4


def known_bits(value, lanes, width):
    """Packed per-context vector as an int, requiring the selected lanes known."""
    text = str(value)
    total = len(text)
    result = 0
    for lane in range(total // width):
        if lanes >> lane & 1:
            part = text[total - (lane + 1) * width: total - lane * width]
            assert all(bit in "01" for bit in part), f"context {lane} output has unknown bits"
            result |= int(part, 2) << (lane * width)
    return result


def value_and_unknown(signal):
    """A vector as (value with unknown bits read as 0, mask of the unknown bits)."""
    text = str(signal.value)
    value = int("".join(bit if bit in "01" else "0" for bit in text), 2)
    unknown = int("".join("0" if bit in "01" else "1" for bit in text), 2)
    return value, unknown


ADMIT_WINDOW = 4
SWEEP = N_CTX - 1


# ============================================================================
# Agents
# ============================================================================


class Enqueuer:
    """Enqueue port with the admission rule of the free-block contract."""

    def __init__(self, bench):
        self.bench = bench
        self.pending = deque()
        self.driving = None
        self.rate = 1.0
        self.recent = deque([0] * ADMIT_WINDOW, maxlen=ADMIT_WINDOW)
        self.accepted = 0

    def add(self, queue, count, cls=None, ts=None):
        for _ in range(count):
            self.pending.append((queue, self.bench.new_slot(cls, ts)))

    def drive(self):
        bench = self.bench
        if self.driving is None and self.pending:
            queue, _ = self.pending[0]
            room = bench.free_blocks - sum(self.recent)
            if (room >= 1 and queue not in bench.deleting
                    and bench.rng.random() < self.rate):
                self.driving = self.pending.popleft()
        bench.put("i_enq_valid", int(self.driving is not None))
        if self.driving is not None:
            bench.put("i_enq", pack_enq(*self.driving))
        else:
            bench.unknown("i_enq")

    def sample(self, ready):
        taken = self.driving is not None and ready
        self.recent.append(int(taken))
        if taken:
            before = self.bench.head_key(self.driving[0])
            self.bench.model.enqueue(*self.driving)
            self.bench.log_op("enqueue", self.driving[0], before)
            self.bench.enq_log.append(self.driving[0])
            self.accepted += 1
            self.driving = None


class Context:
    """One reader context: open, stream, commit, then a walk releases busy."""

    def __init__(self, bench, ctx):
        self.bench = bench
        self.ctx = ctx
        self.state = "idle"
        self.queue = None
        self.expected = []
        self.index = 0
        self.consume = 0
        self.extra = 0
        self.ptrs = []
        self.marks = deque()
        self.ready_rate = 0.8
        self.done = 0
        self.first_beat = None
        self.last_beat = None
        # Floor valid, floor empty and floor time stamp of a sweep commit
        self.floor = (1, 0, 0x5A5A)

    def start(self, queue, consume=None, extra=None):
        bench = self.bench
        bench.busy.add(queue)
        self.queue = queue
        self.plan_consume = consume
        self.plan_extra = extra
        self.state = "open"

    def drive(self):
        return self.state == "open", self.state == "commit"

    def ready(self):
        return self.state == "read" and self.bench.rng.random() < self.ready_rate

    def on_open(self):
        self.expected = self.bench.model.snapshot(self.queue)
        self.bench.log_op("open", self.queue, self.bench.head_key(self.queue))
        self.state = "info"

    def on_info(self, retries, fresh):
        bench = self.bench
        assert (retries, fresh) == (
            sum(1 for flag, _ in self.expected if flag),
            sum(1 for flag, _ in self.expected if not flag)), \
            f"ctx {self.ctx} info {(retries, fresh)} for queue {self.queue}"
        self.retries = retries
        total = len(self.expected)
        if self.plan_consume is None:
            self.consume = bench.rng.randint(0, total)
        else:
            self.consume = min(self.plan_consume, total)
        if self.plan_extra is None:
            self.extra = bench.rng.randint(0, min(3, total - self.consume))
        else:
            self.extra = min(self.plan_extra, total - self.consume)
        self.index = 0
        self.ptrs = []
        self.state = "read"
        self.check_read_done()

    def on_beat(self, ptr, retry, last, slot):
        bench = self.bench
        assert self.state == "read", f"ctx {self.ctx} beat while {self.state}"
        assert self.index < len(self.expected), f"ctx {self.ctx} beat past the snapshot"
        flag, word = self.expected[self.index]
        assert slot == word, (f"ctx {self.ctx} queue {self.queue} beat {self.index}: cookie "
                              f"{cookie_of(slot)} expected {cookie_of(word)}")
        assert retry == flag, f"ctx {self.ctx} beat {self.index} retry flag {retry}"
        assert last == int(self.index == len(self.expected) - 1), \
            f"ctx {self.ctx} beat {self.index} last flag {last}"
        if self.first_beat is None:
            self.first_beat = bench.cycle
        self.last_beat = bench.cycle
        self.ptrs.append(ptr)
        if self.ctx == SWEEP and self.index < self.consume and bench.rng.random() < 0.3:
            self.marks.append((self.index, ptr))
        self.index += 1
        self.check_read_done()

    def check_read_done(self):
        if self.index >= self.consume + self.extra and not self.marks:
            self.state = "commit"

    def commit_value(self):
        retries = min(self.consume, self.retries)
        fresh = self.consume - retries
        last_new = self.ptrs[self.consume - 1] if fresh else 0
        floor = self.floor if self.ctx == SWEEP else (0, 0, 0)
        return pack_commit(self.queue, retries, fresh, last_new, floor), retries, fresh

    def on_commit(self):
        bench = self.bench
        _, retries, fresh = self.commit_value()
        before = bench.head_key(self.queue)
        bench.model.commit(self.queue, retries, fresh)
        bench.log_op("commit", self.queue, before)
        self.state = "walk"
        bench.walker.request(self.queue, WALK_COMPLETE, self.on_walk_done)

    def on_mark(self):
        index, _ = self.marks.popleft()
        self.bench.model.mark(self.queue, index)
        self.check_read_done()

    def on_walk_done(self):
        self.bench.busy.discard(self.queue)
        self.state = "idle"
        self.done += 1


class Walker:
    """Walk port: streams beats, answers each with a keep or release."""

    def __init__(self, bench):
        self.bench = bench
        self.requests = deque()
        self.active = None
        self.expected = []
        self.index = 0
        self.decisions = deque()
        self.decided = 0
        self.kept = []
        self.keep_rate = 0.5
        self.ready_rate = 0.9
        self.dec_rate = 0.9
        self.driving_dec = None
        self.walk_valid = False
        self.done = 0
        self.beats = 0

    def request(self, queue, mode, callback):
        self.requests.append((queue, mode, callback))

    def drive(self):
        bench = self.bench
        valid = self.active is None and bool(self.requests)
        self.walk_valid = valid
        bench.put("i_walk_valid", int(valid))
        if valid:
            queue, mode, _ = self.requests[0]
            bench.put("i_walk", pack_walk(queue, mode))
        else:
            bench.unknown("i_walk")
        if self.driving_dec is None and self.decisions and bench.rng.random() < self.dec_rate:
            self.driving_dec = self.decisions.popleft()
        bench.put("i_dec_valid", int(self.driving_dec is not None))
        if self.driving_dec is not None:
            bench.put("i_dec", pack_dec(*self.driving_dec))
        else:
            bench.unknown("i_dec")
        ready = self.active is not None and bench.rng.random() < self.ready_rate
        bench.put("i_wbeat_ready", int(ready))
        return ready

    def on_accept(self):
        queue, mode, callback = self.requests.popleft()
        self.active = (queue, mode, callback)
        self.expected = self.bench.model.walk_beats(queue, mode)
        self.index = 0
        self.decided = 0
        self.kept = []
        self.ended = False

    def on_beat(self, seg, last, slot):
        bench = self.bench
        assert self.active is not None, "walk beat with no walk"
        queue, mode, _ = self.active
        assert self.index < len(self.expected), f"walk of queue {queue}: beat past the end"
        exp_seg, word = self.expected[self.index]
        assert (seg, slot) == (exp_seg, word), (
            f"walk of queue {queue} beat {self.index}: seg {seg} cookie {cookie_of(slot)}, "
            f"expected seg {exp_seg} cookie {cookie_of(word)}")
        assert last == int(self.index == len(self.expected) - 1), \
            f"walk beat {self.index} last flag {last}"
        self.index += 1
        self.beats += 1
        keep = mode == WALK_COMPLETE and bench.rng.random() < self.keep_rate
        if keep and seg in (SEG_OUT_RETRY, SEG_OUT_NEW):
            word = failed(word)
        self.decisions.append((int(keep), word))
        if keep:
            self.kept.append(word)

    def on_decision(self):
        self.driving_dec = None
        self.decided += 1

    def on_end(self):
        """Walk end granted in the queue-state pipeline."""
        assert self.active is not None, "walk end with no walk"
        queue, mode, _ = self.active
        assert self.decided == len(self.expected), "walk end before every decision"
        before = self.bench.head_key(queue)
        self.bench.model.walk_end(queue, mode, self.kept)
        self.bench.log_op("walk end", queue, before)
        self.ended = True

    def on_done(self):
        assert self.active is not None, "walk done with no walk"
        queue, mode, callback = self.active
        assert self.index == len(self.expected), \
            f"walk of queue {queue} done after {self.index} of {len(self.expected)} beats"
        assert self.ended, "walk done before its end"
        self.active = None
        self.done += 1
        callback()


class Peeker:
    """Peek port of the aging sweep, each result checked against the model."""

    def __init__(self, bench):
        self.bench = bench
        self.rate = 0.0
        self.queues = []
        self.driving = None
        self.since = 0
        self.done = 0
        self.longest = 0

    def request(self, queue):
        self.queues = [queue]
        self.rate = 1.0

    def drive(self):
        bench = self.bench
        if self.driving is None and self.queues and bench.rng.random() < self.rate:
            self.driving = bench.rng.choice(self.queues)
            self.since = bench.cycle
        bench.put("i_peek_valid", int(self.driving is not None))
        if self.driving is not None:
            bench.put("i_peek_queue", self.driving)
        else:
            bench.unknown("i_peek_queue")

    def sample(self, ready):
        if self.driving is None or not ready:
            return
        bench = self.bench
        wait = bench.cycle - self.since + 1
        assert wait <= PEEK_GRANT_LIMIT, f"peek of queue {self.driving} granted after {wait} cycles"
        self.longest = max(self.longest, wait)
        bench.peek_taken = self.driving
        self.done += 1
        self.driving = None


# ============================================================================
# Bench
# ============================================================================


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = Model()
        self.cookie = 0
        self.cycle = 0
        self.busy = set()
        self.deleting = set()
        self.enq_log = []
        self.free_blocks = N_BLOCK
        self.enq = Enqueuer(self)
        self.ctxs = [Context(self, ctx) for ctx in range(N_CTX)]
        self.walker = Walker(self)
        self.peeker = Peeker(self)
        self.expect = {}
        self.peek_expect = {}
        self.peek_taken = None
        self.ops = 0
        self.qevts = 0
        self.qevt_last = {}
        self.driven = {}
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))

    def put(self, name, value):
        """Write an input only when it changes, to keep the cycle cost low."""
        if self.driven.get(name) != value:
            self.driven[name] = value
            getattr(self.dut, name).value = value

    def unknown(self, name):
        """Drive X on a data input while its valid is low."""
        if self.driven.get(name) != "X":
            self.driven[name] = "X"
            signal = getattr(self.dut, name)
            signal.value = LogicArray("X" * len(signal))

    def new_slot(self, cls=None, ts=None):
        self.cookie += 1
        return make_slot(self.rng, self.cookie, cls, ts)

    def head_key(self, queue):
        """Backlog flag and head frame of a queue, to tell whether an operation moved them."""
        state = self.model.queue(queue)
        word = state.head_word()
        return state.backlog() > 0, None if word is None else cookie_of(word)

    def log_op(self, kind, queue, before):
        """Expect the queue-state pipeline to show this operation's result."""
        due = self.cycle + QSTATE_LATENCY
        assert due not in self.expect, f"two queue-state operations granted in cycle {self.cycle}"
        after = self.head_key(queue)
        must = before[0] != after[0] or (after[0] and before[1] != after[1])
        state = self.model.queue(queue)
        self.expect[due] = (kind, queue, must, state.view(), state.live() > 0)
        self.ops += 1

    def log_peek(self, queue):
        """Expect a peek taken this cycle to show every operation granted up to it."""
        state = self.model.queue(queue)
        self.peek_expect[self.cycle + PEEK_LATENCY] = (queue, state.view())

    def check_peek(self):
        dut = self.dut
        entry = self.peek_expect.pop(self.cycle, None)
        peek = int(dut.o_peek_valid.value)
        assert peek == int(entry is not None), f"peek valid {peek}, expected {entry}"
        if entry is not None:
            queue, view = entry
            value, unknown = value_and_unknown(dut.o_peek)
            self.check_view(f"peek of queue {queue}", unpack_peek(value), unpack_peek(unknown),
                            view)

    def check_qstate(self):
        """Event, peek result and written head records of the operation granted three cycles ago."""
        dut = self.dut
        entry = self.expect.pop(self.cycle, None)
        event = int(dut.o_qevt_valid.value)
        if entry is None:
            assert not event, "queue event with no operation that changes a queue"
            return
        kind, queue, must, (retries, fresh, retry_head, send_head), live = entry
        backlog = int(retries + fresh > 0)
        head = retry_head if retries else send_head
        if event:
            value, unknown = value_and_unknown(dut.o_qevt)
            got_queue, got_backlog, got_head = unpack_qevt(value)
            _, unknown_backlog, unknown_head = unpack_qevt(unknown)
            assert (got_queue, got_backlog) == (queue, backlog), \
                f"{kind} of queue {queue}: event for queue {got_queue} backlog {got_backlog}"
            assert not unknown_backlog and not (backlog and unknown_head), \
                f"{kind} of queue {queue}: event has unknown bits"
            if backlog:
                assert got_head == head, \
                    f"{kind} of queue {queue}: event head {got_head:#x}, model {head:#x}"
            self.qevt_last[queue] = (backlog, got_head if backlog else None)
            self.qevts += 1
        else:
            assert not must, f"{kind} of queue {queue} changed its backlog or head with no event"

        value, unknown = value_and_unknown(dut.u_qstate.s3_state_r)
        self.check_view(f"{kind} of queue {queue}, stored state", unpack_state(value),
                        unpack_state(unknown), (retries, fresh, retry_head, send_head))
        if not live:
            assert value == 0 and unknown == 0, \
                f"{kind} of queue {queue}: empty queue stored as {value:#x}, unknown {unknown:#x}"

    @staticmethod
    def check_view(what, got, unknown, expected):
        """Counts always, and each head record while its region holds frames."""
        needed = [1, 1, expected[0], expected[1]]
        assert not any(flag and bits for flag, bits in zip(needed, unknown)), \
            f"{what}: unknown bits {unknown}"
        assert got[:2] == expected[:2], f"{what}: counts {got[:2]}, model {expected[:2]}"
        if expected[0]:
            assert got[2] == expected[2], f"{what}: retry head {got[2]:#x}, model {expected[2]:#x}"
        if expected[1]:
            assert got[3] == expected[3], f"{what}: send head {got[3]:#x}, model {expected[3]:#x}"

    async def reset(self):
        """Reset with an enqueue and opens presented from the first cycle after it."""
        dut = self.dut
        self.model = Model()
        self.busy = set()
        self.deleting = set()
        self.enq = Enqueuer(self)
        self.ctxs = [Context(self, ctx) for ctx in range(N_CTX)]
        self.walker = Walker(self)
        self.peeker = Peeker(self)
        self.expect = {}
        self.peek_expect = {}
        self.peek_taken = None
        self.qevt_last = {}
        self.driven = {}
        dut.i_rst_n.value = 0
        for name in ("i_enq_valid", "i_open_valid", "i_commit_valid", "i_mark_valid",
                     "i_walk_valid", "i_dec_valid", "i_rd_ready", "i_wbeat_ready",
                     "i_peek_valid", "i_enq", "i_open_queue", "i_commit", "i_mark_ptr",
                     "i_mark_slot", "i_walk", "i_dec", "i_peek_queue"):
            getattr(dut, name).value = 0
            self.driven[name] = 0
        await ClockCycles(dut.i_clk, 3)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        early = (1, self.new_slot())
        self.enq.driving = early
        self.put("i_enq_valid", 1)
        self.put("i_enq", pack_enq(*early))
        for wait in (0, 0, 0, N_QUEUE // 2, N_QUEUE // 2 - 64):
            if wait:
                await ClockCycles(dut.i_clk, wait)
            await FallingEdge(dut.i_clk)
            await Timer(CLOCK_NS * 250, unit="ps")
            assert int(dut.o_enq_ready.value) == 0, "enqueue taken during the reset sweep"
            assert int(dut.o_init_done.value) == 0
        await self.run_until(lambda: self.enq.driving is None, 64, "first enqueue after the sweep")
        assert int(dut.o_init_done.value) == 1, "queue state sweep did not finish"
        assert self.free_blocks == N_BLOCK

    # ------------------------------------------------------------------------
    # One clock cycle
    # ------------------------------------------------------------------------

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1

        # Outputs registered at the last edge
        self.free_blocks = int(dut.o_free_blocks.value)
        info_valid = int(dut.o_info_valid.value)
        if info_valid:
            info = known_bits(dut.o_info.value, info_valid, INFO_BITS)
            for ctx in range(N_CTX):
                if info_valid >> ctx & 1:
                    assert self.ctxs[ctx].state == "info", f"ctx {ctx} info while idle"
                    self.ctxs[ctx].on_info(*unpack_info(info, ctx))
        self.check_qstate()
        self.check_peek()
        if int(dut.o_walk_done.value):
            self.walker.on_done()

        # Inputs for this cycle
        self.enq.drive()
        open_valid = commit_valid = rd_ready = 0
        open_queue = commit = 0
        for ctx, agent in enumerate(self.ctxs):
            opening, committing = agent.drive()
            if opening:
                open_valid |= 1 << ctx
                open_queue |= agent.queue << (QUEUE_W * ctx)
            if committing:
                commit_valid |= 1 << ctx
                commit |= agent.commit_value()[0] << (COMMIT_BITS * ctx)
            if agent.ready():
                rd_ready |= 1 << ctx
        self.put("i_open_valid", open_valid)
        self.put("i_open_queue", open_queue)
        self.put("i_commit_valid", commit_valid)
        self.put("i_commit", commit)
        self.put("i_rd_ready", rd_ready)
        sweep = self.ctxs[SWEEP]
        mark = bool(sweep.marks)
        self.put("i_mark_valid", int(mark))
        if mark:
            index, ptr = sweep.marks[0]
            self.put("i_mark_ptr", ptr)
            self.put("i_mark_slot", marked(sweep.expected[index][1]))
        else:
            self.unknown("i_mark_ptr")
            self.unknown("i_mark_slot")
        wbeat_ready = self.walker.drive()
        self.peeker.drive()

        # Handshakes at the coming edge
        await Timer(CLOCK_NS * 250, unit="ps")
        self.enq.sample(self.enq.driving is not None and int(dut.o_enq_ready.value))
        self.peeker.sample(self.peeker.driving is not None and int(dut.o_peek_ready.value))
        if self.walker.active is not None and int(dut.wend_valid.value) \
                and int(dut.wend_ready.value):
            self.walker.on_end()
        if open_valid or commit_valid:
            open_ready = int(dut.o_open_ready.value)
            commit_ready = int(dut.o_commit_ready.value)
            for ctx, agent in enumerate(self.ctxs):
                if open_valid >> ctx & open_ready >> ctx & 1:
                    agent.on_open()
                if commit_valid >> ctx & commit_ready >> ctx & 1:
                    agent.on_commit()
        rd_valid = int(dut.o_rd_valid.value) if rd_ready else 0
        if rd_valid & rd_ready:
            beats = known_bits(dut.o_rd_beat.value, rd_valid & rd_ready, BEAT_BITS)
            for ctx, agent in enumerate(self.ctxs):
                if rd_valid >> ctx & rd_ready >> ctx & 1:
                    agent.on_beat(*unpack_beat(beats, ctx))
        if mark and int(dut.o_mark_ready.value):
            sweep.on_mark()
        if self.walker.walk_valid and int(dut.o_walk_ready.value):
            self.walker.on_accept()
        if wbeat_ready and int(dut.o_wbeat_valid.value):
            self.walker.on_beat(*unpack_wbeat(int(dut.o_wbeat.value)))
        if self.walker.driving_dec is not None and int(dut.o_dec_ready.value):
            self.walker.on_decision()
        if self.peek_taken is not None:
            self.log_peek(self.peek_taken)
            self.peek_taken = None

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.step()
        states = [(agent.state, agent.queue, agent.index) for agent in self.ctxs]
        raise AssertionError(f"time-out waiting for {what}: contexts {states}, walk "
                             f"{self.walker.active} {self.walker.index}/{len(self.walker.expected)} "
                             f"decided {self.walker.decided}, enqueue {len(self.enq.pending)}")

    def quiet(self):
        return (not self.enq.pending and self.enq.driving is None and not self.walker.requests
                and self.walker.active is None
                and all(agent.state == "idle" for agent in self.ctxs))

    async def settle(self, limit=20000):
        await self.run_until(self.quiet, limit, "quiet")
        await self.run(16)

    # ------------------------------------------------------------------------
    # Checks
    # ------------------------------------------------------------------------

    def check_blocks(self):
        used = N_BLOCK - self.free_blocks
        low, high = self.model.min_blocks(), self.model.max_blocks()
        assert low <= used <= high, f"{used} blocks held, model allows {low} to {high}"

    def check_backlog(self):
        """The last event of every queue describes its current backlog and head."""
        for queue, state in self.model.queues.items():
            word = state.head_word()
            expected = (0, None) if word is None else (1, state.view()[2 if state.retries else 3])
            got = self.qevt_last.get(queue, (0, None))
            assert got == expected, f"queue {queue} last event {got}, model {expected}"

    async def flush(self, queue):
        """Station delete: stop enqueues, let admits drain, then flush."""
        self.deleting.add(queue)
        await self.run_until(lambda: queue not in self.busy, 100000, f"queue {queue} idle")
        self.busy.add(queue)
        await self.run(ADMIT_WINDOW + 4)
        done = []
        self.walker.request(queue, WALK_FLUSH, lambda: done.append(1))
        await self.run_until(lambda: done, 100000, f"flush of queue {queue}")
        self.busy.discard(queue)
        self.deleting.discard(queue)

    async def drain(self):
        await self.settle()
        for queue in list(self.model.queues):
            if self.model.queues[queue].live():
                await self.flush(queue)
        await self.run(32)
        self.check_backlog()
        assert self.free_blocks == N_BLOCK, \
            f"{N_BLOCK - self.free_blocks} blocks pinned after every queue drained"


async def start(dut, seed):
    bench = Bench(dut, seed * 1000 + cocotb.RANDOM_SEED)
    await bench.reset()
    return bench
