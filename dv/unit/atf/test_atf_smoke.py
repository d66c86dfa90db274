# ============================================================================
# test_atf_smoke.py  Bring-up checks of the airtime scheduler
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

N_RADIO, N_AC, N_CAND = 3, 4, 2
STA_W, TID_W, DEF_W = 10, 3, 32
AIR_FRAC = 8
CAND_W = STA_W + TID_W + DEF_W
AC_CFG_W = 18 + 16 + 15 + 4 + 4
INIT_LIMIT = 12_288
CYCLE_US = 4          # clock cycles per microsecond of the time base


def ring_scope(dut, radio, ac):
    """Ring of one radio and AC, its generate scopes looked up by name."""
    return dut._id(f"g_radio[{radio}]", extended=False)._id(f"g_ac[{ac}]", extended=False).u_ring


def pack(fields):
    """Fields MSB first as (value, width)."""
    word = 0
    for value, width in fields:
        word = (word << width) | (value & ((1 << width) - 1))
    return word


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def ac_cfg_word(quantum, txop, lifetime):
    word = 0
    for ac in range(N_AC):
        word |= pack([(txop, 18), (quantum, 16), (lifetime[ac], 15), (7, 4), (0, 4)]) << (ac * AC_CFG_W)
    return word


def sta_wr_word(sta, enable=1, radios=1, sleep=0, weight=1, start=0, duration=0, interval=0):
    return pack([(sta, STA_W), (enable, 1), (radios, 3), (sleep, 1), (weight, 4), (0, 24), (0, 11),
                 (0, 16), (start, 32), (duration, 32), (interval, 32)])


def qevt_word(sta, tid, backlog, ts=0, lossless=0):
    return pack([((sta << TID_W) | tid, STA_W + TID_W), (backlog, 1), (ts, 16), (lossless, 1)])


def upd_word(radio, ac, sta, delta):
    return pack([(radio, 2), (ac, 2), (sta, STA_W), (delta, DEF_W)])


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.now = 0
        self.cycle = 0
        self.tim = {}
        self.posts = []
        self.quantum, self.txop = 1000, 4000
        self.lifetime = [0, 0, 2, 0]
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start(start_high=False))
        cocotb.start_soon(self.time_base())
        cocotb.start_soon(self.watch())

    async def time_base(self):
        while True:
            await RisingEdge(self.dut.i_clk)
            self.cycle += 1
            if self.cycle % CYCLE_US == 0:
                self.now = (self.now + 1) & 0xFFFFFFFF
            self.dut.i_now_us.value = self.now

    async def watch(self):
        while True:
            await RisingEdge(self.dut.i_clk)
            await ReadOnly()
            if int(self.dut.o_tim_valid.value):
                word = int(self.dut.o_tim.value)
                self.tim[(word >> 11, (word >> 1) & 0x3FF)] = word & 1
            if int(self.dut.o_post_valid.value):
                self.posts.append(int(self.dut.o_post_queue.value))

    async def reset(self):
        dut = self.dut
        for name in ("i_sta_wr_valid", "i_del_valid", "i_qevt_valid", "i_busy_valid", "i_pend_valid",
                     "i_take_valid", "i_close_valid", "i_corr_valid", "i_take_ac", "i_take_slot",
                     "i_sta_wr", "i_del_sta", "i_qevt", "i_busy_queue", "i_busy", "i_pend_sta",
                     "i_close", "i_corr"):
            getattr(dut, name).value = 0
        dut.i_now_us.value = 0
        dut.i_num_sta.value = 64
        dut.i_ac_cfg.value = ac_cfg_word(self.quantum, self.txop, self.lifetime)
        dut.i_rst_n.value = 0
        await ClockCycles(dut.i_clk, 4)
        dut.i_rst_n.value = 1
        for count in range(INIT_LIMIT + 10):
            await RisingEdge(dut.i_clk)
            if int(dut.o_init_done.value):
                return count
        raise AssertionError("init sweep did not end")

    async def pulse(self, valid, data=None, value=None):
        dut = self.dut
        await RisingEdge(dut.i_clk)
        if data is not None:
            getattr(dut, data).value = value
        getattr(dut, valid).value = 1
        await RisingEdge(dut.i_clk)
        getattr(dut, valid).value = 0

    async def commit(self, sta, **cfg):
        await self.pulse("i_sta_wr_valid", "i_sta_wr", sta_wr_word(sta, **cfg))

    async def qevt(self, sta, tid, backlog, ts=0, lossless=0):
        await self.pulse("i_qevt_valid", "i_qevt", qevt_word(sta, tid, backlog, ts, lossless))

    async def handshake(self, valid, ready, data, value):
        # Ready is sampled mid-cycle, ahead of the edge that transfers
        dut = self.dut
        await FallingEdge(dut.i_clk)
        getattr(dut, data).value = value
        getattr(dut, valid).value = 1
        while not int(getattr(dut, ready).value):
            await FallingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        getattr(dut, valid).value = 0

    def cand(self, radio, ac, slot):
        index = (radio * N_AC + ac) * N_CAND + slot
        valid = (int(self.dut.o_cand_valid.value) >> index) & 1
        word = (int(self.dut.o_cand.value) >> (index * CAND_W)) & ((1 << CAND_W) - 1)
        sta, tid = word >> (TID_W + DEF_W), (word >> DEF_W) & 7
        return (sta, tid, signed(word & ((1 << DEF_W) - 1), DEF_W)) if valid else None

    async def wait_cand(self, radio, ac, slot, limit=200, sta=None):
        for count in range(limit):
            await RisingEdge(self.dut.i_clk)
            await ReadOnly()
            seen = self.cand(radio, ac, slot)
            if seen is not None and (sta is None or seen[0] == sta):
                return count, seen
        raise AssertionError(f"no candidate on ({radio}, {ac}) slot {slot} in {limit} cycles")

    async def take(self, radio, ac, slot):
        dut = self.dut
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            seen = self.cand(radio, ac, slot)
            if seen is not None:
                break
        self.last_taken = seen[0]
        self.last_deficit = seen[2]
        await RisingEdge(dut.i_clk)
        dut.i_take_valid.value = 1 << radio
        dut.i_take_ac.value = ac << (2 * radio)
        dut.i_take_slot.value = slot << radio
        await RisingEdge(dut.i_clk)
        dut.i_take_valid.value = 0

    def credit(self, weight):
        return weight * self.quantum << AIR_FRAC


