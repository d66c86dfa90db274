// ============================================================================
// aud_atf_stage.sv  Staged scheduler candidates per ring
// ============================================================================

module aud_atf_stage
  import aud_pkg::*;
  import aud_atf_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic [US_W-1:0] i_now_us,

    // New candidate from the walker
    input logic                 i_push_valid,
    input logic    [RING_W-1:0] i_push_ring,
    input staged_t              i_push,

    // Deficit written back by a charge or correction
    input logic              i_upd_valid,
    input logic [RING_W-1:0] i_upd_ring,
    input logic [ STA_W-1:0] i_upd_sta,
    input logic [ DEF_W-1:0] i_upd_deficit,

    // Station changes that drop every candidate of the station
    input logic             i_cfg_valid,
    input logic [STA_W-1:0] i_cfg_sta,
    input logic             i_del_valid,
    input logic [STA_W-1:0] i_del_sta,

    // Queue events
    input logic   i_bl_valid,
    input queue_t i_bl_queue,
    input logic   i_bl_nonempty,
    input logic   i_busy_valid,
    input queue_t i_busy_queue,
    input logic   i_busy,

    // Lanes
    output logic  [N_RADIO-1:0][N_AC-1:0] o_cand_valid,
    output cand_t [N_RADIO-1:0][N_AC-1:0] o_cand,
    input  logic  [N_RADIO-1:0]           i_cand_take,
    input  logic  [N_RADIO-1:0][AC_W-1:0] i_cand_take_ac,

    // Occupancy seen by the walker
    output logic [N_RING-1:0][N_SLOT-1:0]            o_slot_valid,
    output logic [N_RING-1:0][N_SLOT-1:0][STA_W-1:0] o_slot_sta
);

  staged_t [N_RING-1:0][N_SLOT-1:0] slot_r;
  logic    [N_RING-1:0][N_SLOT-1:0] valid_r;
  logic    [N_RING-1:0][N_SLOT-1:0] valid_nxt;
  logic    [N_RING-1:0]             head_r;
  logic    [N_RING-1:0]             target;
  logic    [N_RING-1:0]             take;
  logic                             push_ok;

  logic    [ STA_W-1:0]             bl_sta;
  logic    [ TID_W-1:0]             bl_tid;
  logic    [ STA_W-1:0]             busy_sta;
  logic    [ TID_W-1:0]             busy_tid;

  assign {bl_sta, bl_tid}     = i_bl_queue;
  assign {busy_sta, busy_tid} = i_busy_queue;

  // ==========================================================================
  // Take, drop, push
  // ==========================================================================

  // The candidates stay in their slots and a head bit marks the older one,
  // so that drops change valid bits only and the slot data is written by
  // pushes and deficit updates alone.
  always_comb begin
    for (int r = 0; r < N_RADIO; r++) begin
      for (int a = 0; a < N_AC; a++) begin
        take[r*N_AC+a] = i_cand_take[r] && (i_cand_take_ac[r] == AC_W'(a));
      end
    end
    for (int g = 0; g < N_RING; g++) begin
      target[g] = valid_r[g][head_r[g]] ? !head_r[g] : head_r[g];
    end
  end

  // The walker decides on registered state, so a push is checked here against
  // the events of its own cycle.
  always_comb begin
    push_ok = i_push_valid;
    if (i_cfg_valid && i_cfg_sta == i_push.cand.sta) push_ok = 1'b0;
    if (i_del_valid && i_del_sta == i_push.cand.sta) push_ok = 1'b0;
    if (i_bl_valid && !i_bl_nonempty && bl_sta == i_push.cand.sta && bl_tid == i_push.cand.tid) begin
      push_ok = 1'b0;
    end
    if (i_busy_valid && i_busy && busy_sta == i_push.cand.sta && busy_tid == i_push.cand.tid) begin
      push_ok = 1'b0;
    end
  end

  always_comb begin
    valid_nxt = valid_r;

    for (int g = 0; g < N_RING; g++) begin
      if (take[g]) valid_nxt[g][head_r[g]] = 1'b0;

      for (int k = 0; k < N_SLOT; k++) begin
        logic [STA_W-1:0] sta;
        logic [TID_W-1:0] tid;
        logic [ US_W-1:0] past_end;
        sta      = slot_r[g][k].cand.sta;
        tid      = slot_r[g][k].cand.tid;
        past_end = i_now_us - slot_r[g][k].twt_end;

        if (i_cfg_valid && i_cfg_sta == sta) valid_nxt[g][k] = 1'b0;
        if (i_del_valid && i_del_sta == sta) valid_nxt[g][k] = 1'b0;
        if (i_bl_valid && !i_bl_nonempty && bl_sta == sta && bl_tid == tid) valid_nxt[g][k] = 1'b0;
        if (i_busy_valid && i_busy && busy_sta == sta && busy_tid == tid) valid_nxt[g][k] = 1'b0;

        // Service period over
        if (slot_r[g][k].twt_on && !past_end[US_W-1]) valid_nxt[g][k] = 1'b0;

        if (i_upd_valid && i_upd_ring == RING_W'(g) && i_upd_sta == sta && $signed(
                i_upd_deficit
            ) <= 0) begin
          valid_nxt[g][k] = 1'b0;
        end
      end

      if (push_ok && i_push_ring == RING_W'(g)) valid_nxt[g][target[g]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      head_r  <= '0;
    end else begin
      valid_r <= valid_nxt;
      for (int g = 0; g < N_RING; g++) begin
        if (!valid_nxt[g][head_r[g]]) head_r[g] <= !head_r[g];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < N_RING; g++) begin
      for (int k = 0; k < N_SLOT; k++) begin
        if (i_upd_valid && i_upd_ring == RING_W'(g) && i_upd_sta == slot_r[g][k].cand.sta) begin
          slot_r[g][k].cand.deficit <= i_upd_deficit;
        end
      end
      if (i_push_valid && i_push_ring == RING_W'(g)) slot_r[g][target[g]] <= i_push;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  always_comb begin
    for (int r = 0; r < N_RADIO; r++) begin
      for (int a = 0; a < N_AC; a++) begin
        o_cand_valid[r][a] = valid_r[r*N_AC+a][head_r[r*N_AC+a]];
        o_cand[r][a]       = slot_r[r*N_AC+a][head_r[r*N_AC+a]].cand;
      end
    end
    for (int g = 0; g < N_RING; g++) begin
      for (int k = 0; k < N_SLOT; k++) begin
        o_slot_valid[g][k] = valid_r[g][k];
        o_slot_sta[g][k]   = slot_r[g][k].cand.sta;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar g = 0; g < N_RING; g++) begin : g_check
    a_take_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) take[g] |-> valid_r[g][head_r[g]])
    else $error("aud_atf_stage: take of ring %0d with no candidate", g);

    a_push_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_push_valid && i_push_ring == RING_W'(g) |-> !valid_r[g][target[g]])
    else $error("aud_atf_stage: push into full ring %0d", g);

    a_head_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[g] != '0 |-> valid_r[g][head_r[g]])
    else $error("aud_atf_stage: candidate of ring %0d behind an empty head", g);

    a_distinct :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[g] == '1 |-> slot_r[g][0].cand.sta != slot_r[g][1].cand.sta)
    else $error("aud_atf_stage: station staged twice in ring %0d", g);

    for (genvar k = 0; k < N_SLOT; k++) begin : g_slot
      a_positive :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[g][k] |-> $signed(
          slot_r[g][k].cand.deficit
      ) > 0)
      else $error("aud_atf_stage: candidate without credit in ring %0d", g);
    end
  end

  a_push_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_push_valid, i_upd_valid, i_cfg_valid, i_del_valid, i_cand_take}
  ))
  else $error("aud_atf_stage: unknown control input");
`endif

endmodule
