// ============================================================================
// aud_atf_walk.sv  Ring walker, ring updates and deficit arithmetic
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

  localparam int DEPTH = N_AC * N_STA;
  localparam int LAST = 4;  // write stage
  localparam int UPD_W = $bits(def_upd_t);

  // Arrays read with a ring or radio number span every code of that number,
  // so that no read can pass their end
  localparam int RINGS = 1 << RING_W;
  localparam int RADIOS = 1 << RADIO_W;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Init sweep
  logic                                   init_done_r;
  logic        [RINGA_W-1:0]              init_addr_r;
  logic                                   init_wr;

  // RAM ports
  logic                                   rd_en;
  logic        [RINGA_W-1:0]              rd_addr;
  logic        [  STA_W-1:0]              rd_sta;
  def_entry_t  [ RADIOS-1:0]              def_rd;
  logic        [ RADIOS-1:0][  STA_W-1:0] next_rd;
  sched_t                                 sched_rd;
  logic        [  N_TID-1:0]              bl_rd;
  logic        [  N_TID-1:0]              busy_rd;
  logic        [N_RADIO-1:0]              def_we;
  logic        [N_RADIO-1:0][RINGA_W-1:0] def_waddr;
  def_entry_t  [N_RADIO-1:0]              def_wdata;
  logic        [N_RADIO-1:0]              next_we;
  logic        [N_RADIO-1:0][RINGA_W-1:0] next_waddr;
  logic        [N_RADIO-1:0][  STA_W-1:0] next_wdata;
  logic        [N_RADIO-1:0]              ram_def_we;
  logic        [N_RADIO-1:0][RINGA_W-1:0] ram_def_waddr;
  def_entry_t  [N_RADIO-1:0]              ram_def_wdata;
  logic        [N_RADIO-1:0]              ram_next_we;
  logic        [N_RADIO-1:0][RINGA_W-1:0] ram_next_waddr;
  logic        [N_RADIO-1:0][  STA_W-1:0] ram_next_wdata;

  // Queue events split
  logic        [  STA_W-1:0]              bl_sta;
  logic        [  TID_W-1:0]              bl_tid;
  logic        [  STA_W-1:0]              busy_sta;
  logic        [  TID_W-1:0]              busy_tid;

  // Ring state
  logic        [  RINGS-1:0][ STAN_W-1:0] count_r;
  logic        [  RINGS-1:0][  STA_W-1:0] tail_r;
  logic        [  RINGS-1:0][  STA_W-1:0] succ_r;
  logic        [  RINGS-1:0][ROUND_W-1:0] round_r;
  logic        [  RINGS-1:0][ STAN_W-1:0] dry_r;
  logic        [  RINGS-1:0][ STAN_W-1:0] since_r;
  logic        [  RINGS-1:0]              visiting_r;
  logic        [  RINGS-1:0][  STA_W-1:0] visit_sta_r;
  logic        [  RINGS-1:0]              link_valid_r;
  logic        [  RINGS-1:0][  STA_W-1:0] link_sta_r;

  // Issue
  logic                                   charge_full;
  logic                                   corr_full;
  logic                                   charge_empty;
  logic        [        1:0]              charge_count_unused;
  logic        [        1:0]              corr_count_unused;
  logic                                   corr_empty;
  def_upd_t                               charge_head;
  def_upd_t                               corr_head;
  logic                                   charge_pop;
  logic                                   corr_pop;
  logic                                   corr_first_r;
  logic                                   adj_valid;
  logic                                   adj_from_corr;
  def_upd_t                               adj_head;
  logic                                   adj_go;
  logic                                   join_started_r;
  logic        [   N_AC-1:0]              join_left_r;
  logic        [   N_AC-1:0]              join_acs;
  logic        [   AC_W-1:0]              join_ac;
  logic        [   N_AC-1:0]              join_rest;
  logic                                   join_skip;
  logic                                   join_go;
  logic        [ N_RING-1:0]              need;
  logic        [ N_RING-1:0]              need_empty;
  logic                                   visit_go;
  logic        [ RING_W-1:0]              visit_ring;
  logic        [ RING_W-1:0]              rr_r;
  walk_op_t                               issue;
  logic                                   issue_valid;

  // Pipeline
  walk_op_t    [     LAST:1]              op_r;
  logic        [     LAST:1][  N_TID-1:0] bl_fix_r;
  logic        [     LAST:1][  N_TID-1:0] bl_val_r;
  logic        [     LAST:1][  N_TID-1:0] busy_fix_r;
  logic        [     LAST:1][  N_TID-1:0] busy_val_r;
  logic        [     LAST:1]              stale_r;

  // Stage 3 and 4 data
  def_entry_t  [ RADIOS-1:0]              def3_r;
  logic        [  STA_W-1:0]              next3_r;
  logic                                   enable3_r;
  logic        [N_RADIO-1:0]              radios3_r;
  logic                                   sleep3_r;
  logic        [   US_W-1:0]              duration3_r;
  logic        [  N_TID-1:0]              bl3_r;
  logic        [  N_TID-1:0]              busy3_r;
  logic        [   WQ_W-1:0]              wq3_r;
  logic        [   US_W-1:0]              twt_diff3_r;
  logic        [   US_W-1:0]              twt_end3_r;
  logic                                   credit_due3_r;
  def_entry_t  [ RADIOS-1:0]              def4_r;
  logic        [  STA_W-1:0]              next4_r;
  logic                                   enable4_r;
  logic        [ RADIOS-1:0]              radios4_r;
  logic                                   sleep4_r;
  logic                                   twt_on4_r;
  logic        [  N_TID-1:0]              bl4_r;
  logic        [  N_TID-1:0]              busy4_r;
  logic signed [  SUM_W-1:0]              sum4_r;
  logic        [BOUND_W-1:0]              bound4_r;
  logic                                   inside4_r;
  logic        [   US_W-1:0]              twt_end4_r;
  logic                                   credit_due4_r;

  // Write stage
  walk_op_e                               w_kind;
  logic        [N_RADIO-1:0]              w_radios;
  logic        [RADIO_W-1:0]              w_radio;
  logic        [   AC_W-1:0]              w_ac;
  logic        [  STA_W-1:0]              w_sta;
  logic        [ RING_W-1:0]              w_ring;
  logic                                   w_toggle;
  logic        [ROUND_W-1:0]              w_stamp;
  logic        [  DEF_W-1:0]              w_deficit;
  logic        [  N_TID-1:0]              w_bl;
  logic        [  N_TID-1:0]              w_busy;
  logic                                   w_stale;
  logic        [  TID_W-1:0]              w_tid0;
  logic        [  TID_W-1:0]              w_tid1;
  logic        [        1:0]              w_backlog;
  logic        [        1:0]              w_free;
  logic                                   w_leave;
  logic                                   w_stageable;
  logic                                   w_credit;
  logic        [  DEF_W-1:0]              w_sum_clamped;
  logic        [  DEF_W-1:0]              w_def_clamped;
  logic                                   w_positive;
  logic                                   w_found;
  logic                                   w_held_self;
  logic                                   w_held_other;
  logic                                   w_stage;
  logic                                   w_second;
  logic        [  STA_W-1:0]              w_succ;

  assign {bl_sta, bl_tid}     = i_bl_queue;
  assign {busy_sta, busy_tid} = i_busy_queue;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [DEF_W-1:0] clamp(input logic signed [SUM_W-1:0] value,
                                             input logic [BOUND_W-1:0] bound);
    logic signed [SUM_W-1:0] high;
    logic signed [SUM_W-1:0] low;
    high = SUM_W'(bound);
    low  = -high;
    if (value > high) return high[DEF_W-1:0];
    if (value < low) return low[DEF_W-1:0];
    return value[DEF_W-1:0];
  endfunction

  // Another operation on the same entry is in flight
  function automatic logic conflict(input walk_op_t [LAST:1] ops, input logic [N_RADIO-1:0] radios,
                                    input logic [AC_W-1:0] ac, input logic [STA_W-1:0] sta);
    logic hit;
    hit = 1'b0;
    for (int k = 1; k <= LAST; k++) begin
      if (ops[k].kind != OP_NONE && (ops[k].radios & radios) != '0 && ops[k].ac == ac &&
          ops[k].sta == sta) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  function automatic logic [N_TID-1:0] merge(
      input logic [N_TID-1:0] base, input logic [N_TID-1:0] fix, input logic [N_TID-1:0] value);
    return (base & ~fix) | (value & fix);
  endfunction

  // ==========================================================================
  // Init sweep
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_addr_r <= '0;
    end else if (!init_done_r) begin
      init_addr_r <= init_addr_r + 1'b1;
      if (init_addr_r == RINGA_W'(DEPTH - 1)) init_done_r <= 1'b1;
    end
  end

  assign init_wr     = !init_done_r;
  assign o_init_done = init_done_r;

  // ==========================================================================
  // RAMs
  // ==========================================================================

  always_comb begin
    for (int r = 0; r < N_RADIO; r++) begin
      ram_def_we[r]     = init_wr || def_we[r];
      ram_def_waddr[r]  = init_wr ? init_addr_r : def_waddr[r];
      ram_def_wdata[r]  = init_wr ? '0 : def_wdata[r];
      ram_next_we[r]    = init_wr || next_we[r];
      ram_next_waddr[r] = init_wr ? init_addr_r : next_waddr[r];
      ram_next_wdata[r] = init_wr ? '0 : next_wdata[r];
    end
  end

  for (genvar r = N_RADIO; r < RADIOS; r++) begin : g_radio_none
    assign def_rd[r]  = '0;
    assign next_rd[r] = '0;
  end

  for (genvar r = 0; r < N_RADIO; r++) begin : g_radio
    aud_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(ENTRY_BITS)
    ) u_def (
        .i_clk    (i_clk),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_addr),
        .o_rd_data(def_rd[r]),
        .i_wr_en  (ram_def_we[r]),
        .i_wr_addr(ram_def_waddr[r]),
        .i_wr_data(ram_def_wdata[r])
    );

    aud_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(STA_W)
    ) u_next (
        .i_clk    (i_clk),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_addr),
        .o_rd_data(next_rd[r]),
        .i_wr_en  (ram_next_we[r]),
        .i_wr_addr(ram_next_waddr[r]),
        .i_wr_data(ram_next_wdata[r])
    );
  end

  aud_ram_1r1w #(
      .DEPTH(N_STA),
      .WIDTH(SCHED_BITS)
  ) u_sched (
      .i_clk    (i_clk),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_sta),
      .o_rd_data(sched_rd),
      .i_wr_en  (init_wr || i_cfg_wr_valid),
      .i_wr_addr(init_wr ? init_addr_r[STA_W-1:0] : i_cfg_wr_sta),
      .i_wr_data(init_wr ? '0 : i_cfg_wr)
  );

  // Backlog and busy, one bit plane per TID so that an event is a plain write
  for (genvar t = 0; t < N_TID; t++) begin : g_tid
    aud_ram_1r1w #(
        .DEPTH(N_STA),
        .WIDTH(1)
    ) u_backlog (
        .i_clk    (i_clk),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_sta),
        .o_rd_data(bl_rd[t]),
        .i_wr_en  (init_wr || (i_bl_valid && bl_tid == TID_W'(t))),
        .i_wr_addr(init_wr ? init_addr_r[STA_W-1:0] : bl_sta),
        .i_wr_data(!init_wr && i_bl_nonempty)
    );

    aud_ram_1r1w #(
        .DEPTH(N_STA),
        .WIDTH(1)
    ) u_busy (
        .i_clk    (i_clk),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_sta),
        .o_rd_data(busy_rd[t]),
        .i_wr_en  (init_wr || (i_busy_valid && busy_tid == TID_W'(t))),
        .i_wr_addr(init_wr ? init_addr_r[STA_W-1:0] : busy_sta),
        .i_wr_data(!init_wr && i_busy)
    );
  end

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

  assign o_charge_ready = init_done_r && !charge_full;
  assign o_corr_ready = init_done_r && !corr_full;

  // ==========================================================================
  // Issue
  // ==========================================================================

  // Adjustments first, alternating between charge and correction
  assign adj_from_corr = !corr_empty && (corr_first_r || charge_empty);
  assign adj_valid = !charge_empty || !corr_empty;
  assign adj_head = adj_from_corr ? corr_head : charge_head;
  assign adj_go = init_done_r && adj_valid && !conflict(
      op_r, N_RADIO'(1) << adj_head.radio, adj_head.ac, adj_head.sta
  );
  assign charge_pop = adj_go && !adj_from_corr;
  assign corr_pop = adj_go && adj_from_corr;

  // Joins, one AC per operation
  always_comb begin
    join_acs = join_started_r ? join_left_r : i_join.acs;
    join_ac  = '0;
    for (int a = N_AC - 1; a >= 0; a--) begin
      if (join_acs[a]) join_ac = AC_W'(a);
    end
    join_rest = join_acs & ~(N_AC'(1) << join_ac);
  end

  assign join_skip = i_join_valid && (join_acs == '0 || i_join.radios == '0);
  assign join_go = init_done_r && !adj_go && i_join_valid && !join_skip && !conflict(
      op_r, i_join.radios, join_ac, i_join.sta
  );
  assign o_join_ready = join_skip || (join_go && join_rest == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      join_started_r <= 1'b0;
      join_left_r    <= '0;
      corr_first_r   <= 1'b0;
    end else begin
      if (o_join_ready) begin
        join_started_r <= 1'b0;
      end else if (join_go) begin
        join_started_r <= 1'b1;
        join_left_r    <= join_rest;
      end
      if (adj_go) corr_first_r <= !adj_from_corr;
    end
  end

  // Visits, rings without a staged candidate first
  always_comb begin
    for (int g = 0; g < N_RING; g++) begin
      logic [N_RADIO-1:0] radio_bit;
      radio_bit = N_RADIO'(1) << (g >> AC_W);
      need[g] = init_done_r && count_r[g] != '0 && !visiting_r[g] && !i_slot_valid[g][1] &&
          !conflict(op_r, radio_bit, AC_W'(g), succ_r[g]);
      need_empty[g] = need[g] && !i_slot_valid[g][0];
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
    if (adj_go) begin
      issue.kind   = OP_ADJ;
      issue.radio  = adj_head.radio;
      issue.radios = N_RADIO'(1) << adj_head.radio;
      issue.ac     = adj_head.ac;
      issue.sta    = adj_head.sta;
      issue.delta  = adj_head.delta;
    end else if (join_go) begin
      issue.kind   = OP_JOIN;
      issue.radios = i_join.radios;
      issue.ac     = join_ac;
      issue.sta    = i_join.sta;
    end else if (visit_go) begin
      issue.kind   = OP_VISIT;
      issue.radio  = visit_ring[RING_W-1:AC_W];
      issue.radios = N_RADIO'(1) << issue.radio;
      issue.ac     = visit_ring[AC_W-1:0];
      issue.sta    = succ_r[visit_ring];
    end
  end

  assign issue_valid = issue.kind != OP_NONE;
  assign rd_en       = issue_valid;
  assign rd_addr     = {issue.ac, issue.sta};
  assign rd_sta      = issue.sta;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_r <= '0;
    end else if (visit_go) begin
      rr_r <= (visit_ring == RING_W'(N_RING - 1)) ? '0 : visit_ring + 1'b1;
    end
  end

  // ==========================================================================
  // Pipeline and event snooping
  // ==========================================================================

  // Events after the RAM read are patched into the operation, so that the
  // write stage sees the backlog and busy state of its own cycle.
  always_ff @(posedge i_clk) begin
    walk_op_t             op;
    logic     [N_TID-1:0] bl_fix;
    logic     [N_TID-1:0] bl_val;
    logic     [N_TID-1:0] busy_fix;
    logic     [N_TID-1:0] busy_val;
    logic                 stale;
    for (int k = 1; k <= LAST; k++) begin
      if (k == 1) begin
        op       = issue;
        bl_fix   = '0;
        bl_val   = '0;
        busy_fix = '0;
        busy_val = '0;
        stale    = 1'b0;
      end else begin
        op       = op_r[k-1];
        bl_fix   = bl_fix_r[k-1];
        bl_val   = bl_val_r[k-1];
        busy_fix = busy_fix_r[k-1];
        busy_val = busy_val_r[k-1];
        stale    = stale_r[k-1];
      end
      if (i_bl_valid && bl_sta == op.sta) begin
        bl_fix[bl_tid] = 1'b1;
        bl_val[bl_tid] = i_bl_nonempty;
      end
      if (i_busy_valid && busy_sta == op.sta) begin
        busy_fix[busy_tid] = 1'b1;
        busy_val[busy_tid] = i_busy;
      end
      if (i_cfg_wr_valid && i_cfg_wr_sta == op.sta) stale = 1'b1;
      if (i_del_valid && i_del_sta == op.sta) stale = 1'b1;
      op_r[k] <= op;
      if (!i_rst_n) op_r[k].kind <= OP_NONE;
      bl_fix_r[k]   <= bl_fix;
      bl_val_r[k]   <= bl_val;
      busy_fix_r[k] <= busy_fix;
      busy_val_r[k] <= busy_val;
      stale_r[k]    <= stale;
    end
  end

  // ==========================================================================
  // Stage 2: RAM data
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    logic [RING_W-1:0] ring;
    ring = ring_of(op_r[2].radio, op_r[2].ac);
    def3_r        <= def_rd;
    next3_r       <= next_rd[op_r[2].radio];
    enable3_r     <= sched_rd.enable;
    radios3_r     <= sched_rd.radios;
    sleep3_r      <= sched_rd.sleep;
    duration3_r   <= sched_rd.twt_duration;
    bl3_r         <= bl_rd;
    busy3_r       <= busy_rd;
    wq3_r         <= sched_rd.weight * i_ac_cfg[op_r[2].ac].quantum;
    twt_diff3_r   <= i_now_us - sched_rd.twt_start;
    twt_end3_r    <= sched_rd.twt_start + sched_rd.twt_duration;
    credit_due3_r <= round_r[ring] != def_rd[op_r[2].radio].stamp;
  end

  // ==========================================================================
  // Stage 3: deficit sum, bound, service period
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    logic signed [SUM_W-1:0] addend;
    logic signed [SUM_W-1:0] base;
    if (op_r[3].kind == OP_ADJ) begin
      addend = SUM_W'($signed(op_r[3].delta));
    end else begin
      addend = SUM_W'({wq3_r, AIR_FRAC'(0)});
    end
    base = SUM_W'($signed(def3_r[op_r[3].radio].deficit));
    def4_r <= def3_r;
    next4_r <= next3_r;
    enable4_r <= enable3_r;
    radios4_r <= RADIOS'(radios3_r);
    sleep4_r <= sleep3_r;
    twt_on4_r <= duration3_r != '0;
    bl4_r <= bl3_r;
    busy4_r <= busy3_r;
    sum4_r <= base + addend;
    bound4_r      <= BOUND_W'({wq3_r, AIR_FRAC'(0)}) +
        BOUND_W'({i_ac_cfg[op_r[3].ac].txop_limit, AIR_FRAC'(0)});
    inside4_r <= duration3_r == '0 || twt_diff3_r < duration3_r;
    twt_end4_r <= twt_end3_r;
    credit_due4_r <= credit_due3_r;
  end

  // ==========================================================================
  // Stage 4: decision
  // ==========================================================================

  always_comb begin
    logic [N_TID-1:0] bl_fix;
    logic [N_TID-1:0] bl_val;
    logic [N_TID-1:0] busy_fix;
    logic [N_TID-1:0] busy_val;

    w_kind    = op_r[LAST].kind;
    w_radios  = op_r[LAST].radios;
    w_radio   = op_r[LAST].radio;
    w_ac      = op_r[LAST].ac;
    w_sta     = op_r[LAST].sta;
    w_ring    = ring_of(w_radio, w_ac);
    w_toggle  = def4_r[w_radio].toggle;
    w_stamp   = def4_r[w_radio].stamp;
    w_deficit = def4_r[w_radio].deficit;

    // Same-cycle events count as well
    bl_fix    = bl_fix_r[LAST];
    bl_val    = bl_val_r[LAST];
    busy_fix  = busy_fix_r[LAST];
    busy_val  = busy_val_r[LAST];
    if (i_bl_valid && bl_sta == w_sta) begin
      bl_fix[bl_tid] = 1'b1;
      bl_val[bl_tid] = i_bl_nonempty;
    end
    if (i_busy_valid && busy_sta == w_sta) begin
      busy_fix[busy_tid] = 1'b1;
      busy_val[busy_tid] = i_busy;
    end
    w_bl = merge(bl4_r, bl_fix, bl_val);
    w_busy = merge(busy4_r, busy_fix, busy_val);
    w_stale = stale_r[LAST] || (i_cfg_wr_valid && i_cfg_wr_sta == w_sta) ||
        (i_del_valid && i_del_sta == w_sta);

    w_tid0 = ac_tid(w_ac, 1'b0);
    w_tid1 = ac_tid(w_ac, 1'b1);
    w_backlog = {w_bl[w_tid1], w_bl[w_tid0]};
    w_free = w_backlog & ~{w_busy[w_tid1], w_busy[w_tid0]};
    w_leave = !enable4_r || !radios4_r[w_radio] || w_backlog == '0;
    w_stageable = !w_leave && !sleep4_r && inside4_r && w_free != '0;
    w_credit = w_stageable && credit_due4_r;

    w_sum_clamped = clamp(sum4_r, bound4_r);
    w_def_clamped = clamp(SUM_W'($signed(w_deficit)), bound4_r);
    w_positive = w_credit ? (sum4_r > 0) : ($signed(w_deficit) > 0);
    w_found = w_stageable && w_positive;

    w_held_self = 1'b0;
    w_held_other = 1'b0;
    for (int r = 0; r < N_RADIO; r++) begin
      for (int k = 0; k < N_SLOT; k++) begin
        logic [RING_W-1:0] ring;
        ring = ring_of(RADIO_W'(r), w_ac);
        if (i_slot_valid[ring][k] && i_slot_sta[ring][k] == w_sta) begin
          if (RADIO_W'(r) == w_radio) w_held_self = 1'b1;
          else w_held_other = 1'b1;
        end
      end
    end

    // Another radio's candidate is taken only after a lap found nothing else
    w_stage = w_kind == OP_VISIT && !w_stale && w_found && !w_held_self &&
        !(w_held_other && since_r[w_ring] < count_r[w_ring]);

    // Alternate the TIDs of the AC when both can be served
    w_second = (w_free == 2'b11) ? !w_toggle : w_free[1];

    if (link_valid_r[w_ring]) begin
      w_succ = link_sta_r[w_ring];
    end else if (w_sta == tail_r[w_ring]) begin
      w_succ = succ_r[w_ring];
    end else begin
      w_succ = next4_r;
    end
  end

  // RAM writes
  always_comb begin
    def_we     = '0;
    def_waddr  = '0;
    def_wdata  = '0;
    next_we    = '0;
    next_waddr = '0;
    next_wdata = '0;

    for (int r = 0; r < N_RADIO; r++) begin
      logic [RING_W-1:0] ring;
      ring          = ring_of(RADIO_W'(r), w_ac);
      def_waddr[r]  = {w_ac, w_sta};
      def_wdata[r]  = def4_r[r];
      next_waddr[r] = {w_ac, tail_r[ring]};
      next_wdata[r] = w_sta;

      case (w_kind)
        OP_VISIT: begin
          if (RADIO_W'(r) == w_radio && !w_stale) begin
            def_we[r]            = 1'b1;
            def_wdata[r].member  = !w_leave;
            def_wdata[r].toggle  = w_stage ? w_second : w_toggle;
            def_wdata[r].stamp   = w_credit ? round_r[ring] : w_stamp;
            def_wdata[r].deficit = w_leave ? '0 : (w_credit ? w_sum_clamped : w_def_clamped);
            next_we[r]           = !w_leave && w_sta != tail_r[ring];
          end
        end
        OP_JOIN: begin
          if (w_radios[r] && !def4_r[r].member) begin
            def_we[r]           = 1'b1;
            def_wdata[r].member = 1'b1;
            next_we[r]          = count_r[ring] != '0;
          end
        end
        OP_ADJ: begin
          if (RADIO_W'(r) == w_radio) begin
            def_we[r]            = 1'b1;
            def_wdata[r].deficit = w_sum_clamped;
          end
        end
        default: ;
      endcase
    end
  end

  // Candidate and deficit outputs
  always_comb begin
    o_push_valid        = w_stage;
    o_push_ring         = w_ring;
    o_push              = '0;
    o_push.cand.sta     = w_sta;
    o_push.cand.tid     = w_second ? w_tid1 : w_tid0;
    o_push.cand.deficit = w_credit ? w_sum_clamped : w_def_clamped;
    o_push.twt_on       = twt_on4_r;
    o_push.twt_end      = twt_end4_r;
    o_upd_valid         = w_kind == OP_ADJ;
    o_upd_ring          = w_ring;
    o_upd_sta           = w_sta;
    o_upd_deficit       = w_sum_clamped;
  end

  // ==========================================================================
  // Ring state
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r      <= '0;
      tail_r       <= '0;
      succ_r       <= '0;
      round_r      <= '0;
      dry_r        <= '0;
      since_r      <= '0;
      visiting_r   <= '0;
      visit_sta_r  <= '0;
      link_valid_r <= '0;
      link_sta_r   <= '0;
    end else begin

      // Visit start
      if (visit_go) begin
        visiting_r[visit_ring]   <= 1'b1;
        visit_sta_r[visit_ring]  <= succ_r[visit_ring];
        link_valid_r[visit_ring] <= 1'b0;
      end

      // Visit end
      if (w_kind == OP_VISIT) begin
        visiting_r[w_ring]   <= 1'b0;
        link_valid_r[w_ring] <= 1'b0;
        if (!w_stale) begin
          logic [STAN_W-1:0] remaining;
          logic [STAN_W-1:0] dry;
          remaining = w_leave ? count_r[w_ring] - 1'b1 : count_r[w_ring];
          dry       = dry_r[w_ring] + 1'b1;
          count_r[w_ring] <= remaining;
          succ_r[w_ring]  <= w_succ;
          if (!w_leave) tail_r[w_ring] <= w_sta;

          if (w_stage) begin
            since_r[w_ring] <= '0;
          end else if (since_r[w_ring] != '1) begin
            since_r[w_ring] <= since_r[w_ring] + 1'b1;
          end

          // New round after a full pass without an eligible station in credit
          if (w_found) begin
            dry_r[w_ring] <= '0;
          end else if (dry >= remaining) begin
            dry_r[w_ring]   <= '0;
            round_r[w_ring] <= round_r[w_ring] + 1'b1;
          end else begin
            dry_r[w_ring] <= dry;
          end
        end
      end

      // Join at the tail
      if (w_kind == OP_JOIN) begin
        for (int r = 0; r < N_RADIO; r++) begin
          logic [RING_W-1:0] ring;
          ring = ring_of(RADIO_W'(r), w_ac);
          if (w_radios[r] && !def4_r[r].member) begin
            count_r[ring] <= count_r[ring] + 1'b1;
            tail_r[ring]  <= w_sta;
            if (count_r[ring] == '0) begin
              succ_r[ring]  <= w_sta;
              dry_r[ring]   <= '0;
              since_r[ring] <= '0;
            end

            // A visit of the old tail read its link before this write
            if (count_r[ring] != '0 && !link_valid_r[ring] &&
                ((visiting_r[ring] && visit_sta_r[ring] == tail_r[ring]) ||
                 (visit_go && visit_ring == ring && succ_r[ring] == tail_r[ring]))) begin
              link_valid_r[ring] <= 1'b1;
              link_sta_r[ring]   <= w_sta;
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_def_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (w_kind == OP_VISIT || w_kind == OP_ADJ) && def_we[w_radio] |->
      $signed(
      SUM_W'($signed(def_wdata[w_radio].deficit))
  ) <= $signed(
      SUM_W'(bound4_r)
  ) && $signed(
      SUM_W'($signed(def_wdata[w_radio].deficit))
  ) >= -$signed(
      SUM_W'(bound4_r)
  ))
  else
    $error(
        "aud_atf_walk: deficit %0d outside +-%0d", $signed(def_wdata[w_radio].deficit), bound4_r
    );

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

  a_events_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done_r |-> !i_bl_valid && !i_busy_valid && !i_cfg_wr_valid)
  else $error("aud_atf_walk: event during the init sweep");

  for (genvar g = 0; g < N_RING; g++) begin : g_ring_check
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[g] <= STAN_W'(N_STA))
    else $error("aud_atf_walk: ring %0d holds %0d stations", g, count_r[g]);

    a_one_visit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        visit_go && visit_ring == RING_W'(g) |-> !visiting_r[g])
    else $error("aud_atf_walk: second visit in flight on ring %0d", g);

    a_single_ring :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r[g] == STAN_W'(1) |-> tail_r[g] == succ_r[g])
    else $error("aud_atf_walk: ring %0d of one station is not closed", g);
  end

  a_pipe_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {issue.kind, op_r[1].kind, op_r[2].kind, op_r[3].kind, op_r[4].kind}
  ))
  else $error("aud_atf_walk: unknown operation in the pipeline");
`endif

endmodule
