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
    input logic    [  US_W-1:0] i_now_us,
    input logic                 i_del_valid,
    input logic    [ STA_W-1:0] i_del_sta,

    // Queue events
    input logic   i_qevt_valid,
    input qevt_t  i_qevt,
    input logic   i_busy_valid,
    input queue_t i_busy_queue,
    input logic   i_busy,

    // Aging sweep
    input  logic               i_pend_valid,
    input  logic   [STA_W-1:0] i_pend_sta,
    output logic               o_post_valid,
    output queue_t             o_post_queue,

    // Candidates
    output logic  [N_RADIO-1:0][N_AC-1:0][N_CAND-1:0] o_cand_valid,
    output cand_t [N_RADIO-1:0][N_AC-1:0][N_CAND-1:0] o_cand,
    output logic  [N_RADIO-1:0][N_AC-1:0]             o_ring_live,
    input  logic  [N_RADIO-1:0]                       i_take_valid,
    input  logic  [N_RADIO-1:0][AC_W-1:0]             i_take_ac,
    input  logic  [N_RADIO-1:0]                       i_take_slot,

    // Deficit close and correction
    input  logic     i_close_valid,
    output logic     o_close_ready,
    input  def_upd_t i_close,
    input  logic     i_corr_valid,
    output logic     o_corr_ready,
    input  def_upd_t i_corr,

    // TIM events
    output logic     o_tim_valid,
    output tim_evt_t o_tim
);

  localparam int N_SET = 6;
  localparam int SIDE_DEPTH = 8;  // TIM and post records
  localparam int SIDE_W = $clog2(SIDE_DEPTH + 1);
  localparam int REFRESH_W = 7;

  localparam int SKIP_MAX = 2;  // class slots a waiting close or correction yields
  localparam int SKIP_W = 2;

  // Issue classes beside the pending scan
  typedef enum logic [1:0] {
    CLASS_LOAD,
    CLASS_CLOSE,
    CLASS_CORR
  } job_class_e;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  logic      [     US_W-1:0]            now_r;
  logic      [     US_W-1:0]            now_lead_r;
  logic      [     TS_W-1:0]            tu_now;
  logic      [     TS_W-1:0]            tu_lead;
  logic                                 init_done_r;
  logic      [    STA_W-1:0]            init_addr_r;
  logic                                 init_wr;
  logic                                 even_r;

  logic                                 qevt_valid_r;
  qevt_t                                qevt_r;
  logic                                 busy_valid_r;
  queue_t                               busy_queue_r;
  logic                                 busy_r;
  logic                                 pend_valid_r;
  logic      [    STA_W-1:0]            pend_sta_r;

  logic                                 cfg_wr_valid;
  logic      [    STA_W-1:0]            cfg_wr_sta;
  sched_t                               cfg_wr;
  logic                                 cfg_pend_valid;
  logic      [    STA_W-1:0]            cfg_pend_sta;

  logic      [    N_SET-1:0]            set_valid;
  logic      [    N_SET-1:0][STA_W-1:0] set_sta;
  logic                                 scan_valid;
  logic      [    STA_W-1:0]            scan_sta;
  logic                                 scan_pop;
  logic      [REFRESH_W-1:0]            refresh_count_r;
  logic      [    STA_W-1:0]            refresh_sta_r;
  logic      [   STAN_W-1:0]            sta_limit;

  // Issue
  logic                                 close_empty;
  logic                                 close_full;
  def_upd_t                             close_head;
  logic                                 close_pop;
  logic      [          1:0]            close_count_unused;
  logic                                 corr_empty;
  logic                                 corr_full;
  def_upd_t                             corr_head;
  logic                                 corr_pop;
  logic      [          1:0]            corr_count_unused;
  logic      [   N_RING-1:0]            load_valid;
  logic      [   N_RING-1:0][STA_W-1:0] load_sta;
  logic      [   N_RING-1:0]            load_issue;
  logic      [   N_RING-1:0]            take_hold;
  logic      [   N_RING-1:0]            dead_valid;
  logic      [   N_RING-1:0][STA_W-1:0] dead_sta;
  logic      [   N_RING-1:0]            dead_grant;
  logic      [   N_RING-1:0]            dead_grant_r;
  logic      [   RING_W-1:0]            dead_pick;
  logic      [   RING_W-1:0]            load_ring;
  logic      [   N_RING-1:0]            dead_done;
  logic      [   RING_W-1:0]            load_ptr_r;
  logic      [   RING_W-1:0]            dead_ptr_r;
  logic                                 turn_r;
  job_class_e                           class_pick;
  logic                                 class_ok;
  logic      [   SKIP_W-1:0]            close_skip_r;
  logic      [   SKIP_W-1:0]            corr_skip_r;
  logic                                 close_due;
  logic                                 close_wait;
  logic                                 corr_wait;
  logic                                 corr_due;
  logic                                 room;
  job_t                                 job0;

  // Pipeline
  job_t                                 job1_r;
  job_t                                 job2_r;
  job_t                                 job3_r;
  job_t                                 job4_r;
  logic                                 job5_valid_r;
  logic      [    STA_W-1:0]            job5_sta_r;
  sched_t                               sched_rd;
  qmirror_t  [    N_TID-1:0]            mirror_rd;
  logic      [    N_TID-1:0]            busy_rd;
  logic                                 enable3_r;
  logic      [  N_RADIO-1:0]            radios3_r;
  logic                                 sleep3_r;
  logic      [     US_W-1:0]            twt_start3_r;
  logic      [     US_W-1:0]            twt_duration3_r;
  qmirror_t  [    N_TID-1:0]            mirror3_r;
  logic      [    N_TID-1:0]            busy3_r;
  logic      [     US_W-1:0]            lead_gap4_r;
  logic      [     US_W-1:0]            start_gap4_r;
  logic      [     US_W-1:0]            dur_less4_r;
  logic      [     US_W-1:0]            twt_start4_r;
  logic      [     US_W-1:0]            twt_duration4_r;
  logic                                 awake4_r;
  logic      [  N_RADIO-1:0][ N_AC-1:0] ready4_r;
  logic      [  N_RADIO-1:0][ N_AC-1:0] ready;
  logic      [    N_TID-1:0][ TS_W-1:0] age_lead;
  logic      [    N_TID-1:0][ TS_W-1:0] age_now;
  logic      [     N_AC-1:0][ WQ_W-1:0] credit;
  logic      [    N_TID-1:0]            withheld;
  logic      [    N_TID-1:0]            expired;
  logic      [    N_TID-1:0]            qualify;
  logic      [    N_TID-1:0]            backlog;
  job_ac_t   [     N_AC-1:0]            job_ac;
  job_sta_t                             job_sta5_r;
  logic      [  N_RADIO-1:0][ N_AC-1:0] serv5_r;
  logic      [    N_TID-1:0][ TS_W-1:0] age_lead3_r;
  logic      [    N_TID-1:0][ TS_W-1:0] age_now3_r;
  logic      [     N_AC-1:0][ WQ_W-1:0] credit3_r;
  job_ac_t   [     N_AC-1:0]            job_ac4_r;
  logic      [  N_RADIO-1:0]            tim_new4_r;
  logic      [    N_TID-1:0]            post4_r;
  logic      [  N_RADIO-1:0]            tim_old;
  logic      [  N_RADIO-1:0]            tim_new5_r;
  logic      [  N_RADIO-1:0]            tim_change5_r;
  logic      [    N_TID-1:0]            post5_r;

  // Side outputs
  tim_rec_t                             tim_in;
  logic                                 tim_push;
  logic                                 tim_pop;
  logic                                 tim_empty;
  logic                                 tim_full;
  tim_rec_t                             tim_head;
  logic      [   SIDE_W-1:0]            tim_count;
  logic                                 tim_started_r;
  logic      [  N_RADIO-1:0]            tim_left_r;
  logic      [  N_RADIO-1:0]            tim_changes;
  logic      [  RADIO_W-1:0]            tim_radio;
  logic      [  N_RADIO-1:0]            tim_rest;
  post_rec_t                            post_in;
  logic                                 post_push;
  logic                                 post_empty;
  logic                                 post_full;
  post_rec_t                            post_head;
  logic      [   SIDE_W-1:0]            post_count;
  logic      [    N_TID-1:0]            post_left_r;
  logic                                 post_started_r;
  logic      [    N_TID-1:0]            post_tids;
  logic      [    TID_W-1:0]            post_tid;
  logic      [    N_TID-1:0]            post_rest;
  logic                                 post_pop;

  // First request after the pointer, wrapping
  function automatic logic [RING_W-1:0] rr_pick(input logic [N_RING-1:0] requests,
                                                input logic [RING_W-1:0] ptr);
    logic [RING_W-1:0] pick;
    logic              found;
    pick  = '0;
    found = 1'b0;
    for (int x = N_RING - 1; x >= 0; x--) begin
      if (requests[x] && RING_W'(x) > ptr) begin
        pick  = RING_W'(x);
        found = 1'b1;
      end
    end
    if (!found) begin
      for (int x = N_RING - 1; x >= 0; x--) begin
        if (requests[x]) pick = RING_W'(x);
      end
    end
    return pick;
  endfunction

  // ==========================================================================
  // Time base and init sweep
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    now_r      <= i_now_us;
    now_lead_r <= i_now_us + US_W'(LEAD_US);
  end

  assign tu_now  = now_r[25:10];
  assign tu_lead = now_lead_r[25:10];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_addr_r <= '0;
    end else if (!init_done_r) begin
      init_addr_r <= init_addr_r + 1'b1;
      if (init_addr_r == STA_W'(N_STA - 1)) init_done_r <= 1'b1;
    end
  end

  assign init_wr     = !init_done_r;
  assign o_init_done = init_done_r;

  // Jobs issue on even cycles and write their rings on odd ones. Takes,
  // failed candidates and list swaps change the rings on even cycles.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) even_r <= 1'b0;
    else even_r <= !even_r;
  end

  // ==========================================================================
  // Queue mirror
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qevt_valid_r <= 1'b0;
      busy_valid_r <= 1'b0;
      pend_valid_r <= 1'b0;
    end else begin
      qevt_valid_r <= i_qevt_valid;
      busy_valid_r <= i_busy_valid;
      pend_valid_r <= i_pend_valid;
    end
    qevt_r       <= i_qevt;
    busy_queue_r <= i_busy_queue;
    busy_r       <= i_busy;
    pend_sta_r   <= i_pend_sta;
  end

  // One plane per TID, so that an event is a plain write
  for (genvar t = 0; t < N_TID; t++) begin : g_tid
    qmirror_t mirror_wr;

    assign mirror_wr.backlog = qevt_r.backlog;
    assign mirror_wr.head    = qevt_r.head;

    aud_ram_1r1w #(
        .DEPTH(N_STA),
        .WIDTH(QMIRROR_BITS)
    ) u_mirror (
        .i_clk    (i_clk),
        .i_rd_en  (job0.valid),
        .i_rd_addr(job0.sta),
        .o_rd_data(mirror_rd[t]),
        .i_wr_en  (init_wr || (qevt_valid_r && qevt_r.queue[TID_W-1:0] == TID_W'(t))),
        .i_wr_addr(init_wr ? init_addr_r : qevt_r.queue[QUEUE_W-1:TID_W]),
        .i_wr_data(init_wr ? '0 : mirror_wr)
    );

    aud_ram_1r1w #(
        .DEPTH(N_STA),
        .WIDTH(1)
    ) u_busy (
        .i_clk    (i_clk),
        .i_rd_en  (job0.valid),
        .i_rd_addr(job0.sta),
        .o_rd_data(busy_rd[t]),
        .i_wr_en  (init_wr || (busy_valid_r && busy_queue_r[TID_W-1:0] == TID_W'(t))),
        .i_wr_addr(init_wr ? init_addr_r : busy_queue_r[QUEUE_W-1:TID_W]),
        .i_wr_data(!init_wr && busy_r)
    );
  end

  // ==========================================================================
  // Station configuration and TWT sweep
  // ==========================================================================

  aud_atf_cfg u_cfg (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_init_wr     (init_wr),
      .i_init_addr   (init_addr_r),
      .i_now_us      (now_r),
      .i_now_lead    (now_lead_r),
      .i_num_sta     (i_num_sta),
      .i_sta_wr_valid(i_sta_wr_valid),
      .i_sta_wr      (i_sta_wr),
      .o_wr_valid    (cfg_wr_valid),
      .o_wr_sta      (cfg_wr_sta),
      .o_wr          (cfg_wr),
      .o_pend_valid  (cfg_pend_valid),
      .o_pend_sta    (cfg_pend_sta)
  );

  aud_ram_1r1w #(
      .DEPTH(N_STA),
      .WIDTH(SCHED_BITS)
  ) u_sched (
      .i_clk    (i_clk),
      .i_rd_en  (job0.valid),
      .i_rd_addr(job0.sta),
      .o_rd_data(sched_rd),
      .i_wr_en  (init_wr || cfg_wr_valid),
      .i_wr_addr(init_wr ? init_addr_r : cfg_wr_sta),
      .i_wr_data(init_wr ? '0 : cfg_wr)
  );

  // ==========================================================================
  // Pending stations
  // ==========================================================================

  assign sta_limit = i_num_sta;

  // One station every 128 cycles is re-evaluated, which keeps every stored
  // credit round within reach of its ring's round counter.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refresh_count_r <= '0;
      refresh_sta_r   <= '0;
    end else if (init_done_r) begin
      refresh_count_r <= refresh_count_r + 1'b1;
      if (refresh_count_r == '1) begin
        refresh_sta_r <= (STAN_W'(refresh_sta_r) + 1'b1 >= sta_limit) ? '0 : refresh_sta_r + 1'b1;
      end
    end
  end

  // A longer or removed lifetime can make a withheld head servable again
  // without any queue event, so every station is then re-evaluated, one per
  // cycle. A shorter one is found by the aging sweep as usual.
  logic [ N_AC-1:0][LIFE_W-1:0] lifetime;
  logic [ N_AC-1:0][LIFE_W-1:0] lifetime_r;
  logic                         relaxed;
  logic                         relink_r;
  logic [STA_W-1:0]             relink_sta_r;

  always_comb begin
    relaxed = 1'b0;
    for (int a = 0; a < N_AC; a++) begin
      lifetime[a] = i_ac_cfg[a].lifetime;
      if (lifetime_r[a] != '0 && (lifetime[a] == '0 || lifetime[a] > lifetime_r[a])) begin
        relaxed = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lifetime_r   <= '0;
      relink_r     <= 1'b0;
      relink_sta_r <= '0;
    end else begin
      lifetime_r <= lifetime;
      if (init_done_r && relaxed) begin
        relink_r     <= 1'b1;
        relink_sta_r <= '0;
      end else if (relink_r) begin
        relink_sta_r <= relink_sta_r + 1'b1;
        if (STAN_W'(relink_sta_r) + 1'b1 >= sta_limit) relink_r <= 1'b0;
      end
    end
  end

  always_comb begin
    set_valid = '0;
    set_sta = '0;

    set_valid[0] = qevt_valid_r;
    set_sta[0] = qevt_r.queue[QUEUE_W-1:TID_W];
    set_valid[1] = busy_valid_r;
    set_sta[1] = busy_queue_r[QUEUE_W-1:TID_W];
    set_valid[2] = pend_valid_r;
    set_sta[2] = pend_sta_r;
    set_valid[3] = cfg_pend_valid;
    set_sta[3] = cfg_pend_sta;
    set_valid[4] = dead_done != '0;
    for (int x = 0; x < N_RING; x++) begin
      if (dead_done[x]) set_sta[4] = dead_sta[x];
    end
    set_valid[5] = relink_r || (init_done_r && refresh_count_r == '1);
    set_sta[5]   = relink_r ? relink_sta_r : refresh_sta_r;
  end

  aud_atf_pend #(
      .N_SET(N_SET)
  ) u_pend (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_set_valid(set_valid),
      .i_set_sta  (set_sta),
      .o_valid    (scan_valid),
      .o_sta      (scan_sta),
      .i_pop      (scan_pop)
  );

  // ==========================================================================
  // Job issue
  // ==========================================================================

  aud_fifo #(
      .DEPTH(2),
      .WIDTH($bits(def_upd_t))
  ) u_close_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_close_valid && o_close_ready),
      .i_data (i_close),
      .o_full (close_full),
      .i_pop  (close_pop),
      .o_data (close_head),
      .o_empty(close_empty),
      .o_count(close_count_unused)
  );

  aud_fifo #(
      .DEPTH(2),
      .WIDTH($bits(def_upd_t))
  ) u_corr_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_corr_valid && o_corr_ready),
      .i_data (i_corr),
      .o_full (corr_full),
      .i_pop  (corr_pop),
      .o_data (corr_head),
      .o_empty(corr_empty),
      .o_count(corr_count_unused)
  );

  assign o_close_ready = !close_full;
  assign o_corr_ready  = !corr_full;

  // Every job leaves at most one record in each side queue
  assign room = 32'(tim_count) + 3 <= SIDE_DEPTH && 32'(post_count) + 3 <= SIDE_DEPTH;

  // Pending stations get at least every second issue slot. Front refills and
  // closes go first among the others, because a ring presents nothing
  // without them, and a close places its station in its own job. A close or
  // correction passed over twice goes first, so that refills from three busy
  // lanes cannot hold corrections back, and with them the completion walks.
  always_comb begin
    logic                   open;
    logic                   load_ok;
    logic                   close_ok;
    logic                   corr_ok;
    logic                   scan_ok;
    logic [     RING_W-1:0] close_ring;
    logic [     RING_W-1:0] corr_ring;
    logic [(1<<RING_W)-1:0] held;
    logic [     N_RING-1:0] load_ready;
    logic [      STA_W-1:0] load_pick;
    open       = init_done_r && even_r && room;
    held       = (1 << RING_W)'(take_hold);
    close_ring = ring_of(close_head.radio, close_head.ac);
    corr_ring  = ring_of(corr_head.radio, corr_head.ac);

    load_ok    = 1'b0;
    load_ring  = '0;
    load_ready = '0;
    for (int x = 0; x < N_RING; x++) begin
      load_ready[x] = load_valid[x] && !(job2_r.valid && job2_r.sta == load_sta[x]);
    end
    load_ring = rr_pick(load_ready, load_ptr_r);
    load_ok   = load_ready != '0;
    load_pick = '0;
    for (int x = 0; x < N_RING; x++) begin
      if (load_ring == RING_W'(x)) load_pick = load_sta[x];
    end
    close_ok = !close_empty && !held[close_ring] && !(job2_r.valid && job2_r.sta == close_head.sta);
    corr_ok = !corr_empty && !(job2_r.valid && job2_r.sta == corr_head.sta);
    scan_ok = scan_valid && !(job2_r.valid && job2_r.sta == scan_sta);

    // Class order and its skip guard
    class_ok   = load_ok || close_ok || corr_ok;
    close_wait = close_ok;
    corr_wait  = corr_ok;
    corr_due   = corr_ok && corr_skip_r == SKIP_W'(SKIP_MAX);
    close_due  = close_ok && close_skip_r == SKIP_W'(SKIP_MAX);
    if (corr_due) class_pick = CLASS_CORR;
    else if (close_due) class_pick = CLASS_CLOSE;
    else if (load_ok) class_pick = CLASS_LOAD;
    else if (close_ok) class_pick = CLASS_CLOSE;
    else class_pick = CLASS_CORR;

    job0 = '0;
    load_issue = '0;
    close_pop = 1'b0;
    corr_pop = 1'b0;
    scan_pop = 1'b0;
    if (open) begin
      if (scan_ok && (turn_r || !class_ok)) begin
        job0.valid = 1'b1;
        job0.sta   = scan_sta;
        scan_pop   = 1'b1;
      end else if (class_ok && class_pick == CLASS_LOAD) begin
        job0.valid            = 1'b1;
        job0.sta              = load_pick;
        load_issue[load_ring] = 1'b1;
      end else if (class_ok && class_pick == CLASS_CLOSE) begin
        job0.valid = 1'b1;
        job0.sta   = close_head.sta;
        job0.kind  = JOB_CLOSE;
        job0.ring  = close_ring;
        job0.delta = close_head.delta;
        close_pop  = 1'b1;
      end else if (class_ok) begin
        job0.valid = 1'b1;
        job0.sta   = corr_head.sta;
        job0.kind  = JOB_CORR;
        job0.ring  = corr_ring;
        job0.delta = corr_head.delta;
        corr_pop   = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r       <= 1'b1;
      load_ptr_r   <= '0;
      close_skip_r <= '0;
      corr_skip_r  <= '0;
    end else if (job0.valid) begin
      turn_r <= !scan_pop;
      if (load_issue != '0) load_ptr_r <= load_ring;
      if (close_pop) close_skip_r <= '0;
      else if (!scan_pop && close_wait && !close_due) close_skip_r <= close_skip_r + 1'b1;
      if (corr_pop) corr_skip_r <= '0;
      else if (!scan_pop && corr_wait && !corr_due) corr_skip_r <= corr_skip_r + 1'b1;
    end
  end

  // One failed candidate leaves its ring per even cycle. The grant is
  // registered, and the ring checks again that the removal still applies.
  always_comb begin
    dead_pick = rr_pick(dead_valid, dead_ptr_r);
    for (int x = 0; x < N_RING; x++) begin
      dead_grant[x] = !even_r && dead_valid[x] && dead_pick == RING_W'(x);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dead_ptr_r   <= '0;
      dead_grant_r <= '0;
    end else begin
      dead_grant_r <= dead_grant;
      if (dead_grant != '0) dead_ptr_r <= dead_pick;
    end
  end

  // ==========================================================================
  // Stage 2: station reads
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job1_r <= '0;
      job2_r <= '0;
      job3_r <= '0;
      job4_r <= '0;
      job5_valid_r <= 1'b0;
    end else begin
      job1_r <= job0;
      job2_r <= job1_r;
      job3_r <= job2_r;
      job4_r <= job3_r;
      job5_valid_r <= job4_r.valid;
    end
  end

  always_comb begin
    for (int t = 0; t < N_TID; t++) begin
      age_lead[t] = tu_lead - mirror_rd[t].head.ts;
      age_now[t]  = tu_now - mirror_rd[t].head.ts;
    end
    for (int a = 0; a < N_AC; a++) begin
      credit[a] = WQ_W'(sched_rd.weight) * WQ_W'(i_ac_cfg[a].quantum);
    end
  end

  always_ff @(posedge i_clk) begin
    enable3_r       <= sched_rd.enable;
    radios3_r       <= sched_rd.radios;
    sleep3_r        <= sched_rd.sleep;
    twt_start3_r    <= sched_rd.twt_start;
    twt_duration3_r <= sched_rd.twt_duration;
    mirror3_r       <= mirror_rd;
    busy3_r         <= busy_rd;
    age_lead3_r     <= age_lead;
    age_now3_r      <= age_now;
    credit3_r       <= credit;
  end

  // ==========================================================================
  // Stage 3: servability
  // ==========================================================================

  always_comb begin
    for (int t = 0; t < N_TID; t++) begin
      logic [LIFE_W-1:0] life;
      logic              ages;
      life        = i_ac_cfg[tid_to_ac(TID_W'(t))].lifetime;
      ages        = !mirror3_r[t].head.lossless && life != '0;
      withheld[t] = ages && age_lead3_r[t] > TS_W'(life);
      expired[t]  = ages && age_now3_r[t] > TS_W'(life);
      backlog[t]  = mirror3_r[t].backlog;
      qualify[t]  = backlog[t] && !busy3_r[t] && !withheld[t];
    end

    for (int a = 0; a < N_AC; a++) begin
      logic [TID_W-1:0] first;
      logic [TID_W-1:0] second;
      first             = ac_tid(AC_W'(a), 1'b0);
      second            = ac_tid(AC_W'(a), 1'b1);
      job_ac[a].qualify = {qualify[second], qualify[first]};
      job_ac[a].head    = {mirror3_r[second].head, mirror3_r[first].head};
      job_ac[a].gone    = !backlog[first] && !backlog[second];
      job_ac[a].credit  = AIR_W'(credit3_r[a]) << AIR_FRAC;
      job_ac[a].txop    = AIR_W'(i_ac_cfg[a].txop_limit) << AIR_FRAC;
      job_ac[a].bound   = (AIR_W'(credit3_r[a]) + AIR_W'(i_ac_cfg[a].txop_limit)) << AIR_FRAC;
      for (int r = 0; r < N_RADIO; r++) begin
        ready[r][a] = radios3_r[r] && (qualify[first] || qualify[second]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    lead_gap4_r     <= now_lead_r - twt_start3_r;
    start_gap4_r    <= now_r - twt_start3_r;
    dur_less4_r     <= twt_duration3_r - US_W'(LEAD_US);
    twt_start4_r    <= twt_start3_r;
    twt_duration4_r <= twt_duration3_r;
    awake4_r        <= enable3_r && !sleep3_r;
    job_ac4_r       <= job_ac;
    ready4_r        <= ready;
    tim_new4_r      <= radios3_r & {N_RADIO{enable3_r && sleep3_r && backlog != '0}};
    post4_r         <= expired & backlog & ~busy3_r;
  end

  // ==========================================================================
  // Stage 4: service period
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    logic in_period;
    in_period = twt_duration4_r == '0 || (lead_gap4_r < twt_duration4_r && !start_gap4_r[US_W-1]);
    serv5_r             <= ready4_r & {N_RADIO * N_AC{awake4_r && in_period}};
    job_sta5_r.twt_on   <= twt_duration4_r != '0;
    job_sta5_r.end_lead <= twt_start4_r + dur_less4_r;
  end

  // ==========================================================================
  // Rings
  // ==========================================================================

  // Station-TID taken by each lane
  logic [N_RADIO-1:0][STA_W-1:0] take_sta;
  logic [N_RADIO-1:0][TID_W-1:0] take_tid;

  // Station committed unservable, per radio
  logic [N_RADIO-1:0]            gone_valid_r;
  logic [  STA_W-1:0]            gone_sta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gone_valid_r <= '0;
    end else begin
      for (int r = 0; r < N_RADIO; r++) begin
        gone_valid_r[r] <= i_sta_wr_valid && (!i_sta_wr.cfg.enable || i_sta_wr.cfg.sleep ||
                                              !i_sta_wr.cfg.radios[r]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    gone_sta_r <= i_sta_wr.sta;
  end

  always_comb begin
    for (int r = 0; r < N_RADIO; r++) begin
      take_sta[r] = o_cand[r][i_take_ac[r]][i_take_slot[r]].sta;
      take_tid[r] = o_cand[r][i_take_ac[r]][i_take_slot[r]].tid;
    end
  end

  for (genvar r = 0; r < N_RADIO; r++) begin : g_radio
    for (genvar a = 0; a < N_AC; a++) begin : g_ac
      localparam int X = r * N_AC + a;

      logic [N_RADIO-1:0] peer_valid;

      always_comb begin
        for (int q = 0; q < N_RADIO; q++) begin
          peer_valid[q] = q != r && i_take_valid[q] && i_take_ac[q] == AC_W'(a);
        end
      end

      aud_atf_ring #(
          .RADIO(r),
          .AC   (a)
      ) u_ring (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_init_wr   (init_wr),
          .i_init_addr (init_addr_r),
          .i_even      (even_r),
          .i_now_us    (now_r),
          .i_tu_lead   (tu_lead),
          .i_lifetime  (i_ac_cfg[a].lifetime),
          .i_rd_valid  (job2_r.valid),
          .i_rd_sta    (job2_r.sta),
          .i_job       (job4_r),
          .i_job_sta   (job_sta5_r),
          .i_job_ac    (job_ac4_r[a]),
          .i_serv      (serv5_r[r][a]),
          .o_cand_valid(o_cand_valid[r][a]),
          .o_cand      (o_cand[r][a]),
          .o_live      (o_ring_live[r][a]),
          .i_take_valid(i_take_valid[r] && i_take_ac[r] == AC_W'(a)),
          .i_take_slot (i_take_slot[r]),
          .o_take_hold (take_hold[X]),
          .i_peer_valid(peer_valid),
          .i_peer_sta  (take_sta),
          .i_peer_tid  (take_tid),
          .i_gone_valid(gone_valid_r[r]),
          .i_gone_sta  (gone_sta_r),
          .o_load_valid(load_valid[X]),
          .o_load_sta  (load_sta[X]),
          .i_load_issue(load_issue[X]),
          .o_dead_valid(dead_valid[X]),
          .i_dead_grant(dead_grant_r[X]),
          .o_dead_done (dead_done[X]),
          .o_dead_sta  (dead_sta[X])
      );
    end
  end

  // ==========================================================================
  // Stages 4 and 5: TIM bits and expired heads
  // ==========================================================================

  aud_ram_1r1w #(
      .DEPTH(N_STA),
      .WIDTH(N_RADIO)
  ) u_tim (
      .i_clk    (i_clk),
      .i_rd_en  (job2_r.valid),
      .i_rd_addr(job2_r.sta),
      .o_rd_data(tim_old),
      .i_wr_en  (init_wr || job5_valid_r),
      .i_wr_addr(init_wr ? init_addr_r : job5_sta_r),
      .i_wr_data(init_wr ? '0 : tim_new5_r)
  );

  always_ff @(posedge i_clk) begin
    job5_sta_r    <= job4_r.sta;
    tim_new5_r    <= tim_new4_r;
    tim_change5_r <= tim_new4_r ^ tim_old;
    post5_r       <= post4_r;
  end

  assign tim_in.sta    = job5_sta_r;
  assign tim_in.change = tim_change5_r;
  assign tim_in.value  = tim_new5_r;
  assign tim_push      = job5_valid_r && tim_change5_r != '0;

  assign post_in.sta   = job5_sta_r;
  assign post_in.tids  = post5_r;
  assign post_push     = job5_valid_r && post5_r != '0;

  aud_fifo #(
      .DEPTH(SIDE_DEPTH),
      .WIDTH($bits(tim_rec_t))
  ) u_tim_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (tim_push),
      .i_data (tim_in),
      .o_full (tim_full),
      .i_pop  (tim_pop),
      .o_data (tim_head),
      .o_empty(tim_empty),
      .o_count(tim_count)
  );

  aud_fifo #(
      .DEPTH(SIDE_DEPTH),
      .WIDTH($bits(post_rec_t))
  ) u_post_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (post_push),
      .i_data (post_in),
      .o_full (post_full),
      .i_pop  (post_pop),
      .o_data (post_head),
      .o_empty(post_empty),
      .o_count(post_count)
  );

  // ==========================================================================
  // TIM events, one radio per cycle
  // ==========================================================================

  always_comb begin
    tim_changes = tim_started_r ? tim_left_r : tim_head.change;
    tim_radio   = '0;
    for (int r = N_RADIO - 1; r >= 0; r--) begin
      if (tim_changes[r]) tim_radio = RADIO_W'(r);
    end
    tim_rest = tim_changes & ~(N_RADIO'(1) << tim_radio);
  end

  assign o_tim_valid = !tim_empty;
  assign o_tim.radio = tim_radio;
  assign o_tim.sta   = tim_head.sta;
  assign o_tim.set   = |(tim_head.value & tim_changes & ~tim_rest);
  assign tim_pop     = !tim_empty && tim_rest == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tim_started_r <= 1'b0;
      tim_left_r    <= '0;
    end else if (tim_pop) begin
      tim_started_r <= 1'b0;
    end else if (o_tim_valid) begin
      tim_started_r <= 1'b1;
      tim_left_r    <= tim_rest;
    end
  end

  // ==========================================================================
  // Expired heads, one queue per cycle
  // ==========================================================================

  always_comb begin
    post_tids = post_started_r ? post_left_r : post_head.tids;
    post_tid  = '0;
    for (int t = N_TID - 1; t >= 0; t--) begin
      if (post_tids[t]) post_tid = TID_W'(t);
    end
    post_rest = post_tids & ~(N_TID'(1) << post_tid);
  end

  assign o_post_valid = !post_empty;
  assign o_post_queue = {post_head.sta, post_tid};
  assign post_pop     = !post_empty && post_rest == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      post_started_r <= 1'b0;
      post_left_r    <= '0;
    end else if (post_pop) begin
      post_started_r <= 1'b0;
    end else if (o_post_valid) begin
      post_started_r <= 1'b1;
      post_left_r    <= post_rest;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_side_room :
  assert property (@(posedge i_clk) !i_rst_n || (!(tim_push && tim_full) && !(post_push && post_full)))
  else $error("aud_atf: TIM or post queue overflow");

  a_no_event_in_init :
  assert property (@(posedge i_clk) !i_rst_n || (init_done_r || !(i_qevt_valid || i_busy_valid || i_pend_valid || i_close_valid ||
                       i_corr_valid || i_take_valid != '0)))
  else $error("aud_atf: event during the init sweep");

  a_delete_is_commit :
  assert property (@(posedge i_clk) !i_rst_n || (!i_del_valid || (i_sta_wr_valid && i_sta_wr.sta == i_del_sta && !i_sta_wr.cfg.enable)))
  else $error("aud_atf: delete without its disabling commit");

  a_issue_even :
  assert property (@(posedge i_clk) !i_rst_n || (!job0.valid || even_r))
  else $error("aud_atf: job issued on an odd cycle");

  a_issue_apart :
  assert property (@(posedge i_clk) !i_rst_n || (!(job0.valid && job2_r.valid) || job0.sta != job2_r.sta))
  else $error("aud_atf: two jobs of one station overlap");

  // Proofs take no unknown values
`ifndef FORMAL
  a_inputs_known :
  assert property (@(posedge i_clk) !i_rst_n || (!$isunknown(
      {
        i_sta_wr_valid,
        i_del_valid,
        i_qevt_valid,
        i_busy_valid,
        i_pend_valid,
        i_close_valid,
        i_corr_valid,
        i_take_valid
      }
  )))
  else $error("aud_atf: unknown control input");
`endif
`endif

endmodule
