Protocol Models
===============

The BlockAck and retry protocol of a station-TID, the queue state pipeline of
aud_buf and the ring-update pipeline of aud_atf are checked in Murphi with rumur
before their RTL is written. Each model is built at the smallest size at which
requests collide. ``make model`` builds the models into ``build/model/``,
compiles the generated C with ``cc -O2 -mcx16`` and fails unless each one
explores its whole state space with no error within the time limit. The target
runs outside CI.

The runner reads the environment variables below.

====================  ========================  ==================================
Variable              Default                   Use
====================  ========================  ==================================
``MODELS``            every model               models to build and check
``MODEL_BUILD``       ``build/model``           build folder
``MODEL_THREADS``     every hardware thread     checker threads
``MODEL_TIME_LIMIT``  300                       limit per model in seconds
====================  ========================  ==================================

1 BlockAck Protocol Model
-------------------------

1.1 Contents
~~~~~~~~~~~~

``model/ba_protocol.m`` is a message model of one station. Each station-TID
keeps its chain as an ordered list of descriptors (retries first, then frames
never sent), its SSN and next SN, the busy flag with its holder (lane, aging
sweep or flush) and the batch record (radio, batch tag, expired prefix count,
MPDUs taken). The following events are modelled:

- enqueue, refused while the station is deleting;
- aging, in chain order, one frame at a time;
- a radio request, answered by exactly one batch header;
- lane open by test-and-set of busy, refused while busy or deleting, and a
  failed recheck at open (sleep, TWT, mask) that releases busy;
- commit of a batch that skips the expired prefix, then takes retries and new
  frames within window room, with an empty batch completed locally;
- a completion with a bitmap at any start SN and any bit pattern, or with no
  bitmap, walked with compaction and the retry limit;
- a repeated completion and a completion with a wrong tag, which must be
  rejected and change nothing;
- BlockAckReq sending;
- the aging sweep (test-and-set, release of the expired prefix);
- station delete, flush of each TID after any batch in flight completes, and
  re-enable.

A host record, kept apart from the block's state, lists the frames never sent
in enqueue order. Every message that arrives in a state that does not expect
it (a header with no request, a completion that fails the tag check while its
batch is in flight, a commit without an open) is an error.

1.2 Properties
~~~~~~~~~~~~~~

The properties checked in every state are listed below.

================================  ==================================================
Property                          Check
================================  ==================================================
Ownership                         every descriptor is free or appears exactly once
                                  in the chain of its own TID, outstanding exactly
                                  when inside the segment of the batch record
Data                              a new frame sent is the oldest frame never sent
                                  apart from expired ones, and the walk reads the
                                  descriptors and SNs the radio received
Order                             SNs in use lie in ``[SSN, next SN)`` in chain
                                  order, a batch is in SN order, retries go first
Window                            next SN is at most the window past SSN, SSN is
                                  the first retry and never moves backwards
BlockAckReq                       the SSN after a walk passes every SN given up,
                                  and a request never moves past a held frame
Tags                              no repeated or wrong-tag completion is accepted
Progress                          every busy flag and open request has an enabled
                                  step that releases it
================================  ==================================================

1.3 Size
~~~~~~~~

The model size is given in the following table.

========================  =======
Parameter                 Value
========================  =======
Stations                  1
TIDs                      2
Radios                    2
Descriptors (shared)      2
SN space                  4
Window                    2
Retry limit               2
Tag space                 2
Batches held per radio    1
========================  =======

1.4 What It Leaves Out
~~~~~~~~~~~~~~~~~~~~~~

- Reset. A reset returns every table to the start state and the radios abandon
  their batches, so it is an edge back to the start state and adds no state.
  It was left out because it makes any progress property hold trivially.
- Byte, MPDU and TXOP limits, which are covered by the nondeterministic batch
  length, and the management class, which never expires.
