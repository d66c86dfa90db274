// ============================================================================
// aud_bat_pkg.sv  BlockAck tracker internal records
// ============================================================================

package aud_bat_pkg;

  import aud_pkg::*;

  localparam int EXP_W = 7;  // expired prefix, 0 to 64
  localparam int RELN_W = MPDUN_W + 6;  // released descriptors per walk
  localparam int WORD_W = $clog2(BITMAP_BEATS);
  localparam int BEAT_MAX = BITMAP_BEATS;

  // Station and TID view of a queue number
  typedef struct packed {
    logic [STA_W-1:0] sta;
    logic [TID_W-1:0] tid;
  } queue_id_t;

  // ==========================================================================
  // Window state entry, one per station-TID
  // ==========================================================================

  typedef struct packed {
    logic                 busy;
    logic                 inflight;    // batch record stored, no completion yet
    logic                 pending;     // BlockAckReq owed
    logic [RADIO_W-1:0]   bar_radio;   // stack that holds the owed request
    logic [N_RADIO-1:0]   listed;      // on each radio's stack, owed or left by a flush
    logic [N_RADIO-1:0]   bottom;      // last on that stack
    queue_t [N_RADIO-1:0] below;       // next on that stack
    logic [RADIO_W-1:0]   last_radio;  // radio of the last batch with MPDUs
    logic [SN_W-1:0]      ssn;
    logic [SN_W-1:0]      next_sn;
    logic [RADIO_W-1:0]   radio;
    logic [TAG_W-1:0]     tag;
    logic [EXP_W-1:0]     expired;
    logic [MPDUN_W-1:0]   retries;
    logic [MPDUN_W-1:0]   fresh;
    logic [SN_W-1:0]      first_sn;
    logic [AIR_W-1:0]     estimate;
  } win_entry_t;

  localparam int ENTRY_BITS = $bits(win_entry_t);

  // ==========================================================================
  // Operations of the window pipeline
  // ==========================================================================

  typedef enum logic [2:0] {
    OP_OPEN    = 3'd0,  // test-and-set for a context
    OP_STORE   = 3'd1,  // batch record with MPDUs
    OP_RELEASE = 3'd2,  // empty record, clear busy
    OP_MATCH   = 3'd3,  // completion lookup and claim
    OP_TAKE    = 3'd4,  // test-and-set for the station flush
    OP_END     = 3'd5,  // walk end, new window start, clear busy
    OP_BAR     = 3'd6   // waiting BlockAckReq, off its radio's stack
  } win_op_e;

  // Walk end update
  typedef struct packed {
    queue_t          queue;
    logic            flush;
    logic            ssn_found;  // a slot was kept, its SN is the window start
    logic [SN_W-1:0] ssn;
    logic            pending;    // a slot with an SN left unacknowledged
  } end_op_t;

  // ==========================================================================
  // Walk jobs
  // ==========================================================================

  // Stored batch as returned by a completion lookup
  typedef struct packed {
    logic [EXP_W-1:0]   expired;
    logic [MPDUN_W-1:0] retries;
    logic [MPDUN_W-1:0] fresh;
    logic [SN_W-1:0]    first_sn;
    logic [AIR_W-1:0]   estimate;
  } batch_info_t;

  typedef struct packed {
    queue_t              queue;
    batch_info_t         batch;
    logic [SN_W-1:0]     start_sn;
    logic [BMBEAT_W-1:0] beats;     // zero after a bad start SN
    logic [MEAS_W-1:0]   airtime;
  } rx_job_t;

  typedef struct packed {
    queue_t           queue;
    logic [EXP_W-1:0] expired;
  } local_job_t;

  typedef enum logic [1:0] {
    JOB_RADIO = 2'd0,
    JOB_LOCAL = 2'd1,
    JOB_FLUSH = 2'd2
  } job_kind_e;

  // Beat treatment, fixed when the beat is accepted
  typedef enum logic [1:0] {
    BEAT_KEEP   = 2'd0,  // unsent retry, rewritten unchanged
    BEAT_EXPIRE = 2'd1,
    BEAT_FLUSH  = 2'd2,
    BEAT_CHECK  = 2'd3   // sent, looked up in the bitmap
  } beat_kind_e;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // One-hot round-robin pick, starting after the last grant
  function automatic logic [7:0] rr_pick(input logic [7:0] request, input logic [2:0] last,
                                         input int width);
    logic [7:0] grant;
    logic       found;
    int         index;
    logic [2:0] slot;
    grant = '0;
    found = 1'b0;
    for (int k = 1; k <= width; k++) begin
      index = int'(last) + k;
      if (index >= width) begin
        index = index - width;
      end
      slot = 3'(index);
      if (!found && request[slot]) begin
        found       = 1'b1;
        grant[slot] = 1'b1;
      end
    end
    return grant;
  endfunction

  function automatic logic [2:0] onehot_index(input logic [7:0] onehot);
    logic [2:0] index;
    index = '0;
    for (int i = 0; i < 8; i++) begin
      if (onehot[i]) begin
        index = 3'(i);
      end
    end
    return index;
  endfunction

endpackage
