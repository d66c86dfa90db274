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
    output logic       o_walk_drained,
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

  typedef enum logic [1:0] {
    S_IDLE,
    S_START,
    S_WAIT,
    S_HELD
  } start_e;

  typedef enum logic [1:0] {
    W_IDLE,
    W_RUN,
    W_END
  } state_e;

  typedef enum logic [1:0] {
    B_IDLE,
    B_WAIT,
    B_LINK,
    B_FREE
  } back_e;

  start_e                  start_r;
  state_e                  state_r;
  back_e                   back_r;
  logic                    bank_r;
  logic                    back_bank_r;
  walk_req_t               walk_r;
  walk_req_t               read_walk_r;
  walk_req_t               run_walk_r;
  logic                    read_bank_r;
  logic                    ahead_r;
  logic                    frozen_r;
  logic                    run_enter;
  logic                    ahead_enter;
  logic                    read_free;
  logic                    read_flush;
  logic [             1:0] free_pending_r;
  logic                    flush;
  logic      [COUNT_W-1:0] total_r;
  logic      [COUNT_W-1:0] streamed_r;
  logic      [COUNT_W-1:0] decided_r;
  logic      [COUNT_W-1:0] kept_r;
  logic      [ LIST_W-1:0] free_to_r;
  logic      [BLOCK_W-1:0] link_from_r;
  logic      [BLOCK_W-1:0] link_to_r;
  logic                    done_r;

  assign flush      = (run_walk_r.mode == WALK_FLUSH);
  assign read_flush = (read_walk_r.mode == WALK_FLUSH);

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

  // The queue-state read of the next walk is taken while the walk before it
  // still runs, and its segments wait here until the reader is free. The
  // reader then streams the next walk while the decisions of the walk
  // before are still being written.
  logic [BLOCK_W-1:0] head_r;
  logic [COUNT_W-1:0] first_count_r;
  logic [COUNT_W-1:0] split_r;
  xptr_t              second_r;
  logic [COUNT_W-1:0] second_count_r;
  logic [BLOCK_W-1:0] read_head_r;
  logic [COUNT_W-1:0] read_total_r;
  logic               bank_clear;

  // The new walk takes the list bank that the back's walk used, so it
  // waits until that release has been read
  assign bank_clear  = ((back_r == B_IDLE) && (free_pending_r == '0)) || (back_bank_r == read_bank_r);
  assign start       = (start_r == S_HELD) && read_free && bank_clear;
  assign run_enter   = (start && (state_r == W_IDLE)) || ahead_enter;
  assign ahead_enter = (state_r == W_IDLE) && ahead_r;
  assign first.block = head_r;
  assign first.slot  = '0;
  assign first_count = first_count_r;
  assign split       = split_r;
  assign second      = second_r;
  assign second_count = second_count_r;

  // Complete: outstanding retries, unsent retries, outstanding new frames.
  // Flush: unsent retries, unsent new frames.
  always_ff @(posedge i_clk) begin
    if ((start_r == S_WAIT) && i_wstart_rsp_valid) begin
      head_r <= i_rsp_state.head;
      if (walk_r.mode == WALK_FLUSH) begin
        first_count_r  <= i_rsp_state.retries;
        split_r        <= '0;
        second_r       <= i_rsp_state.send;
        second_count_r <= i_rsp_state.fresh;
      end else begin
        first_count_r  <= i_rsp_state.out_retries + i_rsp_state.retries;
        split_r        <= i_rsp_state.out_retries;
        second_r       <= i_rsp_state.out_start;
        second_count_r <= i_rsp_state.out_fresh;
      end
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
      default: o_wbeat.seg = read_flush ? SEG_NEW : SEG_OUT_NEW;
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
  logic [ LIST_W-1:0] run_listed_r;
  logic [BLOCK_W-1:0] run_last_block_r;
  logic [BLOCK_W-1:0] run_last_link_r;
  logic [ LIST_W-1:0] run_listed;
  logic [BLOCK_W-1:0] run_last_block;
  logic [BLOCK_W-1:0] run_last_link;
  logic               list_push;
  logic               list_rd;
  logic [ LIST_W-1:0] list_rd_index;
  logic [BLOCK_W-1:0] list_rd_data;

  assign list_push = blk_valid && !read_flush && (listed_r == '0 || blk_block != last_block_r);

  // The run stage reads the list as the reader left it, or a copy once the
  // reader has moved on to the next walk
  assign run_listed     = frozen_r ? run_listed_r : listed_r;
  assign run_last_block = frozen_r ? run_last_block_r : last_block_r;
  assign run_last_link  = frozen_r ? run_last_link_r : last_link_r;

  always_ff @(posedge i_clk) begin
    if (start) begin
      run_listed_r     <= listed_r;
      run_last_block_r <= last_block_r;
      run_last_link_r  <= last_link_r;
    end
  end

  // Two banks, one for the walk being read and one for the walk whose
  // blocks are being released
  aud_ram_1r1w #(
      .DEPTH(2 * LIST_DEPTH),
      .WIDTH(BLOCK_W)
  ) u_list (
      .i_clk    (i_clk),
      .i_rd_en  (list_rd),
      .i_rd_addr(list_rd_index),
      .o_rd_data(list_rd_data),
      .i_wr_en  (list_push),
      .i_wr_addr({read_bank_r, listed_r[LIST_W-2:0]}),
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
  logic               free_issue;
  logic [COUNT_W-1:0] run_streamed;

  // Keep is qualified with valid to hold ready known while the decision
  // data is undefined.
  assign cursor_room = (cursor_slot_r != PAST_BLOCK) || next_valid_r;
  assign write_keep = i_dec_valid && !flush && i_dec.keep;
  assign run_streamed = frozen_r ? total_r : streamed_r;
  assign o_dec_ready  = (state_r == W_RUN) && (decided_r < run_streamed)
                     && (!write_keep || (cursor_room && i_slot_ready));
  assign dec_take = i_dec_valid && o_dec_ready;
  assign o_slot_valid = (state_r == W_RUN) && (decided_r < run_streamed) && write_keep && cursor_room;
  assign o_slot_data = i_dec.slot;
  assign o_slot_ptr   = (cursor_slot_r != PAST_BLOCK)
                     ? {cursor_block_r, cursor_slot_r[SLOT_W-1:0]}
                     : {next_block_r, SLOT_W'(0)};

  // Next list entry, read ahead of the cursor crossing into it. The release
  // of the walk before takes the read port first.
  assign prefetch = (state_r == W_RUN) && !flush && !next_valid_r && (next_pending_r == '0)
                 && (cursor_index_r + 1'b1 < run_listed) && !free_issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || run_enter) begin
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
    if (ahead_enter) begin
      cursor_block_r <= read_head_r;
    end else if (run_enter) begin
      cursor_block_r <= head_r;
    end else if (dec_take && write_keep && cursor_slot_r == PAST_BLOCK) begin
      cursor_block_r <= next_block_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || run_enter) begin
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

  // A walk passes four stages. The start stage reads the queue state, the
  // reader streams the slots, the run stage writes the kept ones, and the
  // back waits for the queue-state update, relinks and releases blocks. The
  // reader and the run stage hold the same walk, except that the reader can
  // run one walk ahead once it has streamed every slot of the run stage's.
  logic [LIST_W-1:0] free_index_r;
  logic              run_done;
  logic              free_none;
  logic              free_last;
  logic              walk_open;
  logic              back_room;
  logic              handoff;
  logic              drained_r;

  assign run_done   = (state_r == W_RUN) && (decided_r == total_r) && (frozen_r || reader_idle);
  assign read_free  = reader_idle && (streamed_r == read_total_r) && !ahead_r;
  assign free_issue = (back_r == B_FREE) && (free_index_r < free_to_r);
  assign free_none  = (i_wend_rsp.free_from >= i_wend_rsp.free_to);
  assign free_last  = (back_r == B_FREE) && (!free_issue || (free_index_r + 1'b1 == free_to_r));
  assign back_room  = (back_r == B_IDLE);
  assign handoff    = o_wend_valid && i_wend_ready;

  // A flush releases its blocks while it is read, on the port the back
  // uses, so it is taken only once the reader, the run stage and the back
  // are idle.
  assign walk_open  = (start_r == S_IDLE)
                   && ((i_walk.mode != WALK_FLUSH)
                       || ((state_r == W_IDLE) && !ahead_r && back_room && (free_pending_r == '0)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r <= S_IDLE;
    end else begin
      case (start_r)
        S_IDLE: begin
          if (walk_open && i_walk_valid) begin
            start_r <= i_wstart_ready ? S_WAIT : S_START;
          end
        end
        S_START: if (i_wstart_ready) start_r <= S_WAIT;
        S_WAIT:  if (i_wstart_rsp_valid) start_r <= S_HELD;
        S_HELD:  if (start) start_r <= S_IDLE;
        default: start_r <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= W_IDLE;
    end else begin
      case (state_r)
        W_IDLE:  if (run_enter) state_r <= W_RUN;
        W_RUN: begin
          if (run_done) begin
            state_r <= handoff ? W_IDLE : W_END;
          end
        end
        W_END:   if (handoff) state_r <= W_IDLE;
        default: state_r <= W_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_r  <= 1'b0;
      frozen_r <= 1'b0;
    end else begin
      if (start && (state_r != W_IDLE)) begin
        ahead_r  <= 1'b1;
        frozen_r <= 1'b1;
      end else if (run_enter) begin
        ahead_r  <= 1'b0;
        frozen_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      back_r         <= B_IDLE;
      read_bank_r    <= 1'b0;
      bank_r         <= 1'b0;
      back_bank_r    <= 1'b0;
      done_r         <= 1'b0;
      drained_r      <= 1'b0;
      free_pending_r <= '0;
    end else begin
      done_r         <= 1'b0;
      drained_r      <= handoff;
      free_pending_r <= {free_pending_r[0], free_issue};
      if (start) begin
        read_bank_r <= !read_bank_r;
      end
      if (ahead_enter) begin
        bank_r <= read_bank_r;
      end else if (run_enter) begin
        bank_r <= !read_bank_r;
      end
      if (handoff) begin
        back_bank_r <= bank_r;
      end
      case (back_r)
        B_IDLE: if (handoff) back_r <= B_WAIT;
        B_WAIT: begin
          if (i_wend_rsp_valid) begin
            if (i_wend_rsp.link) begin
              back_r <= B_LINK;
            end else begin
              back_r <= free_none ? B_IDLE : B_FREE;
              done_r <= 1'b1;
            end
          end
        end
        B_LINK: begin
          if (i_link_ready) begin
            back_r <= (free_index_r < free_to_r) ? B_FREE : B_IDLE;
            done_r <= 1'b1;
          end
        end
        B_FREE:  if (free_last) back_r <= B_IDLE;
        default: back_r <= B_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_open && i_walk_valid) begin
      walk_r <= i_walk;
    end
    if (start) begin
      read_walk_r <= walk_r;
      read_head_r <= head_r;
    end
    if (ahead_enter) begin
      run_walk_r <= read_walk_r;
    end else if (run_enter) begin
      run_walk_r <= walk_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_total_r <= '0;
      streamed_r   <= '0;
    end else if (start) begin
      read_total_r <= first_count + second_count;
      streamed_r   <= '0;
    end else if (o_wbeat_valid && i_wbeat_ready) begin
      streamed_r <= streamed_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      total_r   <= '0;
      decided_r <= '0;
    end else if (ahead_enter) begin
      total_r   <= read_total_r;
      decided_r <= '0;
    end else if (run_enter) begin
      total_r   <= first_count + second_count;
      decided_r <= '0;
    end else if (dec_take) begin
      decided_r <= decided_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wend_rsp_valid && back_r == B_WAIT) begin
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

  assign o_walk_ready   = walk_open;
  assign o_walk_drained = drained_r;
  assign o_walk_done    = done_r;
  // Start and end are offered in the cycle they become known, to save a
  // cycle at each. Every count behind the end has settled by run_done.
  assign o_wstart_valid = (start_r == S_START) || (walk_open && i_walk_valid);
  assign o_wstart = walk_open ? i_walk : walk_r;

  assign o_wend_valid = ((state_r == W_END) || run_done) && back_room;
  assign o_wend_queue = run_walk_r.queue;
  assign o_wend.mode = run_walk_r.mode;
  assign o_wend.kept = kept_r;
  assign o_wend.cursor_block = cursor_block_r;
  assign o_wend.cursor_slot = cursor_slot_r;
  assign o_wend.cursor_index = cursor_index_r;
  assign o_wend.listed = run_listed;
  assign o_wend.last_block = run_last_block;
  assign o_wend.last_link = run_last_link;
  assign o_wend.first_kept = first_kept_r;

  assign o_link_valid = (back_r == B_LINK);
  assign o_link_block = link_from_r;
  assign o_link_next = link_to_r;

  // List reads serve the front's cursor and the back's release
  assign list_rd = prefetch || free_issue;
  assign list_rd_index = free_issue ? {back_bank_r, free_index_r[LIST_W-2:0]}
                                    : {bank_r, cursor_index_r[LIST_W-2:0] + 1'b1};

  assign o_free_valid = free_pending_r[1] || (blk_valid && read_flush && !blk_again);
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
      list_push && listed_r == '0 |-> blk_block == read_head_r);
  a_free_ports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(free_pending_r[1] && blk_valid && read_flush));
  // No list write meets a release read of the same bank in the RAM pipeline
  logic [1:0] free_bank_r;

  always_ff @(posedge i_clk) begin
    free_bank_r <= {free_bank_r[0], back_bank_r};
  end

  a_banks_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (back_r != B_IDLE) && (state_r != W_IDLE) |-> bank_r != back_bank_r);
  a_list_write_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      list_push |-> (!free_issue || back_bank_r != read_bank_r)
                    && (!free_pending_r[0] || free_bank_r[0] != read_bank_r)
                    && (!free_pending_r[1] || free_bank_r[1] != read_bank_r));
  a_prefetch_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      list_push && frozen_r |-> read_bank_r != bank_r);
  a_flush_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != W_IDLE && flush |-> back_r == B_IDLE);

  // A queue is walked again only once its previous walk is done
  queue_t back_queue_r;

  always_ff @(posedge i_clk) begin
    if (handoff) begin
      back_queue_r <= run_walk_r.queue;
    end
  end

  a_walk_queues_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start && (back_r == B_WAIT || back_r == B_LINK) |-> walk_r.queue != back_queue_r);
  a_run_queues_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start && (state_r != W_IDLE) |-> walk_r.queue != run_walk_r.queue);
  a_dec_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_valid |-> (state_r != W_IDLE) || ahead_r);
  a_kept_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kept_r <= decided_r);
`endif

endmodule
