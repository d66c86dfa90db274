// ============================================================================
// aud_rx_reo_step.sv  Session pipeline decide stage and step engine
// ============================================================================

module aud_rx_reo_step
  import aud_rx_pkg::*;
  import aud_rx_reo_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [TIME_W-1:0]             i_now,
    input logic [ N_TID-1:0][TIME_W-1:0] i_timeout,

    // Operation from the read stages
    input logic               i_e_valid,
    input logic               i_c_busy,
    input op_t                i_e_op,
    input sess_t              i_e_st,
    input logic  [MAPI_W-1:0] i_e_rd_idx,
    input logic  [PAGE_W-1:0] i_e_rd_page,
    input logic               i_e_rd_mapped,
    input logic  [TIME_W-1:0] i_e_time,

    // Page read data
    input logic [PAGE_POS-1:0]             i_mask_rd_data,
    input logic [PAGE_POS-1:0][SLOT_W-1:0] i_pslot_rd_data,

    // Store offers
    input  logic              i_slot_valid,
    input  logic [SLOT_W-1:0] i_slot,
    output logic              o_slot_take,
    input  logic              i_page_valid,
    input  logic [PAGE_W-1:0] i_page,
    output logic              o_page_take,
    output logic              o_slot_resv_rel,
    output logic              o_page_resv_rel,

    // Output room
    input logic i_dir_room,
    input logic i_rel_room,

    // Buffer control
    output logic o_retire,
    output logic o_flush,
    output logic o_hold,
    output logic o_engine,
    output logic o_queued,

    // Park queue
    input  logic              i_parked,
    input  logic              i_park_busy,
    input  logic [SESS_W-1:0] i_park_head_sess,
    input  logic              i_stale,
    output logic              o_park,
    output op_t               o_park_op,
    output logic              o_park_alone,
    output logic              o_replay_ok,
    output logic              o_copy,
    output logic              o_place,
    output logic              o_fail,

    // Engine page reads
    output logic              o_eng_rd_en,
    output logic [PAGE_W-1:0] o_eng_rd_page,

    // Write stage and history
    output hist_t o_wr,
    output hist_t o_hist1,
    output hist_t o_hist2,

    // Write stage results
    output logic               o_dw_valid,
    output logic  [SLOT_W-1:0] o_dw_slot,
    output desc_t              o_dw_desc,
    output logic  [TIME_W-1:0] o_dw_time,
    output logic               o_page_free_valid,
    output logic  [PAGE_W-1:0] o_page_free,
    output logic               o_dir_push,
    output dir_t               o_dir,
    output logic               o_rel_push,
    output rel_t               o_rel,
    output logic               o_follow_valid,
    output op_t                o_follow,
    output logic               o_sweep_push,
    output logic  [SESS_W-1:0] o_sweep_sess,
    output logic               o_cmd_done
);

  typedef enum logic [1:0] {
    PH_WAIT = 2'd0,
    PH_MOVE = 2'd1,
    PH_RUN  = 2'd2
  } phase_e;

  // ==========================================================================
  // Engine registers
  // ==========================================================================

  logic                              busy_r;
  phase_e                            phase_r;
  op_t                               eng_op_r;
  sess_t                             eng_st_r;
  logic   [    SN_W-1:0]             target_r;
  logic                              dir_done_r;
  logic                              final_r;
  logic                              find_r;
  logic                              need_r;
  logic   [   BLK_W-1:0]             need_blk_r;
  logic   [   BLK_W-1:0]             last_blk_r;
  logic   [         1:0]             rd_pipe_r;
  logic   [   BLK_W-1:0]             rd_blk_r     [2];
  logic   [  PAGE_W-1:0]             rd_page_r    [2];
  logic                              rd_mapped_r  [2];
  logic   [$clog2(ENG_WAIT):0]       refused_r;
  logic                              next_r;
  op_t                               next_op_r;
  sess_t                             next_st_r;

  hist_t                             wr_r;
  hist_t                             hist1_r;
  hist_t                             hist2_r;

  // ==========================================================================
  // Inputs of this cycle
  // ==========================================================================

  logic                              pipe;
  logic                              eng_ctx;
  logic                              first;
  logic                              arrive;
  logic                              redo;
  logic                              engine;
  op_t                               op;
  sess_t                             st_in;
  logic   [  MAPI_W-1:0]             pg_idx;
  logic   [  PAGE_W-1:0]             pg_rd_page;
  logic                              pg_rd_mapped;
  logic   [PAGE_POS-1:0]             mask_fwd;
  logic   [PAGE_POS-1:0][SLOT_W-1:0] slots_fwd;
  logic                              fwd_hit;
  logic                              mapped_now;
  logic   [  PAGE_W-1:0]             page_now;
  logic   [PAGE_POS-1:0]             mask_now;

  // The engine reads a page only in a cycle with no operation at C, so an
  // operation at the decide stage and an engine step never meet.
  assign pipe    = i_e_valid;
  assign eng_ctx = busy_r && !i_e_valid;
  assign arrive  = rd_pipe_r[1] && need_r && rd_blk_r[1] == need_blk_r;
  assign first   = pipe;
  assign redo    = eng_ctx && arrive && phase_r == PH_WAIT;
  assign engine  = eng_ctx && arrive && phase_r != PH_WAIT;
  assign op      = eng_ctx ? eng_op_r : i_e_op;

  always_comb begin
    st_in = eng_ctx ? eng_st_r : i_e_st;
    if (!eng_ctx && wr_r.valid && wr_r.sess == i_e_op.sess) begin
      st_in = wr_r.st;
    end
  end

  // Page data, forwarded from the writes the read missed, oldest first
  assign pg_idx       = eng_ctx ? idx_of(rd_blk_r[1]) : i_e_rd_idx;
  assign pg_rd_page   = eng_ctx ? rd_page_r[1] : i_e_rd_page;
  assign pg_rd_mapped = eng_ctx ? rd_mapped_r[1] : i_e_rd_mapped;

  // The page forwarding reads the page write of each entry, not its state
  /* verilator lint_off UNUSEDSIGNAL */
  hist_t entry;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    mask_fwd  = i_mask_rd_data;
    slots_fwd = i_pslot_rd_data;
    fwd_hit   = 1'b0;
    for (int age = 2; age >= 0; age--) begin
      entry = (age == 2) ? hist2_r : ((age == 1) ? hist1_r : wr_r);
      if (entry.valid && entry.sess == op.sess && entry.mw_en && entry.mw_idx == pg_idx) begin
        mask_fwd = entry.mw_mask;
        fwd_hit  = 1'b1;
      end
      if (entry.valid && entry.sess == op.sess && entry.pw_en && entry.pw_idx == pg_idx) begin
        slots_fwd[entry.pw_pos] = entry.pw_slot;
      end
    end
  end

  assign mapped_now = st_in.mapped[pg_idx];
  assign page_now   = st_in.page[pg_idx];
  assign mask_now   = mapped_now ? mask_fwd : '0;

  // ==========================================================================
  // Window decision
  // ==========================================================================

  logic [  SN_W-1:0] seq;
  logic [  SN_W-1:0] offset;
  logic [      10:0] win;
  logic              plain;
  logic              is_frame;
  logic              is_skip;
  logic              held;
  logic              queues_room;
  logic              room;
  logic              need_page;
  logic              can_hold;
  logic [TIME_W-1:0] timeout;
  logic              expired;
  logic              fill_expired;

  assign seq = op.desc.seq;
  assign offset = seq - st_in.start;
  assign win = win_size(st_in.win);
  assign is_frame = op.kind == OP_MPDU || op.kind == OP_GRP;
  assign is_skip = op.kind == OP_CHECK && op.pass;
  assign plain = (op.kind == OP_MPDU && op.pass) || !op.desc.qos || !st_in.agr;
  assign held = mask_now[pos_of(seq)];
  // Operations that can push a delivery entry, and checks, wait for room. A
  // time operation must not wait, because its arrival time is read only once.
  assign queues_room = i_dir_room && i_rel_room;
  assign room = (i_dir_room && i_rel_room)
              || !(is_frame || op.kind == OP_BAR || op.kind == OP_DEL || op.kind == OP_CHECK);
  assign need_page = !mapped_now;
  assign can_hold = (op.kind == OP_GRP || i_slot_valid) && (!need_page || i_page_valid);
  assign timeout = i_timeout[op.sess[TID_W-1:0]];
  assign expired = st_in.agr && st_in.first == FIRST_KNOWN && timeout != '0
                 && TIME_W'(i_now - st_in.first_time) >= timeout;
  assign fill_expired = st_in.agr && timeout != '0 && TIME_W'(i_now - i_e_time) >= timeout;

  // A frame that waited parked is timed from when it parked, so that its
  // timeout still counts from close to its handshake
  logic [TIME_W-1:0] hold_time;

  assign hold_time = op.replay ? op.parked : i_now;

  // ==========================================================================
  // Moves decided in their first cycle
  // ==========================================================================

  // A frame past the window whose move crosses no mapped page but its own
  // is decided in one cycle: the page read for the frame is the only one
  // the move can release from, and the hold follows on the same page.
  logic [   SN_W-1:0] move_to;
  logic [  BLK_W-1:0] from_blk;
  logic [  BLK_W-1:0] move_span;
  logic [ MAPI_W-1:0] own_off;
  logic [  BLK_W-1:0] own_blk;
  logic               own_step;
  logic [MAP_ENT-1:0] crossed;
  logic               move_alone;

  assign move_to   = seq - SN_W'(win) + 1'b1;
  assign from_blk = blk_of(st_in.start);
  assign move_span = blk_of(move_to) - from_blk;
  assign own_off   = pg_idx - idx_of(from_blk);
  assign own_blk   = from_blk + BLK_W'(own_off);
  assign own_step  = mapped_now && BLK_W'(own_off) <= move_span;

  always_comb begin
    logic [MAPI_W-1:0] distance;
    for (int index = 0; index < MAP_ENT; index++) begin
      distance       = MAPI_W'(index) - idx_of(from_blk);
      crossed[index] = BLK_W'(distance) <= move_span;
    end
  end

  assign move_alone = move_span < BLK_W'(MAP_ENT)
                    && (st_in.mapped & crossed & ~(MAP_ENT'(1) << pg_idx)) == '0;

  // A move that stops short of the first held frame releases nothing, so it
  // is decided in one cycle on whatever pages it crosses. Without this, a
  // session whose start walks through lost positions sends every frame
  // through the engine, and the parked operations of other sessions wait
  // behind the whole chain. The frame's page must not share a map entry
  // with the start block.
  logic [SN_W-1:0] first_gap;
  logic            move_quiet;

  assign first_gap  = st_in.first_sn - st_in.start;
  assign move_quiet = (st_in.first == FIRST_PENDING || st_in.first == FIRST_KNOWN)
                    && first_gap < SN_W'(win) && first_gap > SN_W'(move_to - st_in.start)
                    && blk_of(seq) - from_blk < BLK_W'(MAP_ENT);

  // A BlockAckReq that stops at or short of the first held frame releases
  // nothing before its target, so it is decided in one cycle on the target's
  // page, like a skip to that frame. Otherwise the in-order frames of its
  // own session would wait with it behind the engine work of other sessions.
  logic bar_quiet;

  assign bar_quiet = (st_in.first == FIRST_PENDING || st_in.first == FIRST_KNOWN)
                   && first_gap < SN_W'(win) && first_gap >= offset;

  // ==========================================================================
  // Block step
  // ==========================================================================

  logic [   BLK_W-1:0] blk_in;
  logic [    SN_W-1:0] target_in;
  logic [    SN_W-1:0] start_in;
  logic [    SN_W-1:0] last_in;
  logic [PAGE_POS-1:0] released;
  logic [PAGE_POS-1:0] mask_after;
  logic                released_any;
  logic                empty;
  logic                at_end;
  logic [    SN_W-1:0] blk_start;
  logic [    SN_W-1:0] blk_last_out;

  // In its first cycle a frame at the window start releases the run behind
  // it in its own block, a skip releases the run from its frame, and a
  // frame past the window moves on its own page.
  always_comb begin
    if (engine) begin
      blk_in    = rd_blk_r[1];
      target_in = (phase_r == PH_RUN) ? st_in.start : target_r;
      start_in  = st_in.start;
      last_in   = st_in.last_out;
    end else if (!is_frame) begin
      blk_in    = blk_of(seq);
      target_in = seq;
      start_in  = st_in.start;
      last_in   = st_in.last_out;
    end else if (offset == '0) begin
      blk_in    = blk_of(seq);
      target_in = seq + 1'b1;
      start_in  = seq + 1'b1;
      last_in   = seq + 1'b1;
    end else begin
      blk_in    = own_blk;
      target_in = move_to;
      start_in  = st_in.start;
      last_in   = st_in.last_out;
    end
  end

  aud_rx_reo_block u_block (
      .i_blk         (blk_in),
      .i_target      (target_in),
      .i_start       (start_in),
      .i_last_out    (last_in),
      .i_mask        (mask_now),
      .o_released    (released),
      .o_mask_after  (mask_after),
      .o_released_any(released_any),
      .o_empty       (empty),
      .o_at_end      (at_end),
      .o_start       (blk_start),
      .o_last_out    (blk_last_out)
  );

  logic [MAP_ENT-1:0] mapped_after;
  logic               run_on;
  logic               skip_on;
  logic [  BLK_W:0]   eng_next;
  logic               eng_moving;
  logic               to_target;
  logic               move_one;

  assign mapped_after = st_in.mapped & ~((released_any && empty) ? (MAP_ENT'(1) << pg_idx) : '0);

  // The run fills its block and the next block holds its position 0
  assign run_on = at_end && st_in.front[idx_of(blk_in+1'b1)];

  // The same for the run of a skip, from the page as read, so that the
  // choice between one cycle and the engine does not wait for the step
  assign skip_on = (mask_now | below(pos_of(seq))) == '1 && st_in.front[idx_of(blk_of(seq)+1'b1)];

  // The run behind a frame at its window start goes on into the next block,
  // for the decision and for the park mark of a frame that waits
  logic start_run_on;

  assign start_run_on = (blk_of(seq + 1'b1) == blk_of(seq)) ? run_on
                      : st_in.front[idx_of(blk_of(seq + 1'b1))];

  // An engine move goes on with the next mapped block up to the target
  assign eng_next = next_mapped(mapped_after, rd_blk_r[1], blk_of(target_r));
  assign eng_moving = !at_end && phase_r == PH_MOVE && rd_blk_r[1] != blk_of(target_r);
  assign to_target = eng_moving && !eng_next[BLK_W];

  // The move ends at its target when no run starts there, and the hold
  // needs a free position, a slot and a page. A frame without a
  // reservation leaves with a status, which must not pass a release of the
  // same cycle. The conditions come from the page as read, so that the
  // choice does not wait for the step.
  assign move_one = (move_alone || move_quiet) && !mask_now[pos_of(seq)]
                  && !(own_step && own_blk == blk_of(move_to) && mask_now[pos_of(move_to)])
                  && (op.resv ? can_hold : !own_step);

  // ==========================================================================
  // First held frame found by a find
  // ==========================================================================

  // A search names a block found by the map ahead of the start, with
  // position 0, or the block of a release, with position 1
  logic [   BLK_W-1:0] search_ahead;
  logic                search_found;
  first_e              first_kind;
  logic [    SN_W-1:0] first_sn;
  logic [   POS_W-1:0] first_pos;

  assign search_ahead = blk_of(st_in.first_sn) - blk_of(st_in.start);
  assign search_found = st_in.first == FIRST_SEARCH && pos_of(st_in.first_sn) == '0
                      && search_ahead != '0 && search_ahead < BLK_W'(MAP_ENT);

  aud_rx_reo_first u_first (
      .i_idx   (pg_idx),
      .i_ahead (search_found),
      .i_start (st_in.start),
      .i_mask  (mask_now),
      .i_mapped(st_in.mapped),
      .o_first (first_kind),
      .o_sn    (first_sn),
      .o_pos   (first_pos)
  );

  // ==========================================================================
  // Decide
  // ==========================================================================

  logic                decide;
  logic                done;
  logic                wait_now;
  sess_t               st;
  logic                find;
  logic                released_now;
  logic                hold;
  logic                read_req;
  logic [   BLK_W-1:0] read_blk;
  phase_e              phase_nxt;
  logic [    SN_W-1:0] target_nxt;
  logic                dir_done_nxt;
  hist_t               res;
  logic                dir_push;
  dir_t                dir;
  logic                rel_push;
  logic                follow_push;
  op_t                 follow;
  logic                sweep_push;
  logic                slot_take;
  logic                page_take;
  logic                free_page;
  logic                dw_en;
  logic                cmd_done;
  logic                released_step;
  logic [     BLK_W:0] move_first;
  logic                final_nxt;
  logic [    SN_W-1:0] hold_gap;
  logic                run_after;
  logic                run_seq;

  // Start of a move toward target: the start block, the next mapped block,
  // or the target straight away when nothing is held before it
  function automatic logic [BLK_W:0] move_block(
      input logic [MAP_ENT-1:0] mapped, input logic [SN_W-1:0] from, input logic [SN_W-1:0] to);
    if (mapped[idx_of(blk_of(from))]) begin
      return {1'b1, blk_of(from)};
    end
    return next_mapped(mapped, blk_of(from), blk_of(to));
  endfunction

  always_comb begin
    st            = st_in;
    find          = eng_ctx ? find_r : 1'b0;
    released_now  = 1'b0;
    hold          = 1'b0;
    decide        = 1'b0;
    done          = 1'b0;
    wait_now      = 1'b0;
    read_req      = 1'b0;
    read_blk      = '0;
    phase_nxt     = busy_r ? phase_r : PH_WAIT;
    target_nxt    = target_r;
    dir_done_nxt  = eng_ctx ? dir_done_r : 1'b0;
    dir_push      = 1'b0;
    dir           = '0;
    rel_push      = 1'b0;
    follow_push   = 1'b0;
    follow        = '0;
    sweep_push    = 1'b0;
    slot_take     = 1'b0;
    page_take     = 1'b0;
    free_page     = 1'b0;
    dw_en         = 1'b0;
    cmd_done      = 1'b0;
    released_step = 1'b0;
    move_first    = '0;
    final_nxt     = eng_ctx ? final_r : 1'b0;
    hold_gap      = '0;
    run_after     = 1'b0;
    run_seq       = 1'b0;

    dir.desc      = op.desc;
    dir.sess      = op.sess;
    dir.stored    = op.kind == OP_GRP;
    dir.slot      = op.slot;
    dir.status    = ST_DELIVERED;
    dir.agr       = 1'b1;

    // ------------------------------------------------------------------------
    // First cycle of an operation, or its retry after a wait
    // ------------------------------------------------------------------------
    if ((first || redo) && !room) begin
      wait_now = 1'b1;
    end else if (first || redo) begin
      decide = 1'b1;
      case (op.kind)
        OP_MPDU, OP_GRP: begin
          if (plain) begin
            dir_push   = 1'b1;
            dir.status = op.pass ? op.status : ST_DELIVERED;
            dir.agr    = 1'b0;
            done       = 1'b1;
          end else if (offset[SN_W-1]) begin
            dir_push   = 1'b1;
            dir.status = ST_OLD;
            done       = 1'b1;
          end else if (offset == '0) begin
            dir_push     = 1'b1;
            dir.skip     = seq - st.last_out;
            st.last_out  = seq + 1'b1;
            st.start     = seq + 1'b1;
            dir_done_nxt = 1'b1;
            phase_nxt    = PH_RUN;
            released_step = blk_of(seq + 1'b1) == blk_of(seq);
            if (start_run_on) begin
              run_after = 1'b1;
              read_req  = 1'b1;
              read_blk  = blk_of(seq) + 1'b1;
            end else begin
              done = 1'b1;
            end
          end else if (offset < SN_W'(win)) begin
            if (held) begin
              dir_push   = 1'b1;
              dir.status = ST_DUPLICATE;
              done       = 1'b1;
            end else if (!op.resv) begin
              dir_push   = 1'b1;
              dir.status = ST_NO_SPACE;
              done       = 1'b1;
            end else if (!can_hold) begin
              decide   = 1'b0;
              wait_now = 1'b1;
            end else begin
              hold = 1'b1;
              done = 1'b1;
            end
          end else if (move_one) begin
            released_step = own_step;
            st.start      = move_to;
            if (!op.resv) begin
              dir_push   = 1'b1;
              dir.status = ST_NO_SPACE;
            end else begin
              hold = 1'b1;
            end
            done = 1'b1;
          end else begin
            target_nxt = move_to;
            phase_nxt  = PH_MOVE;
            move_first = move_block(st.mapped, st.start, target_nxt);
          end
        end

        OP_BAR: begin
          if (st.agr && offset != '0 && !offset[SN_W-1] && bar_quiet) begin
            st.start = seq;
            run_seq  = first_gap == offset;
            done     = first_gap != offset;
          end else if (st.agr && offset != '0 && !offset[SN_W-1]) begin
            target_nxt = seq;
            phase_nxt  = PH_MOVE;
            move_first = move_block(st.mapped, st.start, seq);
          end else begin
            done = 1'b1;
          end
        end

        OP_DEL: begin
          if (st.agr) begin
            target_nxt = st.start + SN_W'(win);
            phase_nxt  = PH_MOVE;
            move_first = move_block(st.mapped, st.start, target_nxt);
          end else begin
            done = 1'b1;
          end
        end

        // A sweep check that finds its first held frame overdue queues the
        // skip and hands it the session's place in the sweep (last set).
        // The skip decides again on the state it reads and releases the run
        // from that frame on the page read for it. The rest of a run (run
        // set) releases from the start while the start is still its frame,
        // which is then held, because an add waits behind it.
        OP_CHECK: begin
          if (!op.pass) begin
            if (expired) begin
              follow_push     = 1'b1;
              follow.kind     = OP_CHECK;
              follow.sess     = op.sess;
              follow.pass     = 1'b1;
              follow.last     = 1'b1;
              follow.desc.seq = st.first_sn;
            end
            done = 1'b1;
          end else if (op.run ? st.agr && st.start == seq : expired && st.first_sn == seq) begin
            run_seq = 1'b1;
          end else begin
            done = 1'b1;
          end
        end

        OP_ADD: begin
          st.agr      = 1'b1;
          st.win      = op.win;
          st.start    = seq;
          st.last_out = seq;
          st.first    = FIRST_NONE;
          st.mapped   = '0;
          st.front    = '0;
          done        = 1'b1;
        end

        // A find reads the block that the state names and finds the first
        // held frame there, or the block that holds it
        OP_FIND: begin
          if (st.first == FIRST_SEARCH && st.first_sn == seq) begin
            st.first    = first_kind;
            st.first_sn = first_sn;
            if (first_kind == FIRST_PENDING) begin
              follow_push     = 1'b1;
              follow.kind     = OP_TIME;
              follow.sess     = op.sess;
              follow.desc.seq = first_sn;
              follow.slot     = slots_fwd[first_pos];
            end else if (first_kind == FIRST_SEARCH) begin
              follow_push     = 1'b1;
              follow.kind     = OP_FIND;
              follow.sess     = op.sess;
              follow.desc.seq = first_sn;
            end
          end
          done = 1'b1;
        end

        // A time operation makes its frame known. When the frame is overdue
        // already, the run from it is released at once, or by a skip when
        // the run goes on in the next block or the queues are full.
        default: begin
          if (st.first == FIRST_PENDING && st.first_sn == seq) begin
            st.first      = FIRST_KNOWN;
            st.first_time = i_e_time;
            if (fill_expired && queues_room && !skip_on) begin
              released_step = 1'b1;
            end else if (fill_expired) begin
              follow_push     = 1'b1;
              follow.kind     = OP_CHECK;
              follow.sess     = op.sess;
              follow.pass     = 1'b1;
              follow.desc.seq = seq;
            end
          end
          done = 1'b1;
        end
      endcase

      // Run released from seq on its own page, and in the engine when it
      // fills that page and goes on
      if (run_seq) begin
        released_step = 1'b1;
        phase_nxt     = PH_RUN;
        if (skip_on) begin
          read_req = 1'b1;
          read_blk = blk_of(seq) + 1'b1;
        end else begin
          done = 1'b1;
        end
      end

      // A move goes to its first block, or straight to the target. A wait
      // leaves phase_nxt at the last operation's phase, so it is excluded.
      if (phase_nxt == PH_MOVE && !done && !read_req && !wait_now) begin
        if (move_first[BLK_W]) begin
          read_req = 1'b1;
          read_blk = move_first[BLK_W-1:0];
        end else begin
          st.start = target_nxt;
          if (is_frame && !dir_done_nxt) begin
            final_nxt = 1'b1;
            phase_nxt = PH_WAIT;
            read_req  = 1'b1;
            read_blk  = blk_of(seq);
          end else begin
            done = 1'b1;
          end
        end
      end

      // ------------------------------------------------------------------------
      // Engine step on the page read three cycles ago
      // ------------------------------------------------------------------------
    end else if (engine && !room) begin
      read_req = 1'b1;
      read_blk = rd_blk_r[1];
    end else if (engine) begin
      decide        = 1'b1;
      released_step = 1'b1;
      if (run_on) begin
        phase_nxt = PH_RUN;
        read_req  = 1'b1;
        read_blk  = rd_blk_r[1] + 1'b1;
      end else if (eng_moving && eng_next[BLK_W]) begin
        read_req = 1'b1;
        read_blk = eng_next[BLK_W-1:0];
      end
      if (!read_req) begin
        // Moves are over: the frame that moved the window is decided again
        if (is_frame && !dir_done_r) begin
          final_nxt = 1'b1;
          phase_nxt = PH_WAIT;
          read_req  = 1'b1;
          read_blk  = blk_of(seq);
        end else begin
          done = 1'b1;
        end
      end
    end

    // ------------------------------------------------------------------------
    // Release of a block step: entry, start, page and first held frame
    // ------------------------------------------------------------------------
    // The find that follows the operation looks for the next first held
    // frame from the stepped block
    if (released_step) begin
      if (engine) begin
        st.start = to_target ? target_r : blk_start;
      end else if (!(is_frame && offset != '0)) begin
        st.start = blk_start;
      end
      if (released_any) begin
        rel_push     = 1'b1;
        released_now = 1'b1;
        st.last_out  = blk_last_out;
        st.mapped    = mapped_after;
        st.first     = (mapped_after == '0) ? FIRST_NONE : FIRST_SEARCH;
        st.first_sn  = {blk_in, POS_W'(1)};
        find         = 1'b1;
      end
    end

    // ------------------------------------------------------------------------
    // Hold, inside the window or after a move on the frame's page
    // ------------------------------------------------------------------------
    if (hold) begin
      slot_take = op.kind == OP_MPDU;
      page_take = need_page;
      dw_en     = 1'b1;

      // A move that empties the frame's page keeps it for the hold
      st.mapped[pg_idx] = 1'b1;
      if (need_page) begin
        st.page[pg_idx] = i_page;
      end

      // Before the first held frame, or before the block that a search found
      // ahead of the start. Any other search is left to its find, which sees
      // the hold. The distances are taken from the start as read, which
      // orders the frames as a start moved in this cycle does.
      hold_gap = st_in.first_sn - st_in.start;
      if (st.first == FIRST_NONE
          || (!released_now && (st_in.first != FIRST_SEARCH || search_found)
              && offset < hold_gap)) begin
        st.first      = FIRST_KNOWN;
        st.first_sn   = seq;
        st.first_time = hold_time;
      end
      if (!st.sweep) begin
        st.sweep   = 1'b1;
        sweep_push = 1'b1;
      end
    end
    free_page = released_step && released_any && empty && !dw_en;

    // A wait reads the page of the frame again, so that the retry decides
    // on data as fresh as a first cycle's
    if (wait_now) begin
      read_req = 1'b1;
      read_blk = blk_of(seq);
    end

    // ------------------------------------------------------------------------
    // End of an operation
    // ------------------------------------------------------------------------
    if (done) begin
      if (find && !follow_push && st.first == FIRST_SEARCH) begin
        follow_push     = 1'b1;
        follow.kind     = OP_FIND;
        follow.sess     = op.sess;
        follow.desc.seq = st.first_sn;
      end
      // The check or the skip that holds the session's place in the sweep
      // pushes it back while it holds frames
      if (op.kind == OP_CHECK && (!op.pass || op.last) && !(follow_push && follow.last)) begin
        if (st.mapped != '0) begin
          sweep_push = 1'b1;
        end else begin
          st.sweep = 1'b0;
        end
      end
      if (op.kind == OP_DEL) begin
        st.agr   = 1'b0;
        st.first = FIRST_NONE;
      end
      cmd_done = (op.kind == OP_ADD || op.kind == OP_DEL) && op.last;
    end
  end

  // ==========================================================================
  // Operations beside the engine
  // ==========================================================================

  // The sessions of the engine and of the queued operation are locked,
  // because their states are held as copies. An operation that needs the
  // engine while it is taken parks, and so do frames, BlockAckReqs and
  // commands of a parked session, so that they keep their session's order.
  // Commands park while the engine works or anything is parked, so that a
  // command ends after those before it. Sweep checks, finds and time
  // operations never park and skips park only to wait for the engine,
  // because they decide on the state they read, and a parked operation
  // reads its state again when its copy is issued. While anything
  // is parked, only a copy may take the engine, apart from a wait of a
  // session with nothing parked, which needs no order.
  logic locked;
  logic ordered;
  logic command;
  logic copy;
  logic stale;
  logic replay;
  logic blocked;
  logic free_engine;
  logic free_next;
  logic single;
  logic go;
  logic start;
  logic aside;
  logic requeue;
  logic recheck;
  logic queue;
  logic retry;
  logic park;
  logic fail;
  logic split;
  op_t  carry;
  logic act;
  logic fin;
  logic eng_done;
  logic eng_upd;

  assign locked      = busy_r && (i_e_op.sess == eng_op_r.sess
                                || (next_r && i_e_op.sess == next_op_r.sess));
  assign command     = i_e_op.kind == OP_ADD || i_e_op.kind == OP_DEL;
  assign ordered     = i_e_op.kind == OP_MPDU || i_e_op.kind == OP_GRP
                     || i_e_op.kind == OP_BAR || command;
  assign copy        = i_e_op.replay;
  assign stale       = copy && i_stale;
  assign replay      = copy && !i_stale;
  assign blocked     = locked
                     || (ordered && !copy && (i_parked || (command && (busy_r || i_park_busy))));
  assign free_engine = !busy_r && (replay || !i_park_busy || (wait_now && !i_parked));
  assign free_next   = busy_r && !next_r && (replay || !i_park_busy);
  assign single      = done && !command;
  assign aside       = i_e_op.kind == OP_TIME || i_e_op.kind == OP_FIND
                     || (i_e_op.kind == OP_CHECK && i_e_op.pass);

  // A copy that finds the engine taken is refused and keeps its place at the
  // head of the queue, and the copies issued after it are dropped
  assign go          = eng_ctx || (pipe && !stale && !blocked && (free_engine || single));
  assign start       = pipe && go && !busy_r && !done;
  assign recheck     = pipe && !go && !copy && i_e_op.kind == OP_CHECK && !i_e_op.pass;
  assign queue       = pipe && !go && !stale && !recheck && !blocked && free_next
                     && !(wait_now && !replay)
                     && i_e_op.kind != OP_TIME && i_e_op.kind != OP_FIND;
  assign requeue     = pipe && !go && !copy && !recheck && !queue && aside
                     && (locked || wait_now || i_e_op.kind != OP_CHECK);
  assign retry       = pipe && !go && !copy && !recheck && !queue && !requeue && !blocked
                     && wait_now;
  assign park        = pipe && !go && !copy && !recheck && !queue && !requeue && !retry;
  assign fail        = pipe && replay && !go && !queue;

  // A frame at its window start whose run goes on into the next block is
  // decided at once when the engine cannot be started for it, and only the
  // rest of the run is queued or parked, as a skip from the new start. The
  // session then counts as parked or locked, so its later operations still
  // come after the run. A copy splits only when it can queue, because a
  // parked rest would go behind the session's later entries.
  assign split       = pipe && run_after && !stale && !blocked && !free_engine
                     && (free_next || !copy);

  always_comb begin
    carry          = '0;
    carry.kind     = OP_CHECK;
    carry.sess     = i_e_op.sess;
    carry.desc.seq = {blk_of(i_e_op.desc.seq) + 1'b1, {POS_W{1'b0}}};
    carry.run      = 1'b1;
    carry.pass     = 1'b1;
  end

  // A parked rest of a run may find nothing left to release, so the find
  // that the frame's own release needs goes out with the frame. A queued
  // rest always releases and queues the find itself, because its session is
  // locked until then.
  logic split_find;
  op_t  split_follow;

  assign split_find = split && !free_next && find && st.first == FIRST_SEARCH;

  always_comb begin
    split_follow          = '0;
    split_follow.kind     = OP_FIND;
    split_follow.sess     = i_e_op.sess;
    split_follow.desc.seq = st.first_sn;
  end

  assign act         = decide && (go || split);
  assign fin         = (done && go) || split;
  assign eng_done    = eng_ctx && done;
  assign eng_upd     = start || eng_ctx;

  // Park mark
  // A parked operation is marked when it would need the engine with room in
  // the delivery queues and a slot and page on offer. A frame that waits is
  // not decided, so its mark is taken from the page as read by the one-cycle
  // rules of the decide stage. Marking every waiting frame would issue the
  // copies of a backpressure one at a time.
  logic one_cycle;
  logic park_alone;

  assign one_cycle  = plain || offset[SN_W-1] || (offset == '0 && !start_run_on)
                    || (offset != '0 && offset < SN_W'(win)) || move_one;
  assign park_alone = !done && !(wait_now && is_frame && one_cycle);

  // An operation that starts the engine leaves the buffer, and the engine
  // keeps its entry counted until it is done. An operation that waits for
  // room while the engine works is issued again with those behind it,
  // rather than queued behind another session's move.
  assign o_retire      = pipe && !retry;
  assign o_flush       = retry;
  assign o_hold        = busy_r && refused_r == ($clog2(ENG_WAIT) + 1)'(ENG_WAIT - 1);
  assign o_engine      = busy_r;
  assign o_queued      = next_r;
  assign o_park        = park;
  assign o_park_op     = split ? carry : i_e_op;
  assign o_park_alone  = park_alone;
  assign o_copy        = pipe && copy;
  assign o_place       = pipe && replay && (go || queue);
  assign o_fail        = fail;

  // Copies are issued while the engine has room for the oldest one
  assign o_replay_ok   = !next_r && (!busy_r || i_park_head_sess != eng_op_r.sess);

  // Reservations go back at the write stage, one cycle after the decision
  // that disposes of the record. A slot or page taken by that decision is
  // counted both as taken and as reserved for that cycle, which only delays
  // a reservation. Releasing in the cycle of the take would put the whole
  // decision on the path to the input unit's counters.
  assign o_slot_take = slot_take && act;
  assign o_page_take = page_take && act;

  // ==========================================================================
  // Page read stream
  // ==========================================================================

  // The engine reads ahead along the blocks it will most likely step on: the
  // next mapped block toward the target, then the mapped blocks that a run
  // would continue into. A step that finds
  // its block already read takes one cycle. When it needs another block,
  // that block is read first and the stream goes on from there. A read
  // waits for a cycle with no operation at C. After ENG_WAIT refused
  // cycles, issue pauses for one cycle to leave C empty for the engine.
  logic [BLK_W-1:0] start_blk;
  logic             need_flight;
  logic             issue_need;
  logic [  BLK_W:0] predicted;
  logic             want;
  logic             issue;
  logic [BLK_W-1:0] issue_blk;

  assign start_blk = blk_of(eng_st_r.start);
  assign need_flight = (rd_pipe_r[0] && rd_blk_r[0] == need_blk_r)
                     || (rd_pipe_r[1] && rd_blk_r[1] == need_blk_r);
  assign issue_need = need_r && !need_flight;

  always_comb begin
    predicted = '0;
    case (phase_r)
      PH_MOVE: begin
        if ((last_blk_r - start_blk) < (blk_of(target_r) - start_blk)) begin
          predicted = next_mapped(eng_st_r.mapped, last_blk_r, blk_of(target_r));
        end else begin
          predicted = {eng_st_r.mapped[idx_of(last_blk_r+1'b1)], last_blk_r + 1'b1};
        end
      end
      PH_RUN:  predicted = {eng_st_r.mapped[idx_of(last_blk_r+1'b1)], last_blk_r + 1'b1};
      default: predicted = '0;
    endcase
  end

  assign want          = busy_r && (issue_need || predicted[BLK_W]);
  assign issue         = want && !i_c_busy;
  assign issue_blk     = issue_need ? need_blk_r : predicted[BLK_W-1:0];

  assign o_eng_rd_en   = issue && eng_st_r.mapped[idx_of(issue_blk)];
  assign o_eng_rd_page = eng_st_r.page[idx_of(issue_blk)];

  // ==========================================================================
  // Engine registers
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r     <= 1'b0;
      phase_r    <= PH_WAIT;
      dir_done_r <= 1'b0;
      final_r    <= 1'b0;
      find_r     <= 1'b0;
      need_r     <= 1'b0;
      rd_pipe_r  <= '0;
      refused_r  <= '0;
      next_r     <= 1'b0;
    end else begin
      busy_r    <= start || (busy_r && !(eng_done && !next_r));
      need_r    <= (read_req && eng_upd) || (need_r && !arrive && !eng_done)
                 || (eng_done && next_r);
      // Reads still in flight when an operation ends belong to its session,
      // so they are dropped before the next operation can take them as its own
      rd_pipe_r <= eng_done ? 2'b00 : {rd_pipe_r[0], issue};
      if (!(want && i_c_busy)) begin
        refused_r <= '0;
      end else if (refused_r != ($clog2(ENG_WAIT) + 1)'(ENG_WAIT)) begin
        refused_r <= refused_r + 1'b1;
      end
      next_r    <= (next_r || queue) && !eng_done;
      if (eng_done && next_r) begin
        find_r     <= 1'b0;
        dir_done_r <= 1'b0;
        final_r    <= 1'b0;
        phase_r    <= PH_WAIT;
      end else if (eng_upd) begin
        find_r     <= find;
        dir_done_r <= dir_done_nxt;
        final_r    <= final_nxt;
        phase_r    <= wait_now ? PH_WAIT : phase_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    // The queued operation starts like a retry after a wait: its page is
    // read and its first decision is taken on arrival
    if (queue) begin
      next_op_r <= split ? carry : i_e_op;
      next_st_r <= split ? res.st : st_in;
    end
    if (start) begin
      eng_op_r <= i_e_op;
    end else if (eng_done && next_r) begin
      eng_op_r <= next_op_r;
    end
    if (eng_done && next_r) begin
      eng_st_r <= next_st_r;
    end else if (eng_upd) begin
      eng_st_r <= res.st;
      target_r <= target_nxt;
    end
    if (eng_done && next_r) begin
      need_blk_r <= blk_of(next_op_r.desc.seq);
    end else if (read_req && eng_upd) begin
      need_blk_r <= read_blk;
    end
    if (issue) begin
      last_blk_r <= issue_blk;
    end
    rd_blk_r[0]    <= issue_blk;
    rd_blk_r[1]    <= rd_blk_r[0];
    rd_page_r[0]   <= eng_st_r.page[idx_of(issue_blk)];
    rd_page_r[1]   <= rd_page_r[0];
    rd_mapped_r[0] <= eng_st_r.mapped[idx_of(issue_blk)];
    rd_mapped_r[1] <= rd_mapped_r[0];
  end

  // ==========================================================================
  // Write stage and history
  // ==========================================================================

  always_comb begin
    res           = '0;
    res.valid     = act;
    res.sess      = op.sess;
    res.st        = st;
    res.mw_en     = dw_en || (released_step && released_any);
    res.mw_idx    = pg_idx;
    res.mw_page   = need_page && dw_en ? i_page : page_now;
    res.mw_mapped = !free_page;
    res.mw_mask   = dw_en ? ((released_step ? mask_after : mask_now) | (PAGE_POS'(1) << pos_of(seq)))
                  : mask_after;
    res.pw_en     = dw_en;
    res.pw_idx    = pg_idx;
    res.pw_page   = res.mw_page;
    res.pw_pos    = pos_of(seq);
    res.pw_slot   = (op.kind == OP_GRP) ? op.slot : i_slot;
    if (res.mw_en) begin
      res.st.front[pg_idx] = res.mw_mapped && res.mw_mask[0];
    end
  end

  logic               f_dw_r;
  logic  [SLOT_W-1:0] f_dw_slot_r;
  desc_t              f_dw_desc_r;
  logic  [TIME_W-1:0] f_dw_time_r;
  logic               f_free_r;
  logic  [PAGE_W-1:0] f_free_page_r;
  logic               f_dir_r;
  dir_t               f_dir_data_r;
  logic               f_rel_r;
  rel_t               f_rel_data_r;
  logic               f_follow_r;
  op_t                f_follow_data_r;
  logic               f_sweep_r;
  logic               f_cmd_done_r;
  logic               f_slot_rel_r;
  logic               f_page_rel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_r.valid    <= 1'b0;
      hist1_r.valid <= 1'b0;
      hist2_r.valid <= 1'b0;
      f_dw_r        <= 1'b0;
      f_free_r      <= 1'b0;
      f_dir_r       <= 1'b0;
      f_rel_r       <= 1'b0;
      f_follow_r    <= 1'b0;
      f_sweep_r     <= 1'b0;
      f_cmd_done_r  <= 1'b0;
      f_slot_rel_r  <= 1'b0;
      f_page_rel_r  <= 1'b0;
    end else begin
      wr_r         <= res;
      hist1_r      <= wr_r;
      hist2_r      <= hist1_r;
      f_dw_r       <= act && dw_en;
      f_free_r     <= act && free_page;
      f_dir_r      <= act && dir_push;
      f_rel_r      <= act && rel_push;
      f_follow_r   <= ((act || recheck) && follow_push) || requeue || split_find;
      f_sweep_r    <= (act && sweep_push) || (recheck && !follow_push);
      f_cmd_done_r <= act && cmd_done;
      f_slot_rel_r <= fin && op.resv && op.kind == OP_MPDU;
      f_page_rel_r <= fin && op.resv && is_frame;
    end
  end

  always_ff @(posedge i_clk) begin
    f_dw_slot_r            <= (op.kind == OP_GRP) ? op.slot : i_slot;
    f_dw_desc_r            <= op.desc;
    f_dw_time_r            <= hold_time;
    f_free_page_r          <= page_now;
    f_dir_data_r           <= dir;
    f_rel_data_r.sess      <= op.sess;
    f_rel_data_r.status    <= op.flush ? ST_FLUSHED : ST_DELIVERED;
    f_rel_data_r.expect_sn <= last_in;
    f_rel_data_r.mask      <= released;
    f_rel_data_r.slots     <= slots_fwd;
    f_follow_data_r        <= requeue ? i_e_op : (split_find ? split_follow : follow);
  end

  assign o_wr              = wr_r;
  assign o_hist1           = hist1_r;
  assign o_hist2           = hist2_r;
  assign o_dw_valid        = f_dw_r;
  assign o_dw_slot         = f_dw_slot_r;
  assign o_dw_desc         = f_dw_desc_r;
  assign o_dw_time         = f_dw_time_r;
  assign o_page_free_valid = f_free_r;
  assign o_page_free       = f_free_page_r;
  assign o_dir_push        = f_dir_r;
  assign o_dir             = f_dir_data_r;
  assign o_rel_push        = f_rel_r;
  assign o_rel             = f_rel_data_r;
  assign o_follow_valid    = f_follow_r;
  assign o_follow          = f_follow_data_r;
  assign o_sweep_push      = f_sweep_r;
  assign o_sweep_sess      = wr_r.sess;
  assign o_cmd_done        = f_cmd_done_r;
  assign o_slot_resv_rel   = f_slot_rel_r;
  assign o_page_resv_rel   = f_page_rel_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_slot_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slot_take |-> i_slot_valid)
  else $error("aud_rx_reo_step: slot taken without an offer");

  a_page_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_page_take |-> i_page_valid)
  else $error("aud_rx_reo_step: page taken without an offer");

  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act && released_step |-> (released & ~mask_now) == '0)
  else $error("aud_rx_reo_step: release of a position not held");

  a_free_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act && free_page |-> mapped_now && mask_after == '0)
  else $error("aud_rx_reo_step: page freed with positions held");

  a_hold_free_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act && dw_en |-> !(released_step ? mask_after[pos_of(seq)] : held))
  else $error("aud_rx_reo_step: hold on a held position");

  a_move_lands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act && (first || redo) && is_frame && !plain && !offset[SN_W-1] && offset >= SN_W'(win)
      && move_one |-> SN_W'(seq - move_to) < SN_W'(win))
  else $error("aud_rx_reo_step: frame moved in one cycle lands outside the window");

  a_skip_releases :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act && (first || redo) && is_skip && released_step |-> released_any)
  else $error("aud_rx_reo_step: skip released nothing");

  // A find ends the search or names a mapped block ahead of the start, and
  // leaves none only when nothing is mapped
  a_find_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act && op.kind == OP_FIND && st_in.first == FIRST_SEARCH && st_in.first_sn == seq
      |-> (first_kind == FIRST_NONE) == (st_in.mapped == '0)
          && (!search_found || first_kind == FIRST_PENDING)
          && (first_kind != FIRST_SEARCH
              || BLK_W'(blk_of(first_sn) - blk_of(st_in.start)) < BLK_W'(MAP_ENT)))
  else $error("aud_rx_reo_step: find left the first held frame undetermined");

  // The start only moves forward by less than half the sequence space
  a_start_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act && st.agr && st_in.agr && op.kind != OP_ADD |-> !(SN_W'(st.start - st_in.start) >= SN_W'(SN_HALF)))
  else $error("aud_rx_reo_step: window start moved back");

  a_target_after :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act && (first || redo) && phase_nxt == PH_MOVE && !done
      |-> SN_W'(target_nxt - st_in.start) < SN_W'(SN_HALF) && target_nxt != st_in.start)
  else $error("aud_rx_reo_step: move target not after the start");

  // A page read that missed a change of the map must be covered by forwarding
  a_page_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (first && go && st_in.agr && (is_frame || aside) || engine || redo) && mapped_now && !fwd_hit
      |-> pg_rd_mapped && pg_rd_page == page_now)
  else $error("aud_rx_reo_step: page read is stale and nothing forwards it");

  // The front bits follow the page masks, and only mapped entries have one
  a_front_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (first && (go || split) && st_in.agr && (is_frame || aside) || engine || redo) && mapped_now
      |-> st_in.front[pg_idx] == mask_now[0])
  else $error("aud_rx_reo_step: front bit differs from the page");

  a_front_mapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act |-> (res.st.front & ~res.st.mapped) == '0)
  else $error("aud_rx_reo_step: front bit of an entry not in use");

  a_rest_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act && (first || redo) && op.kind == OP_CHECK && op.run && st_in.agr && st_in.start == seq
      |-> held)
  else $error("aud_rx_reo_step: rest of a run finds its start not held");

  a_split_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      split |-> act && dir_push && !done && (queue || park))
  else $error("aud_rx_reo_step: frame split from its run without its own decision");

  a_frame_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      redo && final_r && st_in.agr |-> offset < SN_W'(win))
  else $error("aud_rx_reo_step: moved frame outside the window");

  a_time_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first && op.kind == OP_TIME |-> done)
  else $error("aud_rx_reo_step: time operation held back");

  // Operations beside the engine
  a_locked_not_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pipe && locked |-> !act && !o_slot_take && !o_page_take)
  else $error("aud_rx_reo_step: operation of the engine's session decided while it works");

  a_one_decider :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pipe && busy_r && arrive))
  else $error("aud_rx_reo_step: engine step and operation at the decide stage in one cycle");

  a_beside_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pipe && busy_r && go |-> done && !read_req && !wait_now)
  else $error("aud_rx_reo_step: operation beside the engine needs more than one cycle");

  a_beside_no_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pipe && busy_r && go |-> op.kind != OP_ADD && op.kind != OP_DEL && !cmd_done)
  else $error("aud_rx_reo_step: command decided beside the engine");

  a_next_other :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      next_r |-> busy_r && next_op_r.sess != eng_op_r.sess)
  else $error("aud_rx_reo_step: queued operation of the engine's own session");

  a_queue_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue |-> !next_r && !locked)
  else $error("aud_rx_reo_step: operation queued over another");

  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pipe |-> $onehot({go, requeue, recheck, queue, retry, park, fail, stale}))
  else $error("aud_rx_reo_step: operation at the decide stage with no single outcome");

  a_park_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) park |-> ordered || is_skip)
  else $error("aud_rx_reo_step: operation parked that may not park");

  a_engine_free_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (start || queue) |-> replay || !i_park_busy || (start && wait_now && !i_parked))
  else $error("aud_rx_reo_step: engine taken past the park queue");

  a_engine_read_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> busy_r && !i_c_busy)
  else $error("aud_rx_reo_step: engine page read beside an operation at C");

  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(slot_take && free_page) && !(page_take && free_page))
  else $error("aud_rx_reo_step: act and free in one step");
`endif

endmodule
