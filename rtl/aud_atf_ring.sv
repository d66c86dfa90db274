// ============================================================================
// aud_atf_ring.sv  One ring: lists, front candidates and updates
// ============================================================================

module aud_atf_ring
  import aud_pkg::*;
  import aud_atf_pkg::*;
#(
    parameter int RADIO = 0,
    parameter int AC    = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_init_wr,
    input logic [STA_W-1:0] i_init_addr,
    input logic             i_even,       // cycle for takes, removals and swaps

    // Lead-time check of the presented candidates
    input logic [  US_W-1:0] i_now_us,
    input logic [  TS_W-1:0] i_tu_lead,
    input logic [LIFE_W-1:0] i_lifetime,

    // Ring-update pipeline: read two cycles after issue, job two cycles
    // later, servability and period one cycle after that
    input logic                 i_rd_valid,
    input logic     [STA_W-1:0] i_rd_sta,
    input job_t                 i_job,
    input job_sta_t             i_job_sta,
    input job_ac_t              i_job_ac,
    input logic                 i_serv,

    // Lane
    output logic  [N_CAND-1:0] o_cand_valid,
    output cand_t [N_CAND-1:0] o_cand,
    output logic               o_live,
    input  logic               i_take_valid,
    input  logic               i_take_slot,
    output logic               o_take_hold,

    // Takes on the rings of this AC on the other radios
    input logic [N_RADIO-1:0]            i_peer_valid,
    input logic [N_RADIO-1:0][STA_W-1:0] i_peer_sta,
    input logic [N_RADIO-1:0][TID_W-1:0] i_peer_tid,

    // Station committed asleep, disabled or off this radio
    input logic             i_gone_valid,
    input logic [STA_W-1:0] i_gone_sta,

    // Front refill and failed candidates
    output logic             o_load_valid,
    output logic [STA_W-1:0] o_load_sta,
    input  logic             i_load_issue,
    output logic             o_dead_valid,
    input  logic             i_dead_grant,
    output logic             o_dead_done,
    output logic [STA_W-1:0] o_dead_sta
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Lists
  logic                                cur_r;
  logic      [        1:0][ STA_W-1:0] head_r;
  logic      [        1:0][ STA_W-1:0] tail_r;
  logic      [        1:0][STAN_W-1:0] count_r;
  logic      [ROUND_W-1:0]             round_r;
  logic      [ROUND_W-1:0]             round1_r;
  logic      [ROUND_W-1:0]             round2_r;
  logic      [ROUND_W-1:0]             older_r;

  // Front of the current list
  logic      [  STA_W-1:0]             second_r;
  logic      [  STA_W-1:0]             third_r;
  logic      [KNOWN_W-1:0]             known_r;
  front_t    [        1:0]             front_r;
  logic      [        1:0]             loaded_r;
  front_t                              next_front_r;   // head of the next list
  logic                                next_loaded_r;
  logic      [  STA_W-1:0]             next_second_r;  // its successor
  logic                                next_named_r;
  logic      [        1:0]             dead_r;
  logic                                take_r;
  logic      [  STA_W-1:0]             take_sta_r;
  logic      [  TID_W-1:0]             take_tid_r;
  entry_t                              take_entry_r;
  logic                                unlink_r;       // stage 5 of the last cycle
  logic      [  STA_W-1:0]             unlink_sta_r;
  logic                                load_busy_r;
  logic                                load_req;
  logic                                load_req_r;
  logic      [  STA_W-1:0]             load_for;
  logic      [  STA_W-1:0]             load_for_r;
  logic      [  STA_W-1:0]             load_sta_r;

  // Next values
  logic                                cur_nxt;
  logic      [        1:0][ STA_W-1:0] head_nxt;
  logic      [        1:0][ STA_W-1:0] tail_nxt;
  logic      [        1:0][STAN_W-1:0] count_nxt;
  logic                                swap;
  logic      [  STA_W-1:0]             second_nxt;
  logic      [  STA_W-1:0]             third_nxt;
  logic      [KNOWN_W-1:0]             known_nxt;
  front_t    [        1:0]             front_nxt;
  logic      [        1:0]             loaded_nxt;
  front_t                              next_front_nxt;
  logic                                next_loaded_nxt;
  logic      [  STA_W-1:0]             next_second_nxt;
  logic                                next_named_nxt;
  logic      [        1:0]             dead_nxt;
  logic                                take_nxt;
  logic      [  STA_W-1:0]             take_sta_nxt;
  logic      [  TID_W-1:0]             take_tid_nxt;
  entry_t                              take_entry_nxt;

  // RAM ports
  entry_t                              entry_rd;
  logic      [  STA_W-1:0]             next_rd;
  logic      [  STA_W-1:0]             prev_rd;
  logic                                entry_we;
  logic      [  STA_W-1:0]             entry_waddr;
  entry_t                              entry_wdata;
  logic                                next_we;
  logic      [  STA_W-1:0]             next_waddr;
  logic      [  STA_W-1:0]             next_wdata;
  logic                                prev_we;
  logic      [  STA_W-1:0]             prev_waddr;
  logic      [  STA_W-1:0]             prev_wdata;

  // Read-after-write patches, stages 3 and 4
  logic      [  STA_W-1:0]             sta3_r;
  logic                                entry_hit3_r;
  entry_t                              entry_fwd3_r;
  logic                                next_hit3_r;
  logic      [  STA_W-1:0]             next_fwd3_r;
  logic                                prev_hit3_r;
  logic      [  STA_W-1:0]             prev_fwd3_r;
  logic                                entry_hit4_r;
  entry_t                              entry_fwd4_r;
  logic                                next_hit4_r;
  logic      [  STA_W-1:0]             next_fwd4_r;
  logic                                prev_hit4_r;
  logic      [  STA_W-1:0]             prev_fwd4_r;
  entry_t                              view_entry;
  logic      [  STA_W-1:0]             view_next;
  logic      [  STA_W-1:0]             view_prev;

  // Stage 4 arithmetic and stage 5 decision
  logic                                valid5_r;
  logic      [  STA_W-1:0]             sta5_r;
  job_kind_e                           kind5_r;
  logic                                special5_r;
  logic                                gone5_r;
  entry_t                              entry5_r;
  logic      [  STA_W-1:0]             next5_r;
  logic      [  STA_W-1:0]             prev5_r;
  sums_t                               sums5_r;
  sums_t                               sums_stored;
  sums_t                               sums_remove;
  entry_t                              stored_entry;
  logic                                remove_hit;
  logic      [  SUM_W-1:0]             bound5_r;
  logic      [  DEF_W-1:0]             floor_once5_r;
  logic      [  DEF_W-1:0]             floor_twice5_r;
  logic                                close_here;
  logic      [  DEF_W-1:0]             close_delta;
  logic                                closing;
  entry_t                              placed_entry;
  logic      [  DEF_W-1:0]             once;
  logic      [  DEF_W-1:0]             twice;
  logic      [ROUND_W-1:0]             round_seen5_r;
  logic      [  TID_W-1:0]             tid5_r;
  head_t                               head5_r;
  front_t                              front_new;

  logic                                take_pending;
  logic                                late_take;
  logic                                taken;
  logic                                link;
  logic                                unlink;
  logic                                stay;
  logic                                bank;
  entry_t                              new_entry;
  logic      [  DEF_W-1:0]             clamped;

  logic                                remove_take;
  logic                                remove_dead;
  logic                                remove_valid;
  logic                                remove_pos;
  logic      [  STA_W-1:0]             remove_sta;
  logic      [        1:0]             fail;
  logic                                next_fail;
  logic                                early_swap;
  logic                                close_swap;
  entry_t                              remove_entry;
  logic                                remove_link;
  logic      [ STAN_W-1:0]             held_r;  // taken stations

  function automatic logic [STA_W-1:0] front_sta(
      input logic [1:0] pos, input logic [STA_W-1:0] head, input logic [STA_W-1:0] sta1,
      input logic [STA_W-1:0] sta2);
    case (pos)
      2'd0:    return head;
      2'd1:    return sta1;
      default: return sta2;
    endcase
  endfunction

  // Lead-time test of a front record: its TWT period counts as ended, or its
  // head frame will have expired
  function automatic logic lead_fail(input head_t head, input logic twt_on,
                                     input logic [US_W-1:0] end_lead,
                                     input logic [US_W-1:0] now_us,
                                     input logic [TS_W-1:0] tu_lead,
                                     input logic [LIFE_W-1:0] lifetime);
    logic [US_W-1:0] past_end;
    logic [TS_W-1:0] age;
    past_end = now_us - end_lead;
    age      = tu_lead - head.ts;
    return (twt_on && !past_end[US_W-1]) ||
        (!head.lossless && lifetime != '0 && age > TS_W'(lifetime));
  endfunction

  // Removal at a front position needs the station after it
  function automatic logic removable(input logic pos, input logic [STAN_W-1:0] count,
                                     input logic [KNOWN_W-1:0] known);
    if (!pos) return count != '0 && (count == STAN_W'(1) || known >= KNOWN_W'(2));
    return count >= STAN_W'(2) && known >= KNOWN_W'(2) && (count == STAN_W'(2) || known == KNOWN_W'(3));
  endfunction

  // ==========================================================================
  // RAMs
  // ==========================================================================

  aud_ram_1r1w #(
      .DEPTH(N_STA),
      .WIDTH(ENTRY_BITS)
  ) u_entry (
      .i_clk    (i_clk),
      .i_rd_en  (i_rd_valid),
      .i_rd_addr(i_rd_sta),
      .o_rd_data(entry_rd),
      .i_wr_en  (entry_we),
      .i_wr_addr(entry_waddr),
      .i_wr_data(entry_wdata)
  );

  aud_ram_1r1w #(
      .DEPTH(N_STA),
      .WIDTH(STA_W)
  ) u_next (
      .i_clk    (i_clk),
      .i_rd_en  (i_rd_valid),
      .i_rd_addr(i_rd_sta),
      .o_rd_data(next_rd),
      .i_wr_en  (next_we),
      .i_wr_addr(next_waddr),
      .i_wr_data(next_wdata)
  );

  aud_ram_1r1w #(
      .DEPTH(N_STA),
      .WIDTH(STA_W)
  ) u_prev (
      .i_clk    (i_clk),
      .i_rd_en  (i_rd_valid),
      .i_rd_addr(i_rd_sta),
      .o_rd_data(prev_rd),
      .i_wr_en  (prev_we),
      .i_wr_addr(prev_waddr),
      .i_wr_data(prev_wdata)
  );

  // ==========================================================================
  // Read-after-write patches
  // ==========================================================================

  // The read misses every write from its own cycle until the data is used,
  // so each word follows the write port for three cycles.
  always_ff @(posedge i_clk) begin
    sta3_r       <= i_rd_sta;
    entry_hit3_r <= entry_we && entry_waddr == i_rd_sta;
    entry_fwd3_r <= entry_wdata;
    next_hit3_r  <= next_we && next_waddr == i_rd_sta;
    next_fwd3_r  <= next_wdata;
    prev_hit3_r  <= prev_we && prev_waddr == i_rd_sta;
    prev_fwd3_r  <= prev_wdata;

    entry_hit4_r <= entry_hit3_r;
    entry_fwd4_r <= entry_fwd3_r;
    if (entry_we && entry_waddr == sta3_r) begin
      entry_hit4_r <= 1'b1;
      entry_fwd4_r <= entry_wdata;
    end
    next_hit4_r <= next_hit3_r;
    next_fwd4_r <= next_fwd3_r;
    if (next_we && next_waddr == sta3_r) begin
      next_hit4_r <= 1'b1;
      next_fwd4_r <= next_wdata;
    end
    prev_hit4_r <= prev_hit3_r;
    prev_fwd4_r <= prev_fwd3_r;
    if (prev_we && prev_waddr == sta3_r) begin
      prev_hit4_r <= 1'b1;
      prev_fwd4_r <= prev_wdata;
    end
  end

  // A removal in stage 4 is the only write the registered patches miss. Its
  // entry comes from the front flops, so the sums are formed for both words
  // and the choice is made after the adders.
  assign remove_hit = (remove_valid && remove_sta == i_job.sta) ||
      (late_take && take_sta_r == i_job.sta);

  always_comb begin
    stored_entry = entry_hit4_r ? entry_fwd4_r : entry_rd;
    view_entry   = remove_hit ? remove_entry : stored_entry;
    view_next    = next_hit4_r ? next_fwd4_r : next_rd;
    view_prev    = prev_hit4_r ? prev_fwd4_r : prev_rd;
    if (remove_link && head_r[cur_r] == i_job.sta) view_next = third_r;
    if (remove_link && third_r == i_job.sta) view_prev = head_r[cur_r];
  end

  // ==========================================================================
  // Stage 4: sums and comparisons
  // ==========================================================================

  function automatic sums_t entry_sums(
      input logic [DEF_W-1:0] stored, input logic [ROUND_W-1:0] round,
      input logic [AIR_W-1:0] credit, input logic [AIR_W-1:0] txop, input logic [AIR_W-1:0] bound,
      input logic [DEF_W-1:0] delta, input logic [DEF_W-1:0] shift,
      input logic [2:0][ROUND_W-1:0] rounds);
    logic signed [SUM_W-1:0] deficit;
    logic signed [SUM_W-1:0] base;
    sums_t                   sums;
    deficit            = SUM_W'($signed(stored));
    base               = deficit + SUM_W'($signed(shift));
    sums.once          = DEF_W'(base + SUM_W'(credit));
    sums.twice         = DEF_W'(base + SUM_W'({credit, 1'b0}));
    sums.sum           = deficit + SUM_W'($signed(delta));
    sums.above_txop    = base > $signed(SUM_W'(txop));
    sums.positive      = base > 0;
    sums.once_positive = base + $signed(SUM_W'(credit)) > 0;
    sums.floor         = base < -$signed(SUM_W'(bound));
    sums.round_eq      = {round == rounds[2], round == rounds[1], round == rounds[0]};
    return sums;
  endfunction

  // A close on this ring adds its delta ahead of the placement sums
  assign close_here  = i_job.kind == JOB_CLOSE && i_job.ring == ring_of(RADIO_W'(RADIO), AC_W'(AC));
  assign close_delta = close_here ? i_job.delta : '0;

  always_comb begin
    sums_stored = entry_sums(
      stored_entry.deficit,
      stored_entry.round,
      i_job_ac.credit,
      i_job_ac.txop,
      i_job_ac.bound,
      i_job.delta,
      close_delta,
      {
        round2_r, round1_r, round_r
      }
    );
    sums_remove = entry_sums(
      remove_entry.deficit,
      remove_entry.round,
      i_job_ac.credit,
      i_job_ac.txop,
      i_job_ac.bound,
      i_job.delta,
      close_delta,
      {
        round2_r, round1_r, round_r
      }
    );
  end

  always_ff @(posedge i_clk) begin
    logic second;
    second = i_job_ac.qualify[1] && (!i_job_ac.qualify[0] || view_entry.toggle);

    sta5_r         <= i_job.sta;
    kind5_r        <= i_job.kind;
    special5_r     <= i_job.kind != JOB_EVAL && i_job.ring == ring_of(RADIO_W'(RADIO), AC_W'(AC));
    gone5_r        <= i_job_ac.gone;
    entry5_r       <= view_entry;
    next5_r        <= view_next;
    prev5_r        <= view_prev;
    sums5_r        <= remove_hit ? sums_remove : sums_stored;
    bound5_r       <= SUM_W'(i_job_ac.bound);
    floor_once5_r  <= DEF_W'(-$signed(SUM_W'(i_job_ac.txop)));
    floor_twice5_r <= DEF_W'(SUM_W'(i_job_ac.credit) - SUM_W'(i_job_ac.txop));
    round_seen5_r  <= round_r;
    tid5_r         <= ac_tid(AC_W'(AC), second);
    head5_r        <= i_job_ac.head[second];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid5_r <= 1'b0;
    else valid5_r <= i_job.valid;
  end

  // ==========================================================================
  // Stage 5: decision
  // ==========================================================================

  always_comb begin
    front_new.entry    = entry5_r;
    front_new.tid      = tid5_r;
    front_new.head     = head5_r;
    front_new.twt_on   = i_job_sta.twt_on;
    front_new.end_lead = i_job_sta.end_lead;
  end

  always_comb begin
    logic moved;
    logic credited_now;
    logic credited_next;
    moved         = round_r != round_seen5_r;
    credited_now  = moved ? sums5_r.round_eq[1] : sums5_r.round_eq[0];
    credited_next = moved ? sums5_r.round_eq[2] : sums5_r.round_eq[1];

    if ($signed(sums5_r.sum) > $signed(bound5_r)) clamped = DEF_W'(bound5_r);
    else if ($signed(sums5_r.sum) < -$signed(bound5_r)) clamped = DEF_W'(-$signed(bound5_r));
    else clamped = DEF_W'(sums5_r.sum);

    // Only the registered take is seen here. A take in this cycle can meet
    // its own station, which is then unlinked or refreshed, and the late take
    // of the next cycle restores it.
    take_pending = take_r && take_sta_r == sta5_r;
    taken = entry5_r.state == ST_TAKEN || take_pending;

    // A close of a taken station applies its delta and then places the
    // station like an evaluation of one that is out. A floored base gives
    // the sums of the negative bound.
    closing = special5_r && kind5_r == JOB_CLOSE && entry5_r.state == ST_TAKEN;
    placed_entry = entry5_r;
    if (closing) begin
      placed_entry.state   = ST_OUT;
      placed_entry.deficit = clamped;
    end
    once  = sums5_r.floor ? floor_once5_r : sums5_r.once;
    twice = sums5_r.floor ? floor_twice5_r : sums5_r.twice;

    link = 1'b0;
    unlink = 1'b0;
    stay = 1'b0;
    bank = entry5_r.state[0];
    new_entry = placed_entry;

    // A close for a station not taken changes its deficit only, so that the
    // swap hold cannot be left counting a station that never returns
    if (special5_r && !closing) begin
      new_entry.deficit = clamped;
    end else if (taken && !closing) begin
      new_entry = entry5_r;
    end else if (entry5_r.state[1] && !i_serv) begin
      unlink          = 1'b1;
      new_entry.state = ST_OUT;
      if (gone5_r && !new_entry.deficit[DEF_W-1]) new_entry.deficit = '0;
    end else if (entry5_r.state[1]) begin
      stay = 1'b1;
    end else if (i_serv) begin
      link = 1'b1;
      if (credited_next) begin
        bank = !cur_r;
      end else if (credited_now) begin
        bank = sums5_r.positive ? cur_r : !cur_r;
        if (!sums5_r.positive) begin
          new_entry.deficit = once;
          new_entry.round   = round1_r;
        end
      end else if (sums5_r.once_positive) begin
        bank              = cur_r;
        new_entry.deficit = sums5_r.above_txop ? DEF_W'(bound5_r) : once;
        new_entry.round   = round_r;
      end else begin
        bank              = !cur_r;
        new_entry.deficit = twice;
        new_entry.round   = round1_r;
      end
      new_entry.state = bank ? ST_LIST1 : ST_LIST0;
    end else begin
      // Old credit rounds are pulled up behind the current one, so that the
      // round counter never wraps onto them.
      if (!credited_now && !credited_next) new_entry.round = older_r;
      if (gone5_r && !new_entry.deficit[DEF_W-1]) new_entry.deficit = '0;
    end
  end

  // ==========================================================================
  // Front withdrawal
  // ==========================================================================

  // A front station-TID that another radio has just taken is withdrawn like
  // one that fails the lead-time test, because its open here would fail on
  // busy. A station just committed unservable on this ring is withdrawn too,
  // because the lane's recheck would refuse it. The removal keeps its
  // deficit and round, and the pending scan places it again.
  always_comb begin
    for (int j = 0; j < 2; j++) begin
      logic [STA_W-1:0] sta;
      logic             taken_elsewhere;
      sta = j == 0 ? head_r[cur_r] : second_r;
      taken_elsewhere = 1'b0;
      for (int q = 0; q < N_RADIO; q++) begin
        if (i_peer_valid[q] && i_peer_sta[q] == sta && i_peer_tid[q] == front_r[j].tid) begin
          taken_elsewhere = 1'b1;
        end
      end
      fail[j] = loaded_r[j] &&
          (lead_fail(front_r[j].head, front_r[j].twt_on, front_r[j].end_lead, i_now_us, i_tu_lead,
                     i_lifetime) || taken_elsewhere || (i_gone_valid && i_gone_sta == sta));
    end
  end

  // The next list's head is tested too, for the cycle of a swap
  assign next_fail = lead_fail(next_front_r.head, next_front_r.twt_on, next_front_r.end_lead,
                               i_now_us, i_tu_lead, i_lifetime) ||
      (i_gone_valid && i_gone_sta == head_r[!cur_r]);

  // ==========================================================================
  // Lists and front
  // ==========================================================================

  // A station unlinked by stage 5 in the cycle of its take is already out of
  // every list, so its take only writes the taken state.
  assign late_take   = i_even && take_r && unlink_r && unlink_sta_r == take_sta_r;
  assign remove_take = i_even && take_r && !late_take;
  assign remove_dead = i_even && !take_r && i_dead_grant && dead_r != '0;
  assign remove_pos = remove_take ? take_sta_r != head_r[cur_r] : !dead_r[0];
  assign remove_sta = remove_pos ? second_r : head_r[cur_r];
  assign remove_valid = (remove_take || remove_dead) && removable(
      remove_pos, count_r[cur_r], known_r
  );
  // Writes of a removal, kept apart from the pipeline's own writes so the
  // read patch of stage 4 sees only them
  always_comb begin
    remove_entry       = late_take ? take_entry_r : front_r[remove_pos].entry;
    remove_entry.state = take_r ? ST_TAKEN : ST_OUT;
    if (take_r) remove_entry.toggle = take_tid_r == ac_tid(AC_W'(AC), 1'b0);
  end

  assign remove_link = remove_valid && remove_pos && count_r[cur_r] != STAN_W'(2);

  assign swap = i_even && !take_r && !remove_dead && held_r == '0 && count_r[cur_r] == '0 &&
      count_r[!cur_r] != '0;

  always_comb begin
    logic [1:0] pos;
    logic       found;
    cur_nxt      = cur_r;
    early_swap   = 1'b0;
    close_swap   = 1'b0;
    head_nxt     = head_r;
    tail_nxt     = tail_r;
    count_nxt    = count_r;
    second_nxt   = second_r;
    third_nxt    = third_r;
    known_nxt    = known_r;
    front_nxt    = front_r;
    loaded_nxt   = loaded_r;
    dead_nxt     = dead_r | fail;

    next_front_nxt  = next_front_r;
    next_loaded_nxt = next_loaded_r;
    next_second_nxt = next_second_r;
    next_named_nxt  = next_named_r;
    take_nxt     = take_r;
    take_sta_nxt = take_sta_r;
    take_tid_nxt   = take_tid_r;
    take_entry_nxt = take_entry_r;

    entry_we     = 1'b0;
    entry_waddr  = sta5_r;
    entry_wdata  = new_entry;
    next_we      = 1'b0;
    next_waddr   = '0;
    next_wdata   = '0;
    prev_we      = 1'b0;
    prev_waddr   = '0;
    prev_wdata   = '0;

    // Take, applied on the next list-changing cycle
    if (i_take_valid) begin
      take_nxt       = 1'b1;
      take_sta_nxt   = i_take_slot ? second_r : head_r[cur_r];
      take_tid_nxt   = front_r[i_take_slot].tid;
      take_entry_nxt = front_r[i_take_slot].entry;
    end

    // Position of the job's station in the front
    pos   = 2'd3;
    found = 1'b0;
    for (int j = 2; j >= 0; j--) begin
      if (KNOWN_W'(j) < known_r && front_sta(
              2'(j), head_r[cur_r], second_r, third_r
          ) == sta5_r) begin
        pos   = 2'(j);
        found = 1'b1;
      end
    end

    if (valid5_r) begin
      entry_we = 1'b1;

      if (unlink) begin
        if (sta5_r != head_r[bank]) begin
          next_we    = 1'b1;
          next_waddr = prev5_r;
          next_wdata = next5_r;
        end else begin
          head_nxt[bank] = next5_r;
        end
        if (sta5_r != tail_r[bank]) begin
          prev_we    = 1'b1;
          prev_waddr = next5_r;
          prev_wdata = prev5_r;
        end else begin
          tail_nxt[bank] = prev5_r;
        end
        count_nxt[bank] = count_r[bank] - 1'b1;
        if (bank == cur_r && found) begin
          if (pos == 2'd0) begin
            front_nxt[0]  = front_r[1];
            loaded_nxt[0] = loaded_r[1];
            dead_nxt[0]   = dead_r[1] | fail[1];
          end
          if (pos != 2'd2) begin
            loaded_nxt[1] = 1'b0;
            dead_nxt[1]   = 1'b0;
            second_nxt    = third_r;
          end
          known_nxt = known_r - 1'b1;
        end
        if (bank == cur_r && known_nxt == '0 && count_nxt[cur_r] != '0) begin
          known_nxt     = KNOWN_W'(1);
          loaded_nxt[0] = 1'b0;
        end

        // Next list head and its successor
        if (bank != cur_r && sta5_r == head_r[bank]) begin
          next_loaded_nxt = 1'b0;
          next_named_nxt  = 1'b0;
        end else if (bank != cur_r && sta5_r == next_second_r) begin
          next_second_nxt = next5_r;
        end
      end

      if (link) begin
        if (count_r[bank] == '0) begin
          head_nxt[bank] = sta5_r;
        end else begin
          next_we    = 1'b1;
          next_waddr = tail_r[bank];
          next_wdata = sta5_r;
          prev_we    = 1'b1;
          prev_waddr = sta5_r;
          prev_wdata = tail_r[bank];
        end
        tail_nxt[bank]  = sta5_r;
        count_nxt[bank] = count_r[bank] + 1'b1;
        if (bank == cur_r && count_r[cur_r] == STAN_W'(known_r) && known_r != KNOWN_W'(3)) begin
          known_nxt = known_r + 1'b1;
          case (known_r)
            2'd0: begin
              front_nxt[0]       = front_new;
              front_nxt[0].entry = new_entry;
              loaded_nxt[0]      = 1'b1;
            end
            2'd1: begin
              second_nxt         = sta5_r;
              front_nxt[1]       = front_new;
              front_nxt[1].entry = new_entry;
              loaded_nxt[1]      = 1'b1;
            end
            default: third_nxt = sta5_r;
          endcase
        end
        if (bank != cur_r && count_r[bank] == '0) begin
          next_front_nxt       = front_new;
          next_front_nxt.entry = new_entry;
          next_loaded_nxt      = 1'b1;
          next_named_nxt       = 1'b0;
        end else if (bank != cur_r && count_r[bank] == STAN_W'(1)) begin
          next_second_nxt = sta5_r;
          next_named_nxt  = 1'b1;
        end

        // A first station for the next round while both lists are empty
        // swaps the lists at once and is presented in the next cycle.
        if (bank != cur_r && held_r == STAN_W'(closing) && count_r[0] == '0 && count_r[1] == '0) begin
          early_swap         = 1'b1;
          cur_nxt            = bank;
          known_nxt          = KNOWN_W'(1);
          front_nxt[0]       = front_new;
          front_nxt[0].entry = new_entry;
          loaded_nxt         = 2'b01;
          dead_nxt           = '0;
          next_loaded_nxt    = 1'b0;
          next_named_nxt     = 1'b0;
        end
      end

      // A front station that stays refreshes its candidate and names its
      // successor. A station about to be taken names it too, because its
      // removal waits for it.
      if (!unlink && entry5_r.state[1] && bank == cur_r && found && pos != 2'd2) begin
        if (stay) begin
          front_nxt[pos[0]]  = front_new;
          loaded_nxt[pos[0]] = 1'b1;
        end
        if (stay || special5_r) front_nxt[pos[0]].entry = new_entry;
        if (KNOWN_W'(pos) + 1'b1 == known_r && known_r != KNOWN_W'(3) &&
            STAN_W'(known_r) < count_r[cur_r]) begin
          known_nxt = known_r + 1'b1;
          if (pos == 2'd0) second_nxt = next5_r;
          else third_nxt = next5_r;
        end
      end

      // The head of the next list is kept loaded with its successor, so
      // that a swap presents it at once.
      if (!unlink && entry5_r.state[1] && bank != cur_r && sta5_r == head_r[bank]) begin
        if (stay) begin
          next_front_nxt  = front_new;
          next_loaded_nxt = 1'b1;
          next_second_nxt = next5_r;
          next_named_nxt  = 1'b1;
        end
        if (stay || special5_r) next_front_nxt.entry = new_entry;
      end

      // A close that leaves the ring's last taken station out of the current
      // list swaps the lists in the same step, a cycle ahead of the swap
      // rule below.
      if (closing && !early_swap && held_r == STAN_W'(1) && !take_r &&
          count_nxt[cur_r] == '0 && count_nxt[!cur_r] != '0) begin
        close_swap      = 1'b1;
        cur_nxt         = !cur_r;
        known_nxt       = KNOWN_W'(1);
        front_nxt[0]    = next_front_nxt;
        loaded_nxt      = {1'b0, next_loaded_nxt};
        dead_nxt        = {1'b0, next_loaded_nxt && next_fail};
        if (next_loaded_nxt && next_named_nxt && count_nxt[!cur_r] >= STAN_W'(2)) begin
          known_nxt  = KNOWN_W'(2);
          second_nxt = next_second_nxt;
        end
        next_loaded_nxt = 1'b0;
        next_named_nxt  = 1'b0;
      end
    end else if (remove_valid) begin
      entry_we    = 1'b1;
      entry_waddr = remove_sta;
      entry_wdata = remove_entry;
      next_we     = remove_link;
      next_waddr  = head_r[cur_r];
      next_wdata  = third_r;
      prev_we     = remove_link;
      prev_waddr  = third_r;
      prev_wdata  = head_r[cur_r];
      if (remove_take) take_nxt = 1'b0;
      if (!remove_pos) begin
        head_nxt[cur_r] = second_r;
        front_nxt[0]    = front_r[1];
        loaded_nxt[0]   = loaded_r[1];
        dead_nxt[0]     = dead_r[1] | fail[1];
      end else if (count_r[cur_r] == STAN_W'(2)) begin
        tail_nxt[cur_r] = head_r[cur_r];
      end
      loaded_nxt[1]    = 1'b0;
      dead_nxt[1]      = 1'b0;
      second_nxt       = third_r;
      count_nxt[cur_r] = count_r[cur_r] - 1'b1;
      known_nxt        = known_r - 1'b1;
      if (known_nxt == '0 && count_nxt[cur_r] != '0) begin
        known_nxt     = KNOWN_W'(1);
        loaded_nxt[0] = 1'b0;
      end
    end else if (late_take) begin
      entry_we    = 1'b1;
      entry_waddr = take_sta_r;
      entry_wdata = remove_entry;
      take_nxt    = 1'b0;
    end else if (swap) begin
      cur_nxt         = !cur_r;
      known_nxt       = KNOWN_W'(1);
      front_nxt[0]    = next_front_r;
      loaded_nxt      = {1'b0, next_loaded_r};
      dead_nxt        = {1'b0, next_loaded_r && next_fail};
      next_loaded_nxt = 1'b0;
      next_named_nxt  = 1'b0;
      if (next_loaded_r && next_named_r && count_r[!cur_r] >= STAN_W'(2)) begin
        known_nxt  = KNOWN_W'(2);
        second_nxt = next_second_r;
      end
    end

    if (i_init_wr) begin
      entry_we    = 1'b1;
      entry_waddr = i_init_addr;
      entry_wdata = '0;
      next_we     = 1'b1;
      next_waddr  = i_init_addr;
      next_wdata  = '0;
      prev_we     = 1'b1;
      prev_waddr  = i_init_addr;
      prev_wdata  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_r         <= 1'b0;
      head_r        <= '0;
      tail_r        <= '0;
      count_r       <= '0;
      round_r       <= ROUND_W'(2);
      round1_r      <= ROUND_W'(3);
      round2_r      <= ROUND_W'(4);
      older_r       <= '0;
      second_r      <= '0;
      third_r       <= '0;
      known_r       <= '0;
      loaded_r      <= '0;
      next_loaded_r <= 1'b0;
      next_named_r  <= 1'b0;
      dead_r        <= '0;
      take_r        <= 1'b0;
      take_sta_r    <= '0;
      unlink_r      <= 1'b0;
      held_r        <= '0;
    end else begin
      cur_r         <= cur_nxt;
      head_r        <= head_nxt;
      tail_r        <= tail_nxt;
      count_r       <= count_nxt;
      second_r      <= second_nxt;
      third_r       <= third_nxt;
      known_r       <= known_nxt;
      loaded_r      <= loaded_nxt;
      next_loaded_r <= next_loaded_nxt;
      next_named_r  <= next_named_nxt;
      dead_r        <= dead_nxt;
      take_r        <= take_nxt;
      take_sta_r    <= take_sta_nxt;
      unlink_r      <= valid5_r && unlink;
      if (!valid5_r && (late_take || (remove_take && remove_valid))) begin
        held_r <= held_r + 1'b1;
      end else if (valid5_r && closing) begin
        held_r <= held_r - 1'b1;
      end
      if (swap || early_swap || close_swap) begin
        round_r  <= round1_r;
        round1_r <= round2_r;
        round2_r <= round2_r + 1'b1;
        older_r  <= older_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    front_r       <= front_nxt;
    next_front_r  <= next_front_nxt;
    next_second_r <= next_second_nxt;
    take_tid_r    <= take_tid_nxt;
    take_entry_r  <= take_entry_nxt;
    unlink_sta_r  <= sta5_r;
  end

  // ==========================================================================
  // Candidates
  // ==========================================================================

  always_comb begin
    o_cand_valid[0] = !take_r && !dead_r[0] && loaded_r[0] &&
        removable(1'b0, count_r[cur_r], known_r);
    o_cand_valid[1] = !take_r && !dead_r[1] && loaded_r[1] &&
        removable(1'b1, count_r[cur_r], known_r);
    o_cand[0].sta = head_r[cur_r];
    o_cand[0].tid = front_r[0].tid;
    o_cand[0].deficit = front_r[0].entry.deficit;
    o_cand[1].sta = second_r;
    o_cand[1].tid = front_r[1].tid;
    o_cand[1].deficit = front_r[1].entry.deficit;

    // Idle slots read as zero rather than as stale or unknown data
    for (int j = 0; j < N_CAND; j++) begin
      if (!o_cand_valid[j]) o_cand[j] = '0;
    end
  end

  assign o_live      = count_r[0] != '0 || count_r[1] != '0;
  assign o_take_hold = take_r;

  // ==========================================================================
  // Refill and failed candidates
  // ==========================================================================

  // The request is registered, which keeps the ring state off the issue
  // path of the pipeline's RAM addresses.
  always_comb begin
    logic [STAN_W-1:0] count;
    count    = count_r[cur_r];
    load_req = 1'b0;
    load_for = head_r[cur_r];
    if (count != '0 && !loaded_r[0]) begin
      load_req = 1'b1;
    end else if (known_r == KNOWN_W'(1) && count >= STAN_W'(2)) begin
      load_req = 1'b1;
    end else if (known_r >= KNOWN_W'(2) &&
                 (!loaded_r[1] || (known_r == KNOWN_W'(2) && count >= STAN_W'(3)))) begin
      load_req = 1'b1;
      load_for = second_r;
    end else if (count_r[!cur_r] != '0 && (!next_loaded_r || !next_named_r &&
                 count_r[!cur_r] >= STAN_W'(2))) begin
      load_req = 1'b1;
      load_for = head_r[!cur_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_req_r  <= 1'b0;
      load_for_r  <= '0;
      load_busy_r <= 1'b0;
      load_sta_r  <= '0;
    end else begin
      load_req_r <= load_req && !load_busy_r;
      load_for_r <= load_for;
      if (i_load_issue) begin
        load_busy_r <= 1'b1;
        load_sta_r  <= load_for_r;
      end else if (valid5_r && sta5_r == load_sta_r) begin
        load_busy_r <= 1'b0;
      end
    end
  end

  assign o_load_valid = load_req_r && !load_busy_r;
  assign o_load_sta   = load_for_r;

  assign o_dead_valid = dead_r != '0 && !take_r && removable(!dead_r[0], count_r[cur_r], known_r);
  assign o_dead_done  = remove_dead && remove_valid;
  assign o_dead_sta   = remove_sta;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [N_STA-1:0][1:0] member_r;
  logic [1:0][STAN_W-1:0] shadow_count_r;

  // Shadow membership, one change per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      member_r       <= '0;
      shadow_count_r <= '0;
    end else if (valid5_r && link) begin
      member_r[sta5_r]     <= {1'b1, bank};
      shadow_count_r[bank] <= shadow_count_r[bank] + 1'b1;
    end else if (valid5_r && unlink) begin
      member_r[sta5_r]     <= 2'b00;
      shadow_count_r[bank] <= shadow_count_r[bank] - 1'b1;
    end else if (!valid5_r && remove_valid) begin
      member_r[remove_sta]  <= 2'b00;
      shadow_count_r[cur_r] <= shadow_count_r[cur_r] - 1'b1;
    end
  end

  a_link_once :
  assert property (@(posedge i_clk) !i_rst_n || (!(valid5_r && link) || member_r[sta5_r] == 2'b00))
  else $error("aud_atf_ring: station linked while in a list");

  a_unlink_member :
  assert property (@(posedge i_clk) !i_rst_n || (!(valid5_r && unlink) || member_r[sta5_r] == {1'b1, bank}))
  else $error("aud_atf_ring: station unlinked from a list it is not in");

  a_remove_member :
  assert property (@(posedge i_clk) !i_rst_n || (!(!valid5_r && remove_valid) || member_r[remove_sta] == {1'b1, cur_r}))
  else $error("aud_atf_ring: front station not in the current list");

  a_count_bank0 :
  assert property (@(posedge i_clk) !i_rst_n || (shadow_count_r[0] == count_r[0]))
  else $error("aud_atf_ring: list 0 count differs from its members");

  a_count_bank1 :
  assert property (@(posedge i_clk) !i_rst_n || (shadow_count_r[1] == count_r[1]))
  else $error("aud_atf_ring: list 1 count differs from its members");

  a_deficit_bound :
  assert property (@(posedge i_clk) !i_rst_n || (!(valid5_r && new_entry.deficit != entry5_r.deficit) ||
      ($signed(
      SUM_W'($signed(new_entry.deficit))
  ) <= $signed(
      bound5_r
  ) && $signed(
      SUM_W'($signed(new_entry.deficit))
  ) >= -$signed(
      bound5_r
  ))))
  else $error("aud_atf_ring: deficit outside its bound");

  a_take_presented :
  assert property (@(posedge i_clk) !i_rst_n || (!i_take_valid || o_cand_valid[i_take_slot]))
  else $error("aud_atf_ring: take of a candidate not presented");

  a_late_take_out :
  assert property (@(posedge i_clk) !i_rst_n || (!late_take || member_r[take_sta_r] == 2'b00))
  else $error("aud_atf_ring: late take of a station still in a list");

  a_close_taken :
  assert property (@(posedge i_clk) !i_rst_n || (!(valid5_r && special5_r && kind5_r == JOB_CLOSE) || entry5_r.state == ST_TAKEN))
  else $error("aud_atf_ring: close for a station not taken");

  // Station of the prefetched next head
  logic [STA_W-1:0] next_sta_r;

  always_ff @(posedge i_clk) begin
    if (valid5_r && bank != cur_r && ((link && count_r[bank] == '0) ||
                                      (stay && sta5_r == head_r[bank]))) begin
      next_sta_r <= sta5_r;
    end
  end

  a_next_head :
  assert property (@(posedge i_clk) !i_rst_n || (!next_loaded_r || (count_r[!cur_r] != '0 &&
      next_sta_r == head_r[!cur_r])))
  else $error("aud_atf_ring: prefetched record is not the next list's head");

  a_head_front :
  assert property (@(posedge i_clk) !i_rst_n || (!(valid5_r && unlink && sta5_r == head_r[bank] && bank == cur_r &&
        known_r >= KNOWN_W'(2)) || next5_r == second_r))
  else $error("aud_atf_ring: front out of step with the list");

  a_mini_exclusive :
  assert property (@(posedge i_clk) !i_rst_n || (!(valid5_r && i_even)))
  else $error("aud_atf_ring: pipeline write in a list-changing cycle");
`endif

endmodule
