# ============================================================================
# test_aud_ing.py  Unit tests of validation and admission
# ============================================================================

import random
from collections import defaultdict, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from unit.ing.ing_model import (
    CLASS_DATA, CLASS_EAPOL, CLASS_MGMT, CLASS_RSVD, CMPL, CNT, CNT_DROP, CNT_ENQ, DELETE_LAG,
    ENQ, FREE_LAG_MAX, MPDU_LEN_MAX, N_BLOCK, N_STA, OCC, ST_DROPPED, ST_INVALID, Desc,
    data_admit, fields, pack, pack_ac_cfg, pack_sta_wr, tid_to_ac)

CLOCK_NS = 2
SWEEP_LIMIT = 9000


class Bench:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.now = 0
        self.cookie = 1
        # Configuration
        self.num_sta = N_STA
        self.headroom = 64
        self.alphas = [0, 0, 0, 0]
        self.free = N_BLOCK
        self.now_tu = 0
        self.enabled = set()
        # Stimulus
        self.desc_hold = None
        self.desc_queue = deque()
        self.occ_hold = None
        self.ready_prob = {"enq": 1.0, "rel": 1.0, "cnt": 1.0}
        self.ready = {"enq": 1, "rel": 1, "cnt": 1}
        # Model
        self.count = defaultdict(int)          # resolved occupancy per queue
        self.decrement_owed = defaultdict(int)
        self.accepted = deque()                 # ops in acceptance order
        self.outcome = {}                       # cookie -> ("enq"|"rel", record)
        self.cnt_seen = deque()
        self.cnt_expected = deque()
        self.free_history = {}
        self.now_history = {}
        self.delete = None                      # (station, del_valid cycle)
        self.after_drain = set()                # cookies that may no longer be enqueued
        self.consume = 1.0                      # chance that an enqueue takes a block
        self.free_drops = defaultdict(int)
        self.recent_admits = deque(maxlen=64)   # (cookie, accept cycle) in order
        self.handshake_cycle = {}
        self.stats = defaultdict(int)
        self.invalid_pulses = 0
        self.idle_inputs()
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))

    def idle_inputs(self):
        dut = self.dut
        dut.i_tvalid.value = 0
        dut.i_tdata.value = 0
        dut.i_enable.value = 1
        dut.i_sta_wr_valid.value = 0
        dut.i_sta_wr.value = 0
        dut.i_del_valid.value = 0
        dut.i_del_sta.value = 0
        dut.i_occ_valid.value = 0
        dut.i_occ.value = 0
        dut.i_enq_ready.value = 1
        dut.i_rel_ready.value = 1
        dut.i_cnt_ready.value = 1
        self.drive_config()

    def drive_config(self):
        dut = self.dut
        dut.i_num_sta.value = self.num_sta
        dut.i_headroom.value = self.headroom
        dut.i_ac_cfg.value = pack_ac_cfg(self.alphas)
        dut.i_free_blocks.value = self.free
        dut.i_now_tu.value = self.now_tu

    # ========================================================================
    # Reset and init
    # ========================================================================

    async def reset(self, enable=()):
        """Reset, commit the given stations during the sweep, and raise init_done."""
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_init_done.value = 0
        self.idle_inputs()
        await ClockCycles(dut.i_clk, 3)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        self.clear_model()
        pending = list(enable)
        for count in range(SWEEP_LIMIT):
            dut.i_sta_wr_valid.value = int(bool(pending))
            if pending:
                sta = pending.pop()
                dut.i_sta_wr.value = pack_sta_wr(sta, 1)
                self.enabled.add(sta)
            self.drive()
            await self.cycle()
            dut.i_sta_wr_valid.value = 0
            assert not dut.o_tready.value and not dut.o_occ_ready.value, "ready during the sweep"
            if dut.o_init_done.value:
                break
        else:
            raise AssertionError("reset sweep did not end")
        dut.i_init_done.value = 1
        return count + 1

    def clear_model(self):
        self.enabled.clear()
        self.count.clear()
        self.decrement_owed.clear()
        self.accepted.clear()
        self.outcome.clear()
        self.cnt_seen.clear()
        self.cnt_expected.clear()
        self.after_drain.clear()
        self.free_drops.clear()
        self.recent_admits.clear()
        self.handshake_cycle.clear()
        self.desc_hold = None
        self.desc_queue.clear()
        self.occ_hold = None
        self.delete = None

    async def enable(self, stations, value=1):
        """Commit station entries, one per cycle, with no traffic in flight."""
        dut = self.dut
        for sta in stations:
            dut.i_sta_wr_valid.value = 1
            dut.i_sta_wr.value = pack_sta_wr(sta, value)
            self.drive()
            await self.cycle()
            if value:
                self.enabled.add(sta)
            else:
                self.enabled.discard(sta)
        dut.i_sta_wr_valid.value = 0

    # ========================================================================
    # One cycle
    # ========================================================================

    def drive(self):
        dut = self.dut
        for cycle in [c for c in self.free_drops if c <= self.now]:
            self.free -= self.free_drops.pop(cycle)
            assert self.free >= 0, "more blocks taken than were free"
        if self.desc_hold is None and self.desc_queue:
            self.desc_hold = self.desc_queue.popleft()
        if self.desc_hold is not None:
            dut.i_tvalid.value = 1
            dut.i_tdata.value = self.desc_hold.pack()
        else:
            dut.i_tvalid.value = 0
        if self.occ_hold is not None:
            dut.i_occ_valid.value = 1
            dut.i_occ.value = pack({"queue": self.occ_hold[0], "count": self.occ_hold[1]}, OCC)
        else:
            dut.i_occ_valid.value = 0
        for name in self.ready:
            self.ready[name] = int(self.rng.random() < self.ready_prob[name])
        dut.i_enq_ready.value = self.ready["enq"]
        dut.i_rel_ready.value = self.ready["rel"]
        dut.i_cnt_ready.value = self.ready["cnt"]
        self.drive_config()

    async def cycle(self):
        dut = self.dut
        await ReadOnly()
        self.take_transfers()
        await FallingEdge(dut.i_clk)
        self.now += 1
        dut.i_del_valid.value = 0

    async def run(self, cycles=1):
        for _ in range(cycles):
            self.drive()
            await self.cycle()
            self.resolve()

    def take_transfers(self):
        dut = self.dut
        self.free_history[self.now] = self.free
        self.now_history[self.now] = self.now_tu
        tready = int(dut.o_tready.value)
        occ_ready = int(dut.o_occ_ready.value)
        if (self.free == 0 and self.desc_hold is not None and self.desc_hold.lossless
                and self.expected_invalid(self.now, self.desc_hold) is False):
            assert not tready, "lossless descriptor taken with no free block"

        if self.desc_hold is not None and tready:
            self.accepted.append(("desc", self.now, self.desc_hold))
            self.desc_hold = None
            self.stats["accepted"] += 1
        if self.occ_hold is not None and occ_ready:
            self.accepted.append(("occ", self.now, self.occ_hold))
            self.occ_hold = None

        if dut.o_enq_valid.value and self.ready["enq"]:
            record = fields(int(dut.o_enq.value), ENQ)
            assert record["cookie"] not in self.outcome, f"cookie {record['cookie']} twice"
            self.outcome[record["cookie"]] = ("enq", record)
            assert record["cookie"] not in self.after_drain, "enqueue after the drain pulse"
            self.handshake_cycle[record["cookie"]] = self.now
            if self.rng.random() < self.consume:
                self.free_drops[self.now + 4] += 1
        if dut.o_rel_valid.value and self.ready["rel"]:
            record = fields(int(dut.o_rel.value), CMPL)
            assert record["cookie"] not in self.outcome, f"cookie {record['cookie']} twice"
            self.outcome[record["cookie"]] = ("rel", record)
        if dut.o_cnt_valid.value and self.ready["cnt"]:
            self.cnt_seen.append(fields(int(dut.o_cnt.value), CNT))
            self.match_cnt()
        if dut.o_evt_invalid.value:
            self.invalid_pulses += 1
        if dut.o_del_drained.value:
            self.check_drained()

    # ========================================================================
    # Checking
    # ========================================================================

    def resolve(self):
        """Check accepted operations in order, as far as their outcome is known."""
        while self.accepted:
            kind, cycle, item = self.accepted[0]
            if kind == "occ":
                queue, amount = item
                self.count[queue] -= amount
                self.decrement_owed[queue] -= amount
                assert self.count[queue] >= 0
                self.accepted.popleft()
                continue
            desc = item
            if desc.cookie not in self.outcome:
                return
            where, record = self.outcome.pop(desc.cookie)
            self.accepted.popleft()
            self.check_descriptor(cycle, desc, where, record)

    def expected_invalid(self, cycle, desc):
        """True, False, or None where either outcome is allowed."""
        if (desc.sta >= self.num_sta or desc.cls == CLASS_RSVD or desc.length == 0
                or desc.length > MPDU_LEN_MAX):
            return True
        if self.delete and self.delete[0] == desc.sta:
            start = self.delete[1]
            if cycle >= start + DELETE_LAG:
                return True
            if cycle >= start - 1:
                return None
        return desc.sta not in self.enabled

    def check_descriptor(self, cycle, desc, where, record):
        invalid = self.expected_invalid(cycle, desc)
        queue = desc.queue
        ac = tid_to_ac(desc.tid)
        if where == "rel":
            assert record["status"] in (ST_DROPPED, ST_INVALID), record
            for name in ("addr", "len", "sta", "tid", "cookie"):
                expected = {"len": desc.length}.get(name, getattr(desc, name, None))
                assert record[name] == expected, f"{name}: {record} for {desc}"
            assert record["sn_valid"] == 0 and record["retry"] == 0 and record["sn"] == 0
            assert record["reserved"] == 0 and record["reserved0"] == 0
            if record["status"] == ST_INVALID:
                assert invalid is not False, f"{desc} refused as invalid at {cycle}"
                self.stats["invalid"] += 1
                return
            assert invalid is not True, f"{desc} dropped, expected invalid"
            assert not desc.lossless, f"lossless {desc} dropped"
            self.check_threshold(cycle, desc, admitted=False)
            self.expect_cnt(CNT_DROP, desc.sta, ac)
            self.stats["dropped"] += 1
            return

        assert invalid is not True, f"{desc} admitted, expected invalid (cycle {cycle})"
        assert record["queue"] == queue and record["addr"] == desc.addr
        assert record["len"] == desc.length and record["cookie"] == desc.cookie
        assert record["cls"] == desc.cls
        assert record["sn"] == 0 and record["retry"] == 0 and record["expired"] == 0
        stamps = {self.now_history[c] for c in range(cycle, cycle + 5) if c in self.now_history}
        assert record["ts"] in stamps, f"time stamp {record['ts']}, expected one of {stamps}"
        if not desc.lossless:
            self.check_threshold(cycle, desc, admitted=True)
        self.recent_admits.append(desc.cookie)
        self.count[queue] += 1
        self.expect_cnt(CNT_ENQ, desc.sta, ac)
        self.stats["admitted"] += 1

    def check_threshold(self, cycle, desc, admitted):
        """The decision must agree with F somewhere in its allowed range."""
        count = self.count[desc.queue]
        alpha = self.alphas[tid_to_ac(desc.tid)]
        window = [c for c in range(cycle, cycle + 4) if c in self.free_history]
        high = max(self.free_history[c] - self.unreflected(c) for c in window)
        low = max(min(self.free_history[c] for c in window) - FREE_LAG_MAX, 0)
        outcomes = {data_admit(count, free, self.headroom, alpha) for free in range(low, high + 1)}
        assert admitted in outcomes, \
            f"{desc}: admitted {admitted} with occupancy {count}, F {low}..{high}"
        if len(outcomes) > 1:
            self.stats["near_threshold"] += 1

    def unreflected(self, cycle):
        """Earlier admits that the free count of this cycle does not show yet."""
        count = 0
        for cookie in self.recent_admits:
            handshake = self.handshake_cycle.get(cookie)
            if handshake is None or handshake > cycle - 4:
                count += 1
        return count

    def expect_cnt(self, kind, sta, ac):
        self.cnt_expected.append((kind, sta, ac, 1))
        self.match_cnt()

    def match_cnt(self):
        while self.cnt_seen and self.cnt_expected:
            event = self.cnt_seen.popleft()
            expected = self.cnt_expected.popleft()
            assert (event["kind"], event["sta"], event["ac"], event["amount"]) == expected, \
                f"counter event {event}, expected (kind, station, AC, amount) {expected}"

    def check_drained(self):
        assert self.delete, "drain pulse with no delete"
        station, _ = self.delete
        for kind, _, item in self.accepted:
            if kind == "desc" and item.sta == station and item.cookie not in self.outcome:
                self.after_drain.add(item.cookie)
        if self.desc_hold is not None and self.desc_hold.sta == station:
            self.after_drain.add(self.desc_hold.cookie)
        self.stats["drained"] += 1

    # ========================================================================
    # Stimulus helpers
    # ========================================================================

    def new_desc(self, sta, tid, cls=CLASS_DATA, length=None):
        desc = Desc(self.cookie, sta, tid, cls,
                    length if length is not None else self.rng.randrange(1, MPDU_LEN_MAX + 1),
                    self.rng.randrange(1 << 36))
        self.cookie += 1
        return desc

    def send(self, desc):
        self.desc_queue.append(desc)

    async def drain(self, limit=4000):
        for _ in range(limit):
            if (not self.desc_queue and self.desc_hold is None and self.occ_hold is None
                    and not self.accepted and not self.cnt_expected):
                break
            await self.run(1)
        else:
            raise AssertionError(f"did not drain, {len(self.accepted)} operations open")
        await self.run(8)
        assert not self.cnt_seen and not self.cnt_expected, \
            f"counter events unmatched: {list(self.cnt_seen)} {list(self.cnt_expected)}"
        assert not self.outcome, "records for descriptors never accepted"



