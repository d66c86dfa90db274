.. ============================================================================
.. release.rst  Release record of Aoudad-TM
.. ============================================================================

===================
Aoudad-TM Releases
===================

1. Release 1.1
==============

1.1 Contents
------------

Release 1.1 (``VERSION`` reads 0x0001_0001) holds the RTL of release 1.0 with
the mends of section 1.2. It was laid out and checked as section 1.3 records.
The known issues of ``README.md`` at this release stand for it.

1.2 Changes from release 1.0
----------------------------

Five defects of release 1.0 were mended first, each with a test
``top_defect_*`` that fails on the RTL of 1.0.

* The aging sweep opened a queue with a lossless head at every pass while the
  head or the frame behind it was older than ``LIFETIME``, so with few
  stations that station was almost never linked and requests got
  ``NO_STATION``. The sweep now keeps a floor per queue and opens such a queue
  only when a frame behind its head may need a mark. A stale peek after a
  delete wrote a floor into an emptied queue, which the first version of this
  change did, and the queue state now refuses it.
* With no block free, the ingress held data and invalid descriptors as well as
  lossless ones. Only lossless descriptors now wait for a block.
* A completion walk waited for the scheduler to take the previous walk's
  deficit correction. Corrections now queue four deep, and a close or
  correction passed over twice goes first among the scheduler's jobs. The
  walks still run one at a time, because overlapping them was tried twice and
  taken back both times. The first try took completions to 209 M/s in a test,
  but a soak seed then left 15,121 descriptors unsent. The second kept the
  flags of a walk that has no beats in its own request stage (unit test
  ``walks_behind_held_end``) and passed ``top_defect_eager_completions``, but
  soak seed 3 again ended with 15,121 descriptors never sent, and admission in
  ``top_target_throughput_eager`` fell to 87.0 M/s. The walks of the stuck
  queue (station 89, TID 3) were traced and closed its batch correctly, and
  the queue was not opened again until the drain. Radios that ask whenever
  they may therefore still outrun the completions (known issue).
* A BlockAckReq request that found its radio's queue full waited for a later
  event of its own queue. Such requests now wait on a per-radio stack and are
  issued once the radio has room. A stress case then found a request owed
  after a delete going out on the radio of a stale stack link and not on its
  own, so each window entry now keeps a link per radio
  (``top_stress_bar_after_delete``). The same runs found a fault of the
  reference model, which owed a request for a frame that a raised
  ``RETRY_LIMIT`` had kept.
* The register port completed transfers during reset. ``o_pready`` is now low
  while ``i_rst_n`` is low, and every ready and valid output of ``aud_top``
  has a reset assertion.

The candidate take of a lane no longer reaches the placement logic of the
scheduler's rings in the same cycle. Stage 5 of a ring sees only the recorded
take, and a take that meets its own station in stage 5 is applied a cycle
later as a late take (``doc/design.rst``, section 5.2, unit test
``take_meets_own_job``). The take ports of ``aud_atf`` now reach only the take
record and the withdrawal on the other radios before a flop.

Four more defects were mended after that. The first was found by a reading of
the RTL for other places with the causes of the five above. The same reading
found aging sweep opens with nothing to mark in rare races, which are listed
as known issues, and showed that a wait listed before in ``aud_buf_free``
cannot happen.

* Admission took a descriptor only while its enqueue, release and counter
  queues all had room for it and for every descriptor in stages 0 to 3,
  although an admitted descriptor never uses the release queue. Records held
  at the egress port therefore held valid lossless descriptors too, against
  section 4.3 of ``doc/interface.rst``. A management descriptor offered behind
  ten ``INVALID`` records at a held egress port, with every block free, waited
  304 cycles, until the port was released. Each queue now counts only the
  descriptors ahead that may still use it. Validity is judged at the handshake
  with the station commit or delete of that cycle applied, and a descriptor
  found invalid there stays invalid. The release queue grows from 8 to 13
  entries. Invalid descriptors stop at 8 entries and data at 11, and the last
  2 are kept for lossless descriptors that a delete or a ``NUM_STA`` write
  makes invalid in stage 0 (``doc/design.rst``, section 6).
  ``ing_release_held``, ``top_spec_egress_hold``, ``top_spec_egress_admit``
  and ``top_spec_egress_mgmt_wait`` fail on the RTL before the mend and pass
  on this tree. The unit case offers a management descriptor after 1 to 11
  ``INVALID`` ones, and on the RTL before the mend it waited out the hold once
  eight of them had been taken. Two such invalidations while held records take
  11 entries can still hold a valid lossless descriptor (known issue). Two
  versions were taken back before. The first counted each queue's room in the
  same way, but ``top_spec_counter_race`` then found an admission missing from
  its counter and ``top_spec_bounds`` failed. The second judged validity at
  the handshake and gave the release queue 13 entries. It passed those tests,
  the new case ``top_spec_egress_admit`` and soak seeds 1, 3 and 4, but soak
  seed 2 ran past its drain bound of 400,000 cycles with 3,040 descriptors
  still held, on the slow sweep drain of the next item. This release holds the
  second version beside the mend of that drain.
