// ============================================================================
// aud_rx_out_queue.sv  Shift queue with every entry visible
// ============================================================================

module aud_rx_out_queue #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_full,
    input  logic             i_pop,

    // Entry 0 is the oldest
    output logic [DEPTH-1:0]            o_valid,
    output logic [DEPTH-1:0][WIDTH-1:0] o_data
);

  logic [DEPTH-1:0]            valid_r;
  logic [DEPTH-1:0][WIDTH-1:0] data_r;
  logic [DEPTH-1:0]            kept;
  logic [DEPTH-1:0][WIDTH-1:0] kept_data;
  logic [DEPTH-1:0]            load;
  logic [DEPTH-1:0]            valid_nxt;
  logic [DEPTH-1:0][WIDTH-1:0] data_nxt;

  // ==========================================================================
  // Shift and fill
  // ==========================================================================

  // A pop shifts every entry down by one. A push fills the first empty entry
  // after the shift, so a full queue takes a push in the cycle of a pop.
  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (i_pop) begin
        kept[entry]      = (entry + 1 < DEPTH) ? valid_r[(entry+1)%DEPTH] : 1'b0;
        kept_data[entry] = data_r[(entry+1)%DEPTH];
      end else begin
        kept[entry]      = valid_r[entry];
        kept_data[entry] = data_r[entry];
      end
    end

    for (int entry = 0; entry < DEPTH; entry++) begin
      load[entry] = i_push && !kept[entry] && (entry == 0 || kept[(entry+DEPTH-1)%DEPTH]);
      valid_nxt[entry] = kept[entry] || load[entry];
      data_nxt[entry] = load[entry] ? i_data : kept_data[entry];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pop || i_push) begin
      data_r <= data_nxt;
    end
  end

  assign o_valid = valid_r;
  assign o_data  = data_r;
  assign o_full  = valid_r[DEPTH-1];

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  initial begin
    if (DEPTH < 2) $error("aud_rx_out_queue: DEPTH must be at least 2");
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push && o_full |-> i_pop)
  else $error("aud_rx_out_queue: push while full");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> valid_r[0])
  else $error("aud_rx_out_queue: pop while empty");

  // Valid entries are packed from entry 0
  a_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (valid_r & (valid_r + 1'b1)) == '0)
  else $error("aud_rx_out_queue: entries not packed");
`endif

endmodule
