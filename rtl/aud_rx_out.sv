// ============================================================================
// aud_rx_out.sv  Delivery queues, store reads and host port
// ============================================================================

module aud_rx_out
  import aud_rx_pkg::*;
  import aud_rx_out_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Direct entries
    input  logic i_dir_valid,
    output logic o_dir_ready,
    input  dir_t i_dir,

    // Release entries
    input  logic i_rel_valid,
    output logic o_rel_ready,
    input  rel_t i_rel,

    // Discarded fragment chains
    input  logic  i_disc_valid,
    output logic  o_disc_ready,
    input  disc_t i_disc,

    // Store reads and slot frees
    output logic               o_desc_rd_en,
    output logic  [SLOT_W-1:0] o_desc_rd_slot,
    input  desc_t              i_desc_rd_data,
    input  logic  [SLOT_W-1:0] i_desc_rd_next,
    output logic               o_slot_free_valid,
    output logic  [SLOT_W-1:0] o_slot_free,

    // Delivery port
    output logic         o_dlv_tvalid,
    input  logic         i_dlv_tready,
    output logic [127:0] o_dlv_tdata,
    output logic         o_dlv_tlast
);

  localparam int DIR_DEPTH = 8;
  localparam int DISC_DEPTH = 4;
  localparam int PARK_DEPTH = 4;
  localparam int OUT_DEPTH = 5;
  localparam int READ_LIMIT = 4;
  localparam int OUT_CW = $clog2(OUT_DEPTH + 1);
  localparam int RP_DEPTH = 2;
  localparam int N_SRC = 3;
  localparam int SRC_W = 2;
  localparam int DREAD_W = 3;
  localparam int FRAG_MAX = 16;
  localparam int LOST_W = 2;
  localparam logic [LOST_W-1:0] LOST_MAX = 2'd3;

  // Release reads past the queue: candidate, two read stages, two replays
  // and the chain continuation
  localparam int N_FLIGHT = 6;

  // ==========================================================================
  // Input queues
  // ==========================================================================

  dir_ent_t                 dir_in;
  dir_ent_t                 dir_head;
  logic                     dir_push;
  logic                     dir_full;
  logic                     dir_empty;
  logic                     dir_pop;
  disc_t                    disc_head;
  logic                     disc_push;
  logic                     disc_full;
  logic                     disc_empty;
  logic                     disc_pop;
  logic     [ TICKET_W-1:0] rel_ticket;
  logic     [REL_DEPTH-1:0] rel_q_valid;
  rel_ent_t [REL_DEPTH-1:0] rel_q;
  logic                     cand_valid;
  rd_t                      cand;
  logic                     cand_take;
  logic                     oldest_dir_valid;
  logic     [ TICKET_W-1:0] oldest_dir_ticket;

  assign o_dir_ready  = !dir_full;
  assign o_disc_ready = !disc_full;
  assign dir_push     = i_dir_valid && o_dir_ready;
  assign disc_push    = i_disc_valid && o_disc_ready;

  // A direct entry records the number of release entries pushed before it.
  // One pushed in the same cycle as a release entry counts as the older.
  assign dir_in       = '{dir: i_dir, ticket: rel_ticket};

  /* verilator lint_off PINCONNECTEMPTY */
  aud_fifo #(
      .DEPTH(DIR_DEPTH),
      .WIDTH($bits(dir_ent_t))
  ) u_dir_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (dir_push),
      .i_data (dir_in),
      .o_full (dir_full),
      .i_pop  (dir_pop),
      .o_data (dir_head),
      .o_empty(dir_empty),
      .o_count()
  );

  aud_fifo #(
      .DEPTH(DISC_DEPTH),
      .WIDTH($bits(disc_t))
  ) u_disc_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (disc_push),
      .i_data (i_disc),
      .o_full (disc_full),
      .i_pop  (disc_pop),
      .o_data (disc_head),
      .o_empty(disc_empty),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Release queue and its read candidate
  aud_rx_out_rel u_rel (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rel_valid  (i_rel_valid),
      .o_rel_ready  (o_rel_ready),
      .i_rel        (i_rel),
      .o_ticket     (rel_ticket),
      .i_dir_valid  (oldest_dir_valid),
      .i_dir_ticket (oldest_dir_ticket),
      .o_cand_valid (cand_valid),
      .o_cand       (cand),
      .i_cand_take  (cand_take),
      .o_queue_valid(rel_q_valid),
      .o_queue      (rel_q)
  );

  // ==========================================================================
  // Read pipeline state
  // ==========================================================================

  // Store read stages: issue, then data RAM_LAT cycles later
  logic                a_go;
  rd_t                 a_rd;
  logic                r1_valid_r;
  rd_t                 r1_r;
  logic                r2_valid_r;
  rd_t                 r2_r;

  // Reads cancelled behind a fragment chain, issued again after it
  logic [RP_DEPTH-1:0] rp_valid_r;
  rd_t  [RP_DEPTH-1:0] rp_r;

  // Fragment chain continuation
  logic                chain_mode_r;
  logic                chain_valid_r;
  rd_t                 chain_r;

  // Return state
  logic                msdu_open_r;
  logic [    SN_W-1:0] expect_r;
  logic [ DREAD_W-1:0] dir_reads_r;
  logic [  OUT_CW-1:0] out_count;
  logic [  OUT_CW-1:0] in_flight;
  logic [  LOST_W-1:0] read_lost_r;

  // ==========================================================================
  // Order checks
  // ==========================================================================

  logic [N_FLIGHT-1:0] flight_valid;
  rd_t  [N_FLIGHT-1:0] flight;
  logic [N_FLIGHT-1:0] flight_rel;

  assign flight = {chain_r, rp_r[1], rp_r[0], r2_r, r1_r, cand};
  assign flight_valid = {
    chain_valid_r, rp_valid_r[1], rp_valid_r[0], r2_valid_r, r1_valid_r, cand_valid
  };

  always_comb begin
    for (int entry = 0; entry < N_FLIGHT; entry++) begin
      flight_rel[entry] = flight_valid[entry] && (flight[entry].src == SRC_REL);
    end
  end

  // A release entry in the queue is ahead of a direct entry when its ticket
  // is below the direct entry's count. A release read that has left the
  // queue is ahead of every waiting direct entry, because a release starts
  // only after every older direct entry has left.
  function automatic logic release_ahead(
      input logic [SESS_W-1:0] sess, input logic [TICKET_W-1:0] ticket,
      input logic [REL_DEPTH-1:0] queue_valid, input rel_ent_t [REL_DEPTH-1:0] queue,
      input logic [N_FLIGHT-1:0] reads_valid, input rd_t [N_FLIGHT-1:0] reads);
    logic [TICKET_W-1:0] age;
    logic                ahead;
    ahead = 1'b0;
    for (int entry = 0; entry < REL_DEPTH; entry++) begin
      age = queue[entry].ticket - ticket;
      if (queue_valid[entry] && queue[entry].rel.sess == sess && age[TICKET_W-1]) begin
        ahead = 1'b1;
      end
    end
    for (int entry = 0; entry < N_FLIGHT; entry++) begin
      if (reads_valid[entry] && reads[entry].sess == sess) begin
        ahead = 1'b1;
      end
    end
    return ahead;
  endfunction

  // ==========================================================================
  // Direct entries
  // ==========================================================================

  // A direct entry held back by a release of its own session moves to the
  // park queue, so that direct entries of other sessions pass it. Later
  // entries of a parked session park behind it.
  logic     [PARK_DEPTH-1:0] park_valid;
  dir_ent_t [PARK_DEPTH-1:0] park_q;
  dir_ent_t                  park_head;
  logic                      park_full;
  logic                      park_pop;
  logic                      park_push;
  logic                      park_ok;
  logic                      head_ok;
  logic                      head_blocked;
  logic                      head_in_park;

  assign park_head = park_q[0];

  always_comb begin
    head_in_park = 1'b0;
    for (int entry = 0; entry < PARK_DEPTH; entry++) begin
      if (park_valid[entry] && park_q[entry].dir.sess == dir_head.dir.sess) begin
        head_in_park = 1'b1;
      end
    end
  end

  assign park_ok = park_valid[0] && !release_ahead(
      park_head.dir.sess, park_head.ticket, rel_q_valid, rel_q, flight_rel, flight
  );
  assign head_blocked = release_ahead(
      dir_head.dir.sess, dir_head.ticket, rel_q_valid, rel_q, flight_rel, flight
  );
  assign head_ok = !dir_empty && !head_in_park && !head_blocked;
  assign park_push = !dir_empty && (head_in_park || head_blocked) && !park_full;

  aud_rx_out_queue #(
      .DEPTH(PARK_DEPTH),
      .WIDTH($bits(dir_ent_t))
  ) u_park (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (park_push),
      .i_data (dir_head),
      .o_full (park_full),
      .i_pop  (park_pop),
      .o_valid(park_valid),
      .o_data (park_q)
  );

  // Entries carried whole bypass the store reads. They wait while a beat
  // chain is open at the buffer input and while an earlier stored direct
  // entry is still being read.
  logic  imm_room;
  logic  imm_open;
  logic  imm_from_park;
  logic  imm_from_head;
  logic  imm_go;
  beat_t imm_beat;

  // Each view of a direct entry reads only its own fields. The agreement
  // flag is not used, so that entries after an agreement delete still wait
  // for the release that flushed it.
  // verilator lint_off UNUSEDSIGNAL
  function automatic beat_t whole_beat(input dir_t dir);
    return '{desc: dir.desc, first: 1'b1, last: 1'b1, status: dir.status, skip: dir.skip};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  assign imm_room = 32'(out_count) + 32'(in_flight) + 1 <= OUT_DEPTH;
  assign imm_open = imm_room && !msdu_open_r && (dir_reads_r == '0) && (read_lost_r != LOST_MAX);
  assign imm_from_park = imm_open && park_ok && !park_head.dir.stored;
  assign imm_from_head = imm_open && !imm_from_park && head_ok && !dir_head.dir.stored;
  assign imm_go = imm_from_park || imm_from_head;
  assign imm_beat = imm_from_park ? whole_beat(park_head.dir) : whole_beat(dir_head.dir);

  // Stored entries read the store from their first slot
  logic dirs_from_park;
  logic dirs_from_head;
  logic dirs_valid;
  rd_t  dirs_rd;

  // verilator lint_off UNUSEDSIGNAL
  function automatic rd_t stored_read(input dir_t dir);
    rd_t read;
    read        = '0;
    read.src    = SRC_DIR;
    read.slot   = dir.slot;
    read.first  = 1'b1;
    read.status = dir.status;
    read.sn     = dir.skip;
    read.sess   = dir.sess;
    return read;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  assign dirs_from_park = park_ok && park_head.dir.stored;
  assign dirs_from_head = !dirs_from_park && head_ok && dir_head.dir.stored;
  assign dirs_valid = dirs_from_park || dirs_from_head;
  assign dirs_rd = dirs_from_park ? stored_read(park_head.dir) : stored_read(dir_head.dir);

  // Park entries are older than every entry of the direct FIFO
  assign oldest_dir_valid = park_valid[0] || !dir_empty;
  assign oldest_dir_ticket = park_valid[0] ? park_head.ticket : dir_head.ticket;

  // ==========================================================================
  // Discarded chains
  // ==========================================================================

  rd_t disc_rd;

  assign disc_rd = '{
          src: SRC_DISC,
          slot: disc_head.slot,
          first: 1'b1,
          by_count: 1'b1,
          left: disc_head.count,
          status: disc_head.status,
          sn: '0,
          rel_first: 1'b0,
          chain: 1'b0,
          sess: '0
      };

  // ==========================================================================
  // Read issue
  // ==========================================================================

  // A fragment chain owns the read port until its last descriptor returns.
  // Otherwise cancelled reads go first, then the three sources take turns
  // by MSDU. Reads keep at most READ_LIMIT beats buffered or in flight and
  // yield to a bypassing direct entry, which has the rest of the buffer, so
  // that few beats are ever ahead of a direct entry.
  logic             credit;
  logic [N_SRC-1:0] request;
  logic [N_SRC-1:0] grant;
  logic [SRC_W-1:0] grant_src;
  logic [SRC_W-1:0] last_src_r;
  logic             granted;
  logic             rp_pop;
  logic             chain_issue;
  logic             read_pending;

  assign in_flight = OUT_CW'(r1_valid_r) + OUT_CW'(r2_valid_r);
  assign credit = 32'(out_count) + 32'(in_flight) + 32'(imm_go) + 1 <= READ_LIMIT;
  assign request = {!disc_empty, cand_valid, dirs_valid};

  always_comb begin
    granted   = 1'b0;
    grant_src = '0;
    for (int pass = 0; pass < 2; pass++) begin
      for (int src = 0; src < N_SRC; src++) begin
        if (!granted && request[src] && (pass == 1 || SRC_W'(src) > last_src_r)) begin
          granted   = 1'b1;
          grant_src = SRC_W'(src);
        end
      end
    end
  end

  always_comb begin
    a_go        = 1'b0;
    a_rd        = chain_r;
    grant       = '0;
    rp_pop      = 1'b0;
    chain_issue = 1'b0;
    if (chain_mode_r) begin
      chain_issue = chain_valid_r && credit;
      a_go        = chain_issue;
    end else if (rp_valid_r[0]) begin
      rp_pop = credit;
      a_go   = credit;
      a_rd   = rp_r[0];
    end else if (credit && granted) begin
      a_go             = 1'b1;
      grant[grant_src] = 1'b1;
      case (grant_src)
        SRC_W'(SRC_DIR): a_rd = dirs_rd;
        SRC_W'(SRC_REL): a_rd = cand;
        default:         a_rd = disc_rd;
      endcase
    end
  end

  // Bypassing direct entries win the buffer over reads, but after LOST_MAX
  // lost cycles in a row a waiting read goes first, so that a stream of
  // direct entries cannot starve the other sources.
  assign read_pending = chain_mode_r ? chain_valid_r : (rp_valid_r[0] || granted);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_lost_r <= '0;
    end else if (a_go || !read_pending) begin
      read_lost_r <= '0;
    end else if (imm_go) begin
      read_lost_r <= read_lost_r + 1'b1;
    end
  end

  assign cand_take = grant[SRC_REL];
  assign disc_pop  = grant[SRC_DISC];
  assign park_pop  = imm_from_park || (grant[SRC_DIR] && dirs_from_park);
  assign dir_pop   = imm_from_head || (grant[SRC_DIR] && dirs_from_head) || park_push;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_src_r <= '0;
    end else if (!chain_mode_r && !rp_valid_r[0] && credit && granted) begin
      last_src_r <= grant_src;
    end
  end

  assign o_desc_rd_en   = a_go;
  assign o_desc_rd_slot = a_rd.slot;

  // ==========================================================================
  // Read stages
  // ==========================================================================

  // When a chain starts, the reads issued behind its first descriptor are
  // cancelled and kept for replay, because the chain's own descriptors must
  // leave first.
  logic                squash_r1;
  logic                squash_r2;
  logic                r2_take;
  logic [RP_DEPTH-1:0] rp_valid_nxt;
  rd_t  [RP_DEPTH-1:0] rp_nxt;
  rd_t  [         3:0] squash_list;
  logic [         3:0] squash_list_valid;
  logic [         1:0] squash_fill;

  assign squash_r1 = chain_mode_r && r1_valid_r && !r1_r.chain;
  assign squash_r2 = chain_mode_r && r2_valid_r && !r2_r.chain;
  assign r2_take   = r2_valid_r && !squash_r2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
      r2_valid_r <= 1'b0;
    end else begin
      r1_valid_r <= a_go;
      r2_valid_r <= r1_valid_r && !squash_r1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_go) begin
      r1_r <= a_rd;
    end
    if (r1_valid_r) begin
      r2_r <= r1_r;
    end
  end

  // Cancelled reads keep their order: data stage, issue stage, then any
  // replay still waiting
  assign squash_list       = {rp_r[1], rp_r[0], r1_r, r2_r};
  assign squash_list_valid = {rp_valid_r[1], rp_valid_r[0], squash_r1, squash_r2};

  always_comb begin
    rp_valid_nxt = rp_valid_r;
    rp_nxt       = rp_r;
    squash_fill  = '0;
    if (rp_pop) begin
      rp_valid_nxt = {1'b0, rp_valid_r[1]};
      rp_nxt[0]    = rp_r[1];
    end
    if (squash_r1 || squash_r2) begin
      rp_valid_nxt = '0;
      for (int entry = 0; entry < 4; entry++) begin
        if (squash_list_valid[entry] && squash_fill < 2'(RP_DEPTH)) begin
          rp_nxt[squash_fill[0]]       = squash_list[entry];
          rp_valid_nxt[squash_fill[0]] = 1'b1;
          squash_fill                  = squash_fill + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rp_valid_r <= '0;
    end else begin
      rp_valid_r <= rp_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    rp_r <= rp_nxt;
  end

  // ==========================================================================
  // Returned descriptors
  // ==========================================================================

  desc_t              ret_desc;
  logic               ret_more;
  logic  [  SN_W-1:0] ret_base;
  logic  [SKIP_W-1:0] ret_skip;
  beat_t              ret_beat;
  rd_t                chain_nxt;

  assign ret_desc = i_desc_rd_data;
  assign ret_more = r2_r.by_count ? (r2_r.left > (FN_W + 1)'(1)) : ret_desc.more;
  assign ret_base = r2_r.rel_first ? r2_r.sn : expect_r;

  // Skip counts go on the first descriptor of an MSDU only
  always_comb begin
    ret_skip = '0;
    if (r2_r.first && r2_r.src == SRC_REL) begin
      ret_skip = SKIP_W'(sn_dist(ret_base, ret_desc.seq));
    end else if (r2_r.first && r2_r.src == SRC_DIR) begin
      ret_skip = SKIP_W'(r2_r.sn);
    end
  end

  assign ret_beat = '{
          desc: ret_desc,
          first: r2_r.first,
          last: !ret_more,
          status: r2_r.status,
          skip: ret_skip
      };

  always_comb begin
    chain_nxt           = r2_r;
    chain_nxt.slot      = i_desc_rd_next;
    chain_nxt.first     = 1'b0;
    chain_nxt.rel_first = 1'b0;
    chain_nxt.chain     = 1'b1;
    if (r2_r.by_count) begin
      chain_nxt.left = r2_r.left - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_mode_r  <= 1'b0;
      chain_valid_r <= 1'b0;
      msdu_open_r   <= 1'b0;
      dir_reads_r   <= '0;
    end else begin
      if (chain_issue) begin
        chain_valid_r <= 1'b0;
      end
      if (r2_take && ret_more) begin
        chain_mode_r  <= 1'b1;
        chain_valid_r <= 1'b1;
      end else if (r2_take && r2_r.chain) begin
        chain_mode_r <= 1'b0;
      end
      if (r2_take) begin
        msdu_open_r <= ret_more;
      end
      dir_reads_r <= dir_reads_r + DREAD_W'(grant[SRC_DIR])
          - DREAD_W'(r2_take && r2_r.src == SRC_DIR && !ret_more);
    end
  end

  always_ff @(posedge i_clk) begin
    if (r2_take && ret_more) begin
      chain_r <= chain_nxt;
    end
    if (r2_take && r2_r.first && r2_r.src == SRC_REL) begin
      expect_r <= ret_desc.seq + 1'b1;
    end
  end

  // A slot is freed once its descriptor and link are out of the RAM
  logic              free_valid_r;
  logic [SLOT_W-1:0] free_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r <= 1'b0;
    end else begin
      free_valid_r <= r2_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r2_take) begin
      free_slot_r <= r2_r.slot;
    end
  end

  assign o_slot_free_valid = free_valid_r;
  assign o_slot_free       = free_slot_r;

  // ==========================================================================
  // Delivery port
  // ==========================================================================

  logic  out_valid;
  beat_t out_beat;
  dlv_t  dlv;

  aud_rx_out_buf #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(beat_t))
  ) u_out_buf (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_push_a(imm_go),
      .i_data_a(imm_beat),
      .i_push_b(r2_take),
      .i_data_b(ret_beat),
      .i_pop   (o_dlv_tvalid && i_dlv_tready),
      .o_valid (out_valid),
      .o_data  (out_beat),
      .o_count (out_count)
  );

  always_comb begin
    dlv        = '0;
    dlv.addr   = out_beat.desc.addr;
    dlv.skip   = out_beat.skip;
    dlv.radio  = out_beat.desc.radio;
    dlv.status = out_beat.status;
    dlv.len    = out_beat.desc.len;
    dlv.last   = out_beat.last;
    dlv.first  = out_beat.first;
    dlv.retry  = out_beat.desc.retry;
    dlv.more   = out_beat.desc.more;
    dlv.mgmt   = out_beat.desc.mgmt;
    dlv.qos    = out_beat.desc.qos;
    dlv.tid    = out_beat.desc.tid;
    dlv.sta    = out_beat.desc.sta;
    dlv.frag   = out_beat.desc.frag;
    dlv.seq    = out_beat.desc.seq;
  end

  assign o_dlv_tvalid = out_valid;
  assign o_dlv_tdata  = dlv;
  assign o_dlv_tlast  = out_beat.last;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Delivery port stability under backpressure
  a_dlv_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dlv_tvalid && !i_dlv_tready |=> o_dlv_tvalid && $stable(
      {o_dlv_tdata, o_dlv_tlast}
  ))
  else $error("aud_rx_out: delivery beat changed under backpressure");

  // Input records
  a_disc_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      disc_push |-> i_disc.count != '0 && i_disc.count <= (FN_W + 1)'(FRAG_MAX))
  else $error("aud_rx_out: discard chain of %0d fragments", i_disc.count);

  // Queues and replay
  a_park_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) park_push |-> !park_full || park_pop)
  else $error("aud_rx_out: park queue overflow");

  a_replay_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      squash_r1 || squash_r2 |-> 32'(squash_r1) + 32'(squash_r2) + 32'(rp_valid_r[0])
      + 32'(rp_valid_r[1]) <= RP_DEPTH)
  else $error("aud_rx_out: more cancelled reads than replay entries");

  a_replay_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rp_pop && (squash_r1 || squash_r2)))
  else $error("aud_rx_out: replay issued while reads are cancelled");

  a_dir_reads_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dir_reads_r <= DREAD_W'(5))
  else $error("aud_rx_out: %0d stored direct entries in flight", dir_reads_r);

  // MSDUs are never interleaved at the buffer input
  a_imm_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) imm_go |-> !msdu_open_r)
  else $error("aud_rx_out: direct entry inside an open MSDU");

  a_first_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r2_take |-> r2_r.first == !msdu_open_r)
  else $error("aud_rx_out: descriptor out of its MSDU");

  // A fragment chain has at most FRAG_MAX descriptors
  logic [FN_W:0] chk_frags_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_frags_r <= '0;
    end else if (r2_take) begin
      chk_frags_r <= ret_more ? chk_frags_r + 1'b1 : '0;
    end
  end

  a_chain_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r2_take |-> chk_frags_r < (FN_W + 1)'(FRAG_MAX))
  else $error("aud_rx_out: fragment chain longer than %0d", FRAG_MAX);

  // Every free names the slot whose read returned in the cycle before, and
  // every returned read was issued RAM_LAT cycles earlier
  logic [RAM_LAT-1:0]             chk_issue_valid_r;
  logic [RAM_LAT-1:0][SLOT_W-1:0] chk_issue_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_issue_valid_r <= '0;
    end else begin
      chk_issue_valid_r <= {chk_issue_valid_r[RAM_LAT-2:0], a_go};
    end
    chk_issue_slot_r <= {chk_issue_slot_r[RAM_LAT-2:0], a_rd.slot};
  end

  a_return_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r2_valid_r |-> chk_issue_valid_r[RAM_LAT-1] && chk_issue_slot_r[RAM_LAT-1] == r2_r.slot)
  else $error("aud_rx_out: returned read of slot %0d was not issued", r2_r.slot);

  logic              chk_take_r;
  logic [SLOT_W-1:0] chk_take_slot_r;

  always_ff @(posedge i_clk) begin
    chk_take_r      <= r2_take;
    chk_take_slot_r <= r2_r.slot;
  end

  a_free_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot_free_valid |-> chk_take_r && o_slot_free == chk_take_slot_r)
  else $error("aud_rx_out: slot %0d freed without its read", o_slot_free);

  // A direct entry never leaves ahead of an older release entry of its
  // session, and a release entry never starts ahead of an older direct entry
  logic chk_park_ahead;
  logic chk_head_ahead;

  assign chk_park_ahead = release_ahead(
      park_head.dir.sess, park_head.ticket, rel_q_valid, rel_q, flight_rel, flight
  );
  assign chk_head_ahead = release_ahead(
      dir_head.dir.sess, dir_head.ticket, rel_q_valid, rel_q, flight_rel, flight
  );

  a_park_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) park_pop |-> !chk_park_ahead)
  else $error("aud_rx_out: parked direct entry ahead of an older release of its session");

  a_head_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dir_pop && !park_push |-> !chk_head_ahead && !head_in_park)
  else $error("aud_rx_out: direct entry ahead of an older entry of its session");

`endif

endmodule
