// ============================================================================
// aud_rx_top.sv  Aoudad-RX receive reorder engine top level
// ============================================================================

module aud_rx_top
  import aud_rx_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,

    // Receive input, per radio
    input  logic [N_RADIO-1:0]            i_rx_tvalid,
    output logic [N_RADIO-1:0]            o_rx_tready,
    input  logic [N_RADIO-1:0][127:0]     i_rx_tdata,

    // BlockAck query, per radio
    input  logic [N_RADIO-1:0]            i_qry_valid,
    output logic [N_RADIO-1:0]            o_qry_ready,
    input  qry_t [N_RADIO-1:0]            i_qry_data,

    // BlockAck answer, per radio
    output logic [N_RADIO-1:0]            o_ans_tvalid,
    input  logic [N_RADIO-1:0]            i_ans_tready,
    output logic [N_RADIO-1:0][63:0]      o_ans_tdata,
    output logic [N_RADIO-1:0]            o_ans_tlast,

    // Delivery to the host
    output logic                          o_dlv_tvalid,
    input  logic                          i_dlv_tready,
    output logic [127:0]                  o_dlv_tdata,
    output logic                          o_dlv_tlast,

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

    output logic                          o_irq
);

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  // Configuration and time base
  logic [N_STA-1:0]                 sta_en;
  logic [STAN_W-1:0]                num_sta;
  logic [TIME_W-1:0]                now;
  logic [N_TID-1:0][TIME_W-1:0]     reo_timeout;
  logic [TIME_W-1:0]                frag_timeout;

  // Reset sweeps
  logic                             in_init_done;
  logic                             reo_init_done;
  logic                             csr_init_done;
  logic                             init_done;

  // Commands
  logic                             cmd_valid;
  logic                             cmd_ready;
  cmd_t                             cmd;
  logic                             reo_cmd_done;
  logic                             frag_cmd_done;
  logic                             sb_cmd_valid;
  cmd_t                             sb_cmd;

  // Scoreboard updates
  logic [N_RADIO-1:0]               sb_upd_valid;
  logic [N_RADIO-1:0]               sb_upd_ready;
  sb_upd_t [N_RADIO-1:0]            sb_upd;

  // Arbitrated records
  logic                             reo_rec_valid;
  logic                             reo_rec_ready;
  rec_t                             reo_rec;
  logic                             frag_rec_valid;
  logic                             frag_rec_ready;
  rec_t                             frag_rec;
  logic [N_RADIO-1:0]               rcv_valid;
  logic [N_RADIO-1:0][STA_W-1:0]    rcv_sta;
  logic [N_RADIO-1:0][TIDX_W-1:0]   rcv_tidx;
  logic                             bar_ignored;
  logic                             rec_invalid;

  // Reservations
  logic [SLOTN_W-1:0]               free_slots;
  logic [PAGEN_W-1:0]               free_pages;
  logic                             reo_slot_resv_rel;
  logic                             reo_page_resv_rel;
  logic                             frag_slot_resv_rel;
  logic                             frag_page_resv_rel;

  // Completed MSDUs and discarded fragments
  logic                             grp_valid;
  logic                             grp_ready;
  grp_t                             grp;
  logic                             frag_idle;
  logic [1:0]                       frag_last_done;
  logic                             disc_valid;
  logic                             disc_ready;
  disc_t                            disc;

  // Store ports
  logic                             reo_slot_valid;
  logic [SLOT_W-1:0]                reo_slot;
  logic                             reo_slot_take;
  logic                             frag_slot_valid;
  logic [SLOT_W-1:0]                frag_slot;
  logic                             frag_slot_take;
  logic                             page_valid;
  logic [PAGE_W-1:0]                page;
  logic                             page_take;
  logic                             page_free_valid;
  logic [PAGE_W-1:0]                page_free;
  logic                             reo_dw_valid;
  logic [SLOT_W-1:0]                reo_dw_slot;
  desc_t                            reo_dw_desc;
  logic [TIME_W-1:0]                reo_dw_time;
  logic                             frag_dw_valid;
  logic                             frag_dw_ready;
  logic [SLOT_W-1:0]                frag_dw_slot;
  desc_t                            frag_dw_desc;
  logic [TIME_W-1:0]                frag_dw_time;
  logic                             link_wr_valid;
  logic [SLOT_W-1:0]                link_wr_slot;
  logic [SLOT_W-1:0]                link_wr_next;
  logic                             time_rd_en;
  logic [SLOT_W-1:0]                time_rd_slot;
  logic [TIME_W-1:0]                time_rd_data;
  logic                             mask_rd_en;
  logic [PAGE_W-1:0]                mask_rd_page;
  logic [PAGE_POS-1:0]              mask_rd_data;
  logic                             mask_wr_en;
  logic [PAGE_W-1:0]                mask_wr_page;
  logic [PAGE_POS-1:0]              mask_wr_data;
  logic                             pslot_rd_en;
  logic [PAGE_W-1:0]                pslot_rd_page;
  logic [PAGE_POS-1:0][SLOT_W-1:0]  pslot_rd_data;
  logic                             pslot_wr_en;
  logic [PAGE_W-1:0]                pslot_wr_page;
  logic [POS_W-1:0]                 pslot_wr_pos;
  logic [SLOT_W-1:0]                pslot_wr_slot;
  logic                             desc_rd_en;
  logic [SLOT_W-1:0]                desc_rd_slot;
  desc_t                            desc_rd_data;
  logic [SLOT_W-1:0]                desc_rd_next;
  logic                             slot_free_valid;
  logic [SLOT_W-1:0]                slot_free;

  // Delivery queues
  logic                             dir_valid;
  logic                             dir_ready;
  dir_t                             dir;
  logic                             rel_valid;
  logic                             rel_ready;
  rel_t                             rel;

  // Delivery beat seen by the counters
  logic                             dlv_fire;

  assign init_done = in_init_done && reo_init_done && csr_init_done;
  assign dlv_fire  = o_dlv_tvalid && i_dlv_tready;

  // ==========================================================================
  // Input, arbitration and duplicate cache
  // ==========================================================================

  aud_rx_in u_in (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_init_done          (init_done),
      .o_init_done          (in_init_done),
      .i_rx_tvalid          (i_rx_tvalid),
      .o_rx_tready          (o_rx_tready),
      .i_rx_tdata           (i_rx_tdata),
      .i_sta_en             (sta_en),
      .i_num_sta            (num_sta),
      .i_cmd_valid          (cmd_valid),
      .o_cmd_ready          (cmd_ready),
      .i_cmd                (cmd),
      .o_sb_cmd_valid       (sb_cmd_valid),
      .o_sb_cmd             (sb_cmd),
      .o_sb_upd_valid       (sb_upd_valid),
      .i_sb_upd_ready       (sb_upd_ready),
      .o_sb_upd             (sb_upd),
      .i_free_slots         (free_slots),
      .i_free_pages         (free_pages),
      .i_reo_slot_resv_rel  (reo_slot_resv_rel),
      .i_reo_page_resv_rel  (reo_page_resv_rel),
      .i_frag_slot_resv_rel (frag_slot_resv_rel),
      .i_frag_page_resv_rel (frag_page_resv_rel),
      .o_reo_valid          (reo_rec_valid),
      .i_reo_ready          (reo_rec_ready),
      .o_reo_rec            (reo_rec),
      .o_frag_valid         (frag_rec_valid),
      .i_frag_ready         (frag_rec_ready),
      .o_frag_rec           (frag_rec),
      .i_frag_idle          (frag_idle),
      .i_frag_last_done     (frag_last_done),
      .o_rcv_valid          (rcv_valid),
      .o_rcv_sta            (rcv_sta),
      .o_rcv_tidx           (rcv_tidx),
      .o_bar_ignored        (bar_ignored),
      .o_rec_invalid        (rec_invalid)
  );

  // ==========================================================================
  // Scoreboards and BlockAck answers
  // ==========================================================================

  aud_rx_score u_score (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_done    (init_done),
      .i_upd_valid    (sb_upd_valid),
      .o_upd_ready    (sb_upd_ready),
      .i_upd          (sb_upd),
      .i_cmd_valid    (sb_cmd_valid),
      .i_cmd          (sb_cmd),
      .i_qry_valid    (i_qry_valid),
      .o_qry_ready    (o_qry_ready),
      .i_qry_data     (i_qry_data),
      .o_ans_tvalid   (o_ans_tvalid),
      .i_ans_tready   (i_ans_tready),
      .o_ans_tdata    (o_ans_tdata),
      .o_ans_tlast    (o_ans_tlast)
  );

  // ==========================================================================
  // Defragmentation
  // ==========================================================================

  aud_rx_frag u_frag (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_now            (now),
      .i_timeout        (frag_timeout),
      .i_rec_valid      (frag_rec_valid),
      .o_rec_ready      (frag_rec_ready),
      .i_rec            (frag_rec),
      .o_cmd_done       (frag_cmd_done),
      .i_slot_valid     (frag_slot_valid),
      .i_slot           (frag_slot),
      .o_slot_take      (frag_slot_take),
      .o_slot_resv_rel  (frag_slot_resv_rel),
      .o_page_resv_rel  (frag_page_resv_rel),
      .o_dw_valid       (frag_dw_valid),
      .i_dw_ready       (frag_dw_ready),
      .o_dw_slot        (frag_dw_slot),
      .o_dw_desc        (frag_dw_desc),
      .o_dw_time        (frag_dw_time),
      .o_link_valid     (link_wr_valid),
      .o_link_slot      (link_wr_slot),
      .o_link_next      (link_wr_next),
      .o_grp_valid      (grp_valid),
      .i_grp_ready      (grp_ready),
      .o_grp            (grp),
      .o_disc_valid     (disc_valid),
      .i_disc_ready     (disc_ready),
      .o_disc           (disc),
      .o_idle           (frag_idle),
      .o_last_done      (frag_last_done)
  );

  // ==========================================================================
  // Descriptor store and page pool
  // ==========================================================================

  aud_rx_store u_store (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .o_free_slots       (free_slots),
      .o_free_pages       (free_pages),
      .o_reo_slot_valid   (reo_slot_valid),
      .o_reo_slot         (reo_slot),
      .i_reo_slot_take    (reo_slot_take),
      .o_frag_slot_valid  (frag_slot_valid),
      .o_frag_slot        (frag_slot),
      .i_frag_slot_take   (frag_slot_take),
      .i_slot_free_valid  (slot_free_valid),
      .i_slot_free        (slot_free),
      .o_page_valid       (page_valid),
      .o_page             (page),
      .i_page_take        (page_take),
      .i_page_free_valid  (page_free_valid),
      .i_page_free        (page_free),
      .i_reo_dw_valid     (reo_dw_valid),
      .i_reo_dw_slot      (reo_dw_slot),
      .i_reo_dw_desc      (reo_dw_desc),
      .i_reo_dw_time      (reo_dw_time),
      .i_frag_dw_valid    (frag_dw_valid),
      .o_frag_dw_ready    (frag_dw_ready),
      .i_frag_dw_slot     (frag_dw_slot),
      .i_frag_dw_desc     (frag_dw_desc),
      .i_frag_dw_time     (frag_dw_time),
      .i_link_valid       (link_wr_valid),
      .i_link_slot        (link_wr_slot),
      .i_link_next        (link_wr_next),
      .i_time_rd_en       (time_rd_en),
      .i_time_rd_slot     (time_rd_slot),
      .o_time_rd_data     (time_rd_data),
      .i_desc_rd_en       (desc_rd_en),
      .i_desc_rd_slot     (desc_rd_slot),
      .o_desc_rd_data     (desc_rd_data),
      .o_desc_rd_next     (desc_rd_next),
      .i_mask_rd_en       (mask_rd_en),
      .i_mask_rd_page     (mask_rd_page),
      .o_mask_rd_data     (mask_rd_data),
      .i_mask_wr_en       (mask_wr_en),
      .i_mask_wr_page     (mask_wr_page),
      .i_mask_wr_data     (mask_wr_data),
      .i_pslot_rd_en      (pslot_rd_en),
      .i_pslot_rd_page    (pslot_rd_page),
      .o_pslot_rd_data    (pslot_rd_data),
      .i_pslot_wr_en      (pslot_wr_en),
      .i_pslot_wr_page    (pslot_wr_page),
      .i_pslot_wr_pos     (pslot_wr_pos),
      .i_pslot_wr_slot    (pslot_wr_slot)
  );

  // ==========================================================================
  // Session pipeline
  // ==========================================================================

  aud_rx_reo u_reo (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .o_init_done        (reo_init_done),
      .i_now              (now),
      .i_timeout          (reo_timeout),
      .i_rec_valid        (reo_rec_valid),
      .o_rec_ready        (reo_rec_ready),
      .i_rec              (reo_rec),
      .i_grp_valid        (grp_valid),
      .o_grp_ready        (grp_ready),
      .i_grp              (grp),
      .o_cmd_done         (reo_cmd_done),
      .o_slot_resv_rel    (reo_slot_resv_rel),
      .o_page_resv_rel    (reo_page_resv_rel),
      .i_slot_valid       (reo_slot_valid),
      .i_slot             (reo_slot),
      .o_slot_take        (reo_slot_take),
      .i_page_valid       (page_valid),
      .i_page             (page),
      .o_page_take        (page_take),
      .o_page_free_valid  (page_free_valid),
      .o_page_free        (page_free),
      .o_dw_valid         (reo_dw_valid),
      .o_dw_slot          (reo_dw_slot),
      .o_dw_desc          (reo_dw_desc),
      .o_dw_time          (reo_dw_time),
      .o_time_rd_en       (time_rd_en),
      .o_time_rd_slot     (time_rd_slot),
      .i_time_rd_data     (time_rd_data),
      .o_mask_rd_en       (mask_rd_en),
      .o_mask_rd_page     (mask_rd_page),
      .i_mask_rd_data     (mask_rd_data),
      .o_mask_wr_en       (mask_wr_en),
      .o_mask_wr_page     (mask_wr_page),
      .o_mask_wr_data     (mask_wr_data),
      .o_pslot_rd_en      (pslot_rd_en),
      .o_pslot_rd_page    (pslot_rd_page),
      .i_pslot_rd_data    (pslot_rd_data),
      .o_pslot_wr_en      (pslot_wr_en),
      .o_pslot_wr_page    (pslot_wr_page),
      .o_pslot_wr_pos     (pslot_wr_pos),
      .o_pslot_wr_slot    (pslot_wr_slot),
      .o_dir_valid        (dir_valid),
      .i_dir_ready        (dir_ready),
      .o_dir              (dir),
      .o_rel_valid        (rel_valid),
      .i_rel_ready        (rel_ready),
      .o_rel              (rel)
  );

  // ==========================================================================
  // Delivery
  // ==========================================================================

  aud_rx_out u_out (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_dir_valid        (dir_valid),
      .o_dir_ready        (dir_ready),
      .i_dir              (dir),
      .i_rel_valid        (rel_valid),
      .o_rel_ready        (rel_ready),
      .i_rel              (rel),
      .i_disc_valid       (disc_valid),
      .o_disc_ready       (disc_ready),
      .i_disc             (disc),
      .o_desc_rd_en       (desc_rd_en),
      .o_desc_rd_slot     (desc_rd_slot),
      .i_desc_rd_data     (desc_rd_data),
      .i_desc_rd_next     (desc_rd_next),
      .o_slot_free_valid  (slot_free_valid),
      .o_slot_free        (slot_free),
      .o_dlv_tvalid       (o_dlv_tvalid),
      .i_dlv_tready       (i_dlv_tready),
      .o_dlv_tdata        (o_dlv_tdata),
      .o_dlv_tlast        (o_dlv_tlast)
  );

  // ==========================================================================
  // Registers, counters and time base
  // ==========================================================================

  aud_rx_csr u_csr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_done      (init_done),
      .o_init_done      (csr_init_done),
      .i_psel           (i_psel),
      .i_penable        (i_penable),
      .i_pwrite         (i_pwrite),
      .i_paddr          (i_paddr),
      .i_pwdata         (i_pwdata),
      .i_pstrb          (i_pstrb),
      .i_pprot          (i_pprot),
      .o_pready         (o_pready),
      .o_prdata         (o_prdata),
      .o_pslverr        (o_pslverr),
      .o_irq            (o_irq),
      .o_sta_en         (sta_en),
      .o_num_sta        (num_sta),
      .o_now            (now),
      .o_reo_timeout    (reo_timeout),
      .o_frag_timeout   (frag_timeout),
      .o_cmd_valid      (cmd_valid),
      .i_cmd_ready      (cmd_ready),
      .o_cmd            (cmd),
      .i_reo_cmd_done   (reo_cmd_done),
      .i_frag_cmd_done  (frag_cmd_done),
      .i_rcv_valid      (rcv_valid),
      .i_rcv_sta        (rcv_sta),
      .i_rcv_tidx       (rcv_tidx),
      .i_bar_ignored    (bar_ignored),
      .i_rec_invalid    (rec_invalid),
      .i_dlv_valid      (dlv_fire),
      .i_dlv_data       (o_dlv_tdata),
      .i_free_slots     (free_slots),
      .i_free_pages     (free_pages)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The input unit offers a record only once the last fragments before it
  // have settled, so a completed MSDU that waits beside it is never older
  logic [LASTS_W-1:0] group_lead;

  assign group_lead = grp.lasts - reo_rec.lasts;

  a_record_not_younger :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reo_rec_valid && grp_valid |-> !group_lead[LASTS_W-1])
  else $error("aud_rx_top: record offered beside an older completed MSDU");
`endif

endmodule
