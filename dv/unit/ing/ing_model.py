# ============================================================================
# ing_model.py  Reference model and record packing for aud_ing
# ============================================================================

from dataclasses import dataclass

N_STA = 1024
N_TID = 8
N_AC = 4
N_BLOCK = 16384
MPDU_LEN_MAX = 11454

CLASS_DATA = 0
CLASS_MGMT = 1
CLASS_EAPOL = 2
CLASS_RSVD = 3

ST_DROPPED = 1
ST_INVALID = 2

CNT_ENQ = 0
CNT_DROP = 1

# Field widths
ADDR_W = 36
LEN_W = 14
STA_W = 10
TID_W = 3
CLASS_W = 2
COOKIE_W = 32
TS_W = 16
SN_W = 12
RETRY_W = 4
QUEUE_W = STA_W + TID_W
DESCN_W = 17
MEAS_W = 26
ALPHA_W = 4
AC_CFG_W = 18 + 16 + 15 + 4 + ALPHA_W
STA_CFG_W = 1 + 3 + 1 + 4 + 24 + 11 + 16 + 32 + 32 + 32

# Cycle counts of the contract
DELETE_LAG = 3        # from del_valid to the first descriptor surely refused
FREE_LAG_MAX = 12     # admitted descriptors that F may lag i_free_blocks by


def tid_to_ac(tid):
    return {1: 0, 2: 0, 0: 1, 3: 1, 4: 2, 5: 2}.get(tid, 3)


def data_limit(free, headroom, alpha):
    """4 x (F - H) x 2^alpha, rounded down, or None when F <= H."""
    if free <= headroom:
        return None
    span = 4 * (free - headroom)
    return span << alpha if alpha >= 0 else span >> -alpha


def data_admit(count, free, headroom, alpha):
    limit = data_limit(free, headroom, alpha)
    return limit is not None and count < limit


# ============================================================================
# Records
# ============================================================================


def fields(word, layout):
    """Split a packed word. layout lists (name, width) from the MSB down."""
    values = {}
    shift = sum(width for _, width in layout)
    for name, width in layout:
        shift -= width
        values[name] = (word >> shift) & ((1 << width) - 1)
    return values


def pack(values, layout):
    word = 0
    for name, width in layout:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), (name, value)
        word = (word << width) | value
    return word


DESC = [("cookie", COOKIE_W), ("reserved", 30), ("cls", CLASS_W), ("reserved0", 1),
        ("tid", TID_W), ("sta", STA_W), ("len", LEN_W), ("addr", ADDR_W)]
SLOT = [("addr", ADDR_W), ("len", LEN_W), ("cookie", COOKIE_W), ("cls", CLASS_W),
        ("ts", TS_W), ("sn", SN_W), ("retry", RETRY_W), ("expired", 1)]
ENQ = [("queue", QUEUE_W)] + SLOT
CMPL = [("cookie", COOKIE_W), ("reserved", 11), ("retry", RETRY_W), ("sn_valid", 1),
        ("sn", SN_W), ("status", 4), ("reserved0", 1), ("tid", TID_W), ("sta", STA_W),
        ("len", LEN_W), ("addr", ADDR_W)]
CNT = [("kind", 2), ("sta", STA_W), ("ac", 2), ("amount", MEAS_W)]
OCC = [("queue", QUEUE_W), ("count", DESCN_W)]


@dataclass
class Desc:
    cookie: int
    sta: int
    tid: int
    cls: int = CLASS_DATA
    length: int = 100
    addr: int = 0
    noise: bool = False     # set the reserved bits, which must be ignored

    @property
    def queue(self):
        return (self.sta << TID_W) | self.tid

    @property
    def lossless(self):
        return self.cls in (CLASS_MGMT, CLASS_EAPOL)

    def pack(self):
        return pack({"cookie": self.cookie, "reserved": (1 << 30) - 1 if self.noise else 0,
                     "reserved0": int(self.noise), "cls": self.cls, "tid": self.tid,
                     "sta": self.sta, "len": self.length, "addr": self.addr}, DESC)


def pack_sta_wr(sta, enable):
    return (sta << STA_CFG_W) | (enable << (STA_CFG_W - 1))


def pack_ac_cfg(alphas):
    word = 0
    for ac, alpha in enumerate(alphas):
        word |= (alpha & ((1 << ALPHA_W) - 1)) << (ac * AC_CFG_W)
    return word
