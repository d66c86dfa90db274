# ============================================================================
# sched.py  Deficit ledger of the scheduler rings
# ============================================================================

import math
from dataclasses import dataclass, field
from fractions import Fraction

from .records import N_RADIO, mpdu_cost

ESTIMATE_ERROR = Fraction(5, 10000)
UNIT_SLACK     = 2       # 1/16 us, fraction bits dropped by B2 and the estimate
CREDIT_SEARCH  = 64
APPLY_SLACK    = 4000    # cycles from a completion sent to its correction in the deficit


class LedgerError(AssertionError):
    pass


@dataclass
class Entry:
    """What the testbench knows of one station's deficit on one ring.

    The deficit lies in [low, high] apart from credits not yet seen and
    corrections still pending. Credits are counted as a range, narrowed when
    a batch cut by B2 shows the deficit.
    """
    low: Fraction = Fraction(0)
    high: Fraction = Fraction(0)
    credits_low: int = 0
    credits_high: int = 0
    trusted: bool = True
    takes: int = 0
    last_close: float = -math.inf
    pending: list = field(default_factory=list)   # [sent cycle, delta, error, known order]
    lost: tuple = None       # (low, high, latest judging cycle) before a certain loss
    log: list = field(default_factory=list)

    def widen(self, low, high):
        self.low = min(self.low, low)
        self.high = max(self.high, high)


