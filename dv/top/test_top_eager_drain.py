# ============================================================================
# test_top_eager_drain.py  Eager radios, overlapped completions, bounded drain
# ============================================================================

import math
import time
from collections import Counter
from dataclasses import replace

import cocotb
from cocotb.triggers import Lock, Timer

from model.aud_model import RETRY, STA_SETTLE, StationConfig
from model.records import (AC_TIDS, BE, BK, DATA, MGMT, N_AC, N_BLOCK, N_RADIO, NO_STATION,
                           REASON_NAME, STATUS_NAME, TID_TO_AC, VI, VO, BatchHeader)
from tb.env import CLOCK_NS, start_env
from tb.service import announce
from tb.stress import Tally

# ============================================================================
# Settings
# ============================================================================

NUM_STA       = 64
STATIONS      = (8, 64)
TIDS          = (1, 4)
PHASES        = 9
PHASE_FRAMES  = (600, 1200)
BURST         = (1, 32)
PAUSE         = (0, 30)
LENGTH        = (40, 1500)
LOSSLESS      = 0.03
LOSS          = (0.1, 0.5)
RETRY_LIMIT   = (2, 4)
DELAY         = (0, 40)
SSN_SHIFT     = 0.2
IDLE_GAP      = 2
ACTION_GAP    = (50, 500)
SLEEP_TIME    = (200, 3000)
NAP_SHARE     = 4
NAP           = 0.2
DELETES       = 0.6
SPREAD        = 0.5

# Rates and TXOPs are chosen so that B1 never cuts a batch: at code 20,000 and
# a TXOP of 4,000 B1 is 131,250 bytes, above 64 MPDUs of 1,500 bytes. Windows
# of 256 and 1,024 hold RETRY_LIMIT batches of 64 MPDUs, so a batch is cut
# only by its station's MPDU limit, its last frame or B2.
RATE          = (20000, 60000)
TXOP          = (4000, 30000)
MPDUS         = (4, 8, 16, 64)
WINDOWS       = (1, 2)
MAX_BYTES     = 1 << 20
WATCHDOG      = 40_000_000

# ============================================================================
# Drain bound
# ============================================================================

# Both limits were fixed before the first run. During a drain no descriptor
# arrives, no station sleeps, no lifetime or TWT applies, and every head frame
# fits B1.
#
# Round trip of one batch: the first MPDU within 40 cycles of the request
# (5.2), M MPDUs at 0.8 per cycle, the radio's completion delay of up to 40
# cycles, the completion's frames at 4 cycles each (the dequeue target of
# section 13), the settle bound 4 x NUM_STA + 64 (7.6) before the queue is
# linked again, the close of the lane's previous batch within 359 cycles
# (7.4), and on average four requests, one per AC, each answered within 40
# cycles and followed by the radio's idle gap.
#
# Stall: while descriptors are held, some batch, completion or record must
# come within one round trip of the largest batch. A queue with no batch in
# flight is servable, so it is linked and taken within that time, and a batch
# in flight ends and is completed within it.
#
# Drain: each held descriptor is sent at most RETRY_LIMIT more times (6.2),
# so at most H x R MPDUs are left, which take 4 x H x R cycles at the dequeue
# target. The last queue left may then need its batches one after another. A
# queue of h frames with MPDU limit M needs at most ceil(h x R / M) + R
# batches, because a batch carries M MPDUs or every frame the queue holds.
# The quantum of 65,535 gives every credit room for 21 batches of the
# largest airtime (3,104 at code 20,000 with O 640), and B2 cuts at most the
# last of them, so the count grows by 1/21. Each of those batches costs one
# round trip.
FIRST_MPDU    = 40
BEAT_CYCLES   = 1.25
CLOSE_CYCLES  = 359
DEQUEUE_CYCLE = 4
WALK_CYCLE    = 4
QUANTUM       = 65535
CUT_SHARE     = 21


def settle_bound():
    return 4 * NUM_STA + 64


def round_trip(mpdus):
    return (FIRST_MPDU + math.ceil(BEAT_CYCLES * mpdus) + DELAY[1] + WALK_CYCLE * mpdus
            + settle_bound() + CLOSE_CYCLES + N_AC * (FIRST_MPDU + IDLE_GAP))


STALL = round_trip(max(MPDUS))


