// ============================================================================
// aud_atf_sta.sv  Station pipeline for commits, backlog and TWT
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

  localparam int LAST = 5;  // write stage
  localparam int BL_DEPTH = 32;
  localparam int CMD_DEPTH = 8;
  localparam int OUT_DEPTH = 8;
  localparam int STARVE = 63;

  typedef enum logic [1:0] {
    SOP_NONE  = 2'd0,
    SOP_CMD   = 2'd1,
    SOP_BL    = 2'd2,
    SOP_SWEEP = 2'd3
  } sta_op_e;

  typedef struct packed {
    logic [STA_W-1:0] sta;
    logic [TID_W-1:0] tid;
    logic             nonempty;
  } bl_evt_t;

  typedef struct packed {
    logic [STA_W-1:0] sta;
    sta_state_t       state;
  } cmd_t;

  typedef struct packed {
    sta_op_e          kind;
    logic [STA_W-1:0] sta;
    logic [TID_W-1:0] tid;
    logic             nonempty;
    sta_state_t       state;     // commits
  } sop_t;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  logic                                 init_done_r;
  logic       [              STA_W-1:0] init_addr_r;

  logic                                 bl_empty;
  logic                                 bl_full;
  bl_evt_t                              bl_head;
  logic                                 bl_pop;
  logic                                 cmd_empty;
  logic                                 cmd_full;
  cmd_t                                 cmd_head;
  logic                                 cmd_pop;
  cmd_t                                 cmd_in;
  logic       [ $clog2(BL_DEPTH+1)-1:0] bl_count_unused;
  logic       [$clog2(CMD_DEPTH+1)-1:0] cmd_count;
  logic                                 cmd_urgent;
  logic                                 join_full_unused;
  logic                                 tim_full_unused;

  logic                                 join_push;
  join_t                                join_in;
  logic                                 join_empty;
  logic       [$clog2(OUT_DEPTH+1)-1:0] join_count;
  logic                                 tim_push;
  tim_rec_t                             tim_in;
  logic                                 tim_empty;
  logic       [$clog2(OUT_DEPTH+1)-1:0] tim_count;

  sop_t       [                 LAST:1] op_r;
  sop_t                                 issue;
  logic                                 issue_cmd;
  logic                                 issue_bl;
  logic                                 issue_sweep;
  logic       [                    5:0] starve_r;
  logic       [              STA_W-1:0] sweep_sta_r;
  logic       [             STAN_W-1:0] sweep_limit;
  logic       [                    3:0] pushing;
  logic                                 room;
  logic                                 cmd_busy;

  sta_state_t                           state_rd;
  sta_word_t                            word_rd;
  sta_state_t                           state_old;
  sta_word_t                            word_old;
  sta_state_t                           state2;
  sta_word_t                            word2;
  logic                                 state_we;
  logic       [              STA_W-1:0] state_waddr;
  sta_state_t                           state_wdata;

  // Stage data
  sta_state_t                           state3_r;
  sta_word_t                            word3_r;
  logic       [               US_W-1:0] diff3_r;
  sta_state_t                           state4_r;
  sta_word_t                            word4_r;
  logic                                 ended4_r;
  logic       [               US_W-1:0] over4_r;
  sta_state_t                           state5_r;
  logic                                 ended5_r;
  logic       [               US_W-1:0] step5_r;
  logic       [               US_W-1:0] new_start;
  logic                                 advance;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [5:0] lead_zeros(input logic [US_W-1:0] value);
    logic [5:0] count;
    count = 6'd32;
    for (int b = 0; b < US_W; b++) begin
      if (value[b]) count = 6'(US_W - 1 - b);
    end
    return count;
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

  assign o_init_done = init_done_r;

  // ==========================================================================
  // Input queues
  // ==========================================================================

  aud_fifo #(
      .DEPTH(BL_DEPTH),
      .WIDTH($bits(bl_evt_t))
  ) u_bl_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_bl_valid),
      .i_data ({i_bl_queue, i_bl_nonempty}),
      .o_full (bl_full),
      .i_pop  (bl_pop),
      .o_data (bl_head),
      .o_empty(bl_empty),
      .o_count(bl_count_unused)
  );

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
      .o_count(cmd_count)
  );

  // ==========================================================================
  // Issue
  // ==========================================================================

  // Commits and backlog events follow each other on one station through the
  // forwarding of stage 2. Only the TWT sweep, which writes late, waits for
  // the station to leave the pipeline.
  function automatic logic in_flight(input sop_t [LAST:1] ops, input logic [STA_W-1:0] sta,
                                     input logic sweeps_only);
    logic hit;
    hit = 1'b0;
    for (int k = 1; k <= LAST; k++) begin
      if (ops[k].kind != SOP_NONE && (!sweeps_only || ops[k].kind == SOP_SWEEP) &&
          ops[k].sta == sta) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // Output queue room for the operations that may still push
  always_comb begin
    pushing  = '0;
    cmd_busy = 1'b0;
    for (int k = 1; k <= 2; k++) begin
      if (op_r[k].kind == SOP_CMD || op_r[k].kind == SOP_BL) pushing = pushing + 1'b1;
    end
    for (int k = 1; k <= LAST; k++) begin
      if (op_r[k].kind == SOP_CMD) cmd_busy = 1'b1;
    end
    room = (32'(join_count) + 32'(pushing) < OUT_DEPTH) &&
        (32'(tim_count) + 32'(pushing) < OUT_DEPTH);
  end

  assign sweep_limit = (i_num_sta == '0 || i_num_sta > STAN_W'(N_STA)) ? STAN_W'(N_STA) : i_num_sta;

  always_comb begin
    logic cmd_ok;
    logic bl_ok;
    logic sweep_ok;
    cmd_ok   = init_done_r && !cmd_empty && room && !in_flight(op_r, cmd_head.sta, 1'b1);
    bl_ok    = init_done_r && !bl_empty && room && !in_flight(op_r, bl_head.sta, 1'b1);
    sweep_ok = init_done_r && !in_flight(op_r, sweep_sta_r, 1'b0);

    issue_cmd   = 1'b0;
    issue_bl    = 1'b0;
    issue_sweep = 1'b0;
    if (sweep_ok && starve_r == 6'(STARVE)) begin
      issue_sweep = 1'b1;
    end else if (cmd_ok && (cmd_urgent || !bl_ok)) begin
      issue_cmd = 1'b1;
    end else if (bl_ok) begin
      issue_bl = 1'b1;
    end else if (sweep_ok) begin
      issue_sweep = 1'b1;
    end

    issue = '0;
    if (issue_cmd) begin
      issue.kind  = SOP_CMD;
      issue.sta   = cmd_head.sta;
      issue.state = cmd_head.state;
    end else if (issue_bl) begin
      issue.kind     = SOP_BL;
      issue.sta      = bl_head.sta;
      issue.tid      = bl_head.tid;
      issue.nonempty = bl_head.nonempty;
    end else if (issue_sweep) begin
      issue.kind = SOP_SWEEP;
      issue.sta  = sweep_sta_r;
    end
  end

  // Backlog events go first, because the buffer cannot hold them back. Commits
  // are slower than one every other cycle and pass when their queue fills.
  assign cmd_urgent = 32'(cmd_count) >= CMD_DEPTH / 2;

  assign cmd_pop = issue_cmd;
  assign bl_pop = issue_bl;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      starve_r    <= '0;
      sweep_sta_r <= '0;
    end else begin
      if (issue_sweep) begin
        starve_r    <= '0;
        sweep_sta_r <= (STAN_W'(sweep_sta_r) + 1'b1 >= sweep_limit) ? '0 : sweep_sta_r + 1'b1;
      end else if (init_done_r && starve_r != 6'(STARVE)) begin
        starve_r <= starve_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    op_r[1] <= issue;
    for (int k = 2; k <= LAST; k++) op_r[k] <= op_r[k-1];
    if (!i_rst_n) begin
      for (int k = 1; k <= LAST; k++) op_r[k].kind <= SOP_NONE;
    end
  end

  // ==========================================================================
  // RAMs
  // ==========================================================================

  // Commits write the entry in stage 2 and the sweep in stage 5. A sweep
  // never writes while a commit is in flight, so the two never meet.
  always_comb begin
    state_we    = 1'b0;
    state_waddr = op_r[2].sta;
    state_wdata = state2;
    if (op_r[2].kind == SOP_CMD) begin
      state_we = 1'b1;
    end else if (op_r[LAST].kind == SOP_SWEEP && advance) begin
      state_we                    = 1'b1;
      state_waddr                 = op_r[LAST].sta;
      state_wdata                 = state5_r;
      state_wdata.sched.twt_start = new_start;
    end
  end

  aud_ram_1r1w #(
      .DEPTH(N_STA),
      .WIDTH(STATE_BITS)
  ) u_state (
      .i_clk    (i_clk),
      .i_rd_en  (issue.kind != SOP_NONE),
      .i_rd_addr(issue.sta),
      .o_rd_data(state_rd),
      .i_wr_en  (!init_done_r || state_we),
      .i_wr_addr(init_done_r ? state_waddr : init_addr_r),
      .i_wr_data(init_done_r ? state_wdata : '0)
  );

  aud_ram_1r1w #(
      .DEPTH(N_STA),
      .WIDTH(WORD_BITS)
  ) u_word (
      .i_clk    (i_clk),
      .i_rd_en  (issue.kind != SOP_NONE),
      .i_rd_addr(issue.sta),
      .o_rd_data(word_rd),
      .i_wr_en  (!init_done_r || op_r[2].kind == SOP_CMD || op_r[2].kind == SOP_BL),
      .i_wr_addr(init_done_r ? op_r[2].sta : init_addr_r),
      .i_wr_data(init_done_r ? word2 : '0)
  );

  // ==========================================================================
  // Stage 2: new entry, backlog, joins and TIM
  // ==========================================================================

  // The RAM read missed the writes of the two operations ahead
  always_comb begin
    state_old = state_rd;
    word_old  = word_rd;
    if (op_r[4].kind == SOP_CMD && op_r[4].sta == op_r[2].sta) state_old = state4_r;
    if (op_r[3].kind == SOP_CMD && op_r[3].sta == op_r[2].sta) state_old = state3_r;
    if ((op_r[4].kind == SOP_CMD || op_r[4].kind == SOP_BL) && op_r[4].sta == op_r[2].sta) begin
      word_old = word4_r;
    end
    if ((op_r[3].kind == SOP_CMD || op_r[3].kind == SOP_BL) && op_r[3].sta == op_r[2].sta) begin
      word_old = word3_r;
    end
  end

  always_comb begin
    logic [   N_AC-1:0] acs;
    logic [N_RADIO-1:0] added;
    logic [   AC_W-1:0] ac;
    sop_t               op;
    op     = op_r[2];
    state2 = state_old;
    word2  = word_old;
    acs    = '0;
    for (int a = 0; a < N_AC; a++) begin
      acs[a] = word_old.backlog[ac_tid(AC_W'(a), 1'b0)] || word_old.backlog[ac_tid(AC_W'(a), 1'b1)];
    end
    ac          = tid_to_ac(op.tid);
    added       = '0;

    join_push   = 1'b0;
    join_in     = '0;
    join_in.sta = op.sta;

    case (op.kind)
      SOP_CMD: begin
        state2 = op.state;
        if (!op.state.sched.enable) begin
          added = '0;
        end else if (!state_old.sched.enable) begin
          added = op.state.sched.radios;
        end else begin
          added = op.state.sched.radios & ~state_old.sched.radios;
        end
        join_push      = added != '0 && acs != '0;
        join_in.acs    = acs;
        join_in.radios = added;
      end
      SOP_BL: begin
        word2.backlog[op.tid] = op.nonempty;
        join_push = op.nonempty && !acs[ac] && state_old.sched.enable &&
            state_old.sched.radios != '0;
        join_in.acs = N_AC'(1) << ac;
        join_in.radios = state_old.sched.radios;
      end
      default: ;
    endcase

    word2.tim     = state2.sched.radios & {N_RADIO{state2.sched.sleep && word2.backlog != '0}};
    tim_push      = (op.kind == SOP_CMD || op.kind == SOP_BL) && word2.tim != word_old.tim;
    tim_in.sta    = op.sta;
    tim_in.change = word2.tim ^ word_old.tim;
    tim_in.value  = word2.tim;
  end

  // ==========================================================================
  // Stages 3 to 5: TWT advance
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    state3_r <= state2;
    word3_r  <= word2;
    diff3_r  <= i_now_us - state_old.sched.twt_start;
    state4_r <= state3_r;
    word4_r  <= word3_r;
    state5_r <= state4_r;
  end

  // Once a period has ended the start moves by the largest power-of-two
  // multiple of the interval that stays behind the current time, so that a
  // start far in the past catches up within a few sweep passes.
  always_ff @(posedge i_clk) begin
    logic [US_W:0] over;
    over = {1'b0, diff3_r} - {1'b0, state3_r.sched.twt_duration};
    over4_r <= over[US_W-1:0];
    ended4_r <= op_r[3].kind == SOP_SWEEP && state3_r.sched.twt_duration != '0 &&
        state3_r.twt_interval != '0 && !diff3_r[US_W-1] && !over[US_W];
  end

  always_ff @(posedge i_clk) begin
    logic [5:0] zeros_over;
    logic [5:0] zeros_interval;
    logic [5:0] shift;
    zeros_over     = lead_zeros(over4_r);
    zeros_interval = lead_zeros(state4_r.twt_interval);
    shift          = (zeros_interval > zeros_over + 6'd1) ? zeros_interval - zeros_over - 6'd1 : '0;
    ended5_r <= ended4_r;
    step5_r  <= state4_r.twt_interval << shift;
  end

  assign new_start      = state5_r.sched.twt_start + step5_r;

  // A sweep result is dropped while a commit is on its way, because the
  // walker copy has already been written with the committed entry.
  assign advance        = ended5_r && !i_sta_wr_valid && cmd_empty && !cmd_busy;

  assign o_cfg_wr_valid = op_r[LAST].kind == SOP_SWEEP && advance;
  assign o_cfg_wr_sta   = op_r[LAST].sta;
  assign o_cfg_wr       = state_wdata.sched;

  // ==========================================================================
  // Output queues
  // ==========================================================================

  aud_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(join_t))
  ) u_join_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (join_push),
      .i_data (join_in),
      .o_full (join_full_unused),
      .i_pop  (i_join_ready && !join_empty),
      .o_data (o_join),
      .o_empty(join_empty),
      .o_count(join_count)
  );

  aud_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(tim_rec_t))
  ) u_tim_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (tim_push),
      .i_data (tim_in),
      .o_full (tim_full_unused),
      .i_pop  (i_tim_ready && !tim_empty),
      .o_data (o_tim),
      .o_empty(tim_empty),
      .o_count(tim_count)
  );

  assign o_join_valid = !join_empty;
  assign o_tim_valid  = !tim_empty;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_bl_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bl_valid |-> !bl_full || bl_pop)
  else $error("aud_atf_sta: backlog event queue overflow");

  a_cmd_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sta_wr_valid |-> !cmd_full || cmd_pop)
  else $error("aud_atf_sta: commit queue overflow");

  a_join_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      join_push |-> 32'(join_count) < OUT_DEPTH || (i_join_ready && !join_empty))
  else $error("aud_atf_sta: join queue overflow");

  a_tim_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tim_push |-> 32'(tim_count) < OUT_DEPTH || (i_tim_ready && !tim_empty))
  else $error("aud_atf_sta: TIM queue overflow");

  a_no_commit_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done_r |-> !i_sta_wr_valid && !i_bl_valid)
  else $error("aud_atf_sta: commit or backlog event during the init sweep");

  a_sweep_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue.kind != SOP_NONE |-> !in_flight(
      op_r, issue.sta, issue.kind != SOP_SWEEP
  ))
  else $error("aud_atf_sta: operation issued beside a sweep of its station");

  a_step_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      op_r[LAST].kind == SOP_SWEEP && ended5_r |-> step5_r != '0)
  else $error("aud_atf_sta: TWT advance of zero");
`endif

endmodule
