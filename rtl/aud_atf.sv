// ============================================================================
// aud_atf.sv  Airtime scheduler
// ============================================================================

module aud_atf
  import aud_pkg::*;
  import aud_atf_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    input ac_cfg_t [  N_AC-1:0] i_ac_cfg,
    input logic    [STAN_W-1:0] i_num_sta,
    input logic                 i_sta_wr_valid,
    input sta_wr_t              i_sta_wr,
    // Every TWT comparison reads the time base value, so the tick is not needed.
    // verilator lint_off UNUSEDSIGNAL
    input logic                 i_tick_us,
    // verilator lint_on UNUSEDSIGNAL
    input logic    [  US_W-1:0] i_now_us,
    input logic                 i_del_valid,
    input logic    [ STA_W-1:0] i_del_sta,

    // Queue events
    input logic   i_bl_valid,
    input queue_t i_bl_queue,
    input logic   i_bl_nonempty,
    input logic   i_busy_valid,
    input queue_t i_busy_queue,
    input logic   i_busy,

    // Candidates
    output logic  [N_RADIO-1:0][N_AC-1:0] o_cand_valid,
    output cand_t [N_RADIO-1:0][N_AC-1:0] o_cand,
    input  logic  [N_RADIO-1:0]           i_cand_take,
    input  logic  [N_RADIO-1:0][AC_W-1:0] i_cand_take_ac,

    // Deficit charge and correction
    input  logic     i_charge_valid,
    output logic     o_charge_ready,
    input  def_upd_t i_charge,
    input  logic     i_corr_valid,
    output logic     o_corr_ready,
    input  def_upd_t i_corr,

    // TIM events
    output logic     o_tim_valid,
    output tim_evt_t o_tim
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  logic     [   US_W-1:0]                        now_r;
  logic                                          walk_init_done;
  logic                                          sta_init_done;

  logic                                          sweep_wr_valid;
  logic     [  STA_W-1:0]                        sweep_wr_sta;
  sched_t                                        sweep_wr;
  logic                                          cfg_wr_valid;
  logic     [  STA_W-1:0]                        cfg_wr_sta;
  sched_t                                        cfg_wr;

  logic                                          join_valid;
  logic                                          join_ready;
  join_t                                         join_req;

  logic                                          tim_rec_valid;
  logic                                          tim_rec_ready;
  tim_rec_t                                      tim_rec;
  logic                                          tim_started_r;
  logic     [N_RADIO-1:0]                        tim_left_r;
  logic     [N_RADIO-1:0]                        tim_changes;
  logic     [RADIO_W-1:0]                        tim_radio;
  logic     [N_RADIO-1:0]                        tim_rest;

  logic     [ N_RING-1:0][N_SLOT-1:0]            slot_valid;
  logic     [ N_RING-1:0][N_SLOT-1:0][STA_W-1:0] slot_sta;
  logic                                          push_valid;
  logic     [ RING_W-1:0]                        push_ring;
  staged_t                                       push;
  logic                                          upd_valid;
  logic     [ RING_W-1:0]                        upd_ring;
  logic     [  STA_W-1:0]                        upd_sta;
  logic     [  DEF_W-1:0]                        upd_deficit;

  assign o_init_done = walk_init_done && sta_init_done;

  // The time base is registered once for every TWT comparison
  always_ff @(posedge i_clk) begin
    now_r <= i_now_us;
  end

  // ==========================================================================
  // Walker copy of the station entries
  // ==========================================================================

  // A commit is written at once, so that no candidate staged after it can
  // carry the old entry. The station pipeline holds back its own TWT writes
  // while a commit is pending.
  always_comb begin
    cfg_wr_valid = i_sta_wr_valid || sweep_wr_valid;
    cfg_wr_sta   = i_sta_wr_valid ? i_sta_wr.sta : sweep_wr_sta;
    cfg_wr       = sweep_wr;
    if (i_sta_wr_valid) begin
      cfg_wr.enable       = i_sta_wr.cfg.enable;
      cfg_wr.radios       = i_sta_wr.cfg.radios;
      cfg_wr.sleep        = i_sta_wr.cfg.sleep;
      cfg_wr.weight       = i_sta_wr.cfg.weight;
      cfg_wr.twt_start    = i_sta_wr.cfg.twt_start;
      cfg_wr.twt_duration = i_sta_wr.cfg.twt_duration;
    end
  end

  // ==========================================================================
  // Station pipeline
  // ==========================================================================

  aud_atf_sta u_sta (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_init_done   (sta_init_done),
      .i_now_us      (now_r),
      .i_num_sta     (i_num_sta),
      .i_sta_wr_valid(i_sta_wr_valid),
      .i_sta_wr      (i_sta_wr),
      .i_bl_valid    (i_bl_valid),
      .i_bl_queue    (i_bl_queue),
      .i_bl_nonempty (i_bl_nonempty),
      .o_cfg_wr_valid(sweep_wr_valid),
      .o_cfg_wr_sta  (sweep_wr_sta),
      .o_cfg_wr      (sweep_wr),
      .o_join_valid  (join_valid),
      .i_join_ready  (join_ready),
      .o_join        (join_req),
      .o_tim_valid   (tim_rec_valid),
      .i_tim_ready   (tim_rec_ready),
      .o_tim         (tim_rec)
  );

  // ==========================================================================
  // Walker
  // ==========================================================================

  aud_atf_walk u_walk (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_init_done   (walk_init_done),
      .i_ac_cfg      (i_ac_cfg),
      .i_now_us      (now_r),
      .i_cfg_wr_valid(cfg_wr_valid),
      .i_cfg_wr_sta  (cfg_wr_sta),
      .i_cfg_wr      (cfg_wr),
      .i_del_valid   (i_del_valid),
      .i_del_sta     (i_del_sta),
      .i_bl_valid    (i_bl_valid),
      .i_bl_queue    (i_bl_queue),
      .i_bl_nonempty (i_bl_nonempty),
      .i_busy_valid  (i_busy_valid),
      .i_busy_queue  (i_busy_queue),
      .i_busy        (i_busy),
      .i_join_valid  (join_valid),
      .o_join_ready  (join_ready),
      .i_join        (join_req),
      .i_charge_valid(i_charge_valid),
      .o_charge_ready(o_charge_ready),
      .i_charge      (i_charge),
      .i_corr_valid  (i_corr_valid),
      .o_corr_ready  (o_corr_ready),
      .i_corr        (i_corr),
      .i_slot_valid  (slot_valid),
      .i_slot_sta    (slot_sta),
      .o_push_valid  (push_valid),
      .o_push_ring   (push_ring),
      .o_push        (push),
      .o_upd_valid   (upd_valid),
      .o_upd_ring    (upd_ring),
      .o_upd_sta     (upd_sta),
      .o_upd_deficit (upd_deficit)
  );

  // ==========================================================================
  // Staged candidates
  // ==========================================================================

  aud_atf_stage u_stage (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_now_us      (now_r),
      .i_push_valid  (push_valid),
      .i_push_ring   (push_ring),
      .i_push        (push),
      .i_upd_valid   (upd_valid),
      .i_upd_ring    (upd_ring),
      .i_upd_sta     (upd_sta),
      .i_upd_deficit (upd_deficit),
      .i_cfg_valid   (cfg_wr_valid),
      .i_cfg_sta     (cfg_wr_sta),
      .i_del_valid   (i_del_valid),
      .i_del_sta     (i_del_sta),
      .i_bl_valid    (i_bl_valid),
      .i_bl_queue    (i_bl_queue),
      .i_bl_nonempty (i_bl_nonempty),
      .i_busy_valid  (i_busy_valid),
      .i_busy_queue  (i_busy_queue),
      .i_busy        (i_busy),
      .o_cand_valid  (o_cand_valid),
      .o_cand        (o_cand),
      .i_cand_take   (i_cand_take),
      .i_cand_take_ac(i_cand_take_ac),
      .o_slot_valid  (slot_valid),
      .o_slot_sta    (slot_sta)
  );

  // ==========================================================================
  // TIM events, one radio per cycle
  // ==========================================================================

  always_comb begin
    tim_changes = tim_started_r ? tim_left_r : tim_rec.change;
    tim_radio   = '0;
    for (int r = N_RADIO - 1; r >= 0; r--) begin
      if (tim_changes[r]) tim_radio = RADIO_W'(r);
    end
    tim_rest = tim_changes & ~(N_RADIO'(1) << tim_radio);
  end

  assign o_tim_valid   = tim_rec_valid && tim_changes != '0;
  assign o_tim.radio   = tim_radio;
  assign o_tim.sta     = tim_rec.sta;
  assign o_tim.set     = |(tim_rec.value & tim_changes & ~tim_rest);
  assign tim_rec_ready = tim_rec_valid && tim_rest == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tim_started_r <= 1'b0;
      tim_left_r    <= '0;
    end else if (tim_rec_ready) begin
      tim_started_r <= 1'b0;
    end else if (o_tim_valid) begin
      tim_started_r <= 1'b1;
      tim_left_r    <= tim_rest;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_tim_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tim_valid |-> !$isunknown(o_tim))
  else $error("aud_atf: unknown TIM event");

  a_cand_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_cand_valid))
  else $error("aud_atf: unknown candidate valid");

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        i_sta_wr_valid,
        i_del_valid,
        i_bl_valid,
        i_busy_valid,
        i_charge_valid,
        i_corr_valid,
        i_cand_take
      }
  ))
  else $error("aud_atf: unknown control input");

  a_delete_is_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_del_valid |-> i_sta_wr_valid && i_sta_wr.sta == i_del_sta && !i_sta_wr.cfg.enable)
  else $error("aud_atf: delete without its disabling commit");
`endif

endmodule