def drain_bound(held, retry, queues):
    """Cycles to return every held descriptor, from the queues as (frames, MPDU limit)."""
    bulk = DEQUEUE_CYCLE * held * retry
    tail = max((math.ceil((math.ceil(frames * retry / mpdus) + retry) * (CUT_SHARE + 1)
                          / CUT_SHARE) * round_trip(mpdus) for frames, mpdus in queues),
               default=0)
    return bulk + tail + STA_SETTLE + settle_bound()


# ============================================================================
# Stimulus
# ============================================================================


class EagerDrain:
    def __init__(self, env):
        self.env = env
        self.rng = env.rng
        self.model = env.model
        self.tally = Tally(env.model, lambda: env.cycle)
        self.lock = Lock()
        self.actions = Counter()
        self.requests = {(radio, ac): [] for radio in range(N_RADIO) for ac in range(N_AC)}
        self.asleep = {}
        self.deleting = None
        self.host_paused = False
        self.running = False
        self.drains = []
        self.sent = 0
        self._watch_requests()

    def _watch_requests(self):
        """Keep the answer of every request, to tell which rings were asked during a drain."""
        check = self.model.batch

        def batch(radio, ac, txop, request_cycle, beats):
            record = check(radio, ac, txop, request_cycle, beats)
            self.requests[(radio, ac)].append((request_cycle, BatchHeader.decode(beats[0][0])
                                               .reason))
            return record

        self.model.batch = batch

    # ========================================================================
    # Set-up
    # ========================================================================

    async def setup(self):
        env = self.env
        rng = self.rng
        await env.set_num_sta(NUM_STA)
        for ac in range(N_AC):
            await env.configure_ac(ac, quantum=QUANTUM)
        count = rng.randint(*STATIONS)
        self.stations = sorted(rng.sample(range(NUM_STA), count))
        self.queues = {}
        self.configs = {}
        for index, sta in enumerate(self.stations):
            # Every other station holds both TIDs of one or two ACs on several radios
            if index % 2 == 0:
                mask = rng.choice((0b011, 0b101, 0b110, 0b111, 0b111))
                tids = set()
                for ac in rng.sample(range(N_AC), rng.randint(1, 2)):
                    tids |= set(AC_TIDS[ac])
            else:
                mask = rng.randint(1, 7)
                tids = set(rng.sample(range(8), rng.randint(*TIDS)))
            cfg = StationConfig(enable=True, radios=mask, weight=rng.randint(1, 4),
                                max_bytes=MAX_BYTES, max_mpdus=rng.choice(MPDUS),
                                win=tuple(rng.choice(WINDOWS) for _ in range(8)))
            await self.configure(sta, cfg)
            self.configs[sta] = cfg
            self.queues[sta] = sorted(tids)
            for radio in range(N_RADIO):
                await env.set_rate(radio, sta, rng.randint(*RATE))
        await env.rate_source.wait()
        await env.cycles(80)
        multi = sum(1 for sta in self.stations
                    if bin(self.configs[sta].radios).count("1") > 1
                    and len(self.queues[sta]) > 1)
        announce(env, "eager_drain", [
            f"{count} stations of NUM_STA {NUM_STA}, {multi} with several TIDs on several"
            f" radios, {sum(len(tids) for tids in self.queues.values())} station-TIDs",
            f"{PHASES} phases of {PHASE_FRAMES[0]} to {PHASE_FRAMES[1]} descriptors, radios"
            f" asking on random ACs whenever o_req_ready allows",
            f"completions {DELAY[0]} to {DELAY[1]} cycles after the last beat, loss"
            f" {LOSS[0]:.0%} to {LOSS[1]:.0%}, retry limit {RETRY_LIMIT[0]} to {RETRY_LIMIT[1]}",
            "each phase ends with a drain held to the bound written in the test"])

    async def configure(self, sta, cfg):
        async with self.lock:
            return await self.env.configure_station(sta, cfg)

    async def commit(self, sta, **values):
        return await self.configure(sta, replace(self.model.station(sta).now, **values))

    # ========================================================================
    # Phase
    # ========================================================================

    async def phase(self, index):
        env = self.env
        rng = self.rng
        loss = rng.uniform(*LOSS)
        limits = [rng.randint(*RETRY_LIMIT) for _ in range(N_AC)]
        for ac, limit in enumerate(limits):
            await env.configure_ac(ac, retry=limit)
        frames = rng.randint(*PHASE_FRAMES)
        active = rng.sample(self.stations, max(1, len(self.stations) * rng.randint(1, 4) // 4))
        egress = rng.choice((0.0, 0.0, 0.2))
        bar = rng.choice((0.0, 0.3))
        env.log.info("phase %d: %d descriptors to %d stations, loss %.2f, retry limits %s,"
                     " egress stall %.1f, BlockAckReq stall %.1f", index, frames, len(active),
                     loss, limits, egress, bar)
        env.backpressure(egress=egress, bar=bar)
        await env.start_radios(acs=(BK, BE, VI, VO), txop=TXOP, gap=(0, 0), loss=loss,
                               delay=DELAY, ssn_shift=SSN_SHIFT, idle_gap=IDLE_GAP)
        self.running = True
        host = cocotb.start_soon(self.host(active, frames))
        control = cocotb.start_soon(self.control())
        await host
        self.running = False
        await control
        await self.drain(index)

    async def host(self, active, count):
        env = self.env
        rng = self.rng
        sent = 0
        while sent < count:
            while self.host_paused:
                await Timer(CLOCK_NS * 8, unit="ns")
            sta = rng.choice(active)
            tids = self.queues[sta] if rng.random() < SPREAD else [rng.choice(self.queues[sta])]
            size = min(count - sent, rng.randint(*BURST))
            for index in range(size):
                cls = MGMT if rng.random() < LOSSLESS else DATA
                env.send(sta, tids[index % len(tids)], rng.randint(*LENGTH), cls)
            sent += size
            self.sent += size
            await Timer(CLOCK_NS * (rng.randint(*PAUSE) + 1), unit="ns")
        await env.ingress_idle()

    # ========================================================================
    # Sleep and delete
    # ========================================================================

    async def control(self):
        rng = self.rng
        delete_at = rng.randint(0, 8) if rng.random() < DELETES else None
        count = 0
        while self.running:
            await self.env.cycles(rng.randint(*ACTION_GAP))
            if not self.running:
                break
            if count == delete_at:
                await self.delete()
            elif rng.random() < NAP:
                await self.nap()
            else:
                await self.sleep()
            count += 1

    async def sleep(self):
        awake = [sta for sta in self.stations if sta not in self.asleep]
        if not awake:
            return
        sta = self.rng.choice(awake)
        await self.commit(sta, sleep=True)
        self.actions["sleep"] += 1
        self.asleep[sta] = cocotb.start_soon(self.wake_later([sta]))

    async def nap(self):
        """A group of stations sleeps and wakes together, so their queues open at once."""
        awake = [sta for sta in self.stations if sta not in self.asleep]
        group = self.rng.sample(awake, len(awake) // NAP_SHARE)
        if not group:
            return
        for sta in group:
            await self.commit(sta, sleep=True)
        self.actions["nap"] += 1
        task = cocotb.start_soon(self.wake_later(group))
        for sta in group:
            self.asleep[sta] = task

    async def wake_later(self, group):
        end = self.env.cycle + self.rng.randint(*SLEEP_TIME)
        while self.running and self.env.cycle < end:
            await self.env.cycles(50)
        for sta in group:
            await self.wake(sta)

    async def wake(self, sta):
        await self.commit(sta, sleep=False)
        self.asleep.pop(sta, None)
        self.actions["wake"] += 1

    async def delete(self):
        """Delete a station, preferring one with a batch in flight, then enable it again."""
        env = self.env
        model = self.model
        awake = [sta for sta in self.stations if sta not in self.asleep]
        busy = [sta for sta in awake
                if any(model.queue(sta, tid).inflight is not None for tid in range(8))]
        if not awake:
            return
        sta = self.rng.choice(busy or awake)
        self.deleting = sta
        async with self.lock:
            await env.delete_station(sta)
        await env.wait_delete(sta)
        self.actions["delete in flight" if sta in busy else "delete"] += 1

        # A descriptor in admission can see either side of the enable
        self.host_paused = True
        await env.ingress_idle()
        await self.configure(sta, replace(model.station(sta).now, enable=True))
        await env.cycles(4)
        self.host_paused = False
        self.deleting = None

    # ========================================================================
    # Drain
    # ========================================================================

    async def drain(self, index):
        env = self.env
        model = self.model
        await env.ingress_idle()
        for task in set(self.asleep.values()):
            await task

        held = model.held_count()
        retry = max(cfg.now.retry for cfg in model.ac_cfg)
        queues = []
        for (sta, _), queue in model.queues.items():
            frames = len(queue.fresh) + len(queue.retries)
            if queue.inflight is not None:
                frames += len(queue.inflight.frames)
            if frames:
                queues.append((frames, model.station(sta).now.max_mpdus))
        bound = drain_bound(held, retry, queues)
        deepest = max(queues, default=(0, 0))
        start = env.cycle
        env.log.info("phase %d drain from cycle %d: %d descriptors held, retry limit %d,"
                     " deepest queue %d frames (MPDU limit %d), bound %d cycles", index, start,
                     held, retry, deepest[0], deepest[1], bound)

        progress, moved = None, start
        while model.held_count() or not all(radio.idle() for radio in env.radios):
            now = env.cycle
            seen = (model.returned, sum(len(radio.batches) for radio in env.radios),
                    tuple(int(radio.ba_count.value) for radio in env.radios))
            if seen != progress:
                progress, moved = seen, now
            if now - start > bound:
                self.fail_drain(f"{bound} cycles into the drain of phase {index}", start)
            if now - moved > STALL:
                self.fail_drain(f"with no batch, completion or record for {now - moved} cycles"
                                f" (stall bound {STALL}), {now - start} cycles into the drain"
                                f" of phase {index}", start)
            await env.wait_cycles(100)
        took = env.cycle - start
        self.drains.append((index, held, took, bound))
        env.log.info("phase %d drained in %d cycles of %d", index, took, bound)
        for radio in env.radios:
            await radio.stop()
        env.backpressure()
        await env.cycles(200)

        model.check_drained()
        self.tally.check()
        free = await env.free_blocks()
        assert free == N_BLOCK, f"FREE_BLOCKS {free} after the drain of phase {index}"

    def fail_drain(self, when, start):
        stuck = self.stuck(start)
        for line in stuck:
            self.env.log.error("drain: %s", line)
        raise AssertionError(
            f"{self.model.held_count()} descriptors still held {when} (cycle {self.env.cycle}),"
            f" {len(stuck)} station-TIDs queued with the radios asking: {'; '.join(stuck[:4])}")

    def stuck(self, since):
        """Station-TIDs with frames queued and no batch in flight, with the requests since."""
        model = self.model
        lines = []
        for (sta, tid), queue in sorted(model.queues.items()):
            waiting = len(queue.fresh) + len(queue.retries)
            if not waiting or queue.inflight is not None:
                continue
            cfg = model.station(sta).now
            ac = TID_TO_AC[tid]
            last = queue.last_batch
            after = max(since, last.beat_cycles[-1] if last is not None else 0)
            answers = [reason for radio in range(N_RADIO) if cfg.radios >> radio & 1
                       for cycle, reason in self.requests[(radio, ac)]
                       if cycle > after + settle_bound()]
            if last is None:
                history = "never sent"
            else:
                accepted = last.ba_index is not None and \
                    self.env.radios[last.radio].taken(last.ba_index)
                history = (f"last batch radio {last.radio} tag {last.tag} last beat cycle"
                           f" {last.beat_cycles[-1]}, completion"
                           f" {'accepted' if accepted else 'not accepted'}")
            retries = sum(1 for frame in queue.retries if frame.state == RETRY)
            lines.append(
                f"station {sta} TID {tid} (AC {ac}, radios {cfg.radios:03b}): {waiting} frames"
                f" queued ({retries} retries), {history}; {len(answers)} requests on its rings"
                f" after the settle bound, {answers.count(NO_STATION)} answered"
                f" {REASON_NAME[NO_STATION]}")
        return lines

    # ========================================================================
    # Report
    # ========================================================================

    def report(self, seconds):
        env = self.env
        statuses = Counter(STATUS_NAME[frame.status] for frame in self.model.frames.values()
                           if frame.status is not None)
        rows = [(name, count) for name, count in sorted(self.actions.items())]
        rows += [(f"phase {index} drain", f"{took} cycles for {held} descriptors, bound {bound}")
                 for index, held, took, bound in self.drains]
        rows += [("descriptors sent", self.sent),
                 ("statuses", dict(statuses)),
                 ("BlockAckReq requests", len(self.model.bars_seen)),
                 ("model", env.stats()),
                 ("cycles", env.cycle),
                 ("wall time", f"{seconds:.0f} s")]
        env.report("eager radios and bounded drains", rows)


@cocotb.test()
async def eager_drain(dut):
    """Completions behind radios that ask whenever they may, each phase drained to a bound."""
    env = await start_env(dut, watchdog_cycles=WATCHDOG)
    start = time.monotonic()
    test = EagerDrain(env)
    await test.setup()
    phases = int(cocotb.plusargs.get("phases", PHASES))
    for index in range(phases):
        await test.phase(index)
    await env.check_quiescent()
    test.report(time.monotonic() - start)
