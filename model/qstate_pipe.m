-- ============================================================================
-- qstate_pipe.m    Queue state pipeline and ring updates, cycle model
-- ============================================================================

const
  QUEUE_COUNT: 1;
  BLOCK_COUNT: 4;
  SLOTS: 2;
  RETRY_LIMIT: 2;
  QUEUE_LIMIT: 4;
  SEQ_SPACE: 8;
  GAP_LIMIT: 2 * (SLOTS - 1);

  -- forwarding from the write stage into both operations behind it
  FORWARD_TWO: true;

type
  queue_t: 0..QUEUE_COUNT - 1;
  block_t: 0..BLOCK_COUNT - 1;
  slot_t: 0..SLOTS - 1;
  slotpos_t: 0..SLOTS;
  seq_t: 0..SEQ_SPACE - 1;
  tries_t: 0..RETRY_LIMIT - 1;
  occ_t: 0..QUEUE_LIMIT;
  ord_t: 0..BLOCK_COUNT * SLOTS + SLOTS;
  mask_t: 0..(1 << QUEUE_LIMIT) - 1;

  pos_rec: record
    blk: block_t;
    slot: slotpos_t;
  end;

  qstate_rec: record
    empty: boolean;
    front: pos_rec;
    rend: pos_rec;
    send: pos_rec;
    tail: pos_rec;
  end;

  frame_rec: record
    seq: seq_t;
    tries: tries_t;
  end;

  op_kind_t: enum { OP_ENQ, OP_OPEN, OP_COMMIT, OP_RELINK };

  op_rec: record
    valid: boolean;
    kind: op_kind_t;
    q: queue_t;
    operand: qstate_rec;
    pos: pos_rec;
    seq: seq_t;
  end;

  client_t: enum { C_IDLE, C_OPEN, C_BUILD, C_COMMIT_READY, C_COMMIT, C_FLIGHT, C_RELINK_READY, C_RELINK };

  client_rec: record
    state: client_t;
    snap: qstate_rec;
    retries: occ_t;
    new_start: pos_rec;
    new_end: pos_rec;
    cursor: pos_rec;
  end;

  ring_op_rec: record
    valid: boolean;
    join: boolean;
    q: queue_t;
    member: boolean;
  end;

  event_rec: record
    valid: boolean;
    q: queue_t;
    backlog: boolean;
  end;

  source_t: enum { SRC_NONE, SRC_HOST, SRC_CLIENT };

var
  -- buffer tables
  qs: array[queue_t] of qstate_rec;
  link: array[block_t] of block_t;
  slots: array[block_t] of array[slot_t] of frame_rec;
  free: array[block_t] of boolean;
  occupancy: array[queue_t] of occ_t;

  -- pipeline stages: address, RAM output register, modify and write
  s0: op_rec;
  s1: op_rec;
  s2: op_rec;
  event: event_rec;

  clients: array[queue_t] of client_rec;

  -- scheduler ring
  backlog: array[queue_t] of boolean;
  member: array[queue_t] of boolean;
  ring_rd: ring_op_rec;
  ring_wr: ring_op_rec;

  -- host record
  enq_seq: array[queue_t] of seq_t;
  sent_seq: array[queue_t] of seq_t;

  -- ----------------------------------------------------------------------------
  -- Chain helpers
  -- ----------------------------------------------------------------------------

function norm(p: pos_rec): pos_rec;
var
  n: pos_rec;
begin
  if p.slot = SLOTS & !isundefined(link[p.blk]) then
    n.blk := link[p.blk];
    n.slot := 0;
    return n;
  endif;
  return p;
end;

function step(p: pos_rec): pos_rec;
var
  n: pos_rec;
begin
  n := norm(p);
  n.slot := n.slot + 1;
  return n;
end;

-- position along the chain of q, counted from the front block
function ord(q: queue_t; p: pos_rec): ord_t;
var
  b: block_t;
var
  k: ord_t;
begin
  b := qs[q].front.blk;
  k := 0;
  while b != p.blk do
    if isundefined(link[b]) | k >= BLOCK_COUNT then
      return BLOCK_COUNT * SLOTS + SLOTS;
    endif;
    b := link[b];
    k := k + 1;
  end;
  return k * SLOTS + p.slot;
