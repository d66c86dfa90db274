# ============================================================================
# completions.py  Times of the completions a radio offers and the block takes
# ============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from model.records import N_RADIO


class CompletionTimes:
    """Cycle each completion is offered and the cycle its last beat is taken."""

    def __init__(self, env):
        self.env = env
        self.offered = {radio.index: {} for radio in env.radios}
        self.taken = {radio.index: {} for radio in env.radios}
        self.batches = {radio.index: {} for radio in env.radios}
        self.tready_low = {radio.index: (0, None) for radio in env.radios}
        self.stalled = {radio.index: (0, None) for radio in env.radios}
        self.running = True
        for radio in env.radios:
            original = radio._send_completion

            def send(batch, ssn, beats, bitmap, measured, radio=radio, original=original):
                result = original(batch, ssn, beats, bitmap, measured)
                self.offered[radio.index][batch.ba_index] = env.cycle
                self.batches[radio.index][batch.ba_index % 65536] = batch
                return result

            radio._send_completion = send
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        env = self.env
        dut = env.dut
        counts = [int(radio.ba_count.value) for radio in env.radios]
        low = [0] * N_RADIO
        stalled = [0] * N_RADIO
        while self.running:
            await RisingEdge(dut.clk)
            cycle = env.cycle
            for radio in env.radios:
                index = radio.index
                now = int(radio.ba_count.value)
                while counts[index] != now:
                    counts[index] = (counts[index] + 1) % 65536
                    self.taken[index][counts[index]] = cycle
                if int(getattr(dut, f"ba{index}_tready").value):
                    low[index] = stalled[index] = 0
                    continue
                low[index] += 1
                if low[index] > self.tready_low[index][0]:
                    self.tready_low[index] = (low[index], cycle - low[index] + 1)
                if int(getattr(dut, f"ba{index}_tvalid").value):
                    stalled[index] += 1
                    if stalled[index] > self.stalled[index][0]:
                        self.stalled[index] = (stalled[index], cycle - stalled[index] + 1)
                else:
                    stalled[index] = 0

    def stop(self):
        self.running = False

    def completed_mpdus(self, since, until):
        """MPDUs of the completions whose last beat was taken in [since, until)."""
        total = 0
        for radio, taken in self.taken.items():
            for index, cycle in taken.items():
                batch = self.batches[radio].get(index)
                if since <= cycle < until and batch is not None:
                    total += len(batch.frames)
        return total

    def waits(self, since=0, until=None):
        """(radio, index, wait) of completions offered in the range, None while not taken."""
        rows = []
        for radio, offered in self.offered.items():
            for index, cycle in offered.items():
                if cycle < since or (until is not None and cycle >= until):
                    continue
                taken = self.taken[radio].get(index % 65536)
                rows.append((radio, index, None if taken is None else taken - cycle, cycle))
        return rows
