# ============================================================================
# test_rx_engine_wait.py  In-order MPDUs beside other sessions' window moves
# ============================================================================

from collections import Counter

import cocotb
from cocotb.triggers import RisingEdge

from rx_model.records import HALF, N_RADIO, SN_MOD, WIN_SIZE, sn_add
from rx_tb.env import IN_ORDER_LIMIT, RxEnv
from rx_tb.radio import HoldTracker
from rx_top.test_rx_latency_cases import case, ports_quiet


def check_in_order(env, name, probes):
    """Every in-order frame against 32 cycles plus the env's allowance, the probes first."""
    missing = [record for record in probes if record.addr not in env.allowances]
    assert not missing, (f"{name}: probes not taken as in order (sta, tid, sn):"
                         f" {[(record.sta, record.tid, record.sn) for record in missing[:6]]}")

    rows = []
    for addr, allowance in env.allowances.items():
        handshake, delivered = env.latencies[addr]
        rows.append((delivered - handshake - allowance, delivered - handshake, allowance, addr))
    probe_addresses = {record.addr for record in probes}
    worst_probe = max(row for row in rows if row[3] in probe_addresses)
    worst = max(rows)
    env.log.info("%s: %d probes, worst %d cycles with an allowance of %d (%s); %d in-order"
                 " frames, worst %d cycles with an allowance of %d (%s)", name, len(probes),
                 worst_probe[1], worst_probe[2], env.results[worst_probe[3]], len(rows),
                 worst[1], worst[2], env.results[worst[3]])

    over = [row for row in rows if row[0] > IN_ORDER_LIMIT]
    if over:
        _, cycles, allowance, addr = worst
        late_probes = sum(1 for row in over if row[3] in probe_addresses)
        raise AssertionError(
            f"in-order descriptor {env.results[addr]} left {cycles} cycles after its handshake,"
            f" with {env.backlogs[addr]} descriptors that leave at once ahead of it at its"
            f" handshake (allowance {allowance}, bound {IN_ORDER_LIMIT + allowance} cycles);"
            f" {len(over)} of {len(rows)} in-order frames past the bound, {late_probes} of"
            f" them probes")


# ============================================================================
# Directed case
# ============================================================================

WAIT_NUM_STA  = 40
WAIT_PROBE    = (0, 0)           # station, TID
WAIT_HELD     = 70
WAIT_LEADING  = 63               # SNs 0 to 62 leave at once
WAIT_STA      = range(1, 31)
WAIT_TID      = 1
WAIT_AHEAD    = (1, 1000)
WAIT_PER_STA  = 3
WAIT_MOVE     = (1024, 2047)
WAIT_DELAY    = 10               # first BlockAckReq handshake to the probe's


def moving_radio(sta):
    return 1 if sta % 2 else 2


async def engine_wait(dut, name, held):
    env = RxEnv(dut, watchdog_cycles=200000)
    await env.start()
    await env.configure(num_sta=WAIT_NUM_STA, stations=range(WAIT_NUM_STA), reo_timeout=0)
    env.host_ready_prob = 1.0
    await env.agr_add(*WAIT_PROBE, 3, 0)
    for sta in WAIT_STA:
        await env.agr_add(sta, WAIT_TID, 3, 0)

    # Probe session: held frames on the next page, then the leading run
    for sn in held:
        env.send_nowait(0, env.mpdu(*WAIT_PROBE, sn))
    for sn in range(WAIT_LEADING):
        env.send_nowait(0, env.mpdu(*WAIT_PROBE, sn))
    await env.inputs_idle()

    # Three held frames per moving session
    for sta in WAIT_STA:
        for sn in env.rng.sample(range(WAIT_AHEAD[0], WAIT_AHEAD[1] + 1), WAIT_PER_STA):
            env.send_nowait(moving_radio(sta), env.mpdu(sta, WAIT_TID, sn))
    await ports_quiet(env)

    # BlockAckReqs back to back, the probe ten cycles after the first
    bars = [env.send_nowait(moving_radio(sta),
                            env.bar(sta, WAIT_TID, env.rng.randint(*WAIT_MOVE)))
            for sta in WAIT_STA]
    await bars[0].done.wait()
    first = bars[0].cycle
    # The source offers a record two cycles after the call
    while env.cycle < first + WAIT_DELAY - 2:
        await RisingEdge(dut.clk)
    probe = env.mpdu(*WAIT_PROBE, WAIT_LEADING)
    pending = env.send_nowait(0, probe)
    await pending.done.wait()
    assert pending.cycle == first + WAIT_DELAY, (
        f"{name}: probe handed over {pending.cycle - first} cycles after the first"
        f" BlockAckReq, not {WAIT_DELAY}")

    # Close the probe session past its held frames
    await ports_quiet(env)
    env.send_nowait(0, env.bar(*WAIT_PROBE, max(held) + 1))
    await env.drain(50000)
    check_in_order(env, name, [probe])


