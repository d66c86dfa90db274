// ============================================================================
// aud_rx_reo.sv  Session pipeline of the receive engine
// ============================================================================

module aud_rx_reo
  import aud_rx_pkg::*;
  import aud_rx_reo_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    input logic [TIME_W-1:0]             i_now,
    input logic [ N_TID-1:0][TIME_W-1:0] i_timeout,

    // Records and completed groups
    input  logic i_rec_valid,
    output logic o_rec_ready,
    input  rec_t i_rec,
    input  logic i_grp_valid,
    output logic o_grp_ready,
    input  grp_t i_grp,
    output logic o_cmd_done,

    // Reservations
    output logic o_slot_resv_rel,
    output logic o_page_resv_rel,

    // Store offers and frees
    input  logic              i_slot_valid,
    input  logic [SLOT_W-1:0] i_slot,
    output logic              o_slot_take,
    input  logic              i_page_valid,
    input  logic [PAGE_W-1:0] i_page,
    output logic              o_page_take,
    output logic              o_page_free_valid,
    output logic [PAGE_W-1:0] o_page_free,

    // Descriptor writes and time reads
    output logic               o_dw_valid,
    output logic  [SLOT_W-1:0] o_dw_slot,
    output desc_t              o_dw_desc,
    output logic  [TIME_W-1:0] o_dw_time,
    output logic               o_time_rd_en,
    output logic  [SLOT_W-1:0] o_time_rd_slot,
    input  logic  [TIME_W-1:0] i_time_rd_data,

    // Page masks and page slots
    output logic                            o_mask_rd_en,
    output logic [  PAGE_W-1:0]             o_mask_rd_page,
    input  logic [PAGE_POS-1:0]             i_mask_rd_data,
    output logic                            o_mask_wr_en,
    output logic [  PAGE_W-1:0]             o_mask_wr_page,
    output logic [PAGE_POS-1:0]             o_mask_wr_data,
    output logic                            o_pslot_rd_en,
    output logic [  PAGE_W-1:0]             o_pslot_rd_page,
    input  logic [PAGE_POS-1:0][SLOT_W-1:0] i_pslot_rd_data,
    output logic                            o_pslot_wr_en,
    output logic [  PAGE_W-1:0]             o_pslot_wr_page,
    output logic [   POS_W-1:0]             o_pslot_wr_pos,
    output logic [  SLOT_W-1:0]             o_pslot_wr_slot,

    // Delivery queues
    output logic o_dir_valid,
    input  logic i_dir_ready,
    output dir_t o_dir,
    output logic o_rel_valid,
    input  logic i_rel_ready,
    output rel_t o_rel
);

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  logic               check_valid;
  logic               check_timed;
  logic               check_ready;
  logic  [SESS_W-1:0] check_sess;
  logic               follow_valid;
  op_t                follow;
  logic               retire;
  logic               flush;
  logic               hold;
  logic               engine;
  logic               queued;
  logic               park;
  op_t                park_op;
  logic               park_alone;
  logic               parked;
  logic               park_busy;
  logic  [  PARK_W:0] park_count;
  logic               head_valid;
  op_t                head_op;
  logic               replay_ok;
  logic               replay_take;
  logic               copy;
  logic               place;
  logic               fail;
  logic               stale;
  logic               d_valid;
  logic  [SESS_W-1:0] d_sess;
  logic               c_busy;
  logic               issue_valid;
  op_t                issue_op;
  hist_t              wr;
  hist_t              hist1;
  hist_t              hist2;
  logic               eng_rd_en;
  logic  [PAGE_W-1:0] eng_rd_page;
  logic               page_rd_en;
  logic  [PAGE_W-1:0] page_rd_page;
  logic               e_valid;
  op_t                e_op;
  sess_t              e_st;
  logic  [MAPI_W-1:0] e_rd_idx;
  logic  [PAGE_W-1:0] e_rd_page;
  logic               e_rd_mapped;
  logic  [TIME_W-1:0] e_time;
  logic               dir_room;
  logic               rel_room;
  logic               dir_push;
  dir_t               dir;
  logic               rel_push;
  rel_t               rel;
  logic               sweep_push;
  logic  [SESS_W-1:0] sweep_sess;
  logic               cmd_done;

  // ==========================================================================
  // Arbitration and operation buffer
  // ==========================================================================

  aud_rx_reo_issue u_issue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_init_done   (o_init_done),
      .i_rec_valid   (i_rec_valid),
      .o_rec_ready   (o_rec_ready),
      .i_rec         (i_rec),
      .i_grp_valid   (i_grp_valid),
      .o_grp_ready   (o_grp_ready),
      .i_grp         (i_grp),
      .i_check_valid (check_valid),
      .i_check_timed (check_timed),
      .o_check_ready (check_ready),
      .i_check_sess  (check_sess),
      .i_follow_valid(follow_valid),
      .i_follow      (follow),
      .i_replay_valid(head_valid && replay_ok),
      .i_replay_op   (head_op),
      .o_replay_take (replay_take),
      .i_park_count  (park_count),
      .i_retire      (retire),
      .i_flush       (flush),
      .i_hold        (hold),
      .i_engine      (engine),
      .i_queued      (queued),
      .o_issue_valid (issue_valid),
      .o_issue_op    (issue_op)
  );

  aud_rx_reo_sweep u_sweep (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_timeout    (i_timeout),
      .i_push       (sweep_push),
      .i_push_sess  (sweep_sess),
      .o_check_valid(check_valid),
      .o_check_timed(check_timed),
      .i_check_ready(check_ready),
      .o_check_sess (check_sess)
  );

  // ==========================================================================
  // Read stages
  // ==========================================================================

  aud_rx_reo_read u_read (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_init_done   (o_init_done),
      .i_issue_valid (issue_valid),
      .i_issue_op    (issue_op),
      .i_flush       (flush),
      .i_wr          (wr),
      .i_hist1       (hist1),
      .i_hist2       (hist2),
      .i_eng_rd_en   (eng_rd_en),
      .i_eng_rd_page (eng_rd_page),
      .o_time_rd_en  (o_time_rd_en),
      .o_time_rd_slot(o_time_rd_slot),
      .i_time_rd_data(i_time_rd_data),
      .o_page_rd_en  (page_rd_en),
      .o_page_rd_page(page_rd_page),
      .o_d_valid     (d_valid),
      .o_d_sess      (d_sess),
      .o_c_busy      (c_busy),
      .o_e_valid     (e_valid),
      .o_e_op        (e_op),
      .o_e_st        (e_st),
      .o_e_rd_idx    (e_rd_idx),
      .o_e_rd_page   (e_rd_page),
      .o_e_rd_mapped (e_rd_mapped),
      .o_e_time      (e_time)
  );

  assign o_mask_rd_en    = page_rd_en;
  assign o_mask_rd_page  = page_rd_page;
  assign o_pslot_rd_en   = page_rd_en;
  assign o_pslot_rd_page = page_rd_page;

  // ==========================================================================
  // Decide stage
  // ==========================================================================

  aud_rx_reo_step u_step (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_now            (i_now),
      .i_timeout        (i_timeout),
      .i_e_valid        (e_valid),
      .i_c_busy         (c_busy),
      .i_e_op           (e_op),
      .i_e_st           (e_st),
      .i_e_rd_idx       (e_rd_idx),
      .i_e_rd_page      (e_rd_page),
      .i_e_rd_mapped    (e_rd_mapped),
      .i_e_time         (e_time),
      .i_mask_rd_data   (i_mask_rd_data),
      .i_pslot_rd_data  (i_pslot_rd_data),
      .i_slot_valid     (i_slot_valid),
      .i_slot           (i_slot),
      .o_slot_take      (o_slot_take),
      .i_page_valid     (i_page_valid),
      .i_page           (i_page),
      .o_page_take      (o_page_take),
      .o_slot_resv_rel  (o_slot_resv_rel),
      .o_page_resv_rel  (o_page_resv_rel),
      .i_dir_room       (dir_room),
      .i_rel_room       (rel_room),
      .o_retire         (retire),
      .o_flush          (flush),
      .o_hold           (hold),
      .o_engine         (engine),
      .o_queued         (queued),
      .i_parked         (parked),
      .i_park_busy      (park_busy),
      .i_stale          (stale),
      .i_park_head_sess (head_op.sess),
      .o_park           (park),
      .o_park_op        (park_op),
      .o_park_alone     (park_alone),
      .o_replay_ok      (replay_ok),
      .o_copy           (copy),
      .o_place          (place),
      .o_fail           (fail),
      .o_eng_rd_en      (eng_rd_en),
      .o_eng_rd_page    (eng_rd_page),
      .o_wr             (wr),
      .o_hist1          (hist1),
      .o_hist2          (hist2),
      .o_dw_valid       (o_dw_valid),
      .o_dw_slot        (o_dw_slot),
      .o_dw_desc        (o_dw_desc),
      .o_dw_time        (o_dw_time),
      .o_page_free_valid(o_page_free_valid),
      .o_page_free      (o_page_free),
      .o_dir_push       (dir_push),
      .o_dir            (dir),
      .o_rel_push       (rel_push),
      .o_rel            (rel),
      .o_follow_valid   (follow_valid),
      .o_follow         (follow),
      .o_sweep_push     (sweep_push),
      .o_sweep_sess     (sweep_sess),
      .o_cmd_done       (cmd_done)
  );

  // ==========================================================================
  // Park queue
  // ==========================================================================

  aud_rx_reo_park u_park (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (park),
      .i_alone      (park_alone),
      .i_e_op       (park_op),
      .i_now        (i_now),
      .o_head_valid (head_valid),
      .o_head_op    (head_op),
      .i_take       (replay_take),
      .o_count      (park_count),
      .o_busy       (park_busy),
      .i_copy       (copy),
      .i_place      (place),
      .i_fail       (fail),
      .o_stale      (stale),
      .i_d_valid    (d_valid),
      .i_d_sess     (d_sess),
      .o_parked     (parked)
  );

  // Page writes of the step at the write stage. An unmapped page is not
  // written, because its next owner writes it whole when it takes it.
  assign o_mask_wr_en    = wr.valid && wr.mw_en && wr.mw_mapped;
  assign o_mask_wr_page  = wr.mw_page;
  assign o_mask_wr_data  = wr.mw_mask;
  assign o_pslot_wr_en   = wr.valid && wr.pw_en;
  assign o_pslot_wr_page = wr.pw_page;
  assign o_pslot_wr_pos  = wr.pw_pos;
  assign o_pslot_wr_slot = wr.pw_slot;

  // ==========================================================================
  // Delivery queues
  // ==========================================================================

  aud_rx_reo_queue u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_dir_push (dir_push),
      .i_dir      (dir),
      .i_rel_push (rel_push),
      .i_rel      (rel),
      .i_cmd_done (cmd_done),
      .o_dir_room (dir_room),
      .o_rel_room (rel_room),
      .o_dir_valid(o_dir_valid),
      .i_dir_ready(i_dir_ready),
      .o_dir      (o_dir),
      .o_rel_valid(o_rel_valid),
      .i_rel_ready(i_rel_ready),
      .o_rel      (o_rel),
      .o_cmd_done (o_cmd_done)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_ready_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rec_ready || o_grp_ready) |-> o_init_done)
  else $error("aud_rx_reo: input taken during the reset sweep");

  a_one_free_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_page_take && o_page_free_valid && o_page_free == i_page))
  else $error("aud_rx_reo: page taken in the cycle it is freed");

  a_dir_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        o_dir_valid,
        o_rel_valid,
        o_slot_take,
        o_page_take,
        o_page_free_valid,
        o_dw_valid,
        o_mask_wr_en,
        o_pslot_wr_en,
        o_cmd_done
      }
  ))
  else $error("aud_rx_reo: control output unknown");
`endif

endmodule