- A drain-to-idle progress property. With it, the liveness pass had not
  finished after five minutes (3,140,919 states explored in 161 s, no error),
  so the model checks the enabled-release invariant of 1.2 instead.
- Three descriptors and two batches held per radio. A run at that size had
  explored 2.6 million states with no error when it was stopped at five
  minutes.

2 Queue State Pipeline Model
----------------------------

2.1 Contents
~~~~~~~~~~~~

``model/qstate_pipe.m`` is a cycle model. One rule is one clock and takes at
most one new operation (enqueue, open, commit or relink) into the pipeline. The
tables are the queue state (front, retry end, send pointer, tail, empty), the
link RAM, the slot banks (sequence and retry count of each slot), the free
block set and the occupancy count of aud_ing. Positions are block and slot,
with slot equal to the block size meaning the end of the block.

The pipeline has three stages, listed below.

=======  ==================================================================
Stage    Action
=======  ==================================================================
S0       queue state RAM address
S1       RAM output register, read-first against the write in S2
S2       modify and write: queue state, link, slot, free list, events
=======  ==================================================================

The write stage forwards its result to both operations behind it on the same
queue. Admission accepts an enqueue while the free block count exceeds the
enqueues in the pipeline, which is the only stall. The lane build and the
completion walk are single steps between clocks, because no pipeline
operation touches the slots they read or write. The walk compacts survivors
and unsent retries at a write cursor that starts at slot 0 of the front block
and trails the read position, and the relink applies the rules of 5.

The scheduler side holds the backlog flag and ring membership per queue, an
event register from S2 and a two-stage ring update pipeline (read, write). A
backlog event writes the flag and starts a join in the same cycle, the walker
posts a leave for a member with no backlog, and a leave rechecks the flag in
its write cycle.

2.2 Properties
~~~~~~~~~~~~~~

The properties checked in every state are listed below. The slot and gap
checks skip a queue whose walk has run and whose relink has not yet written.

================================  ==================================================
Property                          Check
================================  ==================================================
Block ownership                   every block is free or in exactly one chain, and
                                  a free block has no link and no live slot
Slot ownership                    a slot holds a frame exactly when it is queued
                                  or outstanding, dead and unused tail slots hold
                                  none, occupancy equals live frames plus enqueues
                                  in the pipeline
Data                              unsent frames are the next ones enqueued, in
                                  order, and the lane sends them in that order
Order                             live frames along the chain are in enqueue order
Gap bound                         at most 2 x (slots per block - 1) dead slots, in
                                  at most two blocks
Ring                              a non-empty queue is a ring member or has its
                                  join in flight
Progress                          from every state the pipelines can drain, the
                                  queue empty and the station leave its ring
================================  ==================================================

2.3 Size
~~~~~~~~

The model size is given in the following table.

========================  =======
Parameter                 Value
========================  =======
Queues                    1
Blocks                    4
Slots per block           2
Admission limit           4
Retry limit               2
Enqueue sequence space    8
========================  =======

2.4 What It Leaves Out
~~~~~~~~~~~~~~~~~~~~~~

- A second queue. At two queues with an admission limit of 3 the run had
  explored 2.9 million states with no error when it was stopped at five
  minutes, so sharing of the free list between queues is not covered.
- The free-block FIFO order and the fresh-block counter. The lowest free block
  is handed out.
- Slot bank arbitration and the write buffer, and the cycles of the lane build
  and of the walk.
- Freeing a run of blocks over several cycles. The model frees the run in the
  relink's write cycle.
- Deficits, closes, takes and candidate withdrawal on the scheduler side,
  which hold no state of the queue pipeline. The ring-update model holds them.

3 Ring-Update Pipeline Model
----------------------------

3.1 Contents
~~~~~~~~~~~~

``model/ring_update.m`` is an event model of the ring-update pipeline of
aud_atf on one ring. The pipeline rule is one issue slot of the pipeline. Every
other rule is one event, and any number of events can fire between two issue
slots, so each event is tried at every point between the read and the write of
a job. The tables are the station inputs, the ring entry of each station
(place, deficit and credit round), the ring registers (current list, counts),
the two lists, held in order, and the pending flags. A place is out, list 0,
list 1 or taken, and the ring register names the current list.

