// ============================================================================
// aud_atf_walk.sv  Ring walker issue and ring state
// ============================================================================

module aud_atf_walk
  import aud_pkg::*;
  import aud_atf_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    input ac_cfg_t [N_AC-1:0] i_ac_cfg,
    input logic    [US_W-1:0] i_now_us,

    // Station entry writes
    input logic               i_cfg_wr_valid,
    input logic   [STA_W-1:0] i_cfg_wr_sta,
    input sched_t             i_cfg_wr,
    input logic               i_del_valid,
    input logic   [STA_W-1:0] i_del_sta,

    // Queue events
    input logic   i_bl_valid,
    input queue_t i_bl_queue,
    input logic   i_bl_nonempty,
    input logic   i_busy_valid,
    input queue_t i_busy_queue,
    input logic   i_busy,

    // Ring joins
    input  logic  i_join_valid,
    output logic  o_join_ready,
    input  join_t i_join,

    // Deficit charge and correction
    input  logic     i_charge_valid,
    output logic     o_charge_ready,
    input  def_upd_t i_charge,
    input  logic     i_corr_valid,
    output logic     o_corr_ready,
    input  def_upd_t i_corr,

    // Staged candidates
    input  logic    [N_RING-1:0][N_SLOT-1:0]            i_slot_valid,
    input  logic    [N_RING-1:0][N_SLOT-1:0][STA_W-1:0] i_slot_sta,
    output logic                                        o_push_valid,
    output logic    [RING_W-1:0]                        o_push_ring,
    output staged_t                                     o_push,
    output logic                                        o_upd_valid,
    output logic    [RING_W-1:0]                        o_upd_ring,
    output logic    [ STA_W-1:0]                        o_upd_sta,
    output logic    [ DEF_W-1:0]                        o_upd_deficit
);

  localparam int LAST = WALK_LAST;
  localparam int UPD_W = $bits(def_upd_t);
  localparam int PEND_W = 3;

  // Arrays read with a ring or radio number span every code of that number,
  // so that no read can pass their end
  localparam int RINGS = 1 << RING_W;
  localparam int RADIOS = 1 << RADIO_W;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  logic                                  init_done;

  // RAM data and writes
  def_entry_t [ RADIOS-1:0]              def_rd;
  logic       [ RADIOS-1:0][  STA_W-1:0] next_rd;
  sched_t                                sched_rd;
  logic       [  N_TID-1:0]              bl_rd;
  logic       [  N_TID-1:0]              busy_rd;
  logic       [N_RADIO-1:0]              def_we;
  logic       [N_RADIO-1:0][RINGA_W-1:0] def_waddr;
  def_entry_t [N_RADIO-1:0]              def_wdata;
  logic       [N_RADIO-1:0]              next_we;
  logic       [N_RADIO-1:0][RINGA_W-1:0] next_waddr;
  logic       [N_RADIO-1:0][  STA_W-1:0] next_wdata;

  // Ring state
  logic       [  RINGS-1:0][ STAN_W-1:0] count_r;
  logic       [  RINGS-1:0][  STA_W-1:0] tail_r;
  logic       [  RINGS-1:0][  STA_W-1:0] succ_r;
  logic       [  RINGS-1:0]              succ_ok_r;
  logic       [  RINGS-1:0][ROUND_W-1:0] round_r;
  logic       [  RINGS-1:0][ STAN_W-1:0] dry_r;
  logic       [  RINGS-1:0][ STAN_W-1:0] since_r;

  // Adjustments and joins
  logic                                  charge_full;
  logic                                  corr_full;
  logic                                  charge_empty;
  logic                                  corr_empty;
  logic       [        1:0]              charge_count_unused;
  logic       [        1:0]              corr_count_unused;
  def_upd_t                              charge_head;
  def_upd_t                              corr_head;
  logic                                  charge_pop;
  logic                                  corr_pop;
  logic                                  corr_first_r;
  logic                                  adj_valid;
  logic                                  adj_from_corr;
  def_upd_t                              adj_head;
  logic                                  adj_go;
  logic                                  join_started_r;
  logic       [   N_AC-1:0]              join_left_r;
  logic       [   N_AC-1:0]              join_acs;
  logic       [   AC_W-1:0]              join_ac;
  logic       [   N_AC-1:0]              join_rest;
  logic                                  join_skip;
  logic                                  join_go;
  logic                                  join_step;
  logic                                  join_dup;
  logic                                  join_wait;

  // Visits
  walk_op_t   [     LAST:1]              ops;
  walk_op_t                              issue_r;
  logic                                  rd_en_r;
  logic       [   AC_W-1:0]              rd_ac_r;
  logic       [  STA_W-1:0]              rd_sta_r;
  walk_op_t   [     LAST:0]              flight;
  walk_op_t                              issue;
  logic       [  STA_W-1:0]              link2;
  logic                                  follow;
  logic       [ RING_W-1:0]              follow_ring;
  logic       [ N_RING-1:0][ PEND_W-1:0] pend;
  logic       [ N_RING-1:0]              avail;
  logic       [  RINGS-1:0][  STA_W-1:0] next_sta;
  logic       [ N_RING-1:0]              need;
  logic       [ N_RING-1:0]              need_empty;
  logic                                  visit_go;
  logic       [ RING_W-1:0]              visit_ring;
  logic       [ RING_W-1:0]              rr_r;

  // Decision
  walk_op_e                              dec_kind;
  logic       [   AC_W-1:0]              dec_ac;
  logic       [  STA_W-1:0]              dec_sta;
  logic                                  dec_followed;
  logic       [ RING_W-1:0]              dec_ring;
  logic                                  dec_stale;
  logic                                  dec_leave;
  logic                                  dec_found;
  logic                                  dec_stage;
  logic       [  STA_W-1:0]              dec_succ;
  logic       [N_RADIO-1:0]              dec_joined;
  logic       [N_RADIO-1:0]              live_inc;
  logic       [N_RADIO-1:0]              live_dec;
  logic       [  RINGS-1:0][ STAN_W-1:0] live_r;
  logic       [  RINGS-1:0][ STAN_W-1:0] live_nxt;
  logic       [  RINGS-1:0][ STAN_W-1:0] count_nxt;
  logic       [  RINGS-1:0]              advance;
  logic       [  RINGS-1:0]              live_over;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Another operation on the same entry has still to write it, the decision
  // stage included because its write is registered
  function automatic logic conflict(input walk_op_t [LAST:0] pipe, input logic [N_RADIO-1:0] radios,
                                    input logic [AC_W-1:0] ac, input logic [STA_W-1:0] sta);
    logic hit;
    hit = 1'b0;
    for (int k = 0; k <= LAST; k++) begin
      if (pipe[k].kind != OP_NONE && (pipe[k].radios & radios) != '0 && pipe[k].ac == ac &&
          pipe[k].sta == sta) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // ==========================================================================
  // RAMs
  // ==========================================================================

  aud_atf_wram u_wram (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_init_done   (init_done),
      .i_rd_en       (rd_en_r),
      .i_rd_ac       (rd_ac_r),
      .i_rd_sta      (rd_sta_r),
      .o_def         (def_rd),
      .o_next        (next_rd),
      .o_sched       (sched_rd),
      .o_backlog     (bl_rd),
      .o_busy        (busy_rd),
      .i_def_we      (def_we),
      .i_def_waddr   (def_waddr),
      .i_def_wdata   (def_wdata),
      .i_next_we     (next_we),
      .i_next_waddr  (next_waddr),
      .i_next_wdata  (next_wdata),
      .i_cfg_wr_valid(i_cfg_wr_valid),
      .i_cfg_wr_sta  (i_cfg_wr_sta),
      .i_cfg_wr      (i_cfg_wr),
      .i_bl_valid    (i_bl_valid),
      .i_bl_queue    (i_bl_queue),
      .i_bl_nonempty (i_bl_nonempty),
      .i_busy_valid  (i_busy_valid),
      .i_busy_queue  (i_busy_queue),
      .i_busy        (i_busy)
  );

  assign o_init_done = init_done;

  // ==========================================================================
  // Charge and correction queues
  // ==========================================================================

  aud_fifo #(
      .DEPTH(2),
      .WIDTH(UPD_W)
  ) u_charge_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_charge_valid && o_charge_ready),
      .i_data (i_charge),
      .o_full (charge_full),
      .i_pop  (charge_pop),
      .o_data (charge_head),
      .o_empty(charge_empty),
      .o_count(charge_count_unused)
  );

  aud_fifo #(
      .DEPTH(2),
      .WIDTH(UPD_W)
  ) u_corr_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_corr_valid && o_corr_ready),
      .i_data (i_corr),
      .o_full (corr_full),
      .i_pop  (corr_pop),
      .o_data (corr_head),
      .o_empty(corr_empty),
      .o_count(corr_count_unused)
  );

  assign o_charge_ready = init_done && !charge_full;
  assign o_corr_ready = init_done && !corr_full;

  // ==========================================================================
  // Issue
  // ==========================================================================

  assign flight = {ops, issue_r};

  // Joins first, because the station pipeline cannot hold them back for long
  always_comb begin
    join_acs = join_started_r ? join_left_r : i_join.acs;
    join_ac  = '0;
    for (int a = N_AC - 1; a >= 0; a--) begin
      if (join_acs[a]) join_ac = AC_W'(a);
    end
    join_rest = join_acs & ~(N_AC'(1) << join_ac);
  end

  // A queue that drains and refills quickly posts a join each time. One that
  // finds a join of the same station, AC and radios in flight is dropped,
  // because that join makes the station a member before any visit can
  // decide a leave.
  // Other joins of the entry are the only operations a join waits for.
  always_comb begin
    join_dup  = 1'b0;
    join_wait = 1'b0;
    for (int k = 0; k <= LAST; k++) begin
      if (flight[k].kind == OP_JOIN && flight[k].sta == i_join.sta && flight[k].ac == join_ac &&
          (i_join.radios & flight[k].radios) != '0) begin
        join_wait = 1'b1;
        if ((i_join.radios & ~flight[k].radios) == '0) join_dup = 1'b1;
      end
    end
  end

  assign join_skip = i_join_valid && (join_acs == '0 || i_join.radios == '0);
  assign join_step = init_done && i_join_valid && !join_skip && (join_dup || !join_wait);
  assign join_go = join_step && !join_dup;
  assign o_join_ready = join_skip || (join_step && join_rest == '0);

  // Adjustments next, alternating between charge and correction
  assign adj_from_corr = !corr_empty && (corr_first_r || charge_empty);
  assign adj_valid = !charge_empty || !corr_empty;
  assign adj_head = adj_from_corr ? corr_head : charge_head;
  assign adj_go = init_done && !join_go && adj_valid && !conflict(
      flight, N_RADIO'(1) << adj_head.radio, adj_head.ac, adj_head.sta
  );
  assign charge_pop = adj_go && !adj_from_corr;
  assign corr_pop = adj_go && adj_from_corr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      join_started_r <= 1'b0;
      join_left_r    <= '0;
      corr_first_r   <= 1'b0;
    end else begin
      if (o_join_ready) begin
        join_started_r <= 1'b0;
      end else if (join_step) begin
        join_started_r <= 1'b1;
        join_left_r    <= join_rest;
      end
      if (adj_go) corr_first_r <= !adj_from_corr;
    end
  end

  // A visit in stage 2 that is not of the tail has read a link that no
  // decision ahead of it can rewrite, so its ring can issue the next visit at
  // once. A visit of the tail leaves its successor to the decision.
  assign follow_ring = ring_of(ops[2].radio, ops[2].ac);
  assign follow = ops[2].kind == OP_VISIT && ops[2].sta != tail_r[follow_ring];

  always_comb begin
    for (int g = 0; g < N_RING; g++) begin
      pend[g] = '0;
      if (issue_r.kind == OP_VISIT && ring_of(issue_r.radio, issue_r.ac) == RING_W'(g)) begin
        pend[g] = pend[g] + 1'b1;
      end
      for (int k = 1; k <= LAST; k++) begin
        if (ops[k].kind == OP_VISIT && ring_of(ops[k].radio, ops[k].ac) == RING_W'(g)) begin
          pend[g] = pend[g] + 1'b1;
        end
      end
    end
  end

  // Rings short of candidates first. Visits in flight never outnumber the
  // free slots, so that no station found in credit is passed over.
  always_comb begin
    next_sta = '0;
    for (int g = 0; g < N_RING; g++) begin
      logic [N_RADIO-1:0] radio_bit;
      logic               room;
      radio_bit = N_RADIO'(1) << (g >> AC_W);
      avail[g] = succ_ok_r[g] || (follow && follow_ring == RING_W'(g));
      next_sta[g] = (follow && follow_ring == RING_W'(g)) ? link2 : succ_r[g];
      room        = i_slot_valid[g] != '1 &&
          (pend[g] < ((i_slot_valid[g] != '0) ? PEND_W'(1) : PEND_W'(2)));
      need[g] = init_done && count_r[g] != '0 && avail[g] && room &&
          !conflict(flight, radio_bit, AC_W'(g), next_sta[g]);
      need_empty[g] = need[g] && i_slot_valid[g] == '0;
    end
  end

  always_comb begin
    logic [RINGS-1:0] pool;
    logic             found;
    pool       = RINGS'((need_empty != '0) ? need_empty : need);
    found      = 1'b0;
    visit_ring = '0;
    for (int k = 0; k < N_RING; k++) begin
      logic [RING_W:0] g;
      g = (RING_W + 1)'(rr_r) + (RING_W + 1)'(k);
      if (g >= (RING_W + 1)'(N_RING)) g = g - (RING_W + 1)'(N_RING);
      if (!found && pool[g[RING_W-1:0]]) begin
        found      = 1'b1;
        visit_ring = g[RING_W-1:0];
      end
    end
    visit_go = found && !adj_go && !join_go;
  end

  always_comb begin
    issue = '0;
    if (join_go) begin
      issue.kind   = OP_JOIN;
      issue.radios = i_join.radios;
      issue.ac     = join_ac;
      issue.sta    = i_join.sta;
    end else if (adj_go) begin
      issue.kind   = OP_ADJ;
      issue.radio  = adj_head.radio;
      issue.radios = N_RADIO'(1) << adj_head.radio;
      issue.ac     = adj_head.ac;
      issue.sta    = adj_head.sta;
      issue.delta  = adj_head.delta;
    end else if (visit_go) begin
      issue.kind   = OP_VISIT;
      issue.radio  = visit_ring[RING_W-1:AC_W];
      issue.radios = N_RADIO'(1) << issue.radio;
      issue.ac     = visit_ring[AC_W-1:0];
      issue.sta    = next_sta[visit_ring];
    end
  end

  // The issued operation is registered so that the RAM addresses come
  // straight from flops. The address has a copy of its own, held while idle
  // so that synthesis keeps it apart, to keep the load of the RAM inputs off
  // the hazard checks.
  always_ff @(posedge i_clk) begin
    issue_r <= issue;
    if (!i_rst_n) issue_r.kind <= OP_NONE;
    rd_en_r <= i_rst_n && issue.kind != OP_NONE;
    if (issue.kind != OP_NONE) begin
      rd_ac_r  <= issue.ac;
      rd_sta_r <= issue.sta;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_r <= '0;
    end else if (visit_go) begin
      rr_r <= (visit_ring == RING_W'(N_RING - 1)) ? '0 : visit_ring + 1'b1;
    end
  end

  // ==========================================================================
  // Pipeline and decision
  // ==========================================================================

  aud_atf_decide u_decide (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ac_cfg      (i_ac_cfg),
      .i_now_us      (i_now_us),
      .i_issue       (issue_r),
      .o_ops         (ops),
      .i_follow      (follow),
      .o_link2       (link2),
      .i_def         (def_rd),
      .i_next        (next_rd),
      .i_sched       (sched_rd),
      .i_backlog     (bl_rd),
      .i_busy        (busy_rd),
      .i_cfg_wr_valid(i_cfg_wr_valid),
      .i_cfg_wr_sta  (i_cfg_wr_sta),
      .i_del_valid   (i_del_valid),
      .i_del_sta     (i_del_sta),
      .i_bl_valid    (i_bl_valid),
      .i_bl_queue    (i_bl_queue),
      .i_bl_nonempty (i_bl_nonempty),
      .i_busy_valid  (i_busy_valid),
      .i_busy_queue  (i_busy_queue),
      .i_busy_set    (i_busy),
      .i_count       (count_r),
      .i_tail        (tail_r),
      .i_round       (round_r),
      .i_since       (since_r),
      .i_slot_valid  (i_slot_valid),
      .i_slot_sta    (i_slot_sta),
      .o_dec_kind    (dec_kind),
      .o_dec_ac      (dec_ac),
      .o_dec_sta     (dec_sta),
      .o_dec_followed(dec_followed),
      .o_dec_ring    (dec_ring),
      .o_dec_stale   (dec_stale),
      .o_dec_leave   (dec_leave),
      .o_dec_found   (dec_found),
      .o_dec_stage   (dec_stage),
      .o_dec_succ    (dec_succ),
      .o_dec_joined  (dec_joined),
      .o_live_inc    (live_inc),
      .o_live_dec    (live_dec),
      .o_def_we      (def_we),
      .o_def_waddr   (def_waddr),
      .o_def_wdata   (def_wdata),
      .o_next_we     (next_we),
      .o_next_waddr  (next_waddr),
      .o_next_wdata  (next_wdata),
      .o_push_valid  (o_push_valid),
      .o_push_ring   (o_push_ring),
      .o_push        (o_push),
      .o_upd_valid   (o_upd_valid),
      .o_upd_ring    (o_upd_ring),
      .o_upd_sta     (o_upd_sta),
      .o_upd_deficit (o_upd_deficit)
  );

  // ==========================================================================
  // Ring state
  // ==========================================================================

  // A ring starts a new round after a full pass without an eligible station
  // in credit, or at once when none of its stations has credit or is owed
  // the credit of the round. A count that ran high would only delay a
  // round, so it is held to the ring size.
  always_comb begin
    logic [STAN_W-1:0] dry;
    logic [RING_W-1:0] ring;
    count_nxt = count_r;
    live_nxt  = live_r;
    advance   = '0;
    live_over = '0;
    dry       = dry_r[dec_ring] + 1'b1;

    if (dec_kind == OP_VISIT && !dec_stale) begin
      count_nxt[dec_ring] = dec_leave ? count_r[dec_ring] - 1'b1 : count_r[dec_ring];
      advance[dec_ring]   = !dec_found && dry >= count_nxt[dec_ring];
    end

    for (int r = 0; r < N_RADIO; r++) begin
      ring = ring_of(RADIO_W'(r), dec_ac);
      if (dec_joined[r]) count_nxt[ring] = count_r[ring] + 1'b1;
      if (live_inc[r]) live_nxt[ring] = live_r[ring] + 1'b1;
      if (live_dec[r]) live_nxt[ring] = live_r[ring] - 1'b1;
    end

    for (int g = 0; g < N_RING; g++) begin
      if (live_nxt[g] == '0 && count_nxt[g] != '0) advance[g] = 1'b1;
      live_over[g] = live_nxt[g] > count_nxt[g];
      if (advance[g] || live_over[g]) live_nxt[g] = count_nxt[g];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r   <= '0;
      live_r    <= '0;
      tail_r    <= '0;
      succ_r    <= '0;
      succ_ok_r <= '0;
      round_r   <= '0;
      dry_r     <= '0;
      since_r   <= '0;
    end else begin
      count_r <= count_nxt;
      live_r  <= live_nxt;

      // Successor taken, or read ahead of the decision
      if (visit_go) succ_ok_r[visit_ring] <= 1'b0;
      if (follow) begin
        succ_r[follow_ring]    <= link2;
        succ_ok_r[follow_ring] <= !(visit_go && visit_ring == follow_ring);
      end

      // Visit decision
      if (dec_kind == OP_VISIT) begin
        if (!dec_followed) begin
          succ_r[dec_ring]    <= dec_succ;
          succ_ok_r[dec_ring] <= 1'b1;
        end
        if (dec_stale || !dec_leave) tail_r[dec_ring] <= dec_sta;
        if (!dec_stale) begin
          if (dec_stage) begin
            since_r[dec_ring] <= '0;
          end else if (since_r[dec_ring] != '1) begin
            since_r[dec_ring] <= since_r[dec_ring] + 1'b1;
          end
          dry_r[dec_ring] <= dec_found ? '0 : dry_r[dec_ring] + 1'b1;
        end
      end

      // Join at the tail
      if (dec_kind == OP_JOIN) begin
        for (int r = 0; r < N_RADIO; r++) begin
          logic [RING_W-1:0] ring;
          ring = ring_of(RADIO_W'(r), dec_ac);
          if (dec_joined[r]) begin
            tail_r[ring] <= dec_sta;
            if (count_r[ring] == '0) begin
              succ_r[ring]    <= dec_sta;
              succ_ok_r[ring] <= 1'b1;
              dry_r[ring]     <= '0;
              since_r[ring]   <= '0;
            end
          end
        end
      end

      for (int g = 0; g < N_RING; g++) begin
        if (advance[g]) begin
          dry_r[g]   <= '0;
          round_r[g] <= round_r[g] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_join_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_join_valid && !o_join_ready |=> i_join_valid && $stable(
      i_join
  ))
  else $error("aud_atf_walk: join request changed before it was taken");

  a_charge_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_charge_valid && !o_charge_ready |=> i_charge_valid && $stable(
      i_charge
  ))
  else $error("aud_atf_walk: charge changed before it was taken");

  a_corr_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_corr_valid && !o_corr_ready |=> i_corr_valid && $stable(
      i_corr
  ))
  else $error("aud_atf_walk: correction changed before it was taken");

  for (genvar g = 0; g < N_RING; g++) begin : g_ring_check
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[g] <= STAN_W'(N_STA))
    else $error("aud_atf_walk: ring %0d holds %0d stations", g, count_r[g]);

    a_live_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !live_over[g])
    else $error("aud_atf_walk: ring %0d counts more stations in credit than it holds", g);

    a_single_ring :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r[g] == STAN_W'(1) && succ_ok_r[g] && pend[g] == '0 |-> tail_r[g] == succ_r[g])
    else $error("aud_atf_walk: ring %0d of one station is not closed", g);

    a_one_successor :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        follow && follow_ring == RING_W'(g) |-> !succ_ok_r[g])
    else $error("aud_atf_walk: ring %0d read a second successor", g);

    a_empty_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        dec_kind == OP_JOIN && dec_joined[g>>AC_W] && dec_ac == AC_W'(g) && count_r[g] == '0
        |-> pend[g] == '0)
    else $error("aud_atf_walk: join into empty ring %0d with a visit in flight", g);
  end
`endif

endmodule
