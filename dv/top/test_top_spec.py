# ============================================================================
# test_top_spec.py  Interface rules at their limits and bounds
# ============================================================================

import math
from collections import Counter
from dataclasses import replace

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiStreamFrame

from model.aud_model import APB_SLACK, RELEASING, RETURNED, StationConfig
from model.records import (BE, BK, CLASS_RSVD, DATA, DROPPED, EAPOL, FLUSHED, INVALID, MGMT,
                           N_BLOCK, NO_STATION, OK, RETRY_LIMIT, STATUS_NAME, TID_TO_AC,
                           TXOP_SHORT, VI, VO, BarRequest, Completion, mpdu_cost)
from tb import regs
from tb.env import INIT_CYCLES, start_env
from tb.radio import MEASURED_MAX
from tb.service import reason
from tb.traffic import host_traffic, setup_stations

# One testlist entry per rule group selects its test with +spec=<group>
SELECTED = cocotb.plusargs.get("spec")


def spec_test(group):
    return cocotb.test(skip=SELECTED not in (None, group))


# ============================================================================
# Interface figures
# ============================================================================

TXOP_FULL     = 64000          # reset TXOP limit, 1/16 us
TXOP_FIELD    = (1 << 18) - 1  # largest TXOP time of a request
OVERHEAD      = 640            # reset OVERHEADr
RATE_TOP      = 65535
RATE_BOTTOM   = 4
RATE_AT_RESET = 24
COUNT_BOUND   = 32             # cycles from an event to its counter
DELETE_BOUND  = 4              # cycles from a delete to INVALID descriptors
COMMIT_BOUND  = 16             # cycles from a commit or delete to the scheduler
SETTLE_BASE   = 64
SETTLE_PER    = 4
VISIBLE       = 64             # admitted frame visible to the scheduler
PRESENTED     = 8              # linked at the head of an empty list until presented

# o_irq follows a write of IRQ_STATUS or IRQ_ENABLE within 4 cycles
IRQ_SETTLE    = 4

# ============================================================================
# Port rules
# ============================================================================

HEADER_RESERVED = ((1 << 12) - 1) << 30 | ((1 << 14) - 1) << 50
RECORD_RESERVED = 1 << 63 | ((1 << 11) - 1) << 85


def value_of(signal):
    value = signal.value
    return int(value) if value.is_resolvable else None


class PortWatch:
    """Checks the stream rules of every port each cycle and logs APB and BlockAckReq transfers.

    Signals are read right after the rising edge, as the stream monitors of
    the environment read them, so the cycle stamps of both agree.
    """

    def __init__(self, env):
        self.env = env
        self.problems = []
        self.apb = []
        self.bars = []
        self.headers = [[] for _ in range(3)]
        cocotb.start_soon(self._run())

    def problem(self, text):
        if len(self.problems) < 20:
            self.problems.append(text)
            self.env.log.error("port rule: %s", text)

    def _streams(self):
        dut = self.env.dut
        streams = [("egress", dut.egr_tvalid, dut.egr_tready, dut.egr_tdata, dut.egr_tlast)]
        for radio in range(3):
            streams.append((f"MPDU stream {radio}", getattr(dut, f"mpdu{radio}_tvalid"),
                            getattr(dut, f"mpdu{radio}_tready"),
                            getattr(dut, f"mpdu{radio}_tdata"),
                            getattr(dut, f"mpdu{radio}_tlast")))
            streams.append((f"BlockAckReq {radio}", getattr(dut, f"bar{radio}_tvalid"),
                            getattr(dut, f"bar{radio}_tready"),
                            getattr(dut, f"bar{radio}_tdata"), None))
        return streams

    async def _run(self):
        dut = self.env.dut
        streams = self._streams()
        waiting = {}
        in_batch = [False] * 3
        header_next = [True] * 3
        while True:
            await RisingEdge(dut.clk)
            if not value_of(dut.rst_n):
                waiting.clear()
                in_batch = [False] * 3
                header_next = [True] * 3
                continue
            cycle = value_of(dut.cycle)

            # Valid and data held until the transfer
            for name, valid_signal, ready_signal, data_signal, last_signal in streams:
                valid = value_of(valid_signal)
                ready = value_of(ready_signal)
                if valid is None:
                    self.problem(f"{name} valid unknown at cycle {cycle}")
                    continue
                data = value_of(data_signal) if valid else None
                last = value_of(last_signal) if valid and last_signal is not None else None
                held = waiting.pop(name, None)
                if held is not None and (not valid or (data, last) != held):
                    self.problem(f"{name} dropped or changed a beat before its transfer at cycle"
                                 f" {cycle}")
                if not valid:
                    continue
                if data is None:
                    self.problem(f"{name} data unknown with valid high at cycle {cycle}")
                    continue
                if not ready:
                    waiting[name] = (data, last)
                    continue
                self._transfer(name, data, last, cycle, header_next, in_batch)

            # A radio holds one request from its handshake to the last beat of its batch
            for radio in range(3):
                request = value_of(getattr(dut, f"req{radio}_valid"))
                ready = value_of(getattr(dut, f"req{radio}_ready"))
                if in_batch[radio] == "open" and ready:
                    self.problem(f"o_req_ready of radio {radio} high at cycle {cycle} before the"
                                 f" last beat of the batch it answers")
                if in_batch[radio] == "done":
                    in_batch[radio] = False
                if request and ready:
                    in_batch[radio] = "open"

    def _transfer(self, name, data, last, cycle, header_next, in_batch):
        if name == "egress":
            record = Completion.decode(data)
            if last != 1:
                self.problem(f"completion record with tlast low at cycle {cycle}")
            if data & RECORD_RESERVED:
                self.problem(f"completion record with reserved bits set at cycle {cycle}:"
                             f" {data & RECORD_RESERVED:#x}")
            if not record.sn_valid and record.sn:
                self.problem(f"completion record with sn {record.sn} and sn_valid clear at"
                             f" cycle {cycle}")
            if record.status > 5:
                self.problem(f"completion record with status {record.status} at cycle {cycle}")
        elif name.startswith("MPDU"):
            radio = int(name[-1])
            if header_next[radio]:
                self.headers[radio].append((data, cycle))
                if data & HEADER_RESERVED:
                    self.problem(f"batch header of radio {radio} with reserved bits set at cycle"
                                 f" {cycle}: {data & HEADER_RESERVED:#x}")
            header_next[radio] = bool(last)
            if last and in_batch[radio] == "open":
                in_batch[radio] = "done"
        else:
            self.bars.append((int(name[-1]), BarRequest.decode(data), cycle))

    def check(self):
        assert not self.problems, "; ".join(self.problems)


async def watch_apb(env, watch):
    """Logs every APB access and checks that its access phase has no wait state."""
    dut = env.dut
    while True:
        await RisingEdge(dut.clk)
        if not (value_of(dut.apb_psel) and value_of(dut.apb_penable)):
            continue
        cycle = value_of(dut.cycle)
        if not value_of(dut.apb_pready):
            watch.problem(f"APB access phase without o_pready at cycle {cycle}")
            continue
        watch.apb.append((cycle, value_of(dut.apb_pwrite), value_of(dut.apb_paddr),
                          value_of(dut.apb_pwdata) or 0))


async def start(dut, watchdog_cycles, **options):
    env = await start_env(dut, watchdog_cycles=watchdog_cycles, **options)
    env.watch = PortWatch(env)

    # A shifted start or random loss would turn a single-frame batch into a retry
    for radio in env.radios:
        radio.configure(loss=0.0, ssn_shift=0.0)
    cocotb.start_soon(watch_apb(env, env.watch))
    return env


# ============================================================================
# Helpers
# ============================================================================

def station(**values):
    base = dict(enable=True, radios=0b001, weight=15, max_bytes=(1 << 24) - 1, max_mpdus=1024,
                win=(2,) * 8)
    base.update(values)
    return StationConfig(**base)


def state(env, desc):
    return env.model.frames[desc.cookie]


def status(env, desc):
    frame = state(env, desc)
    return frame.status if frame.state == RETURNED else None


def all_returned(env, descs):
    return all(status(env, desc) is not None for desc in descs)


async def wait_for(env, condition, limit, what, step=8):
    start_cycle = env.cycle
    while not condition():
        if env.cycle - start_cycle > limit:
            raise AssertionError(f"{what} not seen within {limit} cycles")
        await env.cycles(step)


async def batch(env, radio, ac, txop, what):
    """One batch with MPDUs, waiting out NO_STATION while the station is linked."""
    _, beats, taken = await env.radios[radio].request_batch(ac, txop)
    assert taken is not None, f"{what}: empty batch, reason {reason(beats)}"
    return taken


async def empty(env, radio, ac, txop, what):
    """One request that must be answered by an empty batch other than NO_STATION."""
    _, beats, taken = await env.radios[radio].request_batch(ac, txop)
    assert taken is None, f"{what}: batch of {len(taken.frames)} MPDUs, expected none"
    return reason(beats)


async def serve_all(env, radio, ac, descs, what):
    """Batches without loss until every descriptor has come back."""
    while not all_returned(env, descs):
        if not any(state(env, desc).state in ("queued", "retry") for desc in descs):
            await env.cycles(16)
            continue
        taken = await batch(env, radio, ac, TXOP_FULL, what)
        await complete(env, radio, taken)


async def complete(env, radio, taken, lost=(), measured=None):
    env.radios[radio].complete(taken, lost=set(lost),
                               measured=math.ceil(taken.estimate()) if measured is None
                               else measured)
    await env.radios[radio].accepted(taken)


async def finish(env, **radio_settings):
    settings = dict(acs=(BK, BE, VI, VO), txop=(TXOP_FULL, TXOP_FULL), loss=0.0,
                    ssn_shift=0.0)
    settings.update(radio_settings)
    await env.start_radios(**settings)
    await env.drain(limit=100000)
    await env.check_quiescent()
    env.watch.check()


# ============================================================================
# Stream rules under backpressure (sections 2.1, 3, 5.2)
# ============================================================================

@spec_test("streams")
async def stream_rules(dut):
    """Random traffic with stalls on every stream, drops, invalid descriptors and loss.

    HEADROOM 16,000 and ALPHA -8 on BK hold a BK queue to 6 descriptors, so
    bursts are partly dropped. A VI retry limit of 1 makes every VI loss a
    BlockAckReq request.
    """
    env = await start(dut, watchdog_cycles=200000)
    await env.set_headroom(16000)
    await env.configure_ac(BK, alpha=-8)
    await env.configure_ac(VI, retry=1)
    stations = [3, 17, 200, 1023]
    await setup_stations(env, stations, rates=(2000, 30000))
    env.backpressure(ingress=0.2, egress=0.5, mpdu=0.4, bar=0.6)
    await env.start_radios(acs=(BK, BE, VI, VO), txop=(0, 30000), gap=(0, 30), loss=0.2,
                           delay=(10, 200))
    await host_traffic(env, stations, 1200, invalid=0.05, lengths=(1, 2000))
    await env.drain(limit=150000)
    await env.check_quiescent()
    seen = Counter(STATUS_NAME[frame.status] for frame in env.model.frames.values())
    reasons = Counter(reason([header]) for radio in env.watch.headers for header in radio)
    env.report("stream rules", [("records", dict(seen)), ("batch reasons", dict(reasons)),
                                ("BlockAckReq requests", len(env.watch.bars))])
    assert seen["DROPPED"] and seen["INVALID"] and seen["OK"], f"statuses {dict(seen)}"
    env.watch.check()


# ============================================================================
# Batch limits at 1 and at their maximum (sections 5.2, 6.3)
# ============================================================================

async def batch_sizes(env, sta, count, length, lost=None):
    """Sizes of the batches that carry count frames of TID 0, and their first SNs."""
    descs = [env.send(sta, 0, length) for _ in range(count)]
    await env.ingress_idle()
    sizes, firsts = [], []
    while not all_returned(env, descs):
        if not any(state(env, desc).state in ("queued", "retry") for desc in descs):
            await env.cycles(16)
            continue
        taken = await batch(env, 0, BE, TXOP_FULL, f"station {sta}")
        assert taken.sta == sta, f"batch for station {taken.sta}, expected {sta}"
        sizes.append(len(taken.frames))
        firsts.append(taken.sns[0])
        await complete(env, 0, taken, lost=lost(len(sizes), taken) if lost else ())
    return sizes, firsts


