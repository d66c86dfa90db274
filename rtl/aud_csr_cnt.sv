// ============================================================================
// aud_csr_cnt.sv  Station and AC counters, read-modify-write
// ============================================================================

module aud_csr_cnt
  import aud_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,

    // Snapshot and clear from the register port, never stalled
    input  logic                   i_cmd_valid,
    input  logic                   i_cmd_clear,
    input  logic [STA_W-1:0]       i_cmd_sta,
    input  logic [AC_W-1:0]        i_cmd_ac,
    output logic [3*CNT_W-1:0]     o_snapshot,

    // Events
    input  logic                   i_ing_valid,
    output logic                   o_ing_ready,
    input  cnt_evt_t               i_ing,
    input  logic                   i_bat_valid,
    output logic                   o_bat_ready,
    input  cnt_evt_t               i_bat,

    output logic                   o_init_done
);

  localparam int ENTRIES = N_STA * N_AC;
  localparam int EA_W    = $clog2(ENTRIES);
  localparam int ENTRY_W = 3 * CNT_W;

  typedef enum logic [1:0] {
    OP_EVENT    = 2'd0,
    OP_SNAPSHOT = 2'd1,
    OP_CLEAR    = 2'd2
  } op_e;

  typedef struct packed {
    logic             valid;
    op_e              op;
    logic [EA_W-1:0]  addr;
    cnt_e             kind;
    logic [MEAS_W-1:0] amount;
  } stage_t;

  // ==========================================================================
  // Issue
  // ==========================================================================

  logic            sweep_done_r;
  logic [EA_W-1:0] sweep_addr_r;
  logic            prefer_bat_r;
  logic   take_ing;
  logic   take_bat;
  stage_t issue;
  stage_t stage1_r;
  stage_t stage2_r;

  // Register commands have priority, events alternate
  always_comb begin
    take_ing = 1'b0;
    take_bat = 1'b0;
    if (!i_cmd_valid && sweep_done_r) begin
      if (i_ing_valid && (!i_bat_valid || !prefer_bat_r)) take_ing = 1'b1;
      else if (i_bat_valid) take_bat = 1'b1;
    end
  end

  assign o_ing_ready = take_ing;
  assign o_bat_ready = take_bat;

  always_comb begin
    issue = '0;
    if (!sweep_done_r) begin
      issue.valid = 1'b1;
      issue.op    = OP_CLEAR;
      issue.addr  = sweep_addr_r;
    end else if (i_cmd_valid) begin
      issue.valid = 1'b1;
      issue.op    = i_cmd_clear ? OP_CLEAR : OP_SNAPSHOT;
      issue.addr  = {i_cmd_sta, i_cmd_ac};
    end else if (take_ing) begin
      issue.valid  = 1'b1;
      issue.op     = OP_EVENT;
      issue.addr   = {i_ing.sta, i_ing.ac};
      issue.kind   = i_ing.kind;
      issue.amount = i_ing.amount;
    end else if (take_bat) begin
      issue.valid  = 1'b1;
      issue.op     = OP_EVENT;
      issue.addr   = {i_bat.sta, i_bat.ac};
      issue.kind   = i_bat.kind;
      issue.amount = i_bat.amount;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_done_r <= 1'b0;
      sweep_addr_r <= '0;
      prefer_bat_r <= 1'b0;
      stage1_r     <= '0;
      stage2_r     <= '0;
    end else begin
      if (!sweep_done_r) begin
        sweep_addr_r <= sweep_addr_r + 1'b1;
        if (sweep_addr_r == EA_W'(ENTRIES - 1)) sweep_done_r <= 1'b1;
      end
      if (take_ing) prefer_bat_r <= 1'b1;
      else if (take_bat) prefer_bat_r <= 1'b0;
      stage1_r <= issue;
      stage2_r <= stage1_r;
    end
  end

  // ==========================================================================
  // Counter RAM
  // ==========================================================================

  logic [ENTRY_W-1:0] rd_data;
  logic               wr_en;
  logic [EA_W-1:0]    wr_addr;
  logic [ENTRY_W-1:0] wr_data;

  aud_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_rd_en  (issue.valid),
      .i_rd_addr(issue.addr),
      .o_rd_data(rd_data),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data)
  );

  // ==========================================================================
  // Forward, add, write back
  // ==========================================================================

  // The two previous writes are not yet visible in the read data
  logic               hist1_valid_r;
  logic [EA_W-1:0]    hist1_addr_r;
  logic [ENTRY_W-1:0] hist1_data_r;
  logic               hist2_valid_r;
  logic [EA_W-1:0]    hist2_addr_r;
  logic [ENTRY_W-1:0] hist2_data_r;
  logic [ENTRY_W-1:0] current;
  logic [CNT_W-1:0]   count_enq;
  logic [CNT_W-1:0]   count_drop;
  logic [CNT_W-1:0]   count_air;
  logic [ENTRY_W-1:0] snapshot_r;

  always_comb begin
    current = rd_data;
    if (hist2_valid_r && hist2_addr_r == stage2_r.addr) current = hist2_data_r;
    if (hist1_valid_r && hist1_addr_r == stage2_r.addr) current = hist1_data_r;
  end

  assign {count_air, count_drop, count_enq} = current;

  always_comb begin
    wr_en   = stage2_r.valid && stage2_r.op != OP_SNAPSHOT;
    wr_addr = stage2_r.addr;
    wr_data = '0;
    if (stage2_r.op == OP_EVENT) begin
      wr_data = current;
      case (stage2_r.kind)
        CNT_ENQ:  wr_data[0+:CNT_W] = count_enq + CNT_W'(stage2_r.amount);
        CNT_DROP: wr_data[CNT_W+:CNT_W] = count_drop + CNT_W'(stage2_r.amount);
        default:  wr_data[2*CNT_W+:CNT_W] = count_air + CNT_W'(stage2_r.amount);
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist1_valid_r <= 1'b0;
      hist2_valid_r <= 1'b0;
    end else begin
      hist1_valid_r <= wr_en;
      hist2_valid_r <= hist1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    hist1_addr_r <= wr_addr;
    hist1_data_r <= wr_data;
    hist2_addr_r <= hist1_addr_r;
    hist2_data_r <= hist1_data_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) snapshot_r <= '0;
    else if (stage2_r.valid && stage2_r.op == OP_SNAPSHOT) snapshot_r <= current;
  end

  assign o_snapshot  = snapshot_r;
  assign o_init_done = sweep_done_r;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_one_grant : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_ing_ready && o_bat_ready));
  a_cmd_wins : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid |-> !o_ing_ready && !o_bat_ready);
  a_no_cmd_in_sweep : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !sweep_done_r |-> !i_cmd_valid);
  a_bat_served : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bat_valid && !i_cmd_valid |-> ##[0:3] (o_bat_ready || i_cmd_valid));
`endif

endmodule
