# ============================================================================
# bat_model.py  Record layouts and BlockAck completion rules
# ============================================================================

from dataclasses import dataclass, field

SN_MOD = 4096
N_CTX = 4
N_RADIO = 3
N_TID = 8
BITMAP_BEATS = 16

# Statuses
ST_OK, ST_DROPPED, ST_INVALID, ST_EXPIRED, ST_RETRY_LIMIT, ST_FLUSHED = range(6)

# Walk segments and modes
SEG_OUT_RETRY, SEG_RETRY, SEG_OUT_NEW, SEG_NEW = range(4)
WALK_COMPLETE, WALK_FLUSH = 0, 1

CNT_AIRTIME = 2

# ============================================================================
# Layouts, most significant field first
# ============================================================================

SLOT = [("addr", 36), ("len", 14), ("cookie", 32), ("cls", 2), ("ts", 16), ("sn", 12),
        ("retry", 4), ("expired", 1)]
CMPL = [("cookie", 32), ("reserved", 11), ("retry", 4), ("sn_valid", 1), ("sn", 12),
        ("status", 4), ("reserved0", 1), ("tid", 3), ("sta", 10), ("len", 14), ("addr", 36)]
BA_HDR = [("airtime", 26), ("tag", 8), ("beats", 5), ("ssn", 12), ("tid", 3), ("sta", 10)]
BATCH_REC = [("queue", 13), ("radio", 2), ("sweep", 1), ("tag", 8), ("ac", 2), ("expired", 7),
             ("retries", 11), ("fresh", 11), ("first_sn", 12), ("estimate", 32)]
OPEN_RSP = [("ssn", 12), ("next_sn", 12), ("win", 2)]
BAR = [("sta", 10), ("tid", 3), ("ssn", 12)]
WALK_REQ = [("queue", 13), ("mode", 2)]
WALK_BEAT = [("seg", 2), ("last", 1), ("slot", 117)]
WALK_DEC = [("keep", 1), ("slot", 117)]
OCC = [("queue", 13), ("count", 17)]
DEF_UPD = [("radio", 2), ("ac", 2), ("sta", 10), ("delta", 32)]
CNT_EVT = [("kind", 2), ("sta", 10), ("ac", 2), ("amount", 26)]
AC_CFG = [("txop_limit", 18), ("quantum", 16), ("lifetime", 15), ("retry_limit", 4),
          ("alpha", 4)]
STA_WR = [("sta", 10), ("enable", 1), ("radios", 3), ("sleep", 1), ("weight", 4),
          ("max_bytes", 24), ("max_mpdus", 11), ("win", 16), ("twt_start", 32),
          ("twt_duration", 32), ("twt_interval", 32)]


def width(layout):
    return sum(bits for _, bits in layout)


def pack(layout, values):
    word = 0
    for name, bits in layout:
        value = values.get(name, 0)
        assert 0 <= value < (1 << bits), f"{name}={value} does not fit {bits} bits"
        word = (word << bits) | value
    return word


def unpack(layout, word):
    values = {}
    for name, bits in reversed(layout):
        values[name] = word & ((1 << bits) - 1)
        word >>= bits
    return values


def pack_array(words, bits):
    """Packed array [N-1:0]: element 0 in the low bits."""
    return sum(word << (index * bits) for index, word in enumerate(words))


def tid_to_ac(tid):
    return {1: 0, 2: 0, 0: 1, 3: 1, 4: 2, 5: 2}.get(tid, 3)


def queue_of(sta, tid):
    return (sta << 3) | tid


def split_queue(queue):
    return queue >> 3, queue & 7


# ============================================================================
# Completion rules
# ============================================================================


@dataclass
class Job:
    """What a walk of one queue must do."""
    kind: str                      # "radio", "local" or "flush"
    expired: int = 0
    first_sn: int = 0
    start_sn: int = 0
    beats: int = 0                 # zero after a bad start SN
    bitmap: int = 0                # beats * 64 bits, bit i for start + i
    radio: int = 0
    estimate: int = 0
    airtime: int = 0