end;

function in_chain(q: queue_t; x: block_t): boolean;
var
  b: block_t;
var
  k: ord_t;
begin
  if qs[q].empty then
    return false;
  endif;
  b := qs[q].front.blk;
  k := 0;
  while true do
    if b = x then
      return true;
    endif;
    if b = qs[q].tail.blk | isundefined(link[b]) | k >= BLOCK_COUNT then
      return false;
    endif;
    b := link[b];
    k := k + 1;
  end;
end;

procedure free_block(b: block_t);
begin
  assert !free[b] "block freed twice";
  for s: slot_t do
    assert isundefined(slots[b][s].seq) "block freed with a live slot";
  endfor;
  free[b] := true;
  undefine link[b];
end;

-- free from block first up to, not including, block stop
procedure free_run(first: block_t; stop: block_t);
var
  b: block_t;
var
  n: block_t;
begin
  b := first;
  while b != stop do
    assert !isundefined(link[b]) "run to free leaves the chain";
    n := link[b];
    free_block(b);
    b := n;
  end;
end;

-- ----------------------------------------------------------------------------
-- Write stage
-- ----------------------------------------------------------------------------

procedure execute(op: op_rec; alloc: block_t);
var
  st: qstate_rec;
var
  c: pos_rec;
var
  s: pos_rec;
var
  n: block_t;
var
  last: block_t;
begin
  st := op.operand;
  undefine event;
  event.valid := false;

  switch op.kind
  case OP_ENQ:
    if st.empty then
      assert free[alloc] "allocated block not free";
      free[alloc] := false;
      slots[alloc][0].seq := op.seq;
      slots[alloc][0].tries := 0;
      st.empty := false;
      st.front.blk := alloc;
      st.front.slot := 0;
      st.rend := st.front;
      st.send := st.front;
      st.tail.blk := alloc;
      st.tail.slot := 1;
      event.valid := true;
      event.q := op.q;
      event.backlog := true;
    elsif st.tail.slot = SLOTS then
      assert !free[st.tail.blk] "enqueue links a freed block";
      assert isundefined(link[st.tail.blk]) "tail block already linked";
      assert free[alloc] "allocated block not free";
      free[alloc] := false;
      link[st.tail.blk] := alloc;
      slots[alloc][0].seq := op.seq;
      slots[alloc][0].tries := 0;
      if st.send = st.tail then
        st.send.blk := alloc;
        st.send.slot := 0;
      endif;
      st.tail.blk := alloc;
      st.tail.slot := 1;
    else
      assert !free[st.tail.blk] "enqueue writes a freed block";
      assert isundefined(slots[st.tail.blk][st.tail.slot].seq) "enqueue overwrites a live slot";
      slots[st.tail.blk][st.tail.slot].seq := op.seq;
      slots[st.tail.blk][st.tail.slot].tries := 0;
      st.tail.slot := st.tail.slot + 1;
    endif;

  case OP_OPEN:
    assert clients[op.q].state = C_OPEN "open result unexpected";
    clients[op.q].snap := st;
    clients[op.q].state := C_BUILD;

  case OP_COMMIT:
    assert clients[op.q].state = C_COMMIT "commit unexpected";
    assert !st.empty "commit on an empty queue";
    st.send := norm(op.pos);
    clients[op.q].state := C_FLIGHT;

  case OP_RELINK:
    assert clients[op.q].state = C_RELINK "relink unexpected";
    assert !st.empty "relink on an empty queue";
    c := op.pos;
    s := norm(st.send);
    if c.slot = 0 & s = st.tail then
      -- nothing left: free the chain and reset the queue
      last := st.tail.blk;
      free_run(st.front.blk, last);
      free_block(last);
      undefine st;
      st.empty := true;
      event.valid := true;
      event.q := op.q;
      event.backlog := false;
    elsif s = st.tail then
      -- retries only: the tail comes back to the retry end
      if !isundefined(link[c.blk]) then
        last := st.tail.blk;
        n := link[c.blk];
        free_run(n, last);
        free_block(last);
        undefine link[c.blk];
      endif;
      st.front.slot := 0;
      st.rend := c;
      st.send := c;
      st.tail := c;
    elsif c.slot = 0 then
      -- no retry left: the front moves to the send pointer
      free_run(st.front.blk, s.blk);
      st.front := s;
      st.rend := s;
      st.send := s;
    else
      if c.blk != s.blk then
        n := link[c.blk];
        free_run(n, s.blk);
        link[c.blk] := s.blk;
      endif;
      st.front.slot := 0;
      st.rend := c;
      st.send := s;
    endif;
    clients[op.q].state := C_IDLE;
    undefine clients[op.q].snap;
    undefine clients[op.q].retries;
    undefine clients[op.q].new_start;
    undefine clients[op.q].new_end;
    undefine clients[op.q].cursor;
  endswitch;

  qs[op.q] := st;
