// ============================================================================
// aud_atf_pkg.sv  Airtime scheduler internal records
// ============================================================================

package aud_atf_pkg;

  import aud_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int N_RING = N_RADIO * N_AC;
  localparam int RING_W = $clog2(N_RING);
  localparam int ROUND_W = 20;
  localparam int WQ_W = WEIGHT_W + QUANTUM_W;
  localparam int SUM_W = DEF_W + 2;  // deficit sums before the bound is applied
  localparam int KNOWN_W = 2;  // leading current-list stations known, 0 to 3

  // Ring number r * N_AC + a
  function automatic logic [RING_W-1:0] ring_of(input logic [RADIO_W-1:0] radio,
                                                input logic [AC_W-1:0] ac);
    return RING_W'(radio) * RING_W'(N_AC) + RING_W'(ac);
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
  // Station configuration
  // ==========================================================================

  // Copy read by the ring-update pipeline
  typedef struct packed {
    logic                enable;
    logic [N_RADIO-1:0]  radios;
    logic                sleep;
    logic [WEIGHT_W-1:0] weight;
    logic [US_W-1:0]     twt_start;
    logic [US_W-1:0]     twt_duration;
  } sched_t;

  localparam int SCHED_BITS = $bits(sched_t);

  // Copy kept by the TWT sweep
  typedef struct packed {
    sched_t          sched;
    logic [US_W-1:0] twt_interval;
    logic            in_period;     // inside the period, lead applied, at the last visit
  } sta_state_t;

  localparam int STATE_BITS = $bits(sta_state_t);

  // Queue mirror entry
  typedef struct packed {
    logic  backlog;
    head_t head;
  } qmirror_t;

  localparam int QMIRROR_BITS = $bits(qmirror_t);

  // ==========================================================================
  // Ring entries
  // ==========================================================================

  // Bit 1 set means linked, bit 0 then names the list bank
  typedef enum logic [1:0] {
    ST_OUT   = 2'd0,
    ST_TAKEN = 2'd1,
    ST_LIST0 = 2'd2,
    ST_LIST1 = 2'd3
  } ring_state_e;

  typedef struct packed {
    ring_state_e        state;
    logic [ROUND_W-1:0] round;    // round of the last credit
    logic               toggle;   // present the second TID next
    logic [DEF_W-1:0]   deficit;
  } entry_t;

  localparam int ENTRY_BITS = $bits(entry_t);

  // Candidate held at the front of a current list
  typedef struct packed {
    entry_t           entry;
    logic [TID_W-1:0] tid;
    head_t            head;
    logic             twt_on;
    logic [US_W-1:0]  end_lead;  // TWT end less the lead
  } front_t;

  // ==========================================================================
  // Ring-update jobs
  // ==========================================================================

  typedef enum logic [1:0] {
    JOB_EVAL  = 2'd0,
    JOB_CLOSE = 2'd1,
    JOB_CORR  = 2'd2
  } job_kind_e;

  typedef struct packed {
    logic              valid;
    logic [STA_W-1:0]  sta;
    job_kind_e         kind;
    logic [RING_W-1:0] ring;   // close and correction
    logic [DEF_W-1:0]  delta;
  } job_t;

  // Station fields shared by every ring, at the ring arithmetic stage
  typedef struct packed {
    logic            twt_on;
    logic [US_W-1:0] end_lead;
  } job_sta_t;

  // Per-AC fields, at the ring arithmetic stage
  typedef struct packed {
    logic [1:0]       qualify;  // the AC's two TIDs
    head_t [1:0]      head;
    logic             gone;     // neither TID backlogged
    logic [AIR_W-1:0] credit;   // weight x quantum
    logic [AIR_W-1:0] txop;
    logic [AIR_W-1:0] bound;    // credit + txop
  } job_ac_t;

  // Deficit sums and round matches of one ring entry, stage 4. The base is
  // the stored deficit, with the delta added for a close, which places its
  // station in the same job.
  typedef struct packed {
    logic [DEF_W-1:0] once;           // base + credit
    logic [DEF_W-1:0] twice;          // base + 2 x credit
    logic [SUM_W-1:0] sum;            // deficit + delta
    logic             above_txop;
    logic             positive;
    logic             once_positive;
    logic             floor;          // base below the negative bound
    logic [2:0]       round_eq;       // credited for R, R + 1, R + 2
  } sums_t;

  // TIM change of one station
  typedef struct packed {
    logic [STA_W-1:0]   sta;
    logic [N_RADIO-1:0] change;
    logic [N_RADIO-1:0] value;
  } tim_rec_t;

  // Expired heads of one station
  typedef struct packed {
    logic [STA_W-1:0] sta;
    logic [N_TID-1:0] tids;
  } post_rec_t;

  typedef struct packed {
    logic [STA_W-1:0] sta;
    sched_t           sched;
    logic [US_W-1:0]  twt_interval;
  } cmd_t;

endpackage
