# ============================================================================
# test_aud_atf.py  Unit tests of the airtime scheduler
# ============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from unit.atf.atf_model import (
    CAND_W, N_AC, N_RADIO, N_TID, US_MOD, Model, field, pack_ac_cfg,
    pack_sta_wr, pack_upd, queue, unpack_cand)

CLOCK_NS = 2
INIT_LIMIT = 20_000
TIM_SETTLE = 64
AC_DEFAULT = {"txop_limit": 64000, "quantum": 4000, "lifetime": 0, "retry_limit": 7, "alpha": 0}


# ============================================================================
# Bench
# ============================================================================


class Bench:
    def __init__(self, dut, ac_cfg=None, num_sta=64, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ac_cfg = ac_cfg or [dict(AC_DEFAULT) for _ in range(N_AC)]
        self.model = Model(self.ac_cfg)
        self.num_sta = num_sta
        self.now = 0
        self.now_step = 0          # cycles per microsecond, 0 holds the time base
        self.now_count = 0
        self.recent_now = deque([0], maxlen=6)
        self.cycle = 0
        self.bl_queue = deque()
        self.busy_queue = deque()
        self.cmd_queue = deque()
        self.charges = deque()
        self.corrs = deque()
        self.take = [None] * N_RADIO
        self.take_request = {}     # radio: (ac, sta), taken when presented
        self.taken = []
        self.claimed = set()
        self.offered = [False, False]
        self.last_key = None
        self.dirty = True
        self.cmd_gap = 0
        self.tim = [[0] * 1024 for _ in range(N_RADIO)]
        self.tim_events = 0
        self.presented = []        # (radio, ac, sta, tid, deficit) of this cycle
        self.seen = set()          # (radio, ac, sta) presented since the last clear
        self.hooks = []
        self.errors = []
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))

    def idle_inputs(self):
        dut = self.dut
        for name in ("i_sta_wr_valid", "i_sta_wr", "i_tick_us", "i_now_us", "i_del_valid",
                     "i_del_sta", "i_bl_valid", "i_bl_queue", "i_bl_nonempty", "i_busy_valid",
                     "i_busy_queue", "i_busy", "i_cand_take", "i_cand_take_ac",
                     "i_charge_valid", "i_charge", "i_corr_valid", "i_corr"):
            getattr(dut, name).value = 0
        dut.i_num_sta.value = self.num_sta
        dut.i_ac_cfg.value = pack_ac_cfg(self.ac_cfg)

    async def reset(self):
        self.idle_inputs()
        self.dut.i_rst_n.value = 0
        await ClockCycles(self.dut.i_clk, 5)
        self.dut.i_rst_n.value = 1
        for _ in range(INIT_LIMIT):
            await RisingEdge(self.dut.i_clk)
            if int(self.dut.o_init_done.value):
                break
        assert int(self.dut.o_init_done.value), "init sweep did not end"
        cocotb.start_soon(self.run())

    # ------------------------------------------------------------------------
    # Stimulus
    # ------------------------------------------------------------------------

    def commit(self, sta, **changes):
        cfg = self.model.sta[sta].cfg()
        cfg.update(changes)
        self.cmd_queue.append(("commit", sta, cfg))

    def delete(self, sta):
        self.cmd_queue.append(("delete", sta, None))

    def backlog(self, sta, tid, nonempty):
        self.bl_queue.append((sta, tid, nonempty))

    def set_busy(self, sta, tid, busy):
        self.busy_queue.append((sta, tid, busy))

    def charge(self, radio, ac, sta, delta):
        self.charges.append(pack_upd(radio, ac, sta, delta))

    def correct(self, radio, ac, sta, delta):
        self.corrs.append(pack_upd(radio, ac, sta, delta))

    # ------------------------------------------------------------------------
    # Cycle loop
    # ------------------------------------------------------------------------

    async def run(self):
        """Samples outputs and drives inputs at each falling edge."""
        dut = self.dut
        while True:
            await FallingEdge(dut.i_clk)
            self.cycle += 1
            self.sample()
            for radio, (ac, sta) in list(self.take_request.items()):
                cand = self.cand(radio, ac)
                if cand and cand[2] == sta:
                    self.take[radio] = ac
                    self.taken.append((self.cycle, radio, ac, sta))
                    del self.take_request[radio]
            for hook in list(self.hooks):
                hook(self)
            self.drive()

    def sample(self):
        dut = self.dut
        valid = int(dut.o_cand_valid.value)
        bits = str(dut.o_cand.value)
        key = (valid, bits)
        # The rules are checked again only when a candidate or the state changed
        if key == self.last_key and not self.dirty:
            self.sample_tim()
            return
        self.last_key = key
        self.dirty = False
        self.presented = []
        for radio in range(N_RADIO):
            for ac in range(N_AC):
                index = radio * N_AC + ac
                if not (valid >> index) & 1:
                    continue
                word = field(bits, index, CAND_W)
                if word is None:
                    self.fail(f"candidate ({radio}, {ac}) unknown")
                    continue
                sta, tid, deficit = unpack_cand(word)
                self.presented.append((radio, ac, sta, tid, deficit))
                self.seen.add((radio, ac, sta))
                for reason in self.model.check_candidate(radio, ac, sta, tid, deficit,
                                                         self.recent_now):
                    self.fail(f"cycle {self.cycle}: candidate ({radio}, {ac}) station {sta} "
                              f"TID {tid}: {reason}")
        self.sample_tim()

    def sample_tim(self):
        dut = self.dut
        if int(dut.o_tim_valid.value):
            word = int(dut.o_tim.value)
            radio, sta, value = word >> 11, (word >> 1) & 0x3FF, word & 1
            self.tim[radio][sta] = value
            self.tim_events += 1

    def drive(self):
        dut = self.dut
        model = self.model

        # Time base
        if self.now_step:
            self.now_count += 1
            if self.now_count >= self.now_step:
                self.now_count = 0
                self.now = (self.now + 1) % US_MOD
                self.dirty = True
        dut.i_now_us.value = self.now
        dut.i_tick_us.value = 0
        self.recent_now.append(self.now)

        # Commits and deletes, at most one every other cycle as APB writes come
        dut.i_sta_wr_valid.value = 0
        dut.i_del_valid.value = 0
        self.cmd_gap = max(0, self.cmd_gap - 1)
        if self.cmd_queue and not self.cmd_gap:
            self.cmd_gap = 2
            kind, sta, cfg = self.cmd_queue.popleft()
            if kind == "delete":
                cfg = {}
                dut.i_del_valid.value = 1
                dut.i_del_sta.value = sta
            dut.i_sta_wr_valid.value = 1
            dut.i_sta_wr.value = pack_sta_wr(sta, cfg)
            model.commit(sta, cfg)
            self.dirty = True

        # Backlog and busy events
        dut.i_bl_valid.value = 0
        if self.bl_queue:
            sta, tid, nonempty = self.bl_queue.popleft()
            dut.i_bl_valid.value = 1
            dut.i_bl_queue.value = queue(sta, tid)
            dut.i_bl_nonempty.value = nonempty
            model.backlog[sta][tid] = nonempty
            self.dirty = True
        dut.i_busy_valid.value = 0
        if self.busy_queue:
            sta, tid, busy = self.busy_queue.popleft()
            dut.i_busy_valid.value = 1
            dut.i_busy_queue.value = queue(sta, tid)
            dut.i_busy.value = busy
            model.busy[sta][tid] = busy
            self.dirty = True

        # Candidate takes
        take = 0
        take_ac = 0
        for radio in range(N_RADIO):
            if self.take[radio] is not None:
                take |= 1 << radio
                take_ac |= self.take[radio] << (2 * radio)
                self.take[radio] = None
        dut.i_cand_take.value = take
        dut.i_cand_take_ac.value = take_ac

        # Deficit updates, held until accepted. Ready comes from registers, so
        # its value now holds at the next rising edge.
        for index, (queue_, valid, data, ready) in enumerate((
                (self.charges, dut.i_charge_valid, dut.i_charge, dut.o_charge_ready),
                (self.corrs, dut.i_corr_valid, dut.i_corr, dut.o_corr_ready))):
            if self.offered[index]:
                queue_.popleft()
            if queue_:
                valid.value = 1
                data.value = queue_[0]
                self.offered[index] = bool(int(ready.value))
            else:
                valid.value = 0
                self.offered[index] = False

    def fail(self, message):
        if len(self.errors) < 20:
            self.dut._log.error(message)
        self.errors.append(message)

    def check(self):
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"

    def cand(self, radio, ac):
        for entry in self.presented:
            if entry[0] == radio and entry[1] == ac:
                return entry
        return None

    async def cycles(self, count):
        await ClockCycles(self.dut.i_clk, count)

    async def drain(self):
        while self.cmd_queue or self.bl_queue or self.busy_queue or self.charges or self.corrs:
            await self.cycles(1)
        await self.cycles(2)

    async def check_tim(self):
        await self.drain()
        await self.cycles(TIM_SETTLE)
        for sta in range(self.num_sta):
            expected = self.model.tim(sta)
            for radio in range(N_RADIO):
                if self.tim[radio][sta] != (expected >> radio) & 1:
                    self.fail(f"TIM of station {sta} radio {radio} is {self.tim[radio][sta]}")

    async def wait_presented(self, radio, ac, sta, limit):
        self.seen.clear()
        for _ in range(limit):
            if (radio, ac, sta) in self.seen:
                return True
            await self.cycles(1)
        return (radio, ac, sta) in self.seen


