# ============================================================================
# test_rx_rate_cases.py  Record rate while window moves release frames
# ============================================================================

from collections import deque

import cocotb
from cocotb.triggers import RisingEdge

from rx_model.records import N_RADIO, WIN_SIZE, sn_add, sn_dist
from rx_tb.env import RxEnv

LOST_PER_MOVE = cocotb.plusargs.get("lost_per_move")

BACKGROUND_STA = range(0, 45)
MOVER_STA      = (45, 46, 47)
NUM_STA        = 48
TID            = 0
MOVER_CODE     = 0
MOVER_WIN      = WIN_SIZE[MOVER_CODE]

WARM_UP        = 300
WINDOW         = 3000
MOVE_PERIOD    = 300
MOVE_OFFSET    = 100
MOVES          = WINDOW // MOVE_PERIOD
FEED_DEPTH     = 2

# The frame that moves a window stays held at its new end until its session's
# next move, so +held=N releases N + 1 frames from a session's second move on,
# and +release=N holds one frame fewer. A move that releases nothing lands one
# past the window's end and moves it by one.
if "release" in cocotb.plusargs:
    RELEASE = int(cocotb.plusargs["release"])
    FIRST_HELD, HELD = RELEASE, max(RELEASE - 1, 0)
    MOVE_DISTANCE = 200 if RELEASE else MOVER_WIN
else:
    FIRST_HELD = HELD = int(cocotb.plusargs.get("held", "10"))
    MOVE_DISTANCE = 200


def print_rate(env, line):
    print(f"RATE {line}", flush=True)
    env.log.info("RATE %s", line)


# ============================================================================
# Radio feeds
# ============================================================================


class Feed:
    """Keeps one radio offering a record in every cycle."""

    def __init__(self, env, radio, stations):
        self.env = env
        self.radio = radio
        self.stations = list(stations)
        self.next_sn = dict.fromkeys(self.stations, 1)
        self.turn = 0
        self.injected = deque()
        self.running = True

    def background(self):
        sta = self.stations[self.turn % len(self.stations)]
        self.turn += 1
        sn = self.next_sn[sta]
        self.next_sn[sta] = sn_add(sn, 1)
        return self.env.mpdu(sta, TID, sn)

    async def run(self):
        source = self.env.sources[self.radio]
        while self.running:
            while source.count() < FEED_DEPTH:
                record = self.injected.popleft() if self.injected else self.background()
                self.env.send_nowait(self.radio, record)
            await RisingEdge(self.env.dut.clk)


# ============================================================================
# Moving sessions
# ============================================================================


class Mover:
    """A window of 64 whose held frames are released by each move."""

    def __init__(self, env, feed, sta):
        self.env = env
        self.feed = feed
        self.sta = sta
        self.start = 0
        self.held = set()
        self.released = []

    def hold(self, count):
        for offset in range(1, count + 1):
            sn = sn_add(self.start, offset)
            self.held.add(sn)
            self.feed.injected.append(self.env.mpdu(self.sta, TID, sn))

    async def move(self):
        sn = sn_add(self.start, MOVE_DISTANCE)
        record = self.env.mpdu(self.sta, TID, sn)
        self.feed.injected.append(record)
        while record.addr not in self.env.handshakes:
            await RisingEdge(self.env.dut.clk)

        new_start = sn_add(sn, 1 - MOVER_WIN)
        moved = sn_dist(new_start, self.start)
        released = {held for held in self.held if sn_dist(held, self.start) < moved}
        while new_start in self.held:
            released.add(new_start)
            new_start = sn_add(new_start, 1)
        self.held -= released
        self.held.add(sn)
        self.released.append(len(released))
        self.start = new_start
        self.hold(HELD)


def taken_between(env, first, end):
    return sum(1 for cycle, _ in env.taken if first <= cycle < end)


# ============================================================================
# Test
# ============================================================================


@cocotb.test()
async def window_moves(dut):
    """Every radio offers a frame that 45 sessions hold in every cycle, while three
    windows of 64 move in turn every 300 cycles."""
    env = RxEnv(dut, watchdog_cycles=400000)
    await env.start()
    await env.configure(num_sta=NUM_STA, stations=range(NUM_STA), reo_timeout=0)
    env.host_ready_prob = 1.0
    for sta in BACKGROUND_STA:
        await env.agr_add(sta, TID, 3, 0)
    for sta in MOVER_STA:
        await env.agr_add(sta, TID, MOVER_CODE, 0)

    feeds = [Feed(env, radio, [sta for sta in BACKGROUND_STA if sta % N_RADIO == radio])
             for radio in range(N_RADIO)]
    movers = [Mover(env, feeds[index], sta) for index, sta in enumerate(MOVER_STA)]
    for mover in movers:
        mover.hold(FIRST_HELD)
        for record in mover.feed.injected:
            env.send_nowait(mover.feed.radio, record)
        mover.feed.injected.clear()
    await env.inputs_idle()

    # Full rate without moves
    tasks = [cocotb.start_soon(feed.run()) for feed in feeds]
    await env.wait_cycles(WARM_UP)
    quiet_start = env.cycle
    await env.wait_cycles(WINDOW)

    # Full rate with a move every 300 cycles
    start = env.cycle
    for index in range(MOVES):
        await env.wait_cycles(max(1, start + index * MOVE_PERIOD + MOVE_OFFSET - env.cycle))
        await movers[index % len(movers)].move()
    await env.wait_cycles(max(1, start + WINDOW - env.cycle))

    for feed in feeds:
        feed.running = False
    for task in tasks:
        await task
    await env.inputs_idle()

    quiet_records = taken_between(env, quiet_start, quiet_start + WINDOW)
    records = taken_between(env, start, start + WINDOW)
    slot_losses = [MOVE_PERIOD - taken_between(env, start + index * MOVE_PERIOD,
                                               start + (index + 1) * MOVE_PERIOD)
                   for index in range(MOVES)]

    released = [count for mover in movers for count in mover.released]
    lost = (WINDOW - records) / MOVES
    lost_net = (quiet_records - records) / MOVES
    print_rate(env, f"window moves: {records} records in {WINDOW} cycles"
                    f" ({records / WINDOW:.3f} per cycle) with {MOVES} moves releasing {min(released)} to {max(released)} frames each (distance"
                    f" {MOVE_DISTANCE}); {quiet_records} records in {WINDOW} cycles without"
                    f" moves")
    print_rate(env, f"window moves: {lost:.1f} cycles lost per move ({lost_net:.1f} against"
                    f" the run without moves), {min(slot_losses)} to {max(slot_losses)} lost"
                    f" in each {MOVE_PERIOD}-cycle slot; allowed"
                    f" {LOST_PER_MOVE if LOST_PER_MOVE is not None else 'not set'} plus {HELD} frames of"
                    f" the moving session")

    for sta in list(BACKGROUND_STA) + list(MOVER_STA):
        await env.agr_del(sta, TID)
    await env.drain(100000)

    assert quiet_records >= WINDOW, (f"record rate without moves: {quiet_records} records"
                                     f" in {WINDOW} cycles, below one per cycle")
    # The row adds a cycle for each record of the moving session handed over
    # while the move runs. At most the HELD frames handed over behind the new
    # start can be, so the check allows all of them.
    if LOST_PER_MOVE is not None:
        allowed = float(LOST_PER_MOVE) + HELD
        assert lost <= allowed, (f"record rate with window moves: {lost:.1f} cycles lost per"
                                 f" move, over the {allowed:.0f} allowed")
