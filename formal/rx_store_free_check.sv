// ============================================================================
// rx_store_free_check.sv  Proof harness for the store's free lists
// ============================================================================

module rx_store_free_check
  import aud_rx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_reo_slot_take,
    input logic              i_frag_slot_take,
    input logic              i_slot_free_valid,
    input logic [SLOT_W-1:0] i_slot_free,
    input logic              i_page_take,
    input logic              i_page_free_valid,
    input logic [PAGE_W-1:0] i_page_free
);

  localparam int CACHE_DEPTH = 4;
  localparam int CACHE_W = $clog2(CACHE_DEPTH);
  localparam int COPY_W = 6;

  logic [SLOTN_W-1:0] free_slots;
  logic [PAGEN_W-1:0] free_pages;
  logic               reo_slot_valid;
  logic [ SLOT_W-1:0] reo_slot;
  logic               frag_slot_valid;
  logic [ SLOT_W-1:0] frag_slot;
  logic               page_valid;
  logic [ PAGE_W-1:0] page;

  // Descriptor, mask and page slot ports are tied off, since the free lists
  // do not depend on them
  aud_rx_store u_store (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_free_slots     (free_slots),
      .o_free_pages     (free_pages),
      .o_reo_slot_valid (reo_slot_valid),
      .o_reo_slot       (reo_slot),
      .i_reo_slot_take  (i_reo_slot_take),
      .o_frag_slot_valid(frag_slot_valid),
      .o_frag_slot      (frag_slot),
      .i_frag_slot_take (i_frag_slot_take),
      .i_slot_free_valid(i_slot_free_valid),
      .i_slot_free      (i_slot_free),
      .o_page_valid     (page_valid),
      .o_page           (page),
      .i_page_take      (i_page_take),
      .i_page_free_valid(i_page_free_valid),
      .i_page_free      (i_page_free),
      .i_reo_dw_valid   (1'b0),
      .i_reo_dw_slot    ('0),
      .i_reo_dw_desc    ('0),
      .i_reo_dw_time    ('0),
      .i_frag_dw_valid  (1'b0),
      .o_frag_dw_ready  (),
      .i_frag_dw_slot   ('0),
      .i_frag_dw_desc   ('0),
      .i_frag_dw_time   ('0),
      .i_link_valid     (1'b0),
      .i_link_slot      ('0),
      .i_link_next      ('0),
      .i_time_rd_en     (1'b0),
      .i_time_rd_slot   ('0),
      .o_time_rd_data   (),
      .i_desc_rd_en     (1'b0),
      .i_desc_rd_slot   ('0),
      .o_desc_rd_data   (),
      .o_desc_rd_next   (),
      .i_mask_rd_en     (1'b0),
      .i_mask_rd_page   ('0),
      .o_mask_rd_data   (),
      .i_mask_wr_en     (1'b0),
      .i_mask_wr_page   ('0),
      .i_mask_wr_data   ('0),
      .i_pslot_rd_en    (1'b0),
      .i_pslot_rd_page  ('0),
      .o_pslot_rd_data  (),
      .i_pslot_wr_en    (1'b0),
      .i_pslot_wr_page  ('0),
      .i_pslot_wr_pos   ('0),
      .i_pslot_wr_slot  ('0)
  );

  // ==========================================================================
  // Outstanding entries
  // ==========================================================================

  logic [N_SLOT-1:0] slot_out_r;
  logic [N_PAGE-1:0] page_out_r;

  // Offer registers hold unknown values until first filled, so an entry is
  // marked only under its take
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_out_r <= '0;
      page_out_r <= '0;
    end else begin
      if (i_reo_slot_take) slot_out_r[reo_slot] <= 1'b1;
      if (i_frag_slot_take) slot_out_r[frag_slot] <= 1'b1;
      if (i_slot_free_valid) slot_out_r[i_slot_free] <= 1'b0;
      if (i_page_take) page_out_r[page] <= 1'b1;
      if (i_page_free_valid) page_out_r[i_page_free] <= 1'b0;
    end
  end

  // ==========================================================================
  // Copies of each entry in the lists
  // ==========================================================================

  logic [COPY_W-1:0] slot_copies[N_SLOT];
  logic [COPY_W-1:0] page_copies[N_PAGE];
  logic              slot_copies_ok;
  logic              page_copies_ok;

  always_comb begin
    slot_copies_ok = 1'b1;
    for (int s = 0; s < N_SLOT; s++) begin
      slot_copies[s] = COPY_W'(SLOTN_W'(s) >= u_store.u_slot_free.fresh_r);
      slot_copies[s] += COPY_W'(u_store.u_slot_free.refill_r[0]
          && u_store.u_slot_free.u_recycled.g_flops.read_data_r == SLOT_W'(s));
      slot_copies[s] += COPY_W'(u_store.u_slot_free.refill_r[1]
          && u_store.u_slot_free.ram_rd_data == SLOT_W'(s));
      for (int p = 0; p < 2; p++) begin
        slot_copies[s] += COPY_W'(u_store.u_slot_free.offer_valid_r[p]
            && u_store.u_slot_free.offer_r[p] == SLOT_W'(s));
      end
      for (int i = 0; i < CACHE_DEPTH; i++) begin
        slot_copies[s] += COPY_W'(i < 32'(u_store.u_slot_free.cache_count_r)
            && u_store.u_slot_free.cache_r[CACHE_W'(u_store.u_slot_free.cache_head_r
            + CACHE_W'(i))] == SLOT_W'(s));
      end
      for (int i = 0; i < N_SLOT; i++) begin
        slot_copies[s] += COPY_W'(i < 32'(u_store.u_slot_free.ram_count_r)
            && u_store.u_slot_free.u_recycled.g_flops.mem[SLOT_W'(u_store.u_slot_free.ram_rd_ptr_r
            + SLOT_W'(i))] == SLOT_W'(s));
      end
      if (slot_copies[s] != COPY_W'(!slot_out_r[s])) begin
        slot_copies_ok = 1'b0;
      end
    end
  end

  always_comb begin
    page_copies_ok = 1'b1;
    for (int g = 0; g < N_PAGE; g++) begin
      page_copies[g] = COPY_W'(PAGEN_W'(g) >= u_store.u_page_free.fresh_r);
      page_copies[g] += COPY_W'(u_store.u_page_free.refill_r[0]
          && u_store.u_page_free.u_recycled.g_flops.read_data_r == PAGE_W'(g));
      page_copies[g] += COPY_W'(u_store.u_page_free.refill_r[1]
          && u_store.u_page_free.ram_rd_data == PAGE_W'(g));
      page_copies[g] += COPY_W'(u_store.u_page_free.offer_valid_r[0]
          && u_store.u_page_free.offer_r[0] == PAGE_W'(g));
      for (int i = 0; i < CACHE_DEPTH; i++) begin
        page_copies[g] += COPY_W'(i < 32'(u_store.u_page_free.cache_count_r)
            && u_store.u_page_free.cache_r[CACHE_W'(u_store.u_page_free.cache_head_r
            + CACHE_W'(i))] == PAGE_W'(g));
      end
      for (int i = 0; i < N_PAGE; i++) begin
        page_copies[g] += COPY_W'(i < 32'(u_store.u_page_free.ram_count_r)
            && u_store.u_page_free.u_recycled.g_flops.mem[PAGE_W'(u_store.u_page_free.ram_rd_ptr_r
            + PAGE_W'(i))] == PAGE_W'(g));
      end
      if (page_copies[g] != COPY_W'(!page_out_r[g])) begin
        page_copies_ok = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Offer bound
  // ==========================================================================

  // An offer register that is empty while a free entry is not offered,
  // wherever that entry is held
  logic       slot_waits;
  logic       page_waits;
  logic [2:0] starved;
  logic [2:0] starved_r;
  logic [2:0] starved_long;

  assign slot_waits = 32'(free_slots) > 32'(reo_slot_valid) + 32'(frag_slot_valid);
  assign page_waits = 32'(free_pages) > 32'(page_valid);
  assign starved    = {!page_valid && page_waits, !frag_slot_valid && slot_waits,
                       !reo_slot_valid && slot_waits};

  // Slot ports: run of two cycles before this one
  logic [1:0] slot_run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      starved_r  <= '0;
      slot_run_r <= '0;
    end else begin
      starved_r  <= starved;
      slot_run_r <= starved[1:0] & starved_r[1:0];
    end
  end

  assign starved_long = {starved[2] && starved_r[2], starved[1:0] & slot_run_r};

  // ==========================================================================
  // Structure of one list
  // ==========================================================================

  // Besides the counts and pointers, the cache holds an entry whenever the
  // recycled FIFO or a refill in flight does. The offer bound rests on this.
  logic slot_shape_ok;
  logic page_shape_ok;

  assign slot_shape_ok = 32'(u_store.u_slot_free.fresh_r) <= N_SLOT
      && ((u_store.u_slot_free.ram_count_r == '0 && !u_store.u_slot_free.refill_r[0])
          || 32'(u_store.u_slot_free.reserved) >= CACHE_DEPTH - 1)
      && (!u_store.u_slot_free.refill_r[1] || !u_store.u_slot_free.cache_empty)
      && 32'(u_store.u_slot_free.ram_count_r) <= N_SLOT
      && SLOT_W'(u_store.u_slot_free.ram_wr_ptr_r - u_store.u_slot_free.ram_rd_ptr_r)
         == SLOT_W'(u_store.u_slot_free.ram_count_r)
      && 32'(u_store.u_slot_free.cache_count_r) + 32'(u_store.u_slot_free.refill_r[0])
         + 32'(u_store.u_slot_free.refill_r[1]) <= CACHE_DEPTH
      && CACHE_W'(u_store.u_slot_free.cache_tail_r - u_store.u_slot_free.cache_head_r)
         == CACHE_W'(u_store.u_slot_free.cache_count_r)
      && 32'(free_slots) == N_SLOT - 32'(u_store.u_slot_free.fresh_r)
         + 32'(u_store.u_slot_free.cache_count_r) + 32'(u_store.u_slot_free.ram_count_r)
         + 32'(u_store.u_slot_free.refill_r[0]) + 32'(u_store.u_slot_free.refill_r[1])
         + 32'(reo_slot_valid) + 32'(frag_slot_valid);

  assign page_shape_ok = 32'(u_store.u_page_free.fresh_r) <= N_PAGE
      && ((u_store.u_page_free.ram_count_r == '0 && !u_store.u_page_free.refill_r[0])
          || 32'(u_store.u_page_free.reserved) >= CACHE_DEPTH - 1)
      && (!u_store.u_page_free.refill_r[1] || !u_store.u_page_free.cache_empty)
      && 32'(u_store.u_page_free.ram_count_r) <= N_PAGE
      && PAGE_W'(u_store.u_page_free.ram_wr_ptr_r - u_store.u_page_free.ram_rd_ptr_r)
         == PAGE_W'(u_store.u_page_free.ram_count_r)
      && 32'(u_store.u_page_free.cache_count_r) + 32'(u_store.u_page_free.refill_r[0])
         + 32'(u_store.u_page_free.refill_r[1]) <= CACHE_DEPTH
      && CACHE_W'(u_store.u_page_free.cache_tail_r - u_store.u_page_free.cache_head_r)
         == CACHE_W'(u_store.u_page_free.cache_count_r)
      && 32'(free_pages) == N_PAGE - 32'(u_store.u_page_free.fresh_r)
         + 32'(u_store.u_page_free.cache_count_r) + 32'(u_store.u_page_free.ram_count_r)
         + 32'(u_store.u_page_free.refill_r[0]) + 32'(u_store.u_page_free.refill_r[1])
         + 32'(page_valid);

  // ==========================================================================
  // Reset, environment and properties for the solver
  // ==========================================================================

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

`ifdef FORMAL
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (!i_reo_slot_take || reo_slot_valid);
      assume (!i_frag_slot_take || frag_slot_valid);
      assume (!i_page_take || page_valid);
      assume (!i_slot_free_valid || slot_out_r[i_slot_free]);
      assume (!i_page_free_valid || page_out_r[i_page_free]);
    end
  end

  always_comb begin
    if (i_rst_n && started_r) begin
      // offers
      assert (!reo_slot_valid || !slot_out_r[reo_slot]);
      assert (!frag_slot_valid || !slot_out_r[frag_slot]);
      assert (!page_valid || !page_out_r[page]);
      assert (!(reo_slot_valid && frag_slot_valid) || reo_slot != frag_slot);

      // counts
      assert (32'(free_slots) + 32'($countones(slot_out_r)) == N_SLOT);
      assert (32'(free_pages) + 32'($countones(page_out_r)) == N_PAGE);

      // one copy of every free entry
      assert (slot_copies_ok);
      assert (page_copies_ok);

      // offer bound
      assert (starved_long == '0);

      // structure
      assert (slot_shape_ok);
      assert (page_shape_ok);
    end
  end
`endif

  // ==========================================================================
  // Environment and properties in simulation
  // ==========================================================================

`ifndef SYNTHESIS
  env_reo_take_offered :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_reo_slot_take |-> reo_slot_valid);

  env_frag_take_offered :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_frag_slot_take |-> frag_slot_valid);

  env_page_take_offered :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_page_take |-> page_valid);

  env_slot_free_owned :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slot_free_valid |-> slot_out_r[i_slot_free]);

  env_page_free_owned :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_page_free_valid |-> page_out_r[i_page_free]);

  a_reo_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reo_slot_valid |-> !slot_out_r[reo_slot])
  else $error("rx_store_free_check: slot %0d offered while outstanding", reo_slot);

  a_frag_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      frag_slot_valid |-> !slot_out_r[frag_slot])
  else $error("rx_store_free_check: slot %0d offered while outstanding", frag_slot);

  a_page_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) page_valid |-> !page_out_r[page])
  else $error("rx_store_free_check: page %0d offered while outstanding", page);

  a_slot_offers_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reo_slot_valid && frag_slot_valid |-> reo_slot != frag_slot)
  else $error("rx_store_free_check: slot %0d offered on both ports", reo_slot);

  a_slot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(free_slots) + 32'($countones(slot_out_r)) == N_SLOT)
  else $error("rx_store_free_check: %0d free slots against %0d outstanding", free_slots,
              $countones(slot_out_r));

  a_page_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(free_pages) + 32'($countones(page_out_r)) == N_PAGE)
  else $error("rx_store_free_check: %0d free pages against %0d outstanding", free_pages,
              $countones(page_out_r));

  a_slot_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_copies_ok)
  else $error("rx_store_free_check: a slot is listed other than once while free");

  a_page_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) page_copies_ok)
  else $error("rx_store_free_check: a page is listed other than once while free");

  for (genvar p = 0; p < 2; p++) begin : g_slot_offer_bound
    a_slot_offer_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        starved[p] [* 2] |=> !starved[p])
    else $error("rx_store_free_check: slot port %0d empty for three cycles with a slot ready",
                p);
  end

  a_page_offer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) starved[2] |=> !starved[2])
  else $error("rx_store_free_check: page offer empty for two cycles with a page ready");
`endif

endmodule
