// ============================================================================
// aud_rx_in_post.sv  Duplicate cache and routing after the arbiter
// ============================================================================

module aud_rx_in_post
  import aud_rx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_sweep_valid,
    input logic [STA_W-1:0] i_sweep_sta,

    // Arbitrated record
    input  logic i_valid,
    input  rec_t i_rec,
    input  logic i_may_reo,
    input  logic i_may_frag,
    output logic o_reo_room,
    output logic o_frag_room,
    output logic o_frag_empty,

    // Session pipeline and fragment unit
    output logic o_reo_valid,
    input logic i_reo_ready,
    output rec_t o_reo_rec,
    output logic o_frag_valid,
    input logic i_frag_ready,
    output rec_t o_frag_rec,
    input logic [1:0] i_frag_last_done,

    // Events
    output logic o_bar_ignored,
    output logic o_rec_invalid
);

  localparam int OUT_DEPTH = 4;
  localparam int OUT_CW = $clog2(OUT_DEPTH + 1);
  localparam int LAST_DRIFT = 16;
  localparam logic [TIDX_W-1:0] TIDX_NON_QOS = TIDX_W'(N_TID);

  typedef struct packed {
    logic            valid;
    logic [SN_W-1:0] seq;
    logic [FN_W-1:0] frag;
  } dup_t;

  typedef dup_t [N_TIDX-1:0] dup_word_t;

  function automatic logic [TIDX_W-1:0] tidx_of(input logic qos, input logic [TID_W-1:0] tid);
    return qos ? TIDX_W'(tid) : TIDX_NON_QOS;
  endfunction

  // ==========================================================================
  // Pipeline
  // ==========================================================================

  logic p1_valid_r;
  rec_t p1_r;
  logic p1_may_reo_r;
  logic p1_may_frag_r;
  logic p2_valid_r;
  rec_t p2_r;
  logic p2_may_reo_r;
  logic p2_may_frag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r    <= 1'b0;
      p1_may_reo_r  <= 1'b0;
      p1_may_frag_r <= 1'b0;
      p2_valid_r    <= 1'b0;
      p2_may_reo_r  <= 1'b0;
      p2_may_frag_r <= 1'b0;
    end else begin
      p1_valid_r    <= i_valid;
      p1_may_reo_r  <= i_valid && i_may_reo;
      p1_may_frag_r <= i_valid && i_may_frag;
      p2_valid_r    <= p1_valid_r;
      p2_may_reo_r  <= p1_may_reo_r;
      p2_may_frag_r <= p1_may_frag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p1_r <= i_rec;
    p2_r <= p1_r;
  end

  // ==========================================================================
  // Events
  // ==========================================================================

  logic p1_record;

  assign p1_record     = p1_valid_r && !p1_r.is_cmd;
  assign o_bar_ignored = p1_record && p1_r.is_bar && !p1_r.pass && !p1_r.agr;
  assign o_rec_invalid = p1_record && p1_r.pass;

  // ==========================================================================
  // Duplicate cache
  // ==========================================================================

  // One word per station holds the entries of its eight TIDs and of its
  // non-QoS class. The RAM misses the two writes that follow a read, so
  // those are kept and matched by station.
  logic      [STA_W-1:0] in_sta;
  logic      [STA_W-1:0] p2_sta;
  logic                  ram_wr_en;
  logic      [STA_W-1:0] ram_wr_sta;
  dup_word_t             ram_wr_word;
  dup_word_t             ram_rd_word;
  logic                  near_valid_r;
  logic      [STA_W-1:0] near_sta_r;
  dup_word_t             near_word_r;
  logic                  far_valid_r;
  dup_word_t             far_word_r;
  logic                  cache_write;
  dup_word_t             word;
  dup_word_t             word_nxt;

  aud_ram_1r1w #(
      .DEPTH(N_STA),
      .WIDTH($bits(dup_word_t))
  ) u_dup_ram (
      .i_clk    (i_clk),
      .i_rd_en  (i_valid),
      .i_rd_addr(in_sta),
      .o_rd_data(ram_rd_word),
      .i_wr_en  (ram_wr_en),
      .i_wr_addr(ram_wr_sta),
      .i_wr_data(ram_wr_word)
  );

  assign in_sta = i_rec.is_cmd ? i_rec.cmd.sta : i_rec.desc.sta[STA_W-1:0];
  assign p2_sta = p2_r.is_cmd ? p2_r.cmd.sta : p2_r.desc.sta[STA_W-1:0];

  // Matches are found a stage early, against the records that will have
  // written when this one reaches the check.
  logic [STA_W-1:0] p1_sta;
  logic             near_match_r;
  logic             far_match_r;

  assign p1_sta = p1_r.is_cmd ? p1_r.cmd.sta : p1_r.desc.sta[STA_W-1:0];

  always_ff @(posedge i_clk) begin
    near_match_r <= (p2_sta == p1_sta);
    far_match_r  <= (near_sta_r == p1_sta);
  end

  always_comb begin
    word = ram_rd_word;
    if (near_valid_r && near_match_r) begin
      word = near_word_r;
    end else if (far_valid_r && far_match_r) begin
      word = far_word_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      near_valid_r <= 1'b0;
      far_valid_r  <= 1'b0;
    end else begin
      near_valid_r <= p2_valid_r && cache_write;
      far_valid_r  <= near_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    near_sta_r  <= p2_sta;
    near_word_r <= word_nxt;
    far_word_r  <= near_word_r;
  end

  // ==========================================================================
  // Check and routing
  // ==========================================================================

  logic              is_mpdu;
  logic              is_frag;
  logic              use_cache;
  logic [TIDX_W-1:0] tidx;
  dup_t              cached;
  logic              same;
  logic              duplicate;
  logic              sta_del;
  logic              to_reo;
  logic              to_frag;
  rec_t              out;

  assign is_mpdu = !p2_r.is_cmd && !p2_r.is_bar && !p2_r.pass;
  assign is_frag = p2_r.desc.more || (p2_r.desc.frag != '0);
  assign use_cache = is_mpdu && !p2_r.agr;
  assign tidx = tidx_of(p2_r.desc.qos, p2_r.desc.tid);

  assign same = cached.valid && (cached.seq == p2_r.desc.seq) && (cached.frag == p2_r.desc.frag);
  assign duplicate = use_cache && p2_r.desc.retry && same;
  assign sta_del = p2_r.is_cmd && (p2_r.cmd.op == CMD_STA_DEL);

  assign cache_write = sta_del || (use_cache && !duplicate);

  // Entry select by compare, because the class index has more codes than
  // the word has entries
  always_comb begin
    cached   = '0;
    word_nxt = word;
    for (int t = 0; t < N_TIDX; t++) begin
      if (tidx == TIDX_W'(t)) begin
        cached            = word[t];
        word_nxt[t].valid = 1'b1;
        word_nxt[t].seq   = p2_r.desc.seq;
        word_nxt[t].frag  = p2_r.desc.frag;
      end
    end
    if (sta_del) begin
      word_nxt = '0;
    end
  end

  // A fragment without a reservation is checked against the cache first, so
  // a resent copy still leaves as a duplicate.
  always_comb begin
    out     = p2_r;
    to_reo  = 1'b0;
    to_frag = 1'b0;
    if (p2_r.is_cmd) begin
      to_reo  = 1'b1;
      to_frag = sta_del;
    end else if (p2_r.pass) begin
      to_reo = !p2_r.is_bar;
    end else if (duplicate) begin
      to_reo     = 1'b1;
      out.pass   = 1'b1;
      out.status = ST_DUPLICATE;
    end else if (is_mpdu && is_frag) begin
      if (p2_r.resv) begin
        to_frag = 1'b1;
      end else begin
        to_reo     = 1'b1;
        out.pass   = 1'b1;
        out.status = ST_NO_SPACE;
      end
    end else begin
      to_reo = 1'b1;
    end
  end

  always_comb begin
    ram_wr_en   = i_sweep_valid || (p2_valid_r && cache_write);
    ram_wr_sta  = i_sweep_valid ? i_sweep_sta : p2_sta;
    ram_wr_word = i_sweep_valid ? '0 : word_nxt;
  end

  // ==========================================================================
  // Output queues
  // ==========================================================================

  logic              reo_push;
  logic              reo_full_unused;
  logic              reo_empty;
  logic [OUT_CW-1:0] reo_count;
  logic              frag_push;
  logic              frag_full_unused;
  logic              frag_empty;
  logic [OUT_CW-1:0] frag_count;

  assign reo_push  = p2_valid_r && to_reo;
  assign frag_push = p2_valid_r && to_frag;

  // Order stamp
  logic [LASTS_W-1:0] lasts_sent_r;
  rec_t               queued;

  always_comb begin
    queued       = out;
    queued.lasts = lasts_sent_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lasts_sent_r <= '0;
    end else begin
      lasts_sent_r <= lasts_sent_r + LASTS_W'(frag_push && !out.is_cmd && !out.desc.more);
    end
  end

  aud_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(rec_t))
  ) u_reo_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (reo_push),
      .i_data (queued),
      .o_full (reo_full_unused),
      .i_pop  (o_reo_valid && i_reo_ready),
      .o_data (o_reo_rec),
      .o_empty(reo_empty),
      .o_count(reo_count)
  );

  aud_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(rec_t))
  ) u_frag_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (frag_push),
      .i_data (queued),
      .o_full (frag_full_unused),
      .i_pop  (o_frag_valid && i_frag_ready),
      .o_data (o_frag_rec),
      .o_empty(frag_empty),
      .o_count(frag_count)
  );

  assign o_frag_valid = !frag_empty;

  // Order behind last fragments
  // The MSDU that a last fragment may complete reaches the session pipeline
  // through the fragment unit, which takes longer than the direct path. A
  // record for the session pipeline leaves only once the fragment unit has
  // settled the last fragments of its stamp, by a handover of the MSDU or by
  // a discard.
  logic [LASTS_W-1:0] lasts_done_r;
  logic [LASTS_W-1:0] stamp_head;
  logic [LASTS_W-1:0] lasts_ahead;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lasts_done_r <= '0;
    end else begin
      lasts_done_r <= lasts_done_r + LASTS_W'(i_frag_last_done);
    end
  end

  assign stamp_head  = o_reo_rec.lasts;

  // Last fragments still owed ahead of the head record. The count settled
  // can pass the stamp, which makes the difference negative.
  assign lasts_ahead = stamp_head - lasts_done_r;

  assign o_reo_valid = !reo_empty && (lasts_ahead == '0 || lasts_ahead[LASTS_W-1]);

  // Fragments stop while LAST_DRIFT last fragments have passed a waiting
  // head record. Settled ones can leave alone while the session pipeline
  // stalls, and the sign test needs the counts within half their range.
  logic [LASTS_W-1:0] lasts_past_head;

  assign lasts_past_head = lasts_sent_r - stamp_head;

  // Room for one more record on top of the queue and the records in flight
  // that may go there
  logic [OUT_CW:0] reo_claims;
  logic [OUT_CW:0] frag_claims;

  assign reo_claims  = (OUT_CW + 1)'(reo_count) + (OUT_CW + 1)'(p1_may_reo_r) +
      (OUT_CW + 1)'(p2_may_reo_r);
  assign frag_claims = (OUT_CW + 1)'(frag_count) + (OUT_CW + 1)'(p1_may_frag_r) +
      (OUT_CW + 1)'(p2_may_frag_r);
  assign o_reo_room = reo_claims < (OUT_CW + 1)'(OUT_DEPTH);
  assign o_frag_room = frag_claims < (OUT_CW + 1)'(OUT_DEPTH)
      && (reo_empty || lasts_past_head < LASTS_W'(LAST_DRIFT));
  assign o_frag_empty = frag_empty && !p1_may_frag_r && !p2_may_frag_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [LASTS_W-1:0] lasts_owed;

  assign lasts_owed = lasts_sent_r - lasts_done_r;

  a_reo_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !reo_push || p2_may_reo_r)
  else $error("aud_rx_in_post: record to the session pipeline without a claim");

  a_frag_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !frag_push || p2_may_frag_r)
  else $error("aud_rx_in_post: record to the fragment unit without a claim");

  a_reo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !reo_push || !reo_full_unused)
  else $error("aud_rx_in_post: session pipeline queue overflow");

  a_frag_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !frag_push || !frag_full_unused)
  else $error("aud_rx_in_post: fragment queue overflow");

  a_reo_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_reo_valid && !i_reo_ready |=> o_reo_valid && $stable(
      o_reo_rec
  ))
  else $error("aud_rx_in_post: session pipeline record changed before ready");

  a_frag_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_frag_valid && !i_frag_ready |=> o_frag_valid && $stable(
      o_frag_rec
  ))
  else $error("aud_rx_in_post: fragment record changed before ready");

  a_no_record_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_sweep_valid && (i_valid || p2_valid_r)))
  else $error("aud_rx_in_post: record during the reset sweep");

  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({o_bar_ignored, o_rec_invalid}))
  else $error("aud_rx_in_post: two events for one record");

  a_lasts_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !lasts_owed[LASTS_W-1])
  else $error("aud_rx_in_post: last fragments settled before they were sent");

  a_lasts_past_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !reo_empty |-> !lasts_past_head[LASTS_W-1])
  else $error("aud_rx_in_post: last fragments half the count range past the head record");

  a_pass_to_reo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(frag_push && out.pass))
  else $error("aud_rx_in_post: record with a status sent to the fragment unit");

  a_frag_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !frag_push || p2_r.is_cmd || (p2_r.resv && is_frag))
  else $error("aud_rx_in_post: fragment without a reservation sent to the fragment unit");
`endif

endmodule
