// ============================================================================
// aud_buf_qstate.sv  Queue state read-modify-write pipeline
// ============================================================================

module aud_buf_qstate
  import aud_pkg::*;
  import aud_buf_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // Enqueue
    input  logic i_enq_valid,
    output logic o_enq_ready,
    input  enq_t i_enq,

    // Reader open and commit
    input  logic    [N_CTX-1:0] i_open_valid,
    output logic    [N_CTX-1:0] o_open_ready,
    input  queue_t  [N_CTX-1:0] i_open_queue,
    input  logic    [N_CTX-1:0] i_commit_valid,
    output logic    [N_CTX-1:0] o_commit_ready,
    input  commit_t [N_CTX-1:0] i_commit,
    input  head_t   [N_CTX-1:0] i_commit_head,
    input  logic    [N_CTX-1:0] i_commit_beyond,

    // Peek
    input  logic   i_peek_valid,
    output logic   o_peek_ready,
    input  queue_t i_peek_queue,
    output logic   o_peek_valid,
    output peek_t  o_peek,

    // Completion walk start and end
    input  logic      i_wstart_valid,
    output logic      o_wstart_ready,
    input  walk_req_t i_wstart,
    input  logic      i_wend_valid,
    output logic      o_wend_ready,
    input  queue_t    i_wend_queue,
    input  wend_t     i_wend,

    // Block allocation
    input  logic               i_alloc_valid,
    input  logic [BLOCK_W-1:0] i_alloc_block,
    output logic               o_alloc,

    // Enqueue writes
    output logic                o_slot_wr_valid,
    output ptr_t                o_slot_wr_ptr,
    output slot_t               o_slot_wr_data,
    output logic                o_link_wr_valid,
    output logic  [BLOCK_W-1:0] o_link_wr_block,
    output logic  [BLOCK_W-1:0] o_link_wr_next,

    // Responses
    output logic                  o_open_rsp_valid,
    output logic      [CTX_W-1:0] o_open_rsp_ctx,
    output logic                  o_wstart_rsp_valid,
    output snap_t                 o_rsp_state,
    output logic                  o_wend_rsp_valid,
    output wend_rsp_t             o_wend_rsp,

    // Backlog and head changes
    output logic  o_qevt_valid,
    output qevt_t o_qevt
);

  localparam int N_REQ = 2 * N_CTX + 3;
  localparam int REQ_W = $clog2(N_REQ);
  localparam int REQ_ENQ = 0;
  localparam int REQ_OPEN = 1;
  localparam int REQ_COMMIT = 1 + N_CTX;
  localparam int REQ_WSTART = 1 + 2 * N_CTX;
  localparam int REQ_WEND = 2 + 2 * N_CTX;
  localparam int HISTORY = 3;

  // ==========================================================================
  // Reset sweep
  // ==========================================================================

  logic               init_done_r;
  logic [QUEUE_W-1:0] init_queue_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r  <= 1'b0;
      init_queue_r <= '0;
    end else if (!init_done_r) begin
      init_queue_r <= init_queue_r + 1'b1;
      if (init_queue_r == QUEUE_W'(N_QUEUE - 1)) begin
        init_done_r <= 1'b1;
      end
    end
  end

  assign o_init_done = init_done_r;

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  logic [N_REQ-1:0] request;
  logic [N_REQ-1:0] grant;
  logic [REQ_W-1:0] last_grant_r;
  logic [REQ_W-1:0] pick;
  logic             pick_valid;
  qop_t             op_in;

  always_comb begin
    request                    = '0;
    request[REQ_ENQ]           = i_enq_valid;
    request[REQ_OPEN+:N_CTX]   = i_open_valid;
    request[REQ_COMMIT+:N_CTX] = i_commit_valid;
    request[REQ_WSTART]        = i_wstart_valid;
    request[REQ_WEND]          = i_wend_valid;
    if (!init_done_r) begin
      request = '0;
    end
  end

  // Round robin, starting after the last grant. Peeks have their own read
  // port and take no grant.
  always_comb begin
    pick       = '0;
    pick_valid = 1'b0;
    for (int index = 0; index < N_REQ; index++) begin
      if (!pick_valid && request[index] && REQ_W'(index) > last_grant_r) begin
        pick       = REQ_W'(index);
        pick_valid = 1'b1;
      end
    end
    for (int index = 0; index < N_REQ; index++) begin
      if (!pick_valid && request[index]) begin
        pick       = REQ_W'(index);
        pick_valid = 1'b1;
      end
    end
  end

  always_comb begin
    grant = '0;
    if (pick_valid) begin
      grant[pick] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_grant_r <= '0;
    end else if (pick_valid) begin
      last_grant_r <= pick;
    end
  end

  assign o_enq_ready    = grant[REQ_ENQ];
  assign o_open_ready   = grant[REQ_OPEN+:N_CTX];
  assign o_commit_ready = grant[REQ_COMMIT+:N_CTX];
  assign o_wstart_ready = grant[REQ_WSTART];
  assign o_wend_ready   = grant[REQ_WEND];
  assign o_peek_ready   = init_done_r;

  // Operation record
  always_comb begin
    op_in       = '0;
    op_in.slot  = i_enq.slot;
    op_in.queue = i_enq.queue;
    op_in.kind  = QOP_ENQ;
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      if (grant[REQ_OPEN+ctx]) begin
        op_in.kind  = QOP_OPEN;
        op_in.ctx   = CTX_W'(ctx);
        op_in.queue = i_open_queue[ctx];
      end
      if (grant[REQ_COMMIT+ctx]) begin
        op_in.kind      = QOP_COMMIT;
        op_in.ctx       = CTX_W'(ctx);
        op_in.queue     = i_commit[ctx].queue;
        op_in.commit    = i_commit[ctx];
        op_in.next_head = i_commit_head[ctx];
        op_in.beyond    = i_commit_beyond[ctx];
      end
    end
    if (grant[REQ_WSTART]) begin
      op_in.kind  = QOP_WSTART;
      op_in.queue = i_wstart.queue;
    end
    if (grant[REQ_WEND]) begin
      op_in.kind  = QOP_WEND;
      op_in.queue = i_wend_queue;
      op_in.wend  = i_wend;
    end
  end

  // ==========================================================================
  // Pipeline and state RAM
  // ==========================================================================

  logic    s1_valid_r;
  qop_t    s1_op_r;
  logic    s2_valid_r;
  qop_t    s2_op_r;
  logic    s3_valid_r;
  qop_e    s3_kind_r;
  logic [CTX_W-1:0] s3_ctx_r;
  queue_t  s3_queue_r;
  slot_t   s3_slot_r;
  qstate_t s3_state_r;
  qstate_t ram_rdata;
  logic    ram_wr_en;
  queue_t  ram_wr_addr;
  qstate_t ram_wr_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= pick_valid;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_op_r <= op_in;
    s2_op_r <= s1_op_r;
    s3_kind_r <= s2_op_r.kind;
    s3_ctx_r <= s2_op_r.ctx;
    s3_queue_r <= s2_op_r.queue;
    s3_slot_r <= s2_op_r.slot;
  end

  assign ram_wr_en   = !init_done_r || s3_valid_r;
  assign ram_wr_addr = init_done_r ? s3_queue_r : init_queue_r;
  assign ram_wr_data = init_done_r ? s3_state_r : '0;

  aud_ram_1r1w #(
      .DEPTH(N_QUEUE),
      .WIDTH(QSTATE_BITS)
  ) u_state (
      .i_clk    (i_clk),
      .i_rd_en  (pick_valid),
      .i_rd_addr(op_in.queue),
      .o_rd_data(ram_rdata),
      .i_wr_en  (ram_wr_en),
      .i_wr_addr(ram_wr_addr),
      .i_wr_data(ram_wr_data)
  );

  // ==========================================================================
  // Forwarding
  // ==========================================================================

  // The RAM read of the operation in S2 was issued two cycles ago and misses
  // the writes of the three operations ahead of it, which are kept here.
  logic    [HISTORY-1:0] hist_valid_r;
  queue_t  [HISTORY-1:0] hist_queue_r;
  qstate_t [HISTORY-1:0] hist_state_r;
  qstate_t               cur;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_valid_r <= '0;
    end else begin
      hist_valid_r <= {hist_valid_r[HISTORY-2:0], s3_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    hist_queue_r <= {hist_queue_r[HISTORY-2:0], s3_queue_r};
    hist_state_r <= {hist_state_r[HISTORY-2:0], s3_state_r};
  end

  always_comb begin
    cur = ram_rdata;
    for (int age = HISTORY - 2; age >= 0; age--) begin
      if (hist_valid_r[age] && hist_queue_r[age] == s2_op_r.queue) begin
        cur = hist_state_r[age];
      end
    end
    if (s3_valid_r && s3_queue_r == s2_op_r.queue) begin
      cur = s3_state_r;
    end
  end

  // ==========================================================================
  // Peek read port
  // ==========================================================================

  // A copy of the peek fields serves the aging sweep without a grant. The read
  // is issued one cycle after the peek is taken, so that forwarding from the
  // same three writes orders it after the operation granted in its cycle, as
  // the sweep counts it.
  localparam int PEEK_BITS = $bits(peek_t);

  logic   peek_take;
  logic   peek1_valid_r;
  queue_t peek1_queue_r;
  logic   peek2_valid_r;
  queue_t peek2_queue_r;
  logic   peek3_valid_r;
  queue_t peek3_queue_r;
  peek_t  peek_rdata;
  peek_t  peek_cur;
  logic   peek4_valid_r;
  peek_t  peek4_data_r;

  // The peek shows only some of the state's fields.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic peek_t peek_of(input qstate_t state);
    peek_t view;
    view.floor_valid = state.floor_valid;
    view.floor_none  = state.floor_none;
    view.floor_ts    = state.floor_ts;
    view.retries     = state.retries;
    view.fresh       = state.fresh;
    view.retry_head  = state.retry_head;
    view.send_head   = state.send_head;
    return view;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign peek_take = init_done_r && i_peek_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peek1_valid_r <= 1'b0;
      peek2_valid_r <= 1'b0;
      peek3_valid_r <= 1'b0;
      peek4_valid_r <= 1'b0;
    end else begin
      peek1_valid_r <= peek_take;
      peek2_valid_r <= peek1_valid_r;
      peek3_valid_r <= peek2_valid_r;
      peek4_valid_r <= peek3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    peek1_queue_r <= i_peek_queue;
    peek2_queue_r <= peek1_queue_r;
    peek3_queue_r <= peek2_queue_r;
  end

  aud_ram_1r1w #(
      .DEPTH(N_QUEUE),
      .WIDTH(PEEK_BITS)
  ) u_peek (
      .i_clk    (i_clk),
      .i_rd_en  (peek1_valid_r),
      .i_rd_addr(peek1_queue_r),
      .o_rd_data(peek_rdata),
      .i_wr_en  (ram_wr_en),
      .i_wr_addr(ram_wr_addr),
      .i_wr_data(peek_of(ram_wr_data))
  );

  // Writes of the operations granted up to the peek's cycle
  always_comb begin
    peek_cur = peek_rdata;
    for (int age = HISTORY - 2; age >= 0; age--) begin
      if (hist_valid_r[age] && hist_queue_r[age] == peek3_queue_r) begin
        peek_cur = peek_of(hist_state_r[age]);
      end
    end
    if (s3_valid_r && s3_queue_r == peek3_queue_r) begin
      peek_cur = peek_of(s3_state_r);
    end
  end

  always_ff @(posedge i_clk) begin
    peek4_data_r <= peek_cur;
  end

  // ==========================================================================
  // First enqueue after each open
  // ==========================================================================

  // A commit that takes every frame of its snapshot leaves in front a frame
  // that its reader never saw. The first enqueue to the queue after the open
  // is that frame, so its head is kept per context until the commit.
  logic   [N_CTX-1:0] late_wait_r;
  queue_t [N_CTX-1:0] late_queue_r;
  head_t  [N_CTX-1:0] late_head_r;
  logic   [N_CTX-1:0] late_wait_nxt;
  queue_t [N_CTX-1:0] late_queue_nxt;
  head_t  [N_CTX-1:0] late_head_nxt;

  always_comb begin
    late_wait_nxt  = late_wait_r;
    late_queue_nxt = late_queue_r;
    late_head_nxt  = late_head_r;
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      if (s2_valid_r && s2_op_r.kind == QOP_OPEN && s2_op_r.ctx == CTX_W'(ctx)) begin
        late_wait_nxt[ctx]  = 1'b1;
        late_queue_nxt[ctx] = s2_op_r.queue;
      end
      if (s2_valid_r && s2_op_r.kind == QOP_ENQ && late_wait_r[ctx]
          && late_queue_r[ctx] == s2_op_r.queue) begin
        late_wait_nxt[ctx] = 1'b0;
        late_head_nxt[ctx] = head_of(s2_op_r.slot.ts, s2_op_r.slot.cls);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_wait_r <= '0;
    end else begin
      late_wait_r <= late_wait_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    late_queue_r <= late_queue_nxt;
    late_head_r  <= late_head_nxt;
  end

  // ==========================================================================
  // Modify
  // ==========================================================================

  qstate_t                 nxt;
  logic                    alloc;
  logic                    slot_wr;
  ptr_t                    slot_wr_ptr;
  logic                    link_wr;
  logic      [BLOCK_W-1:0] link_wr_block;
  wend_rsp_t               wend_rsp;
  xptr_t                   send_real;
  logic                    last_is_send;
  logic                    empty_before;
  logic                    empty_after;
  head_t                   head_after;
  logic                    head_moved;
  logic                    qevt_fire;
  logic      [MPDUN_W-1:0] cm_retries;
  logic      [MPDUN_W-1:0] cm_fresh;
  ptr_t                    cm_last_new;
  wend_t                   we;

  assign cm_retries  = s2_op_r.commit.retries;
  assign cm_fresh    = s2_op_r.commit.fresh;
  assign cm_last_new = s2_op_r.commit.last_new;
  assign we = s2_op_r.wend;

  // Send pointer past the end of its block resolves to the next block
  always_comb begin
    send_real = cur.send;
    if (cur.send.slot == PAST_BLOCK) begin
      send_real.block = we.last_link;
      send_real.slot  = '0;
    end
  end

  assign last_is_send = (we.listed != '0) && (we.last_block == send_real.block);

  always_comb begin
    nxt           = cur;
    alloc         = 1'b0;
    slot_wr       = 1'b0;
    slot_wr_ptr   = '0;
    link_wr       = 1'b0;
    link_wr_block = cur.tail.block;
    wend_rsp      = '0;

    case (s2_op_r.kind)

      // Enqueue at the tail
      QOP_ENQ: begin
        slot_wr     = 1'b1;
        nxt.fresh   = cur.fresh + 1'b1;
        slot_wr_ptr = {cur.tail.block, cur.tail.slot[SLOT_W-1:0]};
        if (!cur.chain || cur.tail.slot == PAST_BLOCK) begin
          alloc          = 1'b1;
          link_wr        = cur.chain;
          slot_wr_ptr    = {i_alloc_block, SLOT_W'(0)};
          nxt.tail.block = i_alloc_block;
          nxt.tail.slot  = XSLOT_W'(1);
        end else begin
          nxt.tail.slot = cur.tail.slot + 1'b1;
        end
        if (!cur.chain) begin
          nxt.chain = 1'b1;
          nxt.head  = i_alloc_block;
        end
        if (cur.fresh == '0) begin
          nxt.send.block = slot_wr_ptr[PTR_W-1:SLOT_W];
          nxt.send.slot  = {1'b0, slot_wr_ptr[SLOT_W-1:0]};
          nxt.send_head  = head_of(s2_op_r.slot.ts, s2_op_r.slot.cls);
        end
        // Floor of the sweep, set by the first data frame after a clean read
        if (s2_op_r.slot.cls == CLASS_DATA) begin
          nxt.enq_open = 1'b1;
          if (cur.floor_none) begin
            nxt.floor_none = 1'b0;
            nxt.floor_ts   = s2_op_r.slot.ts;
          end
        end
        // A frame behind a lone head, or a new head, gets a fresh floor from
        // the sweep, so that no floor outlives the time stamp wrap
        if ((cur.retries == '0 && cur.fresh[COUNT_W-1:1] == '0)
            || (cur.fresh == '0 && cur.retries[COUNT_W-1:1] == '0)) begin
          nxt.floor_valid = 1'b0;
        end
      end

      QOP_OPEN: begin
        nxt.enq_open = 1'b0;
      end

      // Batch commit. Only the sweep sets the floor, but not in an empty queue,
      // which a stale peek can open. Any other commit that takes frames clears
      // a floor with a time stamp. An empty floor stays, because no data frame
      // is then left unmarked for a lane to send and return as a retry.
      QOP_COMMIT: begin
        // Data enqueued during the sweep's read sits behind what it read, at or
        // after the open's time unit
        if (s2_op_r.commit.floor_valid && cur.chain) begin
          nxt.floor_valid = 1'b1;
          nxt.floor_none  = s2_op_r.commit.floor_none && !cur.enq_open;
          nxt.floor_ts    = s2_op_r.commit.floor_ts;
        end else if ((cm_retries != '0 || cm_fresh != '0) && !cur.floor_none) begin
          nxt.floor_valid = 1'b0;
        end
        nxt.retries     = cur.retries - COUNT_W'(cm_retries);
        nxt.out_retries = cur.out_retries + COUNT_W'(cm_retries);
        nxt.fresh       = cur.fresh - COUNT_W'(cm_fresh);
        nxt.out_fresh   = cur.out_fresh + COUNT_W'(cm_fresh);
        if (cm_retries != '0 && COUNT_W'(cm_retries) != cur.retries) begin
          nxt.retry_head = s2_op_r.next_head;
        end
        if (cm_fresh != '0) begin
          nxt.send_head  = s2_op_r.beyond ? late_head_r[s2_op_r.ctx] : s2_op_r.next_head;
          nxt.send.block = cm_last_new[PTR_W-1:SLOT_W];
          nxt.send.slot  = {1'b0, cm_last_new[SLOT_W-1:0]} + 1'b1;
          if (cur.out_fresh == '0) begin
            nxt.out_start = cur.send;
          end
        end
      end

      // Walk end, kept slots become the retries
      QOP_WEND: begin
        nxt.out_retries = '0;
        nxt.out_fresh   = '0;
        nxt.retries     = we.kept;
        nxt.retry_head  = we.first_kept;
        if (we.mode == WALK_FLUSH || (we.kept == '0 && cur.fresh == '0)) begin
          nxt = '0;
          if (we.mode != WALK_FLUSH) begin
            wend_rsp.free_to = we.listed;
          end
        end else if (we.kept == '0) begin
          nxt.head         = send_real.block;
          nxt.send         = send_real;
          wend_rsp.free_to = we.listed - LIST_W'(last_is_send);
        end else if (cur.fresh == '0) begin
          nxt.tail.block     = we.cursor_block;
          nxt.tail.slot      = we.cursor_slot;
          wend_rsp.free_from = we.cursor_index + 1'b1;
          wend_rsp.free_to   = we.listed;
        end else begin
          nxt.send           = send_real;
          wend_rsp.free_from = we.cursor_index + 1'b1;
          wend_rsp.free_to   = we.listed - LIST_W'(last_is_send);
          wend_rsp.link      = (we.cursor_block != send_real.block);
          wend_rsp.link_from = we.cursor_block;
          wend_rsp.link_to   = send_real.block;
        end
      end

      default: begin
      end
    endcase
  end

  assign o_alloc      = s2_valid_r && alloc;

  // Backlog zero tests, without summing the two counts
  assign empty_before = (cur.retries == '0) && (cur.fresh == '0);
  assign empty_after  = (nxt.retries == '0) && (nxt.fresh == '0);

  // Head frame after the operation, and whether the operation moved it
  assign head_after   = (nxt.retries != '0) ? nxt.retry_head : nxt.send_head;

  always_comb begin
    case (s2_op_r.kind)
      QOP_COMMIT: head_moved = (cm_retries != '0) || (cm_fresh != '0);
      QOP_WEND:   head_moved = (cur.retries != '0) || (we.kept != '0);
      default:    head_moved = 1'b0;
    endcase
  end

  assign qevt_fire = (empty_before != empty_after) || (!empty_after && head_moved);

  // ==========================================================================
  // Write and respond
  // ==========================================================================

  logic s3_slot_wr_r;
  ptr_t s3_slot_wr_ptr_r;
  logic s3_link_wr_r;
  logic [BLOCK_W-1:0] s3_link_block_r;
  logic [BLOCK_W-1:0] s3_link_next_r;
  snap_t s3_rsp_state_r;
  wend_rsp_t s3_wend_rsp_r;
  logic s3_qevt_r;
  qevt_t s3_qevt_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_slot_wr_r <= 1'b0;
      s3_link_wr_r <= 1'b0;
      s3_qevt_r    <= 1'b0;
    end else begin
      s3_slot_wr_r <= s2_valid_r && slot_wr;
      s3_link_wr_r <= s2_valid_r && link_wr;
      s3_qevt_r    <= s2_valid_r && qevt_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_state_r <= nxt;
    s3_rsp_state_r <= '{
        head: cur.head,
        send: cur.send,
        out_start: cur.out_start,
        out_retries: cur.out_retries,
        retries: cur.retries,
        out_fresh: cur.out_fresh,
        fresh: cur.fresh
    };
    s3_slot_wr_ptr_r <= slot_wr_ptr;
    s3_link_block_r <= link_wr_block;
    s3_link_next_r <= i_alloc_block;
    s3_wend_rsp_r <= wend_rsp;
    s3_qevt_data_r <= '{queue: s2_op_r.queue, backlog: !empty_after, head: head_after};
  end

  assign o_slot_wr_valid    = s3_slot_wr_r;
  assign o_slot_wr_ptr      = s3_slot_wr_ptr_r;
  assign o_slot_wr_data     = s3_slot_r;
  assign o_link_wr_valid    = s3_link_wr_r;
  assign o_link_wr_block    = s3_link_block_r;
  assign o_link_wr_next     = s3_link_next_r;

  assign o_open_rsp_valid   = s3_valid_r && s3_kind_r == QOP_OPEN;
  assign o_open_rsp_ctx     = s3_ctx_r;
  assign o_wstart_rsp_valid = s3_valid_r && s3_kind_r == QOP_WSTART;
  assign o_rsp_state        = s3_rsp_state_r;
  assign o_wend_rsp_valid   = s3_valid_r && s3_kind_r == QOP_WEND;
  assign o_wend_rsp         = s3_wend_rsp_r;

  assign o_peek_valid       = peek4_valid_r;
  assign o_peek             = peek4_data_r;

  assign o_qevt_valid       = s3_qevt_r;
  assign o_qevt             = s3_qevt_data_r;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic s2_enq;
  logic s2_commit;
  logic s2_wend;

  assign s2_enq    = s2_valid_r && s2_op_r.kind == QOP_ENQ;
  assign s2_commit = s2_valid_r && s2_op_r.kind == QOP_COMMIT;
  assign s2_wend   = s2_valid_r && s2_op_r.kind == QOP_WEND;

  // Requests held until taken
  a_enq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enq_valid && !o_enq_ready |=> i_enq_valid && $stable(
      i_enq
  ));
  a_wstart_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wstart_valid && !o_wstart_ready |=> i_wstart_valid && $stable(
      i_wstart
  ));
  a_wend_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wend_valid && !o_wend_ready |=> i_wend_valid && $stable(
      i_wend
  ));
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));

  // An admitted descriptor always finds a block
  a_alloc_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc |-> i_alloc_valid);

  // Counts never go negative
  a_commit_retries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_commit |-> COUNT_W'(cm_retries) <= cur.retries);
  a_commit_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_commit |-> COUNT_W'(cm_fresh) <= cur.fresh);
  a_commit_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_commit && cm_fresh != '0 |-> COUNT_W'(cm_retries) == cur.retries);
  a_commit_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_commit && (cm_retries != '0 || cm_fresh != '0)
      |-> cur.out_fresh == '0 || cm_retries == '0);
  a_enq_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_enq |-> cur.fresh != '1);

  // No batch in flight when slots are committed. An open may find one,
  // because a lane opens its reader before it learns that busy was taken.
  a_commit_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_commit && (cm_retries != '0 || cm_fresh != '0)
      |-> cur.out_retries == '0 && cur.out_fresh == '0);

  // Walk end sees a resolvable send pointer and a bounded gap
  a_send_resolved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_wend && we.mode == WALK_COMPLETE && cur.fresh != '0 && cur.send.slot == PAST_BLOCK
      |-> we.listed != '0 && we.last_block == cur.send.block);
  a_gap_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_wend && we.mode == WALK_COMPLETE && we.kept != '0 && cur.fresh != '0
      |-> (we.cursor_block == send_real.block)
          ? (send_real.slot >= we.cursor_slot && send_real.slot - we.cursor_slot <= 3)
          : (PAST_BLOCK - we.cursor_slot + send_real.slot <= 6));
  a_flush_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_wend && we.mode == WALK_FLUSH |-> cur.out_retries == '0 && cur.out_fresh == '0);

  // A commit of the whole snapshot that leaves frames finds them recorded
  a_late_recorded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_commit && s2_op_r.beyond && cm_fresh != '0 && nxt.fresh != '0
      |-> !late_wait_r[s2_op_r.ctx] && late_queue_r[s2_op_r.ctx] == s2_op_r.queue);

  // Peeks taken only after the reset sweep
  a_peek_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) peek1_valid_r |-> init_done_r);

  // --------------------------------------------------------------------------
  // Stored state invariants, each one expression for the property checker
  // --------------------------------------------------------------------------

  logic                  written;
  qstate_t               stored;
  logic    [COUNT_W-1:0] retry_end;
  logic    [COUNT_W+1:0] live;

  assign written = i_rst_n && s3_valid_r;
  assign stored = s3_state_r;
  assign retry_end = stored.out_retries + stored.retries;
  assign live      = (COUNT_W + 2)'(retry_end) + (COUNT_W + 2)'(stored.out_fresh)
                   + (COUNT_W + 2)'(stored.fresh);

  // Chain present exactly when something is queued or outstanding
  a_chain_live :
  assert property (@(posedge i_clk) !written || stored.chain == (live != '0));
  a_empty_clear :
  assert property (@(posedge i_clk) !written || stored.chain || stored == '0);
  a_live_bound :
  assert property (@(posedge i_clk) !written || live <= (COUNT_W + 2)'(N_DESC));

  // Pointers inside or just past their block
  a_tail_slot :
  assert property (@(posedge i_clk)
      !written || !stored.chain || (stored.tail.slot != '0 && stored.tail.slot <= PAST_BLOCK));
  a_send_slot :
  assert property (@(posedge i_clk) !written || stored.send.slot <= PAST_BLOCK);
  a_out_start_slot :
  assert property (@(posedge i_clk) !written || stored.out_start.slot <= PAST_BLOCK);

  // New frames go out only behind every retry
  a_out_fresh_no_retry :
  assert property (@(posedge i_clk) !written || stored.out_fresh == '0 || stored.retries == '0);

  // Retries fill the front of the head block before the new frames start
  a_send_after_retries :
  assert property (@(posedge i_clk)
      !written || stored.fresh == '0 || stored.send.block != stored.head
      || retry_end <= COUNT_W'(stored.send.slot));
  a_out_after_retries :
  assert property (@(posedge i_clk)
      !written || stored.out_fresh == '0 || stored.out_start.block != stored.head
      || retry_end <= COUNT_W'(stored.out_start.slot));

  // Outstanding, send and tail in chain order, counts matching within a block
  a_out_to_send :
  assert property (@(posedge i_clk)
      !written || stored.out_fresh == '0 || stored.out_start.block != stored.send.block
      || stored.out_fresh == COUNT_W'(stored.send.slot - stored.out_start.slot));
  a_send_to_tail :
  assert property (@(posedge i_clk)
      !written || stored.fresh == '0 || stored.send.block != stored.tail.block
      || stored.fresh == COUNT_W'(stored.tail.slot - stored.send.slot));
`endif

endmodule
