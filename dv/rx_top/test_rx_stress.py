# ============================================================================
# test_rx_stress.py  Random stress of the session step engine
# ============================================================================

from collections import Counter

import cocotb
from cocotb.triggers import FallingEdge

from rx_model.model import PIPE
from rx_model.records import (BAR, HALF, NON_QOS, PAGE_SNS, STATUS_NAME, WIN_SIZE, sn_add,
                              sn_dist)
from rx_tb import regs
from rx_tb.env import RxEnv
from rx_top.test_rx_random import Originator

# ============================================================================
# Settings
# ============================================================================

NUM_STA           = 200
AGREEMENT_STA     = range(1, 71)
PLAIN_STA         = range(150, 174)
DISABLED_STA      = range(190, 200)
AGREEMENTS        = (60, 120)

TICK_DIV          = 8
REO               = (0, 0, 0, 0, 0, 0, 64, 160)

RECORDS           = int(cocotb.plusargs.get("records", "50000"))
LOSS              = 0.1
INVALID_SHARE     = 0.005
HELD_LIMIT        = 16000
WATCHDOG          = 2_000_000

STALL_CYCLES      = (300, 3000)
SLOW_CYCLES       = (1000, 4000)
SLOW_READY        = (0.1, 0.3)
READY_CYCLES      = (500, 2500)
COMMAND_GAP       = (300, 1500)
QUERY_GAP         = (30, 300)
CLEAR_WAIT        = 8000

# A gated record of a timeout session, or a station delete of a station whose
# timeout sessions hold frames, must be handed over this many cycles before
# the model's race window opens. The gate is open only while the host takes
# every beat and few descriptors are due, so the input takes it quickly, and
# the host stays ready for this long after the last one, because a stalled
# port can delay its processing past the skip.
GUARD             = 300
CALM_BACKLOG      = 64

TURNS = {
    "plain":     {"run": 14, "hold_fill": 18, "resend": 14, "overrun": 14, "bar": 14,
                  "chain": 8, "dup": 6, "old": 4, "msdu": 8},
    "timed":     {"run": 40, "bar": 25, "resend": 12, "overrun": 10, "dup": 7, "old": 6},
    "releasing": {"resend": 40, "bar": 30, "overrun": 30},
}
GATED_TURNS = ("resend", "overrun", "dup", "old")
RUN_LENGTH  = (4, 48)
TURN_WIDTHS = (1, 2, 4)


# ============================================================================
# Senders
# ============================================================================