end;

-- ----------------------------------------------------------------------------
-- Clock
-- ----------------------------------------------------------------------------

function enq_in_pipe(): occ_t;
var
  n: occ_t;
begin
  n := 0;
  if s0.valid & s0.kind = OP_ENQ then
    n := n + 1;
  endif;
  if s1.valid & s1.kind = OP_ENQ then
    n := n + 1;
  endif;
  if s2.valid & s2.kind = OP_ENQ then
    n := n + 1;
  endif;
  return n;
end;

function free_count(): ord_t;
var
  n: ord_t;
begin
  n := 0;
  for b: block_t do
    if free[b] then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function client_ready(q: queue_t): boolean;
begin
  return clients[q].state = C_IDLE | clients[q].state = C_COMMIT_READY | clients[q].state = C_RELINK_READY;
end;

-- the free-block list hands out the lowest free block
function allocation(): block_t;
begin
  for b: block_t do
    if free[b] then
      return b;
    endif;
  endfor;
  return 0;
end;

ruleset src: source_t;
iq: queue_t;
visit: boolean;
vq: queue_t do
  rule "cycle" (src != SRC_NONE | iq = 0) & (src != SRC_HOST | (occupancy[iq] < QUEUE_LIMIT & free_count() > enq_in_pipe())) & (src != SRC_CLIENT | client_ready(iq)) & (visit | vq = 0) & (!visit | (member[vq] & !backlog[vq])) ==>
  var
    alloc: block_t;
  var
    result: qstate_rec;
  var
    old_s0: op_rec;
  var
    old_s1: op_rec;
  var
    written: boolean;
  var
    wq: queue_t;
  var
    took_ring: boolean;
  begin
    -- ring read stage samples membership before this cycle's write
    if ring_rd.valid then
      ring_rd.member := member[ring_rd.q];
    endif;

    -- ring write stage, against flags as they stand at the start of the cycle
    if ring_wr.valid then
      if ring_wr.join then
        if !ring_wr.member then
          member[ring_wr.q] := true;
        endif;
      elsif !backlog[ring_wr.q] then
        member[ring_wr.q] := false;
      endif;
    endif;
    ring_wr := ring_rd;

    -- backlog event from the previous write stage starts a join
    undefine ring_rd;
    ring_rd.valid := false;
    took_ring := false;
    if event.valid then
      backlog[event.q] := event.backlog;
      if event.backlog then
        ring_rd.valid := true;
        ring_rd.join := true;
        ring_rd.q := event.q;
        took_ring := true;
      endif;
    endif;
    if visit & !took_ring then
      ring_rd.valid := true;
      ring_rd.join := false;
      ring_rd.q := vq;
    endif;

    -- RAM read for the operation leaving the address stage, read-first
    old_s0 := s0;
    old_s1 := s1;
    if old_s0.valid then
      old_s0.operand := qs[old_s0.q];
    endif;

    -- write stage
    alloc := allocation();
    written := false;
    undefine event;
    event.valid := false;
    if s2.valid then
      execute(s2, alloc);
      written := true;
      wq := s2.q;
      result := qs[wq];
    endif;

    -- forwarding
    if written & old_s1.valid & old_s1.q = wq then
      old_s1.operand := result;
    endif;
    if FORWARD_TWO & written & old_s0.valid & old_s0.q = wq then
      old_s0.operand := result;
    endif;

    s2 := old_s1;
    s1 := old_s0;
    undefine s0;
    s0.valid := false;

    -- new operation
    switch src
    case SRC_HOST:
      s0.valid := true;
      s0.kind := OP_ENQ;
      s0.q := iq;
      s0.seq := enq_seq[iq];
      enq_seq[iq] := (enq_seq[iq] + 1) % SEQ_SPACE;
      occupancy[iq] := occupancy[iq] + 1;
    case SRC_CLIENT:
      s0.valid := true;
      s0.q := iq;
      switch clients[iq].state
      case C_IDLE:
        s0.kind := OP_OPEN;
        clients[iq].state := C_OPEN;
      case C_COMMIT_READY:
        s0.kind := OP_COMMIT;
        s0.pos := clients[iq].new_end;
        clients[iq].state := C_COMMIT;
      case C_RELINK_READY:
        s0.kind := OP_RELINK;
        s0.pos := clients[iq].cursor;
        clients[iq].state := C_RELINK;
      endswitch;
    endswitch;
  end;
