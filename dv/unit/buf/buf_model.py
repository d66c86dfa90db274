# ============================================================================
# buf_model.py  Queue model and record packing for the buffer test
# ============================================================================

from dataclasses import dataclass, field

N_CTX = 4
N_BLOCK = 16384
N_QUEUE = 8192
SLOTS_PER_BLOCK = 4

QUEUE_W = 13
PTR_W = 16
SLOT_BITS = 117
COUNT_W = 17
MPDUN_W = 11

SEG_OUT_RETRY = 0
SEG_RETRY = 1
SEG_OUT_NEW = 2
SEG_NEW = 3

WALK_COMPLETE = 0
WALK_FLUSH = 1

# Slot word fields, least significant first
EXPIRED_BIT = 0
RETRY_LSB, RETRY_W = 1, 4
TS_LSB, TS_W = 17, 16
CLASS_LSB, CLASS_W = 33, 2
COOKIE_LSB, COOKIE_W = 35, 32

CLASS_DATA = 0
CLASS_MGMT = 1

HEAD_W = TS_W + 1


def mask(width):
    return (1 << width) - 1


def field_of(word, lsb, width):
    return (word >> lsb) & mask(width)


def with_field(word, lsb, width, value):
    return (word & ~(mask(width) << lsb)) | ((value & mask(width)) << lsb)


def make_slot(rng, cookie, cls=None, ts=None):
    word = rng.getrandbits(SLOT_BITS)
    word = with_field(word, COOKIE_LSB, COOKIE_W, cookie)
    if cls is not None:
        word = with_field(word, CLASS_LSB, CLASS_W, cls)
    if ts is not None:
        word = with_field(word, TS_LSB, TS_W, ts)
    word = with_field(word, RETRY_LSB, RETRY_W, 0)
    return with_field(word, EXPIRED_BIT, 1, 0)


def failed(word):
    """Slot word as the tracker rewrites a failed frame."""
    retry = field_of(word, RETRY_LSB, RETRY_W)
    return with_field(word, RETRY_LSB, RETRY_W, retry + 1)


def marked(word):
    return with_field(word, EXPIRED_BIT, 1, 1)


def cookie_of(word):
    return field_of(word, COOKIE_LSB, COOKIE_W)


def head_of(word):
    """head_t of a slot word: time stamp above the lossless flag."""
    lossless = int(field_of(word, CLASS_LSB, CLASS_W) != CLASS_DATA)
    return (field_of(word, TS_LSB, TS_W) << 1) | lossless


# ============================================================================
# Packing
# ============================================================================


def pack_enq(queue, slot):
    return (queue << SLOT_BITS) | slot


def pack_commit(queue, retries, fresh, last_new, floor=(0, 0, 0)):
    floor_valid, floor_none, floor_ts = floor
    value = (floor_valid << 1 | floor_none) << TS_W | floor_ts
    value = (value << QUEUE_W) | queue
    value = (value << MPDUN_W) | retries
    value = (value << MPDUN_W) | fresh
    return (value << PTR_W) | last_new


COMMIT_BITS = 2 + TS_W + QUEUE_W + 2 * MPDUN_W + PTR_W
INFO_BITS = 2 * COUNT_W
BEAT_BITS = PTR_W + 2 + SLOT_BITS
WBEAT_BITS = 2 + 1 + SLOT_BITS


def unpack_info(value, ctx):
    word = (value >> (ctx * INFO_BITS)) & mask(INFO_BITS)
    return word >> COUNT_W, word & mask(COUNT_W)


def unpack_beat(value, ctx):
    word = (value >> (ctx * BEAT_BITS)) & mask(BEAT_BITS)
    slot = word & mask(SLOT_BITS)
    last = (word >> SLOT_BITS) & 1
    retry = (word >> (SLOT_BITS + 1)) & 1
    ptr = word >> (SLOT_BITS + 2)
    return ptr, retry, last, slot


def unpack_wbeat(value):
    slot = value & mask(SLOT_BITS)
    last = (value >> SLOT_BITS) & 1
    seg = value >> (SLOT_BITS + 1)
    return seg, last, slot


def pack_walk(queue, mode):
    return (queue << 2) | mode


def pack_dec(keep, slot):
    return (keep << SLOT_BITS) | slot


def unpack_qevt(value):
    """(queue, backlog, head) of a qevt_t."""
    return value >> (HEAD_W + 1), (value >> HEAD_W) & 1, value & mask(HEAD_W)