class Sender(Originator):
    """One station-TID or non-QoS class, with turns aimed at the step engine."""

    def __init__(self, test, sta, tid, radio, qos=1):
        super().__init__(test.env, sta, tid, radio, qos=qos, ssn=test.rng.randrange(4096))
        self.test = test
        self.rng = test.rng
        self.paused = False
        self.busy = False

    @property
    def key(self):
        return (self.sta, self.tid)

    @property
    def row(self):
        return (self.sta, self.tid if self.qos else NON_QOS)

    @property
    def timed(self):
        return bool(self.qos and REO[self.tid])

    def agreement(self):
        return self.env.model.agreements.get(self.key) if self.qos else None

    def window_start(self):
        agr = self.agreement()
        return agr.start if agr is not None else self.next

    def fresh(self, sn):
        self.recent = (self.recent + [sn])[-16:]
        if self.rng.random() < LOSS:
            self.lost.append(sn)
            return None
        return self.mpdu(sn)

    def msdu(self, count):
        """Fragments of the next MSDU. A fault never drops the last fragment, because no
        context expires in this test and one left open would never leave. Timeout sessions
        send a whole MPDU instead, because the gate may refuse a fragment in mid-MSDU."""
        rng = self.rng
        if self.timed:
            sn = self.next
            self.next = sn_add(sn, 1)
            return [self.mpdu(sn)]
        records = self.env.fragments(self.sta, self.tid, self.next, count, qos=self.qos)
        self.next = sn_add(self.next, 1)
        spoil = rng.random()
        if spoil < 0.1 and count > 2:
            del records[rng.randrange(1, count - 1)]
        elif spoil < 0.2:
            index = rng.randrange(count)
            records.insert(index + 1, records[index].copy(retry=1, addr=self.env.new_addr()))
        return records

    # ========================================================================
    # Turns
    # ========================================================================

    def turn(self):
        rng = self.rng
        if self.code is None:
            for _ in range(rng.randint(1, 6)):
                yield from self.records()
            return
        model = self.env.model
        if model.held_slots + len(model.expected) > HELD_LIMIT:
            weights = TURNS["releasing"]
        else:
            weights = TURNS["timed" if self.timed else "plain"]
        kind = rng.choices(list(weights), list(weights.values()))[0]
        if self.timed and kind in GATED_TURNS and not self.test.gate_open(self):
            kind = "run"
        self.test.turns[kind] += 1
        yield from getattr(self, f"turn_{kind}")()

    def turn_run(self, count=None):
        count = self.rng.randint(*RUN_LENGTH) if count is None else count
        for _ in range(count):
            if (self.timed and sn_dist(self.next, self.window_start()) >= self.win
                    and not self.test.gate_open(self)):
                return
            sn = self.next
            self.next = sn_add(sn, 1)
            record = self.fresh(sn)
            if record is not None:
                yield record

    def turn_hold_fill(self):
        """Later positions first, then the run from the window start. The split sits just
        past a page boundary in most turns, so that the in-order frames cross it while the
        later ones are held, and the run they release continues onto the next page."""
        rng = self.rng
        base = self.next
        if rng.random() < 0.6:
            first = PAGE_SNS - base % PAGE_SNS + rng.randrange(4)
        else:
            first = rng.randint(1, 8)
        length = min(first + rng.randint(1, 120), self.win - 1)
        first = max(1, min(first, length - 1))
        self.next = sn_add(base, length)
        for offset in [*range(first, length), *range(first)]:
            record = self.fresh(sn_add(base, offset))
            if record is not None:
                yield record

    def turn_resend(self):
        rng = self.rng
        rng.shuffle(self.lost)
        count = rng.randint(1, 16)
        picked, self.lost = self.lost[:count], self.lost[count:]
        for sn in picked:
            if rng.random() < LOSS:
                self.lost.append(sn)
                continue
            yield self.mpdu(sn, retry=1)

    def turn_overrun(self, behind=None):
        start = self.window_start()
        sn = sn_add(start, self.win + self.rng.randrange(HALF - self.win))
        if sn_dist(sn, self.next) < HALF:
            self.next = sn_add(sn, 1)
        self.test.moves += 1
        yield self.mpdu(sn)
        yield from self.turn_run(self.rng.randint(0, 6) if behind is None else behind)

    def turn_bar(self, behind=None):
        rng = self.rng
        start = self.window_start()
        roll = rng.random()
        if roll < 0.2:
            ssn = sn_add(start, -rng.randrange(300))
        elif roll < 0.5:
            ssn = sn_add(start, rng.randint(1, PAGE_SNS))
        else:
            ssn = sn_add(start, rng.randint(1, HALF - 1))
        if 0 < sn_dist(ssn, self.next) < HALF:
            self.next = ssn
        self.test.moves += 1
        yield self.env.bar(self.sta, self.tid, ssn)
        yield from self.turn_run(rng.randint(0, 6) if behind is None else behind)

    def turn_chain(self):
        """Moves of one session back to back, each with a few frames of its own behind it."""
        for _ in range(self.rng.randint(2, 5)):
            if self.rng.random() < 0.5:
                yield from self.turn_overrun(self.rng.randint(0, 3))
            else:
                yield from self.turn_bar(self.rng.randint(0, 3))

    def turn_dup(self):
        for _ in range(self.rng.randint(1, 4)):
            if self.recent:
                yield self.mpdu(self.rng.choice(self.recent), retry=1)

    def turn_old(self):
        start = self.window_start()
        for _ in range(self.rng.randint(1, 3)):
            yield self.mpdu(sn_add(start, -self.rng.randint(1, HALF)),
                            retry=self.rng.randrange(2))

    def turn_msdu(self):
        yield from self.msdu(self.rng.randint(2, 4))


