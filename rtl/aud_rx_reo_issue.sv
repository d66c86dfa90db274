// ============================================================================
// aud_rx_reo_issue.sv  Session pipeline arbitration and operation buffer
// ============================================================================

module aud_rx_reo_issue
  import aud_rx_pkg::*;
  import aud_rx_reo_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // Records, groups and sweep checks
    input  logic              i_rec_valid,
    output logic              o_rec_ready,
    input  rec_t              i_rec,
    input  logic              i_grp_valid,
    output logic              o_grp_ready,
    input  grp_t              i_grp,
    input  logic              i_check_valid,
    input  logic              i_check_timed,
    output logic              o_check_ready,
    input  logic [SESS_W-1:0] i_check_sess,

    // Follow-up operations from the write stage
    input logic i_follow_valid,
    input op_t  i_follow,

    // Head of the park queue
    input  logic            i_replay_valid,
    input  op_t             i_replay_op,
    output logic            o_replay_take,
    input  logic [PARK_W:0] i_park_count,

    // Decide stage
    input logic i_retire,
    input logic i_flush,
    input logic i_hold,
    input logic i_engine,
    input logic i_queued,

    // Issue to the read stage
    output logic o_issue_valid,
    output op_t  o_issue_op
);

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  logic                       room;
  logic                       park_room;
  logic                       grant_replay;
  logic                       grant_rec;
  logic                       grant_grp;
  logic                       grant_check;
  logic                       grp_first;
  logic [$clog2(CHECK_GAP):0] check_wait_r;
  logic                       check_due;
  logic [          TID_W-1:0] sta_tid_r;
  logic                       sta_del;
  logic                       rec_last;
  op_t                        rec_op;
  op_t                        grp_op;
  op_t                        check_op;
  op_t                        replay_op;
  op_t                        push_op;
  logic                       push;

  logic [          OPBUF_W:0] count_r;

  // An entry stays free for the follow-up of the operation that retires
  // this cycle, because the write stage pushes it one cycle later. The
  // operations in the engine and queued for it have left the buffer but
  // still count, because their follow-ups come when they are done.
  assign room = i_init_done
              && (count_r + (OPBUF_W + 1)'(i_engine) + (OPBUF_W + 1)'(i_queued))
                 < (OPBUF_W + 1)'(OPBUF_DEPTH - 1);

  // Every record or group in the buffer may still park, so together with
  // the queue they never outnumber its entries
  assign park_room = (PARK_W + 2)'(count_r) + (PARK_W + 2)'(i_park_count)
                   < (PARK_W + 2)'(PARK_DEPTH);
  assign check_due = i_check_valid && i_check_timed && (check_wait_r >= ($clog2(
      CHECK_GAP
  ) + 1)'(CHECK_GAP - 1));

  // ==========================================================================
  // Grants
  // ==========================================================================

  // Record and group by order stamp
  // A group goes first when its last fragment passed the input ahead of the
  // record, and a tie goes to the record. The input unit holds the stamps of
  // the two heads within 32 of each other, so the sign of the difference
  // orders them.
  logic [LASTS_W-1:0] stamp_diff;

  assign stamp_diff = i_grp.lasts - i_rec.lasts;
  assign grp_first  = stamp_diff[LASTS_W-1];

  always_comb begin
    grant_replay = 1'b0;
    grant_rec    = 1'b0;
    grant_grp    = 1'b0;
    grant_check  = 1'b0;
    if (room) begin
      if (check_due) begin
        grant_check = 1'b1;
      end else if (i_replay_valid) begin
        grant_replay = 1'b1;
      end else if (i_rec_valid && park_room
                   && (!i_grp_valid || !grp_first || sta_tid_r != '0)) begin
        grant_rec = 1'b1;
      end else if (i_grp_valid && park_room) begin
        grant_grp = 1'b1;
      end else if (i_check_valid) begin
        grant_check = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_wait_r <= '0;
    end else begin
      // Cycles since the last check, so a check fetched late still goes
      // out within CHECK_GAP of the one before
      if (grant_check) begin
        check_wait_r <= '0;
      end else if (check_wait_r < ($clog2(CHECK_GAP) + 1)'(CHECK_GAP - 1)) begin
        check_wait_r <= check_wait_r + 1'b1;
      end
    end
  end

  // A station delete is taken after its eighth session operation, and no
  // group comes between them
  assign sta_del  = i_rec.is_cmd && i_rec.cmd.op == CMD_STA_DEL;
  assign rec_last = !sta_del || (sta_tid_r == TID_W'(STA_OPS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sta_tid_r <= '0;
    end else if (grant_rec && sta_del) begin
      sta_tid_r <= rec_last ? '0 : sta_tid_r + 1'b1;
    end
  end

  assign o_rec_ready   = grant_rec && rec_last;
  assign o_grp_ready   = grant_grp;
  assign o_check_ready = grant_check;
  assign o_replay_take = grant_replay;

  // ==========================================================================
  // Operation records
  // ==========================================================================

  always_comb begin
    rec_op        = '0;
    rec_op.kind   = OP_MPDU;
    rec_op.sess   = sess_of(i_rec.desc.sta[STA_W-1:0], i_rec.desc.tid);
    rec_op.desc   = i_rec.desc;
    rec_op.pass   = i_rec.pass;
    rec_op.status = i_rec.status;
    rec_op.resv   = i_rec.resv;
    rec_op.last   = 1'b1;
    if (i_rec.is_bar) begin
      rec_op.kind = OP_BAR;
    end
    if (i_rec.is_cmd) begin
      rec_op.sess     = sess_of(i_rec.cmd.sta, i_rec.cmd.tid);
      rec_op.desc     = '0;
      rec_op.desc.seq = i_rec.cmd.ssn;
      rec_op.win      = i_rec.cmd.win;
      rec_op.pass     = 1'b0;
      rec_op.resv     = 1'b0;
      case (i_rec.cmd.op)
        CMD_AGR_ADD: rec_op.kind = OP_ADD;
        CMD_STA_DEL: begin
          rec_op.kind  = OP_DEL;
          rec_op.sess  = sess_of(i_rec.cmd.sta, sta_tid_r);
          rec_op.flush = 1'b1;
          rec_op.last  = rec_last;
        end
        default: rec_op.kind = OP_DEL;
      endcase
    end
  end

  always_comb begin
    grp_op      = '0;
    grp_op.kind = OP_GRP;
    grp_op.sess = sess_of(i_grp.desc.sta[STA_W-1:0], i_grp.desc.tid);
    grp_op.desc = i_grp.desc;
    grp_op.slot = i_grp.slot;
    grp_op.resv = i_grp.resv;
  end

  always_comb begin
    check_op      = '0;
    check_op.kind = OP_CHECK;
    check_op.sess = i_check_sess;
  end

  always_comb begin
    replay_op        = i_replay_op;
    replay_op.replay = 1'b1;
  end

  assign push    = grant_replay || grant_rec || grant_grp || grant_check;
  assign push_op = grant_check ? check_op
                 : (grant_replay ? replay_op : (grant_grp ? grp_op : rec_op));

  // ==========================================================================
  // Operation buffer
  // ==========================================================================

  // The head is the oldest operation not yet decided. Entries from the head
  // up to issued have been issued, and a flush cancels all of them so that
  // they read their state again when issue resumes.
  op_t                entry_r     [OPBUF_DEPTH];
  logic [OPBUF_W-1:0] head_r;
  logic [OPBUF_W-1:0] tail_r;
  logic [  OPBUF_W:0] issued_r;
  logic [OPBUF_W-1:0] tail_second;
  logic [  OPBUF_W:0] count_nxt;
  logic [  OPBUF_W:0] issued_nxt;
  logic               issue;

  assign issue         = !i_hold && (issued_r < count_r);
  assign o_issue_valid = issue;
  assign o_issue_op    = entry_r[head_r+OPBUF_W'(issued_r)];
  assign tail_second   = tail_r + OPBUF_W'(i_follow_valid);

  always_comb begin
    count_nxt  = count_r + (OPBUF_W + 1)'(push) + (OPBUF_W + 1)'(i_follow_valid)
               - (OPBUF_W + 1)'(i_retire);
    issued_nxt = issued_r + (OPBUF_W + 1)'(issue) - (OPBUF_W + 1)'(i_retire);
    if (i_flush) begin
      issued_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r   <= '0;
      tail_r   <= '0;
      count_r  <= '0;
      issued_r <= '0;
    end else begin
      head_r   <= head_r + OPBUF_W'(i_retire);
      tail_r   <= tail_second + OPBUF_W'(push);
      count_r  <= count_nxt;
      issued_r <= issued_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_follow_valid) begin
      entry_r[tail_r] <= i_follow;
    end
    if (push) begin
      entry_r[tail_second] <= push_op;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_rec_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rec_valid && !o_rec_ready |=> i_rec_valid && $stable(
      i_rec
  ))
  else $error("aud_rx_reo_issue: record changed before it was taken");

  a_grp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grp_valid && !o_grp_ready |=> i_grp_valid && $stable(
      i_grp
  ))
  else $error("aud_rx_reo_issue: group changed before it was taken");

  // The register unit refuses OP 0, so a command always names an operation
  a_cmd_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rec_valid && i_rec.is_cmd |-> i_rec.cmd.op != CMD_NONE)
  else $error("aud_rx_reo_issue: command without an operation");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r <= (OPBUF_W + 1)'(OPBUF_DEPTH) && issued_r <= count_r)
  else $error("aud_rx_reo_issue: buffer count out of range");

  a_follow_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_nxt <= (OPBUF_W + 1)'(OPBUF_DEPTH))
  else $error("aud_rx_reo_issue: follow-up finds the buffer full");

  a_retire_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_retire || issued_r != '0)
  else $error("aud_rx_reo_issue: retire of an operation never issued");

  a_flush_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_flush || (issued_r != '0 && !i_retire))
  else $error("aud_rx_reo_issue: flush without an operation at the decide stage");

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {grant_replay, grant_rec, grant_grp, grant_check}
  ))
  else $error("aud_rx_reo_issue: two sources granted");
`endif

endmodule