end;

-- ----------------------------------------------------------------------------
-- Lane: batch build from the open snapshot
-- ----------------------------------------------------------------------------

function age(q: queue_t; seq: seq_t): seq_t;
begin
  return (enq_seq[q] + SEQ_SPACE - seq) % SEQ_SPACE;
end;

-- slot at a chain position counted from the front block
function at(q: queue_t; o: ord_t): pos_rec;
var
  p: pos_rec;
var
  k: ord_t;
begin
  p.blk := qs[q].front.blk;
  k := o;
  while k >= SLOTS do
    p.blk := link[p.blk];
    k := k - SLOTS;
  end;
  p.slot := k;
  return p;
end;

ruleset q: queue_t;
r: occ_t;
n: occ_t do
  rule "lane builds batch" clients[q].state = C_BUILD & (clients[q].snap.empty -> (r = 0 & n = 0)) & (!clients[q].snap.empty -> (r <= ord(q, clients[q].snap.rend) - ord(q, clients[q].snap.front) & (n > 0 -> r = ord(q, clients[q].snap.rend) - ord(q, clients[q].snap.front)) & n <= ord(q, clients[q].snap.tail) - ord(q, clients[q].snap.send))) ==>
  var
    p: pos_rec;
  var
    o: ord_t;
  var
    last: seq_t;
  var
    first: boolean;
  begin
    alias c: clients[q] do
      first := true;
      if r = 0 & n = 0 then
        c.state := C_IDLE;
        undefine c.snap;
      else
        -- retries from the front, then new frames from the send pointer
        o := ord(q, c.snap.front);
        for i: occ_t do
          if i < r then
            p := at(q, o + i);
            assert !isundefined(slots[p.blk][p.slot].seq) "retry slot empty";
            if !first then
              assert age(q, slots[p.blk][p.slot].seq) < age(q, last) "retries out of order";
            endif;
            last := slots[p.blk][p.slot].seq;
            first := false;
          endif;
        endfor;

        o := ord(q, c.snap.send);
        for i: occ_t do
          if i < n then
            p := at(q, o + i);
            assert !isundefined(slots[p.blk][p.slot].seq) "new frame slot empty";
            assert slots[p.blk][p.slot].seq = (sent_seq[q] + i) % SEQ_SPACE "new frame is not the next one enqueued";
            if !first then
              assert age(q, slots[p.blk][p.slot].seq) < age(q, last) "batch out of order";
            endif;
            last := slots[p.blk][p.slot].seq;
            first := false;
          endif;
        endfor;

        c.retries := r;
        c.new_start := c.snap.send;
        c.new_end := c.snap.send;
        if n > 0 then
          p := at(q, o + n - 1);
          p.slot := p.slot + 1;
          c.new_end := p;
        endif;
        sent_seq[q] := (sent_seq[q] + n) % SEQ_SPACE;
        c.state := C_COMMIT_READY;
      endif;
    endalias;
  end;
end;