# ============================================================================
# Tests
# ============================================================================


# Simulated-time watchdog of every test, four times its longest run
WATCHDOG_US = 400


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def validation(dut):
    """Every refusal reason, and valid descriptors of each class."""
    bench = Bench(dut, seed=3)
    sweep = await bench.reset(enable=[0, 5, 99, 100, 1023])
    dut._log.info("reset sweep took %d cycles", sweep)
    bench.num_sta = 100
    for desc in [
        bench.new_desc(0, 0, CLASS_DATA, 1),
        bench.new_desc(5, 7, CLASS_MGMT, MPDU_LEN_MAX),
        bench.new_desc(99, 3, CLASS_EAPOL, 64),
        bench.new_desc(100, 1, CLASS_DATA, 64),         # not below NUM_STA
        bench.new_desc(1023, 1, CLASS_MGMT, 64),
        bench.new_desc(7, 2, CLASS_DATA, 64),           # not enabled
        bench.new_desc(0, 4, CLASS_RSVD, 64),
        bench.new_desc(0, 5, CLASS_DATA, 0),
        bench.new_desc(0, 6, CLASS_DATA, MPDU_LEN_MAX + 1),
        bench.new_desc(0, 6, CLASS_DATA, (1 << 14) - 1),
    ]:
        bench.send(desc)
        await bench.run(2)
    await bench.drain()
    assert bench.stats["invalid"] == 7 and bench.stats["admitted"] == 3, dict(bench.stats)
    assert bench.invalid_pulses == 7

    # Reserved bits are ignored
    desc = bench.new_desc(5, 0)
    desc.noise = True
    bench.send(desc)
    await bench.drain()
    assert bench.stats["admitted"] == 4


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def threshold(dut):
    """The occupancy at which data starts to drop, for each AC, alpha and headroom."""
    bench = Bench(dut, seed=5)
    await bench.reset(enable=[3])
    bench.consume = 0.0
    cases = [(100, 64, [0, 1, -1, -8]), (70, 64, [0, 3, -8, 1]), (64, 64, [0, 0, 0, 0]),
             (5, 0, [-2, -8, 0, 1]), (200, 150, [-3, -2, 0, 1]), (16384, 16383, [7, 6, -7, 5])]
    for free, headroom, alphas in cases:
        bench.free, bench.headroom, bench.alphas = free, headroom, alphas
        for tid in range(8):
            queue = (3 << 3) | tid
            alpha = alphas[tid_to_ac(tid)]
            limit = 4 * max(free - headroom, 0)
            limit = limit << alpha if alpha >= 0 else limit >> -alpha

            # Stream most of the way, then one descriptor at a time so that F is exact
            for _ in range(max(limit - 24, 0)):
                bench.send(bench.new_desc(3, tid, CLASS_DATA, 100))
            await bench.drain(limit=limit * 4 + 100)
            bench.stats["dropped"] = 0
            while not bench.stats["dropped"]:
                bench.send(bench.new_desc(3, tid, CLASS_DATA, 100))
                await bench.drain()
                assert bench.count[queue] <= limit
            assert bench.count[queue] == limit, f"queue {queue}: {bench.count[queue]} != {limit}"

            # Back to empty
            if bench.count[queue]:
                bench.occ_hold = (queue, bench.count[queue])
                bench.decrement_owed[queue] += bench.count[queue]
                await bench.drain()
            assert bench.count[queue] == 0
    dut._log.info("threshold cases checked: %d, near the threshold while streaming: %d",
                  len(cases) * 8, bench.stats["near_threshold"])


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def lossless_class(dut):
    """Management and EAPOL use the headroom, wait for a block and are never dropped."""
    bench = Bench(dut, seed=7)
    await bench.reset(enable=[1, 2])
    bench.consume = 0.0
    bench.headroom = 10
    bench.free = 10
    for index in range(30):
        cls = [CLASS_DATA, CLASS_MGMT, CLASS_EAPOL][index % 3]
        bench.send(bench.new_desc(1 + index % 2, index % 8, cls, 200))
    await bench.drain()
    assert bench.stats["dropped"] == 10 and bench.stats["admitted"] == 20, dict(bench.stats)

    # No free block: the port waits
    bench.consume = 1.0
    bench.free = 0
    bench.send(bench.new_desc(1, 7, CLASS_MGMT, 200))
    await bench.run(30)
    assert bench.desc_hold is not None, "descriptor taken with no free block"
    bench.free = 1
    await bench.run(2)
    assert bench.desc_hold is None
    bench.send(bench.new_desc(1, 6, CLASS_EAPOL, 200))
    await bench.run(3)
    await bench.run(20)
    assert bench.desc_hold is not None, "second descriptor taken for a single block"
    bench.free = 5
    await bench.drain()
    assert bench.stats["dropped"] == 10 and bench.stats["admitted"] == 22

    # Back-to-back data for the last block above the headroom: the second
    # descriptor sees the first, decided one cycle earlier
    bench.consume = 0.0
    bench.headroom = 10
    bench.alphas = [7, 7, 7, 7]
    bench.free = 11
    await bench.run(10)
    for tid in (2, 3, 4, 5):
        bench.send(bench.new_desc(2, tid, CLASS_DATA, 300))
    await bench.drain()
    assert bench.stats["admitted"] == 23 and bench.stats["dropped"] == 13, dict(bench.stats)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_traffic(dut):
    """Mixed traffic with backpressure, decrements and a moving free count."""
    bench = Bench(dut, seed=11)
    stations = list(range(0, 40))
    await bench.reset(enable=stations[:36])
    bench.headroom = 32
    bench.alphas = [-1, 0, 1, -3]
    bench.free = 300
    rng = bench.rng

    target = 300

    async def phase(cycles, load, ready, occ_rate):
        bench.ready_prob = ready
        for _ in range(cycles):
            if len(bench.desc_queue) < 2 and rng.random() < load:
                cls = rng.choice([CLASS_DATA] * 8 + [CLASS_MGMT, CLASS_EAPOL, CLASS_RSVD])
                length = rng.choice([rng.randrange(1, 1600)] * 10 + [0, MPDU_LEN_MAX])
                bench.send(bench.new_desc(rng.choice(stations), rng.randrange(8), cls, length))
            if bench.occ_hold is None and rng.random() < occ_rate:
                queue = rng.choice(list(bench.count) or [0])
                avail = bench.count[queue] - bench.decrement_owed[queue]
                if avail > 0:
                    amount = rng.randrange(1, avail + 1)
                    bench.decrement_owed[queue] += amount
                    bench.occ_hold = (queue, amount)
            if rng.random() < 0.3 and bench.free < target:
                bench.free += rng.randrange(1, 4)
            if rng.random() < 0.01:
                bench.now_tu = (bench.now_tu + 1) & 0xFFFF
            await bench.run(1)

    # Full rate with no backpressure
    start, taken = bench.now, bench.stats["accepted"]
    bench.free = N_BLOCK
    bench.consume = 0.0
    await phase(2000, 1.0, {"enq": 1.0, "rel": 1.0, "cnt": 1.0}, 0.0)
    bench.consume = 1.0
    rate = (bench.stats["accepted"] - taken) / (bench.now - start)
    dut._log.info("descriptors per cycle, no backpressure: %.3f", rate)
    assert rate > 0.95
    await bench.drain()

    bench.free = 300
    await phase(3000, 0.8, {"enq": 0.6, "rel": 0.5, "cnt": 0.7}, 0.1)
    target = 40
    await phase(3000, 0.8, {"enq": 0.8, "rel": 0.8, "cnt": 0.8}, 0.2)
    target = 300
    await phase(4000, 0.8, {"enq": 0.6, "rel": 0.5, "cnt": 0.7}, 0.1)
    await phase(3000, 0.9, {"enq": 0.2, "rel": 0.9, "cnt": 0.3}, 0.3)
    await phase(3000, 0.5, {"enq": 1.0, "rel": 1.0, "cnt": 1.0}, 0.05)
    await bench.drain()
    dut._log.info("outcomes: %s", dict(bench.stats))
    assert bench.stats["dropped"] > 100 and bench.stats["admitted"] > 1000


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def delete_drain(dut):
    """Delete under traffic: refusal after the delete, drain after the last admit leaves."""
    bench = Bench(dut, seed=13)
    await bench.reset(enable=[8, 9])
    rng = bench.rng
    for round_index in range(24):
        bench.ready_prob = {"enq": rng.choice([0.0, 0.1, 0.5, 0.9, 1.0]), "rel": 1.0, "cnt": 1.0}
        for _ in range(rng.randrange(5, 30)):
            if len(bench.desc_queue) < 2:
                bench.send(bench.new_desc(rng.choice([8, 8, 9]), rng.randrange(8),
                                          rng.choice([CLASS_DATA, CLASS_MGMT]), 100))
            await bench.run(1)
        bench.delete = (8, bench.now)
        bench.dut.i_del_valid.value = 1
        bench.dut.i_del_sta.value = 8
        drained = bench.stats["drained"]
        for cycle in range(400):
            if len(bench.desc_queue) < 2:
                bench.send(bench.new_desc(rng.choice([8, 9]), rng.randrange(8), CLASS_DATA, 100))
            if cycle == 30:
                bench.ready_prob["enq"] = 1.0
            await bench.run(1)
            if bench.stats["drained"] > drained:
                break
        else:
            raise AssertionError("no drain pulse")
        assert bench.stats["drained"] == drained + 1
        await bench.drain()
        bench.delete = None
        bench.after_drain.clear()
        await bench.enable([8])
    dut._log.info("outcomes: %s", dict(bench.stats))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_mid_traffic(dut):
    """Reset under traffic, then an access in the first cycle after the sweep."""
    bench = Bench(dut, seed=17)
    rng = bench.rng
    for _ in range(2):
        await bench.reset(enable=[4])
        bench.ready_prob = {"enq": 0.5, "rel": 0.5, "cnt": 0.5}
        for _ in range(rng.randrange(10, 50)):
            if len(bench.desc_queue) < 2:
                bench.send(bench.new_desc(4, rng.randrange(8), CLASS_DATA, 100))
            if bench.occ_hold is None and bench.count[4 << 3] > bench.decrement_owed[4 << 3]:
                bench.decrement_owed[4 << 3] += 1
                bench.occ_hold = (4 << 3, 1)
            await bench.run(1)
        bench.dut.i_rst_n.value = 0
        await bench.cycle()
        assert not bench.dut.o_enq_valid.value and not bench.dut.o_rel_valid.value
        assert not bench.dut.o_cnt_valid.value and not bench.dut.o_tready.value
        assert not bench.dut.o_occ_ready.value

    # The first cycle with init_done takes a descriptor, and the sweep has
    # left every occupancy at zero.
    await bench.reset(enable=[4])
    bench.stats.clear()
    bench.send(bench.new_desc(4, 0, CLASS_DATA, 100))
    bench.drive()
    await ReadOnly()
    assert bench.dut.o_tready.value, "descriptor refused in the first cycle after init"
    await FallingEdge(bench.dut.i_clk)
    bench.accepted.append(("desc", bench.now, bench.desc_hold))
    bench.now += 1
    bench.desc_hold = None
    await bench.drain()
    assert bench.stats["admitted"] == 1 and bench.count[4 << 3] == 1
    bench.headroom = 0
    bench.free = 1
    bench.alphas = [-2, -2, -2, -2]
    bench.consume = 0.0
    # One at a time, because data is not held for a block and a descriptor
    # streamed behind another would see the single block taken and drop
    for tid in range(1, 8):
        bench.send(bench.new_desc(4, tid, CLASS_DATA, 100))
        await bench.drain()
    assert bench.stats["admitted"] == 8
