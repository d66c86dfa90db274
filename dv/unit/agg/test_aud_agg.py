# ============================================================================
# test_aud_agg.py  Unit tests of the A-MPDU builder
# ============================================================================

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from unit.agg.agg_model import (
    AC_CFG, BATCH_REC, BATCH_REQ, CAND, CLASS_DATA, CLASS_EAPOL, CLASS_MGMT, COMMIT, DEF_UPD,
    EMPTY, HEAD, LEAD_US, MPDU, MPDU_HDR, N_AC, N_CAND, N_CTX, N_RADIO, OP_BUDGET, OPEN_RSP, PEEK,
    RCP_OP, RD_BEAT, RD_INFO, RECIP, RSN_DISABLED, RSN_EXPIRED, RSN_NO_STATION, SENT, SN_MOD,
    STA_WR, SWEEP_MAX, TXOP_MAX, WIN_SIZE, Frame, Queue, airtime, budget_bytes, deficit_span,
    field_of, head_of, is_expired, lossless, pack_array, predict_read, predict_sweep, recheck,
    recip_of, sweep_judgement, tid_to_ac)

CLOCK_NS = 2
FORCED = "forced"
OPEN_LATENCY = 4
INFO_LATENCY = 3
BEAT_LATENCY = 2
TAB_LATENCY = 3
RES_LATENCY = 7
PEEK_LATENCY = 4
FIRST_MPDU_CYCLES = 40
MIN_RATE = 0.8
SWEEP = N_RADIO


def value_of(handle):
    """Integer value of a signal, with unknown bits read as zero."""
    value = handle.value
    try:
        return int(value)
    except ValueError:
        return int(str(value).lower().replace("x", "0").replace("z", "0"), 2)


class Attempt:
    """One taken candidate."""

    def __init__(self, request, cand, t_first, t_rest, lifetime, recheck_ok):
        self.request = request
        self.cand = cand
        self.t_first = t_first
        self.t_rest = t_rest
        self.lifetime = lifetime
        self.recheck_ok = recheck_ok
        self.open_ok = None
        self.rsp = None
        self.spans = []

    @property
    def queue(self):
        return self.cand[0] << 3 | self.cand[1]


class Request:
    def __init__(self, ac, txop, presented, enabled, now_us):
        self.ac = ac
        self.txop = txop
        self.presented = presented
        self.enabled = enabled
        self.now_us = now_us
        self.attempts = []
        self.reads = 0        # reader opens not yet committed
        self.batch = None
        self.failed_opens = 0


class Lane:
    def __init__(self):
        self.requests = deque()   # accepted, not yet resolved
        self.current = None
        self.tag = 0
        self.exp_recs = deque()
        self.exp_airtime = deque()
        self.dut_airtime = deque()
        self.exp_closes = []
        self.dut_closes = []
        self.dut_batches = deque()
        self.beats = []
        self.first_mpdu = None
        self.radio_busy = False   # request presented or batch not yet ended
        self.presenting = False
        self.presented = None
        self.next_request = 0
        self.latencies = []       # (failed opens, cycles to the first MPDU)
        self.rates = []
        self.batches_done = 0
        self.takes = 0
        self.closes = 0
        self.summary = []


class Context:
    def __init__(self):
        self.open_rsp = deque()
        self.open_ok = False
        self.rsp = None
        self.queue = None
        self.rd_queue = None
        self.attempt = None
        self.snapshot = []
        self.info_at = None
        self.info = 0
        self.beat_at = None
        self.streaming = False
        self.index = 0
        self.presenting = False
        self.sweep = None
        self.marked = False


