# ============================================================================
# atf_bench.py  Scheduler testbench, stimulus and monitors
# ============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, First, ReadOnly, Timer

from unit.atf.atf_model import (
    AC_TIDS, N_AC, N_CAND, N_RADIO, RINGS, STA_DEFAULT, TAKEN, US_MOD, Layout, Model,
    batch_airtime, cand_index, pack_ac_cfg)

CLOCK_NS = 2
INIT_LIMIT = 20_000
RESET_CYCLES = 5

# Cycles within which a presented candidate must leave once its TWT period
# ends or its head is withheld, counted from the cycle the time is driven
WITHDRAW_CYCLES = 1

# A station linked at the head of an empty current list
PRESENT_CYCLES = 8

# Commits come from register writes, so no more than one every other cycle
COMMIT_GAP = 2

AC_DEFAULT = {"txop_limit": 16000, "quantum": 3000, "lifetime": 0, "retry_limit": 7, "alpha": 0}


def settle_cycles(num_sta):
    """Cycles within which the rings reflect an event."""
    return 4 * num_sta + 64


def twt_pass_cycles(num_sta):
    return 4 * num_sta


class CheckError(AssertionError):
    pass


# ============================================================================
# Bench
# ============================================================================


class Bench:
    def __init__(self, dut, num_sta=16, ac_cfg=None, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.num_sta = num_sta
        self.ac_cfg = ac_cfg or [dict(AC_DEFAULT) for _ in range(N_AC)]
        self.layout = Layout(len(dut.i_del_sta))
        self.settle = settle_cycles(num_sta)
        self.errors = []
        self.cycle = 0
        self.now = 0
        self.now_step = 0  # cycles per microsecond, 0 holds the time base
        self.now_count = 0
        self.running = False
        self.in_reset = True
        self.releasing = False
        self.tick = Event()
        self.hooks = []
        self.clear()
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))

    def clear(self):
        """State that a reset of the unit discards."""
        self.model = Model(self.ac_cfg, self.num_sta)
        self.model.set_now(self.now)
        self.recent_now = deque([self.now] * (WITHDRAW_CYCLES + 1), maxlen=WITHDRAW_CYCLES + 1)
        self.commits = deque()
        self.qevts = deque()
        self.busies = deque()
        self.pends = deque()
        self.closes = deque()
        self.corrs = deque()
        self.commit_gap = 0
        self.ac_pending = None
        self.ac_cycle = -(1 << 30)
        self.take_now = [None] * N_RADIO
        self.offered = {"close": None, "corr": None}
        self.slots = {ring: [None] * N_CAND for ring in RINGS}
        self.live = 0
        self.last_raw = None
        self.tim = [[0] * self.num_sta for _ in range(N_RADIO)]
        self.tim_events = 0
        self.posts = []
        self.station_event = [-(1 << 30)] * self.num_sta
        self.queue_event = {}
        self.prev_cfg = [dict(STA_DEFAULT) for _ in range(self.num_sta)]

    # ------------------------------------------------------------------------
    # Reset
    # ------------------------------------------------------------------------

    def idle_inputs(self):
        dut = self.dut
        for name in ("i_sta_wr_valid", "i_sta_wr", "i_del_valid", "i_del_sta", "i_qevt_valid",
                     "i_qevt", "i_busy_valid", "i_busy_queue", "i_busy", "i_pend_valid",
                     "i_pend_sta", "i_take_valid", "i_take_ac", "i_take_slot",
                     "i_close_valid", "i_close", "i_corr_valid", "i_corr"):
            getattr(dut, name).value = 0
        dut.i_now_us.value = self.now
        dut.i_num_sta.value = self.num_sta
        dut.i_ac_cfg.value = pack_ac_cfg(self.ac_cfg)

    async def reset(self):
        """Resets the unit, mid-traffic or not. Returns in the first cycle with
        o_init_done high, before that cycle's inputs are driven."""
        self.in_reset = True
        self.releasing = False
        await FallingEdge(self.dut.i_clk)
        self.idle_inputs()
        self.dut.i_rst_n.value = 0
        await ClockCycles(self.dut.i_clk, RESET_CYCLES)
        await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        self.clear()
        for hook in self.hooks:
            if hasattr(hook, "forget"):
                hook.forget()
        self.releasing = True
        if not self.running:
            self.running = True
            cocotb.start_soon(self.run())
        await First(self.tick.wait(), Timer(INIT_LIMIT * CLOCK_NS, "ns"))
        if self.in_reset:
            raise CheckError(f"o_init_done still low {INIT_LIMIT} cycles after reset")

    # ------------------------------------------------------------------------
    # Stimulus
    # ------------------------------------------------------------------------

    def commit(self, sta, delete=False, **changes):
        cfg = dict(self.pending_cfg(sta))
        cfg.update(changes)
        if delete:
            cfg["enable"] = 0
        self.commits.append((sta, cfg, delete))

    def pending_cfg(self, sta):
        for entry in reversed(self.commits):
            if entry[0] == sta:
                return entry[1]
        return self.model.cfg[sta]

    def qevt(self, sta, tid, backlog, ts=None, lossless=0):
        ts = self.tu() if ts is None else ts
        self.qevts.append((sta, tid, backlog, ts, lossless))

    def set_busy(self, sta, tid, busy):
        self.busies.append((sta, tid, busy))

    def pend(self, sta):
        self.pends.append(sta)

    def commit_ac(self, ac, **changes):
        self.ac_pending = (ac, changes)

    def close(self, radio, ac, sta, delta):
        self.closes.append((radio, ac, sta, delta))

    def correct(self, radio, ac, sta, delta):
        self.corrs.append((radio, ac, sta, delta))

    def take(self, radio, ac, slot):
        """Takes the candidate presented in this cycle. Call from a hook or
        between cycles, before the inputs are driven."""
        if self.take_now[radio] is not None:
            raise CheckError(f"second take on radio {radio} in one cycle")
        cand = self.slots[radio, ac][slot]
        if cand is None:
            raise CheckError(f"take of an empty slot ({radio}, {ac}, {slot})")
        self.take_now[radio] = (ac, slot)
        return cand

    def tu(self):
        return (self.now >> 10) & 0xFFFF

    def set_now(self, now):
        self.now = now % US_MOD

    def idle(self):
        return not (self.commits or self.qevts or self.busies or self.pends or self.closes or
                    self.corrs or self.ac_pending or
                    any(take is not None for take in self.take_now))

    # ------------------------------------------------------------------------
    # Cycle loop
    # ------------------------------------------------------------------------

    async def run(self):
        """Each cycle: sample at the falling edge, let the test and the hooks
        act, drive, then read the ready outputs once the inputs have settled."""
        dut = self.dut
        while True:
            await FallingEdge(dut.i_clk)
            if self.in_reset:
                if not self.releasing or not int(dut.o_init_done.value):
                    continue
                self.in_reset = False
                self.releasing = False
            self.cycle += 1
            self.sample()
            event, self.tick = self.tick, Event()
            event.set()
            await Timer(1, "ps")
            for hook in list(self.hooks):
                hook.step()
            self.drive()
            await ReadOnly()
            self.handshake()

    def sample(self):
        dut = self.dut
        self.live = int(dut.o_ring_live.value)
        valid = int(dut.o_cand_valid.value)
        raw = dut.o_cand.value if valid else None
        key = (valid, str(raw) if raw is not None else None)
        if key != self.last_raw:
            self.last_raw = key
            bits = key[1]
            for radio, ac in RINGS:
                for slot in range(N_CAND):
                    index = cand_index(radio, ac, slot)
                    if not (valid >> index) & 1:
                        self.slots[radio, ac][slot] = None
                        continue
                    end = len(bits) - index * self.layout.cand_w
                    text = bits[end - self.layout.cand_w:end]
                    if any(c not in "01" for c in text):
                        self.fail(f"candidate ({radio}, {ac}, {slot}) has unknown bits")
                        self.slots[radio, ac][slot] = None
                        continue
                    self.slots[radio, ac][slot] = self.layout.cand(int(text, 2))
        if valid:
            self.check_candidates()

        if int(dut.o_tim_valid.value):
            radio, sta, value = self.layout.tim(int(dut.o_tim.value))
            self.tim_events += 1
            if radio >= N_RADIO or sta >= self.num_sta:
                self.fail(f"TIM event for radio {radio} station {sta}")
            elif self.tim[radio][sta] == value:
                self.fail(f"TIM event {value} for radio {radio} station {sta} changes nothing")
            else:
                self.tim[radio][sta] = value

        if int(dut.o_post_valid.value):
            sta, tid = self.layout.split_queue(int(dut.o_post_queue.value))
            self.posts.append((self.cycle, sta, tid))
            self.check_post(sta, tid)

    def recent(self, cycle):
        return self.cycle - cycle <= self.settle

    def check_candidates(self):
        model = self.model
        for (radio, ac), slots in self.slots.items():
            seen = [cand[0] for cand in slots if cand is not None]
            if not seen:
                continue
            where = f"cycle {self.cycle} ring ({radio}, {ac})"
            if not (self.live >> (radio * N_AC + ac)) & 1:
                self.fail(f"{where}: candidate presented with o_ring_live low")
            if len(seen) != len(set(seen)):
                self.fail(f"{where}: station {seen[0]} presented in both slots")
            for slot, cand in enumerate(slots):
                if cand is None:
                    continue
                sta, tid, deficit = cand
                what = f"{where} slot {slot}: station {sta} TID {tid}"
                if sta >= self.num_sta:
                    self.fail(f"{what}: station beyond i_num_sta")
                    continue
                if tid not in AC_TIDS[ac]:
                    self.fail(f"{what}: TID not of AC {ac}")
                    continue
                bound = model.bound(sta, ac)
                if self.recent(self.station_event[sta]):
                    old = self.prev_cfg[sta]["weight"] * self.ac_cfg[ac]["quantum"]
                    bound = max(bound, (old + self.ac_cfg[ac]["txop_limit"]) << 8)
                if abs(deficit) > bound:
                    self.fail(f"{what}: deficit {deficit} beyond the bound {bound}")
                if model.state(sta, radio, ac) == TAKEN:
                    self.fail(f"{what}: presented while taken")
                self.check_servable(what, sta, tid, radio, ac)

    def check_servable(self, what, sta, tid, radio, ac):
        """Event rules may lag by the settle bound, the time rules by one cycle
        only, unless an event changed the TWT setting or the head."""
        model = self.model
        if not self.recent(self.station_event[sta]):
            if not model.station_open(sta, radio):
                self.fail(f"{what}: disabled, asleep or radio not in mask")
            if not model.backlog[sta][tid]:
                self.fail(f"{what}: TID not backlogged")
            if model.busy[sta][tid]:
                self.fail(f"{what}: TID busy")
            if not any(model.inside_twt(sta, now) for now in self.recent_now):
                self.fail(f"{what}: outside its TWT period, now {self.now}")
        late = self.cycle - self.ac_cycle <= WITHDRAW_CYCLES
        if not late and not self.recent(self.queue_event.get((sta, tid), -(1 << 30))):
            if all(model.withheld(sta, tid, now) for now in self.recent_now):
                self.fail(f"{what}: head withheld, now {self.now}")

    def check_post(self, sta, tid):
        model = self.model
        what = f"cycle {self.cycle}: post of station {sta} TID {tid}"
        if sta >= self.num_sta:
            self.fail(f"{what}: station beyond i_num_sta")
            return
        if self.recent(self.queue_event.get((sta, tid), -(1 << 30))):
            return
        if not model.backlog[sta][tid]:
            self.fail(f"{what}: queue not backlogged")
        elif not model.expired(sta, tid, self.now):
            self.fail(f"{what}: head not expired, now {self.now}")

    def drive(self):
        dut = self.dut
        model = self.model
        layout = self.layout

        # Time base
        if self.now_step:
            self.now_count += 1
            if self.now_count >= self.now_step:
                self.now_count = 0
                self.now = (self.now + 1) % US_MOD
        dut.i_now_us.value = self.now
        self.recent_now.append(self.now)
        model.set_now(self.now)

        # AC commit
        if self.ac_pending:
            ac, changes = self.ac_pending
            self.ac_cfg[ac].update(changes)
            dut.i_ac_cfg.value = pack_ac_cfg(self.ac_cfg)
            self.ac_cycle = self.cycle
            self.ac_pending = None

        # Commits and deletes
        dut.i_sta_wr_valid.value = 0
        dut.i_del_valid.value = 0
        self.commit_gap = max(0, self.commit_gap - 1)
        if self.commits and not self.commit_gap:
            self.commit_gap = COMMIT_GAP
            sta, cfg, delete = self.commits.popleft()
            dut.i_sta_wr_valid.value = 1
            dut.i_sta_wr.value = layout.sta_wr(sta, cfg)
            if delete:
                dut.i_del_valid.value = 1
                dut.i_del_sta.value = sta
            self.prev_cfg[sta] = dict(model.cfg[sta])
            self.station_event[sta] = self.cycle
            model.commit(sta, cfg)

        # Queue, busy and pend events
        dut.i_qevt_valid.value = 0
        if self.qevts:
            sta, tid, backlog, ts, lossless = self.qevts.popleft()
            dut.i_qevt_valid.value = 1
            dut.i_qevt.value = layout.qevt(sta, tid, backlog, ts, lossless)
            self.station_event[sta] = self.cycle
            self.queue_event[sta, tid] = self.cycle
            model.qevt(sta, tid, backlog, ts, lossless)
        dut.i_busy_valid.value = 0
        if self.busies:
            sta, tid, busy = self.busies.popleft()
            dut.i_busy_valid.value = 1
            dut.i_busy_queue.value = layout.queue(sta, tid)
            dut.i_busy.value = busy
            self.station_event[sta] = self.cycle
            self.queue_event[sta, tid] = self.cycle
            model.set_busy(sta, tid, busy)
        dut.i_pend_valid.value = 0
        if self.pends:
            sta = self.pends.popleft()
            dut.i_pend_valid.value = 1
            dut.i_pend_sta.value = sta
            model.evaluate(sta)

        # Takes
        valid = ac_word = slot_word = 0
        for radio in range(N_RADIO):
            take = self.take_now[radio]
            if take is None:
                continue
            ac, slot = take
            sta = self.slots[radio, ac][slot][0]
            valid |= 1 << radio
            ac_word |= ac << (2 * radio)
            slot_word |= slot << radio
            model.take(sta, radio, ac)
            self.take_now[radio] = None
        dut.i_take_valid.value = valid
        dut.i_take_ac.value = ac_word
        dut.i_take_slot.value = slot_word

        # Close and correction, held until accepted
        for name, queue in (("close", self.closes), ("corr", self.corrs)):
            port_valid = getattr(dut, f"i_{name}_valid")
            port_data = getattr(dut, f"i_{name}")
            if queue:
                radio, ac, sta, delta = queue[0]
                port_valid.value = 1
                port_data.value = layout.upd(radio, ac, sta, delta)
                self.offered[name] = queue
            else:
                port_valid.value = 0
                self.offered[name] = None

    def handshake(self):
        """Ready is read after the inputs settle, so it holds at the next edge."""
        for name in ("close", "corr"):
            queue = self.offered[name]
            if queue is None or not int(getattr(self.dut, f"o_{name}_ready").value):
                continue
            radio, ac, sta, delta = queue.popleft()
            if name == "close":
                self.station_event[sta] = self.cycle
                self.model.close(sta, radio, ac, delta)
            else:
                self.model.correct(sta, radio, ac, delta)

    # ------------------------------------------------------------------------
    # Results and waits
    # ------------------------------------------------------------------------

    def fail(self, message):
        if len(self.errors) < 20:
            self.dut._log.error(message)
        self.errors.append(message)

    def check(self):
        errors = self.errors + self.model.errors
        assert not errors, f"{len(errors)} errors, first: {errors[0]}"

    def front(self, radio, ac):
        return {(cand[0], cand[2]) for cand in self.slots[radio, ac] if cand is not None}

    def presented(self, radio, ac):
        return [cand for cand in self.slots[radio, ac] if cand is not None]

    def ring_live(self, radio, ac):
        return (self.live >> (radio * N_AC + ac)) & 1

    async def cycles(self, count):
        """Returns in the test's turn of the count-th next cycle."""
        for _ in range(count):
            await self.tick.wait()

    async def until(self, condition, limit, what):
        """Waits for a condition checked in the test's turn; a time-out fails."""
        for _ in range(limit):
            if condition():
                return
            await self.tick.wait()
        if not condition():
            self.fail(f"cycle {self.cycle}: {what} not within {limit} cycles")
            self.check()

    async def drain_inputs(self, limit=100_000):
        await self.until(self.idle, limit, "stimulus queues empty")

    async def settle_all(self, extra=0):
        """Stimulus sent, then the settle bound, so the rings match the model."""
        await self.drain_inputs()
        await self.cycles(self.settle + extra)
        self.model.sweep()

    def compare_fronts(self, rings=RINGS, stimulus=""):
        """The order within a list is the unit's choice, so the presented pair
        must be members of the model's current list, with its deficits."""
        for radio, ac in rings:
            seen = self.front(radio, ac)
            current = self.model.rings[radio, ac].current
            members = {(sta, self.model.deficit(sta, radio, ac)) for sta in current}
            if not seen <= members or len(seen) != min(N_CAND, len(current)):
                self.fail(f"cycle {self.cycle}: ring ({radio}, {ac}) after {stimulus}: "
                          f"expected {min(N_CAND, len(current))} of (station, deficit) "
                          f"{sorted(members)[:8]}, seen {sorted(seen)}")
            live = bool(self.model.linked(radio, ac))
            if self.ring_live(radio, ac) != live:
                self.fail(f"cycle {self.cycle}: ring ({radio}, {ac}) after {stimulus}: "
                          f"o_ring_live {self.ring_live(radio, ac)}, expected {int(live)}")

    async def step(self, stimulus, rings=RINGS):
        """Lock-step: settle, then every ring must present the model's front."""
        await self.settle_all()
        self.compare_fronts(rings, stimulus)

    async def link_in_turn(self, stations, rings):
        """Enable the stations on radio 0, then give each a backlog in turn."""
        for sta in stations:
            self.commit(sta, enable=1, radios=0b001, weight=1)
        await self.step("commits")
        for sta in stations:
            self.qevt(sta, 0, 1)
            await self.step(f"backlog of station {sta}", rings)

    def compare_tim(self):
        wrong = []
        for sta in range(self.num_sta):
            expected = self.model.tim(sta)
            for radio in range(N_RADIO):
                if self.tim[radio][sta] != (expected >> radio) & 1:
                    wrong.append((radio, sta, self.tim[radio][sta]))
        if wrong:
            self.fail(f"{len(wrong)} TIM bits differ from the model, first (radio, station, "
                      f"bit) {wrong[:4]}")

    async def drain_rings(self, rings=RINGS, limit=None, release=True):
        """Takes every candidate of the rings until none is linked, and compares
        the stations taken with the model's servable set. The takes are held,
        then closed with 0 when release is set."""
        expected = {ring: self.model.servable_set(*ring) for ring in rings}
        for ring in rings:
            if self.model.linked(*ring) != expected[ring]:
                self.fail(f"model ring {ring} links {sorted(self.model.linked(*ring))}, "
                          f"servable {sorted(expected[ring])}")
        drainer = Drainer(self, rings)
        self.hooks.append(drainer)
        most = max(len(stations) for stations in expected.values())
        limit = limit or 2 * (16 * (most + 1) * N_AC + self.settle)
        for _ in range(limit):
            if drainer.done():
                break
            await self.tick.wait()
        self.hooks.remove(drainer)
        if not drainer.done():
            for ring in rings:
                if self.ring_live(*ring):
                    self.fail(f"cycle {self.cycle}: ring {ring} still live {limit} cycles into "
                              f"the drain, presented {self.presented(*ring)}, held "
                              f"{sorted(drainer.held[ring])[:8]}")
            self.check()
        self.dut._log.info(f"drain of {len(rings)} rings: {drainer.releases} swaps waited for "
                           f"the held takes")
        for ring in rings:
            seen = drainer.taken[ring]
            if seen != expected[ring]:
                self.fail(f"ring {ring}: stations presented and not servable "
                          f"{sorted(seen - expected[ring])[:8]}, servable and not presented "
                          f"{sorted(expected[ring] - seen)[:8]} ({len(seen)} presented, "
                          f"{len(expected[ring])} servable)")
        if release:
            for (radio, ac), stations in drainer.held.items():
                for sta in stations:
                    self.close(radio, ac, sta, 0)
            await self.drain_inputs()
        return drainer.taken


