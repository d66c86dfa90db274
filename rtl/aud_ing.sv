// ============================================================================
// aud_ing.sv  Descriptor validation and dynamic-threshold admission
// ============================================================================

module aud_ing
  import aud_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_init_done,
    output logic o_init_done,

    // Descriptor ingress
    input  logic         i_tvalid,
    output logic         o_tready,
    input  logic [127:0] i_tdata,

    // Configuration
    input logic                  i_enable,
    input logic    [ STAN_W-1:0] i_num_sta,
    input logic    [BLOCK_W-1:0] i_headroom,
    input ac_cfg_t [   N_AC-1:0] i_ac_cfg,
    input logic                  i_sta_wr_valid,
    input sta_wr_t               i_sta_wr,
    input logic    [   TS_W-1:0] i_now_tu,

    // Station delete
    input  logic             i_del_valid,
    input  logic [STA_W-1:0] i_del_sta,
    output logic             o_del_drained,

    // Enqueue
    output logic                o_enq_valid,
    input  logic                i_enq_ready,
    output enq_t                o_enq,
    input  logic [BLOCKN_W-1:0] i_free_blocks,

    // Occupancy decrements
    input  logic     i_occ_valid,
    output logic     o_occ_ready,
    input  occ_dec_t i_occ,

    // Releases
    output logic  o_rel_valid,
    input  logic  i_rel_ready,
    output cmpl_t o_rel,

    // Counter events
    output logic     o_cnt_valid,
    input  logic     i_cnt_ready,
    output cnt_evt_t o_cnt,

    output logic o_evt_invalid
);

  localparam int OUT_DEPTH = 8;
  localparam int OUT_CW = $clog2(OUT_DEPTH + 1);
  localparam int DATA_SPARE = 3;  // data in stages 0 to 2, drop not yet known
  localparam int LOSSLESS_SPARE = 2;  // lossless made invalid in stage 0
  localparam int REL_DEPTH = OUT_DEPTH + DATA_SPARE + LOSSLESS_SPARE;
  localparam int REL_CW = $clog2(REL_DEPTH + 1);
  localparam int NEED_W = REL_CW + 1;
  localparam int PEND_W = 5;  // admits not yet seen in i_free_blocks
  localparam int SPAN_W = BLOCKN_W + 1;
  localparam int LIMIT_W = 30;  // 4 * (F - H) * 2^alpha with 6 fraction bits
  localparam int FREE_LAG = 4;  // cycles from an enqueue to i_free_blocks
  localparam int CFG_W = $bits(sta_cfg_t);

  // Operation in the admission pipeline
  typedef struct packed {
    logic               occ;       // occupancy decrement, no descriptor
    logic               invalid;
    logic               lossless;
    logic               no_block;  // accepted with no free block in reserve
    logic               refused;   // invalid at the handshake
    desc_t              desc;
    logic [AC_W-1:0]    ac;
    logic [TS_W-1:0]    ts;
    logic [DESCN_W-1:0] count;     // decrement
  } op_t;

  // ==========================================================================
  // Station enables
  // ==========================================================================

  // A delete clears the enable. Re-enabling takes a commit, which is refused
  // upstream while the delete runs.
  logic [N_STA-1:0] enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= '0;
    end else begin
      if (i_sta_wr_valid) begin
        enable_r[i_sta_wr.sta] <= i_sta_wr.cfg.enable;
      end
      if (i_del_valid) begin
        enable_r[i_del_sta] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Acceptance
  // ==========================================================================

  desc_t              desc_in;
  logic               init_ok;
  logic  [       3:0] valid_r;  // stages 0 to 3
  op_t                op_r                      [4];
  logic               occ_last_r;
  logic  [PEND_W-1:0] pending_r;
  logic  [OUT_CW-1:0] enq_count;
  logic  [REL_CW-1:0] rel_count;
  logic  [OUT_CW-1:0] cnt_count;
  logic  [       2:0] descs_ahead;
  logic               enq_room;
  logic               cnt_room;
  logic               rel_room_invalid;
  logic               rel_room_data;
  logic               rel_room_lossless;
  logic  [  PEND_W:0] reserved;
  logic               block_room;
  logic               in_lossless;
  logic               in_enable;
  logic               in_valid;
  logic               queue_room;
  logic               desc_room;
  logic               occ_pick;
  logic               desc_accept;
  logic               occ_accept;

  assign init_ok = i_init_done && o_init_done;

  // Blocks owed to descriptors in flight
  assign reserved = (PEND_W + 1)'(pending_r) + (PEND_W + 1)'(descs_ahead)
      - (PEND_W + 1)'(valid_r[3] && !op_r[3].occ);
  assign block_room = i_free_blocks > BLOCKN_W'(reserved);

  // Validity as stage 0 will see it, with this cycle's commit or delete of
  // the station applied to its enable
  always_comb begin
    in_enable = enable_r[desc_in.sta];
    if (i_sta_wr_valid && i_sta_wr.sta == desc_in.sta) begin
      in_enable = i_sta_wr.cfg.enable;
    end
    if (i_del_valid && i_del_sta == desc_in.sta) begin
      in_enable = 1'b0;
    end
  end

  assign in_lossless = desc_in.cls == CLASS_MGMT || desc_in.cls == CLASS_EAPOL;
  assign in_valid = STAN_W'(desc_in.sta) < i_num_sta && in_enable
      && desc_in.cls != CLASS_RSVD
      && desc_in.len != '0 && desc_in.len <= LEN_W'(MPDU_LEN_MAX);

  // Each descriptor waits only for the queues it can use. Only a valid
  // lossless one waits for a block, because data is dropped without one. An
  // idle bus takes the data case, so that ready never follows the data of a
  // cycle without a descriptor.
  always_comb begin
    if (i_tvalid && !in_valid) begin
      queue_room = rel_room_invalid;
    end else if (i_tvalid && in_lossless) begin
      queue_room = enq_room && cnt_room && rel_room_lossless && block_room;
    end else begin
      queue_room = enq_room && cnt_room && rel_room_data;
    end
  end

  assign desc_room = init_ok && queue_room;

  // Decrements go first, except right after one while a descriptor waits.
  assign occ_pick = i_occ_valid && !(occ_last_r && i_tvalid && desc_room);
  assign o_occ_ready = init_ok && occ_pick;
  assign o_tready = desc_room && !occ_pick;
  assign desc_accept = i_tvalid && o_tready;
  assign occ_accept = i_occ_valid && o_occ_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_last_r <= 1'b0;
    end else if (occ_accept || desc_accept) begin
      occ_last_r <= occ_accept;
    end
  end

  // ==========================================================================
  // Stage 0, validation and occupancy read
  // ==========================================================================

  op_t op_in;

  assign desc_in = desc_t'(i_tdata);

  always_comb begin
    op_in          = '0;
    op_in.occ      = occ_accept;
    op_in.desc     = desc_in;
    op_in.ts       = i_now_tu;
    op_in.count    = DESCN_W'(i_occ.count);
    op_in.ac       = tid_to_ac(desc_in.tid);
    op_in.lossless = in_lossless;
    op_in.no_block = !block_room;
    op_in.refused  = !in_valid;
    if (occ_accept) begin
      op_in.desc.sta = i_occ.queue[QUEUE_W-1:TID_W];
      op_in.desc.tid = i_occ.queue[TID_W-1:0];
    end
  end

  logic   stage0_invalid;
  queue_t stage0_queue;

  assign stage0_queue = {op_r[0].desc.sta, op_r[0].desc.tid};
  // The delete of this cycle is looked at too, so that everything admitted
  // for the station has left stage 3 when the drain count is taken. A
  // descriptor invalid at its handshake stays invalid, should NUM_STA change
  // in between, because it was taken with room in the release queue only.
  assign stage0_invalid = !op_r[0].occ
      && (STAN_W'(op_r[0].desc.sta) >= i_num_sta || !enable_r[op_r[0].desc.sta]
          || op_r[0].refused || (op_r[0].lossless && op_r[0].no_block)
          || (i_del_valid && i_del_sta == op_r[0].desc.sta)
          || op_r[0].desc.cls == CLASS_RSVD || op_r[0].desc.len == '0
          || op_r[0].desc.len > LEN_W'(MPDU_LEN_MAX));

  // ==========================================================================
  // Stage 1, threshold
  // ==========================================================================

  // The descriptor one stage ahead is still being decided, so the limit is
  // made for both outcomes and picked in stage 2.
  logic signed [   SPAN_W:0] span;
  logic        [LIMIT_W-1:0] limit_keep_wide;
  logic        [LIMIT_W-1:0] limit_less_wide;
  logic signed [   SPAN_W:0] free_wide;
  logic signed [   SPAN_W:0] taken_wide;
  logic        [        3:0] alpha_shift;
  logic                      room_keep_r;
  logic                      room_less_r;
  logic        [       23:0] limit_keep_r;
  logic        [       23:0] limit_less_r;

  assign free_wide = (SPAN_W + 1)'(i_free_blocks);
  assign taken_wide = (SPAN_W + 1)'(pending_r) + (SPAN_W + 1)'(i_headroom);
  assign span = free_wide - taken_wide;

  // Adding 8 to a 4-bit two's complement exponent flips its sign bit.
  assign alpha_shift = {~i_ac_cfg[op_r[1].ac].alpha[ALPHA_W-1], i_ac_cfg[op_r[1].ac].alpha[2:0]};
  assign limit_keep_wide = LIMIT_W'(span[BLOCK_W:0]) << alpha_shift;
  assign limit_less_wide = LIMIT_W'(span[BLOCK_W:0] - 1'b1) << alpha_shift;

  always_ff @(posedge i_clk) begin
    room_keep_r  <= span > 0;
    room_less_r  <= span > 1;
    limit_keep_r <= limit_keep_wide[LIMIT_W-1:6];
    limit_less_r <= limit_less_wide[LIMIT_W-1:6];
  end

  // ==========================================================================
  // Stage 2, admission
  // ==========================================================================

  logic [DESCN_W-1:0] occ_count;
  logic               ahead_admit_r;
  logic               room;
  logic [       23:0] limit;
  logic               admit;
  logic               drop;
  logic [DESCN_W-1:0] count_next;
  logic               admit_r;
  logic               drop_r;
  logic [DESCN_W-1:0] count_r;

  assign room  = ahead_admit_r ? room_less_r : room_keep_r;
  assign limit = ahead_admit_r ? limit_less_r : limit_keep_r;

  always_comb begin
    admit = 1'b0;
    drop  = 1'b0;
    if (valid_r[2] && !op_r[2].occ && !op_r[2].invalid) begin
      if (op_r[2].lossless || (room && 24'(occ_count) < limit)) begin
        admit = 1'b1;
      end else begin
        drop = 1'b1;
      end
    end
  end

  // A decrement past zero would leave the queue refusing data for good, so
  // the count stops at zero. The assertions flag it.
  always_comb begin
    if (op_r[2].occ) begin
      count_next = (occ_count > op_r[2].count) ? occ_count - op_r[2].count : '0;
    end else begin
      count_next = occ_count + DESCN_W'(admit);
    end
  end

  always_ff @(posedge i_clk) begin
    admit_r <= admit;
    drop_r  <= drop;
    count_r <= count_next;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_admit_r <= 1'b0;
    end else begin
      ahead_admit_r <= admit;
    end
  end

  // ==========================================================================
  // Pipeline registers
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[2:0], desc_accept || occ_accept};
    end
  end

  always_ff @(posedge i_clk) begin
    op_r[0]         <= op_in;
    op_r[1]         <= op_r[0];
    op_r[1].invalid <= stage0_invalid;
    op_r[2]         <= op_r[1];
    op_r[3]         <= op_r[2];
  end

  aud_ing_occ u_occ (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_init_done(o_init_done),
      .i_rd_valid (valid_r[0]),
      .i_rd_queue (stage0_queue),
      .o_rd_count (occ_count),
      .i_wr_valid (valid_r[3]),
      .i_wr_queue ({op_r[3].desc.sta, op_r[3].desc.tid}),
      .i_wr_count (count_r)
  );

  // ==========================================================================
  // Admits not yet seen in the free count
  // ==========================================================================

  logic                enq_push;
  logic                rel_push;
  logic                cnt_push;
  logic                enq_pop;
  logic [FREE_LAG-2:0] handshake_r;

  assign enq_pop = o_enq_valid && i_enq_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r   <= '0;
      handshake_r <= '0;
    end else begin
      pending_r   <= pending_r + PEND_W'(admit) - PEND_W'(handshake_r[FREE_LAG-2]);
      handshake_r <= {handshake_r[FREE_LAG-3:0], enq_pop};
    end
  end

  // ==========================================================================
  // Output entries owed
  // ==========================================================================

  // Descriptors in flight are counted for every queue they may still use.
  // Any stage-0 descriptor counts for the release queue, because a delete or
  // a NUM_STA write can still make it invalid there, and data counts until
  // its drop is known in stage 3.
  logic [       3:0] stage_desc;
  logic [       3:0] stage_enq;
  logic [       3:0] stage_rel;
  logic [       3:0] stage_cnt;
  logic [       2:0] enq_ahead;
  logic [       2:0] rel_ahead;
  logic [       2:0] cnt_ahead;
  logic [NEED_W-1:0] enq_need;
  logic [NEED_W-1:0] rel_need;
  logic [NEED_W-1:0] cnt_need;

  for (genvar stage = 0; stage < 4; stage++) begin : g_stage_desc
    assign stage_desc[stage] = valid_r[stage] && !op_r[stage].occ;
  end

  assign stage_enq[0] = stage_desc[0] && !op_r[0].refused;
  assign stage_rel[0] = stage_desc[0];
  assign stage_cnt[0] = stage_desc[0] && !op_r[0].refused;

  for (genvar stage = 1; stage < 3; stage++) begin : g_stage_use
    assign stage_enq[stage] = stage_desc[stage] && !op_r[stage].invalid;
    assign stage_rel[stage] = stage_desc[stage] && (op_r[stage].invalid || !op_r[stage].lossless);
    assign stage_cnt[stage] = stage_desc[stage] && !op_r[stage].invalid;
  end

  assign stage_enq[3] = enq_push;
  assign stage_rel[3] = rel_push;
  assign stage_cnt[3] = cnt_push;

  always_comb begin
    descs_ahead = '0;
    enq_ahead   = '0;
    rel_ahead   = '0;
    cnt_ahead   = '0;
    for (int stage = 0; stage < 4; stage++) begin
      descs_ahead = descs_ahead + 3'(stage_desc[stage]);
      enq_ahead   = enq_ahead + 3'(stage_enq[stage]);
      rel_ahead   = rel_ahead + 3'(stage_rel[stage]);
      cnt_ahead   = cnt_ahead + 3'(stage_cnt[stage]);
    end
  end

  // Invalid descriptors stop at OUT_DEPTH release entries and data at
  // DATA_SPARE more. The last LOSSLESS_SPARE entries are kept for lossless
  // descriptors made invalid in stage 0. Once both are used while the egress
  // port holds every record, a valid lossless descriptor waits too.
  assign enq_need = NEED_W'(enq_count) + NEED_W'(enq_ahead) + 1'b1;
  assign rel_need = NEED_W'(rel_count) + NEED_W'(rel_ahead) + 1'b1;
  assign cnt_need = NEED_W'(cnt_count) + NEED_W'(cnt_ahead) + 1'b1;

  assign enq_room = enq_need <= NEED_W'(OUT_DEPTH);
  assign cnt_room = cnt_need <= NEED_W'(OUT_DEPTH);
  assign rel_room_invalid = rel_need <= NEED_W'(OUT_DEPTH);
  assign rel_room_data = rel_need <= NEED_W'(OUT_DEPTH + DATA_SPARE);
  assign rel_room_lossless = rel_need <= NEED_W'(REL_DEPTH);

  // ==========================================================================
  // Stage 3, outputs
  // ==========================================================================

  enq_t     enq_in;
  cmpl_t    rel_in;
  cnt_evt_t cnt_in;
  logic     enq_empty;
  logic     enq_full;
  logic     rel_full;
  logic     cnt_full;
  logic     rel_empty;
  logic     cnt_empty;

  assign enq_push = valid_r[3] && admit_r;
  assign rel_push = valid_r[3] && (drop_r || op_r[3].invalid);
  assign cnt_push = valid_r[3] && (admit_r || drop_r);

  always_comb begin
    enq_in             = '0;
    enq_in.queue       = {op_r[3].desc.sta, op_r[3].desc.tid};
    enq_in.slot.addr   = op_r[3].desc.addr;
    enq_in.slot.len    = op_r[3].desc.len;
    enq_in.slot.cookie = op_r[3].desc.cookie;
    enq_in.slot.cls    = op_r[3].desc.cls;
    enq_in.slot.ts     = op_r[3].ts;

    rel_in             = '0;
    rel_in.cookie      = op_r[3].desc.cookie;
    rel_in.status      = op_r[3].invalid ? ST_INVALID : ST_DROPPED;
    rel_in.tid         = op_r[3].desc.tid;
    rel_in.sta         = op_r[3].desc.sta;
    rel_in.len         = op_r[3].desc.len;
    rel_in.addr        = op_r[3].desc.addr;

    cnt_in             = '0;
    cnt_in.kind        = admit_r ? CNT_ENQ : CNT_DROP;
    cnt_in.sta         = op_r[3].desc.sta;
    cnt_in.ac          = op_r[3].ac;
    cnt_in.amount      = MEAS_W'(1);
  end

  aud_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(enq_t))
  ) u_enq_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (enq_push),
      .i_data (enq_in),
      .o_full (enq_full),
      .i_pop  (enq_pop),
      .o_data (o_enq),
      .o_empty(enq_empty),
      .o_count(enq_count)
  );

  aud_fifo #(
      .DEPTH(REL_DEPTH),
      .WIDTH($bits(cmpl_t))
  ) u_rel_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rel_push),
      .i_data (rel_in),
      .o_full (rel_full),
      .i_pop  (o_rel_valid && i_rel_ready),
      .o_data (o_rel),
      .o_empty(rel_empty),
      .o_count(rel_count)
  );

  aud_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(cnt_evt_t))
  ) u_cnt_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (cnt_push),
      .i_data (cnt_in),
      .o_full (cnt_full),
      .i_pop  (o_cnt_valid && i_cnt_ready),
      .o_data (o_cnt),
      .o_empty(cnt_empty),
      .o_count(cnt_count)
  );

  assign o_enq_valid   = !enq_empty;
  assign o_rel_valid   = !rel_empty;
  assign o_cnt_valid   = !cnt_empty;
  assign o_evt_invalid = valid_r[3] && op_r[3].invalid;

  // ==========================================================================
  // Delete drain
  // ==========================================================================

  // Descriptors taken before the delete have left stage 3 two cycles after
  // it. Those admitted then wait in the enqueue FIFO, which drains in order,
  // so counting its entries at that point and their pops is enough.
  logic [       1:0] drain_wait_r;
  logic              drain_active_r;
  logic [OUT_CW-1:0] drain_left_r;
  logic              drained_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_wait_r   <= '0;
      drain_active_r <= 1'b0;
      drain_left_r   <= '0;
      drained_r      <= 1'b0;
    end else begin
      drained_r <= 1'b0;
      if (i_del_valid) begin
        drain_wait_r <= 2'd2;
      end else if (drain_wait_r != '0) begin
        drain_wait_r <= drain_wait_r - 1'b1;
        if (drain_wait_r == 2'd1) begin
          drain_active_r <= 1'b1;
          drain_left_r   <= enq_count + OUT_CW'(enq_push) - OUT_CW'(enq_pop);
        end
      end else if (drain_active_r) begin
        if (drain_left_r == '0) begin
          drain_active_r <= 1'b0;
          drained_r      <= 1'b1;
        end else begin
          drain_left_r <= drain_left_r - OUT_CW'(enq_pop);
        end
      end
    end
  end

  assign o_del_drained = drained_r;

  logic unused_bits;
  assign unused_bits = ^{i_enable, i_sta_wr.cfg[CFG_W-2:0], enq_full, rel_full, cnt_full,
                         limit_keep_wide[5:0], limit_less_wide[5:0]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The free count may already show the enqueue of three cycles ago, which
  // is still pending here, so that one is not counted twice.
  logic [ BLOCKN_W:0] blocks_left_r;
  logic [BLOCK_W-1:0] headroom_d1_r;

  always_ff @(posedge i_clk) begin
    blocks_left_r <= (BLOCKN_W + 1)'(i_free_blocks) - (BLOCKN_W + 1)'(pending_r)
        + (BLOCKN_W + 1)'(handshake_r[FREE_LAG-2]);
    headroom_d1_r <= i_headroom;
  end

  a_ing_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tvalid && !o_tready |=> i_tvalid && $stable(
      i_tdata
  ))
  else $error("aud_ing: descriptor dropped or changed before its transfer");

  a_occ_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_occ_valid && !o_occ_ready |=> i_occ_valid && $stable(
      i_occ
  ))
  else $error("aud_ing: decrement dropped or changed before its transfer");

  a_enq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_enq_valid && !i_enq_ready |=> o_enq_valid && $stable(
      o_enq
  ))
  else $error("aud_ing: enqueue changed before its transfer");

  a_held_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_ok |-> !o_tready && !o_occ_ready)
  else $error("aud_ing: transfer accepted before the reset sweep ended");

  a_one_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(desc_accept && occ_accept))
  else $error("aud_ing: two operations in one cycle");

  a_admit_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      admit |-> !blocks_left_r[BLOCKN_W] && blocks_left_r > (BLOCKN_W + 1)'(ahead_admit_r))
  else $error("aud_ing: descriptor admitted with no free block");

  a_data_headroom :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      admit && !op_r[2].lossless
      |-> !blocks_left_r[BLOCKN_W]
          && blocks_left_r > (BLOCKN_W + 1)'(headroom_d1_r) + (BLOCKN_W + 1)'(ahead_admit_r))
  else $error("aud_ing: data descriptor admitted into the headroom");

  a_no_block_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[1] && !op_r[1].occ && op_r[1].no_block
      |-> op_r[1].invalid || !op_r[1].lossless)
  else $error("aud_ing: valid lossless descriptor let in with no free block");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[2] && op_r[2].occ |-> occ_count >= op_r[2].count)
  else $error("aud_ing: occupancy decrement below zero");

  a_pending_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r <= PEND_W'(OUT_DEPTH + FREE_LAG))
  else $error("aud_ing: pending admit count out of range");

  a_enq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enq_push |-> !enq_full || enq_pop)
  else $error("aud_ing: enqueue pushed while full");

  a_rel_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rel_push |-> !rel_full || (o_rel_valid && i_rel_ready))
  else $error("aud_ing: release pushed while full");

  a_cnt_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cnt_push |-> !cnt_full || (o_cnt_valid && i_cnt_ready))
  else $error("aud_ing: counter event pushed while full");

  a_out_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      enq_need <= NEED_W'(OUT_DEPTH + 1) && cnt_need <= NEED_W'(OUT_DEPTH + 1)
      && rel_need <= NEED_W'(REL_DEPTH + 1))
  else $error("aud_ing: output entries owed past a queue depth");

  a_refused_invalid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[1] && !op_r[1].occ && op_r[1].refused |-> op_r[1].invalid)
  else $error("aud_ing: descriptor invalid at its handshake admitted");

  a_one_delete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_del_valid |-> drain_wait_r == '0 && !drain_active_r)
  else $error("aud_ing: delete while another drains");
`endif

endmodule
