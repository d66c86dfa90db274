// ============================================================================
// aud_agg_close.sv  Commit, record and close queue of a lane
// ============================================================================

module aud_agg_close
  import aud_pkg::*;
  import aud_agg_pkg::*;
#(
    parameter int RADIO       = 0,
    parameter int CLOSE_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Candidate
    input logic             i_drop,
    input logic             i_drop_check,
    input logic [STA_W-1:0] i_station,
    input logic [TID_W-1:0] i_tid,
    input logic [ AC_W-1:0] i_ac,
    input logic [TAG_W-1:0] i_tag,
    input logic [ SN_W-1:0] i_first_sn,

    // End of the read
    input logic                 i_read_end,
    input logic                 i_read_dropped,
    input close_e               i_close_kind,
    input ptr_t                 i_last_new,
    input logic   [MPDUN_W-1:0] i_sent_retries,
    input logic   [MPDUN_W-1:0] i_sent_fresh,

    // Reader state
    input logic   i_rd_owed,
    input logic   i_rd_mine,
    input logic   i_have_info,
    input queue_t i_rd_queue,
    input queue_t i_rd_open_queue,

    // Airtime result
    input logic             i_res_airtime,
    input logic [AIR_W-1:0] i_res,
    input logic             i_air_op,
    input logic             i_air_res,

    // Commit and record
    output logic       o_commit_valid,
    input  logic       i_commit_ready,
    output commit_t    o_commit,
    output logic       o_rec_valid,
    input  logic       i_rec_ready,
    output batch_rec_t o_rec,
    output logic       o_rec_pend,

    // Candidate close
    output logic     o_close_valid,
    input  logic     i_close_ready,
    output def_upd_t o_close,
    output logic     o_close_push,
    output logic     o_close_room
);

  localparam int CLOSE_W = $bits(def_upd_t);
  localparam int CCW = $clog2(CLOSE_DEPTH + 1);

  // Commit and record
  logic                     commit_pend_r;
  commit_t                  commit_r;
  logic                     rec_pend_r;
  batch_rec_t               rec_r;
  logic       [  AIR_W-1:0] estimate_r;

  // Close queue
  logic                     close_push;
  def_upd_t                 close_data;
  logic                     zero_close;
  logic                     air_close_r;
  logic       [  STA_W-1:0] air_sta_r;
  logic       [   AC_W-1:0] air_ac_r;
  logic                     close_full;
  logic                     close_empty;
  logic       [    CCW-1:0] close_count;
  logic       [CLOSE_W-1:0] close_head;

  // ==========================================================================
  // Commit and record
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_pend_r <= 1'b0;
      rec_pend_r    <= 1'b0;
    end else begin
      if (i_read_end || i_read_dropped) begin
        commit_pend_r <= 1'b1;
      end else if (o_commit_valid && i_commit_ready) begin
        commit_pend_r <= 1'b0;
      end

      if (i_read_end || i_drop_check) begin
        rec_pend_r <= 1'b1;
      end else if (o_rec_valid && i_rec_ready) begin
        rec_pend_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read_end || i_read_dropped) begin
      commit_r       <= '0;
      commit_r.queue <= (i_read_dropped && !i_rd_mine) ? i_rd_open_queue : i_rd_queue;
      if (i_read_end) begin
        commit_r.retries  <= i_sent_retries;
        commit_r.fresh    <= i_sent_fresh;
        commit_r.last_new <= i_last_new;
      end
    end

    if (i_read_end || i_drop_check) begin
      rec_r          <= '0;
      rec_r.queue    <= {i_station, i_tid};
      rec_r.radio    <= RADIO_W'(RADIO);
      rec_r.ac       <= i_ac;
      rec_r.tag      <= i_tag;
      rec_r.first_sn <= i_first_sn;
      if (i_read_end) begin
        rec_r.retries <= i_sent_retries;
        rec_r.fresh   <= i_sent_fresh;
      end
    end

    if (i_read_end) begin
      air_sta_r <= i_station;
      air_ac_r  <= i_ac;
    end

    if (i_res_airtime) begin
      estimate_r <= i_res;
    end
  end

  // The buffer takes a commit only after the snapshot of its read
  assign o_commit_valid = commit_pend_r && i_rd_owed && i_have_info;
  assign o_commit       = commit_r;

  always_comb begin
    o_rec          = rec_r;
    o_rec.estimate = (rec_r.retries != '0 || rec_r.fresh != '0) ? estimate_r : '0;
  end
  assign o_rec_valid = rec_pend_r && !commit_pend_r && !i_air_op && !i_air_res;
  assign o_rec_pend  = rec_pend_r;

  // ==========================================================================
  // Close queue
  // ==========================================================================

  // The close of a sent batch is pushed with its airtime result, or waits in
  // air_close_r while a zero close is pushed in the same cycle.
  assign zero_close  = i_drop || (i_read_end && i_close_kind != CLOSE_SENT);
  assign close_push  = zero_close || air_close_r || i_res_airtime;

  always_comb begin
    close_data       = '0;
    close_data.radio = RADIO_W'(RADIO);
    if (zero_close) begin
      close_data.ac  = i_ac;
      close_data.sta = i_station;
    end else begin
      close_data.ac    = air_ac_r;
      close_data.sta   = air_sta_r;
      close_data.delta = air_close_r ? -estimate_r : -i_res;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      air_close_r <= 1'b0;
    end else if (i_res_airtime && zero_close) begin
      air_close_r <= 1'b1;
    end else if (!zero_close) begin
      air_close_r <= 1'b0;
    end
  end

  aud_fifo #(
      .DEPTH(CLOSE_DEPTH),
      .WIDTH(CLOSE_W)
  ) u_close_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (close_push),
      .i_data (close_data),
      .o_full (close_full),
      .i_pop  (o_close_valid && i_close_ready),
      .o_data (close_head),
      .o_empty(close_empty),
      .o_count(close_count)
  );

  assign o_close_valid = !close_empty;
  assign o_close       = def_upd_t'(close_head);
  assign o_close_push  = close_push;

  // Room for the next take
  assign o_close_room  = close_count <= CCW'(CLOSE_DEPTH - 3);

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close_push |-> !close_full)
  else $error("aud_agg_close: close queue overflow");

  a_commit_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_commit_valid && !i_commit_ready |=> o_commit_valid && $stable(
      o_commit
  ))
  else $error("aud_agg_close: commit changed before ready");

  a_rec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(
      o_rec
  ))
  else $error("aud_agg_close: record changed before ready");

  a_rec_after_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_valid |-> !o_commit_valid)
  else $error("aud_agg_close: record before its commit");

  a_no_expired_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_valid |-> o_rec.expired == '0)
  else $error("aud_agg_close: record releases expired frames");

  a_commit_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_end || i_read_dropped |-> !commit_pend_r)
  else $error("aud_agg_close: second commit while one is pending");

  a_rec_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_end || i_drop_check |-> !rec_pend_r)
  else $error("aud_agg_close: second record while one is pending");

  a_air_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_end && i_close_kind == CLOSE_SENT |-> !i_air_op && !i_air_res && !air_close_r)
  else $error("aud_agg_close: airtime of two batches at once");
`endif

endmodule
