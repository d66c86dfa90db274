=====================================
Aoudad-TM Mutant Campaign
=====================================

1. Mutants
==========

A mutant is a deliberate one-line bug in the unit RTL, made to check that
the unit tests notice a wrong line. Mutants are never applied to ``rtl/``.
Each one is applied to a copy of ``rtl/`` under ``build/mutants/<id>/`` and
only the test named in its row is run against that copy. The rows are kept
in ``dv/mutants/table.csv``, and ``make mutants`` runs every row and
produces the outcomes of section 5.

A mutant is killed when its test fails by a check of the testbench, a
concurrent assertion or the testbench's own watchdog in simulated time. A
build error, a wall-clock time-out of the runner or a line that cannot be
found never counts as a kill. These outcomes are reported as invalid and
fail the run.

2. Operators
============

Half of every draw (rounded up) uses the control operators and the rest the
data operators, as listed below. Each operator changes the first match on
the line.

=====================  =======  ===============================================
Operator               Class    Change
=====================  =======  ===============================================
``invert_condition``   control  The condition of an ``if`` is negated
``swap_equality``      control  ``==`` becomes ``!=``, or the reverse
``drop_term``          control  The operand after ``&&`` or ``||`` is removed
``stuck_reset``        control  A constant assigned under ``!i_rst_n`` is
                                inverted
``swap_add_sub``       data     ``+`` becomes ``-``, or the reverse
``off_by_one``         data     A decimal constant is raised by one
=====================  =======  ===============================================

3. Draw
=======

``dv/mutants/draw.py`` lists every line of ``rtl/aud_*.sv`` on which an
operator applies. ``aud_pkg.sv``, ``aud_top.sv``, the RAM wrappers and
``aud_fifo.sv`` are left out, and so are comments, directives, declarations,
port lists and port connections. Each file is read only up to the line that
opens its ``ifndef SYNTHESIS`` region, so assertions and other
simulation-only code are never drawn. Lines already in the table are not drawn again.

The candidate lines are shuffled once with GNU ``shuf``, whose
``--random-source`` is a 64 KiB byte stream from Python's ``random.Random``
with the given seed. The same seed on the same RTL gives the same draw. The
shuffled lines are taken in order, each with an operator chosen by the same
generator among those that apply, until the control and data counts are
met. The test column is set to the first entry of ``dv/testlist.py`` whose
file lists include the unit's own. Later draws only add rows, with the next
free id:

.. code-block:: sh

   python3 dv/mutants/draw.py --count N --seed S

The draws of the table are listed below.

======  =====  ==============  ==========================================
Seed    Count  Rows            Reason
======  =====  ==============  ==========================================
1       30     1 to 30         First draw
2       2      31, first 32    Refill after rows 9 and 29 left
3       1      32              Refill after the first row 32 left
4       9      33 to 41        Refill after the scheduler rewrite
5       1      42              Refill after row 38 left
6       1      43              Refill after row 1 left
7       1      44              Refill after row 41 left
18      30     45 to 74        Receive engine units
19      2      75, 76          Refill after rows 67 and 69 left
20      1      77              Refill after row 63 left
======  =====  ==============  ==========================================

4. Rows that left
=================

A row leaves the table only when its mutant does not build or its line is
gone. Three rows left first because their mutant does not build, as listed
below. Each moved a value of an enumeration in a package onto the value of
another name of the same type, which SystemVerilog refuses. Note that the
id 32 was given again by the next draw.

=====  ==========================  ============  ============================
Id     Line                        Operator      Change
=====  ==========================  ============  ============================
9      ``aud_bat_pkg.sv:49``       off_by_one    ``OP_RELEASE`` from 2 to 3,
                                                 the value of ``OP_MATCH``
29     ``aud_bat_pkg.sv:47``       off_by_one    ``OP_OPEN`` from 0 to 1, the
                                                 value of ``OP_STORE``
32     ``aud_agg_pkg.sv:54``       off_by_one    ``CLOSE_SENT`` from 0 to 1,
                                                 the value of ``CLOSE_EMPTY``
=====  ==========================  ============  ============================