A job is either the evaluation of a pending station or the close of a taken
station. In each issue slot the write stage places the station it holds, the
read stage moves up, and the read stage takes a new job or stays empty. The
pending flags are popped in any order and a waiting close can issue in any
slot, which covers the round-robin scan, the issue order with its skip guard
and the close FIFO of the RTL. No job is issued for the station of the job
ahead of it, as two jobs of one station never overlap in the RTL.

The events are listed below.

=============  ===============================================================
Event          Effect
=============  ===============================================================
queue event    backlog, busy, head or withheld change of the station's AC
               queue, and a head change that leaves it as servable as before
allow change   station commit, TWT period start or end, or radio mask change
refresh        an evaluation with no change of input, which stands for the
               background refresh, a front refill, and a close or correction
               of the station on another ring
take           a lane takes slot 0 or 1 of the current list, the station leaves
               the list and is taken
withdraw       a presented candidate fails its lead-time test, or another
               radio takes its station-TID, and it leaves the list with its
               deficit and credit round
swap           the current list is empty, the next is not and no station is
               taken, so the lists swap and the round advances
pipeline       one issue slot, with a pending station, a close with charge 0
               or 1, or no new job
=============  ===============================================================

Every event except take sets the station's pending flag, and the pop clears
it. The read stage samples the station's backlog and servability. The write
stage places the station by its entry as it stands in the write cycle, as
follows:

- a close applies its charge to the deficit and clears the taken state, and
  the station is then placed as one that is out;
- any other job leaves a taken station alone;
- a servable station that is out is linked, and a linked station that is no
  longer servable is unlinked;
- a station evaluated without backlog loses a positive deficit, which is set
  to zero, and keeps a negative one.

A station is linked by its credit round as follows:

- credited for an earlier round, it is first credited for the current round;
- credited for the current round, it goes to the current list while its
  deficit is positive, and otherwise is credited for the next round and goes to
  the next list;
- credited for the next round, it goes to the next list without credit.

The write stage also swaps the lists at once after a close that leaves no
station taken with the current list empty and the next list not, and after a
link into the next list while both lists were empty.

3.2 Properties
~~~~~~~~~~~~~~

The properties checked in every state are listed below.

================================  ==================================================
Property                          Check
================================  ==================================================
One list                          a station appears at most once in the two lists
                                  of the ring, in the list its place names
Counts                            each count register equals the length of its list
Taken                             no taken station is in a list, and the write stage
                                  changes the place of a taken station only by its
                                  own close
Round                             a station in the current list is credited for the
                                  current round, one in the next list for the next
Deficit                           the stored deficit equals a ledger that applies
                                  each credit, charge, correction and reset at its
                                  own event
Credit                            a station is credited at most once per round
Swap                              no swap while a station is taken or the current
                                  list holds one
Jobs apart                        the read and write stages never hold one station
Settled                           with the pipeline empty and no pending flag, every
                                  station that is not taken is linked exactly when
                                  servable
Progress                          from every state the pipeline can drain and every
                                  station settle, with no station taken
================================  ==================================================

The checker also reports a deadlock, a state with no enabled rule.

3.3 Size
~~~~~~~~

The model size is given in the following table.

========================  =======
Parameter                 Value
========================  =======
Stations                  2
Rings                     1
TIDs per AC               2
Quantum                   1
Deficit                   -1 to 1
Charge at close           0 or 1
Pipeline stages           2
========================  =======

The two TIDs of the AC are folded into one queue state per station (empty,
ready, held). The ring sees only whether some TID is backlogged and whether one
of them is ready, and the events change these freely, so a second TID adds no
behaviour.

The constants of the model select the variants below. The values given are
those of ``make model``.