class Bench:
    def __init__(self, dut, seed, ready=1.0, beat_rate=1.0, sweep=False, request_gap=(0, 0),
                 num_sta=64, peek_ready=None):
        self.dut = dut
        # The regression seed moves every test to other stimulus.
        self.rng = random.Random(seed + 1000 * int(os.environ.get("COCOTB_RANDOM_SEED", "1")))
        self.ready = ready
        self.peek_ready = ready if peek_ready is None else peek_ready
        self.peek_every = 0
        self.beat_rate = beat_rate
        self.sweep_open = sweep
        self.request_gap = request_gap
        self.num_sta = num_sta
        self.cycle = 0
        self.written = {}
        self.errors = []
        self.overhead = [400, 480, 560]
        self.ac_cfg = [dict(txop_limit=TXOP_MAX, quantum=0, lifetime=0, retry_limit=7, alpha=0)
                       for _ in range(N_AC)]
        self.enable = 1
        self.now_us = 1000 << 10
        self.queues = {}
        self.rates = {}
        self.sta_cfg = {}
        self.table = {}            # station entries as written into the unit
        self.sta_writes = deque()
        self.next_ptr = 1
        self.requests = [deque() for _ in range(N_RADIO)]
        self.cands = [[deque() for _ in range(N_AC)] for _ in range(N_RADIO)]
        self.hide_slot0 = [[False] * N_AC for _ in range(N_RADIO)]
        self.live_until = [[0] * N_AC for _ in range(N_RADIO)]
        self.no_station_with_cands = 0
        self.posts = deque()
        self.outcomes = dict(failed_open=0, failed_recheck=0, skip=0, empty=0, sent=0)
        self.visits = []              # (cycles from open to record, beats read)
        self.sweep_visits = 0
        self.sweep_frames = 0
        self.marks = 0
        self.in_reset = False
        self.go = False
        self.clear()
        self.put("i_rst_n", 0)
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))
        cocotb.start_soon(self.loop())

    @property
    def now_tu(self):
        return (self.now_us >> 10) & 0xFFFF

    @property
    def lead_tu(self):
        return ((self.now_us + LEAD_US) >> 10) & 0xFFFF

    def clear(self):
        """Forget everything in flight, as a reset of the unit does."""
        self.lanes = [Lane() for _ in range(N_RADIO)]
        self.ctx = [Context() for _ in range(N_CTX)]
        self.tab = [deque() for _ in range(N_RADIO)]
        self.res = [deque() for _ in range(N_RADIO)]
        self.peeks = deque()          # (due cycle, queue, response)
        self.peek_log = []            # (cycle, queue)
        self.exp_opens = deque()      # (queue, open only if the peek was forced)
        self.exp_pends = deque()
        self.skipped = set()          # queues whose head a lane skipped
        self.forced_opens = 0
        self.pends = 0
        self.init_seen = False
        self.table = {}
        for queue in self.queues.values():
            queue.busy = False
            queue.retries = queue.outstanding + queue.retries
            queue.outstanding = []

    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error(f"cycle {self.cycle}: {text}")
        self.errors.append(text)

    def expect(self, what, got, wanted):
        if got != wanted:
            self.error(f"{what}: got {got}, expected {wanted}")

    # ========================================================================
    # Set-up
    # ========================================================================

    def queue(self, index):
        if index not in self.queues:
            self.queues[index] = Queue()
        return self.queues[index]

    def frame(self, length, cls=CLASS_DATA, age=0, sn=0, retry_count=0, expired=False):
        ptr = self.next_ptr
        self.next_ptr = (self.next_ptr + 1) & 0xFFFF
        return Frame(ptr=ptr, addr=self.rng.getrandbits(36), length=length, cls=cls,
                     ts=(self.now_tu - age) & 0xFFFF, sn=sn, retry_count=retry_count,
                     expired=expired, cookie=self.rng.getrandbits(32))

    def station(self, radio, sta, max_bytes=1 << 20, max_mpdus=1024, rate=4000, enable=1,
                sleep=0, radios=7, twt_start=0, twt_duration=0):
        cfg = dict(enable=enable, sleep=sleep, radios=radios, twt_start=twt_start,
                   twt_duration=twt_duration, max_bytes=max_bytes, max_mpdus=max_mpdus)
        self.sta_cfg[sta] = cfg
        self.sta_writes.append((sta, cfg))
        for r in range(N_RADIO):
            self.rates[(r, sta)] = rate

    def candidate(self, radio, ac, sta, tid, deficit=1 << 30, fail=False):
        """A presented candidate; fail makes its open fail once, as for a busy queue."""
        self.cands[radio][ac].append((sta, tid, deficit & 0xFFFFFFFF, fail))

    def request(self, radio, ac, txop):
        self.requests[radio].append((ac, txop))

    def presented(self, r, ac):
        """Candidates by slot, as the scheduler shows them."""
        ring = list(self.cands[r][ac])
        if self.hide_slot0[r][ac]:
            return [None] + ring[:N_CAND - 1]
        return ring[:N_CAND] + [None] * (N_CAND - len(ring[:N_CAND]))

    def ring_live(self, r, ac):
        return bool(self.cands[r][ac]) or self.cycle < self.live_until[r][ac]

    # ========================================================================
    # Cycle loop
    # ========================================================================

    def put(self, name, value):
        if self.written.get(name) != value:
            getattr(self.dut, name).value = value
            self.written[name] = value

    def chance(self, probability):
        return probability >= 1.0 or self.rng.random() < probability

    async def loop(self):
        while True:
            await FallingEdge(self.dut.i_clk)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            if not self.in_reset:
                self.sample()

    def drive(self):
        dut_init = self.init_seen
        self.put("i_rst_n", 0 if self.in_reset else 1)
        self.put("i_init_done", int(dut_init and not self.in_reset))
        self.put("i_enable", self.enable)
        self.put("i_num_sta", self.num_sta)
        self.put("i_now_us", self.now_us)
        self.put("i_now_tu", self.now_tu)
        self.put("i_ac_cfg", pack_array(AC_CFG, self.ac_cfg))

        # Station writes once the table sweep is over
        if dut_init and self.sta_writes and not self.in_reset:
            sta, cfg = self.sta_writes.popleft()
            self.table[sta] = cfg
            self.put("i_sta_wr_valid", 1)
            self.put("i_sta_wr", STA_WR.pack(sta=sta, **cfg))
        else:
            self.put("i_sta_wr_valid", 0)

        # Radios
        valid = data = tready = 0
        for r, lane in enumerate(self.lanes):
            if (self.go and not lane.radio_busy and self.requests[r]
                    and self.cycle >= lane.next_request):
                lane.radio_busy = True
                lane.presenting = True
                lane.presented = self.cycle
            if lane.presenting:
                ac, txop = self.requests[r][0]
                valid |= 1 << r
                data |= BATCH_REQ.pack(ac=ac, txop=txop) << (r * BATCH_REQ.width)
            if self.chance(self.ready):
                tready |= 1 << r
        self.put("i_req_valid", valid)
        self.put("i_req", data)
        self.put("i_mpdu_tready", tready)

        # Scheduler stub
        valid = data = live = 0
        for r in range(N_RADIO):
            for ac in range(N_AC):
                for slot, cand in enumerate(self.presented(r, ac)):
                    if cand is not None:
                        sta, tid, deficit, _ = cand
                        index = (r * N_AC + ac) * N_CAND + slot
                        valid |= 1 << index
                        data |= CAND.pack(sta=sta, tid=tid, deficit=deficit) << (
                            index * CAND.width)
                if self.ring_live(r, ac):
                    live |= 1 << (r * N_AC + ac)
        self.put("i_cand_valid", valid)
        self.put("i_cand", data)
        self.put("i_ring_live", live)

        # Posts, one per cycle
        if self.posts and dut_init and self.go:
            self.put("i_post_valid", 1)
            self.put("i_post_queue", self.posts.popleft())
        else:
            self.put("i_post_valid", 0)

        # Peek responses, in order
        if self.peeks and self.peeks[0][0] == self.cycle:
            _, index, word, (need_open, pend) = self.peeks.popleft()
            self.put("i_peek_valid", 1)
            self.put("i_peek", word)
            if need_open:
                self.exp_opens.append((index, need_open == FORCED))
            if pend:
                self.exp_pends.append(index >> 3)
        else:
            self.put("i_peek_valid", 0)
        if self.peek_every:
            self.put("i_peek_ready", int(self.cycle % self.peek_every == 0))
        else:
            self.put("i_peek_ready", int(self.chance(self.peek_ready)))

        # Opens and readers
        open_ready = rsp_valid = rsp_ok = rsp_data = 0
        rd_ready = info_valid = info_data = beat_valid = beat_data = 0
        commit_ready = rec_ready = 0
        for c, ctx in enumerate(self.ctx):
            # The tracker takes a lane's open in the cycle it is offered
            if c < N_RADIO or self.chance(self.ready):
                open_ready |= 1 << c
            if self.chance(self.ready):
                rd_ready |= 1 << c
            if self.chance(self.ready):
                commit_ready |= 1 << c
            if self.chance(self.ready):
                rec_ready |= 1 << c
            if ctx.open_rsp and ctx.open_rsp[0][0] == self.cycle:
                _, ok, rsp = ctx.open_rsp.popleft()
                rsp_valid |= 1 << c
                rsp_ok |= int(ok) << c
                rsp_data |= rsp << (c * OPEN_RSP.width)
            if ctx.info_at == self.cycle:
                info_valid |= 1 << c
                info_data |= ctx.info << (c * RD_INFO.width)
            if (ctx.streaming and ctx.index < len(ctx.snapshot) and self.cycle >= ctx.beat_at
                    and (ctx.presenting or self.chance(self.beat_rate))):
                ctx.presenting = True
                frame, retry = ctx.snapshot[ctx.index]
                beat = RD_BEAT.pack(ptr=frame.ptr, retry=int(retry),
                                    last=int(ctx.index == len(ctx.snapshot) - 1),
                                    slot=frame.slot())
                beat_valid |= 1 << c
                beat_data |= beat << (c * RD_BEAT.width)
        self.put("i_open_ready", open_ready)
        self.put("i_open_rsp_valid", rsp_valid)
        self.put("i_open_ok", rsp_ok)
        if rsp_valid:
            self.put("i_open_rsp", rsp_data)
        self.put("i_rd_open_ready", rd_ready)
        self.put("i_rd_info_valid", info_valid)
        if info_valid:
            self.put("i_rd_info", info_data)
        self.put("i_rd_valid", beat_valid)
        if beat_valid:
            self.put("i_rd_beat", beat_data)
        self.put("i_commit_ready", commit_ready)
        self.put("i_rec_ready", rec_ready)
        self.put("i_mark_ready", int(self.chance(self.ready)))

        # Rate table and arithmetic
        tab_valid = tab_rate = tab_recip = res_valid = res_data = op_ready = 0
        for r in range(N_RADIO):
            if self.tab[r] and self.tab[r][0][0] == self.cycle:
                _, rate, recip = self.tab[r].popleft()
                tab_valid |= 1 << r
                tab_rate |= rate << (r * 16)
                tab_recip |= recip << (r * RECIP.width)
            if self.res[r] and self.res[r][0][0] == self.cycle:
                _, result = self.res[r].popleft()
                res_valid |= 1 << r
                res_data |= result << (r * 32)
            if self.chance(self.ready):
                op_ready |= 1 << r
        self.put("i_tab_valid", tab_valid)
        if tab_valid:
            self.put("i_tab_rate", tab_rate)
            self.put("i_tab_recip", tab_recip)
        self.put("i_res_valid", res_valid)
        if res_valid:
            self.put("i_res", res_data)
        self.put("i_op_ready", op_ready)
        self.put("i_close_ready", int(self.chance(self.ready)))

    # ========================================================================
    # Sampling
    # ========================================================================

    def sample(self):
        dut = self.dut
        w = self.written
        if not self.init_seen:
            self.init_seen = bool(value_of(dut.o_init_done))
            self.expect("request ready before init", value_of(dut.o_req_ready), 0)
            return

        # Requests and takes
        taken = value_of(dut.o_req_ready) & w["i_req_valid"]
        take = value_of(dut.o_take_valid)
        take_ac = value_of(dut.o_take_ac) if take else 0
        take_slot = value_of(dut.o_take_slot) if take else 0
        for r, lane in enumerate(self.lanes):
            if taken >> r & 1:
                lane.presenting = False
                ac, txop = self.requests[r].popleft()
                lane.requests.append(Request(ac, txop, lane.presented, self.enable,
                                             self.now_us))
            if take >> r & 1:
                self.take(r, field_of(take_ac, r, 2), take_slot >> r & 1)

        # Window opens and reader opens
        opens = value_of(dut.o_open_valid) & w["i_open_ready"]
        rd_opens = value_of(dut.o_rd_open_valid) & w["i_rd_open_ready"]
        open_queue = value_of(dut.o_open_queue) if opens else 0
        rd_queue = value_of(dut.o_rd_open_queue) if rd_opens else 0
        for c in range(N_CTX):
            if opens >> c & 1:
                self.open(c, field_of(open_queue, c, 13))
            if rd_opens >> c & 1:
                self.rd_open(c, field_of(rd_queue, c, 13))

        # Beats
        beats = value_of(dut.o_rd_ready) & w["i_rd_valid"]
        for c, ctx in enumerate(self.ctx):
            if beats >> c & 1:
                ctx.index += 1
                ctx.presenting = False
            elif not (w["i_rd_valid"] >> c & 1):
                ctx.presenting = False

        # Commits, then records
        commits = value_of(dut.o_commit_valid) & w["i_commit_ready"]
        if commits:
            words = value_of(dut.o_commit)
            for c in range(N_CTX):
                if commits >> c & 1:
                    self.commit(c, COMMIT.unpack(field_of(words, c, COMMIT.width)))
        recs = value_of(dut.o_rec_valid) & w["i_rec_ready"]
        if recs:
            words = value_of(dut.o_rec)
            for c in range(N_CTX):
                if recs >> c & 1:
                    self.record(c, BATCH_REC.unpack(field_of(words, c, BATCH_REC.width)))
        if value_of(dut.o_mark_valid) and w["i_mark_ready"]:
            self.mark(value_of(dut.o_mark_ptr), value_of(dut.o_mark_slot))

        # Peeks and pends
        if value_of(dut.o_peek_valid) and w["i_peek_ready"]:
            self.peek(value_of(dut.o_peek_queue))
        if value_of(dut.o_pend_valid):
            self.pend(value_of(dut.o_pend_sta))

        # Rate table and arithmetic
        tab_reads = value_of(dut.o_tab_rd_valid)
        if tab_reads:
            stations = value_of(dut.o_tab_rd_sta)
            for r in range(N_RADIO):
                if tab_reads >> r & 1:
                    self.tab_read(r, field_of(stations, r, 10))
        ops = value_of(dut.o_op_valid) & w["i_op_ready"]
        if ops:
            words = value_of(dut.o_op)
            for r in range(N_RADIO):
                if ops >> r & 1:
                    self.operation(r, RCP_OP.unpack(field_of(words, r, RCP_OP.width)))
        if value_of(dut.o_close_valid) and w["i_close_ready"]:
            close = DEF_UPD.unpack(value_of(dut.o_close))
            lane = self.lanes[close["radio"] % N_RADIO]
            lane.dut_closes.append(close)
            lane.closes += 1

        # MPDU streams
        out = value_of(dut.o_mpdu_tvalid) & w["i_mpdu_tready"]
        if out:
            words = value_of(dut.o_mpdu_tdata)
            lasts = value_of(dut.o_mpdu_tlast)
            for r in range(N_RADIO):
                if out >> r & 1:
                    self.beat(r, field_of(words, r, 64), lasts >> r & 1)

        for r in range(N_RADIO):
            self.resolve(r)

    # ========================================================================
    # Scheduler and tracker stubs
    # ========================================================================

    def take(self, r, ac, slot):
        lane = self.lanes[r]
        if not lane.requests:
            self.error(f"lane {r} took a candidate with no request")
            return
        request = lane.requests[-1]
        self.expect(f"lane {r} candidate AC", ac, request.ac)
        shown = self.presented(r, ac)
        if shown[slot] is None:
            self.error(f"lane {r} took slot {slot}, which is not presented")
            return
        if slot == 1 and shown[0] is not None:
            self.error(f"lane {r} took slot 1 with slot 0 presented")
        self.cands[r][ac].remove(shown[slot])
        self.hide_slot0[r][ac] = False
        sta, tid, deficit, fail = shown[slot]
        lane.takes += 1
        t_first = min(request.txop, self.ac_cfg[ac]["txop_limit"])
        t_rest = min(t_first, deficit_span(deficit))
        cfg = self.entry(sta)
        attempt = Attempt(request, (sta, tid, deficit, fail), t_first, t_rest,
                          self.ac_cfg[ac]["lifetime"], recheck(cfg, r, request.now_us))
        request.attempts.append(attempt)
        lane.current = attempt

    def open(self, c, index):
        ctx = self.ctx[c]
        queue = self.queue(index)
        ok = not queue.busy and not queue.refuse
        if c == SWEEP:
            ok = ok and self.sweep_open
            self.visit_start = self.cycle

            # A peek of a skipped queue may or may not be the forced one
            while self.exp_opens and self.exp_opens[0][1] and self.exp_opens[0][0] != index:
                self.exp_opens.popleft()
            if not self.exp_opens:
                self.error(f"sweep opened queue {index} with no peek asking for it")
            else:
                wanted, forced = self.exp_opens.popleft()
                self.expect("sweep open queue", index, wanted)
                self.forced_opens += forced
        else:
            lane = self.lanes[c]
            attempt = lane.current
            if attempt is None:
                self.error(f"lane {c} open with no candidate")
                return
            self.expect(f"lane {c} open queue", index, attempt.queue)
            ok = ok and not attempt.cand[3]
            attempt.open_ok = ok
            sta = attempt.cand[0]
            if not ok:
                self.outcomes["failed_open"] += 1
                attempt.request.failed_opens += 1
                lane.exp_closes.append(dict(radio=c, ac=attempt.request.ac, sta=sta, delta=0))
            elif not attempt.recheck_ok:
                self.outcomes["failed_recheck"] += 1
                lane.exp_closes.append(dict(radio=c, ac=attempt.request.ac, sta=sta, delta=0))
                lane.exp_recs.append(self.empty_record(c, attempt, queue.next_sn))
        if ok:
            queue.busy = True
        ctx.open_ok = ok
        ctx.queue = index
        ctx.rsp = dict(ssn=queue.ssn, next_sn=queue.next_sn, win=queue.win)
        if c < N_RADIO:
            self.lanes[c].current.rsp = ctx.rsp
        ctx.open_rsp.append((self.cycle + OPEN_LATENCY, ok, OPEN_RSP.pack(**ctx.rsp)))

    def empty_record(self, r, attempt, next_sn):
        return dict(queue=attempt.queue, radio=r, sweep=0, tag=self.lanes[r].tag,
                    ac=attempt.request.ac, expired=0, retries=0, fresh=0, first_sn=next_sn,
                    estimate=0)

    def rd_open(self, c, index):
        ctx = self.ctx[c]
        queue = self.queue(index)
        if c < N_RADIO:
            attempt = self.lanes[c].current
            if attempt is None:
                self.error(f"lane {c} reader open with no candidate")
                return
            self.expect(f"lane {c} reader queue", index, attempt.queue)
            if attempt.open_ok is None:
                self.error(f"lane {c} reader open ahead of its window open")
            ctx.attempt = attempt
            attempt.request.reads += 1
        else:
            self.expect("sweep reader queue", index, ctx.queue)
        ctx.rd_queue = index
        ctx.snapshot = queue.snapshot()

        # Expired or empty head, so the lane closes with a skip
        if c < N_RADIO:
            attempt = ctx.attempt
            head = ctx.snapshot[0][0] if ctx.snapshot else None
            if head is None or is_expired(head, attempt.lifetime, self.now_of(attempt.request)):
                self.skipped.add(index)
            else:
                self.skipped.discard(index)

        ctx.info = RD_INFO.pack(retries=len(queue.retries), fresh=len(queue.fresh))
        ctx.info_at = self.cycle + INFO_LATENCY
        ctx.beat_at = ctx.info_at + BEAT_LATENCY
        ctx.streaming = True
        ctx.index = 0
        ctx.presenting = False
        if c == SWEEP:
            lifetime = self.ac_cfg[tid_to_ac(index & 7)]["lifetime"]
            ctx.marked = queue.floor_valid and queue.floor_none
            ctx.sweep = predict_sweep(ctx.snapshot, lifetime, self.now_tu, ctx.marked)

    def apply_commit(self, index, retries, fresh):
        queue = self.queue(index)
        queue.outstanding = queue.retries[:retries] + queue.fresh[:fresh]
        queue.retries = queue.retries[retries:]
        queue.fresh = queue.fresh[fresh:]

    def commit(self, c, commit):
        ctx = self.ctx[c]
        ctx.streaming = False
        ctx.presenting = False
        if ctx.info_at is None or ctx.info_at > self.cycle:
            self.error(f"context {c} committed before the reader info")
        ctx.info_at = None
        self.expect(f"context {c} commit queue", commit["queue"], ctx.rd_queue)
        if c == SWEEP:
            self.sweep_commit(ctx, commit)
        else:
            self.lane_commit(c, ctx, commit)
            self.floor_after_take(ctx.rd_queue, commit)
        self.apply_commit(ctx.rd_queue, commit["retries"], commit["fresh"])

    def lane_commit(self, r, ctx, commit):
        lane = self.lanes[r]
        attempt = ctx.attempt
        request = attempt.request
        request.reads -= 1
        got = (commit["retries"], commit["fresh"])
        if not (attempt.open_ok and attempt.recheck_ok):
            self.expect(f"lane {r} commit of a dropped candidate", got, (0, 0))
            return

        sta, tid, _, _ = attempt.cand
        rate = self.rates.get((r, sta), 0)
        exp, mant = recip_of(rate) if rate else (0, 1 << 23)
        budget_first = budget_bytes(attempt.t_first, self.overhead[r], rate)
        budget_rest = budget_bytes(attempt.t_rest, self.overhead[r], rate)
        cfg = self.entry(sta)
        rsp = attempt.rsp
        result = predict_read(ctx.snapshot, rsp["ssn"], rsp["next_sn"], rsp["win"],
                              attempt.lifetime, self.now_of(request), budget_first, budget_rest,
                              cfg["max_bytes"], cfg["max_mpdus"])
        self.expect(f"lane {r} budget spans", attempt.spans[-2:],
                    [attempt.t_first, attempt.t_rest])
        self.expect(f"lane {r} commit counts", got, (result.sent_retries, result.sent_fresh))
        if result.sent_fresh:
            self.expect(f"lane {r} commit last new", commit["last_new"], result.last_new)

        estimate = airtime(self.overhead[r], result.nbytes, exp, mant) if result.mpdus else 0
        self.outcomes[result.kind] += 1
        tag = lane.tag
        lane.exp_recs.append(dict(queue=attempt.queue, radio=r, sweep=0, tag=tag,
                                  ac=request.ac, expired=0, retries=result.sent_retries,
                                  fresh=result.sent_fresh, first_sn=rsp["next_sn"],
                                  estimate=estimate))
        lane.exp_closes.append(dict(radio=r, ac=request.ac, sta=sta,
                                    delta=(-estimate) & 0xFFFFFFFF))
        if result.kind == SENT:
            lane.tag = (tag + 1) & 0xFF
            lane.exp_airtime.append(dict(bytes=result.nbytes, rate=rate,
                                         recip=RECIP.pack(exp=exp, mant=mant)))
            header = MPDU_HDR.pack(sta=sta, tid=tid, ac=request.ac, reason=0,
                                   ssn=result.mpdus[0][0], tag=tag)
            request.batch = [header] + [
                MPDU.pack(sn=sn, retry=retry, len=length, addr=addr, mgmt=mgmt)
                for sn, retry, length, addr, mgmt in result.mpdus]
        elif result.kind == EMPTY:
            request.batch = [MPDU_HDR.pack(sta=sta, tid=tid, ac=request.ac,
                                           reason=result.reason, ssn=rsp["ssn"], tag=tag)]

    def entry(self, sta):
        return self.table.get(sta, dict(enable=0, sleep=0, radios=0, twt_start=0,
                                        twt_duration=0, max_bytes=0, max_mpdus=0))

    def now_of(self, request):
        return (request.now_us >> 10) & 0xFFFF

    def sweep_commit(self, ctx, commit):
        if not ctx.open_ok or ctx.sweep is None:
            self.error("sweep commit without a successful open")
            return
        retries, fresh, last_new, count, marks = ctx.sweep
        self.expect("sweep commit counts", (commit["retries"], commit["fresh"]), (retries, fresh))
        if fresh:
            self.expect("sweep commit last new", commit["last_new"], last_new)
        if marks:
            self.error(f"sweep committed with {len(marks)} marks missing")
        self.sweep_frames += count

        # Floor: no data frame left unmarked and not overdue is older. A visit
        # to a queue with an empty floor leaves the floor to the buffer.
        queue = self.queue(ctx.rd_queue)
        lifetime = self.ac_cfg[tid_to_ac(ctx.rd_queue & 7)]["lifetime"]
        floor_age = (self.now_tu - commit["floor_ts"]) & 0xFFFF
        self.expect("sweep commit floor", commit["floor_valid"], int(not ctx.marked))
        if not commit["floor_valid"]:
            self.floor_after_take(ctx.rd_queue, commit)
            self.drop_stale_peeks(ctx.rd_queue)
            return
        for frame, _ in ctx.snapshot:
            age = (self.now_tu - frame.ts) & 0xFFFF
            if (frame.cls == CLASS_DATA and not frame.expired and age <= lifetime
                    and (commit["floor_none"] or age > floor_age)):
                self.error(f"sweep floor {commit['floor_ts']} (none {commit['floor_none']}) "
                           f"above unmarked frame {frame.ts}")
        queue.floor_valid = bool(commit["floor_valid"])
        queue.floor_none = bool(commit["floor_none"])
        queue.floor_ts = commit["floor_ts"]
        self.drop_stale_peeks(ctx.rd_queue)

    def floor_after_take(self, index, commit):
        """A commit that takes frames clears a floor with a time stamp."""
        queue = self.queue(index)
        if (commit["retries"] or commit["fresh"]) and not queue.floor_none:
            queue.floor_valid = False

    def drop_stale_peeks(self, queue_index):
        """Peeks of the queue taken before the commit do not open it again."""
        self.exp_opens = deque(entry for entry in self.exp_opens if entry[0] != queue_index)
        peeks = deque()
        for due, index, word, (need_open, pend) in self.peeks:
            if index == queue_index:
                need_open = False
            peeks.append((due, index, word, (need_open, pend)))
        self.peeks = peeks

    def record(self, c, rec):
        ctx = self.ctx[c]
        queue = self.queue(rec["queue"])
        if c == SWEEP:
            count = ctx.sweep[3] if ctx.sweep else 0
            wanted = dict(queue=ctx.queue, radio=0, sweep=1, tag=0, ac=tid_to_ac(ctx.queue & 7),
                          expired=count, retries=0, fresh=0, first_sn=ctx.rsp["next_sn"],
                          estimate=0)
            self.expect("sweep record", rec, wanted)
            self.sweep_visits += 1
            self.visits.append((self.cycle - self.visit_start, ctx.index))
        else:
            lane = self.lanes[c]
            if not lane.exp_recs:
                self.error(f"lane {c} record with no batch: {rec}")
            else:
                self.expect(f"lane {c} record", rec, lane.exp_recs.popleft())
            if rec["expired"]:
                self.error(f"lane {c} record releases {rec['expired']} expired frames")

        # Completion with every MPDU acknowledged
        if rec["retries"] or rec["fresh"]:
            queue.next_sn = (rec["first_sn"] + rec["fresh"]) % SN_MOD
        queue.outstanding = []
        queue.ssn = queue.retries[0].sn if queue.retries else queue.next_sn
        queue.busy = False

    def mark(self, ptr, slot_word):
        ctx = self.ctx[SWEEP]
        marks = ctx.sweep[4] if ctx.sweep else []
        if ptr not in marks:
            self.error(f"unexpected mark of slot {ptr}")
            return
        marks.remove(ptr)
        frame = next(frame for frame, _ in ctx.snapshot if frame.ptr == ptr)
        frame.expired = True
        self.expect("mark slot", slot_word, frame.slot())
        self.marks += 1

    def peek(self, index):
        self.peek_log.append((self.cycle, index))
        if index >> 3 >= self.num_sta:
            self.error(f"peek of queue {index} beyond the station count")
        queue = self.queue(index)

        def head(frames):
            return HEAD.pack(ts=frames[0].ts, lossless=int(lossless(frames[0]))) if frames else 0

        word = PEEK.pack(retries=len(queue.retries), fresh=len(queue.fresh),
                         retry_head=head(queue.retries), send_head=head(queue.fresh),
                         floor_valid=int(queue.floor_valid), floor_none=int(queue.floor_none),
                         floor_ts=queue.floor_ts)
        lifetime = self.ac_cfg[tid_to_ac(index & 7)]["lifetime"]
        judgement = sweep_judgement(queue, lifetime, self.now_tu, self.lead_tu)

        # The skip of a lane opens the queue on its backlog alone, but the
        # bench cannot tell the forced peek from a pass peek of the same queue.
        if index in self.skipped and not judgement[0] and head_of(queue) is not None:
            judgement = (FORCED, judgement[1])
        due = self.cycle + PEEK_LATENCY
        if self.peeks and self.peeks[-1][0] >= due:
            due = self.peeks[-1][0] + 1
        self.peeks.append((due, index, word, judgement))

    def pend(self, sta):
        self.pends += 1
        if not self.exp_pends:
            self.error(f"pend of station {sta} with no withheld head")
        else:
            self.expect("pend station", sta, self.exp_pends.popleft())

    def tab_read(self, r, sta):
        lane = self.lanes[r]
        if lane.current is not None:
            self.expect(f"lane {r} table read", sta, lane.current.cand[0])
        rate = self.rates.get((r, sta), 0)
        exp, mant = recip_of(rate) if rate else (0, 1 << 23)
        self.tab[r].append((self.cycle + TAB_LATENCY, rate, RECIP.pack(exp=exp, mant=mant)))

    def operation(self, r, op):
        lane = self.lanes[r]
        self.expect(f"lane {r} operation radio", op["radio"], r)
        recip = RECIP.unpack(op["recip"])
        if op["kind"] == OP_BUDGET:
            if lane.current is not None:
                lane.current.spans.append(op["span"])
            result = budget_bytes(op["span"], self.overhead[r], op["rate"])
        else:
            lane.dut_airtime.append(dict(bytes=op["bytes"], rate=op["rate"], recip=op["recip"]))
            result = airtime(self.overhead[r], op["bytes"], recip["exp"], recip["mant"])
        due = self.cycle + RES_LATENCY
        if self.res[r] and self.res[r][-1][0] >= due:
            due = self.res[r][-1][0] + 1
        self.res[r].append((due, result))

    def beat(self, r, word, last):
        lane = self.lanes[r]
        lane.beats.append(word)
        if len(lane.beats) == 2:
            lane.first_mpdu = self.cycle
        if last:
            if len(lane.beats) == 1:
                reason = MPDU_HDR.unpack(word)["reason"]
                pending = len(lane.dut_batches)
                ac = lane.requests[pending].ac if len(lane.requests) > pending else 0
                if reason == RSN_NO_STATION and self.ring_live(r, ac):
                    self.no_station_with_cands += 1
            lane.dut_batches.append((lane.beats, lane.presented, lane.first_mpdu, self.cycle))
            lane.beats = []
            lane.first_mpdu = None
            lane.radio_busy = False
            lane.presented = None
            low, high = self.request_gap
            lane.next_request = self.cycle + self.rng.randint(low, high)

    # ========================================================================
    # Batch matching
    # ========================================================================

    def resolve(self, r):
        lane = self.lanes[r]
        while lane.dut_airtime and lane.exp_airtime:
            self.expect(f"lane {r} airtime operation", lane.dut_airtime.popleft(),
                        lane.exp_airtime.popleft())
        for close in list(lane.dut_closes):
            if close in lane.exp_closes:
                lane.exp_closes.remove(close)
                lane.dut_closes.remove(close)

        while lane.dut_batches and lane.requests:
            request = lane.requests[0]
            if request.reads:
                return
            words, presented, first_mpdu, end = lane.dut_batches.popleft()
            lane.requests.popleft()
            lane.summary.append((MPDU_HDR.unpack(words[0])["reason"], len(words) - 1))
            lane.batches_done += 1
            wanted = request.batch or self.empty_batch(r, request)
            if words != wanted:
                self.error(f"lane {r} batch mismatch: got {len(words)} beats "
                           f"{[hex(word) for word in words[:4]]}, "
                           f"expected {len(wanted)} {[hex(word) for word in wanted[:4]]}")
            if first_mpdu is not None:
                lane.latencies.append((request.failed_opens, first_mpdu - presented))
                lane.rates.append((len(words) - 1, end - first_mpdu + 1))

    def empty_batch(self, r, request):
        reason = RSN_DISABLED if not request.enabled else RSN_NO_STATION
        return [MPDU_HDR.pack(ac=request.ac, reason=reason, tag=self.lanes[r].tag)]

    # ========================================================================
    # Test steps
    # ========================================================================

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.i_clk)

    async def start(self):
        self.in_reset = True
        await self.cycles(3)
        self.in_reset = False
        for _ in range(1200):
            await FallingEdge(self.dut.i_clk)
            if self.init_seen:
                break
        assert self.init_seen, "reset sweep did not end"
        while self.sta_writes:
            await FallingEdge(self.dut.i_clk)
        await self.cycles(2)
        self.go = True

    def idle(self):
        return (not any(self.requests) and all(
            not lane.requests and not lane.radio_busy and not lane.exp_recs
            and not lane.exp_closes and not lane.dut_closes and not lane.exp_airtime
            for lane in self.lanes))

    async def drain(self, limit=200000):
        for _ in range(limit):
            await FallingEdge(self.dut.i_clk)
            if self.errors:
                break
            if self.idle():
                await self.cycles(20)
                if self.idle():
                    break
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"
        for r, lane in enumerate(self.lanes):
            for name, pending in (("records", lane.exp_recs), ("airtime", lane.exp_airtime),
                                  ("closes", lane.exp_closes)):
                assert not pending, f"lane {r}: {len(pending)} {name} never seen: {pending[:3]}"
            assert not lane.dut_closes, f"lane {r}: unexpected closes {lane.dut_closes[:3]}"
            assert lane.takes == lane.closes, f"lane {r}: {lane.takes} takes, {lane.closes} closes"
        assert self.idle(), "requests still open at the end of the test"
        assert self.no_station_with_cands == 0, "NO_STATION answered with the ring live"


