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
  localparam int TAGQ_W = 2 + ATTEMPT_W;
  localparam int TAGQ_N = 4;
  localparam int CLOSE_W = $bits(def_upd_t);
  localparam int CCW = $clog2(CLOSE_DEPTH + 1);

  typedef enum logic [2:0] {
    L_IDLE   = 3'd0,
    L_CAND   = 3'd1,
    L_WAIT   = 3'd2,
    L_STREAM = 3'd3,
    L_EMPTY  = 3'd4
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
  logic        [   TXOP_W-1:0] t_deficit_r;
  logic        [   TXOP_W-1:0] t_first_r;
  logic        [   TXOP_W-1:0] t_rest_r;
  logic        [   LIFE_W-1:0] lifetime_r;
  logic        [          1:0] wait_cnt_r;
  logic        [ATTEMPT_W-1:0] attempt_r;
  logic        [   TXOP_W-1:0] t_deficit;
  logic        [   TXOP_W-1:0] t_limit;

  // Window open
  logic                        open_want_r;
  logic                        have_rsp_r;
  logic                        open_ok_r;
  open_rsp_t                   rsp_r;

  // Reader
  logic                        rd_want_r;
  logic                        rd_owed_r;
  logic                        rd_mine_r;
  logic                        have_info_r;
  logic                        info_empty_r;
  queue_t                      rd_queue_r;
  logic                        rd_accept;

  // Station entry, recheck and rate
  logic                        have_chk;
  logic                        chk_ok;
  limits_t                     limits;
  logic                        have_rate;
  logic        [   RATE_W-1:0] rate;
  recip_t                      recip;

  // Budgets
  logic                        first_issued_r;
  logic                        rest_issued_r;
  logic                        have_first_r;
  logic                        have_rest_r;
  logic        [  BYTES_W-1:0] budget_first_r;
  logic        [  BYTES_W-1:0] budget_rest_r;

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

  // Commit, record and airtime
  logic                        commit_pend_r;
  commit_t                     commit_r;
  logic                        rec_pend_r;
  batch_rec_t                  rec_r;
  logic                        air_op_r;
  logic                        air_res_r;
  logic        [  BYTES_W-1:0] air_bytes_r;
  logic        [   RATE_W-1:0] air_rate_r;
  recip_t                      air_recip_r;
  logic        [    AIR_W-1:0] estimate_r;

  // Close queue
  logic                        close_push;
  def_upd_t                    close_data;
  logic                        zero_close;
  logic                        air_close_r;
  logic        [    STA_W-1:0] air_sta_r;
  logic        [     AC_W-1:0] air_ac_r;
  logic                        close_full;
  logic                        close_empty;
  logic        [      CCW-1:0] close_count;
  logic        [  CLOSE_W-1:0] close_head;

  // Arithmetic port
  logic                        op_valid_r;
  op_t                         op_r;
  logic                        op_free;
  logic                        op_load;
  op_t                         op_nxt;
  op_rec_t                     op_tag_nxt;
  logic                        want_airtime;
  logic                        air_now;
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
  assign accept_req = i_req_valid && o_req_ready;

  assign cand_valid = i_cand_valid[ac_r];
  assign cand_slot = !cand_valid[0];
  assign cand = i_cand[ac_r][cand_slot];

  // A take is held back while the close queue could not absorb its close
  // next to the airtime close of the previous batch, and while a reader
  // open of a dropped candidate still waits for its handshake. The next
  // candidate is taken in the cycle that drops the previous one.
  assign close_room = close_count <= CCW'(CLOSE_DEPTH - 3);
  assign take = (state_r == L_CAND || drop) && (cand_valid != '0) && close_room && !rd_want_r;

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

  // ==========================================================================
  // Window open
  // ==========================================================================

  // The tracker takes one record for every successful open of a context, so
  // the next open waits for the record of the previous one.
  assign o_open_valid = open_want_r && !rec_pend_r;
  assign o_open_queue = {sta_r, tid_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_want_r <= 1'b0;
      have_rsp_r  <= 1'b0;
    end else if (take) begin
      open_want_r <= 1'b1;
      have_rsp_r  <= 1'b0;
    end else begin
      if (o_open_valid && i_open_ready) begin
        open_want_r <= 1'b0;
      end
      if (i_open_rsp_valid) begin
        have_rsp_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_open_rsp_valid) begin
      open_ok_r <= i_open_ok;
      rsp_r     <= i_open_rsp;
    end
  end

  // ==========================================================================
  // Reader
  // ==========================================================================

  // The reader open waits for the window open handshake. An earlier snapshot
  // could predate the completion walk that clears busy, and the open would
  // then succeed on stale counts. A reader open that was asserted is
  // completed even when its candidate is dropped, and the read is then ended
  // by a commit of zero.
  assign o_rd_open_valid = rd_want_r && !rd_owed_r && (!open_want_r || i_open_ready && o_open_valid);
  assign o_rd_open_queue = {sta_r, tid_r};
  assign rd_accept = o_rd_open_valid && i_rd_open_ready;
  assign read_dropped = drop && (rd_mine_r || o_rd_open_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_want_r   <= 1'b0;
      rd_owed_r   <= 1'b0;
      rd_mine_r   <= 1'b0;
      have_info_r <= 1'b0;
    end else begin
      if (take) begin
        rd_want_r <= 1'b1;
        rd_mine_r <= 1'b0;
      end else if (rd_accept) begin
        rd_want_r <= 1'b0;
        rd_mine_r <= (state_r == L_WAIT) && !drop;
      end else if (drop) begin
        rd_want_r <= rd_want_r && o_rd_open_valid;
        rd_mine_r <= 1'b0;
      end

      if (rd_accept) begin
        rd_owed_r   <= 1'b1;
        have_info_r <= 1'b0;
      end else begin
        if (o_commit_valid && i_commit_ready) begin
          rd_owed_r <= 1'b0;
        end
        if (i_rd_info_valid) begin
          have_info_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_accept) begin
      rd_queue_r <= o_rd_open_queue;
    end
    if (i_rd_info_valid) begin
      info_empty_r <= (i_rd_info.retries == '0) && (i_rd_info.fresh == '0);
    end
  end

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
  // Arithmetic port
  // ==========================================================================

  // The airtime of a closed batch goes first, its record holds up the next
  // open.
  assign air_now = read_end && close.kind == CLOSE_SENT;
  assign want_airtime = air_op_r || air_now;
  assign want_first = (state_r == L_WAIT) && have_rate && (wait_cnt_r != 2'd0) && !first_issued_r;
  assign want_rest    = (state_r == L_WAIT) && have_rate && (wait_cnt_r != 2'd0)
                      && first_issued_r && !rest_issued_r;
  assign op_free = !op_valid_r || i_op_ready;
  assign op_load = op_free && !tagq_full && (want_airtime || want_first || want_rest);

  always_comb begin
    op_nxt             = '0;
    op_nxt.radio       = RADIO_W'(RADIO);
    op_tag_nxt.attempt = attempt_r;
    if (want_airtime) begin
      op_nxt.kind     = OP_AIRTIME;
      op_nxt.bytes    = air_op_r ? air_bytes_r : close.bytes;
      op_nxt.rate     = air_op_r ? air_rate_r : rate;
      op_nxt.recip    = air_op_r ? air_recip_r : recip;
      op_tag_nxt.kind = TAG_AIRTIME;
    end else begin
      op_nxt.kind     = OP_BUDGET;
      op_nxt.span     = want_first ? t_first_r : t_rest_r;
      op_nxt.rate     = rate;
      op_nxt.recip    = recip;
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

  // Budgets of a dropped candidate are discarded by their attempt number
  assign res_airtime = i_res_valid && (tagq_head.kind == TAG_AIRTIME);
  assign res_first   = i_res_valid && (tagq_head.kind == TAG_BUDGET_FIRST)
                     && (tagq_head.attempt == attempt_r);
  assign res_rest    = i_res_valid && (tagq_head.kind == TAG_BUDGET_REST)
                     && (tagq_head.attempt == attempt_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || take) begin
      have_first_r   <= 1'b0;
      have_rest_r    <= 1'b0;
      first_issued_r <= 1'b0;
      rest_issued_r  <= 1'b0;
    end else begin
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
    if (res_first) begin
      budget_first_r <= i_res[BYTES_W-1:0];
    end
    if (res_rest) begin
      budget_rest_r <= i_res[BYTES_W-1:0];
    end
  end

  // ==========================================================================
  // Stream
  // ==========================================================================

  // A failed open is dropped in the cycle after its reply, without waiting
  // for the other reads. The reply is registered first because the take
  // that follows goes out to the scheduler in the same cycle.
  assign drop_open = (state_r == L_WAIT) && have_rsp_r && !open_ok_r;
  assign drop_check = (state_r == L_WAIT) && have_rsp_r && open_ok_r && have_chk && !chk_ok;
  assign drop = drop_open || drop_check;
  assign all_in = have_rsp_r && open_ok_r && have_chk && chk_ok && rd_mine_r
                && have_info_r && have_first_r && have_rest_r;
  assign stream_start = (state_r == L_WAIT) && !drop && all_in;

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
    stream_cfg.limits       = limits;
    stream_cfg.lifetime     = lifetime_r;
    stream_cfg.empty        = info_empty_r;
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
  // Commit, record and airtime
  // ==========================================================================

  assign read_end = (state_r == L_STREAM) && close_valid;

  assign o_skip_valid = read_end && close.kind == CLOSE_SKIP;
  assign o_skip_queue = {sta_r, tid_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_pend_r <= 1'b0;
      rec_pend_r    <= 1'b0;
      air_op_r      <= 1'b0;
      air_res_r     <= 1'b0;
    end else begin
      if (read_end || read_dropped) begin
        commit_pend_r <= 1'b1;
      end else if (o_commit_valid && i_commit_ready) begin
        commit_pend_r <= 1'b0;
      end

      if (read_end || drop_check) begin
        rec_pend_r <= 1'b1;
      end else if (o_rec_valid && i_rec_ready) begin
        rec_pend_r <= 1'b0;
      end

      if (air_now && !op_load) begin
        air_op_r <= 1'b1;
      end else if (op_load && want_airtime) begin
        air_op_r  <= 1'b0;
        air_res_r <= 1'b1;
      end else if (res_airtime) begin
        air_res_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_end || read_dropped) begin
      commit_r       <= '0;
      commit_r.queue <= (read_dropped && !rd_mine_r) ? o_rd_open_queue : rd_queue_r;
      if (read_end) begin
        commit_r.retries  <= close.sent_retries;
        commit_r.fresh    <= close.sent_fresh;
        commit_r.last_new <= close.last_new;
      end
    end

    if (read_end || drop_check) begin
      rec_r          <= '0;
      rec_r.queue    <= {sta_r, tid_r};
      rec_r.radio    <= RADIO_W'(RADIO);
      rec_r.ac       <= ac_r;
      rec_r.tag      <= tag_r;
      rec_r.first_sn <= rsp_r.next_sn;
      if (read_end) begin
        rec_r.retries <= close.sent_retries;
        rec_r.fresh   <= close.sent_fresh;
      end
    end

    if (read_end) begin
      air_sta_r   <= sta_r;
      air_ac_r    <= ac_r;
      air_bytes_r <= close.bytes;
      air_rate_r  <= rate;
      air_recip_r <= recip;
    end

    if (res_airtime) begin
      estimate_r <= i_res;
    end
  end

  // The buffer takes a commit only after the snapshot of its read
  assign o_commit_valid = commit_pend_r && rd_owed_r && have_info_r;
  assign o_commit       = commit_r;

  always_comb begin
    o_rec          = rec_r;
    o_rec.estimate = (rec_r.retries != '0 || rec_r.fresh != '0) ? estimate_r : '0;
  end
  assign o_rec_valid = rec_pend_r && !commit_pend_r && !air_op_r && !air_res_r;

  // ==========================================================================
  // Close queue
  // ==========================================================================

  // The close of a sent batch is pushed with its airtime result, or waits in
  // air_close_r while a zero close is pushed in the same cycle.
  assign zero_close  = drop || (read_end && close.kind != CLOSE_SENT);
  assign close_push  = zero_close || air_close_r || res_airtime;

  always_comb begin
    close_data       = '0;
    close_data.radio = RADIO_W'(RADIO);
    if (zero_close) begin
      close_data.ac  = ac_r;
      close_data.sta = sta_r;
    end else begin
      close_data.ac    = air_ac_r;
      close_data.sta   = air_sta_r;
      close_data.delta = air_close_r ? -estimate_r : -i_res;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      air_close_r <= 1'b0;
    end else if (res_airtime && zero_close) begin
      air_close_r <= 1'b1;
    end else if (!zero_close) begin
      air_close_r <= 1'b0;
    end
  end

  aud_fifo #(
      .DEPTH(CLOSE_DEPTH),
      .WIDTH(CLOSE_W)
  ) u_close_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (close_push),
      .i_data (close_data),
      .o_full (close_full),
      .i_pop  (o_close_valid && i_close_ready),
      .o_data (close_head),
      .o_empty(close_empty),
      .o_count(close_count)
  );

  assign o_close_valid = !close_empty;
  assign o_close       = def_upd_t'(close_head);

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

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close_push |-> !close_full)
  else $error("aud_agg_lane: close queue overflow");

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

  a_rec_after_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_valid |-> !o_commit_valid)
  else $error("aud_agg_lane: record before its commit");

  a_no_expired_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_valid |-> o_rec.expired == '0)
  else $error("aud_agg_lane: record releases expired frames");

  a_result_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_valid |-> !tagq_empty)
  else $error("aud_agg_lane: result with no operation");

  a_ops_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tagq_count <= 3'(TAGQ_N))
  else $error("aud_agg_lane: operation tags over their bound");

  a_commit_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_end || read_dropped |-> !commit_pend_r)
  else $error("aud_agg_lane: second commit while one is pending");

  a_rec_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_end || drop_check |-> !rec_pend_r)
  else $error("aud_agg_lane: second record while one is pending");

  a_air_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_end && close.kind == CLOSE_SENT |-> !air_op_r && !air_res_r && !air_close_r)
  else $error("aud_agg_lane: airtime of two batches at once");

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_open_rsp_valid |-> !open_want_r && !have_rsp_r && state_r == L_WAIT)
  else $error("aud_agg_lane: unexpected open response");

  a_info_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_info_valid |-> rd_owed_r && !have_info_r)
  else $error("aud_agg_lane: unexpected reader info");

  a_no_req_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |-> !o_req_ready)
  else $error("aud_agg_lane: request accepted before the reset sweep ended");
`endif

endmodule
