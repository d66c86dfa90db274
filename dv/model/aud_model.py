# ============================================================================
# aud_model.py  Transaction-level reference model of the traffic manager
# ============================================================================

import math
from bisect import bisect_right
from collections import Counter, deque
from dataclasses import dataclass, field, replace

from .records import (AC_TIDS, CNT_MOD, DATA, DISABLED, DROPPED, EAPOL, EXPIRED, FLUSHED,
                      INVALID, MGMT, MPDU_LEN_MAX, N_AC, N_BLOCK, N_RADIO, N_STA, NO_STATION,
                      NONE, OK, RATE_MIN, RATE_RESET, REASON_NAME, RETRY_LIMIT, SN_MOD,
                      STATUS_NAME, TID_TO_AC, TXOP_SHORT, WIN_SIZE, WINDOW, BatchHeader,
                      BarRequest, Completion, Descriptor, MpduBeat, airtime, byte_budget,
                      mpdu_cost)
from .sched import Ledger, b2_bracket

# ============================================================================
# Timing allowances
# ============================================================================

STA_SETTLE     = 16    # station and AC commits, cycles before a request
RATE_SETTLE    = 64    # rate update, cycles before a request
DELETE_SETTLE  = 4     # delete, cycles before an ingress handshake
APB_SLACK      = 2     # APB access phase against the stamp taken by the testbench
ADMIT_LAG      = 12    # admitted descriptors not yet counted out of F
Q_LAG          = 64    # cycles a returned descriptor may still count in Q
BLOCK_SLACK    = 3     # partly used blocks a queue may pin beyond its own count
RELEASE_CYCLES = 64    # cycles a released descriptor may still hold its block
US_SLACK       = 2     # error of the microsecond estimate
VISIBLE        = 64    # admitted frame visible to the scheduler
LEAD_US        = 64    # scheduler lead before a TWT end or a head expiry
SETTLE_BASE    = 64    # settle bound of ring membership, fixed part
SETTLE_PER_STA = 4     # settle bound, cycles per enabled station
TWT_START_BASE = 64    # TWT period start until servable, fixed part
TWT_START_STA  = 8     # TWT period start until servable, cycles per enabled station
BUSY_SLACK     = 2000  # completion handshake and walk start after the testbench queues it
WALK_PER_FRAME = 4     # completion walk, cycles per frame of the batch
NO_STATION_LAG = 256   # cycles after a NO_STATION request before it is judged
CLOSE_SLACK    = 64    # cycles from the last beat of a batch to its close

FOREVER = 1 << 62

IRQ_INIT_DONE = 1 << 0
IRQ_DEL_DONE  = 1 << 1
IRQ_INVALID   = 1 << 2
IRQ_RATE_ERR  = 1 << 3


def irq_proto(radio):
    return 1 << (4 + radio)


class ModelError(AssertionError):
    pass


# ============================================================================
# Settings with history
# ============================================================================


class History:
    """A setting and the cycle of each change, to allow for settling times."""

    def __init__(self, value):
        self.changes = [(-FOREVER, value)]
        self.cycles = [-FOREVER]
        self.ordered = True

    def set(self, cycle, value):
        self.ordered = self.ordered and cycle >= self.cycles[-1]
        self.changes.append((cycle, value))
        self.cycles.append(cycle)

    @property
    def now(self):
        return self.changes[-1][1]

    def during(self, first, last):
        # Changes come in cycle order, so the values in force form one run
        if self.ordered:
            start = max(bisect_right(self.cycles, first) - 1, 0)
            end = bisect_right(self.cycles, last)
            return [value for _, value in self.changes[start:end]]
        values = []
        for index, (cycle, value) in enumerate(self.changes):
            following = self.changes[index + 1][0] if index + 1 < len(self.changes) else FOREVER
            if cycle <= last and following > first:
                values.append(value)
        return values


@dataclass(frozen=True)
class StationConfig:
    enable: bool = False
    radios: int = 0
    sleep: bool = False
    weight: int = 1
    max_bytes: int = 0
    max_mpdus: int = 1
    win: tuple = (0,) * 8
    twt_start: int = 0
    twt_duration: int = 0
    twt_interval: int = 0

    def window(self, tid):
        return WIN_SIZE[self.win[tid]]


@dataclass(frozen=True)
class AcConfig:
    txop: int = 64000
    quantum: int = 4000
    lifetime: int = 0
    retry: int = 7
    alpha: int = 0


def sta_refusal(sta, cfg, num_sta, deleting):
    """Why a station commit is refused, or None."""
    if sta >= num_sta:
        return "station not below NUM_STA"
    if cfg.weight == 0:
        return "weight 0"
    if cfg.max_mpdus == 0 or cfg.max_mpdus > 1024:
        return "MPDU limit out of range"
    if 3 in cfg.win:
        return "window code 3"
    if cfg.twt_duration and cfg.twt_interval < cfg.twt_duration:
        return "TWT interval below duration"
    if cfg.enable and deleting:
        return "enables a station under delete"
    return None


def ac_refusal(cfg):
    if cfg.txop == 0 or cfg.quantum == 0 or cfg.retry == 0:
        return "zero TXOP limit, quantum or retry limit"
    return None


def in_period(cfg, now_us):
    """Inside the service period as the scheduler sees it, which ends LEAD_US early."""
    if cfg.twt_duration == 0:
        return True
    offset = (now_us - cfg.twt_start) % (1 << 32)
    if offset >= 1 << 31:
        return False
    if cfg.twt_interval:
        offset %= cfg.twt_interval
    return offset + LEAD_US < cfg.twt_duration


def in_period_span(cfg, us_lo, us_hi):
    """in_period at every microsecond from us_lo to us_hi.

    The commit rules keep the duration within the interval, so a span that
    ends inside the lead-shortened period cannot cross into the next one.
    """
    if cfg.twt_duration == 0:
        return True
    offset = (us_lo - cfg.twt_start) % (1 << 32)
    if offset >= 1 << 31:
        return False
    if cfg.twt_interval:
        offset %= cfg.twt_interval
    return offset + (us_hi - us_lo) + LEAD_US < cfg.twt_duration


def in_service(cfg, now_us):
    if cfg.twt_duration == 0:
        return True
    offset = (now_us - cfg.twt_start) % (1 << 32)
    if offset >= 1 << 31:
        return False
    if offset < cfg.twt_duration:
        return True
    return cfg.twt_interval and offset % cfg.twt_interval < cfg.twt_duration


# ============================================================================
# Frames, queues and batches
# ============================================================================

QUEUED, RETRY, INFLIGHT, RELEASING, RETURNED = "queued", "retry", "inflight", "releasing", "returned"


class Frame:
    __slots__ = ("desc", "cycle", "state", "tentative", "may_admit", "admitted", "expect", "sn",
                 "failures", "send_key", "counted_lo", "counted_hi", "status", "deleted",
                 "returned_cycle", "judged", "passed", "walk")

    def __init__(self, desc, cycle):
        self.desc = desc
        self.cycle = cycle
        self.state = QUEUED
        self.tentative = set()   # immediate statuses still possible
        self.may_admit = False
        self.admitted = False    # known to be admitted
        self.expect = set()      # statuses allowed once releasing
        self.sn = None
        self.failures = 0
        self.send_key = None
        self.counted_lo = False
        self.counted_hi = False
        self.status = None
        self.deleted = False
        self.returned_cycle = None
        self.judged = False      # admission decided by the model
        self.passed = False      # passed over by a batch while admission was open
        self.walk = None         # completion walk that owes this frame's record

    @property
    def key(self):
        return (self.desc.sta, self.desc.tid)

    @property
    def lossless(self):
        return self.desc.cls in (MGMT, EAPOL)

    def __repr__(self):
        return (f"frame cookie {self.desc.cookie:#x} sta {self.desc.sta} tid {self.desc.tid}"
                f" {self.state} sn {self.sn}")