@cocotb.test()
async def smoke(dut):
    bench = Bench(dut)
    init = await bench.reset()
    assert init <= INIT_LIMIT, f"init took {init} cycles"
    dut._log.info("init sweep %d cycles", init)

    # Two stations on best effort, one of them on two radios
    await bench.commit(5, radios=0b011, weight=2)
    await bench.commit(7, radios=0b001, weight=1)
    await bench.qevt(5, 0, 1)
    settle, seen = await bench.wait_cand(0, 1, 0)
    assert seen == (5, 0, bench.credit(2)), seen
    dut._log.info("first candidate %d cycles after its queue event", settle)
    _, seen = await bench.wait_cand(1, 1, 0)
    assert seen == (5, 0, bench.credit(2)), seen
    await bench.qevt(7, 3, 1)
    _, seen = await bench.wait_cand(0, 1, 1)
    assert seen == (7, 3, bench.credit(1)), seen
    assert (int(dut.o_ring_live.value) >> 1) & 1

    # Take and close: station 5 overdraws and goes to the next round
    await bench.take(0, 1, 0)
    _, seen = await bench.wait_cand(0, 1, 0, sta=7)
    assert seen == (7, 3, bench.credit(1)), seen
    await bench.handshake("i_close_valid", "o_close_ready", "i_close", upd_word(0, 1, 5, -600000))

    # Station 7 spends its credit, and the lists swap once it is placed
    await bench.take(0, 1, 0)
    await bench.handshake("i_close_valid", "o_close_ready", "i_close",
                          upd_word(0, 1, 7, -bench.credit(1)))
    _, seen = await bench.wait_cand(0, 1, 0, sta=5)
    assert seen == (5, 0, bench.credit(2) - 600000 + bench.credit(2)), seen
    _, seen = await bench.wait_cand(0, 1, 1, sta=7)
    assert seen == (7, 3, bench.credit(1)), seen

    # Correction changes the presented deficit only
    await bench.handshake("i_corr_valid", "o_corr_ready", "i_corr", upd_word(0, 1, 5, 1000))
    for _ in range(40):
        await RisingEdge(dut.i_clk)
    await ReadOnly()
    seen = bench.cand(0, 1, 0)
    assert seen == (5, 0, 2 * bench.credit(2) - 600000 + 1000), seen

    # Backlog gone: both rings of station 5 drop it
    await bench.qevt(5, 0, 0)
    for _ in range(40):
        await RisingEdge(dut.i_clk)
    await ReadOnly()
    assert bench.cand(0, 1, 0)[0] == 7, bench.cand(0, 1, 0)
    assert not (int(dut.o_ring_live.value) >> (1 * N_AC + 1)) & 1

    # Sleeping station with a frame: TIM set on its radios
    await bench.commit(9, radios=0b101, sleep=1)
    await bench.qevt(9, 6, 1)
    for _ in range(60):
        await RisingEdge(dut.i_clk)
    assert bench.tim.get((0, 9)) == 1 and bench.tim.get((2, 9)) == 1, bench.tim
    assert (1, 9) not in bench.tim, bench.tim

    # Expired video head, lifetime 2 time units: posted and never presented
    await bench.commit(11, radios=0b001)
    tu = (bench.now >> 10) & 0xFFFF
    await bench.qevt(11, 4, 1, ts=(tu - 5) & 0xFFFF)
    for _ in range(60):
        await RisingEdge(dut.i_clk)
    assert (11 << TID_W | 4) in bench.posts, bench.posts
    assert bench.cand(0, 2, 0) is None

    # A presented head that ages past the lead is withdrawn
    tu = (bench.now >> 10) & 0xFFFF
    await bench.qevt(11, 5, 1, ts=tu)
    _, seen = await bench.wait_cand(0, 2, 0)
    assert seen[:2] == (11, 5), seen
    withdrawn = None
    for count in range(20_000):
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        if bench.cand(0, 2, 0) is None:
            withdrawn = bench.now
            break
    assert withdrawn is not None, "withheld head still presented"
    dut._log.info("withdrawn at %d us, head stamp %d TU", withdrawn, tu)
    assert ((withdrawn + 64) >> 10) - tu == 3, (withdrawn, tu)


