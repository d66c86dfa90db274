// ============================================================================
// aud_rx_reo_sweep.sv  Timeout sweep FIFO of sessions holding frames
// ============================================================================

module aud_rx_reo_sweep
  import aud_rx_pkg::*;
  import aud_rx_reo_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [N_TID-1:0][TIME_W-1:0] i_timeout,

    input logic              i_push,
    input logic [SESS_W-1:0] i_push_sess,

    output logic              o_check_valid,
    output logic              o_check_timed,
    input  logic              i_check_ready,
    output logic [SESS_W-1:0] o_check_sess
);

  // The session state keeps one flag per session, so the FIFO never holds
  // more than every session once.
  logic [SESS_W-1:0] wr_ptr_r;
  logic [SESS_W-1:0] rd_ptr_r;
  logic [  SESS_W:0] count_r;
  logic [       1:0] fetch_r;
  logic              out_valid_r;
  logic [SESS_W-1:0] out_sess_r;
  logic              fetch;
  logic              recirculate;
  logic              timed;
  logic [SESS_W-1:0] rd_data;

  // A session of a TID without a timeout is checked only in a cycle that no
  // record wants, and otherwise goes back to the tail, so it takes no slot
  // from the records. Its check still clears it once it holds nothing.
  assign timed       = i_timeout[out_sess_r[TID_W-1:0]] != '0;
  assign recirculate = out_valid_r && !timed && !i_check_ready && !i_push;

  // One fetch at a time into the output register, which gives a check every
  // three cycles at most and leaves the RAM read free of write collisions
  assign fetch       = !out_valid_r && fetch_r == '0 && count_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      count_r     <= '0;
      fetch_r     <= '0;
      out_valid_r <= 1'b0;
    end else begin
      wr_ptr_r <= wr_ptr_r + SESS_W'(i_push || recirculate);
      rd_ptr_r <= rd_ptr_r + SESS_W'(fetch);
      count_r  <= count_r + (SESS_W + 1)'(i_push || recirculate) - (SESS_W + 1)'(fetch);
      fetch_r  <= {fetch_r[0], fetch};
      if (fetch_r[1]) begin
        out_valid_r <= 1'b1;
      end else if (i_check_ready || recirculate) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_r[1]) begin
      out_sess_r <= rd_data;
    end
  end

  aud_ram_1r1w #(
      .DEPTH(N_SESS),
      .WIDTH(SESS_W)
  ) u_fifo (
      .i_clk    (i_clk),
      .i_rd_en  (fetch),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(rd_data),
      .i_wr_en  (i_push || recirculate),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(i_push ? i_push_sess : out_sess_r)
  );

  assign o_check_valid = out_valid_r;
  assign o_check_timed = timed;
  assign o_check_sess  = out_sess_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_push || recirculate) || count_r < (SESS_W + 1)'(N_SESS) || fetch)
  else $error("aud_rx_reo_sweep: more pushes than sessions");

  // A check of a TID with a timeout waits for its grant. One without a
  // timeout may go back to the tail instead.
  a_check_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_check_valid && o_check_timed && !i_check_ready && !i_push
      |=> o_check_valid && $stable(
      o_check_sess
  ))
  else $error("aud_rx_reo_sweep: check changed before it was taken");
`endif

endmodule
