// ============================================================================
// aud_bat_rx.sv  Completion input parser and bitmap buffer
// ============================================================================

module aud_bat_rx
  import aud_pkg::*;
  import aud_bat_pkg::*;
#(
    parameter int RADIO = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // Completion stream
    input  logic        i_tvalid,
    output logic        o_tready,
    input  logic [63:0] i_tdata,
    input  logic        i_tlast,

    // Lookup in the window state
    output logic                    o_match_valid,
    input  logic                    i_match_grant,
    output queue_t                  o_match_queue,
    output logic        [TAG_W-1:0] o_match_tag,
    input  logic                    i_match_done,
    input  logic                    i_match_ok,
    input  logic                    i_match_wait,
    input  batch_info_t             i_match_batch,
    input  logic        [ SN_W-1:0] i_match_next_sn,
    input  logic                    i_lane_end,

    // Walk job
    output logic                 o_job_valid,
    input  logic                 i_job_take,
    output rx_job_t              o_job,
    input  logic                 i_job_free,
    input  logic    [WORD_W-1:0] i_bitmap_word,
    output logic    [      63:0] o_bitmap_data,

    output logic o_proto_err
);

  typedef enum logic [2:0] {
    RX_HEADER,
    RX_BITMAP,
    RX_CHECK,
    RX_MATCH,
    RX_LOOKUP,
    RX_HOLD,
    RX_READY
  } rx_state_e;

  rx_state_e              state_r;
  rx_state_e              state_nxt;
  ba_hdr_t                header_r;
  ba_hdr_t                header_in;
  logic      [BMBEAT_W:0] count_r;
  logic                   bad_r;
  logic                   final_r;
  logic                   ended_r;
  logic      [      63:0] bitmap_r     [2*BEAT_MAX];
  logic                   fill_bank_r;
  logic                   walk_bank_r;
  logic      [       1:0] held_r;
  rx_job_t                job_r;
  logic                   error_nxt;
  logic                   beat;
  logic      [  SN_W-1:0] start_offset;
  logic                   start_bad;

  assign header_in    = ba_hdr_t'(i_tdata);
  // The bitmap has two banks, so the next completion is parsed and matched
  // while the walk of the previous one still reads its bank.
  assign o_tready     = i_init_done && (((state_r == RX_HEADER) && !held_r[fill_bank_r])
                                     || (state_r == RX_BITMAP));
  assign beat         = i_tvalid && o_tready;

  // Start SN past the batch, half-space rule against the SN after its last
  assign start_offset = header_r.ssn - i_match_next_sn;
  assign start_bad    = (start_offset != '0) && !start_offset[SN_W-1];

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  always_comb begin
    state_nxt = state_r;
    error_nxt = 1'b0;

    case (state_r)
      RX_HEADER: begin
        if (beat) begin
          state_nxt = i_tlast ? RX_CHECK : RX_BITMAP;
        end
      end

      RX_BITMAP: begin
        if (beat && i_tlast) begin
          state_nxt = RX_CHECK;
        end
      end

      RX_CHECK: begin
        if (bad_r) begin
          error_nxt = 1'b1;
          state_nxt = RX_HEADER;
        end else begin
          state_nxt = RX_MATCH;
        end
      end

      RX_MATCH: begin
        if (i_match_grant) begin
          state_nxt = RX_LOOKUP;
        end
      end

      RX_LOOKUP: begin
        if (i_match_done) begin
          if (i_match_ok) begin
            error_nxt = start_bad;
            state_nxt = RX_READY;
          end else if (i_match_wait && !final_r) begin
            state_nxt = (ended_r || i_lane_end) ? RX_MATCH : RX_HOLD;
          end else begin
            error_nxt = 1'b1;
            state_nxt = RX_HEADER;
          end
        end
      end

      RX_HOLD: begin
        if (i_lane_end) begin
          state_nxt = RX_MATCH;
        end
      end

      RX_READY: begin
        if (i_job_take) begin
          state_nxt = RX_HEADER;
        end
      end

      default: state_nxt = RX_HEADER;
    endcase
  end

  // A lookup that misses while the radio's lane holds an open is tried once
  // more after that open ends, because the completion may belong to it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= RX_HEADER;
      o_proto_err <= 1'b0;
      final_r     <= 1'b0;
      ended_r     <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      o_proto_err <= error_nxt;

      if (state_r == RX_CHECK) begin
        final_r <= 1'b0;
      end else if ((state_r == RX_LOOKUP) && i_match_done) begin
        final_r <= 1'b1;
      end

      if (i_lane_end) begin
        ended_r <= 1'b1;
      end else if (i_match_grant) begin
        ended_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Header, beat count and bitmap
  // ==========================================================================

  // A beat count over the maximum, or a tlast that disagrees with the header,
  // marks the completion bad. Its beats are still taken until tlast.
  always_ff @(posedge i_clk) begin
    if (beat) begin
      if (state_r == RX_HEADER) begin
        header_r <= header_in;
        count_r  <= '0;
        bad_r    <= (int'(header_in.beats) > BEAT_MAX) || (i_tlast && (header_in.beats != '0));
      end else begin
        if (count_r != (BMBEAT_W + 1)'(BEAT_MAX + 1)) begin
          count_r <= count_r + 1'b1;
        end
        if (i_tlast && ((count_r + 1'b1) != {1'b0, header_r.beats})) begin
          bad_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat && (state_r == RX_BITMAP) && (int'(count_r) < BEAT_MAX)) begin
      bitmap_r[{fill_bank_r, count_r[WORD_W-1:0]}] <= i_tdata;
    end
  end

  // Banks are walked in the order their jobs were taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_bank_r <= 1'b0;
      walk_bank_r <= 1'b0;
      held_r      <= '0;
    end else begin
      if (i_job_take) begin
        fill_bank_r <= !fill_bank_r;
      end
      if (i_job_free) begin
        walk_bank_r <= !walk_bank_r;
      end
      for (int b = 0; b < 2; b++) begin
        if (i_job_take && (fill_bank_r == 1'(b))) begin
          held_r[b] <= 1'b1;
        end else if (i_job_free && (walk_bank_r == 1'(b))) begin
          held_r[b] <= 1'b0;
        end
      end
    end
  end

  assign o_bitmap_data = bitmap_r[{walk_bank_r, i_bitmap_word}];

  // ==========================================================================
  // Lookup and job
  // ==========================================================================

  assign o_match_valid = (state_r == RX_MATCH);
  assign o_match_queue = {header_r.sta, header_r.tid};
  assign o_match_tag   = header_r.tag;

  always_ff @(posedge i_clk) begin
    if ((state_r == RX_LOOKUP) && i_match_done && i_match_ok) begin
      job_r.queue    <= {header_r.sta, header_r.tid};
      job_r.batch    <= i_match_batch;
      job_r.start_sn <= header_r.ssn;
      job_r.beats    <= start_bad ? '0 : header_r.beats;
      job_r.airtime  <= header_r.airtime;
    end
  end

  assign o_job_valid = (state_r == RX_READY);
  assign o_job       = job_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_held_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |-> !o_tready)
  else $error("aud_bat_rx %0d: ready during the reset sweep", RADIO);

  a_stream_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tvalid && !o_tready |=> i_tvalid && $stable(
      i_tdata
  ) && $stable(
      i_tlast
  ))
  else $error("aud_bat_rx %0d: completion beat changed before ready", RADIO);

  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_match_done |-> state_r == RX_LOOKUP)
  else $error("aud_bat_rx %0d: lookup result without a lookup", RADIO);

  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_take |-> o_job_valid)
  else $error("aud_bat_rx %0d: job taken when none offered", RADIO);

  a_free_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_free |-> held_r[walk_bank_r])
  else $error("aud_bat_rx %0d: bitmap freed while not walked", RADIO);

  a_bitmap_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == RX_BITMAP) |-> !held_r[fill_bank_r])
  else $error("aud_bat_rx %0d: bitmap overwritten during its walk", RADIO);
`endif

endmodule