* An aging sweep visit read on past the frames it released to the first young
  data frame. A queue of marked runs between management frames needs a visit
  per run, so it was read whole at every visit. With the admission mend, soak
  seed 2 held 3,040 frames in 20 queues of that kind when its drain bound ran
  out, and no queue was stuck. A peek that shows an empty floor means that
  every data frame of the queue is marked, so the visit now stops at the first
  frame it does not release and commits no floor. A lane's commit that takes
  frames cleared the floor whatever it held, and it now leaves an empty floor
  in place, because a lane never sends a marked frame. Frames outstanding when
  the floor was set can still return unmarked as retries behind a lossless
  retry head, and are marked once that head has been sent. A floor with a
  time stamp is cleared as before. ``agg_sweep_lossless_head`` releases six marked runs between
  management frames and checks that no visit reads past the frame behind its
  run. On the RTL before the mend its visits read 53, 44, 35, 26, 17 and 8
  frames, and on this tree it passes. A first version, a queue-state flag that
  every new data frame is marked, passed seed 2. It was taken back because
  seed 3, on the RTL without the admission mend, then failed with
  ``TXOP_SHORT`` for a queue that the reference model held empty. The present
  stop at an empty floor failed seed 3 in the same way when it was first run.
* The reader open of a batch waited for the window grant of ``aud_bat``, which
  the walk end and the record requests decided in the same cycle. The path
  crossed ``aud_bat``, ``aud_agg`` and ``aud_buf`` in one cycle, with 274.5 ps
  of slack in the timing of the whole block against 104.2 ps kept on each side
  of every unit boundary, and the layout of ``aud_agg`` missed setup on it by
  121.8 ps at WC and 78.5 ps at BC. ``aud_bat_win`` now takes every open in
  the cycle it is offered once its reset sweep is done, so its open ready is a
  register. Opens are issued into the window pipeline ahead of every other
  operation, and opens taken in the same cycle are held and issued one per
  cycle in round-robin order, so no busy clear is issued between an open
  handshake and its test-and-set. The reader open no longer reads the open
  ready and leaves ``aud_agg`` from registers. The layout of ``aud_agg`` fails
  on the RTL before the mend and passes on this tree with
  +45.4 ps of setup slack at WC and +374.2 ps at BC. ``bat_unit``
  checks that every open is taken in the cycle it is offered, and its cases
  ``open_beside_walk_end`` and ``opens_of_every_context_beside_walk_end``
  offer opens in the cycle of a walk end, where the open of the queue being
  cleared must fail. Two earlier mends were taken back. Moving the reader open
  a cycle after the window open handshake moved ``top_target_fairness`` from
  2.99% to 3.26%. Presenting it together with the window open, with
  ``aud_bat`` failing an open whose queue saw a busy clear while it waited,
  moved the figure to 3.35% (1.55% over whole rounds, against 2.29% before),
  and ``top_sched_rv02`` failed with a message that its known-issue pattern
  does not match. No open was failed by the new rule in
  ``top_target_fairness``, so the earlier reader open alone moved the figure,
  which follows the timing of round ends against the window of 4,000 batches.
  The present mend, when first run, measured 2.67% (2.11% over whole rounds),
  but ``top_open_race_random_seed1`` failed with ``TXOP_SHORT`` for an empty
  queue. On this tree ``top_target_fairness`` measures
  2.96% (3.57% over whole rounds).
* The peeks of the aging sweep were operations of the queue-state pipeline of
  ``aud_buf``. A peek that had waited one cycle took the next grant, so with
  the sweep peeking in every cycle the peeks took half the grants and held the
  enqueue path full. Admission therefore fell short of 120 M/s with blocks
  free, at 114.1 M/s in ``top_target_throughput_eager`` on the RTL before the
  mend. ``aud_buf_qstate`` now serves peeks from a copy of the peek fields
  (8,192 x 86 bits at full size), written with the queue state, and a peek
  takes no grant. The copy is read one cycle after the peek is taken, so that
  forwarding from the writes in flight orders the peek after the operation
  granted in its cycle, and the peek is answered four cycles after it is
  taken. The case ``test_enqueue_rate_beside_peeks`` of ``buf_unit`` asks for
  0.95 enqueues per cycle beside a peek in every cycle and 0.25 beside three
  lanes, where the RTL before the mend took enqueues every other cycle. On
  this tree it measures
  1.000 and 0.636 enqueues per cycle,
  and ``top_target_throughput_eager`` admits
  120.0 M/s.