def unpack_peek(value):
    """(retries, fresh, retry head, send head) of a peek_t."""
    send_head = value & mask(HEAD_W)
    retry_head = (value >> HEAD_W) & mask(HEAD_W)
    fresh = (value >> (2 * HEAD_W)) & mask(COUNT_W)
    retries = (value >> (2 * HEAD_W + COUNT_W)) & mask(COUNT_W)
    return retries, fresh, retry_head, send_head


def unpack_state(value):
    """(retries, fresh, retry head, send head) of a qstate_t, from its last fields."""
    send_head = value & mask(HEAD_W)
    retry_head = (value >> HEAD_W) & mask(HEAD_W)
    fresh = (value >> (2 * HEAD_W)) & mask(COUNT_W)
    retries = (value >> (2 * HEAD_W + 2 * COUNT_W)) & mask(COUNT_W)
    return retries, fresh, retry_head, send_head


# ============================================================================
# Queue model
# ============================================================================


@dataclass
class Queue:
    """Slot words of one station-TID queue, in transmit order."""
    out_retries: list = field(default_factory=list)
    retries: list = field(default_factory=list)
    out_fresh: list = field(default_factory=list)
    fresh: list = field(default_factory=list)

    def backlog(self):
        return len(self.retries) + len(self.fresh)

    def live(self):
        return len(self.out_retries) + len(self.retries) + len(self.out_fresh) + len(self.fresh)

    def head_word(self):
        """Head frame: the first unsent retry, else the frame at the send pointer."""
        if self.retries:
            return self.retries[0]
        return self.fresh[0] if self.fresh else None

    def view(self):
        """What the queue state must hold: counts and the two head records."""
        return (len(self.retries), len(self.fresh),
                head_of(self.retries[0]) if self.retries else None,
                head_of(self.fresh[0]) if self.fresh else None)


class Model:
    """The buffer contract: queues of slots, snapshots, commits and walks."""

    def __init__(self):
        self.queues = {}

    def queue(self, number):
        return self.queues.setdefault(number, Queue())

    def enqueue(self, number, slot):
        self.queue(number).fresh.append(slot)

    def snapshot(self, number):
        """Beats an open streams: (retry flag, slot word)."""
        state = self.queue(number)
        assert not state.out_retries and not state.out_fresh, "open with a batch in flight"
        return [(1, word) for word in state.retries] + [(0, word) for word in state.fresh]

    def commit(self, number, retries, fresh):
        state = self.queue(number)
        assert retries <= len(state.retries) and fresh <= len(state.fresh)
        assert fresh == 0 or retries == len(state.retries)
        state.out_retries += state.retries[:retries]
        del state.retries[:retries]
        state.out_fresh += state.fresh[:fresh]
        del state.fresh[:fresh]

    def mark(self, number, index):
        """Set the expired bit of the index-th frame of the last snapshot."""
        state = self.queue(number)
        regions = [state.out_retries, state.retries, state.out_fresh, state.fresh]
        for region in regions:
            if index < len(region):
                region[index] = marked(region[index])
                return region[index]
            index -= len(region)
        raise AssertionError("mark outside the queue")

    def walk_beats(self, number, mode):
        state = self.queue(number)
        if mode == WALK_FLUSH:
            return ([(SEG_RETRY, word) for word in state.retries]
                    + [(SEG_NEW, word) for word in state.fresh])
        return ([(SEG_OUT_RETRY, word) for word in state.out_retries]
                + [(SEG_RETRY, word) for word in state.retries]
                + [(SEG_OUT_NEW, word) for word in state.out_fresh])

    def walk_end(self, number, mode, kept):
        state = self.queue(number)
        state.out_retries = []
        state.out_fresh = []
        state.retries = list(kept)
        if mode == WALK_FLUSH:
            assert not kept
            state.fresh = []

    def min_blocks(self):
        return sum(-(-state.live() // SLOTS_PER_BLOCK) for state in self.queues.values())

    def max_blocks(self):
        """Blocks held once no batch is in flight: dense retries and a gap
        of at most six dead slots in at most two blocks."""
        total = 0
        for state in self.queues.values():
            if state.live():
                total += (-(-len(state.retries) // SLOTS_PER_BLOCK)
                          + -(-len(state.fresh) // SLOTS_PER_BLOCK) + 1)
        return total
