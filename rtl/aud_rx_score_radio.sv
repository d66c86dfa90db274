// ============================================================================
// aud_rx_score_radio.sv  Scoreboard and BlockAck answers of one radio
// ============================================================================

module aud_rx_score_radio
  import aud_rx_pkg::*;
#(
    parameter int RADIO = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // Updates from the input handshake
    input  logic    i_upd_valid,
    output logic    o_upd_ready,
    input  sb_upd_t i_upd,

    // Commands
    input logic i_cmd_valid,
    input cmd_t i_cmd,

    // Query and answer
    input  logic        i_qry_valid,
    output logic        o_qry_ready,
    input  qry_t        i_qry,
    output logic        o_ans_tvalid,
    input  logic        i_ans_tready,
    output logic [63:0] o_ans_tdata,
    output logic        o_ans_tlast
);

  localparam int WORD_W = $clog2(SB_WORDS);
  localparam int BIT_W = $clog2(PAGE_POS);
  localparam int ADDR_W_RAM = SCTX_W + WORD_W;
  localparam int BEATS_MAX = WIN_MAX / PAGE_POS;
  localparam int BEAT_W = $clog2(BEATS_MAX + 1);
  localparam int ANS_DEPTH = BEATS_MAX + 1;
  localparam int ANS_CW = $clog2(ANS_DEPTH + 1);

  // The input unit presents the update of a record three cycles after its
  // handshake, and holds at most three updates that were not yet taken.
  // Updates are taken for exactly three cycles after a query and then
  // refused, so exactly the updates of the records handed over up to the
  // query get in before its lookup.
  localparam int UPD_LAT = 3;

  typedef enum logic [2:0] {
    Q_IDLE,
    Q_DRAIN,
    Q_FLUSH,
    Q_LOOK,
    Q_READ
  } q_state_e;

  typedef struct packed {
    logic                  fresh;
    logic [ADDR_W_RAM-1:0] addr;
    logic [BIT_W-1:0]      bit_pos;
  } set_t;

  typedef struct packed {
    logic keep;
    logic emit;
    logic in_win;
    logic last;
  } slot_t;

  typedef struct packed {
    logic        last;
    logic [63:0] data;
  } beat_t;

  function automatic logic [BEAT_W-1:0] beats_of(input logic [WINC_W-1:0] code);
    return BEAT_W'(win_size(code) / 11'(PAGE_POS));
  endfunction

  // ==========================================================================
  // Query sequence
  // ==========================================================================

  q_state_e              state_r;
  q_state_e              state_nxt;
  logic     [       1:0] count_r;
  logic     [       1:0] count_nxt;
  logic     [BEAT_W-1:0] slot_r;
  logic     [BEAT_W-1:0] slot_nxt;
  logic                  upd_open_r;
  logic                  qry_fire;
  qry_t                  qry_r;
  logic                  qry_in_range_r;
  logic                  idle_pipe;
  logic                  lookup;
  logic                  capture;
  logic                  ans_idle;
  logic                  qry_wait;

  assign qry_fire    = i_qry_valid && o_qry_ready;
  assign o_qry_ready = i_init_done && (state_r == Q_IDLE) && ans_idle;
  assign o_upd_ready = upd_open_r;

  // A command that reaches the scoreboard after a query's handshake was
  // written after it, so the contexts it frees still answer that query.
  assign qry_wait = (state_r == Q_DRAIN) || (state_r == Q_FLUSH);

  always_comb begin
    state_nxt = state_r;
    count_nxt = count_r;
    slot_nxt  = slot_r;
    lookup    = 1'b0;
    capture   = 1'b0;
    case (state_r)
      Q_IDLE: begin
        if (qry_fire) begin
          state_nxt = Q_DRAIN;
          count_nxt = 2'(UPD_LAT - 1);
        end
      end
      Q_DRAIN: begin
        count_nxt = count_r - 1'b1;
        if (count_r == '0) begin
          state_nxt = Q_FLUSH;
        end
      end
      Q_FLUSH: begin
        if (idle_pipe) begin
          state_nxt = Q_LOOK;
          count_nxt = 2'd2;
        end
      end
      Q_LOOK: begin
        lookup    = (count_r == 2'd2);
        count_nxt = count_r - 1'b1;
        if (count_r == '0) begin
          capture   = 1'b1;
          state_nxt = Q_READ;
          slot_nxt  = '0;
        end
      end
      Q_READ: begin
        slot_nxt = slot_r + 1'b1;
        if (slot_r == beats_of(qry_r.size)) begin
          state_nxt = Q_IDLE;
        end
      end
      default: state_nxt = Q_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= Q_IDLE;
      count_r    <= '0;
      slot_r     <= '0;
      upd_open_r <= 1'b0;
    end else begin
      state_r    <= state_nxt;
      count_r    <= count_nxt;
      slot_r     <= slot_nxt;
      upd_open_r <= i_init_done && (state_nxt == Q_IDLE || state_nxt == Q_DRAIN);
    end
  end

  always_ff @(posedge i_clk) begin
    if (qry_fire) begin
      qry_r          <= i_qry;
      qry_in_range_r <= (int'(i_qry.sta) < N_STA);
    end
  end

  // ==========================================================================
  // Contexts
  // ==========================================================================

  logic                   u_valid_r;
  sb_upd_t                u_r;
  logic                   set_valid;
  logic                   set_fresh;
  logic    [  SCTX_W-1:0] set_ctx;
  logic    [  WORD_W-1:0] set_word;
  logic    [   BIT_W-1:0] set_bit;
  logic                   ctx_busy;
  logic                   look_hit;
  logic    [  SCTX_W-1:0] look_ctx;
  logic    [    SN_W-1:0] look_ws;
  logic    [  WINC_W-1:0] look_win;
  logic    [SB_WORDS-1:0] look_mask;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      u_valid_r <= 1'b0;
    end else begin
      u_valid_r <= i_upd_valid && upd_open_r;
    end
  end

  always_ff @(posedge i_clk) begin
    u_r <= i_upd;
  end

  aud_rx_score_ctx u_ctx (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_op_valid (u_valid_r || lookup),
      .i_op_query (lookup),
      .i_op_sta   (lookup ? qry_r.sta[STA_W-1:0] : u_r.sta),
      .i_op_tid   (lookup ? qry_r.tid : u_r.tid),
      .i_op_bar   (u_r.is_bar),
      .i_op_win   (u_r.win),
      .i_op_seq   (u_r.seq),
      .i_cmd_valid(i_cmd_valid),
      .i_cmd      (i_cmd),
      .i_qry_wait (qry_wait),
      .o_set_valid(set_valid),
      .o_set_fresh(set_fresh),
      .o_set_ctx  (set_ctx),
      .o_set_word (set_word),
      .o_set_bit  (set_bit),
      .o_qry_hit  (look_hit),
      .o_qry_ctx  (look_ctx),
      .o_qry_ws   (look_ws),
      .o_qry_win  (look_win),
      .o_qry_mask (look_mask),
      .o_busy     (ctx_busy)
  );

  // ==========================================================================
  // Bitmap words
  // ==========================================================================

  // A bit set in a word not yet valid writes the word with that bit alone.
  // Any other bit set is a read-modify-write, and the two writes that the
  // read misses are kept and matched by address.
  logic                  r1_valid_r;
  logic                  r2_valid_r;
  set_t                  r1_r;
  set_t                  r2_r;
  set_t                  set_op;
  logic                  near_valid_r;
  logic [ADDR_W_RAM-1:0] near_addr_r;
  logic [          63:0] near_data_r;
  logic                  far_valid_r;
  logic [ADDR_W_RAM-1:0] far_addr_r;
  logic [          63:0] far_data_r;
  logic                  ram_rd_en;
  logic [ADDR_W_RAM-1:0] ram_rd_addr;
  logic [          63:0] ram_rd_data;
  logic [          63:0] old_word;
  logic [          63:0] new_word;
  logic                  slot_read;
  logic [ADDR_W_RAM-1:0] slot_addr;

  assign set_op.fresh   = set_fresh;
  assign set_op.addr    = {set_ctx, set_word};
  assign set_op.bit_pos = set_bit;

  assign ram_rd_en   = slot_read || (set_valid && !set_fresh);
  assign ram_rd_addr = slot_read ? slot_addr : set_op.addr;

  aud_ram_1r1w #(
      .DEPTH(N_SCTX * SB_WORDS),
      .WIDTH(64)
  ) u_bitmap_ram (
      .i_clk    (i_clk),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_addr),
      .o_rd_data(ram_rd_data),
      .i_wr_en  (r2_valid_r),
      .i_wr_addr(r2_r.addr),
      .i_wr_data(new_word)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r   <= 1'b0;
      r2_valid_r   <= 1'b0;
      near_valid_r <= 1'b0;
      far_valid_r  <= 1'b0;
    end else begin
      r1_valid_r   <= set_valid;
      r2_valid_r   <= r1_valid_r;
      near_valid_r <= r2_valid_r;
      far_valid_r  <= near_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    r1_r        <= set_op;
    r2_r        <= r1_r;
    near_addr_r <= r2_r.addr;
    near_data_r <= new_word;
    far_addr_r  <= near_addr_r;
    far_data_r  <= near_data_r;
  end

  always_comb begin
    old_word = ram_rd_data;
    if (r2_r.fresh) begin
      old_word = '0;
    end else if (near_valid_r && near_addr_r == r2_r.addr) begin
      old_word = near_data_r;
    end else if (far_valid_r && far_addr_r == r2_r.addr) begin
      old_word = far_data_r;
    end
    new_word = old_word | (64'(1) << r2_r.bit_pos);
  end

  assign idle_pipe = !u_valid_r && !ctx_busy && !set_valid && !r1_valid_r && !r2_valid_r;

  // ==========================================================================
  // Answer
  // ==========================================================================

  // Slot s reads word s of the window, and beat s-1 is formed from words
  // s-1 and s shifted by the start's offset in its word. Positions at or
  // past the window size read as zero.
  logic                        look_ok;
  logic     [      WINC_W-1:0] read_code;
  logic                        hit_r;
  logic     [      SCTX_W-1:0] ctx_r;
  logic     [BIT_W+WORD_W-1:0] start_r;
  logic     [    SB_WORDS-1:0] mask_r;
  logic     [      BEAT_W-1:0] in_win_r;
  logic                        hdr_push;
  ans_hdr_t                    hdr;
  logic     [      WORD_W-1:0] slot_word;
  slot_t                       slot;
  logic                        sl1_valid_r;
  logic                        sl2_valid_r;
  slot_t                       sl1_r;
  slot_t                       sl2_r;
  logic     [            63:0] word_now;
  logic     [            63:0] word_prev_r;
  logic                        beat_push;
  beat_t                       beat;

  assign look_ok   = look_hit && qry_in_range_r;
  assign read_code = (look_win < qry_r.size) ? look_win : qry_r.size;

  always_ff @(posedge i_clk) begin
    if (capture) begin
      hit_r    <= look_ok;
      ctx_r    <= look_ctx;
      start_r  <= look_ws[BIT_W+WORD_W-1:0];
      mask_r   <= look_mask;
      in_win_r <= look_ok ? beats_of(read_code) : '0;
    end
  end

  always_comb begin
    hdr        = '0;
    hdr.sta    = qry_r.sta;
    hdr.tid    = qry_r.tid;
    hdr.size   = qry_r.size;
    hdr.status = look_ok ? ANS_OK : ANS_NO_CONTEXT;
    hdr.ssn    = look_ok ? look_ws : '0;
  end

  assign hdr_push = capture;

  assign slot_word = start_r[BIT_W+WORD_W-1:BIT_W] + WORD_W'(slot_r);
  assign slot_read = (state_r == Q_READ) && hit_r && (slot_r <= in_win_r);
  assign slot_addr = {ctx_r, slot_word};
  assign slot.keep = slot_read && mask_r[slot_word];
  assign slot.emit = (slot_r != '0);
  assign slot.in_win = (slot_r != '0) && (slot_r <= in_win_r);
  assign slot.last = (slot_r == beats_of(qry_r.size));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sl1_valid_r <= 1'b0;
      sl2_valid_r <= 1'b0;
    end else begin
      sl1_valid_r <= (state_r == Q_READ);
      sl2_valid_r <= sl1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sl1_r <= slot;
    sl2_r <= sl1_r;
    if (sl2_valid_r) begin
      word_prev_r <= word_now;
    end
  end

  assign word_now  = sl2_r.keep ? ram_rd_data : '0;
  assign beat_push = sl2_valid_r && sl2_r.emit;
  assign beat.last = sl2_r.last;
  assign beat.data = sl2_r.in_win ? 64'({word_now, word_prev_r} >> start_r[BIT_W-1:0]) : '0;

  // Answer queue
  // The header leaves only once its whole answer is queued, so the bitmap
  // beats follow it without a gap.
  logic               ans_push;
  beat_t              hdr_beat;
  beat_t              ans_in;
  beat_t              ans_out;
  logic               ans_full_unused;
  logic               ans_empty;
  logic  [ANS_CW-1:0] ans_count_unused;
  logic               ans_pop;
  logic               complete_r;

  assign ans_push      = hdr_push || beat_push;
  assign hdr_beat.last = 1'b0;
  assign hdr_beat.data = 64'(hdr);
  assign ans_in        = hdr_push ? hdr_beat : beat;
  assign ans_pop       = o_ans_tvalid && i_ans_tready;

  aud_fifo #(
      .DEPTH(ANS_DEPTH),
      .WIDTH($bits(beat_t))
  ) u_ans_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (ans_push),
      .i_data (ans_in),
      .o_full (ans_full_unused),
      .i_pop  (ans_pop),
      .o_data (ans_out),
      .o_empty(ans_empty),
      .o_count(ans_count_unused)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      complete_r <= 1'b0;
    end else if (ans_push && ans_in.last) begin
      complete_r <= 1'b1;
    end else if (ans_pop && ans_out.last) begin
      complete_r <= 1'b0;
    end
  end

  assign ans_idle     = ans_empty && !sl1_valid_r && !sl2_valid_r;
  assign o_ans_tvalid = !ans_empty && complete_r;
  assign o_ans_tdata  = ans_out.data;
  assign o_ans_tlast  = ans_out.last;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_upd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_valid && !o_upd_ready |=> i_upd_valid && $stable(
      i_upd
  ))
  else $error("aud_rx_score_radio %0d: update changed before ready", RADIO);

  // A source may withdraw its request as a reset ends
  a_qry_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_qry_valid && !o_qry_ready |=> i_qry_valid && $stable(
      i_qry
  ))
  else $error("aud_rx_score_radio %0d: query changed before ready", RADIO);

  a_ans_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ans_tvalid && !i_ans_tready |=> o_ans_tvalid && $stable(
      {o_ans_tdata, o_ans_tlast}
  ))
  else $error("aud_rx_score_radio %0d: answer beat changed before ready", RADIO);

  // Every update taken reaches the contexts, none during a lookup or read
  a_update_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(u_valid_r && lookup))
  else $error("aud_rx_score_radio %0d: update dropped by a lookup", RADIO);

  a_query_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == Q_LOOK || state_r == Q_READ |-> !o_upd_ready && !u_valid_r && !set_valid &&
      !r1_valid_r && !r2_valid_r)
  else $error("aud_rx_score_radio %0d: update in flight while a query reads", RADIO);

  a_read_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(slot_read && set_valid && !set_fresh))
  else $error("aud_rx_score_radio %0d: query and update read the bitmap at once", RADIO);

  a_ans_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ans_push && ans_full_unused))
  else $error("aud_rx_score_radio %0d: answer queue overflow", RADIO);

  a_push_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(hdr_push && beat_push))
  else $error("aud_rx_score_radio %0d: header and beat pushed together", RADIO);

  // Beat count and last flag of every answer
  logic [  BEAT_W:0] beat_index_r;
  logic [  BEAT_W:0] beat_total_r;
  logic [  BEAT_W:0] beat_total;
  logic [WINC_W-1:0] out_size;

  assign out_size = o_ans_tdata[14:13];
  assign beat_total = (beat_index_r == '0) ? (BEAT_W + 1)'(beats_of(
      out_size
  )) + 1'b1 : beat_total_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_index_r <= '0;
      beat_total_r <= '0;
    end else if (ans_pop) begin
      beat_total_r <= beat_total;
      beat_index_r <= o_ans_tlast ? '0 : beat_index_r + 1'b1;
    end
  end

  a_beat_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ans_pop |-> o_ans_tlast == (beat_index_r + 1'b1 == beat_total))
  else
    $error(
        "aud_rx_score_radio %0d: answer beat %0d of %0d with last %0b",
        RADIO,
        beat_index_r,
        beat_total,
        o_ans_tlast
    );

  // Header on the port within 64 cycles of the query
  int wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (o_ans_tvalid && beat_index_r == '0)) begin
      wait_r <= -1;
    end else if (qry_fire) begin
      wait_r <= 0;
    end else if (wait_r >= 0) begin
      wait_r <= wait_r + 1;
    end
  end

  a_header_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r < 64)
  else $error("aud_rx_score_radio %0d: no answer header 64 cycles after the query", RADIO);

`ifndef FORMAL
  a_handshake_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_upd_valid, i_qry_valid, i_ans_tready, o_ans_tvalid}
  ))
  else $error("aud_rx_score_radio %0d: unknown handshake", RADIO);
`endif
`endif

endmodule
