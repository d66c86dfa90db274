// ============================================================================
// aud_atf_decide.sv  Walker pipeline, deficit arithmetic and decisions
// ============================================================================

module aud_atf_decide
  import aud_pkg::*;
  import aud_atf_pkg::*;
#(
    localparam int RADIOS = 1 << RADIO_W,
    localparam int RINGS  = 1 << RING_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input ac_cfg_t [N_AC-1:0] i_ac_cfg,
    input logic    [US_W-1:0] i_now_us,

    // Issued operation, reading the RAMs in this cycle
    input  walk_op_t               i_issue,
    output walk_op_t [WALK_LAST:1] o_ops,
    input  logic                   i_follow,  // stage 2 visit issued its successor
    output logic     [  STA_W-1:0] o_link2,

    // RAM data
    input def_entry_t [RADIOS-1:0]            i_def,
    input logic       [RADIOS-1:0][STA_W-1:0] i_next,
    input sched_t                             i_sched,
    input logic       [ N_TID-1:0]            i_backlog,
    input logic       [ N_TID-1:0]            i_busy,

    // Events that the RAM reads may have missed
    input logic               i_cfg_wr_valid,
    input logic   [STA_W-1:0] i_cfg_wr_sta,
    input logic               i_del_valid,
    input logic   [STA_W-1:0] i_del_sta,
    input logic               i_bl_valid,
    input queue_t             i_bl_queue,
    input logic               i_bl_nonempty,
    input logic               i_busy_valid,
    input queue_t             i_busy_queue,
    input logic               i_busy_set,

    // Ring state
    input logic [RINGS-1:0][ STAN_W-1:0] i_count,
    input logic [RINGS-1:0][  STA_W-1:0] i_tail,
    input logic [RINGS-1:0][ROUND_W-1:0] i_round,
    input logic [RINGS-1:0][ STAN_W-1:0] i_since,

    // Staged candidates
    input logic [N_RING-1:0][N_SLOT-1:0]            i_slot_valid,
    input logic [N_RING-1:0][N_SLOT-1:0][STA_W-1:0] i_slot_sta,

    // Decision
    output walk_op_e               o_dec_kind,
    output logic     [   AC_W-1:0] o_dec_ac,
    output logic     [  STA_W-1:0] o_dec_sta,
    output logic                   o_dec_followed,
    output logic     [ RING_W-1:0] o_dec_ring,
    output logic                   o_dec_stale,
    output logic                   o_dec_leave,
    output logic                   o_dec_found,
    output logic                   o_dec_stage,
    output logic     [  STA_W-1:0] o_dec_succ,
    output logic     [N_RADIO-1:0] o_dec_joined,
    output logic     [N_RADIO-1:0] o_live_inc,      // member in credit or owed credit
    output logic     [N_RADIO-1:0] o_live_dec,

    // RAM writes
    output logic       [N_RADIO-1:0]              o_def_we,
    output logic       [N_RADIO-1:0][RINGA_W-1:0] o_def_waddr,
    output def_entry_t [N_RADIO-1:0]              o_def_wdata,
    output logic       [N_RADIO-1:0]              o_next_we,
    output logic       [N_RADIO-1:0][RINGA_W-1:0] o_next_waddr,
    output logic       [N_RADIO-1:0][  STA_W-1:0] o_next_wdata,

    // Candidate and deficit outputs
    output logic                 o_push_valid,
    output logic    [RING_W-1:0] o_push_ring,
    output staged_t              o_push,
    output logic                 o_upd_valid,
    output logic    [RING_W-1:0] o_upd_ring,
    output logic    [ STA_W-1:0] o_upd_sta,
    output logic    [ DEF_W-1:0] o_upd_deficit
);

  localparam int LAST = WALK_LAST;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  walk_op_t    [     LAST:1]              op_r;
  logic        [     LAST:1][  N_TID-1:0] bl_fix_r;
  logic        [     LAST:1][  N_TID-1:0] bl_val_r;
  logic        [     LAST:1][  N_TID-1:0] busy_fix_r;
  logic        [     LAST:1][  N_TID-1:0] busy_val_r;
  logic        [     LAST:1]              stale_r;
  logic        [     LAST:1]              link_fix_r;
  logic        [     LAST:1][  STA_W-1:0] link_val_r;
  logic        [     LAST:1][N_RADIO-1:0] def_fix_r;
  def_entry_t  [     LAST:1][N_RADIO-1:0] def_val_r;
  def_entry_t  [N_RADIO-1:0]              join_def;

  logic        [  STA_W-1:0]              bl_sta;
  logic        [  TID_W-1:0]              bl_tid;
  logic        [  STA_W-1:0]              busy_sta;
  logic        [  TID_W-1:0]              busy_tid;

  // Stage 3
  def_entry_t  [ RADIOS-1:0]              def3_r;
  logic        [  STA_W-1:0]              next3_r;
  logic                                   enable3_r;
  logic        [N_RADIO-1:0]              radios3_r;
  logic                                   sleep3_r;
  logic        [   US_W-1:0]              duration3_r;
  logic        [  N_TID-1:0]              bl3_r;
  logic        [  N_TID-1:0]              busy3_r;
  logic        [   WQ_W-1:0]              wq3_r;
  logic        [  DEF_W-1:0]              base3_r;
  logic        [   US_W-1:0]              twt_diff3_r;
  logic        [   US_W-1:0]              twt_end3_r;

  // Stage 4
  def_entry_t  [ RADIOS-1:0]              def4_r;
  logic        [  STA_W-1:0]              next4_r;
  logic                                   enable4_r;
  logic        [N_RADIO-1:0]              radios4_r;
  logic                                   sleep4_r;
  logic                                   twt_on4_r;
  logic        [  N_TID-1:0]              bl4_r;
  logic        [  N_TID-1:0]              busy4_r;
  logic signed [  SUM_W-1:0]              sum4_r;
  logic        [BOUND_W-1:0]              bound4_r;
  logic                                   inside4_r;
  logic        [   US_W-1:0]              twt_end4_r;

  // Stage 5
  def_entry_t  [ RADIOS-1:0]              def5_r;
  logic        [  STA_W-1:0]              next5_r;
  logic                                   enable5_r;
  logic        [ RADIOS-1:0]              radios5_r;
  logic                                   sleep5_r;
  logic                                   twt_on5_r;
  logic        [  N_TID-1:0]              bl5_r;
  logic        [  N_TID-1:0]              busy5_r;
  logic        [  DEF_W-1:0]              sum_clamped5_r;
  logic        [  DEF_W-1:0]              def_clamped5_r;
  logic                                   sum_positive5_r;
  logic                                   def_positive5_r;
  logic        [BOUND_W-1:0]              bound5_r;
  logic                                   inside5_r;
  logic        [   US_W-1:0]              twt_end5_r;

  // Decision
  walk_op_e                               w_kind;
  logic        [RADIO_W-1:0]              w_radio;
  logic        [   AC_W-1:0]              w_ac;
  logic        [  STA_W-1:0]              w_sta;
  logic        [ RING_W-1:0]              w_ring;
  logic        [  N_TID-1:0]              w_bl;
  logic        [  N_TID-1:0]              w_busy;
  logic        [  TID_W-1:0]              w_tid0;
  logic        [  TID_W-1:0]              w_tid1;
  logic        [        1:0]              w_backlog;
  logic        [        1:0]              w_free;
  logic                                   w_stale;
  logic                                   w_leave;
  logic                                   w_stageable;
  logic                                   w_credit;
  logic                                   w_found;
  logic        [  RINGS-1:0]              ring_full;
  logic                                   w_waiting;
  logic                                   w_held_self;
  logic                                   w_held_other;
  logic                                   w_stage;
  logic                                   w_second;
  logic        [  STA_W-1:0]              w_link;
  logic        [  DEF_W-1:0]              w_deficit;
  logic                                   w_toggle;
  logic        [N_RADIO-1:0]              w_def_we;
  logic        [N_RADIO-1:0][RINGA_W-1:0] w_def_waddr;
  def_entry_t  [N_RADIO-1:0]              w_def_wdata;
  logic        [N_RADIO-1:0]              w_next_we;
  logic        [N_RADIO-1:0][RINGA_W-1:0] w_next_waddr;
  logic        [N_RADIO-1:0][  STA_W-1:0] w_next_wdata;
  logic        [ROUND_W-1:0]              w_stamp;

  assign {bl_sta, bl_tid}     = i_bl_queue;
  assign {busy_sta, busy_tid} = i_busy_queue;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [DEF_W-1:0] clamp(input logic signed [SUM_W-1:0] value,
                                             input logic [BOUND_W-1:0] bound);
    logic signed [SUM_W-1:0] high;
    logic signed [SUM_W-1:0] low;
    high = SUM_W'(bound);
    low  = -high;
    if (value > high) return high[DEF_W-1:0];
    if (value < low) return low[DEF_W-1:0];
    return value[DEF_W-1:0];
  endfunction

  function automatic logic [N_TID-1:0] merge(
      input logic [N_TID-1:0] base, input logic [N_TID-1:0] fix, input logic [N_TID-1:0] value);
    return (base & ~fix) | (value & fix);
  endfunction

  // ==========================================================================
  // Operation pipeline and event snooping
  // ==========================================================================

  // Events, commits and link writes after the RAM read are recorded with the
  // operation up to stage 4. The decision reads only these registers, so an
  // event in the decision cycle itself is left to the candidate stage.
  always_ff @(posedge i_clk) begin
    walk_op_t                 op;
    logic       [  N_TID-1:0] bl_fix;
    logic       [  N_TID-1:0] bl_val;
    logic       [  N_TID-1:0] busy_fix;
    logic       [  N_TID-1:0] busy_val;
    logic                     stale;
    logic                     link_fix;
    logic       [  STA_W-1:0] link_val;
    logic       [N_RADIO-1:0] def_fix;
    def_entry_t [N_RADIO-1:0] def_val;
    for (int k = 1; k <= LAST; k++) begin
      if (k == 1) begin
        op       = i_issue;
        bl_fix   = '0;
        bl_val   = '0;
        busy_fix = '0;
        busy_val = '0;
        stale    = 1'b0;
        link_fix = 1'b0;
        link_val = '0;
        def_fix  = '0;
        def_val  = '0;
      end else begin
        op       = op_r[k-1];
        bl_fix   = bl_fix_r[k-1];
        bl_val   = bl_val_r[k-1];
        busy_fix = busy_fix_r[k-1];
        busy_val = busy_val_r[k-1];
        stale    = stale_r[k-1];
        link_fix = link_fix_r[k-1];
        link_val = link_val_r[k-1];
        def_fix  = def_fix_r[k-1];
        def_val  = def_val_r[k-1];
      end
      if (k == 3) op.followed = i_follow;
      if (i_bl_valid && bl_sta == op.sta) begin
        bl_fix[bl_tid] = 1'b1;
        bl_val[bl_tid] = i_bl_nonempty;
      end
      if (i_busy_valid && busy_sta == op.sta) begin
        busy_fix[busy_tid] = 1'b1;
        busy_val[busy_tid] = i_busy_set;
      end
      if (i_cfg_wr_valid && i_cfg_wr_sta == op.sta) stale = 1'b1;
      if (i_del_valid && i_del_sta == op.sta) stale = 1'b1;
      for (int r = 0; r < N_RADIO; r++) begin
        if (RADIO_W'(r) == op.radio && o_next_we[r] && o_next_waddr[r] == {op.ac, op.sta}) begin
          link_fix = 1'b1;
          link_val = o_next_wdata[r];
        end
        if (op.kind == OP_JOIN && o_def_we[r] && o_def_waddr[r] == {op.ac, op.sta}) begin
          def_fix[r] = 1'b1;
          def_val[r] = o_def_wdata[r];
        end
      end
      op_r[k] <= op;
      if (!i_rst_n) op_r[k].kind <= OP_NONE;
      bl_fix_r[k]   <= bl_fix;
      bl_val_r[k]   <= bl_val;
      busy_fix_r[k] <= busy_fix;
      busy_val_r[k] <= busy_val;
      stale_r[k]    <= stale;
      link_fix_r[k] <= link_fix;
      link_val_r[k] <= link_val;
      def_fix_r[k]  <= def_fix;
      def_val_r[k]  <= def_val;
    end
  end

  function automatic logic [STA_W:0] pending_link(
      input logic [N_RADIO-1:0] we, input logic [N_RADIO-1:0][RINGA_W-1:0] waddr,
      input logic [N_RADIO-1:0][STA_W-1:0] wdata, input logic [RADIO_W-1:0] radio,
      input logic [AC_W-1:0] ac, input logic [STA_W-1:0] sta);
    logic [STA_W:0] hit;
    hit = '0;
    for (int r = 0; r < N_RADIO; r++) begin
      if (RADIO_W'(r) == radio && we[r] && waddr[r] == {ac, sta}) hit = {1'b1, wdata[r]};
    end
    return hit;
  endfunction

  always_comb begin
    logic [STA_W:0] pending;
    pending =
        pending_link(o_next_we, o_next_waddr, o_next_wdata, op_r[2].radio, op_r[2].ac, op_r[2].sta);
    if (pending[STA_W]) o_link2 = pending[STA_W-1:0];
    else if (link_fix_r[2]) o_link2 = link_val_r[2];
    else o_link2 = i_next[op_r[2].radio];
  end

  assign o_ops = op_r;

  // ==========================================================================
  // Stage 2: RAM data
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    def3_r      <= i_def;
    base3_r     <= i_def[op_r[2].radio].deficit;
    next3_r     <= o_link2;
    enable3_r   <= i_sched.enable;
    radios3_r   <= i_sched.radios;
    sleep3_r    <= i_sched.sleep;
    duration3_r <= i_sched.twt_duration;
    bl3_r       <= i_backlog;
    busy3_r     <= i_busy;
    wq3_r       <= i_sched.weight * i_ac_cfg[op_r[2].ac].quantum;
    twt_diff3_r <= i_now_us - i_sched.twt_start;
    twt_end3_r  <= i_sched.twt_start + i_sched.twt_duration;
  end

  // ==========================================================================
  // Stage 3: deficit sum, bound, service period
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    logic signed [SUM_W-1:0] addend;
    logic signed [SUM_W-1:0] base;
    if (op_r[3].kind == OP_ADJ) begin
      addend = SUM_W'($signed(op_r[3].delta));
    end else begin
      addend = SUM_W'({wq3_r, AIR_FRAC'(0)});
    end
    base = SUM_W'($signed(base3_r));
    def4_r <= def3_r;
    next4_r <= next3_r;
    enable4_r <= enable3_r;
    radios4_r <= radios3_r;
    sleep4_r <= sleep3_r;
    twt_on4_r <= duration3_r != '0;
    bl4_r <= bl3_r;
    busy4_r <= busy3_r;
    sum4_r <= base + addend;
    bound4_r   <= BOUND_W'({wq3_r, AIR_FRAC'(0)}) +
        BOUND_W'({i_ac_cfg[op_r[3].ac].txop_limit, AIR_FRAC'(0)});
    inside4_r <= duration3_r == '0 || twt_diff3_r < duration3_r;
    twt_end4_r <= twt_end3_r;
  end

  // ==========================================================================
  // Stage 4: saturation
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    logic signed [SUM_W-1:0] current;
    current = SUM_W'($signed(def4_r[op_r[4].radio].deficit));
    def5_r          <= def4_r;
    next5_r         <= next4_r;
    enable5_r       <= enable4_r;
    radios5_r       <= RADIOS'(radios4_r);
    sleep5_r        <= sleep4_r;
    twt_on5_r       <= twt_on4_r;
    bl5_r           <= bl4_r;
    busy5_r         <= busy4_r;
    sum_clamped5_r  <= clamp(sum4_r, bound4_r);
    def_clamped5_r  <= clamp(current, bound4_r);
    sum_positive5_r <= sum4_r > 0;
    def_positive5_r <= current > 0;
    bound5_r        <= bound4_r;
    inside5_r       <= inside4_r;
    twt_end5_r      <= twt_end4_r;
  end

  // ==========================================================================
  // Stage 5: decision
  // ==========================================================================

  always_comb begin
    logic [STA_W:0] pending;
    w_kind = op_r[LAST].kind;
    w_radio = op_r[LAST].radio;
    w_ac = op_r[LAST].ac;
    w_sta = op_r[LAST].sta;
    w_ring = ring_of(w_radio, w_ac);
    w_toggle = def5_r[w_radio].toggle;
    w_stamp = def5_r[w_radio].stamp;
    w_bl = merge(bl5_r, bl_fix_r[LAST], bl_val_r[LAST]);
    w_busy = merge(busy5_r, busy_fix_r[LAST], busy_val_r[LAST]);
    w_stale = stale_r[LAST];
    pending = pending_link(o_next_we, o_next_waddr, o_next_wdata, w_radio, w_ac, w_sta);
    w_link = pending[STA_W] ? pending[STA_W-1:0] : (link_fix_r[LAST] ? link_val_r[LAST] : next5_r);

    w_tid0 = ac_tid(w_ac, 1'b0);
    w_tid1 = ac_tid(w_ac, 1'b1);
    w_backlog = {w_bl[w_tid1], w_bl[w_tid0]};
    w_free = w_backlog & ~{w_busy[w_tid1], w_busy[w_tid0]};

    // A visit that read an entry changed since is kept on the ring untouched
    w_leave = !w_stale && (!enable5_r || !radios5_r[w_radio] || w_backlog == '0);
    w_stageable = !w_stale && !w_leave && !sleep5_r && inside5_r && w_free != '0;
    w_credit = w_stageable && i_round[w_ring] != w_stamp;
    w_found = w_stageable && (w_credit ? sum_positive5_r : def_positive5_r);
    w_deficit = w_credit ? sum_clamped5_r : def_clamped5_r;

    // A station kept from staging only by its batches in flight holds the
    // round open while it has credit or is owed the credit of the round, so
    // that a round never passes it by during a batch.
    w_waiting = !w_stale && !w_leave && !sleep5_r && inside5_r &&
        (def_positive5_r || i_round[w_ring] != w_stamp);

    ring_full = '0;
    for (int g = 0; g < N_RING; g++) ring_full[g] = i_slot_valid[g] == '1;

    w_held_self  = 1'b0;
    w_held_other = 1'b0;
    for (int r = 0; r < N_RADIO; r++) begin
      for (int k = 0; k < N_SLOT; k++) begin
        logic [RING_W-1:0] ring;
        ring = ring_of(RADIO_W'(r), w_ac);
        if (i_slot_valid[ring][k] && i_slot_sta[ring][k] == w_sta) begin
          if (RADIO_W'(r) == w_radio) w_held_self = 1'b1;
          else w_held_other = 1'b1;
        end
      end
    end

    // Another radio's candidate is taken only after a lap found nothing else.
    // A found station that meets a full ring is left for the next lap.
    w_stage = w_kind == OP_VISIT && w_found && !w_held_self &&
        !ring_full[w_ring] && !(w_held_other && i_since[w_ring] < i_count[w_ring]);

    // Alternate the TIDs of the AC when both can be served
    w_second = (w_free == 2'b11) ? !w_toggle : w_free[1];
  end

  // A join does not wait for the visits and adjustments of its entries ahead
  // of it, so it takes their writes from the snooped copies and from the
  // write that lands in its own cycle.
  always_comb begin
    for (int r = 0; r < N_RADIO; r++) begin
      join_def[r] = def_fix_r[LAST][r] ? def_val_r[LAST][r] : def5_r[r];
      if (o_def_we[r] && o_def_waddr[r] == {w_ac, w_sta}) join_def[r] = o_def_wdata[r];
    end
  end

  // ==========================================================================
  // RAM writes
  // ==========================================================================

  // A station that is owed the credit of the round but cannot take it, or
  // that joins, keeps a stamp one behind the round, so that the 4-bit stamp
  // never wraps onto the round while the station waits.
  //
  // The writes are registered, so they land one cycle after the decision.
  // Issue counts the decision stage as in flight, and the link reads of
  // stages 2 and 5 take the registered link write into account.

  always_comb begin
    w_def_we     = '0;
    w_def_waddr  = '0;
    w_def_wdata  = '0;
    w_next_we    = '0;
    w_next_waddr = '0;
    w_next_wdata = '0;
    o_dec_joined = '0;
    o_live_inc   = '0;
    o_live_dec   = '0;

    for (int r = 0; r < N_RADIO; r++) begin
      logic [RING_W-1:0] ring;
      logic              live_old;
      logic              live_new;
      ring            = ring_of(RADIO_W'(r), w_ac);
      live_old        = 1'b0;
      live_new        = 1'b0;
      w_def_waddr[r]  = {w_ac, w_sta};
      w_def_wdata[r]  = def5_r[r];
      w_next_waddr[r] = {w_ac, i_tail[ring]};
      w_next_wdata[r] = w_sta;

      case (w_kind)
        OP_VISIT: begin
          if (RADIO_W'(r) == w_radio) begin
            w_def_we[r] = !w_stale;
            w_def_wdata[r].member = !w_leave;
            w_def_wdata[r].toggle = w_stage ? w_second : w_toggle;
            w_def_wdata[r].stamp   = w_credit ? i_round[ring] : (i_round[ring] != w_stamp ?
                i_round[ring] - 1'b1 : w_stamp);
            w_def_wdata[r].deficit = w_leave ? '0 : w_deficit;
            w_next_we[r] = !w_leave && w_sta != i_tail[ring];
            live_old = def_positive5_r || i_round[ring] != w_stamp;
            live_new = !w_leave && (w_credit ? sum_positive5_r : live_old);
            o_live_inc[r] = !w_stale && live_new && !live_old;
            o_live_dec[r] = !w_stale && live_old && !live_new;
          end
        end
        OP_JOIN: begin
          if (op_r[LAST].radios[r] && !join_def[r].member) begin
            o_dec_joined[r] = 1'b1;
            w_def_we[r] = 1'b1;
            w_def_wdata[r] = join_def[r];
            w_def_wdata[r].member = 1'b1;
            w_def_wdata[r].stamp = (join_def[r].stamp == i_round[ring]) ? join_def[r].stamp :
                i_round[ring] - 1'b1;
            w_next_we[r] = i_count[ring] != '0;
            o_live_inc[r] = ($signed(join_def[r].deficit) > 0) ||
                i_round[ring] != join_def[r].stamp;
          end
        end
        OP_ADJ: begin
          if (RADIO_W'(r) == w_radio) begin
            w_def_we[r]            = 1'b1;
            w_def_wdata[r].deficit = sum_clamped5_r;
            live_old               = def_positive5_r || i_round[ring] != w_stamp;
            live_new               = sum_positive5_r || i_round[ring] != w_stamp;
            o_live_inc[r]          = def5_r[r].member && live_new && !live_old;
            o_live_dec[r]          = def5_r[r].member && live_old && !live_new;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_def_we  <= '0;
      o_next_we <= '0;
    end else begin
      o_def_we  <= w_def_we;
      o_next_we <= w_next_we;
    end
    o_def_waddr  <= w_def_waddr;
    o_def_wdata  <= w_def_wdata;
    o_next_waddr <= w_next_waddr;
    o_next_wdata <= w_next_wdata;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  always_comb begin
    o_dec_kind          = w_kind;
    o_dec_ac            = w_ac;
    o_dec_sta           = w_sta;
    o_dec_followed      = op_r[LAST].followed;
    o_dec_ring          = w_ring;
    o_dec_stale         = w_stale;
    o_dec_leave         = w_leave;
    o_dec_found         = w_found || w_waiting;
    o_dec_stage         = w_stage;
    // A visit of the station that is still the tail finds it alone on its ring
    o_dec_succ          = (w_sta == i_tail[w_ring]) ? w_sta : w_link;

    o_push_valid        = w_stage;
    o_push_ring         = w_ring;
    o_push              = '0;
    o_push.cand.sta     = w_sta;
    o_push.cand.tid     = w_second ? w_tid1 : w_tid0;
    o_push.cand.deficit = w_deficit;
    o_push.twt_on       = twt_on5_r;
    o_push.twt_end      = twt_end5_r;

    o_upd_valid         = w_kind == OP_ADJ;
    o_upd_ring          = w_ring;
    o_upd_sta           = w_sta;
    o_upd_deficit       = sum_clamped5_r;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_def_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (w_kind == OP_VISIT || w_kind == OP_ADJ) && w_def_we[w_radio] |->
      $signed(
      SUM_W'($signed(w_def_wdata[w_radio].deficit))
  ) <= $signed(
      SUM_W'(bound5_r)
  ) && $signed(
      SUM_W'($signed(w_def_wdata[w_radio].deficit))
  ) >= -$signed(
      SUM_W'(bound5_r)
  ))
  else
    $error(
        "aud_atf_decide: deficit %0d outside +-%0d", $signed(w_def_wdata[w_radio].deficit), bound5_r
    );

  a_pipe_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_issue.kind, op_r[1].kind, op_r[2].kind, op_r[3].kind, op_r[4].kind, op_r[5].kind}
  ))
  else $error("aud_atf_decide: unknown operation in the pipeline");

  a_def_fix_join :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_kind == OP_VISIT || w_kind == OP_ADJ |-> def_fix_r[LAST] == '0)
  else $error("aud_atf_decide: entry written under an operation that is not a join");

  a_follow_visit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_follow |-> op_r[2].kind == OP_VISIT)
  else $error("aud_atf_decide: successor issued from an operation that is not a visit");
`endif

endmodule
