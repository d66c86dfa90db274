// ============================================================================
// aud_rx_out_buf.sv  Delivery beat buffer with two push ports
// ============================================================================

module aud_rx_out_buf #(
    parameter  int DEPTH = 6,
    parameter  int WIDTH = 8,
    localparam int CW    = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Beat a goes ahead of beat b when both are pushed
    input logic             i_push_a,
    input logic [WIDTH-1:0] i_data_a,
    input logic             i_push_b,
    input logic [WIDTH-1:0] i_data_b,

    input  logic             i_pop,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data,
    output logic [   CW-1:0] o_count
);

  localparam int PW = $clog2(DEPTH);

  logic [WIDTH-1:0] slot_r  [DEPTH];
  logic [   PW-1:0] head_r;
  logic [   PW-1:0] tail_r;
  logic [   PW-1:0] tail_b;
  logic [   CW-1:0] count_r;

  function automatic logic [PW-1:0] step(input logic [PW-1:0] ptr, input logic [1:0] count);
    logic [PW:0] sum;
    sum = {1'b0, ptr} + (PW + 1)'(count);
    return (sum >= (PW + 1)'(DEPTH)) ? PW'(sum - (PW + 1)'(DEPTH)) : sum[PW-1:0];
  endfunction

  // ==========================================================================
  // Pointers and storage
  // ==========================================================================

  assign tail_b = step(tail_r, {1'b0, i_push_a});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      head_r  <= step(head_r, {1'b0, i_pop});
      tail_r  <= step(tail_r, 2'(i_push_a) + 2'(i_push_b));
      count_r <= count_r + CW'(i_push_a) + CW'(i_push_b) - CW'(i_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push_a) begin
      slot_r[tail_r] <= i_data_a;
    end
    if (i_push_b) begin
      slot_r[tail_b] <= i_data_b;
    end
  end

  // The head pointer never passes DEPTH - 1, so the read is a plain select
  always_comb begin
    o_data = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (head_r == PW'(entry)) begin
        o_data = slot_r[entry];
      end
    end
  end

  assign o_valid = (count_r != '0);
  assign o_count = count_r;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  initial begin
    if (DEPTH < 2) $error("aud_rx_out_buf: DEPTH must be at least 2");
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(count_r) + 32'(i_push_a) + 32'(i_push_b) <= DEPTH + 32'(i_pop))
  else $error("aud_rx_out_buf: push past the depth");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("aud_rx_out_buf: pop while empty");
`endif

endmodule