# ============================================================================
# Test
# ============================================================================


class StressTest:
    def __init__(self, dut):
        self.env = RxEnv(dut, watchdog_cycles=WATCHDOG)
        self.rng = self.env.rng
        self.senders = []
        self.by_radio = [[] for _ in range(3)]
        self.by_station = {}
        self.parted = []
        self.calm = True
        self.width = 1
        self.gated = 0
        self.sent = 0
        self.done = False
        self.turns = Counter()
        self.commands = Counter()
        self.moves = 0
        self.dropped = 0

    def add_sender(self, sta, tid, radio, qos=1):
        sender = Sender(self, sta, tid, radio, qos)
        self.senders.append(sender)
        self.by_radio[radio].append(sender)
        self.by_station.setdefault(sta, []).append(sender)
        return sender

    async def setup(self):
        env = self.env
        rng = self.rng
        await env.start()
        await env.configure(num_sta=NUM_STA, stations=[*AGREEMENT_STA, *PLAIN_STA],
                            tick_div=TICK_DIV, reo_timeout=list(REO), defrag_timeout=0)

        # Agreements, radio by turn so that no radio needs more than 64 contexts
        count = rng.randint(*AGREEMENTS)
        sessions = rng.sample([(sta, tid) for sta in AGREEMENT_STA for tid in range(8)], count)
        for index, (sta, tid) in enumerate(sessions):
            sender = self.add_sender(sta, tid, index % 3)
            code, ssn = rng.randrange(4), rng.randrange(4096)
            await env.agr_add(sta, tid, code, ssn)
            sender.restart(code, ssn)
        agreed = set(sessions)

        # Sessions without agreements
        for sta in AGREEMENT_STA[::4]:
            tid = rng.choice([tid for tid in range(8) if (sta, tid) not in agreed] or [0])
            if (sta, tid) not in agreed:
                self.add_sender(sta, tid, rng.randrange(3))
            self.add_sender(sta, rng.randrange(8), rng.randrange(3), qos=0)
        for sta in PLAIN_STA:
            self.add_sender(sta, rng.randrange(8), rng.randrange(3))
            if sta % 2:
                self.add_sender(sta, rng.randrange(8), rng.randrange(3), qos=0)
        env.log.info("stress: %d agreements, %d senders", count, len(self.senders))

    # ========================================================================
    # Timeout races
    # ========================================================================

    def gate_open(self, sender):
        """A record of a timeout session that could race its skip may be handed over."""
        model = self.env.model
        agr = sender.agreement()
        if agr is None:
            return True
        window = model.timeout_window(agr)
        if window is None:
            return True
        return (self.calm and len(model.expected) < CALM_BACKLOG
                and self.env.cycle + GUARD < window[1] - PIPE)

    def exempt(self, sender, record):
        """The model decides this record whatever the session's timeouts do."""
        if not sender.timed or record.kind == BAR:
            return True
        model = self.env.model
        agr = sender.agreement()
        if agr is None or model.timeout_window(agr) is None:
            return True
        return not record.fragment and model.after_held(agr, record.sn)

    # ========================================================================
    # Traffic
    # ========================================================================

    def invalid(self):
        env = self.env
        return env.mpdu(self.rng.choice(DISABLED_STA), self.rng.randrange(8),
                        self.rng.randrange(4096))

    async def feed(self, radio):
        """Records of the turns of a few sessions at once, interleaved at random. New turns
        stop at the record count, and the turns under way end."""
        env = self.env
        rng = self.rng
        senders = self.by_radio[radio]
        weights = [3 if sender.code is not None else 1 for sender in senders]
        active = []
        while active or self.sent < RECORDS:
            while len(active) < self.width and self.sent < RECORDS:
                sender = rng.choices(senders, weights)[0]
                if sender.busy or sender.paused:
                    break
                sender.busy = True
                active.append((sender, sender.turn()))
            if not active:
                await env.cycles(4)
                continue
            index = rng.randrange(len(active))
            sender, turn = active[index]
            record = None if sender.paused else next(turn, None)
            if record is None:
                sender.busy = False
                del active[index]
                continue

            if rng.random() < INVALID_SHARE:
                await env.send(radio, self.invalid())
                self.sent += 1
            if sender.timed:
                await FallingEdge(env.dut.clk)
                env.flush(env.cycle - 1)
            gated = not self.exempt(sender, record)
            if gated and not self.gate_open(sender):
                self.dropped += 1
                if record.kind != BAR:
                    sender.lost.append(record.sn)
                continue
            self.gated += gated
            await env.send(radio, record)
            self.gated -= gated
            self.sent += 1
            if rng.random() < 0.1:
                await env.cycles(rng.randint(1, 8))

    async def ask(self, radio):
        env = self.env
        rng = self.rng
        senders = [sender for sender in self.by_radio[radio] if sender.qos]
        while not self.done:
            await env.wait_cycles(rng.randint(*QUERY_GAP))
            sender = rng.choice(senders)
            await env.query(radio, sender.sta, sender.tid, rng.randrange(4))

    async def host_phases(self):
        """Backpressure stretches, each followed by a stretch with the host always ready."""
        env = self.env
        rng = self.rng
        while not self.done:
            self.width = rng.choice(TURN_WIDTHS)
            self.calm = False
            while self.gated:
                await env.cycles(4)
            await env.wait_cycles(GUARD)
            if rng.random() < 0.4:
                env.log.info("stress: host stalled at cycle %d", env.cycle)
                env.host_stall(True)
                await env.wait_cycles(rng.randint(*STALL_CYCLES))
                env.host_stall(False)
            else:
                env.host_ready_prob = rng.uniform(*SLOW_READY)
                env.log.info("stress: host ready in %.0f%% of cycles from cycle %d",
                             100 * env.host_ready_prob, env.cycle)
                await env.wait_cycles(rng.randint(*SLOW_CYCLES))
                env.host_ready_prob = 1.0
            env.log.info("stress: host ready from cycle %d", env.cycle)
            self.calm = True
            await env.wait_cycles(rng.randint(*READY_CYCLES))
        self.calm = True

    # ========================================================================
    # Commands
    # ========================================================================

    async def command_loop(self):
        env = self.env
        rng = self.rng
        while not self.done:
            await env.wait_cycles(rng.randint(*COMMAND_GAP))
            if self.done:
                break
            roll = rng.random()
            agreed = [sender for sender in self.senders if sender.code is not None]
            if roll < 0.5 and agreed:
                sender = rng.choice(agreed)
                start = env.cycle
                await env.agr_del(sender.sta, sender.tid)
                env.log.info("stress: agreement delete of %d/%d from cycle %d to %d",
                             sender.sta, sender.tid, start, env.cycle)
                sender.restart(None, sender.next)
                self.parted.append(sender)
                self.commands["agreement delete"] += 1
            elif roll < 0.8 and self.parted:
                sender = self.parted.pop(rng.randrange(len(self.parted)))
                await self.readd(sender)
                self.commands["agreement add"] += 1
            else:
                await self.station_delete(rng.choice(AGREEMENT_STA))

    async def readd(self, sender):
        rng = self.rng
        code = rng.randrange(4)
        ssn = sn_add(sender.next, -rng.randrange(64)) if rng.random() < 0.5 else \
            rng.randrange(4096)
        await self.env.agr_add(sender.sta, sender.tid, code, ssn)
        self.env.log.info("stress: agreement add of %d/%d, window %d from %d, at cycle %d",
                          sender.sta, sender.tid, WIN_SIZE[code],
                          ssn, self.env.cycle)
        sender.restart(code, ssn)

    async def station_delete(self, sta):
        """Delete a station in mid-traffic, enable it again and give back its agreements.
        Its senders stop first, because records around the STA_EN write race it, and a
        delete must not meet a skip that may be due, so the host is held ready until it
        is done."""
        env = self.env
        senders = self.by_station.get(sta, [])
        for sender in senders:
            sender.paused = True
        while any(sender.busy for sender in senders):
            await env.cycles(4)
        start = env.cycle
        while True:
            await env.wait_cycles(1)
            env.flush(env.cycle - 1)
            windows = [env.model.timeout_window(agr) for agr in
                       (sender.agreement() for sender in senders if sender.timed) if agr]
            if all(window is None for window in windows):
                break
            if (self.calm and len(env.model.expected) < CALM_BACKLOG
                    and all(window is None or env.cycle + GUARD < window[1] - PIPE
                            for window in windows)):
                break
            if env.cycle - start > CLEAR_WAIT:
                self.commands["station delete given up"] += 1
                for sender in senders:
                    sender.paused = False
                return
            await env.wait_cycles(63)

        agreed = [sender for sender in senders if sender.code is not None]
        parted = [sender for sender in self.parted if sender.sta == sta]
        start = env.cycle
        self.gated += 1
        await env.sta_del(sta)
        self.gated -= 1
        env.log.info("stress: station delete of %d from cycle %d to %d", sta, start, env.cycle)
        await env.enable_stations([sta])
        for sender in agreed + parted:
            if sender in self.parted:
                self.parted.remove(sender)
            await self.readd(sender)
        for sender in senders:
            if sender.code is None:
                sender.restart(None, sender.next)
            sender.paused = False
        self.commands["station delete"] += 1

    # ========================================================================
    # Run
    # ========================================================================

    async def run(self):
        env = self.env
        await self.setup()
        feeders = [cocotb.start_soon(self.feed(radio)) for radio in range(3)]
        others = [cocotb.start_soon(self.ask(radio)) for radio in range(3)]
        others += [cocotb.start_soon(self.host_phases()), cocotb.start_soon(self.command_loop())]
        for task in feeders:
            await task
        self.done = True
        for task in others:
            await task
        env.host_stall(False)
        env.host_ready_prob = 1.0
        traffic_end = env.cycle

        # Every session closed, so that every held frame leaves
        for sender in self.senders:
            if sender.code is not None:
                await env.agr_del(sender.sta, sender.tid)
        await env.drain(200000)

        for sender in self.senders:
            await env.check_counters(*sender.row)
        for address in (regs.INVALID_COUNT, regs.BAR_IGNORED_COUNT, regs.SLOTS_USED,
                        regs.PAGES_USED):
            await env.apb_read(address)
        await env.check_irq()

        statuses = Counter(STATUS_NAME[delivery.status] for delivery in env.results.values())
        skipped = sum(1 for delivery in env.results.values() if delivery.skip)
        env.log.info("stress: %d records in %d cycles (traffic until %d), %d dropped at the"
                     " timeout gate; turns %s; %d moves; commands %s", self.sent, env.cycle,
                     traffic_end, self.dropped, dict(self.turns), self.moves,
                     dict(self.commands))
        env.log.info("stress: statuses %s, %d descriptors with SKIP, peak %d sessions"
                     " holding; %s", dict(statuses), skipped, env.model.holding_peak,
                     env.model.summary())


@cocotb.test()
async def stress_engine(dut):
    """Step engine operations of many sessions under host backpressure phases."""
    await StressTest(dut).run()