# ============================================================================
# Stimulus helpers
# ============================================================================


def fill(bench, index, count, length=(60, 1600), retries=0, ssn=0, win=2, classes=None,
         expired=0, age=0):
    """Queue `retries` retry frames then `count` new frames."""
    queue = bench.queue(index)
    if len(queue.retries) + len(queue.fresh) <= 1:
        queue.floor_valid = False
    queue.win = win
    queue.ssn = ssn
    queue.next_sn = (ssn + retries) % SN_MOD
    rng = bench.rng
    for n in range(retries + count):
        cls = rng.choice(classes) if classes else CLASS_DATA
        frame = bench.frame(rng.randint(*length), cls=cls, age=age,
                            sn=(ssn + n) % SN_MOD if n < retries else 0,
                            retry_count=1 if n < retries else 0, expired=n < expired)
        (queue.retries if n < retries else queue.fresh).append(frame)
        if queue.floor_none and cls == CLASS_DATA:
            queue.floor_none = False
            queue.floor_ts = frame.ts
    return queue


def random_scene(bench, stations_per_radio=4, requests=30):
    rng = bench.rng
    for ac in range(N_AC):
        bench.ac_cfg[ac]["lifetime"] = rng.choice([0, 50, 200])
        bench.ac_cfg[ac]["txop_limit"] = rng.choice([3000, 8000, TXOP_MAX])
    for r in range(N_RADIO):
        for n in range(stations_per_radio):
            bench.station(r, r * 64 + n, max_bytes=rng.choice([4000, 20000, 65535, 1 << 20]),
                          max_mpdus=rng.choice([0, 3, 16, 64, 1024, 2000]),
                          rate=rng.choice([100, 1000, 4000, 30000]),
                          sleep=int(rng.random() < 0.05),
                          radios=rng.choice([7] * 7 + [7 & ~(1 << r)]))
    for r in range(N_RADIO):
        for _ in range(requests):
            ac = rng.randrange(N_AC)
            for _ in range(rng.choice([0, 1, 1, 1, 2, 3])):
                sta = r * 64 + rng.randrange(stations_per_radio)
                tid = rng.choice([t for t in range(8) if tid_to_ac(t) == ac])
                index = sta << 3 | tid
                queue = bench.queue(index)
                if not queue.retries and not queue.fresh and rng.random() < 0.9:
                    retries = rng.choice([0, 0, 2, 6])
                    win = rng.choice([0, 1, 2])
                    fill(bench, index, rng.randint(0, 40), retries=retries,
                         ssn=rng.randrange(SN_MOD), win=win,
                         classes=[CLASS_DATA] * 6 + [CLASS_MGMT, CLASS_EAPOL],
                         expired=rng.choice([0, 0, 0, 1, 3, 5]), age=rng.choice([0, 0, 100]))
                    ahead = rng.choice([0, 0, 0, WIN_SIZE[win] - 10, WIN_SIZE[win]])
                    queue.next_sn = (queue.next_sn + ahead) % SN_MOD
                queue.refuse = rng.random() < 0.05
                deficit = rng.choice([-5000, 0, 1 << 18, 1 << 20, 1 << 22, 1 << 30])
                bench.candidate(r, ac, sta, tid, deficit, fail=rng.random() < 0.15)
            bench.request(r, ac, rng.choice([600, 3000, 8000, 30000, TXOP_MAX]))


