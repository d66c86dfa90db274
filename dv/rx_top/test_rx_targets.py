# ============================================================================
# test_rx_targets.py  Measured performance targets of the receive engine
# ============================================================================

import bisect
from collections import Counter, defaultdict

import cocotb

from rx_model.records import N_RADIO, NO_SPACE, SN_MOD, WIN_SIZE, sn_add
from rx_tb import regs
from rx_tb.env import HEADER_LIMIT, IN_ORDER_LIMIT, RxEnv
from rx_tb.radio import Group, HoldTracker, Originator, Radio, mpdus_between

CLOCK_MHZ = 480

# One test list entry per target selects its test with +target=NAME
SELECTED = cocotb.plusargs.get("target")


def target(name):
    return cocotb.test(skip=SELECTED not in (None, name))


def print_target(env, line):
    """The TARGET line goes to the log unprefixed, so that it can be quoted as it is."""
    print(f"TARGET {line}", flush=True)
    env.log.info("TARGET %s", line)


# ============================================================================
# Measurement helpers
# ============================================================================


class QueryTimes:
    """Handshake cycle of every query, taken where the environment hands it to the model."""

    def __init__(self, env):
        self.asked = defaultdict(list)
        model_query = env.model.query

        def query(radio, sta, tid, size, cycle):
            self.asked[(radio, sta, tid, size)].append(cycle)
            return model_query(radio, sta, tid, size, cycle)

        env.model.query = query

    def pair(self, entries):
        """Query cycle of each (radio, sta, tid, size, answer), which must be every answer.

        Queries of one radio are answered in order, so the answers of one key
        in header order take that key's queries in order.
        """
        taken = Counter()
        paired = []
        for entry in sorted(entries, key=lambda entry: entry[4].cycles[0]):
            key = entry[:4]
            paired.append((entry, self.asked[key][taken[key]]))
            taken[key] += 1
        return paired


