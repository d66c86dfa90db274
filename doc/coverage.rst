.. ============================================================================
.. coverage.rst  Code and functional coverage gate
.. ============================================================================

=====================================
Aoudad Code Coverage
=====================================

1. Measurement
==============

Line and branch coverage of the RTL is measured with Verilator 5.052 on the
cocotb tests of ``dv/testlist.py``, unit and top-level alike, except the long
tests named in ``COVERAGE_SKIP`` of that file. ``make coverage`` builds every
distinct design of the test list with line coverage and the cover points,
runs the tests, merges the coverage files and checks the result with
``dv/check_coverage.py``.

The tests of ``COVERAGE_SKIP`` are long target, latency, fairness,
scheduler and stress tests of Aoudad-TM and the throughput, latency and RX-02
tests of Aoudad-RX, each lasting 2 to 17 minutes on the event simulator. They
were chosen from the coverage files of the list's tests on one commit: taken
longest first, a test was left out only when the tests still in the list
reached every line, branch and cover point that the whole list reached.
``top_target_throughput_eager`` and ``top_defect_lossless_tick480`` were
added to the list later without that comparison, because each takes several
minutes; the run without them still meets the gate.
Together they take more than half of the list's simulation time. ``make
test`` runs them as usual, and ``make coverage COVERAGE_ALL=1`` runs the
whole list on Verilator. The wall-clock time-outs of the list were
set for the event simulator, so the coverage run triples them.

The Verilator models are compiled at ``-O1``, except the code that runs once
at start-up, which registers the coverage points and is compiled at ``-O0``.
For Aoudad-TM's top level that one function took over 20 minutes to compile
at ``-O1`` beside other jobs, and the whole model about 5 minutes at
``-O0``. The testbench may read and write the signals of its own top level,
and only read those below it (``dv/sim_public.vlt``), because a signal that
can be written from outside makes the model evaluate the whole design at
each input change. That made ``top_smoke`` about 3.5 times faster.

The files below are written to ``build/coverage``.

=====================  ======================================================
File                   Contents
=====================  ======================================================
``tests.json``         Status of every test
``merged.dat``         Merged coverage data of all tests
``coverage.info``      Line coverage in lcov format
``annotated/``         Annotated sources
``units.txt``          Line and branch coverage of each unit (section 4)
=====================  ======================================================

The counting rules are listed below.

* A line is a source line that carries at least one coverage point in the
  lcov file, and it is covered when any point on it was reached.
* A branch is one outcome of an ``if``, ``else``, ``case`` item or ``?:``
  operator, as reported by Verilator.
* A line or branch is counted once, however many instances or tests contain
  it, and is covered when any of them reached it.
* Only files under ``rtl/`` are counted. The unit is the word after ``aud_``
  in the file name, so ``aud_ram_sp.sv`` and ``aud_ram_1r1w.sv`` form
  ``ram``, and for Aoudad-RX the word after ``aud_rx_`` with ``rx_`` before
  it (``rx_reo``). The units of Aoudad-RX form block ``rx``, and every other
  unit, the shared wrappers included, block ``tm``.
* A cover point is hit when its count, summed over every instance and test,
  is not zero.

Note that Verilator places coverage points in procedural code only, so
continuous assignments are not measured, and ``aud_top.sv`` has no coverage
point of its own.

2. Gate
=======

``make coverage`` fails in each of the cases below. A test that runs and
fails does not fail the gate, because its coverage up to the failure still
counts and ``make test`` reports the failure. Such tests are listed in the
output of the check.

* A test of ``dv/testlist.py`` outside ``COVERAGE_SKIP`` did not build or
  run, timed out, or left no coverage file, or more than one.
* ``COVERAGE_SKIP`` names a test that the list does not have.
* A coverage file cannot be parsed.
* Line coverage of either block is below 90%.
* Branch coverage of either block is below 90%.
* A cover point of ``dv/cover`` is not hit, or is missing from the data.

