// ============================================================================
// aud_rx_reo_pkg.sv  Session pipeline operations and state
// ============================================================================

package aud_rx_reo_pkg;

  import aud_rx_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int OPBUF_DEPTH = 8;
  localparam int OPBUF_W = $clog2(OPBUF_DEPTH);
  localparam int DIRQ_DEPTH = 4;
  localparam int RELQ_DEPTH = 3;
  localparam int BLK_W = SN_W - POS_W;  // 64-position blocks of the sequence space
  localparam int STA_OPS = N_TID;  // delete operations of a station delete
  localparam int CHECK_GAP = 4;  // the sweep gets a grant at least this often
  localparam int ENG_WAIT = 4;  // cycles the engine yields its page reads to operations
`ifdef AUD_RX_PARK_DEPTH
  localparam int PARK_DEPTH = `AUD_RX_PARK_DEPTH;
`else
  localparam int PARK_DEPTH = 64;
`endif
  localparam int PARK_W = $clog2(PARK_DEPTH);

  // ==========================================================================
  // Operations
  // ==========================================================================

  typedef enum logic [2:0] {
    OP_MPDU  = 3'd0,
    OP_GRP   = 3'd1,
    OP_BAR   = 3'd2,
    OP_ADD   = 3'd3,
    OP_DEL   = 3'd4,
    OP_CHECK = 3'd5,
    OP_FIND  = 3'd6,
    OP_TIME  = 3'd7
  } op_e;

  // One operation of the pipeline. desc.seq is the sequence number of an
  // MPDU, a group, a BlockAckReq, an add (its start) or a time fill.
  typedef struct packed {
    op_e               kind;
    logic [SESS_W-1:0] sess;
    desc_t             desc;
    logic              pass;
    status_e           status;
    logic              resv;
    logic [SLOT_W-1:0] slot;
    logic [WINC_W-1:0] win;
    logic              flush;   // delete with status flushed
    logic              run;     // skip that goes on with the run of a frame decided at once
    logic              last;    // last operation of a command
    logic              replay;  // copy of a parked operation
    logic [TIME_W-1:0] parked;  // TIME when a copy's operation parked
  } op_t;

  // ==========================================================================
  // Session state
  // ==========================================================================

  typedef enum logic [1:0] {
    FIRST_NONE    = 2'd0,
    FIRST_SEARCH  = 2'd1,
    FIRST_PENDING = 2'd2,
    FIRST_KNOWN   = 2'd3
  } first_e;

  typedef struct packed {
    logic                           agr;
    logic [WINC_W-1:0]              win;
    logic [SN_W-1:0]                start;
    logic [SN_W-1:0]                last_out;
    first_e                         first;
    logic [SN_W-1:0]                first_sn;
    logic [TIME_W-1:0]              first_time;
    logic                           sweep;
    logic [MAP_ENT-1:0]             mapped;
    logic [MAP_ENT-1:0]             front;   // page holds position 0 of its block
    logic [MAP_ENT-1:0][PAGE_W-1:0] page;
  } sess_t;

  localparam int SESS_BITS = $bits(sess_t);

  // ==========================================================================
  // Decided step, held one cycle at the write stage and twice more as history
  // ==========================================================================

  typedef struct packed {
    logic                valid;
    logic [SESS_W-1:0]   sess;
    sess_t               st;
    logic                mw_en;      // mask write or unmap of map entry mw_idx
    logic [MAPI_W-1:0]   mw_idx;
    logic [PAGE_W-1:0]   mw_page;
    logic                mw_mapped;
    logic [PAGE_POS-1:0] mw_mask;
    logic                pw_en;
    logic [MAPI_W-1:0]   pw_idx;
    logic [PAGE_W-1:0]   pw_page;
    logic [POS_W-1:0]    pw_pos;
    logic [SLOT_W-1:0]   pw_slot;
  } hist_t;

  // ==========================================================================
  // Sequence helpers
  // ==========================================================================

  // Each field helper takes a whole sequence number or block and keeps one
  // field, so the other bits of its argument are unused by design.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BLK_W-1:0] blk_of(input logic [SN_W-1:0] sn);
    return sn[SN_W-1:POS_W];
  endfunction

  function automatic logic [POS_W-1:0] pos_of(input logic [SN_W-1:0] sn);
    return sn[POS_W-1:0];
  endfunction

  function automatic logic [MAPI_W-1:0] idx_of(input logic [BLK_W-1:0] blk);
    return blk[MAPI_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Positions at or above pos
  function automatic logic [PAGE_POS-1:0] at_or_above(input logic [POS_W-1:0] pos);
    return {PAGE_POS{1'b1}} << pos;
  endfunction

  // Positions below pos
  function automatic logic [PAGE_POS-1:0] below(input logic [POS_W-1:0] pos);
    return ~({PAGE_POS{1'b1}} << pos);
  endfunction

  // Lowest set bit, or PAGE_POS when none
  function automatic logic [POS_W:0] lowest(input logic [PAGE_POS-1:0] bits);
    logic [POS_W:0] result;
    result = (POS_W + 1)'(PAGE_POS);
    for (int index = PAGE_POS - 1; index >= 0; index--) begin
      if (bits[index]) begin
        result = (POS_W + 1)'(index);
      end
    end
    return result;
  endfunction

  // Next mapped block after blk, no further than limit, or none
  function automatic logic [BLK_W:0] next_mapped(input logic [MAP_ENT-1:0] mapped,
                                                 input logic [BLK_W-1:0] blk,
                                                 input logic [BLK_W-1:0] limit);
    logic [  BLK_W:0] result;
    logic [BLK_W-1:0] span;
    logic [BLK_W-1:0] cand;
    result = '0;
    span   = limit - blk;
    for (int step = MAP_ENT; step >= 1; step--) begin
      cand = blk + BLK_W'(step);
      if (mapped[idx_of(cand)] && BLK_W'(step) <= span) begin
        result = {1'b1, cand};
      end
    end
    return result;
  endfunction

  // Highest set bit, 0 when none
  function automatic logic [POS_W-1:0] highest(input logic [PAGE_POS-1:0] bits);
    logic [POS_W-1:0] result;
    result = '0;
    for (int index = 0; index < PAGE_POS; index++) begin
      if (bits[index]) begin
        result = POS_W'(index);
      end
    end
    return result;
  endfunction

endpackage