class Ledger:
    """Deficits, credits and bound checks per (radio, AC, station).

    Charges are applied at each batch and corrections once they are surely in
    the deficit that a later placement read. A batch gives the deficit at its
    take as a bracket through B2, and the ledger takes the number of credits
    between two takes to be whatever fits that bracket. With strict set, a
    bracket that no credit count fits fails the test.
    """

    def __init__(self, fail, apply_slack=APPLY_SLACK):
        self.fail = fail
        self.apply_slack = apply_slack
        self.entries = {}
        self.strict = False
        self.mismatches = []
        self.takes = []          # (cycle, radio, ac, sta, low, high, credits)

    def entry(self, radio, ac, sta):
        key = (radio, ac, sta)
        if key not in self.entries:
            self.entries[key] = Entry()
        return self.entries[key]

    def forget(self, sta):
        """Unknown state after a delete."""
        for key, entry in self.entries.items():
            if key[2] == sta:
                entry.trusted = False

    # ========================================================================
    # Events
    # ========================================================================

    def _settle_corrections(self, entry, cap):
        """Fold in the corrections that a placement after them has surely read."""
        waiting = []
        for sent, delta, error, ordered in entry.pending:
            if sent + self.apply_slack >= entry.last_close:
                waiting.append([sent, delta, error, ordered])
                continue
            if ordered:
                low, high = delta - error, delta + error
            else:
                low, high = min(0, delta - error), max(0, delta + error)
            entry.low = max(-cap, min(cap, entry.low + low))
            entry.high = max(-cap, min(cap, entry.high + high))
        entry.pending = waiting

    def take(self, radio, ac, sta, low, high, credit, cap, cycle, where):
        """A take whose batch shows low <= D < high (high None when open)."""
        entry = self.entry(radio, ac, sta)
        entry.takes += 1
        self._settle_corrections(entry, cap)
        below = sum(min(0, delta - error) for _, delta, error, _ in entry.pending)
        above = sum(max(0, delta + error) for _, delta, error, _ in entry.pending)

        # Deficit bound
        if low is not None and low > cap + UNIT_SLACK:
            self.fail(f"{where}: station {sta} deficit on ring ({radio}, {ac}) at least {low}"
                      f" units of 1/16 us, above the bound {cap}")
        seen_low = -cap if low is None else low - UNIT_SLACK
        seen_high = cap if high is None else high + UNIT_SLACK

        # Credits since the last take
        fits = []
        for count in range(CREDIT_SEARCH):
            # Each credit saturates at the bound
            top = min(entry.high + count * credit, cap)
            bottom = min(entry.low + count * credit, cap)
            if bottom + below > seen_high:
                break
            if top + above >= seen_low:
                fits.append((count, max(bottom, seen_low - above), min(top, seen_high - below)))
        if not entry.trusted:
            entry.low, entry.high = max(seen_low - above, -cap), min(seen_high - below, cap)
            entry.credits_high += CREDIT_SEARCH
            entry.trusted = True
            counts = None
        elif not fits:
            message = (f"{where}: station {sta} on ring ({radio}, {ac}) shows a deficit in"
                       f" [{float(seen_low):.1f}, {float(seen_high):.1f}], which no credit count"
                       f" fits from [{float(entry.low):.1f}, {float(entry.high):.1f}] with"
                       f" pending corrections of {float(below):.1f} to {float(above):.1f} and"
                       f" credit {credit}, after {entry.log[-3:]}")
            self.mismatches.append(message)
            if self.strict:
                self.fail(message)
            entry.low, entry.high = max(seen_low - above, -cap), min(seen_high - below, cap)
            entry.credits_high += CREDIT_SEARCH
            counts = None
        else:
            entry.low = min(fit[1] for fit in fits)
            entry.high = max(fit[2] for fit in fits)
            entry.credits_low += fits[0][0]
            entry.credits_high += fits[-1][0]
            counts = (fits[0][0], fits[-1][0])
        entry.log.append((cycle, counts, round(float(entry.low), 1), round(float(entry.high), 1)))
        self.takes.append((cycle, radio, ac, sta, low, high, counts))
        return counts

    def charge(self, radio, ac, sta, estimate, cap, cycle):
        entry = self.entry(radio, ac, sta)
        error = estimate * ESTIMATE_ERROR + 1
        entry.low = max(-cap, entry.low - estimate - error)
        entry.high = max(-cap, min(cap, entry.high - estimate + error))
        entry.last_close = cycle

    def correct(self, radio, ac, sta, estimate, measured, cap, cycle):
        """A completion sent, whose correction the block applies some cycles later."""
        entry = self.entry(radio, ac, sta)
        error = estimate * ESTIMATE_ERROR + 1
        entry.pending.append([cycle, estimate - measured, error, True])

    def backlog_gone(self, sta, ac, certain, close=None):
        """The station had no backlog of the AC, so it may have lost its deficits.

        close is the latest cycle at which the block can have judged a certain loss.
        """
        for radio in range(N_RADIO):
            entry = self.entries.get((radio, ac, sta))
            if entry is None:
                continue

            # A correction may have come before the loss or after it
            for item in entry.pending:
                item[3] = False
            # A negative deficit is kept
            if certain:
                entry.lost = (entry.low, entry.high, close)
                entry.low, entry.high = min(entry.low, Fraction(0)), min(entry.high, Fraction(0))
            else:
                entry.widen(min(entry.low, Fraction(0)), min(entry.high, Fraction(0)))

    def backlog_maybe_kept(self, sta, ac, cycle):
        """A frame admitted before the loss was judged may have kept the deficit."""
        for radio in range(N_RADIO):
            entry = self.entries.get((radio, ac, sta))
            if entry is None or entry.lost is None:
                continue
            low, high, close = entry.lost
            if cycle <= close:
                entry.widen(low, high)
            entry.lost = None

    # ========================================================================
    # Queries for the tests
    # ========================================================================

    def credits(self, radio, ac, sta):
        entry = self.entry(radio, ac, sta)
        return entry.credits_low, entry.credits_high

    def credit_spread(self, radio, ac, stations):
        """Largest lead in credits of one station over another, as far as the ledger can tell."""
        worst, pair = -math.inf, None
        for first in stations:
            for second in stations:
                if first == second:
                    continue
                lead = self.credits(radio, ac, first)[0] - self.credits(radio, ac, second)[1]
                if lead > worst:
                    worst, pair = lead, (first, second)
        return worst, pair


