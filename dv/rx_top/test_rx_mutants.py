# ============================================================================
# test_rx_mutants.py  Directed tests of the receive engine mutant campaign
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge

from rx_model.records import DEFRAG_ERROR, DELIVERED, PAGE_SNS
from rx_tb.env import RxEnv

# One test list entry per case selects its test with +case=NAME
SELECTED = cocotb.plusargs.get("case")


def case(name):
    return cocotb.test(skip=SELECTED not in (None, name))


async def hold(env, items):
    """Queue (radio, record) pairs and wait until every radio has handed them over."""
    await env.send_all(items)
    await env.settle(64)


# ============================================================================
# Window moves under a stalled host
# ============================================================================

MOVE_SESSIONS = 4
MOVE_PAGES    = 16
MOVE_WINDOW   = 3          # code of a window of 1,024
MOVE_TIMEOUT  = 1000       # ticks, long enough never to expire here
MOVE_STALL    = 3000
MOVE_FILLERS  = 24
MOVE_TARGETS  = (8 * PAGE_SNS + 1, 1024)


@case("stalled_moves")
async def stalled_moves(dut):
    """BlockAckReqs release more pages than the release queues hold while the host stalls."""
    env = RxEnv(dut, watchdog_cycles=100000)
    await env.start()
    await env.configure(num_sta=8, stations=range(1, 8), reo_timeout=MOVE_TIMEOUT)
    for sta in range(1, MOVE_SESSIONS + 2):
        await env.agr_add(sta, 0, MOVE_WINDOW, 0)
    expected = []

    # Two frames held on every page of each session
    items = []
    for sta in range(1, MOVE_SESSIONS + 1):
        for page in range(MOVE_PAGES):
            for offset in (1, 33):
                record = env.mpdu(sta, 0, page * PAGE_SNS + offset)
                items.append((sta % 3, record))
                expected.append((record, DELIVERED))
    await hold(env, items)

    # One release entry per page. The first BlockAckReqs stop inside the window, with held
    # pages after their target.
    env.host_stall(True)
    bars = [(sta % 3, env.bar(sta, 0, ssn)) for ssn in MOVE_TARGETS
            for sta in range(1, MOVE_SESSIONS + 1)]
    await env.send_all(bars)

    # Holds of one more session queue up behind them
    sta = MOVE_SESSIONS + 1
    fillers = [env.mpdu(sta, 0, 1 + index) for index in range(MOVE_FILLERS)]
    for record in fillers:
        env.send_nowait(sta % 3, record)
    expected += [(record, DELIVERED) for record in fillers]
    await env.wait_cycles(MOVE_STALL)
    env.host_stall(False)
    await env.inputs_idle()

    last = env.mpdu(sta, 0, 0)
    await env.send(sta % 3, last)
    expected.append((last, DELIVERED))
    await env.drain(40000)
    env.expect(expected)
    for sta in range(1, MOVE_SESSIONS + 2):
        await env.check_counters(sta, 0)


# ============================================================================
# Context expiry behind a long release
# ============================================================================

EXPIRY_SESSIONS = 3
EXPIRY_TICK_DIV = 16
EXPIRY_TICKS    = 4


@case("expiry_behind_release")
async def expiry_behind_release(dut):
    """A context expires while 3,069 released frames are read and leaves within its bound."""
    env = RxEnv(dut, watchdog_cycles=100000)
    await env.start()
    await env.configure(num_sta=8, stations=range(1, 8), reo_timeout=0,
                        tick_div=EXPIRY_TICK_DIV, defrag_timeout=EXPIRY_TICKS)
    for sta in range(1, EXPIRY_SESSIONS + 1):
        await env.agr_add(sta, 0, MOVE_WINDOW, 0)

    # A full window held in each session
    held = [[env.mpdu(sta, 0, sn) for sn in range(1, 1024)]
            for sta in range(1, EXPIRY_SESSIONS + 1)]
    await hold(env, [(index, record) for index, records in enumerate(held)
                     for record in records])

    # The starts release every window, and the context opened next expires during the reads
    starts = [env.mpdu(sta, 0, 0) for sta in range(1, EXPIRY_SESSIONS + 1)]
    await env.send_all([(index, record) for index, record in enumerate(starts)])
    opened = env.mpdu(5, 1, 40, fn=0, more=1)
    await env.send(0, opened)

    await env.drain(40000)
    env.expect([(record, DELIVERED) for records in held + [starts] for record in records]
               + [(opened, DEFRAG_ERROR)])


# ============================================================================
# Slot offers shared by fragments and holds
# ============================================================================

OFFER_PATTERNS = 4
OFFER_BURSTS   = 8
OFFER_KEYS     = 6


class OfferWatch:
    """Each slot port of the store is offered again within two cycles of a take."""

    def __init__(self, env):
        store = env.dut.u_dut.u_store
        self.env = env
        self.ports = [("session pipeline", store.o_reo_slot_valid, store.i_reo_slot_take),
                      ("fragment unit", store.o_frag_slot_valid, store.i_frag_slot_take)]
        self.waits = [None] * len(self.ports)
        self.takes = [0] * len(self.ports)
        self.late = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await FallingEdge(self.env.dut.clk)
            for index, (name, valid, take) in enumerate(self.ports):
                if int(take.value):
                    self.takes[index] += 1
                    self.waits[index] = 0
                elif self.waits[index] is not None:
                    if int(valid.value):
                        self.waits[index] = None
                    else:
                        self.waits[index] += 1
                        if self.waits[index] == 2:
                            self.late.append((name, self.env.cycle))
                            self.waits[index] = None

    def check(self):
        self.task.cancel()
        assert all(self.takes), f"slot takes per port: {self.takes}"
        assert not self.late, f"slot offers not back two cycles after a take (port, cycle):" \
                              f" {self.late[:6]}"


@case("slot_offers")
async def slot_offers(dut):
    """Open fragments and held frames from one radio take slots from both ports at once."""
    env = RxEnv(dut, watchdog_cycles=100000)
    await env.start()
    await env.configure(num_sta=8, stations=range(1, 8), reo_timeout=0)
    await env.agr_add(1, 0, MOVE_WINDOW, 0)
    watch = OfferWatch(env)
    keys = [(sta, tid) for tid in range(8) for sta in range(2, 8)]
    expected = []

    # Fragments that leave their contexts open do not hold back the records behind them
    for pattern in range(OFFER_PATTERNS):
        records = []
        for burst in range(OFFER_BURSTS):
            for sta, tid in keys[OFFER_KEYS * burst:OFFER_KEYS * (burst + 1)]:
                records.append(env.mpdu(sta, tid, 100 * pattern + tid, fn=0, more=1))
            first = 1 + 256 * pattern + 8 * burst
            records += [env.mpdu(1, 0, first + offset) for offset in range(8 - 2 * pattern)]
        closing = [env.mpdu(sta, tid, 100 * pattern + tid, fn=1, more=0)
                   for sta, tid in keys[:OFFER_KEYS * OFFER_BURSTS]]
        await env.send_all([(0, record) for record in records + closing])
        expected += [(record, DELIVERED) for record in records + closing]
        await env.settle(64)

    await env.send(0, env.bar(1, 0, 256 * OFFER_PATTERNS))
    await env.drain(20000)
    env.expect(expected)
    watch.check()