@spec_test("limits")
async def batch_limits(dut):
    """MPDU limits of 1 and 1,024, windows of 64, 256 and 1,024, the byte limit at equality."""
    env = await start(dut, watchdog_cycles=200000)
    await env.configure_ac(BE, quantum=65535)
    cases = [
        # name, station, entry, frames, length, expected sizes
        ("MPDU limit 1",             10, station(max_mpdus=1), 3, 100, [1, 1, 1]),
        ("window 64",                11, station(win=(0,) * 8), 80, 64, [64, 16]),
        ("window 256",               12, station(win=(1,) * 8), 300, 64, [256, 44]),
        ("window and MPDU limit 1,024", 13, station(), 1030, 64, [1024, 6]),
        ("byte limit of 5 MPDUs",    14, station(max_bytes=5 * mpdu_cost(100)), 10, 100, [5, 5]),
        ("byte limit 1 byte short",  15, station(max_bytes=5 * mpdu_cost(100) - 1), 10, 100,
         [4, 4, 2]),
    ]
    rows, problems = [], []
    for name, sta, cfg, count, length, expected in cases:
        await env.configure_station(sta, cfg)
        await env.set_rate(0, sta, RATE_TOP)
        await env.rate_source.wait()
        await env.cycles(70)
        sizes, _ = await batch_sizes(env, sta, count, length)
        rows.append((name, f"batches of {sizes}, expected {expected}"))
        if sizes != expected:
            problems.append(f"{name}: batches of {sizes}, expected {expected}")

    # A byte limit below the head frame's cost gives TXOP_SHORT
    await env.configure_station(17, station(max_bytes=mpdu_cost(100) - 1))
    await env.set_rate(0, 17, RATE_TOP)
    await env.rate_source.wait()
    await env.cycles(70)
    env.send(17, 0, 100)
    await env.ingress_idle()
    code = await empty(env, 0, BE, TXOP_FULL, "byte limit below the head frame")
    rows.append(("byte limit 1 byte below the head frame", f"reason {code}"))
    if code != TXOP_SHORT:
        problems.append(f"byte limit below the head frame: reason {code}, expected TXOP_SHORT")
    await env.configure_station(17, station(max_bytes=mpdu_cost(100)))
    await env.cycles(COMMIT_BOUND + 4)
    taken = await batch(env, 0, BE, TXOP_FULL, "byte limit equal to the head frame")
    if len(taken.frames) != 1:
        problems.append(f"byte limit equal to the head frame: {len(taken.frames)} MPDUs")
    await complete(env, 0, taken)

    # A retry at the window start keeps every newer frame out of a window of 64
    await env.configure_station(16, station(win=(0,) * 8))
    await env.set_rate(0, 16, RATE_TOP)
    await env.rate_source.wait()
    await env.cycles(70)
    sizes, firsts = await batch_sizes(
        env, 16, 100, 64, lost=lambda index, taken: {taken.sns[0]} if index == 1 else set())
    rows.append(("window 64, first frame lost", f"batches of {sizes} from SNs {firsts}"))
    if sizes != [64, 1, 36] or firsts != [0, 0, 64]:
        problems.append(f"window 64 with a lost first frame: batches of {sizes} from SNs"
                        f" {firsts}, expected [64, 1, 36] from [0, 0, 64]")
    env.report("batch limits", rows)
    await finish(env)
    assert not problems, "; ".join(problems)


# ============================================================================
# Byte budget at both ends of the rate range (sections 3.7, 5.2, 8.5)
# ============================================================================

def budget(txop, code, overhead=OVERHEAD):
    return (max(txop - overhead, 0) * code) // 512


async def one_frame(env, radio, ac, tid, length, txop, fits, what):
    """A single frame and a request whose B1 it must fit exactly or miss."""
    desc = env.send(20, tid, length)
    await env.ingress_idle()
    if fits:
        taken = await batch(env, radio, ac, txop, what)
        assert [frame.desc.cookie for frame in taken.frames] == [desc.cookie], \
            f"{what}: batch of {len(taken.frames)} MPDUs"
        await complete(env, radio, taken)
    else:
        code = await empty(env, radio, ac, txop, what)
        assert code == TXOP_SHORT, f"{what}: reason {code}, expected TXOP_SHORT"
    return desc


async def frame_fits(env, radio, ac, txop, what):
    taken = await batch(env, radio, ac, txop, what)
    assert len(taken.frames) == 1, f"{what}: batch of {len(taken.frames)} MPDUs"
    await complete(env, radio, taken)


@spec_test("budget")
async def budget_at_rate_ends(dut):
    """B1 at codes 4, 24 (reset) and 65,535, refused rate updates and a station above NUM_STA.

    Station 20 is served for BE on radio 2 at the reset rate, for VI on radio 0
    at code 4 and for VO on radio 1 at code 65,535. Each frame costs exactly
    B1 or the next multiple of 4 above it.
    """
    env = await start(dut, watchdog_cycles=120000)
    await env.configure_station(20, station(radios=0b111, max_mpdus=1))
    await env.cycles(40)

    # Reset rate on radio 2
    assert budget(7040, RATE_AT_RESET) == 300 and budget(7039, RATE_AT_RESET) == 299
    assert budget(7126, RATE_AT_RESET) == 304 and budget(7125, RATE_AT_RESET) == 303
    env.send(20, 0, 296)
    await env.ingress_idle()
    code = await empty(env, 2, BE, 7039, "code 24, B1 299, cost 300")
    assert code == TXOP_SHORT, f"code 24, B1 299: reason {code}"
    await frame_fits(env, 2, BE, 7040, "code 24, B1 300, cost 300")

    # TXOP limit below the request
    await env.configure_ac(BE, txop=7040)
    await env.cycles(COMMIT_BOUND + 4)
    await one_frame(env, 2, BE, 0, 297, TXOP_FIELD, False, "TXOP limit 7,040, cost 304")
    await env.configure_ac(BE, txop=TXOP_FULL)
    await env.cycles(COMMIT_BOUND + 4)

    # Code 4 on radio 0
    await env.set_rate(0, 20, RATE_BOTTOM)
    await env.rate_source.wait()
    await env.cycles(70)
    assert budget(63616, RATE_BOTTOM) == 492 and budget(63615, RATE_BOTTOM) == 491
    env.send(20, 4, 488)
    await env.ingress_idle()
    code = await empty(env, 0, VI, 63615, "code 4, B1 491, cost 492")
    assert code == TXOP_SHORT, f"code 4, B1 491: reason {code}"
    await frame_fits(env, 0, VI, 63616, "code 4, B1 492, cost 492")

    # Code 65,535 on radio 1
    await env.set_rate(1, 20, RATE_TOP)
    await env.rate_source.wait()
    await env.cycles(70)
    assert budget(656, RATE_TOP) == 2047 and budget(657, RATE_TOP) == 2175
    await one_frame(env, 1, VO, 6, 2040, 656, True, "code 65,535, B1 2,047, cost 2,044")
    env.send(20, 6, 2041)
    await env.ingress_idle()
    code = await empty(env, 1, VO, 656, "code 65,535, B1 2,047, cost 2,048")
    assert code == TXOP_SHORT, f"code 65,535, B1 2,047, cost 2,048: reason {code}"
    await frame_fits(env, 1, VO, 657, "code 65,535, B1 2,175, cost 2,048")

    # Refused updates change no rate: code 3 on radio 0, code 4,000 for radio 3
    await env.set_rate(0, 20, 3)
    await env.set_rate(3, 20, 4000)
    await env.rate_source.wait()
    await env.cycles(70)
    await one_frame(env, 0, VI, 4, 488, 63616, True, "code 4 after refused updates, cost 492")
    await one_frame(env, 0, VI, 4, 489, 63616, False, "code 4 after refused updates, cost 496")
    await frame_fits(env, 1, VI, 644, "radio 1 after refused updates, B1 511, cost 496")
    await one_frame(env, 1, VO, 6, 2040, 656, True, "radio 1 after refused updates, cost 2,044")
    code = await empty(env, 2, BE, 7125, "radio 2 after refused updates, B1 303, cost 304")
    assert code == TXOP_SHORT, f"radio 2 after refused updates, B1 303: reason {code}"
    await frame_fits(env, 2, BE, 7126, "radio 2 after refused updates, B1 304, cost 304")

    # An update for a station at or above NUM_STA is stored
    await env.set_num_sta(16)
    await env.set_rate(1, 30, RATE_TOP)
    await env.rate_source.wait()
    await env.cycles(20)
    await env.set_num_sta(1024)
    await env.configure_station(30, station(radios=0b010, max_mpdus=1))
    await env.cycles(70)
    desc = env.send(30, 6, 2040)
    await env.ingress_idle()
    taken = await batch(env, 1, VO, 656, "station 30 rate stored above NUM_STA")
    assert taken.sta == 30 and len(taken.frames) == 1, \
        f"station 30: batch for station {taken.sta} of {len(taken.frames)} MPDUs"
    await complete(env, 1, taken)
    await finish(env)


# ============================================================================
# Counters (sections 4.3, 10.5, 8.6)
# ============================================================================

async def snapshot_after(env, sta, ac, cycle):
    """Snapshot with its APB access at least COUNT_BOUND cycles after an event."""
    if env.cycle < cycle + COUNT_BOUND:
        await env.cycles(cycle + COUNT_BOUND - env.cycle)
    return await env.snapshot(sta, ac)


async def last_ingress(env, descs):
    await env.ingress_idle()
    return max(state(env, desc).cycle for desc in descs)


@spec_test("counters")
async def counter_rules(dut):
    """Counter bound, the high word, a delete that keeps counts, invalid descriptors and clear.

    HEADROOM 16,383 with a queue holding blocks leaves F at or below H, so
    every data descriptor is dropped while management frames are admitted.
    """
    env = await start(dut, watchdog_cycles=250000)
    await env.configure_ac(VO, quantum=65535)
    await env.configure_station(40, station(radios=0b001, max_mpdus=1))
    await env.configure_station(41, station(radios=0b001, max_mpdus=1))
    await env.set_rates(41, RATE_TOP)
    problems = []

    # Enqueued within the bound
    descs = [env.send(40, 0, 300) for _ in range(3)]
    seen = await snapshot_after(env, 40, BE, await last_ingress(env, descs))
    if seen[:2] != [3, 0]:
        problems.append(f"{COUNT_BOUND} cycles after 3 admissions, enqueued and dropped {seen[:2]}")

    # Dropped within the bound, and the lossless class admitted
    await env.set_headroom(16383)
    await env.configure_ac(BK, alpha=-3)
    await env.cycles(COMMIT_BOUND + 4)
    dropped = [env.send(40, 1, 300) for _ in range(5)]
    kept = [env.send(40, 2, 60, MGMT) for _ in range(2)]
    seen = await snapshot_after(env, 40, BK, await last_ingress(env, dropped + kept))
    if seen[:2] != [2, 5]:
        problems.append(f"{COUNT_BOUND} cycles after 5 drops and 2 management frames on BK,"
                        f" enqueued and dropped {seen[:2]}")
    await wait_for(env, lambda: all_returned(env, dropped), 200, "records of dropped frames")
    if Counter(status(env, desc) for desc in dropped) != Counter({1: 5}):
        problems.append("data descriptors with F at or below HEADROOM not all DROPPED")
    await env.set_headroom(64)
    await env.configure_ac(BK, alpha=0)

    # Airtime past 2^32 in 70 batches at the largest measured value
    count = 70
    frames = [env.send(41, 6, 100) for _ in range(count)]
    await env.ingress_idle()
    for index in range(count):
        taken = await batch(env, 0, VO, TXOP_FULL, f"airtime batch {index}")
        await complete(env, 0, taken, measured=MEASURED_MAX)
    await wait_for(env, lambda: all_returned(env, frames), 4000, "airtime records")
    await env.cycles(100)
    await env.write(regs.CNT_CMD, 41 | VO << 10 | regs.CNT_SNAPSHOT)
    high = await env.read(regs.CNT_AIR_HI)
    low = await env.read(regs.CNT_AIR_LO)
    total = count * MEASURED_MAX
    if (high, low) != (total >> 32, total & 0xFFFFFFFF):
        problems.append(f"airtime of {count} completions at {MEASURED_MAX} reads HI {high:#x}"
                        f" LO {low:#x}, expected HI {total >> 32:#x} LO {total & 0xFFFFFFFF:#x}")
    expected = [count, 0, total]
    seen = await env.snapshot(41, VO)
    if seen != expected:
        problems.append(f"station 41 VO counters {seen}, expected {expected}")

    # A delete keeps the counters and invalid descriptors count nowhere
    await env.delete_station(41)
    await env.wait_delete(41)
    await env.cycles(DELETE_BOUND + 4)
    invalid = [env.send(41, 6, 100) for _ in range(4)]
    seen = await snapshot_after(env, 41, VO, await last_ingress(env, invalid))
    if seen != expected:
        problems.append(f"station 41 VO counters after its delete and 4 invalid descriptors"
                        f" {seen}, expected {expected}")
    await wait_for(env, lambda: all_returned(env, invalid), 200, "records of invalid frames")
    if any(status(env, desc) != INVALID for desc in invalid):
        problems.append("descriptors of a deleted station not INVALID")

    # Clear
    await env.clear_counters(41, VO)
    seen = await env.snapshot(41, VO)
    if seen != [0, 0, 0]:
        problems.append(f"station 41 VO counters after CLEAR {seen}")
    env.report("counters", [("problems", len(problems))])
    await finish(env)
    assert not problems, "; ".join(problems)


# ============================================================================
# Retry limits of 1 and 15 (sections 3.2, 6.2, 6.4)
# ============================================================================

@spec_test("retry")
async def retry_limit_ends(dut):
    """A retry limit of 1 returns a frame at its first failure, a limit of 15 at its 15th."""
    env = await start(dut, watchdog_cycles=150000)
    await env.configure_ac(VI, retry=1)
    await env.configure_ac(VO, retry=15)
    await env.configure_station(50, station(radios=0b010, max_mpdus=8))
    await env.set_rates(50, 20000)
    problems = []

    # Limit 1: every frame of the batch fails once
    once = [env.send(50, 4, 200) for _ in range(3)]
    await env.ingress_idle()
    taken = await batch(env, 1, VI, TXOP_FULL, "retry limit 1")
    await complete(env, 1, taken, lost=taken.sns)
    await wait_for(env, lambda: all_returned(env, once), 2000, "records at retry limit 1")
    for desc in once:
        frame = state(env, desc)
        if (frame.status, frame.failures) != (RETRY_LIMIT, 1):
            problems.append(f"limit 1: {STATUS_NAME[frame.status]} after {frame.failures}"
                            f" failures")
    await wait_for(env, lambda: any(sta == 50 for _, sta in bar_list(env)), 2000,
                   "BlockAckReq after the retry limit")
    bars = [(radio, bar.sta, bar.tid, bar.ssn) for radio, bar, _ in env.watch.bars]
    if (1, 50, 4, 3) not in bars:
        problems.append(f"BlockAckReq requests {bars}, expected radio 1, station 50, TID 4,"
                        f" ssn 3")

    # Limit 15: A fails every time, B is acknowledged at its 15th transmission
    first, second = env.send(50, 6, 200), env.send(50, 6, 300)
    await env.ingress_idle()
    for attempt in range(1, 16):
        taken = await batch(env, 1, VO, TXOP_FULL, f"retry limit 15, attempt {attempt}")
        cookies = [frame.desc.cookie for frame in taken.frames]
        expected = [first.cookie, second.cookie]
        if cookies != expected:
            problems.append(f"attempt {attempt}: batch {cookies}, expected {expected}")
            break
        lost = taken.sns if attempt < 15 else taken.sns[:1]
        await complete(env, 1, taken, lost=lost)
    await wait_for(env, lambda: all_returned(env, [first, second]), 2000,
                   "records at retry limit 15")
    for desc, want in ((first, (RETRY_LIMIT, 15)), (second, (OK, 14))):
        frame = state(env, desc)
        if (frame.status, frame.failures) != want:
            problems.append(f"limit 15: {STATUS_NAME[frame.status]} with retry"
                            f" {frame.failures}, expected {STATUS_NAME[want[0]]} with {want[1]}")
    await finish(env)
    assert not problems, "; ".join(problems)