# ============================================================================
# Random traffic with settled checks
# ============================================================================


class Station:
    def __init__(self):
        self.enable = 0
        self.radios = 0
        self.sleep = 0
        self.weight = 1
        self.start = 0
        self.duration = 0
        self.interval = 0
        self.backlog = [0] * 8
        self.busy = [0] * 8
        self.ts = [0] * 8
        self.lossless = [0] * 8


AC_TIDS = [(1, 2), (0, 3), (4, 5), (6, 7)]
ROUND_STATE_SHIFT = 20 + 1 + 32


def servable(sta, radio, ac, now, lifetime):
    if not (sta.enable and not sta.sleep and (sta.radios >> radio) & 1):
        return False
    if sta.duration:
        start = sta.start
        since = (now - start) & 0xFFFFFFFF
        if since < 1 << 31 and since >= sta.duration and sta.interval:
            start = (start + ((since - sta.duration) // sta.interval + 1) * sta.interval) & 0xFFFFFFFF
        lead = (now + 64 - start) & 0xFFFFFFFF
        if lead >= sta.duration or ((now - start) & 0xFFFFFFFF) >= 1 << 31:
            return False
    tu_lead = ((now + 64) >> 10) & 0xFFFF
    for tid in AC_TIDS[ac]:
        withheld = not sta.lossless[tid] and lifetime[ac] and \
            ((tu_lead - sta.ts[tid]) & 0xFFFF) > lifetime[ac]
        if sta.backlog[tid] and not sta.busy[tid] and not withheld:
            return True
    return False


async def random_traffic(dut, seed, hold):
    rng = random.Random(seed)
    bench = Bench(dut)
    bench.lifetime = [0, 0, 3, 0]
    count = 24
    await bench.reset()
    dut.i_num_sta.value = count
    stations = [Station() for _ in range(count)]
    held = [None] * N_RADIO         # (ac, sta, release cycle) per lane
    closes = []                     # (radio, ac, sta) waiting for the close port
    rings = [[f"g_radio[{r}].g_ac[{a}].u_ring" for a in range(N_AC)] for r in range(N_RADIO)]
    frozen = False

    async def hold_time():
        # The time base stops during the settled checks
        while True:
            await RisingEdge(dut.i_clk)
            if frozen:
                bench.cycle -= 1

    cocotb.start_soon(hold_time())

    async def close_sender():
        active, going = False, False
        while True:
            await FallingEdge(dut.i_clk)
            if going:
                active = False
                dut.i_close_valid.value = 0
            if not active and closes:
                r, a, s = closes.pop(0)
                delta = -rng.randrange(0, 300000) if rng.random() < 0.8 and not frozen else 0
                dut.i_close.value = upd_word(r, a, s, delta)
                dut.i_close_valid.value = 1
                active = True
            going = active and int(dut.o_close_ready.value)

    cocotb.start_soon(close_sender())

    async def corr_sender():
        while True:
            await ClockCycles(dut.i_clk, rng.randrange(5, 60))
            if not frozen:
                r, a, s = rng.randrange(N_RADIO), rng.randrange(N_AC), rng.randrange(count)
                await bench.handshake("i_corr_valid", "o_corr_ready", "i_corr",
                                      upd_word(r, a, s, rng.randrange(-400000, 400000)))

    cocotb.start_soon(corr_sender())

    # Counts of the internal paths the traffic reached
    reached = {"take": 0, "dead": 0, "swap": 0, "load": 0}

    async def census():
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            reached["take"] += bin(int(dut.i_take_valid.value)).count("1")
            reached["dead"] += bin(int(dut.dead_done.value)).count("1")
            reached["load"] += bin(int(dut.load_issue.value)).count("1")
            for r in range(N_RADIO):
                for a in range(N_AC):
                    reached["swap"] += int(ring_scope(dut, r, a).swap.value)

    cocotb.start_soon(census())

    def ring_count(radio, ac):
        ring = dut
        for part in rings[radio][ac].split("."):
            name, _, index = part.partition("[")
            ring = getattr(ring, name)
            if index:
                ring = ring[int(index[:-1])]
        counts = ring.count_r.value
        width = len(counts) // 2
        value = int(counts)
        return (value & ((1 << width) - 1)) + (value >> width)

    for phase in range(8):
        frozen = False
        for cycle in range(3000):
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            cands = {}
            for r in range(N_RADIO):
                for a in range(N_AC):
                    for slot in range(N_CAND):
                        seen = bench.cand(r, a, slot)
                        if seen:
                            cands[(r, a, slot)] = seen
            # Drive the next cycle's inputs after the edge
            await FallingEdge(dut.i_clk)
            dut.i_sta_wr_valid.value = 0
            dut.i_qevt_valid.value = 0
            dut.i_busy_valid.value = 0
            dut.i_pend_valid.value = 0
            dut.i_take_valid.value = 0
            tu = (bench.now >> 10) & 0xFFFF
            roll = rng.random()
            sta_index = rng.randrange(count)
            sta = stations[sta_index]
            if roll < 0.01:
                sta.enable = int(rng.random() < 0.9)
                sta.radios = rng.randrange(8)
                sta.sleep = int(rng.random() < 0.15)
                sta.weight = rng.randrange(1, 5)
                if rng.random() < 0.2:
                    sta.duration, sta.interval = 300, 700
                    sta.start = (bench.now - rng.randrange(2000)) & 0xFFFFFFFF
                else:
                    sta.duration = sta.interval = 0
                dut.i_sta_wr.value = sta_wr_word(sta_index, sta.enable, sta.radios, sta.sleep, sta.weight,
                                                 sta.start, sta.duration, sta.interval)
                dut.i_sta_wr_valid.value = 1
            elif roll < 0.2:
                tid = rng.randrange(8)
                sta.backlog[tid] = int(rng.random() < 0.7)
                sta.ts[tid] = (tu - rng.randrange(3)) & 0xFFFF
                sta.lossless[tid] = int(rng.random() < 0.2)
                dut.i_qevt.value = qevt_word(sta_index, tid, sta.backlog[tid], sta.ts[tid], sta.lossless[tid])
                dut.i_qevt_valid.value = 1
            elif roll < 0.25:
                tid = rng.randrange(8)
                sta.busy[tid] = int(rng.random() < 0.3)
                dut.i_busy_queue.value = (sta_index << TID_W) | tid
                dut.i_busy.value = sta.busy[tid]
                dut.i_busy_valid.value = 1
            elif roll < 0.27:
                dut.i_pend_sta.value = sta_index
                dut.i_pend_valid.value = 1
            # Lanes
            take_valid, take_ac, take_slot = 0, 0, 0
            for r in range(N_RADIO):
                if held[r] is None and rng.random() < 0.4:
                    options = [key for key in cands if key[0] == r]
                    if options:
                        _, a, slot = rng.choice(options)
                        held[r] = (a, cands[(r, a, slot)][0], bench.cycle + rng.randrange(*hold))
                        take_valid |= 1 << r
                        take_ac |= a << (2 * r)
                        take_slot |= slot << r
                elif held[r] is not None and bench.cycle >= held[r][2]:
                    closes.append((r, held[r][0], held[r][1]))
                    held[r] = None
            dut.i_take_valid.value = take_valid
            dut.i_take_ac.value = take_ac
            dut.i_take_slot.value = take_slot

        # Settle with the time base held and every taken station closed
        frozen = True
        for r in range(N_RADIO):
            if held[r] is not None:
                closes.append((r, held[r][0], held[r][1]))
                held[r] = None
        await FallingEdge(dut.i_clk)
        dut.i_take_valid.value = 0
        dut.i_sta_wr_valid.value = 0
        dut.i_qevt_valid.value = 0
        dut.i_busy_valid.value = 0
        dut.i_pend_valid.value = 0
        for _ in range(2000):
            if not closes and not int(dut.i_close_valid.value):
                break
            await RisingEdge(dut.i_clk)
        assert not closes and not int(dut.i_close_valid.value), f"phase {phase}: close port stuck"
        await ClockCycles(dut.i_clk, 4 * count + 400)
        await ReadOnly()
        now = bench.now
        for r in range(N_RADIO):
            for a in range(N_AC):
                expect = sum(servable(stations[s], r, a, now, bench.lifetime) for s in range(count))
                seen = ring_count(r, a)
                if seen != expect:
                    ring = ring_scope(dut, r, a)
                    cur = int(ring.cur_r.value)
                    heads = int(ring.head_r.value)
                    counts = int(ring.count_r.value)
                    for bank in (0, 1):
                        node = (heads >> (bank * STA_W)) & 0x3FF
                        n = (counts >> (bank * (STA_W + 1))) & 0x7FF
                        chain = []
                        for _ in range(n):
                            chain.append(node)
                            node = int(ring.u_next.g_flops.mem[node].value)
                        dut._log.info("ring (%d, %d) bank %d%s: %s", r, a, bank,
                                      " current" if bank == cur else "", chain)
                    for index in range(count):
                        st = stations[index]
                        entry = int(ring.u_entry.g_flops.mem[index].value)
                        dut._log.info("sta %d serv %d entry state %d en %d sl %d radios %d twt %d/%d bl %s busy %s ts %s ll %s",
                                      index, servable(st, r, a, now, bench.lifetime), entry >> (ROUND_STATE_SHIFT),
                                      st.enable, st.sleep, st.radios, st.start, st.duration, st.backlog, st.busy,
                                      st.ts, st.lossless)
                    dut._log.info("now %d", now)
                assert seen == expect, f"phase {phase} ring ({r}, {a}): {seen} linked, {expect} servable"
                live = (int(dut.o_ring_live.value) >> (r * N_AC + a)) & 1
                assert live == (expect > 0)
                for slot in range(N_CAND):
                    cand = bench.cand(r, a, slot)
                    if cand:
                        assert servable(stations[cand[0]], r, a, now, bench.lifetime), (phase, r, a, cand)
                        assert cand[1] in AC_TIDS[a]
                if expect:
                    assert bench.cand(r, a, 0) is not None, f"phase {phase} ring ({r}, {a}) presents nothing"
        dut._log.info("phase %d settled, %d stations linked, reached %s", phase,
                      sum(ring_count(r, a) for r in range(N_RADIO) for a in range(N_AC)), reached)


@cocotb.test()
async def random_settle(dut):
    await random_traffic(dut, 7, (3, 40))


@cocotb.test()
async def random_quick_takes(dut):
    await random_traffic(dut, 11, (1, 6))


@cocotb.test()
async def pending_drain(dut):
    """Every station flagged by three sources at once, then drained."""
    bench = Bench(dut)
    await bench.reset()
    dut.i_num_sta.value = 1024
    third = 342
    await FallingEdge(dut.i_clk)
    start = bench.cycle
    for index in range(third):
        dut.i_pend_valid.value = 1
        dut.i_pend_sta.value = index
        dut.i_busy_valid.value = 1
        dut.i_busy_queue.value = (index + third) << TID_W
        dut.i_busy.value = 0
        dut.i_qevt_valid.value = int(index + 2 * third < 1024)
        dut.i_qevt.value = qevt_word((index + 2 * third) % 1024, 0, 0)
        await FallingEdge(dut.i_clk)
    dut.i_pend_valid.value = 0
    dut.i_busy_valid.value = 0
    dut.i_qevt_valid.value = 0
    for _ in range(20_000):
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        if int(dut.u_pend.flags_r.value) == 0 and not int(dut.u_pend.cand_valid_r.value):
            break
    drained = bench.cycle - start
    dut._log.info("1024 stations flagged in %d cycles, all popped %d cycles after the first", third,
                  drained)
    assert drained <= 4 * 1024 + 64, drained


@cocotb.test()
async def weighted_rounds(dut):
    """Four backlogged stations of weights 1 to 4, each batch charged alike.

    Batches are spaced so that a closed station is placed again before the
    next take. Takes faster than that empty the current list while stations
    are out, and every early swap credits them once more.
    """
    bench = Bench(dut)
    await bench.reset()
    charge = bench.quantum // 2 << AIR_FRAC
    for sta, weight in ((2, 1), (3, 2), (4, 3), (5, 4)):
        await bench.commit(sta, radios=0b001, weight=weight)
        await bench.qevt(sta, 0, 1)
    served = {sta: 0 for sta in (2, 3, 4, 5)}
    trace = []
    for _ in range(400):
        await bench.take(0, 1, 0)
        sta = bench.last_taken
        served[sta] += 1
        trace.append((sta, bench.last_deficit // 1000))
        await bench.handshake("i_close_valid", "o_close_ready", "i_close", upd_word(0, 1, sta, -charge))
        # A batch lasts far longer than the station takes to return
        await ClockCycles(dut.i_clk, 40)
    dut._log.info("batches per station, weights 1 to 4: %s", served)
    dut._log.info("first takes (station, deficit / 1000): %s", trace[:60])
    unit = sum(served.values()) / 10
    for sta, weight in ((2, 1), (3, 2), (4, 3), (5, 4)):
        assert abs(served[sta] - weight * unit) <= 2 * weight + 2, served


@cocotb.test()
async def twt_period(dut):
    """A station with a service period is linked only inside it, less the lead."""
    bench = Bench(dut)
    await bench.reset()
    start = bench.now + 100
    await bench.commit(3, radios=0b010, start=start, duration=300, interval=1000)
    await bench.qevt(3, 6, 1)
    edges = []
    present = False
    for _ in range(CYCLE_US * 2600):
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        seen = bench.cand(1, 3, 0) is not None
        if seen != present:
            edges.append((bench.now, seen))
            present = seen
    dut._log.info("TWT edges (us, presented): %s", edges)
    expect = []
    for period in range(3):
        begin = start + period * 1000
        expect += [(begin, True), (begin + 300 - 64, False)]
    assert len(edges) == len(expect), edges
    # A start is found by the next sweep visit, 64 stations or 16 us apart.
    # An end is found ahead by the lead-time check.
    for (seen_us, seen_on), (want_us, want_on) in zip(edges, expect):
        slack = 20 if want_on else 2
        assert seen_on == want_on and want_us <= seen_us <= want_us + slack, (edges, expect)


@cocotb.test()
async def single_station_rounds(dut):
    """A lone station spends its credit every batch, so every close ends a round."""
    bench = Bench(dut)
    await bench.reset()
    await bench.commit(20, radios=0b100)
    await bench.qevt(20, 1, 1)
    await bench.wait_cand(2, 0, 0)
    gaps = []
    for _ in range(4):
        await bench.take(2, 0, 0)
        await bench.handshake("i_close_valid", "o_close_ready", "i_close",
                              upd_word(2, 0, 20, -bench.credit(1)))
        gap, seen = await bench.wait_cand(2, 0, 0)
        assert seen == (20, 1, bench.credit(1)), seen
        gaps.append(gap)
    dut._log.info("cycles from close to the next presentation: %s", gaps)
    assert max(gaps) <= 24, gaps
