# ============================================================================
# atf_model.py  Scheduler reference model and record packing
# ============================================================================

N_RADIO = 3
N_AC = 4
N_TID = 8
N_CAND = 2
TID_W = 3
TS_W = 16
DEF_W = 32
US_W = 32
AIR_FRAC = 8
LEAD_US = 64
US_MOD = 1 << US_W
TS_MOD = 1 << TS_W

# Ring member states
OUT, CURRENT, NEXT, TAKEN = "out", "current", "next", "taken"

# 802.1D user priority to AC, and the two TIDs of each AC
TID_AC = [1, 0, 0, 1, 2, 2, 3, 3]
AC_TIDS = [(1, 2), (0, 3), (4, 5), (6, 7)]

RINGS = [(radio, ac) for radio in range(N_RADIO) for ac in range(N_AC)]

AC_FIELDS = [("txop_limit", 18), ("quantum", 16), ("lifetime", 15), ("retry_limit", 4),
             ("alpha", 4)]
AC_CFG_W = sum(width for _, width in AC_FIELDS)
STA_FIELDS = [("enable", 1), ("radios", 3), ("sleep", 1), ("weight", 4), ("max_bytes", 24),
              ("max_mpdus", 11), ("win", 16), ("twt_start", 32), ("twt_duration", 32),
              ("twt_interval", 32)]
STA_CFG_W = sum(width for _, width in STA_FIELDS)
STA_DEFAULT = {"enable": 0, "radios": 0, "sleep": 0, "weight": 1, "max_bytes": 65535,
               "max_mpdus": 64, "win": 0, "twt_start": 0, "twt_duration": 0,
               "twt_interval": 0}


# ============================================================================
# Record packing
# ============================================================================


class Layout:
    """Record widths that follow the station count of the build."""

    def __init__(self, sta_w):
        self.sta_w = sta_w
        self.queue_w = sta_w + TID_W
        self.cand_w = sta_w + TID_W + DEF_W
        self.tim_w = 2 + sta_w + 1

    def sta_wr(self, sta, cfg):
        return (sta << STA_CFG_W) | pack(cfg, STA_FIELDS)

    def queue(self, sta, tid):
        return (sta << TID_W) | tid

    def split_queue(self, word):
        return word >> TID_W, word & (N_TID - 1)

    def qevt(self, sta, tid, backlog, ts=0, lossless=0):
        head = ((ts & (TS_MOD - 1)) << 1) | lossless
        return (self.queue(sta, tid) << (2 + TS_W)) | (backlog << (1 + TS_W)) | head

    def upd(self, radio, ac, sta, delta):
        return (radio << (2 + self.sta_w + DEF_W)) | (ac << (self.sta_w + DEF_W)) | \
            (sta << DEF_W) | (delta & ((1 << DEF_W) - 1))

    def cand(self, word):
        deficit = signed(word & ((1 << DEF_W) - 1), DEF_W)
        tid = (word >> DEF_W) & (N_TID - 1)
        sta = word >> (DEF_W + TID_W)
        return sta, tid, deficit

    def tim(self, word):
        return word >> (self.sta_w + 1), (word >> 1) & ((1 << self.sta_w) - 1), word & 1


def pack(values, fields):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def pack_ac_cfg(acs):
    word = 0
    for ac, cfg in enumerate(acs):
        word |= pack(cfg, AC_FIELDS) << (ac * AC_CFG_W)
    return word


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def cand_index(radio, ac, slot):
    return (radio * N_AC + ac) * N_CAND + slot


def tu(now):
    return (now >> 10) & (TS_MOD - 1)


# ============================================================================
# Scheduler state
# ============================================================================


class Member:
    def __init__(self):
        self.state = OUT
        self.deficit = 0
        self.credit_round = None  # never credited counts as an earlier round


class Ring:
    def __init__(self):
        self.round = 0
        self.current = []
        self.next = []
        self.taken = set()
        self.credits = {}  # (station, round): credits given