def bar_list(env):
    return [(radio, bar.sta) for radio, bar, _ in env.watch.bars]


# ============================================================================
# Delete against ingress and the scheduler (sections 6.3, 8.6)
# ============================================================================

@spec_test("delete")
async def delete_bounds(dut):
    """Descriptors streamed through a delete, a request after it, and SNs after re-enable."""
    env = await start(dut, watchdog_cycles=120000)
    cfg = await env.configure_station(60, station(max_mpdus=8))
    await env.set_rates(60, 20000)
    problems = []

    # Retries pending and next_sn at 4
    sent = [env.send(60, 0, 200) for _ in range(4)]
    await env.ingress_idle()
    taken = await batch(env, 0, BE, TXOP_FULL, "batch before the delete")
    await complete(env, 0, taken, lost=taken.sns[1:3])
    await wait_for(env, lambda: status(env, sent[0]) is not None, 2000, "record of SN 0")

    # Back-to-back descriptors around the delete's APB access
    stream = [env.send(60, 0, 150) for _ in range(24)]
    await env.cycles(8)
    await env.delete_station(60)
    await env.cycles(1)
    access = max(cycle for cycle, write, address, data in env.watch.apb
                 if write and address == regs.STA_CMD and data >> 16 == 2)
    await env.ingress_idle()

    # A request 16 cycles after the access finds no station
    if env.cycle < access + COMMIT_BOUND:
        await env.cycles(access + COMMIT_BOUND - env.cycle)
    _, beats, late = await env.radios[0].request(BE, TXOP_FULL)
    if late is not None or reason(beats) != NO_STATION:
        problems.append(f"request {COMMIT_BOUND} cycles after the delete answered with reason"
                        f" {reason(beats)}")
    await env.wait_delete(60)
    await wait_for(env, lambda: all_returned(env, sent + stream), 4000, "flushed records")
    offsets = []
    for desc in stream:
        offset = state(env, desc).cycle - access
        code = status(env, desc)
        offsets.append((offset, STATUS_NAME[code]))
        if offset >= DELETE_BOUND and code != INVALID:
            problems.append(f"descriptor {offset} cycles after the delete returned"
                            f" {STATUS_NAME[code]}")
        if offset < 0 and code not in (FLUSHED, OK):
            problems.append(f"descriptor {-offset} cycles before the delete returned"
                            f" {STATUS_NAME[code]}")
    env.report("descriptors around the delete (offset, status)",
               [(str(offset), name) for offset, name in offsets])
    if not any(offset < 0 for offset, _ in offsets) or \
            not any(offset >= DELETE_BOUND for offset, _ in offsets):
        problems.append(f"the stream did not straddle the delete: {offsets}")
    for desc in sent[1:3]:
        if status(env, desc) != FLUSHED:
            problems.append(f"retry held at the delete returned {STATUS_NAME[status(env, desc)]}")

    # Sequence numbers and window start restart at 0
    await env.configure_station(60, cfg)
    await env.cycles(40)
    again = [env.send(60, 0, 200) for _ in range(3)]
    await env.ingress_idle()
    _, beats, taken = await env.radios[0].request_batch(BE, TXOP_FULL)
    assert taken is not None, f"no batch after re-enable, reason {reason(beats)}"
    header_ssn = beats[0][0] >> 18 & 0xFFF
    if taken.sns != [0, 1, 2] or header_ssn != 0:
        problems.append(f"after the delete the batch has SNs {taken.sns} and header ssn"
                        f" {header_ssn}, expected [0, 1, 2] and 0")
    await complete(env, 0, taken)
    await wait_for(env, lambda: all_returned(env, again), 2000, "records after re-enable")
    await finish(env)
    assert not problems, "; ".join(problems)


# ============================================================================
# One station and the last station (sections 4.1, 10.2, 10.4, 10.6)
# ============================================================================

@spec_test("stations")
async def station_extremes(dut):
    """NUM_STA of 1, and station 1,023 in the last TIM word of radio 2."""
    env = await start(dut, watchdog_cycles=150000)
    await env.configure_station(0, station(max_mpdus=8))
    await env.configure_station(1, station(max_mpdus=8))
    await env.set_rates(0, 20000)
    await env.set_rates(1, 20000)
    problems = []

    # NUM_STA 1
    await env.set_num_sta(1)
    await env.cycles(COMMIT_BOUND + 4)
    outside = env.send(1, 0, 100)
    inside = [env.send(0, 0, 100) for _ in range(3)]
    await env.ingress_idle()
    await env.configure_station(1, station(max_mpdus=4))
    taken = await batch(env, 0, BE, TXOP_FULL, "NUM_STA 1")
    if taken.sta != 0 or len(taken.frames) != 3:
        problems.append(f"NUM_STA 1: batch for station {taken.sta} with"
                        f" {len(taken.frames)} MPDUs, expected station 0 with 3")
    await complete(env, 0, taken)
    await wait_for(env, lambda: all_returned(env, inside + [outside]), 2000, "NUM_STA 1 records")
    if status(env, outside) != INVALID:
        problems.append(f"station 1 with NUM_STA 1 returned {STATUS_NAME[status(env, outside)]}")

    # The entry of station 1 is kept while NUM_STA excludes it
    await env.set_num_sta(1024)
    await env.cycles(COMMIT_BOUND + 4)
    back = [env.send(1, 3, 100) for _ in range(2)]
    await env.ingress_idle()
    taken = await batch(env, 0, BE, TXOP_FULL, "station 1 after NUM_STA 1,024")
    if taken.sta != 1 or len(taken.frames) != 2:
        problems.append(f"NUM_STA back at 1,024: batch for station {taken.sta} with"
                        f" {len(taken.frames)} MPDUs, expected station 1 with 2")
    await complete(env, 0, taken)
    await wait_for(env, lambda: all_returned(env, back), 2000, "station 1 records")

    # Station 1,023 asleep with a backlog on radio 2
    last = await env.configure_station(1023, station(radios=0b100, sleep=True, max_mpdus=8))
    await env.set_rates(1023, 20000)
    asleep = [env.send(1023, 5, 100) for _ in range(2)]
    await env.ingress_idle()
    await env.cycles(SETTLE_PER * 1024 + SETTLE_BASE + 64)
    word = await env.read(regs.tim_address(2, 31))
    if word != 1 << 31:
        problems.append(f"TIM radio 2 word 31 reads {word:#010x} with station 1,023 asleep"
                        f" and backlogged, expected 0x80000000")
    others = [await env.read(regs.tim_address(radio, 31)) for radio in (0, 1)]
    if any(others):
        problems.append(f"TIM word 31 of radios 0 and 1 reads {others}")
    await env.configure_station(1023, replace(last, sleep=False))
    taken = await batch(env, 2, VI, TXOP_FULL, "station 1,023 awake")
    if taken.sta != 1023 or len(taken.frames) != 2:
        problems.append(f"batch for station {taken.sta} with {len(taken.frames)} MPDUs,"
                        f" expected station 1,023 with 2")
    await complete(env, 2, taken)
    await wait_for(env, lambda: all_returned(env, asleep), 2000, "station 1,023 records")
    await env.cycles(SETTLE_PER * 1024 + SETTLE_BASE + 64)
    word = await env.read(regs.tim_address(2, 31))
    if word:
        problems.append(f"TIM radio 2 word 31 reads {word:#010x} once station 1,023 is drained")
    await finish(env)
    assert not problems, "; ".join(problems)


# ============================================================================
# Time base and interrupt status (sections 10.2, 10.7)
# ============================================================================

@spec_test("timebase")
async def time_base_and_irq(dut):
    """NOW_US at TICK_DIV 1,023 and 1 keeps its count, IRQ_STATUS clears bit by bit."""
    env = await start(dut, watchdog_cycles=100000, enable=False)
    problems = []

    # TICK_DIV 1,023
    await env.set_tick_div(1023)
    before = await env.read(regs.NOW_US)
    start_cycle = env.cycle
    await env.wait_cycles(20 * 1023)
    after = await env.read(regs.NOW_US)
    span = env.cycle - start_cycle
    if not span // 1023 - 1 <= after - before <= span // 1023 + 1:
        problems.append(f"TICK_DIV 1,023: NOW_US rose by {after - before} in {span} cycles")

    # TICK_DIV 1 keeps the count
    read_cycle = env.cycle
    await env.set_tick_div(1)
    changed, kept, _ = env.model.us_base
    if not after <= kept <= after + 1 + changed - read_cycle:
        problems.append(f"NOW_US {kept} just after TICK_DIV 1, {after} before the change")
    start_cycle = env.cycle
    await env.wait_cycles(1000)
    later = await env.read(regs.NOW_US)
    span = env.cycle - start_cycle
    if not span - 4 <= later - kept <= span + 4 + start_cycle - changed:
        problems.append(f"TICK_DIV 1: NOW_US rose by {later - kept} in {span} cycles")
    await env.set_tick_div(480)

    # IRQ_STATUS bits clear one at a time
    env.send(70, 0, 0)
    await env.ingress_idle()
    await env.cycles(20)
    pending = await env.read(regs.IRQ_STATUS)
    if pending != 0b101:
        problems.append(f"IRQ_STATUS {pending:#x} after an invalid descriptor, expected 0x5")
    await env.write(regs.IRQ_STATUS, 0)
    await env.write(regs.IRQ_ENABLE, 0b001)
    await env.cycles(IRQ_SETTLE)
    held = await env.read(regs.IRQ_STATUS)
    irq_one = int(dut.irq.value)
    await env.write(regs.IRQ_STATUS, 0b100)
    cleared = await env.read(regs.IRQ_STATUS)
    await env.write(regs.IRQ_ENABLE, 0b100)
    await env.cycles(IRQ_SETTLE)
    irq_two = int(dut.irq.value)
    await env.write(regs.IRQ_STATUS, 0b001)
    await env.write(regs.IRQ_ENABLE, 0b001)
    await env.cycles(IRQ_SETTLE)
    irq_three = int(dut.irq.value)
    final = await env.read(regs.IRQ_STATUS)
    seen = (held, irq_one, cleared, irq_two, irq_three, final)
    if seen != (0b101, 1, 0b001, 0, 0, 0):
        problems.append(f"IRQ_STATUS and o_irq through the clears {seen}, expected"
                        f" (0x5, 1, 0x1, 0, 0, 0)")
    await env.write(regs.IRQ_ENABLE, 0)
    env.model.irq_must = env.model.irq_may = 0
    await env.enable(True)
    await finish(env)
    assert not problems, "; ".join(problems)


# ============================================================================
# Validation at the field limits (section 4.1)
# ============================================================================

@spec_test("validation")
async def validation_limits(dut):
    """Lengths 1 and 11,454 against 0 and 11,455, every class, and stations around NUM_STA."""
    env = await start(dut, watchdog_cycles=80000)
    await env.configure_station(80, station(max_mpdus=16))
    await env.configure_station(81, station(max_mpdus=16))
    await env.set_rates(80, RATE_TOP)
    await env.set_num_sta(81)
    await env.cycles(COMMIT_BOUND + 4)
    cases = [
        ("length 1",                  env.send(80, 0, 1),          OK),
        ("length 11,454",             env.send(80, 0, 11454),      OK),
        ("length 0",                  env.send(80, 0, 0),          INVALID),
        ("length 11,455",             env.send(80, 0, 11455),      INVALID),
        ("class 3",                   env.send(80, 0, 100, 3),     INVALID),
        ("management",                env.send(80, 0, 100, MGMT),  OK),
        ("EAPOL",                     env.send(80, 0, 100, 2),     OK),
        ("station NUM_STA, enabled",  env.send(81, 0, 100),        INVALID),
        ("station 1,023, not enabled", env.send(1023, 0, 100),     INVALID),
    ]
    await env.ingress_idle()
    served = [desc for _, desc, want in cases if want == OK]
    while any(state(env, desc).state in ("queued", "retry") for desc in served):
        taken = await batch(env, 0, BE, TXOP_FULL, "valid descriptors")
        await complete(env, 0, taken)
    await wait_for(env, lambda: all_returned(env, [desc for _, desc, _ in cases]), 2000,
                   "records of the validation cases")
    rows, problems = [], []
    for name, desc, want in cases:
        seen = STATUS_NAME[status(env, desc)]
        rows.append((name, seen))
        if seen != STATUS_NAME[want]:
            problems.append(f"{name}: {seen}, expected {STATUS_NAME[want]}")
    env.report("validation limits", rows)
    await env.set_num_sta(1024)
    await finish(env)
    assert not problems, "; ".join(problems)


# ============================================================================
# Register fields at their limits (sections 10.2 to 10.4)
# ============================================================================

AC_FIELDS = (regs.AC_TXOP, regs.AC_QUANTUM, regs.AC_LIFETIME, regs.AC_RETRY, regs.AC_ALPHA)


async def load_ac(env, ac):
    await env.write(regs.AC_CMD, ac | regs.AC_LOAD)
    return [await env.read(address) for address in AC_FIELDS]


