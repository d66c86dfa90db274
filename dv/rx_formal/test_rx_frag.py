# ============================================================================
# test_rx_frag.py  Random fragment traffic under the defragmentation checks
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

N_STA = 2
N_SLOT = 32
N_TID = 8
STA_W = 1
CMD_STA_DEL = 3
PHASES = 30
PHASE_CYCLES = 500


# ============================================================================
# Records
# ============================================================================


def pack(fields):
    """Fields as (value, width) from the most significant down."""
    word = 0
    for value, width in fields:
        word = (word << width) | (value & ((1 << width) - 1))
    return word


def desc_bits(sta, tidx, seq, frag, more, retry):
    qos = int(tidx < N_TID)
    tid = tidx if qos else 0
    return pack([(random.getrandbits(40), 40), (random.randint(1, 1500), 14), (0, 2),
                 (retry, 1), (more, 1), (int(not qos), 1), (qos, 1), (tid, 3), (sta, 10),
                 (frag, 4), (seq, 12)])


def rec_bits(desc=0, cmd_sta=None):
    """Reserved fragment, or a station delete when cmd_sta is given."""
    is_cmd = cmd_sta is not None
    cmd = pack([(CMD_STA_DEL, 2), (cmd_sta or 0, STA_W), (0, 3), (0, 2), (0, 12)])
    return pack([(int(is_cmd), 1), (cmd if is_cmd else 0, 19 + STA_W), (0, 1), (desc, 89),
                 (0, 1), (0, 3), (0, 1), (int(not is_cmd), 1)])


class Source:
    """Fragment sequences per key, mostly in order, with repeats and faults."""

    def __init__(self):
        self.state = {}
        self.faults = 0.15

    def next(self):
        if random.random() < 0.003:
            return rec_bits(cmd_sta=random.randrange(N_STA))
        key = random.choice(((0, 3), (1, 8), (0, 0)))
        seq, frag = self.state.get(key, (random.randrange(4096), None))
        # faults of 0.15 gives the shares below, and 0 almost none
        roll = random.random() / max(self.faults, 0.01) * 0.15
        if frag is None or roll < 0.04:
            seq, frag = (seq + 1) % 4096, 0
        elif roll < 0.08:
            return rec_bits(desc_bits(*key, seq, frag, 1, 1))
        elif roll < 0.12:
            frag = (frag + random.randint(2, 5)) % 16
        elif roll < 0.15:
            seq = (seq + 7) % 4096
        else:
            frag = (frag + 1) % 16
        # long MSDUs reach sixteen fragments and then break
        last = frag != 0 and random.random() < (0.02 if key[1] == 3 else 0.25)
        more = int(not last or frag == 0)
        self.state[key] = (seq, None if not more else frag)
        return rec_bits(desc_bits(*key, seq, frag, more, 0))


# ============================================================================
# Test
# ============================================================================


def bit(signal):
    return int(signal.value) & 1


def drive_sides(dut, rates):
    """A slot that no fragment holds, and the ready inputs at their rates."""
    live = int(dut.live_r.value)
    free = [slot for slot in range(N_SLOT) if not live >> slot & 1]
    dut.i_slot_valid.value = int(bool(free))
    dut.i_slot.value = random.choice(free) if free else 0
    dut.i_dw_ready.value = int(random.random() < rates[0])
    dut.i_grp_ready.value = int(random.random() < rates[1])
    dut.i_disc_ready.value = int(random.random() < rates[2])


@cocotb.test()
async def random_fragments(dut):
    """Fragments of two stations and three keys, station deletes, timeouts and backpressure."""
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
    for name in ("i_rec_valid", "i_rec", "i_slot_valid", "i_slot", "i_dw_ready", "i_grp_ready",
                 "i_disc_ready", "i_now", "i_timeout"):
        getattr(dut, name).value = 0
    dut.i_rst_n.value = 0
    await ClockCycles(dut.i_clk, 4)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1

    source = Source()
    record = None
    ready = 0
    now = 0
    seen = {"groups": 0, "discards": 0, "chains of 16": 0, "sweep discards": 0,
            "duplicates": 0, "deletes done": 0}

    for phase in range(PHASES):
        source.faults = random.choice((0.0, 0.15))
        timeout = random.choice((0, 0, 3, 12, 200))
        dut.i_timeout.value = timeout
        tick = random.choice((1, 4, 16))
        rates = [random.choice((0.3, 0.8, 1.0)) for _ in range(3)]
        for cycle in range(PHASE_CYCLES):
            await FallingEdge(dut.i_clk)

            # results of the last edge
            if record is not None and ready:
                record = None
            if bit(dut.disc_valid) and bit(dut.i_disc_ready):
                seen["discards"] += 1
                seen["chains of 16"] += int(dut.disc.value) >> 3 & 0x1F == 16
                seen["duplicates"] += int(dut.disc.value) & 7 == 1
            if bit(dut.grp_valid) and bit(dut.i_grp_ready):
                seen["groups"] += 1
            seen["sweep discards"] += bit(dut.u_frag.sweep_discard)
            seen["deletes done"] += bit(dut.cmd_done)

            # records, held until taken
            if record is None and random.random() < 0.7:
                record = source.next()
            dut.i_rec_valid.value = int(record is not None)
            dut.i_rec.value = record or 0
            ready = bit(dut.rec_ready)

            drive_sides(dut, rates)
            if cycle % tick == 0:
                now = (now + 1) % 65536
                dut.i_now.value = now

    # the last record taken, then a drain with every timeout short
    while record is not None and not ready:
        await FallingEdge(dut.i_clk)
        drive_sides(dut, (1.0, 1.0, 1.0))
        ready = bit(dut.rec_ready)
    await FallingEdge(dut.i_clk)
    drive_sides(dut, (1.0, 1.0, 1.0))
    dut.i_rec_valid.value = 0
    dut.i_timeout.value = 1
    for _ in range(300):
        await FallingEdge(dut.i_clk)
        drive_sides(dut, (1.0, 1.0, 1.0))
        now = (now + 1) % 65536
        dut.i_now.value = now
    await ClockCycles(dut.i_clk, 2)

    dut._log.info("events: %s", seen)
    assert int(dut.live_r.value) == 0, "fragments still held after the drain"
    assert all(count > 0 for count in seen.values()), f"a case was never reached: {seen}"