==================  =======  ==========================================================
Constant            Value    Effect
==================  =======  ==========================================================
``FORWARD_LEVEL``   2        writes forwarded into the write stage (rule 16)
``JOBS_APART``      true     no job for the station of the job ahead
``PLACE_BY_ROUND``  true     placement by credit round (rule 19)
``LEAD_TIME_FAIL``  true     any presented candidate can be withdrawn, otherwise only
                             one taken on another ring
``CORRECTION``      false    completion corrections as jobs of their own
``OWED_MAX``        2        corrections of one station and ring waiting at once
``RING_COUNT``      1        rings of one AC on different radios
==================  =======  ==========================================================

3.4 What It Leaves Out
~~~~~~~~~~~~~~~~~~~~~~

- A second ring. A close or a correction of the station on another ring acts
  on this ring as an evaluation, which the refresh event gives, and a take on
  another radio acts here only through the withdrawal, which the model allows
  for any presented candidate. With two rings and withdrawal by a peer take
  only, the run had explored 14,180,000 states with no error, and held
  3,133,968 more in its queue, when it was stopped after 1,500 s (section 4).
- The completion correction. It changes only the deficit of the station on
  its ring and never its list. With ``CORRECTION`` true a take owes one
  correction of plus or minus 1, issued at any time after the take, and up
  to ``OWED_MAX`` (2) corrections of a station and ring can wait at once, as
  the walk's correction queue allows. With one correction owed at most, the
  full run passed in 979 s (section 4), which is over the limit of ``make
  model``. The run with two owed has not been made.
- Staging of the presented candidates and their per-cycle check, the records
  of the front and of the next list's head, and the dead flag of a failed
  candidate. The first two stations of the current list are presented at
  once, a lane may take a presented station that is no longer servable, as
  after a failed open, and a withdrawal leaves the list in one step. The RTL
  writes a removed station's entry back from its front record, so the
  agreement of that record with the entry RAM is left to the unit tests.
- Writes to one entry in the same cycle. Events are serialised, and rule 17
  states how the RTL must merge them. A pop and an event of the same station in
  one cycle fall under the same rule.
- Round number width. Credit rounds are held relative to the ring round (older,
  current, next), which stands for a round number that never aliases.
- TIM bits and the stall on the TIM path.

4 Results
---------

The results below were produced by ``make model`` on an 8-thread machine. The
times of the second table were measured while other jobs loaded the machine.

============  ======  ==========  ============  ========
Model         Result  States      Rules fired   Time
============  ======  ==========  ============  ========
ba_protocol   pass    3,141,346   31,369,874    72 s
qstate_pipe   pass    1,507,248   3,045,320     87 s
============  ======  ==========  ============  ========

The run below checked the ring-update model with the close in its own job.
It used two checker threads (``MODEL_THREADS=2``) and a limit of 900 s on a
machine loaded with other jobs. With two threads the BlockAck model needs
more than the default limit.

============  ======  ==========  ============  ========
Model         Result  States      Rules fired   Time
============  ======  ==========  ============  ========
ba_protocol   pass    3,141,346   31,369,874    559 s
qstate_pipe   pass    1,507,248   3,045,320     125 s
ring_update   pass    558,904     6,356,622     111 s
============  ======  ==========  ============  ========

The variants of the ring-update model in the following table were run with
the same build, two threads and the constants named. The runs with
corrections and with two rings exceed the limit of ``make model`` and were
started by hand, the second with a limit of 1,500 s.

==========================================  ====================================  ========
Constants changed                           Result                                Time
==========================================  ====================================  ========
``FORWARD_LEVEL`` 0, ``JOBS_APART`` false   one-list property fails, 1,370        under 1 s
                                            states
``FORWARD_LEVEL`` 1, ``JOBS_APART`` false   taken property fails, 2,647 states    under 1 s
``FORWARD_LEVEL`` 0                         taken property fails, 3,134 states    under 1 s
``PLACE_BY_ROUND`` false                    credit property fails, 48,808 states  3 s
``CORRECTION`` true                         pass, 8,224,648 states,               979 s
                                            100,713,028 rules fired