class Drainer:
    """Takes whatever the rings present, one take per radio and cycle, and
    holds the takes."""

    # A live ring that presents nothing this long is waiting for a swap
    STALL_CYCLES = 64

    def __init__(self, bench, rings):
        self.bench = bench
        self.rings = list(rings)
        self.taken = {ring: set() for ring in self.rings}
        self.held = {ring: {} for ring in self.rings}
        self.stall = {ring: 0 for ring in self.rings}
        self.releases = 0
        self.last_close = -(1 << 30)
        self.quiet = 0

    def step(self):
        bench = self.bench

        # Swaps held by the takes
        # The held stations are closed with their presented deficit spent, which
        # sends them to the next list, so the swap brings every linked station
        # to the current list and the drain needs one more pass.
        for ring in self.rings:
            waiting = bench.ring_live(*ring) and not bench.presented(*ring)
            self.stall[ring] = self.stall[ring] + 1 if waiting else 0
            if self.stall[ring] < self.STALL_CYCLES or not self.held[ring]:
                continue
            for sta, deficit in self.held[ring].items():
                bench.close(*ring, sta, -max(deficit, 0))
            self.held[ring] = {}
            self.stall[ring] = 0
            self.releases += 1

        # Takes
        for radio in range(N_RADIO):
            for ac in range(N_AC):
                ring = (radio, ac)
                if ring not in self.taken:
                    continue
                slots = bench.slots[ring]
                slot = next((index for index, cand in enumerate(slots) if cand is not None),
                            None)
                if slot is None:
                    continue
                sta, _, deficit = bench.take(radio, ac, slot)
                if sta in self.held[ring] or bench.model.state(sta, radio, ac) == TAKEN:
                    bench.fail(f"cycle {bench.cycle}: ring {ring} presents station {sta} again "
                               f"while it is taken")
                self.taken[ring].add(sta)
                self.held[ring][sta] = deficit
                break

        # A closed station is not linked until it is placed again, which can
        # take the settle bound, so o_ring_live low means nothing before that.
        if bench.closes:
            self.last_close = bench.cycle
        busy = bench.cycle - self.last_close <= bench.settle or \
            any(bench.ring_live(*ring) for ring in self.rings)
        self.quiet = 0 if busy else self.quiet + 1

    def done(self):
        return self.quiet >= 2