@spec_test("registers")
async def register_limits(dut):
    """Full-width values and values of 1 through plain, AC and station registers."""
    env = await start(dut, watchdog_cycles=60000, enable=False)
    problems = []

    # Plain registers
    for address, value, restore in ((regs.NUM_STA, 1, 1024), (regs.NUM_STA, 1024, 1024),
                                    (regs.TICK_DIV, 1023, 480), (regs.TICK_DIV, 1, 480),
                                    (regs.HEADROOM, 16383, 64), (regs.HEADROOM, 0, 64),
                                    (regs.OVERHEAD[2], 65535, 640), (regs.OVERHEAD[0], 0, 640)):
        await env.write(address, value)
        seen = await env.read(address)
        if seen != value:
            problems.append(f"register {address:#05x} reads {seen} after a write of {value}")
        await env.write(address, restore)

    # AC parameters at both ends, committed and loaded back
    for ac, values, fields in (
            (VO, dict(txop=TXOP_FIELD, quantum=65535, lifetime=32767, retry=15, alpha=-8),
             [TXOP_FIELD, 65535, 32767, 15, 8]),
            (BK, dict(txop=1, quantum=1, lifetime=1, retry=1, alpha=7), [1, 1, 1, 1, 7])):
        await env.configure_ac(ac, **values)
        for address in AC_FIELDS:
            await env.write(address, 0)
        seen = await load_ac(env, ac)
        if seen != fields:
            problems.append(f"AC {ac} loads {seen} after a commit of {fields}")
    await env.configure_ac(VO, txop=64000, quantum=4000, lifetime=0, retry=7, alpha=0)
    await env.configure_ac(BK, txop=64000, quantum=4000, lifetime=0, retry=7, alpha=0)
    seen = await load_ac(env, BE)
    if seen != [64000, 4000, 0, 7, 0]:
        problems.append(f"AC 1 loads {seen}, the reset values are [64000, 4000, 0, 7, 0]")

    # Station staging registers at full width
    for address, value in ((regs.STA_CFG, 0xF1F), (regs.STA_BYTES, (1 << 24) - 1),
                           (regs.STA_MPDUS, 1024), (regs.STA_WIN, 0xAAAA),
                           (regs.STA_TWT_START, 0xFFFFFFFF), (regs.STA_TWT_DUR, 0xFFFFFFFF),
                           (regs.STA_TWT_INT, 0xFFFFFFFF)):
        await env.write(address, value)
        env.staged[address] = value
        seen = await env.read(address)
        if seen != value:
            problems.append(f"staging register {address:#05x} reads {seen:#x} after {value:#x}")

    # Station commits at the edges of the refusal rules
    edge = station(radios=0b111, weight=15, max_mpdus=1024, win=(2, 1, 0, 2, 1, 0, 2, 1),
                   twt_start=1000, twt_duration=500, twt_interval=500)
    await env.configure_station(1023, edge)
    await env.configure_station(1022, replace(edge, twt_interval=499))
    await env.set_num_sta(100)
    await env.configure_station(99, replace(edge, twt_duration=0, twt_interval=0))
    await env.configure_station(100, replace(edge, twt_duration=0, twt_interval=0))
    await env.set_num_sta(1024)
    await env.configure_station(1023, replace(edge, enable=False))
    await env.configure_station(99, replace(edge, enable=False))
    await env.enable(True)
    await finish(env)
    assert not problems, "; ".join(problems)


# ============================================================================
# TWT service periods (sections 7.6, 8.3)
# ============================================================================

TWT_TICK     = 8
TWT_NUM_STA  = 16
TWT_INTERVAL = 1000
TWT_DURATION = 400
TWT_LEAD     = 64
TWT_STARTUP  = 8 * TWT_NUM_STA + 64
TWT_SETTLE   = 4 * TWT_NUM_STA + 64
TWT_SWEEP    = 4 * TWT_NUM_STA


async def poll(env, radio, ac, until, gap, log):
    """Request every gap cycles until a cycle, completing each batch at once."""
    while env.cycle < until:
        request_cycle, _, taken = await env.radios[radio].request(ac, TXOP_FULL)
        log.append((request_cycle, taken.sta if taken else None))
        if taken:
            await complete(env, radio, taken)
        await env.cycles(gap)


@spec_test("twt")
async def twt_periods(dut):
    """A start in the future, the lead before the end, the next period, a period under LEAD_US.

    NUM_STA 16 and TICK_DIV 8 give a start bound of 192 cycles and a lead of
    512 cycles. Station 5 has its first period 200 us ahead, station 6 a
    period of 60 us, station 7 a start 20 intervals in the past across the
    wrap of the 32-bit time.
    """
    env = await start(dut, watchdog_cycles=200000)
    await env.set_num_sta(TWT_NUM_STA)
    await env.set_tick_div(TWT_TICK)
    _, now, _ = env.model.us_base
    first = now + 200
    period = dict(twt_duration=TWT_DURATION, twt_interval=TWT_INTERVAL)
    cfg5 = await env.configure_station(5, station(max_mpdus=1, twt_start=first, **period))
    cfg6 = await env.configure_station(6, station(radios=0b010, max_mpdus=1, twt_start=first,
                                                  twt_duration=60, twt_interval=100))
    await env.set_rates(5, RATE_TOP)
    await env.set_rates(6, RATE_TOP)
    for _ in range(100):
        env.send(5, 0, 100)
    for _ in range(4):
        env.send(6, 0, 100)
    await env.ingress_idle()

    # Two periods of station 5, and station 6 throughout
    base_cycle, base_us, _ = env.model.us_base
    start_cycle = base_cycle + (first - base_us) * TWT_TICK
    until = start_cycle + (TWT_INTERVAL + TWT_DURATION) * TWT_TICK
    log5, log6 = [], []
    other = cocotb.start_soon(poll(env, 1, BE, until, 97, log6))
    await poll(env, 0, BE, until, 24, log5)
    await other

    problems = []
    starts = [start_cycle, start_cycle + TWT_INTERVAL * TWT_TICK]
    lead_ends = [cycle + (TWT_DURATION - TWT_LEAD) * TWT_TICK for cycle in starts]
    slack = 2 * TWT_TICK + 4
    for request_cycle, sta in log5:
        if sta is None:
            continue
        outside = request_cycle < starts[0] - slack or \
            lead_ends[0] + TWT_SWEEP + TWT_SETTLE + slack < request_cycle < starts[1] - slack
        if outside:
            problems.append(f"station 5 batch at cycle {request_cycle}, periods from"
                            f" {starts} with lead ends {lead_ends}")
            break
    delays = []
    for index, begin in enumerate(starts):
        served = [cycle for cycle, sta in log5 if sta == 5 and cycle >= begin - slack]
        delays.append(served[0] - begin if served else None)
        if not served or served[0] > begin + TWT_STARTUP + 24 + slack:
            problems.append(f"period {index} of station 5 from cycle {begin}: first batch at"
                            f" {served[0] if served else None}, bound {TWT_STARTUP} cycles")
    if any(sta is not None for _, sta in log6):
        problems.append("station 6 with a period of 60 us was served")
    rows = [("station 5 batches", sum(1 for _, sta in log5 if sta == 5)),
            ("station 5 requests", len(log5)), ("station 6 requests", len(log6)),
            ("period starts", starts), ("lead ends", lead_ends),
            ("first batch after each start", delays)]

    # A start 20 intervals back, across the wrap of NOW_US
    now = await env.read(regs.NOW_US)
    back = (now - 20 * TWT_INTERVAL - 30) % (1 << 32)
    for _ in range(20):
        env.send(7, 0, 100)
    await env.configure_station(7, station(radios=0b100, max_mpdus=1, twt_start=back,
                                           **period))
    commit = env.cycle
    await env.set_rates(7, RATE_TOP)
    log7 = []
    await poll(env, 2, BE, commit + 4000, 24, log7)
    served = [cycle for cycle, sta in log7 if sta == 7]
    bound = TWT_SETTLE + TWT_STARTUP + 70 + slack
    rows.append(("station 7 first batch after its commit",
                 served[0] - commit if served else None))
    if not served or served[0] - commit > bound:
        problems.append(f"station 7, 30 us into a period 20 intervals after its start: first"
                        f" batch {served[0] - commit if served else None} cycles after the"
                        f" commit, bound {bound}")
    env.report("TWT periods", rows)

    for sta, cfg in ((5, cfg5), (6, cfg6)):
        await env.configure_station(sta, replace(cfg, twt_duration=0, twt_interval=0))
    await env.configure_station(7, station(radios=0b100, max_mpdus=1))
    await env.set_tick_div(480)
    await finish(env)
    assert not problems, "; ".join(problems)


# ============================================================================
# Two BlockAckReq requests per radio (section 6.4)
# ============================================================================

@spec_test("bar")
async def bar_slots(dut):
    """Three queues reach the retry limit while radio 0 holds i_bar_ready low.

    Two requests wait in the radio's slots. Under section 6.4 as mended, the
    third queue's request is issued once the radio has room, with the window
    start in force, and the queue's next completion, which acknowledges its
    frame, issues none.
    """
    env = await start(dut, watchdog_cycles=80000)
    await env.configure_ac(VI, retry=1)
    stations = (90, 91, 92)
    for sta in stations:
        await env.configure_station(sta, station(max_mpdus=4))
        await env.set_rate(0, sta, 20000)
    await env.rate_source.wait()
    await env.cycles(70)
    radio = env.radios[0]
    radio.bar.pause = True
    problems = []

    for sta in stations:
        desc = env.send(sta, 4, 200)
        await env.ingress_idle()
        taken = await batch(env, 0, VI, TXOP_FULL, f"station {sta}")
        await complete(env, 0, taken, lost=taken.sns)
        await wait_for(env, lambda: status(env, desc) is not None, 2000,
                       f"record of station {sta}")
    await env.cycles(200)
    radio.bar.pause = False
    await env.cycles(200)
    held = [(bar.sta, bar.tid, bar.ssn) for index, bar, _ in env.watch.bars if index == 0]
    if held != [(90, 4, 1), (91, 4, 1), (92, 4, 1)]:
        problems.append(f"requests after i_bar_ready rose {held}, expected (90, 4, 1),"
                        f" (91, 4, 1) and (92, 4, 1)")

    # The next completion of the third queue acknowledges its frame and issues none
    desc = env.send(92, 4, 200)
    await env.ingress_idle()
    taken = await batch(env, 0, VI, TXOP_FULL, "station 92 again")
    await complete(env, 0, taken)
    await wait_for(env, lambda: status(env, desc) is not None, 2000, "record of station 92")
    await env.cycles(200)
    later = [(bar.sta, bar.tid, bar.ssn) for index, bar, _ in env.watch.bars if index == 0]
    env.report("BlockAckReq requests of radio 0", [("held", held), ("after", later)])
    if later[len(held):] != []:
        problems.append(f"requests after the next completion of station 92"
                        f" {later[len(held):]}, expected none")
    await finish(env)
    assert not problems, "; ".join(problems)


# ============================================================================
# Counter commands against increments (sections 10.5, 11)
# ============================================================================

RACE_OFFSETS = 40


async def command_after_send(env, sta, word, wait):
    """One admitted descriptor, then a counter command wait cycles later.

    Returns the offset of the command's APB access from the ingress handshake.
    """
    desc = env.send(sta, 0, 100)
    if wait:
        await env.cycles(wait)
    await env.write(regs.CNT_CMD, word)
    await env.cycles(1)
    access = max(cycle for cycle, write, address, _ in env.watch.apb
                 if write and address == regs.CNT_CMD)
    await env.ingress_idle()
    return access - state(env, desc).cycle


@spec_test("counter_race")
async def counter_races(dut):
    """SNAPSHOT and CLEAR at every offset from 0 to 40 cycles after an admission.

    Station 45 is asleep, so its queue only grows and every increment is an
    admission. A snapshot taken with an increment may miss it, and the next
    snapshot must show it. A clear taken with an increment leaves 0 or 1.
    """
    env = await start(dut, watchdog_cycles=200000)
    cfg = await env.configure_station(45, station(sleep=True))
    snapshot_word = 45 | BE << 10 | regs.CNT_SNAPSHOT
    clear_word = 45 | BE << 10 | regs.CNT_CLEAR
    problems, offsets = [], set()

    # Snapshot racing an admission
    count = 0
    for wait in range(RACE_OFFSETS):
        offset = await command_after_send(env, 45, snapshot_word, wait)
        offsets.add(offset)
        count += 1
        during = await env.read(regs.CNT_ENQ_LO)
        await env.cycles(2 * COUNT_BOUND)
        after = (await env.snapshot(45, BE))[0]
        if during not in (count - 1, count) or after != count:
            problems.append(f"snapshot {offset} cycles after admission {count}: {during}, then"
                            f" {after}")
    snapshot_offsets = sorted(offsets)

    # Clear racing an admission
    offsets = set()
    for wait in range(RACE_OFFSETS):
        offset = await command_after_send(env, 45, clear_word, wait)
        offsets.add(offset)
        await env.cycles(2 * COUNT_BOUND)
        after = (await env.snapshot(45, BE))[0]
        if after not in (0, 1) or (offset >= COUNT_BOUND and after != 0):
            problems.append(f"clear {offset} cycles after an admission leaves {after}")
    env.report("counter commands against an admission",
               [("snapshot offsets", f"{snapshot_offsets[0]} to {snapshot_offsets[-1]}"),
                ("clear offsets", f"{min(offsets)} to {max(offsets)}"),
                ("problems", len(problems))])

    # Serve the queue, then clear so that the model's count starts again from zero
    await env.configure_station(45, replace(cfg, sleep=False))
    await env.start_radios(acs=(BE,), txop=(TXOP_FULL, TXOP_FULL), loss=0.0, ssn_shift=0.0)
    await env.drain(limit=100000)
    await env.clear_counters(45, BE)
    await env.check_quiescent()
    env.watch.check()
    assert not problems, "; ".join(problems[:8])


# ============================================================================
# Blocks held by a queue with scattered retries (section 4.3)
# ============================================================================

