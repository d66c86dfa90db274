// ============================================================================
// aud_agg_ops.sv  Budget and airtime operations of a lane
// ============================================================================

module aud_agg_ops
  import aud_pkg::*;
  import aud_agg_pkg::*;
#(
    parameter int RADIO     = 0,
    parameter int ATTEMPT_W = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // Candidate and its spans
    input logic                   i_take,
    input logic   [ATTEMPT_W-1:0] i_attempt,
    input logic                   i_span_valid,
    input logic   [   TXOP_W-1:0] i_span_first,
    input logic   [   TXOP_W-1:0] i_span_rest,
    input logic                   i_have_rate,
    input logic   [   RATE_W-1:0] i_rate,
    input recip_t                 i_recip,

    // End of the read
    input logic                 i_read_end,
    input close_e               i_close_kind,
    input logic   [BYTES_W-1:0] i_close_bytes,

    // Rate unit
    output logic                  o_op_valid,
    input  logic                  i_op_ready,
    output rcp_op_t               o_op,
    input  logic                  i_res_valid,
    input  logic    [BYTES_W-1:0] i_res_bytes,

    // Results
    output logic               o_have_first,
    output logic               o_have_rest,
    output logic [BYTES_W-1:0] o_budget_first,
    output logic [BYTES_W-1:0] o_budget_rest,
    output logic               o_res_airtime,
    output logic               o_air_op,
    output logic               o_air_res
);

  localparam int TAGQ_W = 2 + ATTEMPT_W;
  localparam int TAGQ_N = 4;

  typedef struct packed {
    op_tag_e              kind;
    logic [ATTEMPT_W-1:0] attempt;
  } op_rec_t;

  // Budgets
  logic                  first_issued_r;
  logic                  rest_issued_r;
  logic                  have_first_r;
  logic                  have_rest_r;
  logic    [BYTES_W-1:0] budget_first_r;
  logic    [BYTES_W-1:0] budget_rest_r;

  // Airtime
  logic                  air_op_r;
  logic                  air_res_r;
  logic    [BYTES_W-1:0] air_bytes_r;
  logic    [ RATE_W-1:0] air_rate_r;
  recip_t                air_recip_r;

  // Operation port and tags
  logic                  op_valid_r;
  op_t                   op_r;
  logic                  op_free;
  logic                  op_load;
  op_t                   op_nxt;
  op_rec_t               op_tag_nxt;
  logic                  want_airtime;
  logic                  air_now;
  logic                  want_first;
  logic                  want_rest;
  logic                  tagq_full;
  logic                  tagq_empty;
  logic    [        2:0] tagq_count;
  op_rec_t               tagq_head;
  logic                  res_first;
  logic                  res_rest;
  logic                  res_airtime;

  // ==========================================================================
  // Operation port
  // ==========================================================================

  // The airtime of a closed batch goes first, its record holds up the next
  // open.
  assign air_now = i_read_end && i_close_kind == CLOSE_SENT;
  assign want_airtime = air_op_r || air_now;
  assign want_first = i_span_valid && i_have_rate && !first_issued_r;
  assign want_rest = i_span_valid && i_have_rate && first_issued_r && !rest_issued_r;
  assign op_free = !op_valid_r || i_op_ready;
  assign op_load = op_free && !tagq_full && (want_airtime || want_first || want_rest);

  always_comb begin
    op_nxt             = '0;
    op_nxt.radio       = RADIO_W'(RADIO);
    op_tag_nxt.attempt = i_attempt;
    if (want_airtime) begin
      op_nxt.kind     = OP_AIRTIME;
      op_nxt.bytes    = air_op_r ? air_bytes_r : i_close_bytes;
      op_nxt.rate     = air_op_r ? air_rate_r : i_rate;
      op_nxt.recip    = air_op_r ? air_recip_r : i_recip;
      op_tag_nxt.kind = TAG_AIRTIME;
    end else begin
      op_nxt.kind     = OP_BUDGET;
      op_nxt.span     = want_first ? i_span_first : i_span_rest;
      op_nxt.rate     = i_rate;
      op_nxt.recip    = i_recip;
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
                     && (tagq_head.attempt == i_attempt);
  assign res_rest    = i_res_valid && (tagq_head.kind == TAG_BUDGET_REST)
                     && (tagq_head.attempt == i_attempt);

  // ==========================================================================
  // Budgets
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_take) begin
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
      budget_first_r <= i_res_bytes;
    end
    if (res_rest) begin
      budget_rest_r <= i_res_bytes;
    end
  end

  assign o_have_first   = have_first_r;
  assign o_have_rest    = have_rest_r;
  assign o_budget_first = budget_first_r;
  assign o_budget_rest  = budget_rest_r;

  // ==========================================================================
  // Airtime
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      air_op_r  <= 1'b0;
      air_res_r <= 1'b0;
    end else if (air_now && !op_load) begin
      air_op_r <= 1'b1;
    end else if (op_load && want_airtime) begin
      air_op_r  <= 1'b0;
      air_res_r <= 1'b1;
    end else if (res_airtime) begin
      air_res_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read_end) begin
      air_bytes_r <= i_close_bytes;
      air_rate_r  <= i_rate;
      air_recip_r <= i_recip;
    end
  end

  assign o_res_airtime = res_airtime;
  assign o_air_op      = air_op_r;
  assign o_air_res     = air_res_r;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_op_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_op_valid && !i_op_ready |=> o_op_valid && $stable(
      o_op
  ))
  else $error("aud_agg_ops: operation changed before ready");

  a_result_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_valid |-> !tagq_empty)
  else $error("aud_agg_ops: result with no operation");

  a_ops_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tagq_count <= 3'(TAGQ_N))
  else $error("aud_agg_ops: operation tags over their bound");
`endif

endmodule
