# ============================================================================
# test_top_defects.py  Directed cases of five defects of the 1.0 RTL
# ============================================================================
#
# Each group fails on the 1.0 RTL and passes once the RTL follows the
# specification. Expected values come from the specification and the model.

from collections import Counter

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from model.aud_model import RETURNED
from model.records import BE, DATA, EAPOL, MGMT, N_BLOCK, N_RADIO, REASON_NAME, STATUS_NAME
from tb import regs
from tb.completions import CompletionTimes
from tb.env import start_env
from tb.service import (TU_US, Feeder, announce, lose_one_each, now_us, reason, station,
                        statuses, wait_until_us)

# One testlist entry per group selects its tests with +defect=<group>
SELECTED = cocotb.plusargs.get("defect")


def defect_test(group):
    return cocotb.test(skip=SELECTED not in (None, group))


async def drain_all(env, limit=400000, code=20000, stations=()):
    """Let every frame leave at a fast rate, then the quiescent checks of the model."""
    for sta in stations:
        for radio in range(N_RADIO):
            await env.set_rate(radio, sta, code)
    await env.rate_source.wait()
    await env.cycles(80)
    await env.start_radios(acs=(0, 1, 2, 3), txop=(60000, 60000), loss=0.0, ssn_shift=0.0,
                           delay=(10, 40))
    await env.drain(limit=limit)
    await env.check_quiescent()


# ============================================================================
# 1. Lossless head frame older than LIFETIME
# ============================================================================

LOSSLESS_TXOP     = 900     # 1/16 us: B1 = floor((900 - 640) x 24 / 512) = 12 bytes
LOSSLESS_LENGTH   = 3000
LOSSLESS_GAP      = 150     # cycles from one batch to the next request, beyond the settle bound
LOSSLESS_NUM_STA  = 4