@case("engine_wait")
async def engine_wait_gap(dut):
    """SN 63 of a window of 1,024 with SN 70 held, ten cycles into 30 BlockAckReq moves."""
    await engine_wait(dut, "engine wait", held=(WAIT_HELD,))


@case("engine_wait_run")
async def engine_wait_run(dut):
    """As engine_wait with SN 64 held as well, so that SN 63 releases a run onto page 1."""
    await engine_wait(dut, "engine wait run", held=(WAIT_HELD, WAIT_LEADING + 1))


# ============================================================================
# Random run
# ============================================================================

RUN_STA       = range(1, 91)
RUN_NUM_STA   = 91
RUN_WIN_CODE  = (3, 3, 3, 0, 1, 2)   # by station modulo 6: half of 1,024
RUN_ACTIONS   = 1200                 # per radio
RUN_SHARES    = (("probe", 0.25), ("edge", 0.20), ("move", 0.20), ("fill", 0.35))
RUN_FILL      = (1, 6)
RUN_EDGE_HELD = (1, 3)
RUN_EDGE_RUN  = 0.5                  # share of edges with the next position held too
RUN_EDGE_JUMP = (0, 3)               # extra pages of 64 in the move to the edge
RUN_BAR_SHARE = 0.5                  # of moves and edges, the rest by a frame past the window
RUN_GAP       = (0, 12)
RUN_MIN_EDGES = 200


class Session:
    def __init__(self, sta, tracker, rng):
        self.sta = sta
        self.tid = sta % 8
        self.radio = sta % 3
        self.window = WIN_SIZE[RUN_WIN_CODE[sta % len(RUN_WIN_CODE)]]
        self.ssn = rng.randrange(SN_MOD)
        self.tracker = tracker
        self.armed = False
        self.outstanding = []
        self.by_sn = {}
        tracker.add(sta, self.tid, self.window, self.ssn)

    @property
    def start(self):
        return self.tracker.start_of(self.sta, self.tid)

    def held(self):
        return self.tracker.held_of(self.sta, self.tid)

    def quiet(self, env):
        """Every frame of the session has left but those held, so no release is queued."""
        held = {self.by_sn[sn] for sn in self.held()}
        self.outstanding = [addr for addr in self.outstanding if addr not in env.results]
        return all(addr in held for addr in self.outstanding)


