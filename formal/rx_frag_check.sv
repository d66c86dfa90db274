// ============================================================================
// rx_frag_check.sv  Proof harness for the defragmentation unit
// ============================================================================

module rx_frag_check
  import aud_rx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [TIME_W-1:0] i_now,
    input logic [TIME_W-1:0] i_timeout,

    input logic i_rec_valid,
    input rec_t i_rec,

    input logic              i_slot_valid,
    input logic [SLOT_W-1:0] i_slot,

    input logic i_dw_ready,
    input logic i_grp_ready,
    input logic i_disc_ready
);

  localparam int DISC_DEPTH = 4;
  localparam int DONE_DEPTH = 4;
  localparam int PLACE_W    = 5;

  logic              rec_ready;
  logic              cmd_done;
  logic              slot_take;
  logic              slot_resv_rel;
  logic              page_resv_rel;
  logic              dw_valid;
  logic [SLOT_W-1:0] dw_slot;
  desc_t             dw_desc;
  logic [TIME_W-1:0] dw_time;
  logic              link_valid;
  logic [SLOT_W-1:0] link_slot;
  logic [SLOT_W-1:0] link_next;
  logic              grp_valid;
  grp_t              grp;
  logic              disc_valid;
  disc_t             disc;
  logic              idle;

  aud_rx_frag u_frag (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_now          (i_now),
      .i_timeout      (i_timeout),
      .i_rec_valid    (i_rec_valid),
      .o_rec_ready    (rec_ready),
      .i_rec          (i_rec),
      .o_cmd_done     (cmd_done),
      .i_slot_valid   (i_slot_valid),
      .i_slot         (i_slot),
      .o_slot_take    (slot_take),
      .o_slot_resv_rel(slot_resv_rel),
      .o_page_resv_rel(page_resv_rel),
      .o_dw_valid     (dw_valid),
      .i_dw_ready     (i_dw_ready),
      .o_dw_slot      (dw_slot),
      .o_dw_desc      (dw_desc),
      .o_dw_time      (dw_time),
      .o_link_valid   (link_valid),
      .o_link_slot    (link_slot),
      .o_link_next    (link_next),
      .o_grp_valid    (grp_valid),
      .i_grp_ready    (i_grp_ready),
      .o_grp          (grp),
      .o_disc_valid   (disc_valid),
      .i_disc_ready   (i_disc_ready),
      .o_disc         (disc),
      .o_idle         (idle),
      .o_last_done    ()
  );

  // ==========================================================================
  // Store as seen by the output unit
  // ==========================================================================

  // Links and More bits of every slot, as the store would hold them. A link
  // written in this cycle is already counted, because its step has passed.
  logic [N_SLOT-1:0][SLOT_W-1:0] link_r;
  logic [N_SLOT-1:0][SLOT_W-1:0] links;
  logic [N_SLOT-1:0]             more_r;

  always_ff @(posedge i_clk) begin
    if (link_valid) begin
      link_r[link_slot] <= link_next;
    end
    if (dw_valid && i_dw_ready) begin
      more_r[dw_slot] <= dw_desc.more;
    end
  end

  always_comb begin
    links = link_r;
    if (link_valid) begin
      links[link_slot] = link_next;
    end
  end

  // ==========================================================================
  // Owner of each slot
  // ==========================================================================

  // A fragment past stage 2 belongs to an open context, a queued discard or
  // a completed MSDU, at its place in the chain. Discards and MSDUs are
  // numbered in push order, modulo 8.
  typedef enum logic [1:0] {
    OWN_NONE  = 2'd0,
    OWN_CTX   = 2'd1,
    OWN_DISC  = 2'd2,
    OWN_GROUP = 2'd3
  } own_e;

  typedef struct packed {
    own_e            kind;
    logic [2:0]      index;
    logic [FN_W-1:0] pos;
  } owner_t;

  // Stage 2 outcomes, as the unit codes them
  localparam logic [2:0] ACT_DROP     = 3'd0;
  localparam logic [2:0] ACT_REOPEN   = 3'd1;
  localparam logic [2:0] ACT_OPEN     = 3'd2;
  localparam logic [2:0] ACT_SINGLE   = 3'd3;
  localparam logic [2:0] ACT_CHAIN    = 3'd4;
  localparam logic [2:0] ACT_COMPLETE = 3'd5;

  function automatic logic [2:0] index_of(input logic [N_FCTX-1:0] onehot);
    logic [2:0] index;
    index = '0;
    for (int i = 0; i < N_FCTX; i++) begin
      if (onehot[i]) index = index | 3'(i);
    end
    return index;
  endfunction

  owner_t [N_SLOT-1:0] owner_r;
  owner_t [N_SLOT-1:0] owner_next;
  logic   [2:0]        disc_push_r;
  logic   [2:0]        disc_pop_r;
  logic   [2:0]        group_push_r;
  logic   [2:0]        group_pop_r;

  logic       step;
  logic [2:0] act;
  logic [2:0] step_ctx;
  logic [2:0] open_ctx;
  logic       disc_pop;
  logic       group_pop;
  logic       group_push;
  logic       ctx_to_disc;
  logic [2:0] disc_ctx;

  assign step        = u_frag.s2_act;
  assign act         = 3'(u_frag.act);
  assign step_ctx    = index_of(u_frag.select);
  assign open_ctx    = (act == ACT_OPEN) ? index_of(u_frag.free_select) : step_ctx;
  assign disc_pop    = disc_valid && i_disc_ready;
  assign group_pop   = grp_valid && i_grp_ready;
  assign group_push  = step && act == ACT_COMPLETE;
  assign ctx_to_disc = u_frag.sweep_discard || (step && (act == ACT_DROP || act == ACT_REOPEN));
  assign disc_ctx    = u_frag.sweep_discard ? 3'(u_frag.sweep_ptr_r) : step_ctx;

  always_comb begin
    owner_next = owner_r;
    for (int s = 0; s < N_SLOT; s++) begin
      // records handed over
      if ((disc_pop && owner_r[s].kind == OWN_DISC && owner_r[s].index == disc_pop_r)
          || (group_pop && owner_r[s].kind == OWN_GROUP && owner_r[s].index == group_pop_r)) begin
        owner_next[s] = '0;
      end

      // chains that leave their context
      if (owner_r[s].kind == OWN_CTX && ctx_to_disc && owner_r[s].index == disc_ctx) begin
        owner_next[s].kind  = OWN_DISC;
        owner_next[s].index = disc_push_r;
      end
      if (owner_r[s].kind == OWN_CTX && group_push && owner_r[s].index == step_ctx) begin
        owner_next[s].kind  = OWN_GROUP;
        owner_next[s].index = group_push_r;
      end
    end

    // the fragment of stage 2
    if (step && !u_frag.s2_op_r.is_cmd) begin
      case (act)
        ACT_SINGLE: owner_next[u_frag.s2_slot_r] = '{OWN_DISC, disc_push_r, '0};
        ACT_OPEN, ACT_REOPEN: owner_next[u_frag.s2_slot_r] = '{OWN_CTX, open_ctx, '0};
        ACT_CHAIN:
        owner_next[u_frag.s2_slot_r] = '{OWN_CTX, step_ctx, u_frag.s2_op_r.desc.frag};
        ACT_COMPLETE:
        owner_next[u_frag.s2_slot_r] = '{OWN_GROUP, group_push_r, u_frag.s2_op_r.desc.frag};
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_r      <= '0;
      disc_push_r  <= '0;
      disc_pop_r   <= '0;
      group_push_r <= '0;
      group_pop_r  <= '0;
    end else begin
      owner_r      <= owner_next;
      disc_push_r  <= disc_push_r + 3'(u_frag.disc_push);
      disc_pop_r   <= disc_pop_r + 3'(disc_pop);
      group_push_r <= group_push_r + 3'(group_push);
      group_pop_r  <= group_pop_r + 3'(group_pop);
    end
  end

  // ==========================================================================
  // Slots taken and not yet handed over
  // ==========================================================================

  logic [N_SLOT-1:0] live_r;
  logic [N_SLOT-1:0] leaving;

  always_comb begin
    for (int s = 0; s < N_SLOT; s++) begin
      leaving[s] = owner_r[s].kind != OWN_NONE && owner_next[s].kind == OWN_NONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      for (int s = 0; s < N_SLOT; s++) begin
        if (slot_take && i_slot == SLOT_W'(s)) begin
          live_r[s] <= 1'b1;
        end else if (leaving[s]) begin
          live_r[s] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Chains against their owners
  // ==========================================================================

  // Last fragment of each completed MSDU in flight, by ticket
  logic [7:0][FN_W-1:0] group_end_r;

  always_ff @(posedge i_clk) begin
    if (group_push) begin
      group_end_r[group_push_r] <= u_frag.s2_op_r.desc.frag;
    end
  end

  logic [N_FCTX-1:0] ctx_ok;
  logic [N_SLOT-1:0] slot_ok;
  logic              unique_ok;
  logic              disc_ok;
  logic              leave_ok;
  logic [N_SLOT-1:0] places_ok;
  logic [2:0]        groups_held;

  // Completed MSDUs between stage 2 and the group handshake
  assign groups_held = 3'(u_frag.u_done_fifo.count_r) + 3'(u_frag.fetch_valid_r[0])
      + 3'(u_frag.fetch_valid_r[1]) + 3'(u_frag.fetch_valid_r[2]);

  always_comb begin
    owner_t          head;
    owner_t          next;
    disc_t           entry;
    logic [2:0]      ticket;
    logic [FN_W-1:0] last;

    // an open context runs from fragment 0 at its first slot to last_fn at its last
    for (int c = 0; c < N_FCTX; c++) begin
      ctx_ok[c] = !u_frag.ctx_valid_r[c]
          || (owner_r[u_frag.ctx_r[c].first_slot] == owner_t'{OWN_CTX, 3'(c), '0}
          && owner_r[u_frag.ctx_r[c].last_slot]
             == owner_t'{OWN_CTX, 3'(c), u_frag.ctx_r[c].last_fn});
    end

    // each queued discard names fragment 0 of its ticket
    disc_ok = 1'b1;
    for (int i = 0; i < DISC_DEPTH; i++) begin
      entry  = u_frag.u_disc_fifo.slot_r[2'(u_frag.u_disc_fifo.head_r + 2'(i))];
      ticket = disc_pop_r + 3'(i);
      if (i < 32'(u_frag.u_disc_fifo.count_r)) begin
        disc_ok &= owner_r[entry.slot] == owner_t'{OWN_DISC, ticket, '0} && entry.count != '0;
      end
    end

    // no two slots at one place of one owner
    unique_ok = 1'b1;
    for (int s = 0; s < N_SLOT; s++) begin
      for (int t = s + 1; t < N_SLOT; t++) begin
        unique_ok &= owner_r[s].kind == OWN_NONE || owner_r[s] != owner_r[t];
      end
    end

    // each slot links to the next fragment of its owner, up to the last
    for (int s = 0; s < N_SLOT; s++) begin
      head = owner_r[s];
      next = owner_r[links[s]];
      case (head.kind)
        OWN_CTX: begin
          last = u_frag.ctx_r[head.index[FCTX_W-1:0]].last_fn;
          slot_ok[s] = 32'(head.index) < N_FCTX && u_frag.ctx_valid_r[head.index[FCTX_W-1:0]]
              && head.pos <= last
              && (head.pos == last || next == owner_t'{OWN_CTX, head.index, head.pos + 1'b1});
        end
        OWN_DISC: begin
          entry = u_frag.u_disc_fifo.slot_r[2'(u_frag.u_disc_fifo.head_r
              + 2'(head.index - disc_pop_r))];
          slot_ok[s] = 3'(head.index - disc_pop_r) < 3'(u_frag.u_disc_fifo.count_r)
              && (FN_W + 1)'(head.pos) < entry.count
              && ((FN_W + 1)'(head.pos) + 1'b1 == entry.count
              || next == owner_t'{OWN_DISC, head.index, head.pos + 1'b1});
        end
        OWN_GROUP: begin
          last = group_end_r[head.index];
          slot_ok[s] = 3'(head.index - group_pop_r) < groups_held && head.pos <= last
              && (head.pos == last ? !more_r[s]
              : more_r[s] && next == owner_t'{OWN_GROUP, head.index, head.pos + 1'b1});
        end
        default: slot_ok[s] = 1'b1;
      endcase
    end

    // a record handed over starts at fragment 0 of its ticket
    leave_ok = 1'b1;
    if (disc_pop) begin
      leave_ok &= owner_r[disc.slot] == owner_t'{OWN_DISC, disc_pop_r, '0};
    end
    if (group_pop) begin
      leave_ok &= owner_r[grp.slot] == owner_t'{OWN_GROUP, group_pop_r, '0};
    end

    // every slot taken is in one place: before stage 2 or with an owner
    for (int s = 0; s < N_SLOT; s++) begin
      places_ok[s] = PLACE_W'(u_frag.held_valid_r && u_frag.held_slot_r == SLOT_W'(s))
          + PLACE_W'(u_frag.s1_valid_r && !u_frag.s1_op_r.is_cmd
          && u_frag.s1_slot_r == SLOT_W'(s))
          + PLACE_W'(u_frag.s2_valid_r && !u_frag.s2_op_r.is_cmd
          && u_frag.s2_slot_r == SLOT_W'(s))
          + PLACE_W'(owner_r[s].kind != OWN_NONE) == PLACE_W'(live_r[s]);
    end
  end

  // ==========================================================================
  // Contexts
  // ==========================================================================

  logic key_clash;

  always_comb begin
    key_clash = 1'b0;
    for (int i = 0; i < N_FCTX; i++) begin
      for (int j = i + 1; j < N_FCTX; j++) begin
        if (u_frag.ctx_valid_r[i] && u_frag.ctx_valid_r[j]
            && u_frag.tag_sta_r[i] == u_frag.tag_sta_r[j]
            && u_frag.tag_tidx_r[i] == u_frag.tag_tidx_r[j]) begin
          key_clash = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // State invariants
  // ==========================================================================

  logic [N_FCTX-1:0] s2_match;
  logic              s2_hit_ok;
  logic              queues_ok;
  logic              groups_ok;
  logic              more_ok;

  always_comb begin
    logic [2:0] ticket;
    desc_t      desc;
    logic [LASTS_W+$bits(desc_t)+SLOT_W+TIME_W-1:0] done;
    logic [STA_W+TIDX_W+LASTS_W+$bits(desc_t):0] waiting;
    logic in_ok;

    // the stage 2 match, forwarding included, is the set of contexts of its key
    for (int c = 0; c < N_FCTX; c++) begin
      s2_match[c] = u_frag.ctx_valid_r[c] && u_frag.tag_sta_r[c] == u_frag.s2_op_r.sta
          && (u_frag.s2_op_r.is_cmd || u_frag.tag_tidx_r[c] == u_frag.s2_op_r.tidx);
    end
    s2_hit_ok = !u_frag.s2_valid_r || u_frag.hit == s2_match;

    // records waiting at the input are fragments
    in_ok = 1'b1;
    for (int i = 0; i < 2; i++) begin
      waiting = u_frag.u_in_fifo.slot_r[1'(u_frag.u_in_fifo.head_r + 1'(i))];
      desc    = desc_t'(waiting[$bits(desc_t)-1:0]);
      in_ok &= i >= 32'(u_frag.u_in_fifo.count_r) || waiting[$bits(waiting)-1] || desc.more
          || desc.frag != '0;
    end

    // ticket counts against the queues, and a slot held only for a fragment
    queues_ok = (!u_frag.held_valid_r || (!u_frag.in_empty && !u_frag.head.is_cmd))
        && !(u_frag.s1_valid_r && u_frag.s1_op_r.is_cmd && !u_frag.s1_written_r)
        && (!u_frag.dw_lock_r || dw_valid)
        && (!u_frag.s1_valid_r || u_frag.s1_op_r.is_cmd || u_frag.s1_op_r.desc.more
           || u_frag.s1_op_r.desc.frag != '0)
        && (!u_frag.s2_valid_r || u_frag.s2_op_r.is_cmd || u_frag.s2_op_r.desc.more
           || u_frag.s2_op_r.desc.frag != '0)
        && in_ok
        && 32'(u_frag.u_in_fifo.count_r) <= 2
        && 1'(u_frag.u_in_fifo.tail_r - u_frag.u_in_fifo.head_r) == 1'(u_frag.u_in_fifo.count_r)
        && 3'(disc_push_r - disc_pop_r) == 3'(u_frag.u_disc_fifo.count_r)
        && 32'(u_frag.u_disc_fifo.count_r) <= DISC_DEPTH
        && 2'(u_frag.u_disc_fifo.tail_r - u_frag.u_disc_fifo.head_r)
           == 2'(u_frag.u_disc_fifo.count_r)
        && 3'(group_push_r - group_pop_r) == groups_held && 32'(groups_held) <= DONE_DEPTH
        && 2'(u_frag.u_done_fifo.tail_r - u_frag.u_done_fifo.head_r)
           == 2'(u_frag.u_done_fifo.count_r);

    // completed MSDUs in flight start at fragment 0 of their ticket, and the
    // first fragment's descriptor they carry has More set
    groups_ok = 1'b1;
    for (int i = 0; i < DONE_DEPTH; i++) begin
      done   = u_frag.u_done_fifo.slot_r[2'(u_frag.u_done_fifo.head_r + 2'(i))];
      desc   = desc_t'(done[SLOT_W+TIME_W+:$bits(desc_t)]);
      ticket = group_pop_r + 3'(i);
      if (i < 32'(u_frag.u_done_fifo.count_r)) begin
        groups_ok &= owner_r[done[TIME_W+:SLOT_W]] == owner_t'{OWN_GROUP, ticket, '0} && desc.more;
      end
    end
    ticket = group_pop_r + 3'(u_frag.u_done_fifo.count_r);
    for (int k = 2; k >= 0; k--) begin
      if (u_frag.fetch_valid_r[k]) begin
        groups_ok &= owner_r[u_frag.fetch_slot_r[k]] == owner_t'{OWN_GROUP, ticket, '0};
        ticket = ticket + 1'b1;
      end
    end
    desc = desc_t'(u_frag.u_first_desc.g_flops.mem[u_frag.ram_rd_index_r]);
    groups_ok &= !u_frag.fetch_valid_r[0] || desc.more;
    desc = desc_t'(u_frag.u_first_desc.g_flops.read_data_r);
    groups_ok &= !u_frag.fetch_valid_r[1] || desc.more;
    groups_ok &= !u_frag.fetch_valid_r[2] || u_frag.ram_rd_desc.more;
    groups_ok &= !u_frag.ram_wr_en_r || u_frag.ram_wr_desc_r.more;
    for (int c = 0; c < N_FCTX; c++) begin
      desc = desc_t'(u_frag.u_first_desc.g_flops.mem[c]);
      groups_ok &= !u_frag.ctx_valid_r[c]
          || (u_frag.ram_wr_en_r && u_frag.ram_wr_index_r == FCTX_W'(c)) || desc.more;
    end

    // More bits of fragments in contexts and in the stages
    more_ok = 1'b1;
    for (int s = 0; s < N_SLOT; s++) begin
      more_ok &= !(owner_r[s].kind == OWN_CTX
          || (owner_r[s].kind == OWN_GROUP && owner_r[s].pos == '0)) || more_r[s];
    end
    more_ok &= !(u_frag.s2_valid_r && !u_frag.s2_op_r.is_cmd)
        || more_r[u_frag.s2_slot_r] == u_frag.s2_op_r.desc.more;
    more_ok &= !(u_frag.s1_valid_r && !u_frag.s1_op_r.is_cmd && u_frag.s1_written_r)
        || more_r[u_frag.s1_slot_r] == u_frag.s1_op_r.desc.more;
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic started_r = 1'b0;
  logic rec_wait_r;
  rec_t rec_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_wait_r <= 1'b0;
    end else begin
      rec_wait_r <= i_rec_valid && !rec_ready;
    end
    rec_r <= i_rec;
  end

  // Records as the input unit sends them: reserved fragments and station
  // deletes, held until taken. Slots come from the store's free list.
  logic rec_legal;

  assign rec_legal = i_rec.is_cmd ? i_rec.cmd.op == CMD_STA_DEL
      : i_rec.resv && !i_rec.pass && (i_rec.desc.more || i_rec.desc.frag != '0);

`ifdef FORMAL
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (!i_rec_valid || rec_legal);
      assume (!rec_wait_r || (i_rec_valid && i_rec == rec_r));
      assume (!i_slot_valid || !live_r[i_slot]);
    end
  end

  // ==========================================================================
  // Properties for the solver
  // ==========================================================================

  always_comb begin
    if (i_rst_n && started_r) begin
      // one context per key
      assert (!key_clash);

      // chain counts
      assert (!u_frag.disc_push
          || (u_frag.disc_data.count >= 5'd1 && u_frag.disc_data.count <= 5'd16));

      // every fragment leaves once
      assert (places_ok == '1);
      assert (leave_ok);

      // chains
      assert (ctx_ok == '1);
      assert (disc_ok);
      assert (slot_ok == '1);
      assert (unique_ok);

      // state
      assert (s2_hit_ok);
      assert (queues_ok);
      assert (groups_ok);
      assert (more_ok);
    end
  end
`endif

  // ==========================================================================
  // Environment and properties in simulation
  // ==========================================================================

`ifndef SYNTHESIS
  env_rec_legal :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_valid |-> rec_legal);

  env_rec_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rec_valid && !rec_ready |=> i_rec_valid && $stable(i_rec));

  env_slot_free :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_valid |-> !live_r[i_slot]);

  a_one_context_per_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !key_clash)
  else $error("rx_frag_check: two contexts hold one key");

  a_chain_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_frag.disc_push |-> u_frag.disc_data.count inside {[5'd1 : 5'd16]})
  else $error("rx_frag_check: discarded chain of %0d fragments", u_frag.disc_data.count);

  a_one_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) places_ok == '1)
  else $error("rx_frag_check: slots %b held other than once", $sampled(~places_ok));

  a_leave_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) disc_pop || group_pop |-> leave_ok)
  else $error("rx_frag_check: record handed over without its first fragment");

  a_context_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctx_ok == '1)
  else $error("rx_frag_check: context chain does not match its first or last slot");

  a_discard_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) disc_ok)
  else $error("rx_frag_check: queued discard does not match its chain");

  a_fragment_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unique_ok)
  else $error("rx_frag_check: two slots hold one fragment of a chain");

  a_slot_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_ok == '1)
  else $error("rx_frag_check: slots %b do not link to the next fragment of their chain",
              $sampled(~slot_ok));

  a_stage2_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_hit_ok)
  else $error("rx_frag_check: stage 2 match differs from the contexts of its key");

  a_queue_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queues_ok)
  else $error("rx_frag_check: queue counts or waiting records out of step");

  a_group_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) groups_ok)
  else $error("rx_frag_check: completed MSDU in flight without its first fragment");

  a_more_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) more_ok)
  else $error("rx_frag_check: More bit of a held fragment differs from its place");
`endif

endmodule
