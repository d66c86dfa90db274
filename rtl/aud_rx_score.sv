// ============================================================================
// aud_rx_score.sv  BlockAck scoreboards of the three radios
// ============================================================================

module aud_rx_score
  import aud_rx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // Updates from the input handshakes
    input  logic    [N_RADIO-1:0] i_upd_valid,
    output logic    [N_RADIO-1:0] o_upd_ready,
    input  sb_upd_t [N_RADIO-1:0] i_upd,

    // Commands, one pulse as each passes the input arbiter
    input logic i_cmd_valid,
    input cmd_t i_cmd,

    // Queries and answers
    input  logic [N_RADIO-1:0]       i_qry_valid,
    output logic [N_RADIO-1:0]       o_qry_ready,
    input  qry_t [N_RADIO-1:0]       i_qry_data,
    output logic [N_RADIO-1:0]       o_ans_tvalid,
    input  logic [N_RADIO-1:0]       i_ans_tready,
    output logic [N_RADIO-1:0][63:0] o_ans_tdata,
    output logic [N_RADIO-1:0]       o_ans_tlast
);

  // ==========================================================================
  // Radios
  // ==========================================================================

  for (genvar r = 0; r < N_RADIO; r++) begin : g_radio
    aud_rx_score_radio #(
        .RADIO(r)
    ) u_radio (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_init_done (i_init_done),
        .i_upd_valid (i_upd_valid[r]),
        .o_upd_ready (o_upd_ready[r]),
        .i_upd       (i_upd[r]),
        .i_cmd_valid (i_cmd_valid),
        .i_cmd       (i_cmd),
        .i_qry_valid (i_qry_valid[r]),
        .o_qry_ready (o_qry_ready[r]),
        .i_qry       (i_qry_data[r]),
        .o_ans_tvalid(o_ans_tvalid[r]),
        .i_ans_tready(i_ans_tready[r]),
        .o_ans_tdata (o_ans_tdata[r]),
        .o_ans_tlast (o_ans_tlast[r])
    );
  end

endmodule
