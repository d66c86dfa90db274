// ============================================================================
// tb_aud_rx_reo.sv  Session pipeline with the descriptor store
// ============================================================================

module tb_aud_rx_reo
  import aud_rx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    output logic                    o_init_done,
    input  logic [      TIME_W-1:0] i_now,
    input  logic [N_TID*TIME_W-1:0] i_timeout,

    // Records and groups as flat records
    input  logic                    i_rec_valid,
    output logic                    o_rec_ready,
    input  logic [$bits(rec_t)-1:0] i_rec,
    input  logic                    i_grp_valid,
    output logic                    o_grp_ready,
    input  logic [$bits(grp_t)-1:0] i_grp,
    output logic                    o_cmd_done,
    output logic                    o_slot_resv_rel,
    output logic                    o_page_resv_rel,

    // Delivery queues
    output logic                    o_dir_valid,
    input  logic                    i_dir_ready,
    output logic [$bits(dir_t)-1:0] o_dir,
    output logic                    o_rel_valid,
    input  logic                    i_rel_ready,
    output logic [$bits(rel_t)-1:0] o_rel,

    // Store side kept by the testbench: slot frees and group slots
    input  logic               i_slot_free_valid,
    input  logic [ SLOT_W-1:0] i_slot_free,
    output logic               o_frag_slot_valid,
    output logic [ SLOT_W-1:0] o_frag_slot,
    input  logic               i_frag_slot_take,
    output logic [SLOTN_W-1:0] o_free_slots,
    output logic [PAGEN_W-1:0] o_free_pages,

    // Descriptor writes of the session pipeline
    output logic                     o_dw_valid,
    output logic [       SLOT_W-1:0] o_dw_slot,
    output logic [$bits(desc_t)-1:0] o_dw_desc
);

  logic                             slot_valid;
  logic  [  SLOT_W-1:0]             slot;
  logic                             slot_take;
  logic                             page_valid;
  logic  [  PAGE_W-1:0]             page;
  logic                             page_take;
  logic                             page_free_valid;
  logic  [  PAGE_W-1:0]             page_free;
  logic                             dw_valid;
  logic  [  SLOT_W-1:0]             dw_slot;
  desc_t                            dw_desc;
  logic  [  TIME_W-1:0]             dw_time;
  logic                             time_rd_en;
  logic  [  SLOT_W-1:0]             time_rd_slot;
  logic  [  TIME_W-1:0]             time_rd_data;
  logic                             mask_rd_en;
  logic  [  PAGE_W-1:0]             mask_rd_page;
  logic  [PAGE_POS-1:0]             mask_rd_data;
  logic                             mask_wr_en;
  logic  [  PAGE_W-1:0]             mask_wr_page;
  logic  [PAGE_POS-1:0]             mask_wr_data;
  logic                             pslot_rd_en;
  logic  [  PAGE_W-1:0]             pslot_rd_page;
  logic  [PAGE_POS-1:0][SLOT_W-1:0] pslot_rd_data;
  logic                             pslot_wr_en;
  logic  [  PAGE_W-1:0]             pslot_wr_page;
  logic  [   POS_W-1:0]             pslot_wr_pos;
  logic  [  SLOT_W-1:0]             pslot_wr_slot;
  dir_t                             dir;
  rel_t                             rel;
  desc_t                            desc_rd_data;
  logic  [  SLOT_W-1:0]             desc_rd_next;
  logic                             frag_dw_ready;

  aud_rx_reo u_reo (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_init_done      (o_init_done),
      .i_now            (i_now),
      .i_timeout        (i_timeout),
      .i_rec_valid      (i_rec_valid),
      .o_rec_ready      (o_rec_ready),
      .i_rec            (i_rec),
      .i_grp_valid      (i_grp_valid),
      .o_grp_ready      (o_grp_ready),
      .i_grp            (i_grp),
      .o_cmd_done       (o_cmd_done),
      .o_slot_resv_rel  (o_slot_resv_rel),
      .o_page_resv_rel  (o_page_resv_rel),
      .i_slot_valid     (slot_valid),
      .i_slot           (slot),
      .o_slot_take      (slot_take),
      .i_page_valid     (page_valid),
      .i_page           (page),
      .o_page_take      (page_take),
      .o_page_free_valid(page_free_valid),
      .o_page_free      (page_free),
      .o_dw_valid       (dw_valid),
      .o_dw_slot        (dw_slot),
      .o_dw_desc        (dw_desc),
      .o_dw_time        (dw_time),
      .o_time_rd_en     (time_rd_en),
      .o_time_rd_slot   (time_rd_slot),
      .i_time_rd_data   (time_rd_data),
      .o_mask_rd_en     (mask_rd_en),
      .o_mask_rd_page   (mask_rd_page),
      .i_mask_rd_data   (mask_rd_data),
      .o_mask_wr_en     (mask_wr_en),
      .o_mask_wr_page   (mask_wr_page),
      .o_mask_wr_data   (mask_wr_data),
      .o_pslot_rd_en    (pslot_rd_en),
      .o_pslot_rd_page  (pslot_rd_page),
      .i_pslot_rd_data  (pslot_rd_data),
      .o_pslot_wr_en    (pslot_wr_en),
      .o_pslot_wr_page  (pslot_wr_page),
      .o_pslot_wr_pos   (pslot_wr_pos),
      .o_pslot_wr_slot  (pslot_wr_slot),
      .o_dir_valid      (o_dir_valid),
      .i_dir_ready      (i_dir_ready),
      .o_dir            (dir),
      .o_rel_valid      (o_rel_valid),
      .i_rel_ready      (i_rel_ready),
      .o_rel            (rel)
  );

  aud_rx_store u_store (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_free_slots     (o_free_slots),
      .o_free_pages     (o_free_pages),
      .o_reo_slot_valid (slot_valid),
      .o_reo_slot       (slot),
      .i_reo_slot_take  (slot_take),
      .o_frag_slot_valid(o_frag_slot_valid),
      .o_frag_slot      (o_frag_slot),
      .i_frag_slot_take (i_frag_slot_take),
      .i_slot_free_valid(i_slot_free_valid),
      .i_slot_free      (i_slot_free),
      .o_page_valid     (page_valid),
      .o_page           (page),
      .i_page_take      (page_take),
      .i_page_free_valid(page_free_valid),
      .i_page_free      (page_free),
      .i_reo_dw_valid   (dw_valid),
      .i_reo_dw_slot    (dw_slot),
      .i_reo_dw_desc    (dw_desc),
      .i_reo_dw_time    (dw_time),
      .i_frag_dw_valid  (1'b0),
      .o_frag_dw_ready  (frag_dw_ready),
      .i_frag_dw_slot   ('0),
      .i_frag_dw_desc   ('0),
      .i_frag_dw_time   ('0),
      .i_link_valid     (1'b0),
      .i_link_slot      ('0),
      .i_link_next      ('0),
      .i_time_rd_en     (time_rd_en),
      .i_time_rd_slot   (time_rd_slot),
      .o_time_rd_data   (time_rd_data),
      .i_desc_rd_en     (1'b0),
      .i_desc_rd_slot   ('0),
      .o_desc_rd_data   (desc_rd_data),
      .o_desc_rd_next   (desc_rd_next),
      .i_mask_rd_en     (mask_rd_en),
      .i_mask_rd_page   (mask_rd_page),
      .o_mask_rd_data   (mask_rd_data),
      .i_mask_wr_en     (mask_wr_en),
      .i_mask_wr_page   (mask_wr_page),
      .i_mask_wr_data   (mask_wr_data),
      .i_pslot_rd_en    (pslot_rd_en),
      .i_pslot_rd_page  (pslot_rd_page),
      .o_pslot_rd_data  (pslot_rd_data),
      .i_pslot_wr_en    (pslot_wr_en),
      .i_pslot_wr_page  (pslot_wr_page),
      .i_pslot_wr_pos   (pslot_wr_pos),
      .i_pslot_wr_slot  (pslot_wr_slot)
  );

  assign o_dir      = dir;
  assign o_rel      = rel;
  assign o_dw_valid = dw_valid;
  assign o_dw_slot  = dw_slot;
  assign o_dw_desc  = dw_desc;

endmodule
