// ============================================================================
// aud_agg_fetch.sv  Station entry, recheck and rate of a candidate
// ============================================================================

module aud_agg_fetch
  import aud_pkg::*;
  import aud_agg_pkg::*;
#(
    parameter int RADIO = 0
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_take,
    input logic [STA_W-1:0] i_station,
    input logic [STA_W-1:0] i_take_station,
    input logic [ US_W-1:0] i_now_us,

    // Station table
    output logic                   o_sta_req,
    output logic       [STA_W-1:0] o_sta_sta,
    input  logic                   i_sta_grant,
    input  logic                   i_sta_valid,
    input  sta_entry_t             i_sta,

    // Rate table
    output logic                o_tab_rd_valid,
    output logic   [ STA_W-1:0] o_tab_rd_sta,
    input  logic                i_tab_valid,
    input  logic   [RATE_W-1:0] i_tab_rate,
    input  recip_t              i_tab_recip,

    // Results for the candidate taken last
    output logic                 o_have_chk,
    output logic                 o_chk_ok,
    output limits_t              o_limits,
    output logic                 o_have_rate,
    output logic    [RATE_W-1:0] o_rate,
    output recip_t               o_recip
);

  localparam int OUT_W = 2;

  logic                   sta_want_r;
  logic       [OUT_W-1:0] sta_out_r;
  logic       [OUT_W-1:0] sta_stale_r;
  logic                   sta_take;
  logic                   have_sta_r;
  sta_entry_t             entry_r;
  logic                   have_span_r;
  logic       [ US_W-1:0] since_start;
  logic                   started_r;
  logic       [OUT_W-1:0] tab_out_r;
  logic       [OUT_W-1:0] tab_stale_r;
  logic                   tab_take;

  // ==========================================================================
  // Station entry
  // ==========================================================================

  // Answers to reads of a dropped candidate still arrive, and are counted off.
  assign o_sta_req = sta_want_r;
  assign o_sta_sta = i_station;
  assign sta_take  = i_sta_valid && (sta_stale_r == '0) && !i_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sta_want_r  <= 1'b0;
      sta_out_r   <= '0;
      sta_stale_r <= '0;
    end else begin
      sta_out_r <= sta_out_r + OUT_W'(i_sta_grant) - OUT_W'(i_sta_valid);
      if (i_take) begin
        sta_want_r  <= 1'b1;
        sta_stale_r <= sta_out_r + OUT_W'(i_sta_grant) - OUT_W'(i_sta_valid);
      end else begin
        if (i_sta_grant) begin
          sta_want_r <= 1'b0;
        end
        if (i_sta_valid && sta_stale_r != '0) begin
          sta_stale_r <= sta_stale_r - 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Recheck
  // ==========================================================================

  // The entry holds the committed TWT_START, which the scheduler's sweep
  // advances by the interval without telling the builder. Only a start in
  // the future is rechecked here. The period end is the scheduler's, which
  // withdraws a candidate once its lead-time test fails.
  assign since_start = i_now_us - entry_r.twt_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_take) begin
      have_sta_r  <= 1'b0;
      have_span_r <= 1'b0;
      o_have_chk  <= 1'b0;
    end else begin
      have_sta_r  <= have_sta_r || sta_take;
      have_span_r <= have_sta_r;
      o_have_chk  <= have_span_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sta_take) begin
      entry_r <= i_sta;
    end
    if (have_sta_r && !have_span_r) begin
      started_r <= !since_start[US_W-1];
    end
    if (have_span_r && !o_have_chk) begin
      o_chk_ok <= entry_r.enable && !entry_r.sleep && entry_r.radios[RADIO]
                && (entry_r.twt_duration == '0 || started_r);
    end
  end

  assign o_limits       = entry_r.limits;

  // ==========================================================================
  // Rate
  // ==========================================================================

  // The rate is read in the take cycle because it heads the longest path to
  // the first beat.
  assign o_tab_rd_valid = i_take;
  assign o_tab_rd_sta   = i_take_station;
  assign tab_take       = i_tab_valid && (tab_stale_r == '0) && !i_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tab_out_r   <= '0;
      tab_stale_r <= '0;
      o_have_rate <= 1'b0;
    end else begin
      tab_out_r <= tab_out_r + OUT_W'(i_take) - OUT_W'(i_tab_valid);
      if (i_take) begin
        tab_stale_r <= tab_out_r - OUT_W'(i_tab_valid);
        o_have_rate <= 1'b0;
      end else begin
        if (i_tab_valid && tab_stale_r != '0) begin
          tab_stale_r <= tab_stale_r - 1'b1;
        end
        if (tab_take) begin
          o_have_rate <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (tab_take) begin
      o_rate  <= i_tab_rate;
      o_recip <= i_tab_recip;
    end
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_sta_out_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(sta_out_r == '1 && i_sta_grant) && !(tab_out_r == '1 && i_take))
  else $error("aud_agg_fetch: too many reads in flight");

  a_sta_answer_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_sta_valid && sta_out_r == '0) && !(i_tab_valid && tab_out_r == '0))
  else $error("aud_agg_fetch: answer with no read in flight");
`endif

endmodule