``RING_COUNT`` 2, ``LEAD_TIME_FAIL`` false  stopped, 14,180,000 states, no error  1,500 s
==========================================  ====================================  ========

5 Rules for the Specification
-----------------------------

The rules below were decided while writing the models, and each model checks
them.

5.1 Completion and Tags
~~~~~~~~~~~~~~~~~~~~~~~

1. The batch tag of a radio advances only on batches that carry at least one
   MPDU. An empty batch header carries the current tag and does not advance it.
2. The model returns completions on a radio in batch order, and a radio may
   repeat only its most recent completion, before it returns the next one. The
   block itself accepts completions of different station-TIDs in any order,
   because each station-TID has one batch in flight and the tag check then
   needs only rule 3.
3. The tag is wider than log2(H + 1) bits, where H is the number of batches a
   radio may hold without a completion. Under rules 1 and 2 every repeated or
   wrong-tag completion is then rejected.
4. A completion whose tag matches the batch in flight but whose start SN lies
   after the last SN of the batch plus one (half-space rule) is walked as a
   completion with no bitmap. Every MPDU of the batch fails and busy clears.
   Discarding it instead would leave busy set for good, because the radio
   sends no other completion for that batch.
5. In the model a completion that arrives while the station is deleting
   releases its whole segment, the expired prefix included, with status
   FLUSHED and keeps nothing, and raises no BlockAckReq. The block instead
   processes that completion normally and flushes the retries it keeps
   afterwards. Both return every descriptor exactly once, but the model does
   not explore the block's variant.

5.2 BlockAckReq
~~~~~~~~~~~~~~~

6. A BlockAckReq is pending per station-TID, set by any walk that gives up an
   SN (expired frame with an SN, or retry limit). The request carries the SSN
   read when it is sent, not when it was raised. That SSN never lies past a
   frame still held, and it passes every SN given up.
7. The aging sweep and the local completion of an empty batch release the
   expired prefix through the same walk as a completion, so a retry that
   expires moves the SSN and raises a BlockAckReq.

5.3 Queue State Pipeline
~~~~~~~~~~~~~~~~~~~~~~~~

8. With the RAM read in S0, its output registered in S1 and the write in S2,
   the write stage forwards its result to the operations in both S1 and S0 on
   the same queue, the newest match winning. Forwarding to the next operation
   alone is not enough (counterexample 6.2).
9. The write cursor of the walk starts at slot 0 of the front block, so no dead
   slots are left ahead of the front.
10. The relink uses the block of the last survivor written (L). If the walk
    wrote none, L does not exist.
11. If the relink finds no unsent frame (send pointer equal to the tail), it
    frees every block after L and sets the retry end, the send pointer and the
    tail to the cursor. With no survivor either, it frees the whole chain and
    marks the queue empty. Both happen in the read-modify-write that observes
    the condition, so an enqueue is ordered before it or after it.
12. If the relink finds unsent frames and no survivor, the front, retry end and
    send pointer all become the send pointer and every block before the
    send-pointer block is freed.
13. A position at the end of a block is stored as slot 0 of the next block
    whenever that block exists. Commit normalises the send pointer it writes,
    and an enqueue that links a new tail block moves a send pointer that
    equals the old tail into the new block. Otherwise a full block holding
    only the send pointer stays pinned, and with the cursor block the gap
    reaches seven slots.
14. Only blocks strictly between L and the send-pointer block are freed by a
    relink with unsent frames, and one link write joins L to the send-pointer
    block. The tail block and the send-pointer block are never freed except
    under rule 11.

5.4 Scheduler Ring
~~~~~~~~~~~~~~~~~~

