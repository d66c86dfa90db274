# ============================================================================
# radio.py  Radio MAC and originator models for the receive inputs
# ============================================================================

import math
from collections import deque

import cocotb
from cocotb.triggers import Event

from rx_model.records import ANS_OK, BAR, HALF, MPDU, PAGE_SNS, WIN_SIZE, sn_add, sn_dist

AMPDU_MAX   = 64
RETRY_LIMIT = 7
LENGTHS     = (100, 1500)


def length_of(rng):
    """Mostly full-size frames with a share of short ones (TCP acknowledgements)."""
    return rng.choice(LENGTHS) if rng.random() < 0.3 else rng.randint(200, 1500)


# ============================================================================
# Originator
# ============================================================================


class Originator:
    """Transmit side of one station-TID, or of a station's non-QoS class.

    With an agreement it keeps a transmit window of the agreement's size,
    starting at the oldest frame not yet acknowledged, and sends only inside
    it. Without one it sends one frame per PPDU and learns the outcome from
    the Ack at once.
    """

    def __init__(self, sta, tid, win_code=None, ssn=0, qos=1, mgmt=0, retry_limit=RETRY_LIMIT):
        self.sta = sta
        self.tid = tid
        self.win_code = win_code
        self.window = WIN_SIZE[win_code] if win_code is not None else 1
        self.qos = qos
        self.mgmt = mgmt
        self.retry_limit = retry_limit
        self.start = ssn
        self.next_sn = ssn
        self.tries = {}
        self.backlog = 0
        self.bar_due = False
        self.bar_sent = None
        self.sent = 0
        self.given_up = 0

    @property
    def agreement(self):
        return self.win_code is not None

    @property
    def clean(self):
        return not self.tries and not self.backlog and not self.bar_due and self.bar_sent is None

    def plan(self, limit):
        """Sequence numbers of the next PPDU, resent frames first: [(sn, resent)]."""
        if not self.agreement:
            limit = 1
        frames = [(sn, True) for sn in sorted(self.tries, key=lambda sn: sn_dist(sn, self.start))]
        frames = frames[:limit]
        while (len(frames) < limit and self.backlog
               and sn_dist(self.next_sn, self.start) < self.window):
            frames.append((self.next_sn, False))
            self.tries[self.next_sn] = 0
            self.next_sn = sn_add(self.next_sn, 1)
            self.backlog -= 1
        return frames

    def transmitted(self, sn, received):
        """Count one transmission. Without an agreement the Ack settles it at once."""
        self.tries[sn] += 1
        self.sent += 1
        if not self.agreement:
            if received:
                del self.tries[sn]
            else:
                self._maybe_give_up(sn)
            self._advance()

    def absorb(self, answer):
        """Take a BlockAck answer: acknowledged frames leave the transmit window.

        Frames before the answer's SSN are taken as done, because the
        recipient's window has passed them. A BlockAckReq counts as taken
        once an answer starts at or after its SSN, and is sent again
        otherwise, as it may have been lost.
        """
        if self.bar_sent is not None:
            taken = answer.status == ANS_OK and sn_dist(answer.ssn, self.bar_sent) < HALF
            self.bar_due = self.bar_due or not taken
            self.bar_sent = None
        size = WIN_SIZE[answer.header.size]
        for sn in list(self.tries):
            if not self.tries[sn]:
                continue
            distance = sn_dist(sn, answer.ssn)
            if answer.status == ANS_OK and (distance >= HALF or
                                            (distance < size and answer.bitmap >> distance & 1)):
                del self.tries[sn]
            else:
                self._maybe_give_up(sn)
        self._advance()

    def _maybe_give_up(self, sn):
        if self.tries[sn] >= self.retry_limit:
            del self.tries[sn]
            self.given_up += 1
            self.bar_due = self.agreement

    def _advance(self):
        if self.tries:
            self.start = min(self.tries, key=lambda sn: sn_dist(sn, self.start))
        else:
            self.start = self.next_sn


# ============================================================================
# Session groups
# ============================================================================


