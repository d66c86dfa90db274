# ============================================================================
# test_rx_backpressure.py  Latency and record rate after delivery backpressure
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge

from rx_model.records import N_RADIO
from rx_tb.env import IN_ORDER_LIMIT, RxEnv
from rx_top.test_rx_latency_cases import case

NUM_STA     = 8
BULK        = ((0, 4), (2, 5))      # (radio, station), TID 0, no agreement
BULK_TID    = 0
LENGTH      = 100
BURST       = 20
GAP         = (0, 59)
SLOW_BURSTS = 60
FAST_BURSTS = 20
SLOW_READY  = 0.3

AGR_RADIO   = 1
AGR_STA     = 1
AGR_TID     = 3
AGR_CODE    = 1                     # window 256
AGR_BURST   = (1, 5)

READY_LOW_LIMIT = 4


# ============================================================================
# Ready watch
# ============================================================================


class ReadyWatch:
    """Runs of cycles in which a radio offers a record and o_rx_tready is low."""

    def __init__(self, env):
        self.env = env
        self.runs = []              # (first cycle, cycles, radio)
        self.offered = []           # cycles with a record offered on any radio
        self.running = True

    async def run(self):
        dut = self.env.dut
        ports = [(getattr(dut, f"rx{radio}_tvalid"), getattr(dut, f"rx{radio}_tready"))
                 for radio in range(N_RADIO)]
        starts = [None] * N_RADIO

        # Sampled at the falling edge, where the cycle count matches the handshake stamps
        while self.running:
            await FallingEdge(dut.clk)
            cycle = self.env.cycle
            any_valid = False
            for radio, (valid, ready) in enumerate(ports):
                offered = int(valid.value)
                any_valid |= bool(offered)
                if offered and not int(ready.value):
                    if starts[radio] is None:
                        starts[radio] = cycle
                elif starts[radio] is not None:
                    self.runs.append((starts[radio], cycle - starts[radio], radio))
                    starts[radio] = None
            if any_valid:
                self.offered.append(cycle)
        for radio, start in enumerate(starts):
            if start is not None:
                self.runs.append((start, self.env.cycle - start, radio))

    def longest(self, first):
        """Longest run counted from cycle first on, as (cycles, radio, first cycle counted,
        whole run's cycles, whole run's first cycle)."""
        clipped = [(start + length - max(start, first), radio, max(start, first), length, start)
                   for start, length, radio in self.runs if start + length > first]
        return max(clipped, default=(0, None, None, 0, None))


# ============================================================================
# Bursts
# ============================================================================


class Bursts:
    def __init__(self, env, agreement):
        self.env = env
        self.agreement = agreement
        self.next_sn = {sta: 0 for _, sta in BULK}
        self.agr_sn = 0
        self.switch = None
        self.due = set()
        self.watch = ReadyWatch(env)

    def offer(self):
        env = self.env
        for radio, sta in BULK:
            for _ in range(BURST):
                env.send_nowait(radio, env.mpdu(sta, BULK_TID, self.next_sn[sta], length=LENGTH))
                self.next_sn[sta] += 1
        if self.agreement:
            for _ in range(env.rng.randint(*AGR_BURST)):
                env.send_nowait(AGR_RADIO, env.mpdu(AGR_STA, AGR_TID, self.agr_sn,
                                                    length=LENGTH))
                self.agr_sn += 1

    async def full_rate(self):
        env = self.env
        await FallingEdge(env.dut.clk)
        env.host_ready_prob = 1.0
        self.switch = env.intervals[-1][1]
        env.flush(env.cycle - 1)
        self.due = set(env.model.expected)
        cocotb.start_soon(self.watch.run())

    async def run(self):
        env = self.env
        env.host_ready_prob = SLOW_READY
        for index in range(SLOW_BURSTS + FAST_BURSTS):
            if index == SLOW_BURSTS:
                await self.full_rate()
            self.offer()
            await env.inputs_idle()
            gap = env.rng.randint(*GAP)
            if gap:
                await env.cycles(gap)
        await env.drain(100000)
        self.watch.running = False
        await env.cycles(2)

    def drain_figures(self):
        """Descriptors due at the switch and the cycles they took to leave."""
        left = [self.env.latencies[addr][1] for addr in self.due]
        took = max(left, default=self.switch) - self.switch
        return len(self.due), took


