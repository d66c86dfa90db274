# ============================================================================
# probe.py  Deficit probe through the byte budget B2
# ============================================================================

import math
from fractions import Fraction

from model.aud_model import StationConfig
from model.records import VI, mpdu_cost

TXOP_MAX = (1 << 18) - 1
TINY = 1


def deficit_bracket(sizes, next_cost, code, overhead):
    """Deficits D that make B2 stop a batch with these MPDU costs before a frame of next_cost.

    Holds only for a batch of two or more MPDUs stopped by B2 alone. B2 uses
    the deficit rounded down to whole 1/16 us, so the bracket has integer ends.
    Returns (low, high) with low <= D < high.
    """
    total = sum(sizes)
    low = overhead + Fraction(512 * total, code)
    high = overhead + Fraction(512 * (total + next_cost), code)
    return math.ceil(low), math.ceil(high)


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

    Both TIDs of VI hold the same frames, big ones then tiny ones, so that the
    station stays eligible with a positive deficit while either TID is in
    flight and the ring starts no new round between the two batches. The
    first batch takes the single credit WEIGHT x QUANTUM of a station that
    joined the ring alone. After it, the byte limit is lifted and the second
    batch takes the big frames of the other TID, then tiny frames up to B2.
    """

    def __init__(self, env, sta, code, big_length, big_count, radio=0, overhead=160,
                 second_code=None):
        self.env = env
        self.sta = sta
        self.code = code
        self.second_code = second_code or code
        self.radio = radio
        self.overhead = overhead
        self.big_length = big_length
        self.big_count = big_count
        self.tiny_count = min(1000, 1024 - big_count)
        self.first_size = big_count * mpdu_cost(big_length)
        self.estimate = overhead + Fraction(512 * self.first_size, code)

        # Aim B2 of the second batch at the middle of the tiny frames
        self.aim = overhead + Fraction(512 * (self.first_size
                                              + self.tiny_count * mpdu_cost(TINY) // 2),
                                       self.second_code)
        self.weight, self.quantum = credit(self.estimate + self.aim + 1)
        self.credit = self.weight * self.quantum
        self.cfg = StationConfig(enable=True, radios=1 << radio, weight=self.weight,
                                 max_bytes=self.first_size, max_mpdus=1024, win=(2,) * 8)

    def measured_for_aim(self):
        """Measured airtime that leaves the aimed deficit after the correction."""
        return int(self.credit - self.aim)

    async def setup(self):
        env = self.env
        if self.credit > TXOP_MAX:
            raise AssertionError(f"probe credit {self.credit} above the TXOP field")
        await env.configure_ac(VI, txop=TXOP_MAX, quantum=self.quantum)
        await env.set_overhead(self.radio, self.overhead)
        await env.configure_station(self.sta, self.cfg)
        await env.set_rate(self.radio, self.sta, self.code)
        await env.rate_source.wait()
        await env.cycles(80)

    async def first_batch(self):
        env = self.env
        for tid in (4, 5):
            for _ in range(self.big_count):
                env.send(self.sta, tid, self.big_length)
            for _ in range(self.tiny_count):
                env.send(self.sta, tid, TINY)
        for tid in (4, 5):
            await wait_queued(env, self.sta, tid, self.big_count + self.tiny_count)
        _, beats, batch = await env.radios[self.radio].request_batch(VI, TXOP_MAX)
        assert batch is not None and batch.sta == self.sta, \
            f"probe station {self.sta} did not get its first batch, reason {beats[0][0] >> 15 & 7}"
        assert len(batch.frames) == self.big_count, \
            f"first batch has {len(batch.frames)} MPDUs, the byte limit allows {self.big_count}"
        self.first = batch

        # Lift the byte limit for the second batch
        await env.configure_station(self.sta, self.cfg.__class__(**{
            **self.cfg.__dict__, "max_bytes": (1 << 24) - 1}))
        await env.cycles(20)
        return batch

    async def second_batch(self):
        """Returns (low, high) with low <= floor(D) < high for the deficit D at the request."""
        env = self.env
        _, beats, batch = await env.radios[self.radio].request_batch(VI, TXOP_MAX)
        assert batch is not None and batch.sta == self.sta, \
            f"probe station {self.sta} did not get its second batch, reason {beats[0][0] >> 15 & 7}"
        self.second = batch
        queue = env.model.queue(self.sta, batch.tid)
        following = list(queue.order())
        count = len(batch.frames)
        assert count > self.big_count and following and count < 1024, \
            (f"second batch of {count} MPDUs ({batch.size} bytes) on TID {batch.tid} was not cut"
             f" by B2 inside the tiny frames, which start after MPDU {self.big_count}")
        sizes = [mpdu_cost(frame.desc.length) for frame in batch.frames]
        return deficit_bracket(sizes, mpdu_cost(following[0].desc.length), self.second_code,
                               self.overhead)
