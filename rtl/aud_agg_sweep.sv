// ============================================================================
// aud_agg_sweep.sv  Aging sweep over every station-TID queue
// ============================================================================

module aud_agg_sweep
  import aud_pkg::*;
  import aud_agg_pkg::*;
#(
    parameter int GAP = 64
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_init_done,
    input ac_cfg_t [N_AC-1:0] i_ac_cfg,
    input logic    [TS_W-1:0] i_now_tu,

    // Window open and batch record
    output logic       o_open_valid,
    input  logic       i_open_ready,
    output queue_t     o_open_queue,
    input  logic       i_open_rsp_valid,
    input  logic       i_open_ok,
    // The sweep sends no MPDU and needs only next_sn of the open.
    // verilator lint_off UNUSEDSIGNAL
    input  open_rsp_t  i_open_rsp,
    // verilator lint_on UNUSEDSIGNAL
    output logic       o_rec_valid,
    input  logic       i_rec_ready,
    output batch_rec_t o_rec,

    // Buffer reader
    output logic     o_rd_open_valid,
    input  logic     i_rd_open_ready,
    output queue_t   o_rd_open_queue,
    input  logic     i_rd_info_valid,
    input  rd_info_t i_rd_info,
    input  logic     i_rd_valid,
    output logic     o_rd_ready,
    input  rd_beat_t i_rd_beat,
    output logic     o_commit_valid,
    input  logic     i_commit_ready,
    output commit_t  o_commit,

    // Expired marks
    output logic  o_mark_valid,
    input  logic  i_mark_ready,
    output ptr_t  o_mark_ptr,
    output slot_t o_mark_slot
);

  localparam int GAP_W = $clog2(GAP + 1);

  typedef enum logic [2:0] {
    W_GAP     = 3'd0,
    W_OPEN    = 3'd1,
    W_RSP     = 3'd2,
    W_RD_OPEN = 3'd3,
    W_SCAN    = 3'd4,
    W_COMMIT  = 3'd5,
    W_REC     = 3'd6
  } sweep_state_e;

  sweep_state_e               state_r;
  logic         [  GAP_W-1:0] gap_r;
  queue_t                     queue_r;
  logic         [ LIFE_W-1:0] lifetime_r;
  logic         [   SN_W-1:0] next_sn_r;
  logic                       have_info_r;
  logic                       last_in_r;

  // Expired prefix
  logic                       in_prefix_r;
  logic         [MPDUN_W-1:0] used_retries_r;
  logic         [MPDUN_W-1:0] used_fresh_r;
  logic         [  EXP_W-1:0] expired_r;
  ptr_t                       last_new_r;

  // Beat stage
  logic                       beat_valid_r;
  ptr_t                       beat_ptr_r;
  logic                       beat_retry_r;
  slot_t                      beat_slot_r;
  logic         [   TS_W-1:0] age_r;
  logic                       overdue;
  logic                       expired;
  logic                       take;
  logic                       need_mark;
  logic                       beat_go;
  logic                       accept;
  logic                       scan_done;

  // ==========================================================================
  // Visit sequence
  // ==========================================================================

  assign o_open_valid    = (state_r == W_OPEN);
  assign o_open_queue    = queue_r;
  assign o_rd_open_valid = (state_r == W_RD_OPEN);
  assign o_rd_open_queue = queue_r;
  assign o_commit_valid  = (state_r == W_COMMIT) && !o_mark_valid;
  assign o_rec_valid     = (state_r == W_REC);

  assign scan_done       = (state_r == W_SCAN) && have_info_r && last_in_r && !beat_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= W_GAP;
      gap_r       <= GAP_W'(GAP);
      queue_r     <= '0;
      have_info_r <= 1'b0;
    end else begin
      case (state_r)
        W_GAP: begin
          if (gap_r != '0) begin
            gap_r <= gap_r - 1'b1;
          end else if (i_init_done) begin
            state_r <= W_OPEN;
          end
        end

        W_OPEN: begin
          if (i_open_ready) begin
            state_r <= W_RSP;
          end
        end

        W_RSP: begin
          if (i_open_rsp_valid) begin
            if (i_open_ok) begin
              state_r <= W_RD_OPEN;
            end else begin
              queue_r <= queue_r + 1'b1;
              gap_r   <= GAP_W'(GAP);
              state_r <= W_GAP;
            end
          end
        end

        W_RD_OPEN: begin
          have_info_r <= i_rd_info_valid;
          if (i_rd_open_ready) begin
            state_r <= W_SCAN;
          end
        end

        W_SCAN: begin
          if (i_rd_info_valid) begin
            have_info_r <= 1'b1;
          end
          if (scan_done) begin
            state_r <= W_COMMIT;
          end
        end

        W_COMMIT: begin
          if (o_commit_valid && i_commit_ready) begin
            state_r <= W_REC;
          end
        end

        W_REC: begin
          if (i_rec_ready) begin
            queue_r <= queue_r + 1'b1;
            gap_r   <= GAP_W'(GAP);
            state_r <= W_GAP;
          end
        end

        default: state_r <= W_GAP;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == W_OPEN) begin
      lifetime_r <= i_ac_cfg[tid_to_ac(queue_r[TID_W-1:0])].lifetime;
    end
    if (state_r == W_RSP && i_open_rsp_valid) begin
      next_sn_r <= i_open_rsp.next_sn;
    end
  end

  // ==========================================================================
  // Beat scan
  // ==========================================================================

  // An empty snapshot has no last beat, so the info marks the scan as ended.
  assign accept = i_rd_valid && o_rd_ready;
  assign o_rd_ready = (state_r == W_SCAN) && !last_in_r
                    && (!beat_valid_r || !(need_mark && o_mark_valid));

  assign overdue   = (beat_slot_r.cls == CLASS_DATA) && (lifetime_r != '0)
                   && (age_r > TS_W'(lifetime_r));
  assign expired = (beat_slot_r.cls == CLASS_DATA) && (beat_slot_r.expired || overdue);
  assign take = in_prefix_r && expired && (expired_r != EXP_W'(SWEEP_MAX));
  assign need_mark = !take && overdue && !beat_slot_r.expired;
  assign beat_go = beat_valid_r && !(need_mark && o_mark_valid && !i_mark_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else if (accept) begin
      beat_valid_r <= 1'b1;
    end else if (beat_go) begin
      beat_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      beat_ptr_r   <= i_rd_beat.ptr;
      beat_retry_r <= i_rd_beat.retry;
      beat_slot_r  <= i_rd_beat.slot;
      age_r        <= i_now_tu - i_rd_beat.slot.ts;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_prefix_r    <= 1'b1;
      used_retries_r <= '0;
      used_fresh_r   <= '0;
      expired_r      <= '0;
      last_new_r     <= '0;
      last_in_r      <= 1'b0;
    end else if (state_r == W_RD_OPEN) begin
      in_prefix_r    <= 1'b1;
      used_retries_r <= '0;
      used_fresh_r   <= '0;
      expired_r      <= '0;
      last_new_r     <= '0;
      last_in_r      <= i_rd_info_valid && i_rd_info.retries == '0 && i_rd_info.fresh == '0;
    end else begin
      if (i_rd_info_valid && i_rd_info.retries == '0 && i_rd_info.fresh == '0) begin
        last_in_r <= 1'b1;
      end
      if (accept && i_rd_beat.last) begin
        last_in_r <= 1'b1;
      end
      if (beat_go) begin
        if (take) begin
          expired_r <= expired_r + 1'b1;
          if (beat_retry_r) begin
            used_retries_r <= used_retries_r + 1'b1;
          end else begin
            used_fresh_r <= used_fresh_r + 1'b1;
            last_new_r   <= beat_ptr_r;
          end
        end else begin
          in_prefix_r <= 1'b0;
        end
      end
    end
  end

  // Mark register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_mark_valid <= 1'b0;
    end else if (beat_go && need_mark) begin
      o_mark_valid <= 1'b1;
    end else if (i_mark_ready) begin
      o_mark_valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_go && need_mark) begin
      o_mark_ptr          <= beat_ptr_r;
      o_mark_slot         <= beat_slot_r;
      o_mark_slot.expired <= 1'b1;
    end
  end

  // ==========================================================================
  // Commit and record
  // ==========================================================================

  always_comb begin
    o_commit          = '0;
    o_commit.queue    = queue_r;
    o_commit.retries  = used_retries_r;
    o_commit.fresh    = used_fresh_r;
    o_commit.last_new = last_new_r;

    o_rec             = '0;
    o_rec.queue       = queue_r;
    o_rec.sweep       = 1'b1;
    o_rec.ac          = tid_to_ac(queue_r[TID_W-1:0]);
    o_rec.expired     = expired_r;
    o_rec.first_sn    = next_sn_r;
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_open_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_open_valid && !i_open_ready |=> o_open_valid && $stable(
      o_open_queue
  ))
  else $error("aud_agg_sweep: open changed before ready");

  a_commit_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_commit_valid && !i_commit_ready |=> o_commit_valid && $stable(
      o_commit
  ))
  else $error("aud_agg_sweep: commit changed before ready");

  a_mark_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mark_valid && !i_mark_ready |=> o_mark_valid && $stable(
      {o_mark_ptr, o_mark_slot}
  ))
  else $error("aud_agg_sweep: mark changed before ready");

  a_mark_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mark_valid |-> state_r inside {W_SCAN, W_COMMIT})
  else $error("aud_agg_sweep: mark outside a held queue");

  a_prefix_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) expired_r <= EXP_W'(SWEEP_MAX))
  else $error("aud_agg_sweep: expired prefix over its bound");

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_open_rsp_valid |-> state_r == W_RSP)
  else $error("aud_agg_sweep: unexpected open response");

  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !last_in_r)
  else $error("aud_agg_sweep: beat after the last one");
`endif

endmodule
