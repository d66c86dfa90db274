// ============================================================================
// aud_agg.sv  A-MPDU builder, three lanes and the aging sweep
// ============================================================================

module aud_agg
  import aud_pkg::*;
  import aud_agg_pkg::*;
#(
    parameter int SWEEP_GAP = 64
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_init_done,
    output logic               o_init_done,
    input  logic               i_enable,
    input  ac_cfg_t [N_AC-1:0] i_ac_cfg,
    input  logic               i_sta_wr_valid,
    input  sta_wr_t            i_sta_wr,
    input  logic    [TS_W-1:0] i_now_tu,

    // Batch request
    input  logic       [N_RADIO-1:0] i_req_valid,
    output logic       [N_RADIO-1:0] o_req_ready,
    input  batch_req_t [N_RADIO-1:0] i_req,

    // MPDU stream
    output logic [N_RADIO-1:0]       o_mpdu_tvalid,
    input  logic [N_RADIO-1:0]       i_mpdu_tready,
    output logic [N_RADIO-1:0][63:0] o_mpdu_tdata,
    output logic [N_RADIO-1:0]       o_mpdu_tlast,

    // Candidates
    input  logic  [N_RADIO-1:0][N_AC-1:0] i_cand_valid,
    input  cand_t [N_RADIO-1:0][N_AC-1:0] i_cand,
    output logic  [N_RADIO-1:0]           o_cand_take,
    output logic  [N_RADIO-1:0][AC_W-1:0] o_cand_take_ac,

    // Window open
    output logic      [N_CTX-1:0] o_open_valid,
    input  logic      [N_CTX-1:0] i_open_ready,
    output queue_t    [N_CTX-1:0] o_open_queue,
    input  logic      [N_CTX-1:0] i_open_rsp_valid,
    input  logic      [N_CTX-1:0] i_open_ok,
    input  open_rsp_t [N_CTX-1:0] i_open_rsp,

    // Buffer readers
    output logic     [N_CTX-1:0] o_rd_open_valid,
    input  logic     [N_CTX-1:0] i_rd_open_ready,
    output queue_t   [N_CTX-1:0] o_rd_open_queue,
    input  logic     [N_CTX-1:0] i_rd_info_valid,
    input  rd_info_t [N_CTX-1:0] i_rd_info,
    input  logic     [N_CTX-1:0] i_rd_valid,
    output logic     [N_CTX-1:0] o_rd_ready,
    input  rd_beat_t [N_CTX-1:0] i_rd_beat,
    output logic     [N_CTX-1:0] o_commit_valid,
    input  logic     [N_CTX-1:0] i_commit_ready,
    output commit_t  [N_CTX-1:0] o_commit,

    // Expired marks
    output logic  o_mark_valid,
    input  logic  i_mark_ready,
    output ptr_t  o_mark_ptr,
    output slot_t o_mark_slot,

    // Batch records
    output logic       [N_CTX-1:0] o_rec_valid,
    input  logic       [N_CTX-1:0] i_rec_ready,
    output batch_rec_t [N_CTX-1:0] o_rec,

    // Rate table and arithmetic
    output logic    [N_RADIO-1:0]             o_tab_rd_valid,
    output logic    [N_RADIO-1:0][ STA_W-1:0] o_tab_rd_sta,
    input  logic    [N_RADIO-1:0]             i_tab_valid,
    input  logic    [N_RADIO-1:0][RATE_W-1:0] i_tab_rate,
    input  recip_t  [N_RADIO-1:0]             i_tab_recip,
    output logic    [N_RADIO-1:0]             o_op_valid,
    input  logic    [N_RADIO-1:0]             i_op_ready,
    output rcp_op_t [N_RADIO-1:0]             o_op,
    input  logic    [N_RADIO-1:0]             i_res_valid,
    input  logic    [N_RADIO-1:0][ AIR_W-1:0] i_res,

    // Deficit charge
    output logic     o_charge_valid,
    input  logic     i_charge_ready,
    output def_upd_t o_charge
);

  localparam int SWEEP = N_RADIO;
  localparam int LIM_W = $bits(limits_t);
  localparam int RADIX_W = $clog2(N_RADIO);

  // Round-robin pick among N_RADIO requests, starting after the last grant
  function automatic logic [N_RADIO-1:0] rr_pick(input logic [N_RADIO-1:0] request,
                                                 input logic [RADIX_W-1:0] last);
    logic [N_RADIO-1:0] grant;
    grant = '0;
    for (int step = 1; step <= N_RADIO; step++) begin
      for (int r = 0; r < N_RADIO; r++) begin
        if ((int'(last) + step) % N_RADIO == r && request[r] && grant == '0) begin
          grant[r] = 1'b1;
        end
      end
    end
    return grant;
  endfunction

  function automatic logic [RADIX_W-1:0] index_of(input logic [N_RADIO-1:0] onehot);
    logic [RADIX_W-1:0] index;
    index = '0;
    for (int r = 0; r < N_RADIO; r++) begin
      if (onehot[r]) begin
        index = RADIX_W'(r);
      end
    end
    return index;
  endfunction

  // ==========================================================================
  // Station limit table
  // ==========================================================================

  logic                             init_busy_r;
  logic    [  STA_W-1:0]            init_addr_r;
  logic                             lim_wr_en;
  logic    [  STA_W-1:0]            lim_wr_addr;
  limits_t                          lim_wr_data;
  logic    [N_RADIO-1:0]            lim_req;
  logic    [N_RADIO-1:0][STA_W-1:0] lim_sta;
  logic    [N_RADIO-1:0]            lim_grant;
  logic    [RADIX_W-1:0]            lim_last_r;
  logic    [N_RADIO-1:0]            lim_grant_d1_r;
  logic    [N_RADIO-1:0]            lim_grant_d2_r;
  logic    [N_RADIO-1:0]            lim_valid_r;
  logic    [  LIM_W-1:0]            lim_rd_data;
  limits_t                          lim_data_r;
  logic    [  STA_W-1:0]            lim_rd_addr;

  // Reset sweep of the table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_busy_r <= 1'b1;
      init_addr_r <= '0;
    end else if (init_busy_r) begin
      init_addr_r <= init_addr_r + 1'b1;
      if (init_addr_r == STA_W'(N_STA - 1)) begin
        init_busy_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !init_busy_r;

  always_comb begin
    lim_wr_en   = init_busy_r || i_sta_wr_valid;
    lim_wr_addr = init_busy_r ? init_addr_r : i_sta_wr.sta;
    lim_wr_data = '0;
    if (!init_busy_r) begin
      lim_wr_data.max_bytes = i_sta_wr.cfg.max_bytes;
      lim_wr_data.max_mpdus = i_sta_wr.cfg.max_mpdus;
    end
  end

  // One read per cycle, round robin over the lanes
  assign lim_grant = init_busy_r ? '0 : rr_pick(lim_req, lim_last_r);

  always_comb begin
    lim_rd_addr = '0;
    for (int r = 0; r < N_RADIO; r++) begin
      if (lim_grant[r]) begin
        lim_rd_addr = lim_sta[r];
      end
    end
  end

  aud_ram_1r1w #(
      .DEPTH(N_STA),
      .WIDTH(LIM_W)
  ) u_lim_ram (
      .i_clk    (i_clk),
      .i_rd_en  (lim_grant != '0),
      .i_rd_addr(lim_rd_addr),
      .o_rd_data(lim_rd_data),
      .i_wr_en  (lim_wr_en),
      .i_wr_addr(lim_wr_addr),
      .i_wr_data(lim_wr_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lim_last_r     <= RADIX_W'(N_RADIO - 1);
      lim_grant_d1_r <= '0;
      lim_grant_d2_r <= '0;
      lim_valid_r    <= '0;
    end else begin
      if (lim_grant != '0) begin
        lim_last_r <= index_of(lim_grant);
      end
      lim_grant_d1_r <= lim_grant;
      lim_grant_d2_r <= lim_grant_d1_r;
      lim_valid_r    <= lim_grant_d2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lim_grant_d2_r != '0) begin
      lim_data_r <= limits_t'(lim_rd_data);
    end
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================

  logic [N_RADIO-1:0] charge_valid;
  logic [N_RADIO-1:0] charge_grant;
  def_upd_t [N_RADIO-1:0] charge;

  for (genvar r = 0; r < N_RADIO; r++) begin : g_lane
    aud_agg_lane #(
        .RADIO(r)
    ) u_lane (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_init_done     (i_init_done),
        .i_enable        (i_enable),
        .i_ac_cfg        (i_ac_cfg),
        .i_now_tu        (i_now_tu),
        .i_req_valid     (i_req_valid[r]),
        .o_req_ready     (o_req_ready[r]),
        .i_req           (i_req[r]),
        .o_mpdu_tvalid   (o_mpdu_tvalid[r]),
        .i_mpdu_tready   (i_mpdu_tready[r]),
        .o_mpdu_tdata    (o_mpdu_tdata[r]),
        .o_mpdu_tlast    (o_mpdu_tlast[r]),
        .i_cand_valid    (i_cand_valid[r]),
        .i_cand          (i_cand[r]),
        .o_cand_take     (o_cand_take[r]),
        .o_cand_take_ac  (o_cand_take_ac[r]),
        .o_open_valid    (o_open_valid[r]),
        .i_open_ready    (i_open_ready[r]),
        .o_open_queue    (o_open_queue[r]),
        .i_open_rsp_valid(i_open_rsp_valid[r]),
        .i_open_ok       (i_open_ok[r]),
        .i_open_rsp      (i_open_rsp[r]),
        .o_rec_valid     (o_rec_valid[r]),
        .i_rec_ready     (i_rec_ready[r]),
        .o_rec           (o_rec[r]),
        .o_rd_open_valid (o_rd_open_valid[r]),
        .i_rd_open_ready (i_rd_open_ready[r]),
        .o_rd_open_queue (o_rd_open_queue[r]),
        .i_rd_info_valid (i_rd_info_valid[r]),
        .i_rd_info       (i_rd_info[r]),
        .i_rd_valid      (i_rd_valid[r]),
        .o_rd_ready      (o_rd_ready[r]),
        .i_rd_beat       (i_rd_beat[r]),
        .o_commit_valid  (o_commit_valid[r]),
        .i_commit_ready  (i_commit_ready[r]),
        .o_commit        (o_commit[r]),
        .o_lim_req       (lim_req[r]),
        .o_lim_sta       (lim_sta[r]),
        .i_lim_grant     (lim_grant[r]),
        .i_lim_valid     (lim_valid_r[r]),
        .i_lim           (lim_data_r),
        .o_tab_rd_valid  (o_tab_rd_valid[r]),
        .o_tab_rd_sta    (o_tab_rd_sta[r]),
        .i_tab_valid     (i_tab_valid[r]),
        .i_tab_rate      (i_tab_rate[r]),
        .i_tab_recip     (i_tab_recip[r]),
        .o_op_valid      (o_op_valid[r]),
        .i_op_ready      (i_op_ready[r]),
        .o_op            (o_op[r]),
        .i_res_valid     (i_res_valid[r]),
        .i_res           (i_res[r]),
        .o_charge_valid  (charge_valid[r]),
        .i_charge_ready  (charge_grant[r]),
        .o_charge        (charge[r])
    );
  end

  // ==========================================================================
  // Deficit charge
  // ==========================================================================

  logic [RADIX_W-1:0] charge_last_r;
  logic               charge_free;

  assign charge_free  = !o_charge_valid || i_charge_ready;
  assign charge_grant = charge_free ? rr_pick(charge_valid, charge_last_r) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_charge_valid <= 1'b0;
      charge_last_r  <= RADIX_W'(N_RADIO - 1);
    end else begin
      if (charge_grant != '0) begin
        o_charge_valid <= 1'b1;
        charge_last_r  <= index_of(charge_grant);
      end else if (i_charge_ready) begin
        o_charge_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < N_RADIO; r++) begin
      if (charge_grant[r]) begin
        o_charge <= charge[r];
      end
    end
  end

  // ==========================================================================
  // Aging sweep
  // ==========================================================================

  aud_agg_sweep #(
      .GAP(SWEEP_GAP)
  ) u_sweep (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_init_done     (i_init_done),
      .i_ac_cfg        (i_ac_cfg),
      .i_now_tu        (i_now_tu),
      .o_open_valid    (o_open_valid[SWEEP]),
      .i_open_ready    (i_open_ready[SWEEP]),
      .o_open_queue    (o_open_queue[SWEEP]),
      .i_open_rsp_valid(i_open_rsp_valid[SWEEP]),
      .i_open_ok       (i_open_ok[SWEEP]),
      .i_open_rsp      (i_open_rsp[SWEEP]),
      .o_rec_valid     (o_rec_valid[SWEEP]),
      .i_rec_ready     (i_rec_ready[SWEEP]),
      .o_rec           (o_rec[SWEEP]),
      .o_rd_open_valid (o_rd_open_valid[SWEEP]),
      .i_rd_open_ready (i_rd_open_ready[SWEEP]),
      .o_rd_open_queue (o_rd_open_queue[SWEEP]),
      .i_rd_info_valid (i_rd_info_valid[SWEEP]),
      .i_rd_info       (i_rd_info[SWEEP]),
      .i_rd_valid      (i_rd_valid[SWEEP]),
      .o_rd_ready      (o_rd_ready[SWEEP]),
      .i_rd_beat       (i_rd_beat[SWEEP]),
      .o_commit_valid  (o_commit_valid[SWEEP]),
      .i_commit_ready  (i_commit_ready[SWEEP]),
      .o_commit        (o_commit[SWEEP]),
      .o_mark_valid    (o_mark_valid),
      .i_mark_ready    (i_mark_ready),
      .o_mark_ptr      (o_mark_ptr),
      .o_mark_slot     (o_mark_slot)
  );

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_sta_wr_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sta_wr_valid |-> !init_busy_r)
  else $error("aud_agg: station write during the reset sweep");

  a_lim_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lim_grant))
  else $error("aud_agg: two limit reads granted");

  a_charge_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(charge_grant))
  else $error("aud_agg: two charges granted");

  a_charge_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_charge_valid && !i_charge_ready |=> o_charge_valid && $stable(
      o_charge
  ))
  else $error("aud_agg: charge changed before ready");

  a_charge_ready_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_charge_ready))
  else $error("aud_agg: charge ready unknown");
`endif

endmodule