The gate-level run of ``top_smoke`` on the full-size netlist of these mends
found ``o_ing_tready`` unknown from the end of the reset sweep. The admission
chose the queues to wait for by the validity and class of the data on the
bus, also in cycles without a descriptor, and the testbench drives unknown
data then. In the RTL the choice fell to a known branch, and in the netlist
the unknown value reached the port. The choice is now made only with
``i_ing_tvalid`` high, and an idle bus takes the data case.

Two faults of the testbench were mended with them. The reference model let
a completion accepted during a station delete be walked about 2,000 cycles
later, although the delete's flush walks hold the one walk engine at the pace
of the egress port, and judged a queue servable that still waited. This
stopped ``make soak`` seed 1 on a tree with only the admission, sweep and
window open mends. A delete now counts as a walk owed from its start. The
radio model of the tests that stop and restart their radios kept two request
loops per radio, which stamped later batches with the cycle of the previous
request. The drain of ``top_defect_eager_completions_1024`` then found the
take race of ``README.md`` in a new form, a lane answering ``NO_STATION``
after full close queues released its take last, and its mark names that
failure too.

The ``TXOP_SHORT`` failures of the stop at an empty floor and of the first run
of the window open mend fit a fault of the reference model, which counted a
frame as live only when it could not be expired 64 cycles after the request,
although section 5.3 of ``doc/interface.rst`` has the lane judge expiry at the
request. The model now accepts every head frame that the section allows, and
the checks of sections 1.3 and 1.4 ran with it.

The layout flow changed as follows. The router's wiring check is in the layout
report again. The unit port delays come from the timing of the whole block
(``make budgets``), and their maximum delays count from clocks that take the
unit's own insertion delay once its tree is built (``syn/README.rst``, section
2.1). The report check takes the worst path of every clock group.
``make synth`` times the reset input. The platform's KLayout deck runs in
``make drc-aud_<unit>``.

1.3 Checks run
--------------

The checks below were run on the RTL of this tree, on the shared 8-core
machine with other runs beside them. ``.ci/run`` ran on the commit before the
port files of the last ``make budgets`` and the documents of this release,
which change neither RTL nor tests.

=======================  ====================================================================================================
Make target              Result
=======================  ====================================================================================================
``.ci/run``              All six targets pass in about 39 minutes with an empty ``HOME`` on a clean clone.
                         Test 203 pass and 14 known issues fail as marked,
                         mutants 53 killed and 7 waived over both blocks,
                         coverage Aoudad-TM 99.5% of lines and 99.1% of branches, Aoudad-RX 99.9% and 99.4%, every cover point hit,
                         formal all 10 jobs pass
``make synth``           Met at 2,083 ps by the layout estimate (+14 ps),
                         458,384 cells, 94,366 registers, 753,555 um²,
                         104 SRAM and 1,236 register-file macros
``make budgets``         The whole block at the layout size missed the clock by 202.7 ps before buffering and met it after, with +135.1 ps on the worst path through unit ports
                         (``syn/README.rst``, section 2.1)
``make pnr``             All seven units pass, with a worst setup slack of +45.4 ps at WC (``aud_agg``) and a worst hold slack of +2.1 ps at BC (``aud_buf``), with a hold margin of 35 ps.
                         Every net routed, no router DRC violation or wiring fault, each routed netlist proved
                         equal to its RTL (``syn/README.rst``, section 4)
``make gate``            X check at the layout size and both tests of ``top_smoke`` on the full-size netlist pass, ``top_smoke`` in 3,309 s
                         (``syn/README.rst``, section 5.3)
``make soak``            All four seeds pass (section 1.4)
``make model``           All five models explored with no error in 3 min 28 s (ring-update model: 558,904 states)
=======================  ====================================================================================================

1.4 Soak
--------

The table below gives the four seeds of ``make soak`` on the RTL of this
tree, with the descriptors returned by the full-buffer point and, after the
reset with register access, by the end of the last phase, the last cycle and
the wall time.

======  ======  ===========  ==========  ==========  =============
Seed    Result  Full buffer  Last phase  Cycles      Wall time (s)
======  ======  ===========  ==========  ==========  =============
1       Pass    138,492      72,474      1,190,197   589
2       Pass    147,391      67,143      1,964,219   880
3       Pass    135,547      85,937      1,329,061   676
4       Pass    137,905      76,512      1,172,551   582
======  ======  ===========  ==========  ==========  =============

1.5 Checks not run
------------------

