# ============================================================================
# stress.py  Random interleaving of every mode change
# ============================================================================

from collections import Counter
from dataclasses import dataclass, replace

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from model.aud_model import AcConfig, StationConfig
from model.records import (BE, BK, MGMT, N_AC, N_BLOCK, N_RADIO, SN_MOD, TID_TO_AC, VI, VO,
                           BarRequest, BatchHeader, Completion, ba_header_word)

from . import regs
from .env import CLOCK_NS
from .radio import Radio
from .traffic import random_descriptor, restore_rates

RATE_DRAIN = 2000
MAX_BYTES  = (1 << 24) - 1
TXOP_DRAIN = 40000


@dataclass
class Settings:
    descriptors: int = 4000
    stations: tuple = (0, 1, 2, 3, 5, 8, 13, 21, 34, 55, 89, 144, 233, 377, 610, 1023)
    tick_div: int = 2
    loss: float = 0.1
    jitter: float = 0.05
    errors: float = 0.04         # wrong tag, beat count or TID, from the radio model
    protocol: float = 0.05       # duplicate, stale or bad start SN
    invalid: float = 0.03
    action_gap: tuple = (20, 300)
    fill: bool = True
    watchdog: int = 3000000


# ============================================================================
# Radio with duplicate, stale and bad start SN completions
# ============================================================================


class StressRadio(Radio):
    protocol = 0.0
    kinds = None
    hold_station = None
    hold_requests = False
    requesting = False

    @classmethod
    def adopt(cls, radio, protocol):
        radio.__class__ = cls
        radio.protocol = protocol
        radio.kinds = Counter()
        return radio

    async def request(self, ac, txop):
        while self.hold_requests:
            await Timer(2 * 8, unit="ns")
        self.requesting = True
        try:
            return await super().request(ac, txop)
        finally:
            self.requesting = False

    async def _complete_later(self, batch):
        await Timer(2 * self.rng.randint(*self.delay), unit="ns")
        while batch.sta == self.hold_station:
            await Timer(2 * 16, unit="ns")
        kind = None
        if self.rng.random() < self.protocol:
            kind = self.rng.choice(("duplicate", "stale", "bad_ssn"))
        if kind == "bad_ssn":
            next_sn = self.model.queue(batch.sta, batch.tid).next_sn
            self.complete(batch, ssn=(next_sn + self.rng.randint(1, 2047)) % SN_MOD)
        else:
            ssn, beats, bitmap = self.complete(batch)
            if kind == "duplicate":
                header = ba_header_word(batch.sta, batch.tid, ssn, beats, batch.tag,
                                        batch.measured)
                self.send_raw([header] + bitmap)
            elif kind == "stale":
                old = self.stale_candidate()
                if old is None:
                    kind = None
                else:
                    self.stale(old)
        if kind:
            self.kinds[kind] += 1

    def stale_candidate(self):
        """A completed batch of this radio whose tag no batch in flight can carry."""
        count = self.model.tags[self.index]
        for old in reversed(self.batches[-64:]):
            age = (count - old.tag) % 256
            inflight = self.model.queue(old.sta, old.tid).inflight
            clash = inflight is not None and inflight.radio == self.index and \
                inflight.tag == old.tag
            if old.completed and 1 <= age <= 192 and not clash:
                return old
        return None


# ============================================================================
# Independent return tally
# ============================================================================


