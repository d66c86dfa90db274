// ============================================================================
// aud_agg_lane.sv  Batch lane of one radio
// ============================================================================

module aud_agg_lane
  import aud_pkg::*;
  import aud_agg_pkg::*;
#(
    parameter int RADIO     = 0,
    parameter int MAX_TRIES = 8
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_init_done,
    input logic               i_enable,
    input ac_cfg_t [N_AC-1:0] i_ac_cfg,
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
    input  logic  [N_AC-1:0] i_cand_valid,
    input  cand_t [N_AC-1:0] i_cand,
    output logic             o_cand_take,
    output logic  [AC_W-1:0] o_cand_take_ac,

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

    // Station limits
    output logic                o_lim_req,
    output logic    [STA_W-1:0] o_lim_sta,
    input  logic                i_lim_grant,
    input  logic                i_lim_valid,
    input  limits_t             i_lim,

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

    // Deficit charge
    output logic     o_charge_valid,
    input  logic     i_charge_ready,
    output def_upd_t o_charge
);

  localparam int TRY_W = $clog2(MAX_TRIES + 1);
  localparam int ATTEMPT_W = 3;
  localparam int TAGQ_W = 2 + ATTEMPT_W;
  localparam int TAGQ_N = 4;

  typedef enum logic [2:0] {
    L_IDLE   = 3'd0,
    L_CAND   = 3'd1,
    L_WAIT   = 3'd2,
    L_ABORT  = 3'd3,
    L_STREAM = 3'd4,
    L_EMPTY  = 3'd5
  } lane_state_e;

  typedef struct packed {
    op_tag_e              kind;
    logic [ATTEMPT_W-1:0] attempt;
  } op_rec_t;

  // Request
  lane_state_e                 state_r;
  logic                        pending_r;
  logic        [     AC_W-1:0] ac_r;
  logic        [   TXOP_W-1:0] txop_r;
  logic        [    TRY_W-1:0] tries_r;
  reason_e                     empty_reason_r;
  logic                        expired_seen_r;
  logic        [    STA_W-1:0] expired_sta_r;
  logic        [    TID_W-1:0] expired_tid_r;
  logic        [     SN_W-1:0] expired_ssn_r;
  logic        [    TAG_W-1:0] tag_r;

  // Candidate and its snapshot
  logic        [    STA_W-1:0] sta_r;
  logic        [    TID_W-1:0] tid_r;
  logic        [   TXOP_W-1:0] t_deficit_r;
  logic        [   TXOP_W-1:0] t_first_r;
  logic        [   TXOP_W-1:0] t_rest_r;
  logic        [   LIFE_W-1:0] lifetime_r;
  logic        [          1:0] wait_cnt_r;
  logic        [ATTEMPT_W-1:0] attempt_r;
  logic        [   TXOP_W-1:0] t_deficit;
  logic        [   TXOP_W-1:0] t_limit;
  cand_t                       cand;

  // Open results
  logic                        open_pend_r;
  logic                        rd_open_pend_r;
  logic                        have_rsp_r;
  logic                        open_ok_r;
  open_rsp_t                   rsp_r;
  logic                        have_info_r;
  logic                        info_empty_r;
  logic                        have_tab_r;
  logic        [   RATE_W-1:0] rate_r;
  recip_t                      recip_r;
  logic                        lim_pend_r;
  logic                        have_lim_r;
  limits_t                     lim_r;
  logic                        first_issued_r;
  logic                        rest_issued_r;
  logic                        have_first_r;
  logic                        have_rest_r;
  logic        [  BYTES_W-1:0] budget_first_r;
  logic        [  BYTES_W-1:0] budget_rest_r;
  logic                        open_done;
  logic                        all_in;

  // Stream
  logic                        stream_start;
  stream_cfg_t                 stream_cfg;
  logic                        empty_valid;
  mpdu_hdr_t                   empty_hdr;
  logic                        close_valid;
  close_t                      close;
  logic                        batch_done;

  // Close engine
  logic                        job_push;
  logic                        job_record;
  logic                        job_sent;
  logic                        eng_commit_r;
  logic                        eng_op_r;
  logic                        eng_res_r;
  logic                        eng_rec_r;
  logic                        eng_charge_r;
  logic                        eng_idle;
  commit_t                     job_commit_r;
  batch_rec_t                  job_rec_r;
  logic        [  BYTES_W-1:0] job_bytes_r;
  logic        [   RATE_W-1:0] job_rate_r;
  recip_t                      job_recip_r;
  logic        [    AIR_W-1:0] estimate_r;
  logic                        charge_load;

  // Arithmetic port
  logic                        op_valid_r;
  op_t                         op_r;
  logic                        op_free;
  logic                        op_load;
  op_t                         op_nxt;
  op_rec_t                     op_tag_nxt;
  logic                        want_airtime;
  logic                        want_first;
  logic                        want_rest;
  logic                        tagq_full;
  logic                        tagq_empty;
  logic        [          2:0] tagq_count;
  op_rec_t                     tagq_head;
  logic                        res_first;
  logic                        res_rest;
  logic                        res_airtime;

  // ==========================================================================
  // Request and candidate
  // ==========================================================================

  assign o_req_ready = i_init_done && (state_r == L_IDLE) && !pending_r;
  assign cand = i_cand[ac_r];
  assign o_cand_take = (state_r == L_CAND) && i_cand_valid[ac_r] && (tries_r != TRY_W'(MAX_TRIES));
  assign o_cand_take_ac = ac_r;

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
      tries_r        <= '0;
      expired_seen_r <= 1'b0;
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
          if (i_req_valid && o_req_ready) begin
            pending_r      <= 1'b1;
            tries_r        <= '0;
            expired_seen_r <= 1'b0;
            if (i_enable) begin
              state_r <= L_CAND;
            end else begin
              empty_reason_r <= RSN_DISABLED;
              state_r        <= L_EMPTY;
            end
          end
        end

        L_CAND: begin
          if (o_cand_take) begin
            tries_r    <= tries_r + 1'b1;
            attempt_r  <= attempt_r + 1'b1;
            wait_cnt_r <= '0;
            state_r    <= L_WAIT;
          end else begin
            empty_reason_r <= expired_seen_r ? RSN_EXPIRED : RSN_NO_STATION;
            state_r        <= L_EMPTY;
          end
        end

        L_WAIT: begin
          if (have_rsp_r && !open_ok_r) begin
            state_r <= L_ABORT;
          end else if (all_in) begin
            state_r <= L_STREAM;
          end
        end

        L_ABORT: begin
          if (open_done) begin
            state_r <= L_CAND;
          end
        end

        L_STREAM: begin
          if (close_valid) begin
            case (close.kind)
              CLOSE_SENT: begin
                tag_r   <= tag_r + 1'b1;
                state_r <= L_IDLE;
              end
              CLOSE_EXPIRED: begin
                expired_seen_r <= (close.expired != '0);
                state_r        <= L_CAND;
              end
              default: state_r <= L_IDLE;
            endcase
          end
        end

        L_EMPTY: state_r <= L_IDLE;

        default: state_r <= L_IDLE;
      endcase
    end
  end

  // Request and candidate snapshot
  always_ff @(posedge i_clk) begin
    if (state_r == L_IDLE && i_req_valid && o_req_ready) begin
      ac_r   <= i_req.ac;
      txop_r <= i_req.txop;
    end

    if (o_cand_take) begin
      sta_r       <= cand.sta;
      tid_r       <= cand.tid;
      t_deficit_r <= t_deficit;
      t_first_r   <= (txop_r < t_limit) ? txop_r : t_limit;
      lifetime_r  <= i_ac_cfg[ac_r].lifetime;
    end

    if (state_r == L_WAIT && wait_cnt_r == 2'd0) begin
      t_rest_r <= (t_first_r < t_deficit_r) ? t_first_r : t_deficit_r;
    end

    if (state_r == L_STREAM && close_valid && close.kind == CLOSE_EXPIRED
        && close.expired != '0) begin
      expired_sta_r <= sta_r;
      expired_tid_r <= tid_r;
      expired_ssn_r <= rsp_r.ssn;
    end
  end

  // ==========================================================================
  // Open, reads and budgets
  // ==========================================================================

  // Opens wait for the record of the previous read, because the tracker
  // takes exactly one record per successful open of a context.
  assign o_open_valid = open_pend_r && eng_idle;
  assign o_open_queue = {sta_r, tid_r};
  assign o_rd_open_valid = rd_open_pend_r && eng_idle;
  assign o_rd_open_queue = {sta_r, tid_r};
  assign o_tab_rd_valid = (state_r == L_WAIT) && (wait_cnt_r == 2'd0);
  assign o_tab_rd_sta = sta_r;
  assign o_lim_req = lim_pend_r;
  assign o_lim_sta = sta_r;

  assign open_done = have_info_r && have_tab_r && have_lim_r && eng_idle
                   && !open_pend_r && !rd_open_pend_r;
  assign all_in    = have_rsp_r && open_ok_r && have_info_r && have_lim_r
                   && have_first_r && have_rest_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_pend_r    <= 1'b0;
      rd_open_pend_r <= 1'b0;
      lim_pend_r     <= 1'b0;
      have_rsp_r     <= 1'b0;
      have_info_r    <= 1'b0;
      have_tab_r     <= 1'b0;
      have_lim_r     <= 1'b0;
      have_first_r   <= 1'b0;
      have_rest_r    <= 1'b0;
      first_issued_r <= 1'b0;
      rest_issued_r  <= 1'b0;
    end else if (o_cand_take) begin
      open_pend_r    <= 1'b1;
      rd_open_pend_r <= 1'b1;
      lim_pend_r     <= 1'b1;
      have_rsp_r     <= 1'b0;
      have_info_r    <= 1'b0;
      have_tab_r     <= 1'b0;
      have_lim_r     <= 1'b0;
      have_first_r   <= 1'b0;
      have_rest_r    <= 1'b0;
      first_issued_r <= 1'b0;
      rest_issued_r  <= 1'b0;
    end else begin
      if (o_open_valid && i_open_ready) begin
        open_pend_r <= 1'b0;
      end
      if (o_rd_open_valid && i_rd_open_ready) begin
        rd_open_pend_r <= 1'b0;
      end
      if (i_lim_grant) begin
        lim_pend_r <= 1'b0;
      end
      if (i_open_rsp_valid) begin
        have_rsp_r <= 1'b1;
      end
      if (i_rd_info_valid) begin
        have_info_r <= 1'b1;
      end
      if (i_tab_valid) begin
        have_tab_r <= 1'b1;
      end
      if (i_lim_valid) begin
        have_lim_r <= 1'b1;
      end
      if (op_load && op_tag_nxt.kind == TAG_BUDGET_FIRST) begin
        first_issued_r <= 1'b1;
      end
      if (op_load && op_tag_nxt.kind == TAG_BUDGET_REST) begin
        rest_issued_r <= 1'b1;
      end
      if (res_first) begin
        have_first_r <= 1'b1;
      end
      if (res_rest) begin
        have_rest_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_open_rsp_valid) begin
      open_ok_r <= i_open_ok;
      rsp_r     <= i_open_rsp;
    end
    if (i_rd_info_valid) begin
      info_empty_r <= (i_rd_info.retries == '0) && (i_rd_info.fresh == '0);
    end
    if (i_tab_valid) begin
      rate_r  <= i_tab_rate;
      recip_r <= i_tab_recip;
    end
    if (i_lim_valid) begin
      lim_r <= i_lim;
    end
    if (res_first) begin
      budget_first_r <= i_res[BYTES_W-1:0];
    end
    if (res_rest) begin
      budget_rest_r <= i_res[BYTES_W-1:0];
    end
  end

  // ==========================================================================
  // Arithmetic port
  // ==========================================================================

  // The close engine goes first, its record holds up the next open.
  assign want_airtime = eng_op_r;
  assign want_first = (state_r == L_WAIT) && have_tab_r && (wait_cnt_r != 2'd0) && !first_issued_r;
  assign want_rest    = (state_r == L_WAIT) && have_tab_r && (wait_cnt_r != 2'd0)
                      && first_issued_r && !rest_issued_r;
  assign op_free = !op_valid_r || i_op_ready;
  assign op_load = op_free && !tagq_full && (want_airtime || want_first || want_rest);

  always_comb begin
    op_nxt             = '0;
    op_nxt.radio       = RADIO_W'(RADIO);
    op_tag_nxt.attempt = attempt_r;
    if (want_airtime) begin
      op_nxt.kind     = OP_AIRTIME;
      op_nxt.bytes    = job_bytes_r;
      op_nxt.rate     = job_rate_r;
      op_nxt.recip    = job_recip_r;
      op_tag_nxt.kind = TAG_AIRTIME;
    end else begin
      op_nxt.kind     = OP_BUDGET;
      op_nxt.span     = want_first ? t_first_r : t_rest_r;
      op_nxt.rate     = rate_r;
      op_nxt.recip    = recip_r;
      op_tag_nxt.kind = want_first ? TAG_BUDGET_FIRST : TAG_BUDGET_REST;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
    end else if (op_load) begin
      op_valid_r <= 1'b1;
    end else if (i_op_ready) begin
      op_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_load) begin
      op_r <= op_nxt;
    end
  end

  assign o_op_valid = op_valid_r;
  assign o_op       = rcp_op_t'(op_r);

  aud_fifo #(
      .DEPTH(TAGQ_N),
      .WIDTH(TAGQ_W)
  ) u_tag_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (op_load),
      .i_data (op_tag_nxt),
      .o_full (tagq_full),
      .i_pop  (i_res_valid),
      .o_data (tagq_head),
      .o_empty(tagq_empty),
      .o_count(tagq_count)
  );

  // Budgets of an abandoned open are dropped by their attempt number.
  assign res_airtime = i_res_valid && (tagq_head.kind == TAG_AIRTIME);
  assign res_first   = i_res_valid && (tagq_head.kind == TAG_BUDGET_FIRST)
                     && (tagq_head.attempt == attempt_r);
  assign res_rest    = i_res_valid && (tagq_head.kind == TAG_BUDGET_REST)
                     && (tagq_head.attempt == attempt_r);

  // ==========================================================================
  // Stream
  // ==========================================================================

  assign stream_start = (state_r == L_WAIT) && !(have_rsp_r && !open_ok_r) && all_in;

  always_comb begin
    stream_cfg              = '0;
    stream_cfg.sta          = sta_r;
    stream_cfg.tid          = tid_r;
    stream_cfg.ac           = ac_r;
    stream_cfg.tag          = tag_r;
    stream_cfg.ssn          = rsp_r.ssn;
    stream_cfg.next_sn      = rsp_r.next_sn;
    stream_cfg.win          = rsp_r.win;
    stream_cfg.budget_first = budget_first_r;
    stream_cfg.budget_rest  = budget_rest_r;
    stream_cfg.limits       = lim_r;
    stream_cfg.lifetime     = lifetime_r;
    stream_cfg.empty        = info_empty_r;
  end

  assign empty_valid = (state_r == L_EMPTY);

  always_comb begin
    empty_hdr        = '0;
    empty_hdr.ac     = ac_r;
    empty_hdr.reason = empty_reason_r;
    empty_hdr.tag    = tag_r;
    if (empty_reason_r == RSN_EXPIRED) begin
      empty_hdr.sta = expired_sta_r;
      empty_hdr.tid = expired_tid_r;
      empty_hdr.ssn = expired_ssn_r;
    end
  end

  aud_agg_stream u_stream (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_now_tu     (i_now_tu),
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
  // Close engine
  // ==========================================================================

  // A failed open ends its read with a commit of zero and sends no record.
  assign job_push   = (state_r == L_ABORT && open_done) || (state_r == L_STREAM && close_valid);
  assign job_record = (state_r == L_STREAM);
  assign job_sent   = (state_r == L_STREAM) && (close.kind == CLOSE_SENT);
  assign eng_idle   = !(eng_commit_r || eng_op_r || eng_res_r || eng_rec_r || eng_charge_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eng_commit_r <= 1'b0;
      eng_op_r     <= 1'b0;
      eng_res_r    <= 1'b0;
      eng_rec_r    <= 1'b0;
      eng_charge_r <= 1'b0;
    end else if (job_push) begin
      eng_commit_r <= 1'b1;
      eng_op_r     <= job_sent;
      eng_res_r    <= 1'b0;
      eng_rec_r    <= job_record;
      eng_charge_r <= job_sent;
    end else begin
      if (o_commit_valid && i_commit_ready) begin
        eng_commit_r <= 1'b0;
      end
      if (op_load && want_airtime) begin
        eng_op_r  <= 1'b0;
        eng_res_r <= 1'b1;
      end
      if (res_airtime) begin
        eng_res_r <= 1'b0;
      end
      if (o_rec_valid && i_rec_ready) begin
        eng_rec_r <= 1'b0;
      end
      if (charge_load) begin
        eng_charge_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_push) begin
      job_commit_r.queue <= {sta_r, tid_r};
      job_rec_r          <= '0;
      job_rec_r.queue    <= {sta_r, tid_r};
      job_rec_r.radio    <= RADIO_W'(RADIO);
      job_rec_r.ac       <= ac_r;
      job_rec_r.first_sn <= rsp_r.next_sn;
      job_rate_r         <= rate_r;
      job_recip_r        <= recip_r;
      if (state_r == L_STREAM) begin
        job_commit_r.retries  <= close.used_retries;
        job_commit_r.fresh    <= close.used_fresh;
        job_commit_r.last_new <= close.last_new;
        job_rec_r.tag         <= close.tag;
        job_rec_r.expired     <= close.expired;
        job_rec_r.retries     <= close.sent_retries;
        job_rec_r.fresh       <= close.sent_fresh;
        job_bytes_r           <= close.bytes;
      end else begin
        job_commit_r.retries  <= '0;
        job_commit_r.fresh    <= '0;
        job_commit_r.last_new <= '0;
        job_bytes_r           <= '0;
      end
    end
    if (res_airtime) begin
      estimate_r <= i_res;
    end
  end

  assign o_commit_valid = eng_commit_r;
  assign o_commit       = job_commit_r;

  always_comb begin
    o_rec          = job_rec_r;
    o_rec.estimate = (job_rec_r.retries != '0 || job_rec_r.fresh != '0) ? estimate_r : '0;
  end
  assign o_rec_valid = eng_rec_r && !eng_commit_r && !eng_op_r && !eng_res_r;

  // Charge holding register, drained by the unit arbiter
  assign charge_load = eng_charge_r && !eng_op_r && !eng_res_r
                     && (!o_charge_valid || i_charge_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_charge_valid <= 1'b0;
    end else if (charge_load) begin
      o_charge_valid <= 1'b1;
    end else if (i_charge_ready) begin
      o_charge_valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (charge_load) begin
      o_charge.radio <= RADIO_W'(RADIO);
      o_charge.ac    <= job_rec_r.ac;
      o_charge.sta   <= job_rec_r.queue[QUEUE_W-1:TID_W];
      o_charge.delta <= -estimate_r;
    end
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [1:0] chk_open_batches_r;

  // Requests accepted less batches ended
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_open_batches_r <= '0;
    end else begin
      chk_open_batches_r <= chk_open_batches_r + 2'(i_req_valid && o_req_ready) - 2'(batch_done);
    end
  end

  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid && o_req_ready |-> chk_open_batches_r == '0)
  else $error("aud_agg_lane: second request while a batch is open");

  a_one_batch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      batch_done |-> chk_open_batches_r == 2'd1)
  else $error("aud_agg_lane: batch without a request");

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

  a_open_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_open_valid && !i_open_ready |=> o_open_valid && $stable(
      o_open_queue
  ))
  else $error("aud_agg_lane: open changed before ready");

  a_rd_open_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_open_valid && !i_rd_open_ready |=> o_rd_open_valid && $stable(
      o_rd_open_queue
  ))
  else $error("aud_agg_lane: reader open changed before ready");

  a_commit_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_commit_valid && !i_commit_ready |=> o_commit_valid && $stable(
      o_commit
  ))
  else $error("aud_agg_lane: commit changed before ready");

  a_rec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(
      o_rec
  ))
  else $error("aud_agg_lane: record changed before ready");

  a_op_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_op_valid && !i_op_ready |=> o_op_valid && $stable(
      o_op
  ))
  else $error("aud_agg_lane: operation changed before ready");

  a_charge_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_charge_valid && !i_charge_ready |=> o_charge_valid && $stable(
      o_charge
  ))
  else $error("aud_agg_lane: charge changed before ready");

  a_rec_after_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_valid |-> !o_commit_valid)
  else $error("aud_agg_lane: record before its commit");

  a_result_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_valid |-> !tagq_empty)
  else $error("aud_agg_lane: result with no operation");

  a_ops_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tagq_count <= 3'(TAGQ_N))
  else $error("aud_agg_lane: operation tags over their bound");

  a_job_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_push |-> eng_idle)
  else $error("aud_agg_lane: close while the engine is busy");

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_open_rsp_valid |-> !open_pend_r && !have_rsp_r && state_r inside {L_WAIT, L_ABORT})
  else $error("aud_agg_lane: unexpected open response");

  a_info_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_info_valid |-> !rd_open_pend_r && !have_info_r)
  else $error("aud_agg_lane: unexpected reader info");

  a_no_req_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |-> !o_req_ready)
  else $error("aud_agg_lane: request accepted before the reset sweep ended");
`endif

endmodule
