// ============================================================================
// aud_rx_store_free.sv  Free list with prefetched offers
// ============================================================================

module aud_rx_store_free #(
    parameter  int DEPTH = 1024,
    parameter  int PORTS = 1,
    localparam int IW    = $clog2(DEPTH),
    localparam int NW    = IW + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Offers, one per port
    output logic [PORTS-1:0]         o_offer_valid,
    output logic [PORTS-1:0][IW-1:0] o_offer,
    input  logic [PORTS-1:0]         i_take,

    // Frees, one per cycle
    input logic          i_free_valid,
    input logic [IW-1:0] i_free,

    output logic [NW-1:0] o_free_count
);

  localparam int CACHE_DEPTH = 4;
  localparam int CACHE_W = $clog2(CACHE_DEPTH + 1);
  localparam int CACHE_PW = $clog2(CACHE_DEPTH);
  localparam int PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam logic [IW-1:0] LAST = IW'(DEPTH - 1);

  logic [  PORTS-1:0]         offer_valid_r;
  logic [  PORTS-1:0][IW-1:0] offer_r;
  logic [  PORTS-1:0]         need;
  logic                       fill;
  logic [ PORT_W-1:0]         fill_port;
  logic                       found;
  logic [ PORT_W-1:0]         last_fill_r;
  logic [     IW-1:0]         fill_entry;

  logic [     NW-1:0]         fresh_r;
  logic                       fresh_left;
  logic                       cache_empty;
  logic [     IW-1:0]         cache_head;
  logic                       cache_pop;

  // ==========================================================================
  // Offer refill
  // ==========================================================================

  // One offer is refilled per cycle. When several ports wait, the port after
  // the one filled last goes first, so no port waits more than PORTS cycles.
  // Never-used entries go first, so nothing needs clearing after reset.
  assign need = ~offer_valid_r | i_take;
  assign fresh_left = (fresh_r != NW'(DEPTH));
  assign fill = (need != '0) && (fresh_left || !cache_empty);
  assign fill_entry = fresh_left ? fresh_r[IW-1:0] : cache_head;
  assign cache_pop = fill && !fresh_left;

  always_comb begin
    found     = 1'b0;
    fill_port = '0;
    for (int pass = 0; pass < 2; pass++) begin
      for (int port = 0; port < PORTS; port++) begin
        if (!found && need[port] && (pass == 1 || PORT_W'(port) > last_fill_r)) begin
          found     = 1'b1;
          fill_port = PORT_W'(port);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_valid_r <= '0;
      last_fill_r   <= '0;
      fresh_r       <= '0;
    end else begin
      offer_valid_r <= offer_valid_r & ~i_take;
      if (fill) begin
        offer_valid_r[fill_port] <= 1'b1;
        last_fill_r              <= fill_port;
      end
      if (fill && fresh_left) begin
        fresh_r <= fresh_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill) begin
      offer_r[fill_port] <= fill_entry;
    end
  end

  assign o_offer_valid = offer_valid_r;
  assign o_offer       = offer_r;

  // ==========================================================================
  // Recycled entries
  // ==========================================================================

  logic [      IW-1:0] ram_wr_ptr_r;
  logic [      IW-1:0] ram_rd_ptr_r;
  logic [      NW-1:0] ram_count_r;
  logic [         1:0] refill_r;
  logic [ CACHE_W+1:0] reserved;
  logic                to_cache;
  logic                to_ram;
  logic                refill;
  logic [      IW-1:0] ram_rd_data;
  logic [      IW-1:0] cache_r         [CACHE_DEPTH];
  logic [CACHE_PW-1:0] cache_head_r;
  logic [CACHE_PW-1:0] cache_tail_r;
  logic [CACHE_PW-1:0] cache_free_at;
  logic [ CACHE_W-1:0] cache_count_r;
  logic [ CACHE_W-1:0] cache_count_nxt;

  // Cache entries held plus refills in flight. A free goes to the RAM only
  // when these fill the cache, so the cache is never empty while the RAM
  // holds an entry.
  assign reserved = (CACHE_W + 2)'(cache_count_r) + refill_r[0] + refill_r[1];
  assign to_cache = i_free_valid && reserved < (CACHE_W + 2)'(CACHE_DEPTH);
  assign to_ram   = i_free_valid && !to_cache;
  assign refill   = ram_count_r != '0 && reserved + to_cache < (CACHE_W + 2)'(CACHE_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_wr_ptr_r <= '0;
      ram_rd_ptr_r <= '0;
      ram_count_r  <= '0;
      refill_r     <= '0;
    end else begin
      refill_r <= {refill_r[0], refill};
      if (to_ram) begin
        ram_wr_ptr_r <= (ram_wr_ptr_r == LAST) ? '0 : ram_wr_ptr_r + 1'b1;
      end
      if (refill) begin
        ram_rd_ptr_r <= (ram_rd_ptr_r == LAST) ? '0 : ram_rd_ptr_r + 1'b1;
      end
      ram_count_r <= ram_count_r + to_ram - refill;
    end
  end

  aud_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(IW)
  ) u_recycled (
      .i_clk    (i_clk),
      .i_rd_en  (refill),
      .i_rd_addr(ram_rd_ptr_r),
      .o_rd_data(ram_rd_data),
      .i_wr_en  (to_ram),
      .i_wr_addr(ram_wr_ptr_r),
      .i_wr_data(i_free)
  );

  // ==========================================================================
  // Cache
  // ==========================================================================

  // The cache takes a refill landing from the RAM and a free in the same
  // cycle. Sending that free to the RAM instead would leave a port without an
  // offer for up to four cycles.
  assign cache_free_at   = cache_tail_r + CACHE_PW'(refill_r[1]);
  assign cache_count_nxt = cache_count_r + refill_r[1] + to_cache - cache_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cache_head_r  <= '0;
      cache_tail_r  <= '0;
      cache_count_r <= '0;
    end else begin
      if (cache_pop) begin
        cache_head_r <= cache_head_r + 1'b1;
      end
      cache_tail_r  <= cache_free_at + CACHE_PW'(to_cache);
      cache_count_r <= cache_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (refill_r[1]) begin
      cache_r[cache_tail_r] <= ram_rd_data;
    end
    if (to_cache) begin
      cache_r[cache_free_at] <= i_free;
    end
  end

  assign cache_head  = cache_r[cache_head_r];
  assign cache_empty = (cache_count_r == '0);

  // ==========================================================================
  // Free count
  // ==========================================================================

  // Entries in the offer registers count as free until they are taken
  logic [NW-1:0] free_count_r;
  logic [NW-1:0] takes;

  always_comb begin
    takes = '0;
    for (int port = 0; port < PORTS; port++) begin
      takes = takes + NW'(i_take[port]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_count_r <= NW'(DEPTH);
    end else begin
      free_count_r <= free_count_r + i_free_valid - takes;
    end
  end

  assign o_free_count = free_count_r;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  initial begin
    if (DEPTH < 2) $error("aud_rx_store_free: DEPTH must be at least 2");
    if (PORTS < 1 || PORTS > 2) $error("aud_rx_store_free: PORTS must be 1 or 2");
  end

  // Checker-only ownership map: set by a take, cleared by a free
  bit            owned   [DEPTH];
  logic [NW-1:0] offered;
  logic [NW-1:0] held_r;

  always_comb begin
    offered = '0;
    for (int port = 0; port < PORTS; port++) begin
      offered = offered + NW'(offer_valid_r[port]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned  <= '{default: 1'b0};
      held_r <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (i_take[port]) begin
          owned[offer_r[port]] <= 1'b1;
        end
      end
      if (i_free_valid) begin
        owned[i_free] <= 1'b0;
      end
      held_r <= held_r + takes - i_free_valid;
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_port_checks
    a_take_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take[port] |-> offer_valid_r[port])
    else $error("aud_rx_store_free: take on port %0d without an offer", port);

    a_offer_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        offer_valid_r[port] |-> !owned[offer_r[port]])
    else $error("aud_rx_store_free: entry %0d offered while in use", offer_r[port]);
  end

  if (PORTS == 2) begin : g_distinct
    a_offers_distinct :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        &offer_valid_r |-> offer_r[0] != offer_r[1])
    else $error("aud_rx_store_free: entry %0d offered on both ports", offer_r[0]);
  end

  a_double_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_valid |-> owned[i_free])
  else $error("aud_rx_store_free: entry %0d freed while free", i_free);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_count_r <= NW'(DEPTH) && 32'(free_count_r) + 32'(held_r) == DEPTH)
  else $error("aud_rx_store_free: free count %0d out of range", free_count_r);

  a_list_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(free_count_r) == DEPTH - 32'(fresh_r) + 32'(cache_count_r) + 32'(ram_count_r)
      + 32'(refill_r[0]) + 32'(refill_r[1]) + 32'(offered))
  else $error("aud_rx_store_free: free count %0d does not match the list", free_count_r);

  a_ram_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) to_ram |-> ram_count_r < NW'(DEPTH))
  else $error("aud_rx_store_free: free into a full recycled FIFO");

  a_cache_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cache_count_nxt <= CACHE_W'(CACHE_DEPTH))
  else $error("aud_rx_store_free: cache overflow");

  a_cache_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_count_r != '0 |-> !cache_empty)
  else $error("aud_rx_store_free: cache empty while the recycled FIFO holds %0d", ram_count_r);

  // An empty offer is refilled within two cycles while free entries wait
  logic [PORTS-1:0]      starved;
  logic [PORTS-1:0][1:0] starved_history_r;

  assign starved = ~offer_valid_r & {PORTS{free_count_r > offered}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      starved_history_r <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        starved_history_r[port] <= {starved_history_r[port][0], starved[port]};
      end
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_starve_checks
    a_offer_refilled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(starved[port] && starved_history_r[port] == 2'b11))
    else $error("aud_rx_store_free: port %0d without an offer for three cycles", port);
  end
`endif

endmodule
