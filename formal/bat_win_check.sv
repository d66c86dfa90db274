// ============================================================================
// bat_win_check.sv  Proof harness for the busy test-and-set
// ============================================================================

module bat_win_check
  import aud_pkg::*;
  import aud_bat_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic    i_sta_wr_valid,
    input sta_wr_t i_sta_wr,

    input logic       [N_CTX-1:0] i_open_valid,
    input queue_t     [N_CTX-1:0] i_open_queue,
    input logic       [N_CTX-1:0] i_rec_valid,
    input batch_rec_t [N_CTX-1:0] i_rec,
    input logic                   i_local_pop,
    input logic       [N_STA-1:0] i_deleting,

    input logic   [N_RADIO-1:0]            i_match_valid,
    input queue_t [N_RADIO-1:0]            i_match_queue,
    input logic   [N_RADIO-1:0][TAG_W-1:0] i_match_tag,

    input logic   i_take_valid,
    input queue_t i_take_queue,

    input logic    i_end_valid,
    input end_op_t i_end,

    input logic [N_RADIO-1:0] i_bar_ready
);

  logic                      init_done;
  logic        [  N_CTX-1:0] open_ready;
  logic        [  N_CTX-1:0] open_rsp_valid;
  logic        [  N_CTX-1:0] open_ok;
  open_rsp_t   [  N_CTX-1:0] open_rsp;
  logic        [  N_CTX-1:0] rec_ready;
  logic                      local_valid;
  local_job_t                local_job;
  logic        [N_RADIO-1:0] match_grant;
  logic        [N_RADIO-1:0] match_done;
  logic                      match_ok;
  logic                      match_wait;
  batch_info_t               match_batch;
  logic        [   SN_W-1:0] match_next_sn;
  logic        [N_RADIO-1:0] lane_end;
  logic                      take_grant;
  logic                      take_done;
  logic                      take_ok;
  logic                      end_grant;
  logic                      busy_valid;
  queue_t                    busy_queue;
  logic                      busy;
  logic        [N_RADIO-1:0] bar_valid;
  bar_t        [N_RADIO-1:0] bar;

  aud_bat_win u_win (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_init_done     (init_done),
      .i_sta_wr_valid  (i_sta_wr_valid),
      .i_sta_wr        (i_sta_wr),
      .i_open_valid    (i_open_valid),
      .o_open_ready    (open_ready),
      .i_open_queue    (i_open_queue),
      .o_open_rsp_valid(open_rsp_valid),
      .o_open_ok       (open_ok),
      .o_open_rsp      (open_rsp),
      .i_rec_valid     (i_rec_valid),
      .o_rec_ready     (rec_ready),
      .i_rec           (i_rec),
      .o_local_valid   (local_valid),
      .i_local_pop     (i_local_pop),
      .o_local         (local_job),
      .i_deleting      (i_deleting),
      .i_match_valid   (i_match_valid),
      .o_match_grant   (match_grant),
      .i_match_queue   (i_match_queue),
      .i_match_tag     (i_match_tag),
      .o_match_done    (match_done),
      .o_match_ok      (match_ok),
      .o_match_wait    (match_wait),
      .o_match_batch   (match_batch),
      .o_match_next_sn (match_next_sn),
      .o_lane_end      (lane_end),
      .i_take_valid    (i_take_valid),
      .o_take_grant    (take_grant),
      .i_take_queue    (i_take_queue),
      .o_take_done     (take_done),
      .o_take_ok       (take_ok),
      .i_end_valid     (i_end_valid),
      .o_end_grant     (end_grant),
      .i_end           (i_end),
      .o_busy_valid    (busy_valid),
      .o_busy_queue    (busy_queue),
      .o_busy          (busy),
      .o_bar_valid     (bar_valid),
      .i_bar_ready     (i_bar_ready),
      .o_bar           (bar)
  );

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // ==========================================================================
  // Tracked queue
  // ==========================================================================

  // Left without reset so that the solver picks any queue and keeps it
  queue_t queue_r;
  logic   held_r;
  logic   held;
  logic   swept;

  always_ff @(posedge i_clk) begin
    queue_r <= queue_r;
  end

  assign held = (busy_valid && busy_queue == queue_r) ? busy : held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
    end else begin
      held_r <= held;
    end
  end

  assign swept = u_win.init_done_r || u_win.init_addr_r > queue_r;

  // End requests of the tracked queue, to time their busy clear
  logic [3:0] end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_r <= '0;
    end else begin
      end_r <= {end_r[2:0], end_grant && i_end.queue == queue_r};
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  win_entry_t stored;

  assign stored = win_entry_t'(u_win.u_state_ram.g_flops.mem[queue_r]);

  always_comb begin
    if (i_rst_n && started_r) begin
      // busy set only on a queue not held
      if (busy_valid && busy && busy_queue == queue_r) begin
        assert (!held_r);
      end

      // a successful open or take sets busy in the same cycle
      for (int c = 0; c < N_CTX; c++) begin
        if (open_rsp_valid[c] && open_ok[c]) begin
          assert (busy_valid && busy);
        end
      end
      if (take_done && take_ok) begin
        assert (busy_valid && busy);
      end

      // an end request clears busy three cycles after its grant
      if (end_r[2]) begin
        assert (busy_valid && !busy && busy_queue == queue_r);
      end

      // storage
      if (u_win.init_done_r) begin
        assert (u_win.init_addr_r == '0);
      end else begin
        assert (!u_win.s1_valid_r && !u_win.s2_valid_r && !u_win.hist0_valid_r);
        assert (!busy_valid && !held_r && end_r == '0);
      end
      if (swept && started_r) begin
        assert (stored.busy == (u_win.init_done_r ? held : 1'b0));
      end
    end
  end

endmodule