15. The backlog flag is written in the cycle the event arrives, and the join
    reads ring membership no earlier than the next cycle. A leave rechecks the
    flag in its write cycle. With this order no join is lost, and the join
    needs no bypass from the leave. The model shows that a join that tests
    membership in its read stage is enough.

5.5 Ring-Update Pipeline
~~~~~~~~~~~~~~~~~~~~~~~~

16. The write stage places a station by its entry as it stands in the write
    cycle. Every write to that entry since the read must be forwarded into it:
    the write stage's own write for the job ahead, a take and a withdrawal.
    Without forwarding, a station evaluated twice in a row is left in a list
    with its place marked out (counterexample 6.4). Forwarding only the stage's
    own write is not enough (counterexample 6.5). Keeping two jobs of one
    station apart removes 6.4 but not the take of 6.5, which then falls
    between the read and the write of one job. The constant ``FORWARD_LEVEL``
    selects the three cases.
17. Writes to one entry in the same cycle must act as if the take or the
    withdrawal came first and the write stage after it. A pop and an event of
    the same station in one cycle leave the pending flag set, so the event is
    evaluated again.
18. The place is stored as an absolute list (0 or 1) and the ring register names
    the current list. A swap then changes no entry, and a place read before a
    swap still names the list that holds the station.
19. A station whose backlog is gone loses a positive deficit but keeps a
    negative one and its credit round. Placement by credit round alone then
    gives at most one credit per round (counterexample 6.6). The constant
    ``PLACE_BY_ROUND`` selects placement by deficit alone.
20. A taken station is left alone by every job but its own close. The close
    is a job of its own, which applies the charge and places the station in
    the same write, so every link is made by the pipeline and the settled
    state needs no other path.
21. The lists swap only while no station of the ring is taken, because a
    closed station with credit left goes back to the current list. A close
    that frees the last taken station swaps in its own write when the current
    list is empty and the next is not.

6 Counterexamples and Directed Tests
------------------------------------

6.1 Repeated Completion After Empty Batches
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first version of the BlockAck model advanced the tag on empty batches as
well. The checker found that a repeated completion was accepted. Station s,
TID 0, radio 1, tag space 4: a batch with one MPDU (SN 0, tag 0) is sent,
three empty batches follow on radio 1 (tags 1 to 3), and the tag count wraps
to 0. The completion of the first batch returns with nothing acknowledged, SN
0 goes back as a retry, and the next batch sends it again with tag 0. A repeat
of the first completion then matched that batch. Rules 1 to 3 remove the case.

The directed test is as follows. Stimulus: on radio 1, station s, TID 0, send
one batch with one MPDU (tag T, SN n), then answer 2^w - 1 batch requests
with empty batches, where w is the tag width. Return the completion of tag T
with no bitmap, let the retry of SN n go out in a new batch, then send the
completion of tag T again. Expected outcome: the new batch carries tag T + 1,
the repeat is drained as a protocol error with the error status set, the
queue state, window and busy are unchanged, and the later genuine completion
is processed normally.

6.2 Stale Queue State Two Operations Behind
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With forwarding to the next operation only (``FORWARD_TWO`` false), the
pipeline model fails block ownership after 83 states. An enqueue into an empty
queue is followed, after one idle cycle, by a second enqueue to the same
queue. The second one reads the queue state RAM in the cycle the first writes
it, sees the queue empty, and starts a second chain in a new block. The first
block is left in no chain and the first descriptor is lost.

The directed test is as follows. Stimulus: with station-TID q empty, send
enqueues to q in cycles n and n + 2 with no other queue state operation in
cycle n + 1, then repeat with an operation on another queue in cycle n + 1.
Expected outcome: both descriptors sit in slots 0 and 1 of one block, the
free block count falls by one, and a batch sends both in enqueue order.

6.3 Cases Settled While Writing the Models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases below were found by working the plan through the model before it
ran, and the rules of 5.3 were written in to avoid them. Each needs a
directed test. With four-slot blocks, every expected gap is at most six dead
slots in at most two blocks.