-- ----------------------------------------------------------------------------
-- Completion walk with compaction at a trailing write cursor
-- ----------------------------------------------------------------------------

procedure move_frame(q: queue_t; var cursor: ord_t; read: ord_t; f: frame_rec);
var
  p: pos_rec;
begin
  assert cursor <= read "write cursor overtakes the read position";
  p := at(q, cursor);
  slots[p.blk][p.slot] := f;
  cursor := cursor + 1;
end;

ruleset q: queue_t;
keep: mask_t do
  rule "completion walk" clients[q].state = C_FLIGHT & (keep >> (clients[q].retries + ord(q, clients[q].new_end) - ord(q, clients[q].new_start))) = 0 ==>
  var
    p: pos_rec;
  var
    cursor: ord_t;
  var
    f: frame_rec;
  var
    i: occ_t;
  var
    o: ord_t;
  var
    first: ord_t;
  var
    stop: ord_t;
  begin
    alias c: clients[q] do
      i := 0;
      cursor := 0;

      -- retries, taken ones first
      first := ord(q, c.snap.front);
      stop := ord(q, c.snap.rend);
      o := first;
      while o < stop do
        p := at(q, o);
        f := slots[p.blk][p.slot];
        undefine slots[p.blk][p.slot];
        if o - first < c.retries then
          if ((keep >> i) & 1) = 1 & f.tries < RETRY_LIMIT - 1 then
            f.tries := f.tries + 1;
            move_frame(q, cursor, o, f);
          else
            occupancy[q] := occupancy[q] - 1;
          endif;
          i := i + 1;
        else
          move_frame(q, cursor, o, f);
        endif;
        o := o + 1;
      end;

      -- new frames of the batch, past the gap
      o := ord(q, c.new_start);
      stop := ord(q, c.new_end);
      while o < stop do
        p := at(q, o);
        f := slots[p.blk][p.slot];
        undefine slots[p.blk][p.slot];
        if ((keep >> i) & 1) = 1 then
          f.tries := f.tries + 1;
          move_frame(q, cursor, o, f);
        else
          occupancy[q] := occupancy[q] - 1;
        endif;
        i := i + 1;
        o := o + 1;
      end;

      -- the relink gets the block of the last retry written, or slot 0 of the front block
      if cursor = 0 then
        c.cursor.blk := c.snap.front.blk;
        c.cursor.slot := 0;
      else
        p := at(q, cursor - 1);
        p.slot := p.slot + 1;
        c.cursor := p;
      endif;
      c.state := C_RELINK_READY;
    endalias;
  end;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

startstate "reset" begin
  undefine qs;
  undefine link;
  undefine slots;
  undefine clients;
  for q: queue_t do
    qs[q].empty := true;
    occupancy[q] := 0;
    clients[q].state := C_IDLE;
    backlog[q] := false;
    member[q] := false;
    enq_seq[q] := 0;
    sent_seq[q] := 0;
  endfor;
  for b: block_t do
    free[b] := true;
  endfor;
  undefine s0;
  undefine s1;
  undefine s2;
  s0.valid := false;
  s1.valid := false;
  s2.valid := false;
  undefine event;
  event.valid := false;
  undefine ring_rd;
  undefine ring_wr;
  ring_rd.valid := false;
  ring_wr.valid := false;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

function outstanding(q: queue_t): boolean;
begin
  return clients[q].state = C_COMMIT_READY | clients[q].state = C_COMMIT | clients[q].state = C_FLIGHT;
end;

function live(q: queue_t; o: ord_t): boolean;
begin
  return (o >= ord(q, qs[q].front) & o < ord(q, qs[q].rend)) | (o >= ord(q, qs[q].send) & o < ord(q, qs[q].tail)) | (outstanding(q) & o >= ord(q, clients[q].new_start) & o < ord(q, clients[q].new_end));
end;

-- the walk leaves released slots behind until its relink lands
function at_rest(q: queue_t): boolean;
begin
  return clients[q].state != C_RELINK_READY & clients[q].state != C_RELINK;
end;

function enq_queued(q: queue_t): occ_t;
var
  n: occ_t;
