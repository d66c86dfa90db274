=====================================
Aoudad-TM Code Coverage
=====================================

1. Measurement
==============

Line and branch coverage of the RTL is measured with Verilator 5.052 on the
cocotb tests of ``dv/testlist.py``, unit and top-level alike. ``make
coverage`` builds every distinct design of the test list with
``--coverage-line``, runs every test, merges the coverage files of all
tests and writes the per-unit table of section 3 to
``build/coverage/units.txt``. The merged data is kept in
``build/coverage/merged.dat``, the lcov file in
``build/coverage/coverage.info`` and the annotated sources in
``build/coverage/annotated``. A failing test does not stop the merge,
because the coverage it reached before the failure still counts.

The counting rules are listed below.

* A line is a source line that carries at least one coverage point in the
  lcov file, and it is covered when any point on it was reached.
* A branch is one outcome of an ``if``, ``else``, ``case`` item or ``?:``
  operator, as reported by Verilator.
* A line or branch is counted once, however many instances or tests contain
  it, and is covered when any of them reached it.
* Only files under ``rtl/`` are counted. The testbench wrapper and the
  macro models of ``dv/`` are left out.
* Nothing is excluded from the RTL, so assertion code, ``default`` items and
  elaboration-time functions are counted as well.

Note that Verilator places coverage points in procedural code only, so
continuous assignments are not measured. ``aud_top.sv`` holds only
instances and assignments and has no coverage point.

The gate is 90% of lines and 90% of branches.

2. Tests
========

All 42 tests built and ran on Verilator. Forty passed, and the two that
failed (``top_target_fairness`` and ``top_plan_latency``) are the known issues
that fail on the default simulator as well. From a clean build folder the run
took about 10 minutes of wall time with ``JOBS=6``, most of it compiling the
models.

The Verilator build is made with ``-fno-life-post``. Without it, Verilator
5.052 drops the delayed copy of non-blocking writes inside a rolled loop, so a
pipeline of snooped flags written as a loop over its stages (``stale_r`` and
the ``*_fix_r`` vectors of ``aud_atf_decide.sv``) shifts like a chain of
blocking assignments. The scheduler's tests and most top-level tests then
fired scheduler assertions on Verilator alone. A ten-line shift register
written the same way shows the fault. The RTL follows the language standard,
and the default simulator and synthesis treat it correctly.

3. Results
==========

The coverage of each unit, with the unit taken from the file name
(``rtl/aud_<unit>*.sv``), is given below.

==========  =========  =========  ========  ==========  ==========  ========
Unit        Lines      Covered    Lines %   Branches    Covered     Branch %
==========  =========  =========  ========  ==========  ==========  ========
agg         670        668        99.7      254         254         100.0
atf         752        748        99.5      272         269         98.9
bat         582        578        99.3      208         204         98.1
buf         560        559        99.8      208         207         99.5
csr         268        267        99.6      56          56          100.0
fifo        26         26         100.0     14          14          100.0
ing         159        159        100.0     48          48          100.0
pkg         11         4          36.4      0           0           n/a
ram         108        40         37.0      20          16          80.0
rcp         229        229        100.0     40          40          100.0
top         0          0          n/a       0           0           n/a
**All**     **3365**   **3278**   **97.4**  **1120**    **1108**    **98.9**
==========  =========  =========  ========  ==========  ==========  ========

The gate is met overall and by the seven functional units (``agg``,
``atf``, ``bat``, ``buf``, ``csr``, ``ing``, ``rcp``) and ``aud_fifo``.
It is not met by ``pkg`` (36.4% of lines) or by the RAM wrappers
(``ram``, 37.0% of lines and 80.0% of branches). Every line and branch that
the two groups miss belongs to a function of section 4.2, and every line of
run-time logic in the RAM wrappers is covered.

4. Gaps
=======

4.1 Functional units
--------------------

The uncovered lines of the functional units are listed below. Seven of the
nine are ``default`` items of state machines whose states are fully
decoded.

============================  ===============================================
Line                          Contents
============================  ===============================================
``aud_agg_lane.sv:296``       ``default`` of the lane state machine
``aud_agg_sweep.sv:169``      ``default`` of the aging sweep state machine
``aud_atf_pkg.sv:27-30``      Body of ``ac_tid``, see section 4.2
``aud_bat_del.sv:119``        ``default`` of the delete state machine
``aud_bat_rx.sv:151``         ``default`` of the BlockAck receive parser
``aud_bat_walk.sv:194``       ``default`` of the walk state machine
``aud_bat_win.sv:439``        Empty ``default`` of the window update
``aud_buf_walk.sv:336``       ``default`` of the walk state machine
``aud_csr.sv:380``            Write of ``OVERHEAD2`` (radio 2 overhead)
============================  ===============================================

The uncovered branches of the functional units are listed below. Most are
saturation limits of counters that the tests never reach.

==============================  =============================================
Branch                          Condition never seen
==============================  =============================================
``aud_atf_decide.sv:201``       Deficit clamped at the upper bound
``aud_atf_decide.sv:202``       Deficit clamped at the lower bound
``aud_atf_walk.sv:279``         Join whose radios only partly overlap those
                                of a join in flight (``else``)
``aud_bat_del.sv:85``           Take request waiting for its grant in
                                ``D_TAKE`` (``else``)
``aud_bat_rx.sv:192``           Bitmap beat count held at ``BEAT_MAX + 1``
``aud_bat_walk.sv:295``         Output index held at its maximum
``aud_bat_walk.sv:392``         Retry count overflow saturated to all ones
``aud_buf_wbuf.sv:69``          Write buffer age held at ``AGE_MAX``
==============================  =============================================

4.2 Functions
-------------

The remaining misses are in functions, as listed below.

==============================  =============================================
Lines                           Contents
==============================  =============================================
``aud_ram_sp.sv:28-79``         ``macro_depth``, ``macro_width``,
                                ``macro_area`` and ``best_kind``
``aud_ram_1r1w.sv:28-65``       The same four functions for the dual-port
                                wrapper
``aud_pkg.sv:115-118``          Body of ``tid_to_ac``
``aud_pkg.sv:124-126``          Body of ``win_size``
``aud_atf_pkg.sv:27-30``        Body of ``ac_tid``
==============================  =============================================

The RAM functions select the macro tiling and are evaluated only during
elaboration, so no test can reach them. This accounts for 68 of the 108
lines and the 4 branches that ``ram`` misses. The package functions are
reported as never reached although the units call them at run time (for
example ``aud_ing.sv:167``, which is covered). Their zero counts are a
limit of the measurement and not a gap in the tests.
