# ============================================================================
# probe.py  Deficit probe through the byte budget B2
# ============================================================================

from fractions import Fraction

from model.aud_model import StationConfig
from model.records import VI, mpdu_cost

TXOP_MAX = (1 << 18) - 1
TINY = 1


def deficit_bracket(sizes, next_cost, code, overhead):
    """Deficits D that make B2 stop a batch with these MPDU costs before a frame of next_cost.

    Holds only for a batch of two or more MPDUs stopped by B2 alone.
    Returns (low, high) with low <= D < high.
    """
    total = sum(sizes)
    low = overhead + Fraction(512 * total, code)
    high = overhead + Fraction(512 * (total + next_cost), code)
    return low, high


def credit(target):
    """Weight and quantum with a product of at least target."""
    weight = max(1, -(-int(target) // 65535))
    quantum = -(-int(target) // weight)
    return weight, quantum


async def wait_queued(env, sta, tid, count, limit=20000):
    start = env.cycle
    while len(env.model.queue(sta, tid).fresh) < count:
        if env.cycle - start > limit:
            raise AssertionError(f"station {sta} TID {tid} holds"
                                 f" {len(env.model.queue(sta, tid).fresh)} of {count} frames")
        await env.cycles(16)
    await env.cycles(16)


class Probe:
    """One station whose first batch is cut by its byte limit and second by its deficit.

    The first batch takes the station's credit WEIGHT x QUANTUM as its deficit,
    which holds when the station joins the ring alone with a deficit of zero.
    """

    def __init__(self, env, sta, code, big_length, big_count, radio=0, overhead=160,
                 tiny_bytes=4000):
        self.env = env
        self.sta = sta
        self.code = code
        self.radio = radio
        self.overhead = overhead
        self.big_length = big_length
        self.big_count = big_count
        self.first_size = big_count * mpdu_cost(big_length)
        self.estimate = overhead + Fraction(512 * self.first_size, code)
        target = self.estimate + overhead + Fraction(512 * tiny_bytes, code)
        self.weight, self.quantum = credit(target + 1)
        self.credit = self.weight * self.quantum
        self.tiny_count = min(1024, 2 * tiny_bytes // mpdu_cost(TINY))

    async def setup(self):
        env = self.env
        if self.credit > TXOP_MAX:
            raise AssertionError(f"probe credit {self.credit} above the TXOP field")
        await env.configure_ac(VI, txop=TXOP_MAX, quantum=self.quantum)
        await env.set_overhead(self.radio, self.overhead)
        await env.configure_station(self.sta, StationConfig(
            enable=True, radios=1 << self.radio, weight=self.weight,
            max_bytes=self.first_size, max_mpdus=1024, win=(2,) * 8))
        await env.set_rate(self.radio, self.sta, self.code)
        await env.rate_source.wait()
        await env.cycles(80)

    async def first_batch(self):
        env = self.env
        # Tiny frames behind the big ones keep the station backlogged
        for _ in range(self.big_count):
            env.send(self.sta, 4, self.big_length)
        for _ in range(self.tiny_count):
            env.send(self.sta, 4, TINY)
        await wait_queued(env, self.sta, 4, self.big_count + self.tiny_count)
        _, _, batch = await env.radios[self.radio].request_batch(VI, TXOP_MAX)
        assert batch is not None and batch.sta == self.sta and batch.tid == 4, \
            f"probe station {self.sta} did not get its first batch"
        assert len(batch.frames) == self.big_count, \
            f"first batch has {len(batch.frames)} MPDUs, the byte limit allows {self.big_count}"
        self.first = batch
        return batch

    async def second_batch(self, tid=5):
        env = self.env
        for _ in range(self.tiny_count):
            env.send(self.sta, tid, TINY)
        await wait_queued(env, self.sta, tid, self.tiny_count)
        await env.cycles(100)
        _, _, batch = await env.radios[self.radio].request_batch(VI, TXOP_MAX)
        assert batch is not None and batch.sta == self.sta, \
            f"probe station {self.sta} did not get its second batch"
        queue = env.model.queue(self.sta, batch.tid)
        following = list(queue.order())
        assert following, (f"second batch took all {len(batch.frames)} frames of TID {batch.tid}"
                           f" ({batch.size} bytes), the deficit did not limit it")
        assert len(batch.frames) >= 2, "second batch too short to bracket the deficit"
        self.second = batch
        sizes = [mpdu_cost(frame.desc.length) for frame in batch.frames]
        return deficit_bracket(sizes, mpdu_cost(following[0].desc.length), self.code,
                               self.overhead)
