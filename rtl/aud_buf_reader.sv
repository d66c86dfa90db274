// ============================================================================
// aud_buf_reader.sv  Block chain reader with head-block cache
// ============================================================================

module aud_buf_reader
  import aud_pkg::*;
  import aud_buf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Two runs of slots, each followed along the chain
    input  logic                i_start,
    input  xptr_t               i_first,
    input  logic  [COUNT_W-1:0] i_first_count,
    input  logic  [COUNT_W-1:0] i_split,
    input  xptr_t               i_second,
    input  logic  [COUNT_W-1:0] i_second_count,
    input  logic                i_stop,
    output logic                o_idle,

    // Block reads
    output logic                        o_req,
    output logic  [        BLOCK_W-1:0] o_req_block,
    input  logic                        i_gnt,
    input  logic                        i_ret_valid,
    input  slot_t [SLOTS_PER_BLOCK-1:0] i_ret_slots,
    input  logic  [        BLOCK_W-1:0] i_ret_link,

    // Beats in chain order
    output logic        o_valid,
    input  logic        i_ready,
    output slot_t       o_slot,
    output ptr_t        o_ptr,
    output logic  [1:0] o_part,   // before split, after, second run
    output logic        o_last,

    // Every block read, with its link
    output logic               o_blk_valid,
    output logic [BLOCK_W-1:0] o_blk_block,
    output logic [BLOCK_W-1:0] o_blk_link,
    output logic               o_blk_again
);

  localparam int DEPTH = 3;
  localparam int PW = 2;
  localparam int CW = 2;

  // ==========================================================================
  // Fetch
  // ==========================================================================

  logic                active_r;
  logic                in_second_r;
  logic  [BLOCK_W-1:0] block_r;
  logic  [XSLOT_W-1:0] slot_r;
  logic  [COUNT_W-1:0] left_r;
  xptr_t               second_r;
  logic  [COUNT_W-1:0] second_count_r;
  logic                inflight_r;
  logic                drop_r;
  logic  [     CW-1:0] count_r;

  logic  [   SLOT_W:0] take_r;
  logic                more_r;
  logic  [COUNT_W-1:0] left_after_r;
  logic                second_left_r;

  logic                ret;
  logic                push;
  logic                again;
  logic                active_nxt;
  logic                in_second_nxt;
  logic  [BLOCK_W-1:0] block_nxt;
  logic  [XSLOT_W-1:0] slot_nxt;
  logic  [COUNT_W-1:0] left_nxt;
  logic                issue;

  assign ret  = i_ret_valid && !drop_r;
  assign push = ret && take_r != '0;

  // Next position after a return: the link, the second run, or the end
  always_comb begin
    active_nxt    = active_r;
    in_second_nxt = in_second_r;
    block_nxt     = block_r;
    slot_nxt      = slot_r;
    left_nxt      = left_r;
    again         = 1'b0;
    if (ret) begin
      left_nxt = left_after_r;
      if (more_r) begin
        block_nxt = i_ret_link;
        slot_nxt  = '0;
      end else if (!in_second_r && second_left_r) begin
        in_second_nxt = 1'b1;
        block_nxt     = second_r.block;
        slot_nxt      = second_r.slot;
        left_nxt      = second_count_r;
        again         = (second_r.block == block_r);
      end else begin
        active_nxt = 1'b0;
      end
    end
  end

  assign issue       = active_nxt && (!inflight_r || i_ret_valid) && !i_stop
                    && (CW'(count_r) + CW'(push) < CW'(DEPTH));
  assign o_req = issue;
  assign o_req_block = block_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r    <= 1'b0;
      inflight_r  <= 1'b0;
      drop_r      <= 1'b0;
      in_second_r <= 1'b0;
    end else begin
      if (i_ret_valid) begin
        inflight_r <= 1'b0;
        drop_r     <= 1'b0;
      end
      if (issue && i_gnt) begin
        inflight_r <= 1'b1;
      end
      if (i_stop) begin
        active_r <= 1'b0;
        drop_r   <= inflight_r && !i_ret_valid;
      end else if (i_start) begin
        active_r    <= (i_first_count != '0) || (i_second_count != '0);
        in_second_r <= (i_first_count == '0);
      end else begin
        active_r    <= active_nxt;
        in_second_r <= in_second_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      second_r       <= i_second;
      second_count_r <= i_second_count;
      second_left_r  <= (i_second_count != '0);
      if (i_first_count != '0) begin
        block_r <= i_first.block;
        slot_r  <= i_first.slot;
        left_r  <= i_first_count;
      end else begin
        block_r <= i_second.block;
        slot_r  <= i_second.slot;
        left_r  <= i_second_count;
      end
    end else begin
      block_r <= block_nxt;
      slot_r  <= slot_nxt;
      left_r  <= left_nxt;
    end
  end

  // Slots taken from the next block read and what is left after it. They
  // are computed as the position is loaded, to keep the count arithmetic off
  // the path from a return to the next request.
  logic [XSLOT_W-1:0] load_slot;
  logic [COUNT_W-1:0] load_left;
  logic [XSLOT_W-1:0] load_room;
  logic [  COUNT_W:0] load_diff;
  logic               load_more;

  always_comb begin
    if (i_start) begin
      load_slot = (i_first_count != '0) ? i_first.slot : i_second.slot;
      load_left = (i_first_count != '0) ? i_first_count : i_second_count;
    end else begin
      load_slot = slot_nxt;
      load_left = left_nxt;
    end
    load_room = PAST_BLOCK - load_slot;
    load_diff = {1'b0, load_left} - (COUNT_W + 1)'(load_room);
    load_more = !load_diff[COUNT_W] && (load_diff != '0);
  end

  always_ff @(posedge i_clk) begin
    if (i_start || ret) begin
      take_r       <= load_more ? load_room : load_left[SLOT_W:0];
      more_r       <= load_more;
      left_after_r <= load_more ? load_diff[COUNT_W-1:0] : '0;
    end
  end

  assign o_blk_valid = ret;
  assign o_blk_block = block_r;
  assign o_blk_link  = i_ret_link;
  assign o_blk_again = again;
  assign o_idle      = !active_r && !inflight_r;

  // ==========================================================================
  // Block cache
  // ==========================================================================

  rd_entry_t               entry_r       [DEPTH];
  logic      [     PW-1:0] head_r;
  logic      [     PW-1:0] tail_r;
  logic      [ SLOT_W-1:0] index_r;
  logic      [COUNT_W-1:0] emitted_r;
  logic      [COUNT_W-1:0] split_r;
  logic      [COUNT_W-1:0] first_count_r;
  logic      [COUNT_W-1:0] total_r;
  rd_entry_t               head;
  logic      [ SLOT_W-1:0] position;
  logic                    beat;
  logic                    pop;

  always_comb begin
    head = entry_r[0];
    for (int entry = 1; entry < DEPTH; entry++) begin
      if (head_r == PW'(entry)) begin
        head = entry_r[entry];
      end
    end
  end

  assign position = head.first + index_r;
  assign beat     = o_valid && i_ready;
  assign pop      = beat && ({1'b0, index_r} == head.count - 1'b1);

  always_ff @(posedge i_clk) begin
    if (push) begin
      entry_r[tail_r].slots <= i_ret_slots;
      entry_r[tail_r].block <= block_r;
      entry_r[tail_r].first <= slot_r[SLOT_W-1:0];
      entry_r[tail_r].count <= take_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop || i_start) begin
      head_r    <= '0;
      tail_r    <= '0;
      count_r   <= '0;
      index_r   <= '0;
      emitted_r <= '0;
    end else begin
      if (push) begin
        tail_r <= (tail_r == PW'(DEPTH - 1)) ? '0 : tail_r + 1'b1;
      end
      if (pop) begin
        head_r <= (head_r == PW'(DEPTH - 1)) ? '0 : head_r + 1'b1;
      end
      count_r <= count_r + CW'(push) - CW'(pop);
      if (pop) begin
        index_r <= '0;
      end else if (beat) begin
        index_r <= index_r + 1'b1;
      end
      if (beat) begin
        emitted_r <= emitted_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      split_r       <= i_split;
      first_count_r <= i_first_count;
      total_r       <= i_first_count + i_second_count;
    end
  end

  assign o_valid = (count_r != '0);
  assign o_slot  = head.slots[position];
  assign o_ptr   = {head.block, position};
  assign o_last  = (emitted_r == total_r - 1'b1);

  always_comb begin
    if (emitted_r < split_r) begin
      o_part = 2'd0;
    end else if (emitted_r < first_count_r) begin
      o_part = 2'd1;
    end else begin
      o_part = 2'd2;
    end
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_cache_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> count_r < CW'(DEPTH) || pop);
  a_return_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ret_valid |-> inflight_r);
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_gnt |-> o_req && (!inflight_r || i_ret_valid));
  a_start_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !inflight_r);
  a_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat |-> emitted_r < total_r);
  a_beat_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready && !i_stop && !i_start |=> o_valid && $stable(
      o_slot
  ) && $stable(
      o_ptr
  ));
`endif

endmodule