# ============================================================================
# Tests
# ============================================================================


# Simulated-time watchdog of every test, four times its longest run
WATCHDOG_US = 100
STORM_FRAMES = 1000
STORM_POST_AT = 10000
POST_TURN_PEEKS = 16
PASS_POSTED_CYCLES = 20000
STORM_POST_BOUND = 2 * (16 + 2 * (SWEEP_MAX + 1)) + 8


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_directed(dut):
    """Each stop rule, each drop path and each empty-batch reason on lane 0."""
    bench = Bench(dut, seed=1)
    for sta in range(10, 40):
        bench.station(0, sta)
    bench.station(0, 10, max_bytes=5 * 1004)
    bench.station(0, 11, max_mpdus=3)
    bench.station(0, 16, max_mpdus=0)
    bench.station(0, 27, max_bytes=1004)
    bench.station(0, 25, sleep=1)
    bench.station(0, 28, radios=0b110)
    bench.station(0, 32, enable=0)
    now = bench.now_us
    bench.station(0, 30, twt_start=now - 1000, twt_duration=1000 + LEAD_US - 1)
    bench.station(0, 33, twt_start=now + 10, twt_duration=5000)
    bench.ac_cfg[1]["lifetime"] = 100
    bench.ac_cfg[3]["lifetime"] = 100
    await bench.start()

    def case(sta, ac=1, txop=TXOP_MAX, deficit=1 << 30, tid=0, extra=()):
        for station in (sta, *extra):
            bench.candidate(0, ac, station, tid, deficit)
        bench.request(0, ac, txop)

    async def check(wanted):
        await bench.drain()
        got = bench.lanes[0].summary
        bench.lanes[0].summary = []
        assert got == wanted, f"got {got}, expected {wanted}"

    # Byte limit met exactly, MPDU limit, window room with SN wrap, head over the TXOP,
    # closed window, deficit budget after two retries, MPDU limit of zero,
    # head frame that meets the byte limit exactly
    fill(bench, 10 << 3, 20, length=(1000, 1000))
    case(10)
    fill(bench, 11 << 3, 20, length=(100, 100))
    case(11)
    fill(bench, 12 << 3, 100, length=(100, 100), ssn=4090, win=0)
    case(12)
    fill(bench, 13 << 3, 5, length=(11000, 11000))
    case(13, txop=600)
    fill(bench, 14 << 3, 5, ssn=100, win=0).next_sn = 164
    case(14)
    fill(bench, 15 << 3, 30, length=(500, 500), retries=2, ssn=4094)
    case(15, deficit=900 << 8)
    fill(bench, 16 << 3, 4)
    case(16)
    fill(bench, 27 << 3, 4, length=(1000, 1000))
    case(27)
    await check([(0, 5), (0, 3), (0, 64), (2, 0), (4, 0), (0, 7), (0, 1), (0, 1)])

    # An expired head skips the station, an expired frame after the first MPDU
    # closes the batch, a lossless head goes out ahead of overdue data, and an
    # empty queue skips the station
    fill(bench, 17 << 3, 6, expired=2)
    fill(bench, 19 << 3, 3)
    case(17, extra=(19,))
    fill(bench, 20 << 3, 3).fresh[1].expired = True
    case(20)
    fill(bench, 21 << 3, 3, age=500).fresh[0].cls = CLASS_MGMT
    case(21)
    fill(bench, 18 << 3 | 6, 2, age=500)
    fill(bench, 22 << 3 | 6, 2)
    case(18, ac=3, tid=6, extra=(23, 22))
    await check([(0, 3), (0, 1), (0, 1), (0, 2)])
    assert len(bench.queue(17 << 3).fresh) == 6, "a lane released expired frames"
    assert len(bench.queue(18 << 3 | 6).fresh) == 2, "a lane released expired frames"

    # Failed opens: busy, then refused as for a station being deleted
    fill(bench, 24 << 3, 4)
    fill(bench, 26 << 3, 2)
    bench.queue(29 << 3).refuse = True
    fill(bench, 29 << 3, 4)
    bench.candidate(0, 1, 24, 0, fail=True)
    case(24)
    case(29, extra=(26,))
    await check([(0, 4), (0, 2)])

    # Failed rechecks: asleep, radio not in the mask, disabled and TWT period
    # not started. The last station passes although its period ends within
    # the lead by its committed start, because the scheduler advances the
    # start and withdraws a candidate whose period ends.
    for sta in (25, 28, 32, 33, 30):
        fill(bench, sta << 3, 3)
    case(25, extra=(28, 32, 33, 30))
    await check([(0, 3)])
    assert bench.lanes[0].takes == 24

    # Slot 1 taken when slot 0 is withdrawn
    fill(bench, 35 << 3, 2)
    case(35)
    bench.hide_slot0[0][1] = True
    await check([(0, 2)])

    # No station with the ring dead; a live ring is waited on until its
    # candidate comes
    bench.request(0, 2, TXOP_MAX)
    await check([(RSN_NO_STATION, 0)])
    done = bench.lanes[0].batches_done
    bench.live_until[0][2] = bench.cycle + 10 ** 6
    bench.request(0, 2, TXOP_MAX)
    await bench.cycles(60)
    assert bench.lanes[0].batches_done == done, "lane answered a live ring"
    fill(bench, 36 << 3 | 4, 3)
    bench.candidate(0, 2, 36, 4)
    bench.live_until[0][2] = 0
    await check([(0, 3)])

    # Expiry is judged at the time the request was accepted
    fill(bench, 37 << 3, 3, age=95)
    case(37)
    while not bench.lanes[0].requests:
        await bench.cycles(1)
    bench.now_us += 50 << 10
    await check([(0, 3)])
    bench.now_us -= 50 << 10

    # Block disabled
    bench.enable = 0
    bench.request(0, 1, TXOP_MAX)
    await check([(RSN_DISABLED, 0)])
    bench.enable = 1


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_random(dut):
    """Three lanes, random queues, limits, failed opens and rechecks, backpressure."""
    bench = Bench(dut, seed=2, ready=0.7, beat_rate=0.8, request_gap=(0, 30))
    random_scene(bench, requests=150)
    await bench.start()
    await bench.drain()
    outcomes = {}
    for lane in bench.lanes:
        for reason, mpdus in lane.summary:
            key = (reason, min(mpdus, 2))
            outcomes[key] = outcomes.get(key, 0) + 1
    dut._log.info(f"outcomes by reason and MPDU count (2 for two or more): "
                  f"{sorted(outcomes.items())}")
    assert sum(outcomes.values()) == N_RADIO * 150
    dut._log.info(f"candidate outcomes: {bench.outcomes}, "
                  f"{bench.forced_opens} sweep opens forced by a skip")
    assert all(bench.outcomes.values()), "a candidate outcome was never seen"
    assert all(reason != RSN_EXPIRED for reason, _ in outcomes)


