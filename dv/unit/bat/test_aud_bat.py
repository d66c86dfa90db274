# ============================================================================
# test_aud_bat.py  Unit tests of the BlockAck tracker
# ============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, First, ReadOnly

from unit.bat.bat_model import (
    AC_CFG, BA_HDR, BAR, BATCH_REC, BITMAP_BEATS, CMPL, CNT_AIRTIME, CNT_EVT, DEF_UPD, N_CTX,
    N_RADIO, N_TID, OCC, OPEN_RSP, SEG_NEW, SLOT, SN_MOD, STA_WR, ST_DROPPED, ST_INVALID,
    WALK_BEAT, WALK_COMPLETE, WALK_DEC, WALK_FLUSH, WALK_REQ, Job, Queue, Window, correction,
    pack, pack_array, queue_of, split_queue, tid_to_ac, unpack, walk, width)

CLOCK_NS = 2
RETRY_LIMITS = [3, 5, 2, 4]  # per AC: background, best effort, video, voice
SETTLE_LIMIT = 200000
CORR_QUEUE = 4  # corrections the walk holds before its end waits


def bits_of(value, low, count):
    """Field of a vector whose other bits may be unknown."""
    text = str(value)
    high = len(text) - low
    return int(text[high - count:high], 2)


class Future:
    def __init__(self):
        self.event = Event()
        self.value = None

    def set(self, value=None):
        self.value = value
        self.event.set()

    async def wait(self):
        await self.event.wait()
        return self.value


# ============================================================================
# Bench
# ============================================================================


