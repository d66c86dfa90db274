// ============================================================================
// aud_rcp.sv  Rate reciprocal and airtime arithmetic
// ============================================================================

module aud_rcp
  import aud_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_init_done,
    output logic o_init_done,

    // Rate update
    input  logic      i_rate_valid,
    output logic      o_rate_ready,
    input  rate_upd_t i_rate,
    output logic      o_rate_err,

    input logic [N_RADIO-1:0][OVH_W-1:0] i_overhead,

    // Table read, per lane
    input  logic   [N_RADIO-1:0]             i_tab_rd_valid,
    input  logic   [N_RADIO-1:0][ STA_W-1:0] i_tab_rd_sta,
    output logic   [N_RADIO-1:0]             o_tab_valid,
    output logic   [N_RADIO-1:0][RATE_W-1:0] o_tab_rate,
    output recip_t [N_RADIO-1:0]             o_tab_recip,

    // Operations, per lane
    input  logic    [N_RADIO-1:0]            i_op_valid,
    output logic    [N_RADIO-1:0]            o_op_ready,
    input  rcp_op_t [N_RADIO-1:0]            i_op,
    output logic    [N_RADIO-1:0]            o_res_valid,
    output logic    [N_RADIO-1:0][AIR_W-1:0] o_res
);

  localparam int TAB_LATENCY = 3;
  localparam int RES_LATENCY = 7;  // acceptance to result
  localparam logic [RATE_W-1:0] RATE_MIN = 16'd4;  // 1 Mb/s
  localparam logic [RATE_W-1:0] RATE_INIT = 16'd24;  // 6 Mb/s

  // Rate and reciprocal of one table entry
  typedef struct packed {
    logic [RATE_W-1:0] rate;
    recip_t            recip;
  } entry_t;

  // Table write carried alongside the reciprocal
  typedef struct packed {
    logic               all;    // init sweep, every radio
    logic [RADIO_W-1:0] radio;
    logic [STA_W-1:0]   sta;
    logic [RATE_W-1:0]  rate;
  } write_tag_t;

  // ==========================================================================
  // Init sweep
  // ==========================================================================

  logic                   sweep_active_r;
  logic       [STA_W-1:0] sweep_sta_r;
  logic                   init_done_r;
  logic                   recip_valid;
  write_tag_t             recip_tag;
  recip_t                 recip;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_active_r <= 1'b1;
      sweep_sta_r    <= '0;
    end else if (sweep_active_r) begin
      sweep_sta_r <= sweep_sta_r + 1'b1;
      if (sweep_sta_r == STA_W'(N_STA - 1)) begin
        sweep_active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
    end else if (recip_valid && recip_tag.all && recip_tag.sta == STA_W'(N_STA - 1)) begin
      init_done_r <= 1'b1;
    end
  end

  assign o_init_done = init_done_r;

  // ==========================================================================
  // Rate update port
  // ==========================================================================

  logic      rate_accept;
  logic      upd_valid_r;
  logic      rate_err_r;
  rate_upd_t upd_r;

  assign o_rate_ready = i_init_done && init_done_r;
  assign rate_accept  = i_rate_valid && o_rate_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r <= 1'b0;
      rate_err_r  <= 1'b0;
    end else begin
      upd_valid_r <= rate_accept && i_rate.code >= RATE_MIN && int'(i_rate.radio) < N_RADIO;
      rate_err_r  <= rate_accept && (i_rate.code < RATE_MIN || int'(i_rate.radio) >= N_RADIO);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rate_accept) begin
      upd_r <= i_rate;
    end
  end

  assign o_rate_err = rate_err_r;

  // ==========================================================================
  // Reciprocal
  // ==========================================================================

  logic                    core_valid;
  logic       [RATE_W-1:0] core_code;
  write_tag_t              core_tag;

  always_comb begin
    if (sweep_active_r) begin
      core_valid     = 1'b1;
      core_code      = RATE_INIT;
      core_tag.all   = 1'b1;
      core_tag.radio = '0;
      core_tag.sta   = sweep_sta_r;
      core_tag.rate  = RATE_INIT;
    end else begin
      core_valid     = upd_valid_r;
      core_code      = upd_r.code;
      core_tag.all   = 1'b0;
      core_tag.radio = upd_r.radio;
      core_tag.sta   = upd_r.sta;
      core_tag.rate  = upd_r.code;
    end
  end

  aud_rcp_recip #(
      .USER_W($bits(write_tag_t))
  ) u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(core_valid),
      .i_code (core_code),
      .i_user (core_tag),
      .o_valid(recip_valid),
      .o_user (recip_tag),
      .o_recip(recip)
  );

  // ==========================================================================
  // Rate tables
  // ==========================================================================

  logic   [N_RADIO-1:0]            tab_rd_valid_r;
  logic   [N_RADIO-1:0][STA_W-1:0] tab_rd_sta_r;
  logic   [N_RADIO-1:0]            tab_wait_r;
  logic   [N_RADIO-1:0]            tab_valid_r;
  entry_t                          write_entry;

  assign write_entry.rate  = recip_tag.rate;
  assign write_entry.recip = recip;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tab_rd_valid_r <= '0;
      tab_wait_r     <= '0;
      tab_valid_r    <= '0;
    end else begin
      tab_rd_valid_r <= i_tab_rd_valid;
      tab_wait_r     <= tab_rd_valid_r;
      tab_valid_r    <= tab_wait_r;
    end
  end

  always_ff @(posedge i_clk) begin
    tab_rd_sta_r <= i_tab_rd_sta;
  end

  for (genvar r = 0; r < N_RADIO; r++) begin : g_table
    entry_t read_entry;

    // A read sees every write made up to its own request cycle, because the
    // request is registered and the RAM returns old data on a collision.
    aud_ram_1r1w #(
        .DEPTH(N_STA),
        .WIDTH($bits(entry_t))
    ) u_ram (
        .i_clk    (i_clk),
        .i_rd_en  (tab_rd_valid_r[r]),
        .i_rd_addr(tab_rd_sta_r[r]),
        .o_rd_data(read_entry),
        .i_wr_en  (recip_valid && (recip_tag.all || int'(recip_tag.radio) == r)),
        .i_wr_addr(recip_tag.sta),
        .i_wr_data(write_entry)
    );

    assign o_tab_rate[r]  = read_entry.rate;
    assign o_tab_recip[r] = read_entry.recip;
  end

  assign o_tab_valid = tab_valid_r;

  // ==========================================================================
  // Operation arbiter
  // ==========================================================================

  logic    [RADIO_W-1:0] last_r;
  logic    [N_RADIO-1:0] after_last;
  logic    [N_RADIO-1:0] contenders;
  logic    [N_RADIO-1:0] grant;
  logic    [RADIO_W-1:0] grant_lane;
  rcp_op_t               grant_op;

  // Lanes after the last winner go first, then the lowest lane wins.
  always_comb begin
    for (int lane = 0; lane < N_RADIO; lane++) begin
      after_last[lane] = i_op_valid[lane] && lane > int'(last_r);
    end
    contenders = (after_last != '0) ? after_last : i_op_valid;
    grant      = contenders & ~(contenders - 1'b1);
    grant_lane = '0;
    grant_op   = '0;
    for (int lane = 0; lane < N_RADIO; lane++) begin
      if (grant[lane]) begin
        grant_lane = RADIO_W'(lane);
      end
      grant_op = grant_op | (grant[lane] ? i_op[lane] : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= RADIO_W'(N_RADIO - 1);
    end else if (grant != '0) begin
      last_r <= grant_lane;
    end
  end

  assign o_op_ready = grant;

  // ==========================================================================
  // Operation pipeline
  // ==========================================================================

  logic               ops_valid;
  logic [RADIO_W-1:0] ops_lane;
  logic [  AIR_W-1:0] ops_result;

  aud_rcp_ops u_ops (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (grant != '0),
      .i_lane    (grant_lane),
      .i_op      (grant_op),
      .i_overhead(i_overhead),
      .o_valid   (ops_valid),
      .o_lane    (ops_lane),
      .o_result  (ops_result)
  );

  for (genvar r = 0; r < N_RADIO; r++) begin : g_result
    assign o_res_valid[r] = ops_valid && int'(ops_lane) == r;
    assign o_res[r]       = ops_result;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [3:0] settled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= '0;
    end else if (settled_r != 4'(RES_LATENCY)) begin
      settled_r <= settled_r + 1'b1;
    end
  end

  a_rate_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rate_ready |-> i_init_done)
  else $error("aud_rcp: rate port ready before the reset sweep ended");

  a_rate_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rate_valid && !o_rate_ready |=> i_rate_valid && $stable(
      i_rate
  ))
  else $error("aud_rcp: rate update dropped or changed before its transfer");

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      grant
  ) && (grant & ~i_op_valid) == '0)
  else $error("aud_rcp: bad operation grant");

  a_grant_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_valid != '0 |-> grant != '0)
  else $error("aud_rcp: operation waiting with the pipeline free");

  a_sweep_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recip_valid && !recip_tag.all |-> init_done_r)
  else $error("aud_rcp: rate update inside the reset sweep");

  for (genvar r = 0; r < N_RADIO; r++) begin : g_assert_lane
    logic [3:0] outstanding_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        outstanding_r <= '0;
      end else begin
        outstanding_r <= outstanding_r + 4'(grant[r]) - 4'(o_res_valid[r]);
      end
    end

    a_op_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_op_valid[r] && !o_op_ready[r] |=> i_op_valid[r] && $stable(
        i_op[r]
    ))
    else $error("aud_rcp: lane %0d operation dropped or changed before its transfer", r);

    a_op_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        not ((i_op_valid[r] && !o_op_ready[r]) [* N_RADIO]))
    else $error("aud_rcp: lane %0d starved", r);

    a_res_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        settled_r == 4'(RES_LATENCY) |-> o_res_valid[r] == $past(
        grant[r], RES_LATENCY
    ))
    else $error("aud_rcp: lane %0d result out of order", r);

    a_res_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_valid[r] |-> outstanding_r != '0)
    else $error("aud_rcp: lane %0d result without an operation", r);

    a_tab_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        settled_r >= 4'(TAB_LATENCY) |-> o_tab_valid[r] == $past(
        i_tab_rd_valid[r], TAB_LATENCY
    ))
    else $error("aud_rcp: lane %0d table answer out of step", r);
  end
`endif

endmodule
