.. ============================================================================
.. release.rst  Release record of Aoudad-TM
.. ============================================================================

===================
Aoudad-TM Releases
===================

1. Release 1.1, not cut
=======================

1.1 Contents
------------

``VERSION`` reads 0x0001_0001 in this tree for release 1.1, which holds the
RTL of release 1.0 with the mends of section 1.2. It has been laid out and
checked as section 1.3 records, but it is not cut, because unit layouts
miss the clock on paths across units. This and the other known issues of
``README.md`` stand for this tree.

1.2 Changes from release 1.0
----------------------------

Five defects of release 1.0 were mended, each with a test ``top_defect_*``
that fails on the RTL of 1.0.

* The aging sweep opened a queue with a lossless head at every pass while
  the head or the frame behind it was older than ``LIFETIME``, so with few
  stations that station was almost never linked and requests got
  ``NO_STATION``. The sweep now keeps a floor per queue and opens such a
  queue only when a frame behind its head may need a mark. A stale peek
  after a delete wrote a floor into an emptied queue, which the first
  version of this change did, and the queue state now refuses it.
* With no block free, the ingress held data and invalid descriptors as well
  as lossless ones. Only lossless descriptors now wait for a block.
* A completion walk waited for the scheduler to take the previous walk's
  deficit correction. Corrections now queue four deep, and a close or
  correction passed over twice goes first among the scheduler's jobs. The
  walks still run one at a time. Overlapping them took completions to
  209 M/s in a test, but a soak seed then left 15,121 descriptors unsent,
  so that change was taken back, and radios that ask whenever they may
  still outrun the completions (known issue).
* A BlockAckReq request that found its radio's queue full waited for a
  later event of its own queue. Such requests now wait on a per-radio stack
  and are issued once the radio has room. A stress case then found a
  request owed after a delete going out on the radio of a stale stack link
  and not on its own, so each window entry now keeps a link per radio
  (``top_stress_bar_after_delete``). The same runs found a fault of the
  reference model, which owed a request for a frame that a raised
  ``RETRY_LIMIT`` had kept.
* The register port completed transfers during reset. ``o_pready`` is now
  low while ``i_rst_n`` is low, and every ready and valid output of
  ``aud_top`` has a reset assertion.

A reading of the RTL for other places with the same causes found that the
ingress holds every descriptor until all three of its output queues have
room, so a valid lossless descriptor waits behind egress backpressure
(``ing_release_held``, ``top_spec_egress_hold``). A mend that counted the
room of each queue only for the descriptors that may use it was made and
taken back, because ``top_spec_counter_race`` then found an admission
missing from its counter and ``top_spec_bounds`` failed. A second mend judged
validity at the handshake, with the station commit of that cycle applied, and
gave the release queue 13 entries. It passed those tests, the new cases
``top_spec_egress_admit`` and ``ing_release_full`` and soak seeds 1, 3 and 4,
but soak seed 2 ran past its drain bound of 400,000 cycles with 3,040
descriptors still held, as it had on the RTL of the first mend (below), so it
was taken back too and the wait is a known issue. The same reading found aging sweep opens with nothing to mark
in rare races, which are listed as known issues, and showed that a wait
listed before in ``aud_buf_free`` cannot happen.

On the RTL with that admission mend, ``make soak`` seed 2 ran past its
drain bound of 400,000 cycles with 3,040 frames in 20 queues, where overdue
data frames lay between management frames. No queue was stuck, but each
visit of the aging sweep read its whole queue to release a few frames. A
queue-state flag that every new data frame is marked, with which a visit
stops at the first new frame it does not release, passed that seed. On the
RTL without the admission mend seed 3 then failed with ``TXOP_SHORT`` for a
queue the reference model held empty, whose cause was not found in time,
so the flag was taken back and the slow drain is a known issue.

The candidate take of a lane no longer reaches the placement logic of the
scheduler's rings in the same cycle. Stage 5 of a ring sees only the recorded
take, and a take that meets its own station in stage 5 is applied a cycle
later as a late take (``doc/design.rst``, section 5.2, unit test
``take_meets_own_job``). The take ports of ``aud_atf`` now reach only the take
record and the withdrawal on the other radios before a flop.
``top_target_fairness`` measures 2.99% as before (2.29% over whole rounds).

The reader open of a batch still waits for the window grant of ``aud_bat`` in
the same cycle, so that path crosses four unit layouts. Two mends were made
and taken back. Moving the reader open a cycle after the window open handshake
moved ``top_target_fairness`` to 3.26%. Presenting it together with the window
open, with ``aud_bat`` failing an open whose queue saw a busy clear while it
waited, moved the figure to 3.35% (1.55% over whole rounds, against 2.29%),
and ``top_sched_rv02`` failed with a message that its known-issue pattern does
not match. No open was failed by the new rule in ``top_target_fairness``, so
the earlier reader open alone moved the figure, which follows the timing of
round ends against the window of 4,000 batches.

Three further mends were made on the RTL of this tree and are not in it,
because they are to be laid out together and one of them fails a soak seed.

