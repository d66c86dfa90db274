// ============================================================================
// aud_agg.sv  A-MPDU builder, three lanes and the aging sweep
// ============================================================================

module aud_agg
  import aud_pkg::*;
  import aud_agg_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_init_done,
    output logic                 o_init_done,
    input  logic                 i_enable,
    input  ac_cfg_t [  N_AC-1:0] i_ac_cfg,
    input  logic    [STAN_W-1:0] i_num_sta,
    input  logic                 i_sta_wr_valid,
    input  sta_wr_t              i_sta_wr,
    input  logic    [  US_W-1:0] i_now_us,
    input  logic    [  TS_W-1:0] i_now_tu,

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
    input  logic  [N_RADIO-1:0][N_AC-1:0][N_CAND-1:0] i_cand_valid,
    input  cand_t [N_RADIO-1:0][N_AC-1:0][N_CAND-1:0] i_cand,
    input  logic  [N_RADIO-1:0][N_AC-1:0]             i_ring_live,
    output logic  [N_RADIO-1:0]                       o_take_valid,
    output logic  [N_RADIO-1:0][AC_W-1:0]             o_take_ac,
    output logic  [N_RADIO-1:0]                       o_take_slot,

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

    // Queue-state peeks, posts and withheld heads
    output logic               o_peek_valid,
    input  logic               i_peek_ready,
    output queue_t             o_peek_queue,
    input  logic               i_peek_valid,
    input  peek_t              i_peek,
    output logic               o_pend_valid,
    output logic   [STA_W-1:0] o_pend_sta,
    input  logic               i_post_valid,
    input  queue_t             i_post_queue,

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

    // Candidate close
    output logic     o_close_valid,
    input  logic     i_close_ready,
    output def_upd_t o_close
);

  localparam int SWEEP = N_RADIO;
  localparam int ENTRY_W = $bits(sta_entry_t);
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
  // Station table
  // ==========================================================================

  logic                                init_busy_r;
  logic       [  STA_W-1:0]            init_addr_r;
  logic                                sta_wr_en;
  logic       [  STA_W-1:0]            sta_wr_addr;
  sta_entry_t                          sta_wr_data;
  logic       [N_RADIO-1:0]            sta_req;
  logic       [N_RADIO-1:0][STA_W-1:0] sta_sta;
  logic       [N_RADIO-1:0]            sta_grant;
  logic       [RADIX_W-1:0]            sta_last_r;
  logic       [N_RADIO-1:0]            sta_grant_d1_r;
  logic       [N_RADIO-1:0]            sta_grant_d2_r;
  logic       [N_RADIO-1:0]            sta_valid_r;
  logic       [ENTRY_W-1:0]            sta_rd_data;
  sta_entry_t                          sta_data_r;
  logic       [  STA_W-1:0]            sta_rd_addr;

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
    sta_wr_en   = init_busy_r || i_sta_wr_valid;
    sta_wr_addr = init_busy_r ? init_addr_r : i_sta_wr.sta;
    sta_wr_data = '0;
    if (!init_busy_r) begin
      sta_wr_data.enable           = i_sta_wr.cfg.enable;
      sta_wr_data.sleep            = i_sta_wr.cfg.sleep;
      sta_wr_data.radios           = i_sta_wr.cfg.radios;
      sta_wr_data.twt_start        = i_sta_wr.cfg.twt_start;
      sta_wr_data.twt_duration     = i_sta_wr.cfg.twt_duration;
      sta_wr_data.limits.max_bytes = i_sta_wr.cfg.max_bytes;
      sta_wr_data.limits.max_mpdus = i_sta_wr.cfg.max_mpdus;
    end
  end

  // One read per cycle, round robin over the lanes
  assign sta_grant = init_busy_r ? '0 : rr_pick(sta_req, sta_last_r);

  always_comb begin
    sta_rd_addr = '0;
    for (int r = 0; r < N_RADIO; r++) begin
      if (sta_grant[r]) begin
        sta_rd_addr = sta_sta[r];
      end
    end
  end

  aud_ram_1r1w #(
      .DEPTH(N_STA),
      .WIDTH(ENTRY_W)
  ) u_sta_ram (
      .i_clk    (i_clk),
      .i_rd_en  (sta_grant != '0),
      .i_rd_addr(sta_rd_addr),
      .o_rd_data(sta_rd_data),
      .i_wr_en  (sta_wr_en),
      .i_wr_addr(sta_wr_addr),
      .i_wr_data(sta_wr_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sta_last_r     <= RADIX_W'(N_RADIO - 1);
      sta_grant_d1_r <= '0;
      sta_grant_d2_r <= '0;
      sta_valid_r    <= '0;
    end else begin
      if (sta_grant != '0) begin
        sta_last_r <= index_of(sta_grant);
      end
      sta_grant_d1_r <= sta_grant;
      sta_grant_d2_r <= sta_grant_d1_r;
      sta_valid_r    <= sta_grant_d2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sta_grant_d2_r != '0) begin
      sta_data_r <= sta_entry_t'(sta_rd_data);
    end
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================

  logic     [N_RADIO-1:0] close_valid;
  logic     [N_RADIO-1:0] close_grant;
  def_upd_t [N_RADIO-1:0] close;
  logic     [N_RADIO-1:0] skip_valid;
  queue_t   [N_RADIO-1:0] skip_queue;
  logic     [N_RADIO-1:0] lane_rec;

  for (genvar r = 0; r < N_RADIO; r++) begin : g_lane
    aud_agg_lane #(
        .RADIO(r)
    ) u_lane (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_init_done     (i_init_done),
        .i_enable        (i_enable),
        .i_ac_cfg        (i_ac_cfg),
        .i_now_us        (i_now_us),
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
        .i_ring_live     (i_ring_live[r]),
        .o_take_valid    (o_take_valid[r]),
        .o_take_ac       (o_take_ac[r]),
        .o_take_slot     (o_take_slot[r]),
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
        .o_sta_req       (sta_req[r]),
        .o_sta_sta       (sta_sta[r]),
        .i_sta_grant     (sta_grant[r]),
        .i_sta_valid     (sta_valid_r[r]),
        .i_sta           (sta_data_r),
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
        .o_close_valid   (close_valid[r]),
        .i_close_ready   (close_grant[r]),
        .o_close         (close[r]),
        .o_skip_valid    (skip_valid[r]),
        .o_skip_queue    (skip_queue[r])
    );
  end

  // ==========================================================================
  // Candidate close
  // ==========================================================================

  logic [RADIX_W-1:0] close_last_r;
  logic               close_free;

  assign close_free  = !o_close_valid || i_close_ready;
  assign close_grant = close_free ? rr_pick(close_valid, close_last_r) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_close_valid <= 1'b0;
      close_last_r  <= RADIX_W'(N_RADIO - 1);
    end else begin
      if (close_grant != '0) begin
        o_close_valid <= 1'b1;
        close_last_r  <= index_of(close_grant);
      end else if (i_close_ready) begin
        o_close_valid <= 1'b0;
      end
    end
  end

  def_upd_t close_pick;

  always_comb begin
    close_pick = o_close;
    for (int r = 0; r < N_RADIO; r++) begin
      if (close_grant[r]) close_pick = close[r];
    end
  end

  always_ff @(posedge i_clk) begin
    o_close <= close_pick;
  end

  // ==========================================================================
  // Aging sweep
  // ==========================================================================

  // Time unit of now plus the lead, for the withheld test
  logic [TS_W-1:0] lead_tu_r;

  always_ff @(posedge i_clk) begin
    lead_tu_r <= TS_W'((i_now_us + US_W'(LEAD_US)) >> 10);
  end

  assign lane_rec = o_rec_valid[N_RADIO-1:0] & i_rec_ready[N_RADIO-1:0];

  aud_agg_sweep u_sweep (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_init_done     (i_init_done),
      .i_ac_cfg        (i_ac_cfg),
      .i_num_sta       (i_num_sta),
      .i_now_tu        (i_now_tu),
      .i_lead_tu       (lead_tu_r),
      .o_peek_valid    (o_peek_valid),
      .i_peek_ready    (i_peek_ready),
      .o_peek_queue    (o_peek_queue),
      .i_peek_valid    (i_peek_valid),
      .i_peek          (i_peek),
      .i_post_valid    (i_post_valid),
      .i_post_queue    (i_post_queue),
      .i_skip_valid    (skip_valid),
      .i_skip_queue    (skip_queue),
      .i_lane_rec      (lane_rec),
      .o_pend_valid    (o_pend_valid),
      .o_pend_sta      (o_pend_sta),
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

  a_sta_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(sta_grant))
  else $error("aud_agg: two station reads granted");

  a_close_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(close_grant))
  else $error("aud_agg: two closes granted");

  a_close_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_close_valid && !i_close_ready |=> o_close_valid && $stable(
      o_close
  ))
  else $error("aud_agg: close changed before ready");

  a_close_ready_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_close_ready))
  else $error("aud_agg: close ready unknown");
`endif

endmodule
