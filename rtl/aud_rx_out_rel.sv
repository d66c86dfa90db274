// ============================================================================
// aud_rx_out_rel.sv  Release queue and position picker
// ============================================================================

module aud_rx_out_rel
  import aud_rx_pkg::*;
  import aud_rx_out_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Release entries
    input  logic                i_rel_valid,
    output logic                o_rel_ready,
    input  rel_t                i_rel,
    output logic [TICKET_W-1:0] o_ticket,

    // Oldest direct entry still waiting
    input logic                i_dir_valid,
    input logic [TICKET_W-1:0] i_dir_ticket,

    // Read candidate, one position per take
    output logic o_cand_valid,
    output rd_t  o_cand,
    input  logic i_cand_take,

    // Queued entries, oldest first
    output logic     [REL_DEPTH-1:0] o_queue_valid,
    output rel_ent_t [REL_DEPTH-1:0] o_queue
);

  logic     [ TICKET_W-1:0] ticket_r;
  logic                     push;
  rel_ent_t                 entry;
  logic                     full;
  logic                     pop;
  logic     [REL_DEPTH-1:0] queue_valid;
  rel_ent_t [REL_DEPTH-1:0] queue;

  // ==========================================================================
  // Queue and tickets
  // ==========================================================================

  // Each release entry takes the next ticket. The ticket count is also the
  // number of release entries pushed so far, which direct entries record.
  assign o_rel_ready = !full;
  assign push        = i_rel_valid && o_rel_ready;
  assign entry       = '{rel: i_rel, ticket: ticket_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ticket_r <= '0;
    end else if (push) begin
      ticket_r <= ticket_r + 1'b1;
    end
  end

  aud_rx_out_queue #(
      .DEPTH(REL_DEPTH),
      .WIDTH($bits(rel_ent_t))
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push),
      .i_data (entry),
      .o_full (full),
      .i_pop  (pop),
      .o_valid(queue_valid),
      .o_data (queue)
  );

  assign o_ticket      = ticket_r;
  assign o_queue_valid = queue_valid;
  assign o_queue       = queue;

  // ==========================================================================
  // Positions
  // ==========================================================================

  // The head entry hands one position per cycle to the candidate register,
  // lowest set bit first. It starts only when every direct entry pushed
  // before it has left.
  rel_ent_t                head;
  logic                    started_r;
  logic     [PAGE_POS-1:0] mask_r;
  logic     [PAGE_POS-1:0] remaining;
  logic     [PAGE_POS-1:0] lowest;
  logic     [PAGE_POS-1:0] rest;
  logic     [TICKET_W-1:0] start_age;
  logic                    start_ok;
  logic                    step;
  logic                    cand_valid_r;
  logic                    cand_load;
  logic     [  SLOT_W-1:0] cand_slot;
  rd_t                     cand_r;
  rd_t                     cand_nxt;

  assign head      = queue[0];
  assign start_age = head.ticket - i_dir_ticket;
  assign start_ok  = started_r || !i_dir_valid || start_age[TICKET_W-1];

  assign remaining = started_r ? mask_r : head.rel.mask;
  assign lowest    = remaining & (~remaining + PAGE_POS'(1));
  assign rest      = remaining & ~lowest;
  assign step      = queue_valid[0] && (!cand_valid_r || i_cand_take) && start_ok;
  assign cand_load = step && (remaining != '0);
  assign pop       = step && (rest == '0);

  always_comb begin
    cand_slot = '0;
    for (int pos = 0; pos < PAGE_POS; pos++) begin
      cand_slot = cand_slot | (head.rel.slots[pos] & {SLOT_W{lowest[pos]}});
    end
  end

  always_comb begin
    cand_nxt           = '0;
    cand_nxt.src       = SRC_REL;
    cand_nxt.slot      = cand_slot;
    cand_nxt.first     = 1'b1;
    cand_nxt.status    = head.rel.status;
    cand_nxt.sn        = head.rel.expect_sn;
    cand_nxt.rel_first = !started_r;
    cand_nxt.sess      = head.rel.sess;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
      started_r    <= 1'b0;
    end else begin
      if (i_cand_take || cand_load) begin
        cand_valid_r <= cand_load;
      end
      if (step) begin
        started_r <= (rest != '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (step) begin
      mask_r <= rest;
    end
    if (cand_load) begin
      cand_r <= cand_nxt;
    end
  end

  assign o_cand_valid = cand_valid_r;
  assign o_cand       = cand_r;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_rel_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> i_rel.mask != '0)
  else $error("aud_rx_out_rel: release entry without positions");

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cand_take |-> cand_valid_r)
  else $error("aud_rx_out_rel: take without a candidate");

  // Live tickets span less than half the ticket space
  logic [TICKET_W-1:0] chk_rel_span;
  logic [TICKET_W-1:0] chk_dir_span;

  assign chk_rel_span = ticket_r - head.ticket;
  assign chk_dir_span = ticket_r - i_dir_ticket;

  a_ticket_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!queue_valid[0] || !chk_rel_span[TICKET_W-1]) && (!i_dir_valid || !chk_dir_span[TICKET_W-1]))
  else $error("aud_rx_out_rel: ticket span past half the ticket space");

  // A release entry never starts ahead of an older direct entry
  a_rel_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cand_load && !started_r |-> !i_dir_valid || start_age[TICKET_W-1])
  else $error("aud_rx_out_rel: release entry ahead of an older direct entry");
`endif

endmodule