class Group:
    """Sessions of one radio: a few receive in turn, the others wait in a pool.

    A session stays in the active set for one visit, which brings a random
    number of new MSDUs, and leaves once every frame of the visit is
    acknowledged or given up. The first session of the pool then takes its
    place. Visits of random length keep the sessions' turns out of step.
    """

    def __init__(self, rng, originators, active, visit=(64, 512)):
        self.rng = rng
        self.visit = visit
        self.pool = deque(originators)
        self.active = []
        self.turn = 0
        self.finishing = False
        self.visits = 0
        for _ in range(min(active, len(self.pool))):
            self.active.append(self._join())

    def _join(self):
        originator = self.pool.popleft()
        originator.backlog = self.rng.randint(*self.visit)
        self.visits += 1
        return originator

    def next(self):
        if not self.active:
            return None
        self.turn %= len(self.active)
        originator = self.active[self.turn]
        self.turn += 1
        return originator

    def settle(self, originator):
        if not originator.clean or originator not in self.active:
            return
        index = self.active.index(originator)
        self.pool.append(originator)
        if self.finishing or not self.pool:
            del self.active[index]
            if index < self.turn:
                self.turn -= 1
        else:
            self.active[index] = self._join()

    def finish(self):
        """No new MSDUs from now on, and sessions leave as their windows clear."""
        self.finishing = True
        for originator in self.active:
            originator.backlog = 0
        for originator in list(self.active):
            self.settle(originator)

    @property
    def done(self):
        return not self.active


# ============================================================================
# Frames held by the rules of the reorder window
# ============================================================================


class HoldTracker:
    """Frames that the window rules hold, from the records as handed over.

    Reorder timeouts and NO_SPACE are not modelled, so the counts hold only
    while no timeout fires and every record gets its reservation. Records of
    one session must come from one radio, so that their order is the
    processing order. With pages set it also keeps the fewest pages of 64
    sequence numbers that could hold the frames.
    """

    def __init__(self, pages=False):
        self.sessions = {}
        self.count_pages = pages
        self.held = 0
        self.peak = 0
        self.pages = 0
        self.pages_peak = 0

    def add(self, sta, tid, window, ssn):
        self.sessions[(sta, tid)] = {"start": ssn, "window": window, "held": set(), "pages": 0}

    def record(self, record):
        if not record.qos or record.fragment:
            return
        state = self.sessions.get((record.sta, record.tid))
        if state is None:
            return
        held = state["held"]
        before = len(held)
        start = state["start"]
        sn = record.sn
        distance = sn_dist(sn, start)
        if record.kind == BAR:
            if 0 < distance < HALF:
                start = self._release(held, start, sn)
        elif distance == 0:
            start = self._release(held, sn_add(sn, 1), sn_add(sn, 1))
        elif distance < state["window"]:
            held.add(sn)
        elif distance < HALF:
            start = self._release(held, start, sn_add(sn, 1 - state["window"]))
            if sn == start:
                start = self._release(held, sn_add(sn, 1), sn_add(sn, 1))
            else:
                held.add(sn)
        state["start"] = start

        self.held += len(held) - before
        self.peak = max(self.peak, self.held)
        if self.count_pages:
            pages = self.cover(start, held)
            self.pages += pages - state["pages"]
            state["pages"] = pages
            self.pages_peak = max(self.pages_peak, self.pages)

    @staticmethod
    def _release(held, start, new_start):
        """Drop the held frames before new_start, then the run from new_start."""
        limit = sn_dist(new_start, start)
        if limit:
            for sn in [sn for sn in held if sn_dist(sn, start) < limit]:
                held.discard(sn)
        start = new_start
        while start in held:
            held.discard(start)
            start = sn_add(start, 1)
        return start

    @staticmethod
    def cover(start, held):
        """Fewest runs of 64 sequence numbers that cover the held frames."""
        count = 0
        end = None
        for distance in sorted(sn_dist(sn, start) for sn in held):
            if end is None or distance >= end:
                count += 1
                end = distance + PAGE_SNS
        return count

    def held_of(self, sta, tid):
        return set(self.sessions[(sta, tid)]["held"])

    def start_of(self, sta, tid):
        return self.sessions[(sta, tid)]["start"]


# ============================================================================
# Radio
# ============================================================================


