// ============================================================================
// tb_aud_top.sv  Top-level testbench wrapper with flat radio ports
// ============================================================================

`timescale 1ns / 1ps

module tb_aud_top;

  import aud_pkg::*;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic [63:0] cycle = '0;

  always_ff @(posedge clk) cycle <= cycle + 64'd1;

  // ==========================================================================
  // Host side
  // ==========================================================================

  logic         ing_tvalid = 1'b0;
  logic         ing_tready;
  logic [127:0] ing_tdata = '0;
  logic         ing_tlast = 1'b0;

  // Read-only copy for the ingress monitor, stamped with the cycle count
  wire          ingmon_tvalid = ing_tvalid;
  wire          ingmon_tready = ing_tready;
  wire  [127:0] ingmon_tdata = ing_tdata;
  wire  [ 63:0] ingmon_tuser = cycle;

  logic         egr_tvalid;
  logic         egr_tready = 1'b0;
  logic [127:0] egr_tdata;
  logic         egr_tlast;
  wire  [ 63:0] egr_tuser = cycle;

  logic         rate_tvalid = 1'b0;
  logic         rate_tready;
  logic [ 27:0] rate_tdata = '0;

  wire          ratemon_tvalid = rate_tvalid;
  wire          ratemon_tready = rate_tready;
  wire  [ 27:0] ratemon_tdata = rate_tdata;
  wire  [ 63:0] ratemon_tuser = cycle;

  logic         apb_psel = 1'b0;
  logic         apb_penable = 1'b0;
  logic         apb_pwrite = 1'b0;
  logic [ 11:0] apb_paddr = '0;
  logic [ 31:0] apb_pwdata = '0;
  logic [  3:0] apb_pstrb = '0;
  logic [  2:0] apb_pprot = '0;
  logic         apb_pready;
  logic [ 31:0] apb_prdata;
  logic         apb_pslverr;

  logic irq;

  // ==========================================================================
  // Radio side, packed per radio
  // ==========================================================================

  logic       [N_RADIO-1:0]       req_valid;
  logic       [N_RADIO-1:0]       req_ready;
  batch_req_t [N_RADIO-1:0]       req_data;
  logic       [N_RADIO-1:0]       mpdu_tvalid;
  logic       [N_RADIO-1:0]       mpdu_tready;
  logic       [N_RADIO-1:0][63:0] mpdu_tdata;
  logic       [N_RADIO-1:0]       mpdu_tlast;
  logic       [N_RADIO-1:0]       ba_tvalid;
  logic       [N_RADIO-1:0]       ba_tready;
  logic       [N_RADIO-1:0][63:0] ba_tdata;
  logic       [N_RADIO-1:0]       ba_tlast;
  logic       [N_RADIO-1:0]       bar_valid;
  logic       [N_RADIO-1:0]       bar_ready;
  bar_t       [N_RADIO-1:0]       bar_data;

  // ==========================================================================
  // Radio side, one named signal per radio
  // ==========================================================================

  logic [47:0] ba_counts;

  // Radio 0
  logic        req0_valid = 1'b0;
  logic        req0_ready;
  logic [19:0] req0_data = '0;
  logic        mpdu0_tvalid;
  logic        mpdu0_tready = 1'b0;
  logic [63:0] mpdu0_tdata;
  logic        mpdu0_tlast;
  wire  [111:0] mpdu0_tuser = {ba_counts, cycle};
  logic        ba0_tvalid = 1'b0;
  logic        ba0_tready;
  logic [63:0] ba0_tdata = '0;
  logic        ba0_tlast = 1'b0;
  logic [15:0] ba0_count = '0;
  logic        bar0_tvalid;
  logic        bar0_tready = 1'b0;
  logic [24:0] bar0_tdata;
  wire  [63:0] bar0_tuser = cycle;

  // Radio 1
  logic        req1_valid = 1'b0;
  logic        req1_ready;
  logic [19:0] req1_data = '0;
  logic        mpdu1_tvalid;
  logic        mpdu1_tready = 1'b0;
  logic [63:0] mpdu1_tdata;
  logic        mpdu1_tlast;
  wire  [111:0] mpdu1_tuser = {ba_counts, cycle};
  logic        ba1_tvalid = 1'b0;
  logic        ba1_tready;
  logic [63:0] ba1_tdata = '0;
  logic        ba1_tlast = 1'b0;
  logic [15:0] ba1_count = '0;
  logic        bar1_tvalid;
  logic        bar1_tready = 1'b0;
  logic [24:0] bar1_tdata;
  wire  [63:0] bar1_tuser = cycle;

  // Radio 2
  logic        req2_valid = 1'b0;
  logic        req2_ready;
  logic [19:0] req2_data = '0;
  logic        mpdu2_tvalid;
  logic        mpdu2_tready = 1'b0;
  logic [63:0] mpdu2_tdata;
  logic        mpdu2_tlast;
  wire  [111:0] mpdu2_tuser = {ba_counts, cycle};
  logic        ba2_tvalid = 1'b0;
  logic        ba2_tready;
  logic [63:0] ba2_tdata = '0;
  logic        ba2_tlast = 1'b0;
  logic [15:0] ba2_count = '0;
  logic        bar2_tvalid;
  logic        bar2_tready = 1'b0;
  logic [24:0] bar2_tdata;
  wire  [63:0] bar2_tuser = cycle;

  // Pack and unpack
  always_comb begin
    req_valid   = {req2_valid, req1_valid, req0_valid};
    req_data[0] = batch_req_t'(req0_data);
    req_data[1] = batch_req_t'(req1_data);
    req_data[2] = batch_req_t'(req2_data);
    mpdu_tready = {mpdu2_tready, mpdu1_tready, mpdu0_tready};
    ba_tvalid   = {ba2_tvalid, ba1_tvalid, ba0_tvalid};
    ba_tdata[0] = ba0_tdata;
    ba_tdata[1] = ba1_tdata;
    ba_tdata[2] = ba2_tdata;
    ba_tlast    = {ba2_tlast, ba1_tlast, ba0_tlast};
    bar_ready   = {bar2_tready, bar1_tready, bar0_tready};
  end

  assign req0_ready   = req_ready[0];
  assign req1_ready   = req_ready[1];
  assign req2_ready   = req_ready[2];
  assign mpdu0_tvalid = mpdu_tvalid[0];
  assign mpdu1_tvalid = mpdu_tvalid[1];
  assign mpdu2_tvalid = mpdu_tvalid[2];
  assign mpdu0_tdata  = mpdu_tdata[0];
  assign mpdu1_tdata  = mpdu_tdata[1];
  assign mpdu2_tdata  = mpdu_tdata[2];
  assign mpdu0_tlast  = mpdu_tlast[0];
  assign mpdu1_tlast  = mpdu_tlast[1];
  assign mpdu2_tlast  = mpdu_tlast[2];
  assign ba0_tready   = ba_tready[0];
  assign ba1_tready   = ba_tready[1];
  assign ba2_tready   = ba_tready[2];
  assign bar0_tvalid  = bar_valid[0];
  assign bar1_tvalid  = bar_valid[1];
  assign bar2_tvalid  = bar_valid[2];
  assign bar0_tdata   = bar_data[0];
  assign bar1_tdata   = bar_data[1];
  assign bar2_tdata   = bar_data[2];

  // Completions accepted per radio, stamped on every MPDU beat with the cycle
  assign ba_counts = {ba2_count, ba1_count, ba0_count};

  always_ff @(posedge clk) begin
    if (ba0_tvalid && ba0_tready && ba0_tlast) ba0_count <= ba0_count + 16'd1;
    if (ba1_tvalid && ba1_tready && ba1_tlast) ba1_count <= ba1_count + 16'd1;
    if (ba2_tvalid && ba2_tready && ba2_tlast) ba2_count <= ba2_count + 16'd1;
  end

  // ==========================================================================
  // Design under test
  // ==========================================================================

  aud_top u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_ing_tvalid (ing_tvalid),
      .o_ing_tready (ing_tready),
      .i_ing_tdata  (ing_tdata),
      .i_ing_tlast  (ing_tlast),
      .o_egr_tvalid (egr_tvalid),
      .i_egr_tready (egr_tready),
      .o_egr_tdata  (egr_tdata),
      .o_egr_tlast  (egr_tlast),
      .i_rate_valid (rate_tvalid),
      .o_rate_ready (rate_tready),
      .i_rate_data  (rate_tdata),
      .i_psel       (apb_psel),
      .i_penable    (apb_penable),
      .i_pwrite     (apb_pwrite),
      .i_paddr      (apb_paddr),
      .i_pwdata     (apb_pwdata),
      .i_pstrb      (apb_pstrb),
      .i_pprot      (apb_pprot),
      .o_pready     (apb_pready),
      .o_prdata     (apb_prdata),
      .o_pslverr    (apb_pslverr),
      .i_req_valid  (req_valid),
      .o_req_ready  (req_ready),
      .i_req_data   (req_data),
      .o_mpdu_tvalid(mpdu_tvalid),
      .i_mpdu_tready(mpdu_tready),
      .o_mpdu_tdata (mpdu_tdata),
      .o_mpdu_tlast (mpdu_tlast),
      .i_ba_tvalid  (ba_tvalid),
      .o_ba_tready  (ba_tready),
      .i_ba_tdata   (ba_tdata),
      .i_ba_tlast   (ba_tlast),
      .o_bar_valid  (bar_valid),
      .i_bar_ready  (bar_ready),
      .o_bar_data   (bar_data),
      .o_irq        (irq)
  );

endmodule