* Admission counted each output queue's room only for the descriptors ahead
  that may still use it, with validity judged at the handshake and a release
  queue of 13 entries. The egress hold cases and ``top_spec_egress_mgmt_wait``
  passed, and ``top_spec_counter_race`` and ``top_spec_bounds`` kept passing.
  No soak seed was finished on it. The unit case of marked runs between
  management frames (``agg_sweep_lossless_head``) shows the slow drain of the
  aging sweep that seed 2 met before, and stopping a visit at the first frame
  it does not release once the queue's floor is empty passed seed 2 but
  failed seed 3 with ``TXOP_SHORT`` for a queue the reference model held
  empty.
* The window port of ``aud_bat`` took every open in the cycle it was offered
  and issued opens ahead of every other operation, so that the reader open
  left ``aud_agg`` from registers. ``top_target_fairness`` measured 2.67%
  (2.11% over whole rounds), and ``top_open_race_random_seed1`` failed with
  ``TXOP_SHORT`` for an empty queue.
* The completion walks overlapped again, with a walk that has no beats
  keeping its own flags in the request stage (unit test
  ``walks_behind_held_end``). ``top_defect_eager_completions`` passed, but
  soak seed 3 again ended with 15,121 descriptors never sent, and admission
  in ``top_target_throughput_eager`` fell to 87.0 M/s. The walks of the stuck
  queue (station 89, TID 3) were traced and closed its batch correctly, and
  the queue was not opened again until the drain.

Both ``TXOP_SHORT`` failures fit a fault of the reference model, which
counted a frame as live only when it could not be expired 64 cycles after the
request, although section 5.3 of ``doc/interface.rst`` has the lane judge
expiry at the request. The model now accepts every head frame that the
section allows. Neither mend has been run again with the corrected model.

The layout flow changed as follows. The router's wiring check is in the
layout report again. The unit port delays come from the timing of the
whole block (``make budgets``), and their maximum delays count from clocks
that take the unit's own insertion delay once its tree is built
(``syn/README.rst``, section 2.1). The report check takes the worst path of
every clock group. ``make synth`` times the reset input. The platform's
KLayout deck runs in ``make drc-aud_<unit>``.

1.3 Checks run
--------------

The checks below were run on 2026-12-22 on the RTL of this tree, on the
shared 8-core machine with other runs beside them. The ``.ci/run`` row is
that of the tests of this tree, the others are of the same Aoudad-TM RTL
with the tests before the egress admission and eager completion cases.

=======================  =================================================
Make target              Result
=======================  =================================================
``.ci/run``              All six targets pass with an empty ``HOME``,
                         on a clean clone, in 52 minutes: lint, elab,
                         test (192 pass, 21 known issues fail with their
                         own messages), mutants (53 killed, 7 waived),
                         coverage (Aoudad-TM 99.5% of lines and 99.1% of
                         branches, Aoudad-RX 99.9% and 99.4%) and formal
``make synth``           Met at 2,083 ps by 8 ps in the layout estimate,
                         453,941 cells, 93,657 registers, 717,933 um², 104
                         SRAM and 1,108 register-file macros
``make soak``            All four seeds pass (section 1.4)
``make budgets``         Every path of the whole block meets the clock
                         after buffering. The worst path through unit
                         ports is the reader open, +274.5 ps
                         (``syn/README.rst``, section 2.1)
``make pnr``             Six of seven units pass. ``aud_agg`` misses
                         setup by 121.8 ps at WC and 78.5 ps at BC on the
                         reader open. Every net routed, no router DRC
                         violation or wiring fault, each routed netlist
                         proved equal to its RTL (``syn/README.rst``,
                         section 4)
``make gate``            Both checks pass, ``top_smoke`` on the full-size
                         netlist in 6,716 s (``syn/README.rst``, section
                         5.3)
=======================  =================================================

1.4 Soak
--------

The four seeds of ``make soak`` passed on the RTL of this tree. The table
below gives the descriptors returned by the full-buffer point and, after the
reset with register access, by the end of the last phase, with the last
cycle and the wall time. The counts and cycles are the same as on the RTL
before the take path change.

======  ======  ===========  ==========  ==========  =============
Seed    Result  Full buffer  Last phase  Cycles      Wall time (s)
======  ======  ===========  ==========  ==========  =============
1       Pass    132,991      72,775      1,404,757   1,241
2       Pass    134,456      66,557      1,395,269   1,235
3       Pass    140,621      62,581      1,209,612   1,098
4       Pass    138,619      71,360      1,440,985   1,302
======  ======  ===========  ==========  ==========  =============

1.5 Checks not run
------------------

``make model`` was not run on this RTL. The take path change alters the
ring-update pipeline that the ring-update model follows, and the model was
not extended to the late take. The KLayout deck was run on ``aud_csr``
alone, on a layout of the RTL before this one, for its run time on the
larger units (``syn/README.rst``, section 3.2), and not on the layouts of
section 1.3. The checks that section 2.4 lists as not run for release 1.0
were not run for this tree either, for the same reasons, except the deck.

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
