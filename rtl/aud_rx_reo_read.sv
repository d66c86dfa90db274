// ============================================================================
// aud_rx_reo_read.sv  Session state RAM and the read stages
// ============================================================================

module aud_rx_reo_read
  import aud_rx_pkg::*;
  import aud_rx_reo_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // Issue
    input logic i_issue_valid,
    input op_t  i_issue_op,
    input logic i_flush,

    // Write stage and history, youngest first. Only their states are used
    // here, and their page writes are forwarded at the decide stage.
    /* verilator lint_off UNUSEDSIGNAL */
    input hist_t i_wr,
    input hist_t i_hist1,
    input hist_t i_hist2,
    /* verilator lint_on UNUSEDSIGNAL */

    // Engine page reads
    input logic              i_eng_rd_en,
    input logic [PAGE_W-1:0] i_eng_rd_page,

    // Store reads
    output logic              o_time_rd_en,
    output logic [SLOT_W-1:0] o_time_rd_slot,
    input  logic [TIME_W-1:0] i_time_rd_data,
    output logic              o_page_rd_en,
    output logic [PAGE_W-1:0] o_page_rd_page,

    // Session at D for the park queue's marker
    output logic              o_d_valid,
    output logic [SESS_W-1:0] o_d_sess,

    // Decide stage operation
    output logic               o_c_busy,
    output logic               o_e_valid,
    output op_t                o_e_op,
    output sess_t              o_e_st,
    output logic  [MAPI_W-1:0] o_e_rd_idx,
    output logic  [PAGE_W-1:0] o_e_rd_page,
    output logic               o_e_rd_mapped,
    output logic  [TIME_W-1:0] o_e_time
);

  // ==========================================================================
  // Reset sweep
  // ==========================================================================

  logic              init_done_r;
  logic [SESS_W-1:0] init_sess_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_sess_r <= '0;
    end else if (!init_done_r) begin
      init_sess_r <= init_sess_r + 1'b1;
      if (init_sess_r == SESS_W'(N_SESS - 1)) begin
        init_done_r <= 1'b1;
      end
    end
  end

  assign o_init_done = init_done_r;

  // ==========================================================================
  // State RAM
  // ==========================================================================

  sess_t              ram_rdata;
  logic               ram_wr_en;
  logic  [SESS_W-1:0] ram_wr_addr;
  sess_t              ram_wr_data;

  assign ram_wr_en   = !init_done_r || i_wr.valid;
  assign ram_wr_addr = init_done_r ? i_wr.sess : init_sess_r;
  assign ram_wr_data = init_done_r ? i_wr.st : '0;

  aud_ram_1r1w #(
      .DEPTH(N_SESS),
      .WIDTH(SESS_BITS)
  ) u_state (
      .i_clk    (i_clk),
      .i_rd_en  (i_issue_valid),
      .i_rd_addr(i_issue_op.sess),
      .o_rd_data(ram_rdata),
      .i_wr_en  (ram_wr_en),
      .i_wr_addr(ram_wr_addr),
      .i_wr_data(ram_wr_data)
  );

  // A time fill reads the arrival time of its slot beside the state
  assign o_time_rd_en   = i_issue_valid && i_issue_op.kind == OP_TIME;
  assign o_time_rd_slot = i_issue_op.slot;

  // ==========================================================================
  // Stages B to D
  // ==========================================================================

  logic               b_valid_r;
  op_t                b_op_r;
  logic               c_valid_r;
  op_t                c_op_r;
  logic               d_valid_r;
  op_t                d_op_r;
  sess_t              d_st_r;
  logic  [MAPI_W-1:0] d_rd_idx_r;
  logic  [PAGE_W-1:0] d_rd_page_r;
  logic               d_rd_mapped_r;
  logic  [TIME_W-1:0] d_time_r;
  logic               e_valid_r;
  op_t                e_op_r;
  sess_t              e_st_r;
  logic  [MAPI_W-1:0] e_rd_idx_r;
  logic  [PAGE_W-1:0] e_rd_page_r;
  logic               e_rd_mapped_r;
  logic  [TIME_W-1:0] e_time_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
      c_valid_r <= 1'b0;
      d_valid_r <= 1'b0;
      e_valid_r <= 1'b0;
    end else begin
      b_valid_r <= i_issue_valid && !i_flush;
      c_valid_r <= b_valid_r && !i_flush;
      d_valid_r <= c_valid_r && !i_flush;
      e_valid_r <= d_valid_r && !i_flush;
    end
  end

  // --------------------------------------------------------------------------
  // C: state arrives, forwarded from the three steps it missed
  // --------------------------------------------------------------------------

  sess_t              c_st;
  logic  [MAPI_W-1:0] c_rd_idx;
  logic               c_rd;

  always_comb begin
    c_st = ram_rdata;
    if (i_hist2.valid && i_hist2.sess == c_op_r.sess) begin
      c_st = i_hist2.st;
    end
    if (i_hist1.valid && i_hist1.sess == c_op_r.sess) begin
      c_st = i_hist1.st;
    end
    if (i_wr.valid && i_wr.sess == c_op_r.sess) begin
      c_st = i_wr.st;
    end
  end

  // Every operation reads the page of the block of its sequence number
  // here: a frame its own, a find the block it searches, a time operation
  // and a skip the block of their frame. Every other page read is the
  // engine's, which reads only in a cycle with no operation at C.
  assign c_rd_idx = idx_of(blk_of(c_op_r.desc.seq));
  assign c_rd           = c_valid_r && c_st.mapped[c_rd_idx];
  assign o_page_rd_en = c_rd || i_eng_rd_en;
  assign o_page_rd_page = i_eng_rd_en ? i_eng_rd_page : c_st.page[c_rd_idx];

  always_ff @(posedge i_clk) begin
    b_op_r        <= i_issue_op;
    c_op_r        <= b_op_r;
    d_op_r        <= c_op_r;
    d_st_r        <= c_st;
    d_rd_idx_r    <= c_rd_idx;
    d_rd_page_r   <= c_st.page[c_rd_idx];
    d_rd_mapped_r <= c_rd;
    d_time_r      <= i_time_rd_data;
  end

  // --------------------------------------------------------------------------
  // D: forwarded from the step decided last cycle
  // --------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    e_op_r        <= d_op_r;
    e_st_r        <= (i_wr.valid && i_wr.sess == d_op_r.sess) ? i_wr.st : d_st_r;
    e_rd_idx_r    <= d_rd_idx_r;
    e_rd_page_r   <= d_rd_page_r;
    e_rd_mapped_r <= d_rd_mapped_r;
    e_time_r      <= d_time_r;
  end

  assign o_d_valid     = d_valid_r && !i_flush;
  assign o_d_sess      = d_op_r.sess;
  assign o_c_busy      = c_valid_r;
  assign o_e_valid     = e_valid_r;
  assign o_e_op        = e_op_r;
  assign o_e_st        = e_st_r;
  assign o_e_rd_idx    = e_rd_idx_r;
  assign o_e_rd_page   = e_rd_page_r;
  assign o_e_rd_mapped = e_rd_mapped_r;
  assign o_e_time      = e_time_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_issue_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_issue_valid || init_done_r)
  else $error("aud_rx_reo_read: operation issued during the reset sweep");

  a_one_page_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(c_rd && i_eng_rd_en))
  else $error("aud_rx_reo_read: frame and engine page reads in one cycle");

  // The youngest write wins: a step written this cycle is newer than both
  // history entries it shadows.
  a_forward_youngest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c_valid_r && i_wr.valid && i_wr.sess == c_op_r.sess |-> c_st == i_wr.st)
  else $error("aud_rx_reo_read: state forwarding did not take the youngest step");
`endif

endmodule
