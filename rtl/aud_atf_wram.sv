// ============================================================================
// aud_atf_wram.sv  Walker RAMs and their init sweep
// ============================================================================

module aud_atf_wram
  import aud_pkg::*;
  import aud_atf_pkg::*;
#(
    localparam int RADIOS = 1 << RADIO_W
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // Read, shared by every array
    input  logic                               i_rd_en,
    input  logic       [  AC_W-1:0]            i_rd_ac,
    input  logic       [ STA_W-1:0]            i_rd_sta,
    output def_entry_t [RADIOS-1:0]            o_def,
    output logic       [RADIOS-1:0][STA_W-1:0] o_next,
    output sched_t                             o_sched,
    output logic       [ N_TID-1:0]            o_backlog,
    output logic       [ N_TID-1:0]            o_busy,

    // Ring writes
    input logic       [N_RADIO-1:0]              i_def_we,
    input logic       [N_RADIO-1:0][RINGA_W-1:0] i_def_waddr,
    input def_entry_t [N_RADIO-1:0]              i_def_wdata,
    input logic       [N_RADIO-1:0]              i_next_we,
    input logic       [N_RADIO-1:0][RINGA_W-1:0] i_next_waddr,
    input logic       [N_RADIO-1:0][  STA_W-1:0] i_next_wdata,

    // Station entry and queue events
    input logic               i_cfg_wr_valid,
    input logic   [STA_W-1:0] i_cfg_wr_sta,
    input sched_t             i_cfg_wr,
    input logic               i_bl_valid,
    input queue_t             i_bl_queue,
    input logic               i_bl_nonempty,
    input logic               i_busy_valid,
    input queue_t             i_busy_queue,
    input logic               i_busy
);

  localparam int DEPTH = N_AC * N_STA;

  logic               init_done_r;
  logic [RINGA_W-1:0] init_addr_r;
  logic               init_wr;
  logic [RINGA_W-1:0] rd_addr;
  logic [  STA_W-1:0] bl_sta;
  logic [  TID_W-1:0] bl_tid;
  logic [  STA_W-1:0] busy_sta;
  logic [  TID_W-1:0] busy_tid;

  assign {bl_sta, bl_tid}     = i_bl_queue;
  assign {busy_sta, busy_tid} = i_busy_queue;
  assign rd_addr              = {i_rd_ac, i_rd_sta};

  // ==========================================================================
  // Init sweep
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_addr_r <= '0;
    end else if (!init_done_r) begin
      init_addr_r <= init_addr_r + 1'b1;
      if (init_addr_r == RINGA_W'(DEPTH - 1)) init_done_r <= 1'b1;
    end
  end

  assign init_wr     = !init_done_r;
  assign o_init_done = init_done_r;

  // ==========================================================================
  // Deficits and links per radio
  // ==========================================================================

  for (genvar r = N_RADIO; r < RADIOS; r++) begin : g_radio_none
    assign o_def[r]  = '0;
    assign o_next[r] = '0;
  end

  for (genvar r = 0; r < N_RADIO; r++) begin : g_radio
    aud_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(ENTRY_BITS)
    ) u_def (
        .i_clk    (i_clk),
        .i_rd_en  (i_rd_en),
        .i_rd_addr(rd_addr),
        .o_rd_data(o_def[r]),
        .i_wr_en  (init_wr || i_def_we[r]),
        .i_wr_addr(init_wr ? init_addr_r : i_def_waddr[r]),
        .i_wr_data(init_wr ? '0 : i_def_wdata[r])
    );

    aud_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(STA_W)
    ) u_next (
        .i_clk    (i_clk),
        .i_rd_en  (i_rd_en),
        .i_rd_addr(rd_addr),
        .o_rd_data(o_next[r]),
        .i_wr_en  (init_wr || i_next_we[r]),
        .i_wr_addr(init_wr ? init_addr_r : i_next_waddr[r]),
        .i_wr_data(init_wr ? '0 : i_next_wdata[r])
    );
  end

  // ==========================================================================
  // Station state
  // ==========================================================================

  aud_ram_1r1w #(
      .DEPTH(N_STA),
      .WIDTH(SCHED_BITS)
  ) u_sched (
      .i_clk    (i_clk),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_sta),
      .o_rd_data(o_sched),
      .i_wr_en  (init_wr || i_cfg_wr_valid),
      .i_wr_addr(init_wr ? init_addr_r[STA_W-1:0] : i_cfg_wr_sta),
      .i_wr_data(init_wr ? '0 : i_cfg_wr)
  );

  // One bit plane per TID, so that an event is a plain write
  for (genvar t = 0; t < N_TID; t++) begin : g_tid
    aud_ram_1r1w #(
        .DEPTH(N_STA),
        .WIDTH(1)
    ) u_backlog (
        .i_clk    (i_clk),
        .i_rd_en  (i_rd_en),
        .i_rd_addr(i_rd_sta),
        .o_rd_data(o_backlog[t]),
        .i_wr_en  (init_wr || (i_bl_valid && bl_tid == TID_W'(t))),
        .i_wr_addr(init_wr ? init_addr_r[STA_W-1:0] : bl_sta),
        .i_wr_data(!init_wr && i_bl_nonempty)
    );

    aud_ram_1r1w #(
        .DEPTH(N_STA),
        .WIDTH(1)
    ) u_busy (
        .i_clk    (i_clk),
        .i_rd_en  (i_rd_en),
        .i_rd_addr(i_rd_sta),
        .o_rd_data(o_busy[t]),
        .i_wr_en  (init_wr || (i_busy_valid && busy_tid == TID_W'(t))),
        .i_wr_addr(init_wr ? init_addr_r[STA_W-1:0] : busy_sta),
        .i_wr_data(!init_wr && i_busy)
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_events_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done_r |-> !i_bl_valid && !i_busy_valid && !i_cfg_wr_valid && !i_rd_en)
  else $error("aud_atf_wram: access during the init sweep");

  a_write_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_def_we, i_next_we}))
  else $error("aud_atf_wram: unknown write enable");
`endif

endmodule
