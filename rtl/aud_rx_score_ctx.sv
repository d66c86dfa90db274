// ============================================================================
// aud_rx_score_ctx.sv  Scoreboard contexts of one radio
// ============================================================================

module aud_rx_score_ctx
  import aud_rx_pkg::*;
#(
    localparam int WORD_W = $clog2(SB_WORDS),
    localparam int BIT_W  = $clog2(PAGE_POS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Lookup of an update or a query
    input logic              i_op_valid,
    input logic              i_op_query,
    input logic [ STA_W-1:0] i_op_sta,
    input logic [ TID_W-1:0] i_op_tid,
    input logic              i_op_bar,
    input logic [WINC_W-1:0] i_op_win,
    input logic [  SN_W-1:0] i_op_seq,

    // Commands, and a query between its handshake and its lookup
    input logic i_cmd_valid,
    input cmd_t i_cmd,
    input logic i_qry_wait,

    // Bit set in the bitmap
    output logic              o_set_valid,
    output logic              o_set_fresh,
    output logic [SCTX_W-1:0] o_set_ctx,
    output logic [WORD_W-1:0] o_set_word,
    output logic [ BIT_W-1:0] o_set_bit,

    // Query result
    output logic                o_qry_hit,
    output logic [  SCTX_W-1:0] o_qry_ctx,
    output logic [    SN_W-1:0] o_qry_ws,
    output logic [  WINC_W-1:0] o_qry_win,
    output logic [SB_WORDS-1:0] o_qry_mask,

    output logic o_busy
);

  localparam int BLK_W = SN_W - BIT_W;
  localparam logic [SCTX_W-1:0] RANK_LAST = SCTX_W'(N_SCTX - 1);

  // Words whose 64-aligned blocks enter the window when its last position
  // moves from block old_block to block new_block. The move is below 2,048,
  // so the block distance fits the 6-bit difference.
  function automatic logic [SB_WORDS-1:0] entering(input logic [BLK_W-1:0] old_block,
                                                   input logic [BLK_W-1:0] new_block);
    logic [   BLK_W-1:0] blocks;
    logic [  WORD_W-1:0] first;
    logic [SB_WORDS-1:0] run;
    blocks = new_block - old_block;
    first  = old_block[WORD_W-1:0] + 1'b1;
    if (int'(blocks) >= SB_WORDS) begin
      return '1;
    end
    run = SB_WORDS'((64'(1) << blocks) - 1);
    return (run << first) | (run >> (SB_WORDS - int'(first)));
  endfunction

  // ==========================================================================
  // Context state
  // ==========================================================================

  logic [WINC_W+SN_W-1:0]               cmd_unused;
  logic [     N_SCTX-1:0]               valid_r;
  logic [     N_SCTX-1:0]               valid_nxt;
  logic [     N_SCTX-1:0][   STA_W-1:0] sta_r;
  logic [     N_SCTX-1:0][   TID_W-1:0] tid_r;
  logic [     N_SCTX-1:0][  WINC_W-1:0] win_r;
  logic [     N_SCTX-1:0][    SN_W-1:0] ws_r;
  logic [     N_SCTX-1:0][    SN_W-1:0] last_r;
  logic [     N_SCTX-1:0][SB_WORDS-1:0] mask_r;
  logic [     N_SCTX-1:0][  SCTX_W-1:0] rank_r;
  logic [     N_SCTX-1:0][  SCTX_W-1:0] rank_nxt;
  logic [     N_SCTX-1:0]               kill_vec;
  logic [     N_SCTX-1:0]               late_r;
  logic [     N_SCTX-1:0]               late_nxt;

  assign cmd_unused = {i_cmd.win, i_cmd.ssn};

  // ==========================================================================
  // Lookup and replacement
  // ==========================================================================

  // Ranks hold an exact LRU order over all contexts, free ones included. A
  // use moves the context to rank 0 and every context that was more recent
  // down by one. A free context is taken first, else rank N_SCTX-1.
  logic [N_SCTX-1:0] hit_vec;
  logic [N_SCTX-1:0] free_vec;
  logic [N_SCTX-1:0] lru_vec;
  logic [N_SCTX-1:0] victim_vec;
  logic [N_SCTX-1:0] use_vec;
  logic              hit;
  logic              alloc;
  logic              use_any;
  logic [SCTX_W-1:0] use_rank;

  // A query also finds a context that a command freed after its handshake,
  // because the command is ordered after the query. No update can take such
  // a context before the lookup, so its tags and window are still intact.
  always_comb begin
    logic found;
    found = 1'b0;
    for (int c = 0; c < N_SCTX; c++) begin
      hit_vec[c]  = (valid_r[c] || (i_op_query && late_r[c])) && (sta_r[c] == i_op_sta) &&
          (tid_r[c] == i_op_tid);
      lru_vec[c]  = (rank_r[c] == RANK_LAST);
      free_vec[c] = !valid_r[c] && !found;
      found       = found || !valid_r[c];
    end
    victim_vec = found ? free_vec : lru_vec;
  end

  assign hit     = (hit_vec != '0);
  assign alloc   = i_op_valid && !i_op_query && !hit;
  assign use_vec = !i_op_valid ? '0 : hit ? hit_vec : i_op_query ? '0 : victim_vec;
  assign use_any = (use_vec != '0);

  always_comb begin
    use_rank = '0;
    for (int c = 0; c < N_SCTX; c++) begin
      use_rank = use_rank | (use_vec[c] ? rank_r[c] : '0);
    end
  end

  always_comb begin
    for (int c = 0; c < N_SCTX; c++) begin
      rank_nxt[c] = rank_r[c];
      if (use_vec[c]) begin
        rank_nxt[c] = '0;
      end else if (use_any && rank_r[c] < use_rank) begin
        rank_nxt[c] = rank_r[c] + 1'b1;
      end
    end
  end

  // A command frees the contexts of its sessions on top of any allocation in
  // the same cycle, because the allocating update is older than the command.
  always_comb begin
    for (int c = 0; c < N_SCTX; c++) begin
      kill_vec[c] = i_cmd_valid && (sta_r[c] == i_cmd.sta) &&
          (i_cmd.op == CMD_STA_DEL || (i_cmd.op == CMD_AGR_DEL && tid_r[c] == i_cmd.tid));
      valid_nxt[c] = (valid_r[c] || (alloc && victim_vec[c])) && !kill_vec[c];
    end
  end

  // Freed after the handshake of the waiting query
  assign late_nxt = i_qry_wait ? (late_r | (valid_r & kill_vec)) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      late_r  <= '0;
      for (int c = 0; c < N_SCTX; c++) begin
        rank_r[c] <= SCTX_W'(c);
      end
    end else begin
      valid_r <= valid_nxt;
      late_r  <= late_nxt;
      rank_r  <= rank_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < N_SCTX; c++) begin
      if (alloc && victim_vec[c]) begin
        sta_r[c] <= i_op_sta;
        tid_r[c] <= i_op_tid;
        win_r[c] <= i_op_win;
      end
    end
  end

  // ==========================================================================
  // Window stage
  // ==========================================================================

  typedef struct packed {
    logic            query;
    logic            alloc;
    logic            bar;
    logic [SN_W-1:0] seq;
    logic [SN_W-1:0] ws_move;
    logic [SN_W-1:0] last_move;
    logic [10:0]     size;
  } step_t;

  logic               u1_valid_r;
  step_t              u1_r;
  logic  [N_SCTX-1:0] u1_use_r;
  logic  [SCTX_W-1:0] u1_ctx_r;
  step_t              step;

  // New start and last position if the operation moves the window
  always_comb begin
    step.query     = i_op_query;
    step.alloc     = alloc;
    step.bar       = i_op_bar;
    step.seq       = i_op_seq;
    step.size      = win_size(i_op_win);
    step.ws_move   = i_op_bar ? i_op_seq : i_op_seq - SN_W'(step.size) + 1'b1;
    step.last_move = i_op_bar ? i_op_seq + SN_W'(step.size) - 1'b1 : i_op_seq;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      u1_valid_r <= 1'b0;
    end else begin
      u1_valid_r <= i_op_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    u1_r     <= step;
    u1_use_r <= use_vec;
    for (int c = 0; c < N_SCTX; c++) begin
      if (use_vec[c]) begin
        u1_ctx_r <= SCTX_W'(c);
      end
    end
  end

  assign o_busy = u1_valid_r;

  logic [    SN_W-1:0] ws;
  logic [    SN_W-1:0] last;
  logic [SB_WORDS-1:0] mask;
  logic [  WINC_W-1:0] win;
  logic [    SN_W-1:0] distance;
  logic                move;
  logic                set;
  logic [SB_WORDS-1:0] base;
  logic [SB_WORDS-1:0] mask_new;
  logic [  WORD_W-1:0] word;
  logic                update;

  always_comb begin
    ws   = '0;
    last = '0;
    mask = '0;
    win  = '0;
    for (int c = 0; c < N_SCTX; c++) begin
      ws   = ws | (u1_use_r[c] ? ws_r[c] : '0);
      last = last | (u1_use_r[c] ? last_r[c] : '0);
      mask = mask | (u1_use_r[c] ? mask_r[c] : '0);
      win  = win | (u1_use_r[c] ? win_r[c] : '0);
    end
  end

  assign update   = u1_valid_r && !u1_r.query;
  assign distance = u1_r.seq - ws;
  assign word     = u1_r.seq[BIT_W+WORD_W-1:BIT_W];

  // A new context starts where a move would put it. Otherwise an MPDU inside
  // the window sets its bit, one after it moves the window and sets its bit,
  // and a BlockAckReq after the start moves the window.
  always_comb begin
    move = 1'b0;
    set  = 1'b0;
    if (u1_r.alloc) begin
      move = 1'b1;
      set  = !u1_r.bar;
    end else if (u1_r.bar) begin
      move = (distance != '0) && !distance[SN_W-1];
    end else if (int'(distance) < int'(u1_r.size)) begin
      set = 1'b1;
    end else if (!distance[SN_W-1]) begin
      move = 1'b1;
      set  = 1'b1;
    end
  end

  always_comb begin
    base = mask;
    if (u1_r.alloc) begin
      base = '0;
    end else if (move) begin
      base = mask & ~entering(last[SN_W-1:BIT_W], u1_r.last_move[SN_W-1:BIT_W]);
    end
    mask_new = set ? (base | (SB_WORDS'(1) << word)) : base;
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < N_SCTX; c++) begin
      if (update && u1_use_r[c]) begin
        mask_r[c] <= mask_new;
        if (move) begin
          ws_r[c]   <= u1_r.ws_move;
          last_r[c] <= u1_r.last_move;
        end
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_set_valid <= 1'b0;
    end else begin
      o_set_valid <= update && set;
    end
  end

  always_ff @(posedge i_clk) begin
    o_set_fresh <= !base[word];
    o_set_ctx   <= u1_ctx_r;
    o_set_word  <= word;
    o_set_bit   <= u1_r.seq[BIT_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (u1_valid_r && u1_r.query) begin
      o_qry_hit  <= (u1_use_r != '0);
      o_qry_ctx  <= u1_ctx_r;
      o_qry_ws   <= ws;
      o_qry_win  <= win;
      o_qry_mask <= mask;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [N_SCTX-1:0] rank_seen;

  always_comb begin
    rank_seen = '0;
    for (int c = 0; c < N_SCTX; c++) begin
      rank_seen[rank_r[c]] = 1'b1;
    end
  end

  a_rank_permutation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &rank_seen)
  else $error("aud_rx_score_ctx: ranks are not a permutation");

  a_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hit_vec))
  else $error("aud_rx_score_ctx: session held by two contexts");

  a_one_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(use_vec))
  else $error("aud_rx_score_ctx: two contexts used at once");

  a_victim_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc && (valid_r == '1) |-> $onehot(
      victim_vec & lru_vec
  ))
  else $error("aud_rx_score_ctx: victim is not the least recently used context");

  a_late_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(alloc && (late_r != '0)))
  else $error("aud_rx_score_ctx: context freed for a waiting query taken by an update");

  a_late_query :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (late_r != '0) |-> i_qry_wait || (i_op_valid && i_op_query))
  else $error("aud_rx_score_ctx: freed context kept with no query waiting");

  a_window_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) update && !u1_r.alloc |-> win_size(
      win
  ) == u1_r.size)
  else $error("aud_rx_score_ctx: update window differs from its context");

`ifndef FORMAL
  a_op_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_op_valid, i_cmd_valid}))
  else $error("aud_rx_score_ctx: unknown operation or command");
`endif
`endif

endmodule