class Walk:
    """Records one completion walk still owes, and the walks that were owing at its completion.

    Walks run one at a time and wait for the egress port, so a walk that
    releases nothing can still end long after its completion, behind walks
    whose records are held by egress backpressure.
    """
    __slots__ = ("before", "pending", "done", "floor")

    def __init__(self, before):
        self.before = before
        self.pending = 0
        self.done = None
        self.floor = -FOREVER

    def earlier_end(self):
        """Cycle of the last record of the earlier walks, FOREVER while one still owes some."""
        waiting = []
        for walk in self.before:
            if walk.done is None:
                waiting.append(walk)
            else:
                self.floor = max(self.floor, walk.done)
        self.before = waiting
        return FOREVER if waiting else self.floor

    def finish(self, cycle):
        self.done = cycle
        self.earlier_end()


class Queue:
    def __init__(self, key):
        self.key = key
        self.walk = None
        self.fresh = deque()
        self.retries = []
        self.inflight = None
        self.next_sn = 0
        self.send_count = 0
        self.last_radio = None
        self.count_lo = 0
        self.count_hi = 0
        self.lag_returns = 0
        self.last_record_cycle = -FOREVER
        self.expired_count = 0
        self.expiry_bars = 0
        self.expired_cycle = None
        self.busy_until = -FOREVER
        self.last_batch = None
        self.bar_deferred = False
        self.bar_radio = None    # radio the deferred request waits for
        self.bar_owed = []       # completions whose deferred request must still be issued
        self.takes = []          # (request, header, last beat cycle, radio) of every batch

    def window_start(self, without=()):
        sent = ([] if self.inflight is None else self.inflight.frames) + self.retries
        sent = [frame for frame in sent if frame not in without]
        if sent:
            return min(sent, key=lambda frame: frame.send_key).sn
        return self.next_sn

    def order(self):
        yield from self.retries
        yield from self.fresh

    def window_starts(self, expired):
        """Window starts the block may hold, when it may have released expired head retries.

        expired(frame) tells whether a frame may be expired. The aging sweep can
        release such retries before the testbench sees their records.
        """
        starts = {self.window_start()}
        if self.inflight is not None:
            return starts
        for index, frame in enumerate(self.retries):
            if not expired(frame):
                break
            following = self.retries[index + 1:]
            starts.add(following[0].sn if following else self.next_sn)
        return starts

    def backlogged(self):
        return bool(self.retries or self.fresh)


@dataclass
class Batch:
    radio: int
    tag: int
    sta: int
    tid: int
    ac: int
    request_cycle: int
    header_cycle: int
    end_cycle: int
    frames: list
    size: int
    rates: list
    overhead: int
    txop: int
    measured: int = None
    completed: bool = False
    beat_cycles: list = field(default_factory=list)
    ba_index: int = None

    @property
    def sns(self):
        return [frame.sn for frame in self.frames]

    def estimate(self, code=None):
        return airtime(self.size, code or self.rates[-1], self.overhead)


# ============================================================================
# Model
# ============================================================================


