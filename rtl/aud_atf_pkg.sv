// ============================================================================
// aud_atf_pkg.sv  Airtime scheduler internal records
// ============================================================================

package aud_atf_pkg;

  import aud_pkg::*;

  localparam int N_RING = N_RADIO * N_AC;
  localparam int RING_W = RADIO_W + AC_W;  // ring number {radio, ac}
  localparam int N_SLOT = 2;  // staged candidates per ring
  localparam int ROUND_W = 4;
  localparam int RINGA_W = AC_W + STA_W;  // per-radio ring RAM address
  localparam int WQ_W = WEIGHT_W + QUANTUM_W;
  localparam int BOUND_W = WQ_W + AIR_FRAC + 1;
  localparam int SUM_W = DEF_W + 1;
  localparam int WALK_LAST = 5;  // decision stage of the walker

  function automatic logic [RING_W-1:0] ring_of(input logic [RADIO_W-1:0] radio,
                                                input logic [AC_W-1:0] ac);
    return {radio, ac};
  endfunction

  // The two TIDs of an AC, in 802.1D order
  function automatic logic [TID_W-1:0] ac_tid(input logic [AC_W-1:0] ac, input logic second);
    case (ac)
      2'd0:    return second ? 3'd2 : 3'd1;
      2'd1:    return second ? 3'd3 : 3'd0;
      2'd2:    return second ? 3'd5 : 3'd4;
      default: return second ? 3'd7 : 3'd6;
    endcase
  endfunction

  // ==========================================================================
  // Station state
  // ==========================================================================

  // Walker copy of a station entry
  typedef struct packed {
    logic                enable;
    logic [N_RADIO-1:0]  radios;
    logic                sleep;
    logic [WEIGHT_W-1:0] weight;
    logic [US_W-1:0]     twt_start;
    logic [US_W-1:0]     twt_duration;
  } sched_t;

  localparam int SCHED_BITS = $bits(sched_t);

  // Station pipeline copy, with the TWT interval
  typedef struct packed {
    sched_t          sched;
    logic [US_W-1:0] twt_interval;
  } sta_state_t;

  localparam int STATE_BITS = $bits(sta_state_t);

  // ==========================================================================
  // Ring state
  // ==========================================================================

  // Deficit entry per radio, AC and station
  typedef struct packed {
    logic               member;
    logic               toggle;   // second TID of the AC was served last
    logic [ROUND_W-1:0] stamp;    // round of the last credit
    logic [DEF_W-1:0]   deficit;
  } def_entry_t;

  localparam int ENTRY_BITS = $bits(def_entry_t);

  // Ring join request, one station over a set of ACs and radios
  typedef struct packed {
    logic [STA_W-1:0]   sta;
    logic [N_AC-1:0]    acs;
    logic [N_RADIO-1:0] radios;
  } join_t;

  // TIM change of one station
  typedef struct packed {
    logic [STA_W-1:0]   sta;
    logic [N_RADIO-1:0] change;
    logic [N_RADIO-1:0] value;
  } tim_rec_t;

  // Staged candidate
  typedef struct packed {
    cand_t           cand;
    logic            twt_on;
    logic [US_W-1:0] twt_end;
  } staged_t;

  typedef enum logic [1:0] {
    OP_NONE  = 2'd0,
    OP_VISIT = 2'd1,
    OP_JOIN  = 2'd2,
    OP_ADJ   = 2'd3
  } walk_op_e;

  // One operation of the walker pipeline
  typedef struct packed {
    walk_op_e           kind;
    logic [N_RADIO-1:0] radios;    // one radio except for joins
    logic [RADIO_W-1:0] radio;
    logic [AC_W-1:0]    ac;
    logic [STA_W-1:0]   sta;
    logic [DEF_W-1:0]   delta;
    logic               followed;  // successor issued from the link read
  } walk_op_t;

endpackage
