# ============================================================================
# agg_model.py  Reference model of batch building and aging
# ============================================================================

from dataclasses import dataclass, field

N_RADIO = 3
N_AC = 4
N_CTX = 4
N_CAND = 2
SN_MOD = 4096
SWEEP_MAX = 64
LEAD_US = 64
WIN_MAX = 1024
AIR_FRAC = 8
TXOP_MAX = (1 << 18) - 1

CLASS_DATA, CLASS_MGMT, CLASS_EAPOL = 0, 1, 2
RSN_NONE, RSN_NO_STATION, RSN_TXOP_SHORT, RSN_EXPIRED, RSN_WINDOW, RSN_DISABLED = range(6)
OP_BUDGET, OP_AIRTIME = 0, 1
SENT, EMPTY, SKIP = "sent", "empty", "skip"

WIN_SIZE = {0: 64, 1: 256, 2: 1024, 3: 1024}


def tid_to_ac(tid):
    return {1: 0, 2: 0, 0: 1, 3: 1, 4: 2, 5: 2}.get(tid, 3)


# ============================================================================
# Packed records
# ============================================================================


class Struct:
    """A packed struct, fields listed from the most significant down."""

    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
        return word

    def unpack(self, word):
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


BATCH_REQ = Struct(("ac", 2), ("txop", 18))
MPDU_HDR = Struct(("reserved", 14), ("tag", 8), ("reserved0", 12), ("ssn", 12), ("reason", 3),
                  ("ac", 2), ("tid", 3), ("sta", 10))
MPDU = Struct(("mgmt", 1), ("retry", 1), ("sn", 12), ("len", 14), ("addr", 36))
CAND = Struct(("sta", 10), ("tid", 3), ("deficit", 32))
OPEN_RSP = Struct(("ssn", 12), ("next_sn", 12), ("win", 2))
RD_INFO = Struct(("retries", 17), ("fresh", 17))
SLOT = Struct(("addr", 36), ("len", 14), ("cookie", 32), ("cls", 2), ("ts", 16), ("sn", 12),
              ("retry", 4), ("expired", 1))
RD_BEAT = Struct(("ptr", 16), ("retry", 1), ("last", 1), ("slot", SLOT.width))
COMMIT = Struct(("floor_valid", 1), ("floor_none", 1), ("floor_ts", 16), ("queue", 13), ("retries", 11), ("fresh", 11), ("last_new", 16))
BATCH_REC = Struct(("queue", 13), ("radio", 2), ("sweep", 1), ("tag", 8), ("ac", 2),
                   ("expired", 7), ("retries", 11), ("fresh", 11), ("first_sn", 12),
                   ("estimate", 32))
RECIP = Struct(("exp", 5), ("mant", 24))
RCP_OP = Struct(("kind", 1), ("radio", 2), ("span", 18), ("bytes", 24), ("rate", 16),
                ("recip", RECIP.width))
HEAD = Struct(("ts", 16), ("lossless", 1))
PEEK = Struct(("floor_valid", 1), ("floor_none", 1), ("floor_ts", 16), ("retries", 17), ("fresh", 17), ("retry_head", HEAD.width),
              ("send_head", HEAD.width))
DEF_UPD = Struct(("radio", 2), ("ac", 2), ("sta", 10), ("delta", 32))
AC_CFG = Struct(("txop_limit", 18), ("quantum", 16), ("lifetime", 15), ("retry_limit", 4),
                ("alpha", 4))
STA_WR = Struct(("sta", 10), ("enable", 1), ("radios", 3), ("sleep", 1), ("weight", 4),
                ("max_bytes", 24), ("max_mpdus", 11), ("win", 16), ("twt_start", 32),
                ("twt_duration", 32), ("twt_interval", 32))


def pack_array(struct, items):
    """Element 0 in the least significant bits, as in an unpacked-to-packed array."""
    word = 0
    for index, item in enumerate(items):
        word |= struct.pack(**item) << (index * struct.width)
    return word


def field_of(word, index, width):
    return (word >> (index * width)) & ((1 << width) - 1)


# ============================================================================
# Arithmetic of the reciprocal unit
# ============================================================================


