// ============================================================================
// aud_rx_out_pkg.sv  Delivery unit records
// ============================================================================

package aud_rx_out_pkg;

  import aud_rx_pkg::*;

  // Release tickets: the live ones never span more than the release queue
  // plus the release reads in flight, well inside half the ticket space.
  localparam int TICKET_W = 8;

  // Deep enough for the steps of two window moves at 1,024, so that the
  // session pipeline does not stall behind a long release and in-order
  // frames of other sessions keep flowing.
  localparam int REL_DEPTH = 36;

  typedef enum logic [1:0] {
    SRC_DIR  = 2'd0,
    SRC_REL  = 2'd1,
    SRC_DISC = 2'd2,
    SRC_RSV3 = 2'd3
  } src_e;

  // Direct entry with the number of release entries pushed before it
  typedef struct packed {
    dir_t                dir;
    logic [TICKET_W-1:0] ticket;
  } dir_ent_t;

  // Release entry with its own ticket
  typedef struct packed {
    rel_t                rel;
    logic [TICKET_W-1:0] ticket;
  } rel_ent_t;

  // One store read. sn holds the skip of a direct entry, or the expected
  // sequence number on the first read of a release entry.
  typedef struct packed {
    src_e              src;
    logic [SLOT_W-1:0] slot;
    logic              first;
    logic              by_count;
    logic [FN_W:0]     left;
    status_e           status;
    logic [SN_W-1:0]   sn;
    logic              rel_first;
    logic              chain;
    logic [SESS_W-1:0] sess;
  } rd_t;

  // Delivery beat as buffered before the port
  typedef struct packed {
    desc_t             desc;
    logic              first;
    logic              last;
    status_e           status;
    logic [SKIP_W-1:0] skip;
  } beat_t;

endpackage
