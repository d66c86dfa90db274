// ============================================================================
// rx_reo_sweep_check.sv  Proof harness for the timeout sweep grants
// ============================================================================

module rx_reo_sweep_check
  import aud_rx_pkg::*;
  import aud_rx_reo_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [N_TID-1:0][TIME_W-1:0] i_timeout,

    // Records and completed groups
    input logic i_rec_valid,
    input rec_t i_rec,
    input logic i_grp_valid,
    input grp_t i_grp,

    // Decide stage and step engine
    input logic              i_retire,
    input logic              i_flush,
    input logic              i_hold,
    input logic              i_engine,
    input logic              i_queued,
    input logic              i_follow_valid,
    input op_t               i_follow,

    // Sweep pushes of the write stage
    input logic              i_push,
    input logic [SESS_W-1:0] i_push_sess
);

  localparam int SWEEP_AW   = $clog2(N_SESS);
  localparam int COUNT_W    = 5;
  localparam int BUDGET_W   = 7;
  localparam int BUDGET_MAX = 4 * N_SESS + 4;

  logic              rec_ready;
  logic              grp_ready;
  logic              check_valid;
  logic              check_timed;
  logic              check_ready;
  logic [SESS_W-1:0] check_sess;
  logic              issue_valid;
  op_t               issue_op;

  aud_rx_reo_issue u_issue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_init_done   (1'b1),
      .i_rec_valid   (i_rec_valid),
      .o_rec_ready   (rec_ready),
      .i_rec         (i_rec),
      .i_grp_valid   (i_grp_valid),
      .o_grp_ready   (grp_ready),
      .i_grp         (i_grp),
      .i_check_valid (check_valid),
      .i_check_timed (check_timed),
      .o_check_ready (check_ready),
      .i_check_sess  (check_sess),
      .i_follow_valid(i_follow_valid),
      .i_follow      (i_follow),
      .i_replay_valid(1'b0),
      .i_replay_op   ('0),
      .o_replay_take (),
      .i_park_count  ('0),
      .i_retire      (i_retire),
      .i_flush       (i_flush),
      .i_hold        (i_hold),
      .i_engine      (i_engine),
      .i_queued      (i_queued),
      .o_issue_valid (issue_valid),
      .o_issue_op    (issue_op)
  );

  aud_rx_reo_sweep u_sweep (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_timeout    (i_timeout),
      .i_push       (i_push),
      .i_push_sess  (i_push_sess),
      .o_check_valid(check_valid),
      .o_check_timed(check_timed),
      .i_check_ready(check_ready),
      .o_check_sess (check_sess)
  );

  // ==========================================================================
  // Sessions in the sweep
  // ==========================================================================

  // A session is pushed by its first hold or by the end of its check, so it
  // has one token from the push until its check operation leaves the buffer:
  // in the FIFO, on the way out of it, at the output or in the buffer. A
  // check that queues a skip hands the token to it (last set), and a check
  // or skip put back at the tail of the buffer keeps it.
  op_t               head_op;
  logic              room;
  logic [N_SESS-1:0] token_r;
  logic              head_token;
  logic              follow_token;
  logic              handed_r;
  logic [SESS_W-1:0] handed_sess_r;

  assign head_op      = u_issue.entry_r[u_issue.head_r];
  assign room         = u_issue.room;
  assign head_token   = head_op.kind == OP_CHECK && (!head_op.pass || head_op.last);
  assign follow_token = i_follow_valid && i_follow.kind == OP_CHECK
      && (!i_follow.pass || i_follow.last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      token_r  <= '0;
      handed_r <= 1'b0;
    end else begin
      handed_r      <= i_retire && head_token;
      handed_sess_r <= head_op.sess;
      for (int s = 0; s < N_SESS; s++) begin
        if ((i_push && i_push_sess == SESS_W'(s))
            || (follow_token && i_follow.sess == SESS_W'(s))) begin
          token_r[s] <= 1'b1;
        end else if (i_retire && head_token && head_op.sess == SESS_W'(s)) begin
          token_r[s] <= 1'b0;
        end
      end
    end
  end

  // Copies of each session, and the number of FIFO entries ahead of each
  logic [N_SESS-1:0][COUNT_W-1:0] copies;
  logic [N_SESS-1:0][COUNT_W-1:0] fifo_ahead;
  logic [N_SESS-1:0]              in_fifo;
  logic                           tokens_ok;

  always_comb begin
    logic [SESS_W-1:0] entry_sess;
    op_t               entry;
    for (int s = 0; s < N_SESS; s++) begin
      copies[s]     = COUNT_W'(u_sweep.out_valid_r && u_sweep.out_sess_r == SESS_W'(s));
      copies[s]    += COUNT_W'(u_sweep.fetch_r[0]
          && u_sweep.u_fifo.g_flops.read_data_r == SESS_W'(s));
      copies[s]    += COUNT_W'(u_sweep.fetch_r[1] && u_sweep.rd_data == SESS_W'(s));
      in_fifo[s]    = 1'b0;
      fifo_ahead[s] = '0;
      for (int i = N_SESS - 1; i >= 0; i--) begin
        entry_sess = u_sweep.u_fifo.g_flops.mem[SWEEP_AW'(u_sweep.rd_ptr_r + SESS_W'(i))];
        if (i < 32'(u_sweep.count_r) && entry_sess == SESS_W'(s)) begin
          copies[s]    += 1'b1;
          in_fifo[s]    = 1'b1;
          fifo_ahead[s] = COUNT_W'(i);
        end
      end
      for (int i = 0; i < OPBUF_DEPTH; i++) begin
        entry = u_issue.entry_r[OPBUF_W'(u_issue.head_r + OPBUF_W'(i))];
        copies[s] += COUNT_W'(i < 32'(u_issue.count_r) && entry.kind == OP_CHECK
            && (!entry.pass || entry.last) && entry.sess == SESS_W'(s));
      end
    end

    // every session in the sweep belongs to the job's station
    tokens_ok = (!u_sweep.out_valid_r || 32'(u_sweep.out_sess_r) < N_SESS)
        && (!u_sweep.fetch_r[0] || 32'(u_sweep.u_fifo.g_flops.read_data_r) < N_SESS)
        && (!u_sweep.fetch_r[1] || 32'(u_sweep.rd_data) < N_SESS);
    for (int i = 0; i < N_SESS; i++) begin
      entry_sess = u_sweep.u_fifo.g_flops.mem[SWEEP_AW'(u_sweep.rd_ptr_r + SESS_W'(i))];
      tokens_ok &= i >= 32'(u_sweep.count_r) || 32'(entry_sess) < N_SESS;
    end
    for (int i = 0; i < OPBUF_DEPTH; i++) begin
      entry = u_issue.entry_r[OPBUF_W'(u_issue.head_r + OPBUF_W'(i))];
      tokens_ok &= i >= 32'(u_issue.count_r) || entry.kind != OP_CHECK
          || (entry.pass && !entry.last) || 32'(entry.sess) < N_SESS;
    end

    tokens_ok &= 32'(u_sweep.count_r) <= N_SESS
        && SWEEP_AW'(u_sweep.wr_ptr_r - u_sweep.rd_ptr_r) == SWEEP_AW'(u_sweep.count_r)
        && !(u_sweep.fetch_r[0] && u_sweep.fetch_r[1])
        && !(u_sweep.out_valid_r && u_sweep.fetch_r != '0)
        && 32'(u_issue.count_r) <= OPBUF_DEPTH && u_issue.issued_r <= u_issue.count_r
        && OPBUF_W'(u_issue.tail_r - u_issue.head_r) == OPBUF_W'(u_issue.count_r);
    for (int s = 0; s < N_SESS; s++) begin
      tokens_ok &= copies[s] == COUNT_W'(token_r[s]);
    end
  end

  // A fetch starts no earlier than the cycle after a grant, so the output
  // is three cycles past the last grant when it turns valid
  logic cadence_ok;

  assign cadence_ok = (!u_sweep.fetch_r[0] || u_issue.check_wait_r >= 1)
      && (!u_sweep.fetch_r[1] || u_issue.check_wait_r >= 2)
      && (!u_sweep.out_valid_r || u_issue.check_wait_r >= 3);

  // ==========================================================================
  // Grant bound
  // ==========================================================================

  // A timed check at the output leaves in a cycle with buffer room, and an
  // untimed one in any cycle without a push. Every other cycle of the output
  // is a stall. A session pushed with k sessions ahead of it gets a budget of
  // 4 x (k + 1) cycles that are not stalls, and the cycles that it still
  // needs never exceed what is left.
  logic                            stall;
  logic [N_SESS-1:0]               timed;
  logic [N_SESS-1:0]               active_r;
  logic [N_SESS-1:0][BUDGET_W-1:0] budget_r;
  logic [N_SESS-1:0][BUDGET_W-1:0] need;
  logic [COUNT_W-1:0]              push_ahead;
  logic [BUDGET_W-1:0]             lead;
  logic                            budget_ok;
  logic                            grant_ok;

  assign stall = u_sweep.out_valid_r
      && (check_timed ? !room : (i_push && !check_ready));
  assign push_ahead = COUNT_W'(u_sweep.count_r) + COUNT_W'(u_sweep.fetch_r[0])
      + COUNT_W'(u_sweep.fetch_r[1]) + COUNT_W'(u_sweep.out_valid_r);

  // Cycles until the output can take the next fetch
  always_comb begin
    if (u_sweep.out_valid_r) begin
      lead = BUDGET_W'(1);
    end else if (u_sweep.fetch_r[1]) begin
      lead = BUDGET_W'(2);
    end else if (u_sweep.fetch_r[0]) begin
      lead = BUDGET_W'(3);
    end else begin
      lead = '0;
    end
  end

  always_comb begin
    budget_ok = 1'b1;
    for (int s = 0; s < N_SESS; s++) begin
      timed[s] = i_timeout[s[TID_W-1:0]] != '0;
      if (u_sweep.out_valid_r && u_sweep.out_sess_r == SESS_W'(s)) begin
        need[s] = '0;
      end else if (u_sweep.fetch_r[1] && u_sweep.rd_data == SESS_W'(s)) begin
        need[s] = BUDGET_W'(1);
      end else if (u_sweep.fetch_r[0] && u_sweep.u_fifo.g_flops.read_data_r == SESS_W'(s)) begin
        need[s] = BUDGET_W'(2);
      end else begin
        need[s] = lead + BUDGET_W'(4) * BUDGET_W'(fifo_ahead[s]) + BUDGET_W'(3);
      end
      if (active_r[s]) begin
        budget_ok &= timed[s] && 32'(budget_r[s]) <= BUDGET_MAX && budget_r[s] >= need[s]
            && (in_fifo[s] || need[s] <= BUDGET_W'(2));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= '0;
    end else begin
      for (int s = 0; s < N_SESS; s++) begin
        if (i_push && i_push_sess == SESS_W'(s)) begin
          active_r[s] <= timed[s];
          budget_r[s] <= BUDGET_W'(4) * BUDGET_W'(push_ahead) + BUDGET_W'(4) - BUDGET_W'(!stall);
        end else if (check_ready && check_sess == SESS_W'(s)) begin
          active_r[s] <= 1'b0;
        end else if (!stall) begin
          budget_r[s] <= budget_r[s] - 1'b1;
        end
      end
    end
  end

  // A timed check at the output is granted in every cycle with room
  assign grant_ok = !(u_sweep.out_valid_r && check_timed && room) || check_ready;

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic                         started_r = 1'b0;
  logic [N_TID-1:0][TIME_W-1:0] timeout_r;
  logic                         step_legal;
  logic                         follow_legal;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    timeout_r <= i_timeout;
  end

  // The decide stage retires or flushes only an issued operation and queues
  // an operation only beside the engine. A follow-up is a find, a time
  // operation, a skip or a check put back, and never overfills the buffer. A
  // follow-up takes a token only from the operation that held it and left
  // last cycle, which then does not push its session.
  assign step_legal = (!i_retire || u_issue.issued_r != '0)
      && (!i_flush || (u_issue.issued_r != '0 && !i_retire))
      && (!i_queued || i_engine);
  assign follow_legal = !i_follow_valid
      || ((i_follow.kind == OP_FIND || i_follow.kind == OP_TIME || i_follow.kind == OP_CHECK)
      && (32'(u_issue.count_r) < OPBUF_DEPTH || i_retire)
      && (!follow_token || (handed_r && i_follow.sess == handed_sess_r
      && !(i_push && i_push_sess == handed_sess_r))));

`ifdef FORMAL
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_timeout == timeout_r);
    end
    if (i_rst_n) begin
      assume (step_legal);
      assume (follow_legal);
      assume (!i_push || (32'(i_push_sess) < N_SESS && !token_r[i_push_sess]));
    end
  end

  // ==========================================================================
  // Properties for the solver
  // ==========================================================================

  always_comb begin
    if (i_rst_n && started_r) begin
      // sessions in the sweep once, and the pointers in step
      assert (tokens_ok);
      assert (cadence_ok);

      // grants
      assert (grant_ok);
      assert (budget_ok);
    end
  end
`endif

  // ==========================================================================
  // Environment and properties in simulation
  // ==========================================================================

`ifndef SYNTHESIS
  env_timeout_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) $stable(i_timeout));

  env_step_legal :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) step_legal);

  env_follow_legal :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) follow_legal);

  env_push_once :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push |-> 32'(i_push_sess) < N_SESS && !token_r[i_push_sess]);

  a_sweep_tokens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tokens_ok)
  else $error("rx_reo_sweep_check: a session is in the sweep other than once");

  a_sweep_cadence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cadence_ok)
  else $error("rx_reo_sweep_check: sweep output valid within three cycles of a grant");

  a_timed_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_ok)
  else $error("rx_reo_sweep_check: timed check of session %0d waits with room", check_sess);

  a_grant_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) budget_ok)
  else $error("rx_reo_sweep_check: a timed session overran its grant budget");
`endif

endmodule
