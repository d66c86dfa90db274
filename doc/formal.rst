=============
Formal Proofs
=============

1. Proof Jobs
=============

Each job in ``formal/`` proves properties of one unit with SymbiYosys. A small
check module instantiates the unit, constrains its inputs to what the rest of
the block sends, and states each property as an immediate assertion. The check
module reads state inside the unit by hierarchical name, for example the
storage array of a RAM. The sources are read with ``read_slang`` and the
defines ``FORMAL``, ``AUD_N_STA=4`` and ``AUD_N_BLOCK=16``. ``read_slang`` also
defines ``SYNTHESIS``, which hides the concurrent assertions of the units,
because Yosys does not take SVA implications. Each property proved here is also a concurrent
assertion in the unit's assertion section, so it is checked in every
simulation at full size.

Every job except ``atf`` proves its properties by k-induction from reset. The
``atf`` job checks the scheduler's own single-expression assertions by bounded
model checking. The jobs are listed in the following table.

===========  ================  ====================  =====  ===========
Job          Unit              Engine                Depth  Proof
===========  ================  ====================  =====  ===========
buf_free     ``aud_buf_free``  smtbmc with bitwuzla  4      k-induction
bat_win      ``aud_bat_win``   smtbmc with bitwuzla  5      k-induction
bat_del      ``aud_bat_del``   smtbmc with bitwuzla  24     k-induction
ing_occ      ``aud_ing_occ``   smtbmc with bitwuzla  4      k-induction
atf          ``aud_atf``       smtbmc with yices     14     bounded
===========  ================  ====================  =====  ===========

The base case of a job covers only the first cycles after reset, which lie
inside the reset sweep of ``aud_bat_win`` and ``aud_ing_occ``. The proof is
still complete, because the induction step starts from any state that meets
every assertion for the job's depth. Each k-induction job was seen to fail when
a fault was planted in a copy of its unit or its bound was tightened (section
4).

2. Properties
=============

2.1 Free-Block List
-------------------

The check module of ``buf_free`` keeps an owner bit per block. A block is owned
from its allocation until its release, and the environment releases only owned
blocks and allocates only when ``o_alloc_valid`` is high. The properties are
listed below.

=========================  =================================================  ===================
Property                   Check                                              Unit assertion
=========================  =================================================  ===================
No double allocation       an allocated block is not owned                    ``a_alloc_free``
Free count                 ``o_free_blocks`` plus the owned blocks equals     ``a_block_total``
                           ``N_BLOCK``
One copy per block         every block not owned is held exactly once, in     ``a_list_total``
                           the fresh range, the cache, the recycled FIFO or
                           the refill path, and an owned block nowhere
Offer bound                while blocks are free, ``o_alloc_valid`` is low    ``a_free_offered``
                           for at most two cycles in a row
=========================  =================================================  ===================

The one-copy check counts the entries of the cache between its head and tail
and the entries of the recycled RAM between its read and write pointers. The
unit's own assertion ``a_list_total`` checks only the counts, and together with
``a_alloc_free`` and ``a_double_free`` covers the same rule in simulation.

2.2 Busy Test-and-Set
---------------------

The check module of ``bat_win`` follows one queue, chosen freely by the solver
and held for the whole trace. Its inputs are left free, so every context, the
flush take, the records, the completion lookups and the walk ends may address
any queue in any cycle. The properties are listed below.

=========================  =================================================  ======================
Property                   Check                                              Unit assertion
=========================  =================================================  ======================
One holder                 a busy set event for the queue comes only while    ``a_busy_one_holder``
                           the queue is not held (held from a set event to
                           the next clear event)
Open sets busy             a successful open or take response comes with a    ``a_open_sets_busy``
                           busy set event
End clears busy            a walk end granted for the queue gives a busy      ``a_end_clears_busy``
                           clear event for it three cycles later
Stored flag                after the reset sweep, the busy bit in the state
                           RAM equals the held state
=========================  =================================================  ======================