class Model:
    """Checks what the block does at its ports against the specification.

    The scheduler's choices, the deficit limit B2 and the moment of internal
    events are not predicted. Where the specification leaves an outcome open,
    the model keeps every allowed outcome and narrows it when the ports show
    which one happened.
    """

    def __init__(self, log=None, keep_going=False):
        self.log = log
        self.keep_going = keep_going
        self.errors = []
        self.completion_count = None   # radio -> completions the block has accepted, mod 2^16
        self.reset(0)

    def reset(self, cycle):
        self.frames = {}
        self.queues = {}
        self.sta_cfg = {}
        self.ac_cfg = [History(AcConfig()) for _ in range(N_AC)]
        self.rates = {}
        self.enable = History(False)
        self.num_sta = History(N_STA)
        self.headroom = History(64)
        self.overhead = [History(640) for _ in range(N_RADIO)]
        self.tick_div = History(480)
        self.us_base = None
        self.tags = [0] * N_RADIO
        self.deletes = {}
        self.counters = {}
        self.bars_expected = []
        self.bars_optional = []
        self.bars_seen = []          # (radio, sta, tid, ssn, cycle)
        self.open_completions = deque()  # (batch, failed, cycle) before their walk
        self.owing_walks = []        # walks with records still to leave the egress port
        self.flushes = {}            # station -> flush walk of its running delete
        self.irq_must = 0
        self.irq_may = 0
        self.parked = []
        self.blocks_lo = 0
        self.blocks_hi = 0
        self.recent_releases = deque()
        self.returned = 0
        self.cycle = cycle
        self.stats = Counter()
        self.batches = []
        self.airtime_by_station = Counter()
        strict = getattr(self, "sched", None) is not None and self.sched.strict
        self.sched = Ledger(self.fail)
        self.sched.strict = strict
        self.no_station = []         # NO_STATION answers still to be judged
        self.latest = cycle

    def fail(self, message):
        """Stop the test, or with keep_going log the error and carry on to see later ones."""
        if not self.keep_going:
            raise ModelError(message)
        self.errors.append(message)
        if self.log:
            self.log.error("model: %s", message)

    # ========================================================================
    # Settings
    # ========================================================================

    def station(self, sta):
        if sta not in self.sta_cfg:
            self.sta_cfg[sta] = History(StationConfig())
        return self.sta_cfg[sta]

    def rate(self, sta, radio):
        if (sta, radio) not in self.rates:
            self.rates[(sta, radio)] = History(RATE_RESET)
        return self.rates[(sta, radio)]

    def queue(self, sta, tid):
        key = (sta, tid)
        if key not in self.queues:
            self.queues[key] = Queue(key)
        return self.queues[key]

    def deleting(self, sta, cycle):
        entry = self.deletes.get(sta)
        return entry is not None and entry[0] <= cycle and entry[1] is None

    def sta_commit(self, sta, cfg, cycle, refused):
        expected = sta_refusal(sta, cfg, self.num_sta.now, sta in self.deletes
                               and self.deletes[sta][1] is None)
        if bool(expected) != refused:
            self.fail(f"station {sta} commit {'refused' if refused else 'accepted'},"
                      f" expected {expected or 'accepted'}")
        if not refused:
            self.station(sta).set(cycle, cfg)
            if cfg.enable and sta in self.deletes:
                del self.deletes[sta]

    def ac_commit(self, ac, cfg, cycle, refused):
        expected = ac_refusal(cfg)
        if bool(expected) != refused:
            self.fail(f"AC {ac} commit {'refused' if refused else 'accepted'},"
                      f" expected {expected or 'accepted'}")
        if not refused:
            old = self.ac_cfg[ac].now
            self.ac_cfg[ac].set(cycle, cfg)
            if cfg.alpha != old.alpha:
                self._rejudge(cycle, ac)
            if cfg.retry != old.retry:
                self._retry_limit_changed(ac, cfg.retry, cycle)

    def set_headroom(self, cycle, value):
        self.headroom.set(cycle, value)
        self._rejudge(cycle)

    def rate_update(self, radio, sta, code, cycle):
        if code < RATE_MIN or radio == 3:
            self.irq_must |= IRQ_RATE_ERR
            return
        self.rate(sta, radio).set(cycle, code)

    def calibrate(self, cycle, now_us):
        self.us_base = (cycle, now_us, self.tick_div.now)

    def us_range(self, cycle):
        if self.us_base is None:
            return (-FOREVER, FOREVER)
        base_cycle, base_us, tick = self.us_base
        estimate = base_us + (cycle - base_cycle) // tick
        return (estimate - US_SLACK, estimate + US_SLACK)

    # ========================================================================
    # Lifetime
    # ========================================================================

    def expiry(self, frame, cycle, first_cycle=None):
        """(possible, certain) that a frame is expired at a cycle."""
        if frame.lossless:
            return False, False
        history = self.ac_cfg[TID_TO_AC[frame.desc.tid]]
        ever = [cfg.lifetime for cfg in history.during(frame.cycle, cycle)]
        settled = [cfg.lifetime for cfg in
                   history.during((first_cycle or cycle) - STA_SETTLE - APB_SLACK, cycle)]
        if self.us_base is None:
            return any(ever), False
        admit_lo, admit_hi = self.us_range(frame.cycle)
        now_lo, now_hi = self.us_range(cycle)
        most = now_hi // 1024 - admit_lo // 1024
        least = now_lo // 1024 - admit_hi // 1024
        possible = any(life and most > life for life in ever)
        certain = all(life and least > life for life in settled)
        return possible, certain

    # ========================================================================
    # Occupancy
    # ========================================================================

    def _blocks(self, queue):
        low = math.ceil(queue.count_lo / 4)
        high = math.ceil(queue.count_hi / 4) + (BLOCK_SLACK if queue.count_hi else 0)
        return low, high

    def _recount(self, frame):
        queue = self.queue(*frame.key)
        want_lo = frame.admitted and frame.state in (QUEUED, RETRY, INFLIGHT)
        want_hi = frame.may_admit and frame.state != RETURNED
        if want_lo == frame.counted_lo and want_hi == frame.counted_hi:
            return
        low, high = self._blocks(queue)
        queue.count_lo += int(want_lo) - int(frame.counted_lo)
        queue.count_hi += int(want_hi) - int(frame.counted_hi)
        frame.counted_lo, frame.counted_hi = want_lo, want_hi
        new_low, new_high = self._blocks(queue)
        self.blocks_lo += new_low - low
        self.blocks_hi += new_high - high

    def free_range(self, cycle):
        # Released descriptors may hold one block each until their grace ends
        recent = self.recent_releases
        while recent and recent[0] < cycle - RELEASE_CYCLES:
            recent.popleft()
        return (N_BLOCK - self.blocks_hi - ADMIT_LAG - len(recent), N_BLOCK - self.blocks_lo)

    def held(self):
        return [frame for frame in self.frames.values() if frame.state != RETURNED]

    def held_count(self):
        return len(self.frames) - self.returned

    # ========================================================================
    # Ingress
    # ========================================================================

    def ingress(self, word, cycle):
        desc = Descriptor.decode(word)
        if desc.cookie in self.frames:
            self.fail(f"testbench reused cookie {desc.cookie:#x}")
        frame = Frame(desc, cycle)
        self.frames[desc.cookie] = frame
        self.stats["ingress"] += 1

        # Validation
        invalid_certain = (desc.cls == 3 or desc.length == 0 or desc.length > MPDU_LEN_MAX
                           or desc.sta >= max(self.num_sta.during(cycle - APB_SLACK, cycle)))
        invalid_possible = invalid_certain or desc.sta >= min(
            self.num_sta.during(cycle - APB_SLACK, cycle))
        if not invalid_certain:
            enables = [cfg.enable for cfg in self.station(desc.sta).during(
                cycle - STA_SETTLE - APB_SLACK, cycle)]
            entry = self.deletes.get(desc.sta)
            if entry is not None:
                if cycle >= entry[0] + DELETE_SETTLE + APB_SLACK:
                    enables = [False]
                elif cycle >= entry[0] - APB_SLACK:
                    enables = enables + [False]
            invalid_certain = not any(enables)
            invalid_possible = invalid_possible or not all(enables)
        if invalid_possible:
            frame.tentative.add(INVALID)
            if invalid_certain:
                self.irq_must |= IRQ_INVALID
            self.irq_may |= IRQ_INVALID

        # Admission
        if not invalid_certain:
            if desc.cls == DATA:
                frame.judged = True
                verdict = self.admission(frame)
                if verdict != "admit":
                    frame.tentative.add(DROPPED)
                frame.may_admit = verdict != "drop"
            else:
                frame.may_admit = True

        frame.admitted = frame.may_admit and not frame.tentative
        if frame.may_admit:
            self.queue(*frame.key).fresh.append(frame)
            self.sched.backlog_maybe_kept(desc.sta, TID_TO_AC[desc.tid], cycle)
            frame.state = QUEUED
            if self.deleting(desc.sta, cycle + APB_SLACK + DELETE_SETTLE):
                frame.expect.add(FLUSHED)
        else:
            frame.state = RELEASING
            frame.expect = set(frame.tentative)
        self._recount(frame)
        self._retry_parked()

    def admission(self, frame):
        queue = self.queue(*frame.key)
        ac = TID_TO_AC[frame.desc.tid]
        cycle = frame.cycle
        headrooms = self.headroom.during(cycle - APB_SLACK, cycle + APB_SLACK)
        alphas = [cfg.alpha for cfg in self.ac_cfg[ac].during(cycle - STA_SETTLE - APB_SLACK,
                                                               cycle + APB_SLACK)]
        free_lo, free_hi = self.free_range(cycle)

        def admits(free, occupancy, headroom, alpha):
            if free <= headroom:
                return False
            room = 4 * (free - headroom)
            limit = room << alpha if alpha >= 0 else room >> -alpha
            return occupancy < limit

        # Returns of a walk leave Q once the walk has ended
        if cycle - queue.last_record_cycle > Q_LAG:
            queue.lag_returns = 0
        occupancy_hi = queue.count_hi + queue.lag_returns
        must = all(admits(free_lo, occupancy_hi, h, a) for h in headrooms for a in alphas)
        can = any(admits(free_hi, queue.count_lo, h, a) for h in headrooms for a in alphas)
        if must:
            return "admit"
        if not can:
            return "drop"
        return "either"

    def _rejudge(self, cycle, ac=None):
        """Widen the admission of descriptors accepted just before a HEADROOM or ALPHA write.

        The block applies the write a cycle before the testbench records it,
        so a descriptor up to APB_SLACK cycles older may already have seen it.
        """
        for frame in reversed(list(self.frames.values())):
            if frame.cycle < cycle - APB_SLACK:
                break
            if not frame.judged or frame.passed or frame.state == RETURNED or \
                    (ac is not None and TID_TO_AC[frame.desc.tid] != ac):
                continue
            # Judge as at the handshake, before the frame counted in its queue
            may_admit, admitted = frame.may_admit, frame.admitted
            frame.may_admit = frame.admitted = False
            self._recount(frame)
            verdict = self.admission(frame)
            frame.may_admit, frame.admitted = may_admit, admitted
            if frame.may_admit and verdict != "admit" and frame.state == QUEUED:
                frame.tentative.add(DROPPED)
                frame.admitted = False
            elif not frame.may_admit and verdict != "drop" and frame.state == RELEASING:
                queue = self.queue(*frame.key)
                later = [index for index, other in enumerate(queue.fresh)
                         if other.cycle > frame.cycle]
                queue.fresh.insert(later[0] if later else len(queue.fresh), frame)
                frame.state = QUEUED
                frame.may_admit = True
                frame.expect = set()
                if self.deleting(frame.desc.sta, frame.cycle + APB_SLACK + DELETE_SETTLE):
                    frame.expect.add(FLUSHED)
            self._recount(frame)

    # ========================================================================
    # Completion records
    # ========================================================================

    def egress(self, word, cycle):
        record = Completion.decode(word)
        frame = self.frames.get(record.cookie)
        if frame is None:
            self.parked.append((word, cycle))
            if len(self.parked) > 64:
                self.fail(f"completion record for an unknown descriptor: {record}")
            return
        self._check_record(frame, record, cycle)

    def _retry_parked(self):
        if not self.parked:
            return
        parked, self.parked = self.parked, []
        for word, cycle in parked:
            self.egress(word, cycle)

    def allowed_statuses(self, frame, cycle):
        if frame.state == RETURNED:
            return set()
        if frame.state == RELEASING:
            # The aging sweep can take a passed-over frame the model took as not admitted
            if frame.passed and frame.desc.cls == DATA and self.expiry(frame, cycle)[0]:
                return frame.expect | {EXPIRED}
            return set(frame.expect)
        if frame.state == INFLIGHT:
            return set()
        allowed = set(frame.tentative) | frame.expect
        if self.expiry(frame, cycle)[0]:
            allowed.add(EXPIRED)
        if frame.desc.sta in self.deletes:
            allowed.add(FLUSHED)
        return allowed

    def _check_record(self, frame, record, cycle):
        desc = frame.desc
        allowed = self.allowed_statuses(frame, cycle)
        if frame.state == RETURNED:
            self.fail(f"descriptor returned twice: {record}")
        if record.status not in allowed:
            names = sorted(STATUS_NAME[status] for status in allowed) or ["none yet"]
            self.fail(f"unexpected status: {record}, {frame.state}, allowed {', '.join(names)}")
        if (record.addr, record.length, record.sta, record.tid) != \
                (desc.addr, desc.length, desc.sta, desc.tid):
            self.fail(f"completion record fields differ from the descriptor: {record}")
        immediate = record.status in (INVALID, DROPPED)
        sn_valid = frame.sn is not None and not immediate
        if record.sn_valid != sn_valid or (sn_valid and record.sn != frame.sn):
            self.fail(f"sequence number of {record}, expected"
                      f" {frame.sn if sn_valid else 'none'}")
        failures = 0 if immediate else frame.failures
        if record.retry != failures:
            self.fail(f"retry count of {record}, expected {failures}")

        # Retire the frame
        queue = self.queue(*frame.key)
        self._unlink(frame)
        walk = frame.walk
        if walk is not None:
            frame.walk = None
            walk.pending -= 1
            if not walk.pending:
                walk.finish(cycle)
                self.owing_walks.remove(walk)
        if immediate:
            frame.may_admit = False
            frame.admitted = False
        else:
            frame.admitted = True
            self.recent_releases.append(cycle)
            if cycle - queue.last_record_cycle > Q_LAG:
                queue.lag_returns = 0
            queue.lag_returns += 1
            queue.last_record_cycle = cycle
        if record.status == EXPIRED and frame.sn is not None:
            queue.expired_count += 1
            if queue.expired_cycle is None:
                queue.expired_cycle = cycle
        if record.status in (EXPIRED, FLUSHED):
            ac = TID_TO_AC[desc.tid]
            if not any(True for tid in AC_TIDS[ac] for _ in self.queue(desc.sta, tid).order()):
                self.sched.backlog_gone(desc.sta, ac, certain=False)
        frame.state = RETURNED
        frame.status = record.status
        frame.returned_cycle = cycle
        self.returned += 1
        self._recount(frame)
        self.stats[STATUS_NAME[record.status]] += 1

        # Counters
        ac = TID_TO_AC[desc.tid]
        if record.status != INVALID:
            counts = self.counters.setdefault((desc.sta, ac), [0, 0, 0])
            counts[1 if record.status == DROPPED else 0] += 1

    # ========================================================================
    # Batches
    # ========================================================================

    def _station_problem(self, sta, tid, radio, ac, first, last):
        if TID_TO_AC[tid] != ac:
            return f"TID {tid} is not of AC {ac}"
        if sta >= max(self.num_sta.during(first - APB_SLACK, last)):
            return "station not below NUM_STA"
        entry = self.deletes.get(sta)
        if entry is not None and entry[0] + STA_SETTLE + APB_SLACK < first:
            return "station under delete"
        us_lo, us_hi = self.us_range(first)[0], self.us_range(last)[1]
        reasons = set()
        for cfg in self.station(sta).during(first - STA_SETTLE - APB_SLACK, last):
            if not cfg.enable:
                reasons.add("disabled")
            elif not cfg.radios >> radio & 1:
                reasons.add(f"radio {radio} not in mask")
            elif cfg.sleep:
                reasons.add("asleep")
            elif cfg.twt_duration and us_hi - us_lo < 64 and not any(
                    in_service(cfg, us) for us in range(us_lo, us_hi + 1)) and \
                    not self._twt_end_pending(sta, first, last, us_lo, us_hi):
                reasons.add("outside TWT service period")
            else:
                return None
        return ", ".join(sorted(reasons))

    def _twt_end_pending(self, sta, first, last, us_lo, us_hi):
        """Whether a TWT commit within the settle bound ended a period that was in service.

        Such a commit takes effect when the scheduler evaluates the station
        again (section 8.1), so a batch may still open it until then.
        """
        since = first - self.settle_bound() - STA_SETTLE - APB_SLACK
        return any(not old.twt_duration or any(in_service(old, us)
                                               for us in range(us_lo, us_hi + 1))
                   for old in self.station(sta).during(since, last))

    def batch(self, radio, ac, txop, request_cycle, beats):
        """Check one batch. beats holds (word, cycle) from the header on."""
        header = BatchHeader.decode(beats[0][0])
        header_cycle, end_cycle = beats[0][1], beats[-1][1]
        where = f"radio {radio} batch at cycle {header_cycle}"
        self.stats["batches"] += 1
        self.latest = max(self.latest, header_cycle)
        self._note_accepted(header_cycle)
        self.stats[f"reason_{REASON_NAME[header.reason]}"
                   if header.reason < len(REASON_NAME) else "reason_bad"] += 1

        if header.ac != ac:
            self.fail(f"{where}: header AC {header.ac}, request AC {ac}")
        if header.reason != NONE:
            if len(beats) != 1:
                self.fail(f"{where}: empty batch ({REASON_NAME[header.reason]}) with"
                          f" {len(beats)} beats")
            if header.tag != self.tags[radio]:
                self.fail(f"{where}: empty batch tag {header.tag}, expected {self.tags[radio]}")
            self._empty_batch(radio, ac, txop, request_cycle, header_cycle, header, where)
            return None
        if len(beats) < 2:
            self.fail(f"{where}: batch with reason 0 and no MPDU")
        if header.tag != self.tags[radio]:
            self.fail(f"{where}: tag {header.tag}, expected {self.tags[radio]}")
        self.tags[radio] = (header.tag + 1) % 256
        if False in self.enable.during(request_cycle - STA_SETTLE, request_cycle) and \
                True not in self.enable.during(request_cycle - STA_SETTLE, header_cycle):
            self.fail(f"{where}: batch while CTRL.ENABLE is clear")

        sta, tid = header.sta, header.tid
        problem = self._station_problem(sta, tid, radio, ac, request_cycle, header_cycle)
        if problem:
            self.fail(f"{where}: station {sta} TID {tid} not eligible: {problem}")
        queue = self.queue(sta, tid)
        if queue.inflight is not None:
            self.fail(f"{where}: station {sta} TID {tid} already has the batch of radio"
                      f" {queue.inflight.radio} tag {queue.inflight.tag} in flight")

        mpdus = [MpduBeat.decode(word) for word, _ in beats[1:]]
        cfgs = self.station(sta).during(request_cycle - STA_SETTLE - APB_SLACK, header_cycle)
        acs = self.ac_cfg[ac].during(request_cycle - STA_SETTLE - APB_SLACK, header_cycle)
        rates = self.rate(sta, radio).during(request_cycle - RATE_SETTLE - APB_SLACK, header_cycle)
        overheads = self.overhead[radio].during(request_cycle - APB_SLACK, header_cycle)
        budget = max(byte_budget(min(txop, cfg.txop), over, code)
                     for cfg in acs for over in overheads for code in rates)
        max_bytes = max(cfg.max_bytes for cfg in cfgs)
        max_mpdus = max(cfg.max_mpdus for cfg in cfgs)
        window = max(cfg.window(tid) for cfg in cfgs)
        starts = queue.window_starts(lambda frame: RETRY_LIMIT in frame.expect or self.expiry(
            frame, header_cycle, request_cycle)[0])

        # Walk the queue order
        order = list(queue.order())
        index = 0
        skipped = []
        taken = []
        size = 0
        next_sn = queue.next_sn
        for position, mpdu in enumerate(mpdus):
            while True:
                if index >= len(order):
                    self.fail(f"{where}: MPDU {position} (addr {mpdu.addr:#x} sn {mpdu.sn})"
                              f" is not the next frame of station {sta} TID {tid}")
                frame = order[index]
                if frame.desc.addr == mpdu.addr and frame.desc.length == mpdu.length:
                    break
                if frame.tentative and frame.state == QUEUED:
                    self._unlink(frame)
                    frame.state = RELEASING
                    frame.expect = set(frame.tentative)
                    frame.may_admit = False
                    frame.passed = True
                    self._recount(frame)
                    index += 1
                    continue
                if frame.state == RETRY and RETRY_LIMIT in frame.expect:
                    expired = self.expiry(frame, header_cycle, request_cycle)[0]
                    self._release(frame, {RETRY_LIMIT, EXPIRED} if expired else {RETRY_LIMIT})
                    index += 1
                    continue
                if position == 0 and self.expiry(frame, header_cycle, request_cycle)[0]:
                    skipped.append(frame)
                    index += 1
                    continue
                self.fail(f"{where}: MPDU {position} (addr {mpdu.addr:#x} sn {mpdu.sn}) out of"
                          f" order, expected {frame}")
            index += 1
            if self.expiry(frame, request_cycle)[1]:
                self.fail(f"{where}: expired frame sent: {frame}")
            if mpdu.mgmt != int(frame.lossless):
                self.fail(f"{where}: mgmt bit of {frame}")
            if frame.sn is None:
                if mpdu.retry or mpdu.sn != next_sn:
                    self.fail(f"{where}: new frame sent with sn {mpdu.sn} retry {mpdu.retry},"
                              f" expected sn {next_sn} retry 0")
                next_sn = (next_sn + 1) % SN_MOD
            elif not mpdu.retry or mpdu.sn != frame.sn:
                self.fail(f"{where}: retry sent with sn {mpdu.sn} retry {mpdu.retry},"
                          f" expected sn {frame.sn} retry 1")
            size += mpdu_cost(mpdu.length)
            taken.append(frame)

        if not any(all((mpdu.sn - start) % SN_MOD < window for mpdu in mpdus)
                   for start in starts):
            self.fail(f"{where}: sequence numbers {mpdus[0].sn} to {mpdus[-1].sn} outside the"
                      f" window of {window} from {sorted(starts)}")
        if header.ssn != mpdus[0].sn:
            self.fail(f"{where}: header ssn {header.ssn}, first MPDU sn {mpdus[0].sn}")
        if len(taken) > max_mpdus:
            self.fail(f"{where}: {len(taken)} MPDUs over the limit of {max_mpdus}")
        if size > max_bytes:
            self.fail(f"{where}: {size} bytes over the A-MPDU limit of {max_bytes}")
        if size > budget:
            self.fail(f"{where}: {size} bytes over the TXOP budget B1 = {budget}")

        # Deficit shown through B2, when only B2 can have stopped the batch
        costs = [mpdu_cost(frame.desc.length) for frame in taken]
        following = order[index] if index < len(order) else None
        stop = None
        if following is not None and self._only_b2(
                following, taken, size, request_cycle, header_cycle, queue, starts, cfgs, acs,
                rates, overheads, txop, tid):
            stop = mpdu_cost(following.desc.length)
        low, high = b2_bracket(costs, stop, overheads, rates)
        cap = self.deficit_cap(sta, ac)
        credit = self.credit(sta, ac)
        self.sched.take(radio, ac, sta, low, high, credit, cap, header_cycle, where)

        # Commit
        for frame in skipped:
            self._release(frame, {EXPIRED})
        for frame in taken:
            if frame.tentative:
                frame.tentative.clear()
                frame.admitted = True
            if frame.sn is None:
                frame.sn = queue.next_sn
                queue.next_sn = (queue.next_sn + 1) % SN_MOD
                frame.send_key = queue.send_count
                queue.send_count += 1
                queue.fresh.remove(frame)
            else:
                queue.retries.remove(frame)
            frame.expect = frame.expect - {RETRY_LIMIT}
            frame.state = INFLIGHT
            self._recount(frame)
        record = Batch(radio, header.tag, sta, tid, ac, request_cycle, header_cycle, end_cycle,
                       taken, size, rates, overheads[-1], txop,
                       beat_cycles=[cycle for _, cycle in beats])
        queue.inflight = record
        queue.last_radio = radio
        queue.takes.append((request_cycle, header_cycle, end_cycle, radio))
        self.batches.append(record)
        self.stats["mpdus"] += len(taken)

        # Close: the estimate is charged, and a station left without backlog loses its deficit
        self.sched.charge(radio, ac, sta, record.estimate(), cap, header_cycle)
        # The ring update that judges the backlog can come up to the settle bound after the close
        self._backlog_check(sta, ac, header_cycle, end_cycle + CLOSE_SLACK + self.settle_bound())
        self._judge_no_station()
        return record

    def _only_b2(self, following, taken, size, request_cycle, header_cycle, queue, starts, cfgs,
                 acs, rates, overheads, txop, tid):
        """Whether every limit but B2 would have let the following frame join the batch."""
        if following.tentative or following.cycle > request_cycle - VISIBLE:
            return False
        if not following.lossless and self.expiry(following, header_cycle, request_cycle)[0]:
            return False
        if len(set(cfgs)) > 1 or len(set(acs)) > 1:
            return False
        cfg = cfgs[0]
        total = size + mpdu_cost(following.desc.length)
        if len(taken) + 1 > cfg.max_mpdus or total > cfg.max_bytes:
            return False
        if total > min(byte_budget(min(txop, ac_cfg.txop), over, code)
                       for ac_cfg in acs for over in overheads for code in rates):
            return False
        sn = following.sn if following.sn is not None else \
            (queue.next_sn + sum(1 for frame in taken if frame.sn is None)) % SN_MOD
        if any((sn - start) % SN_MOD >= cfg.window(tid) for start in starts):
            return False
        return True

    def credit(self, sta, ac):
        return self.station(sta).now.weight * self.ac_cfg[ac].now.quantum

    def deficit_cap(self, sta, ac):
        return self.credit(sta, ac) + self.ac_cfg[ac].now.txop

    def _backlog_check(self, sta, ac, cycle, close):
        """A batch that leaves no frame of the AC, or only frames not yet in the buffer.

        close is the latest cycle at which the block judges the backlog.
        """
        held = [frame for tid in AC_TIDS[ac] for frame in self.queue(sta, tid).order()]
        if any(self._surely_held(frame, cycle, close) for frame in held):
            return
        recent = held or any(frame.desc.sta == sta and TID_TO_AC[frame.desc.tid] == ac
                             and frame.state not in (RETURNED, RELEASING, INFLIGHT)
                             for frame in self.frames_since(cycle - VISIBLE - 64))
        self.sched.backlog_gone(sta, ac, certain=not recent, close=close)

    def _surely_held(self, frame, cycle, close):
        """Whether the block surely holds a frame as backlog at a close between the cycles.

        A retry counts only once the walk of its completion is surely over, and
        a frame that may have expired or reached its retry limit may be gone.
        """
        if frame.cycle >= cycle - VISIBLE - 64 or frame.tentative:
            return False
        if RETRY_LIMIT in frame.expect or self.expiry(frame, close)[0]:
            return False
        if frame.state == RETRY:
            queue = self.queue(*frame.key)
            if queue.busy_until >= cycle:
                return False

            # Only an acceptance already dated counts, to keep that date unchanged
            index = getattr(queue, "completion_index", None)
            seen = getattr(queue, "accepted_seen", None)
            if index is None:
                return True
            return seen is not None and seen[0] == index and \
                seen[1] + BUSY_SLACK + WALK_PER_FRAME * len(queue.last_batch.frames) < cycle
        return True

    def frames_since(self, cycle):
        """Frames admitted at or after a cycle, newest first."""
        for frame in reversed(self.frames.values()):
            if frame.cycle < cycle:
                return
            yield frame

    def _possible_heads(self, queue, request_cycle, open_cycle):
        """(frame, window starts) of every frame the block may take as the head at a request.

        The lane judges expiry with the time unit of the request, so a frame not
        certainly expired then can be the head. Until the lane opens the queue,
        the aging sweep can release any frame at the head that may be expired,
        and the window start may or may not count the frames it releases.
        """
        heads = []
        gone = []
        starts = set()
        for frame in queue.order():
            starts.add(queue.window_start(without=gone))
            if not self.expiry(frame, request_cycle)[1]:
                heads.append((frame, set(starts)))
            if not self.expiry(frame, open_cycle, request_cycle)[0]:
                break
            gone.append(frame)
        return heads

    def _empty_batch(self, radio, ac, txop, request_cycle, header_cycle, header, where):
        reason = header.reason
        self.latest = max(self.latest, request_cycle)
        if reason == DISABLED:
            if True not in [not value for value in self.enable.during(
                    request_cycle - STA_SETTLE, request_cycle + 64)]:
                self.fail(f"{where}: DISABLED while CTRL.ENABLE is set")
            self._zero_fields(header, where)
            return
        if reason == NO_STATION:
            self._zero_fields(header, where)
            if True in self.enable.during(request_cycle - STA_SETTLE, request_cycle):
                self.no_station.append((request_cycle, radio, ac, where,
                                        self.servable(radio, ac, request_cycle)))
            self._judge_no_station()
            return
        if reason not in (TXOP_SHORT, WINDOW):
            self.fail(f"{where}: empty-batch reason {reason}, which is reserved or unknown")
            return

        sta, tid = header.sta, header.tid
        problem = self._station_problem(sta, tid, radio, ac, request_cycle, request_cycle + 64)
        if problem:
            self.fail(f"{where}: {REASON_NAME[reason]} for station {sta} TID {tid},"
                      f" not eligible: {problem}")
        queue = self.queue(sta, tid)
        if queue.inflight is not None:
            self.fail(f"{where}: {REASON_NAME[reason]} for station {sta} TID {tid} with a batch"
                      f" in flight")
        queue.takes.append((request_cycle, request_cycle, request_cycle, radio))
        cap = self.deficit_cap(sta, ac)
        self.sched.take(radio, ac, sta, None, None, self.credit(sta, ac), cap, request_cycle,
                        where)
        heads = self._possible_heads(queue, request_cycle, max(header_cycle, request_cycle + 64))
        if not heads:
            self.fail(f"{where}: {REASON_NAME[reason]} for an empty queue")
            return
        cfgs = self.station(sta).during(request_cycle - STA_SETTLE - APB_SLACK,
                                        request_cycle + 64)
        if reason == TXOP_SHORT:
            acs = self.ac_cfg[ac].during(request_cycle - STA_SETTLE - APB_SLACK, request_cycle)
            rates = self.rate(sta, radio).during(request_cycle - RATE_SETTLE - APB_SLACK,
                                                 request_cycle + 64)
            overheads = self.overhead[radio].during(request_cycle - APB_SLACK, request_cycle)
            budget = min(byte_budget(min(txop, cfg.txop), over, code)
                         for cfg in acs for over in overheads for code in rates)
            limit = min(budget, min(cfg.max_bytes for cfg in cfgs))
            if all(mpdu_cost(frame.desc.length) <= limit for frame, _ in heads):
                self.fail(f"{where}: TXOP_SHORT but every possible head frame costs at most"
                          f" {max(mpdu_cost(frame.desc.length) for frame, _ in heads)} bytes,"
                          f" within B1 {budget} and the byte limit")
        else:
            window = min(cfg.window(tid) for cfg in cfgs)
            sns = [queue.next_sn if frame.sn is None else frame.sn for frame, _ in heads]
            if all((sn - start) % SN_MOD < window
                   for sn, (_, starts) in zip(sns, heads) for start in starts):
                self.fail(f"{where}: WINDOW but every possible head frame (sn {sorted(set(sns))})"
                          f" lies inside the window")
        starts = set().union(*(starts for _, starts in heads))
        if header.ssn not in starts:
            self.fail(f"{where}: empty batch ssn {header.ssn}, window start {sorted(starts)}")

    # ========================================================================
    # Servable stations
    # ========================================================================

    def settle_bound(self):
        """Cycles within which ring membership reflects an event."""
        return SETTLE_PER_STA * max(self.num_sta.during(self.latest - 5000, self.latest)) \
            + SETTLE_BASE

    def twt_start_bound(self):
        """Cycles from a TWT period start until the station is servable."""
        return TWT_START_STA * max(self.num_sta.during(self.latest - 5000, self.latest)) \
            + TWT_START_BASE

    def linked_bound(self):
        """Cycles from an event at the ports until a station it makes servable is linked."""
        return self.settle_bound() + VISIBLE + STA_SETTLE + APB_SLACK + BUSY_SLACK

    def servable(self, radio, ac, cycle):
        """Station-TIDs certainly servable on a ring from the settle bound before a cycle on.

        Every doubt counts against servability, so that a NO_STATION answer is
        judged only against stations that were plainly servable.
        """
        first = cycle - self.settle_bound() - VISIBLE - STA_SETTLE - APB_SLACK
        found = set()
        num_sta = min(self.num_sta.during(first, cycle))
        us_hi = self.us_range(cycle)[1]
        taken = self._taken_reader()
        for (sta, tid), queue in list(self.queues.items()):
            if TID_TO_AC[tid] != ac or sta >= num_sta or sta in self.deletes:
                continue
            if queue.inflight is not None or queue.busy_until >= first:
                continue
            if not self._completion_walked(queue, cycle, first, taken):
                continue
            if any(header >= first for _, header, _, _ in queue.takes[-4:]):
                continue

            # Taken on this ring until its close, whichever TID was opened
            if any(end + CLOSE_SLACK >= first for other in AC_TIDS[ac]
                   for _, _, end, taker in getattr(self.queues.get((sta, other)), "takes", [])[-4:]
                   if taker == radio):
                continue
            if queue.last_record_cycle >= first:
                continue
            cfgs = self.station(sta).during(first, cycle)
            if not all(cfg.enable and cfg.radios >> radio & 1 and not cfg.sleep for cfg in cfgs):
                continue

            # A period start is seen by the TWT sweep, which takes longer than the settle bound
            if any(cfg.twt_duration for cfg in cfgs):
                twt_first = cycle - self.twt_start_bound() - STA_SETTLE - APB_SLACK
                twt_lo = self.us_range(twt_first)[0]
                if self.us_base is None or not all(
                        in_period_span(cfg, twt_lo, us_hi)
                        for cfg in self.station(sta).during(twt_first, cycle)):
                    continue
            head = next(iter(queue.order()), None)
            if head is None or head.tentative or head.cycle > first:
                continue
            if self._head_withheld_possible(queue, first, cycle):
                continue
            found.add((sta, tid))
        if not found:
            return found

        # Walks wait behind completion records still to leave the egress port
        backlog = sum(1 for frame in self.frames.values() if frame.state == RELEASING)
        for sta, tid in list(found):
            queue = self.queue(sta, tid)
            batch = queue.last_batch
            if batch is None:
                continue
            if queue.busy_until + WALK_PER_FRAME * backlog >= first or \
                    any(frame.state == RELEASING for frame in batch.frames):
                found.discard((sta, tid))
                continue

            # Its walk can end no earlier than those owing records at its completion
            walk_slack = BUSY_SLACK + WALK_PER_FRAME * len(batch.frames)
            if queue.walk is not None and queue.walk.earlier_end() + walk_slack >= first:
                found.discard((sta, tid))
        return found

    def _taken_reader(self):
        """Whether the block has accepted a completion, as (radio, index) -> bool.

        Each radio's count is read once and kept, so the reader serves one
        call of the model only, while simulated time stands still.
        """
        if self.completion_count is None:
            return None
        counts = {}

        def taken(radio, index):
            if radio not in counts:
                counts[radio] = self.completion_count(radio)
            return (counts[radio] - index) % 65536 < 32768
        return taken

    def _completion_walked(self, queue, cycle, first, taken):
        """Whether the last completion of a queue was accepted well before the settle bound.

        Completions wait in the radio's stream behind others for far longer
        than BUSY_SLACK when the walks back up, so the model asks the
        testbench. The acceptance is dated no earlier than the cycle it was
        first seen.
        """
        index = getattr(queue, "completion_index", None)
        if index is None or taken is None:
            return True
        seen = getattr(queue, "accepted_seen", None)
        if seen is None or seen[0] != index:
            if not taken(*index):
                return False
            seen = (index, cycle)
            queue.accepted_seen = seen
        return seen[1] + BUSY_SLACK + WALK_PER_FRAME * len(queue.last_batch.frames) < first

    def _head_withheld_possible(self, queue, first, cycle):
        """Whether the head frame, or a frame that may have become the head, may be withheld.

        Frames behind the head do not decide servability. A retry that may have
        reached its retry limit can already be gone, so the frame behind it is
        judged too.
        """
        for frame in queue.order():
            if not frame.lossless and self._withheld_possible(frame, first, cycle):
                return True
            if RETRY_LIMIT not in frame.expect and not frame.tentative:
                return False
        return False

    def _withheld_possible(self, frame, first, cycle):
        history = self.ac_cfg[TID_TO_AC[frame.desc.tid]]
        lifetimes = [cfg.lifetime for cfg in history.during(frame.cycle, cycle)]
        if not any(lifetimes):
            return False
        if self.us_base is None:
            return True
        admit_lo = self.us_range(frame.cycle)[0]
        lead_hi = self.us_range(cycle)[1] + LEAD_US
        most = lead_hi // 1024 - admit_lo // 1024
        return any(life and most > life for life in lifetimes)

    def _judge_no_station(self, final=False):
        """Judge NO_STATION answers once every batch taken before them has been seen."""
        waiting = []
        for entry in self.no_station:
            request_cycle, radio, ac, where, candidates = entry
            if not final and self.latest < request_cycle + NO_STATION_LAG:
                waiting.append(entry)
                continue
            left = set()
            for sta, tid in candidates:
                queue = self.queue(sta, tid)
                if any(taken <= request_cycle <= header + 64
                       for taken, header, _, _ in queue.takes):
                    continue
                left.add((sta, tid))
            if left:
                shown = ", ".join(f"station {sta} TID {tid}" for sta, tid in sorted(left)[:6])
                sta, tid = min(left)
                queue = self.queue(sta, tid)
                head = next(iter(queue.order()), None)
                self.fail(f"{where}: NO_STATION on ring ({radio}, {ac}) while {len(left)}"
                          f" station-TIDs were servable for the settle bound before the"
                          f" request: {shown}. First one: {len(queue.retries)} retries,"
                          f" {len(queue.fresh)} new, head admitted at"
                          f" {head.cycle if head else None}, batches (request, header)"
                          f" {queue.takes[-3:]}, busy until {queue.busy_until}")
        self.no_station = waiting

    def _zero_fields(self, header, where):
        fields = (header.sta, header.tid, header.ssn)
        if fields != (0, 0, 0):
            self.fail(f"{where}: {REASON_NAME[header.reason]} batch with station, TID and ssn"
                      f" {fields}, expected zeros")

    def _unlink(self, frame):
        queue = self.queue(*frame.key)
        if frame.state == QUEUED and frame in queue.fresh:
            queue.fresh.remove(frame)
        elif frame.state == RETRY and frame in queue.retries:
            queue.retries.remove(frame)

    def _release(self, frame, statuses):
        if frame.state in (QUEUED, RETRY):
            self._unlink(frame)
            frame.expect = set(statuses)
            frame.state = RELEASING
            frame.admitted = True
            frame.tentative.clear()
            self._recount(frame)

    # ========================================================================
    # Completions
    # ========================================================================

    def completion(self, batch, ssn, beats, bitmap, measured, cycle):
        """A matching completion sent by the radio. Returns the frames that failed."""
        queue = self.queue(batch.sta, batch.tid)
        if queue.inflight is not batch:
            self.fail(f"testbench completed a batch that is not in flight: {batch.sta}"
                      f" {batch.tid} tag {batch.tag}")
        if 1 <= (ssn - queue.next_sn) % SN_MOD <= 2047:
            self.irq_must |= irq_proto(batch.radio)
            self.irq_may |= irq_proto(batch.radio)
            beats = 0
        deleting = self.deleting(batch.sta, cycle)
        limits = [cfg.retry for cfg in self.ac_cfg[batch.ac].during(cycle - STA_SETTLE, cycle)]
        failed = []
        unsure = []
        for frame in batch.frames:
            acked = False
            if beats:
                offset = (frame.sn - ssn) % SN_MOD
                if offset < 64 * beats:
                    acked = bool(bitmap[offset // 64] >> (offset % 64) & 1)
                elif 1 <= (ssn - frame.sn) % SN_MOD <= 2047:
                    acked = True
            if acked:
                frame.state = RELEASING
                frame.expect = {OK}
            else:
                frame.failures += 1
                failed.append(frame)
                frame.state = RETRY
                at_limit = {frame.failures >= limit for limit in limits}
                if at_limit == {True}:
                    frame.expect = {RETRY_LIMIT}
                elif True in at_limit:
                    frame.expect = frame.expect | {RETRY_LIMIT}
                    unsure.append(frame)
            self._recount(frame)
        queue.inflight = None
        queue.busy_until = cycle + BUSY_SLACK + WALK_PER_FRAME * len(batch.frames)
        queue.last_batch = batch
        batch.completed = True
        self.latest = max(self.latest, cycle)
        self.sched.correct(batch.radio, batch.ac, batch.sta, batch.estimate(), measured,
                           self.deficit_cap(batch.sta, batch.ac), cycle)

        # Failures rejoin the queue head, so the new window start counts them
        for frame in failed:
            queue.retries.append(frame)
        queue.retries.sort(key=lambda frame: frame.send_key)
        # A frame at only one of the limits in force stays a retry, and may have
        # been released, so the window start with and without it are allowed
        limited = [frame for frame in failed if RETRY_LIMIT in frame.expect]
        certain = [frame for frame in limited
                   if frame.expect == {RETRY_LIMIT} and frame not in unsure]
        unsure = tuple(frame for frame in limited if frame not in certain)
        for frame in certain:
            queue.retries.remove(frame)
            frame.state = RELEASING
            self._recount(frame)
        walk = Walk(list(self.owing_walks))
        for frame in batch.frames:
            if frame.state == RELEASING:
                frame.walk = walk
                walk.pending += 1
        if walk.pending:
            self.owing_walks.append(walk)
        else:
            walk.finish(cycle)
        queue.walk = walk
        # A radio holds two requests. With two of its own unseen, this one may
        # wait until the radio has room, and then carries the window start in
        # force (section 6.4 as mended): it must still be issued, with any
        # window start, on the radio of the queue's last batch.
        waiting = sum(1 for pending in (self.bars_expected, self.bars_optional)
                      for other in pending if other[0] == batch.radio)
        # A request owed while the queue's request may still wait on another
        # radio may be merged into that one and leave there instead
        elsewhere = queue.bar_deferred and queue.bar_radio != batch.radio
        if queue.bar_deferred:
            self.bars_optional.append((queue.bar_radio, batch.sta, batch.tid,
                                       queue.window_start()))
        if limited:
            entry = (batch.radio, batch.sta, batch.tid, queue.window_start())
            if elsewhere:
                if certain and not unsure:
                    queue.bar_owed.append(batch)
                self.bars_optional.append(entry)
            elif waiting >= 2:
                queue.bar_deferred = True
                queue.bar_radio = batch.radio
                if certain and not unsure:
                    queue.bar_owed.append(batch)
                self.bars_optional.append(entry)
            elif certain and not unsure:
                self.bars_expected.append(entry)
            else:
                self.bars_optional.append(entry)
            if unsure:
                self.bars_optional.append((batch.radio, batch.sta, batch.tid,
                                           queue.window_start(without=unsure)))

        # A delete running flushes what the completion put back
        if deleting:
            for frame in list(queue.retries):
                if frame in failed:
                    self._release(frame, frame.expect | {FLUSHED})

        counts = self.counters.setdefault((batch.sta, batch.ac), [0, 0, 0])
        counts[2] += measured
        self.airtime_by_station[(batch.sta, batch.radio, batch.ac)] += measured
        self.stats["completions"] += 1
        if failed:
            self.open_completions.append([batch, failed, cycle, None])
        return failed

    def _note_accepted(self, cycle):
        """Date the acceptance of open completions no earlier than the cycle it is first seen."""
        taken = self._taken_reader()
        for entry in self.open_completions:
            batch = entry[0]
            if entry[3] is not None or batch.ba_index is None:
                continue
            if taken is None or taken(batch.radio, batch.ba_index):
                entry[3] = max(cycle, entry[2])
        self.open_completions = deque(
            entry for entry in self.open_completions if entry[3] is None or
            entry[3] + BUSY_SLACK + WALK_PER_FRAME * len(entry[0].frames) >= cycle)

    def _retry_limit_changed(self, ac, limit, cycle):
        """Widen the retry limit outcome of completions the block may not have walked yet.

        The block applies the limit in force when it processes a completion,
        which can be up to BUSY_SLACK cycles after it accepted it, and a
        completion can wait long in the radio stream before that.
        """
        self._note_accepted(cycle)

        # A frame that failed in two open completions belongs to the later one
        latest = {}
        for entry in self.open_completions:
            for frame in entry[1]:
                latest[id(frame)] = entry
        for entry in self.open_completions:
            batch, failed = entry[0], entry[1]
            if batch.ac != ac:
                continue
            queue = self.queue(batch.sta, batch.tid)
            for frame in failed:
                if latest[id(frame)] is not entry:
                    continue
                at_limit = frame.failures >= limit
                if frame.state == RETRY and at_limit and RETRY_LIMIT not in frame.expect:
                    frame.expect = frame.expect | {RETRY_LIMIT}
                    self.bars_optional.append((batch.radio, batch.sta, batch.tid,
                                               queue.window_start(without=(frame,))))
                    limited = tuple(other for other in failed if other.state == RETRY
                                    and RETRY_LIMIT in other.expect)
                    self.bars_optional.append((batch.radio, batch.sta, batch.tid,
                                               queue.window_start(without=limited)))
                elif frame.state == RELEASING and frame.expect == {RETRY_LIMIT} and \
                        not at_limit:
                    request = (batch.radio, batch.sta, batch.tid, queue.window_start())
                    queue.retries.append(frame)
                    queue.retries.sort(key=lambda other: other.send_key)
                    frame.state = RETRY
                    self._recount(frame)
                    # Kept at the new limit, so a request waiting for this
                    # completion is owed only for another frame at the limit
                    if not any(other.state == RELEASING and other.expect == {RETRY_LIMIT} or
                               other.state == RETURNED and other.status == RETRY_LIMIT
                               for other in failed):
                        queue.bar_owed = [owing for owing in queue.bar_owed
                                          if owing is not batch]
                    if request in self.bars_expected:
                        self.bars_expected.remove(request)
                        self.bars_optional.append(request)
                    self.bars_optional.append((batch.radio, batch.sta, batch.tid,
                                               queue.window_start()))

    def protocol_error(self, radio):
        self.irq_must |= irq_proto(radio)
        self.irq_may |= irq_proto(radio)
        self.stats["protocol_errors"] += 1

    def bar(self, radio, word, cycle):
        request = BarRequest.decode(word)
        entry = (radio, request.sta, request.tid, request.ssn)
        self.bars_seen.append(entry + (cycle,))
        queue = self.queues.get((request.sta, request.tid))

        # A request expected with its window start left ahead of the queue's
        # deferred one, which is only ever optional, so it settles nothing
        if entry in self.bars_expected:
            self.bars_expected.remove(entry)
            return
        deferred = queue is not None and queue.bar_deferred
        if deferred:
            queue.bar_deferred = False
        if queue is not None:
            queue.bar_owed = []
        if entry in self.bars_optional:
            self.bars_optional.remove(entry)
            return

        # Otherwise it follows a lifetime release, at most one per released frame
        where = (f"BlockAckReq on radio {radio}: station {request.sta} TID {request.tid}"
                 f" ssn {request.ssn}")
        if queue is None:
            self.fail(f"unexpected {where}, the queue never held a frame")
            return
        if deferred and radio in (queue.last_radio, queue.bar_radio):
            return
        candidates = queue.expired_count + sum(
            1 for frame in self.frames_of(queue.key)
            if frame.sn is not None and frame.state in (RETRY, QUEUED, RELEASING)
            and (EXPIRED in frame.expect or self.expiry(frame, cycle)[0]))
        if queue.expiry_bars >= candidates:
            self.fail(f"unexpected {where}, {queue.expiry_bars} already seen after"
                      f" {candidates} possible lifetime releases")
        if queue.last_radio is not None and radio != queue.last_radio:
            self.fail(f"{where}, expected on radio {queue.last_radio} of the last batch")
        if (queue.next_sn - request.ssn) % SN_MOD > 1024:
            self.fail(f"{where}, more than 1,024 behind next_sn {queue.next_sn}")
        queue.expiry_bars += 1

    def frames_of(self, key):
        return [frame for frame in self.frames.values()
                if frame.key == key and frame.state != RETURNED]

    # ========================================================================
    # Delete
    # ========================================================================

    def delete(self, sta, cycle, refused):
        running = any(entry[1] is None for entry in self.deletes.values())
        if running != refused:
            self.fail(f"delete of station {sta} {'refused' if refused else 'accepted'}"
                      f" with{'' if running else 'out'} a delete running")
        if refused:
            return
        self.deletes[sta] = [cycle, None]
        for frame in self.frames.values():
            if frame.desc.sta == sta and frame.state in (QUEUED, RETRY):
                frame.expect.add(FLUSHED)

        # Completions accepted during the delete wait behind its flush walks,
        # which run at the pace of the egress port. The single count stands
        # for the FLUSHED records, known only when the delete is done.
        flush = Walk([])
        flush.pending = 1
        self.owing_walks.append(flush)
        self.flushes[sta] = flush

    def delete_done(self, sta, cycle):
        entry = self.deletes.get(sta)
        if entry is None or entry[1] is not None:
            self.fail(f"delete of station {sta} finished without a start")
        entry[1] = cycle
        self.irq_must |= IRQ_DEL_DONE
        self.irq_may |= IRQ_DEL_DONE
        flush = self.flushes.pop(sta, None)
        for frame in self.frames.values():
            if frame.desc.sta != sta:
                continue
            if frame.state == INFLIGHT:
                self.fail(f"delete of station {sta} finished with {frame} in flight")
            if frame.state in (QUEUED, RETRY):
                self._unlink(frame)
                frame.state = RELEASING
                frame.expect = frame.expect | {FLUSHED} | frame.tentative
                self._recount(frame)
                if flush is not None and frame.walk is None:
                    frame.walk = flush
                    flush.pending += 1
        if flush is not None:
            flush.pending -= 1
            if not flush.pending:
                flush.finish(cycle)
                self.owing_walks.remove(flush)
        for tid in range(8):
            queue = self.queue(sta, tid)
            queue.bar_owed = []
            queue.fresh.clear()
            queue.retries.clear()
            queue.next_sn = 0
            queue.send_count = 0
        cfg = self.station(sta).now
        self.station(sta).set(cycle, replace(cfg, enable=False))
        self.sched.forget(sta)

    # ========================================================================
    # Quiescent checks
    # ========================================================================

    def tim_expected(self, radio):
        stations = set()
        for (sta, tid), queue in self.queues.items():
            cfg = self.station(sta).now
            if cfg.sleep and cfg.radios >> radio & 1 and (queue.retries or queue.fresh):
                stations.add(sta)
        return stations

    def counter_expected(self, sta, ac):
        counts = self.counters.get((sta, ac), [0, 0, 0])
        return [count % CNT_MOD for count in counts]

    def counter_clear(self, sta, ac):
        self.counters[(sta, ac)] = [0, 0, 0]

    def check_drained(self):
        """Every descriptor has come back, every BlockAckReq was seen."""
        self._judge_no_station(final=True)
        if self.errors:
            raise ModelError(f"{len(self.errors)} model errors, first: {self.errors[0]}")
        problems = []
        for frame in self.frames.values():
            if frame.state != RETURNED:
                problems.append(repr(frame))
        if problems:
            self.fail(f"{len(problems)} descriptors not returned: {', '.join(problems[:8])}")
        if self.parked:
            self.fail(f"{len(self.parked)} completion records for unknown descriptors")
        if self.bars_expected:
            self.fail(f"BlockAckReq requests never seen (radio, sta, tid, ssn):"
                      f" {self.bars_expected[:8]}")
        owed = [queue.key for queue in self.queues.values() if queue.bar_owed]
        if owed:
            self.fail(f"deferred BlockAckReq requests never issued (sta, tid): {owed[:8]}")
        # With both request slots of a radio waiting, the request of a lifetime
        # release can leave merged with the one of the next completion
        merged = {}
        for _, sta, tid, _, cycle in self.bars_seen:
            merged[(sta, tid)] = max(merged.get((sta, tid), -FOREVER), cycle)
        for queue in self.queues.values():
            late = merged.get(queue.key, -FOREVER) >= (queue.expired_cycle or 0) - BUSY_SLACK
            if queue.expired_count and not queue.expiry_bars and not late:
                self.fail(f"no BlockAckReq after an expired frame with a sequence number on"
                          f" station {queue.key[0]} TID {queue.key[1]}")

    def summary(self):
        return ", ".join(f"{name} {count}" for name, count in sorted(self.stats.items()))