class Tally:
    """Counts completion records per cookie beside the model, reset with it."""

    def __init__(self, model, now):
        self.sent = set()
        self.seen = Counter()
        self.inside = False
        ingress, egress, reset = model.ingress, model.egress, model.reset

        def on_ingress(word, cycle):
            self.sent.add(word >> 96 & 0xFFFFFFFF)
            self.inside = True
            try:
                ingress(word, cycle)
            finally:
                self.inside = False

        def on_egress(word, cycle):
            cookie = word >> 96 & 0xFFFFFFFF
            if not self.inside:
                self.seen[cookie] += 1
            try:
                egress(word, cycle)
            except AssertionError:
                self.explain(model, cookie, cycle)
                raise

        def on_reset(cycle):
            self.sent = set()
            self.seen = Counter()
            reset(cycle)

        model.ingress, model.egress, model.reset = on_ingress, on_egress, on_reset

    @staticmethod
    def explain(model, cookie, cycle):
        """Log the settings around a failed record, to help reduce it."""
        frame = model.frames.get(cookie)
        if frame is None or model.log is None:
            return
        ac = TID_TO_AC[frame.desc.tid]
        queue = model.queue(*frame.key)
        model.log.info("record at cycle %d of a descriptor accepted at cycle %d: %s", cycle,
                       frame.cycle, frame.desc)
        model.log.info("headroom changes %s", model.headroom.changes[-4:])
        model.log.info("AC %d changes %s", ac, model.ac_cfg[ac].changes[-4:])
        model.log.info("free blocks now %s, queue counts %d to %d, lag returns %d",
                       model.free_range(frame.cycle), queue.count_lo, queue.count_hi,
                       queue.lag_returns)

    def check(self):
        twice = sorted(cookie for cookie, count in self.seen.items() if count > 1)
        missing = sorted(self.sent - set(self.seen))
        unknown = sorted(set(self.seen) - self.sent)
        assert not twice, f"{len(twice)} descriptors returned more than once, first" \
                          f" {[hex(cookie) for cookie in twice[:4]]}"
        assert not missing, f"{len(missing)} descriptors never returned, first" \
                            f" {[hex(cookie) for cookie in missing[:4]]}"
        assert not unknown, f"{len(unknown)} records for descriptors never accepted"
        return len(self.sent)


def trace_queue(model, sta=None, tid=None):
    """Log every batch, completion, record and BlockAckReq of one queue, or of all."""
    batch, completion, egress, bar = model.batch, model.completion, model.egress, model.bar
    protocol_error, delete, delete_done = model.protocol_error, model.delete, model.delete_done
    sta_commit = model.sta_commit
    log = model.log

    def traced(key):
        return sta is None or key == (sta, tid)

    def on_batch(radio, ac, txop, request_cycle, beats):
        header = BatchHeader.decode(beats[0][0])
        try:
            record = batch(radio, ac, txop, request_cycle, beats)
        except AssertionError:
            frames = list(model.queue(header.sta, header.tid).order())[:6]
            log.info("trace: request at cycle %d, AC changes %s", request_cycle,
                     model.ac_cfg[ac].changes[-3:])
            log.info("trace: queue head %s", [(hex(frame.desc.cookie), frame.cycle, frame.state)
                                              for frame in frames])
            log.info("trace: microseconds at the request %s", model.us_range(request_cycle))
            raise
        if record is not None and traced((record.sta, record.tid)):
            log.info("trace: radio %d batch sta %d tid %d tag %d request %d header %d, sn %s",
                     radio, record.sta, record.tid, record.tag, request_cycle,
                     record.header_cycle, record.sns)
        elif record is None and sta is None:
            log.info("trace: radio %d empty batch AC %d reason %d sta %d tid %d request %d",
                     radio, ac, header.reason, header.sta, header.tid, request_cycle)
        return record

    def on_completion(record, ssn, beats, bitmap, measured, cycle):
        if traced((record.sta, record.tid)):
            log.info("trace: radio %d completion sta %d tid %d tag %d at cycle %d, ssn %d,"
                     " %d beats", record.radio, record.sta, record.tid, record.tag, cycle, ssn,
                     beats)
        return completion(record, ssn, beats, bitmap, measured, cycle)

    def on_egress(word, cycle):
        record = Completion.decode(word)
        if traced((record.sta, record.tid)):
            log.info("trace: record at cycle %d: %s", cycle, record)
        egress(word, cycle)

    def on_bar(radio, word, cycle):
        request = BarRequest.decode(word)
        if traced((request.sta, request.tid)):
            log.info("trace: radio %d BlockAckReq sta %d tid %d ssn %d at cycle %d", radio,
                     request.sta, request.tid, request.ssn, cycle)
        bar(radio, word, cycle)

    def on_protocol_error(radio):
        log.info("trace: protocol error sent on radio %d", radio)
        protocol_error(radio)

    def on_delete(station, cycle, refused):
        log.info("trace: delete of station %d at cycle %d%s", station, cycle,
                 " refused" if refused else "")
        delete(station, cycle, refused)

    def on_sta_commit(station, cfg, cycle, refused):
        if sta is None or station == sta:
            log.info("trace: station %d commit at cycle %d, enable %d%s", station, cycle,
                     cfg.enable, " refused" if refused else "")
        sta_commit(station, cfg, cycle, refused)

    def on_delete_done(station, cycle):
        log.info("trace: delete of station %d done by cycle %d", station, cycle)
        delete_done(station, cycle)

    model.batch, model.completion, model.egress, model.bar = (on_batch, on_completion,
                                                              on_egress, on_bar)
    model.protocol_error, model.delete, model.delete_done = (on_protocol_error, on_delete,
                                                             on_delete_done)
    model.sta_commit = on_sta_commit


