// ============================================================================
// aud_rx_csr_cnt.sv  Counters per station and TIDX, read-modify-write
// ============================================================================

module aud_rx_csr_cnt
  import aud_rx_pkg::*;
#(
    localparam int N_CNT = 7
) (
    input logic i_clk,
    input logic i_rst_n,

    output logic o_init_done,

    // Row copy for the CNT_* registers
    input  logic                         i_snap_valid,
    output logic                         o_snap_ready,
    input  logic [CROW_W-1:0]            i_snap_row,
    output logic                         o_snap_done,
    output logic [ N_CNT-1:0][CNT_W-1:0] o_snapshot,

    // Received records and delivery beats
    input logic [N_RADIO-1:0]             i_rcv_valid,
    input logic [N_RADIO-1:0][ STA_W-1:0] i_rcv_sta,
    input logic [N_RADIO-1:0][TIDX_W-1:0] i_rcv_tidx,
    input logic                           i_dlv_valid,
    input dlv_t                           i_dlv_data
);

  // ==========================================================================
  // Rows and events
  // ==========================================================================

  localparam int N_BEAT_CNT = N_CNT - 1;
  localparam int FIFO_DEPTH = 8;
  localparam int FIFO_CW = $clog2(FIFO_DEPTH + 1);
  localparam int RCV_DEPTH = 32;
  localparam int RCV_PW = $clog2(RCV_DEPTH);
  localparam int RCV_CW = $clog2(RCV_DEPTH + 1);
  localparam int RCV_COPY_MAX = 16;
  localparam int PUSH_W = $clog2(N_RADIO + 1);
  localparam logic [TIDX_W-1:0] TIDX_NON_QOS = TIDX_W'(N_TID);

  // Beat counters in row order, as in the CNT_* registers after RECEIVED
  localparam int C_DELIVERED = 0;
  localparam int C_DUPLICATE = 1;
  localparam int C_OLD = 2;
  localparam int C_SKIPPED = 3;
  localparam int C_NO_SPACE = 4;
  localparam int C_DEFRAG_ERROR = 5;

  typedef struct packed {
    logic [CROW_W-1:0]     row;
    logic [N_BEAT_CNT-1:0] inc;
    logic [SKIP_W-1:0]     skip;
  } beat_t;

  typedef enum logic {
    OP_EVENT = 1'b0,
    OP_SNAP  = 1'b1
  } op_e;

  typedef struct packed {
    logic              valid;
    op_e               op;
    logic [CROW_W-1:0] row;
  } rcv_stage_t;

  typedef struct packed {
    logic  valid;
    op_e   op;
    beat_t beat;
  } beat_stage_t;

  function automatic logic [RCV_CW-1:0] count_ones(input logic [RCV_DEPTH-1:0] bits);
    logic [RCV_CW-1:0] sums[RCV_DEPTH];
    for (int i = 0; i < RCV_DEPTH; i++) sums[i] = RCV_CW'(bits[i]);
    for (int level = 1; level <= RCV_PW; level++) begin
      for (int i = 0; i < (RCV_DEPTH >> level); i++) sums[i] = sums[2*i] + sums[2*i+1];
    end
    return sums[0];
  endfunction

  function automatic logic [CROW_W-1:0] row_of(input logic [STA_W-1:0] sta,
                                               input logic [TIDX_W-1:0] tidx);
    return CROW_W'({sta, 3'b000}) + CROW_W'(sta) + CROW_W'(tidx);
  endfunction

  // Input registers
  logic  [N_RADIO-1:0]             rcv_in_valid_r;
  logic  [N_RADIO-1:0][CROW_W-1:0] rcv_in_row_r;
  logic                            beat_in_valid_r;
  beat_t                           beat_in_r;
  logic                            beat_counted;
  beat_t                           beat_in;

  // FLUSHED and INVALID beats are not counted, but the skip that a flushed
  // MSDU carries is.
  always_comb begin
    beat_in.row =
        row_of(i_dlv_data.sta[STA_W-1:0], i_dlv_data.qos ? TIDX_W'(i_dlv_data.tid) : TIDX_NON_QOS);
    beat_in.inc = '0;
    beat_in.skip = '0;
    beat_counted = 1'b1;
    case (status_e'(i_dlv_data.status))
      ST_DELIVERED: begin
        beat_in.inc[C_DELIVERED] = 1'b1;
        beat_in.skip             = i_dlv_data.skip;
      end
      ST_DUPLICATE:    beat_in.inc[C_DUPLICATE] = 1'b1;
      ST_OLD:          beat_in.inc[C_OLD] = 1'b1;
      ST_NO_SPACE:     beat_in.inc[C_NO_SPACE] = 1'b1;
      ST_DEFRAG_ERROR: beat_in.inc[C_DEFRAG_ERROR] = 1'b1;
      ST_FLUSHED: begin
        beat_in.skip = i_dlv_data.skip;
        beat_counted = i_dlv_data.skip != '0;
      end
      default:         beat_counted = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rcv_in_valid_r  <= '0;
      beat_in_valid_r <= 1'b0;
    end else begin
      rcv_in_valid_r  <= i_rcv_valid;
      beat_in_valid_r <= i_dlv_valid && beat_counted;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < N_RADIO; r++) begin
      rcv_in_row_r[r] <= row_of(i_rcv_sta[r], i_rcv_tidx[r]);
    end
    beat_in_r <= beat_in;
  end

  // ==========================================================================
  // Event queues
  // ==========================================================================

  // Events wait here while a row copy takes the read ports for one cycle
  logic                beat_full;
  logic                beat_empty;
  logic                beat_pop;
  beat_t               beat_head;
  logic  [FIFO_CW-1:0] beat_count;

  aud_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH($bits(beat_t))
  ) u_beat_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (beat_in_valid_r),
      .i_data (beat_in_r),
      .o_full (beat_full),
      .i_pop  (beat_pop),
      .o_data (beat_head),
      .o_empty(beat_empty),
      .o_count(beat_count)
  );

  // Received events enter up to three in a cycle, in radio order. The front
  // ends hold at most 12 records and pass one per cycle, so the queue gains
  // at most 13 entries after a copy or after it ran empty, and RCV_COPY_MAX
  // plus that fits in RCV_DEPTH.
  logic                             rcv_empty;
  logic                             rcv_room;
  logic                             rcv_pop;
  logic [   CROW_W-1:0]             rcv_head;
  logic [RCV_DEPTH-1:0]             rcv_used_r;
  logic [RCV_DEPTH-1:0][CROW_W-1:0] rcv_slot_r;
  logic [   RCV_PW-1:0]             rcv_head_r;
  logic [   RCV_PW-1:0]             rcv_tail_r;
  logic [   RCV_CW-1:0]             rcv_count_r;
  logic [   RCV_PW-1:0]             rcv_tail_nxt;
  logic [  N_RADIO-1:0][RCV_PW-1:0] rcv_push_slot;
  logic [   PUSH_W-1:0]             rcv_push_count;

  always_comb begin
    rcv_tail_nxt   = rcv_tail_r;
    rcv_push_count = '0;
    for (int r = 0; r < N_RADIO; r++) begin
      rcv_push_slot[r] = rcv_tail_nxt;
      rcv_tail_nxt     = rcv_tail_nxt + RCV_PW'(rcv_in_valid_r[r]);
      rcv_push_count   = rcv_push_count + PUSH_W'(rcv_in_valid_r[r]);
    end
  end

  assign rcv_empty = rcv_count_r == '0;
  assign rcv_room  = rcv_count_r < RCV_CW'(RCV_COPY_MAX);
  assign rcv_head  = rcv_slot_r[rcv_head_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rcv_used_r  <= '0;
      rcv_head_r  <= '0;
      rcv_tail_r  <= '0;
      rcv_count_r <= '0;
    end else begin
      for (int e = 0; e < RCV_DEPTH; e++) begin
        if (rcv_pop && rcv_head_r == RCV_PW'(e)) rcv_used_r[e] <= 1'b0;
        for (int r = 0; r < N_RADIO; r++) begin
          if (rcv_in_valid_r[r] && rcv_push_slot[r] == RCV_PW'(e)) rcv_used_r[e] <= 1'b1;
        end
      end
      if (rcv_pop) rcv_head_r <= rcv_head_r + 1'b1;
      rcv_tail_r  <= rcv_tail_nxt;
      rcv_count_r <= rcv_count_r + RCV_CW'(rcv_push_count) - RCV_CW'(rcv_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < N_RADIO; r++) begin
      if (rcv_in_valid_r[r]) rcv_slot_r[rcv_push_slot[r]] <= rcv_in_row_r[r];
    end
  end

  // ==========================================================================
  // Issue
  // ==========================================================================

  logic                     sweep_done_r;
  logic        [CROW_W-1:0] sweep_row_r;
  logic                     snap_issue;
  rcv_stage_t               rcv_issue;
  rcv_stage_t               rcv_s1_r;
  rcv_stage_t               rcv_s2_r;
  beat_stage_t              beat_issue;
  beat_stage_t              beat_s1_r;
  beat_stage_t              beat_s2_r;

  // A copy waits while a queue is full, so no event is ever refused
  assign snap_issue   = i_snap_valid && sweep_done_r && rcv_room && !beat_full;
  assign o_snap_ready = snap_issue;
  assign rcv_pop      = sweep_done_r && !snap_issue && !rcv_empty;
  assign beat_pop     = sweep_done_r && !snap_issue && !beat_empty;

  always_comb begin
    rcv_issue.valid     = snap_issue || rcv_pop;
    rcv_issue.op        = snap_issue ? OP_SNAP : OP_EVENT;
    rcv_issue.row       = snap_issue ? i_snap_row : rcv_head;

    beat_issue.valid    = snap_issue || beat_pop;
    beat_issue.op       = snap_issue ? OP_SNAP : OP_EVENT;
    beat_issue.beat     = beat_head;
    beat_issue.beat.row = snap_issue ? i_snap_row : beat_head.row;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_done_r <= 1'b0;
      sweep_row_r  <= '0;
      rcv_s1_r     <= '0;
      rcv_s2_r     <= '0;
      beat_s1_r    <= '0;
      beat_s2_r    <= '0;
    end else begin
      if (!sweep_done_r) begin
        sweep_row_r <= sweep_row_r + 1'b1;
        if (sweep_row_r == CROW_W'(N_CROW - 1)) sweep_done_r <= 1'b1;
      end
      rcv_s1_r  <= rcv_issue;
      rcv_s2_r  <= rcv_s1_r;
      beat_s1_r <= beat_issue;
      beat_s2_r <= beat_s1_r;
    end
  end

  assign o_init_done = sweep_done_r;

  // ==========================================================================
  // Received counters
  // ==========================================================================

  logic [ CNT_W-1:0] rcv_rd_data;
  logic              rcv_wr_en;
  logic [CROW_W-1:0] rcv_wr_row;
  logic [ CNT_W-1:0] rcv_wr_data;
  logic [ CNT_W-1:0] rcv_current;
  logic              rcv_hist1_valid_r;
  logic [CROW_W-1:0] rcv_hist1_row_r;
  logic [ CNT_W-1:0] rcv_hist1_data_r;
  logic [ CNT_W-1:0] rcv_hist2_data_r;
  logic              rcv_fwd1_r;
  logic              rcv_fwd2_r;

  // RAM ports are idle in reset, because the sweep row and the queues are
  // unknown until the first reset edge has acted.
  aud_ram_1r1w #(
      .DEPTH(N_CROW),
      .WIDTH(CNT_W)
  ) u_rcv_ram (
      .i_clk    (i_clk),
      .i_rd_en  (rcv_issue.valid && i_rst_n),
      .i_rd_addr(rcv_issue.row),
      .o_rd_data(rcv_rd_data),
      .i_wr_en  (rcv_wr_en && i_rst_n),
      .i_wr_addr(rcv_wr_row),
      .i_wr_data(rcv_wr_data)
  );

  // The two previous writes are not yet in the read data. Their row
  // matches are taken a stage early to keep the compare off the adder path.
  always_comb begin
    rcv_current = rcv_rd_data;
    if (rcv_fwd2_r) rcv_current = rcv_hist2_data_r;
    if (rcv_fwd1_r) rcv_current = rcv_hist1_data_r;
  end

  always_comb begin
    if (!sweep_done_r) begin
      rcv_wr_en   = 1'b1;
      rcv_wr_row  = sweep_row_r;
      rcv_wr_data = '0;
    end else begin
      rcv_wr_en   = rcv_s2_r.valid && rcv_s2_r.op == OP_EVENT;
      rcv_wr_row  = rcv_s2_r.row;
      rcv_wr_data = rcv_current + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rcv_hist1_valid_r <= 1'b0;
      rcv_fwd1_r        <= 1'b0;
      rcv_fwd2_r        <= 1'b0;
    end else begin
      rcv_hist1_valid_r <= rcv_wr_en && sweep_done_r;
      rcv_fwd1_r        <= rcv_wr_en && sweep_done_r && rcv_wr_row == rcv_s1_r.row;
      rcv_fwd2_r        <= rcv_hist1_valid_r && rcv_hist1_row_r == rcv_s1_r.row;
    end
  end

  always_ff @(posedge i_clk) begin
    rcv_hist1_row_r  <= rcv_wr_row;
    rcv_hist1_data_r <= rcv_wr_data;
    rcv_hist2_data_r <= rcv_hist1_data_r;
  end

  // ==========================================================================
  // Delivery counters
  // ==========================================================================

  localparam int BEAT_W = N_BEAT_CNT * CNT_W;

  logic [N_BEAT_CNT-1:0][CNT_W-1:0] beat_rd_data;
  logic                             beat_wr_en;
  logic [    CROW_W-1:0]            beat_wr_row;
  logic [N_BEAT_CNT-1:0][CNT_W-1:0] beat_wr_data;
  logic [N_BEAT_CNT-1:0][CNT_W-1:0] beat_current;
  logic                             beat_hist1_valid_r;
  logic [    CROW_W-1:0]            beat_hist1_row_r;
  logic [N_BEAT_CNT-1:0][CNT_W-1:0] beat_hist1_data_r;
  logic [N_BEAT_CNT-1:0][CNT_W-1:0] beat_hist2_data_r;
  logic                             beat_fwd1_r;
  logic                             beat_fwd2_r;

  aud_ram_1r1w #(
      .DEPTH(N_CROW),
      .WIDTH(BEAT_W)
  ) u_beat_ram (
      .i_clk    (i_clk),
      .i_rd_en  (beat_issue.valid && i_rst_n),
      .i_rd_addr(beat_issue.beat.row),
      .o_rd_data(beat_rd_data),
      .i_wr_en  (beat_wr_en && i_rst_n),
      .i_wr_addr(beat_wr_row),
      .i_wr_data(beat_wr_data)
  );

  always_comb begin
    beat_current = beat_rd_data;
    if (beat_fwd2_r) beat_current = beat_hist2_data_r;
    if (beat_fwd1_r) beat_current = beat_hist1_data_r;
  end

  always_comb begin
    if (!sweep_done_r) begin
      beat_wr_en   = 1'b1;
      beat_wr_row  = sweep_row_r;
      beat_wr_data = '0;
    end else begin
      beat_wr_en  = beat_s2_r.valid && beat_s2_r.op == OP_EVENT;
      beat_wr_row = beat_s2_r.beat.row;
      for (int c = 0; c < N_BEAT_CNT; c++) begin
        beat_wr_data[c] = beat_current[c] + CNT_W'(beat_s2_r.beat.inc[c]);
      end
      beat_wr_data[C_SKIPPED] = beat_current[C_SKIPPED] + CNT_W'(beat_s2_r.beat.skip);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_hist1_valid_r <= 1'b0;
      beat_fwd1_r        <= 1'b0;
      beat_fwd2_r        <= 1'b0;
    end else begin
      beat_hist1_valid_r <= beat_wr_en && sweep_done_r;
      beat_fwd1_r        <= beat_wr_en && sweep_done_r && beat_wr_row == beat_s1_r.beat.row;
      beat_fwd2_r        <= beat_hist1_valid_r && beat_hist1_row_r == beat_s1_r.beat.row;
    end
  end

  always_ff @(posedge i_clk) begin
    beat_hist1_row_r  <= beat_wr_row;
    beat_hist1_data_r <= beat_wr_data;
    beat_hist2_data_r <= beat_hist1_data_r;
  end

  // ==========================================================================
  // Row copy
  // ==========================================================================

  // Received events still queued at the copy's issue are written after it,
  // so the copy adds those of its row. The match is taken in the issue cycle
  // and counted in the next.
  logic [RCV_DEPTH-1:0] queued_match;
  logic [RCV_DEPTH-1:0] queued_match_r;
  logic [   RCV_CW-1:0] queued_count_r;

  always_comb begin
    for (int e = 0; e < RCV_DEPTH; e++) begin
      queued_match[e] = rcv_used_r[e] && (rcv_slot_r[e] == i_snap_row);
    end
  end

  always_ff @(posedge i_clk) begin
    queued_match_r <= queued_match;
    queued_count_r <= count_ones(queued_match_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_snapshot  <= '0;
      o_snap_done <= 1'b0;
    end else begin
      o_snap_done <= rcv_s2_r.valid && rcv_s2_r.op == OP_SNAP;
      if (rcv_s2_r.valid && rcv_s2_r.op == OP_SNAP) begin
        o_snapshot <= {beat_current, rcv_current + CNT_W'(queued_count_r)};
      end
    end
  end

  logic unused;

  assign unused = ^{beat_count, beat_s2_r.beat.inc[C_SKIPPED], i_dlv_data.addr,
                    i_dlv_data.reserved, i_dlv_data.radio, i_dlv_data.len, i_dlv_data.last,
                    i_dlv_data.first, i_dlv_data.retry, i_dlv_data.more, i_dlv_data.mgmt,
                    i_dlv_data.frag, i_dlv_data.seq, i_dlv_data.sta};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_snap_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rcv_s2_r.valid && rcv_s2_r.op == OP_SNAP |-> beat_s2_r.valid && beat_s2_r.op == OP_SNAP)
  else $error("aud_rx_csr_cnt: row copy out of step between the counter RAMs");

  a_rcv_row_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rcv_issue.valid |-> int'(rcv_issue.row) < N_CROW)
  else $error("aud_rx_csr_cnt: received counter row %0d out of range", rcv_issue.row);

  a_beat_row_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_issue.valid |-> int'(beat_issue.beat.row) < N_CROW)
  else $error("aud_rx_csr_cnt: delivery counter row %0d out of range", beat_issue.beat.row);

  a_no_event_before_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !sweep_done_r |-> i_rcv_valid == '0 && !i_dlv_valid)
  else $error("aud_rx_csr_cnt: event during the reset sweep");

  a_rcv_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(rcv_count_r) + int'(rcv_push_count) <= RCV_DEPTH + int'(rcv_pop))
  else $error("aud_rx_csr_cnt: received event queue overflow");

  a_rcv_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      rcv_used_r
  ) == int'(rcv_count_r))
  else $error("aud_rx_csr_cnt: received event queue entries out of step with its count");

  a_rcv_head_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rcv_empty || rcv_used_r[rcv_head_r])
  else $error("aud_rx_csr_cnt: received event queue head not in use");

  // Each value read for a row equals a model of the RAM updated at every
  // write, which checks the forwarding of both pipelines.
`ifndef FORMAL
  logic [ CNT_W-1:0] rcv_model [N_CROW];
  logic [BEAT_W-1:0] beat_model[N_CROW];

  always_ff @(posedge i_clk) begin
    if (rcv_wr_en) rcv_model[rcv_wr_row] <= rcv_wr_data;
    if (beat_wr_en) beat_model[beat_wr_row] <= beat_wr_data;
  end

  a_rcv_forwarding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rcv_s2_r.valid |-> rcv_current == rcv_model[rcv_s2_r.row])
  else $error("aud_rx_csr_cnt: received counter of row %0d read stale", rcv_s2_r.row);

  a_beat_forwarding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_s2_r.valid |-> beat_current == beat_model[beat_s2_r.beat.row])
  else $error("aud_rx_csr_cnt: delivery counters of row %0d read stale", beat_s2_r.beat.row);
`endif
`endif

endmodule
