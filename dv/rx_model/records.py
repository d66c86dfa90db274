# ============================================================================
# records.py  Bit layouts of the Aoudad-RX port records
# ============================================================================

from dataclasses import dataclass, fields, replace

# ============================================================================
# Sizes and codes
# ============================================================================

N_RADIO         = 3
N_STA           = 1024
N_TID           = 8
NON_QOS         = 8
SN_MOD          = 4096
HALF            = 2048
LEN_MAX         = 11454
SLOTS           = 32768
PAGES           = 4096
PAGE_SNS        = 64
SB_CONTEXTS     = 64
DEFRAG_CONTEXTS = 64
RESERVE_MAX     = 48
TIME_MOD        = 1 << 16
CNT_MOD         = 1 << 32
WIN_SIZE        = (64, 256, 512, 1024)
FRAGMENT_CYCLES = 3      # delivery cycles of one descriptor of an MSDU made of fragments

MPDU, BAR = 0, 1

DELIVERED, DUPLICATE, OLD, NO_SPACE, DEFRAG_ERROR, FLUSHED, INVALID = range(7)
STATUS_NAME = ["DELIVERED", "DUPLICATE", "OLD", "NO_SPACE", "DEFRAG_ERROR", "FLUSHED",
               "INVALID", "7"]

ANS_OK, ANS_NO_CONTEXT = 0, 1


@dataclass(frozen=True)
class Sizes:
    """Sizes that a define of the package can reduce, full by default."""
    slots:           int = SLOTS
    pages:           int = PAGES
    sb_contexts:     int = SB_CONTEXTS
    defrag_contexts: int = DEFRAG_CONTEXTS


FULL_SIZES = Sizes()


def bits(word, low, width):
    return (word >> low) & ((1 << width) - 1)


def sn_add(sn, delta):
    return (sn + delta) % SN_MOD


def sn_dist(to, frm):
    return (to - frm) % SN_MOD


def answer_beats(size_code):
    return WIN_SIZE[size_code] // 64


# ============================================================================
# Receive record
# ============================================================================


@dataclass
class RxRecord:
    kind:   int = MPDU
    sta:    int = 0
    tid:    int = 0
    qos:    int = 1
    mgmt:   int = 0
    more:   int = 0
    retry:  int = 0
    sn:     int = 0
    fn:     int = 0
    length: int = 100
    addr:   int = 0
    spare:  int = 0

    def pack(self):
        return (self.sn & 0xFFF | (self.fn & 0xF) << 12 | (self.sta & 0x3FF) << 16
                | (self.tid & 7) << 26 | (self.qos & 1) << 29 | (self.mgmt & 1) << 30
                | (self.more & 1) << 31 | (self.retry & 1) << 32 | (self.kind & 3) << 33
                | (self.length & 0x3FFF) << 35 | (self.spare & ((1 << 39) - 1)) << 49
                | (self.addr & ((1 << 40) - 1)) << 88)

    @classmethod
    def unpack(cls, word):
        return cls(kind=bits(word, 33, 2), sta=bits(word, 16, 10), tid=bits(word, 26, 3),
                   qos=bits(word, 29, 1), mgmt=bits(word, 30, 1), more=bits(word, 31, 1),
                   retry=bits(word, 32, 1), sn=bits(word, 0, 12), fn=bits(word, 12, 4),
                   length=bits(word, 35, 14), addr=bits(word, 88, 40),
                   spare=bits(word, 49, 39))

    @property
    def fragment(self):
        return bool(self.more or self.fn)

    @property
    def tidx(self):
        return self.tid if self.qos else NON_QOS

    def copy(self, **changes):
        return replace(self, **changes)


# ============================================================================
# Delivery record
# ============================================================================


