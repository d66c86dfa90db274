// ============================================================================
// aud_buf_pkg.sv  Descriptor buffer internal types
// ============================================================================

package aud_buf_pkg;

  import aud_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int N_READER = N_CTX + 1;  // lanes, aging sweep, completion walk
  localparam int READER_W = $clog2(N_READER);
  localparam int WALK_READER = N_CTX;
  localparam int N_HALF = 2;
  localparam int ROW_W = BLOCK_W - 1;  // block number within one half
  localparam int N_ROW = N_BLOCK / N_HALF;
  localparam int N_BANK = SLOTS_PER_BLOCK + 1;  // four slot banks and the link bank
  localparam int LINK_BANK = SLOTS_PER_BLOCK;
  localparam int XSLOT_W = SLOT_W + 1;  // slot 0 to 4, where 4 is past the block
  localparam int LIST_DEPTH = 512;  // blocks touched by one completion walk
  localparam int SWEEP_SLOTS = 64;  // slots of one aging-sweep commit, at most
  localparam int LIST_W = $clog2(LIST_DEPTH) + 1;
  localparam int COUNT_W = DESCN_W;

  localparam logic [XSLOT_W-1:0] PAST_BLOCK = XSLOT_W'(SLOTS_PER_BLOCK);

  // ==========================================================================
  // Records
  // ==========================================================================

  // Slot position that may point past the end of its block
  typedef struct packed {
    logic [BLOCK_W-1:0] block;
    logic [XSLOT_W-1:0] slot;
  } xptr_t;

  // Queue state, one entry per station-TID. Retries start at slot 0 of head.
  typedef struct packed {
    logic               floor_valid;  // floor set by the last sweep commit
    logic               floor_none;   // no unmarked data frame
    logic [TS_W-1:0]    floor_ts;     // else none is older
    logic               enq_open;     // data enqueued since the last open
    logic               chain;        // the queue owns at least one block
    logic [BLOCK_W-1:0] head;
    xptr_t              tail;         // next free slot, slot 1 to 4
    xptr_t              send;         // first unsent new frame
    xptr_t              out_start;    // first outstanding new frame
    logic [COUNT_W-1:0] out_retries;  // outstanding retries, ahead of the unsent ones
    logic [COUNT_W-1:0] retries;      // unsent retries
    logic [COUNT_W-1:0] out_fresh;    // outstanding new frames
    logic [COUNT_W-1:0] fresh;        // unsent new frames
    head_t              retry_head;   // first unsent retry, when retries != 0
    head_t              send_head;    // frame at send, when fresh != 0
  } qstate_t;

  localparam int QSTATE_BITS = $bits(qstate_t);

  // Queue state as returned to a reader or the walk
  typedef struct packed {
    logic [BLOCK_W-1:0] head;
    xptr_t              send;
    xptr_t              out_start;
    logic [COUNT_W-1:0] out_retries;
    logic [COUNT_W-1:0] retries;
    logic [COUNT_W-1:0] out_fresh;
    logic [COUNT_W-1:0] fresh;
  } snap_t;

  typedef enum logic [2:0] {
    QOP_ENQ    = 3'd0,
    QOP_OPEN   = 3'd1,
    QOP_COMMIT = 3'd2,
    QOP_WSTART = 3'd3,
    QOP_WEND   = 3'd4
  } qop_e;

  // End of a completion walk, as seen by the walk
  typedef struct packed {
    walk_mode_e         mode;
    logic [COUNT_W-1:0] kept;
    logic [BLOCK_W-1:0] cursor_block;
    logic [XSLOT_W-1:0] cursor_slot;   // 1 to 4 when kept is non-zero
    logic [LIST_W-1:0]  cursor_index;  // list entry of cursor_block
    logic [LIST_W-1:0]  listed;        // blocks on the list
    logic [BLOCK_W-1:0] last_block;    // last block read, with its link
    logic [BLOCK_W-1:0] last_link;
    head_t              first_kept;    // head of the first kept slot
  } wend_t;

  // Blocks to free and the relink, decided against the current queue state
  typedef struct packed {
    logic [LIST_W-1:0]  free_from;
    logic [LIST_W-1:0]  free_to;
    logic               link;
    logic [BLOCK_W-1:0] link_from;
    logic [BLOCK_W-1:0] link_to;
  } wend_rsp_t;

  // One operation of the queue state pipeline
  typedef struct packed {
    qop_e             kind;
    logic [CTX_W-1:0] ctx;
    queue_t           queue;
    slot_t            slot;
    commit_t          commit;
    head_t            next_head;  // frame a commit leaves in front, if read
    logic             beyond;     // commit took the whole snapshot
    wend_t            wend;
  } qop_t;

  // Block entry of a reader
  typedef struct packed {
    slot_t [SLOTS_PER_BLOCK-1:0] slots;
    logic [BLOCK_W-1:0]          block;
    logic [SLOT_W-1:0]           first;
    logic [SLOT_W:0]             count;  // 1 to 4
  } rd_entry_t;

  // ==========================================================================
  // Functions
  // ==========================================================================

  function automatic head_t head_of(input logic [TS_W-1:0] ts, input logic [CLASS_W-1:0] cls);
    head_t head;
    head.ts       = ts;
    head.lossless = (cls != CLASS_DATA);
    return head;
  endfunction

endpackage
