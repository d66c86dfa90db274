# ============================================================================
# radio.py  Radio MAC model for one radio port
# ============================================================================

import logging
import math
from collections import Counter

import cocotb
from cocotb.triggers import RisingEdge, Timer
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

from model.records import BE, NO_STATION, SN_MOD, ba_header_word, request_word

CYCLE_MASK = (1 << 64) - 1
MEASURED_MAX = (1 << 26) - 1


def pause_pattern(rng, busy):
    """Endless random pause flags, high with probability busy."""
    while True:
        yield rng.random() < busy


def set_pause(stream, generator):
    """Swap the stall pattern; without one the stream must not stay paused."""
    stream.set_pause_generator(generator)
    if generator is None:
        stream.pause = False


class Radio:
    """Requests batches, sinks them, and answers each with a BlockAck completion."""

    def __init__(self, env, index):
        self.env = env
        self.index = index
        dut = env.dut
        self.clk = dut.clk
        self.rng = env.rng
        self.model = env.model
        self.req_valid = getattr(dut, f"req{index}_valid")
        self.req_ready = getattr(dut, f"req{index}_ready")
        self.req_data = getattr(dut, f"req{index}_data")
        self.ba_count = getattr(dut, f"ba{index}_count")
        reset = dict(reset=dut.rst_n, reset_active_level=False)
        self.mpdu = AxiStreamSink(AxiStreamBus.from_prefix(dut, f"mpdu{index}"), dut.clk,
                                  byte_lanes=1, **reset)
        self.ba = AxiStreamSource(AxiStreamBus.from_prefix(dut, f"ba{index}"), dut.clk,
                                  byte_lanes=1, **reset)
        self.bar = AxiStreamSink(AxiStreamBus.from_prefix(dut, f"bar{index}"), dut.clk,
                                 byte_lanes=1, **reset)
        for name in ("mpdu", "ba", "bar"):
            logging.getLogger(f"cocotb.tb_aud_top.{name}{index}").setLevel(logging.WARNING)

        self.log = logging.getLogger(f"cocotb.tb.radio{index}")
        self.pace = None
        self.configure()
        self.queued = 0
        self.tasks = []
        self.loop = None
        self.running = False
        self.pending = 0
        self.outstanding = []
        self.batches = []
        self.empty = Counter()
        self.latencies = []
        self.rates = []
        cocotb.start_soon(self._bar_loop())

    def configure(self, acs=(BE,), txop=(2000, 64000), gap=(0, 8), loss=0.1,
                  delay=(20, 400), jitter=0.05, errors=0.0, ssn_shift=0.2, idle_gap=32,
                  hold=False):
        self.acs = acs
        self.txop = txop
        self.gap = gap
        self.loss = loss
        self.delay = delay
        self.jitter = jitter
        self.errors = errors
        self.ssn_shift = ssn_shift
        self.idle_gap = idle_gap
        self.hold = hold

    def backpressure(self, mpdu, bar):
        set_pause(self.mpdu, pause_pattern(self.rng, mpdu) if mpdu else None)
        set_pause(self.bar, pause_pattern(self.rng, bar) if bar else None)

    # ========================================================================
    # Reset
    # ========================================================================

    def abandon(self):
        for task in self.tasks:
            task.cancel()
        self.tasks = []
        self.loop = None
        self.running = False
        self.pending = 0
        self.outstanding = []
        self.ba.clear()
        self.req_valid.value = 0

    def resync(self):
        self.queued = int(self.ba_count.value)

    # ========================================================================
    # Requests
    # ========================================================================

    async def request(self, ac, txop):
        """One request and its batch. Returns (header cycle list, batch or None)."""
        self.req_data.value = request_word(ac, txop)
        self.req_valid.value = 1
        return await self.finish_request(ac, txop)

    async def finish_request(self, ac, txop):
        """Wait for the handshake of a request already driven, then take its batch."""
        while True:
            await RisingEdge(self.clk)
            if self.req_ready.value:
                break
        request_cycle = int(self.env.dut.cycle.value)
        self.req_valid.value = 0
        frame = await self.mpdu.recv(compact=False)
        beats = [(word, stamp & CYCLE_MASK) for word, stamp in zip(frame.tdata, frame.tuser)]
        counts = [frame.tuser[0] >> (64 + 16 * radio) & 0xFFFF for radio in range(3)]
        self.log.debug("radio %d request at %d: header %#018x, %d beats", self.index,
                       request_cycle, beats[0][0], len(beats))
        previous = self._previous(beats[0][0])
        batch = self.model.batch(self.index, ac, txop, request_cycle, beats)
        if batch is None:
            self.empty[beats[0][0] >> 15 & 7] += 1
            return request_cycle, beats, None
        if previous is not None:
            radio, index = previous
            if (counts[radio] - index) % 65536 >= 32768:
                self.model.fail(f"radio {self.index} batch for station {batch.sta} TID"
                                f" {batch.tid} at cycle {beats[0][1]} before the completion of"
                                f" its previous batch was accepted on radio {radio}")
        self.batches.append(batch)
        latency = beats[1][1] - request_cycle
        self.latencies.append((len(batch.frames), latency))
        if len(beats) > 2:
            span = beats[-1][1] - beats[1][1]
            self.rates.append((len(batch.frames), span))
        return request_cycle, beats, batch

    async def request_batch(self, ac, txop, bound=None, gap=20, since=None):
        """Request until a batch with MPDUs comes, accepting only NO_STATION before it.

        A station that just became servable may take up to the settle bound to
        be linked, so NO_STATION is taken as final only for a request whose
        handshake comes that many cycles after the call. When since is given,
        the bound runs from the cycle it returns instead, and it returns None
        while the station cannot yet be servable.
        """
        start = self.env.cycle
        if bound is None:
            bound = self.model.linked_bound()
        self.attempts = []
        while True:
            request_cycle, beats, batch = await self.request(ac, txop)
            if batch is not None:
                return request_cycle, beats, batch
            reason = beats[0][0] >> 15 & 7
            self.attempts.append((request_cycle, reason))
            origin = start if since is None else since()
            if reason != NO_STATION or (origin is not None and request_cycle - origin >= bound):
                self.log.info("radio %d: %d requests from cycle %d to %d got no batch, last"
                              " reason %d, bound %d", self.index, len(self.attempts),
                              start, request_cycle, reason, bound)
                return request_cycle, beats, None
            await Timer(2 * gap, unit="ns")

    def _previous(self, header_word):
        sta, tid = header_word & 0x3FF, header_word >> 10 & 7
        queue = self.model.queues.get((sta, tid))
        if queue is None or not hasattr(queue, "completion_index"):
            return None
        return queue.completion_index

    async def run(self):
        while self.running:
            # An optional pace holds requests back to a set dequeue rate
            if self.pace is not None and not self.pace():
                await Timer(2 * 8, unit="ns")
                continue
            ac = self.rng.choice(self.acs)
            txop = self.rng.randint(*self.txop)
            _, _, batch = await self.request(ac, txop)
            if batch is None:
                await Timer(self.idle_gap * 2, unit="ns")
            else:
                self.pending += 1
                self.outstanding.append(batch)
                if not self.hold:
                    self.tasks.append(cocotb.start_soon(self._complete_later(batch)))
            low, high = self.gap
            if high:
                await Timer(2 * self.rng.randint(low, high) + 2, unit="ns")

    def start(self):
        # A loop stopped by clearing running can still wait on its last request.
        # It is resumed instead of started twice, because two loops would share
        # one handshake and stamp the next batch with the previous request cycle.
        if not self.running:
            self.running = True
            if self.loop is None or self.loop.done():
                self.loop = cocotb.start_soon(self.run())
                self.tasks.append(self.loop)

    async def stop(self):
        self.running = False
        while self.pending:
            await Timer(200, unit="ns")
        await self.ba.wait()

    def idle(self):
        return self.pending == 0 and self.ba.idle()

    # ========================================================================
    # Completions
    # ========================================================================

    async def _complete_later(self, batch):
        delay = self.rng.randint(*self.delay)
        if delay:
            await Timer(2 * delay, unit="ns")
        self.complete(batch)

    def measured(self, batch):
        estimate = batch.estimate()
        value = int(estimate * (1 + self.rng.uniform(-self.jitter, self.jitter)))
        return max(0, min(MEASURED_MAX, value))

    def complete(self, batch, lost=None, ssn=None, beats=None, measured=None, bitmap=None):
        """Send the completion of a batch.

        lost holds the SNs the client missed. A bitmap given as a list of words
        is sent as it is, with ssn defaulting to the first SN of the batch, so
        that bits of frames outside the batch can be set too.
        """
        sns = batch.sns
        if bitmap is not None:
            ssn = sns[0] if ssn is None else ssn
            beats = len(bitmap) if beats is None else beats
            return self._send_completion(batch, ssn, beats, list(bitmap),
                                         self.measured(batch) if measured is None else measured)
        if lost is None:
            lost = {sn for sn in sns if self.rng.random() < self.loss}
        first, last = sns[0], sns[-1]
        if ssn is None:
            ssn = first
            if self.rng.random() < self.ssn_shift:
                # Start past a run of acknowledged frames, or before the batch
                acked_run = 0
                for sn in sns:
                    if sn in lost:
                        break
                    acked_run += 1
                ssn = (first + self.rng.randint(0, acked_run)) % SN_MOD \
                    if self.rng.random() < 0.5 else (first - self.rng.randint(1, 64)) % SN_MOD
        span = (last - ssn) % SN_MOD + 1
        if beats is None:
            beats = min(16, math.ceil(span / 64)) if span <= 2048 else 0
        bitmap = [0] * beats
        for sn in sns:
            offset = (sn - ssn) % SN_MOD
            if offset < 64 * beats and sn not in lost:
                bitmap[offset // 64] |= 1 << (offset % 64)
        measured = self.measured(batch) if measured is None else measured

        if self.errors and self.rng.random() < self.errors:
            self.inject_error(batch, ssn, bitmap, measured)
        return self._send_completion(batch, ssn, beats, bitmap, measured)

    def _send_completion(self, batch, ssn, beats, bitmap, measured):
        batch.measured = measured
        self.model.completion(batch, ssn, beats, bitmap, measured, self.env.cycle)
        self.queued += 1
        batch.ba_index = self.queued
        self.model.queue(batch.sta, batch.tid).completion_index = (self.index, self.queued)
        header = ba_header_word(batch.sta, batch.tid, ssn, beats, batch.tag, measured)
        self.ba.send_nowait(AxiStreamFrame([header] + bitmap))
        if batch in self.outstanding:
            self.outstanding.remove(batch)
            self.pending -= 1
        return ssn, beats, bitmap

    def taken(self, index):
        """Whether the block has accepted the completion queued as number index."""
        return (int(self.ba_count.value) - index) % 65536 < 32768

    async def accepted(self, batch):
        """Cycle of the handshake of the last beat of a batch's completion."""
        while (int(self.ba_count.value) - batch.ba_index) % 65536 >= 32768:
            await RisingEdge(self.clk)
        return int(self.env.dut.cycle.value)

    def send_raw(self, words):
        """A completion that the block must drain as a protocol error."""
        self.model.protocol_error(self.index)
        self.queued += 1
        self.ba.send_nowait(AxiStreamFrame(words))

    def inject_error(self, batch, ssn, bitmap, measured):
        kind = self.rng.choice(["tag", "beats_short", "beats_long", "station"])
        header = ba_header_word(batch.sta, batch.tid, ssn, len(bitmap),
                                (batch.tag + 1 + self.rng.randrange(255)) % 256 if kind == "tag"
                                else batch.tag, measured)
        if kind == "tag":
            self.send_raw([header] + bitmap)
        elif kind == "beats_short":
            words = [ba_header_word(batch.sta, batch.tid, ssn, len(bitmap) + 1, batch.tag,
                                    measured)] + bitmap
            self.send_raw(words)
        elif kind == "beats_long":
            words = [ba_header_word(batch.sta, batch.tid, ssn, max(0, len(bitmap) - 1),
                                    batch.tag, measured)] + bitmap + [0]
            if len(bitmap) == 0:
                words = words[:1] + [0]
            self.send_raw(words)
        else:
            other = (batch.tid + 1) % 8
            self.send_raw([ba_header_word(batch.sta, other, ssn, len(bitmap), batch.tag,
                                          measured)] + bitmap)

    def stale(self, batch):
        """Resend a processed completion, which must now match nothing."""
        header = ba_header_word(batch.sta, batch.tid, batch.frames[0].sn, 1, batch.tag, 100)
        self.send_raw([header, (1 << 64) - 1])

    # ========================================================================
    # BlockAckReq
    # ========================================================================

    async def _bar_loop(self):
        while True:
            frame = await self.bar.recv(compact=False)
            for word, stamp in zip(frame.tdata, frame.tuser):
                self.model.bar(self.index, word, stamp)
