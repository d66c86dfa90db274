=====================================
Aoudad-TM Microarchitecture
=====================================

1. Overview
===========

Aoudad-TM is divided into seven units that share one clock and one synchronous
active-low reset. Every unit is reached from ``aud_top`` through the ports listed
in ``rtl/aud_top.sv``, and every record that crosses a unit boundary is a packed
struct of ``aud_pkg``. The units are listed in the table below.

.. list-table:: Units
   :header-rows: 1
   :widths: 12 50 38

   * - Unit
     - Function
     - State owned
   * - aud_ing
     - Descriptor decode, validation, TID to AC, dynamic-threshold admission,
       lossless class headroom and backpressure
     - Occupancy per station-TID, station enable and delete flags
   * - aud_buf
     - Descriptor slot banks, block links, free-block list, queue-state
       read-modify-write pipeline, block readers, compaction writer
     - Slot banks, link RAM, recycled-block FIFO, queue state
   * - aud_rcp
     - Rate reciprocal, TXOP byte budget, batch airtime
     - Rate and reciprocal per station and radio
   * - aud_atf
     - Deficit round robin per radio and AC on rings of servable stations,
       ring-update pipeline, presented candidates, TWT sweep, TIM events
     - Rings, deficits, credit rounds, queue mirror, pending flags
   * - aud_agg
     - Three batch lanes and the aging sweep
     - Per-station A-MPDU limits, batch tags
   * - aud_bat
     - Window state, open by test-and-set, completion parsing and walk,
       retry limit, BlockAckReq, station flush, completion egress
     - Window state and batch record per station-TID, bitmap buffers
   * - aud_csr
     - APB4 slave, shadow staging and commit, counters, TIM bitmaps,
       interrupts, time base
     - Counters, TIM bitmaps, global registers

2. Unit interfaces
==================

2.1 Handshakes
--------------

Every ``valid``/``ready`` pair transfers when both are high at a rising edge.
A source never drops ``valid`` or changes its data before the transfer. Ports
named ``*_valid`` without a ``ready`` are single-cycle pulses that the receiver
must accept in the cycle they are asserted. Each unit raises ``o_init_done``
when its table sweep has finished and keeps it high until reset. ``init_done``
in ``aud_top`` is the AND of all of them, and no external port accepts a transfer
while it is low.

2.2 Enqueue and free blocks
---------------------------

A queue is numbered ``{station, TID}`` (``queue_t``), station in the upper bits.

``aud_ing`` hands one admitted descriptor per cycle to ``aud_buf`` as an
``enq_t``. The buffer writes it at the tail of its queue and allocates a block
when the tail block is full. ``o_free_blocks`` counts free blocks. It reflects
every enqueue accepted four or more cycles earlier, so admission subtracts one
block for every admitted descriptor whose enqueue handshake is younger than four
cycles or still pending. An admitted descriptor therefore always finds a block,
and the buffer never deasserts ``o_enq_ready`` for lack of one.

2.3 Readers
-----------

The buffer has four readers, one per lane (context 0 to 2, the radio number) and
one for the aging sweep (context 3). A context reads a queue only while it holds
the queue's busy flag in ``aud_bat``, or after it has asked for it and before it
learns that the open failed.

1. ``rd_open`` names the queue. The buffer reads the queue state and returns
   ``rd_info`` (retries ``R`` and unsent new frames ``N`` at that instant).
2. The reader then streams ``R`` retry beats from the front of the queue and
   ``N`` new beats from the send pointer, in chain order, with ``last`` on the
   final beat. It may run ahead of the consumer. Enqueues after the snapshot are
   not streamed.
3. ``commit`` ends the read. It carries the retry and new slots consumed
   (expired ones included), with new slots only when every retry was consumed,
   and the pointer of the last new slot consumed. A commit of zero slots
   changes nothing. Beats not consumed are discarded. Consumed slots become the
   queue's outstanding segment and the send pointer moves past the new ones.

One open is outstanding per context. The buffer applies the operations of one
queue in the order it accepts them, and a lane sends its batch record to
``aud_bat`` only after its commit has been accepted.

The sweep may rewrite a slot it has read through ``mark`` (the whole slot word,
with ``expired`` set). It does so only for queues whose busy flag it holds.

2.4 Completion walk
-------------------