The stored-flag check is the induction invariant and has no simulation
counterpart. One holder over all contexts is the rule that no station-TID has
two batches in flight.

2.3 Station Delete
------------------

The check module of ``bat_del`` answers each take three cycles after its grant,
as ``aud_bat_win`` does, and lets a take fail only once per TID. Every other
answer of the environment comes within a fixed wait, given in the following
table.

======================  ==================  ========
Wait                    State               Cycles
======================  ==================  ========
drained                 ``D_DRAIN``         2
take grant              ``D_TAKE``          1
busy clear              ``D_WAIT_CLEAR``    2
flush take              ``D_FLUSH``         1
flush end               ``D_WALK``          2
======================  ==================  ========

With these waits the properties below hold.

=========================  =================================================  ======================
Property                   Check                                              Unit assertion
=========================  =================================================  ======================
TID bound                  each TID is flushed within 18 cycles of the end    ``a_retake_succeeds``
                           of the previous TID (or of the drain), which is
                           2 x (grant + 1 + 3) + (clear + 1) + (flush + 1)
                           + (walk + 1)
Drain bound                the drain state lasts at most 3 cycles
Deleting flag              the station's deleting flag is set from the        ``a_deleting_held``
                           delete until its done pulse
=========================  =================================================  ======================

A whole delete therefore ends within 3 + 8 x 18 = 147 cycles with these waits.
In simulation the waits depend on the test, so the unit checks instead the
assumption that makes the bound hold, namely that the take after a busy clear
succeeds (``a_retake_succeeds``). The bound is tight: the proof fails with a
TID bound of 17.

2.4 Occupancy RAM
-----------------

The check module of ``ing_occ`` writes every read back three cycles later with
a free count, as ``aud_ing`` does, and follows one queue. The properties are
listed below.

=========================  =================================================  ===================
Property                   Check                                              Unit assertion
=========================  =================================================  ===================
Newest count               the count read for the queue equals the last       ``a_read_newest``
                           count written, including a write in the same
                           cycle as the result
Sweep bound                the reset sweep ends after ``N_QUEUE`` cycles
Stored count               after the sweep has passed the queue, the RAM
                           holds its last count
=========================  =================================================  ===================

The occupancy arithmetic of ``aud_ing`` (the count written back) lies outside
this unit and is not proved.

2.5 Scheduler Rings
-------------------

The ``atf`` job reads ``aud_atf`` with ``--no-synthesis-define``, so the
single-expression assertions of the scheduler are kept: one list per station
and ring, list counts, the deficit bound, takes of presented candidates only,
closes of taken stations only, the front of the current list, the pending FIFO
and the queues of the unit, with the range and flow checks of ``aud_fifo``,
``aud_ram_1r1w`` and ``aud_atf_twt``. The checks of unknown values, which
Yosys cannot read, sit under ``ifndef FORMAL`` and run in simulation only.

The inputs of the check module follow the rules below:

- no event and no station commit during the init sweep;
- the AC parameters and the station count hold their values;
- station commits come at least two cycles apart, as APB writes do;
- a delete comes with a disabling commit of the same station;
- a lane takes only a presented candidate;
- a close names a station taken on that radio and AC and not yet closed.

The bound of 14 cycles covers the 4-cycle init sweep and 10 cycles of events.
A deeper bound did not fit the time of the target. Note that this bound is too
short for a candidate to be presented: a cover run found no presented
candidate within 11 cycles, and the solver had not decided cycle 12 after 7
minutes. The job therefore checks the init sweep, the commit path and the first
passes of the ring-update pipeline, and the take, close and front assertions
are checked only in simulation.

The commit spacing is needed. With a station commit in every cycle the job
fails ``a_cmd_room`` at step 14, when the 8-entry commit queue of
``aud_atf_cfg`` overflows, and the specification states no minimum spacing.

3. Running
==========

``make formal`` runs ``formal/run``. It starts every ``*.sby`` job in
``formal/``, four at a time (``FORMAL_JOBS``), each limited to 3,000 s
(``FORMAL_TIME_LIMIT``). A job that does not end in PASS (a failed, unknown or
timed-out proof) fails the target. Each job leaves its log and any trace in
``build/formal/<job>/``.

