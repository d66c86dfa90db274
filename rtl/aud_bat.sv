// ============================================================================
// aud_bat.sv  BlockAck tracker and completion egress
// ============================================================================

module aud_bat
  import aud_pkg::*;
  import aud_bat_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_init_done,
    output logic               o_init_done,
    input  ac_cfg_t [N_AC-1:0] i_ac_cfg,
    input  logic               i_sta_wr_valid,
    input  sta_wr_t            i_sta_wr,

    // Window open and batch records
    input  logic       [N_CTX-1:0] i_open_valid,
    output logic       [N_CTX-1:0] o_open_ready,
    input  queue_t     [N_CTX-1:0] i_open_queue,
    output logic       [N_CTX-1:0] o_open_rsp_valid,
    output logic       [N_CTX-1:0] o_open_ok,
    output open_rsp_t  [N_CTX-1:0] o_open_rsp,
    input  logic       [N_CTX-1:0] i_rec_valid,
    output logic       [N_CTX-1:0] o_rec_ready,
    input  batch_rec_t [N_CTX-1:0] i_rec,

    // Completion input and BlockAckReq, per radio
    input  logic [N_RADIO-1:0]       i_ba_tvalid,
    output logic [N_RADIO-1:0]       o_ba_tready,
    input  logic [N_RADIO-1:0][63:0] i_ba_tdata,
    input  logic [N_RADIO-1:0]       i_ba_tlast,
    output logic [N_RADIO-1:0]       o_bar_valid,
    input  logic [N_RADIO-1:0]       i_bar_ready,
    output bar_t [N_RADIO-1:0]       o_bar,

    // Buffer walk
    output logic       o_walk_valid,
    input  logic       i_walk_ready,
    output walk_req_t  o_walk,
    input  logic       i_wbeat_valid,
    output logic       o_wbeat_ready,
    input  walk_beat_t i_wbeat,
    output logic       o_dec_valid,
    input  logic       i_dec_ready,
    output walk_dec_t  o_dec,
    input  logic       i_walk_done,

    // Occupancy and releases from admission
    output logic     o_occ_valid,
    input  logic     i_occ_ready,
    output occ_dec_t o_occ,
    input  logic     i_ing_rel_valid,
    output logic     o_ing_rel_ready,
    input  cmpl_t    i_ing_rel,

    // Completion egress
    output logic         o_egr_tvalid,
    input  logic         i_egr_tready,
    output logic [127:0] o_egr_tdata,
    output logic         o_egr_tlast,

    // Scheduler, counters and events
    output logic     o_corr_valid,
    input  logic     i_corr_ready,
    output def_upd_t o_corr,
    output logic     o_busy_valid,
    output queue_t   o_busy_queue,
    output logic     o_busy,
    output logic     o_cnt_valid,
    input  logic     i_cnt_ready,
    output cnt_evt_t o_cnt,

    // Station delete
    input  logic             i_del_valid,
    input  logic [STA_W-1:0] i_del_sta,
    input  logic             i_del_drained,
    output logic             o_del_done,

    output logic [N_RADIO-1:0] o_evt_proto_err
);

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  logic        [  N_STA-1:0]            deleting;
  logic                                 local_valid;
  logic                                 local_pop;
  local_job_t                           local_job;

  logic        [N_RADIO-1:0]            match_valid;
  logic        [N_RADIO-1:0]            match_grant;
  queue_t      [N_RADIO-1:0]            match_queue;
  logic        [N_RADIO-1:0][TAG_W-1:0] match_tag;
  logic        [N_RADIO-1:0]            match_done;
  logic                                 match_ok;
  logic                                 match_wait;
  batch_info_t                          match_batch;
  logic        [   SN_W-1:0]            match_next_sn;
  logic        [N_RADIO-1:0]            lane_end;

  logic                                 take_valid;
  logic                                 take_grant;
  queue_t                               take_queue;
  logic                                 take_done;
  logic                                 take_ok;
  logic                                 flush_valid;
  logic                                 flush_take;
  queue_t                               flush_queue;
  logic                                 flush_end;

  logic                                 end_valid;
  logic                                 end_grant;
  end_op_t                              end_op;

  logic        [N_RADIO-1:0]            job_valid;
  logic        [N_RADIO-1:0]            job_take;
  rx_job_t     [N_RADIO-1:0]            job;
  logic        [N_RADIO-1:0]            job_free;
  logic        [ WORD_W-1:0]            bitmap_word;
  logic        [N_RADIO-1:0][     63:0] bitmap_data;

  logic                                 rel_valid;
  logic                                 rel_ready;
  cmpl_t                                rel;

  // ==========================================================================
  // Window state
  // ==========================================================================

  aud_bat_win u_win (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_init_done     (o_init_done),
      .i_sta_wr_valid  (i_sta_wr_valid),
      .i_sta_wr        (i_sta_wr),
      .i_open_valid    (i_open_valid),
      .o_open_ready    (o_open_ready),
      .i_open_queue    (i_open_queue),
      .o_open_rsp_valid(o_open_rsp_valid),
      .o_open_ok       (o_open_ok),
      .o_open_rsp      (o_open_rsp),
      .i_rec_valid     (i_rec_valid),
      .o_rec_ready     (o_rec_ready),
      .i_rec           (i_rec),
      .o_local_valid   (local_valid),
      .i_local_pop     (local_pop),
      .o_local         (local_job),
      .i_deleting      (deleting),
      .i_match_valid   (match_valid),
      .o_match_grant   (match_grant),
      .i_match_queue   (match_queue),
      .i_match_tag     (match_tag),
      .o_match_done    (match_done),
      .o_match_ok      (match_ok),
      .o_match_wait    (match_wait),
      .o_match_batch   (match_batch),
      .o_match_next_sn (match_next_sn),
      .o_lane_end      (lane_end),
      .i_take_valid    (take_valid),
      .o_take_grant    (take_grant),
      .i_take_queue    (take_queue),
      .o_take_done     (take_done),
      .o_take_ok       (take_ok),
      .i_end_valid     (end_valid),
      .o_end_grant     (end_grant),
      .i_end           (end_op),
      .o_busy_valid    (o_busy_valid),
      .o_busy_queue    (o_busy_queue),
      .o_busy          (o_busy),
      .o_bar_valid     (o_bar_valid),
      .i_bar_ready     (i_bar_ready),
      .o_bar           (o_bar)
  );

  // ==========================================================================
  // Completion inputs
  // ==========================================================================

  for (genvar r = 0; r < N_RADIO; r++) begin : g_rx
    aud_bat_rx #(
        .RADIO(r)
    ) u_rx (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_init_done    (i_init_done),
        .i_tvalid       (i_ba_tvalid[r]),
        .o_tready       (o_ba_tready[r]),
        .i_tdata        (i_ba_tdata[r]),
        .i_tlast        (i_ba_tlast[r]),
        .o_match_valid  (match_valid[r]),
        .i_match_grant  (match_grant[r]),
        .o_match_queue  (match_queue[r]),
        .o_match_tag    (match_tag[r]),
        .i_match_done   (match_done[r]),
        .i_match_ok     (match_ok),
        .i_match_wait   (match_wait),
        .i_match_batch  (match_batch),
        .i_match_next_sn(match_next_sn),
        .i_lane_end     (lane_end[r]),
        .o_job_valid    (job_valid[r]),
        .i_job_take     (job_take[r]),
        .o_job          (job[r]),
        .i_job_free     (job_free[r]),
        .i_bitmap_word  (bitmap_word),
        .o_bitmap_data  (bitmap_data[r]),
        .o_proto_err    (o_evt_proto_err[r])
    );
  end

  // ==========================================================================
  // Walk
  // ==========================================================================

  aud_bat_walk u_walk (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ac_cfg      (i_ac_cfg),
      .i_rx_job_valid(job_valid),
      .o_rx_job_take (job_take),
      .i_rx_job      (job),
      .o_rx_free     (job_free),
      .o_bitmap_word (bitmap_word),
      .i_bitmap_data (bitmap_data),
      .i_local_valid (local_valid),
      .o_local_pop   (local_pop),
      .i_local       (local_job),
      .i_flush_valid (flush_valid),
      .o_flush_take  (flush_take),
      .i_flush_queue (flush_queue),
      .o_flush_end   (flush_end),
      .o_walk_valid  (o_walk_valid),
      .i_walk_ready  (i_walk_ready),
      .o_walk        (o_walk),
      .i_wbeat_valid (i_wbeat_valid),
      .o_wbeat_ready (o_wbeat_ready),
      .i_wbeat       (i_wbeat),
      .o_dec_valid   (o_dec_valid),
      .i_dec_ready   (i_dec_ready),
      .o_dec         (o_dec),
      .i_walk_done   (i_walk_done),
      .o_rel_valid   (rel_valid),
      .i_rel_ready   (rel_ready),
      .o_rel         (rel),
      .o_end_valid   (end_valid),
      .i_end_grant   (end_grant),
      .o_end         (end_op),
      .o_corr_valid  (o_corr_valid),
      .i_corr_ready  (i_corr_ready),
      .o_corr        (o_corr),
      .o_cnt_valid   (o_cnt_valid),
      .i_cnt_ready   (i_cnt_ready),
      .o_cnt         (o_cnt),
      .o_occ_valid   (o_occ_valid),
      .i_occ_ready   (i_occ_ready),
      .o_occ         (o_occ)
  );

  // ==========================================================================
  // Station flush
  // ==========================================================================

  aud_bat_del u_del (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_del_valid  (i_del_valid),
      .i_del_sta    (i_del_sta),
      .i_del_drained(i_del_drained),
      .o_del_done   (o_del_done),
      .o_deleting   (deleting),
      .o_take_valid (take_valid),
      .i_take_grant (take_grant),
      .o_take_queue (take_queue),
      .i_take_done  (take_done),
      .i_take_ok    (take_ok),
      .i_busy_valid (o_busy_valid),
      .i_busy_queue (o_busy_queue),
      .i_busy       (o_busy),
      .o_flush_valid(flush_valid),
      .i_flush_take (flush_take),
      .o_flush_queue(flush_queue),
      .i_flush_end  (flush_end)
  );

  // ==========================================================================
  // Completion egress
  // ==========================================================================

  // Round robin between admission's releases and the walk's, into a two-entry
  // queue that keeps egress ready off the source handshakes.
  logic egr_full;
  logic [1:0] egr_count_unused;
  logic egr_empty;
  logic egr_push;
  logic last_ing_r;
  logic pick_ing;
  cmpl_t egr_data;

  assign pick_ing        = i_ing_rel_valid && (!rel_valid || !last_ing_r);
  assign o_ing_rel_ready = !egr_full && pick_ing;
  assign rel_ready       = !egr_full && !pick_ing;
  assign egr_push        = !egr_full && (i_ing_rel_valid || rel_valid);
  assign egr_data        = pick_ing ? i_ing_rel : rel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_ing_r <= 1'b0;
    end else if (egr_push) begin
      last_ing_r <= pick_ing;
    end
  end

  aud_fifo #(
      .DEPTH(2),
      .WIDTH($bits(cmpl_t))
  ) u_egr_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (egr_push),
      .i_data (egr_data),
      .o_full (egr_full),
      .i_pop  (i_egr_tready && !egr_empty),
      .o_data (o_egr_tdata),
      .o_empty(egr_empty),
      .o_count(egr_count_unused)
  );

  assign o_egr_tvalid = !egr_empty;
  assign o_egr_tlast  = 1'b1;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_ba_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |-> o_ba_tready == '0)
  else $error("aud_bat: completion input ready during the reset sweep");

  a_ing_rel_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ing_rel_valid && !o_ing_rel_ready |=> i_ing_rel_valid && $stable(
      i_ing_rel
  ))
  else $error("aud_bat: admission release changed before ready");

  a_ing_rel_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ing_rel_valid |-> i_ing_rel.status inside {ST_DROPPED, ST_INVALID})
  else $error("aud_bat: admission release with status %0d", i_ing_rel.status);

  a_egr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_egr_tvalid && !i_egr_tready |=> o_egr_tvalid && $stable(
      o_egr_tdata
  ))
  else $error("aud_bat: egress beat changed before ready");

  a_egr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_egr_tvalid |-> !$isunknown(
      o_egr_tdata
  ))
  else $error("aud_bat: egress beat unknown");

  a_busy_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy_valid |-> !$isunknown(
      {o_busy_queue, o_busy}
  ))
  else $error("aud_bat: busy event unknown");

  a_open_rsp_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_open_rsp_valid != '0 |-> !$isunknown(
      {o_open_ok, o_open_rsp}
  ))
  else $error("aud_bat: open response unknown");
`endif

endmodule