``aud_bat`` starts a walk of a queue whose busy flag it holds. In
``WALK_COMPLETE`` mode the buffer streams the outstanding retry slots
(``SEG_OUT_RETRY``), the unsent retries (``SEG_RETRY``), then the outstanding
new slots (``SEG_OUT_NEW``). In ``WALK_FLUSH`` mode it streams every retry
(``SEG_RETRY``) and every unsent new frame (``SEG_NEW``); no batch is in flight
then. ``last`` marks the final beat. ``aud_bat`` answers each beat, in order, with
one decision. A kept slot is written at the write cursor, which starts at the
front of the queue and trails the read position. A released slot is not written.
At the end the buffer sets the retry region to the kept slots, frees the blocks
strictly between the cursor block and the send-pointer block, and joins the two
with one link write. A queue left with no retry and no unsent frame is reset to
empty and its blocks freed. A walk of zero slots is allowed. ``o_walk_done``
pulses once the resulting queue state is visible to later operations.

Each radio's receiver in ``aud_bat`` holds two bitmap banks, used in turn. A
completion is parsed, checked and matched against its batch record while the
walk of the radio's previous completion still reads the other bank. The walk
end is offered to the window state in the cycle of ``o_walk_done``, and the
next job is taken in the cycle its end is granted. The buffer offers the
queue-state read of a walk in the cycle the request arrives and the end in
the cycle the last decision is taken, and it returns to idle at once when the
end frees no block. Otherwise it issues one list read per freed block and
takes the next walk with the last of them, whose block leaves two cycles
later, while the next walk's queue-state read is under way. A walk must
still end before the next one starts, so the busy flag of a queue is
cleared only after its walk end is visible.

The correction and the airtime count of a walk wait in queues of four
entries in ``aud_bat_walk``, and a walk end waits only while one of them is
full. One walk takes at least 16 cycles and the scheduler issues a waiting
correction within 12 (section 5.2), so the queues fill only when the
scheduler is held for other reasons, such as a full TIM or post queue.

The table below gives the cycles of one walk of an acknowledged one-MPDU
batch, with the next completion already matched. The receive, check and
match of a completion (7 cycles) overlap the previous walk.

==========================================  ======
Step                                        Cycles
==========================================  ======
Walk request to the buffer                  2
Queue-state read (walk start)               3
Slot read, decision and compaction          8
Queue-state update (walk end)               3
Total, completion to completion             16
==========================================  ======

2.5 Queue events and busy
-------------------------

The buffer pulses ``qevt_valid`` with a ``qevt_t`` whenever a queue's backlog
(retries plus unsent new frames, outstanding slots excluded) changes between
zero and non-zero, and whenever its head frame changes while it is backlogged.
The head frame is the first retry, or the frame at the send pointer when there
is no retry, and ``qevt.head`` carries its admission time stamp and class. The
buffer emits at most one event per cycle, in the order of its queue-state
operations, so the last event of a queue always describes its current state.
``aud_bat`` pulses ``busy_valid`` when a queue's busy flag is set or cleared, at
most once per cycle.

2.6 Window open and batch records
---------------------------------

A context opens a queue in ``aud_bat``. The open is a test-and-set of busy. It
fails when the queue is busy or its station is being deleted. A successful open
returns the window start ``ssn``, the next new sequence number ``next_sn`` and the
window size code. Every successful open is followed by exactly one batch record
from the same context. A record with no MPDU (``retries`` and ``fresh`` zero) is
completed locally at once: the expired slots of a sweep record are released
by a walk and busy is cleared. Records from lanes carry no expired slots. Otherwise the record waits for the radio's completion, which must carry
the record's tag on the record's radio.

Once its reset sweep has finished, ``aud_bat`` takes every open in the cycle it
is offered, and its open ready is a register. Opens are issued into the window
pipeline ahead of every other operation. Opens taken in the same cycle are
issued one per cycle in round-robin order, the first at once and the others
from holding registers. The other operations are then issued in the order walk
end, flush take, BlockAckReq pop, completion lookup and batch record, and the
records of the four contexts take turns.

A context sends its reader open to the buffer no earlier than the cycle in
which its window open is taken. A lane offers both in the same cycle, and its
reader open is a function of registers of ``aud_agg`` alone. Because no busy
clear is issued between the open handshake and the test-and-set, the snapshot
of a successful open always includes the walk that cleared busy (section 2.4).
An earlier snapshot could predate that walk, and the read would then run on
stale counts.