The results of the run of ``.ci/run`` on the release RTL, on a shared 8-core
machine with the other targets running beside it, are given below.

===========  ======  =======
Job          Result  Time
===========  ======  =======
atf          pass    1,089 s
bat_del      pass    5 s
bat_win      pass    7 s
buf_free     pass    41 s
ing_occ      pass    0 s
===========  ======  =======

The whole target took 1,090 s, set by the ``atf`` job. An earlier run on
the same machine under a lighter load took 620 s for the ``atf`` job.

4. Planted Faults
=================

Each fault below was placed in a copy of the unit or of the check module, and
the proof failed as listed.

===========  ==========================================================  ====================
Job          Fault                                                       Failing property
===========  ==========================================================  ====================
buf_free     a release goes to the cache while a refill lands            one copy per block
bat_win      forwarding from the write one cycle ahead removed           end clears busy
bat_win      test-and-set ignores the busy bit                           one holder
ing_occ      forwarding of the same-cycle write removed                  newest count
bat_del      TID bound lowered from 18 to 17 cycles                      TID bound
===========  ==========================================================  ====================

5. Not Covered
==============

The following are not proved:

- the rings of ``aud_atf`` beyond 14 cycles, which includes every take and
  close, and the queue state of ``aud_buf_qstate``;
- the progress of a station delete with the real walk and completion times,
  which lie outside the unit;
- full sizes. The proofs run at 4 stations and 16 blocks, and the RAMs are the
  flop models of ``aud_ram_1r1w``.

6. Aoudad-RX Proofs
===================

The receive engine's proof jobs follow the same pattern, with the define
``FORMAL``, the reduced sizes of each job and their check modules in
``formal/rx_*_check.sv``. Each property is written twice in its check
module, once as an immediate assertion for the solver and once as a
concurrent assertion, and the concurrent form runs in the simulator under
random legal traffic (section 6.6). The jobs are listed in the following
table.

===============  ================================================  ====================  =====  ===========
Job              Units                                             Engine                Depth  Proof
===============  ================================================  ====================  =====  ===========
rx_store_free    ``aud_rx_store`` (free lists)                     smtbmc with bitwuzla  3      k-induction
rx_frag          ``aud_rx_frag``                                   smtbmc with yices     8      bounded
rx_reo           ``aud_rx_reo`` and ``aud_rx_store``               abc bmc3              17     bounded
rx_reo_order     ``aud_rx_reo`` and ``aud_rx_store``               abc bmc3              17     bounded
rx_reo_sweep     ``aud_rx_reo_sweep`` and ``aud_rx_reo_issue``     smtbmc with bitwuzla  8      k-induction
===============  ================================================  ====================  =====  ===========

The sizes of each job are set by the defines given below. The simulator
entries use the same sizes, except that ``rx_formal_frag`` runs 32 slots.

===============  ============================================================
Job              Defines
===============  ============================================================
rx_store_free    ``AUD_RX_N_STA=1``, ``AUD_RX_N_SLOT=16``, ``AUD_RX_N_PAGE=8``
rx_frag          ``AUD_RX_N_STA=2``, ``AUD_RX_N_SLOT=8``, ``AUD_RX_N_FCTX=2``
rx_reo           ``AUD_RX_N_STA=1``, ``AUD_RX_N_SLOT=16``, ``AUD_RX_N_PAGE=4``,
                 ``AUD_RX_PARK_DEPTH=8``
rx_reo_order     as ``rx_reo``, and ``RX_REO_ORDER``
rx_reo_sweep     ``AUD_RX_N_STA=1``
===============  ============================================================

A bounded job covers the traces of its depth from reset, and every job
holds reset in its first cycle. In ``rx_reo`` the reset and the 8-cycle
sweep of the session state take the first 9 cycles, so the job checks the
first 8 cycles of operation. The solver time of the session pipeline about
doubles with each cycle beyond that, which sets the depth.