@dataclass
class WalkResult:
    beats: list = field(default_factory=list)      # (seg, slot) in stream order
    decisions: list = field(default_factory=list)  # (keep, slot or None)
    releases: list = field(default_factory=list)   # cmpl dicts
    kept: list = field(default_factory=list)
    ssn: int = None                                # first kept SN, if any
    unacked_sn: bool = False


def acknowledged(job, sn):
    """Bitmap lookup: inside uses its bit, 1 to 2,047 before the start is acknowledged."""
    if job.beats == 0:
        return False
    offset = (sn - job.start_sn) % SN_MOD
    if offset < job.beats * 64:
        return bool((job.bitmap >> offset) & 1)
    return offset > SN_MOD // 2


def release(slot, queue, status, sn_valid, sn=None, retry=None):
    sta, tid = split_queue(queue)
    return {
        "cookie": slot["cookie"], "reserved": 0,
        "retry": slot["retry"] if retry is None else retry,
        "sn_valid": int(sn_valid), "sn": (slot["sn"] if sn is None else sn) if sn_valid else 0,
        "status": status, "reserved0": 0, "tid": tid, "sta": sta,
        "len": slot["len"], "addr": slot["addr"],
    }


def walk(job, queue, state, retry_limit):
    """Apply the rules to the buffer state of one queue."""
    result = WalkResult()
    if job.kind == "flush":
        result.beats = [(SEG_RETRY, s) for s in state.retries] + [(SEG_NEW, s) for s in state.new]
    else:
        result.beats = ([(SEG_OUT_RETRY, s) for s in state.out_retry]
                        + [(SEG_RETRY, s) for s in state.retries]
                        + [(SEG_OUT_NEW, s) for s in state.out_new])

    sent = 0
    new_sent = 0
    for seg, slot in result.beats:
        keep = None
        if job.kind == "flush":
            result.releases.append(release(slot, queue, ST_FLUSHED, slot["retry"] != 0))
        elif seg == SEG_RETRY:
            keep = dict(slot)
        elif sent < job.expired:
            sent += 1
            had_sn = slot["retry"] != 0
            result.releases.append(release(slot, queue, ST_EXPIRED, had_sn))
            result.unacked_sn |= had_sn
        else:
            sent += 1
            if seg == SEG_OUT_RETRY:
                sn = slot["sn"]
            else:
                sn = (job.first_sn + new_sent) % SN_MOD
                new_sent += 1
            if acknowledged(job, sn):
                result.releases.append(release(slot, queue, ST_OK, True, sn))
            elif slot["retry"] + 1 >= retry_limit:
                result.releases.append(release(slot, queue, ST_RETRY_LIMIT, True, sn,
                                               min(slot["retry"] + 1, 15)))
                result.unacked_sn = True
            else:
                keep = dict(slot, sn=sn, retry=slot["retry"] + 1)
        if keep is not None:
            result.kept.append(keep)
            if result.ssn is None:
                result.ssn = keep["sn"]
        result.decisions.append((keep is not None, keep))
    return result


def correction(estimate, airtime):
    """Estimate minus measured airtime in AIR_W units, saturated to 32 bits."""
    delta = estimate - airtime * 256
    delta = max(-(1 << 31), min((1 << 31) - 1, delta))
    return delta & 0xFFFFFFFF


# ============================================================================
# Window state
# ============================================================================


@dataclass
class Window:
    ssn: int = 0
    next_sn: int = 0
    busy: bool = False
    pending: bool = False
    last_radio: int = 0
    record: dict = None       # stored batch awaiting its completion
    clearing: bool = False    # busy clear owed by a walk end or an empty record


@dataclass
class Queue:
    """Buffer side of one station-TID."""
    retries: list = field(default_factory=list)
    new: list = field(default_factory=list)
    out_retry: list = field(default_factory=list)
    out_new: list = field(default_factory=list)
