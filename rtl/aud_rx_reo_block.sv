// ============================================================================
// aud_rx_reo_block.sv  Release step on one page block
// ============================================================================

module aud_rx_reo_block
  import aud_rx_pkg::*;
  import aud_rx_reo_pkg::*;
(
    input logic [   BLK_W-1:0] i_blk,
    input logic [    SN_W-1:0] i_target,
    input logic [    SN_W-1:0] i_start,
    input logic [    SN_W-1:0] i_last_out,
    input logic [PAGE_POS-1:0] i_mask,

    output logic [PAGE_POS-1:0] o_released,
    output logic [PAGE_POS-1:0] o_mask_after,
    output logic                o_released_any,
    output logic                o_empty,
    output logic                o_at_end,
    output logic [    SN_W-1:0] o_start,
    output logic [    SN_W-1:0] o_last_out
);

  logic [   BLK_W-1:0] start_blk;
  logic [   BLK_W-1:0] target_blk;
  logic [   POS_W-1:0] target_pos;
  logic [   POS_W-1:0] first_pos;
  logic                before_target;
  logic [PAGE_POS-1:0] range_before;
  logic [PAGE_POS-1:0] rel_before;
  logic [PAGE_POS-1:0] filled;
  logic [PAGE_POS-1:0] trailing;
  logic [PAGE_POS-1:0] rel_run;
  logic [     POS_W:0] run_end;
  logic [    SN_W-1:0] next_blk_sn;

  assign start_blk      = blk_of(i_start);
  assign target_blk     = blk_of(i_target);
  assign target_pos     = pos_of(i_target);
  assign first_pos      = (i_blk == start_blk) ? pos_of(i_start) : '0;

  // The whole block lies before the target block
  assign before_target  = (i_blk - start_blk) < (target_blk - start_blk);

  // Held positions before the target
  assign range_before   = at_or_above(first_pos) & (before_target ? '1 : below(target_pos));
  assign rel_before     = i_mask & range_before;

  // Run of held positions from the target, found by filling the positions
  // below it and taking the trailing ones
  assign filled         = i_mask | below(target_pos);
  assign trailing       = filled & ~(filled + 1'b1);
  assign run_end        = lowest(~filled);
  assign rel_run        = before_target ? '0 : (trailing & at_or_above(target_pos));

  assign o_released     = rel_before | rel_run;
  assign o_mask_after   = i_mask & ~o_released;
  assign o_released_any = o_released != '0;
  assign o_empty        = o_mask_after == '0;
  assign o_at_end       = !before_target && run_end == (POS_W + 1)'(PAGE_POS);

  // New window start and the sequence number after the last one released
  assign next_blk_sn    = {i_blk + 1'b1, {POS_W{1'b0}}};

  always_comb begin
    if (before_target || o_at_end) begin
      o_start = next_blk_sn;
    end else begin
      o_start = {i_blk, run_end[POS_W-1:0]};
    end
    if (rel_run != '0) begin
      o_last_out = o_start;
    end else if (rel_before != '0) begin
      o_last_out = {i_blk, highest(rel_before)} + 1'b1;
    end else begin
      o_last_out = i_last_out;
    end
  end

endmodule
