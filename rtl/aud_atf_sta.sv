// ============================================================================
// aud_atf_sta.sv  Station pipelines for backlog, commits and TWT
// ============================================================================

module aud_atf_sta
  import aud_pkg::*;
  import aud_atf_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    input logic [  US_W-1:0] i_now_us,
    input logic [STAN_W-1:0] i_num_sta,

    // Station entry commits
    input logic    i_sta_wr_valid,
    input sta_wr_t i_sta_wr,

    // Backlog changes
    input logic   i_bl_valid,
    input queue_t i_bl_queue,
    input logic   i_bl_nonempty,

    // TWT start written to the walker copy
    output logic               o_cfg_wr_valid,
    output logic   [STA_W-1:0] o_cfg_wr_sta,
    output sched_t             o_cfg_wr,

    // Ring joins
    output logic  o_join_valid,
    input  logic  i_join_ready,
    output join_t o_join,

    // TIM changes
    output logic     o_tim_valid,
    input  logic     i_tim_ready,
    output tim_rec_t o_tim
);

  localparam int BLAST = 7;  // last stage of the commit pipeline
  localparam int CMD_DEPTH = 16;
  localparam int JOIN_DEPTH = 16;
  localparam int TIM_DEPTH = 8;  // per bank, two banks
  localparam int JOIN_W = $bits(join_t);
  localparam int TIM_W = $bits(tim_rec_t);

  typedef enum logic [1:0] {
    SOP_NONE  = 2'd0,
    SOP_CMD   = 2'd1,
    SOP_SWEEP = 2'd2
  } sta_op_e;

  typedef struct packed {
    logic               enable;
    logic [N_RADIO-1:0] radios;
    logic               sleep;
  } flags_t;

  typedef struct packed {
    logic             valid;
    logic [STA_W-1:0] sta;
    logic [TID_W-1:0] tid;
    logic             nonempty;
  } bl_op_t;

  typedef struct packed {
    logic [STA_W-1:0] sta;
    sta_state_t       state;
  } cmd_t;

  typedef struct packed {
    sta_op_e          kind;
    logic [STA_W-1:0] sta;
    sta_state_t       state;  // commits
  } sop_t;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  logic                                                           init_done_r;
  logic       [               STA_W-1:0]                          init_addr_r;
  logic                                                           init_wr;

  // Backlog path
  bl_op_t     [                     4:0]                          aop_r;
  logic       [                     4:3][              N_TID-1:0] aword_r;
  logic       [                     2:1]                          aflag_fix_r;
  flags_t     [                     2:1]                          aflag_val_r;
  logic       [               N_TID-1:0]                          abl_rd;
  flags_t                                                         aflags_rd;
  logic       [               N_TID-1:0]                          a_old;
  logic       [               N_TID-1:0]                          a_new;
  flags_t                                                         a_flags;
  logic                                                           a_we;
  logic                                                           a_join;
  join_t                                                          a_join_rec;
  logic                                                           a_tim;
  tim_rec_t                                                       a_tim_rec;

  // Commit path
  logic                                                           cmd_empty;
  logic                                                           cmd_full;
  cmd_t                                                           cmd_head;
  cmd_t                                                           cmd_in;
  logic                                                           cmd_pop;
  logic       [ $clog2(CMD_DEPTH+1)-1:0]                          cmd_count_unused;
  sop_t       [                 BLAST:0]                          bop_r;
  sop_t                                                           issue;
  logic                                                           brd_en_r;
  logic       [               STA_W-1:0]                          brd_sta_r;
  logic                                                           cmd_busy;
  logic       [                     2:1]                          bfix_r;
  logic       [                     2:1][              N_TID-1:0] bval_r;
  logic       [               STA_W-1:0]                          sweep_sta_r;
  logic       [              STAN_W-1:0]                          sweep_limit;
  logic       [               N_TID-1:0]                          bbl_rd;
  sta_state_t                                                     state_rd;
  sta_state_t                                                     state_old;
  sta_state_t                                                     state2;
  sta_state_t                                                     state3_r;
  sta_state_t                                                     state4_r;
  logic       [               N_TID-1:0]                          b_before;
  logic       [               N_TID-1:0]                          b_after;
  logic                                                           b_same;
  logic                                                           b_flags_we;
  flags_t                                                         b_flags;
  logic                                                           b_join;
  join_t                                                          b_join_rec;
  logic                                                           b_tim;
  tim_rec_t                                                       b_tim_rec;
  logic                                                           state_we;
  logic       [               STA_W-1:0]                          state_waddr;
  sta_state_t                                                     state_wdata;
  logic                                                           twt_ended;
  sta_state_t                                                     twt_state;
  logic                                                           advance;

  // Output queues
  logic                                                           ajoin_empty;
  logic                                                           ajoin_full;
  join_t                                                          ajoin_head;
  logic       [$clog2(JOIN_DEPTH+1)-1:0]                          ajoin_count_unused;
  logic                                                           bjoin_empty;
  logic                                                           bjoin_full_unused;
  join_t                                                          bjoin_head;
  logic       [$clog2(JOIN_DEPTH+1)-1:0]                          bjoin_count;
  logic                                                           grant_b_r;
  logic                                                           hold_r;
  logic                                                           use_b;
  logic       [                     1:0]                          tim_push;
  tim_rec_t   [                     1:0]                          tim_data;
  logic       [                     1:0]                          tim_full;
  logic       [                     1:0]                          tim_empty;
  tim_rec_t   [                     1:0]                          tim_head;
  logic       [                     1:0][$clog2(TIM_DEPTH+1)-1:0] tim_count;
  logic                                                           tim_wr_r;
  logic                                                           tim_rd_r;
  logic                                                           room;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [N_AC-1:0] busy_acs(input logic [N_TID-1:0] backlog);
    logic [N_AC-1:0] acs;
    for (int a = 0; a < N_AC; a++) begin
      acs[a] = backlog[ac_tid(AC_W'(a), 1'b0)] || backlog[ac_tid(AC_W'(a), 1'b1)];
    end
    return acs;
  endfunction

  function automatic logic [N_RADIO-1:0] tim_of(input logic [N_RADIO-1:0] radios, input logic sleep,
                                                input logic [N_TID-1:0] backlog);
    return radios & {N_RADIO{sleep && backlog != '0}};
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
      if (init_addr_r == STA_W'(N_STA - 1)) init_done_r <= 1'b1;
    end
  end

  assign init_wr     = !init_done_r;
  assign o_init_done = init_done_r;

  // ==========================================================================
  // RAMs
  // ==========================================================================

  // The backlog path owns the backlog word and writes a second copy for the
  // commit path to read. The commit path owns the station state and writes
  // its flags for the backlog path. Each array thus has a single writer.
  aud_ram_1r1w #(
      .DEPTH(N_STA),
      .WIDTH(N_TID)
  ) u_backlog_a (
      .i_clk    (i_clk),
      .i_rd_en  (aop_r[0].valid),
      .i_rd_addr(aop_r[0].sta),
      .o_rd_data(abl_rd),
      .i_wr_en  (init_wr || a_we),
      .i_wr_addr(init_wr ? init_addr_r : aop_r[2].sta),
      .i_wr_data(init_wr ? '0 : a_new)
  );

  aud_ram_1r1w #(
      .DEPTH(N_STA),
      .WIDTH(N_TID)
  ) u_backlog_b (
      .i_clk    (i_clk),
      .i_rd_en  (brd_en_r),
      .i_rd_addr(brd_sta_r),
      .o_rd_data(bbl_rd),
      .i_wr_en  (init_wr || a_we),
      .i_wr_addr(init_wr ? init_addr_r : aop_r[2].sta),
      .i_wr_data(init_wr ? '0 : a_new)
  );

  aud_ram_1r1w #(
      .DEPTH(N_STA),
      .WIDTH($bits(flags_t))
  ) u_flags (
      .i_clk    (i_clk),
      .i_rd_en  (aop_r[0].valid),
      .i_rd_addr(aop_r[0].sta),
      .o_rd_data(aflags_rd),
      .i_wr_en  (init_wr || b_flags_we),
      .i_wr_addr(init_wr ? init_addr_r : bop_r[2].sta),
      .i_wr_data(init_wr ? '0 : b_flags)
  );

  aud_ram_1r1w #(
      .DEPTH(N_STA),
      .WIDTH(STATE_BITS)
  ) u_state (
      .i_clk    (i_clk),
      .i_rd_en  (brd_en_r),
      .i_rd_addr(brd_sta_r),
      .o_rd_data(state_rd),
      .i_wr_en  (init_wr || state_we),
      .i_wr_addr(init_wr ? init_addr_r : state_waddr),
      .i_wr_data(init_wr ? '0 : state_wdata)
  );

  // ==========================================================================
  // Backlog path
  // ==========================================================================

  // One event per cycle, never held back. Flag writes of the commit path
  // after the read are recorded with the event.
  always_ff @(posedge i_clk) begin
    aop_r[0].valid    <= i_rst_n && i_bl_valid;
    aop_r[0].sta      <= i_bl_queue[QUEUE_W-1:TID_W];
    aop_r[0].tid      <= i_bl_queue[TID_W-1:0];
    aop_r[0].nonempty <= i_bl_nonempty;
    for (int k = 1; k <= 4; k++) begin
      aop_r[k] <= aop_r[k-1];
      if (!i_rst_n) aop_r[k].valid <= 1'b0;
    end
    aword_r[3] <= a_new;
    aword_r[4] <= aword_r[3];
  end

  always_ff @(posedge i_clk) begin
    for (int k = 1; k <= 2; k++) begin
      logic   fix;
      flags_t value;
      fix   = (k == 1) ? 1'b0 : aflag_fix_r[k-1];
      value = (k == 1) ? '0 : aflag_val_r[k-1];
      if (b_flags_we && bop_r[2].sta == aop_r[k-1].sta) begin
        fix   = 1'b1;
        value = b_flags;
      end
      aflag_fix_r[k] <= fix;
      aflag_val_r[k] <= value;
    end
  end

  always_comb begin
    logic [AC_W-1:0] ac;
    logic [N_AC-1:0] acs;
    a_old = abl_rd;
    if (aop_r[4].valid && aop_r[4].sta == aop_r[2].sta) a_old = aword_r[4];
    if (aop_r[3].valid && aop_r[3].sta == aop_r[2].sta) a_old = aword_r[3];
    a_flags = aflag_fix_r[2] ? aflag_val_r[2] : aflags_rd;
    if (b_flags_we && bop_r[2].sta == aop_r[2].sta) a_flags = b_flags;

    a_new = a_old;
    a_new[aop_r[2].tid] = aop_r[2].nonempty;
    ac = tid_to_ac(aop_r[2].tid);
    acs = busy_acs(a_old);

    a_join = a_we && aop_r[2].nonempty && !acs[ac] && a_flags.enable && a_flags.radios != '0;
    a_join_rec.sta = aop_r[2].sta;
    a_join_rec.acs = N_AC'(1) << ac;
    a_join_rec.radios = a_flags.radios;

    // A commit of the same station in this cycle reports the change of both
    a_tim_rec.sta = aop_r[2].sta;
    a_tim_rec.value = tim_of(a_flags.radios, a_flags.sleep, a_new);
    a_tim_rec.change = tim_of(a_flags.radios, a_flags.sleep, a_old) ^ a_tim_rec.value;
  end

  assign a_we  = aop_r[2].valid;
  assign a_tim = a_we && a_tim_rec.change != '0 && !b_same;

  // ==========================================================================
  // Commit path
  // ==========================================================================

  always_comb begin
    cmd_in                          = '0;
    cmd_in.sta                      = i_sta_wr.sta;
    cmd_in.state.sched.enable       = i_sta_wr.cfg.enable;
    cmd_in.state.sched.radios       = i_sta_wr.cfg.radios;
    cmd_in.state.sched.sleep        = i_sta_wr.cfg.sleep;
    cmd_in.state.sched.weight       = i_sta_wr.cfg.weight;
    cmd_in.state.sched.twt_start    = i_sta_wr.cfg.twt_start;
    cmd_in.state.sched.twt_duration = i_sta_wr.cfg.twt_duration;
    cmd_in.state.twt_interval       = i_sta_wr.cfg.twt_interval;
  end

  aud_fifo #(
      .DEPTH(CMD_DEPTH),
      .WIDTH($bits(cmd_t))
  ) u_cmd_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_sta_wr_valid),
      .i_data (cmd_in),
      .o_full (cmd_full),
      .i_pop  (cmd_pop),
      .o_data (cmd_head),
      .o_empty(cmd_empty),
      .o_count(cmd_count_unused)
  );

  // A commit waits for a sweep of its station, and a sweep for every
  // operation on its station, because the sweep writes late.
  function automatic logic in_flight(input sop_t [BLAST:0] ops, input logic [STA_W-1:0] sta,
                                     input logic sweeps_only);
    logic hit;
    hit = 1'b0;
    for (int k = 0; k <= BLAST; k++) begin
      if (ops[k].kind != SOP_NONE && (!sweeps_only || ops[k].kind == SOP_SWEEP) &&
          ops[k].sta == sta) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // Room in the output queues for the commits that may still push
  always_comb begin
    logic [2:0] pushing;
    pushing  = '0;
    cmd_busy = 1'b0;
    for (int k = 0; k <= 2; k++) begin
      if (bop_r[k].kind == SOP_CMD) pushing = pushing + 1'b1;
    end
    for (int k = 0; k <= BLAST; k++) begin
      if (bop_r[k].kind == SOP_CMD) cmd_busy = 1'b1;
    end
    room = 32'(bjoin_count) + 32'(pushing) < JOIN_DEPTH &&
        32'(tim_count[0]) + 32'(tim_count[1]) + 32'(pushing) + 4 <= 2 * TIM_DEPTH;
  end

  assign sweep_limit = (i_num_sta == '0 || i_num_sta > STAN_W'(N_STA)) ? STAN_W'(N_STA) : i_num_sta;

  always_comb begin
    logic cmd_ok;
    logic sweep_ok;
    cmd_ok   = init_done_r && !cmd_empty && room && !in_flight(bop_r, cmd_head.sta, 1'b1);
    sweep_ok = init_done_r && !in_flight(bop_r, sweep_sta_r, 1'b0);
    issue    = '0;
    if (cmd_ok) begin
      issue.kind  = SOP_CMD;
      issue.sta   = cmd_head.sta;
      issue.state = cmd_head.state;
    end else if (sweep_ok) begin
      issue.kind = SOP_SWEEP;
      issue.sta  = sweep_sta_r;
    end
  end

  assign cmd_pop = issue.kind == SOP_CMD;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_sta_r <= '0;
    end else if (issue.kind == SOP_SWEEP) begin
      sweep_sta_r <= (STAN_W'(sweep_sta_r) + 1'b1 >= sweep_limit) ? '0 : sweep_sta_r + 1'b1;
    end
  end

  // The read address has a register of its own, so that the load of the RAM
  // inputs stays off the issue checks. It holds while idle, which keeps
  // synthesis from merging it with the operation register.
  always_ff @(posedge i_clk) begin
    brd_en_r <= i_rst_n && issue.kind != SOP_NONE;
    if (issue.kind != SOP_NONE) brd_sta_r <= issue.sta;
  end

  always_ff @(posedge i_clk) begin
    bop_r[0] <= issue;
    for (int k = 1; k <= BLAST; k++) bop_r[k] <= bop_r[k-1];
    if (!i_rst_n) begin
      for (int k = 0; k <= BLAST; k++) bop_r[k].kind <= SOP_NONE;
    end
  end

  // Backlog writes after the read
  always_ff @(posedge i_clk) begin
    for (int k = 1; k <= 2; k++) begin
      logic             fix;
      logic [N_TID-1:0] value;
      fix   = (k == 1) ? 1'b0 : bfix_r[k-1];
      value = (k == 1) ? '0 : bval_r[k-1];
      if (a_we && aop_r[2].sta == bop_r[k-1].sta) begin
        fix   = 1'b1;
        value = a_new;
      end
      bfix_r[k] <= fix;
      bval_r[k] <= value;
    end
  end

  // The state read missed the commits of the two operations ahead
  always_comb begin
    state_old = state_rd;
    if (bop_r[4].kind == SOP_CMD && bop_r[4].sta == bop_r[2].sta) state_old = state4_r;
    if (bop_r[3].kind == SOP_CMD && bop_r[3].sta == bop_r[2].sta) state_old = state3_r;

    b_after  = bfix_r[2] ? bval_r[2] : bbl_rd;
    b_before = b_after;
    if (b_same) begin
      b_before = a_old;
      b_after  = a_new;
    end
  end

  assign b_same         = a_we && aop_r[2].sta == bop_r[2].sta && bop_r[2].kind == SOP_CMD;
  assign b_flags_we     = bop_r[2].kind == SOP_CMD;
  assign b_flags.enable = bop_r[2].state.sched.enable;
  assign b_flags.radios = bop_r[2].state.sched.radios;
  assign b_flags.sleep  = bop_r[2].state.sched.sleep;

  always_comb begin
    logic [N_RADIO-1:0] added;
    state2 = (bop_r[2].kind == SOP_CMD) ? bop_r[2].state : state_old;

    if (!bop_r[2].state.sched.enable) begin
      added = '0;
    end else if (!state_old.sched.enable) begin
      added = bop_r[2].state.sched.radios;
    end else begin
      added = bop_r[2].state.sched.radios & ~state_old.sched.radios;
    end
    b_join_rec.sta = bop_r[2].sta;
    b_join_rec.acs = busy_acs(b_after);
    b_join_rec.radios = added;
    b_join = b_flags_we && added != '0 && b_join_rec.acs != '0;

    b_tim_rec.sta = bop_r[2].sta;
    b_tim_rec.value = tim_of(b_flags.radios, b_flags.sleep, b_after);
    b_tim_rec.change = tim_of(state_old.sched.radios, state_old.sched.sleep, b_before) ^
        b_tim_rec.value;
    b_tim = b_flags_we && b_tim_rec.change != '0;
  end

  always_ff @(posedge i_clk) begin
    state3_r <= state2;
    state4_r <= state3_r;
  end

  // ==========================================================================
  // TWT advance
  // ==========================================================================

  aud_atf_twt u_twt (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_now_us(i_now_us),
      .i_valid (bop_r[2].kind == SOP_SWEEP),
      .i_state (state_old),
      .o_ended (twt_ended),
      .o_state (twt_state)
  );

  // A sweep result is dropped while a commit is on its way, because the
  // walker copy has already been written with the committed entry.
  assign advance = twt_ended && bop_r[BLAST].kind == SOP_SWEEP && !i_sta_wr_valid && cmd_empty &&
      !cmd_busy;

  always_comb begin
    state_we    = 1'b0;
    state_waddr = bop_r[2].sta;
    state_wdata = state2;
    if (bop_r[2].kind == SOP_CMD) begin
      state_we = 1'b1;
    end else if (advance) begin
      state_we    = 1'b1;
      state_waddr = bop_r[BLAST].sta;
      state_wdata = twt_state;
    end
  end

  assign o_cfg_wr_valid = advance;
  assign o_cfg_wr_sta   = bop_r[BLAST].sta;
  assign o_cfg_wr       = state_wdata.sched;

  // ==========================================================================
  // Join queues
  // ==========================================================================

  aud_fifo #(
      .DEPTH(JOIN_DEPTH),
      .WIDTH(JOIN_W)
  ) u_ajoin_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (a_join),
      .i_data (a_join_rec),
      .o_full (ajoin_full),
      .i_pop  (i_join_ready && o_join_valid && !use_b),
      .o_data (ajoin_head),
      .o_empty(ajoin_empty),
      .o_count(ajoin_count_unused)
  );

  aud_fifo #(
      .DEPTH(JOIN_DEPTH),
      .WIDTH(JOIN_W)
  ) u_bjoin_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (b_join),
      .i_data (b_join_rec),
      .o_full (bjoin_full_unused),
      .i_pop  (i_join_ready && o_join_valid && use_b),
      .o_data (bjoin_head),
      .o_empty(bjoin_empty),
      .o_count(bjoin_count)
  );

  // Backlog joins go first, because that path cannot wait. A join of several
  // ACs is held until it is taken, so the choice only changes between
  // transfers.
  always_comb begin
    if (hold_r) use_b = grant_b_r;
    else use_b = ajoin_empty;
  end

  assign o_join_valid = use_b ? !bjoin_empty : !ajoin_empty;
  assign o_join       = use_b ? bjoin_head : ajoin_head;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r    <= 1'b0;
      grant_b_r <= 1'b0;
    end else begin
      hold_r <= o_join_valid && !i_join_ready;
      if (o_join_valid) grant_b_r <= use_b;
    end
  end

  // ==========================================================================
  // TIM queue
  // ==========================================================================

  // Two banks written and read in turn keep the records in order while both
  // paths push in the same cycle.
  always_comb begin
    tim_rec_t first;
    first               = a_tim ? a_tim_rec : b_tim_rec;
    tim_push            = '0;
    tim_data            = '0;
    tim_push[tim_wr_r]  = a_tim || b_tim;
    tim_data[tim_wr_r]  = first;
    tim_push[!tim_wr_r] = a_tim && b_tim;
    tim_data[!tim_wr_r] = b_tim_rec;
  end

  for (genvar k = 0; k < 2; k++) begin : g_tim_bank
    aud_fifo #(
        .DEPTH(TIM_DEPTH),
        .WIDTH(TIM_W)
    ) u_tim_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (tim_push[k]),
        .i_data (tim_data[k]),
        .o_full (tim_full[k]),
        .i_pop  (i_tim_ready && o_tim_valid && tim_rd_r == 1'(k)),
        .o_data (tim_head[k]),
        .o_empty(tim_empty[k]),
        .o_count(tim_count[k])
    );
  end

  assign o_tim_valid = !tim_empty[tim_rd_r];
  assign o_tim       = tim_head[tim_rd_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tim_wr_r <= 1'b0;
      tim_rd_r <= 1'b0;
    end else begin
      if (a_tim != b_tim) tim_wr_r <= !tim_wr_r;
      if (i_tim_ready && o_tim_valid) tim_rd_r <= !tim_rd_r;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_cmd_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sta_wr_valid |-> !cmd_full || cmd_pop)
  else $error("aud_atf_sta: commit queue overflow");

  a_ajoin_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a_join |-> !ajoin_full || (i_join_ready && o_join_valid && !use_b))
  else $error("aud_atf_sta: backlog join queue overflow");

  a_bjoin_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_join |-> 32'(bjoin_count) < JOIN_DEPTH)
  else $error("aud_atf_sta: commit join queue overflow");

  for (genvar k = 0; k < 2; k++) begin : g_tim_check
    a_tim_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tim_push[k] |-> !tim_full[k] || (i_tim_ready && o_tim_valid && tim_rd_r == 1'(k)))
    else $error("aud_atf_sta: TIM queue overflow");
  end

  a_no_event_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done_r |-> !i_sta_wr_valid && !i_bl_valid)
  else $error("aud_atf_sta: commit or backlog event during the init sweep");

  a_sweep_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue.kind != SOP_NONE |-> !in_flight(
      bop_r, issue.sta, issue.kind != SOP_SWEEP
  ))
  else $error("aud_atf_sta: operation issued beside a sweep of its station");

  a_join_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_join_valid && !i_join_ready |=> o_join_valid && $stable(
      o_join
  ))
  else $error("aud_atf_sta: join request changed before it was taken");

  a_state_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(bop_r[2].kind == SOP_CMD && twt_ended && bop_r[BLAST].kind == SOP_SWEEP && advance))
  else $error("aud_atf_sta: commit and TWT advance write the state in one cycle");
`endif

endmodule
