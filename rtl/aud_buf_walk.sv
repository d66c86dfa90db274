// ============================================================================
// aud_buf_walk.sv  Completion walk, compaction and block release
// ============================================================================

module aud_buf_walk
  import aud_pkg::*;
  import aud_buf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Walk request, beats and decisions
    input  logic       i_walk_valid,
    output logic       o_walk_ready,
    input  walk_req_t  i_walk,
    output logic       o_wbeat_valid,
    input  logic       i_wbeat_ready,
    output walk_beat_t o_wbeat,
    input  logic       i_dec_valid,
    output logic       o_dec_ready,
    input  walk_dec_t  i_dec,
    output logic       o_walk_done,

    // Queue state pipeline
    output logic      o_wstart_valid,
    input  logic      i_wstart_ready,
    output walk_req_t o_wstart,
    input  logic      i_wstart_rsp_valid,
    input  snap_t     i_rsp_state,
    output logic      o_wend_valid,
    input  logic      i_wend_ready,
    output queue_t    o_wend_queue,
    output wend_t     o_wend,
    input  logic      i_wend_rsp_valid,
    input  wend_rsp_t i_wend_rsp,

    // Block reads
    output logic                        o_req,
    output logic  [        BLOCK_W-1:0] o_req_block,
    input  logic                        i_gnt,
    input  logic                        i_ret_valid,
    input  slot_t [SLOTS_PER_BLOCK-1:0] i_ret_slots,
    input  logic  [        BLOCK_W-1:0] i_ret_link,

    // Compaction writes and relink
    output logic                o_slot_valid,
    input  logic                i_slot_ready,
    output ptr_t                o_slot_ptr,
    output slot_t               o_slot_data,
    output logic                o_link_valid,
    input  logic                i_link_ready,
    output logic  [BLOCK_W-1:0] o_link_block,
    output logic  [BLOCK_W-1:0] o_link_next,

    // Released blocks
    output logic               o_free_valid,
    output logic [BLOCK_W-1:0] o_free_block
);

  typedef enum logic [2:0] {
    W_IDLE,
    W_START,
    W_WAIT,
    W_RUN,
    W_END,
    W_END_WAIT,
    W_LINK,
    W_FREE
  } state_e;

  state_e                  state_r;
  walk_req_t               walk_r;
  logic                    flush;
  logic      [COUNT_W-1:0] total_r;
  logic      [COUNT_W-1:0] streamed_r;
  logic      [COUNT_W-1:0] decided_r;
  logic      [COUNT_W-1:0] kept_r;
  logic      [ LIST_W-1:0] free_to_r;
  logic      [BLOCK_W-1:0] link_from_r;
  logic      [BLOCK_W-1:0] link_to_r;
  logic                    done_r;

  assign flush = (walk_r.mode == WALK_FLUSH);

  // ==========================================================================
  // Reader
  // ==========================================================================

  logic                start;
  xptr_t               first;
  logic  [COUNT_W-1:0] first_count;
  logic  [COUNT_W-1:0] split;
  xptr_t               second;
  logic  [COUNT_W-1:0] second_count;
  logic                reader_idle;
  logic                beat_valid;
  slot_t               beat_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  // The walk streams slot words only, so the slot pointer is left unused
  ptr_t                beat_ptr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [        1:0] beat_part;
  logic                beat_last;
  logic                blk_valid;
  logic  [BLOCK_W-1:0] blk_block;
  logic  [BLOCK_W-1:0] blk_link;
  logic                blk_again;

  assign start       = (state_r == W_WAIT) && i_wstart_rsp_valid;
  assign first.block = i_rsp_state.head;
  assign first.slot  = '0;

  // Complete: outstanding retries, unsent retries, outstanding new frames.
  // Flush: unsent retries, unsent new frames.
  always_comb begin
    if (flush) begin
      first_count  = i_rsp_state.retries;
      split        = '0;
      second       = i_rsp_state.send;
      second_count = i_rsp_state.fresh;
    end else begin
      first_count  = i_rsp_state.out_retries + i_rsp_state.retries;
      split        = i_rsp_state.out_retries;
      second       = i_rsp_state.out_start;
      second_count = i_rsp_state.out_fresh;
    end
  end

  aud_buf_reader u_reader (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (start),
      .i_first       (first),
      .i_first_count (first_count),
      .i_split       (split),
      .i_second      (second),
      .i_second_count(second_count),
      .i_stop        (1'b0),
      .o_idle        (reader_idle),
      .o_req         (o_req),
      .o_req_block   (o_req_block),
      .i_gnt         (i_gnt),
      .i_ret_valid   (i_ret_valid),
      .i_ret_slots   (i_ret_slots),
      .i_ret_link    (i_ret_link),
      .o_valid       (beat_valid),
      .i_ready       (i_wbeat_ready),
      .o_slot        (beat_slot),
      .o_ptr         (beat_ptr),
      .o_part        (beat_part),
      .o_last        (beat_last),
      .o_blk_valid   (blk_valid),
      .o_blk_block   (blk_block),
      .o_blk_link    (blk_link),
      .o_blk_again   (blk_again)
  );

  assign o_wbeat_valid = beat_valid;
  assign o_wbeat.slot  = beat_slot;
  assign o_wbeat.last  = beat_last;

  always_comb begin
    case (beat_part)
      2'd0:    o_wbeat.seg = SEG_OUT_RETRY;
      2'd1:    o_wbeat.seg = SEG_RETRY;
      default: o_wbeat.seg = flush ? SEG_NEW : SEG_OUT_NEW;
    endcase
  end

  // ==========================================================================
  // Block list
  // ==========================================================================

  // Blocks read by a complete walk, in chain order. Those past the final
  // cursor block are released at the end. A flush releases each block as
  // soon as it has been read for the last time.
  logic [ LIST_W-1:0] listed_r;
  logic [BLOCK_W-1:0] last_block_r;
  logic [BLOCK_W-1:0] last_link_r;
  logic               list_push;
  logic               list_rd;
  logic [ LIST_W-2:0] list_rd_index;
  logic [BLOCK_W-1:0] list_rd_data;

  assign list_push = blk_valid && !flush && (listed_r == '0 || blk_block != last_block_r);

  aud_ram_1r1w #(
      .DEPTH(LIST_DEPTH),
      .WIDTH(BLOCK_W)
  ) u_list (
      .i_clk    (i_clk),
      .i_rd_en  (list_rd),
      .i_rd_addr(list_rd_index),
      .o_rd_data(list_rd_data),
      .i_wr_en  (list_push),
      .i_wr_addr(listed_r[LIST_W-2:0]),
      .i_wr_data(blk_block)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      listed_r <= '0;
    end else if (list_push) begin
      listed_r <= listed_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (blk_valid) begin
      last_block_r <= blk_block;
      last_link_r  <= blk_link;
    end
  end

  // ==========================================================================
  // Cursor
  // ==========================================================================

  logic [BLOCK_W-1:0] cursor_block_r;
  logic [XSLOT_W-1:0] cursor_slot_r;
  logic [ LIST_W-1:0] cursor_index_r;
  logic               next_valid_r;
  logic [        1:0] next_pending_r;
  logic [BLOCK_W-1:0] next_block_r;
  logic               cursor_room;
  logic               write_keep;
  logic               dec_take;
  logic               prefetch;

  // Keep is qualified with valid to hold ready known while the decision
  // data is undefined.
  assign cursor_room = (cursor_slot_r != PAST_BLOCK) || next_valid_r;
  assign write_keep = i_dec_valid && !flush && i_dec.keep;
  assign o_dec_ready  = (state_r == W_RUN) && (decided_r < streamed_r)
                     && (!write_keep || (cursor_room && i_slot_ready));
  assign dec_take = i_dec_valid && o_dec_ready;
  assign o_slot_valid = (state_r == W_RUN) && (decided_r < streamed_r) && write_keep && cursor_room;
  assign o_slot_data = i_dec.slot;
  assign o_slot_ptr   = (cursor_slot_r != PAST_BLOCK)
                     ? {cursor_block_r, cursor_slot_r[SLOT_W-1:0]}
                     : {next_block_r, SLOT_W'(0)};

  // Next list entry, read ahead of the cursor crossing into it
  assign prefetch = (state_r == W_RUN) && !flush && !next_valid_r && (next_pending_r == '0)
                 && (cursor_index_r + 1'b1 < listed_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      next_valid_r   <= 1'b0;
      next_pending_r <= '0;
    end else begin
      next_pending_r <= {next_pending_r[0], prefetch};
      if (next_pending_r[1]) begin
        next_valid_r <= 1'b1;
      end
      if (dec_take && write_keep && cursor_slot_r == PAST_BLOCK) begin
        next_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (next_pending_r[1]) begin
      next_block_r <= list_rd_data;
    end
    if (start) begin
      cursor_block_r <= i_rsp_state.head;
    end else if (dec_take && write_keep && cursor_slot_r == PAST_BLOCK) begin
      cursor_block_r <= next_block_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      cursor_slot_r  <= '0;
      cursor_index_r <= '0;
      kept_r         <= '0;
    end else if (dec_take && write_keep) begin
      kept_r <= kept_r + 1'b1;
      if (cursor_slot_r == PAST_BLOCK) begin
        cursor_slot_r  <= XSLOT_W'(1);
        cursor_index_r <= cursor_index_r + 1'b1;
      end else begin
        cursor_slot_r <= cursor_slot_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Control
  // ==========================================================================

  logic [LIST_W-1:0] free_index_r;
  logic [       1:0] free_pending_r;
  logic              free_issue;
  logic              run_done;
  logic              free_none;
  logic              free_last;
  logic              walk_open;

  assign run_done   = (state_r == W_RUN) && (decided_r == total_r) && reader_idle;
  assign free_issue = (state_r == W_FREE) && (free_index_r < free_to_r);
  assign free_none  = (i_wend_rsp.free_from >= i_wend_rsp.free_to);

  // The next walk is taken with the last list read of a release. That read
  // and the one before it are still in the RAM's two-cycle pipeline, and the
  // next walk writes the list no sooner than its queue-state read returns.
  assign free_last  = (state_r == W_FREE) && (!free_issue || (free_index_r + 1'b1 == free_to_r));
  assign walk_open  = (state_r == W_IDLE) || free_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= W_IDLE;
      done_r         <= 1'b0;
      free_pending_r <= '0;
    end else begin
      done_r         <= 1'b0;
      free_pending_r <= {free_pending_r[0], free_issue};
      case (state_r)
        W_IDLE: begin
          if (i_walk_valid) begin
            state_r <= i_wstart_ready ? W_WAIT : W_START;
          end
        end
        W_START: if (i_wstart_ready) state_r <= W_WAIT;
        W_WAIT:  if (i_wstart_rsp_valid) state_r <= W_RUN;
        W_RUN: begin
          if (run_done) begin
            state_r <= i_wend_ready ? W_END_WAIT : W_END;
          end
        end
        W_END:   if (i_wend_ready) state_r <= W_END_WAIT;
        W_END_WAIT: begin
          if (i_wend_rsp_valid) begin
            if (i_wend_rsp.link) begin
              state_r <= W_LINK;
            end else begin
              state_r <= free_none ? W_IDLE : W_FREE;
              done_r  <= 1'b1;
            end
          end
        end
        W_LINK: begin
          if (i_link_ready) begin
            state_r <= (free_index_r < free_to_r) ? W_FREE : W_IDLE;
            done_r  <= 1'b1;
          end
        end
        W_FREE: begin
          if (free_last) begin
            if (!i_walk_valid) state_r <= W_IDLE;
            else state_r <= i_wstart_ready ? W_WAIT : W_START;
          end
        end
        default: state_r <= W_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_open && i_walk_valid) begin
      walk_r <= i_walk;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      total_r    <= '0;
      streamed_r <= '0;
      decided_r  <= '0;
    end else if (start) begin
      total_r    <= first_count + second_count;
      streamed_r <= '0;
      decided_r  <= '0;
    end else begin
      if (o_wbeat_valid && i_wbeat_ready) begin
        streamed_r <= streamed_r + 1'b1;
      end
      if (dec_take) begin
        decided_r <= decided_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wend_rsp_valid && state_r == W_END_WAIT) begin
      free_to_r    <= i_wend_rsp.free_to;
      link_from_r  <= i_wend_rsp.link_from;
      link_to_r    <= i_wend_rsp.link_to;
      free_index_r <= i_wend_rsp.free_from;
    end else if (free_issue) begin
      free_index_r <= free_index_r + 1'b1;
    end
  end

  // Head of the first kept slot, the retry head after the walk
  head_t first_kept_r;

  always_ff @(posedge i_clk) begin
    if (dec_take && write_keep && kept_r == '0) begin
      first_kept_r <= head_of(i_dec.slot.ts, i_dec.slot.cls);
    end
  end

  assign o_walk_ready = walk_open;
  assign o_walk_done = done_r;
  // Start and end are offered in the cycle they become known, to save a
  // cycle at each. Every count behind the end has settled by run_done.
  assign o_wstart_valid = (state_r == W_START) || (walk_open && i_walk_valid);
  assign o_wstart = walk_open ? i_walk : walk_r;

  assign o_wend_valid = (state_r == W_END) || run_done;
  assign o_wend_queue = walk_r.queue;
  assign o_wend.mode = walk_r.mode;
  assign o_wend.kept = kept_r;
  assign o_wend.cursor_block = cursor_block_r;
  assign o_wend.cursor_slot = cursor_slot_r;
  assign o_wend.cursor_index = cursor_index_r;
  assign o_wend.listed = listed_r;
  assign o_wend.last_block = last_block_r;
  assign o_wend.last_link = last_link_r;
  assign o_wend.first_kept = first_kept_r;

  assign o_link_valid = (state_r == W_LINK);
  assign o_link_block = link_from_r;
  assign o_link_next = link_to_r;

  // List reads serve the cursor while running and the release at the end
  assign list_rd = prefetch || free_issue;
  assign list_rd_index = free_issue ? free_index_r[LIST_W-2:0] : cursor_index_r[LIST_W-2:0] + 1'b1;

  assign o_free_valid = free_pending_r[1] || (blk_valid && flush && !blk_again);
  assign o_free_block = free_pending_r[1] ? list_rd_data : blk_block;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_walk_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk_valid && !o_walk_ready |=> i_walk_valid && $stable(
      i_walk
  ));
  a_wbeat_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wbeat_valid && !i_wbeat_ready |=> o_wbeat_valid && $stable(
      o_wbeat
  ));
  a_dec_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_valid && !o_dec_ready |=> i_dec_valid && $stable(
      i_dec
  ));
  a_list_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      list_push |-> listed_r < LIST_W'(LIST_DEPTH));
  a_list_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      list_push && listed_r == '0 |-> blk_block == cursor_block_r);
  a_free_ports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(free_pending_r[1] && blk_valid && flush));
  a_free_before_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      list_push |-> free_pending_r == '0);
  a_dec_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dec_valid |-> state_r == W_RUN);
  a_kept_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kept_r <= decided_r);
`endif

endmodule
