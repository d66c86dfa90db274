// ============================================================================
// aud_rx_in.sv  Receive inputs, reservations and record arbiter
// ============================================================================

module aud_rx_in
  import aud_rx_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_init_done,
    output logic o_init_done,

    // Receive input, per radio
    input  logic [N_RADIO-1:0]        i_rx_tvalid,
    output logic [N_RADIO-1:0]        o_rx_tready,
    input  logic [N_RADIO-1:0][127:0] i_rx_tdata,
    input  logic [  N_STA-1:0]        i_sta_en,
    input  logic [ STAN_W-1:0]        i_num_sta,

    // Commands
    input  logic i_cmd_valid,
    output logic o_cmd_ready,
    input  cmd_t i_cmd,
    output logic o_sb_cmd_valid,
    output cmd_t o_sb_cmd,

    // Scoreboard updates
    output logic    [N_RADIO-1:0] o_sb_upd_valid,
    input  logic    [N_RADIO-1:0] i_sb_upd_ready,
    output sb_upd_t [N_RADIO-1:0] o_sb_upd,

    // Reservations
    input logic [SLOTN_W-1:0] i_free_slots,
    input logic [PAGEN_W-1:0] i_free_pages,
    input logic               i_reo_slot_resv_rel,
    input logic               i_reo_page_resv_rel,
    input logic               i_frag_slot_resv_rel,
    input logic               i_frag_page_resv_rel,

    // Arbitrated records
    output logic o_reo_valid,
    input logic i_reo_ready,
    output rec_t o_reo_rec,
    output logic o_frag_valid,
    input logic i_frag_ready,
    output rec_t o_frag_rec,
    input logic i_frag_idle,
    input logic [1:0] i_frag_last_done,

    // Events
    output logic [N_RADIO-1:0]             o_rcv_valid,
    output logic [N_RADIO-1:0][ STA_W-1:0] o_rcv_sta,
    output logic [N_RADIO-1:0][TIDX_W-1:0] o_rcv_tidx,
    output logic                           o_bar_ignored,
    output logic                           o_rec_invalid
);

  // Reservations held by records between their decision and their disposal,
  // plus the records not yet decided, never exceed this bound.
  localparam int RESV_MAX = 48;
  localparam int RESV_W = $clog2(RESV_MAX + 1);
  localparam int N_REQ = N_RADIO + 1;
  localparam int CMD_REQ = N_RADIO;
  localparam int REQ_W = $clog2(N_REQ);

  // ==========================================================================
  // Reset sweep
  // ==========================================================================

  logic             init_done_r;
  logic [STA_W-1:0] sweep_sta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      sweep_sta_r <= '0;
    end else if (!init_done_r) begin
      sweep_sta_r <= sweep_sta_r + 1'b1;
      if (sweep_sta_r == STA_W'(N_STA - 1)) begin
        init_done_r <= 1'b1;
      end
    end
  end

  assign o_init_done = init_done_r;

  // ==========================================================================
  // Front ends
  // ==========================================================================

  logic                    accept;
  logic [N_RADIO-1:0]      resv_req;
  logic [N_RADIO-1:0]      resv_grant;
  logic [N_RADIO-1:0][1:0] undecided;
  logic [N_RADIO-1:0]      fe_valid;
  logic [N_RADIO-1:0]      fe_pop;
  rec_t [N_RADIO-1:0]      fe_rec;
  logic [N_RADIO-1:0]      fe_idle;
  logic                    cmd_start;
  logic                    cmd_s1_valid_r;
  cmd_t                    cmd_s1_r;
  logic                    cmd_s2_valid_r;
  cmd_t                    cmd_s2_r;

  for (genvar r = 0; r < N_RADIO; r++) begin : g_front
    aud_rx_in_front #(
        .RADIO(r)
    ) u_front (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_rx_tvalid   (i_rx_tvalid[r]),
        .o_rx_tready   (o_rx_tready[r]),
        .i_rx_tdata    (i_rx_tdata[r]),
        .i_accept      (accept),
        .i_sta_en      (i_sta_en),
        .i_num_sta     (i_num_sta),
        .i_sweep_valid (!init_done_r),
        .i_sweep_sta   (sweep_sta_r),
        .i_cmd_read    (cmd_start),
        .i_cmd_read_sta(i_cmd.sta),
        .i_cmd_write   (cmd_s2_valid_r),
        .i_cmd         (cmd_s2_r),
        .o_resv_req    (resv_req[r]),
        .i_resv_grant  (resv_grant[r]),
        .o_undecided   (undecided[r]),
        .o_upd_valid   (o_sb_upd_valid[r]),
        .i_upd_ready   (i_sb_upd_ready[r]),
        .o_upd         (o_sb_upd[r]),
        .o_rec_valid   (fe_valid[r]),
        .i_rec_pop     (fe_pop[r]),
        .o_rec         (fe_rec[r]),
        .o_idle        (fe_idle[r]),
        .o_rcv_valid   (o_rcv_valid[r]),
        .o_rcv_sta     (o_rcv_sta[r]),
        .o_rcv_tidx    (o_rcv_tidx[r])
    );
  end

  // ==========================================================================
  // Reservations
  // ==========================================================================

  logic [RESV_W-1:0] resv_slots_r;
  logic [RESV_W-1:0] resv_pages_r;
  logic [RESV_W-1:0] resv_held;
  logic [RESV_W+1:0] resv_claimed;
  logic [ SLOTN_W:0] slot_room;
  logic [ PAGEN_W:0] page_room;
  logic [       1:0] grant_count;

  // The session pipeline releases a reservation one cycle after its take,
  // so for that cycle the reserved count can pass the free count by one. The
  // room is then negative, and its sign bit refuses every request.
  assign slot_room = {1'b0, i_free_slots} - (SLOTN_W + 1)'(resv_slots_r);
  assign page_room = {1'b0, i_free_pages} - (PAGEN_W + 1)'(resv_pages_r);

  // Requests of one cycle are granted in radio order while both rooms last.
  // One free slot is kept back from the reservations, because it can be the
  // offer of the other slot port, which the reserving unit cannot take. A
  // hold that waits on an empty port would otherwise stop the pipeline.
  always_comb begin
    logic [1:0] ahead;
    ahead = '0;
    for (int r = 0; r < N_RADIO; r++) begin
      resv_grant[r] = resv_req[r] && !slot_room[SLOTN_W] && !page_room[PAGEN_W] &&
          (slot_room > (SLOTN_W + 1)'(ahead) + 1'b1) &&
          (page_room > (PAGEN_W + 1)'(ahead));
      ahead = ahead + 2'(resv_req[r]);
    end
  end

  assign grant_count = 2'(resv_grant[0]) + 2'(resv_grant[1]) + 2'(resv_grant[2]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resv_slots_r <= '0;
      resv_pages_r <= '0;
    end else begin
      resv_slots_r <= resv_slots_r + RESV_W'(grant_count) - RESV_W'(i_reo_slot_resv_rel) -
          RESV_W'(i_frag_slot_resv_rel);
      resv_pages_r <= resv_pages_r + RESV_W'(grant_count) - RESV_W'(i_reo_page_resv_rel) -
          RESV_W'(i_frag_page_resv_rel);
    end
  end

  // Admission
  // A record is taken only while the reservations held and the records not
  // yet decided leave room for one record from every radio. A reservation
  // is then refused only when fewer than RESV_MAX + 1 slots or RESV_MAX
  // pages are free.
  assign resv_held = (resv_slots_r > resv_pages_r) ? resv_slots_r : resv_pages_r;
  assign resv_claimed = (RESV_W + 2)'(resv_held) + (RESV_W + 2)'(undecided[0]) +
      (RESV_W + 2)'(undecided[1]) + (RESV_W + 2)'(undecided[2]);

  assign accept = init_done_r && i_init_done && !i_cmd_valid &&
      (resv_claimed <= (RESV_W + 2)'(RESV_MAX - N_RADIO));

  // ==========================================================================
  // Arbiter
  // ==========================================================================

  // A fragment with its reservation goes to the fragment unit, or to the
  // session pipeline when the duplicate cache finds it. Every other record
  // and every command goes to the session pipeline, and a station delete
  // to both. A record waits until each output it may take has room.
  logic               reo_room;
  logic               frag_room;
  logic               frag_drained;
  logic [  N_REQ-1:0] request;
  logic [  N_REQ-1:0] grant;
  logic [  REQ_W-1:0] last_r;
  logic               cmd_busy;
  rec_t               cmd_rec;
  rec_t               win_rec;
  logic               win_may_reo;
  logic               win_may_frag;
  logic [N_RADIO-1:0] fe_may_reo;
  logic [N_RADIO-1:0] fe_may_frag;

  // A command passes once the front ends hold no record and no update, so
  // it follows every record and update handed over before it. It also waits
  // until no fragment is on its way to or inside the fragment unit, so that
  // the MSDUs those fragments complete reach the session pipeline first.
  assign cmd_busy = cmd_s1_valid_r || cmd_s2_valid_r;

  always_comb begin
    for (int r = 0; r < N_RADIO; r++) begin
      fe_may_frag[r] = !fe_rec[r].pass && !fe_rec[r].is_bar && fe_rec[r].resv &&
          (fe_rec[r].desc.more || (fe_rec[r].desc.frag != '0));
      fe_may_reo[r] = !(fe_may_frag[r] && fe_rec[r].agr) && !(fe_rec[r].pass && fe_rec[r].is_bar);
      request[r] = fe_valid[r] && (!fe_may_reo[r] || reo_room) && (!fe_may_frag[r] || frag_room);
    end
    request[CMD_REQ] = init_done_r && i_cmd_valid && !cmd_busy && (&fe_idle) && frag_drained &&
        i_frag_idle && reo_room;
  end

  // Round robin, starting after the last winner
  always_comb begin
    logic [REQ_W-1:0] index;
    logic             found;
    grant = '0;
    found = 1'b0;
    for (int step = 1; step <= N_REQ; step++) begin
      index = REQ_W'((int'(last_r) + step) % N_REQ);
      if (!found && request[index]) begin
        grant[index] = 1'b1;
        found        = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= REQ_W'(N_REQ - 1);
    end else begin
      for (int q = 0; q < N_REQ; q++) begin
        if (grant[q]) begin
          last_r <= REQ_W'(q);
        end
      end
    end
  end

  assign fe_pop    = grant[N_RADIO-1:0];
  assign cmd_start = grant[CMD_REQ];

  always_comb begin
    cmd_rec        = '0;
    cmd_rec.is_cmd = 1'b1;
    cmd_rec.cmd    = i_cmd;

    win_rec        = cmd_rec;
    win_may_reo    = 1'b1;
    win_may_frag   = (i_cmd.op == CMD_STA_DEL);
    for (int r = 0; r < N_RADIO; r++) begin
      if (grant[r]) begin
        win_rec      = fe_rec[r];
        win_may_reo  = fe_may_reo[r];
        win_may_frag = fe_may_frag[r];
      end
    end
  end

  // ==========================================================================
  // Commands
  // ==========================================================================

  // The copies are read as the command passes and written two cycles later.
  // The handshake with the register unit waits for the write, so the first
  // record after the command already looks up the new agreement.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_s1_valid_r <= 1'b0;
      cmd_s2_valid_r <= 1'b0;
    end else begin
      cmd_s1_valid_r <= cmd_start;
      cmd_s2_valid_r <= cmd_s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    cmd_s1_r <= i_cmd;
    cmd_s2_r <= cmd_s1_r;
  end

  assign o_cmd_ready    = cmd_s2_valid_r;
  assign o_sb_cmd_valid = cmd_s1_valid_r;
  assign o_sb_cmd       = cmd_s1_r;

  // ==========================================================================
  // Duplicate cache and routing
  // ==========================================================================

  aud_rx_in_post u_post (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_sweep_valid   (!init_done_r),
      .i_sweep_sta     (sweep_sta_r),
      .i_valid         (grant != '0),
      .i_rec           (win_rec),
      .i_may_reo       (win_may_reo),
      .i_may_frag      (win_may_frag),
      .o_reo_room      (reo_room),
      .o_frag_room     (frag_room),
      .o_frag_empty    (frag_drained),
      .o_reo_valid     (o_reo_valid),
      .i_reo_ready     (i_reo_ready),
      .o_reo_rec       (o_reo_rec),
      .o_frag_valid    (o_frag_valid),
      .i_frag_ready    (i_frag_ready),
      .o_frag_rec      (o_frag_rec),
      .i_frag_last_done(i_frag_last_done),
      .o_bar_ignored   (o_bar_ignored),
      .o_rec_invalid   (o_rec_invalid)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // A source may withdraw its request as a reset ends
  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_cmd_valid && !o_cmd_ready |=> i_cmd_valid && $stable(
      i_cmd
  ))
  else $error("aud_rx_in: command changed before ready");

  a_cmd_ready_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_cmd_ready || i_cmd_valid)
  else $error("aud_rx_in: command ready without a command");

  a_cmd_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cmd_start || (&fe_idle))
  else $error("aud_rx_in: command passed with records in the front ends");

  a_closed_for_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_cmd_valid || (o_rx_tready == '0))
  else $error("aud_rx_in: record taken while a command waits");

  a_closed_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done_r || (o_rx_tready == '0))
  else $error("aud_rx_in: record taken during the reset sweep");

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant))
  else $error("aud_rx_in: two records arbitrated in one cycle");

  a_slot_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(resv_slots_r) + int'(grant_count) >= int'(i_reo_slot_resv_rel) + int'(i_frag_slot_resv_rel))
  else $error("aud_rx_in: slot reservation released twice");

  a_page_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(resv_pages_r) + int'(grant_count) >= int'(i_reo_page_resv_rel) + int'(i_frag_page_resv_rel))
  else $error("aud_rx_in: page reservation released twice");

  a_resv_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(resv_slots_r) <= RESV_MAX && int'(resv_pages_r) <= RESV_MAX)
  else $error("aud_rx_in: more than %0d reservations held", RESV_MAX);

  a_resv_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(resv_slots_r) <= int'(i_free_slots) + 1 &&
      int'(resv_pages_r) <= int'(i_free_pages) + 1)
  else $error("aud_rx_in: more reservations than free slots or pages");

  // Refusals only when fewer than RESV_MAX + 1 slots or RESV_MAX pages are
  // free
  a_resv_refused_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (resv_req & ~resv_grant) == '0 || int'(i_free_slots) < RESV_MAX + 1 ||
      int'(i_free_pages) < RESV_MAX)
  else $error("aud_rx_in: refused with %0d slots, %0d pages", i_free_slots, i_free_pages);

`ifndef FORMAL
  a_cmd_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_cmd_valid, grant}))
  else $error("aud_rx_in: unknown command handshake or grant");
`endif
`endif

endmodule
