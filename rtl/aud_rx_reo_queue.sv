// ============================================================================
// aud_rx_reo_queue.sv  Direct and release entry queues in session order
// ============================================================================

module aud_rx_reo_queue
  import aud_rx_pkg::*;
  import aud_rx_reo_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Pushes from the write stage
    input  logic i_dir_push,
    input  dir_t i_dir,
    input  logic i_rel_push,
    input  rel_t i_rel,
    input  logic i_cmd_done,
    output logic o_dir_room,
    output logic o_rel_room,

    // Delivery queues
    output logic o_dir_valid,
    input  logic i_dir_ready,
    output dir_t o_dir,
    output logic o_rel_valid,
    input  logic i_rel_ready,
    output rel_t o_rel,

    output logic o_cmd_done
);

  localparam int DW = $clog2(DIRQ_DEPTH);
  localparam int RW = $clog2(RELQ_DEPTH);

  // ==========================================================================
  // Entries
  // ==========================================================================

  dir_t                  dir_data_r  [DIRQ_DEPTH];
  logic [RELQ_DEPTH-1:0] dir_wait_r  [DIRQ_DEPTH];
  logic [DIRQ_DEPTH-1:0] dir_used_r;
  logic [        DW-1:0] dir_head_r;
  logic [        DW-1:0] dir_tail_r;
  logic [          DW:0] dir_count_r;

  rel_t                  rel_data_r  [RELQ_DEPTH];
  logic [DIRQ_DEPTH-1:0] rel_wait_r  [RELQ_DEPTH];
  logic [RELQ_DEPTH-1:0] rel_used_r;
  logic [RELQ_DEPTH-1:0] rel_mark_r;
  logic [        RW-1:0] rel_head_r;
  logic [        RW-1:0] rel_tail_r;
  logic [          RW:0] rel_count_r;

  logic                  dir_pop;
  logic                  rel_pop;

  function automatic logic [DW-1:0] dir_next(input logic [DW-1:0] index);
    return (index == DW'(DIRQ_DEPTH - 1)) ? '0 : index + 1'b1;
  endfunction

  function automatic logic [RW-1:0] rel_next(input logic [RW-1:0] index);
    return (index == RW'(RELQ_DEPTH - 1)) ? '0 : index + 1'b1;
  endfunction

  // ==========================================================================
  // Session order between the queues
  // ==========================================================================

  // Release head, selected over the three entries so that no index passes
  // the end of the queue
  rel_t                  rel_head_data;
  logic [DIRQ_DEPTH-1:0] rel_head_wait;
  logic                  rel_head_used;
  logic                  rel_head_mark;

  always_comb begin
    rel_head_data = rel_data_r[0];
    rel_head_wait = rel_wait_r[0];
    rel_head_used = rel_used_r[0];
    rel_head_mark = rel_mark_r[0];
    for (int index = 1; index < RELQ_DEPTH; index++) begin
      if (rel_head_r == RW'(index)) begin
        rel_head_data = rel_data_r[index];
        rel_head_wait = rel_wait_r[index];
        rel_head_used = rel_used_r[index];
        rel_head_mark = rel_mark_r[index];
      end
    end
  end

  // A head waits for older entries of its own session in the other queue,
  // so that the output unit sees each session's entries in decision order.
  // Each entry records at its push the entries of its session already in the
  // other queue, and a bit clears when that entry is taken. Direct entries of
  // other sessions pass a waiting release without limit, so an age count of
  // any fixed width would wrap.
  logic dir_blocked;
  logic rel_blocked;

  assign dir_blocked = dir_wait_r[dir_head_r] != '0;
  assign rel_blocked = rel_head_wait != '0;

  assign o_dir_valid = dir_used_r[dir_head_r] && !dir_blocked;
  assign o_dir       = dir_data_r[dir_head_r];
  assign o_rel_valid = rel_head_used && !rel_blocked;
  assign o_rel       = rel_head_data;
  assign dir_pop     = o_dir_valid && i_dir_ready;
  assign rel_pop     = o_rel_valid && i_rel_ready;

  // The decide stage writes one cycle before its push lands here
  assign o_dir_room  = (dir_count_r + (DW + 1)'(i_dir_push)) < (DW + 1)'(DIRQ_DEPTH);
  assign o_rel_room  = (rel_count_r + (RW + 1)'(i_rel_push)) < (RW + 1)'(RELQ_DEPTH);

  // ==========================================================================
  // Pointers and storage
  // ==========================================================================

  logic [  RW:0] rel_count_nxt;
  logic          mark;
  logic [RW-1:0] mark_index;
  logic          done_now;

  assign rel_count_nxt = rel_count_r + (RW + 1)'(i_rel_push) - (RW + 1)'(rel_pop);

  // A command is done when its last release has been taken. The youngest
  // release queued when it ends is marked, and with none it is done at once.
  assign mark = i_cmd_done && rel_count_nxt != '0;
  assign mark_index    = i_rel_push ? rel_tail_r
                       : ((rel_tail_r == '0) ? RW'(RELQ_DEPTH - 1) : rel_tail_r - 1'b1);
  assign done_now = i_cmd_done && rel_count_nxt == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dir_used_r  <= '0;
      dir_head_r  <= '0;
      dir_tail_r  <= '0;
      dir_count_r <= '0;
      rel_used_r  <= '0;
      rel_mark_r  <= '0;
      rel_head_r  <= '0;
      rel_tail_r  <= '0;
      rel_count_r <= '0;
      o_cmd_done  <= 1'b0;
    end else begin
      o_cmd_done <= done_now || (rel_pop && rel_head_mark);

      if (dir_pop) begin
        dir_used_r[dir_head_r] <= 1'b0;
        dir_head_r             <= dir_next(dir_head_r);
      end
      if (i_dir_push) begin
        dir_used_r[dir_tail_r] <= 1'b1;
        dir_tail_r             <= dir_next(dir_tail_r);
      end
      dir_count_r <= dir_count_r + (DW + 1)'(i_dir_push) - (DW + 1)'(dir_pop);

      if (rel_pop) begin
        rel_used_r[rel_head_r] <= 1'b0;
        rel_mark_r[rel_head_r] <= 1'b0;
        rel_head_r             <= rel_next(rel_head_r);
      end
      if (i_rel_push) begin
        rel_used_r[rel_tail_r] <= 1'b1;
        rel_mark_r[rel_tail_r] <= 1'b0;
        rel_tail_r             <= rel_next(rel_tail_r);
      end
      if (mark) begin
        rel_mark_r[mark_index] <= 1'b1;
      end
      rel_count_r <= rel_count_nxt;
    end
  end

  // Waits of new entries. A direct entry pushed with a release of its
  // session is the older of the two.
  logic [RELQ_DEPTH-1:0] dir_wait_new;
  logic [DIRQ_DEPTH-1:0] rel_wait_new;

  always_comb begin
    for (int index = 0; index < RELQ_DEPTH; index++) begin
      dir_wait_new[index] = rel_used_r[index] && rel_data_r[index].sess == i_dir.sess
                          && !(rel_pop && rel_head_r == RW'(index));
    end
    for (int index = 0; index < DIRQ_DEPTH; index++) begin
      rel_wait_new[index] = (dir_used_r[index] && dir_data_r[index].sess == i_rel.sess
                             && !(dir_pop && dir_head_r == DW'(index)))
                          || (i_dir_push && dir_tail_r == DW'(index) && i_dir.sess == i_rel.sess);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int index = 0; index < DIRQ_DEPTH; index++) begin
        dir_wait_r[index] <= '0;
      end
      for (int index = 0; index < RELQ_DEPTH; index++) begin
        rel_wait_r[index] <= '0;
      end
    end else begin
      for (int index = 0; index < DIRQ_DEPTH; index++) begin
        if (rel_pop) begin
          dir_wait_r[index][rel_head_r] <= 1'b0;
        end
      end
      for (int index = 0; index < RELQ_DEPTH; index++) begin
        if (dir_pop) begin
          rel_wait_r[index][dir_head_r] <= 1'b0;
        end
      end
      if (i_dir_push) begin
        dir_wait_r[dir_tail_r] <= dir_wait_new;
      end
      if (i_rel_push) begin
        rel_wait_r[rel_tail_r] <= rel_wait_new;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_dir_push) begin
      dir_data_r[dir_tail_r] <= i_dir;
    end
    if (i_rel_push) begin
      rel_data_r[rel_tail_r] <= i_rel;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_dir_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dir_valid && !i_dir_ready |=> o_dir_valid && $stable(
      o_dir
  ))
  else $error("aud_rx_reo_queue: direct entry changed before it was taken");

  a_rel_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rel_valid && !i_rel_ready |=> o_rel_valid && $stable(
      o_rel
  ))
  else $error("aud_rx_reo_queue: release entry changed before it was taken");

  a_dir_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_dir_push || dir_count_r < (DW + 1)'(DIRQ_DEPTH) || dir_pop)
  else $error("aud_rx_reo_queue: direct queue overflow");

  a_rel_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_rel_push || rel_count_r < (RW + 1)'(RELQ_DEPTH) || rel_pop)
  else $error("aud_rx_reo_queue: release queue overflow");

  a_one_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(dir_blocked && rel_blocked && dir_used_r[dir_head_r] && rel_head_used))
  else $error("aud_rx_reo_queue: both heads wait for each other");

  a_rel_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rel_valid |-> o_rel.mask != '0)
  else $error("aud_rx_reo_queue: release entry without a position");
`endif

endmodule
