# ============================================================================
# test_rx_reo.py  Random session traffic under the session pipeline checks
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

N_TID = 8
STA_W = 1
CMD_AGR_ADD, CMD_AGR_DEL, CMD_STA_DEL = 1, 2, 3
ST_INVALID = 6
WINDOWS = (64, 256, 512, 1024)
LASTS_W = 6
PHASES = 24
PHASE_CYCLES = 1500


# ============================================================================
# Records
# ============================================================================


def pack(fields):
    """Fields as (value, width) from the most significant down."""
    word = 0
    for value, width in fields:
        word = (word << width) | (value & ((1 << width) - 1))
    return word


def desc_bits(tid, seq, qos=1):
    return pack([(random.getrandbits(40), 40), (random.randint(1, 1500), 14), (0, 2), (0, 1),
                 (0, 1), (int(not qos), 1), (qos, 1), (tid, 3), (0, 10), (0, 4), (seq, 12)])


def rec_bits(desc=0, cmd=None, bar=0, passed=0, status=0, resv=0):
    """Record, or a command given as (op, tid, win, ssn)."""
    if cmd is not None:
        op, tid, win, ssn = cmd
        word = pack([(op, 2), (0, STA_W), (tid, 3), (win, 2), (ssn, 12)])
        return pack([(1, 1), (word, 19 + STA_W), (0, 1), (0, 89), (0, 1), (0, 3), (0, 1), (0, 1)])
    return pack([(0, 1), (0, 19 + STA_W), (bar, 1), (desc, 89), (passed, 1), (status, 3),
                 (0, 1), (resv, 1)])


def resv_bit(record):
    return record & 1 and not record >> 116 & 1


def grp_bits(tid, seq, slot, slot_w):
    return pack([(desc_bits(tid, seq), 89), (slot, slot_w), (1, 1)])