A lane records its batch after the commit in ``aud_buf``, and its completion can
be looked up before that. The window pipeline keeps one flag per lane, set when
the lane's open is taken and cleared when its record is granted or its open
fails, and pulses ``lane_end`` when it clears. A lookup carries the flag of its
radio as it was at issue. A miss with the flag set holds the completion in
``aud_bat_rx`` until a ``lane_end`` of that radio has come after the issue, and
the completion is then looked up once more. That second miss, and any miss with
the flag clear, is drained as a protocol error. A lane holds one open at a time
and sends its batch header only after the open, so a completion whose record
is not yet stored always belongs to the open that the flag marks. The bitmap
buffer stays allocated and ``ba_tready`` stays low during the hold.

A walk end that owes a BlockAckReq pushes it into its radio's two-entry queue.
When that queue is full or requests are already owed on the radio, the
request waits on a stack of its radio instead. The stacks are linked through
the window entries, so each radio needs only its top and a flag in flops and
every station-TID fits. An entry holds one link (``listed``, ``bottom`` and
``below``) for each radio, and ``bar_radio`` names the stack that holds the
owed request. A request owed again while one waits is merged into it and
keeps its radio. A pop is issued into the window pipeline when the radio's
queue has room, no pop of that radio is in flight and no walk end is in the
pipeline, so no push moves the top under a pop and the room checked at issue
is still there two cycles later. The pop reads the window entry and sends the
request with the window start in force when the request is owed on that
radio, and otherwise sends nothing.

A flush clears the owed request, but a singly linked stack cannot unlink an
entry below its top, so the queue stays linked until it is popped. Each radio
therefore counts its owed requests in flops, and a new request goes straight
into the radio's queue when that queue has room and the count is zero, even
with links left by flushes on the stack. A new request that must wait reuses
the queue's link on its radio when one is left, and is pushed otherwise.
Because an entry has a link for every radio, a queue left on the stacks of
stalled radios still waits for the radio of its last batch.

2.7 Candidates, close and deficits
----------------------------------

``aud_atf`` presents up to two candidates per radio and AC (``o_cand_valid`` and
``o_cand``, slot 0 first), the first two stations of the ring's current list,
each with the TID to open and the station's deficit on the ring. A presented
candidate was servable when it was linked and is withdrawn in the cycle after
its TWT period or its head frame fails the lead-time test, or after a lane of
another radio takes the same station-TID. It is also withdrawn two cycles
after a commit that puts its station to sleep, disables it or removes the
radio from its mask, so that a wave of sleep commits is not met by one failed
recheck after another. ``o_ring_live`` is high while the
ring has a linked station or a presented candidate. A lane
takes a candidate with ``take_valid``, its AC and its slot, in the cycle after
it accepts a request or after it drops the previous candidate. The taken
station leaves the current list and is held in the taken state on that ring
until the lane sends ``close`` for it. ``close`` carries the negated airtime
estimate of a batch with MPDUs, or zero for an empty batch and for a dropped
candidate (failed open or failed recheck). Close clears the taken state,
applies the delta and places the station again by the rule then in force.
``corr`` carries estimate minus measured airtime at completion and changes
only the deficit value. Both are in ``AIR_W`` units.

2.8 Aging sweep, posts and lead time
------------------------------------

The aging sweep reads a queue's state through ``peek``, which returns the
unsent retry and new counts and the time stamp and class of the first retry
and of the frame at the send pointer. A peek takes no grant of the queue-state
pipeline. It reads a copy of the peek fields, written with the state, one cycle
after it is taken, and the pipeline's forwarding orders it after the operation
granted in that cycle. The sweep opens a
queue in ``aud_bat`` only when a peek shows something to release or mark.

A head frame counts as withheld when it is a data frame, its AC's
``LIFETIME`` is not zero, and it will have expired at ``NOW_US + LEAD_US``
(``LEAD_US`` is 64 us). The sweep pulses ``pend_valid`` with the station of
every queue whose head frame is withheld but not yet expired, so that the
scheduler unlinks it before it expires. ``aud_atf`` pulses ``post_valid`` with a
queue whose head frame it found expired, and the sweep visits posted queues
ahead of its pass. The sweep keeps one posted flag per queue (8,192 flops with
a pipelined find-first), so a post is never lost and needs no backpressure.
Posted queues are taken in turn, starting after the last one taken, so that a
queue posted again after every visit cannot hold back the others.

