// ============================================================================
// aud_rx_reo_park.sv  Queue of operations parked behind the step engine
// ============================================================================

module aud_rx_reo_park
  import aud_rx_pkg::*;
  import aud_rx_reo_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Operation at the decide stage, parked with i_push. i_alone marks an
    // operation that would need the engine with room for its entries.
    input logic              i_push,
    input logic              i_alone,
    input op_t               i_e_op,
    input logic [TIME_W-1:0] i_now,

    // Copies issued again, oldest first
    output logic            o_head_valid,
    output op_t             o_head_op,
    input  logic            i_take,
    output logic [PARK_W:0] o_count,
    output logic            o_busy,

    // Copy at the decide stage: placed, refused or out of date
    input  logic i_copy,
    input  logic i_place,
    input  logic i_fail,
    output logic o_stale,

    // Session marker, looked up at D for the decide stage
    input  logic              i_d_valid,
    input  logic [SESS_W-1:0] i_d_sess,
    output logic              o_parked
);

  localparam int PF_DEPTH = 3;
  localparam int FLIGHT_W = $clog2(OPBUF_DEPTH) + 1;

  // ==========================================================================
  // Entries and session tags
  // ==========================================================================

  // A BlockAckReq, a command or a skip most likely needs the engine, as does
  // a frame marked when it parked. Such a copy is issued alone, and nothing
  // follows it until it is decided.
  function automatic logic heavy(input op_e kind);
    return kind == OP_BAR || kind == OP_ADD || kind == OP_DEL || kind == OP_CHECK;
  endfunction

  // An entry stays until its copy is placed at the decide stage. Copies
  // reach that stage in the order they were issued, so the placed copy is
  // always the oldest entry.
  logic [    PARK_W-1:0] wr_ptr_r;
  logic [    PARK_W-1:0] rd_ptr_r;
  logic [      PARK_W:0] count_r;
  logic [PARK_DEPTH-1:0] live_r;
  logic [    SESS_W-1:0] tag_r        [PARK_DEPTH];
  logic                  push_r;
  logic                  push_alone_r;
  op_t                   push_op_r;

  // The decision to park is written one cycle later, to keep it off the
  // queue's write port
  always_ff @(posedge i_clk) begin
    push_op_r        <= i_e_op;
    push_op_r.replay <= 1'b0;
    push_op_r.parked <= i_now;
    push_alone_r     <= i_alone || heavy(i_e_op.kind);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_r   <= 1'b0;
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      live_r   <= '0;
    end else begin
      push_r   <= i_push;
      wr_ptr_r <= wr_ptr_r + PARK_W'(push_r);
      rd_ptr_r <= rd_ptr_r + PARK_W'(i_place);
      count_r  <= count_r + (PARK_W + 1)'(push_r) - (PARK_W + 1)'(i_place);
      if (i_place) begin
        live_r[rd_ptr_r] <= 1'b0;
      end
      if (push_r) begin
        live_r[wr_ptr_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_r) begin
      tag_r[wr_ptr_r] <= push_op_r.sess;
    end
  end

  // ==========================================================================
  // Copies
  // ==========================================================================

  // Entries are read ahead into a short queue so that a copy can be issued
  // in every cycle. A refused copy sends the reads back to its own entry,
  // and the copies issued after it are dropped when they arrive.
  logic [    PARK_W-1:0] fetch_ptr_r;
  logic [      PARK_W:0] unread_r;
  logic [           1:0] fetch_r;
  logic [           1:0] pf_count_r;
  op_t                   pf_op_r      [PF_DEPTH];
  logic [  PF_DEPTH-1:0] pf_alone_r;
  logic [  FLIGHT_W-1:0] flight_r;
  logic [  FLIGHT_W-1:0] drop_r;
  logic                  alone_r;
  logic                  fetch;
  logic                  land;
  logic                  stale;
  logic [           1:0] reads;
  op_t                   rd_data;
  logic                  rd_alone;

  assign reads = 2'(fetch_r[0]) + 2'(fetch_r[1]);
  assign fetch = unread_r != '0 && !i_fail
               && 3'(pf_count_r) + 3'(reads) < 3'(PF_DEPTH) + 3'(i_take);
  assign land  = fetch_r[1] && !i_fail;
  assign stale = drop_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_ptr_r <= '0;
      unread_r    <= '0;
      fetch_r     <= '0;
      pf_count_r  <= '0;
      flight_r    <= '0;
      drop_r      <= '0;
      alone_r     <= 1'b0;
    end else begin
      flight_r <= flight_r + FLIGHT_W'(i_take) - FLIGHT_W'(i_copy);
      if (i_take && pf_alone_r[0]) begin
        alone_r <= 1'b1;
      end else if (i_copy) begin
        alone_r <= 1'b0;
      end
      if (i_fail) begin
        fetch_ptr_r <= rd_ptr_r;
        unread_r    <= count_r + (PARK_W + 1)'(push_r);
        fetch_r     <= '0;
        pf_count_r  <= '0;
        drop_r      <= flight_r - 1'b1 + FLIGHT_W'(i_take);
      end else begin
        fetch_ptr_r <= fetch_ptr_r + PARK_W'(fetch);
        unread_r    <= unread_r + (PARK_W + 1)'(push_r) - (PARK_W + 1)'(fetch);
        fetch_r     <= {fetch_r[0], fetch};
        pf_count_r  <= pf_count_r + 2'(land) - 2'(i_take);
        drop_r      <= drop_r - FLIGHT_W'(i_copy && stale);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < PF_DEPTH; index++) begin
      if (i_take) begin
        if (land && 2'(index + 1) == pf_count_r) begin
          pf_op_r[index]    <= rd_data;
          pf_alone_r[index] <= rd_alone;
        end else if (index < PF_DEPTH - 1) begin
          pf_op_r[index]    <= pf_op_r[index+1];
          pf_alone_r[index] <= pf_alone_r[index+1];
        end
      end else if (land && 2'(index) == pf_count_r) begin
        pf_op_r[index]    <= rd_data;
        pf_alone_r[index] <= rd_alone;
      end
    end
  end

  aud_ram_1r1w #(
      .DEPTH(PARK_DEPTH),
      .WIDTH($bits(op_t) + 1)
  ) u_ops (
      .i_clk    (i_clk),
      .i_rd_en  (fetch),
      .i_rd_addr(fetch_ptr_r),
      .o_rd_data({rd_alone, rd_data}),
      .i_wr_en  (push_r),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data({push_alone_r, push_op_r})
  );

  assign o_head_valid = pf_count_r != '0 && !alone_r && !(pf_alone_r[0] && flight_r != '0);
  assign o_head_op    = pf_op_r[0];
  assign o_count      = count_r + (PARK_W + 1)'(push_r);
  assign o_busy       = count_r != '0 || push_r;
  assign o_stale      = stale;

  // ==========================================================================
  // Session marker
  // ==========================================================================

  // The operation at D is compared with the queue as it will stand when the
  // operation reaches the decide stage, so the decision reads one register
  logic [PARK_DEPTH-1:0] match;
  logic                  match_r;

  always_comb begin
    for (int index = 0; index < PARK_DEPTH; index++) begin
      match[index] = live_r[index] && !(i_place && rd_ptr_r == PARK_W'(index))
                   && tag_r[index] == i_d_sess;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_r <= 1'b0;
    end else begin
      match_r <= i_d_valid && (match != '0
                 || (i_push && i_e_op.sess == i_d_sess)
                 || (push_r && push_op_r.sess == i_d_sess));
    end
  end

  assign o_parked = match_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !push_r || count_r < (PARK_W + 1)'(PARK_DEPTH) || i_place)
  else $error("aud_rx_reo_park: operation parked in a full queue");

  a_take_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_head_valid)
  else $error("aud_rx_reo_park: copy issued with none read");

  a_copy_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_copy |-> flight_r != '0)
  else $error("aud_rx_reo_park: copy decided that was never issued");

  a_place_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_place |-> count_r != '0 && !stale && tag_r[rd_ptr_r] == i_e_op.sess)
  else $error("aud_rx_reo_park: copy placed ahead of an older entry");

  a_fail_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fail |-> !stale)
  else $error("aud_rx_reo_park: dropped copy refused");

  a_live_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $countones(live_r) == int'(count_r))
  else $error("aud_rx_reo_park: entries in use differ from the count");
`endif

endmodule
