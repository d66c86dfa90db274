// ============================================================================
// aud_agg_open.sv  Window and reader opens of a lane
// ============================================================================

module aud_agg_open
  import aud_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input logic   i_take,
    input logic   i_drop,
    input logic   i_wait,
    input queue_t i_queue,

    // Window open
    output logic      o_open_valid,
    input  logic      i_open_ready,
    output queue_t    o_open_queue,
    input  logic      i_open_rsp_valid,
    input  logic      i_open_ok,
    input  open_rsp_t i_open_rsp,
    input  logic      i_rec_pend,

    // Buffer reader
    output logic     o_rd_open_valid,
    input  logic     i_rd_open_ready,
    output queue_t   o_rd_open_queue,
    input  logic     i_rd_info_valid,
    input  rd_info_t i_rd_info,
    input  logic     i_commit_valid,
    input  logic     i_commit_ready,

    // State of both opens
    output logic      o_have_rsp,
    output logic      o_open_ok,
    output open_rsp_t o_rsp,
    output logic      o_rd_want,
    output logic      o_rd_owed,
    output logic      o_rd_mine,
    output logic      o_have_info,
    output logic      o_info_empty,
    output queue_t    o_rd_queue,
    output logic      o_read_dropped
);

  // Window open
  logic      open_want_r;
  logic      have_rsp_r;
  logic      open_ok_r;
  open_rsp_t rsp_r;

  // Reader
  logic      rd_want_r;
  logic      rd_owed_r;
  logic      rd_mine_r;
  logic      have_info_r;
  logic      info_empty_r;
  queue_t    rd_queue_r;
  logic      rd_accept;

  // ==========================================================================
  // Window open
  // ==========================================================================

  // The tracker takes one record for every successful open of a context, so
  // the next open waits for the record of the previous one.
  assign o_open_valid = open_want_r && !i_rec_pend;
  assign o_open_queue = i_queue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_want_r <= 1'b0;
      have_rsp_r  <= 1'b0;
    end else if (i_take) begin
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

  assign o_have_rsp = have_rsp_r;
  assign o_open_ok = open_ok_r;
  assign o_rsp = rsp_r;

  // ==========================================================================
  // Reader
  // ==========================================================================

  // The reader open goes out no earlier than the window open handshake,
  // because an earlier snapshot could predate the walk that clears busy. The
  // tracker takes every open in the cycle it is offered, so the valid alone
  // marks the handshake and the reader open leaves from registers.
  //
  // A reader open that was asserted is completed even when its candidate is
  // dropped, and the read is then ended by a commit of zero.
  assign o_rd_open_valid = rd_want_r && !rd_owed_r && (!open_want_r || o_open_valid);
  assign o_rd_open_queue = i_queue;
  assign rd_accept = o_rd_open_valid && i_rd_open_ready;
  assign o_read_dropped = i_drop && (rd_mine_r || o_rd_open_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_want_r   <= 1'b0;
      rd_owed_r   <= 1'b0;
      rd_mine_r   <= 1'b0;
      have_info_r <= 1'b0;
    end else begin
      if (i_take) begin
        rd_want_r <= 1'b1;
        rd_mine_r <= 1'b0;
      end else if (rd_accept) begin
        rd_want_r <= 1'b0;
        rd_mine_r <= i_wait && !i_drop;
      end else if (i_drop) begin
        rd_want_r <= rd_want_r && o_rd_open_valid;
        rd_mine_r <= 1'b0;
      end

      if (rd_accept) begin
        rd_owed_r   <= 1'b1;
        have_info_r <= 1'b0;
      end else begin
        if (i_commit_valid && i_commit_ready) begin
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

  assign o_rd_want    = rd_want_r;
  assign o_rd_owed    = rd_owed_r;
  assign o_rd_mine    = rd_mine_r;
  assign o_have_info  = have_info_r;
  assign o_info_empty = info_empty_r;
  assign o_rd_queue   = rd_queue_r;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_open_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_open_valid && !i_open_ready |=> o_open_valid && $stable(
      o_open_queue
  ))
  else $error("aud_agg_open: open changed before ready");

  a_open_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_open_valid |-> i_open_ready)
  else $error("aud_agg_open: window open not taken in the cycle it was offered");

  a_rd_open_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_open_valid && !i_rd_open_ready |=> o_rd_open_valid && $stable(
      o_rd_open_queue
  ))
  else $error("aud_agg_open: reader open changed before ready");

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_open_rsp_valid |-> !open_want_r && !have_rsp_r && i_wait)
  else $error("aud_agg_open: unexpected open response");

  a_info_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_info_valid |-> rd_owed_r && !have_info_r)
  else $error("aud_agg_open: unexpected reader info");
`endif

endmodule