class Sessions:
    """Window estimates of the eight sessions, to aim sequence numbers near them."""

    def __init__(self):
        self.agr = [False] * N_TID
        self.win = [64] * N_TID
        self.next = [0] * N_TID

    def command(self, busy):
        if busy:
            return None
        roll = random.random()
        tid = random.randrange(N_TID)
        if roll < 0.6 and not self.agr[tid]:
            code = random.choice((0, 0, 1, 2, 3))
            ssn = random.randrange(4096)
            self.agr[tid], self.win[tid], self.next[tid] = True, WINDOWS[code], ssn
            return (CMD_AGR_ADD, tid, code, ssn)
        if roll < 0.9:
            self.agr[tid] = False
            return (CMD_AGR_DEL, tid, 0, 0)
        self.agr = [False] * N_TID
        return (CMD_STA_DEL, 0, 0, 0)

    def frame_sn(self, tid):
        """Mostly in order, some inside the window, some far ahead or behind."""
        roll = random.random()
        base = self.next[tid]
        if roll < 0.45:
            seq = base
            self.next[tid] = (base + 1) % 4096
        elif roll < 0.85:
            seq = base + random.randint(1, min(self.win[tid], 80) - 1)
        elif roll < 0.93:
            seq = base + self.win[tid] + random.randint(0, 40)
            self.next[tid] = (seq - self.win[tid] // 2) % 4096
        else:
            seq = base - random.randint(1, 100)
        return seq % 4096


# ============================================================================
# Test
# ============================================================================


def bit(signal):
    return int(signal.value) & 1


def known(signal):
    """A vector as an int with unknown bits read as 0, such as the unused page slots."""
    return int("".join(b if b in "01" else "0" for b in str(signal.value)), 2)


@cocotb.test()
async def random_sessions(dut):
    """Agreements, holds, moves, BlockAckReqs, groups, deletes and timeouts on eight sessions."""
    await run_sessions(dut)


async def run_sessions(dut):
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
    for name in ("i_now", "i_timeout", "i_rec_valid", "i_rec", "i_grp_valid", "i_grp",
                 "i_grp_slot_take", "i_slot_free_valid", "i_slot_free", "i_dir_ready",
                 "i_rel_ready"):
        getattr(dut, name).value = 0
    dut.i_rst_n.value = 0
    await ClockCycles(dut.i_clk, 4)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1

    slot_w = len(dut.i_slot_free)
    rec_w = len(dut.i_rec)
    grp_w = len(dut.i_grp)
    sess_w = len(dut.cmd_sess)
    sessions = Sessions()
    record = None
    record_ready = 0
    group = None
    group_ready = 0
    group_slot = None
    # order stamps in the top field count the groups offered, so that of a
    # record and a group the one offered first is taken first
    groups_offered = 0
    delivered = []
    pending = []
    now = 0
    seen = {"holds": 0, "releases": 0, "direct": 0, "groups": 0, "commands": 0,
            "full pages": 0}

    for phase in range(PHASES):
        timeouts = [random.choice((0, 2, 4, 30)) for _ in range(N_TID)]
        tick = random.choice((1, 3, 8))
        ready_rate = random.choice((1.0, 1.0, 0.6))
        load = random.choice((0.3, 0.7, 1.0))
        for cycle in range(PHASE_CYCLES):
            await FallingEdge(dut.i_clk)
            if cycle == 0:
                dut.i_timeout.value = pack([(value, 16) for value in reversed(timeouts)])

            # handshakes of the last edge
            if record is not None and record_ready:
                record = None
            if group is not None and group_ready:
                group = None
            if bit(dut.cmd_done):
                seen["commands"] += 1
            seen["holds"] += bit(dut.dw_valid)
            seen["full pages"] += int(dut.free_pages.value) == 0

            # records: one command at a time, reservations while room is left
            record_new = False
            if record is None and random.random() < load:
                record_new = True
                roll = random.random()
                if roll < 0.01:
                    cmd = sessions.command(bit(dut.cmd_busy_r))
                    record = rec_bits(cmd=cmd) if cmd else None
                else:
                    tid = random.randrange(N_TID)
                    if roll < 0.05:
                        record = rec_bits(desc_bits(tid, sessions.next[tid] + random.randint(0, 70)),
                                          bar=1)
                    elif roll < 0.07:
                        record = rec_bits(desc_bits(tid, random.randrange(4096)), passed=1,
                                          status=ST_INVALID)
                    elif roll < 0.10:
                        record = rec_bits(desc_bits(tid, random.randrange(4096), qos=0))
                    else:
                        room = bit(dut.slot_room) and bit(dut.page_room)
                        resv = int(sessions.agr[tid] and room and random.random() < 0.95)
                        record = rec_bits(desc_bits(tid, sessions.frame_sn(tid)), resv=resv)
                if record is not None:
                    record |= (groups_offered % (1 << LASTS_W)) << (rec_w - LASTS_W)
            dut.i_rec_valid.value = int(record is not None)
            dut.i_rec.value = record or 0

            # groups: a slot from the fragment port, offered a cycle later, and
            # never beside a new record's reservation
            fresh_resv = record_new and record is not None and resv_bit(record)
            dut.i_grp_slot_take.value = 0
            if group is None and not fresh_resv:
                if group_slot is not None and bit(dut.page_room):
                    tid = random.randrange(N_TID)
                    group = grp_bits(tid, sessions.frame_sn(tid), group_slot, slot_w)
                    group |= (groups_offered % (1 << LASTS_W)) << (grp_w - LASTS_W)
                    groups_offered += 1
                    group_slot = None
                    seen["groups"] += 1
                elif (group_slot is None and random.random() < 0.05 and bit(dut.grp_slot_valid)
                      and bit(dut.slot_room)):
                    group_slot = int(dut.grp_slot.value)
                    dut.i_grp_slot_take.value = 1
            dut.i_grp_valid.value = int(group is not None)
            dut.i_grp.value = group or 0

            # deliveries, whose slots are freed from the next cycle on
            pending += delivered
            delivered = []
            dir_ready = int(random.random() < ready_rate)
            rel_ready = int(random.random() < ready_rate)
            dut.i_dir_ready.value = dir_ready
            dut.i_rel_ready.value = rel_ready
            # dir_t from bit 0: sess, agr, skip (12), status (3), slot, stored.
            # rel_t from bit 0: the 64 page slots, then the mask.
            if dir_ready and bit(dut.dir_valid):
                seen["direct"] += 1
                entry = known(dut.dir) >> (sess_w + 13)
                if entry >> (slot_w + 3) & 1:
                    delivered.append(entry >> 3 & ((1 << slot_w) - 1))
            if rel_ready and bit(dut.rel_valid):
                seen["releases"] += 1
                entry = known(dut.rel)
                mask = entry >> (64 * slot_w) & ((1 << 64) - 1)
                for pos in range(64):
                    if mask >> pos & 1:
                        delivered.append(entry >> (pos * slot_w) & ((1 << slot_w) - 1))
            free = bool(pending) and random.random() < 0.9
            dut.i_slot_free_valid.value = int(free)
            if free:
                dut.i_slot_free.value = pending.pop(random.randrange(len(pending)))

            if cycle % tick == 0:
                now = (now + 1) % 65536
                dut.i_now.value = now

            # the input handshakes depend on both valid inputs
            await Timer(1, unit="ps")
            record_ready = bit(dut.rec_ready)
            group_ready = bit(dut.grp_ready)

    dut._log.info("events: %s", seen)
    for name in ("holds", "releases", "direct", "groups", "commands"):
        assert seen[name] > 0, f"no {name}: {seen}"
