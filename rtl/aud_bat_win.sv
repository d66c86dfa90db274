// ============================================================================
// aud_bat_win.sv  Window state read-modify-write pipeline
// ============================================================================

module aud_bat_win
  import aud_pkg::*;
  import aud_bat_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    input logic    i_sta_wr_valid,
    input sta_wr_t i_sta_wr,

    // Opens
    input  logic      [N_CTX-1:0] i_open_valid,
    output logic      [N_CTX-1:0] o_open_ready,
    input  queue_t    [N_CTX-1:0] i_open_queue,
    output logic      [N_CTX-1:0] o_open_rsp_valid,
    output logic      [N_CTX-1:0] o_open_ok,
    output open_rsp_t [N_CTX-1:0] o_open_rsp,

    // Batch records
    input  logic       [N_CTX-1:0] i_rec_valid,
    output logic       [N_CTX-1:0] o_rec_ready,
    input  batch_rec_t [N_CTX-1:0] i_rec,
    output logic                   o_local_valid,
    input  logic                   i_local_pop,
    output local_job_t             o_local,

    input logic [N_STA-1:0] i_deleting,

    // Completion lookups
    input  logic        [N_RADIO-1:0]            i_match_valid,
    output logic        [N_RADIO-1:0]            o_match_grant,
    input  queue_t      [N_RADIO-1:0]            i_match_queue,
    input  logic        [N_RADIO-1:0][TAG_W-1:0] i_match_tag,
    output logic        [N_RADIO-1:0]            o_match_done,
    output logic                                 o_match_ok,
    output logic                                 o_match_wait,
    output batch_info_t                          o_match_batch,
    output logic        [   SN_W-1:0]            o_match_next_sn,
    output logic        [N_RADIO-1:0]            o_lane_end,

    // Flush test-and-set
    input  logic   i_take_valid,
    output logic   o_take_grant,
    input  queue_t i_take_queue,
    output logic   o_take_done,
    output logic   o_take_ok,

    // Walk end
    input  logic    i_end_valid,
    output logic    o_end_grant,
    input  end_op_t i_end,

    // Busy events
    output logic   o_busy_valid,
    output queue_t o_busy_queue,
    output logic   o_busy,

    // BlockAckReq
    output logic [N_RADIO-1:0] o_bar_valid,
    input  logic [N_RADIO-1:0] i_bar_ready,
    output bar_t [N_RADIO-1:0] o_bar
);

  localparam int WIN_BITS = N_TID * WINC_W;
  localparam int LOCAL_DEPTH = 4;

  typedef struct packed {
    win_op_e    op;
    logic [1:0] source;  // context, or radio for a lookup
    logic       unrecorded;  // lookup issued while the radio's lane held an open
    queue_t     queue;
    batch_rec_t rec;
    end_op_t    end_op;
  } stage_t;

  // ==========================================================================
  // Reset sweep
  // ==========================================================================

  logic               init_done_r;
  logic [QUEUE_W-1:0] init_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_addr_r <= '0;
    end else if (!init_done_r) begin
      init_addr_r <= init_addr_r + 1'b1;
      if (init_addr_r == QUEUE_W'(N_QUEUE - 1)) begin
        init_done_r <= 1'b1;
      end
    end
  end

  assign o_init_done = init_done_r;

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  logic       [  N_CTX-1:0] rec_has_mpdu;
  logic       [  N_CTX-1:0] rec_local;
  logic       [  N_CTX-1:0] rec_eligible;
  logic                     local_full;
  logic       [  N_CTX-1:0] rec_pick;
  logic       [  N_CTX-1:0] rec_grant;
  logic       [        1:0] rec_last_r;
  logic       [  N_CTX-1:0] open_accept;
  logic       [  N_CTX-1:0] open_held_r;
  queue_t     [  N_CTX-1:0] open_queue_r;
  logic       [  N_CTX-1:0] open_waiting;
  logic       [  N_CTX-1:0] open_grant;
  logic       [        1:0] open_last_r;
  logic                     open_issue;
  logic                     internal_request;
  logic       [        1:0] match_last_r;
  logic       [N_RADIO-1:0] match_pick;
  logic       [N_RADIO-1:0] match_grant;
  logic                     local_push;
  local_job_t               local_job;
  logic                     s0_valid;
  stage_t                   s0;
  logic       [N_RADIO-1:0] lane_open_r;
  logic       [N_RADIO-1:0] lane_end;
  logic       [N_RADIO-1:0] bar_grant;
  logic       [N_RADIO-1:0] stack_some_r;
  queue_t     [N_RADIO-1:0] stack_top_r;

  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      rec_has_mpdu[c] = (i_rec[c].retries != '0) || (i_rec[c].fresh != '0);
      rec_local[c]    = !rec_has_mpdu[c] && (i_rec[c].expired != '0);
      rec_eligible[c] = i_rec_valid[c] && (!rec_local[c] || !local_full);
    end
  end

  // Opens
  //
  // Every open is taken in the cycle it is offered, so the ready is a
  // register. Opens issue ahead of every other operation because a lane's
  // reader open goes out with its window open, and no busy clear may issue
  // between that cycle and the test-and-set.
  //
  // Opens taken together are held and issued one per cycle.
  assign o_open_ready = {N_CTX{init_done_r}};
  assign open_accept  = i_open_valid & o_open_ready;
  assign open_waiting = open_held_r | open_accept;
  assign open_grant   = N_CTX'(rr_pick(8'(open_waiting), {1'b0, open_last_r}, N_CTX));
  assign open_issue   = (open_waiting != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_held_r <= '0;
      open_last_r <= 2'(N_CTX - 1);
    end else begin
      open_held_r <= open_waiting & ~open_grant;
      if (open_issue) begin
        open_last_r <= 2'(onehot_index(8'(open_grant)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < N_CTX; c++) begin
      if (open_accept[c]) begin
        open_queue_r[c] <= i_open_queue[c];
      end
    end
  end

  // Internal operations come next, they are rare and each one holds up a
  // walk or a radio. Records go last.
  assign internal_request = i_end_valid || i_take_valid || (i_match_valid != '0)
                          || (bar_grant != '0);

  assign match_pick  = N_RADIO'(rr_pick(8'(i_match_valid), {1'b0, match_last_r}, N_RADIO));
  assign match_grant = (init_done_r && !open_issue && !i_end_valid && !i_take_valid
                        && bar_grant == '0) ? match_pick : '0;
  assign rec_pick    = N_CTX'(rr_pick(8'(rec_eligible), {1'b0, rec_last_r}, N_CTX));
  assign rec_grant   = (init_done_r && !open_issue && !internal_request) ? rec_pick : '0;

  assign o_end_grant   = init_done_r && !open_issue && i_end_valid;
  assign o_take_grant  = init_done_r && !open_issue && !i_end_valid && i_take_valid;
  assign o_match_grant = match_grant;
  assign o_rec_ready   = rec_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_last_r   <= 2'(N_CTX - 1);
      match_last_r <= 2'(N_RADIO - 1);
    end else begin
      if (rec_grant != '0) begin
        rec_last_r <= 2'(onehot_index(8'(rec_grant)));
      end
      if (match_grant != '0) begin
        match_last_r <= 2'(onehot_index(8'(match_grant)));
      end
    end
  end

  // Lane opens not yet recorded
  //
  // A lane holds one open at a time and sends its batch only after the open.
  // A lookup that misses while its radio's lane holds no open therefore
  // cannot be waiting for a record.
  always_comb begin
    for (int r = 0; r < N_RADIO; r++) begin
      lane_end[r] = (o_rec_ready[r] && i_rec_valid[r]) || (o_open_rsp_valid[r] && !o_open_ok[r]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_open_r <= '0;
      o_lane_end  <= '0;
    end else begin
      lane_open_r <= (lane_open_r | open_accept[N_RADIO-1:0]) & ~lane_end;
      o_lane_end  <= lane_end;
    end
  end

  // Operation issue
  always_comb begin
    s0_valid   = 1'b0;
    s0         = '0;
    s0.end_op  = i_end;
    local_push = 1'b0;
    local_job  = '0;

    if (open_issue) begin
      for (int c = 0; c < N_CTX; c++) begin
        if (open_grant[c]) begin
          s0_valid  = 1'b1;
          s0.op     = OP_OPEN;
          s0.source = 2'(c);
          s0.queue  = open_held_r[c] ? open_queue_r[c] : i_open_queue[c];
        end
      end
    end else if (o_end_grant) begin
      s0_valid = 1'b1;
      s0.op    = OP_END;
      s0.queue = i_end.queue;
    end else if (o_take_grant) begin
      s0_valid = 1'b1;
      s0.op    = OP_TAKE;
      s0.queue = i_take_queue;
    end else begin
      for (int r = 0; r < N_RADIO; r++) begin
        if (bar_grant[r]) begin
          s0_valid  = 1'b1;
          s0.op     = OP_BAR;
          s0.source = 2'(r);
          s0.queue  = stack_top_r[r];
        end
      end
      for (int r = 0; r < N_RADIO; r++) begin
        if (match_grant[r]) begin
          s0_valid      = 1'b1;
          s0.op         = OP_MATCH;
          s0.source     = 2'(r);
          s0.unrecorded = lane_open_r[r];
          s0.queue      = i_match_queue[r];
          s0.rec.tag    = i_match_tag[r];
        end
      end
      for (int c = 0; c < N_CTX; c++) begin
        if (rec_grant[c]) begin
          s0.source = 2'(c);
          s0.queue  = i_rec[c].queue;
          s0.rec    = i_rec[c];
          if (rec_local[c]) begin
            local_push        = 1'b1;
            local_job.queue   = i_rec[c].queue;
            local_job.expired = i_rec[c].expired;
          end else begin
            s0_valid = 1'b1;
            s0.op    = rec_has_mpdu[c] ? OP_STORE : OP_RELEASE;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Local completions
  // ==========================================================================

  logic local_empty;

  logic [$clog2(LOCAL_DEPTH+1)-1:0] local_count_unused;

  aud_fifo #(
      .DEPTH(LOCAL_DEPTH),
      .WIDTH($bits(local_job_t))
  ) u_local_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (local_push),
      .i_data (local_job),
      .o_full (local_full),
      .i_pop  (i_local_pop),
      .o_data (o_local),
      .o_empty(local_empty),
      .o_count(local_count_unused)
  );

  assign o_local_valid = !local_empty;

  // ==========================================================================
  // State RAMs
  // ==========================================================================

  logic                      ram_wr_en;
  queue_t                    ram_wr_addr;
  win_entry_t                ram_wr_data;
  win_entry_t                ram_rd_data;
  logic                      winc_wr_en;
  logic       [   STA_W-1:0] winc_wr_addr;
  logic       [WIN_BITS-1:0] winc_wr_data;
  logic       [WIN_BITS-1:0] winc_rd_data;
  win_entry_t                entry_nxt;
  logic       [   STA_W-1:0] s0_sta;
  logic       [   STA_W-1:0] s1_sta;
  queue_id_t                 s2_id;
  logic                      s1_valid_r;
  stage_t                    s1_r;
  logic                      s2_valid_r;
  stage_t                    s2_r;

  assign s0_sta = s0.queue[QUEUE_W-1:TID_W];
  assign s1_sta = s1_r.queue[QUEUE_W-1:TID_W];
  assign s2_id = s2_r.queue;

  assign ram_wr_en = !init_done_r || s2_valid_r;
  assign ram_wr_addr = init_done_r ? s2_r.queue : init_addr_r;
  assign ram_wr_data = init_done_r ? entry_nxt : '0;

  aud_ram_1r1w #(
      .DEPTH(N_QUEUE),
      .WIDTH(ENTRY_BITS)
  ) u_state_ram (
      .i_clk    (i_clk),
      .i_rd_en  (s0_valid),
      .i_rd_addr(s0.queue),
      .o_rd_data(ram_rd_data),
      .i_wr_en  (ram_wr_en),
      .i_wr_addr(ram_wr_addr),
      .i_wr_data(ram_wr_data)
  );

  // Window size codes per station, written whole by each entry commit
  always_comb begin
    winc_wr_en   = i_sta_wr_valid;
    winc_wr_addr = i_sta_wr.sta;
    winc_wr_data = i_sta_wr.cfg.win;
    if (!init_done_r) begin
      winc_wr_en   = i_sta_wr_valid || (int'(init_addr_r) < N_STA);
      winc_wr_addr = i_sta_wr_valid ? i_sta_wr.sta : STA_W'(init_addr_r);
      winc_wr_data = i_sta_wr_valid ? i_sta_wr.cfg.win : '0;
    end
  end

  aud_ram_1r1w #(
      .DEPTH(N_STA),
      .WIDTH(WIN_BITS)
  ) u_winc_ram (
      .i_clk    (i_clk),
      .i_rd_en  (s0_valid),
      .i_rd_addr(s0_sta),
      .o_rd_data(winc_rd_data),
      .i_wr_en  (winc_wr_en),
      .i_wr_addr(winc_wr_addr),
      .i_wr_data(winc_wr_data)
  );

  // ==========================================================================
  // Pipeline and forwarding
  // ==========================================================================

  // The RAM misses the writes of the two cycles after its read, so the last
  // two written entries are kept and matched by address one stage early.
  logic                  s2_deleting_r;
  logic       [SN_W-1:0] s2_next_sn_r;
  logic                  s2_fwd_near_r;
  logic                  s2_fwd_far_r;
  logic                  hist0_valid_r;
  queue_t                hist0_queue_r;
  win_entry_t            hist0_data_r;
  win_entry_t            hist1_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r    <= 1'b0;
      s2_valid_r    <= 1'b0;
      hist0_valid_r <= 1'b0;
    end else begin
      s1_valid_r    <= s0_valid;
      s2_valid_r    <= s1_valid_r;
      hist0_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_r          <= s0;
    s2_r          <= s1_r;
    s2_deleting_r <= i_deleting[s1_sta];
    s2_next_sn_r  <= s1_r.rec.first_sn + SN_W'(s1_r.rec.fresh);
    s2_fwd_near_r <= s2_valid_r && (s2_r.queue == s1_r.queue);
    s2_fwd_far_r  <= hist0_valid_r && (hist0_queue_r == s1_r.queue);
    hist0_queue_r <= s2_r.queue;
    hist0_data_r  <= entry_nxt;
    hist1_data_r  <= hist0_data_r;
  end

  // ==========================================================================
  // Modify
  // ==========================================================================

  win_entry_t               entry;
  logic                     op_ok;
  logic                     match_wait;
  logic                     busy_event;
  logic                     busy_value;
  logic                     bar_pending;
  logic       [N_RADIO-1:0] bar_full;
  logic       [N_RADIO-1:0] bar_push;
  logic       [N_RADIO-1:0] stack_push;
  logic                     stack_pop;
  logic       [N_RADIO-1:0] owed_add;
  logic       [N_RADIO-1:0] owed_drop;
  logic       [N_RADIO-1:0] owed_some;
  logic       [RADIO_W-1:0] bar_radio;
  logic       [RADIO_W-1:0] pop_radio;
  bar_t                     bar_data;
  logic       [ WINC_W-1:0] win_code;

  always_comb begin
    entry = ram_rd_data;
    if (s2_fwd_near_r) begin
      entry = hist0_data_r;
    end else if (s2_fwd_far_r) begin
      entry = hist1_data_r;
    end
  end

  assign win_code = winc_rd_data[s2_id.tid*WINC_W+:WINC_W];

  always_comb begin
    entry_nxt   = entry;
    op_ok       = 1'b0;
    match_wait  = 1'b0;
    busy_event  = 1'b0;
    busy_value  = 1'b0;
    bar_pending = 1'b0;
    bar_push    = '0;
    bar_data    = '0;
    stack_push  = '0;
    stack_pop   = 1'b0;
    owed_add    = '0;
    owed_drop   = '0;
    bar_radio   = entry.last_radio;
    pop_radio   = RADIO_W'(s2_r.source);

    if (s2_valid_r) begin
      case (s2_r.op)
        OP_OPEN, OP_TAKE: begin
          op_ok = !entry.busy && ((s2_r.op == OP_TAKE) || !s2_deleting_r);
          if (op_ok) begin
            entry_nxt.busy = 1'b1;
            busy_event     = 1'b1;
            busy_value     = 1'b1;
          end
        end

        OP_STORE: begin
          entry_nxt.inflight   = 1'b1;
          entry_nxt.last_radio = s2_r.rec.radio;
          entry_nxt.radio      = s2_r.rec.radio;
          entry_nxt.tag        = s2_r.rec.tag;
          entry_nxt.expired    = s2_r.rec.expired;
          entry_nxt.retries    = s2_r.rec.retries;
          entry_nxt.fresh      = s2_r.rec.fresh;
          entry_nxt.first_sn   = s2_r.rec.first_sn;
          entry_nxt.estimate   = s2_r.rec.estimate;
          entry_nxt.next_sn    = s2_next_sn_r;
        end

        OP_RELEASE: begin
          entry_nxt.busy = 1'b0;
          busy_event     = 1'b1;
        end

        OP_MATCH: begin
          op_ok = entry.inflight && (entry.radio == s2_r.source) && (entry.tag == s2_r.rec.tag);
          match_wait = !op_ok && s2_r.unrecorded;
          if (op_ok) begin
            entry_nxt.inflight = 1'b0;
          end
        end

        // A flush drops the owed request but cannot unlink the queue, so its
        // links stay behind and are popped later with nothing to send.
        OP_END: begin
          if (s2_r.end_op.flush) begin
            entry_nxt.ssn      = '0;
            entry_nxt.next_sn  = '0;
            entry_nxt.pending  = 1'b0;
            entry_nxt.inflight = 1'b0;
            owed_drop          = N_RADIO'(entry.pending) << entry.bar_radio;
          end else begin
            entry_nxt.ssn = s2_r.end_op.ssn_found ? s2_r.end_op.ssn : entry.next_sn;
            bar_pending   = entry.pending || s2_r.end_op.pending;
            // A new request waits when its radio's queue is full or other
            // requests are owed there. An owed one keeps its place and radio.
            for (int r = 0; r < N_RADIO; r++) begin
              if (bar_pending && !entry.pending && (bar_radio == RADIO_W'(r))) begin
                if (!bar_full[r] && !owed_some[r]) begin
                  bar_push[r] = 1'b1;
                end else begin
                  owed_add[r]         = 1'b1;
                  entry_nxt.bar_radio = bar_radio;
                  if (!entry.listed[r]) begin
                    stack_push[r]       = 1'b1;
                    entry_nxt.listed[r] = 1'b1;
                    entry_nxt.bottom[r] = !stack_some_r[r];
                    entry_nxt.below[r]  = stack_top_r[r];
                  end
                end
              end
            end
            entry_nxt.pending = bar_pending && (bar_push == '0);
            bar_data.sta = s2_id.sta;
            bar_data.tid = s2_id.tid;
            bar_data.ssn = entry_nxt.ssn;
          end
          entry_nxt.busy = 1'b0;
          busy_event     = 1'b1;
        end

        // Room was checked at issue. A link left by a flush sends nothing.
        OP_BAR: begin
          entry_nxt.listed[pop_radio] = 1'b0;
          stack_pop                   = 1'b1;
          if (entry.pending && (entry.bar_radio == pop_radio)) begin
            entry_nxt.pending    = 1'b0;
            bar_push[pop_radio]  = 1'b1;
            owed_drop[pop_radio] = 1'b1;
          end
          bar_data.sta = s2_id.sta;
          bar_data.tid = s2_id.tid;
          bar_data.ssn = entry.ssn;
        end

        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================

  logic      [  N_CTX-1:0] open_done;
  logic      [N_RADIO-1:0] match_done;
  open_rsp_t               open_rsp;

  always_comb begin
    open_done  = '0;
    match_done = '0;
    for (int c = 0; c < N_CTX; c++) begin
      open_done[c] = s2_valid_r && (s2_r.op == OP_OPEN) && (s2_r.source == 2'(c));
    end
    for (int r = 0; r < N_RADIO; r++) begin
      match_done[r] = s2_valid_r && (s2_r.op == OP_MATCH) && (s2_r.source == 2'(r));
    end
  end

  always_comb begin
    open_rsp         = o_open_rsp[0];
    open_rsp.ssn     = entry.ssn;
    open_rsp.next_sn = entry.next_sn;
    open_rsp.win     = win_code;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_open_rsp_valid <= '0;
      o_match_done     <= '0;
      o_take_done      <= 1'b0;
      o_busy_valid     <= 1'b0;
    end else begin
      o_open_rsp_valid <= open_done;
      o_match_done     <= match_done;
      o_take_done  <= s2_valid_r && (s2_r.op == OP_TAKE);
      o_busy_valid <= busy_event;
    end
  end

  always_ff @(posedge i_clk) begin
    o_open_ok  <= {N_CTX{op_ok}};
    o_open_rsp <= {N_CTX{open_rsp}};
    o_match_ok             <= op_ok;
    o_match_wait           <= match_wait;
    o_match_batch.expired  <= entry.expired;
    o_match_batch.retries  <= entry.retries;
    o_match_batch.fresh    <= entry.fresh;
    o_match_batch.first_sn <= entry.first_sn;
    o_match_batch.estimate <= entry.estimate;
    o_match_next_sn        <= entry.next_sn;
    o_take_ok              <= op_ok;
    o_busy_queue           <= s2_r.queue;
    o_busy                 <= busy_value;
  end

  // ==========================================================================
  // BlockAckReq queues
  // ==========================================================================

  // Waiting requests, one stack per radio, linked through the window entries.
  // A pop is issued only with no walk end in the pipeline, so a push never
  // moves the top under a pop in flight, and the radio's queue has room.
  localparam int OWED_W = $clog2(N_QUEUE + 1);

  logic [N_RADIO-1:0]             bar_popping;
  logic [N_RADIO-1:0]             bar_request;
  logic                           end_ahead;
  logic [N_RADIO-1:0][OWED_W-1:0] owed_count_r;

  assign end_ahead = (s1_valid_r && s1_r.op == OP_END) || (s2_valid_r && s2_r.op == OP_END);

  always_comb begin
    for (int r = 0; r < N_RADIO; r++) begin
      bar_popping[r] = (s1_valid_r && s1_r.op == OP_BAR && s1_r.source == 2'(r))
                    || (s2_valid_r && s2_r.op == OP_BAR && s2_r.source == 2'(r));
      bar_request[r] = stack_some_r[r] && !bar_full[r] && !bar_popping[r];
    end
  end

  always_comb begin
    bar_grant = '0;
    if (init_done_r && !open_issue && !i_end_valid && !i_take_valid && !end_ahead) begin
      for (int r = N_RADIO - 1; r >= 0; r--) begin
        if (bar_request[r]) begin
          bar_grant = N_RADIO'(1) << r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stack_some_r <= '0;
    end else begin
      for (int r = 0; r < N_RADIO; r++) begin
        if (stack_push[r]) begin
          stack_some_r[r] <= 1'b1;
        end else if (stack_pop && pop_radio == RADIO_W'(r) && entry.bottom[r]) begin
          stack_some_r[r] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < N_RADIO; r++) begin
      if (stack_push[r]) begin
        stack_top_r[r] <= s2_r.queue;
      end else if (stack_pop && pop_radio == RADIO_W'(r)) begin
        stack_top_r[r] <= entry.below[r];
      end
    end
  end

  // Owed requests per radio, links left by a flush not counted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_count_r <= '0;
    end else begin
      for (int r = 0; r < N_RADIO; r++) begin
        if (owed_add[r]) begin
          owed_count_r[r] <= owed_count_r[r] + 1'b1;
        end else if (owed_drop[r]) begin
          owed_count_r[r] <= owed_count_r[r] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r < N_RADIO; r++) begin
      owed_some[r] = (owed_count_r[r] != '0);
    end
  end

  for (genvar r = 0; r < N_RADIO; r++) begin : g_bar
    logic       bar_empty;
    logic [1:0] bar_count_unused;

    aud_fifo #(
        .DEPTH(2),
        .WIDTH($bits(bar_t))
    ) u_bar_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (bar_push[r]),
        .i_data (bar_data),
        .o_full (bar_full[r]),
        .i_pop  (i_bar_ready[r] && !bar_empty),
        .o_data (o_bar[r]),
        .o_empty(bar_empty),
        .o_count(bar_count_unused)
    );

    assign o_bar_valid[r] = !bar_empty;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Context protocol: open, response, then one record after a success
  typedef enum logic [1:0] {
    CTX_IDLE,
    CTX_OPENING,
    CTX_HOLDING
  } ctx_state_e;

  ctx_state_e ctx_state_r  [N_CTX];
  ctx_state_e ctx_state_nxt[N_CTX];

  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      ctx_state_nxt[c] = ctx_state_r[c];
      if (!i_rst_n) begin
        ctx_state_nxt[c] = CTX_IDLE;
      end else if (o_open_ready[c] && i_open_valid[c]) begin
        ctx_state_nxt[c] = CTX_OPENING;
      end else if (o_open_rsp_valid[c]) begin
        ctx_state_nxt[c] = o_open_ok[c] ? CTX_HOLDING : CTX_IDLE;
      end else if (o_rec_ready[c] && i_rec_valid[c]) begin
        ctx_state_nxt[c] = CTX_IDLE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ctx_state_r <= ctx_state_nxt;
  end

  for (genvar c = 0; c < N_CTX; c++) begin : g_ctx_check
    a_open_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_open_valid[c] && !o_open_ready[c] |=> i_open_valid[c] && $stable(
        i_open_queue[c]
    ))
    else $error("aud_bat_win: open %0d changed before ready", c);

    a_rec_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rec_valid[c] && !o_rec_ready[c] |=> i_rec_valid[c] && $stable(
        i_rec[c]
    ))
    else $error("aud_bat_win: record %0d changed before ready", c);

    a_open_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_open_valid[c] && o_open_ready[c] |-> ctx_state_r[c] == CTX_IDLE)
    else $error("aud_bat_win: context %0d opened twice", c);

    a_rec_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rec_valid[c] && o_rec_ready[c] |-> ctx_state_r[c] == CTX_HOLDING)
    else $error("aud_bat_win: record from context %0d without an open", c);

    a_rec_queue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rec_valid[c] && c < N_RADIO |-> i_rec[c].radio == RADIO_W'(c))
    else $error("aud_bat_win: record of lane %0d names another radio", c);
  end

  for (genvar r = 0; r < N_RADIO; r++) begin : g_match_check
    a_lane_open_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_open_ready[r] && i_open_valid[r] |-> !lane_open_r[r])
    else $error("aud_bat_win: lane %0d opened while its open is unrecorded", r);

    a_lane_rec_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_rec_ready[r] && i_rec_valid[r] |-> lane_open_r[r])
    else $error("aud_bat_win: record of lane %0d without an open", r);

    a_match_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_match_valid[r] && !o_match_grant[r] |=> i_match_valid[r] && $stable(
        i_match_queue[r]
    ))
    else $error("aud_bat_win: lookup %0d changed before grant", r);
  end

  a_take_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take_valid && !o_take_grant |=> i_take_valid && $stable(
      i_take_queue
  ))
  else $error("aud_bat_win: take changed before grant");

  a_end_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_end_valid && !o_end_grant |=> i_end_valid && $stable(
      i_end
  ))
  else $error("aud_bat_win: walk end changed before grant");

  a_one_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_end_grant, o_take_grant, bar_grant, o_match_grant, open_grant, o_rec_ready}
  ))
  else $error("aud_bat_win: two operations issued in one cycle");

  a_open_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_waiting != '0 |-> s0_valid && s0.op == OP_OPEN && $onehot(open_grant))
  else $error("aud_bat_win: operation issued ahead of a taken open");

  a_open_held_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (open_held_r & i_open_valid) == '0)
  else $error("aud_bat_win: open offered while the context's last one is held");

  a_bar_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bar_push & bar_full) == '0 && $onehot0(
      bar_push
  ))
  else $error("aud_bat_win: BlockAckReq pushed into a full queue");

  a_bar_pop_top :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stack_pop |-> entry.listed[pop_radio] && stack_some_r[pop_radio]
                    && stack_top_r[pop_radio] == s2_r.queue)
  else $error("aud_bat_win: pop of queue %0h not on top of its stack", s2_r.queue);

  a_bar_push_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stack_push != '0 |-> $onehot(stack_push) && (entry.listed & stack_push) == '0)
  else $error("aud_bat_win: queue %0h pushed twice on one stack", s2_r.queue);

  a_bar_owed_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && entry.pending |-> entry.listed[entry.bar_radio])
  else $error("aud_bat_win: request owed by queue %0h on no stack", s2_r.queue);

  a_bar_owed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && s2_r.op == OP_END && entry.pending |-> (bar_push | owed_add) == '0)
  else $error("aud_bat_win: queue %0h owes a second request", s2_r.queue);

  for (genvar r = 0; r < N_RADIO; r++) begin : g_owed_check
    a_owed_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (owed_add[r] -> owed_count_r[r] != OWED_W'(N_QUEUE))
        && (owed_drop[r] -> owed_some[r]) && !(owed_add[r] && owed_drop[r]))
    else $error("aud_bat_win: owed count of radio %0d out of range", r);

    a_owed_on_stack :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_some[r] |-> stack_some_r[r])
    else $error("aud_bat_win: requests owed on radio %0d with its stack empty", r);
  end

  a_no_issue_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done_r |-> !s0_valid && !local_push)
  else $error("aud_bat_win: operation during the reset sweep");

  a_no_sta_wr_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> !i_sta_wr_valid)
  else $error("aud_bat_win: station commit during the reset sweep");

  // Busy is set only when clear, and cleared only when set
  a_busy_set_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && (s2_r.op == OP_OPEN || s2_r.op == OP_TAKE) && entry_nxt.busy
      |-> !entry.busy || !op_ok)
  else $error("aud_bat_win: busy set twice");

  a_store_holds_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && s2_r.op == OP_STORE |-> entry.busy && !entry.inflight)
  else $error("aud_bat_win: batch record for queue %0h without busy or over a batch", s2_r.queue);

  a_release_holds_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && (s2_r.op == OP_RELEASE || s2_r.op == OP_END)
      |-> entry.busy && !entry.inflight)
  else $error("aud_bat_win: busy cleared on queue %0h not held", s2_r.queue);

  a_busy_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_busy_valid))
  else $error("aud_bat_win: busy event unknown");

  a_rec_local_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) local_push |-> !local_full)
  else $error("aud_bat_win: local completion queue overflow");

  // One holder per queue over every context, the flush included
  bit held_r[N_QUEUE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '{default: 1'b0};
    end else if (o_busy_valid) begin
      held_r[o_busy_queue] <= o_busy;
    end
  end

  a_busy_one_holder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_busy_valid && o_busy |-> !held_r[o_busy_queue])
  else $error("aud_bat_win: queue %0h opened while held", o_busy_queue);

  a_open_sets_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_open_rsp_valid & o_open_ok) != '0 || (o_take_done && o_take_ok) |-> o_busy_valid && o_busy)
  else $error("aud_bat_win: successful open without a busy event");

  a_end_clears_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_end_grant |-> ##3 o_busy_valid && !o_busy && o_busy_queue == $past(
      i_end.queue, 3
  ))
  else $error("aud_bat_win: walk end without a busy clear three cycles later");
`endif

endmodule