class TickClock:
    """Value of TIME at any cycle, from reads that bracket one tick boundary.

    The first cycle with the new value lies after the start of the read
    before the change and no later than the completion of the read that
    saw it, so every cycle derived from it is known to within that span.
    """

    def __init__(self, div):
        self.div = div
        self.boundary = None
        self.value = None
        self.uncertainty = None

    async def measure(self, env):
        value, _ = await env.apb_read(regs.TIME)
        before = env.last_apb_cycle - 4
        while True:
            start = env.cycle
            seen, _ = await env.apb_read(regs.TIME)
            if seen != value:
                break
            before = start
        self.value = seen
        self.boundary = env.last_apb_cycle
        # Two more cycles cover the register's own stage between TIME and PRDATA
        self.uncertainty = env.last_apb_cycle - before + 2

    def cycle_of(self, cycle, ticks):
        """First cycle at which TIME is ticks past its value at the given cycle."""
        return self.boundary + ((cycle - self.boundary) // self.div + ticks) * self.div


def delivery_cycles(env):
    return sorted(cycle for _, cycle in env.latencies.values())


def count_between(sorted_cycles, start, end):
    return bisect.bisect_left(sorted_cycles, end) - bisect.bisect_left(sorted_cycles, start)


async def finish_radios(radios):
    for radio in radios:
        radio.group.finish()
    for radio in radios:
        if radio.running:
            await radio.stopped.wait()


async def no_space_check(env):
    """NO_SPACE descriptors seen and the IRQ_STATUS bit."""
    seen = sum(1 for delivery in env.results.values() if delivery.status == NO_SPACE)
    status, _ = await env.apb_read(regs.IRQ_STATUS)
    return seen, bool(status & regs.IRQ_NO_SPACE)


# ============================================================================
# Throughput
# ============================================================================

TP_STATIONS     = 1024
TP_WIN_CODE     = 1            # window 256
TP_ACTIVE       = 64           # sessions receiving in turn on each radio
TP_VISIT        = (64, 512)    # new MSDUs per visit
TP_LOSS         = 0.1          # first transmissions only
TP_RATE         = 1 / 12       # records per cycle on each radio
TP_WARMUP_PPDUS = 64           # per radio, at the full rate
TP_SETTLE       = 5000         # cycles at the offered rate before the window
TP_WINDOW       = 60000        # cycles
TP_REQUIRED     = 0.2475       # 99% of one record every four cycles


async def throughput_traffic(env):
    """Agreements and radios of the throughput setting, run through the warm-up."""
    await env.configure(TP_STATIONS, range(TP_STATIONS))
    tracker = HoldTracker(pages=True)
    originators = []
    for sta in range(TP_STATIONS):
        tid, ssn = sta % 8, env.rng.randrange(SN_MOD)
        await env.agr_add(sta, tid, TP_WIN_CODE, ssn)
        tracker.add(sta, tid, WIN_SIZE[TP_WIN_CODE], ssn)
        originators.append(Originator(sta, tid, TP_WIN_CODE, ssn))
    env.host_ready_prob = 1.0

    radios = [Radio(env, index, Group(env.rng, originators[index::N_RADIO], TP_ACTIVE, TP_VISIT),
                    loss=TP_LOSS, retry_loss=0.0, tracker=tracker)
              for index in range(N_RADIO)]
    for radio in radios:
        radio.start()
    while min(radio.ppdus for radio in radios) < TP_WARMUP_PPDUS:
        await env.wait_cycles(200)
    env.log.info("warm-up done at cycle %d, %d held by the window rules", env.cycle,
                 tracker.held)
    for radio in radios:
        radio.pace(TP_RATE)
    await env.wait_cycles(TP_SETTLE)
    return radios, tracker


async def throughput_window(env, radios, tracker, length):
    """(cycles, records in, descriptors out, change in held frames) over one window."""
    start = env.cycle
    held_start = tracker.held
    await env.wait_cycles(length)
    end = env.cycle
    records = mpdus_between(radios, start, end)
    descriptors = count_between(delivery_cycles(env), start, end)
    change = tracker.held - held_start
    env.log.info("window %d to %d: %d records, %d descriptors, held %d then %d", start, end,
                 records, descriptors, held_start, tracker.held)
    return end - start, records, descriptors, change


@target("throughput")
async def target_throughput(dut):
    """120 M MPDUs per second in and out, 1,024 sessions, 64 receiving on each radio."""
    env = RxEnv(dut, watchdog_cycles=600000)
    await env.start()
    radios, tracker = await throughput_traffic(env)
    cycles, records, descriptors, change = await throughput_window(env, radios, tracker,
                                                                    TP_WINDOW)
    await finish_radios(radios)
    await env.drain(200000)

    slots_peak, _ = await env.apb_read(regs.SLOTS_PEAK)
    pages_peak, _ = await env.apb_read(regs.PAGES_PEAK)
    no_space, irq = await no_space_check(env)
    rate_in = records / cycles
    rate_out = (descriptors + change) / cycles
    visits = sum(radio.group.visits for radio in radios)
    print_target(env, f"throughput: in {rate_in:.4f} ({rate_in * CLOCK_MHZ:.1f} M/s), out"
                      f" {rate_out:.4f} ({rate_out * CLOCK_MHZ:.1f} M/s) per cycle over"
                      f" {cycles} cycles ({descriptors} descriptors, held frames"
                      f" {change:+d}), {TP_STATIONS} sessions, {TP_ACTIVE} receiving on each"
                      f" radio, 10% loss; SLOTS_PEAK {slots_peak}, PAGES_PEAK {pages_peak},"
                      f" {tracker.peak} held at most by the window rules, {no_space} NO_SPACE"
                      f" (required 0.25 in and out, no NO_SPACE)")
    env.log.info("%d visits, %d PPDUs, %d lost", visits, sum(r.ppdus for r in radios),
                 sum(r.lost for r in radios))
    assert rate_in >= TP_REQUIRED, f"records in {rate_in:.4f} per cycle"
    assert rate_out >= TP_REQUIRED, f"descriptors out {rate_out:.4f} per cycle"
    assert not no_space and not irq, f"{no_space} NO_SPACE descriptors, IRQ_STATUS bit {irq}"


# ============================================================================
# BlockAck answer
# ============================================================================

AN_PER_RADIO  = 16
AN_FIFO       = 256
AN_LOSS       = 0.1
AN_DUPLICATE  = 0.02
AN_BAR        = 0.02
AN_HOST_READY = 0.8
AN_BEFORE     = 4000
AN_STALL      = 10000
AN_AFTER      = 4000


def size_in_turn(originator):
    originator.asked = getattr(originator, "asked", -1) + 1
    return originator.asked % 4


def answer_timing(entries, times):
    """(radio, sta, size code, query cycle, header latency, beat gaps, status) per answer."""
    rows = []
    for (radio, sta, tid, size, answer), asked in times.pair(entries):
        gaps = [later - earlier for earlier, later in zip(answer.cycles, answer.cycles[1:])]
        rows.append((radio, sta, size, asked, answer.cycles[0] - asked, gaps, answer.status))
    return rows


def radio_answers(radios):
    return [(radio.index, originator.sta, originator.tid, answer.header.size, answer)
            for radio in radios for originator, answer in radio.answers]


@target("answer")
async def target_answer(dut):
    """Answer header within 64 cycles and one beat per cycle, every size, host stalled."""
    env = RxEnv(dut, watchdog_cycles=200000)
    await env.start()
    stations = range(N_RADIO * AN_PER_RADIO)
    await env.configure(len(stations), stations)
    originators = []
    for sta in stations:
        ssn = env.rng.randrange(SN_MOD)
        await env.agr_add(sta, sta % 8, sta % 4, ssn)
        originators.append(Originator(sta, sta % 8, sta % 4, ssn))
    times = QueryTimes(env)
    env.host_ready_prob = AN_HOST_READY

    radios = []
    for index in range(N_RADIO):
        group = Group(env.rng, originators[AN_PER_RADIO * index:AN_PER_RADIO * (index + 1)],
                      AN_PER_RADIO, visit=(10 ** 6, 10 ** 6))
        radios.append(Radio(env, index, group, loss=AN_LOSS, duplicate=AN_DUPLICATE, bar=AN_BAR,
                            size=size_in_turn, wait_handover=False, fifo=AN_FIFO))
    for radio in radios:
        radio.start()
    await env.wait_cycles(AN_BEFORE)
    stall_start = env.cycle
    env.host_stall(True)
    await env.wait_cycles(AN_STALL)
    env.host_stall(False)
    stall_end = env.cycle
    await env.wait_cycles(AN_AFTER)
    await finish_radios(radios)
    await env.drain(200000)

    rows = answer_timing(radio_answers(radios), times)
    stalled = [row for row in rows if stall_start <= row[3] and row[3] + row[4] < stall_end]
    worst = max(row[4] for row in rows)
    worst_stalled = max(row[4] for row in stalled)
    late = [row for row in rows if row[4] > HEADER_LIMIT]
    uneven = [row for row in rows if any(gap != 1 for gap in row[5])]
    pairs = {(row[0], row[1] % 4, row[2]) for row in stalled}
    missing = [(radio, win, size) for radio in range(N_RADIO) for win in range(4)
               for size in range(4) if (radio, win, size) not in pairs]
    drops = sum(radio.fifo_drops for radio in radios)
    print_target(env, f"answer: header at most {worst} cycles after the query ({worst_stalled}"
                      f" with the delivery port stalled for {stall_end - stall_start} cycles),"
                      f" bitmap beats one per cycle in {len(rows) - len(uneven)} of {len(rows)}"
                      f" answers, {len(stalled)} answered in the stall, every window and bitmap"
                      f" size on three radios at the full rate (required 64 cycles, one beat per"
                      f" cycle)")
    env.log.info("%d frames lost to full receive FIFOs", drops)
    assert not late, f"{len(late)} headers later than 64 cycles, first {late[0][:5]}"
    assert not uneven, f"{len(uneven)} answers with gaps between beats, first {uneven[0]}"
    assert not missing, f"(radio, window code, size code) not answered in the stall: {missing}"


# ============================================================================
# In-order latency
# ============================================================================

LT_BG_PER_RADIO = 4
LT_BG_ROUNDS    = 4
LT_PROBE_GAP    = (8, 24)
LT_SHARE        = 0.25


class Background:
    """Sessions with windows of 1,024 that fill behind a missing start, then release."""

    def __init__(self, env, radio, stations, tracker):
        self.env = env
        self.radio = radio
        self.stations = stations
        self.tracker = tracker
        self.addresses = set()
        self.releases = Counter()
        self.done = False

    async def run(self, rounds):
        for turn in range(rounds):
            for sta in self.stations:
                await self.fill(sta)
                await self.release(sta, move=turn % 2 == 1)
        self.done = True

    async def release(self, sta, move):
        """The missing start (a run of 1,023), or a frame 1,024 to 2,046 past it (a move)."""
        start = self.tracker.start_of(sta, 0)
        offset = 1024 + self.env.rng.randrange(1023) if move else 0
        self.releases["move" if move else "run"] += 1
        await self.send(self.env.mpdu(sta, 0, sn_add(start, offset)))

    async def fill(self, sta):
        env = self.env
        start = self.tracker.start_of(sta, 0)
        held = self.tracker.held_of(sta, 0)
        sent = []
        for offset in range(1, 1024):
            sn = sn_add(start, offset)
            if sn not in held:
                record = env.mpdu(sta, 0, sn)
                self.addresses.add(record.addr)
                sent.append(env.send_nowait(self.radio, record))
        if sent:
            await sent[-1].done.wait()
        for pending in sent:
            self.tracker.record(pending.record)

    async def send(self, record):
        self.addresses.add(record.addr)
        await self.env.send(self.radio, record)
        self.tracker.record(record)


@target("latency")
async def target_latency(dut):
    """In-order MPDUs leave within 32 cycles while other sessions release windows of 1,024."""
    env = RxEnv(dut, watchdog_cycles=400000)
    await env.start()
    await env.configure(24, range(24))
    env.latency_check = False
    env.host_ready_prob = 1.0
    tracker = HoldTracker()
    backgrounds = []
    for index in range(2):
        stations = list(range(LT_BG_PER_RADIO * index, LT_BG_PER_RADIO * (index + 1)))
        for sta in stations:
            ssn = env.rng.randrange(SN_MOD)
            await env.agr_add(sta, 0, 3, ssn)
            tracker.add(sta, 0, 1024, ssn)
        backgrounds.append(Background(env, index, stations, tracker))

    # Probe sessions
    probes = []
    for sta in range(8, 24):
        ssn = env.rng.randrange(SN_MOD)
        if sta < 16:
            await env.agr_add(sta, 0, 0, ssn)
            probes.append([sta, 0, 1, ssn])
        elif sta < 20:
            probes.append([sta, env.rng.randrange(8), 1, ssn])
        else:
            probes.append([sta, 0, 0, ssn])

    tasks = [cocotb.start_soon(background.run(LT_BG_ROUNDS)) for background in backgrounds]
    probe_addresses = []
    turn = 0
    while not all(background.done for background in backgrounds):
        probe = probes[turn % len(probes)]
        sta, tid, qos, sn = probe
        record = env.mpdu(sta, tid, sn, qos=qos)
        probe[3] = sn_add(sn, 1)
        turn += 1
        await env.send(2, record)
        probe_addresses.append(record.addr)
        await env.cycles(env.rng.randint(*LT_PROBE_GAP))
    for task in tasks:
        await task
    for sta in range(LT_BG_PER_RADIO * 2):
        await env.agr_del(sta, 0)
    await env.drain(100000)

    background_out = sorted(env.latencies[addr][1] for background in backgrounds
                            for addr in background.addresses)
    latencies = []
    contended = 0
    for addr in probe_addresses:
        handshake, delivered = env.latencies[addr]
        latencies.append(delivered - handshake)
        if count_between(background_out, handshake, delivered + 1):
            contended += 1
    worst = max(latencies)
    share = contended / len(latencies)
    releases = sum((background.releases for background in backgrounds), Counter())
    # Backlogs are known only for probes that the model takes as in order.
    checked = [(addr, latency) for addr, latency in zip(probe_addresses, latencies)
               if addr in env.backlogs]
    behind = sum(1 for addr, latency in checked if latency > IN_ORDER_LIMIT + env.allowances[addr])
    print_target(env, f"latency: in-order MPDUs left at most {worst} cycles after their"
                      f" handshake, {len(latencies)} MPDUs, {share:.0%} of them while another"
                      f" session's release was delivered, {releases['run']} runs and"
                      f" {releases['move']} moves of windows of 1,024, {behind} of {len(checked)}"
                      f" later than 32 cycles plus the descriptors due ahead of them (required"
                      f" 32 cycles)")
    over = [latency for latency in latencies if latency > IN_ORDER_LIMIT]
    assert not over, f"{len(over)} in-order MPDUs later than 32 cycles, worst {worst}"
    assert share >= LT_SHARE, f"only {share:.0%} of the probes met a release"


# ============================================================================
# Reorder timeout
# ============================================================================

TO_TICK_DIV   = 16
TO_TIMEOUTS   = [150 + 25 * tid for tid in range(8)]
TO_SESSIONS   = 192
TO_SPREAD     = 4000
TO_SECOND     = 0.25        # share of sessions with a second gap
TO_SECOND_AT  = (0.3, 0.9)  # of the timeout, after the first group


def timeout_plan(env, sessions):
    """Per session: list of (cycle offset, [sequence numbers]) groups behind gaps."""
    plan = {}
    for sta in sessions:
        start = env.rng.randrange(SN_MOD)
        first = env.rng.randint(1, 3)
        at = env.rng.randrange(TO_SPREAD)
        groups = [(at, [sn_add(start, offset) for offset in range(1, first + 1)])]
        if env.rng.random() < TO_SECOND:
            timeout = TO_TIMEOUTS[sta % 8] * TO_TICK_DIV
            later = at + int(timeout * env.rng.uniform(*TO_SECOND_AT))
            second = env.rng.randint(1, 2)
            groups.append((later, [sn_add(start, first + 1 + offset)
                                   for offset in range(1, second + 1)]))
        plan[sta] = (start, groups)
    return plan


async def send_schedule(env, radio, items):
    """Send (cycle, record) items in time order from one radio."""
    for cycle, record in sorted(items, key=lambda item: item[0]):
        if cycle > env.cycle:
            await env.cycles(cycle - env.cycle)
        await env.send(radio, record)


def holding_at(env, records_by_session, cycle):
    """Sessions with a frame handed over before the cycle and not delivered by it."""
    count = 0
    for records in records_by_session.values():
        for record in records:
            handshake, delivered = env.latencies[record.addr]
            if handshake < cycle and delivered > cycle:
                count += 1
                break
    return count


def holding_spans(env, records_by_session):
    """Per session, the merged spans in which it holds a frame handed over and not delivered."""
    spans = []
    for records in records_by_session.values():
        merged = []
        for handshake, delivered in sorted(env.latencies[record.addr] for record in records):
            if merged and handshake <= merged[-1][1]:
                merged[-1][1] = max(merged[-1][1], delivered)
            else:
                merged.append([handshake, delivered])
        spans.append(merged)
    return spans


def holding_most(spans, first, last):
    """Most sessions holding frames at any cycle from first to last."""
    points = [first] + [start for merged in spans for start, _ in merged if first < start <= last]
    return max(sum(1 for merged in spans if any(start < point < end for start, end in merged))
               for point in points)


def skip_rows(env, clock, records_by_session, gaps):
    """(session, sn, lateness, allowance, H, allowance with H the most over the wait)."""
    spans = holding_spans(env, records_by_session)
    rows = []
    for sta, first_records in gaps:
        first = first_records[0]
        handshake, delivered = env.latencies[first.addr]
        timeout = TO_TIMEOUTS[sta % 8]
        expiry = clock.cycle_of(handshake, timeout)
        tick = clock.cycle_of(handshake, timeout + 1)
        holding = holding_at(env, records_by_session, expiry)
        most = holding_most(spans, handshake, delivered)
        rows.append((sta, first.sn, delivered - expiry, tick + 4 * holding + 64 - expiry, holding,
                     tick + 4 * most + 64 - expiry))
    return rows


async def timeout_run(env, sessions, plan):
    """Clock and traffic of a timeout case. Returns the clock and the records."""
    clock = TickClock(TO_TICK_DIV)
    await clock.measure(env)
    origin = env.cycle + 200
    schedules = defaultdict(list)
    records_by_session = defaultdict(list)
    gaps = []
    for sta in sessions:
        start, groups = plan[sta]
        for at, sns in groups:
            records = [env.mpdu(sta, sta % 8, sn) for sn in sns]
            schedules[sta % N_RADIO] += [(origin + at, record) for record in records]
            records_by_session[sta] += records
            gaps.append((sta, records))
    tasks = [cocotb.start_soon(send_schedule(env, radio, items))
             for radio, items in schedules.items()]
    for task in tasks:
        await task
    return clock, records_by_session, gaps


@target("timeout")
async def target_timeout(dut):
    """Gaps at the window start skipped within the section 6.5 bound, 192 sessions holding."""
    env = RxEnv(dut, watchdog_cycles=200000)
    await env.start()
    sessions = list(range(TO_SESSIONS))
    await env.configure(TO_SESSIONS, sessions, tick_div=TO_TICK_DIV, reo_timeout=TO_TIMEOUTS)
    env.host_ready_prob = 1.0
    plan = timeout_plan(env, sessions)
    for sta in sessions:
        await env.agr_add(sta, sta % 8, sta % 4, plan[sta][0])
    clock, records_by_session, gaps = await timeout_run(env, sessions, plan)
    await env.drain(100000)

    rows = skip_rows(env, clock, records_by_session, gaps)
    margin = clock.uncertainty
    early = [row for row in rows if row[2] < -margin]
    late = [row for row in rows if row[2] > row[3] + margin]
    worst = max(rows, key=lambda row: row[2] / row[3])
    first_skip = min(row[2] for row in rows)
    print_target(env, f"timeout: {len(rows)} gaps skipped {first_skip} to"
                      f" {max(row[2] for row in rows)} cycles after their timeout, at most"
                      f" {worst[2] / worst[3]:.0%} of the allowance ({worst[2]} of {worst[3]}"
                      f" cycles with H {worst[4]}), up to"
                      f" {max(row[4] for row in rows)} sessions holding, TICK_DIV"
                      f" {TO_TICK_DIV}, TIME known to {margin} cycles (required within one tick"
                      f" plus 4H + 64 cycles, never before the timeout)")
    # Bound with H the most over the wait
    loose = [row for row in rows if row[2] > row[5] + margin]
    env.log.info("with H the most sessions holding from the handshake to the skip, %d gaps"
                 " past the bound, at most %.0f%% of the allowance", len(loose),
                 100 * max(row[2] / row[5] for row in rows))
    assert not early, f"{len(early)} gaps skipped before their timeout: {early[:4]}"
    assert not late, f"{len(late)} gaps skipped past the bound: {late[:4]}"
