// ============================================================================
// aud_pkg.sv  Shared sizes, codes and record layouts
// ============================================================================

package aud_pkg;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int N_RADIO         = 3;
  localparam int N_AC            = 4;
  localparam int N_TID           = 8;
  // Reduced builds for proofs and layout set these two from the command line
`ifdef AUD_N_STA
  localparam int N_STA           = `AUD_N_STA;
`else
  localparam int N_STA           = 1024;
`endif
  localparam int N_QUEUE         = N_STA * N_TID;
`ifdef AUD_N_BLOCK
  localparam int N_BLOCK         = `AUD_N_BLOCK;
`else
  localparam int N_BLOCK         = 16384;
`endif
  localparam int SLOTS_PER_BLOCK = 4;
  localparam int N_DESC          = N_BLOCK * SLOTS_PER_BLOCK;
  localparam int N_CTX           = N_RADIO + 1;  // three lanes and the aging sweep
  localparam int N_CAND          = 2;  // presented candidates per radio and AC

  localparam int RADIO_W  = 2;
  localparam int AC_W     = 2;
  localparam int TID_W    = 3;
  localparam int STA_W    = $clog2(N_STA);
  localparam int STAN_W   = STA_W + 1;  // station count, 1 to N_STA
  localparam int QUEUE_W  = STA_W + TID_W;
  localparam int BLOCK_W  = $clog2(N_BLOCK);
  localparam int BLOCKN_W = BLOCK_W + 1;  // block count, 0 to N_BLOCK
  localparam int SLOT_W   = $clog2(SLOTS_PER_BLOCK);
  localparam int PTR_W    = BLOCK_W + SLOT_W;
  localparam int DESCN_W  = $clog2(N_DESC) + 1;
  localparam int CTX_W    = $clog2(N_CTX);

  // ==========================================================================
  // Field widths
  // ==========================================================================

  localparam int ADDR_W    = 36;  // host buffer address, bytes
  localparam int LEN_W     = 14;  // MPDU length, bytes
  localparam int COOKIE_W  = 32;
  localparam int CLASS_W   = 2;
  localparam int TS_W      = 16;  // enqueue time stamp, time units of 1024 us
  localparam int SN_W      = 12;
  localparam int RETRY_W   = 4;
  localparam int STATUS_W  = 4;
  localparam int REASON_W  = 3;
  localparam int TAG_W     = 8;
  localparam int RATE_W    = 16;  // 0.25 Mb/s steps
  localparam int RECIP_W   = 24;  // reciprocal mantissa, [2^23, 2^24)
  localparam int RSHIFT_W  = 5;   // reciprocal exponent
  localparam int TXOP_W    = 18;  // 1/16 us
  localparam int OVH_W     = 16;  // 1/16 us
  localparam int AIR_FRAC  = 8;   // fraction bits below 1/16 us
  localparam int AIR_W     = 32;  // airtime, 1/16 us with AIR_FRAC fraction bits
  localparam int DEF_W     = 32;  // signed deficit, same unit as AIR_W
  localparam int MEAS_W    = 26;  // measured airtime on the completion port, 1/16 us
  localparam int BYTES_W   = 24;  // A-MPDU bytes
  localparam int MPDUN_W   = 11;  // MPDUs per batch, 1 to 1024
  localparam int WEIGHT_W  = 4;
  localparam int QUANTUM_W = 16;  // 1/16 us
  localparam int LIFE_W    = 15;  // time units
  localparam int ALPHA_W   = 4;   // signed power of two
  localparam int WINC_W    = 2;   // window size code
  localparam int BMBEAT_W  = 5;   // bitmap beats, 0 to 16
  localparam int US_W      = 32;  // microsecond time base
  localparam int PRESC_W   = 10;

  localparam int SN_MOD         = 1 << SN_W;
  localparam int WIN_MAX        = 1024;
  localparam int BITMAP_BEATS   = WIN_MAX / 64;
  localparam int MPDU_LEN_MAX   = 11454;
  localparam int DELIM_BYTES    = 4;
  localparam int CNT_W          = 48;
  localparam int LEAD_US        = 64;  // scheduler lead before a TWT end or head expiry

  // ==========================================================================
  // Codes
  // ==========================================================================

  typedef enum logic [CLASS_W-1:0] {
    CLASS_DATA  = 2'd0,
    CLASS_MGMT  = 2'd1,
    CLASS_EAPOL = 2'd2,
    CLASS_RSVD  = 2'd3
  } class_e;

  typedef enum logic [STATUS_W-1:0] {
    ST_OK          = 4'd0,
    ST_DROPPED     = 4'd1,
    ST_INVALID     = 4'd2,
    ST_EXPIRED     = 4'd3,
    ST_RETRY_LIMIT = 4'd4,
    ST_FLUSHED     = 4'd5
  } status_e;

  typedef enum logic [REASON_W-1:0] {
    RSN_NONE       = 3'd0,  // non-empty batch
    RSN_NO_STATION = 3'd1,
    RSN_TXOP_SHORT = 3'd2,
    RSN_RESERVED   = 3'd3,  // never sent
    RSN_WINDOW     = 3'd4,
    RSN_DISABLED   = 3'd5
  } reason_e;

  typedef enum logic [WINC_W-1:0] {
    WIN_64   = 2'd0,
    WIN_256  = 2'd1,
    WIN_1024 = 2'd2,
    WIN_RSVD = 2'd3
  } win_e;

  // 802.1D user priority to access category
  function automatic logic [AC_W-1:0] tid_to_ac(input logic [TID_W-1:0] tid);
    case (tid)
      3'd1, 3'd2: return 2'd0;  // background
      3'd0, 3'd3: return 2'd1;  // best effort
      3'd4, 3'd5: return 2'd2;  // video
      default:    return 2'd3;  // voice
    endcase
  endfunction

  function automatic logic [10:0] win_size(input logic [WINC_W-1:0] code);
    case (code)
      WIN_64:  return 11'd64;
      WIN_256: return 11'd256;
      default: return 11'd1024;
    endcase
  endfunction

  // ==========================================================================
  // External records
  // ==========================================================================

  // Host descriptor, one 128-bit ingress beat
  typedef struct packed {
    logic [COOKIE_W-1:0] cookie;     // 127:96
    logic [29:0]         reserved;   // 95:66
    logic [CLASS_W-1:0]  cls;        // 65:64
    logic                reserved0;  // 63
    logic [TID_W-1:0]    tid;        // 62:60
    logic [STA_W-1:0]    sta;        // 59:50
    logic [LEN_W-1:0]    len;        // 49:36
    logic [ADDR_W-1:0]   addr;       // 35:0
  } desc_t;

  // Completion record, one 128-bit egress beat
  typedef struct packed {
    logic [COOKIE_W-1:0] cookie;     // 127:96
    logic [10:0]         reserved;   // 95:85
    logic [RETRY_W-1:0]  retry;      // 84:81
    logic                sn_valid;   // 80
    logic [SN_W-1:0]     sn;         // 79:68
    logic [STATUS_W-1:0] status;     // 67:64
    logic                reserved0;  // 63
    logic [TID_W-1:0]    tid;        // 62:60
    logic [STA_W-1:0]    sta;        // 59:50
    logic [LEN_W-1:0]    len;        // 49:36
    logic [ADDR_W-1:0]   addr;       // 35:0
  } cmpl_t;

  // MPDU stream header beat
  typedef struct packed {
    logic [13:0]         reserved;   // 63:50
    logic [TAG_W-1:0]    tag;        // 49:42
    logic [11:0]         reserved0;  // 41:30
    logic [SN_W-1:0]     ssn;        // 29:18
    logic [REASON_W-1:0] reason;     // 17:15
    logic [AC_W-1:0]     ac;         // 14:13
    logic [TID_W-1:0]    tid;        // 12:10
    logic [STA_W-1:0]    sta;        // 9:0
  } mpdu_hdr_t;

  // MPDU stream descriptor beat
  typedef struct packed {
    logic              mgmt;   // 63, lossless class
    logic              retry;  // 62
    logic [SN_W-1:0]   sn;     // 61:50
    logic [LEN_W-1:0]  len;    // 49:36
    logic [ADDR_W-1:0] addr;   // 35:0
  } mpdu_t;

  // Completion input header beat
  typedef struct packed {
    logic [MEAS_W-1:0]   airtime;  // 63:38
    logic [TAG_W-1:0]    tag;      // 37:30
    logic [BMBEAT_W-1:0] beats;    // 29:25
    logic [SN_W-1:0]     ssn;      // 24:13
    logic [TID_W-1:0]    tid;      // 12:10
    logic [STA_W-1:0]    sta;      // 9:0
  } ba_hdr_t;

  typedef struct packed {
    logic [AC_W-1:0]   ac;
    logic [TXOP_W-1:0] txop;
  } batch_req_t;

  typedef struct packed {
    logic [STA_W-1:0] sta;
    logic [TID_W-1:0] tid;
    logic [SN_W-1:0]  ssn;
  } bar_t;

  typedef struct packed {
    logic [RADIO_W-1:0] radio;
    logic [STA_W-1:0]   sta;
    logic [RATE_W-1:0]  code;
  } rate_upd_t;

  // ==========================================================================
  // Internal records
  // ==========================================================================

  // Descriptor slot word, three 39-bit macro columns
  typedef struct packed {
    logic [ADDR_W-1:0]   addr;
    logic [LEN_W-1:0]    len;
    logic [COOKIE_W-1:0] cookie;
    logic [CLASS_W-1:0]  cls;
    logic [TS_W-1:0]     ts;
    logic [SN_W-1:0]     sn;
    logic [RETRY_W-1:0]  retry;    // zero for a frame never sent
    logic                expired;  // sticky, set by the aging sweep
  } slot_t;

  localparam int SLOT_BITS = $bits(slot_t);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [QUEUE_W-1:0] queue_t;

  // Enqueue into the buffer
  typedef struct packed {
    queue_t queue;
    slot_t  slot;
  } enq_t;

  // Reader beat to a lane or the aging sweep, in chain order
  typedef struct packed {
    ptr_t  ptr;
    logic  retry;  // from the retry region
    logic  last;   // last frame of the snapshot taken at open
    slot_t slot;
  } rd_beat_t;

  // Queue snapshot returned at open
  typedef struct packed {
    logic [DESCN_W-1:0] retries;
    logic [DESCN_W-1:0] fresh;
  } rd_info_t;

  // Batch commit from a lane or the aging sweep
  typedef struct packed {
    logic               floor_valid;  // sweep only, sets the queue's floor
    logic               floor_none;   // no data frame left unmarked
    logic [TS_W-1:0]    floor_ts;     // else the oldest, or the open's time unit
    queue_t             queue;
    logic [MPDUN_W-1:0] retries;   // retry slots consumed, expired included
    logic [MPDUN_W-1:0] fresh;     // new slots consumed, expired included
    ptr_t               last_new;  // last new slot consumed, when fresh != 0
  } commit_t;

  typedef enum logic [1:0] {
    WALK_COMPLETE = 2'd0,  // outstanding segment and unsent retries
    WALK_FLUSH    = 2'd1   // every frame of the queue
  } walk_mode_e;

  typedef struct packed {
    queue_t     queue;
    walk_mode_e mode;
  } walk_req_t;

  typedef enum logic [1:0] {
    SEG_OUT_RETRY = 2'd0,  // outstanding, from the retry region
    SEG_RETRY     = 2'd1,  // unsent retry
    SEG_OUT_NEW   = 2'd2,  // outstanding, new frame
    SEG_NEW       = 2'd3   // unsent new frame, flush only
  } seg_e;

  typedef struct packed {
    seg_e  seg;
    logic  last;
    slot_t slot;
  } walk_beat_t;

  // Walk decision, one per walk beat, in order
  typedef struct packed {
    logic  keep;  // rewrite at the cursor, otherwise release the slot
    slot_t slot;
  } walk_dec_t;

  // Window open by a lane or the aging sweep
  typedef struct packed {
    logic [SN_W-1:0]   ssn;
    logic [SN_W-1:0]   next_sn;
    logic [WINC_W-1:0] win;
  } open_rsp_t;

  // Batch record, stored until the completion
  typedef struct packed {
    queue_t             queue;
    logic [RADIO_W-1:0] radio;
    logic               sweep;     // closed by the aging sweep, no radio
    logic [TAG_W-1:0]   tag;
    logic [AC_W-1:0]    ac;
    logic [6:0]         expired;   // expired prefix, up to 64
    logic [MPDUN_W-1:0] retries;   // retries sent
    logic [MPDUN_W-1:0] fresh;     // new frames sent
    logic [SN_W-1:0]    first_sn;  // SN of the first new frame
    logic [AIR_W-1:0]   estimate;
  } batch_rec_t;

  // Reciprocal of a rate code, 1/code = mant * 2^-(exp + 23)
  typedef struct packed {
    logic [RSHIFT_W-1:0] exp;
    logic [RECIP_W-1:0]  mant;
  } recip_t;

  typedef enum logic {
    OP_BUDGET  = 1'b0,  // (span - overhead) * rate / 512, bytes
    OP_AIRTIME = 1'b1   // overhead + 8 * bytes / rate, AIR_W units
  } rcp_op_e;

  typedef struct packed {
    rcp_op_e            kind;
    logic [RADIO_W-1:0] radio;  // selects the PPDU overhead
    logic [TXOP_W-1:0]  span;   // OP_BUDGET time, 1/16 us
    logic [BYTES_W-1:0] bytes;  // OP_AIRTIME
    logic [RATE_W-1:0]  rate;
    recip_t             recip;
  } rcp_op_t;

  // Scheduler candidate
  typedef struct packed {
    logic [STA_W-1:0] sta;
    logic [TID_W-1:0] tid;
    logic [DEF_W-1:0] deficit;
  } cand_t;

  // Head frame of a queue: first retry, else the frame at the send pointer
  typedef struct packed {
    logic [TS_W-1:0] ts;
    logic            lossless;  // management or EAPOL, never expires
  } head_t;

  // Backlog or head change of one queue, buffer to scheduler
  typedef struct packed {
    queue_t queue;
    logic   backlog;  // retries or unsent frames held
    head_t  head;     // meaningful with backlog
  } qevt_t;

  // Queue-state read for the aging sweep
  typedef struct packed {
    logic               floor_valid;
    logic               floor_none;  // no unmarked data frame
    logic [TS_W-1:0]    floor_ts;    // else none is older
    logic [DESCN_W-1:0] retries;     // unsent retries
    logic [DESCN_W-1:0] fresh;       // unsent new frames
    head_t              retry_head;  // first retry, when retries != 0
    head_t              send_head;   // frame at the send pointer, when fresh != 0
  } peek_t;

  typedef struct packed {
    logic [RADIO_W-1:0] radio;
    logic [AC_W-1:0]    ac;
    logic [STA_W-1:0]   sta;
    logic [DEF_W-1:0]   delta;  // signed, added to the deficit
  } def_upd_t;

  typedef struct packed {
    queue_t                 queue;
    logic [MPDUN_W+5:0]     count;  // released descriptors
  } occ_dec_t;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  typedef struct packed {
    logic [TXOP_W-1:0]    txop_limit;
    logic [QUANTUM_W-1:0] quantum;
    logic [LIFE_W-1:0]    lifetime;
    logic [RETRY_W-1:0]   retry_limit;
    logic [ALPHA_W-1:0]   alpha;  // signed exponent
  } ac_cfg_t;

  typedef struct packed {
    logic                      enable;
    logic [N_RADIO-1:0]        radios;
    logic                      sleep;
    logic [WEIGHT_W-1:0]       weight;
    logic [BYTES_W-1:0]        max_bytes;
    logic [MPDUN_W-1:0]        max_mpdus;
    logic [N_TID*WINC_W-1:0]   win;
    logic [US_W-1:0]           twt_start;
    logic [US_W-1:0]           twt_duration;  // zero means no service period
    logic [US_W-1:0]           twt_interval;
  } sta_cfg_t;

  typedef struct packed {
    logic [STA_W-1:0] sta;
    sta_cfg_t         cfg;
  } sta_wr_t;

  // Counter events
  typedef enum logic [1:0] {
    CNT_ENQ     = 2'd0,
    CNT_DROP    = 2'd1,
    CNT_AIRTIME = 2'd2
  } cnt_e;

  typedef struct packed {
    cnt_e             kind;
    logic [STA_W-1:0] sta;
    logic [AC_W-1:0]  ac;
    logic [MEAS_W-1:0] amount;
  } cnt_evt_t;

  typedef struct packed {
    logic [RADIO_W-1:0] radio;
    logic [STA_W-1:0]   sta;
    logic               set;
  } tim_evt_t;

endpackage