def recip_of(code):
    """1/code = mant * 2^-(exp + 23), mant in [2^23, 2^24)."""
    exp = (code - 1).bit_length()
    mant = ((1 << (exp + 23)) + code // 2) // code
    mant = min(max(mant, 1 << 23), (1 << 24) - 1)
    return exp, mant


def budget_bytes(span, overhead, rate):
    return min(max(span - overhead, 0) * rate // 512, (1 << 24) - 1)


def airtime(overhead, nbytes, recip_exp, recip_mant):
    """overhead * 256 + 2^17 * bytes * recip, rounded to nearest, saturated."""
    numerator = (1 << 17) * nbytes * recip_mant
    shift = recip_exp + 23
    value = overhead * 256 + ((numerator + (1 << (shift - 1))) >> shift)
    return min(value, (1 << 32) - 1)


def deficit_span(deficit):
    if deficit >= 1 << 31:
        return 0
    return min(deficit >> AIR_FRAC, TXOP_MAX)


# ============================================================================
# Queues
# ============================================================================


@dataclass
class Frame:
    ptr: int
    addr: int
    length: int
    cls: int = CLASS_DATA
    ts: int = 0
    sn: int = 0
    retry_count: int = 0
    expired: bool = False
    cookie: int = 0

    def slot(self):
        return SLOT.pack(addr=self.addr, len=self.length, cookie=self.cookie, cls=self.cls,
                         ts=self.ts, sn=self.sn, retry=self.retry_count,
                         expired=int(self.expired))


@dataclass
class Queue:
    retries: list = field(default_factory=list)
    fresh: list = field(default_factory=list)
    ssn: int = 0
    next_sn: int = 0
    win: int = 0
    busy: bool = False
    refuse: bool = False  # open fails, as for a station being deleted
    outstanding: list = field(default_factory=list)
    floor_valid: bool = False  # from the last sweep commit, as the buffer keeps it
    floor_none: bool = False   # no unmarked data frame
    floor_ts: int = 0

    def snapshot(self):
        return [(frame, True) for frame in self.retries] + [(frame, False) for frame in self.fresh]


def cost_of(length):
    return (length + 4 + 3) // 4 * 4


def is_expired(frame, lifetime, now_tu):
    if frame.cls != CLASS_DATA:
        return False
    return frame.expired or (lifetime != 0 and ((now_tu - frame.ts) & 0xFFFF) > lifetime)


def is_overdue(frame, lifetime, now_tu):
    return frame.cls == CLASS_DATA and lifetime != 0 and ((now_tu - frame.ts) & 0xFFFF) > lifetime


@dataclass
class ReadResult:
    kind: str
    reason: int = RSN_NONE
    mpdus: list = field(default_factory=list)  # (sn, retry, length, addr, mgmt)
    last_new: int = 0
    sent_retries: int = 0
    sent_fresh: int = 0
    nbytes: int = 0


def predict_read(snapshot, ssn, next_sn, win, lifetime, now_tu, budget_first, budget_rest,
                 max_bytes, max_mpdus):
    """Outcome of one lane read of a queue, from the contract alone.

    A lane consumes no expired frame: an expired head skips the queue, and an
    expired frame after the first MPDU closes the batch.
    """
    window = WIN_SIZE[win]
    limit = 1 if max_mpdus == 0 else min(max_mpdus, WIN_MAX)
    first_room = min(budget_first, max_bytes)
    rest_room = min(budget_rest, max_bytes)
    result = ReadResult(SENT)
    sn_new = next_sn
    if not snapshot:
        result.kind = SKIP
        return result

    for frame, retry in snapshot:
        sn = frame.sn if retry else sn_new
        cost = cost_of(frame.length)
        in_window = (sn - ssn) % SN_MOD < window
        if not result.mpdus:
            if is_expired(frame, lifetime, now_tu):
                result.kind = SKIP
                return result
            if not in_window:
                result.kind, result.reason = EMPTY, RSN_WINDOW
                return result
            if cost > first_room:
                result.kind, result.reason = EMPTY, RSN_TXOP_SHORT
                return result
        elif (is_expired(frame, lifetime, now_tu) or not in_window
              or result.nbytes + cost > rest_room or len(result.mpdus) >= limit):
            return result
        mgmt = int(frame.cls in (CLASS_MGMT, CLASS_EAPOL))
        result.mpdus.append((sn, int(retry), frame.length, frame.addr, mgmt))
        result.nbytes += cost
        if retry:
            result.sent_retries += 1
        else:
            result.sent_fresh += 1
            result.last_new = frame.ptr
            sn_new = (sn_new + 1) % SN_MOD
    return result


def predict_sweep(snapshot, lifetime, now_tu, marked=False):
    """Expired prefix (retries, fresh, last new pointer, count) and pointers to mark.

    The scan ends at the first new data frame that is neither released nor overdue,
    or at the first frame not released when the queue's floor was empty.
    """
    used_retries = used_fresh = last_new = count = 0
    marks = []
    in_prefix = True
    for frame, retry in snapshot:
        expired = is_expired(frame, lifetime, now_tu)
        if in_prefix and expired and count < SWEEP_MAX:
            count += 1
            if retry:
                used_retries += 1
            else:
                used_fresh += 1
                last_new = frame.ptr
            continue
        in_prefix = False
        if is_overdue(frame, lifetime, now_tu) and not frame.expired:
            marks.append(frame.ptr)
        if marked:
            break
        if not retry and frame.cls == CLASS_DATA and not is_overdue(frame, lifetime, now_tu):
            break
    return used_retries, used_fresh, last_new, count, marks


# ============================================================================
# Scheduler-side rules
# ============================================================================


def head_of(queue):
    """Head frame: first retry, else the frame at the send pointer."""
    if queue.retries:
        return queue.retries[0]
    return queue.fresh[0] if queue.fresh else None


def lossless(frame):
    return frame.cls != CLASS_DATA


def sweep_judgement(queue, lifetime, now_tu, lead_tu):
    """(open, pend) for one peek: open to release or mark, pend for a withheld head.

    A lossless head is opened when frames lie behind it, it or the
    send-pointer frame is older than the lifetime, and so is the floor left by
    the last sweep commit, below which every data frame is marked.
    """
    head = head_of(queue)
    if head is None or lifetime == 0:
        return False, False

    def older(frame, now):
        return ((now - frame.ts) & 0xFFFF) > lifetime

    if not lossless(head):
        expired = older(head, now_tu)
        return expired, older(head, lead_tu) and not expired
    if len(queue.retries) + len(queue.fresh) < 2:
        return False, False
    if queue.floor_valid and (queue.floor_none
                              or ((now_tu - queue.floor_ts) & 0xFFFF) <= lifetime):
        return False, False
    send = queue.fresh[0] if queue.retries and queue.fresh else None
    return older(head, now_tu) or (send is not None and older(send, now_tu)), False


def recheck(cfg, radio, now_us):
    """Station still servable at the request time.

    The TWT period end is the scheduler's, because its sweep advances the
    start, so only a committed start in the future fails here.
    """
    if not cfg["enable"] or cfg["sleep"] or not cfg["radios"] >> radio & 1:
        return False
    if cfg["twt_duration"] == 0:
        return True
    return (now_us - cfg["twt_start"]) % (1 << 32) < 1 << 31