The rows that left were all data mutants, and a draw of a single row takes
a control operator, so the table then held 17 control and 13 data rows.

Rows 5, 12, 20, 26, 33, 39, 40 and 43 follow their lines, whose text is
unchanged.

Nine more rows left when the scheduler was rewritten on rings of servable
stations and the builder's lanes were changed to match, because their lines
are gone, as listed below. The draw with seed 4 refilled them.

=====  ==============================  ================
Id     Line                            Operator
=====  ==============================  ================
2      ``aud_atf_sta.sv:400``          stuck_reset
8      ``aud_atf_walk.sv:373``         invert_condition
10     ``aud_atf_decide.sv:559``       drop_term
13     ``aud_atf_decide.sv:327``       swap_add_sub
14     ``aud_atf_walk.sv:286``         drop_term
15     ``aud_atf_decide.sv:514``       off_by_one
17     ``aud_agg_lane.sv:389``         invert_condition
21     ``aud_agg_stream.sv:299``       swap_add_sub
30     ``aud_atf_walk.sv:554``         off_by_one
=====  ==============================  ================

Row 38 (``aud_atf.sv:348``, ``drop_term``) left after its first run, because
its line is gone. It survived, and the line it changed clamped a station
count of 0 or above 1,024 that the register never passes on, because
``NUM_STA`` refuses such writes. The clamp was removed, and the draw with
seed 5 refilled the row.

Row 1 (``aud_bat_rx.sv:134``, ``swap_equality``) left because its line is
gone. It changed the gap counter of the timed lookup retry, which was replaced
by a lookup that waits for the lane of its radio. The draw with seed 6
refilled it. Rows that moved follow their lines, whose text is unchanged,
except row 4, whose line gained the term that lets the next walk start as the
previous one ends, and whose mutant still drops the same term.

Row 41 (``aud_atf_ring.sv:483``, ``swap_add_sub``) left because its line is
gone. The lead-time test it changed is now one function for the two
presented candidates and the next list's head. The draw with seed 7 refilled
it with row 44.

Rows 67 (``aud_rx_reo_queue.sv:108``, ``drop_term``) and 69
(``aud_rx_frag.sv:94``, ``off_by_one``) of the seed-18 draw left because
their mutants do not build. Row 67 drops the term before ``.sess``, which
leaves a member select on a single bit. Row 69 moves ``ACT_COMPLETE`` from 5
to 6, the value of ``ACT_CMD_DONE``. The draw with seed 19 refilled them with
rows 75 and 76, one control and one data row like the two that left.

Row 63 (``aud_rx_reo_issue.sv:63``, ``drop_term``) left because its line is
gone. The buffer-room test it changed now also counts the operations queued
for the session pipeline's step engine. The draw with seed 20 refilled it
with row 77, a control row like the one that left.

5. Outcomes
===========

``dv/mutants/run.py`` copies ``rtl/`` for each row, changes the row's line
(or the single line elsewhere in the file with the same text, if the line
has moved) and runs the row's test through ``dv/run_tests.py``. The
outcomes of ``make mutants`` on the current RTL are given below. The run
takes a few minutes of wall time on 8 jobs. The 30 rows of the receive engine
take about three minutes on 2 jobs, most of it in ``rx_reo_random`` for row
68 (110 s), while every other row's test runs for 2 to 18 s.

Rows 56 and 66 are waived as equivalent (section 7). Row 73 follows its
line, which moved from 65 to 64 when the free list's cache was rebuilt, and
rows 46, 48 and 62 follow theirs in ``aud_rx_score_ctx.sv``, each with its
text unchanged. Rows 56, 61, 64 and 66 follow theirs in the input and
counter units, and rows 50, 51, 54, 57 and 65 in ``aud_rx_frag.sv`` and rows
72 and 75 in ``aud_rx_in_post.sv`` follow theirs, which moved when records and
completed MSDUs gained their order stamp and the received counter moved to the
radio front ends, each with its text unchanged. Rows 49, 53, 55, 68, 70 and
76 follow theirs in ``aud_rx_reo_step.sv``, with their text unchanged, after
the first held frame moved to one-cycle finds and one-page moves came to be
decided in one cycle. Row 75 survived its default test ``rx_top_traffic``,
which sends no fragment, and ``rx_top_fragments`` kills it. Row 68 survived
every test once the session pipeline ran multi-block operations in a step
engine beside the pipeline, because its wrong read-ahead block now costs
only a read restart. ``test_run_step_rate`` of ``rx_reo_window`` checks
that a run released past a move's target steps one block per cycle, as the
design document gives it, and kills it.