async def start_env(dut, agreement):
    env = RxEnv(dut, watchdog_cycles=300000)
    await env.start()
    await env.configure(num_sta=NUM_STA, stations=range(NUM_STA), reo_timeout=0)
    if agreement:
        await env.agr_add(AGR_STA, AGR_TID, AGR_CODE, 0)
    return env


def judge_latency(env, bursts, name):
    """MPDUs handed over once the host took every beat, against 32 cycles plus the
    model's backlog. The descriptors still waiting from the backpressure phase count
    in that backlog as at-once descriptors ahead that have not left."""
    judged = [record for addr, record in env.sent.items()
              if not env.stalled(*env.latencies[addr])]
    assert judged, f"{name}: no MPDU handed over after the host took every beat"
    not_in_order = [(record.sta, record.sn) for record in judged
                    if record.addr not in env.allowances]
    assert not not_in_order, (f"{name}: MPDUs not taken as in order (sta, sn):"
                              f" {not_in_order[:6]}")

    def excess(record):
        handshake, delivered = env.latencies[record.addr]
        return delivered - handshake - env.allowances[record.addr]

    judged.sort(key=excess, reverse=True)
    worst = judged[0]
    handshake, delivered = env.latencies[worst.addr]
    over = sum(1 for record in judged if excess(record) > IN_ORDER_LIMIT)
    due, took = bursts.drain_figures()
    env.log.info("%s: host ready in every cycle from cycle %d with %d descriptors due, which"
                 " took %d cycles to leave; %d MPDUs judged, worst sta %d sn %d %d cycles"
                 " with an allowance of %d (bound %d), %d past the bound", name,
                 bursts.switch, due, took, len(judged), worst.sta, worst.sn,
                 delivered - handshake, env.allowances[worst.addr],
                 IN_ORDER_LIMIT + env.allowances[worst.addr], over)
    return judged


# ============================================================================
# Tests
# ============================================================================


@case("latency")
async def latency_after_backpressure(dut):
    """In-order MPDUs of two radios, handed over once the host takes every beat again
    after 60 bursts at 30% host readiness."""
    env = await start_env(dut, agreement=False)
    bursts = Bursts(env, agreement=False)
    await bursts.run()
    judged = judge_latency(env, bursts, "latency after backpressure")
    env.check_latency(judged)


@case("rate")
async def rate_after_backpressure(dut):
    """As the latency case, with an agreement's in-order MPDUs on the third radio, and
    the input held to one record per cycle once the waiting descriptors could have left."""
    env = await start_env(dut, agreement=True)
    bursts = Bursts(env, agreement=True)
    await bursts.run()
    judged = judge_latency(env, bursts, "rate after backpressure")

    watch = bursts.watch
    due, _ = bursts.drain_figures()
    first = bursts.switch + due + IN_ORDER_LIMIT
    offered = sum(1 for cycle in watch.offered if cycle >= first)
    after_switch = watch.longest(bursts.switch)
    in_window = watch.longest(first)
    env.log.info("rate after backpressure: longest ready-low run %d cycles on radio %s at"
                 " cycle %s after the switch at %d; %d cycles with a record offered from"
                 " cycle %d, longest run there %d cycles on radio %s at cycle %s",
                 *after_switch[:3], bursts.switch, offered, first, *in_window[:3])
    assert offered, (f"rate after backpressure: no record offered from cycle {first}, so the"
                     f" rate was not checked")
    assert in_window[0] <= READY_LOW_LIMIT, (
        f"rate after backpressure: o_rx_tready of radio {in_window[1]} low with a record"
        f" offered for {in_window[0]} cycles from cycle {in_window[2]} ({in_window[3]} from"
        f" cycle {in_window[4]}), limit {READY_LOW_LIMIT}; host ready from cycle"
        f" {bursts.switch} with {due} descriptors due")
    env.check_latency(judged)