The sweep peeks one queue per cycle, with up to eight peeks in flight. It opens
a queue whose data head has expired. A peek does not show the data behind a
lossless head, so the queue state keeps a floor for each queue, a time stamp
below which every data frame is marked. A queue with a lossless head is opened
when frames lie behind that head, the head or the send-pointer frame is older
than ``LIFETIME``, and the floor is missing or older than ``LIFETIME`` too.
Every sweep commit sets the floor to the time stamp of the first data frame it
keeps that is not overdue. Retries are in admission order ahead of the new
frames, so no data frame kept behind that one is older. When there is none, the
floor is marked empty and the next data frame enqueued sets it, or it takes the
time unit of the open when data was enqueued during the read. A lane's commit
that takes frames clears a floor with a time stamp, and so does an enqueue
behind a lone head or into an empty queue. An empty floor stays when a lane
takes frames, because a lane never sends a marked frame. Frames that were
outstanding when the floor was set can come back unmarked as retries behind a
lossless retry head, and they are then marked once that head has been sent. The sweep can open an empty queue on a peek
answered before a flush or a walk end emptied it, and its commit then sets no
floor, so the state of an empty queue stays all zero. A floor therefore lasts
only while its head stays, and with ``LIFETIME`` set it is renewed at a pass once it is
older than ``LIFETIME``, well before the 16-bit time stamp wraps. A floor left
while ``LIFETIME`` was zero is not renewed, and once ``LIFETIME`` is set again
it can delay the marks behind that head by up to one wrap (about 67 seconds). Peeks
answered before a visit's commit show the queue as it was, so they do not open
that queue again.

A queue whose head a lane
skipped is peeked ahead of the pass, in turn with the posted queues, and
opened when it holds a backlog, whatever the ``LIFETIME``, to release a head that was marked before
``LIFETIME`` was cleared or raised. The sweep holds each lane's skip until that
lane's record of the skipped candidate is granted, so that the forced visit
does not find the queue still busy with the lane's own open, and then sets the
queue's forced flag. The forced flags are a second set of 8,192 flops with
their own find-first, so no skip is lost while another forced visit waits.
Held skips and refused forced visits share the write port of the flags, and a
lane waits there a few cycles at most, well before it can skip again. A forced
visit whose open is refused sets its flag again, and forced peeks then pause
for 64 cycles. The queue is then busy, which always ends (section 6), or its
station is being deleted, which empties the queue.

Forced and posted peeks go ahead of the pass, but every forced or posted peek
is followed by a peek of the pass, and forced and posted peeks take turns.
Lanes can skip marked heads faster than the sweep visits them, and the
scheduler posts a queue again at every ring update of its station while the
head stays expired, which under steady traffic to sleeping stations keeps
posts coming as fast as the sweep visits them. Without the turns either
stream could hold the pass for as long as it lasts, and a queue that only the
pass opens (overdue data behind a lossless head) would wait with it.

The read stops at the first new data frame that is neither released nor
overdue, because new frames are in admission order. A marked frame past the
released prefix therefore ends the read too once it is no longer overdue
(after ``LIFETIME`` was raised or cleared). A visit to a queue whose peek
showed an empty floor has nothing to mark, so its read stops at the first
frame it does not release and its commit leaves the floor to the queue state.
A queue of marked runs between management frames is then read one run per
visit. Otherwise an overdue marked frame behind the 64 released ones is read
again at every visit until it reaches the head. A peek is taken in the cycle
it is offered, so a pass over ``NUM_STA`` stations takes 8 x ``NUM_STA``
cycles, plus up to two cycles per posted or forced peek,
at most one of them per queue of the pass, and about 13 + F cycles per queue
opened, where F is the number of frames read. A lane judges
expiry against the time it latched when it accepted the request. Its station
recheck holds the committed ``TWT_START``, which the TWT sweep advances only in
the scheduler's copy, so it refuses a period that has not started and leaves
the period end to the withdrawal of the candidate. A commit that ends the
current period of a linked station therefore takes effect when the scheduler
evaluates the station again, within the settle bound, and not 16 cycles after
the commit.