The list of tests is read from ``dv/testlist.py`` and the list of cover
points from the sources in ``dv/cover``, so new entries join the gate
without a change to the check.

3. Exclusions
=============

The code below is removed from the line and branch counts by
``dv/check_coverage.py``, which finds it in the sources at every run, so
line numbers need no upkeep.

=============================  =============================  ==============================================
Files                          Code                           Reason
=============================  =============================  ==============================================
``aud_ram_sp.sv``,             Functions                      The macro tiling functions are evaluated
``aud_ram_1r1w.sv``                                           during elaboration only, so no test can
                                                              reach them.
``aud_*_pkg.sv``               Functions                      Verilator reports zero for some package
                                                              functions that the units call at run time
                                                              (``tid_to_ac`` from ``aud_ing.sv``), because
                                                              the count is kept at the call.
Every RTL file                 From ```ifndef SYNTHESIS`` to  Assertions, and the random initial contents
                               its ```endif``                 of the RAM models. This code is not built
                                                              into the chip.
=============================  =============================  ==============================================

4. Results
==========

The coverage of each Aoudad-TM unit after the exclusions is given below, from
the ``make coverage`` run of the continuous integration script on the RTL of
release 1.0. Every cover point of ``doc/testplan.rst`` was hit in that run.

==========  =========  =========  ========  ==========  ==========  ========
Unit        Lines      Covered    Lines %   Branches    Covered     Branch %
==========  =========  =========  ========  ==========  ==========  ========
agg         826        818        99.0      324         322         99.4
atf         876        871        99.4      248         245         98.8
bat         565        563        99.6      202         198         98.0
buf         645        644        99.8      244         243         99.6
csr         260        260        100.0     56          56          100.0
fifo        24         24         100.0     14          14          100.0
ing         151        151        100.0     46          46          100.0
ram         30         30         100.0     16          16          100.0
rcp         201        201        100.0     32          32          100.0
all         3578       3562       99.6      1182        1172        99.2
==========  =========  =========  ========  ==========  ==========  ========

The coverage of each Aoudad-RX unit is given below, from a run of the
Aoudad-RX tests alone on Verilator with the checks of ``make coverage`` on
their merged data, before this landing. Every cover point of section 5 of
``doc/rx_testplan.rst`` was hit. Four of the tests failed in that run, all on
the in-order latency bound (README, known issues), and their coverage up to
the failure counts.

==========  =========  =========  ========  ==========  ==========  ========
Unit        Lines      Covered    Lines %   Branches    Covered     Branch %
==========  =========  =========  ========  ==========  ==========  ========
rx_csr      329        329        100.0     96          96          100.0
rx_frag     181        180        99.4      76          74          97.4
rx_in       229        225        98.3      52          51          98.1
rx_out      249        249        100.0     94          94          100.0
rx_reo      611        607        99.3      216         215         99.5
rx_score    244        243        99.6      86          85          98.8
rx_store    50         50         100.0     32          32          100.0
all rx      1893       1883       99.5      652         647         99.2
==========  =========  =========  ========  ==========  ==========  ========

5. Simulator settings
=====================

The Verilator models are built with the default optimisation settings.
Verilator 5.052 can drop the delayed copy of a non-blocking write made inside
a loop that it leaves rolled, so the write acts as a blocking one. The RTL
therefore makes no non-blocking write inside a ``for`` loop, and computes
such vectors in ``always_comb`` and registers them whole. The scheduler that
needed the setting was replaced, and the loops of the other units were
rewritten in this way, so no setting is needed.

6. Run time
===========

The whole continuous integration script (lint, test, elab, mutants,
coverage and formal), with its six targets side by side in eight job slots,
took 47 minutes 39 seconds of wall time on the shared eight-core machine on
the release RTL, with an empty ``HOME``, while a gate-level simulation ran
beside it. The coverage runs of the longest scheduler tests on Verilator
ended last.
