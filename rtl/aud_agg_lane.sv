// ============================================================================
// aud_agg_lane.sv  Batch lane of one radio
// ============================================================================

module aud_agg_lane
  import aud_pkg::*;
  import aud_agg_pkg::*;
#(
    parameter int RADIO       = 0,
    parameter int CLOSE_DEPTH = 4
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_init_done,
    input logic               i_enable,
    input ac_cfg_t [N_AC-1:0] i_ac_cfg,
    input logic    [US_W-1:0] i_now_us,
    input logic    [TS_W-1:0] i_now_tu,

    // Batch request
    input  logic       i_req_valid,
    output logic       o_req_ready,
    input  batch_req_t i_req,

    // MPDU stream
    output logic        o_mpdu_tvalid,
    input  logic        i_mpdu_tready,
    output logic [63:0] o_mpdu_tdata,
    output logic        o_mpdu_tlast,

    // Candidates
    input  logic  [N_AC-1:0][N_CAND-1:0] i_cand_valid,
    input  cand_t [N_AC-1:0][N_CAND-1:0] i_cand,
    input  logic  [N_AC-1:0]             i_ring_live,
    output logic                         o_take_valid,
    output logic  [AC_W-1:0]             o_take_ac,
    output logic                         o_take_slot,

    // Window open and batch record
    output logic       o_open_valid,
    input  logic       i_open_ready,
    output queue_t     o_open_queue,
    input  logic       i_open_rsp_valid,
    input  logic       i_open_ok,
    input  open_rsp_t  i_open_rsp,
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

    // Station table
    output logic                   o_sta_req,
    output logic       [STA_W-1:0] o_sta_sta,
    input  logic                   i_sta_grant,
    input  logic                   i_sta_valid,
    input  sta_entry_t             i_sta,

    // Rate table and arithmetic
    output logic                 o_tab_rd_valid,
    output logic    [ STA_W-1:0] o_tab_rd_sta,
    input  logic                 i_tab_valid,
    input  logic    [RATE_W-1:0] i_tab_rate,
    input  recip_t               i_tab_recip,
    output logic                 o_op_valid,
    input  logic                 i_op_ready,
    output rcp_op_t              o_op,
    input  logic                 i_res_valid,
    input  logic    [ AIR_W-1:0] i_res,

    // Candidate close
    output logic     o_close_valid,
    input  logic     i_close_ready,
    output def_upd_t o_close,

    // Skipped head, visited by the aging sweep
    output logic   o_skip_valid,
    output queue_t o_skip_queue
);

  localparam int ATTEMPT_W = 3;

  typedef enum logic [2:0] {
    L_IDLE   = 3'd0,
    L_CAND   = 3'd1,
    L_WAIT   = 3'd2,
    L_STREAM = 3'd3,
    L_EMPTY  = 3'd4
  } lane_state_e;

  // Request
  lane_state_e                 state_r;
  logic                        pending_r;
  logic        [     AC_W-1:0] ac_r;
  logic        [   TXOP_W-1:0] txop_r;
  logic        [     TS_W-1:0] now_tu_r;
  logic        [     US_W-1:0] now_us_r;
  reason_e                     empty_reason_r;
  logic        [    TAG_W-1:0] tag_r;
  logic                        accept_req;

  // Candidate
  logic        [   N_CAND-1:0] cand_valid;
  logic                        cand_slot;
  cand_t                       cand;
  logic                        close_room;
  logic                        take;
  logic        [    STA_W-1:0] sta_r;
  logic        [    TID_W-1:0] tid_r;
  queue_t                      cand_queue;
  logic        [   TXOP_W-1:0] t_deficit_r;
  logic        [   TXOP_W-1:0] t_first_r;
  logic        [   TXOP_W-1:0] t_rest_r;
  logic        [   LIFE_W-1:0] lifetime_r;
  logic        [          1:0] wait_cnt_r;
  logic        [ATTEMPT_W-1:0] attempt_r;
  logic        [   TXOP_W-1:0] t_deficit;
  logic        [   TXOP_W-1:0] t_limit;
  logic                        waiting;
  logic                        span_valid;

  // Window and reader opens
  logic                        have_rsp;
  logic                        open_ok;
  open_rsp_t                   rsp;
  logic                        rd_want;
  logic                        rd_owed;
  logic                        rd_mine;
  logic                        have_info;
  logic                        info_empty;
  queue_t                      rd_queue;

  // Station entry, recheck and rate
  logic                        have_chk;
  logic                        chk_ok;
  limits_t                     limits;
  logic                        have_rate;
  logic        [   RATE_W-1:0] rate;
  recip_t                      recip;

  // Budgets and airtime
  logic                        have_first;
  logic                        have_rest;
  logic        [  BYTES_W-1:0] budget_first;
  logic        [  BYTES_W-1:0] budget_rest;
  logic                        res_airtime;
  logic                        air_op;
  logic                        air_res;

  // Outcome
  logic                        drop;
  logic                        drop_open;
  logic                        drop_check;
  logic                        all_in;
  logic                        stream_start;
  stream_cfg_t                 stream_cfg;
  logic                        empty_valid;
  mpdu_hdr_t                   empty_hdr;
  logic                        close_valid;
  close_t                      close;
  logic                        batch_done;
  logic                        read_end;
  logic                        read_dropped;

  // Commit, record and close
  logic                        rec_pend;
  logic                        close_push;

  // ==========================================================================
  // Request and candidate
  // ==========================================================================

  assign o_req_ready = i_init_done && (state_r == L_IDLE) && !pending_r;
  assign accept_req = i_req_valid && o_req_ready;

  assign cand_valid = i_cand_valid[ac_r];
  assign cand_slot = !cand_valid[0];
  assign cand = i_cand[ac_r][cand_slot];

  // A take is held back while the close queue could not absorb its close
  // next to the airtime close of the previous batch, and while a reader
  // open of a dropped candidate still waits for its handshake. The next
  // candidate is taken in the cycle that drops the previous one.
  assign take = (state_r == L_CAND || drop) && (cand_valid != '0) && close_room && !rd_want;

  assign o_take_valid = take;
  assign o_take_ac = ac_r;
  assign o_take_slot = cand_slot;

  // Deficit in whole 1/16 us, zero when negative, saturated at the TXOP width
  always_comb begin
    if (cand.deficit[DEF_W-1]) begin
      t_deficit = '0;
    end else if (cand.deficit[DEF_W-2:AIR_FRAC+TXOP_W] != '0) begin
      t_deficit = '1;
    end else begin
      t_deficit = cand.deficit[AIR_FRAC+:TXOP_W];
    end
    t_limit = i_ac_cfg[ac_r].txop_limit;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= L_IDLE;
      pending_r      <= 1'b0;
      attempt_r      <= '0;
      tag_r          <= '0;
      wait_cnt_r     <= '0;
      empty_reason_r <= RSN_NO_STATION;
    end else begin
      if (batch_done) begin
        pending_r <= 1'b0;
      end
      if (wait_cnt_r != 2'd3) begin
        wait_cnt_r <= wait_cnt_r + 1'b1;
      end

      case (state_r)
        L_IDLE: begin
          if (accept_req) begin
            pending_r <= 1'b1;
            if (i_enable) begin
              state_r <= L_CAND;
            end else begin
              empty_reason_r <= RSN_DISABLED;
              state_r        <= L_EMPTY;
            end
          end
        end

        // A live ring without a presented candidate is waited on
        L_CAND: begin
          if (take) begin
            attempt_r  <= attempt_r + 1'b1;
            wait_cnt_r <= '0;
            state_r    <= L_WAIT;
          end else if (cand_valid == '0 && !i_ring_live[ac_r]) begin
            empty_reason_r <= RSN_NO_STATION;
            state_r        <= L_EMPTY;
          end
        end

        L_WAIT: begin
          if (take) begin
            attempt_r  <= attempt_r + 1'b1;
            wait_cnt_r <= '0;
          end else if (drop) begin
            state_r <= L_CAND;
          end else if (all_in) begin
            state_r <= L_STREAM;
          end
        end

        L_STREAM: begin
          if (close_valid) begin
            case (close.kind)
              CLOSE_SENT: begin
                tag_r   <= tag_r + 1'b1;
                state_r <= L_IDLE;
              end
              CLOSE_SKIP: state_r <= L_CAND;
              default:    state_r <= L_IDLE;
            endcase
          end
        end

        L_EMPTY: state_r <= L_IDLE;

        default: state_r <= L_IDLE;
      endcase
    end
  end

  // Request time and candidate snapshot
  always_ff @(posedge i_clk) begin
    if (accept_req) begin
      ac_r     <= i_req.ac;
      txop_r   <= i_req.txop;
      now_tu_r <= i_now_tu;
      now_us_r <= i_now_us;
    end

    if (take) begin
      sta_r       <= cand.sta;
      tid_r       <= cand.tid;
      t_deficit_r <= t_deficit;
      t_first_r   <= (txop_r < t_limit) ? txop_r : t_limit;
      lifetime_r  <= i_ac_cfg[ac_r].lifetime;
    end

    if (state_r == L_WAIT && wait_cnt_r == 2'd0) begin
      t_rest_r <= (t_first_r < t_deficit_r) ? t_first_r : t_deficit_r;
    end
  end

  assign cand_queue = {sta_r, tid_r};
  assign waiting = (state_r == L_WAIT);

  // Both spans are ready from the second cycle of the wait
  assign span_valid = waiting && (wait_cnt_r != 2'd0);

  // ==========================================================================
  // Window and reader opens
  // ==========================================================================

  aud_agg_open u_open (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_take          (take),
      .i_drop          (drop),
      .i_wait          (waiting),
      .i_queue         (cand_queue),
      .o_open_valid    (o_open_valid),
      .i_open_ready    (i_open_ready),
      .o_open_queue    (o_open_queue),
      .i_open_rsp_valid(i_open_rsp_valid),
      .i_open_ok       (i_open_ok),
      .i_open_rsp      (i_open_rsp),
      .i_rec_pend      (rec_pend),
      .o_rd_open_valid (o_rd_open_valid),
      .i_rd_open_ready (i_rd_open_ready),
      .o_rd_open_queue (o_rd_open_queue),
      .i_rd_info_valid (i_rd_info_valid),
      .i_rd_info       (i_rd_info),
      .i_commit_valid  (o_commit_valid),
      .i_commit_ready  (i_commit_ready),
      .o_have_rsp      (have_rsp),
      .o_open_ok       (open_ok),
      .o_rsp           (rsp),
      .o_rd_want       (rd_want),
      .o_rd_owed       (rd_owed),
      .o_rd_mine       (rd_mine),
      .o_have_info     (have_info),
      .o_info_empty    (info_empty),
      .o_rd_queue      (rd_queue),
      .o_read_dropped  (read_dropped)
  );

  // ==========================================================================
  // Station entry, recheck and rate
  // ==========================================================================

  aud_agg_fetch #(
      .RADIO(RADIO)
  ) u_fetch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_take        (take),
      .i_station     (sta_r),
      .i_take_station(cand.sta),
      .i_now_us      (now_us_r),
      .o_sta_req     (o_sta_req),
      .o_sta_sta     (o_sta_sta),
      .i_sta_grant   (i_sta_grant),
      .i_sta_valid   (i_sta_valid),
      .i_sta         (i_sta),
      .o_tab_rd_valid(o_tab_rd_valid),
      .o_tab_rd_sta  (o_tab_rd_sta),
      .i_tab_valid   (i_tab_valid),
      .i_tab_rate    (i_tab_rate),
      .i_tab_recip   (i_tab_recip),
      .o_have_chk    (have_chk),
      .o_chk_ok      (chk_ok),
      .o_limits      (limits),
      .o_have_rate   (have_rate),
      .o_rate        (rate),
      .o_recip       (recip)
  );

  // ==========================================================================
  // Budgets and airtime
  // ==========================================================================

  aud_agg_ops #(
      .RADIO    (RADIO),
      .ATTEMPT_W(ATTEMPT_W)
  ) u_ops (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_take        (take),
      .i_attempt     (attempt_r),
      .i_span_valid  (span_valid),
      .i_span_first  (t_first_r),
      .i_span_rest   (t_rest_r),
      .i_have_rate   (have_rate),
      .i_rate        (rate),
      .i_recip       (recip),
      .i_read_end    (read_end),
      .i_close_kind  (close.kind),
      .i_close_bytes (close.bytes),
      .o_op_valid    (o_op_valid),
      .i_op_ready    (i_op_ready),
      .o_op          (o_op),
      .i_res_valid   (i_res_valid),
      .i_res_bytes   (i_res[BYTES_W-1:0]),
      .o_have_first  (have_first),
      .o_have_rest   (have_rest),
      .o_budget_first(budget_first),
      .o_budget_rest (budget_rest),
      .o_res_airtime (res_airtime),
      .o_air_op      (air_op),
      .o_air_res     (air_res)
  );

  // ==========================================================================
  // Stream
  // ==========================================================================

  // A failed open is dropped in the cycle after its reply, without waiting
  // for the other reads. The reply is registered first because the take
  // that follows goes out to the scheduler in the same cycle.
  assign drop_open = waiting && have_rsp && !open_ok;
  assign drop_check = waiting && have_rsp && open_ok && have_chk && !chk_ok;
  assign drop = drop_open || drop_check;
  assign all_in = have_rsp && open_ok && have_chk && chk_ok && rd_mine
                && have_info && have_first && have_rest;
  assign stream_start = waiting && !drop && all_in;

  always_comb begin
    stream_cfg              = '0;
    stream_cfg.sta          = sta_r;
    stream_cfg.tid          = tid_r;
    stream_cfg.ac           = ac_r;
    stream_cfg.tag          = tag_r;
    stream_cfg.ssn          = rsp.ssn;
    stream_cfg.next_sn      = rsp.next_sn;
    stream_cfg.win          = rsp.win;
    stream_cfg.budget_first = budget_first;
    stream_cfg.budget_rest  = budget_rest;
    stream_cfg.limits       = limits;
    stream_cfg.lifetime     = lifetime_r;
    stream_cfg.empty        = info_empty;
  end

  assign empty_valid = (state_r == L_EMPTY);

  always_comb begin
    empty_hdr        = '0;
    empty_hdr.ac     = ac_r;
    empty_hdr.reason = empty_reason_r;
    empty_hdr.tag    = tag_r;
  end

  aud_agg_stream u_stream (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_now_tu     (now_tu_r),
      .i_start      (stream_start),
      .i_cfg        (stream_cfg),
      .i_empty_valid(empty_valid),
      .i_empty_hdr  (empty_hdr),
      .o_close_valid(close_valid),
      .o_close      (close),
      .o_batch_done (batch_done),
      .i_rd_valid   (i_rd_valid),
      .o_rd_ready   (o_rd_ready),
      .i_rd_beat    (i_rd_beat),
      .o_tvalid     (o_mpdu_tvalid),
      .i_tready     (i_mpdu_tready),
      .o_tdata      (o_mpdu_tdata),
      .o_tlast      (o_mpdu_tlast)
  );

  // ==========================================================================
  // Commit, record and close
  // ==========================================================================

  assign read_end = (state_r == L_STREAM) && close_valid;

  assign o_skip_valid = read_end && close.kind == CLOSE_SKIP;
  assign o_skip_queue = cand_queue;

  aud_agg_close #(
      .RADIO      (RADIO),
      .CLOSE_DEPTH(CLOSE_DEPTH)
  ) u_close (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_drop         (drop),
      .i_drop_check   (drop_check),
      .i_station      (sta_r),
      .i_tid          (tid_r),
      .i_ac           (ac_r),
      .i_tag          (tag_r),
      .i_first_sn     (rsp.next_sn),
      .i_read_end     (read_end),
      .i_read_dropped (read_dropped),
      .i_close_kind   (close.kind),
      .i_last_new     (close.last_new),
      .i_sent_retries (close.sent_retries),
      .i_sent_fresh   (close.sent_fresh),
      .i_rd_owed      (rd_owed),
      .i_rd_mine      (rd_mine),
      .i_have_info    (have_info),
      .i_rd_queue     (rd_queue),
      .i_rd_open_queue(o_rd_open_queue),
      .i_res_airtime  (res_airtime),
      .i_res          (i_res),
      .i_air_op       (air_op),
      .i_air_res      (air_res),
      .o_commit_valid (o_commit_valid),
      .i_commit_ready (i_commit_ready),
      .o_commit       (o_commit),
      .o_rec_valid    (o_rec_valid),
      .i_rec_ready    (i_rec_ready),
      .o_rec          (o_rec),
      .o_rec_pend     (rec_pend),
      .o_close_valid  (o_close_valid),
      .i_close_ready  (i_close_ready),
      .o_close        (o_close),
      .o_close_push   (close_push),
      .o_close_room   (close_room)
  );

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [1:0] chk_open_batches_r;
  logic [1:0] chk_unclosed_r;

  // Requests accepted less batches ended
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_open_batches_r <= '0;
      chk_unclosed_r     <= '0;
    end else begin
      chk_open_batches_r <= chk_open_batches_r + 2'(accept_req) - 2'(batch_done);
      chk_unclosed_r     <= chk_unclosed_r + 2'(take) - 2'(close_push);
    end
  end

  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept_req |-> chk_open_batches_r == '0)
  else $error("aud_agg_lane: second request while a batch is open");

  a_one_batch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      batch_done |-> chk_open_batches_r == 2'd1)
  else $error("aud_agg_lane: batch without a request");

  a_close_per_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chk_unclosed_r <= 2'd2 && !(close_push && chk_unclosed_r == '0))
  else $error("aud_agg_lane: close count does not match the takes");

  a_take_presented :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_take_valid |-> i_cand_valid[o_take_ac][o_take_slot])
  else $error("aud_agg_lane: take of a candidate not presented");

  a_no_station :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == L_CAND && !take && cand_valid == '0 && !i_ring_live[ac_r]
      |=> state_r == L_EMPTY && empty_reason_r == RSN_NO_STATION)
  else $error("aud_agg_lane: dead ring not answered");

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid && !o_req_ready |=> i_req_valid && $stable(
      i_req
  ))
  else $error("aud_agg_lane: request changed before ready");

  a_mpdu_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mpdu_tvalid && !i_mpdu_tready |=> o_mpdu_tvalid && $stable(
      {o_mpdu_tdata, o_mpdu_tlast}
  ))
  else $error("aud_agg_lane: MPDU beat changed before ready");

  a_no_req_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |-> !o_req_ready)
  else $error("aud_agg_lane: request accepted before the reset sweep ended");
`endif

endmodule