@dataclass
class Delivery:
    sn:     int = 0
    fn:     int = 0
    sta:    int = 0
    tid:    int = 0
    qos:    int = 0
    mgmt:   int = 0
    more:   int = 0
    retry:  int = 0
    first:  int = 1
    last:   int = 1
    length: int = 0
    status: int = DELIVERED
    radio:  int = 0
    skip:   int = 0
    addr:   int = 0
    spare:  int = 0

    def pack(self):
        return (self.sn & 0xFFF | (self.fn & 0xF) << 12 | (self.sta & 0x3FF) << 16
                | (self.tid & 7) << 26 | (self.qos & 1) << 29 | (self.mgmt & 1) << 30
                | (self.more & 1) << 31 | (self.retry & 1) << 32 | (self.first & 1) << 33
                | (self.last & 1) << 34 | (self.length & 0x3FFF) << 35
                | (self.status & 7) << 49 | (self.radio & 3) << 52 | (self.skip & 0xFFF) << 54
                | (self.spare & ((1 << 22) - 1)) << 66 | (self.addr & ((1 << 40) - 1)) << 88)

    @classmethod
    def unpack(cls, word):
        return cls(sn=bits(word, 0, 12), fn=bits(word, 12, 4), sta=bits(word, 16, 10),
                   tid=bits(word, 26, 3), qos=bits(word, 29, 1), mgmt=bits(word, 30, 1),
                   more=bits(word, 31, 1), retry=bits(word, 32, 1), first=bits(word, 33, 1),
                   last=bits(word, 34, 1), length=bits(word, 35, 14), status=bits(word, 49, 3),
                   radio=bits(word, 52, 2), skip=bits(word, 54, 12), spare=bits(word, 66, 22),
                   addr=bits(word, 88, 40))

    @classmethod
    def of(cls, record, radio, status, first=1, last=1, skip=0):
        return cls(sn=record.sn, fn=record.fn, sta=record.sta, tid=record.tid, qos=record.qos,
                   mgmt=record.mgmt, more=record.more, retry=record.retry, first=first,
                   last=last, length=record.length, status=status, radio=radio, skip=skip,
                   addr=record.addr)

    @property
    def tidx(self):
        return self.tid if self.qos else NON_QOS

    def differences(self, other):
        return [f"{item.name} {getattr(self, item.name)} (expected {getattr(other, item.name)})"
                for item in fields(self) if getattr(self, item.name) != getattr(other, item.name)]

    def __str__(self):
        return (f"sta {self.sta} tid {self.tid}{'' if self.qos else ' non-QoS'} sn {self.sn}"
                f" fn {self.fn} {STATUS_NAME[self.status]} first {self.first} last {self.last}"
                f" skip {self.skip} radio {self.radio} addr {self.addr:#x}")


# ============================================================================
# BlockAck query and answer
# ============================================================================


@dataclass
class Query:
    sta:  int = 0
    tid:  int = 0
    size: int = 0

    def pack(self):
        return (self.sta & 0x3FF) | (self.tid & 7) << 10 | (self.size & 3) << 13

    @classmethod
    def unpack(cls, word):
        return cls(sta=bits(word, 0, 10), tid=bits(word, 10, 3), size=bits(word, 13, 2))


@dataclass
class AnswerHeader:
    sta:    int = 0
    tid:    int = 0
    size:   int = 0
    ssn:    int = 0
    status: int = ANS_OK
    spare:  int = 0

    def pack(self):
        return ((self.sta & 0x3FF) | (self.tid & 7) << 10 | (self.size & 3) << 13
                | (self.spare & 1) << 15 | (self.ssn & 0xFFF) << 16 | (self.status & 3) << 28
                | (self.spare >> 1 & ((1 << 34) - 1)) << 30)

    @classmethod
    def unpack(cls, word):
        # Bit 15 is reserved as well, and is kept with the upper reserved bits
        return cls(sta=bits(word, 0, 10), tid=bits(word, 10, 3), size=bits(word, 13, 2),
                   ssn=bits(word, 16, 12), status=bits(word, 28, 2),
                   spare=bits(word, 30, 34) << 1 | bits(word, 15, 1))


@dataclass
class Answer:
    header: AnswerHeader
    bitmap: int
    cycles: list
    asked: int = None

    @property
    def status(self):
        return self.header.status

    @property
    def ssn(self):
        return self.header.ssn

    def bit(self, sn):
        return self.bitmap >> sn_dist(sn, self.header.ssn) & 1