6.1 Store Free Lists
--------------------

``rx_store_free`` runs the store at 16 slots and 8 pages. The check module
keeps a bit per slot and per page that is set by a take and cleared by a free,
and assumes that the session pipeline and the fragment unit take only what is
offered and free only what they hold. It proves that no slot or page is
offered while it is out, that the two slot offers never carry the same slot,
that the free counts equal the slots and pages not out, that the cache and the
recycled FIFO hold no entry twice, and that a port is never left without an
offer for three cycles while a free entry that is not offered waits
anywhere in the list (fresh range, cache, recycled FIFO or a refill in
flight). The same properties are concurrent assertions of the check module,
run in the simulator under random takes and frees by
``rx_formal_store_free``, which also reaches frees that land in the cycle of
a refill. Before the cache took a free and a refill in the same cycle, such
a free went to the recycled FIFO, a slot port waited three or four cycles
for it, and the simulator run failed, while the proof's bound then counted
only the fresh range and the cache.

6.2 Defragmentation Unit
------------------------

The check module of ``rx_frag`` gives every slot that the unit has taken an
owner: an open context at a fragment number, a queued discard or a completed
MSDU. Discards and completed MSDUs are numbered in push order, modulo 8, and
a fragment keeps its number in the chain. The module also keeps the link and
the More bit of every slot as the store would hold them. The properties are
listed below.

========================  ==================================================  ========================
Property                  Check                                               Simulation assertion
========================  ==================================================  ========================
One context per key       no two open contexts hold the same station and      ``a_one_context_per_key``
                          TIDX
Chain count               a discard carries 1 to 16 fragments                 ``a_chain_count``
One place per slot        a slot taken is held exactly once, in the held      ``a_one_place``
                          register, stage 1, stage 2 or by its owner
First fragment out        a discard or group handed over names fragment 0     ``a_leave_first``
                          of the oldest owner of its kind
Context ends              an open context's first and last slot are its       ``a_context_chain``
                          fragment 0 and its last fragment
Queued discards           each queued discard names fragment 0 of its         ``a_discard_chain``
                          number and a nonzero count
Unique fragments          no two slots hold one fragment of one owner         ``a_fragment_unique``
Links                     each slot links to the next fragment of its         ``a_slot_link``
                          owner, up to the last, and a completed MSDU ends
                          at the only slot with More clear
Stage 2 match             the match of stage 2, with its forwarding, is the   ``a_stage2_match``
                          set of open contexts of its key
Queue counts              the input, discard and completion queues agree      ``a_queue_counts``
                          with the harness's numbers, and a slot is held
                          only for a fragment
Group records             completions in flight start at fragment 0 of        ``a_group_records``
                          their number and carry a descriptor with More
                          set
More bits                 the More bit in the store agrees with each          ``a_more_bits``
                          fragment's place
========================  ==================================================  ========================

The inputs of the check module follow the rules below:

- a record is a reserved fragment (More set or a fragment number above 0)
  or a station delete, because the input unit sends every other record to
  the session pipeline (design document section 2.1);
- a record is held until it is taken, by the rule of every valid/ready pair;
- the store offers only a slot that no fragment holds, which
  ``rx_store_free`` proves.

The time base, the timeout and the ready inputs are free.

6.3 Session Pipeline
--------------------

The check module of ``rx_reo`` and ``rx_reo_order`` runs ``aud_rx_reo``
with ``aud_rx_store``. The store's fragment slot port serves the completed groups that the
environment makes up, and the ready inputs and slot frees of the check
module stand for the output unit. The module keeps an owner for every slot
and page, moved by the takes, the frees, the pipeline's decisions and the
queue handshakes, and checks it against the places in the unit. State is
read as it stands after the write stage. The slot owners are listed below.

=================  ===================================================
Owner              Place
=================  ===================================================
Free               the store
Group              first slot of a group that the environment holds
Operation          a group operation in the buffer, in the step engine
                   before it has pushed its direct entry, or queued for
                   the engine, and in exactly one of these
