# ============================================================================
# service.py  Request loops, feeders and timing helpers for scheduler tests
# ============================================================================

from collections import Counter

import cocotb
from cocotb.triggers import Timer

from model.aud_model import LEAD_US, RETURNED, StationConfig
from model.records import BE, NO_STATION, REASON_NAME, STATUS_NAME

from . import regs
from .env import CLOCK_NS

LATENCY_MAX = 40
TU_US       = 1024


def station(**values):
    base = dict(enable=True, radios=0b001, weight=1, max_bytes=1 << 20, max_mpdus=16,
                win=(2,) * 8)
    base.update(values)
    return StationConfig(**base)


def reason(beats):
    return beats[0][0] >> 15 & 7


# ============================================================================
# Lead guarantee
# ============================================================================


def aging_pass(num_sta, queues_opened, frames):
    return 16 * num_sta + 64 * queues_opened + 2 * frames


def settle_bound(num_sta):
    return 4 * num_sta + 64


def lead_holds(tick_div, num_sta, queues_opened, frames):
    """Whether the lead time covers one aging pass and the settle bound."""
    return LEAD_US * tick_div > aging_pass(num_sta, queues_opened, frames) + settle_bound(num_sta)


def lead_statement(tick_div, num_sta, queues_opened, frames):
    need = aging_pass(num_sta, queues_opened, frames) + settle_bound(num_sta)
    return (f"TICK_DIV {tick_div} and NUM_STA {num_sta}: lead {LEAD_US} us = "
            f"{LEAD_US * tick_div} cycles against an aging pass of "
            f"{aging_pass(num_sta, queues_opened, frames)} cycles ({queues_opened} queues"
            f" opened, {frames} frames) plus a settle bound of {settle_bound(num_sta)}, "
            f"{need} cycles in all")


async def set_timing(env, tick_div, num_sta):
    await env.set_num_sta(num_sta)
    await env.set_tick_div(tick_div)


async def now_us(env):
    value = await env.read(regs.NOW_US)
    env.model.calibrate(env.cycle, value)
    return value


async def wait_until_us(env, target, tick_div):
    """Wait until NOW_US reaches target, polling ever closer."""
    while True:
        value = await now_us(env)
        if value >= target:
            return value
        left = (target - value) * tick_div
        await env.wait_cycles(max(4, left - 2 * tick_div) if left > 4 * tick_div else 4)


# ============================================================================
# Traffic
# ============================================================================


async def lose_one_each(env, stations, settle=80, ac=BE, tid=0, length=200, txop=60000):
    """Each station loses one frame on radio 0 while i_bar_ready[0] is low.

    Gives the descriptors sent. The radio's BlockAckReq port stays paused.
    """
    radio = env.radios[0]
    radio.bar.pause = True
    descs = [env.send(sta, tid, length) for sta in stations]
    await env.ingress_idle()
    await env.cycles(settle)
    for _ in stations:
        _, beats, batch = await radio.request_batch(ac, txop)
        assert batch is not None, f"no batch, reason {REASON_NAME[reason(beats)]}"
        radio.complete(batch, bitmap=[])
        await radio.accepted(batch)
    await env.cycles(2000)
    return descs


class Feeder:
    """Keeps chosen queues at a level of frames, as the model counts them."""

    def __init__(self, env, levels, length=200, period=50):
        self.env = env
        self.levels = dict(levels)
        self.length = length
        self.period = period
        self.task = None

    def lengths(self, key):
        value = self.length
        return value(key) if callable(value) else value

    async def _run(self):
        env = self.env
        while True:
            if env.ing.empty():
                for (sta, tid), level in self.levels.items():
                    queue = env.model.queue(sta, tid)
                    short = level - len(queue.fresh) - len(queue.retries)
                    for _ in range(max(0, short)):
                        env.send(sta, tid, self.lengths((sta, tid)))
            await Timer(CLOCK_NS * self.period, unit="ns")

    def start(self):
        self.task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None


class Requester:
    """Back-to-back requests on one radio, each batch completed at once.

    Every answer is kept as (request cycle, first MPDU latency or None,
    reason, batch).
    """

    def __init__(self, env, radio, acs, txop=60000, gap=0, lost=None, delay=(10, 40)):
        self.env = env
        self.radio = env.radios[radio]
        self.acs = acs
        self.txop = txop
        self.gap = gap
        self.lost = lost
        self.delay = delay
        self.answers = []
        self.running = False
        self.task = None
        self.hold = None

    async def _complete(self, batch):
        env = self.env
        await Timer(CLOCK_NS * env.rng.randint(*self.delay), unit="ns")
        self.radio.complete(batch, lost=self.lost(batch) if self.lost else set())

    async def _run(self):
        env = self.env
        while self.running:
            if self.hold is not None and self.hold():
                await Timer(CLOCK_NS * 4, unit="ns")
                continue
            ac = env.rng.choice(self.acs)
            request_cycle, beats, batch = await self.radio.request(ac, self.txop)
            latency = beats[1][1] - request_cycle if batch is not None else None
            self.answers.append((request_cycle, latency, reason(beats), batch))
            if batch is not None:
                cocotb.start_soon(self._complete(batch))
            else:
                await Timer(CLOCK_NS * 8, unit="ns")
            if self.gap:
                await Timer(CLOCK_NS * self.gap, unit="ns")

    def start(self):
        self.running = True
        self.task = cocotb.start_soon(self._run())
        return self

    async def stop(self):
        self.running = False
        while self.task is not None and not self.task.done():
            await Timer(CLOCK_NS * 16, unit="ns")

    def late(self, limit=LATENCY_MAX, since=None):
        return [(cycle, latency, batch.sta) for cycle, latency, _, batch in self.answers
                if latency is not None and latency > limit and (since is None or cycle >= since)]

    def summary(self, since=None):
        chosen = [answer for answer in self.answers if since is None or answer[0] >= since]
        latencies = [latency for _, latency, _, _ in chosen if latency is not None]
        empty = Counter(REASON_NAME[code] for _, latency, code, _ in chosen if latency is None)
        text = f"{len(chosen)} requests, {len(latencies)} batches"
        if latencies:
            text += (f", first MPDU min {min(latencies)} mean"
                     f" {sum(latencies) / len(latencies):.1f} max {max(latencies)} cycles")
        if empty:
            text += f", empty {dict(empty)}"
        return text

    def no_station(self):
        return sum(1 for _, latency, code, _ in self.answers
                   if latency is None and code == NO_STATION)


async def stop_all(requesters):
    for requester in requesters:
        await requester.stop()


def announce(env, name, lines):
    """Print the chosen settings and their reasons before the stimulus starts."""
    for line in lines:
        print(f"SETTINGS {name}: {line}", flush=True)
        env.log.info("settings %s: %s", name, line)


def all_returned(env, descs):
    return all(env.model.frames[desc.cookie].state == RETURNED for desc in descs)


def statuses(env, descs):
    """Statuses of the descriptors that have been returned, counted by name."""
    return Counter(STATUS_NAME[env.model.frames[desc.cookie].status] for desc in descs
                   if env.model.frames[desc.cookie].state == RETURNED)
