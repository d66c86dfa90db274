// ============================================================================
// aud_rx_store.sv  Descriptor store, free-slot list and page pool
// ============================================================================

module aud_rx_store
  import aud_rx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    output logic [SLOTN_W-1:0] o_free_slots,
    output logic [PAGEN_W-1:0] o_free_pages,

    // Slot offers and frees
    output logic              o_reo_slot_valid,
    output logic [SLOT_W-1:0] o_reo_slot,
    input  logic              i_reo_slot_take,
    output logic              o_frag_slot_valid,
    output logic [SLOT_W-1:0] o_frag_slot,
    input  logic              i_frag_slot_take,
    input  logic              i_slot_free_valid,
    input  logic [SLOT_W-1:0] i_slot_free,

    // Page offer and frees
    output logic              o_page_valid,
    output logic [PAGE_W-1:0] o_page,
    input  logic              i_page_take,
    input  logic              i_page_free_valid,
    input  logic [PAGE_W-1:0] i_page_free,

    // Descriptor writes
    input  logic              i_reo_dw_valid,
    input  logic [SLOT_W-1:0] i_reo_dw_slot,
    input  desc_t             i_reo_dw_desc,
    input  logic [TIME_W-1:0] i_reo_dw_time,
    input  logic              i_frag_dw_valid,
    output logic              o_frag_dw_ready,
    input  logic [SLOT_W-1:0] i_frag_dw_slot,
    input  desc_t             i_frag_dw_desc,
    input  logic [TIME_W-1:0] i_frag_dw_time,

    // Fragment links
    input logic              i_link_valid,
    input logic [SLOT_W-1:0] i_link_slot,
    input logic [SLOT_W-1:0] i_link_next,

    // Reads by slot
    input  logic              i_time_rd_en,
    input  logic [SLOT_W-1:0] i_time_rd_slot,
    output logic [TIME_W-1:0] o_time_rd_data,
    input  logic              i_desc_rd_en,
    input  logic [SLOT_W-1:0] i_desc_rd_slot,
    output desc_t             o_desc_rd_data,
    output logic [SLOT_W-1:0] o_desc_rd_next,

    // Page masks
    input  logic                i_mask_rd_en,
    input  logic [  PAGE_W-1:0] i_mask_rd_page,
    output logic [PAGE_POS-1:0] o_mask_rd_data,
    input  logic                i_mask_wr_en,
    input  logic [  PAGE_W-1:0] i_mask_wr_page,
    input  logic [PAGE_POS-1:0] i_mask_wr_data,

    // Page slots, one bank per position
    input  logic                              i_pslot_rd_en,
    input  logic [  PAGE_W-1:0]               i_pslot_rd_page,
    output logic [PAGE_POS-1:0][  SLOT_W-1:0] o_pslot_rd_data,
    input  logic                              i_pslot_wr_en,
    input  logic [  PAGE_W-1:0]               i_pslot_wr_page,
    input  logic [   POS_W-1:0]               i_pslot_wr_pos,
    input  logic [  SLOT_W-1:0]               i_pslot_wr_slot
);

  localparam int DESC_W = $bits(desc_t);

  // ==========================================================================
  // Free lists
  // ==========================================================================

  logic [1:0]             slot_valid;
  logic [1:0][SLOT_W-1:0] slot_offer;

  // Port 0 serves the session pipeline, port 1 the fragment unit
  aud_rx_store_free #(
      .DEPTH(N_SLOT),
      .PORTS(2)
  ) u_slot_free (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_offer_valid(slot_valid),
      .o_offer      (slot_offer),
      .i_take       ({i_frag_slot_take, i_reo_slot_take}),
      .i_free_valid (i_slot_free_valid),
      .i_free       (i_slot_free),
      .o_free_count (o_free_slots)
  );

  assign o_reo_slot_valid  = slot_valid[0];
  assign o_reo_slot        = slot_offer[0];
  assign o_frag_slot_valid = slot_valid[1];
  assign o_frag_slot       = slot_offer[1];

  aud_rx_store_free #(
      .DEPTH(N_PAGE),
      .PORTS(1)
  ) u_page_free (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_offer_valid(o_page_valid),
      .o_offer      (o_page),
      .i_take       (i_page_take),
      .i_free_valid (i_page_free_valid),
      .i_free       (i_page_free),
      .o_free_count (o_free_pages)
  );

  // ==========================================================================
  // Descriptors, arrival times and links
  // ==========================================================================

  // The fragment unit writes only in cycles that the session pipeline leaves
  // free, so one write port serves both.
  logic              dw_en;
  logic [SLOT_W-1:0] dw_slot;
  desc_t             dw_desc;
  logic [TIME_W-1:0] dw_time;

  assign o_frag_dw_ready = !i_reo_dw_valid;
  assign dw_en           = i_reo_dw_valid || i_frag_dw_valid;
  assign dw_slot         = i_reo_dw_valid ? i_reo_dw_slot : i_frag_dw_slot;
  assign dw_desc         = i_reo_dw_valid ? i_reo_dw_desc : i_frag_dw_desc;
  assign dw_time         = i_reo_dw_valid ? i_reo_dw_time : i_frag_dw_time;

  aud_ram_1r1w #(
      .DEPTH(N_SLOT),
      .WIDTH(DESC_W)
  ) u_desc (
      .i_clk    (i_clk),
      .i_rd_en  (i_desc_rd_en),
      .i_rd_addr(i_desc_rd_slot),
      .o_rd_data(o_desc_rd_data),
      .i_wr_en  (dw_en),
      .i_wr_addr(dw_slot),
      .i_wr_data(dw_desc)
  );

  aud_ram_1r1w #(
      .DEPTH(N_SLOT),
      .WIDTH(TIME_W)
  ) u_time (
      .i_clk    (i_clk),
      .i_rd_en  (i_time_rd_en),
      .i_rd_addr(i_time_rd_slot),
      .o_rd_data(o_time_rd_data),
      .i_wr_en  (dw_en),
      .i_wr_addr(dw_slot),
      .i_wr_data(dw_time)
  );

  aud_ram_1r1w #(
      .DEPTH(N_SLOT),
      .WIDTH(SLOT_W)
  ) u_link (
      .i_clk    (i_clk),
      .i_rd_en  (i_desc_rd_en),
      .i_rd_addr(i_desc_rd_slot),
      .o_rd_data(o_desc_rd_next),
      .i_wr_en  (i_link_valid),
      .i_wr_addr(i_link_slot),
      .i_wr_data(i_link_next)
  );

  // ==========================================================================
  // Page masks and page slots
  // ==========================================================================

  aud_ram_1r1w #(
      .DEPTH(N_PAGE),
      .WIDTH(PAGE_POS)
  ) u_mask (
      .i_clk    (i_clk),
      .i_rd_en  (i_mask_rd_en),
      .i_rd_addr(i_mask_rd_page),
      .o_rd_data(o_mask_rd_data),
      .i_wr_en  (i_mask_wr_en),
      .i_wr_addr(i_mask_wr_page),
      .i_wr_data(i_mask_wr_data)
  );

  for (genvar pos = 0; pos < PAGE_POS; pos++) begin : g_pslot
    logic bank_wr_en;

    assign bank_wr_en = i_pslot_wr_en && (i_pslot_wr_pos == POS_W'(pos));

    aud_ram_1r1w #(
        .DEPTH(N_PAGE),
        .WIDTH(SLOT_W)
    ) u_bank (
        .i_clk    (i_clk),
        .i_rd_en  (i_pslot_rd_en),
        .i_rd_addr(i_pslot_rd_page),
        .o_rd_data(o_pslot_rd_data[pos]),
        .i_wr_en  (bank_wr_en),
        .i_wr_addr(i_pslot_wr_page),
        .i_wr_data(i_pslot_wr_slot)
    );
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Proofs take no unknown values
`ifndef FORMAL
  a_write_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$isunknown({i_reo_dw_valid, i_frag_dw_valid, i_link_valid, i_mask_wr_en, i_pslot_wr_en}))
  else $error("aud_rx_store: unknown write enable");

  a_read_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$isunknown({i_desc_rd_en, i_time_rd_en, i_mask_rd_en, i_pslot_rd_en}))
  else $error("aud_rx_store: unknown read enable");
`endif

  a_frag_write_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_frag_dw_valid && o_frag_dw_ready |-> !i_reo_dw_valid)
  else $error("aud_rx_store: fragment write taken beside a session pipeline write");
`endif

endmodule