Held               a position of a mapped page: the mask bit is set and
                   the page slot holds the slot
Direct push        the direct entry of the write stage
Release push       a position of the release entry of the write stage
Direct queue       an entry of the direct queue
Release queue      a position of an entry of the release queue
Out                delivered, until the output unit frees it
=================  ===================================================

A page is free in the store, mapped at one map entry of one session, or
being freed at the write stage. Deliveries that count for the order are
direct entries under an agreement with status ``DELIVERED`` or ``FLUSHED``
and every release position. The sequence number of a release position is
taken from the descriptor written into its slot at the hold. The properties
are listed below. ``rx_reo`` proves the first three and ``rx_reo_order``,
with the define ``RX_REO_ORDER``, the others. One job with all of them had
not finished after 30 minutes.

========================  ==================================================  ========================
Property                  Check                                               Simulation assertion
========================  ==================================================  ========================
Slot in one place         every slot is where its owner says, and no place    ``a_slot_one_place``
                          holds a slot that its owner does not name
Page in one place         every page is where its owner says, every map       ``a_page_one_place``
                          entry in use names a page owned by it, and a
                          mapped page holds a frame
Takes of free entries     the store hands out only free slots and pages,      ``a_take_free``
                          and the two slot offers differ
Release shape             the positions of a release entry hold the           ``a_release_block``
                          sequence numbers of one block
Delivery order            a counted delivery lies in the part of the window   ``a_delivery_order``
                          that its step passed, from the start before the
                          step up to the start after it, and a direct entry
                          comes before a release entry of its session pushed
                          in the same cycle
Start forward             a step of a session with an agreement moves its     ``a_start_forward``
                          window start forward, by less than 2,048
Queue order               the queues hand out each session's entries in       ``a_queue_order``
                          push order
First held frame          see section 6.5                                     ``a_first_held``
Sweep membership          a session that holds frames has its sweep flag,     ``a_sweep_member``
                          and a session with the flag is in the sweep FIFO,
                          its fetch, its output, a check operation in the
                          buffer, the engine or queued for it, or the push
                          of the write stage exactly once
========================  ==================================================  ========================

Together these give each session's deliveries in the sequence order of
its window, and a sequence number is delivered again only once the window
start has gone round the sequence space past it. An add sets the start
afresh. The simulator also checks that the store's free counts equal the
free owners (``a_free_counts``). The jobs leave this to ``rx_store_free``,
because the sums made ``rx_reo`` twice as slow.

The inputs of the check module follow the rules below:

- a command comes only when no command is busy, names station 0 and an
  operation, and adds only to a session without an agreement, because the
  register unit refuses every other command (interface specification
  section 9);
- a frame or BlockAckReq names station 0, the only station of the job;
- a reservation comes only on a frame that is not a BlockAckReq and only
  while two slots and a page remain beyond those reserved, and the claims
  of one cycle fit together, as in the input unit, which keeps one slot
  back for the other slot port's offer (design document section 2.2);
- a record or group is held until it is taken;
- a group names a slot that the environment took from the fragment slot
  port and has not handed over, has its reservation, names station 0, and
  comes only while a page remains beyond those reserved, as the fragment
  unit sends it;
- the fragment slot port is taken only while it offers a slot and two
  slots remain beyond those reserved, as for a fragment's reservation;
- only delivered slots are freed, because the output unit frees a slot
  after reading it.

The time base, the timeouts and the ready inputs are free, so time can jump
by any amount in a cycle.

A cover run of the same check module first reached a push to the delivery
queues at cycle 15. Within 17 cycles the jobs therefore check the first
three decisions of the pipeline and the pushes of the first two, which
include no release entry and no free. Releases and frees are checked in the
simulator only.

6.4 Sweep Grants
----------------

