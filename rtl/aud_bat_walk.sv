// ============================================================================
// aud_bat_walk.sv  Completion and flush walk, release decisions
// ============================================================================

module aud_bat_walk
  import aud_pkg::*;
  import aud_bat_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input ac_cfg_t [N_AC-1:0] i_ac_cfg,

    // Jobs
    input  logic       [N_RADIO-1:0]       i_rx_job_valid,
    output logic       [N_RADIO-1:0]       o_rx_job_take,
    input  rx_job_t    [N_RADIO-1:0]       i_rx_job,
    output logic       [N_RADIO-1:0]       o_rx_free,
    output logic       [ WORD_W-1:0]       o_bitmap_word,
    input  logic       [N_RADIO-1:0][63:0] i_bitmap_data,
    input  logic                           i_local_valid,
    output logic                           o_local_pop,
    input  local_job_t                     i_local,
    input  logic                           i_flush_valid,
    output logic                           o_flush_take,
    input  queue_t                         i_flush_queue,
    output logic                           o_flush_end,

    // Buffer walk
    output logic       o_walk_valid,
    input  logic       i_walk_ready,
    output walk_req_t  o_walk,
    input  logic       i_wbeat_valid,
    output logic       o_wbeat_ready,
    input  walk_beat_t i_wbeat,
    output logic       o_dec_valid,
    input  logic       i_dec_ready,
    output walk_dec_t  o_dec,
    input  logic       i_walk_done,

    // Releases
    output logic  o_rel_valid,
    input  logic  i_rel_ready,
    output cmpl_t o_rel,

    // Walk end
    output logic    o_end_valid,
    input  logic    i_end_grant,
    output end_op_t o_end,

    // Completion side effects
    output logic     o_corr_valid,
    input  logic     i_corr_ready,
    output def_upd_t o_corr,
    output logic     o_cnt_valid,
    input  logic     i_cnt_ready,
    output cnt_evt_t o_cnt,
    output logic     o_occ_valid,
    input  logic     i_occ_ready,
    output occ_dec_t o_occ
);

  localparam int N_SRC = N_RADIO + 2;  // radios, local, flush
  localparam int SRC_LOCAL = N_RADIO;
  localparam int SRC_FLUSH = N_RADIO + 1;
  localparam int FIFO_DEPTH = 8;
  localparam int FIFO_CW = $clog2(FIFO_DEPTH + 1);
  localparam int OUTN_W = MPDUN_W + 2;
  localparam int SIDE_DEPTH = 4;  // corrections and airtime counts
  localparam int SIDE_CW = $clog2(SIDE_DEPTH + 1);

  typedef enum logic [1:0] {
    W_IDLE,
    W_REQUEST,
    W_BEATS,
    W_END
  } walk_state_e;

  // ==========================================================================
  // Job selection
  // ==========================================================================

  walk_state_e                state_r;
  logic        [   N_SRC-1:0] src_request;
  logic        [         7:0] src_pick;
  logic        [         2:0] src_last_r;
  logic                       job_start;
  logic                       walk_over;
  logic                       end_take;
  job_kind_e                  kind_r;
  logic        [ RADIO_W-1:0] radio_r;
  logic        [ RADIO_W-1:0] pick_radio;
  logic        [ N_RADIO-1:0] rx_free;

  always_comb begin
    pick_radio = '0;
    rx_free    = '0;
    for (int r = 0; r < N_RADIO; r++) begin
      if (src_pick[r]) begin
        pick_radio = RADIO_W'(r);
      end
    end
    for (int r = 0; r < N_RADIO; r++) begin
      rx_free[r] = (state_r == W_BEATS) && i_walk_done && (kind_r == JOB_RADIO)
                 && (radio_r == RADIO_W'(r));
    end
  end
  queue_t                     queue_r;
  logic        [   EXP_W-1:0] expired_r;
  logic        [    SN_W-1:0] first_sn_r;
  logic        [    SN_W-1:0] start_sn_r;
  logic        [BMBEAT_W-1:0] beats_r;
  logic        [   AIR_W-1:0] estimate_r;
  logic        [  MEAS_W-1:0] airtime_r;
  logic        [ RETRY_W-1:0] retry_limit_r;
  logic        [    AC_W-1:0] ac_r;
  queue_id_t                  queue_id;

  assign queue_id    = queue_r;
  assign src_request = {i_flush_valid, i_local_valid, i_rx_job_valid};
  assign src_pick    = rr_pick(8'(src_request), src_last_r, N_SRC);
  assign job_start   = ((state_r == W_IDLE) || end_take) && (src_request != '0);

  assign o_rx_job_take = job_start ? src_pick[N_RADIO-1:0] : '0;
  assign o_local_pop   = job_start && src_pick[SRC_LOCAL];
  assign o_flush_take  = job_start && src_pick[SRC_FLUSH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      src_last_r <= 3'(N_SRC - 1);
    end else if (job_start) begin
      src_last_r <= onehot_index(src_pick);
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_start) begin
      expired_r  <= '0;
      first_sn_r <= '0;
      start_sn_r <= '0;
      beats_r    <= '0;
      estimate_r <= '0;
      airtime_r  <= '0;
      radio_r    <= '0;
      if (src_pick[SRC_FLUSH]) begin
        kind_r  <= JOB_FLUSH;
        queue_r <= i_flush_queue;
      end else if (src_pick[SRC_LOCAL]) begin
        kind_r    <= JOB_LOCAL;
        queue_r   <= i_local.queue;
        expired_r <= i_local.expired;
      end else begin
        kind_r <= JOB_RADIO;
        if (src_pick[N_RADIO-1:0] != '0) begin
          radio_r    <= pick_radio;
          queue_r    <= i_rx_job[pick_radio].queue;
          expired_r  <= i_rx_job[pick_radio].batch.expired;
          first_sn_r <= i_rx_job[pick_radio].batch.first_sn;
          start_sn_r <= i_rx_job[pick_radio].start_sn;
          beats_r    <= i_rx_job[pick_radio].beats;
          estimate_r <= i_rx_job[pick_radio].batch.estimate;
          airtime_r  <= i_rx_job[pick_radio].airtime;
        end
      end
    end
  end

  // Retry limit and AC, held for the whole walk
  always_ff @(posedge i_clk) begin
    if (state_r == W_REQUEST) begin
      ac_r          <= tid_to_ac(queue_id.tid);
      retry_limit_r <= i_ac_cfg[tid_to_ac(queue_id.tid)].retry_limit;
    end
  end

  // ==========================================================================
  // Walk sequence
  // ==========================================================================

  logic                   side_busy;
  logic                   end_needs_corr;
  logic                   end_needs_occ;
  logic                   side_push;
  def_upd_t               corr_in;
  cnt_evt_t               cnt_in;
  logic                   corr_empty;
  logic                   corr_full;
  logic     [SIDE_CW-1:0] corr_count_unused;
  logic                   cnt_empty;
  logic                   cnt_full;
  logic     [SIDE_CW-1:0] cnt_count_unused;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= W_IDLE;
    end else begin
      case (state_r)
        W_IDLE: begin
          if (job_start) begin
            state_r <= W_REQUEST;
          end
        end

        W_REQUEST: begin
          if (i_walk_ready) begin
            state_r <= W_BEATS;
          end
        end

        W_BEATS, W_END: begin
          if (end_take) begin
            state_r <= job_start ? W_REQUEST : W_IDLE;
          end else if (walk_over) begin
            state_r <= W_END;
          end
        end

        default: state_r <= W_IDLE;
      endcase
    end
  end

  assign o_walk_valid = (state_r == W_REQUEST);
  assign o_walk.queue = queue_r;
  assign o_walk.mode  = (kind_r == JOB_FLUSH) ? WALK_FLUSH : WALK_COMPLETE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rx_free   <= '0;
      o_flush_end <= 1'b0;
    end else begin
      o_rx_free <= rx_free;
      o_flush_end <= end_take && (kind_r == JOB_FLUSH);
    end
  end

  // ==========================================================================
  // Beat pipeline
  // ==========================================================================

  // Beats pass two stages: bitmap offset, then bitmap word.
  // Ready is granted only while both output FIFOs have room for every beat
  // in flight, so no stage ever stalls.
  typedef struct packed {
    walk_beat_t      beat;
    beat_kind_e      kind;
    logic [SN_W-1:0] sn;
  } beat1_t;

  typedef struct packed {
    beat1_t            head;
    logic              in_map;
    logic              behind;
    logic [WORD_W-1:0] word;
    logic [5:0]        bit_index;
  } beat2_t;

  typedef struct packed {
    beat1_t      head;
    logic        in_map;
    logic        behind;
    logic [5:0]  bit_index;
    logic [63:0] word_data;
  } beat3_t;

  logic                 take_beat;
  logic   [ OUTN_W-1:0] out_index_r;
  logic   [   SN_W-1:0] new_sn_r;
  logic                 beat_out;
  logic                 beat_expired;
  beat1_t               beat1;
  logic                 s2_valid_r;
  logic                 s3_valid_r;
  beat2_t               s2_r;
  beat3_t               s3_r;
  logic   [   SN_W-1:0] offset;
  logic   [       63:0] bitmap_data;
  logic   [FIFO_CW-1:0] dec_count;
  logic   [FIFO_CW-1:0] rel_count;
  logic   [        1:0] in_flight;

  assign in_flight = 2'(s2_valid_r) + 2'(s3_valid_r);
  assign o_wbeat_ready = (state_r == W_BEATS)
                       && (int'(dec_count) + int'(in_flight) < FIFO_DEPTH)
                       && (int'(rel_count) + int'(in_flight) < FIFO_DEPTH);
  assign take_beat = i_wbeat_valid && o_wbeat_ready;

  // Treatment
  assign beat_out = (i_wbeat.seg == SEG_OUT_RETRY) || (i_wbeat.seg == SEG_OUT_NEW);
  assign beat_expired = beat_out && (out_index_r < OUTN_W'(expired_r));

  always_comb begin
    beat1.beat = i_wbeat;
    beat1.sn   = i_wbeat.slot.sn;
    if (kind_r == JOB_FLUSH) begin
      beat1.kind = BEAT_FLUSH;
    end else if (!beat_out) begin
      beat1.kind = BEAT_KEEP;
    end else if (beat_expired) begin
      beat1.kind = BEAT_EXPIRE;
    end else begin
      beat1.kind = BEAT_CHECK;
      if (i_wbeat.seg == SEG_OUT_NEW) begin
        beat1.sn = new_sn_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == W_REQUEST) begin
      out_index_r <= '0;
      new_sn_r    <= first_sn_r;
    end else if (take_beat && beat_out) begin
      if (out_index_r != '1) begin
        out_index_r <= out_index_r + 1'b1;
      end
      if ((i_wbeat.seg == SEG_OUT_NEW) && !beat_expired) begin
        new_sn_r <= new_sn_r + 1'b1;
      end
    end
  end

  // Bitmap offset. An SN 1 to 2,047 before the start counts as acknowledged.
  assign offset = beat1.sn - start_sn_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= take_beat;
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_r.head      <= beat1;
    s2_r.in_map    <= (beats_r != '0) && ({1'b0, offset[SN_W-1:6]} < 7'(beats_r));
    s2_r.behind    <= (beats_r != '0) && offset[SN_W-1] && (offset[SN_W-2:0] != '0);
    s2_r.word      <= offset[6+:WORD_W];
    s2_r.bit_index <= offset[5:0];
    s3_r.head      <= s2_r.head;
    s3_r.in_map    <= s2_r.in_map;
    s3_r.behind    <= s2_r.behind;
    s3_r.bit_index <= s2_r.bit_index;
    s3_r.word_data <= bitmap_data;
  end

  assign o_bitmap_word = s2_r.word;

  always_comb begin
    bitmap_data = '0;
    for (int r = 0; r < N_RADIO; r++) begin
      if (radio_r == RADIO_W'(r)) begin
        bitmap_data = i_bitmap_data[r];
      end
    end
  end

  // ==========================================================================
  // Decision
  // ==========================================================================

  slot_t                   slot;
  logic                    acked;
  logic      [  RETRY_W:0] retry_next;
  logic                    keep;
  logic                    release_slot;
  status_e                 status;
  logic                    sn_valid;
  logic      [RETRY_W-1:0] retry_out;
  logic                    unacked_sn;
  walk_dec_t               dec;
  cmpl_t                   rel;

  assign slot       = s3_r.head.beat.slot;
  assign acked      = s3_r.in_map ? s3_r.word_data[s3_r.bit_index] : s3_r.behind;
  assign retry_next = {1'b0, slot.retry} + 1'b1;

  always_comb begin
    keep       = 1'b0;
    status     = ST_OK;
    sn_valid   = 1'b1;
    retry_out  = slot.retry;
    unacked_sn = 1'b0;
    dec.slot   = slot;

    case (s3_r.head.kind)
      BEAT_KEEP: begin
        keep = 1'b1;
      end

      BEAT_FLUSH: begin
        status   = ST_FLUSHED;
        sn_valid = (slot.retry != '0);
      end

      BEAT_EXPIRE: begin
        status     = ST_EXPIRED;
        sn_valid   = (slot.retry != '0);
        unacked_sn = sn_valid;
      end

      default: begin
        if (!acked) begin
          if (retry_next >= {1'b0, retry_limit_r}) begin
            status     = ST_RETRY_LIMIT;
            retry_out  = retry_next[RETRY_W] ? '1 : retry_next[RETRY_W-1:0];
            unacked_sn = 1'b1;
          end else begin
            keep           = 1'b1;
            dec.slot.sn    = s3_r.head.sn;
            dec.slot.retry = retry_next[RETRY_W-1:0];
          end
        end
      end
    endcase

    release_slot = s3_valid_r && !keep;
    dec.keep     = keep;

    rel.cookie   = slot.cookie;
    rel.reserved = '0;
    rel.retry    = retry_out;
    rel.sn_valid = sn_valid;
    if (!sn_valid) begin
      rel.sn = '0;
    end else if (s3_r.head.kind == BEAT_CHECK) begin
      rel.sn = s3_r.head.sn;
    end else begin
      rel.sn = slot.sn;
    end
    rel.status    = status;
    rel.reserved0 = 1'b0;
    rel.tid       = queue_id.tid;
    rel.sta       = queue_id.sta;
    rel.len       = slot.len;
    rel.addr      = slot.addr;
  end

  // Walk results
  logic              ssn_found_r;
  logic [  SN_W-1:0] ssn_r;
  logic              pending_r;
  logic [RELN_W-1:0] released_r;

  always_ff @(posedge i_clk) begin
    if (state_r == W_REQUEST) begin
      ssn_found_r <= 1'b0;
      ssn_r       <= '0;
      pending_r   <= 1'b0;
      released_r  <= '0;
    end else if (s3_valid_r) begin
      if (keep && !ssn_found_r) begin
        ssn_found_r <= 1'b1;
        ssn_r       <= dec.slot.sn;
      end
      if (unacked_sn) begin
        pending_r <= 1'b1;
      end
      if (!keep) begin
        released_r <= released_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Decision and release queues
  // ==========================================================================

  logic dec_empty;
  logic rel_empty;
  logic dec_full;
  logic rel_full;

  aud_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH($bits(walk_dec_t))
  ) u_dec_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (s3_valid_r),
      .i_data (dec),
      .o_full (dec_full),
      .i_pop  (i_dec_ready && !dec_empty),
      .o_data (o_dec),
      .o_empty(dec_empty),
      .o_count(dec_count)
  );

  assign o_dec_valid = !dec_empty;

  aud_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH($bits(cmpl_t))
  ) u_rel_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (release_slot),
      .i_data (rel),
      .o_full (rel_full),
      .i_pop  (i_rel_ready && !rel_empty),
      .o_data (o_rel),
      .o_empty(rel_empty),
      .o_count(rel_count)
  );

  assign o_rel_valid = !rel_empty;

  // ==========================================================================
  // Walk end and side effects
  // ==========================================================================

  // Correction in AIR_W units, estimate - airtime * 256, saturated. The low
  // byte passes through, so the subtract is only as wide as the airtime.
  localparam int DIFF_W = MEAS_W + 2;

  logic signed [DIFF_W-1:0] diff_r;
  logic        [       7:0] diff_low_r;
  logic        [ DEF_W-1:0] delta;

  always_ff @(posedge i_clk) begin
    if (state_r == W_REQUEST) begin
      diff_r     <= $signed({4'b0000, estimate_r[AIR_W-1:8]}) - $signed({2'b00, airtime_r});
      diff_low_r <= estimate_r[7:0];
    end
  end

  always_comb begin
    if (diff_r > $signed(DIFF_W'(2 ** (DEF_W - 9) - 1))) begin
      delta = {1'b0, {(DEF_W - 1) {1'b1}}};
    end else if (diff_r < -$signed(DIFF_W'(2 ** (DEF_W - 9)))) begin
      delta = {1'b1, {(DEF_W - 1) {1'b0}}};
    end else begin
      delta = {diff_r[DEF_W-9:0], diff_low_r};
    end
  end

  assign end_needs_corr = (kind_r == JOB_RADIO);
  assign end_needs_occ = (released_r != '0);
  assign side_busy      = (end_needs_corr && (corr_full || cnt_full))
                        || (end_needs_occ && o_occ_valid);

  // The end is offered in the cycle of walk done, and the next job starts
  // in the cycle of its grant.
  assign walk_over   = (state_r == W_END) || ((state_r == W_BEATS) && i_walk_done);
  assign o_end_valid = walk_over && !side_busy;
  assign end_take    = o_end_valid && i_end_grant;
  assign o_end.queue = queue_r;
  assign o_end.flush = (kind_r == JOB_FLUSH);
  assign o_end.ssn_found = ssn_found_r;
  assign o_end.ssn = ssn_r;
  assign o_end.pending = pending_r;

  // Corrections and airtime counts queue here, so a walk ends without waiting
  // for the scheduler to take the correction of the walk before it
  assign side_push     = end_take && end_needs_corr;

  assign corr_in.radio = radio_r;
  assign corr_in.ac    = ac_r;
  assign corr_in.sta   = queue_id.sta;
  assign corr_in.delta = delta;

  assign cnt_in.kind   = CNT_AIRTIME;
  assign cnt_in.sta    = queue_id.sta;
  assign cnt_in.ac     = ac_r;
  assign cnt_in.amount = airtime_r;

  aud_fifo #(
      .DEPTH(SIDE_DEPTH),
      .WIDTH($bits(def_upd_t))
  ) u_corr_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (side_push),
      .i_data (corr_in),
      .o_full (corr_full),
      .i_pop  (i_corr_ready && !corr_empty),
      .o_data (o_corr),
      .o_empty(corr_empty),
      .o_count(corr_count_unused)
  );

  aud_fifo #(
      .DEPTH(SIDE_DEPTH),
      .WIDTH($bits(cnt_evt_t))
  ) u_cnt_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (side_push),
      .i_data (cnt_in),
      .o_full (cnt_full),
      .i_pop  (i_cnt_ready && !cnt_empty),
      .o_data (o_cnt),
      .o_empty(cnt_empty),
      .o_count(cnt_count_unused)
  );

  assign o_corr_valid = !corr_empty;
  assign o_cnt_valid  = !cnt_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_occ_valid <= 1'b0;
    end else if (end_take && end_needs_occ) begin
      o_occ_valid <= 1'b1;
    end else if (i_occ_ready) begin
      o_occ_valid <= 1'b0;
    end
  end

  // The decrement is loaded only by a walk that sends it, because a walk that
  // does not wait for it may end while an earlier value is still offered.
  always_ff @(posedge i_clk) begin
    if (end_take && end_needs_occ) begin
      o_occ.queue <= queue_r;
      o_occ.count <= released_r;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [OUTN_W+4:0] beats_in_r;
  logic [OUTN_W+4:0] decs_out_r;
  logic [       1:0] walks_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walks_open_r <= '0;
    end else if (o_walk_valid && i_walk_ready) begin
      walks_open_r <= walks_open_r + 1'b1;
    end else if (o_end_valid && i_end_grant) begin
      walks_open_r <= walks_open_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r == W_REQUEST)) begin
      beats_in_r <= '0;
      decs_out_r <= '0;
    end else begin
      if (take_beat) begin
        beats_in_r <= beats_in_r + 1'b1;
      end
      if (o_dec_valid && i_dec_ready) begin
        decs_out_r <= decs_out_r + 1'b1;
      end
    end
  end

  a_walk_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_walk_valid && !i_walk_ready |=> o_walk_valid && $stable(
      o_walk
  ))
  else $error("aud_bat_walk: walk request changed before ready");

  a_dec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dec_valid && !i_dec_ready |=> o_dec_valid && $stable(
      o_dec
  ))
  else $error("aud_bat_walk: decision changed before ready");

  a_rel_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rel_valid && !i_rel_ready |=> o_rel_valid && $stable(
      o_rel
  ))
  else $error("aud_bat_walk: release changed before ready");

  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wbeat_valid && !o_wbeat_ready |=> i_wbeat_valid && $stable(
      i_wbeat
  ))
  else $error("aud_bat_walk: walk beat changed before ready");

  a_one_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_walk_valid && i_walk_ready |-> walks_open_r == '0)
  else $error("aud_bat_walk: second walk started before the end of the first");

  a_beat_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wbeat_valid |-> state_r == W_BEATS)
  else $error("aud_bat_walk: walk beat outside a walk");

  a_done_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_done |-> state_r == W_BEATS)
  else $error("aud_bat_walk: walk done outside a walk");

  // Every beat has had its decision taken when the buffer ends the walk
  a_one_decision_per_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk_done |-> !s2_valid_r && !s3_valid_r && dec_empty
                      && (beats_in_r == decs_out_r))
  else $error("aud_bat_walk: walk done with %0d beats and %0d decisions", beats_in_r, decs_out_r);

  a_dec_only_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dec_valid |-> state_r == W_BEATS)
  else $error("aud_bat_walk: decision outside a walk");

  a_flush_segments :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_beat && (kind_r == JOB_FLUSH)
      |-> (i_wbeat.seg == SEG_RETRY) || (i_wbeat.seg == SEG_NEW))
  else $error("aud_bat_walk: outstanding slot in a flush walk");

  a_complete_segments :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_beat && (kind_r != JOB_FLUSH) |-> i_wbeat.seg != SEG_NEW)
  else $error("aud_bat_walk: unsent new slot in a completion walk");

  a_dec_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r |-> !dec_full || (o_dec_valid && i_dec_ready))
  else $error("aud_bat_walk: decision queue overflow");

  a_rel_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_slot |-> !rel_full || (o_rel_valid && i_rel_ready))
  else $error("aud_bat_walk: release queue overflow");

  a_corr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_corr_valid && !i_corr_ready |=> o_corr_valid && $stable(
      o_corr
  ))
  else $error("aud_bat_walk: correction changed before ready");

  a_side_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      side_push |-> !corr_full && !cnt_full)
  else $error("aud_bat_walk: correction or count queue overflow");

  a_occ_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_occ_valid && !i_occ_ready |=> o_occ_valid && $stable(
      o_occ
  ))
  else $error("aud_bat_walk: occupancy decrement changed before ready");
`endif

endmodule