2.9 Head frames
---------------

The queue state holds the time stamp and class of the first unsent retry and
of the frame at the send pointer. An enqueue into an empty new region records
its own frame, and a walk end records the first kept slot. A commit learns the
frame it leaves in front from its context's reader. That is the beat after the
last one committed, taken from the last four beats the consumer took or from
the reader output, and the commit is accepted once it is known. A consumer
must therefore take no more than four beats beyond its last committed one. A
commit that takes its whole snapshot leaves in front the first frame enqueued
after the open. The pipeline keeps that frame's stamp and class per context as
the enqueue passes, so an enqueue landing behind such a batch needs no slot
read. A peek is answered 4 cycles after it is taken.

2.10 Arithmetic
---------------

``aud_rcp`` answers a table read of (radio, station) a fixed number of cycles
later with the rate code and its reciprocal. Operations are accepted per lane
and answered in order. ``OP_BUDGET`` returns
``floor(max(span - overhead, 0) * rate / 512)`` bytes, saturated at
``2^24 - 1``. ``OP_AIRTIME`` returns ``overhead * 256 + 8 * 2^14 * bytes * recip``
in ``AIR_W`` units (1/4096 us), rounded to nearest (halves up) and saturated.
A table read is answered 3 cycles after the request, and a rate update is seen
by reads issued 10 or more cycles after its transfer. An operation result comes
7 cycles after its transfer, and ``o_op_ready`` is a round-robin grant that
depends on ``i_op_valid`` in the same cycle.

2.11 Configuration, delete and counters
---------------------------------------

Per-AC parameters are driven from ``aud_csr`` flops and change only at a commit.
A station entry commit is broadcast once on ``sta_wr``, and each unit stores the
fields it owns. A lane captures what it needs at batch open. A delete pulses
``del_valid``. ``aud_ing`` then refuses new descriptors for the station and pulses
``del_drained`` once none is left in its pipeline. ``aud_bat`` makes opens of the
station fail, waits for ``del_drained``, flushes each TID after its batch in
flight completes, resets its window state, and pulses ``del_done``. Counter events
go to ``aud_csr`` through ``valid``/``ready`` ports.

3. Storage
==========

3.1 RAMs
--------

Every RAM is reached through ``aud_ram_sp`` (one port) or ``aud_ram_1r1w`` (one
read and one write port), which register the read data, so a read returns its
word two cycles after the request. Arrays over 4,096 bits map to the PDK's SRAM
and register-file macros in synthesis and stay in flops otherwise. The larger
arrays are listed below.

.. list-table:: Larger RAMs
   :header-rows: 1
   :widths: 16 24 12 48

   * - Unit
     - Array
     - Type
     - Use
   * - aud_buf
     - Slot banks, 4 x 2 halves of 8,192 x 117
     - one port
     - One slot position per bank, halves by block parity. A block read takes
       the four banks of its half
   * - aud_buf
     - Link RAM, 2 halves of 8,192 x 14
     - one port
     - Next block of every block, halves by block parity
   * - aud_buf
     - Recycled blocks, 16,384 x 14
     - 1R1W
     - FIFO behind an 8-entry flop cache, used once the fresh count is spent
   * - aud_buf
     - Queue state, 8,192 entries
     - 1R1W
     - Read-modify-write pipeline with three stages of forwarding
   * - aud_buf
     - Peek copy, 8,192 x 86
     - 1R1W
     - Floor, counts and heads of each queue for the aging sweep's peeks,
       written with the queue state
   * - aud_ing
     - Occupancy, 8,192 x 17
     - 1R1W
     - Read-modify-write, +1 per admit and -n per release segment
   * - aud_bat
     - Window state, 8,192 x 159
     - 1R1W
     - Window start, next SN, busy, BlockAckReq pending with a link on each
       radio's stack of waiting requests, and the batch record
   * - aud_atf
     - Ring entries, 12 x 1,024 x 56, and ring links, 12 x 2 x 1,024 x 10
     - 1R1W
     - Deficit, credit round and state, and the next and previous station,
       per ring and station
   * - aud_atf
     - Queue mirror, 8 x 1,024 x 18, and station copies, 1,024 x 73 and
       1,024 x 106
     - 1R1W
     - Backlog and head frame per queue, station entry and TWT state
   * - aud_rcp
     - Rate table, 3 x 1,024 x 45
     - 1R1W
     - Rate code and reciprocal per radio and station
   * - aud_csr
     - Counters, 4,096 x 144
     - 1R1W
     - Three 48-bit counters per station and AC