The check module of ``rx_reo_sweep`` runs the sweep FIFO and the operation
buffer with its arbiter. The decide stage and the step engine are replaced
by free retire, flush, hold, engine, queue and follow-up inputs, and the
write stage by free sweep pushes. A session holds one token from its push
until its check operation leaves the buffer, which is the rule that the
sweep flag keeps in the unit. A check that leaves can hand its token to the
follow-up of the next cycle, a skip with ``last`` set or the check itself put
back at the tail of the buffer, and the token then stays in the buffer.

A stall is a cycle in which the sweep output holds a check of a TID with a
timeout while the buffer has no room, or a check of a TID without one while
a push comes and the check is not granted. A session of a TID with a timeout
that is pushed with k sessions ahead of it, in the FIFO, the fetch or the
output, gets a budget of 4 x (k + 1) cycles that are not stalls. The
properties are listed below.

========================  ==================================================  ========================
Property                  Check                                               Simulation assertion
========================  ==================================================  ========================
Sessions once             every session with a token is in the FIFO, its      ``a_sweep_tokens``
                          fetch, its output or the buffer exactly once, and
                          the pointers and counts agree
Cadence                   the output turns valid no earlier than three        ``a_sweep_cadence``
                          cycles after the last grant of a check
Timed grant               a check of a TID with a timeout at the output is    ``a_timed_granted``
                          granted in every cycle with buffer room
Grant budget              the cycles that a pushed session still needs        ``a_grant_budget``
                          before its grant never exceed its remaining budget
========================  ==================================================  ========================

The inputs of the check module follow the rules below:

- the timeouts do not change, because a change moves a session between the
  two kinds of check while it waits;
- a retire or flush comes only for an issued operation, as the decide stage
  works on the buffer head;
- an operation is queued for the engine only while the engine works, as the
  decide stage does;
- a follow-up is a find, a time operation, a skip or a check, and never
  overfills the buffer. A follow-up that holds a token takes it only from
  the operation that held it and left in the cycle before, which then
  pushes no session;
- a session is pushed only while it holds no token, and only a session of
  the job's one station.

Records, groups and the engine's own timing are free. With H sessions in the
sweep, the budget grants every timed session its check within 4 x H cycles
that are not stalls, which is the 4 x H term of the reorder timeout in
section 6.5 of the interface specification and the check every 4 cycles of
section 5.7 of the design document.

A due check goes ahead of every other source of the arbiter. The job proves
both properties by k-induction.

6.5 Reorder Timeout
-------------------

The timeout bound of the interface specification (section 6.5) is checked in
the simulator only, by ``a_timeout_release`` of ``rx_reo_check``. The first
held frame of a session must leave within 4 x H + 64 cycles once its age,
counted from its handshake at the session pipeline, exceeds ``REO_TIMEOUT``
ticks. H is the largest number of sessions holding frames during the wait.
Only cycles in which both delivery queues are taken count, and a new first
held frame starts the count again. A group counts from its own handshake,
which comes after its last fragment was collected.

No bounded job reaches this bound. The earliest timeout release comes about
29 cycles after reset (the reset sweep, an add, a hold, the sweep's round
trip, the check and its step), and for one session the bound adds 68 cycles.
A run of the ``rx_reo`` check module narrowed to one session, a window of
64, no groups and both queues ready, with sweep membership as its only
property, reached 22 cycles in about 3 minutes with abc bmc3, and each
further cycle doubled the time.

The parts that the jobs prove are these. ``a_first_held`` of
``rx_reo_order`` checks the session state against the first held frame,
which is the lowest held position from the window start. A session without
an agreement holds nothing. With the first frame known, the state holds its
sequence number and the arrival time stored with its slot. With it pending,
a time operation for that frame and slot is queued, or the engine will
queue one when it is done. During a search a find operation for the block
that the state names is queued, or the engine or the rest of a run queued
for it will queue one when it is done, and a block that a find left ahead of the start holds the first held
frame. ``a_sweep_member`` keeps each holding session in the
sweep, and ``rx_reo_sweep`` bounds the wait for its check. The time that a
check's skip and its release take, which the 64 cycles cover, is not proved.

