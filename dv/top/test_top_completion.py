# ============================================================================
# test_top_completion.py  Completion rate for back-to-back small batches
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge

from model.aud_model import StationConfig
from model.records import BE
from tb.env import start_env
from tb.probe import TXOP_MAX

# A lane builds a batch of one MPDU in about 25 cycles, so the completion path
# must finish one completion per 25 cycles or better to keep up with one radio.
# The figure is the mean gap between busy clears over a burst of completions
# that were all returned at once.
CYCLES_PER_COMPLETION = 25

STATIONS_PER_RADIO = 40
FIRST_STATION      = 300
FRAMES             = 3       # frames queued per station, one batch each
LENGTH             = 100

# Stage names by state code, as the RTL enumerates them
RX_STATES   = ("header", "bitmap", "check", "match", "lookup", "pause", "ready", "walk")
BAT_STATES  = ("idle", "request", "beats", "end")
BUF_STATES  = ("idle", "start", "wait", "run", "end", "end_wait", "link", "free")


class CompletionProbe:
    """Cycle of every state change of the completion path, and of every busy clear."""

    def __init__(self, env):
        self.env = env
        top = env.dut.u_dut
        # Generate scopes are looked up by name, which both simulators resolve
        self.rx = [top.u_bat._id(f"g_rx[{radio}]", extended=False).u_rx.state_r
                   for radio in range(3)]
        self.bat = top.u_bat.u_walk.state_r
        self.buf = top.u_buf.u_walk.state_r
        self.busy_valid = top.u_bat.o_busy_valid
        self.busy = top.u_bat.o_busy
        self.events = []
        self.clears = []
        self.running = True
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        last = None
        while self.running:
            await FallingEdge(self.env.dut.clk)
            cycle = int(self.env.dut.cycle.value)
            now = (tuple(int(signal.value) for signal in self.rx), int(self.bat.value),
                   int(self.buf.value))
            if now != last:
                self.events.append((cycle, now))
                last = now
            if int(self.busy_valid.value) and not int(self.busy.value):
                self.clears.append(cycle)

    def stop(self):
        self.running = False

    def stages(self, radio):
        """Mean cycles spent in each state, from the first event to the last busy clear."""
        spent = {}
        for (cycle, state), (following, _) in zip(self.events, self.events[1:]):
            rx, bat, buf = state
            for name, code in ((f"receive {RX_STATES[rx[radio]]}", rx[radio]),
                               (f"walk {BAT_STATES[bat]}", bat),
                               (f"buffer {BUF_STATES[buf]}", buf)):
                spent[name] = spent.get(name, 0) + following - cycle
        return spent


async def setup(env, radios):
    await env.configure_ac(BE, txop=TXOP_MAX, quantum=65535)
    for radio in radios:
        for index in range(STATIONS_PER_RADIO):
            sta = FIRST_STATION + STATIONS_PER_RADIO * radio + index
            await env.configure_station(sta, StationConfig(
                enable=True, radios=1 << radio, weight=15, max_bytes=(1 << 24) - 1,
                max_mpdus=1, win=(2,) * 8))
            await env.set_rate(radio, sta, 65535)
    await env.rate_source.wait()
    await env.cycles(80)
    for _ in range(FRAMES):
        for radio in radios:
            for index in range(STATIONS_PER_RADIO):
                env.send(FIRST_STATION + STATIONS_PER_RADIO * radio + index, 0, LENGTH)
    await env.ingress_idle()


async def held_batches(env, radios):
    """Let the radios build one batch per station and hold their completions."""
    for radio in radios:
        env.radios[radio].configure(acs=(BE,), txop=(TXOP_MAX, TXOP_MAX), gap=(0, 0),
                                    loss=0.0, ssn_shift=0.0, hold=True, idle_gap=8)
        env.radios[radio].start()
    while any(len(env.radios[radio].outstanding) < STATIONS_PER_RADIO for radio in radios):
        await env.cycles(50)
    for radio in radios:
        env.radios[radio].running = False
    await env.cycles(200)


async def burst(env, radios, label):
    """Return every held completion at once and time the completion path."""
    probe = CompletionProbe(env)
    await env.cycles(2)
    start = env.cycle
    count = 0
    for radio in radios:
        for batch in list(env.radios[radio].outstanding):
            env.radios[radio].complete(batch, lost=set())
            count += 1
    while len(probe.clears) < count and env.cycle - start < 40 * count + 2000:
        await env.cycles(20)
    probe.stop()
    await env.cycles(2)
    clears = probe.clears[:count]
    assert len(clears) == count, f"{label}: {len(clears)} of {count} busy clears seen"

    gaps = [later - earlier for earlier, later in zip(clears, clears[1:])]
    mean = (clears[-1] - clears[0]) / (count - 1)
    rows = [(f"{label}, completions", f"{count}"),
            (f"{label}, first busy clear", f"{clears[0] - start} cycles after the first beat"),
            (f"{label}, busy clear to busy clear",
             f"mean {mean:.1f}, least {min(gaps)}, most {max(gaps)} cycles")]
    spent = probe.stages(radios[0])
    for name in sorted(spent):
        rows.append((f"{label}, {name}", f"{spent[name] / count:.1f} cycles per completion"))
    env.report(f"completion path: {label}", rows)
    return mean


@cocotb.test()
async def completion_rate(dut):
    """Busy clears of back-to-back one-MPDU completions on one radio, then on three."""
    env = await start_env(dut, watchdog_cycles=400000)
    await setup(env, (0, 1, 2))

    await held_batches(env, (0,))
    one = await burst(env, (0,), "one radio")

    await held_batches(env, (0, 1, 2))
    three = await burst(env, (0, 1, 2), "three radios")

    print(f"TARGET completion path: {one:.1f} cycles per completion on one radio,"
          f" {three:.1f} on three radios, one-MPDU batches returned at once"
          f" (required {CYCLES_PER_COMPLETION} or fewer on one radio)", flush=True)

    for radio in env.radios:
        radio.configure(acs=(BE,), txop=(TXOP_MAX, TXOP_MAX), loss=0.0, delay=(1, 4))
        radio.start()
    await env.drain(limit=200000)
    await env.check_quiescent()
    assert one <= CYCLES_PER_COMPLETION, \
        f"{one:.1f} cycles per completion on one radio, required {CYCLES_PER_COMPLETION}"
