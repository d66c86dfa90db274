# ============================================================================
# test_reo_random.py  Random traffic of the session pipeline
# ============================================================================

import cocotb

from unit.rx_reo.reo_bench import start
from unit.rx_reo.reo_model import INVALID, SN_MOD

# Stations that frames outside the agreements come from
N_STA_TEST = 16


class Originator:
    """Sender of one session: A-MPDUs with losses, retries and window jumps."""

    def __init__(self, bench, sta, tid, ssn, win_code):
        self.bench = bench
        self.sta = sta
        self.tid = tid
        self.next = ssn
        self.win = (64, 256, 512, 1024)[win_code]
        self.lost = []

    def burst(self):
        rng = self.bench.rng
        frames = self.lost[:]
        self.lost = []
        for _ in range(rng.randrange(1, 24)):
            frames.append(self.next)
            self.next = (self.next + 1) % SN_MOD
        for seq in frames:
            if rng.random() < 0.1:
                self.lost.append(seq)
                continue
            self.bench.mpdu(self.sta, self.tid, seq, retry=int(rng.random() < 0.1))
            if rng.random() < 0.03:
                self.bench.mpdu(self.sta, self.tid, seq, retry=1)
        choice = rng.random()
        if choice < 0.03 and self.lost:
            self.bench.bar(self.sta, self.tid, self.next)
            self.lost = []
        elif choice < 0.05:
            self.next = (self.next + self.win + rng.randrange(1, 1000)) % SN_MOD
            self.lost = []
        elif choice < 0.07:
            self.bench.group(self.sta, self.tid, self.next)
            self.next = (self.next + 1) % SN_MOD


async def random_traffic(dut, seed, bursts, ready_rate, sweep=False):
    # the run's seed picks the traffic, so each seed of the test list differs
    bursts = int(cocotb.plusargs.get("bursts", bursts))
    bench = await start(dut, seed + 1000 * cocotb.RANDOM_SEED)
    if sweep:
        # checks run among the records but no timeout comes due
        bench.set_timeouts(30000, 1000)
    bench.dir_ready_rate = ready_rate
    bench.rel_ready_rate = ready_rate
    rng = bench.rng
    senders = []
    for index in range(6):
        sta = 1 + index // 2
        tid = (index * 3) % 8
        win_code = rng.randrange(4)
        ssn = rng.randrange(SN_MOD)
        bench.add(sta, tid, ssn, win_code)
        senders.append(Originator(bench, sta, tid, ssn, win_code))
    for _ in range(bursts):
        rng.choice(senders).burst()
        if rng.random() < 0.1:
            bench.mpdu(rng.randrange(N_STA_TEST), rng.randrange(8), rng.randrange(SN_MOD), qos=0)
        if rng.random() < 0.05:
            bench.passed(rng.randrange(N_STA_TEST), 0, 0, INVALID)
        while len(bench.recs) > 64:
            await bench.cycles(16)
    await bench.settle()
    if bench.groups_refused:
        dut._log.info("%d groups refused for want of a slot", bench.groups_refused)
    bench.check(drained=False)
    for sta in (1, 2, 3):
        bench.station_delete(sta)
    await bench.settle()
    bench.check()


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def test_random(dut):
    """Six sessions with losses, retries, jumps and groups, host always ready."""
    await random_traffic(dut, 21, 400, 1.0)


@cocotb.test(timeout_time=6000, timeout_unit="us")
async def test_random_backpressure(dut):
    """The same traffic with the output unit taking entries at random."""
    await random_traffic(dut, 22, 400, 0.4)


@cocotb.test(timeout_time=6000, timeout_unit="us")
async def test_random_sweep(dut):
    """The traffic with timeout checks running and the output unit at random."""
    await random_traffic(dut, 23, 400, 0.6, sweep=True)
