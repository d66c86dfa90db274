// ============================================================================
// tb_aud_rx_top.sv  Aoudad-RX testbench wrapper with flat radio ports
// ============================================================================

`timescale 1ns / 1ps

module tb_aud_rx_top;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic [63:0] cycle = '0;

  always_ff @(posedge clk) cycle <= cycle + 64'd1;

  // ==========================================================================
  // Radio side, one named signal per radio
  // ==========================================================================

  // Radio 0
  logic         rx0_tvalid = 1'b0;
  logic         rx0_tready;
  logic [127:0] rx0_tdata = '0;
  wire          rxmon0_tvalid = rx0_tvalid;
  wire          rxmon0_tready = rx0_tready;
  wire  [127:0] rxmon0_tdata = rx0_tdata;
  wire  [ 63:0] rxmon0_tuser = cycle;
  logic         qry0_valid = 1'b0;
  logic         qry0_ready;
  logic [ 14:0] qry0_data = '0;
  logic         ans0_tvalid;
  logic         ans0_tready = 1'b0;
  logic [ 63:0] ans0_tdata;
  logic         ans0_tlast;
  wire  [ 63:0] ans0_tuser = cycle;

  // Radio 1
  logic         rx1_tvalid = 1'b0;
  logic         rx1_tready;
  logic [127:0] rx1_tdata = '0;
  wire          rxmon1_tvalid = rx1_tvalid;
  wire          rxmon1_tready = rx1_tready;
  wire  [127:0] rxmon1_tdata = rx1_tdata;
  wire  [ 63:0] rxmon1_tuser = cycle;
  logic         qry1_valid = 1'b0;
  logic         qry1_ready;
  logic [ 14:0] qry1_data = '0;
  logic         ans1_tvalid;
  logic         ans1_tready = 1'b0;
  logic [ 63:0] ans1_tdata;
  logic         ans1_tlast;
  wire  [ 63:0] ans1_tuser = cycle;

  // Radio 2
  logic         rx2_tvalid = 1'b0;
  logic         rx2_tready;
  logic [127:0] rx2_tdata = '0;
  wire          rxmon2_tvalid = rx2_tvalid;
  wire          rxmon2_tready = rx2_tready;
  wire  [127:0] rxmon2_tdata = rx2_tdata;
  wire  [ 63:0] rxmon2_tuser = cycle;
  logic         qry2_valid = 1'b0;
  logic         qry2_ready;
  logic [ 14:0] qry2_data = '0;
  logic         ans2_tvalid;
  logic         ans2_tready = 1'b0;
  logic [ 63:0] ans2_tdata;
  logic         ans2_tlast;
  wire  [ 63:0] ans2_tuser = cycle;

  // ==========================================================================
  // Host side
  // ==========================================================================

  logic         dlv_tvalid;
  logic         dlv_tready = 1'b0;
  logic [127:0] dlv_tdata;
  logic         dlv_tlast;
  wire  [ 64:0] dlv_tuser = {dlv_tlast, cycle};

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
  // Packed per radio
  // ==========================================================================

  logic [2:0]        rx_tvalid;
  logic [2:0]        rx_tready;
  logic [2:0][127:0] rx_tdata;
  logic [2:0]        qry_valid;
  logic [2:0]        qry_ready;
  logic [2:0][14:0]  qry_data;
  logic [2:0]        ans_tvalid;
  logic [2:0]        ans_tready;
  logic [2:0][63:0]  ans_tdata;
  logic [2:0]        ans_tlast;

  assign rx_tvalid  = {rx2_tvalid, rx1_tvalid, rx0_tvalid};
  assign rx_tdata   = {rx2_tdata, rx1_tdata, rx0_tdata};
  assign qry_valid  = {qry2_valid, qry1_valid, qry0_valid};
  assign qry_data   = {qry2_data, qry1_data, qry0_data};
  assign ans_tready = {ans2_tready, ans1_tready, ans0_tready};

  assign rx0_tready   = rx_tready[0];
  assign rx1_tready   = rx_tready[1];
  assign rx2_tready   = rx_tready[2];
  assign qry0_ready   = qry_ready[0];
  assign qry1_ready   = qry_ready[1];
  assign qry2_ready   = qry_ready[2];
  assign ans0_tvalid  = ans_tvalid[0];
  assign ans1_tvalid  = ans_tvalid[1];
  assign ans2_tvalid  = ans_tvalid[2];
  assign ans0_tdata   = ans_tdata[0];
  assign ans1_tdata   = ans_tdata[1];
  assign ans2_tdata   = ans_tdata[2];
  assign ans0_tlast   = ans_tlast[0];
  assign ans1_tlast   = ans_tlast[1];
  assign ans2_tlast   = ans_tlast[2];

  // ==========================================================================
  // First cycle after reset with a port open
  // ==========================================================================

  logic        open_seen = 1'b0;
  logic [63:0] open_cycle = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_seen <= 1'b0;
    end else if (!open_seen && (|rx_tready || |qry_ready || |ans_tvalid || dlv_tvalid)) begin
      open_seen  <= 1'b1;
      open_cycle <= cycle;
    end
  end

  // ==========================================================================
  // Design under test
  // ==========================================================================

  aud_rx_top u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_rx_tvalid (rx_tvalid),
      .o_rx_tready (rx_tready),
      .i_rx_tdata  (rx_tdata),
      .i_qry_valid (qry_valid),
      .o_qry_ready (qry_ready),
      .i_qry_data  (qry_data),
      .o_ans_tvalid(ans_tvalid),
      .i_ans_tready(ans_tready),
      .o_ans_tdata (ans_tdata),
      .o_ans_tlast (ans_tlast),
      .o_dlv_tvalid(dlv_tvalid),
      .i_dlv_tready(dlv_tready),
      .o_dlv_tdata (dlv_tdata),
      .o_dlv_tlast (dlv_tlast),
      .i_psel      (apb_psel),
      .i_penable   (apb_penable),
      .i_pwrite    (apb_pwrite),
      .i_paddr     (apb_paddr),
      .i_pwdata    (apb_pwdata),
      .i_pstrb     (apb_pstrb),
      .i_pprot     (apb_pprot),
      .o_pready    (apb_pready),
      .o_prdata    (apb_prdata),
      .o_pslverr   (apb_pslverr),
      .o_irq       (irq)
  );

  // ==========================================================================
  // Cover points
  // ==========================================================================

  aud_rx_cover u_cover (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_rx_tvalid (rx_tvalid),
      .i_rx_tready (rx_tready),
      .i_rx_tdata  (rx_tdata),
      .i_qry_valid (qry_valid),
      .i_qry_ready (qry_ready),
      .i_ans_tvalid(ans_tvalid),
      .i_ans_tready(ans_tready),
      .i_ans_tdata (ans_tdata),
      .i_ans_tlast (ans_tlast),
      .i_dlv_tvalid(dlv_tvalid),
      .i_dlv_tready(dlv_tready),
      .i_dlv_tdata (dlv_tdata),
      .i_psel      (apb_psel),
      .i_penable   (apb_penable),
      .i_pwrite    (apb_pwrite),
      .i_paddr     (apb_paddr),
      .i_pwdata    (apb_pwdata),
      .i_pstrb     (apb_pstrb),
      .i_pready    (apb_pready),
      .i_prdata    (apb_prdata),
      .i_pslverr   (apb_pslverr),
      .i_irq       (irq)
  );

endmodule