async def lossless_head(dut, name, tick_div, head_cls, followers, requests):
    """A lossless head frame older than LIFETIME must not make its station unservable.

    Section 5.3: management and EAPOL frames never expire, and the aging sweep
    opens a queue only when it holds something to release or mark. Section
    7.4 allows NO_STATION only when no station was servable. The only station
    is servable, and its head frame cannot fit B1, so every request must get
    TXOP_SHORT.
    """
    env = await start_env(dut, watchdog_cycles=4000000, enable=False)
    settle = 4 * LOSSLESS_NUM_STA + 64
    announce(env, name, [
        f"NUM_STA {LOSSLESS_NUM_STA} (settle bound {settle} cycles), TICK_DIV {tick_div},"
        f" LIFETIME 1 on AC 1",
        f"station 1 on radio 0, rate code 24: B1 = floor(({LOSSLESS_TXOP} - 640) x 24 / 512)"
        f" = 12 bytes, so a {LOSSLESS_LENGTH}-byte head frame gets TXOP_SHORT",
        f"{requests} requests, each {LOSSLESS_GAP} cycles after the previous batch"])
    await env.set_num_sta(LOSSLESS_NUM_STA)
    if tick_div != 480:
        await env.set_tick_div(tick_div)
    await env.configure_ac(BE, lifetime=1)
    await env.enable(True)
    await env.configure_station(1, station(radios=0b001, weight=1, max_mpdus=64))
    await env.set_rate(0, 1, 24)
    await env.rate_source.wait()
    await env.cycles(80)
    head = env.send(1, 0, LOSSLESS_LENGTH, head_cls)
    data = [env.send(1, 0, 100) for _ in range(followers)]
    await env.ingress_idle()

    # Wait until the head is older than LIFETIME: now_tu - ts >= 2
    start = await now_us(env)
    target = (start // TU_US + 2) * TU_US + TU_US // 2
    if tick_div == 1:
        await env.cycles(3600)
    else:
        await wait_until_us(env, target, tick_div)
    now = await now_us(env)
    env.log.info("%s: head sent at NOW_US %d, requests from NOW_US %d", name, start, now)

    radio = env.radios[0]
    answers = []
    for _ in range(requests):
        request_cycle, beats, batch = await radio.request(BE, LOSSLESS_TXOP)
        answers.append((request_cycle, REASON_NAME[reason(beats)] if batch is None
                        else f"batch of {len(batch.frames)}"))
        if batch is not None:
            radio.complete(batch, lost=set())
        await env.cycles(LOSSLESS_GAP)
    seen = Counter(answer for _, answer in answers)
    env.report(f"{name}: answers", [("answers", dict(seen)),
                                    ("head", STATUS_NAME[env.model.frames[head.cookie].status]
                                     if env.model.frames[head.cookie].state == RETURNED
                                     else "held"),
                                    ("followers", dict(statuses(env, data)))])
    assert seen == Counter(TXOP_SHORT=requests), \
        f"{name}: answers {dict(seen)} to {requests} requests, TXOP_SHORT expected for every one"\
        f" (first: {answers[:4]})"
    await drain_all(env, stations=[1])
    assert env.model.frames[head.cookie].status == 0, "head frame not acknowledged"
    if followers:
        assert statuses(env, data) == Counter(EXPIRED=followers), \
            f"overdue data frames {dict(statuses(env, data))}, all EXPIRED expected"


@defect_test("lossless_mgmt")
async def lossless_mgmt_head(dut):
    """A management head frame older than LIFETIME, TICK_DIV 1, 20 requests."""
    await lossless_head(dut, "management head", 1, MGMT, 0, 20)


@defect_test("lossless_eapol")
async def lossless_eapol_head(dut):
    """An EAPOL head frame followed by 40 data frames that are overdue, TICK_DIV 1."""
    await lossless_head(dut, "EAPOL head, 40 overdue data frames", 1, EAPOL, 40, 20)


@defect_test("lossless_tick480")
async def lossless_mgmt_head_tick480(dut):
    """A management head frame older than LIFETIME at the reset TICK_DIV of 480, 10 requests."""
    await lossless_head(dut, "management head, TICK_DIV 480", 480, MGMT, 0, 10)


# ============================================================================
# 2. With no block free, data and invalid descriptors are not held
# ============================================================================

# Section 4.3 returns a data descriptor that fails F > H with DROPPED, and
# section 4.1 returns an invalid one at once; only the lossless class waits
# for a free block. Admission handles one descriptor per cycle and the egress
# is always ready here, so a descriptor offered to a full buffer must be taken
# within a few cycles. The bound of 64 cycles is far above that and far below
# the hold seen on 1.0 (over 50,000 cycles).
STALL_MAX = 64


class StallMonitor:
    """Longest run of cycles with i_ing_tvalid high and o_ing_tready low."""

    def __init__(self, env):
        self.env = env
        self.longest = 0
        self.where = None
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        run, since = 0, None
        while self.running:
            await RisingEdge(dut.clk)
            if int(dut.ing_tvalid.value) and not int(dut.ing_tready.value):
                if run == 0:
                    since = self.env.cycle
                run += 1
                if run > self.longest:
                    self.longest, self.where = run, since
            else:
                run = 0

    def stop(self):
        self.running = False


async def ingress_taken(env, limit, what):
    """Wait until the ingress stream is empty, failing after limit cycles."""
    start = env.cycle
    while not (env.ing.empty() and env.ing.idle()):
        if env.cycle - start > limit:
            raise AssertionError(f"{what}: ingress still holding descriptors {limit} cycles"
                                 f" after they were offered, o_ing_tready"
                                 f" {int(env.dut.ing_tready.value)}")
        await env.cycles(16)
    await env.cycles(4)


@defect_test("full_data")
async def full_buffer_data(dut):
    """Data descriptors keep being taken, and are DROPPED, once the buffer is full.

    HEADROOM 0 and ALPHA 7 on every AC let data fill every block. The egress
    is always ready and no batch is requested, so once F is 0 every data
    descriptor must be returned with DROPPED, taken within STALL_MAX cycles.
    """
    env = await start_env(dut, watchdog_cycles=3000000)
    stations = list(range(64))
    announce(env, "full_data", [
        "HEADROOM 0, ALPHA 7 on every AC, 64 stations, 100-byte data over 512 station-TIDs",
        f"no batch requests, egress always ready, longest ingress stall allowed {STALL_MAX}"])
    await env.set_headroom(0)
    for ac in range(4):
        await env.configure_ac(ac, alpha=7)
    for sta in stations:
        await env.configure_station(sta, station(radios=0b001, max_mpdus=64))
    await env.cycles(80)
    monitor = StallMonitor(env)
    sent = []
    overflow = 4000
    total = 4 * N_BLOCK + overflow
    step = 2048
    while len(sent) < total:
        for _ in range(min(step, total - len(sent))):
            index = len(sent)
            sent.append(env.send(stations[index % 64], index // 64 % 8, 100))
        await ingress_taken(env, 2 * step + 20000,
                            f"{len(sent)} data descriptors offered with HEADROOM 0 (each must be"
                            f" admitted or DROPPED within {STALL_MAX} cycles)")
    await env.cycles(200)
    monitor.stop()
    free = await env.free_blocks()
    tail = sent[-overflow // 2:]
    env.report("data offered to a full buffer", [
        ("descriptors offered", len(sent)),
        ("FREE_BLOCKS after", free),
        ("longest ingress stall", f"{monitor.longest} cycles from cycle {monitor.where}"),
        ("statuses of the last 2,000", dict(statuses(env, tail))),
    ])
    assert monitor.longest <= STALL_MAX, \
        f"o_ing_tready low for {monitor.longest} cycles with a data descriptor offered" \
        f" (from cycle {monitor.where}), at most {STALL_MAX} expected"
    assert statuses(env, tail) == Counter(DROPPED=len(tail)), \
        f"last descriptors {dict(statuses(env, tail))}, all DROPPED expected"
    for sta in stations:
        await env.delete_station(sta)
        await env.wait_delete(sta)
    await env.cycles(400)
    await env.check_quiescent(counters=True, tim=False)


@defect_test("full_invalid")
async def full_buffer_invalid(dut):
    """With FREE_BLOCKS 0, an invalid and a data descriptor are each taken and returned.

    Management descriptors fill every block (they are never dropped). Then an
    invalid descriptor must come back INVALID and a data descriptor DROPPED,
    each taken within STALL_MAX cycles.
    """
    env = await start_env(dut, watchdog_cycles=4000000)
    stations = list(range(16))
    announce(env, "full_invalid", [
        "default HEADROOM, 16 stations, 100-byte management descriptors over 128"
        " station-TIDs until FREE_BLOCKS reads 0",
        f"then one invalid descriptor (station 20, not enabled) and one data descriptor"
        f" (station 3, TID 0), each taken within {STALL_MAX} cycles"])
    for sta in stations:
        await env.configure_station(sta, station(radios=0b001, max_mpdus=64))
    await env.cycles(80)
    sent = []
    free = await env.free_blocks()
    while free > 0:
        # A descriptor takes at most one new block, and F lags FREE_BLOCKS by
        # up to 12 admitted descriptors: steps of free - 16 while far from
        # full, then one at a time, so that no management descriptor is
        # offered once F is 0
        step = min(2048, free - 16) if free > 32 else 1
        for _ in range(step):
            index = len(sent)
            sent.append(env.send(stations[index % 16], index // 16 % 8, 100, MGMT))
        await ingress_taken(env, 2 * step + 2000, f"{len(sent)} management descriptors")
        await env.cycles(80)
        free = await env.free_blocks()
    env.log.info("FREE_BLOCKS 0 after %d management descriptors", len(sent))

    results = {}
    for what, sta, tid, expected in (("invalid", 20, 0, "INVALID"), ("data", 3, 0, "DROPPED")):
        desc = env.send(sta, tid, 100, DATA)
        start = env.cycle
        taken = True
        while not (env.ing.empty() and env.ing.idle()):
            if env.cycle - start > 60000:
                taken = False
                break
            await env.cycles(1)
        taken_after = env.cycle - start
        await env.cycles(64)
        frame = env.model.frames.get(desc.cookie)
        status = (STATUS_NAME[frame.status] if frame is not None and frame.state == RETURNED
                  else "not returned")
        results[what] = (taken, taken_after, status, expected)
        if not taken:
            break
    env.report("descriptors offered with FREE_BLOCKS 0", [
        (what, f"{'taken' if taken else 'still held'} after {cycles} cycles, {status}")
        for what, (taken, cycles, status, _) in results.items()])
    for what, (taken, cycles, status, expected) in results.items():
        assert taken and cycles <= STALL_MAX, \
            f"{what} descriptor with FREE_BLOCKS 0: o_ing_tready low for {cycles} cycles," \
            f" at most {STALL_MAX} expected"
        assert status == expected, f"{what} descriptor returned {status}, {expected} expected"
    for sta in stations:
        await env.delete_station(sta)
        await env.wait_delete(sta)
    await env.cycles(400)
    await env.check_quiescent(counters=True, tim=False)


# ============================================================================
# 3. Completions behind eager radios
# ============================================================================

# A radio may return a completion as soon as the last MPDU beat of its batch
# has left (section 6.1). With three radios asking back to back, the block
# must take completions as fast as it issues batches. Each batch here holds
# at most 6 MPDUs; the completion of such a batch takes well under 100 cycles
# of the completion path, so with the three radios' completions queued ahead
# of it a completion is taken within about 300 cycles. COMPLETION_MAX allows
# 500 cycles from the moment the radio offers it to the handshake of its last
# beat. On 1.0 completions fall thousands of cycles behind.
COMPLETION_MAX = 500
EAGER_CYCLES   = 12000
EAGER_PER_RADIO = 16


@defect_test("eager_completions")
async def eager_completions(dut):
    """Three radios ask back to back; completions must be taken as fast as batches leave."""
    env = await start_env(dut, watchdog_cycles=1000000)
    announce(env, "eager_completions", [
        f"{EAGER_PER_RADIO} stations per radio, MPDU limit 8, 6 frames of 200 bytes kept"
        f" queued on TIDs 0 and 3 of every station",
        "three radios request AC 1 whenever o_req_ready allows, completions 0 to 40 cycles"
        " after the batch's last beat, no loss",
        f"every completion taken within {COMPLETION_MAX} cycles of being offered, over"
        f" {EAGER_CYCLES} cycles"])
    await env.configure_ac(BE, quantum=65535)
    stations = []
    for radio in range(N_RADIO):
        for index in range(EAGER_PER_RADIO):
            sta = 100 + EAGER_PER_RADIO * radio + index
            stations.append(sta)
            await env.configure_station(sta, station(radios=1 << radio, max_mpdus=8))
            await env.set_rate(radio, sta, 20000)
    await env.rate_source.wait()
    await env.cycles(80)
    feeder = Feeder(env, {(sta, tid): 6 for sta in stations for tid in (0, 3)},
                    length=200, period=20).start()
    await env.cycles(1500)
    times = CompletionTimes(env)
    start = env.cycle
    await env.start_radios(acs=(BE,), txop=(64000, 64000), gap=(0, 0), loss=0.0,
                           delay=(0, 40), idle_gap=4, ssn_shift=0.0)
    await env.cycles(EAGER_CYCLES)
    end = env.cycle
    for radio in env.radios:
        radio.running = False
    batches = sum(1 for radio in env.radios for batch in radio.batches
                  if batch.beat_cycles[0] >= start)

    # A completion offered near the end of the window gets its full bound
    await env.cycles(COMPLETION_MAX)
    waits = times.waits(start, end)
    taken = [row for row in waits if row[2] is not None]
    slow = [row for row in waits if row[2] is None or row[2] > COMPLETION_MAX]
    longest = max((row[2] if row[2] is not None else end - row[3] for row in waits), default=0)
    env.report("completions behind eager radios", [
        ("batches issued in the window", batches),
        ("completions offered in the window", len(waits)),
        ("completions taken", len(taken)),
        ("longest wait of a completion", f"{longest} cycles"),
        ("longest o_ba_tready low", {radio: times.tready_low[radio][0]
                                     for radio in times.tready_low}),
    ])
    feeder.stop()
    assert not slow, \
        f"{len(slow)} of {len(waits)} completions not taken within {COMPLETION_MAX} cycles of" \
        f" being offered ({batches} batches, {len(taken)} completions taken in {EAGER_CYCLES}" \
        f" cycles, longest wait {longest}; first (radio, index, wait, offered):" \
        f" {slow[:4]})"
    times.stop()

    # The radios stopped asking at the window's end, and the drain needs them
    for radio in env.radios:
        radio.start()
    await env.drain(limit=400000)
    await env.check_quiescent()


# ============================================================================
# 3b. Completions behind eager radios, 1,024 stations
# ============================================================================

# Each radio returns a completion in the cycle after its batch's last beat and
# asks again at once, so at the end of the window a radio holds at most one
# completion that the block cannot yet have taken: that of the batch whose
# last beat came in the final cycles. Any further completion waiting means
# the completion path falls behind the batches, and the backlog grows.
WIDE_STATIONS  = 1024
WIDE_CYCLES    = 12000
WIDE_IN_FLIGHT = N_RADIO


@defect_test("eager_completions_1024")
async def eager_completions_wide(dut):
    """Three radios ask back to back over 1,024 stations; completions must keep up."""
    env = await start_env(dut, watchdog_cycles=3000000)
    announce(env, "eager_completions_1024", [
        f"{WIDE_STATIONS} stations on radios 0 to 2, MPDU limit 8, 6 frames of 200 bytes"
        f" kept queued on TIDs 0 and 3 of every station",
        "three radios request AC 1 whenever o_req_ready allows, each completion returned at"
        " once with every MPDU acknowledged",
        f"completions taken in the {WIDE_CYCLES} cycles at least the batches whose last beat"
        f" came in them, less {WIDE_IN_FLIGHT}"])
    await env.configure_ac(BE, quantum=65535)
    stations = list(range(WIDE_STATIONS))
    for sta in stations:
        await env.configure_station(sta, station(radios=0b111, max_mpdus=8))
    for sta in stations:
        for radio in range(N_RADIO):
            await env.set_rate(radio, sta, 20000)
    await env.rate_source.wait()
    await env.cycles(80)

    # Every queue at its level before the radios start
    feeder = Feeder(env, {(sta, tid): 6 for sta in stations for tid in (0, 3)},
                    length=200, period=20).start()
    await env.cycles(100)
    await env.ingress_idle()
    await env.cycles(200)

    # Measured window
    times = CompletionTimes(env)
    start = env.cycle
    await env.start_radios(acs=(BE,), txop=(64000, 64000), gap=(0, 0), loss=0.0,
                           delay=(0, 0), idle_gap=4, ssn_shift=0.0)
    await env.cycles(WIDE_CYCLES)
    end = env.cycle
    for radio in env.radios:
        radio.running = False

    issued, taken, waiting = 0, 0, {}
    for radio in env.radios:
        done = times.taken[radio.index]
        ended = [batch for batch in radio.batches if start <= batch.beat_cycles[-1] < end]
        took = sum(1 for batch in ended
                   if getattr(batch, "ba_index", None) is not None
                   and start <= done.get(batch.ba_index % 65536, end) < end)
        issued += len(ended)
        taken += took
        waiting[radio.index] = len(ended) - took
    mpdus = sum(len(batch.frames) for radio in env.radios for batch in radio.batches
                if start <= batch.beat_cycles[-1] < end)
    env.report("completions behind eager radios, 1,024 stations", [
        ("batches issued in the window", issued),
        ("completions taken in the window", taken),
        ("MPDUs per cycle sent", f"{mpdus / WIDE_CYCLES:.4f}"),
        ("completions waiting per radio at the end", waiting),
        ("longest o_ba_tready low with a completion offered",
         {radio: times.stalled[radio][0] for radio in times.stalled}),
    ])
    feeder.stop()
    times.stop()

    # Drain, then the ownership checks, before the figure
    for radio in env.radios:
        radio.start()
    await env.drain(limit=1000000)
    await env.check_quiescent(counters=False, tim=False)
    assert taken >= issued - WIDE_IN_FLIGHT, \
        f"{taken} completions taken for {issued} batches in {WIDE_CYCLES} cycles, at most" \
        f" {WIDE_IN_FLIGHT} fewer allowed (waiting per radio {waiting})"


# ============================================================================
# 4. A deferred BlockAckReq request
# ============================================================================

BAR_WAIT = 100000


@defect_test("bar_deferred")
async def bar_deferred(dut):
    """Three BlockAckReq requests on a radio holding two, with i_bar_ready low.

    RETRY_LIMIT 1 on AC 1. Three stations on radio 0 with one frame each in
    TID 0. Each batch's completion has no bitmap beats, so every frame is
    returned RETRY_LIMIT and its queue owes one BlockAckReq with window start
    1. The radio holds two requests; the third waits. Under the rule of
    section 6.4 as mended, every pending request is issued once the radio's
    request FIFO has room, so all three come once i_bar_ready is high.
    """
    env = await start_env(dut, watchdog_cycles=400000)
    stations = [1, 2, 3]
    announce(env, "bar_deferred", [
        "RETRY_LIMIT 1 on AC 1, stations 1 to 3 on radio 0 with one frame each in TID 0",
        "i_bar_ready[0] low; three batches, each completion with no bitmap beats",
        f"then i_bar_ready[0] high for {BAR_WAIT} cycles; three requests with ssn 1 expected"])
    await env.configure_ac(BE, retry=1)
    for sta in stations:
        await env.configure_station(sta, station(radios=0b001, max_mpdus=8))
        await env.set_rate(0, sta, 20000)
    await env.rate_source.wait()
    await env.cycles(80)
    radio = env.radios[0]
    frames = await lose_one_each(env, stations, settle=100)
    assert statuses(env, frames) == Counter(RETRY_LIMIT=3), \
        f"frames {dict(statuses(env, frames))}, all RETRY_LIMIT expected"
    early = [entry for entry in env.model.bars_seen if entry[0] == 0]
    assert not early, f"BlockAckReq requests taken with i_bar_ready low: {early}"
    radio.bar.pause = False
    await env.wait_cycles(BAR_WAIT)
    seen = sorted((sta, tid, ssn) for radio_index, sta, tid, ssn, _ in env.model.bars_seen
                  if radio_index == 0)
    expected = sorted((sta, 0, env.model.queue(sta, 0).window_start()) for sta in stations)
    env.report("deferred BlockAckReq", [("requests seen (sta, tid, ssn)", seen),
                                        ("expected", expected)])
    assert seen == expected, \
        f"BlockAckReq requests on radio 0 {seen}, expected {expected}" \
        f" ({len(seen)} of {len(expected)})"
    await env.check_quiescent()


# ============================================================================
# 5. The APB port in reset
# ============================================================================

APB_HOLD = 4


def loud_in_reset(env):
    """Every valid and ready output of aud_top, the APB ready included."""
    problem = env.loud_output(valid=True, ready=True)
    if problem:
        return problem
    value = env.dut.apb_pready.value
    if not value.is_resolvable or int(value) != 0:
        return f"apb_pready is {value}"
    return None


@defect_test("reset_apb")
async def reset_apb(dut):
    """APB writes held in their access phase during reset are not completed.

    Section 12: from the first rising edge with i_rst_n low, and while it
    stays low, every valid and every ready output is low, o_pready included,
    and no port accepts a transfer. The writes must not take effect. Then a
    transfer on every port in the first cycle after the reset ends.
    """
    from top.test_top_reset import after_reset_batch, release_with_access
    env = await start_env(dut, watchdog_cycles=200000)
    await env.set_num_sta(512)
    dut = env.dut
    problems = []
    cycles = 0

    async def check_cycle(what):
        nonlocal cycles
        await RisingEdge(dut.clk)
        await ReadOnly()
        cycles += 1
        problem = loud_in_reset(env)
        if problem:
            problems.append(f"{what}, reset cycle {cycles}: {problem}"
                            f"{', o_pslverr ' + str(dut.apb_pslverr.value) if 'pready' in problem else ''}")
        await FallingEdge(dut.clk)

    async def write_in_reset():
        await check_cycle("before the accesses")
        writes = ((regs.TICK_DIV, 7, "TICK_DIV"), (regs.NUM_STA, 4, "NUM_STA"),
                  (regs.CTRL, 1, "CTRL"))
        for address, value, name in writes:
            dut.apb_paddr.value = address
            dut.apb_pwdata.value = value
            dut.apb_pwrite.value = 1
            dut.apb_pstrb.value = 0xF
            dut.apb_psel.value = 1
            dut.apb_penable.value = 0
            await check_cycle(f"write of {name}, setup phase")
            dut.apb_penable.value = 1
            for _ in range(APB_HOLD):
                await check_cycle(f"write of {name}, access phase")
            dut.apb_psel.value = 0
            dut.apb_penable.value = 0
            dut.apb_pwrite.value = 0
            await check_cycle(f"after the write of {name}")

    await env.reset(cycles=0, release=False, during=write_in_reset)
    env.report("APB port in reset", [("reset cycles checked", cycles),
                                     ("cycles with a valid or ready output high",
                                      len(problems))])
    assert not problems, f"{len(problems)} reset cycles with an output high, first:" \
                         f" {'; '.join(problems[:4])}"

    # Reset ends with a transfer on every port in its first cycle
    await release_with_access(env)
    for address, value in ((regs.TICK_DIV, 480), (regs.NUM_STA, 1024), (regs.CTRL, 0)):
        seen = await env.read(address)
        assert seen == value, f"register {address:#05x} reads {seen} after reset, reset value" \
                              f" {value} expected (a write during reset took effect)"
    await after_reset_batch(env)
    await env.check_quiescent()