class RandomRun:
    def __init__(self, env):
        self.env = env
        self.rng = env.rng
        self.tracker = HoldTracker()
        self.sessions = [Session(sta, self.tracker, self.rng) for sta in RUN_STA]
        self.probes = []
        self.edges = []
        self.counts = Counter()

    def mpdu(self, session, sn):
        record = self.env.mpdu(session.sta, session.tid, sn)
        session.outstanding.append(record.addr)
        session.by_sn[record.sn] = record.addr
        self.tracker.record(record)
        return record

    def bar(self, session, sn):
        record = self.env.bar(session.sta, session.tid, sn)
        self.tracker.record(record)
        return record

    async def hand_over(self, session, records):
        pending = [self.env.send_nowait(session.radio, record) for record in records]
        if pending:
            await pending[-1].done.wait()

    # Actions
    def fill(self, session, distances):
        start = session.start
        held = session.held()
        sns = [sn_add(start, distance) for distance in distances]
        return [self.mpdu(session, sn) for sn in sns if sn not in held]

    def move_to(self, session, distance):
        """A BlockAckReq to the new start, or a frame that puts it there by passing the window."""
        target = sn_add(session.start, distance)
        if self.rng.random() < RUN_BAR_SHARE:
            self.counts["bar"] += 1
            return [self.bar(session, target)]
        self.counts["overrun"] += 1
        return [self.mpdu(session, sn_add(target, session.window - 1))]

    def move(self, session):
        return self.move_to(session, self.rng.randint(1, HALF - session.window))

    def edge(self, session):
        """Window start at 63 modulo 64 with frames held further on the next page."""
        start = session.start
        distance = (63 - start) % 64 + 64 * self.rng.randint(*RUN_EDGE_JUMP)
        records = self.move_to(session, distance) if distance else []
        top = min(64, session.window - 1)
        count = self.rng.randint(*RUN_EDGE_HELD)
        distances = self.rng.sample(range(2, top + 1), count)
        if self.rng.random() < RUN_EDGE_RUN:
            distances.append(1)
        records += self.fill(session, distances)
        session.armed = True
        return records

    def probe(self, session, edge):
        record = self.mpdu(session, session.start)
        self.probes.append(record)
        if edge:
            self.edges.append(record)
        session.armed = False
        return [record]

    def choose(self, sessions):
        env = self.env
        pick = self.rng.random()
        for name, share in RUN_SHARES:
            if pick < share:
                break
            pick -= share
        free = [session for session in sessions if not session.armed]
        if name == "probe":
            quiet = [session for session in sessions if session.armed and session.quiet(env)]
            edge = bool(quiet)
            quiet = quiet or [session for session in free if session.quiet(env)]
            if quiet:
                self.counts["probe"] += 1
                return self.rng.choice(quiet), lambda session: self.probe(session, edge)
            name = "fill"
        if not free:
            return None, None
        self.counts[name] += 1
        if name == "edge":
            return self.rng.choice(free), self.edge
        if name == "move":
            return self.rng.choice(free), self.move
        return self.rng.choice(free), lambda session: self.fill(
            session, self.rng.sample(range(1, session.window), self.rng.randint(*RUN_FILL)))

    async def radio(self, radio):
        sessions = [session for session in self.sessions if session.radio == radio]
        for _ in range(RUN_ACTIONS):
            session, action = self.choose(sessions)
            if session is not None:
                await self.hand_over(session, action(session))
            gap = self.rng.randint(*RUN_GAP)
            if gap:
                await self.env.cycles(gap)

    async def close(self):
        """A BlockAckReq one window past each start releases every held frame."""
        for radio in range(N_RADIO):
            for session in self.sessions:
                if session.radio == radio:
                    self.env.send_nowait(radio, self.bar(session, sn_add(session.start,
                                                                          session.window)))


@case("engine_wait_random")
async def engine_wait_random(dut):
    """Ninety sessions move their windows on three radios while MPDUs at window starts,
    many at 63 modulo 64 before held frames on the next page, are probed."""
    env = RxEnv(dut, watchdog_cycles=400000)
    await env.start()
    await env.configure(num_sta=RUN_NUM_STA, stations=RUN_STA, reo_timeout=0)
    env.host_ready_prob = 1.0
    run = RandomRun(env)
    for session in run.sessions:
        await env.agr_add(session.sta, session.tid, WIN_SIZE.index(session.window), session.ssn)

    first = env.cycle
    tasks = [cocotb.start_soon(run.radio(radio)) for radio in range(N_RADIO)]
    for task in tasks:
        await task
    await ports_quiet(env)
    await run.close()
    await env.drain(50000)

    edge_addresses = {record.addr for record in run.edges}
    edges_in_order = sum(1 for addr in edge_addresses if addr in env.allowances)
    late_edges = sum(1 for addr in edge_addresses if addr in env.allowances
                     for handshake, delivered in [env.latencies[addr]]
                     if delivered - handshake > IN_ORDER_LIMIT + env.allowances[addr])
    env.log.info("engine wait random: %d cycles, %d probes, %d of them at 63 modulo 64 before"
                 " frames held on the next page (%d in order, %d past the bound), actions %s",
                 env.cycle - first, len(run.probes), len(run.edges), edges_in_order, late_edges,
                 dict(run.counts))
    check_in_order(env, "engine wait random", run.probes)
    assert edges_in_order >= RUN_MIN_EDGES, (
        f"engine wait random: only {edges_in_order} probes at 63 modulo 64 before frames"
        f" held on the next page were taken as in order, fewer than {RUN_MIN_EDGES}")
