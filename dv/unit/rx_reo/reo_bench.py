# ============================================================================
# reo_bench.py  Testbench agents for the session pipeline
# ============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from unit.rx_reo.reo_model import SN_MOD, ReoModel

CLOCK_NS = 2

# Reduced build of the unit tests (defines of the test list)
N_STA = 16
N_SLOT = 512
N_PAGE = 128
N_TID = 8
STA_W = 4
SESS_W = STA_W + 3
SLOT_W = 9
PAGE_W = 7
TIME_W = 16
PAGE_POS = 64
LASTS_W = 6

CMD_AGR_ADD = 1
CMD_AGR_DEL = 2
CMD_STA_DEL = 3

# Cycles an input may wait with the output unit always ready
INPUT_WAIT_LIMIT = 200

# Reservations are refused when fewer than this many slots or pages are free
RESERVE_MARGIN = 8


# ============================================================================
# Records
# ============================================================================


class Layout:
    """Packed struct, fields listed from the most significant."""

    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            value = values.get(name, 0)
            assert 0 <= value < (1 << width), f"{name}={value} does not fit {width} bits"
            word = (word << width) | value
        return word

    def unpack(self, word):
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


DESC = Layout(("addr", 40), ("len", 14), ("radio", 2), ("retry", 1), ("more", 1), ("mgmt", 1),
              ("qos", 1), ("tid", 3), ("sta", 10), ("frag", 4), ("seq", 12))
CMD = Layout(("op", 2), ("sta", STA_W), ("tid", 3), ("win", 2), ("ssn", 12))
REC = Layout(("lasts", LASTS_W), ("is_cmd", 1), ("cmd", CMD.width), ("is_bar", 1),
             ("desc", DESC.width), ("pass_", 1), ("status", 3), ("agr", 1), ("resv", 1))
GRP = Layout(("lasts", LASTS_W), ("desc", DESC.width), ("slot", SLOT_W), ("resv", 1))
DIR = Layout(("desc", DESC.width), ("stored", 1), ("slot", SLOT_W), ("status", 3), ("skip", 12),
             ("agr", 1), ("sess", SESS_W))
REL = Layout(("sess", SESS_W), ("status", 3), ("expect_sn", 12), ("mask", PAGE_POS),
             ("slots", PAGE_POS * SLOT_W))


def value_and_unknown(signal):
    """A vector as (value with unknown bits read as 0, mask of the unknown bits)."""
    text = str(signal.value)
    value = int("".join(bit if bit in "01" else "0" for bit in text), 2)
    unknown = int("".join("0" if bit in "01" else "1" for bit in text), 2)
    return value, unknown


def sess_of(sta, tid):
    return sta * N_TID + tid


def desc_word(frame, sta, tid, seq, qos=1, retry=0):
    return DESC.pack(addr=frame, len=100, qos=qos, tid=tid, sta=sta, seq=seq, retry=retry)