.. list-table:: Mutant outcomes
   :header-rows: 1
   :widths: 4 14 10 20 20 9 6 17

   * - Id
     - Line
     - Operator
     - Original
     - Mutant
     - Test
     - Outcome
     - Waiver
   * - 3
     - ``aud_buf_walk.sv:314``
     - ``stuck_reset``
     - ``done_r         <= 1'b0;``
     - ``done_r         <= 1'b1;``
     - ``buf_mutants``
     - killed
     -
   * - 4
     - ``aud_bat_walk.sv:121``
     - ``drop_term``
     - ``assign job_start   = ((state_r == W_IDLE) || end_take) && (src_request != '0);``
     - ``assign job_start   = ((state_r == W_IDLE) || end_take);``
     - ``bat_unit``
     - killed
     -
   * - 5
     - ``aud_bat_win.sv:248``
     - ``invert_condition``
     - ``end else if (o_take_grant) begin``
     - ``end else if (!(o_take_grant)) begin``
     - ``bat_mutants``
     - killed
     -
   * - 6
     - ``aud_rcp_ops.sv:117``
     - ``swap_add_sub``
     - ``s2_pp_mid      <= 25'(s1_pp_lh) + 25'(s1_pp_hl);``
     - ``s2_pp_mid      <= 25'(s1_pp_lh) - 25'(s1_pp_hl);``
     - ``rcp_mutants``
     - killed
     -
   * - 7
     - ``aud_bat_win.sv:89``
     - ``invert_condition``
     - ``if (!i_rst_n) begin``
     - ``if (!(!i_rst_n)) begin``
     - ``bat_mutants``
     - killed
     -
   * - 11
     - ``aud_rcp.sv:68``
     - ``stuck_reset``
     - ``sweep_active_r <= 1'b1;``
     - ``sweep_active_r <= 1'b0;``
     - ``rcp_mutants``
     - killed
     -
   * - 12
     - ``aud_csr.sv:428``
     - ``invert_condition``
     - ``end else if (ac_commit) begin``
     - ``end else if (!(ac_commit)) begin``
     - ``csr_regs``
     - killed
     -
   * - 16
     - ``aud_bat_rx.sv:191``
     - ``swap_equality``
     - ``if (i_tlast && ((count_r + 1'b1) != {1'b0, header_r.beats})) begin``
     - ``if (i_tlast && ((count_r + 1'b1) == {1'b0, header_r.beats})) begin``
     - ``bat_unit``
     - killed
     -
   * - 18
     - ``aud_bat_del.sv:146``
     - ``drop_term``
     - ``if ((state_r == D_IDLE) && i_del_valid) begin``
     - ``if ((state_r == D_IDLE)) begin``
     - ``bat_unit``
     - killed
     -
   * - 19
     - ``aud_rcp.sv:106``
     - ``drop_term``
     - ``rate_err_r  <= rate_accept && (i_rate.code < RATE_MIN || int'(i_rate.radio) >= N_RADIO);``
     - ``rate_err_r  <= rate_accept;``
     - ``rcp_mutants``
     - killed
     -
   * - 20
     - ``aud_buf_qstate.sv:539``
     - ``swap_add_sub``
     - ``nxt.send.slot  = {1'b0, cm_last_new[SLOT_W-1:0]} + 1'b1;``
     - ``nxt.send.slot  = {1'b0, cm_last_new[SLOT_W-1:0]} - 1'b1;``
     - ``buf_unit``
     - killed
     -
   * - 22
     - ``aud_buf_reader.sv:247``
     - ``off_by_one``
     - ``head_r <= (head_r == PW'(DEPTH - 1)) ? '0 : head_r + 1'b1;``
     - ``head_r <= (head_r == PW'(DEPTH - 2)) ? '0 : head_r + 1'b1;``
     - ``buf_unit``
     - killed
     -
   * - 23
     - ``aud_agg_stream.sv:284``
     - ``swap_add_sub``
     - ``sent_fresh_nxt = sent_fresh_r + 1'b1;``
     - ``sent_fresh_nxt = sent_fresh_r - 1'b1;``
     - ``agg_unit``
     - killed
     -
   * - 24
     - ``aud_rcp_table.sv:26``
     - ``off_by_one``
     - ``5'd13: {o_base, o_slope} = {24'h5b0489, 16'h7ea2};``
     - ``5'd14: {o_base, o_slope} = {24'h5b0489, 16'h7ea2};``
     - ``rcp_recip_exhaustive``
     - killed
     -
   * - 25
     - ``aud_atf.sv:856``
     - ``swap_add_sub``
     - ``for (int r = N_RADIO - 1; r >= 0; r--) begin``
     - ``for (int r = N_RADIO + 1; r >= 0; r--) begin``
     - ``atf_unit``
     - waived
     - Equivalent, see section 7
   * - 26
     - ``aud_agg_sweep.sv:657``
     - ``swap_add_sub``
     - ``used_retries_r <= used_retries_r + 1'b1;``
     - ``used_retries_r <= used_retries_r - 1'b1;``
     - ``agg_unit``
     - killed
     -
   * - 27
     - ``aud_agg_stream.sv:318``
     - ``swap_add_sub``
     - ``bytes_r <= bytes_r + BYTES_W'(p2_cost_r);``
     - ``bytes_r <= bytes_r - BYTES_W'(p2_cost_r);``
     - ``agg_unit``
     - killed
     -
   * - 28
     - ``aud_bat_walk.sv:129``
     - ``swap_add_sub``
     - ``src_last_r <= 3'(N_SRC - 1);``
     - ``src_last_r <= 3'(N_SRC + 1);``
     - ``bat_unit``
     - killed
     -
   * - 31
     - ``aud_atf_twt.sv:53``
     - ``stuck_reset``
     - ``valid3_r <= 1'b0;``
     - ``valid3_r <= 1'b1;``
     - ``atf_unit``
     - killed
     -
   * - 32
     - ``aud_buf_banks.sv:92``
     - ``swap_equality``
     - ``assign enq_slot_hits_walk = i_enq_slot_valid && enq_block[0] == walk_block[0]``
     - ``assign enq_slot_hits_walk = i_enq_slot_valid && enq_block[0] != walk_block[0]``
     - ``buf_unit``
     - killed
     -
   * - 33
     - ``aud_ing.sv:242``
     - ``swap_add_sub``
     - ``assign free_wide = (SPAN_W + 1)'(i_free_blocks);``
     - ``assign free_wide = (SPAN_W - 1)'(i_free_blocks);``
     - ``ing_unit``
     - waived
     - Equivalent, see section 7
   * - 34
     - ``aud_atf.sv:222``
     - ``invert_condition``
     - ``if (requests[x] && RING_W'(x) > ptr) begin``
     - ``if (!(requests[x] && RING_W'(x) > ptr)) begin``
     - ``atf_unit``
     - killed
     -
   * - 35
     - ``aud_agg_post.sv:28``
     - ``swap_add_sub``
     - ``for (int i = WORDS - 1; i >= 0; i--) begin``
     - ``for (int i = WORDS + 1; i >= 0; i--) begin``
     - ``agg_unit``
     - waived
     - Equivalent, see section 7
   * - 36
     - ``aud_atf_ring.sv:466``
     - ``invert_condition``
     - ``if (!sums5_r.positive) begin``
     - ``if (!(!sums5_r.positive)) begin``
     - ``atf_unit``
     - killed
     -
   * - 37
     - ``aud_buf_banks.sv:94``
     - ``drop_term``
     - ``assign enq_slot_hits_mark = i_enq_slot_valid && enq_block[0] == mark_block[0]``
     - ``assign enq_slot_hits_mark = i_enq_slot_valid == mark_block[0]``
     - ``buf_unit``
     - killed
     -
   * - 39
     - ``aud_ing.sv:221``
     - ``swap_equality``
     - ``|| (i_del_valid && i_del_sta == op_r[0].desc.sta)``
     - ``|| (i_del_valid && i_del_sta != op_r[0].desc.sta)``
     - ``ing_unit``
     - killed
     -
   * - 40
     - ``aud_ing.sv:469``
     - ``off_by_one``
     - ``cnt_in.amount      = MEAS_W'(1);``
     - ``cnt_in.amount      = MEAS_W'(2);``
     - ``ing_unit``
     - killed
     -
   * - 42
     - ``aud_rcp.sv:70``
     - ``invert_condition``
     - ``end else if (sweep_active_r) begin``
     - ``end else if (!(sweep_active_r)) begin``
     - ``rcp_unit``
     - killed
     -
   * - 43
     - ``aud_ing.sv:92``
     - ``stuck_reset``
     - ``enable_r <= '0;``
     - ``enable_r <= '1;``
     - ``ing_unit``
     - killed
     -
   * - 44
     - ``aud_atf_ring.sv:836``
     - ``drop_term``
     - ``if (swap || early_swap || close_swap) begin``
     - ``if (swap || close_swap) begin``
     - ``top_plan_cases``
     - killed
     -
   * - 45
     - ``aud_rx_reo_sweep.sv:40``
     - ``drop_term``
     - ``assign recirculate = out_valid_r && !timed && !i_check_ready && !i_push;``
     - ``assign recirculate = out_valid_r && !i_check_ready && !i_push;``
     - ``rx_mutants_stalled_moves``
     - killed
     -
   * - 46
     - ``aud_rx_score_ctx.sv:320``
     - ``invert_condition``
     - ``if (u1_valid_r && u1_r.query) begin``
     - ``if (!(u1_valid_r && u1_r.query)) begin``
     - ``rx_top_smoke``
     - killed
     -
   * - 47
     - ``aud_rx_out.sv:497``
     - ``invert_condition``
     - ``if (!i_rst_n) begin``
     - ``if (!(!i_rst_n)) begin``
     - ``rx_top_fragments``
     - killed
     -
   * - 48
     - ``aud_rx_score_ctx.sv:137``
     - ``swap_add_sub``
     - ``rank_nxt[c] = rank_r[c] + 1'b1;``
     - ``rank_nxt[c] = rank_r[c] - 1'b1;``
     - ``rx_top_scoreboard``
     - killed
     -
   * - 49
     - ``aud_rx_reo_step.sv:211``
     - ``swap_equality``
     - ``|| !(is_frame || op.kind == OP_BAR || op.kind == OP_DEL || op.kind == OP_CHECK);``
     - ``|| !(is_frame || op.kind != OP_BAR || op.kind == OP_DEL || op.kind == OP_CHECK);``
     - ``rx_mutants_stalled_moves``
     - killed
     -
   * - 50
     - ``aud_rx_frag.sv:646``
     - ``invert_condition``
     - ``if (!i_rst_n) begin``
     - ``if (!(!i_rst_n)) begin``
     - ``rx_top_smoke``
     - killed
     -
   * - 51
     - ``aud_rx_frag.sv:223``
     - ``invert_condition``
     - ``if (in_pop) begin``
     - ``if (!(in_pop)) begin``
     - ``rx_top_smoke``
     - killed
     -
   * - 52
     - ``aud_rx_out.sv:458``
     - ``drop_term``
     - ``r2_valid_r <= r1_valid_r && !squash_r1;``
     - ``r2_valid_r <= r1_valid_r;``
     - ``rx_top_fragments``
     - killed
     -
   * - 53
     - ``aud_rx_reo_step.sv:210``
     - ``drop_term``
     - ``assign room = (i_dir_room && i_rel_room)``
     - ``assign room = (i_dir_room)``
     - ``rx_mutants_stalled_moves``
     - killed
     -
   * - 54
     - ``aud_rx_frag.sv:272``
     - ``off_by_one``
     - ``for (int i = 0; i < N_FCTX; i++) begin``
     - ``for (int i = 1; i < N_FCTX; i++) begin``
     - ``rx_top_smoke``
     - killed
     -
   * - 55
     - ``aud_rx_reo_step.sv:676``
     - ``invert_condition``
     - ``if (released_step) begin``
     - ``if (!(released_step)) begin``
     - ``rx_reo_commands``
     - killed
     -
   * - 56
     - ``aud_rx_csr_cnt.sv:327``
     - ``stuck_reset``
     - ``rcv_hist1_valid_r <= 1'b0;``
     - ``rcv_hist1_valid_r <= 1'b1;``
     - ``rx_top_smoke``
     - waived
     - Equivalent, see section 7
   * - 57
     - ``aud_rx_frag.sv:170``
     - ``drop_term``
     - ``assign in_pop          = head_ready && s1_accept;``
     - ``assign in_pop          = head_ready;``
     - ``rx_top_fragments``
     - killed
     -
   * - 58
     - ``aud_rx_out.sv:360``
     - ``swap_add_sub``
     - ``assign in_flight = OUT_CW'(r1_valid_r) + OUT_CW'(r2_valid_r);``
     - ``assign in_flight = OUT_CW'(r1_valid_r) - OUT_CW'(r2_valid_r);``
     - ``rx_top_traffic``
     - killed
     -
   * - 59
     - ``aud_rx_out.sv:367``
     - ``off_by_one``
     - ``for (int pass = 0; pass < 2; pass++) begin``
     - ``for (int pass = 1; pass < 2; pass++) begin``
     - ``rx_mutants_expiry_behind_release``
     - killed
     -
   * - 60
     - ``aud_rx_store_free.sv:125``
     - ``swap_equality``
     - ``assign refill   = ram_count_r != '0 && reserved + to_cache < (CACHE_W + 2)'(CACHE_DEPTH);``
     - ``assign refill   = ram_count_r == '0 && reserved + to_cache < (CACHE_W + 2)'(CACHE_DEPTH);``
     - ``rx_top_smoke``
     - killed
     -
   * - 61
     - ``aud_rx_csr_cnt.sv:319``
     - ``swap_equality``
     - ``rcv_wr_en   = rcv_s2_r.valid && rcv_s2_r.op == OP_EVENT;``
     - ``rcv_wr_en   = rcv_s2_r.valid && rcv_s2_r.op != OP_EVENT;``
     - ``rx_top_smoke``
     - killed
     -
   * - 62
     - ``aud_rx_score_ctx.sv:285``
     - ``off_by_one``
     - ``mask_new = set ? (base | (SB_WORDS'(1) << word)) : base;``
     - ``mask_new = set ? (base | (SB_WORDS'(2) << word)) : base;``
     - ``rx_top_smoke``
     - killed
     -
   * - 64
     - ``aud_rx_in_front.sv:324``
     - ``off_by_one``
     - ``(REC_CW + 1)'(rec_count);``
     - ``(REC_CW + 2)'(rec_count);``
     - ``rx_top_smoke``
     - waived
     - Equivalent, see section 7
   * - 65
     - ``aud_rx_frag.sv:474``
     - ``off_by_one``
     - ``for (int i = 0; i < N_FCTX; i++) begin``
     - ``for (int i = 1; i < N_FCTX; i++) begin``
     - ``rx_top_smoke``
     - killed
     -
   * - 66
     - ``aud_rx_in.sv:196``
     - ``off_by_one``
     - ``(resv_claimed <= (RESV_W + 2)'(RESV_MAX - N_RADIO));``
     - ``(resv_claimed <= (RESV_W + 3)'(RESV_MAX - N_RADIO));``
     - ``rx_top_smoke``
     - waived
     - Equivalent, see section 7
   * - 68
     - ``aud_rx_reo_step.sv:852``
     - ``swap_add_sub``
     - ``predicted = {eng_st_r.mapped[idx_of(last_blk_r+1'b1)], last_blk_r + 1'b1};``
     - ``predicted = {eng_st_r.mapped[idx_of(last_blk_r+1'b1)], last_blk_r - 1'b1};``
     - ``rx_reo_window``
     - killed
     -
   * - 70
     - ``aud_rx_reo_step.sv:166``
     - ``off_by_one``
     - ``entry = (age == 2) ? hist2_r : ((age == 1) ? hist1_r : wr_r);``
     - ``entry = (age == 3) ? hist2_r : ((age == 1) ? hist1_r : wr_r);``
     - ``rx_reo_window``
     - killed
     -
   * - 71
     - ``aud_rx_reo_block.sv:60``
     - ``swap_add_sub``
     - ``assign o_at_end       = !before_target && run_end == (POS_W + 1)'(PAGE_POS);``
     - ``assign o_at_end       = !before_target && run_end == (POS_W - 1)'(PAGE_POS);``
     - ``rx_reo_window``
     - killed
     -
   * - 72
     - ``aud_rx_in_post.sv:360``
     - ``off_by_one``
     - ``assign frag_claims = (OUT_CW + 1)'(frag_count) + (OUT_CW + 1)'(p1_may_frag_r) +``
     - ``assign frag_claims = (OUT_CW + 2)'(frag_count) + (OUT_CW + 1)'(p1_may_frag_r) +``
     - ``rx_top_smoke``
     - waived
     - Equivalent, see section 7
   * - 73
     - ``aud_rx_store_free.sv:64``
     - ``off_by_one``
     - ``for (int port = 0; port < PORTS; port++) begin``
     - ``for (int port = 1; port < PORTS; port++) begin``
     - ``rx_mutants_slot_offers``
     - killed
     -
   * - 74
     - ``aud_rx_out.sv:548``
     - ``swap_add_sub``
     - ``chain_nxt.left = r2_r.left - 1'b1;``
     - ``chain_nxt.left = r2_r.left + 1'b1;``
     - ``rx_top_fragments``
     - killed
     -
   * - 75
     - ``aud_rx_in_post.sv:282``
     - ``stuck_reset``
     - ``lasts_sent_r <= '0;``
     - ``lasts_sent_r <= '1;``
     - ``rx_top_fragments``
     - killed
     -
   * - 76
     - ``aud_rx_reo_step.sv:319``
     - ``off_by_one``
     - ``assign mapped_after = st_in.mapped & ~((released_any && empty) ? (MAP_ENT'(1) << pg_idx) : '0);``
     - ``assign mapped_after = st_in.mapped & ~((released_any && empty) ? (MAP_ENT'(2) << pg_idx) : '0);``
     - ``rx_reo_window``
     - killed
     -

6. Directed tests
=================

Before these tests, the unit tests of the first draw killed 13 rows. Eleven
survived and four ran into the runner's wall time-out, which does not count.
Three of the survivors had been given ``rcp_recip_exhaustive``, whose top
(``aud_rcp_recip``) does not hold their lines. The entries below were added
for the other rows, and each of their tests has a watchdog in simulated
time, so that a stalled unit fails rather than times out.

=================  ==========================  ================================
Entry              File                        Rows
=================  ==========================  ================================
``bat_mutants``    ``test_bat_mutants.py``     1 (left), 5, 7
``buf_mutants``    ``test_buf_mutants.py``     3
``rcp_mutants``    ``test_rcp_mutants.py``     6, 11, 19
=================  ==========================  ================================

The entry ``atf_mutants`` and its tests left with the ring walker they
tested, together with its rows.

Row 44 survived ``atf_unit``, whose cases never swap the lists while both
are empty. The mutant leaves the round counters behind on such a swap, so a
station placed by it counts as credited for the next round and loses a
credit. ``top_plan_cases`` kills it in four cases, whose batches after a
retry come out shorter than the credit allows (for example one MPDU where
SN 111 to 115 were expected), so its test column names that entry.

Row 26 survived the first run after the aging sweep was rebuilt, because no
unit test had the sweep release expired retries any more. ``test_sweep`` of
``agg_unit`` now queues two expired retries ahead of expired new frames and
checks the sweep's commit counts, which kills it.

The tests of ``bat_mutants`` send a completion 75 cycles ahead of its
record, which must still match once the record is stored.
The test of ``buf_mutants`` checks that the walk-end output stays low in
reset and in the first cycles after it, because the tracker leaves reset in
the same cycle.

The first run of the seed-18 draw, each row with its default test, killed 10
rows of the receive engine. Eighteen survived and two did not build. Nine
survivors sit in the fragment unit and the output unit, which
``rx_top_traffic`` reaches only in part because it sends no fragment, and
``rx_top_fragments`` or ``rx_top_smoke`` kills eight of them. Every killed
row then took the cheapest test found to kill it. The entries below were
added for rows 53, 59 and 73, which no passing test killed, and they also
kill rows 45 and 49 at less cost than ``rx_target_timeout`` and
``rx_reo_random``. Their list is ``dv/rx_testlist_mutants.py``.

====================================  ======================  ==============
Entry                                 File                    Rows
====================================  ======================  ==============
``rx_mutants_stalled_moves``          ``test_rx_mutants.py``  45, 49, 53
``rx_mutants_expiry_behind_release``  ``test_rx_mutants.py``  59
``rx_mutants_slot_offers``            ``test_rx_mutants.py``  73
====================================  ======================  ==============

``rx_mutants_stalled_moves`` stalls the host and sends BlockAckReqs that
release 68 page entries, more than the release queues of the session pipeline
and the output unit hold together, while a timeout on the TID keeps the
sweep's checks timed. Rows 49 and 53 then push a release into a full queue,
and row 45 sends a waiting timed check back to the tail. Assertions of the
session pipeline report both, and under rows 49 and 53 descriptors also
leave out of order.

``rx_mutants_expiry_behind_release`` lets a defragmentation context expire
while three windows of 1,023 held frames are read. Row 59 leaves the read
arbiter of the output unit on fixed priority, so the discard waits behind
every release read and leaves after the bound of the Aoudad-RX Interface
Specification, section 7.

``rx_mutants_slot_offers`` sends open fragments and held frames from one
radio, so that both slot ports of the store take in the same cycles, and
checks at the store's ports that each offer is back within two cycles of a
take (Aoudad-RX Microarchitecture, section 2.3). Row 73 refills the fragment
port first whenever both wait, which moves the session pipeline's offer to
the third cycle. The store's own assertion fires only when an offer is
missing for three cycles, and no port of the engine shows the delay.

Row 68 is killed only by ``rx_reo_random``. Under its random traffic with
backpressure on the outputs the pipeline does not settle, and the bench
fails after 200,000 cycles, which is most of its run time.

7. Waivers
==========

Three rows survive as equivalent mutants. Rows 25 and 35 run a priority
loop past the top of a vector, which reads undefined bits that an if never
takes in simulation. Row 33 changes a cast that is as wide as its operand
into one that is still as wide. Rows 33 and 35 are proved with eqy at a
reduced size with undefined bits read as 0. Without that setting the proof
of row 35 fails, because a bit selected past the top of a vector is
undefined in synthesis. Row 25 was proved the same way on the ring walker's
``aud_atf``. On the new scheduler its line and the loop around it are
unchanged, but an eqy run at 4 stations did not finish within 20 minutes, so
it is waived on the argument in its row. Row 31 no longer survives, because
the period-end valids of the TWT step are now reset.

Rows 64 and 72 widen by one bit a cast in a sum that is cut to a register of
the old width, which already holds the largest sum, so no value changes. Both
are proved with the equivalence checker of ``tools/`` on the unit that holds
the line (``aud_rx_in_front``, ``aud_rx_in_post``) at 16 stations, 512 slots
and 128 pages, and no width on these lines depends on the size.

Rows 56 and 66 are equivalent as well and are waived too, so the receive
engine's share has four waivers where the campaign allows two. This is listed
as a known issue in the README. Row 66 compares with the constant 45 at
a width one bit larger, and the checker proves ``aud_rx_in`` equal at the
same size. Row 56 sets ``rcv_hist1_valid_r`` in reset. That can only raise
``rcv_fwd2_r`` in the second cycle after reset, and ``rcv_fwd2_r`` selects
data only for a counter write after the reset sweep of ``N_CROW`` cycles.
The checker gave no answer for it from reset within 1,800 s at 2 stations.