3.2 Chains
----------

A queue is a chain of blocks. The queue state holds the front, the retry end,
the send pointer and the tail as slot positions, with the retry, unsent and
outstanding counts. A position at the end of a block is stored as slot 0 of
the next block whenever that block exists, so a full block is never pinned by
a pointer at its end and the gap stays within six slots. A commit normalises
the send pointer, and an enqueue that links a new tail block moves a send
pointer equal to the old tail.

The completion walk writes kept slots at a cursor that starts at slot 0 of the
front block. When the walk ends, the block of the last kept slot (``L``) is
joined to the send-pointer block with one link write, and the blocks strictly
between them are freed. With no unsent frame, every block after ``L`` is freed
and the retry end, send pointer and tail are set to the cursor. With no kept
slot either, the whole chain is freed and the queue is marked empty in the
same read-modify-write. With unsent frames but no kept slot, the front, retry
end and send pointer all become the send pointer, and every block before it is
freed.

The write stage of the queue-state pipeline forwards its result to the
operations in both earlier stages on the same queue. Forwarding to the next
operation alone loses a block when two enqueues reach an empty queue two
cycles apart.

4. Batch start
==============

Each lane (``aud_agg_lane``) holds the request state machine and the
candidate take. Its submodules are the window and reader opens
(``aud_agg_open``), the station recheck and rate read (``aud_agg_fetch``),
the budget and airtime operations (``aud_agg_ops``), the frame walk
(``aud_agg_stream``) and the commit, record and close queue
(``aud_agg_close``).

A lane answers a request in the steps below. The figures are the cycles
measured in the unit test of ``aud_agg`` with the real latencies of ``aud_rcp``,
which gave 20 cycles to the first MPDU beat, and 33 when the first
candidate's open fails. The rate is read in the cycle of the take, and the
stream accepts beats during its two set-up cycles.

.. list-table:: Batch start budget
   :header-rows: 1
   :widths: 40 20 40

   * - Step
     - Cycles
     - Notes
   * - Candidate take
     - 1
     - Presented candidates are flops in ``aud_atf``
   * - Window open, reader open and rate read, in parallel
     - 6
     - Test-and-set in ``aud_bat``, snapshot in ``aud_buf``
   * - Byte budgets
     - 7
     - ``OP_BUDGET`` for the first MPDU and for the rest
   * - Head block read
     - 5
     - Overlaps the budgets
   * - Limit checks and header
     - 4
     - Three-stage check pipeline, then the output FIFO

A failed open is dropped in the cycle after its reply, without waiting for the
other reads, and the next presented candidate is taken in that same cycle. A
candidate dropped after a successful open (failed recheck, expired head or
empty queue) costs a full start, because its zero commit and empty record go
out before the next open.

5. Scheduler
============

5.1 Rings
---------

Each of the twelve rings (``aud_atf_ring``) holds a current and a next list
of servable stations, doubly linked in its own entry, next and previous RAMs,
with head, tail and count registers. The lists swap only when the current
list is empty, the next list is not, and no station of the ring is taken.
Each ring caches its three leading station numbers and the records of its two
presented candidates, so a station linked into an empty current list is
presented in the next cycle. It also keeps the record of the next list's head
and the number of its successor, so the head is presented in the cycle after
a swap.
The round number is 20 bits wide. One station per 128 cycles is re-evaluated
in the background and its credit round, when older, is brought to two rounds
behind the current one, so an old credit round is never taken for a current
one. Every station enters its first placement with a credit, because a
ring's round starts at 2.

5.2 Ring-update pipeline
------------------------

