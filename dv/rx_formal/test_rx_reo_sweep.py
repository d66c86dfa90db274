# ============================================================================
# test_rx_reo_sweep.py  Random sweep pushes and grants under the sweep checks
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

N_SESS = 8
STA_W = 1
SESS_W = STA_W + 3
OP_CHECK, OP_FIND, OP_TIME = 5, 6, 7
DESC_W = 89
LASTS_W = 6
TIME_W = 16  # park time of an operation, below its replay and last flags
PHASES = 20
PHASE_CYCLES = 1000


def pack(fields):
    """Fields as (value, width) from the most significant down."""
    word = 0
    for value, width in fields:
        word = (word << width) | (value & ((1 << width) - 1))
    return word


def record():
    """A frame record, or now and then a register command."""
    if random.random() < 0.05:
        cmd = pack([(random.randint(1, 3), 2), (0, STA_W), (random.randrange(8), 3), (0, 2),
                    (random.randrange(4096), 12)])
        return pack([(1, 1), (cmd, 19 + STA_W), (0, 1), (0, DESC_W), (0, 1), (0, 3), (0, 1), (0, 1)])
    return pack([(0, 1), (0, 19 + STA_W), (random.getrandbits(1), 1),
                 (random.getrandbits(DESC_W), DESC_W), (random.getrandbits(1), 1), (0, 3), (0, 1),
                 (random.getrandbits(1), 1)])


def bit(signal):
    return int(signal.value) & 1


@cocotb.test()
async def random_sweep(dut):
    """Timed and untimed sessions pushed, checked, retired and pushed back beside records."""
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
    timeouts = [random.choice((0, 0, 3, 40)) for _ in range(8)]
    timeouts[0], timeouts[1] = 3, 0
    dut.i_timeout.value = pack([(value, 16) for value in reversed(timeouts)])
    for name in ("i_rec_valid", "i_rec", "i_grp_valid", "i_grp", "i_retire", "i_flush", "i_hold",
                 "i_engine", "i_queued", "i_follow_valid", "i_follow",
                 "i_push", "i_push_sess"):
        getattr(dut, name).value = 0
    dut.i_rst_n.value = 0
    await ClockCycles(dut.i_clk, 4)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1

    follow_w = len(dut.i_follow)
    grp_w = len(dut.i_grp)
    # pass flag of an operation, just below its descriptor
    pass_bit = follow_w - 3 - SESS_W - DESC_W - 1
    rec = None
    rec_ready = 0
    grp = None
    grp_ready = 0
    back = None
    retired = 0
    engine = queued = 0
    seen = {"checks": 0, "pushes": 0, "stalls": 0, "recirculations": 0, "skips": 0,
            "handed": 0}

    for phase in range(PHASES):
        rec_rate = random.choice((0.0, 0.5, 1.0))
        retire_rate = random.choice((0.2, 0.6, 1.0))
        for _ in range(PHASE_CYCLES):
            await FallingEdge(dut.i_clk)
            seen["checks"] += bit(dut.check_ready)
            seen["stalls"] += bit(dut.stall)
            seen["recirculations"] += bit(dut.u_sweep.recirculate)

            # handshakes of the last edge
            if rec is not None and rec_ready:
                rec = None
            if grp is not None and grp_ready:
                grp = None

            # records and groups, held until taken. Records carry stamp 0 and
            # groups a stamp within 31 of it either way, as the input unit
            # keeps them, so either can be the older.
            if rec is None and random.random() < rec_rate:
                rec = record()
            if grp is None and random.random() < rec_rate / 4:
                grp = random.getrandbits(grp_w - LASTS_W)
                grp |= (random.randint(-31, 31) % (1 << LASTS_W)) << (grp_w - LASTS_W)
            dut.i_rec_valid.value = int(rec is not None)
            dut.i_rec.value = rec or 0
            dut.i_grp_valid.value = int(grp is not None)
            dut.i_grp.value = grp or 0

            # the write stage of the operation retired last cycle: a check
            # that held a token pushes its session back or hands the token to
            # a skip
            tokens = int(dut.token_r.value)
            push = None
            handed = None
            if back is not None and not tokens >> back & 1:
                choice = random.random()
                if choice < 0.6:
                    push = back
                elif choice < 0.9:
                    handed = back
            if push is None and handed is None and random.random() < 0.05:
                free = [s for s in range(N_SESS) if not tokens >> s & 1]
                push = random.choice(free) if free else None
            dut.i_push.value = int(push is not None)
            dut.i_push_sess.value = push or 0
            seen["pushes"] += int(push is not None)
            follow = retired and (handed is not None or random.random() < 0.3)
            dut.i_follow_valid.value = int(follow)
            kind = OP_CHECK if handed is not None else random.choice((OP_FIND, OP_TIME, OP_CHECK))
            follow_op = (kind << (follow_w - 3)) | (random.getrandbits(follow_w - 3) & ~(3 << TIME_W))
            follow_op &= ~(1 << pass_bit)
            if handed is not None:
                # a skip that takes the token, or the check put back
                sess_shift = follow_w - 3 - SESS_W
                sess_mask = ((1 << SESS_W) - 1) << sess_shift
                follow_op = (follow_op & ~sess_mask) | (handed << sess_shift)
                if random.random() < 0.5:
                    follow_op |= 1 << pass_bit | 1 << (TIME_W + 1)
                seen["handed"] += 1
            elif kind == OP_CHECK:
                follow_op |= 1 << pass_bit
                seen["skips"] += int(follow)
            dut.i_follow.value = follow_op

            # the step engine and an operation queued for it
            if engine:
                engine = int(random.random() < 0.9)
            else:
                engine = int(random.random() < 0.05)
            queued = int(engine and (queued or random.random() < 0.2))
            dut.i_engine.value = engine
            dut.i_queued.value = queued

            # the decide stage: retire, flush or hold the head
            issued = int(dut.u_issue.issued_r.value)
            retire = issued != 0 and random.random() < retire_rate
            flush = issued != 0 and not retire and random.random() < 0.05
            dut.i_retire.value = int(retire)
            dut.i_flush.value = int(flush)
            dut.i_hold.value = int(random.random() < 0.2)
            back = None
            if retire and bit(dut.head_token):
                head = int(dut.head_op.value)
                back = head >> (follow_w - 3 - SESS_W) & ((1 << SESS_W) - 1)
            retired = retire

            # the grants depend on every input of this cycle
            await Timer(1, unit="ps")
            rec_ready = bit(dut.rec_ready)
            grp_ready = bit(dut.grp_ready)
            assert bit(dut.follow_token) == int(follow and handed is not None), \
                f"follow-up {follow_op:#x} decoded with the wrong token"

    dut._log.info("events: %s", seen)
    for name, count in seen.items():
        assert count > 0, f"no {name}: {seen}"
