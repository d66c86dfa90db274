// ============================================================================
// aud_agg_sweep.sv  Aging sweep over every station-TID queue
// ============================================================================

module aud_agg_sweep
  import aud_pkg::*;
  import aud_agg_pkg::*;
#(
    parameter int PEEK_DEPTH = 8
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_init_done,
    input ac_cfg_t [  N_AC-1:0] i_ac_cfg,
    input logic    [STAN_W-1:0] i_num_sta,
    input logic    [  TS_W-1:0] i_now_tu,
    input logic    [  TS_W-1:0] i_lead_tu,

    // Queue-state peeks
    output logic   o_peek_valid,
    input  logic   i_peek_ready,
    output queue_t o_peek_queue,
    input  logic   i_peek_valid,
    input  peek_t  i_peek,

    // Scheduler posts, skipped heads and withheld heads
    input  logic                 i_post_valid,
    input  queue_t               i_post_queue,
    input  logic   [N_RADIO-1:0] i_skip_valid,
    input  queue_t [N_RADIO-1:0] i_skip_queue,
    input  logic   [N_RADIO-1:0] i_lane_rec,
    output logic                 o_pend_valid,
    output logic   [  STA_W-1:0] o_pend_sta,

    // Window open and batch record
    output logic       o_open_valid,
    input  logic       i_open_ready,
    output queue_t     o_open_queue,
    input  logic       i_open_rsp_valid,
    input  logic       i_open_ok,
    // The sweep sends no MPDU and needs only next_sn of the open.
    // verilator lint_off UNUSEDSIGNAL
    input  open_rsp_t  i_open_rsp,
    // verilator lint_on UNUSEDSIGNAL
    output logic       o_rec_valid,
    input  logic       i_rec_ready,
    output batch_rec_t o_rec,

    // Buffer reader
    output logic     o_rd_open_valid,
    input  logic     i_rd_open_ready,
    output queue_t   o_rd_open_queue,
    input  logic     i_rd_info_valid,
    input  rd_info_t i_rd_info,
    input  logic     i_rd_valid,
    output logic     o_rd_ready,
    input  rd_beat_t i_rd_beat,
    output logic     o_commit_valid,
    input  logic     i_commit_ready,
    output commit_t  o_commit,

    // Expired marks
    output logic  o_mark_valid,
    input  logic  i_mark_ready,
    output ptr_t  o_mark_ptr,
    output slot_t o_mark_slot
);

  localparam int PCW = $clog2(PEEK_DEPTH + 1);
  localparam int REFUSE_GAP = 64;  // cycles without forced peeks after a refusal
  localparam int GAP_W = $clog2(REFUSE_GAP);
  localparam int PEEK_W = $bits(peek_t);

  typedef enum logic [2:0] {
    W_IDLE    = 3'd0,
    W_OPEN    = 3'd1,
    W_RSP     = 3'd2,
    W_RD_OPEN = 3'd3,
    W_SCAN    = 3'd4,
    W_COMMIT  = 3'd5,
    W_REC     = 3'd6
  } visit_state_e;

  // Peek issue
  logic                       peek_load;
  logic         [    PCW-1:0] inflight_r;
  queue_t                     next_r;
  logic         [  STA_W-1:0] last_sta_r;
  logic                       post_valid;
  queue_t                     post_queue;
  logic                       post_take;
  logic                       queue_full;
  logic                       queue_empty;
  logic         [    PCW-1:0] queue_count;
  queue_t                     queue_head;
  logic                       rsp_full;
  logic                       rsp_empty;
  logic         [    PCW-1:0] rsp_count;
  logic         [ PEEK_W-1:0] rsp_head;

  // Head judgement
  logic                       pop;
  logic                       e1_valid_r;
  queue_t                     e1_queue_r;
  logic                       e1_forced_r;
  logic         [N_RADIO-1:0] skip_held_r;
  logic         [N_RADIO-1:0] skip_ready_r;
  queue_t       [N_RADIO-1:0] skip_queue_r;
  logic         [N_RADIO-1:0] skip_pick;
  logic                       force_post;
  queue_t                     force_post_queue;
  logic                       force_valid;
  logic                       force_ready;
  logic         [  GAP_W-1:0] force_gap_r;
  queue_t                     force_queue;
  logic                       force_take;
  logic                       last_forced_r;
  logic                       last_ahead_r;
  logic                       post_ready;
  logic                       peek_forced_r;
  logic                       head_forced;
  logic                       e1_backlog_r;
  logic                       e1_lossless_r;
  logic                       e1_both_r;
  logic         [ LIFE_W-1:0] e1_lifetime_r;
  logic         [   TS_W-1:0] e1_age_r;
  logic         [   TS_W-1:0] e1_lead_age_r;
  logic         [   TS_W-1:0] e1_send_age_r;
  logic                       e1_behind_r;
  logic                       e1_floor_valid_r;
  logic                       e1_floor_none_r;
  logic         [   TS_W-1:0] e1_floor_age_r;
  logic                       e1_move;
  logic                       e2_valid_r;
  queue_t                     e2_queue_r;
  logic                       e2_open_r;
  logic                       e2_forced_r;
  logic                       e2_pend_r;
  logic                       e2_marked_r;
  logic                       e2_stall;
  logic                       e2_fire;
  logic                       e2_open;
  logic         [  PCW+1:0]   stale_left_r;
  queue_t                     stale_queue_r;
  peek_t                      peek;
  head_t                      head;
  logic         [ LIFE_W-1:0] lifetime;
  logic                       aged;
  logic                       expired_head;
  logic                       withheld;
  logic                       overdue_behind;
  logic                       floor_passed;

  // Visit
  visit_state_e               state_r;
  queue_t                     queue_r;
  logic                       forced_r;
  logic                       marked_r;
  logic                       refused;
  logic         [ LIFE_W-1:0] lifetime_r;
  logic         [   SN_W-1:0] next_sn_r;
  logic         [   TS_W-1:0] open_tu_r;
  logic                       have_info_r;
  logic                       last_in_r;
  logic                       stop_r;

  // Expired prefix
  logic                       in_prefix_r;
  logic         [MPDUN_W-1:0] used_retries_r;
  logic         [MPDUN_W-1:0] used_fresh_r;
  logic         [  EXP_W-1:0] expired_r;
  ptr_t                       last_new_r;
  logic                       floor_found_r;
  logic         [   TS_W-1:0] floor_ts_r;

  // Beat stage
  logic                       beat_valid_r;
  ptr_t                       beat_ptr_r;
  logic                       beat_retry_r;
  slot_t                      beat_slot_r;
  logic         [   TS_W-1:0] age_r;
  logic                       overdue;
  logic                       expired;
  logic                       take;
  logic                       need_mark;
  logic                       young;
  logic                       beat_go;
  logic                       accept;
  logic                       scan_done;

  // ==========================================================================
  // Peek issue
  // ==========================================================================

  aud_agg_post u_post (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_post_valid(i_post_valid),
      .i_post_queue(i_post_queue),
      .o_valid     (post_valid),
      .o_queue     (post_queue),
      .i_take      (post_take)
  );

  // A lane that skips a head marked by an earlier pass forces a visit, which
  // releases the head whatever LIFETIME is now. The skip waits for the lane's
  // record, so the visit does not find the queue still busy with the lane's
  // own open.
  //
  // A refused forced visit is posted again and forced peeks pause for
  // REFUSE_GAP cycles. The queue is busy, which always ends, or its station is
  // being deleted, which empties it.
  assign refused = (state_r == W_RSP) && i_open_rsp_valid && !i_open_ok && forced_r;

  // Post port, refusal first. A ready skip can wait, because its lane skips
  // again only after a new open and read.
  always_comb begin
    skip_pick = '0;
    for (int r = N_RADIO - 1; r >= 0; r--) begin
      if (skip_ready_r[r]) begin
        skip_pick = N_RADIO'(1) << r;
      end
    end
    if (refused) begin
      skip_pick = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skip_held_r  <= '0;
      skip_ready_r <= '0;
    end else begin
      for (int r = 0; r < N_RADIO; r++) begin
        if (i_skip_valid[r]) begin
          skip_held_r[r] <= 1'b1;
        end else if (i_lane_rec[r]) begin
          skip_held_r[r] <= 1'b0;
        end

        if (skip_held_r[r] && i_lane_rec[r]) begin
          skip_ready_r[r] <= (skip_queue_r[r][QUEUE_W-1:TID_W] <= last_sta_r);
        end else if (skip_pick[r]) begin
          skip_ready_r[r] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < N_RADIO; r++) begin
      if (i_skip_valid[r]) begin
        skip_queue_r[r] <= i_skip_queue[r];
      end
    end
  end

  always_comb begin
    force_post       = refused || (skip_pick != '0);
    force_post_queue = queue_r;
    for (int r = 0; r < N_RADIO; r++) begin
      if (skip_pick[r]) begin
        force_post_queue = skip_queue_r[r];
      end
    end
  end

  // Forced visits, one flag per queue
  aud_agg_post u_force (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_post_valid(force_post),
      .i_post_queue(force_post_queue),
      .o_valid     (force_valid),
      .o_queue     (force_queue),
      .i_take      (force_take)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      force_gap_r <= '0;
    end else if (refused) begin
      force_gap_r <= GAP_W'(REFUSE_GAP - 1);
    end else if (force_gap_r != '0) begin
      force_gap_r <= force_gap_r - 1'b1;
    end
  end

  // A forced or posted peek is always followed by a peek of the pass, and
  // forced and posted peeks take turns. Posts can come as fast as the sweep
  // visits them, and the pass would otherwise stop for as long as they last.
  assign force_ready = force_valid && (force_gap_r == '0) && !last_ahead_r
                     && !(last_forced_r && post_valid);
  assign post_ready = post_valid && !last_ahead_r && !force_ready;

  // One peek per cycle. Every peek in flight has room in both FIFOs, because
  // a response pulse cannot wait.
  assign peek_load = i_init_done && (!o_peek_valid || i_peek_ready)
                   && (inflight_r != PCW'(PEEK_DEPTH));
  assign force_take = peek_load && force_ready;
  assign post_take = peek_load && post_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_peek_valid  <= 1'b0;
      inflight_r    <= '0;
      next_r        <= '0;
      last_forced_r <= 1'b0;
      last_ahead_r  <= 1'b0;
    end else begin
      if (peek_load) begin
        o_peek_valid <= 1'b1;
        last_ahead_r <= force_ready || post_ready;
        if (force_ready || post_ready) begin
          last_forced_r <= force_ready;
        end
      end else if (i_peek_ready) begin
        o_peek_valid <= 1'b0;
      end
      inflight_r <= inflight_r + PCW'(peek_load) - PCW'(pop);
      if (peek_load && !post_ready && !force_ready) begin
        if (next_r[TID_W-1:0] == '1 && next_r[QUEUE_W-1:TID_W] >= last_sta_r) begin
          next_r <= '0;
        end else begin
          next_r <= next_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    last_sta_r <= STA_W'(i_num_sta - 1'b1);
    if (peek_load) begin
      o_peek_queue  <= force_ready ? force_queue : post_ready ? post_queue : next_r;
      peek_forced_r <= force_ready;
    end
  end

  aud_fifo #(
      .DEPTH(PEEK_DEPTH),
      .WIDTH(QUEUE_W + 1)
  ) u_queue_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (o_peek_valid && i_peek_ready),
      .i_data ({peek_forced_r, o_peek_queue}),
      .o_full (queue_full),
      .i_pop  (pop),
      .o_data ({head_forced, queue_head}),
      .o_empty(queue_empty),
      .o_count(queue_count)
  );

  aud_fifo #(
      .DEPTH(PEEK_DEPTH),
      .WIDTH(PEEK_W)
  ) u_rsp_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_peek_valid),
      .i_data (i_peek),
      .o_full (rsp_full),
      .i_pop  (pop),
      .o_data (rsp_head),
      .o_empty(rsp_empty),
      .o_count(rsp_count)
  );

  // ==========================================================================
  // Head judgement
  // ==========================================================================

  assign peek     = peek_t'(rsp_head);
  assign head     = (peek.retries != '0) ? peek.retry_head : peek.send_head;
  assign lifetime = i_ac_cfg[tid_to_ac(queue_head[TID_W-1:0])].lifetime;

  assign e2_stall = e2_valid_r && e2_open && (state_r != W_IDLE);
  assign e2_fire  = e2_valid_r && !e2_stall;
  assign e1_move  = e1_valid_r && !e2_stall;
  assign pop      = !rsp_empty && (!e1_valid_r || e1_move);

  // E1: ages of the head and of the send-pointer frame
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e1_valid_r <= 1'b0;
    end else if (pop) begin
      e1_valid_r <= 1'b1;
    end else if (e1_move) begin
      e1_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      e1_queue_r    <= queue_head;
      e1_forced_r   <= head_forced;
      e1_backlog_r  <= (peek.retries != '0) || (peek.fresh != '0);
      e1_lossless_r <= head.lossless;
      e1_both_r     <= (peek.retries != '0) && (peek.fresh != '0);
      e1_lifetime_r <= lifetime;
      e1_age_r      <= i_now_tu - head.ts;
      e1_lead_age_r <= i_lead_tu - head.ts;
      e1_send_age_r <= i_now_tu - peek.send_head.ts;
      e1_behind_r      <= (peek.retries != '0 && peek.fresh != '0)
                        || (peek.retries[DESCN_W-1:1] != '0) || (peek.fresh[DESCN_W-1:1] != '0);
      e1_floor_valid_r <= peek.floor_valid;
      e1_floor_none_r  <= peek.floor_none;
      e1_floor_age_r   <= i_now_tu - peek.floor_ts;
    end
  end

  // E2: what the queue needs. A lossless head hides the frames behind it.
  // The last scan left a floor, the time stamp below which every data frame
  // is marked, so the queue is opened only when frames lie behind the head,
  // the head or the send-pointer frame is older than the lifetime, and the
  // floor is too or is missing.
  assign aged = e1_backlog_r && (e1_lifetime_r != '0);
  assign expired_head = aged && !e1_lossless_r && (e1_age_r > TS_W'(e1_lifetime_r));
  assign withheld = aged && !e1_lossless_r && (e1_lead_age_r > TS_W'(e1_lifetime_r));
  assign floor_passed = !e1_floor_valid_r
                      || (!e1_floor_none_r && e1_floor_age_r > TS_W'(e1_lifetime_r));
  assign overdue_behind = aged && e1_lossless_r && e1_behind_r && floor_passed
                        && ((e1_age_r > TS_W'(e1_lifetime_r))
                            || (e1_both_r && e1_send_age_r > TS_W'(e1_lifetime_r)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e2_valid_r <= 1'b0;
    end else if (e1_move) begin
      e2_valid_r <= 1'b1;
    end else if (e2_fire) begin
      e2_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (e1_move) begin
      e2_queue_r  <= e1_queue_r;
      e2_open_r   <= expired_head || overdue_behind || (e1_forced_r && e1_backlog_r);
      e2_forced_r <= e1_forced_r;
      e2_pend_r   <= withheld && !expired_head;
      e2_marked_r <= e1_floor_valid_r && e1_floor_none_r;
    end
  end

  // Peeks taken before a visit's commit show the queue as it was, so they do
  // not open it again. A forced one is dropped too, because the visit has
  // released the marked head that the lane skipped.
  assign e2_open = e2_open_r && !(stale_left_r != '0 && e2_queue_r == stale_queue_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_left_r <= '0;
    end else if (o_commit_valid && i_commit_ready) begin
      stale_left_r <= (PCW + 2)'(queue_count) + (PCW + 2)'(e1_valid_r) + (PCW + 2)'(e2_valid_r)
                    - (PCW + 2)'(e2_fire);
    end else if (e2_fire && stale_left_r != '0) begin
      stale_left_r <= stale_left_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_commit_valid && i_commit_ready) begin
      stale_queue_r <= queue_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pend_valid <= 1'b0;
    end else begin
      o_pend_valid <= e2_fire && e2_pend_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (e2_fire) begin
      o_pend_sta <= e2_queue_r[QUEUE_W-1:TID_W];
    end
  end

  // ==========================================================================
  // Visit sequence
  // ==========================================================================

  assign o_open_valid = (state_r == W_OPEN);
  assign o_open_queue = queue_r;
  assign o_rd_open_valid = (state_r == W_RD_OPEN);
  assign o_rd_open_queue = queue_r;
  assign o_commit_valid = (state_r == W_COMMIT) && !o_mark_valid;
  assign o_rec_valid = (state_r == W_REC);

  assign scan_done = (state_r == W_SCAN) && have_info_r && ((last_in_r && !beat_valid_r) || stop_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= W_IDLE;
      have_info_r <= 1'b0;
    end else begin
      case (state_r)
        W_IDLE: begin
          if (e2_valid_r && e2_open) begin
            state_r <= W_OPEN;
          end
        end

        W_OPEN: begin
          if (i_open_ready) begin
            state_r <= W_RSP;
          end
        end

        W_RSP: begin
          if (i_open_rsp_valid) begin
            state_r <= i_open_ok ? W_RD_OPEN : W_IDLE;
          end
        end

        W_RD_OPEN: begin
          have_info_r <= i_rd_info_valid;
          if (i_rd_open_ready) begin
            state_r <= W_SCAN;
          end
        end

        W_SCAN: begin
          if (i_rd_info_valid) begin
            have_info_r <= 1'b1;
          end
          if (scan_done) begin
            state_r <= W_COMMIT;
          end
        end

        W_COMMIT: begin
          if (o_commit_valid && i_commit_ready) begin
            state_r <= W_REC;
          end
        end

        W_REC: begin
          if (i_rec_ready) begin
            state_r <= W_IDLE;
          end
        end

        default: state_r <= W_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == W_IDLE && e2_valid_r && e2_open) begin
      queue_r    <= e2_queue_r;
      forced_r   <= e2_forced_r;
      marked_r   <= e2_marked_r;
      lifetime_r <= i_ac_cfg[tid_to_ac(e2_queue_r[TID_W-1:0])].lifetime;
      open_tu_r  <= i_now_tu;
    end
    if (state_r == W_RSP && i_open_rsp_valid) begin
      next_sn_r <= i_open_rsp.next_sn;
    end
  end

  // ==========================================================================
  // Beat scan
  // ==========================================================================

  // New frames are in admission order, so the scan stops at the first new
  // data frame that is neither released nor overdue. A marked frame that is
  // no longer overdue ends it as well. Overdue frames past the 64 released
  // are read again at every visit, because a later one may be unmarked. An
  // empty snapshot has no last beat, so the info alone ends the scan.
  //
  // A queue peeked with an empty floor had every data frame marked, so the
  // visit stops at the first frame it does not release and leaves the floor
  // to the queue state. Otherwise a queue of marked runs between management
  // frames would be read whole once per run.
  assign accept = i_rd_valid && o_rd_ready;
  assign o_rd_ready = (state_r == W_SCAN) && !last_in_r && !stop_r
                    && (!beat_valid_r || !(need_mark && o_mark_valid));

  assign overdue   = (beat_slot_r.cls == CLASS_DATA) && (lifetime_r != '0)
                   && (age_r > TS_W'(lifetime_r));
  assign expired = (beat_slot_r.cls == CLASS_DATA) && (beat_slot_r.expired || overdue);
  assign take = in_prefix_r && expired && (expired_r != EXP_W'(SWEEP_MAX));
  assign need_mark = !take && overdue && !beat_slot_r.expired;
  assign young = !beat_retry_r && (beat_slot_r.cls == CLASS_DATA) && !overdue && !take;

  // Floor: the first data frame kept and not overdue. Retries come in
  // admission order ahead of new frames, so none kept behind it is older.
  // With none, frames admitted from the open on are the only candidates.
  always_ff @(posedge i_clk) begin
    if (state_r == W_RD_OPEN) begin
      floor_found_r <= 1'b0;
      floor_ts_r    <= open_tu_r;
    end else if (beat_go && !floor_found_r && (beat_slot_r.cls == CLASS_DATA) && !overdue
                 && !take) begin
      floor_found_r <= 1'b1;
      floor_ts_r    <= beat_slot_r.ts;
    end
  end

  assign beat_go   = beat_valid_r && !stop_r && (state_r == W_SCAN)
                   && !(need_mark && o_mark_valid && !i_mark_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == W_RD_OPEN) begin
      beat_valid_r <= 1'b0;
    end else if (accept) begin
      beat_valid_r <= 1'b1;
    end else if (beat_go) begin
      beat_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      beat_ptr_r   <= i_rd_beat.ptr;
      beat_retry_r <= i_rd_beat.retry;
      beat_slot_r  <= i_rd_beat.slot;
      age_r        <= i_now_tu - i_rd_beat.slot.ts;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_prefix_r    <= 1'b1;
      used_retries_r <= '0;
      used_fresh_r   <= '0;
      expired_r      <= '0;
      last_new_r     <= '0;
      last_in_r      <= 1'b0;
      stop_r         <= 1'b0;
    end else if (state_r == W_RD_OPEN) begin
      in_prefix_r    <= 1'b1;
      used_retries_r <= '0;
      used_fresh_r   <= '0;
      expired_r      <= '0;
      last_new_r     <= '0;
      last_in_r      <= i_rd_info_valid && i_rd_info.retries == '0 && i_rd_info.fresh == '0;
      stop_r         <= 1'b0;
    end else begin
      if (i_rd_info_valid && i_rd_info.retries == '0 && i_rd_info.fresh == '0) begin
        last_in_r <= 1'b1;
      end
      if (accept && i_rd_beat.last) begin
        last_in_r <= 1'b1;
      end
      if (beat_go) begin
        if (young || (marked_r && !take)) begin
          stop_r <= 1'b1;
        end
        if (take) begin
          expired_r <= expired_r + 1'b1;
          if (beat_retry_r) begin
            used_retries_r <= used_retries_r + 1'b1;
          end else begin
            used_fresh_r <= used_fresh_r + 1'b1;
            last_new_r   <= beat_ptr_r;
          end
        end else begin
          in_prefix_r <= 1'b0;
        end
      end
    end
  end

  // Mark register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_mark_valid <= 1'b0;
    end else if (beat_go && need_mark) begin
      o_mark_valid <= 1'b1;
    end else if (i_mark_ready) begin
      o_mark_valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_go && need_mark) begin
      o_mark_ptr          <= beat_ptr_r;
      o_mark_slot         <= beat_slot_r;
      o_mark_slot.expired <= 1'b1;
    end
  end

  // ==========================================================================
  // Commit and record
  // ==========================================================================

  always_comb begin
    o_commit             = '0;
    o_commit.floor_valid = !marked_r;
    o_commit.floor_none  = !floor_found_r;
    o_commit.floor_ts    = floor_ts_r;
    o_commit.queue       = queue_r;
    o_commit.retries     = used_retries_r;
    o_commit.fresh       = used_fresh_r;
    o_commit.last_new    = last_new_r;

    o_rec             = '0;
    o_rec.queue       = queue_r;
    o_rec.sweep       = 1'b1;
    o_rec.ac          = tid_to_ac(queue_r[TID_W-1:0]);
    o_rec.expired     = expired_r;
    o_rec.first_sn    = next_sn_r;
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_peek_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_peek_valid && !i_peek_ready |=> o_peek_valid && $stable(
      o_peek_queue
  ))
  else $error("aud_agg_sweep: peek changed before ready");

  a_peek_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_peek_valid |-> rsp_count < queue_count)
  else $error("aud_agg_sweep: peek response with no peek outstanding");

  a_peek_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_peek_valid && rsp_full) && !(o_peek_valid && i_peek_ready && queue_full))
  else $error("aud_agg_sweep: peek FIFO overflow");

  a_peek_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> !queue_empty)
  else $error("aud_agg_sweep: peek response before its queue");

  a_open_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_open_valid && !i_open_ready |=> o_open_valid && $stable(
      o_open_queue
  ))
  else $error("aud_agg_sweep: open changed before ready");

  a_commit_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_commit_valid && !i_commit_ready |=> o_commit_valid && $stable(
      o_commit
  ))
  else $error("aud_agg_sweep: commit changed before ready");

  a_mark_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mark_valid && !i_mark_ready |=> o_mark_valid && $stable(
      {o_mark_ptr, o_mark_slot}
  ))
  else $error("aud_agg_sweep: mark changed before ready");

  a_mark_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mark_valid |-> state_r inside {W_SCAN, W_COMMIT})
  else $error("aud_agg_sweep: mark outside a held queue");

  a_prefix_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) expired_r <= EXP_W'(SWEEP_MAX))
  else $error("aud_agg_sweep: expired prefix over its bound");

  // A lane sends the record of a skipped head before it opens again
  a_skip_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_skip_valid & (skip_held_r | skip_ready_r)) == '0)
  else $error("aud_agg_sweep: skip of a lane whose previous skip is still held");

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_open_rsp_valid |-> state_r == W_RSP)
  else $error("aud_agg_sweep: unexpected open response");

  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !last_in_r)
  else $error("aud_agg_sweep: beat after the last one");
`endif

endmodule