async def latency_run(dut, seed, failed):
    bench = Bench(dut, seed=seed)
    sizes = [1, 2, 7, 64, 300, 1024]
    for r in range(N_RADIO):
        for n, size in enumerate(sizes):
            sta = r * 64 + n
            bench.station(r, sta, max_bytes=(1 << 24) - 1, max_mpdus=size, rate=65535)
            fill(bench, sta << 3 | 0, size, length=(60, 300), win=2)
            if failed:
                bench.candidate(r, 1, sta, 0, fail=True)
            bench.candidate(r, 1, sta, 0)
            bench.request(r, 1, TXOP_MAX)
    await bench.start()
    await bench.drain()
    for r, lane in enumerate(bench.lanes):
        worst = max(cycles for _, cycles in lane.latencies)
        mpdus = sum(count for count, _ in lane.rates)
        cycles = sum(span for _, span in lane.rates)
        dut._log.info(f"lane {r}, {failed} failed open: first MPDU within {worst} cycles, "
                      f"{mpdus} MPDUs in {cycles} cycles")
        assert [fails for fails, _ in lane.latencies] == [failed] * len(sizes)
        assert worst <= FIRST_MPDU_CYCLES, f"lane {r} first MPDU after {worst} cycles"
        for count, span in lane.rates:
            assert count / span >= MIN_RATE, f"lane {r}: {count} MPDUs in {span} cycles"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_throughput(dut):
    """First MPDU latency and MPDU rate with all three lanes busy."""
    await latency_run(dut, 3, failed=0)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_failed_open_latency(dut):
    """First MPDU latency when the first candidate of every request fails to open."""
    await latency_run(dut, 6, failed=1)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_sweep(dut):
    """Expired prefixes released, overdue frames marked, withheld heads reported."""
    bench = Bench(dut, seed=4, ready=0.8, sweep=True, num_sta=8)
    bench.ac_cfg[1]["lifetime"] = 100
    bench.ac_cfg[0]["lifetime"] = 0
    bench.ac_cfg[2]["lifetime"] = 100
    await bench.start()
    fill(bench, 1 << 3 | 0, 10, age=200, expired=0)
    queue = fill(bench, 1 << 3 | 3, 8, age=200)
    queue.fresh[0].cls = CLASS_EAPOL
    queue.fresh[2].expired = True
    fill(bench, 2 << 3 | 0, 80, age=300, length=(60, 60))
    queue = fill(bench, 2 << 3 | 3, 4, age=200, retries=1)
    queue.retries[0].cls = CLASS_MGMT
    queue.retries[0].ts = (bench.now_tu - 20) & 0xFFFF
    fill(bench, 3 << 3 | 1, 5, age=500)
    # Expired retries ahead of expired new frames leave in one commit
    fill(bench, 6 << 3 | 0, 3, age=200, retries=2)
    # Withheld but not expired: the head ages past the lifetime within the lead
    bench.now_us = (bench.now_us | 0x3FF) - 10
    fill(bench, 4 << 3 | 4, 3, age=100)
    fill(bench, 5 << 3 | 5, 3, age=99)
    # Twenty passes or more. A queue is visited only while it holds
    # something to release or mark, so the visits stop well before.
    for _ in range(20000):
        await bench.cycles(1)
        if bench.errors:
            break
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"
    assert bench.sweep_visits > 0, "no sweep visit"
    dut._log.info(f"{bench.sweep_visits} visits, {bench.sweep_frames} frames released, "
                  f"{bench.marks} marks, {bench.pends} pends")
    starts = [cycle for cycle, index in bench.peek_log if index == 0]
    passes = [b - a for a, b in zip(starts, starts[1:])]
    dut._log.info(f"passes of 8 stations: {passes[:12]} cycles, visits (cycles, beats): "
                  f"{sorted(set(bench.visits))}")
    # Frames behind a lossless head are marked and stay, whether the head is
    # old itself or only the send-pointer frame is; a second visit releases
    # what the first one marked beyond its 64-frame prefix
    assert bench.queue(1 << 3 | 0).fresh == []
    assert len(bench.queue(1 << 3 | 3).fresh) == 8
    assert bench.queue(2 << 3 | 0).fresh == []
    assert len(bench.queue(2 << 3 | 3).fresh) == 4
    assert bench.queue(6 << 3 | 0).retries == [] and bench.queue(6 << 3 | 0).fresh == []
    assert bench.sweep_frames == 10 + 64 + 16 + 5
    assert bench.marks == 6 + 16 + 4
    assert bench.pends > 0 and not bench.exp_pends


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_sweep_skip(dut):
    """A head marked before the lifetime was cleared is released after a lane skips it."""
    bench = Bench(dut, seed=5, ready=0.8, sweep=True, num_sta=8)
    bench.station(0, 3)
    bench.ac_cfg[1]["lifetime"] = 0
    await bench.start()
    queue = fill(bench, 3 << 3, 5, age=200, expired=2)
    bench.candidate(0, 1, 3, 0)
    bench.request(0, 1, TXOP_MAX)
    for _ in range(20000):
        await bench.cycles(1)
        if bench.errors or bench.forced_opens:
            break
    await bench.drain()
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"
    assert bench.forced_opens == 1, f"{bench.forced_opens} sweep opens forced by a skip"
    assert not any(frame.expired for frame in queue.fresh), "marked head left in the queue"
    assert len(queue.fresh) == 3