The ring-update model does not hold the late take of a take that meets its
own station in stage 5 (``doc/design.rst``, section 5.2), so ``make model``
does not check it. The KLayout deck was run on ``aud_csr`` alone, on a layout
of earlier RTL, for its run time on the larger units (``syn/README.rst``,
section 3.2), and not on the layouts of section 1.3. The checks that section
2.4 lists as not run for release 1.0 were not run for this release either,
for the same reasons, except the deck.

2. Release 1.0
==============

2.1 Contents
------------

Version 1.0 (``VERSION`` reads 0x0001_0000) holds all seven units of the
specification with every feature that ``doc/interface.rst`` describes. The
known issues of ``README.md`` at that release stood for it. They were missed
latency and fairness figures in some scheduler tests and documented limits
of throughput and of model runs. None of them was a hang, and none lost,
duplicated or corrupted a descriptor. Section 1.2 lists the defects found in
it since.

2.2 Checks run
--------------

The checks below were run on 2026-12-20 on the RTL of this release, on the
shared 8-core build machine with other runs beside them. Two testbench
helpers that were merged after the run of ``.ci/run`` (one share function
for the fairness tests, one ring set-up for the scheduler unit tests) were
checked by the tests that use them, with unchanged figures.

=====================  =================================================
Make target            Result
=====================  =================================================
``.ci/run``            All six targets pass in 47 min 39 s with an
                       empty ``HOME``: lint, elab, test (78 pass, 8
                       known issues fail as listed), mutants (27 killed,
                       3 waived), coverage (99.6% of lines, 99.2% of
                       branches, 36 cover points) and formal (5 jobs)
``make synth``         Met at 2,083 ps by the layout estimate (+2 ps),
                       444,101 cells, 92,113 registers, 698,855 um²,
                       104 SRAM and 1,044 register-file macros
``make pnr``           All seven units pass at 64 stations and 1,024
                       blocks, each routed netlist proved equal to its
                       RTL (``syn/README.rst``, section 4)
``make gate``          X check at the layout size and both tests of
                       ``top_smoke`` on the full-size netlist pass
                       (``syn/README.rst``, section 5)
``make soak``          All four seeds pass (section 2.3)
``make model``         All three models explored with no error in 2 min
                       49 s (ring-update model: 558,904 states)
=====================  =================================================

The layouts of ``make pnr`` were judged by the criteria of that time. A net
counted as routed as soon as it had any wire, so a net routed only in part
passed, the platform's KLayout DRC deck was not run, and every unit port was
given 20% of the period on each side. ``make synth`` left the reset input
untimed. Section 1.3 gives the runs of both targets under the present
criteria.

2.3 Soak
--------

The four seeds of ``make soak`` each send about 150,000 descriptors with
every mode change of the stress test interleaved, and end with an ownership
check of every descriptor. Their results on the release RTL are given below.

======  ======  ===========  ==========  =============
Seed    Result  Descriptors  Cycles      Wall time (s)
======  ======  ===========  ==========  =============
1       Pass    154,821      1,541,977   1,299
2       Pass    157,331      1,454,966   1,222
3       Pass    166,117      1,387,538   1,282
4       Pass    168,484      1,531,583   1,385
======  ======  ===========  ==========  =============

An earlier run of the same seeds on the RTL before the last scheduler and
aging sweep changes also passed (168,179, 151,444, 168,329 and 154,097
descriptors). Seed 1 had first stopped there on a fault of the reference
model, which judged a queue servable while its completion still waited
behind the walk of a station delete. The model was corrected, and the case
is kept as ``top_stress_held_walk``.

2.4 Checks not run
------------------

The checks below were not run for this release, for the reasons given.

=========================================  ===============================================
Check                                      Reason
=========================================  ===============================================
Layout of the whole block                  The full block is far past the 40,000 cells
                                           of a single layout run, so each unit is laid
                                           out alone at reduced size
Layout at full size                        As above. The full size is synthesized and
                                           timed by the layout estimate only
Simulation of the routed netlists          The gate-level checks run on synthesized
                                           netlists. The routed netlists are proved
                                           equal to their RTL instead
Simulation with back-annotated delays      No delay file is written by the flow
KLayout DRC of the release layouts         The platform's deck was not run on them
                                           (section 1.3 gives its run on this tree)
Latch-up rule of the KLayout deck          On ``aud_csr`` it had not finished after
                                           26 minutes at 8 GB, and the largest unit
                                           holds 45 times its cells
LVS                                        The ASAP7 platform of the flow names no LVS
                                           deck
Power and IR drop analysis                 Not part of the release criteria
The 16-bit admission time stamp wrap       It takes 67 seconds of block time, out of
                                           reach of simulation
=========================================  ===============================================