class Bench:
    """Drives aud_bat alone: lanes and sweep, radios, the buffer's walk side
    and every sink, and checks the outputs against the model of bat_model."""

    def __init__(self, dut, seed):
        self.dut = dut
        # Each test has its own stream, moved by the regression's seed
        self.rng = random.Random(seed * 7919 + random.getrandbits(32))
        self.cycle = 0
        self.driven = {}
        self.ready = dict(egr=0.8, dec=0.8, corr=0.7, cnt=0.7, occ=0.7, bar=0.8, walk=0.6)
        self.valid = 0.8

        # Model state
        self.windows = {}
        self.queues = {}
        self.win_codes = {}
        self.jobs = {}
        self.deleting = {}      # station -> [drained, next tid]
        self.cookie = 1
        self.tags = [self.rng.randrange(256) for _ in range(N_RADIO)]
        self.pending_set = set()
        self.clear_waiters = {}
        self.locked = set()

        # Expectations
        self.exp_releases = deque()
        self.exp_ing = deque()
        self.exp_bar = [deque() for _ in range(N_RADIO)]
        # Requests waiting for room on a radio, in any order: queue -> window
        # starts it may carry
        self.waiting_bar = [{} for _ in range(N_RADIO)]
        self.exp_corr = deque()
        self.exp_cnt = deque()
        self.exp_occ = deque()
        self.exp_errors = [0] * N_RADIO
        self.errors = [0] * N_RADIO
        self.exp_del_done = 0
        self.del_done = 0
        self.counts = dict(released=0, walks=0, opens=0, ing=0, bars=0, opens_beside=0)
        self.radio_bars = [0] * N_RADIO

        # Agents
        self.ctx_actions = [deque() for _ in range(N_CTX)]
        self.ctx_current = [None] * N_CTX
        self.ctx_open_wait = [None] * N_CTX
        self.rx_streams = [deque() for _ in range(N_RADIO)]
        self.rx_current = [None] * N_RADIO
        self.ing_pending = deque()
        self.ing_current = None
        self.pulses = deque()
        self.walk_job = None
        self.inputs = {}

    # ------------------------------------------------------------------------
    # Model access
    # ------------------------------------------------------------------------

    def window(self, queue):
        return self.windows.setdefault(queue, Window())

    def buffer(self, queue):
        return self.queues.setdefault(queue, Queue())

    def new_slot(self, cls=0):
        slot = {"addr": self.rng.getrandbits(36), "len": self.rng.randrange(1, 11455),
                "cookie": self.cookie, "cls": cls, "ts": self.rng.getrandbits(16),
                "sn": self.rng.getrandbits(12), "retry": 0, "expired": 0}
        self.cookie += 1
        return slot

    def enqueue(self, queue, count, cls=0):
        self.buffer(queue).new.extend(self.new_slot(cls) for _ in range(count))

    def next_tag(self, radio):
        self.tags[radio] = (self.tags[radio] + 1) % 256
        return self.tags[radio]

    # ------------------------------------------------------------------------
    # Cycle loop
    # ------------------------------------------------------------------------

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))
        self.inputs = {
            "i_init_done": 0, "i_sta_wr_valid": 0, "i_sta_wr": 0, "i_open_valid": 0,
            "i_open_queue": 0, "i_rec_valid": 0, "i_rec": 0, "i_ba_tvalid": 0, "i_ba_tdata": 0,
            "i_ba_tlast": 0, "i_bar_ready": 0, "i_walk_ready": 0, "i_wbeat_valid": 0,
            "i_wbeat": 0, "i_dec_ready": 0, "i_walk_done": 0, "i_occ_ready": 0,
            "i_ing_rel_valid": 0, "i_ing_rel": 0, "i_egr_tready": 0, "i_corr_ready": 0,
            "i_cnt_ready": 0, "i_del_valid": 0, "i_del_sta": 0, "i_del_drained": 0,
        }
        configs = [pack(AC_CFG, {"txop_limit": 1000, "quantum": 100, "lifetime": 10,
                                 "retry_limit": limit, "alpha": 1}) for limit in RETRY_LIMITS]
        dut.i_ac_cfg.value = pack_array(configs, width(AC_CFG))
        for name, value in self.inputs.items():
            getattr(dut, name).value = value
            self.driven[name] = value
        dut.i_rst_n.value = 0
        await ClockCycles(dut.i_clk, 4)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

        # The completion inputs stay closed through the sweep
        for _ in range(3):
            await ClockCycles(dut.i_clk, 3000)
            assert int(dut.o_ba_tready.value) == 0
            if int(dut.o_init_done.value):
                break
        while not int(dut.o_init_done.value):
            await ClockCycles(dut.i_clk, 16)
        await FallingEdge(dut.i_clk)
        self.inputs["i_init_done"] = 1
        cocotb.start_soon(self.loop())

    async def loop(self):
        while True:
            await FallingEdge(self.dut.i_clk)
            self.cycle += 1
            self.drive()
            for name, value in self.inputs.items():
                if self.driven[name] != value:
                    getattr(self.dut, name).value = value
                    self.driven[name] = value
            await ReadOnly()
            self.sample()

    def chance(self, probability):
        return self.rng.random() < probability

    # ------------------------------------------------------------------------
    # Drive
    # ------------------------------------------------------------------------

    def drive(self):
        inputs = self.inputs
        rng = self.rng

        # Lanes and sweep
        open_valid = 0
        rec_valid = 0
        open_queues = [0] * N_CTX
        records = [0] * N_CTX
        for ctx in range(N_CTX):
            current = self.ctx_current[ctx]
            if current is None and self.ctx_open_wait[ctx] is None and self.ctx_actions[ctx]:
                current = self.ctx_current[ctx] = self.ctx_actions[ctx].popleft()
                current["delay"] = rng.randrange(3)
            if current is None:
                continue
            if current["delay"]:
                current["delay"] -= 1
                continue
            if current["kind"] == "open":
                if current.get("at_walk_end"):
                    continue
                open_valid |= 1 << ctx
                open_queues[ctx] = current["queue"]
            else:
                rec_valid |= 1 << ctx
                records[ctx] = pack(BATCH_REC, current["rec"])
        inputs["i_rec_valid"] = rec_valid
        inputs["i_rec"] = pack_array(records, width(BATCH_REC))

        # Completion streams, valid held once raised
        tvalid = 0
        tdata = [0] * N_RADIO
        tlast = 0
        for radio in range(N_RADIO):
            current = self.rx_current[radio]
            if current is None and self.rx_streams[radio]:
                current = self.rx_current[radio] = {"beats": self.rx_streams[radio].popleft(),
                                                    "index": 0, "up": False}
            if current is None:
                continue
            if not current["up"]:
                current["up"] = self.chance(self.valid)
            if current["up"]:
                data, last = current["beats"][current["index"]]
                tvalid |= 1 << radio
                tdata[radio] = data
                tlast |= last << radio
        inputs["i_ba_tvalid"] = tvalid
        inputs["i_ba_tdata"] = pack_array(tdata, 64)
        inputs["i_ba_tlast"] = tlast

        # Walk side of the buffer
        job = self.walk_job
        inputs["i_walk_ready"] = int(job is None and self.chance(self.ready["walk"]))
        inputs["i_wbeat_valid"] = 0
        inputs["i_walk_done"] = 0
        if job is not None:
            if job["sent"] < len(job["beats"]):
                if not job["up"]:
                    job["up"] = self.chance(self.valid)
                if job["up"]:
                    inputs["i_wbeat_valid"] = 1
                    inputs["i_wbeat"] = job["beats"][job["sent"]]
            elif job["decided"] == len(job["beats"]):
                if job["gap"]:
                    job["gap"] -= 1
                else:
                    inputs["i_walk_done"] = 1
        inputs["i_dec_ready"] = int(self.chance(self.ready["dec"]))

        # Opens held for the cycle in which a walk ends
        for ctx in range(N_CTX):
            current = self.ctx_current[ctx]
            if (inputs["i_walk_done"] and current is not None and current["kind"] == "open"
                    and current.get("at_walk_end") and not current["delay"]):
                current["at_walk_end"] = False
                open_valid |= 1 << ctx
                open_queues[ctx] = current["queue"]
        inputs["i_open_valid"] = open_valid
        inputs["i_open_queue"] = pack_array(open_queues, 13)

        # Sinks
        inputs["i_egr_tready"] = int(self.chance(self.ready["egr"]))
        inputs["i_corr_ready"] = int(self.chance(self.ready["corr"]))
        inputs["i_cnt_ready"] = int(self.chance(self.ready["cnt"]))
        inputs["i_occ_ready"] = int(self.chance(self.ready["occ"]))
        bar_ready = self.ready["bar"]
        if not isinstance(bar_ready, (list, tuple)):
            bar_ready = [bar_ready] * N_RADIO
        inputs["i_bar_ready"] = sum(int(self.chance(bar_ready[r])) << r
                                    for r in range(N_RADIO))

        # Admission releases
        if self.ing_current is None and self.ing_pending:
            self.ing_current = self.ing_pending.popleft()
        inputs["i_ing_rel_valid"] = int(self.ing_current is not None)
        if self.ing_current is not None:
            inputs["i_ing_rel"] = pack(CMPL, self.ing_current)

        # Single-cycle pulses
        inputs["i_sta_wr_valid"] = 0
        inputs["i_del_valid"] = 0
        inputs["i_del_drained"] = 0
        while self.pulses:
            name, value = self.pulses.popleft()
            if name == "sta_wr":
                inputs["i_sta_wr_valid"] = 1
                inputs["i_sta_wr"] = value
            elif name == "del":
                inputs["i_del_valid"] = 1
                inputs["i_del_sta"] = value
            else:
                inputs["i_del_drained"] = 1
            break

    # ------------------------------------------------------------------------
    # Sample
    # ------------------------------------------------------------------------

    def sample(self):
        dut = self.dut
        inputs = self.inputs

        # Open responses first: a busy set event shares their cycle
        rsp_valid = int(dut.o_open_rsp_valid.value)
        if rsp_valid:
            ok_bits = int(dut.o_open_ok.value)
            rsp_word = dut.o_open_rsp.value
            for ctx in range(N_CTX):
                if rsp_valid >> ctx & 1:
                    rsp = unpack(OPEN_RSP, bits_of(rsp_word, ctx * 26, 26))
                    self.open_response(ctx, bool(ok_bits >> ctx & 1), rsp)

        # Every open is taken in the cycle it is offered, whatever else asks
        if inputs["i_open_valid"]:
            ready = int(dut.o_open_ready.value) & inputs["i_open_valid"]
            assert ready == inputs["i_open_valid"], \
                f"cycle {self.cycle}: opens {inputs['i_open_valid']:#x} offered, {ready:#x} taken"
            if (inputs["i_walk_done"] or inputs["i_rec_valid"]
                    or inputs["i_open_valid"] & (inputs["i_open_valid"] - 1)):
                self.counts["opens_beside"] += 1
            for ctx in range(N_CTX):
                if ready >> ctx & 1:
                    self.ctx_open_wait[ctx] = self.ctx_current[ctx]
                    self.ctx_current[ctx] = None
        if inputs["i_rec_valid"]:
            ready = int(dut.o_rec_ready.value) & inputs["i_rec_valid"]
            for ctx in range(N_CTX):
                if ready >> ctx & 1:
                    self.record_accepted(self.ctx_current[ctx]["rec"])
                    self.ctx_current[ctx]["future"].set()
                    self.ctx_current[ctx] = None

        if int(dut.o_busy_valid.value):
            self.busy_event(int(dut.o_busy_queue.value), int(dut.o_busy.value))

        # Completion streams
        if inputs["i_ba_tvalid"]:
            ready = int(dut.o_ba_tready.value) & inputs["i_ba_tvalid"]
            for radio in range(N_RADIO):
                if ready >> radio & 1:
                    current = self.rx_current[radio]
                    current["index"] += 1
                    current["up"] = False
                    if current["index"] == len(current["beats"]):
                        self.rx_current[radio] = None
        errors = int(dut.o_evt_proto_err.value)
        for radio in range(N_RADIO):
            self.errors[radio] += errors >> radio & 1

        # Walk side
        if inputs["i_walk_ready"] and int(dut.o_walk_valid.value):
            self.walk_started(unpack(WALK_REQ, int(dut.o_walk.value)))
        job = self.walk_job
        if inputs["i_wbeat_valid"] and int(dut.o_wbeat_ready.value):
            job["sent"] += 1
            job["up"] = False
        if inputs["i_dec_ready"] and int(dut.o_dec_valid.value):
            assert job is not None, "decision outside a walk"
            self.decision(unpack(WALK_DEC, int(dut.o_dec.value)))
        if inputs["i_walk_done"]:
            self.walk_ended()

        # Sinks
        if inputs["i_egr_tready"] and int(dut.o_egr_tvalid.value):
            assert int(dut.o_egr_tlast.value) == 1, "egress beat without tlast"
            self.egress(unpack(CMPL, int(dut.o_egr_tdata.value)))
        if inputs["i_ing_rel_valid"] and int(dut.o_ing_rel_ready.value):
            self.exp_ing.append(self.ing_current)
            self.ing_current = None
        if inputs["i_corr_ready"] and int(dut.o_corr_valid.value):
            self.expect(self.exp_corr, unpack(DEF_UPD, int(dut.o_corr.value)), "correction")
        if inputs["i_cnt_ready"] and int(dut.o_cnt_valid.value):
            self.expect(self.exp_cnt, unpack(CNT_EVT, int(dut.o_cnt.value)), "counter event")
        if inputs["i_occ_ready"] and int(dut.o_occ_valid.value):
            self.expect(self.exp_occ, unpack(OCC, int(dut.o_occ.value)), "occupancy")
        bar_valid = int(dut.o_bar_valid.value) & inputs["i_bar_ready"]
        if bar_valid:
            word = dut.o_bar.value
            for radio in range(N_RADIO):
                if bar_valid >> radio & 1:
                    bar = unpack(BAR, bits_of(word, radio * 25, 25))
                    self.blockackreq(radio, bar)
                    self.counts["bars"] += 1
                    self.radio_bars[radio] += 1
        if int(dut.o_del_done.value):
            self.delete_done()

    def blockackreq(self, radio, bar):
        if self.exp_bar[radio] and self.exp_bar[radio][0] == bar:
            self.exp_bar[radio].popleft()
            return
        queue = queue_of(bar["sta"], bar["tid"])
        waiting = self.waiting_radio(queue)
        starts = self.waiting_bar[waiting].get(queue) if waiting is not None else None
        window = self.window(queue)
        assert starts is not None and window.pending and bar["ssn"] in starts, \
            (f"cycle {self.cycle}: BlockAckReq on radio {radio} {bar}, expected "
             f"{list(self.exp_bar[radio])[:1]} or one of {self.waiting_bar[radio]}")
        del self.waiting_bar[waiting][queue]
        window.pending = False

    def waiting_radio(self, queue):
        for radio in range(N_RADIO):
            if queue in self.waiting_bar[radio]:
                return radio
        return None

    def expect(self, queue, seen, what):
        assert queue, f"cycle {self.cycle}: unexpected {what} {seen}"
        wanted = queue.popleft()
        assert seen == wanted, f"cycle {self.cycle}: {what} {seen} != {wanted}"

    # ------------------------------------------------------------------------
    # Model updates
    # ------------------------------------------------------------------------

    def open_response(self, ctx, ok, rsp):
        action = self.ctx_open_wait[ctx]
        self.ctx_open_wait[ctx] = None
        queue = action["queue"]
        sta, tid = split_queue(queue)
        window = self.window(queue)
        wanted = not window.busy and sta not in self.deleting
        assert ok == wanted, f"cycle {self.cycle}: open of {queue:#x} gave {ok}, {wanted} expected"
        # A failed open may read the entry ahead of a walk end that the model
        # has applied, and its window fields are not used.
        code = self.win_codes.get(sta, 0) >> (2 * tid) & 3
        assert not ok or rsp == {"ssn": window.ssn, "next_sn": window.next_sn, "win": code}, \
            f"open of {queue:#x}: {rsp} != ssn {window.ssn} next {window.next_sn} win {code}"
        if ok:
            window.busy = True
            self.pending_set.add(queue)
        self.counts["opens"] += 1
        action["future"].set((ok, rsp))

    def busy_event(self, queue, busy):
        window = self.window(queue)
        sta, tid = split_queue(queue)
        if busy:
            if queue in self.pending_set:
                self.pending_set.discard(queue)
                return
            # Otherwise the station flush took the queue
            state = self.deleting.get(sta)
            assert state and state[0] and state[1] == tid and not window.busy, \
                f"cycle {self.cycle}: busy set on {queue:#x} with no open or flush"
            window.busy = True
            self.jobs.setdefault(queue, deque()).append(Job("flush"))
        else:
            assert window.busy and window.clearing, \
                f"cycle {self.cycle}: busy cleared on {queue:#x} unexpectedly"
            window.busy = False
            window.clearing = False
            for future in self.clear_waiters.pop(queue, []):
                future.set()

    def record_accepted(self, rec):
        queue = rec["queue"]
        window = self.window(queue)
        assert window.busy
        if rec["retries"] or rec["fresh"]:
            window.record = dict(rec)
            window.next_sn = (rec["first_sn"] + rec["fresh"]) % SN_MOD
            window.last_radio = rec["radio"]
        elif rec["expired"]:
            self.jobs.setdefault(queue, deque()).append(Job("local", expired=rec["expired"]))
        else:
            window.clearing = True

    def walk_started(self, request):
        queue = request["queue"]
        jobs = self.jobs.get(queue)
        assert jobs, f"cycle {self.cycle}: walk of {queue:#x} with nothing to walk"
        job = jobs.popleft()
        wanted_mode = WALK_FLUSH if job.kind == "flush" else WALK_COMPLETE
        assert request["mode"] == wanted_mode, f"walk of {queue:#x} in mode {request['mode']}"
        limit = RETRY_LIMITS[tid_to_ac(queue & 7)]
        result = walk(job, queue, self.buffer(queue), limit)
        beats = []
        for index, (seg, slot) in enumerate(result.beats):
            last = int(index == len(result.beats) - 1)
            beats.append(pack(WALK_BEAT, {"seg": seg, "last": last, "slot": pack(SLOT, slot)}))
        self.exp_releases.extend(result.releases)
        self.walk_job = {"queue": queue, "job": job, "result": result, "beats": beats,
                         "sent": 0, "decided": 0, "up": False, "gap": self.rng.randrange(4)}
        self.counts["walks"] += 1

    def decision(self, dec):
        job = self.walk_job
        index = job["decided"]
        assert index < job["sent"], f"cycle {self.cycle}: decision ahead of its beat"
        keep, slot = job["result"].decisions[index]
        assert dec["keep"] == int(keep), \
            f"cycle {self.cycle}: queue {job['queue']:#x} beat {index} keep {dec['keep']}"
        if keep:
            assert dec["slot"] == pack(SLOT, slot), \
                f"queue {job['queue']:#x} beat {index}: kept {unpack(SLOT, dec['slot'])} != {slot}"
        job["decided"] += 1

    def walk_ended(self):
        job = self.walk_job
        self.walk_job = None
        queue = job["queue"]
        result = job["result"]
        kind = job["job"].kind
        buffer = self.buffer(queue)
        window = self.window(queue)
        sta, tid = split_queue(queue)
        buffer.retries = result.kept
        buffer.out_retry = []
        buffer.out_new = []
        released = len(result.releases)
        self.counts["released"] += released
        if kind == "flush":
            buffer.new = []
            window.ssn = 0
            window.next_sn = 0
            window.pending = False
            window.record = None
            waiting = self.waiting_radio(queue)
            if waiting is not None:
                del self.waiting_bar[waiting][queue]
            state = self.deleting[sta]
            state[1] += 1
            if state[1] == N_TID:
                self.exp_del_done += 1
        else:
            window.ssn = result.ssn if result.ssn is not None else window.next_sn
            window.pending |= result.unacked_sn
            # A full request queue, or requests already waiting, make this one
            # wait on its radio. One waiting already takes the new window start.
            waiting = self.waiting_radio(queue)
            if window.pending and waiting is not None:
                self.waiting_bar[waiting][queue].add(window.ssn)
            elif window.pending:
                radio = window.last_radio
                if len(self.exp_bar[radio]) < 2 and not self.waiting_bar[radio]:
                    self.exp_bar[radio].append({"sta": sta, "tid": tid, "ssn": window.ssn})
                    window.pending = False
                else:
                    self.waiting_bar[radio][queue] = {window.ssn}
        if kind == "radio":
            run = job["job"]
            ac = tid_to_ac(tid)
            self.exp_corr.append({"radio": run.radio, "ac": ac, "sta": sta,
                                  "delta": correction(run.estimate, run.airtime)})
            self.exp_cnt.append({"kind": CNT_AIRTIME, "sta": sta, "ac": ac,
                                 "amount": run.airtime})
        if released:
            self.exp_occ.append({"queue": queue, "count": released})
        window.clearing = True

    def egress(self, record):
        if record["status"] in (ST_DROPPED, ST_INVALID):
            self.expect(self.exp_ing, record, "admission release")
        else:
            self.expect(self.exp_releases, record, "release")

    def delete_done(self):
        self.del_done += 1
        assert self.del_done <= self.exp_del_done, f"cycle {self.cycle}: early delete done"
        for sta, state in list(self.deleting.items()):
            if state[1] == N_TID:
                del self.deleting[sta]

    # ------------------------------------------------------------------------
    # Stimulus
    # ------------------------------------------------------------------------

    async def open(self, ctx, queue, at_walk_end=False):
        future = Future()
        self.ctx_actions[ctx].append({"kind": "open", "queue": queue, "future": future,
                                      "at_walk_end": at_walk_end})
        return await future.wait()

    async def send_record(self, ctx, rec):
        rec = dict({name: 0 for name, _ in BATCH_REC}, **rec)
        future = Future()
        self.ctx_actions[ctx].append({"kind": "rec", "rec": rec, "future": future})
        await future.wait()

    async def batch(self, ctx, queue, expired=0, retries=None, fresh=0, estimate=None,
                    send=True):
        """Open, take a batch from the buffer model and send its record."""
        ok, rsp = await self.open(ctx, queue)
        assert ok, f"open of {queue:#x} failed"
        buffer = self.buffer(queue)
        retries = len(buffer.retries) - min(expired, len(buffer.retries)) \
            if retries is None else retries
        expired_retries = min(expired, len(buffer.retries))
        expired_new = expired - expired_retries
        taken_retries = expired_retries + retries
        taken_new = expired_new + fresh
        assert taken_retries <= len(buffer.retries) and taken_new <= len(buffer.new)
        assert taken_new == 0 or taken_retries == len(buffer.retries)
        buffer.out_retry = buffer.retries[:taken_retries]
        buffer.retries = buffer.retries[taken_retries:]
        buffer.out_new = buffer.new[:taken_new]
        buffer.new = buffer.new[taken_new:]
        sent = [slot["sn"] for slot in buffer.out_retry[expired_retries:]]
        sent += [(rsp["next_sn"] + index) % SN_MOD for index in range(fresh)]
        radio = ctx if ctx < N_RADIO else 0
        tag = self.next_tag(radio) if ctx < N_RADIO else 0
        if estimate is None:
            estimate = self.rng.getrandbits(24)
        rec = {"queue": queue, "radio": radio, "sweep": int(ctx == N_RADIO), "tag": tag,
               "ac": tid_to_ac(queue & 7), "expired": expired, "retries": retries,
               "fresh": fresh, "first_sn": rsp["next_sn"], "estimate": estimate}
        if send:
            await self.send_record(ctx, rec)
        return {"queue": queue, "radio": radio, "tag": tag, "sent": sent, "rsp": rsp,
                "estimate": estimate, "rec": rec}

    def complete(self, radio, batch, acked=None, start=None, beats=None, airtime=None,
                 tag=None, queue=None, fault=None, defer=False):
        """Queue a completion and set what the model expects of it."""
        queue = batch["queue"] if queue is None else queue
        tag = batch["tag"] if tag is None else tag
        sent = batch["sent"] if batch else []
        acked = set(sent) if acked is None else set(acked)
        if start is None:
            start = sent[0] if sent else 0
        if beats is None:
            span = max([(sn - start) % SN_MOD for sn in sent] + [0]) + 1
            beats = min(BITMAP_BEATS, (span + 63) // 64)
        airtime = self.rng.getrandbits(20) if airtime is None else airtime
        bitmap = 0
        for sn in acked:
            offset = (sn - start) % SN_MOD
            if offset < beats * 64:
                bitmap |= 1 << offset
        words = [bitmap >> (64 * index) & ((1 << 64) - 1) for index in range(beats)]
        sta, tid = split_queue(queue)
        header = {"airtime": airtime, "tag": tag, "beats": beats, "ssn": start, "tid": tid,
                  "sta": sta}
        if fault == "short":
            words = words[:-1]
        elif fault == "long":
            words = words + [0]
        elif fault == "over":
            header["beats"] = 17
            words = [0] * 17
        stream = [pack(BA_HDR, header)] + words
        self.rx_streams[radio].append([(data, int(index == len(stream) - 1))
                                       for index, data in enumerate(stream)])

        if defer:
            return lambda: self.match(radio, queue, tag, start, beats, bitmap, airtime, fault)
        return self.match(radio, queue, tag, start, beats, bitmap, airtime, fault)

    def match(self, radio, queue, tag, start, beats, bitmap, airtime, fault):
        """Model of the lookup: a batch in flight on this radio with this tag."""
        window = self.window(queue)
        record = window.record
        if fault is not None:
            self.exp_errors[radio] += 1
            return False
        if record is None or record["radio"] != radio or record["tag"] != tag:
            self.exp_errors[radio] += 1
            return False
        window.record = None
        limit = window.next_sn
        effective = beats
        if beats and 0 < (start - limit) % SN_MOD < SN_MOD // 2:
            self.exp_errors[radio] += 1
            effective = 0
        job = Job("radio", expired=record["expired"], first_sn=record["first_sn"],
                  start_sn=start, beats=effective, bitmap=bitmap if effective else 0,
                  radio=radio, estimate=record["estimate"], airtime=airtime)
        self.jobs.setdefault(queue, deque()).append(job)
        return True

    def admission_release(self, count):
        for _ in range(count):
            record = unpack(CMPL, self.rng.getrandbits(128))
            record["status"] = self.rng.choice([ST_DROPPED, ST_INVALID])
            self.ing_pending.append(record)
            self.counts["ing"] += 1

    def station_commit(self, sta, codes):
        word = sum(code << (2 * tid) for tid, code in enumerate(codes))
        self.win_codes[sta] = word
        self.pulses.append(("sta_wr", pack(STA_WR, {"sta": sta, "enable": 1, "win": word})))

    def delete(self, sta):
        self.deleting[sta] = [False, 0]
        self.pulses.append(("del", sta))

    def drained(self, sta):
        self.deleting[sta][0] = True
        self.pulses.append(("drained", sta))

    async def wait_clear(self, queue):
        window = self.window(queue)
        if not window.busy:
            return
        future = Future()
        self.clear_waiters.setdefault(queue, []).append(future)
        await First(future.event.wait(), ClockCycles(self.dut.i_clk, 20000))
        assert future.event.is_set(), \
            f"cycle {self.cycle}: queue {queue:#x} stays busy, errors {self.errors} {self.exp_errors}"

    async def settle(self):
        """Wait for every queued action, walk and expected output."""
        for _ in range(SETTLE_LIMIT // 8):
            idle = (not any(self.ctx_actions) and not any(self.ctx_current)
                    and not any(self.ctx_open_wait) and not any(self.rx_streams)
                    and not any(self.rx_current) and self.walk_job is None
                    and not any(self.jobs.values()) and not self.exp_releases
                    and not self.exp_corr and not self.exp_cnt and not self.exp_occ
                    and not any(self.exp_bar) and not self.ing_pending
                    and not any(self.window(queue).pending
                                for waiting in self.waiting_bar for queue in waiting)
                    and self.ing_current is None and not self.exp_ing
                    and not any(w.clearing for w in self.windows.values())
                    and not self.pulses and not self.deleting)
            if idle:
                break
            await ClockCycles(self.dut.i_clk, 8)
        else:
            raise AssertionError(f"cycle {self.cycle}: bench did not settle")
        await ClockCycles(self.dut.i_clk, 80)
        assert self.errors == self.exp_errors, \
            f"protocol errors {self.errors}, expected {self.exp_errors}"
        assert self.del_done == self.exp_del_done

    def report(self):
        self.dut._log.info("cycles %d, %s", self.cycle, self.counts)


async def make_bench(dut, seed):
    bench = Bench(dut, seed)
    await bench.start()
    return bench


def lost(sent, rng, rate):
    return {sn for sn in sent if rng.random() >= rate}


# ============================================================================
# Tests
# ============================================================================


# Simulated-time watchdog of every test, four times its longest run
WATCHDOG_US = 150


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def complete_and_window(dut):
    """Plain batches on each radio, window codes, busy opens and local records."""
    bench = await make_bench(dut, 11)
    rng = bench.rng
    bench.station_commit(5, [0, 1, 2, 0, 1, 2, 0, 1])
    await ClockCycles(dut.i_clk, 4)
    for radio in range(N_RADIO):
        queue = queue_of(5, radio + 1)
        bench.enqueue(queue, 40)
        batch = await bench.batch(radio, queue, fresh=30)

        # A second open of a queue in flight fails
        ok, _ = await bench.open((radio + 1) % N_CTX, queue)
        assert not ok
        bench.complete(radio, batch, acked=lost(batch["sent"], rng, 0.2))
        await bench.wait_clear(queue)

        # Remaining retries and new frames together
        batch = await bench.batch(radio, queue, fresh=10)
        bench.complete(radio, batch)
        await bench.wait_clear(queue)

    # Records with no MPDU: one clears busy at once, one has nothing to release
    queue = queue_of(5, 7)
    bench.enqueue(queue, 3)
    await bench.batch(3, queue, expired=2, retries=0)
    await bench.wait_clear(queue)
    await bench.batch(1, queue)
    await bench.wait_clear(queue)
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def open_beside_walk_end(dut):
    """Opens offered with a walk end are taken at once and issued ahead of it."""
    bench = await make_bench(dut, 19)
    rng = bench.rng
    bench.ready["walk"] = 1.0
    for round_index in range(6):
        radio = round_index % N_RADIO
        queue = queue_of(90 + round_index, 2)
        other = queue_of(120 + round_index, 5)
        bench.enqueue(queue, 12)
        batch = await bench.batch(radio, queue, fresh=12)
        bench.complete(radio, batch, acked=lost(batch["sent"], rng, 0.3))

        # Two contexts open with the walk end: one the queue being cleared,
        # which is still busy, and one another queue, which is free.
        same = cocotb.start_soon(bench.open((radio + 1) % N_CTX, queue, at_walk_end=True))
        free = cocotb.start_soon(bench.open((radio + 2) % N_CTX, other, at_walk_end=True))
        ok_same, _ = await same
        ok_free, _ = await free
        assert not ok_same, f"open of {queue:#x} beside its walk end succeeded"
        assert ok_free, f"open of {other:#x} beside a walk end failed"
        await bench.wait_clear(queue)
        holder = (radio + 2) % N_CTX
        await bench.send_record(holder, {"queue": other,
                                         "radio": holder if holder < N_RADIO else 0,
                                         "sweep": int(holder == N_RADIO)})
        await bench.wait_clear(other)
    assert bench.counts["opens_beside"] >= 6, bench.counts
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def opens_of_every_context_beside_walk_end(dut):
    """Four opens offered with a walk end are all issued ahead of it."""
    bench = await make_bench(dut, 29)
    rng = bench.rng
    bench.ready["walk"] = 1.0
    for round_index in range(2 * N_CTX):
        radio = round_index % N_RADIO
        queue = queue_of(60 + round_index, 4)
        bench.enqueue(queue, 10)
        batch = await bench.batch(radio, queue, fresh=10)
        bench.complete(radio, batch, acked=lost(batch["sent"], rng, 0.2))

        # The open of the queue being cleared moves through every place of the
        # round robin, and fails even when it is held for three cycles.
        cleared = round_index % N_CTX
        others = {ctx: queue_of(140 + N_CTX * round_index + ctx, 6)
                  for ctx in range(N_CTX) if ctx != cleared}
        tasks = {ctx: cocotb.start_soon(bench.open(ctx, others.get(ctx, queue),
                                                   at_walk_end=True))
                 for ctx in range(N_CTX)}
        for ctx, task in tasks.items():
            ok, _ = await task
            if ctx == cleared:
                assert not ok, f"open of {queue:#x} by context {ctx} beside its walk end succeeded"
            else:
                assert ok, f"open of {others[ctx]:#x} by context {ctx} beside a walk end failed"
        await bench.wait_clear(queue)

        for ctx, other in others.items():
            await bench.send_record(ctx, {"queue": other,
                                          "radio": ctx if ctx < N_RADIO else 0,
                                          "sweep": int(ctx == N_RADIO)})
            await bench.wait_clear(other)
    assert bench.counts["opens_beside"] >= 2 * N_CTX, bench.counts
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def sn_wrap(dut):
    """SN wrap from 4095 to 0 under a 1,024 window with losses on both sides."""
    bench = await make_bench(dut, 12)
    rng = bench.rng
    bench.station_commit(77, [2] * N_TID)
    queue = queue_of(77, 0)
    await ClockCycles(dut.i_clk, 4)
    bench.ready.update(egr=1.0, dec=1.0)

    # Four lossless batches of 1,000 bring the next SN to 4,000
    for _ in range(4):
        bench.enqueue(queue, 1000)
        batch = await bench.batch(0, queue, fresh=1000)
        bench.complete(0, batch)
        await bench.wait_clear(queue)
    assert bench.window(queue).next_sn == 4000

    # Lossy batches across the wrap, kept inside the window from SSN
    bench.ready.update(egr=0.8, dec=0.8)
    for round_index in range(4):
        window = bench.window(queue)
        buffer = bench.buffer(queue)
        room = 1024 - (window.next_sn - window.ssn) % SN_MOD
        fresh = min(room, 150)
        bench.enqueue(queue, fresh)
        radio = round_index % N_RADIO
        batch = await bench.batch(radio, queue, fresh=fresh)
        assert len(batch["sent"]) == len(buffer.out_retry) + fresh
        bench.complete(radio, batch, acked=lost(batch["sent"], rng, 0.1))
        await bench.wait_clear(queue)
    assert bench.window(queue).next_sn < 1000
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def retries_cut_then_loss(dut):
    """A batch cut inside the retries, then loss again, and an expired prefix."""
    bench = await make_bench(dut, 13)
    queue = queue_of(300, 3)
    bench.enqueue(queue, 16)
    batch = await bench.batch(0, queue, fresh=12)
    sent = batch["sent"]
    bench.complete(0, batch, acked=sent[:2] + sent[5:7])
    await bench.wait_clear(queue)
    assert len(bench.buffer(queue).retries) == 8

    # Three of eight retries, one lost: SSN stays on the first retry left
    batch = await bench.batch(1, queue, retries=3)
    sent = batch["sent"]
    bench.complete(1, batch, acked=[sent[0], sent[2]])
    await bench.wait_clear(queue)
    ok, rsp = await bench.open(2, queue)
    assert ok and rsp["ssn"] == sent[1]
    await bench.send_record(2, {"queue": queue, "radio": 2, "tag": bench.next_tag(2),
                                "ac": 1, "first_sn": rsp["next_sn"]})
    await bench.wait_clear(queue)

    # Two expired retries ahead, the rest and the new frames sent, then loss
    batch = await bench.batch(2, queue, expired=2, fresh=4)
    sent = batch["sent"]
    bench.complete(2, batch, acked=sent[1::2])
    await bench.wait_clear(queue)

    # Expired prefix reaching into the new frames
    bench.enqueue(queue, 3)
    buffer = bench.buffer(queue)
    batch = await bench.batch(0, queue, expired=len(buffer.retries) + 1, retries=0, fresh=1)
    bench.complete(0, batch, acked=[])
    await bench.wait_clear(queue)
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def protocol_errors(dut):
    """Stale, duplicated, wrong-tag, wrong-radio and malformed completions."""
    bench = await make_bench(dut, 14)
    queue = queue_of(12, 4)
    other = queue_of(13, 4)
    bench.enqueue(queue, 20)

    # Nothing in flight
    bench.complete(1, {"queue": other, "tag": 9, "sent": [0, 1]})
    batch = await bench.batch(1, queue, fresh=8)

    # Wrong tag, wrong radio and bad beat counts change nothing
    bench.complete(1, batch, tag=(batch["tag"] + 1) % 256)
    bench.complete(2, batch)
    bench.complete(1, batch, fault="short")
    bench.complete(1, batch, fault="long")
    bench.complete(1, batch, fault="over")
    await bench.settle()
    assert bench.window(queue).busy

    # The right one, then a duplicate and a stale one
    assert bench.complete(1, batch, acked=batch["sent"][::2])
    assert not bench.complete(1, batch)
    await bench.wait_clear(queue)
    assert not bench.complete(1, batch)
    await bench.settle()

    # Start SN past the batch with a matching tag: every frame fails
    bench.enqueue(queue, 4)
    batch = await bench.batch(0, queue, fresh=4)
    start = (bench.window(queue).next_sn + 7) % SN_MOD
    bench.complete(0, batch, start=start, beats=2)
    await bench.wait_clear(queue)

    # A start SN equal to the SN after the batch is valid
    bench.enqueue(queue, 2)
    batch = await bench.batch(2, queue, fresh=2)
    bench.complete(2, batch, start=bench.window(queue).next_sn, beats=1, acked=[])
    await bench.wait_clear(queue)

    # Zero bitmap beats acknowledge nothing whatever the start SN
    batch = await bench.batch(1, queue)
    bench.complete(1, batch, beats=0)
    await bench.wait_clear(queue)
    await bench.settle()

    # A completion a little ahead of its record is looked up again
    bench.enqueue(queue, 3)
    batch = await bench.batch(1, queue, fresh=3, send=False)
    finish = bench.complete(1, batch, acked=batch["sent"][1:], defer=True)
    await ClockCycles(dut.i_clk, 30)
    await bench.send_record(1, batch["rec"])
    assert finish()
    await bench.wait_clear(queue)

    # A duplicate while a walk waits to end is drained. With corrections held
    # the walks end until the correction queue is full, and the next one waits.
    bench.ready["corr"] = 0.0
    targets = [queue_of(12, tid) for tid in range(CORR_QUEUE + 1)]
    for target in targets:
        bench.enqueue(target, 2)
        batch = await bench.batch(2, target, fresh=2)
        bench.complete(2, batch)
        if target == targets[-1]:
            assert not bench.complete(2, batch)
    await ClockCycles(dut.i_clk, 200)
    assert not any(bench.window(target).busy for target in targets[:-1])
    assert bench.window(targets[-1]).busy
    bench.ready["corr"] = 0.7
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def retry_limit_and_bar(dut):
    """Retry limit, BlockAckReq on the last batch's radio, expired retries."""
    bench = await make_bench(dut, 15)
    queue = queue_of(600, 5)  # video, retry limit 2
    bench.enqueue(queue, 10)
    batch = await bench.batch(0, queue, fresh=10)
    bench.complete(0, batch, acked=batch["sent"][:4])
    await bench.wait_clear(queue)

    # Lost again on radio 1: the six reach the limit
    batch = await bench.batch(1, queue)
    bench.complete(1, batch, acked=batch["sent"][:1])
    await bench.wait_clear(queue)
    assert not bench.buffer(queue).retries
    await bench.settle()
    assert bench.counts["bars"] == 1

    # Expired retries released by the sweep also owe a BlockAckReq
    bench.enqueue(queue, 6)
    batch = await bench.batch(2, queue, fresh=6)
    bench.complete(2, batch, acked=[])
    await bench.wait_clear(queue)
    await bench.batch(3, queue, expired=4, retries=0)
    await bench.wait_clear(queue)
    await bench.settle()
    assert bench.counts["bars"] == 2

    # A frame never sent that expires owes none
    other = queue_of(601, 0)
    bench.enqueue(other, 5)
    await bench.batch(3, other, expired=5, retries=0)
    await bench.settle()
    assert bench.counts["bars"] == 2

    # With radio 0's requests held, the third one waits for room on the radio
    bench.ready["bar"] = 0.0
    targets = [queue_of(602, tid) for tid in (4, 5, 4 + 0)]
    targets[2] = queue_of(603, 4)
    for target in targets:
        bench.enqueue(target, 6)
        batch = await bench.batch(0, target, fresh=3)
        bench.complete(0, batch, acked=[])
        await bench.wait_clear(target)
        batch = await bench.batch(0, target)
        bench.complete(0, batch, acked=[])
        await bench.wait_clear(target)
    assert bench.window(targets[2]).pending
    bench.ready["bar"] = 0.8
    await ClockCycles(dut.i_clk, 20)
    batch = await bench.batch(1, targets[2], fresh=3)
    bench.complete(1, batch)
    await bench.settle()
    assert bench.counts["bars"] == 5
    bench.report()


# Cycles a batch record is held back behind its completion
RECORD_HOLD = 20000


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def record_held_back(dut):
    """Completions far ahead of their records still match, and misses are decided at once."""
    bench = await make_bench(dut, 18)
    held = queue_of(70, 2)
    wrong = queue_of(71, 5)
    foreign = queue_of(72, 1)
    bench.enqueue(held, 6)
    bench.enqueue(wrong, 4)

    # Radio 1 waits for its record, with a stray completion queued behind
    batch = await bench.batch(1, held, fresh=6, send=False)
    finish = bench.complete(1, batch, acked=batch["sent"][::3], defer=True)
    bench.complete(1, {"queue": queue_of(73, 0), "tag": 7, "sent": [0]})

    # Radio 0 holds a wrong tag and the right completion of its open batch
    other = await bench.batch(0, wrong, fresh=4, send=False)
    bench.complete(0, other, tag=(other["tag"] + 1) % 256)
    finish_other = bench.complete(0, other, acked=other["sent"][1:], defer=True)

    # Radio 2 runs a batch meanwhile
    bench.enqueue(foreign, 3)
    batch_2 = await bench.batch(2, foreign, fresh=3)
    bench.complete(2, batch_2)
    await bench.wait_clear(foreign)

    await ClockCycles(dut.i_clk, RECORD_HOLD)
    assert bench.errors == [0, 0, 0], f"protocol errors {bench.errors} while records are held"
    for radio in (0, 1):
        current = bench.rx_current[radio]
        assert current is not None and current["index"] == 0, \
            f"radio {radio} took a completion while its lookup waited"
    assert bench.window(held).busy and bench.window(wrong).busy

    # Records in: radio 1 matches, then its stray completion is refused
    await bench.send_record(1, batch["rec"])
    assert finish()
    await bench.wait_clear(held)
    await bench.send_record(0, other["rec"])
    assert finish_other()
    await bench.wait_clear(wrong)
    await bench.settle()

    # A queue held by another radio's lane gives no reason to wait
    ok, rsp = await bench.open(2, foreign)
    assert ok
    bench.complete(0, {"queue": foreign, "tag": bench.tags[2], "sent": [rsp["next_sn"]]})
    start = bench.cycle
    while bench.errors[0] < bench.exp_errors[0] and bench.cycle - start < 200:
        await ClockCycles(dut.i_clk, 1)
    assert bench.errors[0] == bench.exp_errors[0]
    assert bench.cycle - start < 40, f"miss decided after {bench.cycle - start} cycles"
    await bench.send_record(2, {"queue": foreign, "radio": 2, "tag": bench.next_tag(2),
                                "ac": 0, "first_sn": rsp["next_sn"]})
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def delete_in_flight(dut):
    """Delete a station with a batch in flight, retries and queued frames."""
    bench = await make_bench(dut, 16)
    rng = bench.rng
    sta = 901
    flying = queue_of(sta, 0)
    queued = queue_of(sta, 3)
    bench.enqueue(flying, 20)
    bench.enqueue(queued, 9)
    batch = await bench.batch(1, queued, fresh=6)
    bench.complete(1, batch, acked=batch["sent"][:3])
    await bench.wait_clear(queued)
    batch = await bench.batch(0, flying, fresh=12)

    bench.delete(sta)
    await ClockCycles(dut.i_clk, 4)
    ok, _ = await bench.open(2, queue_of(sta, 5))
    assert not ok
    bench.admission_release(5)
    await ClockCycles(dut.i_clk, 30)
    bench.drained(sta)
    await ClockCycles(dut.i_clk, 60)
    assert bench.del_done == 0

    # The batch in flight completes normally, then every TID is flushed
    bench.complete(0, batch, acked=lost(batch["sent"], rng, 0.3))
    await bench.settle()
    assert bench.del_done == 1
    ok, rsp = await bench.open(2, queued)
    assert ok and rsp["ssn"] == 0 and rsp["next_sn"] == 0
    await bench.send_record(2, {"queue": queued, "radio": 2, "tag": bench.next_tag(2),
                                "ac": 1})
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_traffic(dut):
    """Three radios and the sweep on shared queues, with backpressure everywhere."""
    bench = await make_bench(dut, 17)
    rng = bench.rng
    stations = [3, 250, 511, 1023]
    queues = [queue_of(sta, tid) for sta in stations for tid in (0, 2, 4, 6)]
    for sta in stations:
        bench.station_commit(sta, [rng.randrange(3) for _ in range(N_TID)])
    await ClockCycles(dut.i_clk, 10)
    for queue in queues:
        bench.enqueue(queue, rng.randrange(5, 60))

    async def lane(ctx, rounds):
        for _ in range(rounds):
            free = [q for q in queues if q not in bench.locked and not bench.window(q).busy]
            if not free:
                await ClockCycles(dut.i_clk, 20)
                continue
            queue = rng.choice(free)
            bench.locked.add(queue)
            if rng.random() < 0.3:
                bench.enqueue(queue, rng.randrange(1, 40))
            buffer = bench.buffer(queue)
            window = bench.window(queue)
            head = buffer.retries + buffer.new
            expired = rng.choice([0, 0, 0, 1, 2, 3]) if head else 0
            expired = min(expired, len(head))
            left_retries = len(buffer.retries) - min(expired, len(buffer.retries))
            retries = rng.randrange(left_retries + 1) if rng.random() < 0.3 else left_retries
            room = 1024 - (window.next_sn - window.ssn) % SN_MOD - 64
            expired_new = max(0, expired - len(buffer.retries))
            fresh = 0
            if retries == left_retries:
                fresh = max(0, min(len(buffer.new) - expired_new, room, rng.randrange(0, 80)))
            if ctx == N_RADIO or rng.random() < 0.1:
                await bench.batch(ctx, queue, expired=expired, retries=0, fresh=0)
            else:
                batch = await bench.batch(ctx, queue, expired=expired, retries=retries,
                                          fresh=fresh,
                                          estimate=rng.choice([rng.getrandbits(32),
                                                               rng.getrandbits(20)]))
                if batch["sent"]:
                    await ClockCycles(dut.i_clk, rng.randrange(1, 30))
                    if rng.random() < 0.05:
                        bench.complete(ctx, batch, tag=(batch["tag"] + 3) % 256)
                    mode = rng.random()
                    if mode < 0.1:
                        bench.complete(ctx, batch, beats=0)
                    elif mode < 0.15:
                        bench.complete(ctx, batch, start=(batch["sent"][-1] + 9) % SN_MOD,
                                       beats=1)
                    else:
                        start = (batch["sent"][0] - rng.randrange(0, 3)) % SN_MOD
                        bench.complete(ctx, batch, acked=lost(batch["sent"], rng, 0.15),
                                       start=start,
                                       airtime=rng.choice([rng.getrandbits(26),
                                                           rng.getrandbits(16)]))
            await bench.wait_clear(queue)
            bench.locked.discard(queue)

    async def admission():
        for _ in range(20):
            bench.admission_release(rng.randrange(1, 6))
            await ClockCycles(dut.i_clk, rng.randrange(50, 300))

    tasks = [cocotb.start_soon(lane(ctx, 25)) for ctx in range(N_RADIO)]
    tasks.append(cocotb.start_soon(lane(N_RADIO, 10)))
    tasks.append(cocotb.start_soon(admission()))
    for task in tasks:
        await task
    await bench.settle()

    # Delete one station in the middle of the traffic left over
    bench.delete(250)
    await ClockCycles(dut.i_clk, 10)
    bench.drained(250)
    await bench.settle()
    bench.report()