@cocotb.test(timeout_time=4 * WATCHDOG_US, timeout_unit="us")
async def test_sweep_skip_storm(dut):
    """Lanes skipping marked heads all the time leave a posted queue its turn.

    Six stations hold 1,000 marked BE frames each with LIFETIME cleared, and the
    three lanes take them again after every skip. A queue with an expired BK
    head is posted meanwhile. A forced peek never follows another one, so at
    most one goes ahead of the post, and each peek waits for no more than the
    visit in front of it. A visit ends after 64 released frames and the frame
    that stops the scan, which gives STORM_POST_BOUND. Forced peeks used to
    take every peek while skips kept coming, and in soak seeds 3 and 4 a
    posted queue was never peeked again.
    """
    bench = Bench(dut, seed=9, ready=1.0, sweep=True, num_sta=8)
    bench.ac_cfg[0]["lifetime"] = 50
    stations = list(range(6))
    for sta in stations:
        bench.station(sta % N_RADIO, sta)
        fill(bench, sta << 3, STORM_FRAMES, length=(60, 200), age=200, expired=STORM_FRAMES)
    bench.station(0, 7)
    victim = 7 << 3 | 1
    fill(bench, victim, 5, age=200)
    await bench.start()
    for r in range(N_RADIO):
        bench.request(r, 1, TXOP_MAX)

    # Every lane keeps a marked head in front of it
    turn = 0
    posted_at = None
    peeked_at = None
    for _ in range(60000):
        await bench.cycles(1)
        if bench.errors:
            break
        for r in range(N_RADIO):
            while len(bench.cands[r][1]) < N_CAND:
                bench.candidate(r, 1, stations[turn % len(stations)], 0)
                turn += 1
        if posted_at is None and bench.cycle > STORM_POST_AT:
            bench.posts.append(victim)
            posted_at = bench.cycle
        if posted_at is not None:
            peeked_at = next((cycle for cycle, index in bench.peek_log
                              if index == victim and cycle >= posted_at), None)
            if peeked_at is not None:
                break
    for r in range(N_RADIO):
        for ac in range(N_AC):
            bench.cands[r][ac].clear()
    await bench.drain()
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"
    assert peeked_at is not None, f"posted queue not peeked in {bench.cycle - posted_at} cycles"
    delay = peeked_at - posted_at
    dut._log.info(f"posted queue peeked {delay} cycles after its post, "
                  f"{bench.forced_opens} sweep opens forced by a skip")
    assert bench.forced_opens > 0, "no sweep open forced by a skip"
    assert delay <= STORM_POST_BOUND, f"posted queue peeked {delay} cycles after its post"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_sweep_skip_pair(dut):
    """Two lanes skip marked heads of different queues close together, and both are released."""
    bench = Bench(dut, seed=9, ready=0.8, sweep=True, num_sta=8)
    # A slow peek port keeps the first forced visit waiting when the second skip comes
    bench.peek_every = 8
    bench.station(0, 3)
    bench.station(1, 5)
    bench.ac_cfg[1]["lifetime"] = 0
    await bench.start()
    first = fill(bench, 3 << 3, 5, age=200, expired=2)
    second = fill(bench, 5 << 3 | 3, 4, age=200, expired=1)
    bench.candidate(0, 1, 3, 0)
    bench.candidate(1, 1, 5, 3)
    bench.request(0, 1, TXOP_MAX)
    bench.request(1, 1, TXOP_MAX)
    for _ in range(20000):
        await bench.cycles(1)
        if bench.errors or bench.forced_opens >= 2:
            break
    await bench.drain()
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"
    assert bench.outcomes["skip"] == 2, f"{bench.outcomes['skip']} skips"
    assert bench.forced_opens == 2, f"{bench.forced_opens} sweep opens forced by a skip"
    for queue in (first, second):
        assert not any(frame.expired for frame in queue.fresh), "marked head left in the queue"
    assert (len(first.fresh), len(second.fresh)) == (3, 3)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_sweep_skip_refused(dut):
    """A forced visit whose open is refused is made again."""
    bench = Bench(dut, seed=11, ready=0.8, sweep=False, num_sta=8)
    bench.station(0, 3)
    bench.ac_cfg[1]["lifetime"] = 0
    await bench.start()
    queue = fill(bench, 3 << 3 | 3, 5, age=200, expired=1)
    bench.candidate(0, 1, 3, 3)
    bench.request(0, 1, TXOP_MAX)
    for _ in range(20000):
        await bench.cycles(1)
        if bench.errors or bench.forced_opens:
            break
    bench.sweep_open = True
    for _ in range(20000):
        await bench.cycles(1)
        if bench.errors or bench.forced_opens >= 2:
            break
    await bench.drain()
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"
    assert bench.forced_opens >= 2, f"{bench.forced_opens} sweep opens forced by a skip"
    assert not any(frame.expired for frame in queue.fresh), "marked head left in the queue"
    assert len(queue.fresh) == 4


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_sweep_pass(dut):
    """Peek pass length, posted queues first, no post lost."""
    num_sta = 32
    bench = Bench(dut, seed=7, num_sta=num_sta, peek_ready=1.0)
    await bench.start()
    await bench.cycles(3 * 8 * num_sta)
    starts = [cycle for cycle, index in bench.peek_log if index == 0]
    passes = [b - a for a, b in zip(starts, starts[1:])]
    dut._log.info(f"pass of {num_sta} stations: {passes[-1]} cycles")
    assert passes and max(passes) <= 8 * num_sta + 8, f"passes {passes}"
    order = [index for _, index in bench.peek_log[-8 * num_sta:]]
    assert sorted(order) == list(range(8 * num_sta)), "a pass missed queues"

    # Posts, repeated and back to back, are peeked ahead of the pass
    posted = [77, 5, 200, 77, 77, 13, 255, 5]
    mark = len(bench.peek_log)
    bench.posts.extend(posted)
    await bench.cycles(64)
    first = [index for _, index in bench.peek_log[mark:mark + 40]]
    for index in set(posted):
        assert index in first, f"posted queue {index} not peeked early: {first}"
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"

    # Half speed peek port
    bench.peek_ready = 0.5
    await bench.cycles(4 * 8 * num_sta)
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"

    # Peek port granted once every eight cycles
    bench.peek_every = 8
    mark = len(bench.peek_log)
    await bench.cycles(3 * 64 * num_sta)
    starts = [cycle for cycle, index in bench.peek_log[mark:] if index == 0]
    passes = [b - a for a, b in zip(starts, starts[1:])]
    dut._log.info(f"pass of {num_sta} stations with a peek every 8 cycles: {passes} cycles")
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_sweep_post_turns(dut):
    """A queue posted again every cycle leaves the other posted queues their turn.

    Posted queues used to be taken lowest first, so a low queue posted after
    every visit kept a higher one and the pass waiting, as in soak seed 3
    once forced peeks were limited.
    """
    bench = Bench(dut, seed=11, num_sta=32, peek_ready=1.0)
    await bench.start()
    await bench.cycles(100)
    mark = len(bench.peek_log)
    bench.posts.extend([5, 200] + [5] * 400)
    await bench.cycles(120)
    first = [index for _, index in bench.peek_log[mark:mark + POST_TURN_PEEKS]]
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"
    assert 200 in first, f"posted queue 200 not among the first peeks: {first}"
    await bench.cycles(400)
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_sweep_pass_posted(dut):
    """The pass keeps going while posted queues keep the sweep busy.

    Stations 8 to 15 are posted in turn, one queue every cycle, and each of
    their queues is filled again with eight expired frames whenever it is
    empty, so that nearly every posted peek opens a queue. A queue whose
    overdue frames sit behind a management head is never posted, and only the
    pass opens it. Each pass within the stream is held to the pass figures of
    the specification, with at most one posted peek between two queues of the
    pass. Posted peeks used to take every peek while posts kept coming, and
    the pass stopped for as long as they did.
    """
    num_sta = 16
    bench = Bench(dut, seed=13, ready=1.0, sweep=True, num_sta=num_sta)
    for ac in range(N_AC):
        bench.ac_cfg[ac]["lifetime"] = 50
    posted = [sta << 3 | tid for sta in range(8, 16) for tid in range(8)]
    behind = fill(bench, 2 << 3 | 1, 6, age=200, length=(60, 60))
    behind.fresh[0].cls = CLASS_MGMT
    await bench.start()

    # Counters at every start of the pass, which alone peeks queue 0
    starts = []
    seen = 0
    turn = 0
    while bench.cycle < PASS_POSTED_CYCLES:
        for index in posted:
            queue = bench.queue(index)
            if not queue.busy and not queue.retries and not queue.fresh:
                fill(bench, index, 8, age=200, length=(60, 60))
        while len(bench.posts) < 2:
            bench.posts.append(posted[turn % len(posted)])
            turn += 1
        await bench.cycles(1)
        if bench.errors:
            break
        for cycle, index in bench.peek_log[seen:]:
            if index == 0:
                starts.append((cycle, len(bench.peek_log), bench.sweep_visits,
                               bench.sweep_frames + bench.marks))
        seen = len(bench.peek_log)
    bench.posts.clear()
    await bench.cycles(500)
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"

    passes = []
    for (start, peeks, visits, frames), (end, peeks_end, visits_end, frames_end) in zip(
            starts[1:], starts[2:]):
        jumps = peeks_end - peeks - 8 * num_sta
        bound = (16 * num_sta + 2 * jumps + 64 * (visits_end - visits)
                 + 2 * (frames_end - frames))
        passes.append((end - start, bound, jumps, visits_end - visits))
    dut._log.info(f"{bench.sweep_visits} visits, passes within the posts (cycles, bound, "
                  f"posted peeks, visits): {passes}")
    assert len(passes) >= 2, f"{len(starts)} pass starts in {PASS_POSTED_CYCLES} cycles of posts"
    for length, bound, jumps, _ in passes:
        assert jumps <= 8 * num_sta, f"{jumps} posted peeks within one pass"
        assert length <= bound, f"pass of {length} cycles, bound {bound}"
    assert all(frame.expired for frame in behind.fresh[1:]), \
        "frames behind the management head not marked"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_reset(dut):
    """Reset in mid-traffic, then requests held from the first cycle after it."""
    bench = Bench(dut, seed=5, ready=0.8, request_gap=(0, 10))
    random_scene(bench, requests=20)
    await bench.start()
    await bench.cycles(700)
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"
    bench.in_reset = True
    await bench.cycles(2)
    for r in range(N_RADIO):
        bench.requests[r].clear()
        for ac in range(N_AC):
            bench.cands[r][ac].clear()
    bench.queues.clear()
    bench.clear()
    bench.in_reset = False

    # No candidate and no live ring
    bench.go = True
    for r in range(N_RADIO):
        bench.request(r, 1, TXOP_MAX)
    await bench.drain()
    assert [lane.summary[-1] for lane in bench.lanes] == [(RSN_NO_STATION, 0)] * N_RADIO

    # The station table is clear after the reset, so a candidate fails its
    # recheck until its station is written again
    for r in range(N_RADIO):
        sta = r * 64
        fill(bench, sta << 3 | 0, 5)
        bench.candidate(r, 1, sta + 1, 0)
        bench.candidate(r, 1, sta, 0)
    bench.sta_writes.extend((r * 64, bench.sta_cfg[r * 64]) for r in range(N_RADIO))
    await bench.cycles(len(bench.sta_writes) + 2)
    for r in range(N_RADIO):
        bench.request(r, 1, TXOP_MAX)
    await bench.drain()
    assert [lane.batches_done for lane in bench.lanes] == [2] * N_RADIO