Pending stations are kept as a flag vector (``aud_atf_pend``) with a
round-robin scan. Jobs issue on even cycles, from the scan or from three
classes: a refill of a ring's leading stations, a close and a correction.
Pending stations get at least every second slot, so one station is popped
at least every 4 cycles and the settle bound is 4 x ``NUM_STA`` + 24 cycles.
Among the other slots refills go first, then closes, then corrections. A
close or correction that could issue and was passed over in two slots of
the three classes goes ahead of the others in the next, a correction
before a close. A correction at the head of its queue that can issue is
therefore issued within six slots (12 cycles), and a close within eight
(16 cycles). Slots in which it cannot issue are not counted, and no job
issues while the TIM queue or the expired-head queue of the scheduler has
fewer than three free entries of its eight (section 5.3).

The stages of a job are listed below.

.. list-table:: Ring-update pipeline
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - 0
     - Read the station copy and the queue mirror of its eight TIDs
   * - 2
     - Read the entry, next and previous words of every ring
   * - 3
     - Lead-time tests of TWT and head frames, credit products
   * - 4
     - TWT period test, deficit sums, credit round compared with R, R + 1
       and R + 2
   * - 5
     - Each ring decides and writes, on an odd cycle

Takes, removals of failed candidates and swaps change a ring only on even
cycles, so each ring RAM has one writer per cycle. A read misses the writes
made while its job is in stages 2 to 4. Those are caught by address compare,
registered for stages 2 and 3 and combinational at stage 4 for removals and
late takes only, where the sums are formed for both the stored and the
forwarded word. Two jobs of the same station never overlap. A take records the
station by number, with the TID and entry of its candidate, and is applied on
the next even cycle. Stage 5 sees only the recorded take, which counts as taken
until it is applied, so the take ports of ``aud_atf`` reach only the take
record and the withdrawal on the other radios before a flop. A take can
therefore meet its own station in stage 5, which then unlinks the station or
refreshes its candidate in the same cycle. A station unlinked that way is out
of every list, and its take is applied as a late take, which writes the
recorded entry in the taken state and leaves the lists alone. A refreshed
station is removed from the front as usual, with the recorded TID. On its own
ring a close adds its delta and places the station in the same job, and the
other rings evaluate the station as for any event. The placement sums are
formed from the deficit plus the delta, and a sum below the negative bound
selects the sums of the bound. A close is held while a take is pending on its
ring. When it leaves the ring's last taken station out of an empty current
list, the lists swap in the same step, and with no other job waiting the next
list's head is presented within 12 cycles of the close handshake (8 measured in
the unit test ``close_releases_swap``).

The TWT sweep (``aud_atf_cfg``) visits one station per cycle, so a pass takes
max(``NUM_STA``, 8) cycles plus one per commit. A start k intervals behind
catches up in about log2(k) + 1 visits, at most 32.

5.3 Close latency
-----------------

A close travels from the lane's close queue (four entries) through the
builder's close register and the scheduler's close queue (two entries) to
one job, whose stage 5 takes the station out of the taken state and places
it again. The lane queues the close of a batch with MPDUs when the airtime
result returns. It queues the zero close of an empty batch, a skipped queue
or a dropped candidate at once, and never later than the last beat of the
request's answer. The bound below counts from the batch's last MPDU beat, or
for a zero close from the last beat of the answer, to stage 5 of the close
job. It was derived by reading the RTL and has not been measured. Only the
part from the close handshake to the presented head has a measured figure
(``close_releases_swap``, section 5.2).

The waits are listed in the table below. A slot is an even cycle in which a
job can issue.

.. list-table:: Close waits
   :header-rows: 1
   :widths: 34 12 54

   * - Wait
     - Cycles
     - Set by
   * - Airtime result of a batch with MPDUs
     - 10
     - The stream reports its close one cycle after it queues the last beat,
       so no later than that beat. The airtime operation is granted within
       three cycles by the three-lane round robin of ``aud_rcp``, and its
       result follows ``RES_LATENCY`` (7) cycles later. The result queues
       the close in its own cycle.
   * - Lane queue to the scheduler's close queue
     - 3
     - Lane queue count, builder close register
   * - First close at the head of the scheduler's queue
     - 27
     - Eight slots (scan, refill, scan, refill, scan, correction, scan,
       close), plus one held slot for each take on its ring
   * - Each further close, up to 11 ahead of this one and then this one
     - 28 each
     - As above, with the head reloaded in the cycle after each issue
   * - Refresh scans of closing stations
     - 6
     - One station is re-evaluated every 128 cycles, at most three times in
       the wait, and each such scan can take the slot before a close of its
       station
   * - Job stages 0 to 5
     - 5
     - Ring-update pipeline
   * - Total, batch with MPDUs
     - 359
     - 10 + 3 + 27 + 11 x 28 + 6 + 5
   * - Total, zero close
     - 349
     - Without the airtime result