class Lane:
    """Radio lane: takes candidates, opens, charges and completes batches."""

    def __init__(self, bench, radio, ac, mpdu_air, open_delay=2, close_delay=6,
                 complete_delay=20, jitter=0.05, take_rate=1.0, stream=False):
        self.bench = bench
        self.radio = radio
        self.ac = ac
        self.mpdu_air = mpdu_air
        self.open_delay = open_delay
        self.close_delay = close_delay
        self.complete_delay = complete_delay
        self.jitter = jitter
        self.take_rate = take_rate
        self.stream = stream       # hold the lane while the batch streams
        self.busy_until = 0
        self.events = []
        self.batches = 0
        self.failed_opens = 0
        self.airtime = {}
        bench.hooks.append(self.step)

    def step(self, bench):
        rng = bench.rng
        due = [event for event in self.events if event[0] <= bench.cycle]
        self.events = [event for event in self.events if event[0] > bench.cycle]
        for _, action in due:
            action()
        if bench.cycle < self.busy_until:
            return
        cand = bench.cand(self.radio, self.ac)
        if cand is None or rng.random() >= self.take_rate:
            return
        _, _, sta, tid, deficit = cand
        bench.take[self.radio] = self.ac
        self.busy_until = bench.cycle + self.open_delay + 1
        self.events.append((bench.cycle + self.open_delay,
                            lambda: self.open(sta, tid, deficit)))

    def open(self, sta, tid, deficit):
        bench = self.bench
        # Test-and-set as the tracker does it, ahead of the busy event
        if (sta, tid) in bench.claimed:
            self.failed_opens += 1
            return
        bench.claimed.add((sta, tid))
        bench.set_busy(sta, tid, 1)
        air = self.mpdu_air[sta]
        txop = self.bench.ac_cfg[self.ac]["txop_limit"] << 8
        count = max(1, min(deficit, txop) // air)
        estimate = count * air
        measured = int(estimate * (1 + self.bench.rng.uniform(-self.jitter, self.jitter)))
        self.busy_until = bench.cycle + 1
        if self.stream:
            # First MPDU within 40 cycles, then 0.8 MPDU per cycle
            self.busy_until = bench.cycle + 30 + count * 5 // 4
        cycle = bench.cycle
        self.events.append((cycle + self.close_delay,
                            lambda: bench.charge(self.radio, self.ac, sta, -estimate)))
        self.events.append((cycle + self.close_delay + self.complete_delay,
                            lambda: self.complete(sta, tid, estimate, measured)))

    def complete(self, sta, tid, estimate, measured):
        bench = self.bench
        bench.correct(self.radio, self.ac, sta, estimate - measured)
        bench.set_busy(sta, tid, 0)
        bench.claimed.discard((sta, tid))
        self.batches += 1
        self.airtime[sta] = self.airtime.get(sta, 0) + measured


# ============================================================================
# Tests
# ============================================================================


# Simulated-time watchdog of every test, four times its longest run
WATCHDOG_US = 150


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_staging_rules(dut):
    """Random configuration, backlog, busy and takes against the staging rules."""
    bench = Bench(dut, num_sta=48, seed=11)
    await bench.reset()
    rng = bench.rng
    stations = range(40)
    bench.now_step = 16

    for sta in stations:
        cfg = {"enable": int(rng.random() < 0.85), "radios": rng.randrange(8),
               "sleep": int(rng.random() < 0.2), "weight": rng.randrange(1, 16)}
        if rng.random() < 0.25:
            cfg.update(twt_start=rng.randrange(40), twt_duration=rng.randrange(5, 30),
                       twt_interval=rng.randrange(30, 60))
        bench.commit(sta, **cfg)
    await bench.drain()

    mpdu = {sta: rng.randrange(200, 4000) << 8 for sta in stations}
    for radio in range(N_RADIO):
        for ac in (0, 1, 3):
            Lane(bench, radio, ac, mpdu, take_rate=0.3)

    for step in range(6000):
        roll = rng.random()
        sta = rng.choice(stations)
        if roll < 0.08:
            tid = rng.randrange(N_TID)
            bench.backlog(sta, tid, int(not bench.model.backlog[sta][tid]))
        elif roll < 0.10:
            bench.commit(sta, sleep=int(rng.random() < 0.3))
        elif roll < 0.11:
            bench.commit(sta, radios=rng.randrange(8))
        elif roll < 0.115:
            bench.commit(sta, enable=int(rng.random() < 0.8))
        elif roll < 0.117:
            bench.delete(sta)
        await bench.cycles(1)

    await bench.drain()
    await bench.cycles(200)
    await bench.check_tim()
    dut._log.info(f"{bench.tim_events} TIM events")
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_liveness(dut):
    """Every ring with an eligible station presents one, and stations rotate."""
    bench = Bench(dut, num_sta=32, seed=12)
    await bench.reset()
    rng = bench.rng
    for sta in range(24):
        bench.commit(sta, enable=1, radios=rng.randrange(1, 8), weight=rng.randrange(1, 5))
    for sta in range(24):
        for tid in rng.sample(range(N_TID), 3):
            bench.backlog(sta, tid, 1)
    await bench.drain()
    await bench.cycles(400)

    for radio in range(N_RADIO):
        for ac in range(N_AC):
            eligible = [sta for sta in range(24)
                        if bench.model.eligible(sta, radio, ac, bench.now)]
            if eligible and bench.cand(radio, ac) is None:
                bench.fail(f"ring ({radio}, {ac}) idle with {len(eligible)} eligible stations")

    # Taking candidates on one ring visits every eligible station
    mpdu = {sta: 1000 << 8 for sta in range(24)}
    Lane(bench, 0, 1, mpdu)
    eligible = {sta for sta in range(24) if bench.model.eligible(sta, 0, 1, bench.now)}
    served = set()
    for _ in range(3000):
        cand = bench.cand(0, 1)
        if cand:
            served.add(cand[2])
        await bench.cycles(1)
    if served != eligible:
        bench.fail(f"ring (0, 1) served {sorted(served)}, eligible {sorted(eligible)}")
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_join_leave_race(dut):
    """A queue that drains and refills around a walker visit stays on its ring."""
    bench = Bench(dut, num_sta=8, seed=13)
    await bench.reset()
    sta, tid = 3, 0
    bench.commit(sta, enable=1, radios=1, weight=1)
    bench.commit(5, enable=1, radios=1, weight=1)
    await bench.drain()
    bench.backlog(sta, tid, 1)
    bench.backlog(5, 3, 1)
    await bench.drain()

    # The lane keeps the walker visiting the ring. The queue drains and
    # refills at a varying distance from the take that starts a visit.
    Lane(bench, 0, 1, {3: 500 << 8, 5: 500 << 8}, close_delay=3, complete_delay=4)
    for gap in range(6):
        for offset in range(12):
            bench.seen.clear()
            while (0, 1, sta) not in bench.seen:
                await bench.cycles(1)
            await bench.cycles(offset)
            bench.backlog(sta, tid, 0)
            for _ in range(gap):
                bench.bl_queue.append((6, 1, 0))
            bench.backlog(sta, tid, 1)
            await bench.drain()
            if not await bench.wait_presented(0, 1, sta, 2000):
                bench.fail(f"station lost with gap {gap} offset {offset}")
                bench.check()
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_mask_change(dut):
    """A commit that moves a backlogged station to another radio."""
    bench = Bench(dut, num_sta=8, seed=14)
    await bench.reset()
    bench.commit(2, enable=1, radios=0b001, weight=2)
    await bench.drain()
    bench.backlog(2, 4, 1)
    await bench.drain()
    assert await bench.wait_presented(0, 2, 2, 500), "not presented on radio 0"

    bench.commit(2, radios=0b110)
    await bench.drain()
    assert await bench.wait_presented(1, 2, 2, 500), "not presented on radio 1"
    assert await bench.wait_presented(2, 2, 2, 500), "not presented on radio 2"
    bench.seen.clear()
    await bench.cycles(300)
    assert (0, 2, 2) not in bench.seen, "still presented on radio 0"

    # Disabled and enabled again with the backlog kept
    bench.commit(2, enable=0)
    await bench.drain()
    await bench.cycles(100)
    bench.commit(2, enable=1)
    await bench.drain()
    assert await bench.wait_presented(1, 2, 2, 500), "not presented after enable"
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_twt(dut):
    """Service periods, their end, and the start advance without backlog."""
    bench = Bench(dut, num_sta=16, seed=15)
    await bench.reset()
    bench.now = 1000
    bench.now_step = 4
    # Start far behind, so that the sweep has to catch up many intervals
    bench.commit(1, enable=1, radios=0b001, weight=1, twt_start=100, twt_duration=20,
                 twt_interval=50)
    bench.commit(2, enable=1, radios=0b001, weight=1)
    await bench.drain()
    bench.backlog(1, 6, 1)
    bench.backlog(2, 7, 1)
    await bench.drain()
    Lane(bench, 0, 3, {1: 2000 << 8, 2: 2000 << 8}, take_rate=0.2)

    periods = 0
    inside_seen = False
    for _ in range(6000):
        await bench.cycles(1)
        start = bench.model.twt_start(1, bench.now)
        phase = (bench.now - start) % US_MOD
        if phase < 20 and any(c[2] == 1 for c in bench.presented if c[1] == 3):
            if not inside_seen:
                periods += 1
            inside_seen = True
        elif phase >= 20:
            inside_seen = False
    dut._log.info(f"station served in {periods} service periods")
    assert periods >= 20, f"served in only {periods} service periods"

    # Out of every ring for many periods, then backlogged again
    bench.backlog(1, 6, 0)
    await bench.drain()
    await bench.cycles(3000)
    bench.backlog(1, 6, 1)
    await bench.drain()
    assert await bench.wait_presented(0, 3, 1, 1000), "not served after an idle stretch"
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_sleep_delete(dut):
    """Sleep drops and holds the candidate and sets the TIM bits, delete clears."""
    bench = Bench(dut, num_sta=16, seed=16)
    await bench.reset()
    for sta in range(6):
        bench.commit(sta, enable=1, radios=0b111, weight=3)
    await bench.drain()
    for sta in range(6):
        bench.backlog(sta, 0, 1)
        bench.backlog(sta, 5, 1)
    await bench.drain()
    Lane(bench, 1, 2, {sta: 1000 << 8 for sta in range(6)}, take_rate=0.3)
    await bench.cycles(100)

    for sta in (0, 2, 4):
        bench.commit(sta, sleep=1)
    await bench.check_tim()
    bench.seen.clear()
    await bench.cycles(300)
    if any(key[2] in (0, 2, 4) for key in bench.seen):
        bench.fail("sleeping station presented")

    # Backlog of a sleeping station drains and returns
    bench.backlog(2, 0, 0)
    bench.backlog(2, 5, 0)
    await bench.check_tim()
    bench.backlog(2, 5, 1)
    await bench.check_tim()

    # Wake one, delete one
    bench.commit(0, sleep=0)
    bench.delete(4)
    bench.delete(1)
    await bench.check_tim()
    assert await bench.wait_presented(1, 2, 0, 500), "woken station not presented"
    bench.seen.clear()
    await bench.cycles(300)
    if any(key[2] in (1, 4) for key in bench.seen):
        bench.fail("deleted station presented")
    bench.check()




@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_event_rate(dut):
    """Backlog and busy events every cycle while commits come every other cycle."""
    bench = Bench(dut, num_sta=64, seed=17)
    await bench.reset()
    rng = bench.rng
    stations = range(64)
    for sta in stations:
        bench.commit(sta, enable=1, radios=rng.randrange(1, 8), weight=rng.randrange(1, 5),
                     sleep=int(rng.random() < 0.3))
    await bench.drain()

    mpdu = {sta: rng.randrange(200, 4000) << 8 for sta in stations}
    lanes = [Lane(bench, radio, ac, mpdu, take_rate=0.5)
             for radio in range(N_RADIO) for ac in range(N_AC)]

    # Queues alternate between empty and backlogged as the buffer reports them
    backlog = {}
    busy = {}
    for _ in range(4000):
        sta, tid = rng.choice(stations), rng.randrange(N_TID)
        backlog[sta, tid] = 1 - backlog.get((sta, tid), 0)
        bench.backlog(sta, tid, backlog[sta, tid])
        if len(bench.busy_queue) < 2:
            sta, tid = rng.choice(stations), rng.randrange(N_TID)
            busy[sta, tid] = 1 - busy.get((sta, tid), 0)
            bench.set_busy(sta, tid, busy[sta, tid])
        if len(bench.cmd_queue) < 2:
            sta = rng.choice(stations)
            roll = rng.random()
            if roll < 0.5:
                bench.commit(sta, sleep=int(rng.random() < 0.3))
            elif roll < 0.9:
                bench.commit(sta, radios=rng.randrange(8))
            else:
                bench.commit(sta, enable=int(rng.random() < 0.8))
        await bench.cycles(1)
    dut._log.info(f"backlog queue {len(bench.bl_queue)}, commit queue {len(bench.cmd_queue)} "
                  f"behind at the end of the burst")
    if len(bench.bl_queue) > 2 or len(bench.cmd_queue) > 2:
        bench.fail("stimulus fell behind the event rate")

    # Every busy flag cleared, lanes stopped, then every ring with an
    # eligible station must present one
    for lane in lanes:
        lane.take_rate = 0.0
    await bench.cycles(200)
    for (sta, tid), value in busy.items():
        if value and (sta, tid) not in bench.claimed:
            bench.set_busy(sta, tid, 0)
    await bench.check_tim()
    waiting = {(radio, ac) for radio in range(N_RADIO) for ac in range(N_AC)
               if any(bench.model.eligible(sta, radio, ac, bench.now) for sta in stations)}
    for _ in range(3000):
        waiting = {key for key in waiting if bench.cand(*key) is None}
        if not waiting:
            break
        await bench.cycles(1)
    if waiting:
        bench.fail(f"rings {sorted(waiting)} present no candidate")
    dut._log.info(f"{bench.tim_events} TIM events, {sum(lane.batches for lane in lanes)} batches")
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_join_flood(dut):
    """Queues that drain and refill every few cycles post a join each time."""
    bench = Bench(dut, num_sta=16, seed=18)
    await bench.reset()
    rng = bench.rng
    stations = range(8)
    for sta in stations:
        bench.commit(sta, enable=1, radios=0b111, weight=2)
    await bench.drain()
    mpdu = {sta: 1000 << 8 for sta in stations}
    lanes = [Lane(bench, radio, 1, mpdu, take_rate=0.2) for radio in range(N_RADIO)]

    backlog = {sta: 0 for sta in stations}
    for _ in range(3000):
        sta = rng.choice(stations[:3]) if rng.random() < 0.7 else rng.choice(stations)
        backlog[sta] = 1 - backlog[sta]
        bench.backlog(sta, 0, backlog[sta])
        await bench.cycles(1)
    for sta in stations:
        if not backlog[sta]:
            bench.backlog(sta, 0, 1)
    await bench.drain()
    for lane in lanes:
        lane.take_rate = 1.0
    for radio in range(N_RADIO):
        for sta in stations:
            if not await bench.wait_presented(radio, 1, sta, 2000):
                bench.fail(f"station {sta} not presented on radio {radio}")
    bench.check()
