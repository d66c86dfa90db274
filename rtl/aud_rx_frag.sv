// ============================================================================
// aud_rx_frag.sv  Defragmentation contexts, chaining and discard
// ============================================================================

module aud_rx_frag
  import aud_rx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [TIME_W-1:0] i_now,
    input logic [TIME_W-1:0] i_timeout,

    // Fragments and station deletes
    input  logic i_rec_valid,
    output logic o_rec_ready,
    input  rec_t i_rec,
    output logic o_cmd_done,

    // Slot offer and reservations
    input  logic              i_slot_valid,
    input  logic [SLOT_W-1:0] i_slot,
    output logic              o_slot_take,
    output logic              o_slot_resv_rel,
    output logic              o_page_resv_rel,

    // Store writes
    output logic               o_dw_valid,
    input  logic               i_dw_ready,
    output logic  [SLOT_W-1:0] o_dw_slot,
    output desc_t              o_dw_desc,
    output logic  [TIME_W-1:0] o_dw_time,
    output logic               o_link_valid,
    output logic  [SLOT_W-1:0] o_link_slot,
    output logic  [SLOT_W-1:0] o_link_next,

    // Completed MSDUs and discarded chains
    output logic  o_grp_valid,
    input  logic  i_grp_ready,
    output grp_t  o_grp,
    output logic  o_disc_valid,
    input  logic  i_disc_ready,
    output disc_t o_disc,

    // No fragment or completed MSDU inside, and last fragments settled
    output logic       o_idle,
    output logic [1:0] o_last_done
);

  // ==========================================================================
  // Types
  // ==========================================================================

  localparam logic [TIDX_W-1:0] TIDX_NON_QOS = TIDX_W'(N_TID);
  localparam int COUNT_W = FN_W + 1;
  localparam int IN_DEPTH = 2;
  localparam int DISC_DEPTH = 4;
  localparam int DONE_DEPTH = 4;
  localparam int IN_CW = $clog2(IN_DEPTH + 1);
  localparam int DISC_CW = $clog2(DISC_DEPTH + 1);
  localparam int DONE_CW = $clog2(DONE_DEPTH + 1);
  localparam int ROOM_W = DONE_CW + 2;
  localparam int SWEEP_PATIENCE = 3;

  // Record after the input, keyed by station and TIDX
  typedef struct packed {
    logic               is_cmd;
    logic [STA_W-1:0]   sta;
    logic [TIDX_W-1:0]  tidx;
    logic [LASTS_W-1:0] lasts;
    desc_t              desc;
  } op_t;

  typedef struct packed {
    logic [SN_W-1:0]   sn;
    logic [FN_W-1:0]   last_fn;
    logic [SLOT_W-1:0] first_slot;
    logic [SLOT_W-1:0] last_slot;
    logic [TIME_W-1:0] start;
  } ctx_t;

  // Completed MSDU waiting for its first-slot rewrite and the handshake
  typedef struct packed {
    logic [LASTS_W-1:0] lasts;
    desc_t              desc;
    logic [SLOT_W-1:0]  slot;
    logic [TIME_W-1:0]  stamp;
  } done_t;

  typedef enum logic [2:0] {
    ACT_DROP     = 3'd0,
    ACT_REOPEN   = 3'd1,
    ACT_OPEN     = 3'd2,
    ACT_SINGLE   = 3'd3,
    ACT_CHAIN    = 3'd4,
    ACT_COMPLETE = 3'd5,
    ACT_CMD_DONE = 3'd6,
    ACT_WAIT     = 3'd7
  } act_e;

  function automatic logic [N_FCTX-1:0] first_one(input logic [N_FCTX-1:0] bits);
    return bits & (~bits + 1'b1);
  endfunction

  function automatic logic [FCTX_W-1:0] index_of(input logic [N_FCTX-1:0] onehot);
    logic [FCTX_W-1:0] index;
    index = '0;
    for (int i = 0; i < N_FCTX; i++) begin
      if (onehot[i]) index = index | FCTX_W'(i);
    end
    return index;
  endfunction

  // ==========================================================================
  // Context table
  // ==========================================================================

  logic [N_FCTX-1:0] ctx_valid_r;
  logic [ STA_W-1:0] tag_sta_r   [N_FCTX];
  logic [TIDX_W-1:0] tag_tidx_r  [N_FCTX];
  ctx_t              ctx_r       [N_FCTX];

  // ==========================================================================
  // Input and slot take
  // ==========================================================================

  op_t               in_op;
  logic              in_push;
  logic              in_full;
  logic              in_empty;
  logic              in_pop;
  op_t               head;
  logic [ IN_CW-1:0] in_count;

  always_comb begin
    in_op.is_cmd = i_rec.is_cmd;
    in_op.sta    = i_rec.is_cmd ? i_rec.cmd.sta : i_rec.desc.sta[STA_W-1:0];
    in_op.tidx   = i_rec.desc.qos ? TIDX_W'(i_rec.desc.tid) : TIDX_NON_QOS;
    in_op.lasts  = i_rec.lasts;
    in_op.desc   = i_rec.desc;
  end

  // Agreement commands hold no context here and are taken without effect
  assign o_rec_ready = !in_full;
  assign in_push = i_rec_valid && !in_full && (!i_rec.is_cmd || i_rec.cmd.op == CMD_STA_DEL);

  aud_fifo #(
      .DEPTH(IN_DEPTH),
      .WIDTH($bits(op_t))
  ) u_in_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (in_push),
      .i_data (in_op),
      .o_full (in_full),
      .i_pop  (in_pop),
      .o_data (head),
      .o_empty(in_empty),
      .o_count(in_count)
  );

  logic              held_valid_r;
  logic [SLOT_W-1:0] held_slot_r;
  logic              head_ready;
  logic              s1_accept;

  assign o_slot_take     = !in_empty && !head.is_cmd && !held_valid_r && i_slot_valid;
  assign o_slot_resv_rel = o_slot_take;
  assign head_ready      = !in_empty && (head.is_cmd || held_valid_r || i_slot_valid);
  assign in_pop          = head_ready && s1_accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r <= 1'b0;
    end else if (in_pop) begin
      held_valid_r <= 1'b0;
    end else if (o_slot_take) begin
      held_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_slot_take) held_slot_r <= i_slot;
  end

  // ==========================================================================
  // Stage 1: descriptor write and tag compare
  // ==========================================================================

  logic              s1_valid_r;
  op_t               s1_op_r;
  logic [SLOT_W-1:0] s1_slot_r;
  logic [TIME_W-1:0] s1_stamp_r;
  logic              s1_written_r;
  logic              s1_write_req;
  logic              s1_write_taken;
  logic              s1_leave;
  logic              s2_accept;
  logic [N_FCTX-1:0] s1_hit;
  logic              s1_same;

  logic              s2_valid_r;
  op_t               s2_op_r;

  assign s1_write_req = s1_valid_r && !s1_written_r;
  assign s1_leave     = s1_valid_r && (s1_written_r || s1_write_taken) && s2_accept;
  assign s1_accept    = !s1_valid_r || s1_leave;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r   <= 1'b0;
      s1_written_r <= 1'b0;
    end else if (in_pop) begin
      s1_valid_r   <= 1'b1;
      s1_written_r <= head.is_cmd;
    end else begin
      if (s1_leave) s1_valid_r <= 1'b0;
      if (s1_write_taken) s1_written_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_pop) begin
      s1_op_r    <= head;
      s1_slot_r  <= held_valid_r ? held_slot_r : i_slot;
      s1_stamp_r <= i_now;
    end
  end

  // A command matches every context of its station
  always_comb begin
    for (int i = 0; i < N_FCTX; i++) begin
      s1_hit[i] = ctx_valid_r[i] && tag_sta_r[i] == s1_op_r.sta
               && (s1_op_r.is_cmd || tag_tidx_r[i] == s1_op_r.tidx);
    end
  end

  // The compare misses the update of the operation leaving stage 2 in the
  // same cycle. A match on its key takes that operation's resulting context.
  assign s1_same = s2_valid_r && !s2_op_r.is_cmd && s1_op_r.sta == s2_op_r.sta
                && (s1_op_r.is_cmd || s1_op_r.tidx == s2_op_r.tidx);

  // ==========================================================================
  // Stage 2: context step
  // ==========================================================================

  logic [SLOT_W-1:0] s2_slot_r;
  logic [N_FCTX-1:0] s2_hit_r;
  logic              s2_same_r;
  logic [N_FCTX-1:0] key_ctx_r;

  logic [N_FCTX-1:0] hit;
  logic [N_FCTX-1:0] select;
  logic              hit_any;
  ctx_t              ctx;
  logic [TIME_W-1:0] age;
  logic              timeout_on;
  logic              expired;
  logic              first_fn;
  logic              dup;
  logic              chain;
  logic [N_FCTX-1:0] free_select;
  logic              free_any;
  act_e              act;

  assign hit     = (s2_hit_r & ctx_valid_r) | (s2_same_r ? key_ctx_r : '0);
  assign select  = s2_op_r.is_cmd ? first_one(hit) : hit;
  assign hit_any = hit != '0;

  always_comb begin
    ctx = '0;
    for (int i = 0; i < N_FCTX; i++) begin
      if (select[i]) ctx = ctx | ctx_r[i];
    end
  end

  assign timeout_on = i_timeout != '0;
  assign age = i_now - ctx.start;
  assign expired = timeout_on && age >= i_timeout;
  assign first_fn = s2_op_r.desc.frag == '0;
  assign free_select = first_one(~ctx_valid_r);
  assign free_any = ctx_valid_r != '1;

  // Retry of the last fragment, or the next fragment of the context
  assign dup = s2_op_r.desc.retry && s2_op_r.desc.seq == ctx.sn && s2_op_r.desc.frag == ctx.last_fn;
  assign chain = s2_op_r.desc.seq == ctx.sn
              && {1'b0, s2_op_r.desc.frag} == {1'b0, ctx.last_fn} + 1'b1;

  // Steps of a fragment. An expired or broken context is dropped first, and
  // a fragment that cannot reopen it stays one more cycle to leave alone. A
  // station delete reports done once the MSDUs completed before it are out.
  // A last fragment that leaves alone also waits for those MSDUs, because the
  // input unit counts last fragments as they settle and takes the count to
  // be in order.
  logic done_busy;
  logic single_wait;

  assign single_wait = !s2_op_r.desc.more && done_busy;

  always_comb begin
    if (s2_op_r.is_cmd) begin
      if (hit_any) act = ACT_DROP;
      else if (done_busy) act = ACT_WAIT;
      else act = ACT_CMD_DONE;
    end else if (hit_any && (expired || (first_fn && !dup) || !(dup || chain))) begin
      act = first_fn ? ACT_REOPEN : ACT_DROP;
    end else if (hit_any && dup) begin
      act = single_wait ? ACT_WAIT : ACT_SINGLE;
    end else if (hit_any) begin
      act = s2_op_r.desc.more ? ACT_CHAIN : ACT_COMPLETE;
    end else if (first_fn && free_any) begin
      act = ACT_OPEN;
    end else begin
      act = single_wait ? ACT_WAIT : ACT_SINGLE;
    end
  end

  // Stage control
  logic               disc_full;
  logic               done_room;
  logic               sweep_force;
  logic               s2_act;
  logic               s2_done;
  logic               op_disc;
  disc_t              op_disc_data;
  logic               open;
  logic  [N_FCTX-1:0] open_select;
  logic               ctx_free;
  logic               ctx_chain;

  assign s2_act      = s2_valid_r && !disc_full && done_room && !sweep_force;
  assign s2_done     = s2_act && act != ACT_DROP && act != ACT_WAIT;
  assign s2_accept   = !s2_valid_r || s2_done;

  assign op_disc     = s2_act && (act == ACT_DROP || act == ACT_REOPEN || act == ACT_SINGLE);
  assign open        = s2_act && (act == ACT_OPEN || act == ACT_REOPEN);
  assign open_select = (act == ACT_OPEN) ? free_select : select;
  assign ctx_free    = s2_act && (act == ACT_DROP || act == ACT_COMPLETE);
  assign ctx_chain   = s2_act && act == ACT_CHAIN;

  always_comb begin
    if (act == ACT_SINGLE) begin
      op_disc_data.slot   = s2_slot_r;
      op_disc_data.count  = COUNT_W'(1);
      op_disc_data.status = hit_any ? ST_DUPLICATE : ST_DEFRAG_ERROR;
    end else begin
      op_disc_data.slot   = ctx.first_slot;
      op_disc_data.count  = COUNT_W'(ctx.last_fn) + 1'b1;
      op_disc_data.status = s2_op_r.is_cmd ? ST_FLUSHED : ST_DEFRAG_ERROR;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_same_r  <= 1'b0;
    end else if (s2_accept) begin
      s2_valid_r <= s1_leave;
      s2_same_r  <= s1_same;
    end else begin
      s2_same_r <= 1'b0;
    end
  end

  // A waiting operation folds its key's context into its own hit, because
  // key_ctx_r describes only the edge at which it entered.
  always_ff @(posedge i_clk) begin
    if (s2_accept) begin
      s2_op_r   <= s1_op_r;
      s2_slot_r <= s1_slot_r;
      s2_hit_r  <= s1_hit;
    end else begin
      s2_hit_r <= hit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_ctx_r <= '0;
    end else if (s2_done && !s2_op_r.is_cmd) begin
      case (act)
        ACT_OPEN:     key_ctx_r <= free_select;
        ACT_COMPLETE: key_ctx_r <= '0;
        default:      key_ctx_r <= select;
      endcase
    end
  end

  // ==========================================================================
  // Timeout sweep
  // ==========================================================================

  // The sweep visits one context per cycle beside the operation in stage 2
  // and drops an expired one when the operation pushes no discard. After
  // SWEEP_PATIENCE refusals the operation waits one cycle for it.
  logic  [FCTX_W-1:0] sweep_ptr_r;
  logic  [       1:0] sweep_wait_r;
  logic  [TIME_W-1:0] sweep_start;
  logic  [SLOT_W-1:0] sweep_first_slot;
  logic  [  FN_W-1:0] sweep_last_fn;
  logic  [TIME_W-1:0] sweep_age;
  logic               sweep_expired;
  logic               sweep_claimed;
  logic               sweep_discard;
  logic               sweep_refused;
  disc_t              sweep_disc_data;

  assign sweep_start            = ctx_r[sweep_ptr_r].start;
  assign sweep_first_slot       = ctx_r[sweep_ptr_r].first_slot;
  assign sweep_last_fn          = ctx_r[sweep_ptr_r].last_fn;
  assign sweep_age              = i_now - sweep_start;
  assign sweep_expired          = ctx_valid_r[sweep_ptr_r] && timeout_on && sweep_age >= i_timeout;
  assign sweep_claimed          = s2_valid_r && hit[sweep_ptr_r];
  assign sweep_discard          = sweep_expired && !sweep_claimed && !disc_full && !op_disc;
  assign sweep_refused          = sweep_expired && !sweep_claimed && !disc_full && op_disc;
  assign sweep_force            = sweep_wait_r == 2'(SWEEP_PATIENCE);

  assign sweep_disc_data.slot   = sweep_first_slot;
  assign sweep_disc_data.count  = COUNT_W'(sweep_last_fn) + 1'b1;
  assign sweep_disc_data.status = ST_DEFRAG_ERROR;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_ptr_r  <= '0;
      sweep_wait_r <= '0;
    end else begin
      if (!sweep_expired || sweep_claimed || sweep_discard) begin
        sweep_ptr_r <= (sweep_ptr_r == FCTX_W'(N_FCTX - 1)) ? '0 : sweep_ptr_r + 1'b1;
      end
      if (sweep_refused) sweep_wait_r <= sweep_wait_r + 1'b1;
      else if (!disc_full) sweep_wait_r <= '0;
    end
  end

  // ==========================================================================
  // Context updates
  // ==========================================================================

  logic [N_FCTX-1:0] sweep_select;

  always_comb begin
    sweep_select = '0;
    sweep_select[sweep_ptr_r] = sweep_discard;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_valid_r <= '0;
    end else begin
      for (int i = 0; i < N_FCTX; i++) begin
        if (open && open_select[i]) ctx_valid_r[i] <= 1'b1;
        else if ((ctx_free && select[i]) || sweep_select[i]) ctx_valid_r[i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < N_FCTX; i++) begin
        tag_sta_r[i]  <= '0;
        tag_tidx_r[i] <= '0;
      end
    end else begin
      for (int i = 0; i < N_FCTX; i++) begin
        if (open && open_select[i]) begin
          tag_sta_r[i]  <= s2_op_r.sta;
          tag_tidx_r[i] <= s2_op_r.tidx;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N_FCTX; i++) begin
      if (open && open_select[i]) begin
        ctx_r[i].sn         <= s2_op_r.desc.seq;
        ctx_r[i].last_fn    <= s2_op_r.desc.frag;
        ctx_r[i].first_slot <= s2_slot_r;
        ctx_r[i].last_slot  <= s2_slot_r;
        ctx_r[i].start      <= i_now;
      end else if (ctx_chain && select[i]) begin
        ctx_r[i].last_fn   <= s2_op_r.desc.frag;
        ctx_r[i].last_slot <= s2_slot_r;
      end
    end
  end

  // Links, releases and command done, one cycle after the step
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_link_valid    <= 1'b0;
      o_page_resv_rel <= 1'b0;
      o_cmd_done      <= 1'b0;
    end else begin
      o_link_valid    <= s2_act && (act == ACT_CHAIN || act == ACT_COMPLETE);
      o_page_resv_rel <= s2_done && !s2_op_r.is_cmd && act != ACT_COMPLETE;
      o_cmd_done      <= s2_done && act == ACT_CMD_DONE;
    end
  end

  always_ff @(posedge i_clk) begin
    o_link_slot <= ctx.last_slot;
    o_link_next <= s2_slot_r;
  end

  // ==========================================================================
  // Discards
  // ==========================================================================

  logic disc_push;
  disc_t disc_data;
  logic disc_empty;
  logic [DISC_CW-1:0] disc_count;

  assign disc_push = op_disc || sweep_discard;
  assign disc_data = op_disc ? op_disc_data : sweep_disc_data;

  aud_fifo #(
      .DEPTH(DISC_DEPTH),
      .WIDTH($bits(disc_t))
  ) u_disc_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (disc_push),
      .i_data (disc_data),
      .o_full (disc_full),
      .i_pop  (o_disc_valid && i_disc_ready),
      .o_data (o_disc),
      .o_empty(disc_empty),
      .o_count(disc_count)
  );

  assign o_disc_valid = !disc_empty;

  // ==========================================================================
  // Completion
  // ==========================================================================

  // The first fragment's descriptor is kept per context for the group
  // record. Reads and writes both go out one cycle after the step, so a
  // completion right after an open reads the new descriptor.
  logic                ram_wr_en_r;
  logic  [ FCTX_W-1:0] ram_wr_index_r;
  desc_t               ram_wr_desc_r;
  desc_t               ram_rd_desc;
  logic  [ FCTX_W-1:0] ram_rd_index_r;
  logic  [        2:0] fetch_valid_r;
  logic  [ SLOT_W-1:0] fetch_slot_r   [3];
  logic  [LASTS_W-1:0] fetch_lasts_r  [3];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_wr_en_r   <= 1'b0;
      fetch_valid_r <= '0;
    end else begin
      ram_wr_en_r   <= open;
      fetch_valid_r <= {fetch_valid_r[1:0], s2_act && act == ACT_COMPLETE};
    end
  end

  always_ff @(posedge i_clk) begin
    ram_wr_index_r  <= index_of(open_select);
    ram_wr_desc_r   <= s2_op_r.desc;
    ram_rd_index_r  <= index_of(select);
    fetch_slot_r[0] <= ctx.first_slot;
    fetch_slot_r[1] <= fetch_slot_r[0];
    fetch_slot_r[2] <= fetch_slot_r[1];
  end

  // The group takes the order stamp of its last fragment
  always_ff @(posedge i_clk) begin
    fetch_lasts_r[0] <= s2_op_r.lasts;
    fetch_lasts_r[1] <= fetch_lasts_r[0];
    fetch_lasts_r[2] <= fetch_lasts_r[1];
  end

  aud_ram_1r1w #(
      .DEPTH(N_FCTX),
      .WIDTH($bits(desc_t))
  ) u_first_desc (
      .i_clk    (i_clk),
      .i_rd_en  (fetch_valid_r[0]),
      .i_rd_addr(ram_rd_index_r),
      .o_rd_data(ram_rd_desc),
      .i_wr_en  (ram_wr_en_r),
      .i_wr_addr(ram_wr_index_r),
      .i_wr_data(ram_wr_desc_r)
  );

  done_t               done_in;
  done_t               done_head;
  logic                done_empty;
  logic  [DONE_CW-1:0] done_count;
  logic                rewritten_r;
  logic                rewrite_req;
  logic                rewrite_taken;
  logic                grp_fire;
  logic                done_full;

  assign done_busy = fetch_valid_r != '0 || !done_empty;

  // A command waits at the input for this, so that the MSDUs completed by
  // earlier fragments reach the session pipeline ahead of it.
  assign o_idle = in_empty && !s1_valid_r && !s2_valid_r && !done_busy;

  // A last fragment is settled when its MSDU is handed over, or when it
  // leaves on its own without completing one.
  assign o_last_done = 2'(grp_fire) +
      2'(s2_done && !s2_op_r.is_cmd && !s2_op_r.desc.more && act != ACT_COMPLETE);

  assign done_in.lasts = fetch_lasts_r[2];
  assign done_in.desc = ram_rd_desc;
  assign done_in.slot = fetch_slot_r[2];
  assign done_in.stamp = i_now;

  // Every completion in flight holds a place, so the FIFO never refuses one
  assign done_room = ROOM_W'(done_count) + ROOM_W'(fetch_valid_r[0]) + ROOM_W'(fetch_valid_r[1])
                   + ROOM_W'(fetch_valid_r[2]) < ROOM_W'(DONE_DEPTH);

  aud_fifo #(
      .DEPTH(DONE_DEPTH),
      .WIDTH($bits(done_t))
  ) u_done_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (fetch_valid_r[2]),
      .i_data (done_in),
      .o_full (done_full),
      .i_pop  (grp_fire),
      .o_data (done_head),
      .o_empty(done_empty),
      .o_count(done_count)
  );

  // The first slot is written again with the time of completion, which is
  // the arrival time that the session pipeline reads for a held MSDU.
  assign rewrite_req = !done_empty && !rewritten_r;
  assign o_grp_valid = !done_empty && rewritten_r;
  assign o_grp.lasts = done_head.lasts;
  assign o_grp.desc  = done_head.desc;
  assign o_grp.slot  = done_head.slot;
  assign o_grp.resv  = 1'b1;
  assign grp_fire    = o_grp_valid && i_grp_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rewritten_r <= 1'b0;
    end else if (grp_fire) begin
      rewritten_r <= 1'b0;
    end else if (rewrite_taken) begin
      rewritten_r <= 1'b1;
    end
  end

  // ==========================================================================
  // Descriptor write port
  // ==========================================================================

  // A write offered and not taken keeps its source until it is taken
  logic dw_lock_r;
  logic dw_lock_rewrite_r;
  logic dw_rewrite;

  assign dw_rewrite     = dw_lock_r ? dw_lock_rewrite_r : rewrite_req;
  assign o_dw_valid     = dw_rewrite ? rewrite_req : s1_write_req;
  assign o_dw_slot      = dw_rewrite ? done_head.slot : s1_slot_r;
  assign o_dw_desc      = dw_rewrite ? done_head.desc : s1_op_r.desc;
  assign o_dw_time      = dw_rewrite ? done_head.stamp : s1_stamp_r;
  assign s1_write_taken = o_dw_valid && i_dw_ready && !dw_rewrite;
  assign rewrite_taken  = o_dw_valid && i_dw_ready && dw_rewrite;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dw_lock_r         <= 1'b0;
      dw_lock_rewrite_r <= 1'b0;
    end else begin
      dw_lock_r         <= o_dw_valid && !i_dw_ready;
      dw_lock_rewrite_r <= dw_rewrite;
    end
  end

  // ==========================================================================
  // Unused fields
  // ==========================================================================

  logic unused;

  assign unused = ^{
    in_count,
    disc_count,
    done_full,
    i_rec.cmd.tid,
    i_rec.cmd.win,
    i_rec.cmd.ssn,
    i_rec.is_bar,
    i_rec.pass,
    i_rec.status,
    i_rec.agr,
    i_rec.resv,
    i_rec.desc.sta
  };

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic key_clash;

  always_comb begin
    key_clash = 1'b0;
    for (int i = 0; i < N_FCTX; i++) begin
      for (int j = i + 1; j < N_FCTX; j++) begin
        if (ctx_valid_r[i] && ctx_valid_r[j] && tag_sta_r[i] == tag_sta_r[j]
            && tag_tidx_r[i] == tag_tidx_r[j]) begin
          key_clash = 1'b1;
        end
      end
    end
  end

  a_one_context_per_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !key_clash)
  else $error("aud_rx_frag: two contexts hold one key");

  a_hit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && !s2_op_r.is_cmd |-> $onehot0(
      hit
  ))
  else $error("aud_rx_frag: fragment matches several contexts");

  a_rec_is_fragment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rec_valid && !i_rec.is_cmd |-> i_rec.resv && !i_rec.pass
      && (i_rec.desc.more || i_rec.desc.frag != '0))
  else $error("aud_rx_frag: record is not a reserved fragment");

  a_rec_cmd_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rec_valid && i_rec.is_cmd |-> i_rec.cmd.op == CMD_STA_DEL)
  else $error("aud_rx_frag: command other than a station delete");

  a_rec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rec_valid && !o_rec_ready |=> i_rec_valid && $stable(
      i_rec
  ))
  else $error("aud_rx_frag: record changed before ready");

  a_take_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slot_take |-> i_slot_valid)
  else $error("aud_rx_frag: slot taken without an offer");

  a_dw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dw_valid && !i_dw_ready |=> o_dw_valid && $stable(
      {o_dw_slot, o_dw_desc, o_dw_time}
  ))
  else $error("aud_rx_frag: descriptor write changed before ready");

  a_grp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grp_valid && !i_grp_ready |=> o_grp_valid && $stable(
      o_grp
  ))
  else $error("aud_rx_frag: group changed before ready");

  a_disc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_disc_valid && !i_disc_ready |=> o_disc_valid && $stable(
      o_disc
  ))
  else $error("aud_rx_frag: discard changed before ready");

  a_disc_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      disc_push |-> disc_data.count >= COUNT_W'(1) && disc_data.count <= COUNT_W'(16))
  else $error("aud_rx_frag: chain of %0d fragments", disc_data.count);

  a_link_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_link_valid |-> o_link_slot != o_link_next)
  else $error("aud_rx_frag: slot linked to itself");

  a_done_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch_valid_r[2] |-> done_count < DONE_CW'(DONE_DEPTH))
  else $error("aud_rx_frag: completion without a place");

  a_last_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_done && !s2_op_r.is_cmd && !s2_op_r.desc.more && act != ACT_COMPLETE |-> !done_busy)
  else $error("aud_rx_frag: last fragment settled ahead of a completed MSDU");

  a_sweep_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sweep_force && sweep_expired && !sweep_claimed && !disc_full |-> sweep_discard)
  else $error("aud_rx_frag: forced sweep visit did not discard");

  // Proofs take no unknown values
`ifndef FORMAL
  a_rec_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_rec_valid))
  else $error("aud_rx_frag: record valid unknown");
`endif
`endif

endmodule