class Radio:
    """One radio MAC: A-MPDUs of its sessions, then a BlockAck query each.

    For each PPDU it takes the next session of its group, resends the
    frames that the last answer did not acknowledge, fills up with new
    frames inside the transmit window and hands over every MPDU that was
    not lost. Lost frames are simply not handed over. With wait_handover
    clear, the records go to the input queue at the air rate and the query
    follows the PPDU's air time, whether the engine took them or not, as a
    MAC must answer a SIFS after the PPDU. Its receive FIFO then holds at
    most fifo records, and frames that find it full are lost.
    """

    def __init__(self, env, index, group, loss=0.1, retry_loss=None, duplicate=0.0, bar=0.0,
                 rate=None, size=None, query=True, wait_handover=True, fifo=256,
                 ampdu=AMPDU_MAX, tracker=None):
        self.env = env
        self.index = index
        self.group = group
        self.rng = env.rng
        self.loss = loss
        self.retry_loss = loss if retry_loss is None else retry_loss
        self.duplicate = duplicate
        self.bar = bar
        self.rate = rate
        self.size = size
        self.query = query
        self.wait_handover = wait_handover
        self.fifo = fifo
        self.ampdu = ampdu
        self.tracker = tracker

        self.running = False
        self.stopped = Event()
        self.paced_from = None
        self.offered = 0
        self.handshakes = []
        self.answers = []
        self.ppdus = 0
        self.lost = 0
        self.fifo_drops = 0
        self.duplicates = 0
        self.bars = 0
        self.queued = 0
        self.inflight = deque()

    # ========================================================================
    # Control
    # ========================================================================

    def start(self):
        self.running = True
        self.stopped.clear()
        cocotb.start_soon(self._run())

    def pace(self, rate):
        """Offer records at this many per cycle from now on, or at full rate for None."""
        self.rate = rate
        self.paced_from = (self.env.cycle, self.offered)

    async def _run(self):
        while self.running:
            originator = self.group.next()
            if originator is None:
                break
            await self.ppdu(originator)
            self.group.settle(originator)
        self.running = False
        self.stopped.set()

    # ========================================================================
    # One PPDU
    # ========================================================================

    def _record(self, originator, sn, retry):
        return self.env.mpdu(originator.sta, originator.tid, sn, qos=originator.qos,
                             mgmt=originator.mgmt, retry=int(retry), length=length_of(self.rng))

    def _bar(self, originator):
        self.bars += 1
        return self.env.bar(originator.sta, originator.tid, originator.start)

    async def ppdu(self, originator):
        records = []
        if originator.agreement and (originator.bar_due or self.rng.random() < self.bar):
            originator.bar_due = False
            originator.bar_sent = originator.start
            records.append(self._bar(originator))
        for sn, resent in originator.plan(self.ampdu):
            received = self.rng.random() >= (self.retry_loss if resent else self.loss)
            originator.transmitted(sn, received)
            if not received:
                self.lost += 1
                continue
            records.append(self._record(originator, sn, resent))
            if self.rng.random() < self.duplicate:
                self.duplicates += 1
                records.append(self._record(originator, sn, True))
        self.ppdus += 1

        if self.wait_handover:
            for record in records:
                await self._paced()
                await self._send(record)
        else:
            await self._air(records)

        if originator.agreement and self.query:
            size = originator.win_code if self.size is None else self.size(originator)
            answer = await self.env.query(self.index, originator.sta, originator.tid, size)
            self.answers.append((originator, answer))
            originator.absorb(answer)

    async def _send(self, record):
        self.offered += 1
        cycle = await self.env.send(self.index, record)
        self._handed_over(record, cycle)
        return cycle

    def _handed_over(self, record, cycle):
        self.handshakes.append((cycle, record.kind))
        if self.tracker is not None:
            self.tracker.record(record)

    async def _air(self, records):
        """Records at one per cycle of air time into the receive FIFO."""
        for record in records:
            if self.queued >= self.fifo:
                self.fifo_drops += 1
            else:
                self.queued += 1
                self.offered += 1
                pending = self.env.send_nowait(self.index, record)
                self.inflight.append(pending)
                cocotb.start_soon(self._collect(pending))
            await self.env.cycles(1)

    async def _collect(self, pending):
        # Handshakes are taken strictly in order, whichever waiter wakes first
        await pending.done.wait()
        while self.inflight and self.inflight[0].done.is_set():
            head = self.inflight.popleft()
            self.queued -= 1
            if head.cycle is not None:
                self._handed_over(head.record, head.cycle)

    async def _paced(self):
        if self.rate is None:
            return
        start_cycle, start_offered = self.paced_from
        wait = math.ceil(start_cycle + (self.offered - start_offered) / self.rate - self.env.cycle)
        if wait > 0:
            await self.env.cycles(wait)


# ============================================================================
# Helpers
# ============================================================================


def mpdus_between(radios, start, end):
    return sum(1 for radio in radios for cycle, kind in radio.handshakes
               if kind == MPDU and start <= cycle < end)
