// ============================================================================
// aud_rx_reo_first.sv  First held frame after a step or a find
// ============================================================================

module aud_rx_reo_first
  import aud_rx_pkg::*;
  import aud_rx_reo_pkg::*;
(
    input logic [   BLK_W-1:0] i_blk,
    input logic [    SN_W-1:0] i_start,
    input logic [PAGE_POS-1:0] i_mask,
    input logic [ MAP_ENT-1:0] i_mapped,
    input logic                i_find,

    output first_e              o_first,
    output logic [  SN_W-1:0]   o_sn,
    output logic [ POS_W-1:0]   o_pos
);

  logic [   BLK_W-1:0] start_blk;
  logic                same;
  logic [     POS_W:0] upper;
  logic [     POS_W:0] whole;
  logic [     POS_W:0] top;
  logic [   BLK_W-1:0] top_blk;
  logic [ MAP_ENT-1:0] others;
  logic [     BLK_W:0] next;
  logic                top_first;

  assign start_blk = blk_of(i_start);
  assign same      = i_blk == start_blk;

  // Positions of the block itself from the start on
  assign upper     = same ? lowest(i_mask & at_or_above(pos_of(i_start))) : (POS_W + 1)'(PAGE_POS);

  // A find on a later block owns every position of its page
  assign whole     = (i_find && !same) ? lowest(i_mask) : (POS_W + 1)'(PAGE_POS);

  // Otherwise the page's other positions belong to the top of a 1,024
  // window, 16 blocks on
  assign top       = (i_find && !same) ? (POS_W + 1)'(PAGE_POS)
                   : lowest(same ? (i_mask & below(pos_of(i_start))) : i_mask);
  assign top_blk   = i_blk + BLK_W'(MAP_ENT);

  // Nearest other mapped block from the start's block on
  assign others    = i_mapped & ~(MAP_ENT'(1) << idx_of(i_blk));
  assign next      = next_mapped(others, start_blk - 1'b1, start_blk + BLK_W'(MAP_ENT - 1));
  assign top_first = !top[POS_W]
                   && (!next[BLK_W] || (top_blk - start_blk) < (next[BLK_W-1:0] - start_blk));

  always_comb begin
    o_first = FIRST_NONE;
    o_sn    = '0;
    o_pos   = '0;
    if (!upper[POS_W]) begin
      o_first = FIRST_PENDING;
      o_sn    = {i_blk, upper[POS_W-1:0]};
      o_pos   = upper[POS_W-1:0];
    end else if (!whole[POS_W]) begin
      o_first = FIRST_PENDING;
      o_sn    = {i_blk, whole[POS_W-1:0]};
      o_pos   = whole[POS_W-1:0];
    end else if (top_first) begin
      o_first = FIRST_PENDING;
      o_sn    = {top_blk, top[POS_W-1:0]};
      o_pos   = top[POS_W-1:0];
    end else if (next[BLK_W]) begin
      o_first = FIRST_SEARCH;
      o_sn    = {next[BLK_W-1:0], {POS_W{1'b0}}};
    end
  end

endmodule