- Send pointer at the end of a full block (rule 13). Stimulus: fill blocks A
  and B of station-TID q and put one frame in block C, send one batch taking
  the eight frames of A and B, and fail one MPDU from A. Expected outcome: B
  is freed, A links to C, the retry sits in A slot 0 and the next batch sends
  it and then C slot 0, with three dead slots in A only.
- Retries only after a walk (rule 11). Stimulus: fill blocks A and B (eight
  frames), send one batch taking all eight and fail one MPDU from A. Expected
  outcome: B is freed, the retry sits in A slot 0 and the next enqueue is
  written to A slot 1.
- Dead slots ahead of the front (rules 9 and 12). Stimulus: acknowledge every
  MPDU of a batch so the front moves to send pointer slot 2, then send the next
  batch of five new frames and fail all five. Expected outcome: the retries
  are rewritten from slot 0 of the front block and no block holds dead slots
  ahead of the first retry.
- Relink racing an enqueue (rule 11). Stimulus: issue an enqueue to q in the
  same cycle as, and in the cycle after, the relink that finds q with no
  unsent frame. Expected outcome: the enqueue ordered first keeps the chain
  and its frame is sent next, and the enqueue ordered after the empty reset
  starts a new chain. No block is freed twice.
- Invalid start SN (rule 4). Stimulus: for a batch with SNs 10 to 13 on radio
  2, return a completion with the matching tag and start SN 20. Expected
  outcome: all four MPDUs fail with retry count 1, busy clears, and the next
  batch sends them again from SN 10.

6.4 Station Evaluated Twice Without Forwarding
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``FORWARD_LEVEL`` 0 and ``JOBS_APART`` false the ring-update model fails
the one-list property after 1,370 states. Station 1 becomes ready and allowed and is read as out. Its queue
then empties, so it is pending again, and it is read a second time before the
first write lands. The first write links it into the current list with a credit.
The second write, which is not servable and still holds the place out, writes
the entry back as out. Station 1 stays in the current list with its place out.

The directed test is as follows. Stimulus: with station s out of ring (r, a),
make s servable and, one cycle after it enters the pipeline, empty its last
backlogged TID of AC a. Expected outcome: s is linked and then unlinked, the
current list ends empty with count 0, and a request on the ring answers
NO_STATION.

6.5 Take Between the Read and the Write
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``FORWARD_LEVEL`` 1 and ``JOBS_APART`` false the model fails the taken
property after 2,647 states. Station 1 is read twice as in 6.4, and the
second read is refreshed by the first write, so it holds the place current list.
A lane then takes station 1, which leaves the list. The second write, not
servable, unlinks station 1 from a list that no longer holds it. In the RTL this
unlink uses the stale neighbour links and cuts the list. With ``FORWARD_LEVEL``
0 and ``JOBS_APART`` true the same failure comes after 3,134 states, from a
take between the read and the write of the second of two jobs that follow
each other without overlap.

The directed test is as follows. Stimulus: station s alone in the current list
of ring (r, a), two events for s in consecutive cycles that make it unservable,
and a take of s in the cycle between the first write and the second. Expected
outcome: s is taken and stays out of both lists, the counts are 0, and after
its close s is placed again exactly once.

6.6 Second Credit After the Backlog Returns
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``PLACE_BY_ROUND`` false (placement by deficit alone) the model fails the
credit property after 48,808 states. Station 1 with deficit 0 is credited for
the next round and linked into the next list. Its backlog goes, so it is
unlinked and loses its positive deficit. The backlog returns before the lists swap, and
the station, again at deficit 0, is credited a second time for the same round.

The directed test is as follows. Stimulus: a station s with deficit at most 0
placed in the next list of ring (r, a) while another station holds the current
list. Empty and refill the AC queue of s before the lists swap. Expected
outcome: s returns to the next list without credit, and its deficit when the
round starts is 0, not one weight times quantum.