# ============================================================================
# Stress driver
# ============================================================================


class Stress:
    def __init__(self, env, settings):
        self.env = env
        self.settings = settings
        self.rng = env.rng
        self.stations = list(settings.stations)
        self.actions = Counter()
        self.tally = Tally(env.model, lambda: env.cycle)
        self.running = False
        self.ingress_paused = False
        self.failures = []
        self.tasks = []
        self.sent = 0
        for radio in env.radios:
            StressRadio.adopt(radio, settings.protocol)

    # ========================================================================
    # Set-up
    # ========================================================================

    def cfg(self, sta):
        return self.env.model.station(sta).now

    def random_station(self, **values):
        rng = self.rng
        base = dict(enable=True, radios=rng.randint(1, 7), weight=rng.randint(1, 15),
                    max_bytes=rng.randint(12000, 400000), max_mpdus=rng.choice((8, 64, 256, 1024)),
                    win=tuple(rng.choice((0, 1, 2)) for _ in range(8)))
        base.update(values)
        return StationConfig(**base)

    async def setup(self):
        env = self.env
        await env.set_tick_div(self.settings.tick_div)
        await env.configure_ac(BK, retry=3, lifetime=2)
        await env.configure_ac(BE, retry=7, lifetime=0)
        await env.configure_ac(VI, alpha=-1, lifetime=3)
        await env.configure_ac(VO, txop=20000, quantum=1500, retry=4)
        for sta in self.stations:
            await env.configure_station(sta, self.random_station())
            for radio in range(N_RADIO):
                await env.set_rate(radio, sta, self.rng.randint(400, 20000))
        await env.rate_source.wait()
        await env.cycles(80)

    async def start(self, descriptors):
        env = self.env
        env.backpressure(ingress=0.1, egress=0.2, mpdu=0.15, bar=0.3)
        await env.start_radios(acs=(BK, BE, VI, VO), txop=(1500, 40000), gap=(0, 40),
                               loss=self.settings.loss, delay=(10, 600),
                               jitter=self.settings.jitter, errors=self.settings.errors)
        self.running = True
        self.tasks = [cocotb.start_soon(self.host(descriptors)),
                      cocotb.start_soon(self.rates())]
        self.control_task = cocotb.start_soon(self.control())

    async def stop(self, wait_host=True):
        """End the control loop after its current action, then the traffic."""
        if wait_host:
            await self.tasks[0]
        self.running = False
        await self.control_task
        for task in self.tasks:
            task.cancel()
        self.tasks = []

    # ========================================================================
    # Traffic
    # ========================================================================

    async def host(self, count):
        env = self.env
        rng = self.rng
        sent = 0
        while sent < count and self.running:
            while self.ingress_paused:
                await Timer(CLOCK_NS * 8, unit="ns")
            size = min(count - sent, rng.randint(1, 32))
            for _ in range(size):
                desc = random_descriptor(env, self.stations, invalid=self.settings.invalid)
                env.send_word(desc.word())
            sent += size
            self.sent += size
            await Timer(CLOCK_NS * (rng.randint(0, 160) + 1), unit="ns")
        await env.ingress_idle()

    async def rates(self):
        env = self.env
        rng = self.rng
        while True:
            sta = rng.choice(self.stations)
            radio = rng.randrange(N_RADIO)
            code = rng.randint(4, 65535) if rng.random() > 0.06 else rng.randrange(4)
            if rng.random() < 0.02:
                radio = 3
            await env.set_rate(radio, sta, code)
            await Timer(CLOCK_NS * rng.randint(100, 600), unit="ns")

    # ========================================================================
    # Mode changes
    # ========================================================================

    async def control(self):
        rng = self.rng
        table = [
            (self.sleep_toggle, 4), (self.twt, 3), (self.delete, 2), (self.radio_mask, 3),
            (self.ac_commit, 3), (self.station_commit, 4), (self.refused_commit, 1),
            (self.backpressure, 2), (self.deep_burst, 1), (self.enable_toggle, 1),
            (self.overhead, 1), (self.headroom, 1), (self.commit_at_request, 3),
            (self.mgmt_burst, 1),
        ]
        actions, weights = zip(*table)
        while self.running:
            action = rng.choices(actions, weights)[0]
            self.actions[action.__name__] += 1
            self.env.log.info("action %s at cycle %d", action.__name__, self.env.cycle)
            await action()
            await self.env.cycles(rng.randint(*self.settings.action_gap))

    async def quiet_ingress(self, write):
        """Write with no descriptor near the access.

        The model takes a station enable as seen by a descriptor only when
        recorded at or before its handshake, while the block can apply it a
        cycle or two earlier.
        """
        self.ingress_paused = True
        await self.env.ingress_idle()
        result = await write()
        await self.env.cycles(4)
        self.ingress_paused = False
        return result

    async def quiet_requests(self, write):
        """Write with no request open.

        The model judges a frame certainly expired by the lifetimes recorded
        up to the request handshake, while the lane can open the queue long
        after it, under a commit that follows the handshake.
        """
        env = self.env
        for radio in env.radios:
            radio.hold_requests = True
        while any(radio.requesting for radio in env.radios):
            await env.cycles(4)
        result = await write()
        await env.cycles(4)
        for radio in env.radios:
            radio.hold_requests = False
        return result

    async def commit(self, sta, **values):
        return await self.env.configure_station(sta, replace(self.cfg(sta), **values))

    def deleting(self):
        return any(entry[1] is None for entry in self.env.model.deletes.values())

    async def sleep_toggle(self):
        sta = self.rng.choice(self.stations)
        await self.commit(sta, sleep=not self.cfg(sta).sleep)

    async def twt(self):
        rng = self.rng
        sta = rng.choice(self.stations)
        if self.cfg(sta).twt_duration and rng.random() < 0.4:
            await self.commit(sta, twt_duration=0, twt_interval=0)
            return
        now = await self.env.read(regs.NOW_US)
        duration = rng.randint(16, 600)
        interval = duration + rng.choice((0, rng.randint(1, 1200)))
        start = (now + rng.randint(-2000, 600)) % (1 << 32)
        await self.commit(sta, twt_start=start, twt_duration=duration, twt_interval=interval)

    async def delete(self):
        """Delete a station with frames queued and, where one is, a batch in flight."""
        env = self.env
        model = env.model
        if self.deleting():
            return
        busy = [sta for sta in self.stations
                if any(model.queue(sta, tid).inflight is not None for tid in range(8))]
        queued = [sta for sta in self.stations
                  if any(model.queue(sta, tid).backlogged() for tid in range(8))]
        sta = self.rng.choice(busy or queued or self.stations)
        cfg = self.cfg(sta)

        # A held completion keeps the delete running for the refused commands
        if sta in busy:
            self.actions["delete_in_flight"] += 1
            for radio in env.radios:
                radio.hold_station = sta
            await env.delete_station(sta)
            other = self.rng.choice([other for other in self.stations if other != sta])
            await env.delete_station(other, refused=True)
            await env.configure_station(sta, replace(cfg, enable=True))
            status = await env.read(regs.STATUS)
            assert status & regs.STATUS_DEL_BUSY, \
                f"delete of station {sta} finished with a batch in flight"
            await env.cycles(self.rng.randint(0, 300))
            for radio in env.radios:
                radio.hold_station = None
        else:
            self.actions["delete_queued"] += 1
            await env.delete_station(sta)
        await env.wait_delete(sta)
        await self.quiet_ingress(lambda: env.configure_station(sta, replace(cfg, enable=True)))

    async def radio_mask(self):
        sta = self.rng.choice(self.stations)
        mask = self.rng.randint(0, 7) if self.rng.random() < 0.15 else self.rng.randint(1, 7)
        await self.commit(sta, radios=mask)

    async def ac_commit(self):
        rng = self.rng
        ac = rng.randrange(N_AC)
        values = dict(txop=rng.randint(2000, 64000), quantum=rng.randint(200, 8000),
                      lifetime=rng.choice((0, 0, 1, 2, 4)), retry=rng.randint(1, 15),
                      alpha=rng.randint(-3, 7))
        await self.quiet_requests(lambda: self.env.configure_ac(ac, **values))

    async def station_commit(self):
        rng = self.rng
        sta = rng.choice(self.stations)
        cfg = self.random_station()
        await self.commit(sta, weight=cfg.weight, max_bytes=cfg.max_bytes,
                          max_mpdus=cfg.max_mpdus, win=cfg.win)

    async def refused_commit(self):
        rng = self.rng
        if rng.random() < 0.5:
            ac = rng.randrange(N_AC)
            zero = rng.choice(("txop", "quantum", "retry"))
            await self.env.configure_ac(ac, **{zero: 0})
            await self.env.configure_ac(ac, **{zero: AcConfig().__dict__[zero]})
            return
        sta = rng.choice(self.stations)
        bad = rng.choice((dict(weight=0), dict(max_mpdus=0), dict(max_mpdus=1025),
                          dict(win=(3,) + self.cfg(sta).win[1:]),
                          dict(twt_duration=100, twt_interval=50)))
        await self.commit(sta, **bad)

    async def commit_at_request(self):
        """Stage a commit, then write its command in the cycle after a request handshake."""
        env = self.env
        rng = self.rng
        if rng.random() < 0.5:
            ac = rng.randrange(N_AC)
            cfg = replace(env.model.ac_cfg[ac].now, txop=rng.randint(2000, 64000),
                          quantum=rng.randint(200, 8000), retry=rng.randint(1, 15))
            await env.stage_ac(cfg)

            async def write():
                await self.request_handshake()
                cycle = await env.write(regs.AC_CMD, ac | regs.AC_COMMIT)
                env.model.ac_commit(ac, cfg, cycle, False)

            await write()
            return
        sta = rng.choice(self.stations)
        if self.deleting():
            return
        fresh = self.random_station()
        cfg = replace(self.cfg(sta), radios=fresh.radios, weight=fresh.weight,
                      max_mpdus=fresh.max_mpdus, win=fresh.win)
        words = {regs.STA_CFG: regs.sta_cfg_word(cfg), regs.STA_BYTES: cfg.max_bytes,
                 regs.STA_MPDUS: cfg.max_mpdus, regs.STA_WIN: regs.win_word(cfg),
                 regs.STA_TWT_START: cfg.twt_start, regs.STA_TWT_DUR: cfg.twt_duration,
                 regs.STA_TWT_INT: cfg.twt_interval}
        for address, value in words.items():
            await env.write(address, value)
            env.staged[address] = value
        await self.request_handshake()
        cycle = await env.write(regs.STA_CMD, sta | regs.STA_COMMIT)
        env.model.sta_commit(sta, cfg, cycle, False)

    async def request_handshake(self, limit=2000):
        dut = self.env.dut
        for _ in range(limit):
            await RisingEdge(dut.clk)
            if any(int(radio.req_valid.value) and int(radio.req_ready.value)
                   for radio in self.env.radios):
                return

    async def mgmt_burst(self):
        """Management frames and a few data frames while data sees a full buffer."""
        env = self.env
        rng = self.rng
        await env.set_headroom(16383)
        for _ in range(rng.randint(50, 300)):
            sta = rng.choice(self.stations)
            if rng.random() < 0.1:
                env.send(sta, rng.randrange(8), rng.randint(1, 3000))
            else:
                env.send(sta, rng.randrange(8), rng.randint(20, 400), MGMT)
            self.sent += 1
        await env.set_headroom(64)

    async def backpressure(self):
        rng = self.rng
        levels = [rng.choice((0.0, 0.1, 0.3, 0.6, 0.9)) for _ in range(4)]
        self.env.backpressure(*levels)

    async def deep_burst(self):
        """Up to 1,100 small frames on one queue with a 1,024 window."""
        rng = self.rng
        sta = rng.choice(self.stations)
        tid = rng.randrange(8)
        win = list(self.cfg(sta).win)
        win[tid] = 2
        await self.commit(sta, win=tuple(win), max_mpdus=1024, max_bytes=MAX_BYTES)
        for _ in range(rng.randint(300, 1100)):
            self.env.send(sta, tid, rng.randint(20, 200))
            self.sent += 1

    async def enable_toggle(self):
        await self.env.enable(False)
        await self.env.cycles(self.rng.randint(20, 400))
        await self.env.enable(True)

    async def overhead(self):
        await self.env.set_overhead(self.rng.randrange(N_RADIO), self.rng.randint(0, 2000))

    async def headroom(self):
        value = self.rng.choice((0, 64, 64, 2000, 16000))
        await self.env.set_headroom(value)

    # ========================================================================
    # Drain and quiescent checks
    # ========================================================================

    async def settle(self):
        """Undo every setting that can hold a frame back forever."""
        env = self.env
        await env.enable(True)
        await env.set_headroom(64)
        for radio in range(N_RADIO):
            await env.set_overhead(radio, 640)
        for ac in range(N_AC):
            cfg = env.model.ac_cfg[ac].now
            await env.configure_ac(ac, txop=max(cfg.txop, TXOP_DRAIN))
        for sta in self.stations:
            cfg = self.cfg(sta)
            await env.configure_station(sta, replace(
                cfg, enable=True, sleep=False, radios=cfg.radios or 0b111, twt_duration=0,
                twt_interval=0, max_bytes=MAX_BYTES))
        await restore_rates(env, self.stations, RATE_DRAIN)

    async def start_drain(self):
        env = self.env
        env.backpressure(ingress=0.1, egress=0.1, mpdu=0.1, bar=0.1)
        await env.start_radios(acs=(BK, BE, VI, VO), txop=(TXOP_DRAIN, TXOP_DRAIN),
                               gap=(0, 10), loss=self.settings.loss, delay=(10, 200),
                               errors=0.0)

    async def drain(self, limit=400000):
        await self.start_drain()
        await self.env.drain(limit=limit)

    async def check_tim_asleep(self):
        """Sleeping stations holding management frames show in the TIM bitmaps."""
        env = self.env
        sleepers = self.rng.sample(self.stations, 4)
        for sta in sleepers:
            await self.commit(sta, sleep=True, radios=self.rng.randint(1, 7))
        await env.cycles(20)
        for sta in sleepers:
            for _ in range(3):
                env.send(sta, self.rng.randrange(8), 200, MGMT)
        await env.ingress_idle()
        await env.cycles(100)
        await env.check_tim()
        for sta in sleepers:
            await self.commit(sta, sleep=False)

    async def quiescent(self):
        """Every descriptor back once, then blocks, TIM, counters and interrupts.

        Only a descriptor left out stops the test here. The other checks are
        reported at its end, so that later phases still run.
        """
        env = self.env
        env.model.check_drained()
        returned = self.tally.check()
        await self.soft(self.check_free())
        await self.soft(env.check_tim())
        await self.soft(env.check_counters())
        await self.soft(self.check_interrupts())
        return returned

    async def check_free(self):
        value = await self.env.free_blocks()
        assert value == N_BLOCK, f"FREE_BLOCKS {value} with every descriptor returned"

    async def check_interrupts(self):
        """IRQ_STATUS against the model and o_irq against IRQ_ENABLE, then clear."""
        env = self.env
        model = env.model
        enable = self.rng.randrange(1, 128)
        await env.write(regs.IRQ_ENABLE, enable)
        status = await env.read(regs.IRQ_STATUS) & 0x7F
        await env.cycles(2)
        irq = int(env.dut.irq.value)
        must, may = model.irq_must, model.irq_must | model.irq_may
        await env.write(regs.IRQ_STATUS, status)
        model.irq_must = 0
        model.irq_may = 0
        await env.cycles(2)
        cleared = int(env.dut.irq.value)
        await env.write(regs.IRQ_ENABLE, 0)
        assert status & must == must, f"IRQ_STATUS {status:#x} misses bits {must & ~status:#x}"
        assert status & ~may == 0, f"IRQ_STATUS {status:#x} has unexpected bits" \
                                   f" {status & ~may:#x}"
        assert irq == bool(status & enable), \
            f"o_irq {irq} with IRQ_STATUS {status:#x} and IRQ_ENABLE {enable:#x}"
        assert not cleared, "o_irq high after IRQ_STATUS was cleared"

    # ========================================================================
    # Management burst into a full buffer
    # ========================================================================

    async def full_buffer(self, sleepers=range(400, 464), frames=66000, burst=600):
        """Sleeping stations fill every block, then a management burst waits for room."""
        env = self.env
        rng = self.rng
        await env.configure_ac(BE, alpha=7, lifetime=0)
        for sta in sleepers:
            await env.configure_station(sta, StationConfig(
                enable=True, radios=rng.randint(1, 7), sleep=True, max_bytes=MAX_BYTES,
                max_mpdus=1024, win=(2,) * 8))
        await env.cycles(40)
        sleepers = list(sleepers)
        for index in range(frames):
            env.send(sleepers[index % len(sleepers)], 0, 100)
        await env.ingress_idle()
        for index in range(burst):
            env.send(sleepers[index % len(sleepers)], 3, 80, MGMT)
        await env.wait_cycles(3000)
        free = await env.free_blocks()
        assert free == 0, f"FREE_BLOCKS {free} with management frames waiting"
        assert not env.ing.idle(), "management burst admitted into a full buffer"
        await self.soft(env.check_tim())

        # Room comes back by a delete, then by waking some and deleting the rest
        await env.delete_station(sleepers[0])
        await env.wait_delete(sleepers[0])
        await env.ingress_idle()
        woken = sleepers[1:len(sleepers) // 4]
        for sta in woken:
            await self.commit(sta, sleep=False)
        await restore_rates(env, woken, 20000)
        await self.start_drain()
        for sta in sleepers[len(sleepers) // 4:]:
            await env.delete_station(sta)
            await env.wait_delete(sta)
        await env.drain(limit=1500000)
        assert await env.free_blocks() == N_BLOCK
        self.actions["full_buffer"] += 1

    # ========================================================================
    # Reset in mid-traffic
    # ========================================================================

    async def reset_with_access(self):
        """Reset during traffic, then an APB write and a descriptor in the first cycle."""
        env = self.env
        dut = env.dut
        rng = self.rng
        await env.reset(release=False)
        desc = env.descriptor(rng.choice(self.stations), rng.randrange(8), 300)
        headroom = rng.randint(1, 4000)

        await env.release(wait_init=False)
        dut.ing_tdata.value = desc.word()
        dut.ing_tvalid.value = 1
        ingress = cocotb.start_soon(hold_until_ready(dut, "ing_tvalid", "ing_tready"))
        dut.apb_paddr.value = regs.HEADROOM
        dut.apb_pwrite.value = 1
        dut.apb_pwdata.value = headroom
        dut.apb_pstrb.value = 0xF
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0

        await RisingEdge(dut.clk)
        dut.apb_penable.value = 1
        await FallingEdge(dut.clk)
        assert int(dut.apb_pready.value) == 1, "APB access not answered in the first cycle"
        assert int(dut.apb_pslverr.value) == 0, "HEADROOM write refused after reset"
        env.model.set_headroom(env.cycle, headroom)
        await RisingEdge(dut.clk)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0

        value = await env.read(regs.HEADROOM)
        assert value == headroom, f"HEADROOM {value} after a write of {headroom}"
        status = await env.read(regs.STATUS)
        assert not status & regs.STATUS_INIT_DONE, "sweep ended within a few cycles"
        await env.wait_init()
        await ingress
        assert desc.cookie in env.model.frames, "descriptor of the first cycle never accepted"
        await env.set_headroom(64)
        await env.enable(True)
        self.actions["reset"] += 1

    async def soft(self, check):
        """Run a check whose failure is reported at the end of the test."""
        try:
            await check
        except AssertionError as error:
            self.env.log.error("check failed at cycle %d: %s", self.env.cycle, error)
            self.failures.append(str(error))

    def report(self):
        rows = [(name, count) for name, count in sorted(self.actions.items())]
        for radio in self.env.radios:
            for kind, count in sorted(radio.kinds.items()):
                rows.append((f"radio {radio.index} {kind}", count))
        rows.append(("descriptors sent", self.sent))
        self.env.report("stress actions", rows)


async def hold_until_ready(dut, valid, ready):
    while True:
        await RisingEdge(dut.clk)
        if int(getattr(dut, ready).value):
            getattr(dut, valid).value = 0
            return