begin
  n := 0;
  if s0.valid & s0.kind = OP_ENQ & s0.q = q then
    n := n + 1;
  endif;
  if s1.valid & s1.kind = OP_ENQ & s1.q = q then
    n := n + 1;
  endif;
  if s2.valid & s2.kind = OP_ENQ & s2.q = q then
    n := n + 1;
  endif;
  return n;
end;

-- walks the chain once: slot contents, counts, order and the gap
function chain_ok(q: queue_t): boolean;
var
  b: block_t;
var
  k: ord_t;
var
  o: ord_t;
var
  tail_o: ord_t;
var
  unsent_o: ord_t;
var
  dead: ord_t;
var
  blocks: ord_t;
var
  count: ord_t;
var
  in_block: boolean;
var
  first: boolean;
var
  last: seq_t;
begin
  if qs[q].empty then
    return occupancy[q] = enq_queued(q);
  endif;
  tail_o := ord(q, qs[q].tail);
  if outstanding(q) & ord(q, clients[q].new_end) > ord(q, qs[q].send) then
    unsent_o := ord(q, clients[q].new_end);
  else
    unsent_o := ord(q, qs[q].send);
  endif;
  dead := 0;
  blocks := 0;
  count := 0;
  first := true;
  b := qs[q].front.blk;
  k := 0;
  while true do
    in_block := false;
    for s: slot_t do
      o := k * SLOTS + s;
      if o < tail_o & live(q, o) then
        if isundefined(slots[b][s].seq) then
          return false;
        endif;
        if !first & age(q, slots[b][s].seq) >= age(q, last) then
          return false;
        endif;
        if o >= unsent_o & slots[b][s].seq != (sent_seq[q] + o - unsent_o) % SEQ_SPACE then
          return false;
        endif;
        last := slots[b][s].seq;
        first := false;
        count := count + 1;
      else
        if !isundefined(slots[b][s].seq) then
          return false;
        endif;
        if o < tail_o then
          dead := dead + 1;
          in_block := true;
        endif;
      endif;
    endfor;
    if in_block then
      blocks := blocks + 1;
    endif;
    if b = qs[q].tail.blk then
      return count + enq_queued(q) = occupancy[q] & (sent_seq[q] + tail_o - unsent_o + enq_queued(q)) % SEQ_SPACE = enq_seq[q] & dead <= GAP_LIMIT & blocks <= 2;
    endif;
    b := link[b];
    k := k + 1;
  end;
end;

invariant "block free or in exactly one chain" forall b: block_t do
  (free[b] -> forall q: queue_t do
    !in_chain(q, b) endforall) & (!free[b] -> exists q: queue_t do
      in_chain(q, b) & forall q2: queue_t do
        q2 != q -> !in_chain(q2, b) endforall
      endexists
      ) endforall;

      invariant "free blocks hold nothing" forall b: block_t do
        free[b] -> (isundefined(link[b]) & forall s: slot_t do
          isundefined(slots[b][s].seq) endforall) endforall;

          invariant "chain positions in order" forall q: queue_t do
            !qs[q].empty -> (in_chain(q, qs[q].tail.blk) & ord(q, qs[q].front) <= ord(q, qs[q].rend) & ord(q, qs[q].rend) <= ord(q, qs[q].send) & ord(q, qs[q].send) <= ord(q, qs[q].tail) & qs[q].tail.slot >= 1 & isundefined(link[qs[q].tail.blk])) endforall;

            invariant "slots, order, data, occupancy and gap bound" forall q: queue_t do
              at_rest(q) -> chain_ok(q) endforall;

              invariant "join never lost" forall q: queue_t do
                !qs[q].empty -> (member[q] | (event.valid & event.q = q & event.backlog) | (ring_rd.valid & ring_rd.join & ring_rd.q = q) | (ring_wr.valid & ring_wr.join & ring_wr.q = q)) endforall;

                liveness "drains to idle" !s0.valid & !s1.valid & !s2.valid & !event.valid & !ring_rd.valid & !ring_wr.valid & forall q: queue_t do
                  qs[q].empty & clients[q].state = C_IDLE & !member[q] endforall;