At most eleven closes are ahead. Up to three are in the builder register and
the scheduler queue, and up to two are in the lane's own queue, because a
lane takes a candidate only while its queue holds at most one close and the
previous batch's airtime close can follow the take. The builder's round
robin then grants each other lane at most once before each of the lane's
three grants. A take holds the closes of its ring for one slot, until it is
applied on the next even cycle. While a close waits at the head its lane
takes at most six times, because four more closes fill the room behind it,
the lane takes only with at most one close in its own queue, and at most two
of its takes can still be without a queued close. The radios' MPDU and
completion ports and the egress port take no part in the bound.

The bound holds under the three conditions below, which the scheduler does
not enforce.

* No job waits for room in the side queues. The TIM queue drains one radio
  per cycle and the expired-head queue one TID per cycle, and each job adds
  at most one record to each. When every job leaves an expired-head record of
  eight TIDs, jobs issue once per 8 cycles and the twelve closes with their
  96 jobs take up to 1,054 cycles in all. No records are made while every
  AC's ``LIFETIME`` is 0 and no station is asleep.
* No job of the closing station issues in the slot before the close could
  issue. The close is passed over in that slot and the slot is not counted,
  so each such job adds one slot. Jobs of a station follow its own events
  (queue and busy events, completions, commits, TWT period edges), the
  refresh scan counted above, and refills and closes on other rings where it
  is linked. A station enabled on one radio and backlogged on one AC is
  linked on its own ring only.
* No take is left waiting for a refill. A take is applied only while its
  ring knows the station behind it. When a job unlinks that station in the
  odd cycle between the take and the next even cycle, the take and the
  closes of its ring wait for a refill of that ring, which goes behind the
  refills of the other eleven rings, and a further unlink can repeat the
  wait. This needs a front station to stop being servable while it is not
  taken, which does not happen while every station is enabled on one radio,
  no commit is made and every ``LIFETIME`` is 0.

Outside these conditions the close has no fixed bound.

6. Flow control and progress
============================

Egress backpressure stalls only the sources of completion records: the
admission of invalid descriptors and of data, which may be dropped, and the
completion walk. A stalled walk holds the busy flag of its queue, so lanes
skip that queue and keep serving others. Free blocks always return once
completions are taken, because releases never need a new block: the walk
compacts in place. A radio that stops accepting MPDU beats stalls only its own
lane.

Admission in ``aud_ing`` runs in four stages: validation and occupancy read
(stage 0), threshold (stage 1), decision (stage 2) and the output queues
(stage 3). A descriptor is taken when every output queue it can use has room
for it and for the descriptors in stages 0 to 3 that may still use that queue.
These counts are taken from registers. Validity is judged at the handshake with
the station commit or delete of that cycle applied, and a descriptor found
invalid there stays invalid. The queues that each kind of descriptor waits for
are listed in the table below.

=========================  ===============================  ========================
Descriptor at the ingress  Waits for                        Release entries at most
=========================  ===============================  ========================
Invalid                    release queue                    8
Valid data                 enqueue, counter, release queue  11
Valid lossless             enqueue, counter, a free block   13
=========================  ===============================  ========================

The enqueue and counter queues hold 8 entries and the release queue 13. The
last column limits the release entries taken and owed, the descriptor's own
included. Data owes a release entry until stage 3, where its drop is known. A
valid lossless descriptor owes one only while it is in stage 0, where a delete
or a ``NUM_STA`` write can still make it invalid. Held egress records therefore
stop a valid lossless descriptor only when two such descriptors made invalid
in stage 0 hold the last two entries.

The busy flag of a queue is always released. A batch with MPDUs releases it at
its completion, which the radio must return. A batch without MPDUs is completed
at once. A completion held for its record waits only for the close of the
batch that its radio's lane is building, which needs nothing from the radio
beyond taking the batch's MPDU beats. A completion with a matching tag and a
bad start SN is processed as a completion without bitmap. A delete waits for
busy like any other client, so it never runs beside a walk.