def b2_bracket(costs, following, overheads, codes):
    """Deficit bracket [low, high) shown by a batch of these MPDU costs.

    low comes from the MPDUs after the first, which B2 admitted. high comes
    from the frame that followed when only B2 can have stopped the batch
    (following is its cost, or None). Either is None when the batch shows
    nothing.
    """
    low = high = None
    if len(costs) >= 2:
        size = sum(costs)
        low = min(math.ceil(overhead + Fraction(512 * size, code))
                  for overhead in overheads for code in codes)
    if following is not None:
        size = sum(costs) + following
        high = max(math.ceil(overhead + Fraction(512 * size, code))
                   for overhead in overheads for code in codes)
    return low, high


# ============================================================================
# Reference ring
# ============================================================================


class RingReference:
    """One ring under the placement rule, with every station always backlogged.

    It predicts the deficit of each station at each take, the credits per
    round and the airtime shares that follow from them.
    """

    def __init__(self, quantum, txop, overhead):
        self.quantum = quantum
        self.txop = txop
        self.overhead = overhead
        self.stations = {}
        self.current = []
        self.next = []
        self.round = 1
        self.taken = None

    def join(self, sta, weight, code, length, max_mpdus=1024):
        self.stations[sta] = dict(weight=weight, code=code, cost=mpdu_cost(length),
                                  max_mpdus=max_mpdus, deficit=Fraction(0), credit_round=0,
                                  credits=0, airtime=Fraction(0))
        self.place(sta)

    def cap(self, sta):
        return self.stations[sta]["weight"] * self.quantum + self.txop

    def credit(self, sta, credit_round):
        entry = self.stations[sta]
        entry["deficit"] = min(entry["deficit"] + entry["weight"] * self.quantum, self.cap(sta))
        entry["credit_round"] = credit_round
        entry["credits"] += 1

    def place(self, sta):
        entry = self.stations[sta]
        if entry["credit_round"] < self.round:
            self.credit(sta, self.round)
        if entry["credit_round"] == self.round + 1:
            self.next.append(sta)
        elif entry["deficit"] > 0:
            self.current.append(sta)
        else:
            self.credit(sta, self.round + 1)
            self.next.append(sta)

    def take(self, swap_while_taken=False):
        """Take the head of the current list, swapping first when it is empty.

        With swap_while_taken the lists also swap as soon as a take empties
        the current list, before the taken station is placed again.
        """
        if not self.current:
            self.current, self.next = self.next, []
            self.round += 1
        sta = self.current.pop(0)
        if swap_while_taken and not self.current and self.next:
            self.current, self.next = self.next, []
            self.round += 1
        return sta

    def batch(self, sta, txop=None):
        """MPDU costs of the batch B1 and B2 allow, and the batch airtime."""
        entry = self.stations[sta]
        first_time = min(txop or self.txop, self.txop)
        second_time = min(first_time, max(math.floor(entry["deficit"]), 0))
        first = max(first_time - self.overhead, 0) * entry["code"] // 512
        second = max(second_time - self.overhead, 0) * entry["code"] // 512
        costs = []
        while len(costs) < entry["max_mpdus"]:
            size = sum(costs) + entry["cost"]
            if size > (first if not costs else second):
                break
            costs.append(entry["cost"])
        return costs, self.overhead + Fraction(512 * sum(costs), entry["code"])

    def close(self, sta, estimate):
        entry = self.stations[sta]
        entry["deficit"] = max(entry["deficit"] - estimate, -self.cap(sta))
        entry["airtime"] += estimate
        self.place(sta)

    def run(self, batches, swap_while_taken=False):
        for _ in range(batches):
            sta = self.take(swap_while_taken)
            _, estimate = self.batch(sta)
            self.close(sta, estimate)

    def shares(self):
        total = sum(entry["airtime"] for entry in self.stations.values())
        weights = sum(entry["weight"] for entry in self.stations.values())
        return {sta: float(entry["airtime"] / total) / (entry["weight"] / weights) - 1
                for sta, entry in self.stations.items()}