def block_bound(count):
    return -(-count // 4) + 3 if count else 0


async def blocks_in_use(env, released):
    await wait_for(env, lambda: all_returned(env, released), 4000, "completion records")
    await env.cycles(100)
    return 16384 - await env.free_blocks()


@spec_test("blocks")
async def block_bounds(dut):
    """A queue of n descriptors holds at most ceil(n / 4) + 3 blocks after scattered losses.

    Each case is one station with batches of 64 from a longer queue, whose
    completions lose every second, third or fourth frame. A second batch
    takes the retries and new frames and loses every second frame again.
    """
    env = await start(dut, watchdog_cycles=150000)
    cases = [
        # station, frames, lost offsets of the first batch, of the second
        (100, 100, lambda k: k % 2 == 1, lambda k: k % 2 == 0),
        (101, 100, lambda k: k % 4 == 3, lambda k: k % 2 == 1),
        (102, 200, lambda k: k % 3 == 0, lambda k: k % 2 == 0),
        (103, 64, lambda k: k in (0, 63), lambda k: False),
    ]
    rows, problems = [], []
    for sta, count, first_loss, second_loss in cases:
        await env.configure_station(sta, station(max_mpdus=64))
        await env.set_rate(0, sta, RATE_TOP)
        await env.rate_source.wait()
        await env.cycles(70)
        descs = [env.send(sta, 0, 100) for _ in range(count)]
        await env.ingress_idle()
        await env.cycles(100)
        used = [16384 - await env.free_blocks()]
        for loss in (first_loss, second_loss):
            taken = await batch(env, 0, BE, TXOP_FULL, f"station {sta}")
            lost = [frame.sn for index, frame in enumerate(taken.frames) if loss(index)]
            await complete(env, 0, taken, lost=lost)
            acked = [frame.desc for frame in taken.frames if frame.sn not in lost]
            used.append(await blocks_in_use(env, acked))
        held = [sum(1 for desc in descs if status(env, desc) is None)]
        bounds = [block_bound(count), None, block_bound(held[0])]
        bounds[1] = block_bound(count - (64 - sum(1 for k in range(64) if first_loss(k))))
        rows.append((f"station {sta}, {count} frames", f"blocks {used}, bounds {bounds}"))
        for seen, bound in zip(used, bounds):
            if seen > bound:
                problems.append(f"station {sta}: {seen} blocks in use, at most {bound} allowed"
                                f" (blocks {used}, bounds {bounds})")
                break
        while not all_returned(env, descs):
            if not any(state(env, desc).state in ("queued", "retry") for desc in descs):
                await env.cycles(16)
                continue
            taken = await batch(env, 0, BE, TXOP_FULL, f"station {sta} drain")
            await complete(env, 0, taken)
        empty_queue = await blocks_in_use(env, descs)
        if empty_queue:
            problems.append(f"station {sta}: {empty_queue} blocks in use with its queue empty")
    env.report("blocks held by one queue", rows)
    await finish(env)
    assert not problems, "; ".join(problems)


# ============================================================================
# Aging sweep of a sleeping station (sections 5.3, 8.2, 10.6)
# ============================================================================

SWEEP_NUM_STA = 16
SWEEP_FRAMES  = 100
SWEEP_VISIT   = 64


def sweep_pass(opened, released):
    return 16 * SWEEP_NUM_STA + 64 * opened + 2 * released


async def sweep_case(dut, traffic):
    """A sleeping station's frames expire within the pass times, and its TIM bit then clears.

    TICK_DIV 1 and a BE lifetime of 1 time unit expire the frames 2,048 to
    3,072 cycles after admission. The bound allows one pass missed and one
    pass per 64 frames released, plus a cycle per record. With traffic,
    station 10 is served for VI on radio 0 throughout.
    """
    env = await start(dut, watchdog_cycles=150000)
    await env.set_num_sta(SWEEP_NUM_STA)
    await env.set_tick_div(1)
    await env.configure_ac(BE, lifetime=1)
    cfg = await env.configure_station(9, station(sleep=True))
    await env.set_rates(9, RATE_TOP)
    if traffic:
        await env.configure_station(10, station(max_mpdus=8))
        await env.set_rates(10, 20000)
        for _ in range(1000):
            env.send(10, 4, 200)
        await env.ingress_idle()
        await env.start_radios(acs=(VI,), txop=(TXOP_FULL, TXOP_FULL), loss=0.1, delay=(20, 200))

    # Admit just after a time unit starts
    while (await env.read(regs.NOW_US)) % 1024 > 600:
        await env.cycles(64)
    now = await env.read(regs.NOW_US)
    unit = now // 1024
    descs = [env.send(9, 0, 100) for _ in range(SWEEP_FRAMES)]
    await env.ingress_idle()
    assert (await env.read(regs.NOW_US)) // 1024 == unit, "admission crossed a time unit"
    await env.cycles(SETTLE_PER * SWEEP_NUM_STA + SETTLE_BASE + 16)
    tim_before = await env.read(regs.tim_address(0, 0))

    # Expiry and release
    base_cycle, base_us = env.cycle, await env.read(regs.NOW_US)
    expiry = base_cycle + (unit + 2) * 1024 - base_us
    visits = -(-SWEEP_FRAMES // SWEEP_VISIT)
    bound = sweep_pass(1, SWEEP_VISIT) * (visits + 1) + SWEEP_FRAMES + 2
    limit = expiry + bound - env.cycle + 2000
    await wait_for(env, lambda: all_returned(env, descs), limit, "EXPIRED records")
    cycles = [state(env, desc).returned_cycle - expiry for desc in descs]
    statuses = Counter(STATUS_NAME[status(env, desc)] for desc in descs)
    last = max(state(env, desc).returned_cycle for desc in descs)
    await env.cycles(max(0, last + SETTLE_PER * SWEEP_NUM_STA + SETTLE_BASE - env.cycle))
    tim_after = await env.read(regs.tim_address(0, 0))
    busy = bool(env.model.frames_of((10, 4)))
    env.report("aging sweep of a sleeping station", [
        ("station 10 still served at the TIM read", busy),
        ("records", dict(statuses)), ("first and last after expiry", (min(cycles), max(cycles))),
        ("bound", bound), ("TIM word 0 of radio 0 before and after", (tim_before, tim_after))])

    problems = []
    if statuses != Counter({"EXPIRED": SWEEP_FRAMES}):
        problems.append(f"records {dict(statuses)}, expected {SWEEP_FRAMES} EXPIRED")
    if min(cycles) < 0 or max(cycles) > bound:
        problems.append(f"records from {min(cycles)} to {max(cycles)} cycles after the expiry,"
                        f" bound {bound}")
    if tim_before != 1 << 9 or tim_after != 0:
        problems.append(f"TIM bit of station 9 {tim_before:#x} while backlogged and"
                        f" {tim_after:#x} once every frame expired")
    await env.configure_ac(BE, lifetime=0)
    await env.configure_station(9, replace(cfg, sleep=False))
    await env.set_tick_div(480)
    await env.set_num_sta(1024)
    await finish(env)
    assert not problems, "; ".join(problems)


@spec_test("sweep")
async def sweep_sleeper(dut):
    await sweep_case(dut, traffic=False)


@spec_test("sweep_traffic")
async def sweep_sleeper_with_traffic(dut):
    await sweep_case(dut, traffic=True)


# ============================================================================
# Exact tail drop at two ALPHA values (section 4.3)
# ============================================================================

@spec_test("tail_drop")
async def tail_drop_exact(dut):
    """A burst into one sleeping queue with HEADROOM 640 blocks below the total.

    With F - H between 576 and 639 once a block is in use, ALPHA -8 admits
    Q below floor((F - H) / 64) = 9 and ALPHA -7 Q below floor((F - H) / 32)
    = 19, so exactly 9 and 19 descriptors of a burst of 40 are admitted.
    """
    env = await start(dut, watchdog_cycles=100000)
    await env.set_headroom(16384 - 640)
    await env.configure_ac(BE, alpha=-8)
    await env.configure_ac(VO, alpha=-7)
    cfg = await env.configure_station(120, station(sleep=True))
    await env.set_rates(120, RATE_TOP)
    rows, problems = [], []
    for tid, ac, expected in ((0, BE, 9), (6, VO, 19)):
        burst = [env.send(120, tid, 100) for _ in range(40)]
        seen = await snapshot_after(env, 120, ac, await last_ingress(env, burst))
        await wait_for(env, lambda: all(state(env, desc).state != "releasing" and
                                        (status(env, desc) is not None or
                                         state(env, desc).state == "queued")
                                        for desc in burst), 400, "drop records")
        dropped = [index for index, desc in enumerate(burst) if status(env, desc) is not None]
        rows.append((f"ALPHA of AC {ac}", f"{40 - len(dropped)} admitted, first drop at"
                     f" {dropped[0] if dropped else None}, counters {seen[:2]}"))
        if dropped != list(range(expected, 40)) or seen[:2] != [expected, 40 - expected]:
            problems.append(f"AC {ac}: dropped burst positions {dropped[:3]}..., counters"
                            f" {seen[:2]}, expected the first {expected} admitted")
    env.report("tail drop", rows)
    await env.set_headroom(64)
    await env.configure_ac(BE, alpha=0)
    await env.configure_ac(VO, alpha=0)
    await env.configure_station(120, replace(cfg, sleep=False))
    await finish(env)
    assert not problems, "; ".join(problems)


# ============================================================================
# Commits, rate updates and deletes at their exact bounds (sections 8.1, 8.5, 8.6)
# ============================================================================

async def request_at(env, radio, ac, txop, target):
    """A request whose handshake falls in cycle target, with the radio idle."""
    dut = env.dut
    port = env.radios[radio]
    while True:
        await RisingEdge(dut.clk)
        cycle = int(dut.cycle.value)
        assert cycle < target, f"cycle {target} for the request already passed"
        if cycle == target - 1:
            break
    port.req_data.value = (ac << 18) | txop
    port.req_valid.value = 1
    request_cycle, beats, taken = await port.finish_request(ac, txop)
    assert request_cycle == target, f"request handshake at {request_cycle}, aimed at {target}"
    return beats, taken


def last_access(env, address):
    return max(cycle for cycle, write, where, _ in env.watch.apb if write and where == address)


@spec_test("bounds")
async def commit_bounds(dut):
    """Requests 16 cycles after station and AC commits and a delete, 64 after a rate update."""
    env = await start(dut, watchdog_cycles=100000)
    problems, rows = [], []

    # Rate update, 64 cycles
    await env.configure_station(110, station(max_mpdus=1))
    env.send(110, 0, 2040)
    await env.ingress_idle()
    await env.cycles(SETTLE_PER * 1024 + SETTLE_BASE)
    await env.set_rate(0, 110, RATE_TOP)
    await env.rate_source.wait()
    await env.cycles(2)
    update = env.model.rate(110, 0).changes[-1][0]
    beats, taken = await request_at(env, 0, BE, 656, update + 64)
    rows.append(("request 64 cycles after a rate update", f"reason {reason(beats)}"))
    if taken is None:
        problems.append(f"request 64 cycles after the rate update: reason {reason(beats)},"
                        f" a frame of cost 2,044 fits B1 2,047 at code 65,535")
    else:
        await complete(env, 0, taken)

    # Station commit, 16 cycles
    cfg = await env.configure_station(111, station(max_mpdus=8))
    await env.set_rate(0, 111, RATE_TOP)
    await env.rate_source.wait()
    frames = [env.send(111, 0, 100) for _ in range(8)]
    await env.ingress_idle()
    await env.cycles(SETTLE_PER * 1024 + SETTLE_BASE)
    await env.configure_station(111, replace(cfg, max_mpdus=2))
    await env.cycles(1)
    commit = last_access(env, regs.STA_CMD)
    beats, taken = await request_at(env, 0, BE, TXOP_FULL, commit + COMMIT_BOUND)
    size = len(taken.frames) if taken else None
    rows.append(("request 16 cycles after an MPDU limit of 2", f"{size} MPDUs"))
    if size != 2:
        problems.append(f"request 16 cycles after a commit of MPDU limit 2: {size} MPDUs,"
                        f" reason {reason(beats)}")
    if taken:
        await complete(env, 0, taken)

    # AC commit, 16 cycles: a TXOP limit of 656 leaves B1 2,047 for a cost of 2,048
    await env.configure_station(111, cfg)
    await serve_all(env, 0, BE, frames, "station 111")
    env.send(111, 0, 2041)
    await env.ingress_idle()
    await env.cycles(SETTLE_PER * 1024 + SETTLE_BASE)
    await env.configure_ac(BE, txop=656)
    await env.cycles(1)
    commit = last_access(env, regs.AC_CMD)
    beats, taken = await request_at(env, 0, BE, TXOP_FULL, commit + COMMIT_BOUND)
    rows.append(("request 16 cycles after a TXOP limit of 656", f"reason {reason(beats)}"))
    if taken is not None or reason(beats) != TXOP_SHORT:
        problems.append(f"request 16 cycles after a TXOP limit commit of 656: reason"
                        f" {reason(beats)}, expected TXOP_SHORT")
        if taken:
            await complete(env, 0, taken)
    await env.configure_ac(BE, txop=TXOP_FULL)

    # Delete, 16 cycles
    await env.cycles(COMMIT_BOUND + 4)
    await env.delete_station(111)
    await env.cycles(1)
    delete = last_access(env, regs.STA_CMD)
    beats, taken = await request_at(env, 0, BE, TXOP_FULL, delete + COMMIT_BOUND)
    rows.append(("request 16 cycles after a delete", f"reason {reason(beats)}"))
    if taken is not None or reason(beats) != NO_STATION:
        problems.append(f"request 16 cycles after a delete: reason {reason(beats)}")
        if taken:
            await complete(env, 0, taken)
    await env.wait_delete(111)
    env.report("exact bounds", rows)
    await finish(env)
    assert not problems, "; ".join(problems)


# ============================================================================
# Validation against enable and disable commits (section 8.1)
# ============================================================================

async def stream_around(env, sta, address, action, count=40):
    """Back-to-back descriptors with an APB action in the middle; (offset, desc) pairs."""
    descs = [env.send(sta, 0, 100) for _ in range(count)]
    await env.cycles(8)
    await action()
    await env.cycles(1)
    access = last_access(env, address)
    await env.ingress_idle()
    return [(state(env, desc).cycle - access, desc) for desc in descs]


@spec_test("enable")
async def enable_bounds(dut):
    """Descriptors 16 cycles or more after an enable commit are valid, after a disable invalid."""
    env = await start(dut, watchdog_cycles=100000)
    cfg = station(max_mpdus=64)
    await env.configure_station(115, replace(cfg, enable=False, sleep=True))
    await env.set_rates(115, RATE_TOP)
    problems, rows = [], []

    async def enable():
        await env.configure_station(115, replace(cfg, sleep=True))

    async def disable():
        await env.configure_station(115, replace(cfg, enable=False, sleep=True))

    for name, action, late_invalid in (("enable", enable, False), ("disable", disable, True)):
        pairs = await stream_around(env, 115, regs.STA_CMD, action)
        await wait_for(env, lambda: all(status(env, desc) is not None or
                                        state(env, desc).state == "queued"
                                        for _, desc in pairs), 400, "records")
        late = [(offset, status(env, desc)) for offset, desc in pairs if offset >= COMMIT_BOUND]
        early = [offset for offset, desc in pairs if offset < 0]
        wrong = [offset for offset, code in late if (code == INVALID) != late_invalid]
        rows.append((name, f"offsets {pairs[0][0]} to {pairs[-1][0]}, {len(late)} at 16 or"
                     f" more, {len(wrong)} wrong"))
        if wrong or not late or not early:
            problems.append(f"{name}: descriptors at offsets {wrong[:6]} judged wrongly"
                            f" ({len(late)} at 16 cycles or more, {len(early)} before)")
    env.report("validation against station commits", rows)
    await env.configure_station(115, cfg)
    await finish(env)
    assert not problems, "; ".join(problems)


# ============================================================================
# Linking bounds after a queue event, a mask change and a wake (sections 5.2, 7.4, 7.6)
# ============================================================================

def settle_bound(num_sta):
    return SETTLE_PER * num_sta + SETTLE_BASE


async def linked_by(env, radio, origin, num_sta, what, rows, problems, visible=0):
    bound = visible + settle_bound(num_sta) + PRESENTED
    beats, taken = await request_at(env, radio, BE, TXOP_FULL, origin + bound)
    rows.append((what, f"request {bound} cycles after, reason {reason(beats)}"))
    if taken is None:
        problems.append(f"{what}: request {bound} cycles after answered with reason"
                        f" {reason(beats)}")
        return None
    await complete(env, radio, taken)
    return taken


@spec_test("linking")
async def linking_bounds(dut):
    """A request at the bound after the event that makes a station servable gets its batch."""
    env = await start(dut, watchdog_cycles=100000)
    rows, problems = [], []

    # Enqueue to an empty queue, NUM_STA 16 and 1,024
    for num_sta, sta in ((16, 3), (1024, 1023)):
        await env.set_num_sta(num_sta)
        await env.configure_station(sta, station(max_mpdus=8))
        await env.set_rates(sta, RATE_TOP)
        await env.cycles(settle_bound(num_sta))
        desc = env.send(sta, 0, 100)
        await env.ingress_idle()
        await linked_by(env, 0, state(env, desc).cycle, num_sta,
                        f"enqueue to station {sta}, NUM_STA {num_sta}", rows, problems,
                        visible=VISIBLE)
        await wait_for(env, lambda: all_returned(env, [desc]), 2000, "record")

    # Radio added to the mask of a backlogged station, radio 0 never asks
    cfg = await env.configure_station(1022, station(radios=0b001, max_mpdus=2))
    await env.set_rates(1022, RATE_TOP)
    descs = [env.send(1022, 0, 100) for _ in range(8)]
    await env.ingress_idle()
    await env.cycles(settle_bound(1024))
    await env.configure_station(1022, replace(cfg, radios=0b010))
    await env.cycles(1)
    await linked_by(env, 1, last_access(env, regs.STA_CMD), 1024,
                    "radio 1 given to a backlogged station", rows, problems)

    # Wake
    await env.configure_station(1022, replace(cfg, radios=0b010, sleep=True))
    await env.cycles(settle_bound(1024) + 2000)
    await env.configure_station(1022, replace(cfg, radios=0b010))
    await env.cycles(1)
    await linked_by(env, 1, last_access(env, regs.STA_CMD), 1024,
                    "sleeping station woken", rows, problems)
    env.report("linking bounds", rows)
    await serve_all(env, 1, BE, descs, "station 1,022")
    await finish(env)
    assert not problems, "; ".join(problems)


SLEEPERS = 1000


@spec_test("linking_load")
async def linking_under_load(dut):
    """The enqueue that makes station 1,023 servable comes last of 1,001 queue events.

    Stations 0 to 999 sleep on radio 0 and each receives one descriptor just
    before station 1,023 does, so the ring updates of 1,000 events wait ahead
    of the one that links station 1,023. The settle bound still holds.
    """
    env = await start(dut, watchdog_cycles=400000)
    sleeper = station(sleep=True, max_mpdus=1)
    for sta in range(SLEEPERS):
        await env.configure_station(sta, sleeper)
    await env.configure_station(1023, station(max_mpdus=8))
    await env.set_rates(1023, RATE_TOP)
    await env.cycles(settle_bound(1024))
    rows, problems = [], []

    burst = [env.send(sta, 0, 100) for sta in range(SLEEPERS)]
    target = env.send(1023, 0, 100)
    await env.ingress_idle()
    first, last = state(env, burst[0]).cycle, state(env, target).cycle
    rows.append(("queue events", f"{SLEEPERS + 1} in {last - first + 1} cycles"))
    taken = await linked_by(env, 0, last, 1024, "station 1,023 after 1,000 sleepers", rows,
                            problems, visible=VISIBLE)
    if taken is not None and taken.sta != 1023:
        problems.append(f"batch for station {taken.sta}, which sleeps")
    await env.cycles(settle_bound(1024))
    words = [await env.read(regs.tim_address(0, word)) for word in range(32)]
    set_bits = sum(bin(word).count("1") for word in words)
    rows.append(("TIM bits of radio 0", set_bits))
    if set_bits != SLEEPERS:
        problems.append(f"{set_bits} TIM bits set on radio 0 with {SLEEPERS} sleepers backlogged")
    env.report("linking under load", rows)

    # A reset discards the sleepers' frames, which would take 1,000 batches to serve
    await env.reset()
    await env.check_quiescent(counters=False)
    env.watch.check()
    assert not problems, "; ".join(problems)


# ============================================================================
# Ingress beats with tlast low and reserved bits set (sections 2.1, 3.1)
# ============================================================================

INGRESS_RESERVED = 1 << 63 | ((1 << 30) - 1) << 66


@spec_test("ingress")
async def ingress_format(dut):
    """Descriptors in frames of 4 beats and with every reserved bit set are each taken alone."""
    env = await start(dut, watchdog_cycles=60000)
    await env.configure_station(130, station(max_mpdus=64))
    await env.set_rates(130, RATE_TOP)
    descs = [env.descriptor(130, 0, 100 + index) for index in range(12)]
    for group in range(3):
        words = [desc.word() | (INGRESS_RESERVED if index % 2 else 0)
                 for index, desc in enumerate(descs[4 * group:4 * group + 4])]
        env.ing.send_nowait(AxiStreamFrame(words))
    await env.ingress_idle()
    await env.cycles(VISIBLE + 16)
    problems = []
    if len(env.ingress_cycles) != 12:
        problems.append(f"{len(env.ingress_cycles)} ingress beats seen, 12 sent")
    taken = await batch(env, 0, BE, TXOP_FULL, "12 descriptors")
    cookies = [frame.desc.cookie for frame in taken.frames]
    if cookies != [desc.cookie for desc in descs]:
        problems.append(f"batch of cookies {cookies}, expected {[desc.cookie for desc in descs]}")
    await complete(env, 0, taken)
    await serve_all(env, 0, BE, descs, "rest of the 12 descriptors")
    statuses = Counter(STATUS_NAME[status(env, desc)] for desc in descs)
    env.report("ingress format", [("beats", len(env.ingress_cycles)),
                                  ("records", dict(statuses))])
    if statuses != Counter({"OK": 12}):
        problems.append(f"records {dict(statuses)}, expected 12 OK")
    await finish(env)
    assert not problems, "; ".join(problems)


# ============================================================================
# Admission while the egress port is held (sections 4.1, 4.3)
# ============================================================================

# One cycle to decide and one more, the allowance from an offer to its handshake
TAKE_CYCLES   = 2

# A descriptor still offered after this many cycles is held
HELD_CYCLES   = 200

# The specification gives no figure for the restart after a release. Records
# leave one per cycle once the port is free, so a short allowance is taken.
RESUME_CYCLES = 16

FILL_LIMIT    = 2048

HOLD_STA      = 10
EAPOL_STA     = 11
HOLD_NUM_STA  = 64
FAR_STA       = 900
ABOVE_STA     = 100

# Station, TID, class and expected status of the descriptors that fill the egress side
PLAIN_FILL = (
    (FAR_STA, 1, DATA, INVALID),
    (HOLD_STA, 1, CLASS_RSVD, INVALID),
    (HOLD_STA, 1, DATA, DROPPED),
)
LOSSLESS_FILL = (
    (FAR_STA, 0, MGMT, INVALID),
    (HOLD_STA, 1, DATA, DROPPED),
    (ABOVE_STA, 0, EAPOL, INVALID),
)


class IngressWatch:
    """First offer and handshake cycle of every descriptor, by cookie."""

    def __init__(self, env):
        self.env = env
        self.offered = {}
        self.taken = {}
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            if not value_of(dut.ing_tvalid):
                continue
            cookie = value_of(dut.ing_tdata) >> 96
            cycle = value_of(dut.cycle)
            self.offered.setdefault(cookie, cycle)
            if value_of(dut.ing_tready):
                self.taken[cookie] = cycle


class EgressHold:
    """Holds i_egr_tready low and gives the cycle of its release."""

    def __init__(self, env):
        self.env = env

    async def hold(self):
        self.env.egr.pause = True
        await self.env.cycles(2)
        assert not value_of(self.env.dut.egr_tready), "i_egr_tready still high after the hold"
        self.records = len(self.env.egress_cycles)

    async def release(self):
        left = len(self.env.egress_cycles) - self.records
        assert left == 0, f"{left} completion records left while i_egr_tready was held"
        self.env.egr.pause = False
        while not value_of(self.env.dut.egr_tready):
            await RisingEdge(self.env.dut.clk)
        return self.env.cycle


async def offer(env, watch, desc, limit):
    """Offer one descriptor and give its wait in cycles, or None when still held after limit."""
    env.send_word(desc.word())
    while desc.cookie not in watch.offered:
        await RisingEdge(env.dut.clk)
    start_cycle = watch.offered[desc.cookie]
    while desc.cookie not in watch.taken:
        if env.cycle - start_cycle > limit:
            return None
        await RisingEdge(env.dut.clk)
    return watch.taken[desc.cookie] - start_cycle


async def fill(env, watch, kinds, count, expected):
    """Offer fill descriptors one at a time until count are taken or one is held."""
    for index in range(count):
        sta, tid, cls, want = kinds[index % len(kinds)]
        desc = env.descriptor(sta, tid, 100, cls)
        expected[desc.cookie] = (desc, want)
        if await offer(env, watch, desc, HELD_CYCLES) is None:
            return index, desc
    return count, None


async def resume(env, watch, egress, desc):
    """Release the egress port and give the cycles until the held descriptor is taken."""
    released = await egress.release()
    while desc.cookie not in watch.taken:
        if env.cycle - released > HELD_CYCLES:
            return None
        await RisingEdge(env.dut.clk)
    return watch.taken[desc.cookie] - released


def within(wait, bound):
    return wait is not None and wait <= bound


def shown(wait):
    return f"held over {HELD_CYCLES}" if wait is None else f"{wait}"


@spec_test("egress_hold")
async def egress_hold(dut):
    """Lossless descriptors pass records waiting at a held egress port.

    A first fill counts the descriptors taken before the ingress holds one.
    A second fill of as many leaves the management and EAPOL descriptors
    nothing to wait for, and a third with INVALID records of management and
    EAPOL descriptors among them allows a hold. Data descriptors are DROPPED
    with certainty, because with HEADROOM 16,383 and ALPHA -3 on BK the limit
    4 x (F - H) x 2^a rounds down to 0 for every F. Invalid descriptors come
    from stations at or above NUM_STA (64) and from the reserved class.
    """
    env = await start(dut, watchdog_cycles=200000)
    watch = IngressWatch(env)
    egress = EgressHold(env)
    for sta in (HOLD_STA, EAPOL_STA):
        await env.configure_station(sta, station(max_mpdus=16))
        await env.set_rates(sta, RATE_TOP)
    await env.set_num_sta(HOLD_NUM_STA)
    await env.set_headroom(16383)
    await env.configure_ac(BK, alpha=-3)
    await env.cycles(COMMIT_BOUND + 4)
    expected = {}
    rows, problems = [], []

    # Records the egress side takes before the ingress is held
    await egress.hold()
    capacity, stuck = await fill(env, watch, PLAIN_FILL, FILL_LIMIT, expected)
    rows.append(("descriptors taken before the hold", capacity))
    assert stuck is not None, f"ingress still taking after {FILL_LIMIT} records held"
    wait = await resume(env, watch, egress, stuck)
    rows.append(("first fill, restart after the release", shown(wait)))
    if not within(wait, RESUME_CYCLES):
        problems.append(f"first fill: held descriptor taken {shown(wait)} cycles after the"
                        f" release, at most {RESUME_CYCLES} expected")
    await wait_for(env, lambda: not env.model.held_count(), 4 * capacity + 400,
                   "records of the first fill")

    # Lossless descriptors with only invalid and dropped data records waiting
    await egress.hold()
    taken, stuck = await fill(env, watch, PLAIN_FILL, capacity, expected)
    assert stuck is None, f"second fill held after {taken} descriptors, the first took {capacity}"
    await env.cycles(16)
    lossless = [env.descriptor(HOLD_STA, 0, 100, MGMT), env.descriptor(EAPOL_STA, 0, 100, EAPOL)]
    for desc, name in zip(lossless, ("management", "EAPOL")):
        expected[desc.cookie] = (desc, OK)
        wait = await offer(env, watch, desc, HELD_CYCLES)
        rows.append((f"{name} wait, no invalid lossless record waiting", shown(wait)))
        if not within(wait, TAKE_CYCLES):
            problems.append(f"{name} descriptor taken {shown(wait)} cycles after its offer with"
                            f" {capacity} invalid and dropped records waiting, at most"
                            f" {TAKE_CYCLES} expected")
        if wait is None:
            stuck = desc
            break
    if stuck is None:
        further = env.descriptor(FAR_STA, 1, 100)
        expected[further.cookie] = (further, INVALID)
        wait = await offer(env, watch, further, HELD_CYCLES)
        rows.append(("further invalid descriptor", shown(wait)))
        if wait is not None:
            problems.append(f"further invalid descriptor taken after {wait} cycles, the fill"
                            f" did not reproduce the hold")
            stuck = None
        else:
            stuck = further
    if stuck is not None:
        wait = await resume(env, watch, egress, stuck)
        rows.append(("second fill, restart after the release", shown(wait)))
        if not within(wait, RESUME_CYCLES):
            problems.append(f"second fill: held descriptor taken {shown(wait)} cycles after the"
                            f" release, at most {RESUME_CYCLES} expected")
    else:
        await egress.release()
    await env.ingress_idle()
    await wait_for(env, lambda: env.model.held_count() <= len(lossless), 4 * capacity + 400,
                   "records of the second fill")
    never = [desc for desc in lossless if desc.cookie not in env.model.frames]
    assert not never, "; ".join(problems) or f"{len(never)} lossless descriptors never taken"
    await serve_all(env, 0, BE, lossless, "lossless descriptors of the second fill")

    # Invalid records of lossless descriptors among those waiting
    await egress.hold()
    taken, stuck = await fill(env, watch, LOSSLESS_FILL, capacity, expected)
    rows.append(("third fill, descriptors taken", taken))
    lossless = [env.descriptor(HOLD_STA, 0, 100, MGMT), env.descriptor(EAPOL_STA, 0, 100, EAPOL)]
    further = env.descriptor(FAR_STA, 1, 100)
    offered = [("held fill descriptor", stuck)] if stuck is not None else []
    for desc, want, name in zip(lossless + [further], (OK, OK, INVALID),
                                ("management", "EAPOL", "further invalid descriptor")):
        expected[desc.cookie] = (desc, want)
        env.send_word(desc.word())
        offered.append((name, desc))
    await env.cycles(HELD_CYCLES)
    for name, desc in offered:
        wait = None
        if desc.cookie in watch.taken:
            wait = watch.taken[desc.cookie] - watch.offered[desc.cookie]
        rows.append((f"{name} wait, invalid lossless records waiting", shown(wait)))
    offered = [desc for _, desc in offered]
    pending = [desc for desc in offered if desc.cookie not in watch.taken]
    if not pending:
        problems.append("third fill: nothing held at the release, the fill did not reach the"
                        " hold")
        await egress.release()
    else:
        wait = await resume(env, watch, egress, pending[0])
        rows.append(("third fill, restart after the release", shown(wait)))
        if not within(wait, RESUME_CYCLES):
            problems.append(f"third fill: held descriptor taken {shown(wait)} cycles after the"
                            f" release, at most {RESUME_CYCLES} expected")
    await env.ingress_idle()
    await wait_for(env, lambda: env.model.held_count() <= len(lossless), 4 * capacity + 400,
                   "records of the third fill")
    await serve_all(env, 0, BE, lossless, "lossless descriptors of the third fill")

    # Every record once, with the status of sections 4.1 and 4.3
    wrong = Counter()
    for desc, want in expected.values():
        seen = status(env, desc) if desc.cookie in env.model.frames else None
        if seen != want:
            wrong[(STATUS_NAME[want], "none" if seen is None else STATUS_NAME[seen])] += 1
    rows.append(("records checked", len(expected)))
    env.report("admission while the egress port is held", rows)
    for (want, seen), count in sorted(wrong.items()):
        problems.append(f"{count} records {seen}, expected {want}")
    await env.set_num_sta(1024)
    await env.set_headroom(64)
    await env.configure_ac(BK, alpha=0)
    await finish(env)
    assert not problems, "; ".join(problems)


# ============================================================================
# Admission, counters and reset while the egress port is held (sections 4, 10.5, 12)
# ============================================================================

# With HEADROOM 63 blocks below the buffer size, 4 x (F - H) is at most 252, so
# BK data under ALPHA -8 is DROPPED for every F. BE data under ALPHA 7 is
# admitted while F > H, which the model is sure of while fewer than 51 blocks
# are in use, because F can lag by 12.
MIXED_HEADROOM = 16384 - 63
DROP_STA       = 12
DISABLED_STA   = 13
MIXED_AFTER    = 12
COUNTER_ROUNDS = 20
COUNTER_HOLD   = 1000
COUNTER_POST   = 6
RESET_ROUNDS   = 6
RESET_HOLD     = 600

# Station, TID, class and expected status of descriptors returned at once
MIXED_FILL = (
    (FAR_STA, 1, DATA, INVALID),
    (DROP_STA, 1, DATA, DROPPED),
    (DISABLED_STA, 0, MGMT, INVALID),
    (HOLD_STA, 0, CLASS_RSVD, INVALID),
)

# Valid descriptors, all admitted
MIXED_VALID = (
    (HOLD_STA, 0, MGMT, "management"),
    (EAPOL_STA, 0, EAPOL, "EAPOL"),
    (HOLD_STA, 0, DATA, "data"),
)

# One round of the counter case: station, TID, class
COUNTER_ROUND = (
    (HOLD_STA, 0, MGMT), (HOLD_STA, 0, DATA), (EAPOL_STA, 0, EAPOL), (DROP_STA, 1, DATA),
    (HOLD_STA, 0, DATA), (DISABLED_STA, 0, DATA), (HOLD_STA, 0, CLASS_RSVD),
)

# Counter commands in turn: station, AC, command
COUNTER_OPS = (
    (DROP_STA, BK, regs.CNT_SNAPSHOT),
    (EAPOL_STA, BE, regs.CNT_SNAPSHOT),
    (HOLD_STA, BE, regs.CNT_CLEAR),
    (HOLD_STA, BE, regs.CNT_SNAPSHOT),
    (DISABLED_STA, BE, regs.CNT_SNAPSHOT),
)


async def mixed_setup(env):
    for sta in (HOLD_STA, EAPOL_STA, DROP_STA):
        await env.configure_station(sta, station(max_mpdus=64))
        await env.set_rates(sta, RATE_TOP)
    await env.set_num_sta(HOLD_NUM_STA)
    await env.set_headroom(MIXED_HEADROOM)
    await env.configure_ac(BK, alpha=-8)
    await env.configure_ac(BE, alpha=7)
    await env.cycles(COMMIT_BOUND + 4)


def wrong_statuses(env, expected):
    wrong = Counter()
    for desc, want in expected.values():
        seen = status(env, desc) if desc.cookie in env.model.frames else None
        if seen != want:
            wrong[(STATUS_NAME[want], "none" if seen is None else STATUS_NAME[seen])] += 1
    return [f"{count} records {seen}, expected {want}"
            for (want, seen), count in sorted(wrong.items())]


def ownership(env, records_before=0):
    """Problems with the records since records_before against the descriptors taken."""
    records = len(env.egress_cycles) - records_before
    taken = len(env.model.frames)
    if records != taken:
        return [f"{records} completion records for {taken} descriptors taken"]
    return []


async def offer_valid(env, watch, kind, index, waiting, expected, worst, problems):
    """Offer one valid descriptor and note its wait. Gives it when still held."""
    sta, tid, cls, name = kind
    desc = env.descriptor(sta, tid, 100, cls)
    expected[desc.cookie] = (desc, OK)
    wait = await offer(env, watch, desc, HELD_CYCLES)
    if cls != DATA and not within(wait, TAKE_CYCLES):
        problems.append(f"{name} descriptor {index} taken {shown(wait)} cycles after its offer"
                        f" with {waiting} fill records waiting, at most {TAKE_CYCLES} expected")
    if wait is None:
        worst[f"{name} held"] = HELD_CYCLES
        return desc
    worst[name] = max(worst[name], wait)
    await wait_for(env, lambda: desc.cookie in env.model.frames, 16, "ingress monitor", step=1)
    assert cls != DATA or state(env, desc).admitted, \
        f"data descriptor {index} not surely admitted by the model, the set-up is wrong"
    return None


async def valid_after_fill(env, watch, kind, capacity, expected, worst, problems):
    for index in range(MIXED_AFTER):
        held = await offer_valid(env, watch, kind, capacity + index, capacity, expected, worst,
                                 problems)
        if held is not None:
            return held
    return None


async def release_held(env, watch, egress, held, capacity, rows):
    """Release the port, let the held descriptor in and wait for every fill record."""
    if held is None:
        await egress.release()
    else:
        wait = await resume(env, watch, egress, held)
        rows.append(("restart after a release", shown(wait)))
    await env.ingress_idle()
    await wait_for(env, lambda: not env.model.held_count() or all(
        frame.state != RELEASING for frame in env.model.held()), 4 * capacity + 400,
        "fill records")


@spec_test("egress_admit")
async def egress_admission(dut):
    """Valid descriptors pass while invalid and dropped records wait at a held egress port.

    A first fill of descriptors returned at once (INVALID from a station at
    or above NUM_STA, a disabled station and the reserved class, DROPPED BK
    data) counts how many are taken before the ingress holds one. With the
    port held again, as many fill descriptors alternate with management,
    EAPOL and admitted BE data descriptors, and management descriptors
    follow the fill. EAPOL and data descriptors then each follow a fill of
    their own. F stays far above 0, so section 4.3 admits every management
    and EAPOL descriptor, and each must be taken within the ingress pace of
    two cycles. Section 4.3 never holds a data descriptor for a block but
    says nothing of waiting records, so the wait of an admitted data
    descriptor is reported only. The specification gives no number of
    records that may wait, so a fill descriptor beyond the first fill's
    count may wait, and the restart after the release is reported only.
    After the release every descriptor must come back exactly once with the
    status of sections 4.1 and 4.3.
    """
    env = await start(dut, watchdog_cycles=200000)
    watch = IngressWatch(env)
    egress = EgressHold(env)
    await mixed_setup(env)
    expected = {}
    rows, problems = [], []

    # Records the egress side takes before the ingress is held
    await egress.hold()
    capacity, stuck = await fill(env, watch, MIXED_FILL, FILL_LIMIT, expected)
    rows.append(("fill descriptors taken before the hold", capacity))
    assert stuck is not None, f"ingress still taking after {FILL_LIMIT} records held"
    wait = await resume(env, watch, egress, stuck)
    rows.append(("first fill, restart after the release", shown(wait)))
    await wait_for(env, lambda: not env.model.held_count(), 4 * capacity + 400,
                   "records of the first fill")

    # Valid descriptors between fill descriptors, then management after the fill
    await egress.hold()
    worst, held = Counter(), None
    for index in range(capacity):
        kind = MIXED_VALID[index % len(MIXED_VALID)]
        held = await offer_valid(env, watch, kind, index, index, expected, worst, problems)
        if held is not None:
            break
        sta, tid, cls, want = MIXED_FILL[index % len(MIXED_FILL)]
        desc = env.descriptor(sta, tid, 100, cls)
        expected[desc.cookie] = (desc, want)
        assert await offer(env, watch, desc, HELD_CYCLES) is not None, \
            f"fill descriptor {index} held with {index} records waiting, the first fill" \
            f" took {capacity}"
    if held is None:
        held = await valid_after_fill(env, watch, MIXED_VALID[0], capacity, expected, worst,
                                      problems)

    # A further fill descriptor may wait
    if held is None:
        further = env.descriptor(FAR_STA, 1, 100)
        expected[further.cookie] = (further, INVALID)
        wait = await offer(env, watch, further, HELD_CYCLES)
        rows.append(("further fill descriptor wait", shown(wait)))
        if wait is None:
            held = further
    await release_held(env, watch, egress, held, capacity, rows)

    # EAPOL and data after a fill of their own
    for kind in MIXED_VALID[1:]:
        await egress.hold()
        taken, stuck = await fill(env, watch, MIXED_FILL, capacity, expected)
        assert stuck is None, f"fill held after {taken} descriptors, the first took {capacity}"
        held = await valid_after_fill(env, watch, kind, capacity, expected, worst, problems)
        await release_held(env, watch, egress, held, capacity, rows)
    for name, value in sorted(worst.items()):
        if name.endswith("held"):
            rows.append((f"{name} over", value))
        else:
            rows.append((f"longest {name} wait", value))

    # Drain, then every descriptor once with its status
    await env.ingress_idle()
    await finish(env)
    problems += wrong_statuses(env, expected)
    problems += ownership(env)
    rows.append(("records checked", len(expected)))
    env.report("admission with invalid and dropped records waiting", rows)
    assert not problems, "; ".join(problems)


def counter_events(env, sta, ac):
    """Handshake cycles of the admitted and of the dropped descriptors of a station and AC."""
    admitted, dropped = [], []
    for frame in env.model.frames.values():
        if frame.desc.sta != sta or TID_TO_AC[frame.desc.tid] != ac or \
                frame.state != RETURNED or frame.status == INVALID:
            continue
        (dropped if frame.status == DROPPED else admitted).append(frame.cycle)
    return admitted, dropped


def counter_range(events, snapshot, clear):
    """Lowest and highest count a snapshot may show, after the last clear if any."""
    low = sum(1 for cycle in events if cycle + COUNT_BOUND + APB_SLACK < snapshot and
              (clear is None or cycle >= clear + APB_SLACK))
    high = sum(1 for cycle in events if cycle < snapshot + APB_SLACK and
               (clear is None or cycle + COUNT_BOUND + APB_SLACK >= clear))
    return low, high


async def counter_command(env, ops, sta, ac, command):
    await env.write(regs.CNT_CMD, sta | ac << 10 | command)
    await env.cycles(1)
    cycle = last_access(env, regs.CNT_CMD)
    values = None
    if command == regs.CNT_SNAPSHOT:
        values = (await env.read(regs.CNT_ENQ_LO), await env.read(regs.CNT_DROP_LO))
    ops.append((sta, ac, command, cycle, values))


def check_counter_ops(env, ops):
    """Every snapshot against the events around it and the last clear of its counters.

    Gives the problems and the number of counts an increment or clear raced.
    """
    problems, clears, events, raced = [], {}, {}, 0
    for sta, ac, command, cycle, values in ops:
        if command == regs.CNT_CLEAR:
            clears[(sta, ac)] = cycle
            continue
        if (sta, ac) not in events:
            events[(sta, ac)] = counter_events(env, sta, ac)
        for name, times, value in zip(("enqueued", "dropped"), events[(sta, ac)], values):
            low, high = counter_range(times, cycle, clears.get((sta, ac)))
            raced += low < high
            if not low <= value <= high:
                problems.append(f"{name} counter of station {sta} AC {ac} {value} at cycle"
                                f" {cycle}, expected {low} to {high}")
    return problems, raced


@spec_test("egress_counters")
async def egress_counters(dut):
    """Counters follow admission, not the records, while the egress port is held.

    Rounds of management, BE data, EAPOL, dropped BK data and invalid
    descriptors are sent with the port held, and snapshots and clears of
    the counters of their stations are issued without a pause, racing the
    increments, until every descriptor has been taken after the release.
    Each snapshot must hold every event more than 32 cycles before it (two
    more for the APB access) and after the last clear, and none that came
    after it. An event within 32 cycles of a clear may land on either side
    (section 10.5). A quiet snapshot then fixes the cleared counters, more
    descriptors follow, and after the drain the counters must be exact:
    the model's count where no clear raced, the quiet value plus the later
    admissions where one did. Invalid descriptors count nowhere.
    """
    env = await start(dut, watchdog_cycles=300000)
    egress = EgressHold(env)
    await mixed_setup(env)
    rows, problems, ops = [], [], []

    # Counter commands against admissions at a held egress port
    await egress.hold()
    for _ in range(COUNTER_ROUNDS):
        for sta, tid, cls in COUNTER_ROUND:
            env.send(sta, tid, 100, cls)
    sent = COUNTER_ROUNDS * len(COUNTER_ROUND)
    start_cycle = env.cycle
    index = 0
    while env.cycle - start_cycle < COUNTER_HOLD:
        await counter_command(env, ops, *COUNTER_OPS[index % len(COUNTER_OPS)])
        index += 1
    during_hold = len(env.model.frames)
    rows.append(("descriptors taken with the egress port held", f"{during_hold} of {sent}"))
    released = await egress.release()
    while len(env.model.frames) < sent:
        await counter_command(env, ops, *COUNTER_OPS[index % len(COUNTER_OPS)])
        index += 1
    await env.ingress_idle()
    await env.cycles(2 * COUNT_BOUND)
    rows.append(("counter commands", len(ops)))

    # Quiet snapshot of the cleared counters, then later admissions
    quiet = await env.snapshot(HOLD_STA, BE)
    quiet_cycle = last_access(env, regs.CNT_CMD)
    ops.append((HOLD_STA, BE, regs.CNT_SNAPSHOT, quiet_cycle, tuple(quiet[:2])))
    rows.append(("station 10 BE after the last clear (enqueued, dropped)", quiet[:2]))
    later = [env.send(HOLD_STA, 0, 100, cls) for cls in (DATA, MGMT) * (COUNTER_POST // 2)]
    for _ in range(COUNTER_POST):
        env.send(EAPOL_STA, 0, 100, EAPOL)
        env.send(DROP_STA, 1, 100)
        env.send(DISABLED_STA, 0, 100)
    await env.ingress_idle()

    # Drain, then every counter exactly
    await env.start_radios(acs=(BK, BE, VI, VO), txop=(TXOP_FULL, TXOP_FULL), loss=0.0,
                           ssn_shift=0.0)
    await env.drain(limit=100000)
    found, raced = check_counter_ops(env, ops)
    problems += found
    rows.append(("snapshot counts with a race open", raced))
    held_drops = max((values[1] for sta, ac, command, cycle, values in ops
                      if (sta, ac) == (DROP_STA, BK) and values and cycle < released), default=0)
    rows.append(("dropped count of station 12 seen with the port held", held_drops))
    airtime = env.model.counter_expected(HOLD_STA, BE)[2]
    admitted_later = sum(1 for desc in later if status(env, desc) not in (INVALID, DROPPED))
    want = [quiet[0] + admitted_later, quiet[1], airtime]
    seen = await env.snapshot(HOLD_STA, BE)
    rows.append(("station 10 BE at the end (enqueued, dropped, airtime)", seen))
    if seen != want:
        problems.append(f"counters of station {HOLD_STA} AC {BE} {seen} after the drain,"
                        f" expected {want}")
    for sta, ac in ((EAPOL_STA, BE), (DROP_STA, BK), (DISABLED_STA, BE), (FAR_STA, BK)):
        seen = await env.snapshot(sta, ac)
        want = env.model.counter_expected(sta, ac)
        rows.append((f"station {sta} AC {ac} at the end", seen))
        if seen != want:
            problems.append(f"counters of station {sta} AC {ac} {seen} after the drain,"
                            f" expected {want}")
    problems += ownership(env)
    env.report("counters with the egress port held", rows)

    # The clears of station 10 are not in the model, so its counters start again
    await env.clear_counters(HOLD_STA, BE)
    await env.check_quiescent()
    env.watch.check()
    assert not problems, "; ".join(problems[:8])


async def offer_by_hand(dut, word):
    dut.ing_tdata.value = word
    dut.ing_tvalid.value = 1
    while True:
        await RisingEdge(dut.clk)
        if value_of(dut.ing_tready):
            dut.ing_tvalid.value = 0
            return


@spec_test("egress_reset")
async def egress_reset(dut):
    """A reset with records waiting at a held egress port discards them all.

    Mixed descriptors fill the held egress side, then i_rst_n is pulled low
    with the port still held. A management descriptor to station 10 is
    offered from the first cycle with i_rst_n high. The ingress must not take
    it before the sweep ends, within 12,288 cycles (section 12), and it must
    come back INVALID, because the reset disabled every station entry. When
    the port is released no record of a descriptor from before the reset
    may leave, and every descriptor sent after it comes back exactly once.
    When after the sweep the descriptor is taken is not fixed, so only the
    bound of the sweep is checked.
    """
    env = await start(dut, watchdog_cycles=200000)
    watch = IngressWatch(env)
    egress = EgressHold(env)
    await mixed_setup(env)
    rows, problems = [], []

    # Records waiting when the reset comes
    await egress.hold()
    for _ in range(RESET_ROUNDS):
        for sta, tid, cls in COUNTER_ROUND:
            env.send(sta, tid, 100, cls)
    await env.cycles(RESET_HOLD)
    rows.append(("descriptors taken before the reset", len(env.model.frames)))
    rows.append(("records out before the reset", len(env.egress_cycles)))
    await env.reset(release=False)

    # Descriptor from the first cycle after the reset, driven by hand because the
    # source only takes over at the following edge
    await env.release(wait_init=False)
    first = env.descriptor(HOLD_STA, 0, 100, MGMT)
    cocotb.start_soon(offer_by_hand(env.dut, first.word()))
    records_before = len(env.egress_cycles)
    await env.wait_init()
    await wait_for(env, lambda: first.cookie in watch.taken, 200, "descriptor after the reset")
    taken_at = watch.taken[first.cookie] - watch.offered[first.cookie]
    rows.append(("descriptor taken, cycles after its offer", taken_at))
    rows.append(("reset sweep, cycles to INIT_DONE seen", env.init_cycles))
    if taken_at > INIT_CYCLES + TAKE_CYCLES:
        problems.append(f"descriptor after the reset taken {taken_at} cycles after its offer,"
                        f" the sweep ends within {INIT_CYCLES}")

    # Descriptors after the reset, with the egress port still held
    expected = {first.cookie: (first, INVALID)}
    await env.enable(True)
    await env.configure_station(HOLD_STA, station(max_mpdus=64))
    await env.set_rates(HOLD_STA, RATE_TOP)
    for cls, want in ((DATA, OK), (MGMT, OK), (CLASS_RSVD, INVALID)):
        desc = env.send(HOLD_STA, 0, 100, cls)
        expected[desc.cookie] = (desc, want)
    desc = env.send(DISABLED_STA, 0, 100)
    expected[desc.cookie] = (desc, INVALID)
    await env.ingress_idle()
    await egress.release()

    # Drain, then only the descriptors after the reset, each once
    await finish(env)
    problems += wrong_statuses(env, expected)
    problems += ownership(env, records_before)
    rows.append(("records after the reset", len(env.egress_cycles) - records_before))
    env.report("reset with the egress port held", rows)
    assert not problems, "; ".join(problems)


# ============================================================================
# Management descriptor behind INVALID records at a held egress port (4.3)
# ============================================================================

WAIT_NUM_STA = 16
WAIT_STA     = 1
WAIT_INVALID = 15       # below NUM_STA and never enabled
WAIT_CODE    = 4000
WAIT_TRIALS  = 11
WAIT_HOLD    = 300      # cycles the port stays held after the last first offer
WAIT_FREE    = 128      # cycles from a drain until FREE_BLOCKS reads N_BLOCK
RATE_BOUND   = 64


async def hold_after_offers(env, watch, descs):
    """Keep the port held until WAIT_HOLD cycles after the latest first offer of descs."""
    while True:
        await RisingEdge(env.dut.clk)
        offers = [watch.offered[desc.cookie] for desc in descs if desc.cookie in watch.offered]
        if offers and env.cycle - max(offers) >= WAIT_HOLD:
            return


async def wait_all_free(env, what):
    """Wait until every block reads free again after a drain."""
    start_cycle = env.cycle
    free = await env.free_blocks()
    while free != N_BLOCK:
        if env.cycle - start_cycle > WAIT_FREE:
            raise AssertionError(f"FREE_BLOCKS {free} before {what}, {WAIT_FREE} cycles after"
                                 f" the drain")
        await env.cycles(4)
        free = await env.free_blocks()


@spec_test("egress_mgmt_wait")
async def egress_mgmt_wait(dut):
    """A management descriptor offered behind k INVALID descriptors, k = 1 to 11.

    Sections 4.1 and 4.3 admit it, because its station is enabled and every
    block is free, and it never produces a completion record of its own at
    admission. With nothing admitted since the last drain the enqueue path
    is empty, so nothing but the ingress pace may hold it back. The INVALID
    descriptors of station 15 produce records, and their sources may stall
    behind the held port, so an INVALID descriptor may be held. Each trial
    starts with every block free. The management descriptor is offered in
    the cycle after the last INVALID one is taken, and it must be taken
    within TAKE_CYCLES of that offer in every trial.
    """
    env = await start(dut, watchdog_cycles=400000)
    watch = IngressWatch(env)
    egress = EgressHold(env)
    await env.set_num_sta(WAIT_NUM_STA)
    await env.configure_station(WAIT_STA, station(weight=1))
    await env.set_rate(0, WAIT_STA, WAIT_CODE)
    await env.rate_source.wait()
    await env.cycles(RATE_BOUND + 16)
    expected = {}
    rows, problems = [], []

    for count in range(1, WAIT_TRIALS + 1):

        # Trial with the port held and every block free
        await wait_all_free(env, f"trial {count}")
        await egress.hold()
        invalid = [env.descriptor(WAIT_INVALID, 0, 100) for _ in range(count)]
        mgmt = env.descriptor(WAIT_STA, 0, 100, MGMT)
        for desc in invalid:
            expected[desc.cookie] = (desc, INVALID)
        expected[mgmt.cookie] = (mgmt, OK)
        for desc in invalid + [mgmt]:
            env.send_word(desc.word())
        await hold_after_offers(env, watch, invalid + [mgmt])
        taken = sum(1 for desc in invalid if desc.cookie in watch.taken)

        # Release and drain
        released = await egress.release()
        await wait_for(env, lambda: mgmt.cookie in watch.taken, HELD_CYCLES,
                       f"management descriptor of trial {count} after the release", step=1)
        await wait_for(env, lambda: all_returned(env, invalid), 4 * count + 400,
                       f"INVALID records of trial {count}")
        await serve_all(env, 0, BE, [mgmt], f"management descriptor of trial {count}")

        offered = watch.offered[mgmt.cookie]
        wait = watch.taken[mgmt.cookie] - offered
        last_invalid = watch.taken[invalid[-1].cookie]
        rows.append((f"trial {count:2d}", f"{taken} of {count} INVALID taken in the hold, last"
                     f" at {last_invalid}, management offered at {offered}, taken at"
                     f" {watch.taken[mgmt.cookie]} (wait {wait}), port released at {released}"))
        if offered != last_invalid + 1:
            problems.append(f"management descriptor of trial {count} offered at {offered}, not"
                            f" in the cycle after the last INVALID one was taken ({last_invalid})")
        if wait > TAKE_CYCLES:
            problems.append(f"management descriptor of trial {count} taken {wait} cycles after"
                            f" its offer with {taken} INVALID records waiting, at most"
                            f" {TAKE_CYCLES} expected")

    # Every descriptor once, with its status
    await env.ingress_idle()
    await finish(env)
    problems[:0] = wrong_statuses(env, expected) + ownership(env)
    rows.append(("records checked", len(expected)))
    env.report("management descriptor behind INVALID records", rows)
    assert not problems, "; ".join(problems)
