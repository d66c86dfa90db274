// ============================================================================
// rx_reo_check.sv  Proof harness for the session pipeline and store
// ============================================================================

module rx_reo_check
  import aud_rx_pkg::*;
  import aud_rx_reo_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [TIME_W-1:0]            i_now,
    input logic [N_TID-1:0][TIME_W-1:0] i_timeout,

    // Records and completed groups
    input logic i_rec_valid,
    input rec_t i_rec,
    input logic i_grp_valid,
    input grp_t i_grp,

    // Slot taken for a group, and frees of delivered slots
    input logic              i_grp_slot_take,
    input logic              i_slot_free_valid,
    input logic [SLOT_W-1:0] i_slot_free,

    input logic i_dir_ready,
    input logic i_rel_ready
);

  localparam int COUNT_W = 8;
  localparam int INDEX_W = (PAGE_W > 2) ? PAGE_W : 2;

  logic                               init_done;
  logic                               rec_ready;
  logic                               grp_ready;
  logic                               cmd_done;
  logic                               slot_resv_rel;
  logic                               page_resv_rel;
  logic                               slot_valid;
  logic [  SLOT_W-1:0]                slot;
  logic                               slot_take;
  logic                               page_valid;
  logic [  PAGE_W-1:0]                page;
  logic                               page_take;
  logic                               page_free_valid;
  logic [  PAGE_W-1:0]                page_free;
  logic                               dw_valid;
  logic [  SLOT_W-1:0]                dw_slot;
  desc_t                              dw_desc;
  logic [  TIME_W-1:0]                dw_time;
  logic                               time_rd_en;
  logic [  SLOT_W-1:0]                time_rd_slot;
  logic [  TIME_W-1:0]                time_rd_data;
  logic                               mask_rd_en;
  logic [  PAGE_W-1:0]                mask_rd_page;
  logic [PAGE_POS-1:0]                mask_rd_data;
  logic                               mask_wr_en;
  logic [  PAGE_W-1:0]                mask_wr_page;
  logic [PAGE_POS-1:0]                mask_wr_data;
  logic                               pslot_rd_en;
  logic [  PAGE_W-1:0]                pslot_rd_page;
  logic [PAGE_POS-1:0][  SLOT_W-1:0]  pslot_rd_data;
  logic                               pslot_wr_en;
  logic [  PAGE_W-1:0]                pslot_wr_page;
  logic [   POS_W-1:0]                pslot_wr_pos;
  logic [  SLOT_W-1:0]                pslot_wr_slot;
  logic                               dir_valid;
  dir_t                               dir;
  logic                               rel_valid;
  rel_t                               rel;
  logic [ SLOTN_W-1:0]                free_slots;
  logic [ PAGEN_W-1:0]                free_pages;
  logic                               grp_slot_valid;
  logic [  SLOT_W-1:0]                grp_slot;

  aud_rx_reo u_reo (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_init_done      (init_done),
      .i_now            (i_now),
      .i_timeout        (i_timeout),
      .i_rec_valid      (i_rec_valid),
      .o_rec_ready      (rec_ready),
      .i_rec            (i_rec),
      .i_grp_valid      (i_grp_valid),
      .o_grp_ready      (grp_ready),
      .i_grp            (i_grp),
      .o_cmd_done       (cmd_done),
      .o_slot_resv_rel  (slot_resv_rel),
      .o_page_resv_rel  (page_resv_rel),
      .i_slot_valid     (slot_valid),
      .i_slot           (slot),
      .o_slot_take      (slot_take),
      .i_page_valid     (page_valid),
      .i_page           (page),
      .o_page_take      (page_take),
      .o_page_free_valid(page_free_valid),
      .o_page_free      (page_free),
      .o_dw_valid       (dw_valid),
      .o_dw_slot        (dw_slot),
      .o_dw_desc        (dw_desc),
      .o_dw_time        (dw_time),
      .o_time_rd_en     (time_rd_en),
      .o_time_rd_slot   (time_rd_slot),
      .i_time_rd_data   (time_rd_data),
      .o_mask_rd_en     (mask_rd_en),
      .o_mask_rd_page   (mask_rd_page),
      .i_mask_rd_data   (mask_rd_data),
      .o_mask_wr_en     (mask_wr_en),
      .o_mask_wr_page   (mask_wr_page),
      .o_mask_wr_data   (mask_wr_data),
      .o_pslot_rd_en    (pslot_rd_en),
      .o_pslot_rd_page  (pslot_rd_page),
      .i_pslot_rd_data  (pslot_rd_data),
      .o_pslot_wr_en    (pslot_wr_en),
      .o_pslot_wr_page  (pslot_wr_page),
      .o_pslot_wr_pos   (pslot_wr_pos),
      .o_pslot_wr_slot  (pslot_wr_slot),
      .o_dir_valid      (dir_valid),
      .i_dir_ready      (i_dir_ready),
      .o_dir            (dir),
      .o_rel_valid      (rel_valid),
      .i_rel_ready      (i_rel_ready),
      .o_rel            (rel)
  );

  // The fragment slot port serves the groups that the environment makes up
  aud_rx_store u_store (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_free_slots     (free_slots),
      .o_free_pages     (free_pages),
      .o_reo_slot_valid (slot_valid),
      .o_reo_slot       (slot),
      .i_reo_slot_take  (slot_take),
      .o_frag_slot_valid(grp_slot_valid),
      .o_frag_slot      (grp_slot),
      .i_frag_slot_take (i_grp_slot_take),
      .i_slot_free_valid(i_slot_free_valid),
      .i_slot_free      (i_slot_free),
      .o_page_valid     (page_valid),
      .o_page           (page),
      .i_page_take      (page_take),
      .i_page_free_valid(page_free_valid),
      .i_page_free      (page_free),
      .i_reo_dw_valid   (dw_valid),
      .i_reo_dw_slot    (dw_slot),
      .i_reo_dw_desc    (dw_desc),
      .i_reo_dw_time    (dw_time),
      .i_frag_dw_valid  (1'b0),
      .o_frag_dw_ready  (),
      .i_frag_dw_slot   ('0),
      .i_frag_dw_desc   ('0),
      .i_frag_dw_time   ('0),
      .i_link_valid     (1'b0),
      .i_link_slot      ('0),
      .i_link_next      ('0),
      .i_time_rd_en     (time_rd_en),
      .i_time_rd_slot   (time_rd_slot),
      .o_time_rd_data   (time_rd_data),
      .i_desc_rd_en     (1'b0),
      .i_desc_rd_slot   ('0),
      .o_desc_rd_data   (),
      .o_desc_rd_next   (),
      .i_mask_rd_en     (mask_rd_en),
      .i_mask_rd_page   (mask_rd_page),
      .o_mask_rd_data   (mask_rd_data),
      .i_mask_wr_en     (mask_wr_en),
      .i_mask_wr_page   (mask_wr_page),
      .i_mask_wr_data   (mask_wr_data),
      .i_pslot_rd_en    (pslot_rd_en),
      .i_pslot_rd_page  (pslot_rd_page),
      .o_pslot_rd_data  (pslot_rd_data),
      .i_pslot_wr_en    (pslot_wr_en),
      .i_pslot_wr_page  (pslot_wr_page),
      .i_pslot_wr_pos   (pslot_wr_pos),
      .i_pslot_wr_slot  (pslot_wr_slot)
  );

  // ==========================================================================
  // State as it stands after the write stage
  // ==========================================================================

  hist_t                                       wr;
  sess_t [N_SESS-1:0]                          sessions;
  logic  [N_PAGE-1:0][PAGE_POS-1:0]            masks;
  wire   [N_PAGE-1:0][PAGE_POS-1:0][SLOT_W-1:0] page_slots;

  assign wr = u_reo.wr;

  always_comb begin
    for (int s = 0; s < N_SESS; s++) begin
      sessions[s] = sess_t'(u_reo.u_read.u_state.g_flops.mem[s]);
      if (wr.valid && wr.sess == SESS_W'(s)) begin
        sessions[s] = wr.st;
      end
    end
    for (int p = 0; p < N_PAGE; p++) begin
      masks[p] = u_store.u_mask.g_flops.mem[p];
      if (mask_wr_en && mask_wr_page == PAGE_W'(p)) begin
        masks[p] = mask_wr_data;
      end
    end
  end

  for (genvar pos = 0; pos < PAGE_POS; pos++) begin : g_pslot_view
    for (genvar p = 0; p < N_PAGE; p++) begin : g_page
      assign page_slots[p][pos] =
          (pslot_wr_en && pslot_wr_page == PAGE_W'(p) && pslot_wr_pos == POS_W'(pos))
          ? pslot_wr_slot : u_store.g_pslot[pos].u_bank.g_flops.mem[p];
    end
  end

  // ==========================================================================
  // Decide stage events
  // ==========================================================================

  op_t                 e_op;
  logic                e_act;
  logic                e_hold;
  logic [  PAGE_W-1:0] e_hold_page;
  logic [   POS_W-1:0] e_hold_pos;
  logic [  SLOT_W-1:0] e_hold_slot;
  logic                e_grp_dir;
  logic                e_release;
  logic [  PAGE_W-1:0] e_page;
  logic [PAGE_POS-1:0] e_released;
  logic                e_page_free;
  logic [  MAPI_W-1:0] e_entry;
  logic                grp_take;
  logic                dir_pop;
  logic                rel_pop;

  assign e_op        = u_reo.u_step.op;
  assign e_act       = u_reo.u_step.act;
  assign e_hold      = e_act && u_reo.u_step.dw_en;
  assign e_hold_page = u_reo.u_step.res.pw_page;
  assign e_hold_pos  = u_reo.u_step.res.pw_pos;
  assign e_hold_slot = u_reo.u_step.res.pw_slot;
  assign e_grp_dir   = e_act && u_reo.u_step.dir_push && e_op.kind == OP_GRP;
  assign e_release   = e_act && u_reo.u_step.rel_push;
  assign e_page      = u_reo.u_step.page_now;
  assign e_released  = u_reo.u_step.released;
  assign e_page_free = e_act && u_reo.u_step.free_page;
  assign e_entry     = u_reo.u_step.pg_idx;
  assign grp_take    = i_grp_valid && grp_ready;
  assign dir_pop     = dir_valid && i_dir_ready;
  assign rel_pop     = rel_valid && i_rel_ready;

  // Buffer entries in use, by their place in the buffer. An operation that
  // starts the step engine or is queued for it leaves the buffer, and the
  // engine keeps it until it is done.
  logic [OPBUF_DEPTH-1:0] op_live;
  op_t                    eng_op;
  op_t                    next_op;
  logic                   eng_live;
  logic                   next_live;

  always_comb begin
    for (int i = 0; i < OPBUF_DEPTH; i++) begin
      op_live[i] = (OPBUF_W + 1)'(OPBUF_W'(OPBUF_W'(i) - u_reo.u_issue.head_r))
          < u_reo.u_issue.count_r;
    end
  end

  assign eng_op    = u_reo.u_step.eng_op_r;
  assign next_op   = u_reo.u_step.next_op_r;
  assign eng_live  = u_reo.u_step.busy_r;
  assign next_live = u_reo.u_step.next_r;

  // ==========================================================================
  // Slot and page owners
  // ==========================================================================

  typedef enum logic [3:0] {
    SLOT_FREE     = 4'd0,
    SLOT_GROUP    = 4'd1,
    SLOT_OP       = 4'd2,
    SLOT_HELD     = 4'd3,
    SLOT_PUSH_DIR = 4'd4,
    SLOT_PUSH_REL = 4'd5,
    SLOT_DIRQ     = 4'd6,
    SLOT_RELQ     = 4'd7,
    SLOT_OUT      = 4'd8
  } slot_place_e;

  // index is the page of a held slot or the entry of a queued one
  typedef struct packed {
    slot_place_e        place;
    logic [INDEX_W-1:0] index;
    logic [  POS_W-1:0] pos;
  } slot_owner_t;

  typedef enum logic [1:0] {
    PAGE_FREE    = 2'd0,
    PAGE_MAPPED  = 2'd1,
    PAGE_FREEING = 2'd2
  } page_place_e;

  typedef struct packed {
    page_place_e       place;
    logic [SESS_W-1:0] sess;
    logic [MAPI_W-1:0] entry;
  } page_owner_t;

  slot_owner_t [N_SLOT-1:0] slot_owner_r;
  slot_owner_t [N_SLOT-1:0] slot_owner_next;
  page_owner_t [N_PAGE-1:0] page_owner_r;
  page_owner_t [N_PAGE-1:0] page_owner_next;

  always_comb begin
    slot_owner_t owner;
    slot_owner_next = slot_owner_r;
    for (int k = 0; k < N_SLOT; k++) begin
      owner = slot_owner_r[k];
      case (owner.place)
        SLOT_FREE: begin
          if (slot_take && slot == SLOT_W'(k)) begin
            slot_owner_next[k] = '{SLOT_HELD, INDEX_W'(e_hold_page), e_hold_pos};
          end
          if (i_grp_slot_take && grp_slot == SLOT_W'(k)) begin
            slot_owner_next[k] = '{SLOT_GROUP, '0, '0};
          end
        end
        SLOT_GROUP: begin
          if (grp_take && i_grp.slot == SLOT_W'(k)) begin
            slot_owner_next[k] = '{SLOT_OP, '0, '0};
          end
        end
        SLOT_OP: begin
          if (e_hold && e_op.kind == OP_GRP && e_op.slot == SLOT_W'(k)) begin
            slot_owner_next[k] = '{SLOT_HELD, INDEX_W'(e_hold_page), e_hold_pos};
          end
          if (e_grp_dir && e_op.slot == SLOT_W'(k)) begin
            slot_owner_next[k] = '{SLOT_PUSH_DIR, '0, '0};
          end
        end
        SLOT_HELD: begin
          if (e_release && owner.index == INDEX_W'(e_page) && e_released[owner.pos]) begin
            slot_owner_next[k] = '{SLOT_PUSH_REL, '0, owner.pos};
          end
        end
        SLOT_PUSH_DIR: begin
          slot_owner_next[k] = '{SLOT_DIRQ, INDEX_W'(u_reo.u_queue.dir_tail_r), '0};
        end
        SLOT_PUSH_REL: begin
          slot_owner_next[k] = '{SLOT_RELQ, INDEX_W'(u_reo.u_queue.rel_tail_r), owner.pos};
        end
        SLOT_DIRQ: begin
          if (dir_pop && owner.index == INDEX_W'(u_reo.u_queue.dir_head_r)) begin
            slot_owner_next[k] = '{SLOT_OUT, '0, '0};
          end
        end
        SLOT_RELQ: begin
          if (rel_pop && owner.index == INDEX_W'(u_reo.u_queue.rel_head_r)) begin
            slot_owner_next[k] = '{SLOT_OUT, '0, '0};
          end
        end
        default: begin
          if (i_slot_free_valid && i_slot_free == SLOT_W'(k)) begin
            slot_owner_next[k] = '{SLOT_FREE, '0, '0};
          end
        end
      endcase
    end

    page_owner_next = page_owner_r;
    for (int p = 0; p < N_PAGE; p++) begin
      case (page_owner_r[p].place)
        PAGE_FREE: begin
          if (page_take && page == PAGE_W'(p)) begin
            page_owner_next[p] = '{PAGE_MAPPED, e_op.sess, e_entry};
          end
        end
        PAGE_MAPPED: begin
          if (e_page_free && e_page == PAGE_W'(p)) begin
            page_owner_next[p] = '{PAGE_FREEING, '0, '0};
          end
        end
        default: page_owner_next[p] = '{PAGE_FREE, '0, '0};
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_owner_r <= '0;
      page_owner_r <= '0;
    end else begin
      slot_owner_r <= slot_owner_next;
      page_owner_r <= page_owner_next;
    end
  end

  // ==========================================================================
  // Owners against the places
  // ==========================================================================

  // Each owner names one place that must hold the slot or page, and each
  // place that holds one must be named by its owner
  logic [N_SLOT-1:0]                 slot_place_ok;
  logic [N_SLOT-1:0][2:0]            op_copies;
  logic [N_PAGE-1:0][PAGE_POS-1:0]   held_claims;
  logic [PAGE_POS-1:0]               push_rel_claims;
  logic [RELQ_DEPTH-1:0][PAGE_POS-1:0] relq_claims;
  logic [2:0]                        push_dir_claims;
  logic [DIRQ_DEPTH-1:0][2:0]        dirq_claims;
  logic [SLOTN_W-1:0]                slots_free;
  logic [N_PAGE-1:0]                 page_place_ok;
  logic [PAGEN_W-1:0]                pages_free;
  logic                              slots_ok;
  logic                              pages_ok;
  logic                              takes_ok;
  logic                              counts_ok;

  always_comb begin
    slot_owner_t owner;
    page_owner_t page_owner;
    op_t         entry;
    dir_t        dir_entry;
    rel_t        rel_entry;

    // group operations in the buffer, the engine or queued for it, per slot
    for (int k = 0; k < N_SLOT; k++) begin
      op_copies[k] = '0;
      for (int i = 0; i < OPBUF_DEPTH; i++) begin
        entry = u_reo.u_issue.entry_r[i];
        op_copies[k] += 3'(op_live[i] && !entry.replay && entry.kind == OP_GRP
            && entry.slot == SLOT_W'(k));
      end

      // a group at its window start has already handed its slot on
      op_copies[k] += 3'(eng_live && eng_op.kind == OP_GRP && eng_op.slot == SLOT_W'(k)
          && !u_reo.u_step.dir_done_r);
      op_copies[k] += 3'(next_live && next_op.kind == OP_GRP && next_op.slot == SLOT_W'(k));
      for (int i = 0; i < PARK_DEPTH; i++) begin
        entry = op_t'(u_reo.u_park.u_ops.g_flops.mem[i][$bits(op_t)-1:0]);
        op_copies[k] += 3'(u_reo.u_park.live_r[i] && entry.kind == OP_GRP
            && entry.slot == SLOT_W'(k));
      end
      op_copies[k] += 3'(u_reo.u_park.push_r && u_reo.u_park.push_op_r.kind == OP_GRP
          && u_reo.u_park.push_op_r.slot == SLOT_W'(k));
    end

    held_claims     = '0;
    push_rel_claims = '0;
    relq_claims     = '0;
    push_dir_claims = '0;
    dirq_claims     = '0;
    slots_free      = '0;
    for (int k = 0; k < N_SLOT; k++) begin
      owner = slot_owner_r[k];
      case (owner.place)
        SLOT_OP: slot_place_ok[k] = op_copies[k] == 3'd1;
        SLOT_HELD: begin
          slot_place_ok[k] = 32'(owner.index) < N_PAGE
              && page_owner_r[owner.index[PAGE_W-1:0]].place == PAGE_MAPPED
              && masks[owner.index[PAGE_W-1:0]][owner.pos]
              && page_slots[owner.index[PAGE_W-1:0]][owner.pos] == SLOT_W'(k);
          held_claims[owner.index[PAGE_W-1:0]][owner.pos] = 1'b1;
        end
        SLOT_PUSH_DIR: begin
          slot_place_ok[k] = u_reo.u_step.f_dir_r && u_reo.u_step.f_dir_data_r.stored
              && u_reo.u_step.f_dir_data_r.slot == SLOT_W'(k);
          push_dir_claims += 1'b1;
        end
        SLOT_PUSH_REL: begin
          slot_place_ok[k] = u_reo.u_step.f_rel_r && u_reo.u_step.f_rel_data_r.mask[owner.pos]
              && u_reo.u_step.f_rel_data_r.slots[owner.pos] == SLOT_W'(k);
          push_rel_claims[owner.pos] = 1'b1;
        end
        SLOT_DIRQ: begin
          dir_entry = u_reo.u_queue.dir_data_r[owner.index[1:0]];
          slot_place_ok[k] = 32'(owner.index) < DIRQ_DEPTH
              && u_reo.u_queue.dir_used_r[owner.index[1:0]] && dir_entry.stored
              && dir_entry.slot == SLOT_W'(k);
          dirq_claims[owner.index[1:0]] += 1'b1;
        end
        SLOT_RELQ: begin
          rel_entry = u_reo.u_queue.rel_data_r[owner.index[1:0]];
          slot_place_ok[k] = 32'(owner.index) < RELQ_DEPTH
              && u_reo.u_queue.rel_used_r[owner.index[1:0]] && rel_entry.mask[owner.pos]
              && rel_entry.slots[owner.pos] == SLOT_W'(k);
          relq_claims[owner.index[1:0]][owner.pos] = 1'b1;
        end
        default: slot_place_ok[k] = 1'b1;
      endcase
      slot_place_ok[k] &= owner.place == SLOT_OP || op_copies[k] == '0;
      slots_free += SLOTN_W'(owner.place == SLOT_FREE);
    end

    // no place holds a slot that its owner does not name
    slots_ok = slot_place_ok == '1
        && push_dir_claims == 3'(u_reo.u_step.f_dir_r && u_reo.u_step.f_dir_data_r.stored)
        && push_rel_claims == (u_reo.u_step.f_rel_r ? u_reo.u_step.f_rel_data_r.mask : '0);
    for (int p = 0; p < N_PAGE; p++) begin
      slots_ok &= held_claims[p] == ((page_owner_r[p].place == PAGE_MAPPED) ? masks[p] : '0);
    end
    for (int i = 0; i < DIRQ_DEPTH; i++) begin
      dir_entry = u_reo.u_queue.dir_data_r[i];
      slots_ok &= dirq_claims[i] == 3'(u_reo.u_queue.dir_used_r[i] && dir_entry.stored);
    end
    for (int i = 0; i < RELQ_DEPTH; i++) begin
      rel_entry = u_reo.u_queue.rel_data_r[i];
      slots_ok &= relq_claims[i] == (u_reo.u_queue.rel_used_r[i] ? rel_entry.mask : '0);
    end

    // pages: mapped at one entry of one session and not empty, or on the way
    // back
    pages_free = '0;
    for (int p = 0; p < N_PAGE; p++) begin
      page_owner = page_owner_r[p];
      case (page_owner.place)
        PAGE_MAPPED: begin
          page_place_ok[p] = sessions[page_owner.sess].mapped[page_owner.entry]
              && sessions[page_owner.sess].page[page_owner.entry] == PAGE_W'(p)
              && masks[p] != '0;
        end
        PAGE_FREEING: page_place_ok[p] = page_free_valid && page_free == PAGE_W'(p);
        default:      page_place_ok[p] = 1'b1;
      endcase
      pages_free += PAGEN_W'(page_owner.place == PAGE_FREE);
    end
    pages_ok = page_place_ok == '1
        && (!page_free_valid || page_owner_r[page_free].place == PAGE_FREEING);
    for (int s = 0; s < N_SESS; s++) begin
      for (int i = 0; i < MAP_ENT; i++) begin
        pages_ok &= !sessions[s].mapped[i] || page_owner_r[sessions[s].page[i]]
            == page_owner_t'{PAGE_MAPPED, SESS_W'(s), MAPI_W'(i)};
      end
    end

    // the store hands out only free entries, and counts them
    counts_ok = slots_free == free_slots && pages_free == free_pages;
    takes_ok = (!slot_take || slot_owner_r[slot].place == SLOT_FREE)
        && (!i_grp_slot_take || slot_owner_r[grp_slot].place == SLOT_FREE)
        && (!(slot_take && i_grp_slot_take) || slot != grp_slot)
        && (!page_take || page_owner_r[page].place == PAGE_FREE);
  end

  // ==========================================================================
  // Delivery order
  // ==========================================================================

  // Sequence number written with each slot, for the positions of releases
  logic [N_SLOT-1:0][SN_W-1:0] slot_sn_r;

  always_ff @(posedge i_clk) begin
    if (dw_valid) begin
      slot_sn_r[dw_slot] <= dw_desc.seq;
    end
  end

  // Pushes at the write stage, against the window start before and after
  // their step. The state RAM still holds the start before the step.
  logic            dir_push;
  dir_t            dir_push_data;
  logic            rel_push;
  rel_t            rel_push_data;
  logic            dir_counts;
  logic [SN_W-1:0] rel_low_sn;
  logic [SN_W-1:0] rel_high_sn;
  sess_t           state_before;
  logic            rel_shape_ok;
  logic            order_ok;
  logic            start_ok;

  assign dir_push      = u_reo.u_step.f_dir_r;
  assign dir_push_data = u_reo.u_step.f_dir_data_r;
  assign rel_push      = u_reo.u_step.f_rel_r;
  assign rel_push_data = u_reo.u_step.f_rel_data_r;
  assign dir_counts    = dir_push && dir_push_data.agr
      && (dir_push_data.status == ST_DELIVERED || dir_push_data.status == ST_FLUSHED);
  assign state_before  = sess_t'(u_reo.u_read.u_state.g_flops.mem[wr.sess]);

  // b lies after a, by less than half the sequence space
  function automatic logic after(input logic [SN_W-1:0] a, input logic [SN_W-1:0] b);
    logic [SN_W-1:0] gap;
    gap = b - a;
    return gap != '0 && !gap[SN_W-1];
  endfunction

  // n lies in the part of the window from a up to b
  function automatic logic passed(input logic [SN_W-1:0] n, input logic [SN_W-1:0] a,
                                  input logic [SN_W-1:0] b);
    return SN_W'(n - a) < SN_W'(b - a);
  endfunction

  always_comb begin
    logic [POS_W:0]   low;
    logic [POS_W-1:0] high;
    logic [SN_W-1:0]  sn;
    low          = lowest(rel_push_data.mask);
    high         = highest(rel_push_data.mask);
    rel_low_sn   = slot_sn_r[rel_push_data.slots[low[POS_W-1:0]]];
    rel_high_sn  = slot_sn_r[rel_push_data.slots[high]];
    rel_shape_ok = !low[POS_W];
    for (int pos = 0; pos < PAGE_POS; pos++) begin
      sn = slot_sn_r[rel_push_data.slots[pos]];
      if (rel_push_data.mask[pos]) begin
        rel_shape_ok &= sn == {blk_of(rel_low_sn), POS_W'(pos)};
      end
    end

    // within the window that the step passed, a direct entry first
    order_ok = 1'b1;
    if (dir_counts) begin
      order_ok &= wr.valid && wr.sess == dir_push_data.sess
          && passed(dir_push_data.desc.seq, state_before.start, wr.st.start);
    end
    if (rel_push) begin
      order_ok &= wr.valid && wr.sess == rel_push_data.sess
          && passed(rel_low_sn, state_before.start, wr.st.start)
          && passed(rel_high_sn, state_before.start, wr.st.start);
    end
    if (dir_counts && rel_push && dir_push_data.sess == rel_push_data.sess) begin
      order_ok &= after(dir_push_data.desc.seq, rel_low_sn);
    end

    // the start of an agreement only moves forward
    start_ok = !wr.valid || !state_before.agr
        || SN_W'(wr.st.start - state_before.start) < SN_W'(SN_HALF);
  end

  // The queues hand out each session's entries in push order. Entries are
  // numbered per session at the push, the direct entry first when both come
  // in one cycle.
  localparam int NUM_W = 4;

  logic [N_SESS-1:0][NUM_W-1:0]     pushed_r;
  logic [N_SESS-1:0][NUM_W-1:0]     popped_r;
  logic [DIRQ_DEPTH-1:0][NUM_W-1:0] dir_num_r;
  logic [RELQ_DEPTH-1:0][NUM_W-1:0] rel_num_r;
  logic [NUM_W-1:0]                 dir_num;
  logic [NUM_W-1:0]                 rel_num;
  logic                             queue_order_ok;

  assign dir_num = pushed_r[dir_push_data.sess];
  assign rel_num = pushed_r[rel_push_data.sess]
      + NUM_W'(dir_push && dir_push_data.sess == rel_push_data.sess);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pushed_r <= '0;
      popped_r <= '0;
    end else begin
      if (dir_push) begin
        dir_num_r[u_reo.u_queue.dir_tail_r] <= dir_num;
      end
      if (rel_push) begin
        rel_num_r[u_reo.u_queue.rel_tail_r] <= rel_num;
      end
      for (int s = 0; s < N_SESS; s++) begin
        pushed_r[s] <= pushed_r[s] + NUM_W'(dir_push && dir_push_data.sess == SESS_W'(s))
            + NUM_W'(rel_push && rel_push_data.sess == SESS_W'(s));
        popped_r[s] <= popped_r[s] + NUM_W'(dir_pop && dir.sess == SESS_W'(s))
            + NUM_W'(rel_pop && rel.sess == SESS_W'(s));
      end
    end
  end

  always_comb begin
    queue_order_ok = 1'b1;
    if (dir_pop) begin
      queue_order_ok &= dir_num_r[u_reo.u_queue.dir_head_r] == popped_r[dir.sess];
    end
    if (rel_pop) begin
      queue_order_ok &= rel_num_r[u_reo.u_queue.rel_head_r] == popped_r[rel.sess];
    end
    if (dir_pop && rel_pop) begin
      queue_order_ok &= dir.sess != rel.sess;
    end
  end

  // ==========================================================================
  // Timeout sweep
  // ==========================================================================

  // A session that holds frames carries its sweep flag, and a session with
  // the flag is in the sweep FIFO exactly once: in its RAM, on the way out
  // of it, at its output, in a check or the skip it queued (last set) in the
  // buffer, the engine or queued for it, or in the push, the follow-up or
  // the check put back of the write stage
  localparam int SWEEP_AW = $clog2(N_SESS);

  logic [COUNT_W-1:0] sweep_copies[N_SESS];
  logic [N_SESS-1:0]  sweep_bad;
  logic               sweep_ok;

  always_comb begin
    op_t entry;
    sweep_ok = 1'b1;
    for (int s = 0; s < N_SESS; s++) begin
      sweep_copies[s] = COUNT_W'(u_reo.u_sweep.out_valid_r
          && u_reo.u_sweep.out_sess_r == SESS_W'(s));
      sweep_copies[s] += COUNT_W'(u_reo.u_sweep.fetch_r[0]
          && u_reo.u_sweep.u_fifo.g_flops.read_data_r == SESS_W'(s));
      sweep_copies[s] += COUNT_W'(u_reo.u_sweep.fetch_r[1]
          && u_reo.u_sweep.rd_data == SESS_W'(s));
      sweep_copies[s] += COUNT_W'(u_reo.u_step.f_sweep_r && wr.sess == SESS_W'(s));
      sweep_copies[s] += COUNT_W'(u_reo.u_step.f_follow_r
          && u_reo.u_step.f_follow_data_r.kind == OP_CHECK
          && (!u_reo.u_step.f_follow_data_r.pass || u_reo.u_step.f_follow_data_r.last)
          && u_reo.u_step.f_follow_data_r.sess == SESS_W'(s));
      for (int i = 0; i < N_SESS; i++) begin
        sweep_copies[s] += COUNT_W'(i < 32'(u_reo.u_sweep.count_r)
            && u_reo.u_sweep.u_fifo.g_flops.mem[SWEEP_AW'(u_reo.u_sweep.rd_ptr_r + SESS_W'(i))]
            == SESS_W'(s));
      end
      for (int i = 0; i < OPBUF_DEPTH; i++) begin
        entry = u_reo.u_issue.entry_r[i];
        sweep_copies[s] += COUNT_W'(op_live[i] && !entry.replay && entry.kind == OP_CHECK
            && (!entry.pass || entry.last)
            && entry.sess == SESS_W'(s));
      end
      sweep_copies[s] += COUNT_W'(eng_live && eng_op.kind == OP_CHECK
          && (!eng_op.pass || eng_op.last)
          && eng_op.sess == SESS_W'(s));
      sweep_copies[s] += COUNT_W'(next_live && next_op.kind == OP_CHECK
          && (!next_op.pass || next_op.last)
          && next_op.sess == SESS_W'(s));
      for (int i = 0; i < PARK_DEPTH; i++) begin
        entry = op_t'(u_reo.u_park.u_ops.g_flops.mem[i][$bits(op_t)-1:0]);
        sweep_copies[s] += COUNT_W'(u_reo.u_park.live_r[i] && entry.kind == OP_CHECK
            && entry.last && entry.sess == SESS_W'(s));
      end
      sweep_copies[s] += COUNT_W'(u_reo.u_park.push_r && u_reo.u_park.push_op_r.kind == OP_CHECK
          && u_reo.u_park.push_op_r.last && u_reo.u_park.push_op_r.sess == SESS_W'(s));
      sweep_bad[s] = !((sessions[s].mapped == '0 || sessions[s].sweep)
          && sweep_copies[s] == COUNT_W'(sessions[s].sweep));
      sweep_ok &= !sweep_bad[s];
    end
  end

  // ==========================================================================
  // First held frame
  // ==========================================================================

  // Arrival times as they stand after the write stage
  logic [N_SLOT-1:0][TIME_W-1:0] slot_times;

  always_comb begin
    for (int k = 0; k < N_SLOT; k++) begin
      slot_times[k] = u_store.u_time.g_flops.mem[k];
      if (dw_valid && dw_slot == SLOT_W'(k)) begin
        slot_times[k] = dw_time;
      end
    end
  end

  // The lowest held position from the window start on, taking the map
  // entries in turn from the start's block. The start block's entry comes
  // again last, for the positions below the start that belong to the top
  // of a 1,024 window.
  logic [N_PAGE-1:0][POS_W:0]    page_low;
  logic [N_SESS-1:0]             first_found;
  logic [N_SESS-1:0][PAGE_W-1:0] first_page;
  logic [N_SESS-1:0][POS_W-1:0]  first_pos;
  logic [N_SESS-1:0][SN_W-1:0]   first_sn;
  logic [N_SESS-1:0][SLOT_W-1:0] first_slot;

  always_comb begin
    for (int p = 0; p < N_PAGE; p++) begin
      page_low[p] = lowest(masks[p]);
    end
  end

  always_comb begin
    logic [MAPI_W-1:0]   start_entry;
    logic [MAPI_W-1:0]   entry;
    logic [PAGE_POS-1:0] start_mask;
    logic [POS_W:0]      upper;
    logic [POS_W:0]      lower;
    logic [POS_W:0]      low;
    for (int s = 0; s < N_SESS; s++) begin
      start_entry    = idx_of(blk_of(sessions[s].start));
      start_mask     = masks[sessions[s].page[start_entry]];
      upper          = lowest(start_mask & at_or_above(pos_of(sessions[s].start)));
      lower          = lowest(start_mask & below(pos_of(sessions[s].start)));
      first_found[s] = 1'b0;
      first_page[s]  = '0;
      first_pos[s]   = '0;
      first_sn[s]    = '0;
      for (int j = MAP_ENT; j >= 0; j--) begin
        entry = start_entry + MAPI_W'(j);
        if (j == 0) begin
          low = upper;
        end else if (j == MAP_ENT) begin
          low = lower;
        end else begin
          low = page_low[sessions[s].page[entry]];
        end
        if (sessions[s].mapped[entry] && !low[POS_W]) begin
          first_found[s] = 1'b1;
          first_page[s]  = sessions[s].page[entry];
          first_pos[s]   = low[POS_W-1:0];
          first_sn[s]    = {blk_of(sessions[s].start) + BLK_W'(j), low[POS_W-1:0]};
        end
      end
      first_slot[s] = page_slots[first_page[s]][first_pos[s]];
    end
  end

  // The session state names that frame and its time once it is known. A
  // frame still pending has its time operation queued, at the write stage
  // or in the buffer, and a search its find operation, there or still to
  // come from the engine or from the rest of a run queued for it. A search
  // that a find left on a block ahead of the start names the block of the
  // frame.
  logic [N_SESS-1:0] time_queued;
  logic [N_SESS-1:0] find_queued;
  logic [N_SESS-1:0] first_ok;

  always_comb begin
    op_t entry;
    op_t follow;
    logic [BLK_W-1:0] ahead;
    follow = u_reo.u_step.f_follow_data_r;
    for (int s = 0; s < N_SESS; s++) begin
      time_queued[s] = u_reo.u_step.f_follow_r && follow.kind == OP_TIME
          && follow.sess == SESS_W'(s) && follow.desc.seq == sessions[s].first_sn
          && follow.slot == first_slot[s];
      find_queued[s] = (u_reo.u_step.f_follow_r && follow.kind == OP_FIND
          && follow.sess == SESS_W'(s) && follow.desc.seq == sessions[s].first_sn)
          || (eng_live && (u_reo.u_step.find_r || eng_op.run) && eng_op.sess == SESS_W'(s))
          || (next_live && next_op.run && next_op.sess == SESS_W'(s));
      for (int i = 0; i < OPBUF_DEPTH; i++) begin
        entry = u_reo.u_issue.entry_r[i];
        if (op_live[i] && entry.sess == SESS_W'(s)) begin
          time_queued[s] |= entry.kind == OP_TIME && entry.desc.seq == sessions[s].first_sn
              && entry.slot == first_slot[s];
          find_queued[s] |= entry.kind == OP_FIND && entry.desc.seq == sessions[s].first_sn;
        end
      end

      // frames are held only under an agreement
      first_ok[s] = sessions[s].agr || sessions[s].mapped == '0;
      case (sessions[s].first)
        FIRST_NONE: first_ok[s] &= !first_found[s];
        FIRST_SEARCH: begin
          ahead = blk_of(sessions[s].first_sn) - blk_of(sessions[s].start);
          first_ok[s] &= first_found[s] && find_queued[s]
              && (pos_of(sessions[s].first_sn) != '0 || ahead == '0 || ahead >= BLK_W'(MAP_ENT)
              || blk_of(first_sn[s]) == blk_of(sessions[s].first_sn));
        end
        FIRST_PENDING: begin
          first_ok[s] &= first_found[s] && sessions[s].first_sn == first_sn[s] && time_queued[s];
        end
        default: begin
          first_ok[s] &= first_found[s] && sessions[s].first_sn == first_sn[s]
              && sessions[s].first_time == slot_times[first_slot[s]];
        end
      endcase
    end
  end

  // ==========================================================================
  // Reorder timeout
  // ==========================================================================

  // Handshake time of each operation in the buffer, in the engine and queued
  // for it, and of each held frame. The operation at the decide stage is the
  // buffer head.
  logic [OPBUF_DEPTH-1:0][TIME_W-1:0] op_time_r;
  logic [TIME_W-1:0]                  eng_time_r;
  logic [TIME_W-1:0]                  next_time_r;
  logic [N_SLOT-1:0][TIME_W-1:0]      held_time_r;
  logic [TIME_W-1:0]                  head_time;

  assign head_time = op_time_r[u_reo.u_issue.head_r];

  // A parked operation keeps its handshake time, and its copies take it
  logic [PARK_DEPTH-1:0][TIME_W-1:0] park_time_r;

  always_ff @(posedge i_clk) begin
    if (u_reo.u_step.park) begin
      park_time_r[u_reo.u_park.wr_ptr_r + PARK_W'(u_reo.u_park.push_r)] <= head_time;
    end
    if (u_reo.u_issue.push) begin
      op_time_r[u_reo.u_issue.tail_second] <= u_reo.u_issue.grant_replay
          ? park_time_r[u_reo.u_park.fetch_ptr_r - PARK_W'(u_reo.u_park.reads)
                        - PARK_W'(u_reo.u_park.pf_count_r)] : i_now;
    end
    if (u_reo.u_step.start) begin
      eng_time_r <= head_time;
    end else if (u_reo.u_step.eng_done && next_live) begin
      eng_time_r <= next_time_r;
    end
    if (u_reo.u_step.queue) begin
      next_time_r <= head_time;
    end
    if (e_hold) begin
      held_time_r[e_hold_slot] <= u_reo.u_step.eng_ctx ? eng_time_r : head_time;
    end
  end

  // Cycles that the first held frame has been overdue while both queues
  // were taken in every cycle, and the most sessions holding meanwhile. A
  // new first frame starts the count again.
  localparam int WAIT_W = 8;

  logic [N_SESS-1:0]                             overdue;
  logic [SESS_W:0]                               holding;
  logic [N_SESS-1:0][WAIT_W-1:0]                 overdue_cycles_r;
  logic [N_SESS-1:0][SESS_W:0]                   overdue_holding_r;
  logic [N_SESS-1:0][PAGE_W+POS_W+SLOT_W-1:0]    overdue_key_r;
  logic [N_SESS-1:0][SESS_W:0]                   holding_max;
  logic [N_SESS-1:0]                             overdue_ok;

  always_comb begin
    logic [TIME_W-1:0] limit;
    holding = '0;
    for (int s = 0; s < N_SESS; s++) begin
      holding += (SESS_W + 1)'(sessions[s].mapped != '0);
    end
    for (int s = 0; s < N_SESS; s++) begin
      limit          = i_timeout[s[TID_W-1:0]];
      overdue[s]     = first_found[s] && sessions[s].agr && limit != '0
          && TIME_W'(i_now - held_time_r[first_slot[s]]) > limit;
      holding_max[s] = (overdue_holding_r[s] > holding) ? overdue_holding_r[s] : holding;
      overdue_ok[s]  = 32'(overdue_cycles_r[s]) <= 4 * 32'(holding_max[s]) + 64;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < N_SESS; s++) begin
      if (!i_rst_n || !init_done || !overdue[s] || !i_dir_ready || !i_rel_ready
          || overdue_key_r[s] != {first_page[s], first_pos[s], first_slot[s]}) begin
        overdue_cycles_r[s]  <= '0;
        overdue_holding_r[s] <= '0;
      end else begin
        if (overdue_cycles_r[s] != '1) begin
          overdue_cycles_r[s] <= overdue_cycles_r[s] + 1'b1;
        end
        overdue_holding_r[s] <= holding_max[s];
      end
      overdue_key_r[s] <= {first_page[s], first_pos[s], first_slot[s]};
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  logic rec_legal;
  logic rec_wait_r;
  logic grp_wait_r;
  rec_t rec_r;
  grp_t grp_r;

  // Agreements as the register unit keeps them, one command at a time
  logic [N_SESS-1:0] agr_r;
  logic              cmd_busy_r;
  logic              rec_take;
  logic [SESS_W-1:0] cmd_sess;

  assign rec_take = i_rec_valid && rec_ready;
  assign cmd_sess = sess_of(i_rec.cmd.sta, i_rec.cmd.tid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      agr_r      <= '0;
      cmd_busy_r <= 1'b0;
    end else begin
      if (rec_take && i_rec.is_cmd) begin
        cmd_busy_r <= 1'b1;
        case (i_rec.cmd.op)
          CMD_AGR_ADD: agr_r[cmd_sess] <= 1'b1;
          CMD_AGR_DEL: agr_r[cmd_sess] <= 1'b0;
          default:     agr_r <= '0;
        endcase
      end else if (cmd_done) begin
        cmd_busy_r <= 1'b0;
      end
    end
  end

  // Reservations of the input unit, counted from the first cycle a record
  // or group is offered. Each is taken while two slots and a page remain
  // beyond those already reserved, and a group's slot is taken on the same
  // terms. The spare slot can be the offer of the other slot port.
  logic [COUNT_W-1:0] resv_slots_r;
  logic [COUNT_W-1:0] resv_pages_r;
  logic               rec_new;
  logic               rec_resv;
  logic               grp_new;
  logic               slot_room;
  logic               page_room;
  logic               resv_room;

  assign rec_new   = i_rec_valid && !rec_wait_r;
  assign rec_resv  = rec_new && !i_rec.is_cmd && i_rec.resv;
  assign grp_new   = i_grp_valid && !grp_wait_r;
  assign slot_room = 32'(free_slots) > 32'(resv_slots_r) + 1;
  assign page_room = 32'(free_pages) > 32'(resv_pages_r);

  // Claims of one cycle fit together
  assign resv_room = (!(rec_resv && i_grp_slot_take) || 32'(free_slots) > 32'(resv_slots_r) + 2)
      && (!(rec_resv && grp_new && i_grp.resv) || 32'(free_pages) > 32'(resv_pages_r) + 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resv_slots_r <= '0;
      resv_pages_r <= '0;
    end else begin
      resv_slots_r <= resv_slots_r + COUNT_W'(rec_resv) - COUNT_W'(slot_resv_rel);
      resv_pages_r <= resv_pages_r + COUNT_W'(rec_resv) + COUNT_W'(grp_new && i_grp.resv)
          - COUNT_W'(page_resv_rel);
    end
  end

  always_comb begin
    if (i_rec.is_cmd) begin
      rec_legal = !cmd_busy_r && i_rec.cmd.sta == '0 && i_rec.cmd.op != CMD_NONE
          && (i_rec.cmd.op != CMD_AGR_ADD || !agr_r[cmd_sess]);
    end else begin
      rec_legal = i_rec.desc.sta[STA_W-1:0] == '0 && (!i_rec.resv || (!i_rec.is_bar
          && slot_room && page_room));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_wait_r <= 1'b0;
      grp_wait_r <= 1'b0;
    end else begin
      rec_wait_r <= i_rec_valid && !rec_ready;
      grp_wait_r <= i_grp_valid && !grp_ready;
    end
    rec_r <= i_rec;
    grp_r <= i_grp;
  end

`ifdef FORMAL
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (!i_rec_valid || rec_legal || rec_wait_r);
      assume (!rec_wait_r || (i_rec_valid && i_rec == rec_r));
      assume (!i_grp_valid || (slot_owner_r[i_grp.slot].place == SLOT_GROUP && i_grp.resv
          && i_grp.desc.sta[STA_W-1:0] == '0));
      assume (!grp_new || page_room);
      assume (!grp_wait_r || (i_grp_valid && i_grp == grp_r));
      assume (!i_grp_slot_take || (grp_slot_valid && slot_room));
      assume (resv_room);
      assume (!i_slot_free_valid || slot_owner_r[i_slot_free].place == SLOT_OUT);
    end
  end

  // ==========================================================================
  // Properties for the solver
  // ==========================================================================

  always_comb begin
    if (i_rst_n && started_r && init_done) begin
`ifdef RX_REO_ORDER
      // deliveries of a session in sequence order
      assert (!rel_push || rel_shape_ok);
      assert (order_ok);
      assert (start_ok);
      assert (queue_order_ok);

      // first held frame and sweep membership
      assert (first_ok == '1);
      assert (sweep_ok);
`else
      // each slot and page in exactly one place
      assert (slots_ok);
      assert (pages_ok);
      assert (takes_ok);
`endif
    end
  end
`endif

  // ==========================================================================
  // Environment and properties in simulation
  // ==========================================================================

`ifndef SYNTHESIS
  env_rec_legal :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rec_valid && !rec_wait_r |-> rec_legal);

  env_rec_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rec_valid && !rec_ready |=> i_rec_valid && $stable(i_rec));

  env_grp_legal :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grp_valid |-> slot_owner_r[i_grp.slot].place == SLOT_GROUP && i_grp.resv
      && i_grp.desc.sta[STA_W-1:0] == '0 && (grp_wait_r || page_room));

  env_grp_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grp_valid && !grp_ready |=> i_grp_valid && $stable(i_grp));

  env_grp_slot :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grp_slot_take |-> grp_slot_valid && slot_room);

  env_resv_room :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) resv_room);

  env_slot_free :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slot_free_valid |-> slot_owner_r[i_slot_free].place == SLOT_OUT);

  a_slot_one_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done |-> slots_ok)
  else $error("rx_reo_check: slots %b not held where their owner says", $sampled(~slot_place_ok));

  a_page_one_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done |-> pages_ok)
  else $error("rx_reo_check: a page is mapped other than once, or mapped while free");

  a_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) takes_ok)
  else $error("rx_reo_check: slot or page taken that is not free");

  a_free_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) counts_ok)
  else $error("rx_reo_check: free counts of the store differ from the free owners");

  a_release_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rel_push |-> rel_shape_ok)
  else $error("rx_reo_check: release entry of session %0d mixes blocks or positions",
              rel_push_data.sess);

  a_delivery_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_ok)
  else $error("rx_reo_check: delivery of session %0d outside the window its step passed",
              dir_counts ? dir_push_data.sess : rel_push_data.sess);

  a_start_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done |-> start_ok)
  else $error("rx_reo_check: window start of session %0d moved back", wr.sess);

  a_queue_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dir_pop || rel_pop |-> queue_order_ok)
  else $error("rx_reo_check: entry of a session handed out ahead of an older one");

  a_sweep_member :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done |-> sweep_ok)
  else $error("rx_reo_check: a session is not in the sweep exactly once while flagged");

  a_first_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done |-> first_ok == '1)
  else $error("rx_reo_check: sessions %b do not name their first held frame",
              $sampled(~first_ok));

  for (genvar s = 0; s < N_SESS; s++) begin : g_timeout
    a_timeout_release :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done |-> overdue_ok[s])
    else $error("rx_reo_check: session %0d first held frame overdue for %0d cycles, bound %0d",
                s, $sampled(overdue_cycles_r[s]), 4 * $sampled(holding_max[s]) + 64);
  end
`endif

endmodule
