// ============================================================================
// aud_top.sv  Aoudad-TM transmit traffic manager top level
// ============================================================================

module aud_top
  import aud_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,

    // Descriptor ingress
    input  logic                          i_ing_tvalid,
    output logic                          o_ing_tready,
    input  logic [127:0]                  i_ing_tdata,
    input  logic                          i_ing_tlast,

    // Completion egress
    output logic                          o_egr_tvalid,
    input  logic                          i_egr_tready,
    output logic [127:0]                  o_egr_tdata,
    output logic                          o_egr_tlast,

    // Rate update
    input  logic                          i_rate_valid,
    output logic                          o_rate_ready,
    input  logic [$bits(rate_upd_t)-1:0]  i_rate_data,

    // Register port
    input  logic                          i_psel,
    input  logic                          i_penable,
    input  logic                          i_pwrite,
    input  logic [11:0]                   i_paddr,
    input  logic [31:0]                   i_pwdata,
    input  logic [3:0]                    i_pstrb,
    input  logic [2:0]                    i_pprot,
    output logic                          o_pready,
    output logic [31:0]                   o_prdata,
    output logic                          o_pslverr,

    // Batch request, per radio
    input  logic [N_RADIO-1:0]            i_req_valid,
    output logic [N_RADIO-1:0]            o_req_ready,
    input  batch_req_t [N_RADIO-1:0]      i_req_data,

    // MPDU stream, per radio
    output logic [N_RADIO-1:0]            o_mpdu_tvalid,
    input  logic [N_RADIO-1:0]            i_mpdu_tready,
    output logic [N_RADIO-1:0][63:0]      o_mpdu_tdata,
    output logic [N_RADIO-1:0]            o_mpdu_tlast,

    // Completion input, per radio
    input  logic [N_RADIO-1:0]            i_ba_tvalid,
    output logic [N_RADIO-1:0]            o_ba_tready,
    input  logic [N_RADIO-1:0][63:0]      i_ba_tdata,
    input  logic [N_RADIO-1:0]            i_ba_tlast,

    // BlockAckReq request, per radio
    output logic [N_RADIO-1:0]            o_bar_valid,
    input  logic [N_RADIO-1:0]            i_bar_ready,
    output bar_t [N_RADIO-1:0]            o_bar_data,

    output logic                          o_irq
);

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  // Configuration and time base
  logic                              enable;
  logic [STAN_W-1:0]                 num_sta;
  logic [BLOCK_W-1:0]                headroom;
  logic [N_RADIO-1:0][OVH_W-1:0]     overhead;
  ac_cfg_t [N_AC-1:0]                ac_cfg;
  logic                              sta_wr_valid;
  sta_wr_t                           sta_wr;
  logic [US_W-1:0]                   now_us;
  logic [TS_W-1:0]                   now_tu;

  // Reset sweep
  logic                              init_done;
  logic                              ing_init_done;
  logic                              buf_init_done;
  logic                              rcp_init_done;
  logic                              atf_init_done;
  logic                              agg_init_done;
  logic                              bat_init_done;

  // Station delete
  logic                              del_valid;
  logic [STA_W-1:0]                  del_sta;
  logic                              del_drained;
  logic                              del_done;

  // Enqueue
  logic                              enq_valid;
  logic                              enq_ready;
  enq_t                              enq;
  logic [BLOCKN_W-1:0]               free_blocks;

  // Releases from admission
  logic                              ing_rel_valid;
  logic                              ing_rel_ready;
  cmpl_t                             ing_rel;

  // Occupancy decrements
  logic                              occ_valid;
  logic                              occ_ready;
  occ_dec_t                          occ;

  // Buffer readers, lanes then the aging sweep
  logic [N_CTX-1:0]                  rd_open_valid;
  logic [N_CTX-1:0]                  rd_open_ready;
  queue_t [N_CTX-1:0]                rd_open_queue;
  logic [N_CTX-1:0]                  rd_info_valid;
  rd_info_t [N_CTX-1:0]              rd_info;
  logic [N_CTX-1:0]                  rd_valid;
  logic [N_CTX-1:0]                  rd_ready;
  rd_beat_t [N_CTX-1:0]              rd_beat;
  logic [N_CTX-1:0]                  commit_valid;
  logic [N_CTX-1:0]                  commit_ready;
  commit_t [N_CTX-1:0]               commit;

  // Expired marks from the aging sweep
  logic                              mark_valid;
  logic                              mark_ready;
  ptr_t                              mark_ptr;
  slot_t                             mark_slot;

  // Completion walk
  logic                              walk_valid;
  logic                              walk_ready;
  walk_req_t                         walk;
  logic                              wbeat_valid;
  logic                              wbeat_ready;
  walk_beat_t                        wbeat;
  logic                              dec_valid;
  logic                              dec_ready;
  walk_dec_t                         dec;
  logic                              walk_done;

  // Queue events, aging and busy to the scheduler
  logic                              qevt_valid;
  qevt_t                             qevt;
  logic                              peek_valid;
  logic                              peek_ready;
  queue_t                            peek_queue;
  logic                              peek_rsp_valid;
  peek_t                             peek_rsp;
  logic                              pend_valid;
  logic [STA_W-1:0]                  pend_sta;
  logic                              post_valid;
  queue_t                            post_queue;
  logic                              busy_valid;
  queue_t                            busy_queue;
  logic                              busy;

  // Window open and batch records
  logic [N_CTX-1:0]                  open_valid;
  logic [N_CTX-1:0]                  open_ready;
  queue_t [N_CTX-1:0]                open_queue;
  logic [N_CTX-1:0]                  open_rsp_valid;
  logic [N_CTX-1:0]                  open_ok;
  open_rsp_t [N_CTX-1:0]             open_rsp;
  logic [N_CTX-1:0]                  rec_valid;
  logic [N_CTX-1:0]                  rec_ready;
  batch_rec_t [N_CTX-1:0]            rec;

  // Candidates
  logic  [N_RADIO-1:0][N_AC-1:0][N_CAND-1:0] cand_valid;
  cand_t [N_RADIO-1:0][N_AC-1:0][N_CAND-1:0] cand;
  logic  [N_RADIO-1:0][N_AC-1:0]             ring_live;
  logic  [N_RADIO-1:0]                       take_valid;
  logic  [N_RADIO-1:0][AC_W-1:0]             take_ac;
  logic  [N_RADIO-1:0]                       take_slot;

  // Batch close and deficit correction
  logic                              close_valid;
  logic                              close_ready;
  def_upd_t                          close;
  logic                              corr_valid;
  logic                              corr_ready;
  def_upd_t                          corr;

  // Rate table and arithmetic
  logic [N_RADIO-1:0]                tab_rd_valid;
  logic [N_RADIO-1:0][STA_W-1:0]     tab_rd_sta;
  logic [N_RADIO-1:0]                tab_valid;
  logic [N_RADIO-1:0][RATE_W-1:0]    tab_rate;
  recip_t [N_RADIO-1:0]              tab_recip;
  logic [N_RADIO-1:0]                op_valid;
  logic [N_RADIO-1:0]                op_ready;
  rcp_op_t [N_RADIO-1:0]             op;
  logic [N_RADIO-1:0]                res_valid;
  logic [N_RADIO-1:0][AIR_W-1:0]     res;

  // Counters, TIM and events
  logic                              ing_cnt_valid;
  logic                              ing_cnt_ready;
  cnt_evt_t                          ing_cnt;
  logic                              bat_cnt_valid;
  logic                              bat_cnt_ready;
  cnt_evt_t                          bat_cnt;
  logic                              tim_valid;
  tim_evt_t                          tim;
  logic                              evt_invalid;
  logic                              evt_rate_err;
  logic [N_RADIO-1:0]                evt_proto_err;

  // Every ingress beat is one descriptor, so tlast carries nothing
  logic unused_ing_tlast;

  assign unused_ing_tlast = i_ing_tlast;

  assign init_done = ing_init_done & buf_init_done & rcp_init_done
                   & atf_init_done & agg_init_done & bat_init_done;

  // ==========================================================================
  // Registers, tables, counters
  // ==========================================================================

  aud_csr u_csr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .i_pprot        (i_pprot),
      .o_pready       (o_pready),
      .o_prdata       (o_prdata),
      .o_pslverr      (o_pslverr),
      .i_init_done    (init_done),
      .i_free_blocks  (free_blocks),
      .o_enable       (enable),
      .o_num_sta      (num_sta),
      .o_headroom     (headroom),
      .o_overhead     (overhead),
      .o_ac_cfg       (ac_cfg),
      .o_sta_wr_valid (sta_wr_valid),
      .o_sta_wr       (sta_wr),
      .o_now_us       (now_us),
      .o_now_tu       (now_tu),
      .o_del_valid    (del_valid),
      .o_del_sta      (del_sta),
      .i_del_done     (del_done),
      .i_ing_cnt_valid(ing_cnt_valid),
      .o_ing_cnt_ready(ing_cnt_ready),
      .i_ing_cnt      (ing_cnt),
      .i_bat_cnt_valid(bat_cnt_valid),
      .o_bat_cnt_ready(bat_cnt_ready),
      .i_bat_cnt      (bat_cnt),
      .i_tim_valid    (tim_valid),
      .i_tim          (tim),
      .i_evt_invalid  (evt_invalid),
      .i_evt_rate_err (evt_rate_err),
      .i_evt_proto_err(evt_proto_err),
      .o_irq          (o_irq)
  );

  // ==========================================================================
  // Admission
  // ==========================================================================

  aud_ing u_ing (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_done    (init_done),
      .o_init_done    (ing_init_done),
      .i_tvalid       (i_ing_tvalid),
      .o_tready       (o_ing_tready),
      .i_tdata        (i_ing_tdata),
      .i_enable       (enable),
      .i_num_sta      (num_sta),
      .i_headroom     (headroom),
      .i_ac_cfg       (ac_cfg),
      .i_sta_wr_valid (sta_wr_valid),
      .i_sta_wr       (sta_wr),
      .i_now_tu       (now_tu),
      .i_del_valid    (del_valid),
      .i_del_sta      (del_sta),
      .o_del_drained  (del_drained),
      .o_enq_valid    (enq_valid),
      .i_enq_ready    (enq_ready),
      .o_enq          (enq),
      .i_free_blocks  (free_blocks),
      .i_occ_valid    (occ_valid),
      .o_occ_ready    (occ_ready),
      .i_occ          (occ),
      .o_rel_valid    (ing_rel_valid),
      .i_rel_ready    (ing_rel_ready),
      .o_rel          (ing_rel),
      .o_cnt_valid    (ing_cnt_valid),
      .i_cnt_ready    (ing_cnt_ready),
      .o_cnt          (ing_cnt),
      .o_evt_invalid  (evt_invalid)
  );

  // ==========================================================================
  // Descriptor buffer
  // ==========================================================================

  aud_buf u_buf (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_init_done    (buf_init_done),
      .i_enq_valid    (enq_valid),
      .o_enq_ready    (enq_ready),
      .i_enq          (enq),
      .o_free_blocks  (free_blocks),
      .i_open_valid   (rd_open_valid),
      .o_open_ready   (rd_open_ready),
      .i_open_queue   (rd_open_queue),
      .o_info_valid   (rd_info_valid),
      .o_info         (rd_info),
      .o_rd_valid     (rd_valid),
      .i_rd_ready     (rd_ready),
      .o_rd_beat      (rd_beat),
      .i_commit_valid (commit_valid),
      .o_commit_ready (commit_ready),
      .i_commit       (commit),
      .i_mark_valid   (mark_valid),
      .o_mark_ready   (mark_ready),
      .i_mark_ptr     (mark_ptr),
      .i_mark_slot    (mark_slot),
      .i_walk_valid   (walk_valid),
      .o_walk_ready   (walk_ready),
      .i_walk         (walk),
      .o_wbeat_valid  (wbeat_valid),
      .i_wbeat_ready  (wbeat_ready),
      .o_wbeat        (wbeat),
      .i_dec_valid    (dec_valid),
      .o_dec_ready    (dec_ready),
      .i_dec          (dec),
      .o_walk_done    (walk_done),
      .o_qevt_valid   (qevt_valid),
      .o_qevt         (qevt),
      .i_peek_valid   (peek_valid),
      .o_peek_ready   (peek_ready),
      .i_peek_queue   (peek_queue),
      .o_peek_valid   (peek_rsp_valid),
      .o_peek         (peek_rsp)
  );

  // ==========================================================================
  // Reciprocal and airtime arithmetic
  // ==========================================================================

  aud_rcp u_rcp (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_done    (init_done),
      .o_init_done    (rcp_init_done),
      .i_rate_valid   (i_rate_valid),
      .o_rate_ready   (o_rate_ready),
      .i_rate         (rate_upd_t'(i_rate_data)),
      .o_rate_err     (evt_rate_err),
      .i_overhead     (overhead),
      .i_tab_rd_valid (tab_rd_valid),
      .i_tab_rd_sta   (tab_rd_sta),
      .o_tab_valid    (tab_valid),
      .o_tab_rate     (tab_rate),
      .o_tab_recip    (tab_recip),
      .i_op_valid     (op_valid),
      .o_op_ready     (op_ready),
      .i_op           (op),
      .o_res_valid    (res_valid),
      .o_res          (res)
  );

  // ==========================================================================
  // Airtime scheduler
  // ==========================================================================

  aud_atf u_atf (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_init_done    (atf_init_done),
      .i_ac_cfg       (ac_cfg),
      .i_num_sta      (num_sta),
      .i_sta_wr_valid (sta_wr_valid),
      .i_sta_wr       (sta_wr),
      .i_now_us       (now_us),
      .i_del_valid    (del_valid),
      .i_del_sta      (del_sta),
      .i_qevt_valid   (qevt_valid),
      .i_qevt         (qevt),
      .i_busy_valid   (busy_valid),
      .i_busy_queue   (busy_queue),
      .i_busy         (busy),
      .i_pend_valid   (pend_valid),
      .i_pend_sta     (pend_sta),
      .o_post_valid   (post_valid),
      .o_post_queue   (post_queue),
      .o_cand_valid   (cand_valid),
      .o_cand         (cand),
      .o_ring_live    (ring_live),
      .i_take_valid   (take_valid),
      .i_take_ac      (take_ac),
      .i_take_slot    (take_slot),
      .i_close_valid  (close_valid),
      .o_close_ready  (close_ready),
      .i_close        (close),
      .i_corr_valid   (corr_valid),
      .o_corr_ready   (corr_ready),
      .i_corr         (corr),
      .o_tim_valid    (tim_valid),
      .o_tim          (tim)
  );

  // ==========================================================================
  // A-MPDU builder
  // ==========================================================================

  aud_agg u_agg (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_init_done     (init_done),
      .o_init_done     (agg_init_done),
      .i_enable        (enable),
      .i_num_sta       (num_sta),
      .i_ac_cfg        (ac_cfg),
      .i_sta_wr_valid  (sta_wr_valid),
      .i_sta_wr        (sta_wr),
      .i_now_us        (now_us),
      .i_now_tu        (now_tu),
      .i_req_valid     (i_req_valid),
      .o_req_ready     (o_req_ready),
      .i_req           (i_req_data),
      .o_mpdu_tvalid   (o_mpdu_tvalid),
      .i_mpdu_tready   (i_mpdu_tready),
      .o_mpdu_tdata    (o_mpdu_tdata),
      .o_mpdu_tlast    (o_mpdu_tlast),
      .i_cand_valid    (cand_valid),
      .i_cand          (cand),
      .i_ring_live     (ring_live),
      .o_take_valid    (take_valid),
      .o_take_ac       (take_ac),
      .o_take_slot     (take_slot),
      .o_open_valid    (open_valid),
      .i_open_ready    (open_ready),
      .o_open_queue    (open_queue),
      .i_open_rsp_valid(open_rsp_valid),
      .i_open_ok       (open_ok),
      .i_open_rsp      (open_rsp),
      .o_rd_open_valid (rd_open_valid),
      .i_rd_open_ready (rd_open_ready),
      .o_rd_open_queue (rd_open_queue),
      .i_rd_info_valid (rd_info_valid),
      .i_rd_info       (rd_info),
      .i_rd_valid      (rd_valid),
      .o_rd_ready      (rd_ready),
      .i_rd_beat       (rd_beat),
      .o_commit_valid  (commit_valid),
      .i_commit_ready  (commit_ready),
      .o_commit        (commit),
      .o_mark_valid    (mark_valid),
      .i_mark_ready    (mark_ready),
      .o_mark_ptr      (mark_ptr),
      .o_mark_slot     (mark_slot),
      .o_peek_valid    (peek_valid),
      .i_peek_ready    (peek_ready),
      .o_peek_queue    (peek_queue),
      .i_peek_valid    (peek_rsp_valid),
      .i_peek          (peek_rsp),
      .o_pend_valid    (pend_valid),
      .o_pend_sta      (pend_sta),
      .i_post_valid    (post_valid),
      .i_post_queue    (post_queue),
      .o_rec_valid     (rec_valid),
      .i_rec_ready     (rec_ready),
      .o_rec           (rec),
      .o_tab_rd_valid  (tab_rd_valid),
      .o_tab_rd_sta    (tab_rd_sta),
      .i_tab_valid     (tab_valid),
      .i_tab_rate      (tab_rate),
      .i_tab_recip     (tab_recip),
      .o_op_valid      (op_valid),
      .i_op_ready      (op_ready),
      .o_op            (op),
      .i_res_valid     (res_valid),
      .i_res           (res),
      .o_close_valid   (close_valid),
      .i_close_ready   (close_ready),
      .o_close         (close)
  );

  // ==========================================================================
  // BlockAck tracker and completion egress
  // ==========================================================================

  aud_bat u_bat (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_init_done     (init_done),
      .o_init_done     (bat_init_done),
      .i_ac_cfg        (ac_cfg),
      .i_sta_wr_valid  (sta_wr_valid),
      .i_sta_wr        (sta_wr),
      .i_open_valid    (open_valid),
      .o_open_ready    (open_ready),
      .i_open_queue    (open_queue),
      .o_open_rsp_valid(open_rsp_valid),
      .o_open_ok       (open_ok),
      .o_open_rsp      (open_rsp),
      .i_rec_valid     (rec_valid),
      .o_rec_ready     (rec_ready),
      .i_rec           (rec),
      .i_ba_tvalid     (i_ba_tvalid),
      .o_ba_tready     (o_ba_tready),
      .i_ba_tdata      (i_ba_tdata),
      .i_ba_tlast      (i_ba_tlast),
      .o_bar_valid     (o_bar_valid),
      .i_bar_ready     (i_bar_ready),
      .o_bar           (o_bar_data),
      .o_walk_valid    (walk_valid),
      .i_walk_ready    (walk_ready),
      .o_walk          (walk),
      .i_wbeat_valid   (wbeat_valid),
      .o_wbeat_ready   (wbeat_ready),
      .i_wbeat         (wbeat),
      .o_dec_valid     (dec_valid),
      .i_dec_ready     (dec_ready),
      .o_dec           (dec),
      .i_walk_done     (walk_done),
      .o_occ_valid     (occ_valid),
      .i_occ_ready     (occ_ready),
      .o_occ           (occ),
      .i_ing_rel_valid (ing_rel_valid),
      .o_ing_rel_ready (ing_rel_ready),
      .i_ing_rel       (ing_rel),
      .o_egr_tvalid    (o_egr_tvalid),
      .i_egr_tready    (i_egr_tready),
      .o_egr_tdata     (o_egr_tdata),
      .o_egr_tlast     (o_egr_tlast),
      .o_corr_valid    (corr_valid),
      .i_corr_ready    (corr_ready),
      .o_corr          (corr),
      .o_busy_valid    (busy_valid),
      .o_busy_queue    (busy_queue),
      .o_busy          (busy),
      .o_cnt_valid     (bat_cnt_valid),
      .i_cnt_ready     (bat_cnt_ready),
      .o_cnt           (bat_cnt),
      .i_del_valid     (del_valid),
      .i_del_sta       (del_sta),
      .i_del_drained   (del_drained),
      .o_del_done      (del_done),
      .o_evt_proto_err (evt_proto_err)
  );

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  // No transfer accepted before the reset sweep ends
  a_ing_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done |-> !o_ing_tready);
  a_req_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done |-> o_req_ready == '0);
  a_ba_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done |-> o_ba_tready == '0);
  a_rate_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done |-> !o_rate_ready);

  // Every handshake output low from the first edge in reset
  a_ing_reset : assert property (@(posedge i_clk) !i_rst_n |=> !o_ing_tready);
  a_egr_reset : assert property (@(posedge i_clk) !i_rst_n |=> !o_egr_tvalid);
  a_rate_reset : assert property (@(posedge i_clk) !i_rst_n |=> !o_rate_ready);
  a_apb_reset : assert property (@(posedge i_clk) !i_rst_n |=> !o_pready);
  a_req_reset : assert property (@(posedge i_clk) !i_rst_n |=> o_req_ready == '0);
  a_mpdu_reset : assert property (@(posedge i_clk) !i_rst_n |=> o_mpdu_tvalid == '0);
  a_ba_reset : assert property (@(posedge i_clk) !i_rst_n |=> o_ba_tready == '0);
  a_bar_reset : assert property (@(posedge i_clk) !i_rst_n |=> o_bar_valid == '0);
`endif

endmodule
