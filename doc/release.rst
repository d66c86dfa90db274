.. ============================================================================
.. release.rst  Release record of version 1.0
.. ============================================================================

=====================
Aoudad-TM Release 1.0
=====================

1. Contents
===========

Version 1.0 (``VERSION`` reads 0x0001_0000) holds all seven units of the
specification with every feature that ``doc/interface.rst`` describes. The
known issues of ``README.md`` stand for this release. They are missed
latency and fairness figures in some scheduler tests and documented limits
of throughput and of model runs. None of them is a hang, and none loses,
duplicates or corrupts a descriptor.

2. Checks run
=============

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
``make soak``          All four seeds pass (section 3)
``make model``         All three models explored with no error in 2 min
                       49 s (ring-update model: 558,904 states)
=====================  =================================================

The layouts of ``make pnr`` were judged by the criteria of that time. A net
counted as routed as soon as it had any wire, so a net routed only in part
passed, the platform's KLayout DRC deck was not run, and every unit port was
given 20% of the period on each side. ``make synth`` left the reset input
untimed. ``make pnr`` now adds the router's wiring check, the deck less its
latch-up rule and port delays taken from the whole block, and ``make synth``
times the reset (``syn/README.rst``, sections 2 and 3). The next runs of
both targets replace their figures here.

3. Soak
=======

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

4. Checks not run
=================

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
KLayout DRC of the release layouts         The platform's deck was not run on them.
                                           ``make pnr`` now runs it on every unit,
                                           less its latch-up rule
                                           (``syn/README.rst``, section 3.2)
Latch-up rule of the KLayout deck          On ``aud_csr`` it had not finished after
                                           26 minutes at 8 GB, and the largest unit
                                           holds 45 times its cells
LVS                                        The ASAP7 platform of the flow names no LVS
                                           deck
Power and IR drop analysis                 Not part of the release criteria
The 16-bit admission time stamp wrap       It takes 67 seconds of block time, out of
                                           reach of simulation
=========================================  ===============================================
