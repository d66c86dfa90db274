// ============================================================================
// aud_rx_pkg.sv  Receive engine sizes, codes and records
// ============================================================================

package aud_rx_pkg;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  // Reduced builds for proofs and layout set these from the command line
`ifdef AUD_RX_N_STA
  localparam int N_STA = `AUD_RX_N_STA;
`else
  localparam int N_STA = 1024;
`endif
`ifdef AUD_RX_N_SLOT
  localparam int N_SLOT = `AUD_RX_N_SLOT;
`else
  localparam int N_SLOT = 32768;
`endif
`ifdef AUD_RX_N_PAGE
  localparam int N_PAGE = `AUD_RX_N_PAGE;
`else
  localparam int N_PAGE = 4096;
`endif
`ifdef AUD_RX_N_SCTX
  localparam int N_SCTX = `AUD_RX_N_SCTX;
`else
  localparam int N_SCTX = 64;
`endif
`ifdef AUD_RX_N_FCTX
  localparam int N_FCTX = `AUD_RX_N_FCTX;
`else
  localparam int N_FCTX = 64;
`endif

  localparam int N_RADIO = 3;
  localparam int N_TID   = 8;
  localparam int N_TIDX  = N_TID + 1;  // eight TIDs and one for non-QoS and management
  localparam int N_SESS  = N_STA * N_TID;
  localparam int N_CROW  = N_STA * N_TIDX;  // counter rows
  localparam int PAGE_POS = 64;  // sequence numbers per page
  localparam int MAP_ENT = 16;  // page map entries per session
  localparam int WIN_MAX = 1024;
  localparam int SB_WORDS = 32;  // scoreboard words per context, 64 bits each

  localparam int RADIO_W = 2;
  localparam int TID_W   = 3;
  localparam int TIDX_W  = 4;
  localparam int STA_W   = (N_STA > 1) ? $clog2(N_STA) : 1;
  localparam int STAN_W  = STA_W + 1;  // station count, 0 to N_STA
  localparam int SESS_W  = STA_W + TID_W;
  localparam int CROW_W  = $clog2(N_CROW);
  localparam int SLOT_W  = $clog2(N_SLOT);
  localparam int SLOTN_W = SLOT_W + 1;
  localparam int PAGE_W  = $clog2(N_PAGE);
  localparam int PAGEN_W = PAGE_W + 1;
  localparam int POS_W   = $clog2(PAGE_POS);
  localparam int MAPI_W  = $clog2(MAP_ENT);
  localparam int SCTX_W  = $clog2(N_SCTX);
  localparam int FCTX_W  = $clog2(N_FCTX);

  // ==========================================================================
  // Field widths
  // ==========================================================================

  localparam int ADDR_W    = 40;  // host buffer address, bytes
  localparam int LEN_W     = 14;  // MPDU length, bytes
  localparam int SN_W      = 12;
  localparam int FN_W      = 4;
  localparam int STAF_W    = 10;  // station field of the external records
  localparam int WINC_W    = 2;
  localparam int TIME_W    = 16;  // time base ticks
  localparam int TICKDIV_W = 16;
  localparam int CNT_W     = 32;
  localparam int SKIP_W    = 12;
  localparam int LASTS_W   = 6;  // order stamp, last fragments counted at the input

  localparam int SN_MOD       = 1 << SN_W;
  localparam int SN_HALF      = SN_MOD / 2;
  localparam int MPDU_LEN_MAX = 11454;

  // Read latency of the RAM wrappers, address to data
  localparam int RAM_LAT = 2;

  // ==========================================================================
  // Codes
  // ==========================================================================

  typedef enum logic [1:0] {
    KIND_MPDU = 2'd0,
    KIND_BAR  = 2'd1,
    KIND_RSV2 = 2'd2,
    KIND_RSV3 = 2'd3
  } kind_e;

  typedef enum logic [2:0] {
    ST_DELIVERED    = 3'd0,
    ST_DUPLICATE    = 3'd1,
    ST_OLD          = 3'd2,
    ST_NO_SPACE     = 3'd3,
    ST_DEFRAG_ERROR = 3'd4,
    ST_FLUSHED      = 3'd5,
    ST_INVALID      = 3'd6,
    ST_RSV7         = 3'd7
  } status_e;

  typedef enum logic [WINC_W-1:0] {
    WIN_64   = 2'd0,
    WIN_256  = 2'd1,
    WIN_512  = 2'd2,
    WIN_1024 = 2'd3
  } win_e;

  typedef enum logic [1:0] {
    ANS_OK         = 2'd0,
    ANS_NO_CONTEXT = 2'd1
  } ans_status_e;

  typedef enum logic [1:0] {
    CMD_NONE    = 2'd0,
    CMD_AGR_ADD = 2'd1,
    CMD_AGR_DEL = 2'd2,
    CMD_STA_DEL = 2'd3
  } cmd_op_e;

  function automatic logic [10:0] win_size(input logic [WINC_W-1:0] code);
    case (code)
      WIN_64:  return 11'd64;
      WIN_256: return 11'd256;
      WIN_512: return 11'd512;
      default: return 11'd1024;
    endcase
  endfunction

  // Sequence distance b - a modulo 4096
  function automatic logic [SN_W-1:0] sn_dist(input logic [SN_W-1:0] a, input logic [SN_W-1:0] b);
    return b - a;
  endfunction

  // ==========================================================================
  // External records
  // ==========================================================================

  // Receive input beat, one record
  typedef struct packed {
    logic [ADDR_W-1:0] addr;      // 127:88
    logic [38:0]       reserved;  // 87:49
    logic [LEN_W-1:0]  len;       // 48:35
    logic [1:0]        kind;      // 34:33
    logic              retry;     // 32
    logic              more;      // 31
    logic              mgmt;      // 30
    logic              qos;       // 29
    logic [TID_W-1:0]  tid;       // 28:26
    logic [STAF_W-1:0] sta;       // 25:16
    logic [FN_W-1:0]   frag;      // 15:12
    logic [SN_W-1:0]   seq;       // 11:0
  } rx_rec_t;

  // Delivery beat, one descriptor
  typedef struct packed {
    logic [ADDR_W-1:0]  addr;      // 127:88
    logic [21:0]        reserved;  // 87:66
    logic [SKIP_W-1:0]  skip;      // 65:54
    logic [RADIO_W-1:0] radio;     // 53:52
    logic [2:0]         status;    // 51:49
    logic [LEN_W-1:0]   len;       // 48:35
    logic               last;      // 34
    logic               first;     // 33
    logic               retry;     // 32
    logic               more;      // 31
    logic               mgmt;      // 30
    logic               qos;       // 29
    logic [TID_W-1:0]   tid;       // 28:26
    logic [STAF_W-1:0]  sta;       // 25:16
    logic [FN_W-1:0]    frag;      // 15:12
    logic [SN_W-1:0]    seq;       // 11:0
  } dlv_t;

  // BlockAck query
  typedef struct packed {
    logic [WINC_W-1:0] size;  // 14:13
    logic [TID_W-1:0]  tid;   // 12:10
    logic [STAF_W-1:0] sta;   // 9:0
  } qry_t;

  // BlockAck answer header beat
  typedef struct packed {
    logic [33:0]       reserved;   // 63:30
    logic [1:0]        status;     // 29:28
    logic [SN_W-1:0]   ssn;        // 27:16
    logic              reserved0;  // 15
    logic [WINC_W-1:0] size;       // 14:13
    logic [TID_W-1:0]  tid;        // 12:10
    logic [STAF_W-1:0] sta;        // 9:0
  } ans_hdr_t;

  // ==========================================================================
  // Internal records
  // ==========================================================================

  // Descriptor as carried between units and kept in the store
  typedef struct packed {
    logic [ADDR_W-1:0]  addr;
    logic [LEN_W-1:0]   len;
    logic [RADIO_W-1:0] radio;
    logic               retry;
    logic               more;
    logic               mgmt;
    logic               qos;
    logic [TID_W-1:0]   tid;
    logic [STAF_W-1:0]  sta;
    logic [FN_W-1:0]    frag;
    logic [SN_W-1:0]    seq;
  } desc_t;

  // Register command, from the register unit through the input arbiter
  typedef struct packed {
    cmd_op_e           op;
    logic [STA_W-1:0]  sta;
    logic [TID_W-1:0]  tid;
    logic [WINC_W-1:0] win;
    logic [SN_W-1:0]   ssn;
  } cmd_t;

  // Record after arbitration, to the session pipeline or the fragment unit.
  // A record with pass set leaves at once with the given status. resv tells
  // that one slot and one page were reserved for it at its handshake. lasts
  // is the number of last fragments sent to the fragment unit before it.
  typedef struct packed {
    logic [LASTS_W-1:0] lasts;
    logic               is_cmd;
    cmd_t               cmd;
    logic               is_bar;
    desc_t              desc;
    logic               pass;
    status_e            status;
    logic               agr;
    logic               resv;
  } rec_t;

  // Scoreboard update at a radio's input handshake
  typedef struct packed {
    logic              is_bar;
    logic [STA_W-1:0]  sta;
    logic [TID_W-1:0]  tid;
    logic [WINC_W-1:0] win;
    logic [SN_W-1:0]   seq;
  } sb_upd_t;

  // Completed MSDU from the fragment unit: first fragment's descriptor and
  // slot, and the order stamp and page reservation of the last fragment
  typedef struct packed {
    logic [LASTS_W-1:0] lasts;
    desc_t              desc;
    logic [ SLOT_W-1:0] slot;
    logic               resv;
  } grp_t;

  // Direct delivery entry. With stored set the descriptors are read from the
  // store from slot on, following the fragment chain.
  typedef struct packed {
    desc_t             desc;
    logic              stored;
    logic [SLOT_W-1:0] slot;
    status_e           status;
    logic [SKIP_W-1:0] skip;
    logic              agr;
    logic [SESS_W-1:0] sess;
  } dir_t;

  // Release entry: positions of one page in sequence order with their slots.
  // expect is the sequence number after the last one delivered for the
  // session, for the skip counts.
  typedef struct packed {
    logic [SESS_W-1:0]                sess;
    status_e                          status;
    logic [SN_W-1:0]                  expect_sn;
    logic [PAGE_POS-1:0]              mask;
    logic [PAGE_POS-1:0][SLOT_W-1:0]  slots;
  } rel_t;

  // Fragments discarded by the fragment unit, read from the store by chain
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [FN_W:0]     count;  // fragments in the chain, 1 to 16
    status_e           status;
  } disc_t;

  function automatic logic [SESS_W-1:0] sess_of(input logic [STA_W-1:0] sta,
                                                input logic [TID_W-1:0] tid);
    return {sta, tid};
  endfunction

endpackage
