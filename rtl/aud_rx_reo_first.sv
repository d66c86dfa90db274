// ============================================================================
// aud_rx_reo_first.sv  First held frame found on one page and the map
// ============================================================================

module aud_rx_reo_first
  import aud_rx_pkg::*;
  import aud_rx_reo_pkg::*;
(
    input logic [  MAPI_W-1:0] i_idx,
    input logic                i_ahead,
    input logic [    SN_W-1:0] i_start,
    input logic [PAGE_POS-1:0] i_mask,
    input logic [ MAP_ENT-1:0] i_mapped,

    output first_e              o_first,
    output logic [  SN_W-1:0]   o_sn,
    output logic [ POS_W-1:0]   o_pos
);

  logic [  BLK_W-1:0] start_blk;
  logic [ MAPI_W-1:0] offset;
  logic               same;
  logic [    POS_W:0] upper;
  logic [    POS_W:0] whole;
  logic [    POS_W:0] top;
  logic [MAP_ENT-1:0] others;
  logic [    BLK_W:0] next;

  // The start's entry holds the start's block from the start on and the top
  // of a 1,024 window below it. A block that a search found ahead of the
  // start holds the first held frame, so its page is taken whole. The page
  // of any other entry says nothing, and the map is searched again.
  assign start_blk = blk_of(i_start);
  assign offset    = i_idx - idx_of(start_blk);
  assign same      = offset == '0;

  assign upper     = same ? lowest(i_mask & at_or_above(pos_of(i_start))) : (POS_W + 1)'(PAGE_POS);
  assign top       = same ? lowest(i_mask & below(pos_of(i_start))) : (POS_W + 1)'(PAGE_POS);
  assign whole     = (i_ahead && !same) ? lowest(i_mask) : (POS_W + 1)'(PAGE_POS);

  // Nearest mapped block from the start's block on, other than the page read
  assign others    = i_mapped & ~(same ? (MAP_ENT'(1) << i_idx) : '0);
  assign next      = next_mapped(others, start_blk - 1'b1, start_blk + BLK_W'(MAP_ENT - 1));

  always_comb begin
    o_first = FIRST_NONE;
    o_sn    = '0;
    o_pos   = '0;
    if (!upper[POS_W]) begin
      o_first = FIRST_PENDING;
      o_sn    = {start_blk, upper[POS_W-1:0]};
      o_pos   = upper[POS_W-1:0];
    end else if (!whole[POS_W]) begin
      o_first = FIRST_PENDING;
      o_sn    = {start_blk + BLK_W'(offset), whole[POS_W-1:0]};
      o_pos   = whole[POS_W-1:0];
    end else if (next[BLK_W]) begin
      o_first = FIRST_SEARCH;
      o_sn    = {next[BLK_W-1:0], {POS_W{1'b0}}};
    end else if (!top[POS_W]) begin
      o_first = FIRST_PENDING;
      o_sn    = {start_blk + BLK_W'(MAP_ENT), top[POS_W-1:0]};
      o_pos   = top[POS_W-1:0];
    end
  end

endmodule
