# ============================================================================
# rcp_model.py  Reference model and record packing for aud_rcp
# ============================================================================

from dataclasses import dataclass
from fractions import Fraction

N_RADIO = 3
N_STA = 1024

RATE_W = 16
RADIO_W = 2
STA_W = 10
TXOP_W = 18
BYTES_W = 24
OVH_W = 16
MANT_W = 24
EXP_W = 5
AIR_W = 32
AIR_FRAC = 8

RECIP_W = MANT_W + EXP_W
RATE_MIN = 4
RATE_INIT = 24
BUDGET_MAX = (1 << BYTES_W) - 1
AIR_MAX = (1 << AIR_W) - 1
RECIP_BOUND = Fraction(1, 1 << 22)
AIRTIME_BOUND = Fraction(5, 10000)

OP_BUDGET = 0
OP_AIRTIME = 1

# Cycle counts of the contract
TAB_LATENCY = 3
RES_LATENCY = 7
WRITE_DELAY = 10


# ============================================================================
# Arithmetic
# ============================================================================


def budget(time, overhead, rate):
    span = max(time - overhead, 0)
    return min(span * rate // 512, BUDGET_MAX)


def airtime(overhead, nbytes, mant, exp):
    """overhead * 256 + 2^17 * bytes * recip, halves rounded up, saturated."""
    scaled = Fraction((nbytes * mant) << 17, 1 << (exp + MANT_W - 1))
    rounded = (scaled + Fraction(1, 2)).__floor__()
    return min((overhead << AIR_FRAC) + rounded, AIR_MAX)


def exact_airtime(overhead, nbytes, code):
    """Exact batch airtime in AIR_W units."""
    return (overhead + Fraction(512 * nbytes, code)) * (1 << AIR_FRAC)


def recip_error(code, mant, exp):
    return abs(Fraction(mant * code, 1 << (exp + MANT_W - 1)) - 1)


# ============================================================================
# Records
# ============================================================================


@dataclass
class Op:
    kind: int
    radio: int
    time: int = 0
    nbytes: int = 0
    rate: int = 0
    mant: int = 1 << (MANT_W - 1)
    exp: int = 0

    def pack(self):
        word = self.kind
        for value, width in ((self.radio, RADIO_W), (self.time, TXOP_W), (self.nbytes, BYTES_W),
                             (self.rate, RATE_W), (self.exp, EXP_W), (self.mant, MANT_W)):
            word = (word << width) | value
        return word

    def expected(self, overheads):
        overhead = overheads[self.radio]
        if self.kind == OP_BUDGET:
            return budget(self.time, overhead, self.rate)
        return airtime(overhead, self.nbytes, self.mant, self.exp)


OP_W = 1 + RADIO_W + TXOP_W + BYTES_W + RATE_W + RECIP_W


def pack_rate(radio, sta, code):
    return (((radio << STA_W) | sta) << RATE_W) | code


def split_recip(word):
    return word & ((1 << MANT_W) - 1), word >> MANT_W


def pack_lanes(values, width):
    word = 0
    for lane, value in enumerate(values):
        word |= value << (lane * width)
    return word


def unpack_lanes(word, width, count=N_RADIO):
    mask = (1 << width) - 1
    return [(word >> (lane * width)) & mask for lane in range(count)]
