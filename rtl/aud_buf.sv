// ============================================================================
// aud_buf.sv  Descriptor buffer
// ============================================================================

module aud_buf
  import aud_pkg::*;
  import aud_buf_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // Enqueue
    input  logic                i_enq_valid,
    output logic                o_enq_ready,
    input  enq_t                i_enq,
    output logic [BLOCKN_W-1:0] o_free_blocks,

    // Readers, lanes then the aging sweep
    input  logic     [N_CTX-1:0] i_open_valid,
    output logic     [N_CTX-1:0] o_open_ready,
    input  queue_t   [N_CTX-1:0] i_open_queue,
    output logic     [N_CTX-1:0] o_info_valid,
    output rd_info_t [N_CTX-1:0] o_info,
    output logic     [N_CTX-1:0] o_rd_valid,
    input  logic     [N_CTX-1:0] i_rd_ready,
    output rd_beat_t [N_CTX-1:0] o_rd_beat,
    input  logic     [N_CTX-1:0] i_commit_valid,
    output logic     [N_CTX-1:0] o_commit_ready,
    input  commit_t  [N_CTX-1:0] i_commit,

    // Expired marks
    input  logic  i_mark_valid,
    output logic  o_mark_ready,
    input  ptr_t  i_mark_ptr,
    input  slot_t i_mark_slot,

    // Completion walk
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

    // Peek by the aging sweep
    input  logic   i_peek_valid,
    output logic   o_peek_ready,
    input  queue_t i_peek_queue,
    output logic   o_peek_valid,
    output peek_t  o_peek,

    // Backlog and head changes
    output logic  o_qevt_valid,
    output qevt_t o_qevt
);

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  // Allocation and release
  logic                                          alloc_valid;
  logic      [ BLOCK_W-1:0]                      alloc_block;
  logic                                          alloc;
  logic                                          free_valid;
  logic      [ BLOCK_W-1:0]                      free_block;

  // Enqueue writes
  logic                                          enq_slot_valid;
  ptr_t                                          enq_slot_ptr;
  slot_t                                         enq_slot_data;
  logic                                          enq_link_valid;
  logic      [ BLOCK_W-1:0]                      enq_link_block;
  logic      [ BLOCK_W-1:0]                      enq_link_next;

  // Queue state responses
  logic                                          open_rsp_valid;
  logic      [   CTX_W-1:0]                      open_rsp_ctx;
  logic                                          wstart_rsp_valid;
  snap_t                                         rsp_state;
  logic                                          wend_rsp_valid;
  wend_rsp_t                                     wend_rsp;

  // Walk to queue state
  logic                                          wstart_valid;
  logic                                          wstart_ready;
  walk_req_t                                     wstart;
  logic                                          wend_valid;
  logic                                          wend_ready;
  queue_t                                        wend_queue;
  wend_t                                         wend;

  // Walk writes
  logic                                          walk_slot_valid;
  logic                                          walk_slot_ready;
  ptr_t                                          walk_slot_ptr;
  slot_t                                         walk_slot_data;
  logic                                          walk_link_valid;
  logic                                          walk_link_ready;
  logic      [ BLOCK_W-1:0]                      walk_link_block;
  logic      [ BLOCK_W-1:0]                      walk_link_next;

  // Commits held until the frame they leave in front is known
  logic      [   N_CTX-1:0]                      commit_known;
  logic      [   N_CTX-1:0]                      commit_valid;
  logic      [   N_CTX-1:0]                      commit_ready;
  head_t     [   N_CTX-1:0]                      commit_head;
  logic      [   N_CTX-1:0]                      commit_beyond;

  // Block reads
  logic      [N_READER-1:0]                      rd_req;
  logic      [N_READER-1:0][        BLOCK_W-1:0] rd_block;
  logic      [N_READER-1:0]                      rd_gnt;
  logic      [N_READER-1:0]                      ret_valid;
  slot_t     [N_READER-1:0][SLOTS_PER_BLOCK-1:0] ret_slots;
  logic      [N_READER-1:0][        BLOCK_W-1:0] ret_link;

  // ==========================================================================
  // Queue state
  // ==========================================================================

  aud_buf_qstate u_qstate (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_init_done       (o_init_done),
      .i_enq_valid       (i_enq_valid),
      .o_enq_ready       (o_enq_ready),
      .i_enq             (i_enq),
      .i_open_valid      (i_open_valid),
      .o_open_ready      (o_open_ready),
      .i_open_queue      (i_open_queue),
      .i_commit_valid    (commit_valid),
      .o_commit_ready    (commit_ready),
      .i_commit          (i_commit),
      .i_commit_head     (commit_head),
      .i_commit_beyond   (commit_beyond),
      .i_peek_valid      (i_peek_valid),
      .o_peek_ready      (o_peek_ready),
      .i_peek_queue      (i_peek_queue),
      .o_peek_valid      (o_peek_valid),
      .o_peek            (o_peek),
      .i_wstart_valid    (wstart_valid),
      .o_wstart_ready    (wstart_ready),
      .i_wstart          (wstart),
      .i_wend_valid      (wend_valid),
      .o_wend_ready      (wend_ready),
      .i_wend_queue      (wend_queue),
      .i_wend            (wend),
      .i_alloc_valid     (alloc_valid),
      .i_alloc_block     (alloc_block),
      .o_alloc           (alloc),
      .o_slot_wr_valid   (enq_slot_valid),
      .o_slot_wr_ptr     (enq_slot_ptr),
      .o_slot_wr_data    (enq_slot_data),
      .o_link_wr_valid   (enq_link_valid),
      .o_link_wr_block   (enq_link_block),
      .o_link_wr_next    (enq_link_next),
      .o_open_rsp_valid  (open_rsp_valid),
      .o_open_rsp_ctx    (open_rsp_ctx),
      .o_wstart_rsp_valid(wstart_rsp_valid),
      .o_rsp_state       (rsp_state),
      .o_wend_rsp_valid  (wend_rsp_valid),
      .o_wend_rsp        (wend_rsp),
      .o_qevt_valid      (o_qevt_valid),
      .o_qevt            (o_qevt)
  );

  assign commit_valid   = i_commit_valid & commit_known;
  assign o_commit_ready = commit_ready;

  // ==========================================================================
  // Free-block list
  // ==========================================================================

  aud_buf_free u_free (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_alloc_valid(alloc_valid),
      .o_alloc_block(alloc_block),
      .i_alloc      (alloc),
      .i_free_valid (free_valid),
      .i_free_block (free_block),
      .o_free_blocks(o_free_blocks)
  );

  // ==========================================================================
  // Readers
  // ==========================================================================

  for (genvar ctx = 0; ctx < N_CTX; ctx++) begin : g_reader

    logic start;
    logic stop;
    xptr_t first;
    logic [1:0] part;

    // A lane reader streams beats only, so its quiet and block outputs are
    // left open.
    /* verilator lint_off PINCONNECTEMPTY */

    // Retries from the front of the queue, then the unsent frames
    assign start = open_rsp_valid && open_rsp_ctx == CTX_W'(ctx);
    assign stop        = (i_open_valid[ctx] && o_open_ready[ctx])
                      || (i_commit_valid[ctx] && o_commit_ready[ctx]);
    assign first.block = rsp_state.head;
    assign first.slot = '0;

    aud_buf_reader u_reader (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_start       (start),
        .i_first       (first),
        .i_first_count (rsp_state.retries),
        .i_split       (rsp_state.retries),
        .i_second      (rsp_state.send),
        .i_second_count(rsp_state.fresh),
        .i_stop        (stop),
        .o_idle        (),
        .o_req         (rd_req[ctx]),
        .o_req_block   (rd_block[ctx]),
        .i_gnt         (rd_gnt[ctx]),
        .i_ret_valid   (ret_valid[ctx]),
        .i_ret_slots   (ret_slots[ctx]),
        .i_ret_link    (ret_link[ctx]),
        .o_valid       (o_rd_valid[ctx]),
        .i_ready       (i_rd_ready[ctx]),
        .o_slot        (o_rd_beat[ctx].slot),
        .o_ptr         (o_rd_beat[ctx].ptr),
        .o_part        (part),
        .o_last        (o_rd_beat[ctx].last),
        .o_blk_valid   (),
        .o_blk_block   (),
        .o_blk_link    (),
        .o_blk_again   ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // Frame left in front by the commit
    head_t beat_head;

    assign beat_head = head_of(o_rd_beat[ctx].slot.ts, o_rd_beat[ctx].slot.cls);

    aud_buf_next #(
        .EARLY(ctx == N_CTX - 1 ? SWEEP_SLOTS : 0)
    ) u_next (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_start         (start),
        .i_total         (rsp_state.retries + rsp_state.fresh),
        .i_beat_valid    (o_rd_valid[ctx]),
        .i_beat_take     (o_rd_valid[ctx] && i_rd_ready[ctx]),
        .i_beat_head     (beat_head),
        .i_commit_valid  (i_commit_valid[ctx]),
        .i_commit_retries(i_commit[ctx].retries),
        .i_commit_fresh  (i_commit[ctx].fresh),
        .i_commit_take   (commit_valid[ctx] && commit_ready[ctx]),
        .o_ready         (commit_known[ctx]),
        .o_head          (commit_head[ctx]),
        .o_beyond        (commit_beyond[ctx])
    );

    assign o_rd_beat[ctx].retry = (part != 2'd2);
    assign o_info_valid[ctx]    = start;
    assign o_info[ctx].retries  = rsp_state.retries;
    assign o_info[ctx].fresh    = rsp_state.fresh;

  end

  // ==========================================================================
  // Completion walk
  // ==========================================================================

  aud_buf_walk u_walk (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_walk_valid      (i_walk_valid),
      .o_walk_ready      (o_walk_ready),
      .i_walk            (i_walk),
      .o_wbeat_valid     (o_wbeat_valid),
      .i_wbeat_ready     (i_wbeat_ready),
      .o_wbeat           (o_wbeat),
      .i_dec_valid       (i_dec_valid),
      .o_dec_ready       (o_dec_ready),
      .i_dec             (i_dec),
      .o_walk_done       (o_walk_done),
      .o_wstart_valid    (wstart_valid),
      .i_wstart_ready    (wstart_ready),
      .o_wstart          (wstart),
      .i_wstart_rsp_valid(wstart_rsp_valid),
      .i_rsp_state       (rsp_state),
      .o_wend_valid      (wend_valid),
      .i_wend_ready      (wend_ready),
      .o_wend_queue      (wend_queue),
      .o_wend            (wend),
      .i_wend_rsp_valid  (wend_rsp_valid),
      .i_wend_rsp        (wend_rsp),
      .o_req             (rd_req[WALK_READER]),
      .o_req_block       (rd_block[WALK_READER]),
      .i_gnt             (rd_gnt[WALK_READER]),
      .i_ret_valid       (ret_valid[WALK_READER]),
      .i_ret_slots       (ret_slots[WALK_READER]),
      .i_ret_link        (ret_link[WALK_READER]),
      .o_slot_valid      (walk_slot_valid),
      .i_slot_ready      (walk_slot_ready),
      .o_slot_ptr        (walk_slot_ptr),
      .o_slot_data       (walk_slot_data),
      .o_link_valid      (walk_link_valid),
      .i_link_ready      (walk_link_ready),
      .o_link_block      (walk_link_block),
      .o_link_next       (walk_link_next),
      .o_free_valid      (free_valid),
      .o_free_block      (free_block)
  );

  // ==========================================================================
  // Slot banks and links
  // ==========================================================================

  aud_buf_banks u_banks (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rd_req         (rd_req),
      .i_rd_block       (rd_block),
      .o_rd_gnt         (rd_gnt),
      .o_ret_valid      (ret_valid),
      .o_ret_slots      (ret_slots),
      .o_ret_link       (ret_link),
      .i_enq_slot_valid (enq_slot_valid),
      .i_enq_slot_ptr   (enq_slot_ptr),
      .i_enq_slot_data  (enq_slot_data),
      .i_enq_link_valid (enq_link_valid),
      .i_enq_link_block (enq_link_block),
      .i_enq_link_next  (enq_link_next),
      .i_walk_slot_valid(walk_slot_valid),
      .o_walk_slot_ready(walk_slot_ready),
      .i_walk_slot_ptr  (walk_slot_ptr),
      .i_walk_slot_data (walk_slot_data),
      .i_walk_link_valid(walk_link_valid),
      .o_walk_link_ready(walk_link_ready),
      .i_walk_link_block(walk_link_block),
      .i_walk_link_next (walk_link_next),
      .i_mark_valid     (i_mark_valid),
      .o_mark_ready     (o_mark_ready),
      .i_mark_ptr       (i_mark_ptr),
      .i_mark_slot      (i_mark_slot)
  );

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  // One open outstanding per context, and commits only after its snapshot
  logic [N_CTX-1:0] open_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_pending_r <= '0;
    end else begin
      open_pending_r <= (open_pending_r | (i_open_valid & o_open_ready)) & ~o_info_valid;
    end
  end

  for (genvar ctx = 0; ctx < N_CTX; ctx++) begin : g_check
    a_open_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_open_valid[ctx] && !o_open_ready[ctx] |=> i_open_valid[ctx]
        && $stable(
        i_open_queue[ctx]
    ));
    a_commit_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_commit_valid[ctx] && !o_commit_ready[ctx] |=> i_commit_valid[ctx]
        && $stable(
        i_commit[ctx]
    ));
    a_rd_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_rd_valid[ctx] && !i_rd_ready[ctx] && !i_commit_valid[ctx] && !i_open_valid[ctx]
        |=> o_rd_valid[ctx] && $stable(
        o_rd_beat[ctx]
    ));
    a_open_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_open_valid[ctx] |-> !open_pending_r[ctx]);
    a_commit_after_info :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_commit_valid[ctx] |-> !open_pending_r[ctx] || o_info_valid[ctx]);
  end

  a_init_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_init_done |-> !o_enq_ready && o_open_ready == '0 && o_commit_ready == '0);
  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_enq_ready, o_rd_valid, o_wbeat_valid, o_dec_ready, o_walk_done, o_qevt_valid, o_peek_valid}
  ));
`endif

endmodule
