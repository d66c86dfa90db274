// ============================================================================
// aud_ram_sp.sv  Single-port RAM wrapper with registered output
// ============================================================================

module aud_ram_sp #(
    parameter  int DEPTH = 1024,
    parameter  int WIDTH = 32,
    localparam int AW    = $clog2(DEPTH)
) (
    input  logic             i_clk,
    input  logic             i_en,
    input  logic             i_we,
    input  logic [   AW-1:0] i_addr,
    input  logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

  // ==========================================================================
  // Macro choice
  // ==========================================================================

  // Shapes of the PDK's single-port macros, with area in um^2. A fixed cost
  // per tile is added so that a shallow macro does not win by a small margin
  // at the price of a wide output mux and many placement blockages.
  localparam int KINDS = 9;
  localparam int TILE_COST = 100;

  function automatic int macro_depth(input int kind);
    case (kind)
      0, 1, 2, 3: return 64;
      4:          return 128;
      5, 6, 7:    return 256;
      default:    return 2048;
    endcase
  endfunction

  function automatic int macro_width(input int kind);
    case (kind)
      0:       return 21;
      1:       return 25;
      2:       return 28;
      3:       return 256;
      4:       return 64;
      5:       return 32;
      6:       return 34;
      7:       return 256;
      default: return 39;
    endcase
  endfunction

  function automatic int macro_area(input int kind);
    case (kind)
      0:       return 56;
      1:       return 67;
      2:       return 75;
      3:       return 1517;
      4:       return 344;
      5:       return 344;
      6:       return 365;
      7:       return 2752;
      default: return 3354;
    endcase
  endfunction

  function automatic int best_kind(input int depth, input int width);
    int best;
    int best_cost;
    int cost;
    best      = 0;
    best_cost = 0;
    for (int kind = 0; kind < KINDS; kind++) begin
      cost = ((depth + macro_depth(kind) - 1) / macro_depth(kind)) *
          ((width + macro_width(kind) - 1) / macro_width(kind)) * (macro_area(kind) + TILE_COST);
      if (kind == 0 || cost < best_cost) begin
        best      = kind;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  // ==========================================================================
  // Storage
  // ==========================================================================

`ifdef AUD_RAM_MACROS
  localparam int FLOP_BITS = 4096;
  localparam bit USE_MACROS = (DEPTH * WIDTH > FLOP_BITS);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : g_flops

    logic [WIDTH-1:0] mem         [DEPTH];
    logic [WIDTH-1:0] read_data_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem[i_addr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        read_data_r <= mem[i_addr];
      end
    end

    always_ff @(posedge i_clk) begin
      o_rdata <= read_data_r;
    end

`ifdef AUD_RAM_RANDOM_INIT
`ifndef SYNTHESIS
    initial begin
      logic [((WIDTH+31)/32)*32-1:0] fill;
      for (int entry = 0; entry < DEPTH; entry++) begin
        for (int word = 0; word < (WIDTH + 31) / 32; word++) begin
          fill[word*32+:32] = $urandom;
        end
        mem[entry] = fill[WIDTH-1:0];
      end
    end
`endif
`endif

  end else begin : g_macros

    localparam int KIND = best_kind(DEPTH, WIDTH);
    localparam int MD = macro_depth(KIND);
    localparam int MW = macro_width(KIND);
    localparam int MAW = $clog2(MD);
    localparam int ROWS = (DEPTH + MD - 1) / MD;
    localparam int COLS = (WIDTH + MW - 1) / MW;
    localparam int RW = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [    MAW-1:0] macro_addr;
    logic [     RW-1:0] row;
    logic [     RW-1:0] row_r;
    logic               read_r;
    logic [COLS*MW-1:0] wide_wdata;
    logic [COLS*MW-1:0] row_rdata  [ROWS];

    // Address split
    if (AW > MAW) begin : g_deep
      assign macro_addr = i_addr[MAW-1:0];
      assign row        = RW'(i_addr[AW-1:MAW]);
    end else begin : g_shallow
      assign macro_addr = MAW'(i_addr);
      assign row        = '0;
    end

    assign wide_wdata = (COLS * MW)'(i_wdata);

    // Tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic select;
      assign select = i_en && (row == RW'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MW-1:0] wdata;
        logic [MW-1:0] rdata;
        assign wdata = wide_wdata[c*MW+:MW];
        assign row_rdata[r][c*MW+:MW] = rdata;

        case (KIND)
          0: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          1: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          2: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          3: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          5: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          6: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          7: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          default:
          begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
        endcase
      end
    end

    // Output register
    // The macro output is captured only after a read, so whatever the macro
    // drives after a write or an idle cycle never reaches o_rdata.
    always_ff @(posedge i_clk) begin
      read_r <= i_en && !i_we;
      if (i_en && !i_we) begin
        row_r <= row;
      end
    end

    always_ff @(posedge i_clk) begin
      if (read_r) begin
        o_rdata <= row_rdata[row_r][WIDTH-1:0];
      end
    end

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    if (DEPTH < 2) $error("aud_ram_sp: DEPTH must be at least 2");
  end

  a_control_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}))
  else $error("aud_ram_sp: unknown write enable or address");

  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (int'(i_addr) < DEPTH))
  else $error("aud_ram_sp: address %0d past depth %0d", i_addr, DEPTH);
`endif

endmodule