class Model:
    """Rings, deficits, TIM and posts as the unit contract defines them. Every
    input takes effect at once, in the order the testbench applies it."""

    def __init__(self, ac_cfg, num_sta):
        self.ac_cfg = ac_cfg
        self.num_sta = num_sta
        self.cfg = [dict(STA_DEFAULT) for _ in range(num_sta)]
        self.backlog = [[0] * N_TID for _ in range(num_sta)]
        self.head = [[(0, 0)] * N_TID for _ in range(num_sta)]
        self.busy = [[0] * N_TID for _ in range(num_sta)]
        self.rings = {ring: Ring() for ring in RINGS}
        self.member = {}
        self.now = 0
        self.errors = []

    def get(self, sta, radio, ac):
        key = (sta, radio, ac)
        if key not in self.member:
            self.member[key] = Member()
        return self.member[key]

    # ------------------------------------------------------------------------
    # Rules
    # ------------------------------------------------------------------------

    def credit(self, sta, ac):
        return (self.cfg[sta]["weight"] * self.ac_cfg[ac]["quantum"]) << AIR_FRAC

    def bound(self, sta, ac):
        cfg = self.ac_cfg[ac]
        return (self.cfg[sta]["weight"] * cfg["quantum"] + cfg["txop_limit"]) << AIR_FRAC

    def saturate(self, sta, ac, value):
        limit = self.bound(sta, ac)
        return max(-limit, min(limit, value))

    def inside_twt(self, sta, now):
        cfg = self.cfg[sta]
        duration = cfg["twt_duration"]
        if duration == 0:
            return True
        start = cfg["twt_start"]
        elapsed = (now - start) % US_MOD
        if elapsed >= 1 << (US_W - 1):
            return False
        if cfg["twt_interval"]:
            start = (start + elapsed // cfg["twt_interval"] * cfg["twt_interval"]) % US_MOD
        return (now + LEAD_US - start) % US_MOD < duration

    def head_age_over(self, sta, tid, time_unit):
        ts, lossless = self.head[sta][tid]
        lifetime = self.ac_cfg[TID_AC[tid]]["lifetime"]
        if lossless or lifetime == 0:
            return False
        return (time_unit - ts) % TS_MOD > lifetime

    def withheld(self, sta, tid, now):
        return self.head_age_over(sta, tid, tu((now + LEAD_US) % US_MOD))

    def expired(self, sta, tid, now):
        return self.head_age_over(sta, tid, tu(now))

    def station_open(self, sta, radio):
        """Enable, sleep and radio mask rules."""
        cfg = self.cfg[sta]
        return bool(cfg["enable"]) and not cfg["sleep"] and bool((cfg["radios"] >> radio) & 1)

    def tid_ready(self, sta, tid, now):
        return bool(self.backlog[sta][tid]) and not self.busy[sta][tid] and \
            not self.withheld(sta, tid, now)

    def servable(self, sta, radio, ac, now=None):
        now = self.now if now is None else now
        if not self.station_open(sta, radio) or not self.inside_twt(sta, now):
            return False
        return any(self.tid_ready(sta, tid, now) for tid in AC_TIDS[ac])

    def servable_set(self, radio, ac):
        return {sta for sta in range(self.num_sta) if self.servable(sta, radio, ac)}

    def tim(self, sta):
        cfg = self.cfg[sta]
        if cfg["enable"] and cfg["sleep"] and any(self.backlog[sta]):
            return cfg["radios"]
        return 0

    # ------------------------------------------------------------------------
    # Ring updates
    # ------------------------------------------------------------------------

    def unlink(self, sta, radio, ac):
        ring = self.rings[radio, ac]
        member = self.get(sta, radio, ac)
        if member.state == CURRENT:
            ring.current.remove(sta)
        elif member.state == NEXT:
            ring.next.remove(sta)
        member.state = OUT

    def give_credit(self, sta, radio, ac, round_):
        ring = self.rings[radio, ac]
        member = self.get(sta, radio, ac)
        member.deficit = self.saturate(sta, ac, member.deficit + self.credit(sta, ac))
        member.credit_round = round_
        key = (sta, round_)
        ring.credits[key] = ring.credits.get(key, 0) + 1
        if ring.credits[key] > 1:
            self.errors.append(f"model: station {sta} credited twice in round {round_} of "
                               f"ring ({radio}, {ac})")

    def place(self, sta, radio, ac):
        ring = self.rings[radio, ac]
        member = self.get(sta, radio, ac)
        if member.credit_round == ring.round + 1:
            member.state = NEXT
            ring.next.append(sta)
            return
        if member.credit_round != ring.round:
            self.give_credit(sta, radio, ac, ring.round)
        if member.deficit > 0:
            member.state = CURRENT
            ring.current.append(sta)
        else:
            self.give_credit(sta, radio, ac, ring.round + 1)
            member.state = NEXT
            ring.next.append(sta)

    def swap(self, radio, ac):
        # A taken station with credit left goes back to the current list at
        # its close, so the swap waits for every take of the ring to close.
        ring = self.rings[radio, ac]
        if not ring.current and ring.next and not ring.taken:
            ring.current, ring.next = ring.next, []
            ring.round += 1
            for sta in ring.current:
                self.get(sta, radio, ac).state = CURRENT

    def evaluate_ring(self, sta, radio, ac):
        member = self.get(sta, radio, ac)
        if member.state == TAKEN:
            return
        if not any(self.backlog[sta][tid] for tid in AC_TIDS[ac]):
            member.deficit = min(member.deficit, 0)
        if self.servable(sta, radio, ac):
            if member.state == OUT:
                self.place(sta, radio, ac)
        elif member.state != OUT:
            self.unlink(sta, radio, ac)
        self.swap(radio, ac)

    def evaluate(self, sta):
        for radio, ac in RINGS:
            self.evaluate_ring(sta, radio, ac)

    def sweep(self):
        """Evaluates the stations that time alone can change, as the TWT and
        aging sweeps of the unit do."""
        for sta in range(self.num_sta):
            timed = self.cfg[sta]["twt_duration"] != 0
            if timed or any(self.backlog[sta][tid] and self.withheld(sta, tid, self.now)
                            for tid in range(N_TID)):
                self.evaluate(sta)

    # ------------------------------------------------------------------------
    # Inputs
    # ------------------------------------------------------------------------

    def set_now(self, now):
        self.now = now % US_MOD

    def commit(self, sta, cfg):
        self.cfg[sta] = dict(STA_DEFAULT, **cfg)
        self.evaluate(sta)

    def qevt(self, sta, tid, backlog, ts=0, lossless=0):
        self.backlog[sta][tid] = backlog
        if backlog:
            self.head[sta][tid] = (ts % TS_MOD, lossless)
        self.evaluate(sta)

    def set_busy(self, sta, tid, busy):
        self.busy[sta][tid] = busy
        self.evaluate(sta)

    def take(self, sta, radio, ac):
        """The station the DUT presented is taken, whatever list the model has it in."""
        member = self.get(sta, radio, ac)
        if member.state == TAKEN:
            self.errors.append(f"model: station {sta} taken twice on ring ({radio}, {ac})")
            return
        self.unlink(sta, radio, ac)
        member.state = TAKEN
        self.rings[radio, ac].taken.add(sta)

    def close(self, sta, radio, ac, delta):
        member = self.get(sta, radio, ac)
        if member.state != TAKEN:
            self.errors.append(f"model: close of station {sta} on ring ({radio}, {ac}) "
                               f"without a take")
        member.state = OUT
        self.rings[radio, ac].taken.discard(sta)
        member.deficit = self.saturate(sta, ac, member.deficit + delta)
        self.evaluate(sta)

    def correct(self, sta, radio, ac, delta):
        member = self.get(sta, radio, ac)
        member.deficit = self.saturate(sta, ac, member.deficit + delta)

    # ------------------------------------------------------------------------
    # Views
    # ------------------------------------------------------------------------

    def front(self, radio, ac):
        """(station, deficit) of the stations to be presented."""
        ring = self.rings[radio, ac]
        return {(sta, self.get(sta, radio, ac).deficit) for sta in ring.current[:N_CAND]}

    def linked(self, radio, ac):
        ring = self.rings[radio, ac]
        return set(ring.current) | set(ring.next)

    def deficit(self, sta, radio, ac):
        return self.get(sta, radio, ac).deficit

    def state(self, sta, radio, ac):
        return self.get(sta, radio, ac).state


# ============================================================================
# Lane batch rule
# ============================================================================


def batch_airtime(deficit, mpdu_air, txop_limit, max_mpdus=1024):
    """Airtime of a batch the way a lane sizes it: whole MPDUs within the
    deficit and the TXOP, at least one."""
    budget = min(deficit, txop_limit << AIR_FRAC)
    count = max(1, min(max_mpdus, budget // mpdu_air))
    return count * mpdu_air


def drr_shares(model, radio, ac, mpdu_air, max_mpdus, batches):
    """Charged airtime per station after a number of batches taken one at a
    time from the front of the ring, with no latency."""
    charged = {}
    txop = model.ac_cfg[ac]["txop_limit"]
    for _ in range(batches):
        ring = model.rings[radio, ac]
        if not ring.current:
            break
        sta = ring.current[0]
        deficit = model.deficit(sta, radio, ac)
        air = batch_airtime(deficit, mpdu_air[sta], txop, max_mpdus.get(sta, 1024))
        model.take(sta, radio, ac)
        model.close(sta, radio, ac, -air)
        charged[sta] = charged.get(sta, 0) + air
    return charged