In the simulator ``rx_formal_reo`` and ``rx_formal_reo_seed2`` meet the
bound. The unit times a held frame from its hold, as the first paragraph of
section 6.5 of the interface specification states, while the bound counts
from the handshake, so a frame that waits in the pipeline before its hold
uses part of the 64 cycles. After a skip, the next held frame of the session
is found by one to three finds of one cycle each, and a time operation that
finds it overdue skips its gap at once.

6.6 Simulation Entries
----------------------

Each check module runs in the simulator with a random test of its own,
registered in ``dv/rx_testlist_formal.py`` and ``dv/rx_testlist.py``. The
entries are listed below.

=======================  ===================  ==========================================
Entry                    Check module         Traffic
=======================  ===================  ==========================================
rx_formal_store_free     rx_store_free_check  random takes and frees
rx_formal_frag           rx_frag_check        fragments of two stations and three keys,
                                              station deletes, timeouts, backpressure
rx_formal_reo            rx_reo_check         agreements, holds, moves, BlockAckReqs,
                                              groups, deletes and timeouts on eight
                                              sessions
rx_formal_reo_seed2      rx_reo_check         the same with seed 2
rx_formal_reo_sweep      rx_reo_sweep_check   pushes, grants, retires and push-backs of
                                              timed and untimed sessions beside records,
                                              the engine and follow-ups, some holding a
                                              token
=======================  ===================  ==========================================

6.7 Results
-----------

The jobs and entries were run up to three at a time on a shared 8-core
machine. The session pipeline jobs ran on the RTL in which finds work out
the first held frame in one cycle, and ``rx_frag`` on the fragment unit as
it stands, which that change left as it was. The proof jobs gave the results
below.

===============  ==================  ======  =======
Job              Proof               Result  Time
===============  ==================  ======  =======
rx_frag          bounded, depth 8    pass    72 s
rx_reo           bounded, depth 17   pass    113 s
rx_reo_order     bounded, depth 17   pass    84 s
rx_reo_sweep     k-induction, 8      pass    46 s
===============  ==================  ======  =======

About 2 minutes of each ``rx_reo`` job go to building the model. A failing
``rx_reo`` or ``rx_reo_order`` job ends in ERROR rather than FAIL, because
the conversion of the counterexample of abc bmc3 stops with this version of
the tools. The log still names the failing assertion by its output number
and the cycle, and a run with smtbmc gives the trace.

The simulator entries gave the results below.

=======================  ======  ======  ==============================================
Entry                    Result  Time    Failing assertion
=======================  ======  ======  ==============================================
rx_formal_frag           pass    3 s
rx_formal_reo            pass    10 s
rx_formal_reo_seed2      pass    10 s
rx_formal_reo_sweep      pass    4 s
=======================  ======  ======  ==============================================

6.8 Planted Faults
------------------

Each fault below was placed in a copy of the unit, and the job or entry
failed as listed. The faults were run on the session pipeline before finds
worked out the first held frame in one cycle, and not again since.

================  ===========================================================  ======================
Job or entry      Fault                                                        Failing property
================  ===========================================================  ======================
rx_reo            a hold writes its page slot one position up                  slot in one place
rx_reo_order      a new first held frame takes its time one tick late          first held frame
rx_reo_order      a frame at the window start leaves the start where it is     delivery order
rx_reo_sweep      a timed check falls due one cycle later                      timed grant
rx_reo_sweep      an untimed check goes back to the tail beside a push         sessions once
rx_formal_reo     a release entry carries the page slots as read, without      slot in one place
                  forwarding
================  ===========================================================  ======================

The ``rx_reo`` and ``rx_reo_order`` faults failed in cycle 16, and the
``rx_reo_sweep`` faults in the base case.

6.9 Not Covered
---------------

The following are not proved:

- the reorder timeout bound (section 6.5);
- releases, frees and everything after the 17th cycle in the session
  pipeline, which only the simulator checks;
- the store's free counts inside the session pipeline jobs;
- the input unit, the output unit, the scoreboards and the top level;
- full sizes.