# ============================================================================
# Bench
# ============================================================================


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = ReoModel()
        self.frame_count = 0
        self.now = 0
        self.timeout = [0] * N_TID
        self.tick_cycles = 0
        self.cycle = 0

        # stimulus
        self.in_reset = False
        self.rec_item = None
        self.grp_item = None
        self.recs = deque()
        self.grps = deque()
        # order stamps as the input unit gives them: groups offered so far
        self.grps_offered = 0

        # output side
        self.dir_ready_rate = 1.0
        self.rel_ready_rate = 1.0
        self.hold_rel = False
        self.out = {}
        self.loose = {}
        self.slot_desc = {}
        self.frees = deque()
        self.group_slots = deque()
        self.take_group = 0
        self.hoard = False  # keep every fragment offer, to run the store dry
        self.hoarded = []

        # counters
        self.reserved = 0
        self.groups_refused = 0
        self.expect_slot_resv = 0
        self.expect_page_resv = 0
        self.slot_resv = 0
        self.page_resv = 0
        self.cmd_done = 0
        self.rel_entries = 0
        self.dir_entries = 0
        self.latency = []
        self.rel_cycles = []
        self.sent_cycle = {}
        self.taken_cycle = {}
        self.dir_wait = {}  # frame: cycles from its input handshake to its direct entry

    # ------------------------------------------------------------------------
    # Reset and clock
    # ------------------------------------------------------------------------

    async def start(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_now.value = 0
        dut.i_timeout.value = 0
        dut.i_rec_valid.value = 0
        dut.i_rec.value = 0
        dut.i_grp_valid.value = 0
        dut.i_grp.value = 0
        dut.i_dir_ready.value = 0
        dut.i_rel_ready.value = 0
        dut.i_slot_free_valid.value = 0
        dut.i_slot_free.value = 0
        dut.i_frag_slot_take.value = 0
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))
        for _ in range(3):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        cocotb.start_soon(self.run())
        while not int(dut.o_init_done.value):
            await FallingEdge(dut.i_clk)

    async def reset(self, cycles=3):
        """Reset in the middle of traffic. Everything held or queued is lost,
        so the model and the output record start again."""
        self.in_reset = True
        self.dut.i_rst_n.value = 0
        await self.cycles(cycles)
        self.model = ReoModel()
        for queue in (self.recs, self.grps, self.frees, self.group_slots):
            queue.clear()
        self.out = {}
        self.loose = {}
        self.slot_desc = {}
        self.take_group = 0
        self.reserved = 0
        self.expect_slot_resv = self.slot_resv = 0
        self.expect_page_resv = self.page_resv = 0
        self.dut.i_rst_n.value = 1
        self.in_reset = False

    def set_timeouts(self, ticks, tick_cycles):
        self.timeout = [ticks] * N_TID
        self.tick_cycles = tick_cycles
        word = 0
        for tid in reversed(range(N_TID)):
            word = (word << TIME_W) | self.timeout[tid]
        self.dut.i_timeout.value = word

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.i_clk)

    def idle(self):
        return (not self.recs and not self.grps and self.rec_item is None
                and self.grp_item is None and not self.frees)

    async def settle(self, quiet=60, limit=200000):
        """Wait until the inputs are drained and nothing has left for a while.
        Window moves that release nothing leave no trace at the outputs, so
        the step engine and the park queue must be idle as well."""
        still = 0
        engine = self.dut.u_reo.u_step.busy_r
        parked = self.dut.u_reo.u_park.o_busy
        for _ in range(limit):
            before = (self.dir_entries, self.rel_entries)
            await FallingEdge(self.dut.i_clk)
            if (self.idle() and before == (self.dir_entries, self.rel_entries)
                    and not int(engine.value) and not int(parked.value)):
                still += 1
                if still >= quiet:
                    return
            else:
                still = 0
        raise AssertionError("the pipeline did not settle")

    # ------------------------------------------------------------------------
    # Stimulus
    # ------------------------------------------------------------------------

    def new_frame(self):
        self.frame_count += 1
        return self.frame_count

    def mpdu(self, sta, tid, seq, resv=None, qos=1, retry=0):
        """An MPDU. resv None reserves as the input unit does, from the free counts."""
        frame = self.new_frame()
        sess = sess_of(sta, tid)

        def build(reserve):
            return REC.pack(desc=desc_word(frame, sta, tid, seq, qos, retry), resv=int(reserve),
                            agr=1)

        def apply(reserve):
            self.model.frame(sess, frame, seq, qos=bool(qos), resv=reserve, now=self.now)

        self.recs.append({"frame": frame, "build": build, "apply": apply, "resv": resv,
                          "counts": True})
        return frame

    def passed(self, sta, tid, seq, status):
        frame = self.new_frame()

        def build(_):
            return REC.pack(desc=desc_word(frame, sta, tid, seq), pass_=1, status=status)

        def apply(_):
            self.model.frame(sess_of(sta, tid), frame, seq, passed=status)

        self.recs.append({"frame": frame, "build": build, "apply": apply, "resv": False,
                          "counts": False})
        return frame

    def group(self, sta, tid, seq, resv=None):
        frame = self.new_frame()
        self.take_group += 1

        def apply(reserve):
            self.model.frame(sess_of(sta, tid), frame, seq, resv=reserve, now=self.now)

        self.grps.append({"frame": frame, "sta": sta, "tid": tid, "seq": seq, "resv": resv,
                          "apply": apply})
        return frame

    def command(self, word, apply):
        self.recs.append({"frame": 0, "build": lambda _: word, "apply": lambda _: apply(),
                          "resv": False, "counts": False})

    def bar(self, sta, tid, seq):
        word = REC.pack(is_bar=1, desc=DESC.pack(sta=sta, tid=tid, seq=seq, qos=1))
        self.command(word, lambda: self.model.bar(sess_of(sta, tid), seq))

    def add(self, sta, tid, ssn, win_code):
        cmd = CMD.pack(op=CMD_AGR_ADD, sta=sta, tid=tid, win=win_code, ssn=ssn)
        self.command(REC.pack(is_cmd=1, cmd=cmd),
                     lambda: self.model.add(sess_of(sta, tid), ssn, win_code))

    def delete(self, sta, tid):
        cmd = CMD.pack(op=CMD_AGR_DEL, sta=sta, tid=tid)
        self.command(REC.pack(is_cmd=1, cmd=cmd), lambda: self.model.delete(sess_of(sta, tid)))

    def station_delete(self, sta):
        cmd = CMD.pack(op=CMD_STA_DEL, sta=sta)
        self.command(REC.pack(is_cmd=1, cmd=cmd), lambda: self.model.station_delete(sta))

    def release_hoard(self):
        """Slots kept from the fragment offer go back to the store."""
        self.hoard = False
        self.frees.extend(self.hoarded)
        self.hoarded = []

    def stamp(self, layout):
        """Order stamp in the top field: of a record and a group, the one offered first wins."""
        return (self.grps_offered % (1 << LASTS_W)) << (layout.width - LASTS_W)

    def reserve(self, wanted):
        """Reservation of one slot and one page, refused near the end of either."""
        if wanted is not None:
            return wanted
        slots = int(self.dut.o_free_slots.value) - self.reserved
        pages = int(self.dut.o_free_pages.value) - self.reserved
        return slots > RESERVE_MARGIN and pages > RESERVE_MARGIN

    # ------------------------------------------------------------------------
    # One loop for every port: drive at the falling edge, sample before the
    # next rising edge
    # ------------------------------------------------------------------------

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.i_clk)
            self.cycle += 1
            if self.in_reset:
                self.rec_item = None
                self.grp_item = None
                for port in (dut.i_rec_valid, dut.i_grp_valid, dut.i_dir_ready, dut.i_rel_ready,
                             dut.i_slot_free_valid, dut.i_frag_slot_take):
                    port.value = 0
                continue
            rec_item = self.rec_item
            grp_item = self.grp_item
            if self.tick_cycles and self.cycle % self.tick_cycles == 0:
                self.now = (self.now + 1) % 65536
                dut.i_now.value = self.now

            # records
            if rec_item is None and self.recs:
                rec_item = self.recs.popleft()
                rec_item["resv"] = self.reserve(rec_item["resv"]) if rec_item["counts"] else False
                self.reserved += int(rec_item["resv"])
                rec_item["word"] = rec_item["build"](rec_item["resv"]) | self.stamp(REC)
                self.sent_cycle.setdefault(rec_item["frame"], self.cycle)
            dut.i_rec_valid.value = int(rec_item is not None)
            if rec_item is not None:
                dut.i_rec.value = rec_item["word"]

            # groups take their slot from the store's fragment offer first, and
            # only while the slots reserved for records stay covered, as the
            # fragment unit's own reservations keep them
            take = 0
            spare = int(dut.o_free_slots.value) - self.reserved > RESERVE_MARGIN
            if self.hoard and int(dut.o_frag_slot_valid.value):
                take = 1
                self.hoarded.append(int(dut.o_frag_slot.value))
            elif self.take_group and spare and int(dut.o_frag_slot_valid.value):
                take = 1
                self.group_slots.append(int(dut.o_frag_slot.value))
                self.take_group -= 1
            dut.i_frag_slot_take.value = take

            # Once the records have drained, a group that still finds no spare
            # slot is refused, as the fragment unit refuses a fragment without
            # its reservation. It would otherwise wait for frames that the
            # traffic never sends.
            if (not take and not spare and self.grps and not self.group_slots
                    and not self.recs and rec_item is None):
                self.grps.popleft()
                self.take_group -= 1
                self.groups_refused += 1
            if grp_item is None and self.grps and self.group_slots:
                grp_item = self.grps.popleft()
                grp_item["resv"] = self.reserve(grp_item["resv"])
                self.reserved += int(grp_item["resv"])
                slot = self.group_slots.popleft()
                word = desc_word(grp_item["frame"], grp_item["sta"], grp_item["tid"],
                                 grp_item["seq"])
                self.slot_desc[slot] = DESC.unpack(word)
                grp_item["word"] = GRP.pack(desc=word, slot=slot, resv=int(grp_item["resv"])) \
                    | self.stamp(GRP)
                self.grps_offered += 1
            dut.i_grp_valid.value = int(grp_item is not None)
            if grp_item is not None:
                dut.i_grp.value = grp_item["word"]

            # output unit
            dir_ready = self.rng.random() < self.dir_ready_rate
            rel_ready = (not self.hold_rel) and self.rng.random() < self.rel_ready_rate
            dut.i_dir_ready.value = int(dir_ready)
            dut.i_rel_ready.value = int(rel_ready)
            if self.frees:
                dut.i_slot_free_valid.value = 1
                dut.i_slot_free.value = self.frees.popleft()
            else:
                dut.i_slot_free_valid.value = 0

            await ReadOnly()

            # an input waits only while the pipeline or the output unit is busy
            for item in (rec_item, grp_item):
                if item is not None:
                    item["waited"] = item.get("waited", 0) + 1
                    assert item["waited"] < INPUT_WAIT_LIMIT or self.hold_rel \
                        or self.dir_ready_rate < 1 or self.rel_ready_rate < 1, \
                        f"frame {item['frame']} waited {item['waited']} cycles at the input"
            if rec_item is not None and int(dut.o_rec_ready.value):
                if rec_item["frame"]:
                    self.taken_cycle[rec_item["frame"]] = self.cycle
                rec_item["apply"](rec_item["resv"])
                if rec_item["resv"]:
                    self.expect_slot_resv += 1
                    self.expect_page_resv += 1
                rec_item = None
            if grp_item is not None and int(dut.o_grp_ready.value):
                grp_item["apply"](grp_item["resv"])
                self.expect_page_resv += int(grp_item["resv"])
                grp_item = None
            slot_rel = int(dut.o_slot_resv_rel.value)
            page_rel = int(dut.o_page_resv_rel.value)
            self.slot_resv += slot_rel
            self.page_resv += page_rel
            self.reserved -= page_rel
            self.cmd_done += int(dut.o_cmd_done.value)
            if int(dut.o_dw_valid.value):
                self.slot_desc[int(dut.o_dw_slot.value)] = DESC.unpack(int(dut.o_dw_desc.value))
            self.rec_item = rec_item
            self.grp_item = grp_item
            if dir_ready and int(dut.o_dir_valid.value):
                self.take_dir(DIR.unpack(int(dut.o_dir.value)))
            if rel_ready and int(dut.o_rel_valid.value):
                # page slots never written read as unknown at positions not released
                value, unknown = value_and_unknown(dut.o_rel)
                self.take_rel(REL.unpack(value), REL.unpack(unknown))

    # ------------------------------------------------------------------------
    # Output unit
    # ------------------------------------------------------------------------

    def take_dir(self, entry):
        self.dir_entries += 1
        if entry["stored"]:
            desc = self.slot_desc.pop(entry["slot"])
            self.frees.append(entry["slot"])
        else:
            desc = DESC.unpack(entry["desc"])
        frame = desc["addr"]
        if frame in self.sent_cycle:
            self.latency.append(self.cycle - self.sent_cycle.pop(frame))
        if frame in self.taken_cycle:
            self.dir_wait[frame] = self.cycle - self.taken_cycle.pop(frame)
        if entry["agr"]:
            self.out.setdefault(entry["sess"], []).append((frame, entry["status"], entry["skip"]))
        else:
            assert entry["skip"] == 0, f"frame {frame} outside an agreement with a skip"
            self.loose[frame] = entry["status"]

    def take_rel(self, entry, unknown):
        self.rel_entries += 1
        self.rel_cycles.append(self.cycle)
        assert not (unknown["sess"] or unknown["status"] or unknown["expect_sn"]
                    or unknown["mask"]), "release entry with unknown fields"
        expect = entry["expect_sn"]
        assert entry["mask"] != 0, "release entry without a position"
        for pos in range(PAGE_POS):
            if entry["mask"] >> pos & 1:
                slot = entry["slots"] >> (pos * SLOT_W) & ((1 << SLOT_W) - 1)
                assert not unknown["slots"] >> (pos * SLOT_W) & ((1 << SLOT_W) - 1), \
                    f"released position {pos} has an unknown slot"
                assert slot in self.slot_desc, f"release names slot {slot} that holds no frame"
                desc = self.slot_desc.pop(slot)
                assert desc["seq"] % PAGE_POS == pos, \
                    f"slot {slot} holds sequence number {desc['seq']} at position {pos}"
                skip = (desc["seq"] - expect) % SN_MOD
                expect = (desc["seq"] + 1) % SN_MOD
                self.out.setdefault(entry["sess"], []).append(
                    (desc["addr"], entry["status"], skip))
                self.frees.append(slot)

    # ------------------------------------------------------------------------
    # Checks
    # ------------------------------------------------------------------------

    def check(self, drained=True):
        for sess in sorted(set(self.model.out) | set(self.out)):
            want = self.model.out.get(sess, [])
            got = self.out.get(sess, [])
            for index, (expected, actual) in enumerate(zip(want, got)):
                assert expected == actual, (
                    f"session {sess} delivery {index}: expected (frame, status, skip) "
                    f"{expected}, got {actual}")
            assert len(want) == len(got), (
                f"session {sess}: expected {len(want)} deliveries, got {len(got)}; "
                f"next expected {want[len(got):len(got) + 3]}, extra {got[len(want):][:3]}")
        differ = {frame: (self.model.loose.get(frame), self.loose.get(frame))
                  for frame in set(self.loose) | set(self.model.loose)
                  if self.loose.get(frame) != self.model.loose.get(frame)}
        assert not differ, f"outside agreements, frame: (expected, got) {sorted(differ.items())[:6]}"
        assert self.slot_resv == self.expect_slot_resv, (
            f"{self.slot_resv} slot reservation releases, expected {self.expect_slot_resv}")
        assert self.page_resv == self.expect_page_resv, (
            f"{self.page_resv} page reservation releases, expected {self.expect_page_resv}")
        if drained:
            held = sum(len(state.held) for state in self.model.sessions.values())
            pages_free = int(self.dut.o_free_pages.value)
            if held == 0:
                assert pages_free == N_PAGE, f"{N_PAGE - pages_free} pages still in use"
                slots_free = int(self.dut.o_free_slots.value)
                assert slots_free == N_SLOT, f"{N_SLOT - slots_free} slots still in use"


async def start(dut, seed=1):
    bench = Bench(dut, seed)
    await bench.start()
    return bench