# ============================================================================
# Lane
# ============================================================================


class Lane:
    """A radio's lane: takes candidates of its ACs, opens by test-and-set of
    busy when asked, and closes each take with the negated batch airtime."""

    def __init__(self, bench, radio, acs, mpdu_air, max_mpdus=None, hold=6, outstanding=1,
                 use_busy=False, take_rate=1.0, slot_rate=0.0):
        self.bench = bench
        self.radio = radio
        self.acs = list(acs)
        self.mpdu_air = mpdu_air
        self.max_mpdus = max_mpdus or {}
        self.hold = hold
        self.outstanding = outstanding
        self.use_busy = use_busy
        self.take_rate = take_rate
        self.slot_rate = slot_rate
        self.enabled = True
        self.charged = {}
        self.take_record = {}  # station: (deficit at the take, airtime charged before it)
        self.largest = [0]
        self.batches = 0
        self.failed_opens = 0
        self.forget()
        bench.hooks.append(self)

    def forget(self):
        self.events = []
        self.open = 0

    def step(self):
        bench = self.bench
        due = [event for event in self.events if event[0] <= bench.cycle]
        self.events = [event for event in self.events if event[0] > bench.cycle]
        for _, action in due:
            action()
        if not self.enabled or self.open >= self.outstanding:
            return
        if bench.take_now[self.radio] is not None or bench.rng.random() >= self.take_rate:
            return
        choices = [(ac, slot) for ac in self.acs for slot in range(N_CAND)
                   if bench.slots[self.radio, ac][slot] is not None]
        if not choices:
            return
        preferred = [choice for choice in choices if choice[1] == 0]
        if preferred and bench.rng.random() >= self.slot_rate:
            choices = preferred
        ac, slot = bench.rng.choice(choices)
        sta, tid, deficit = bench.take(self.radio, ac, slot)
        self.take_record[sta] = (deficit, self.charged.get(sta, 0))
        self.open += 1
        self.events.append((bench.cycle + 2, lambda: self.start(ac, sta, tid, deficit)))

    def start(self, ac, sta, tid, deficit):
        bench = self.bench
        if self.use_busy:
            if bench.model.busy[sta][tid] or any(entry[:2] == (sta, tid)
                                                 for entry in bench.busies):
                self.failed_opens += 1
                self.events.append((bench.cycle + 1, lambda: self.finish(ac, sta, tid, 0)))
                return
            bench.set_busy(sta, tid, 1)
        mpdus = self.max_mpdus.get(sta, 1024)
        air = batch_airtime(deficit, self.mpdu_air[sta], bench.ac_cfg[ac]["txop_limit"], mpdus)
        self.events.append((bench.cycle + self.hold, lambda: self.finish(ac, sta, tid, air)))

    def finish(self, ac, sta, tid, air):
        bench = self.bench
        bench.close(self.radio, ac, sta, -air)
        if air:
            self.charged[sta] = self.charged.get(sta, 0) + air
            self.largest[0] = max(self.largest[0], air)
            self.batches += 1
            if self.use_busy:
                self.events.append((bench.cycle + 3, lambda: bench.set_busy(sta, tid, 0)))
        self.open -= 1

    def busy_held(self):
        return bool(self.events) or self.open > 0


def backlog_all(bench, stations, acs, both=False):
    for sta in stations:
        for ac in acs:
            for tid in AC_TIDS[ac][:2 if both else 1]:
                bench.qevt(sta, tid, 1)
