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

The receive engine's proof jobs follow the same pattern, with the defines
``FORMAL`` and the reduced sizes of each job, and their check modules in
``formal/rx_*_check.sv``. The job that has landed is listed below.

===============  ================================  ====================  =====  ===========
Job              Unit                              Engine                Depth  Proof
===============  ================================  ====================  =====  ===========
rx_store_free    ``aud_rx_store`` (free lists)     smtbmc with bitwuzla  3      k-induction
===============  ================================  ====================  =====  ===========

``rx_store_free`` runs the store at 16 slots and 8 pages. The check module
keeps a bit per slot and per page that is set by a take and cleared by a free,
and assumes that the session pipeline and the fragment unit take only what is
offered and free only what they hold. It proves that no slot or page is
offered while it is out, that the two slot offers never carry the same slot,
that the free counts equal the slots and pages not out, that the cache and the
recycled FIFO hold no entry twice, and that a port is never left without an
offer for three cycles while entries remain in the fresh range or the
cache. The same properties are concurrent assertions of the check module,
run in the simulator under random takes and frees by
``rx_formal_store_free``. That test fails on the free list's own refill
assertion, which counts the entries still in the recycled FIFO as well: a
free that lands in the cycle of a refill goes to the FIFO instead of the
cache, and a slot port then waits three or four cycles for it. The proof
does not cover that case, because its bound counts only the fresh range and
the cache. Either the assertion and the two-cycle figure of the design
document must be limited to the cache, or such a free must reach the cache.

The proof jobs that the issue of the receive engine names beyond this one
(each slot and page in exactly one place across the session pipeline,
deliveries of a session in sequence order and never repeated, and a held
frame released within its bound) have not landed. A job for the
defragmentation unit is being written and is not part of ``make formal`` yet.
