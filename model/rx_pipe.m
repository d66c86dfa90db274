-- ============================================================================
-- rx_pipe.m    Receive session pipeline, cycle model
-- ============================================================================

const
  SN_SPACE: 16;
  HALF: SN_SPACE / 2;
  WINDOW: 4;
  PAGE_POS: 2;
  MAP_SIZE: 2;
  BLOCKS: SN_SPACE / PAGE_POS;
  PAGE_COUNT: 3;
  SLOT_COUNT: 4;
  BUFFER: 3;

  -- records the environment may still send, so the search ends
  RECORD_LIMIT: 4;

  -- A delivery is in order when it lies less than this far after the last
  -- one. The skips that the guarded environment builds up between two
  -- deliveries stay below it, and a frame delivered behind the last one
  -- lands above it.
  ORDER_SPAN: HALF + WINDOW;

type
  sn_t: 0..SN_SPACE - 1;
  pos_t: 0..PAGE_POS - 1;
  posn_t: 0..PAGE_POS;
  idx_t: 0..MAP_SIZE - 1;
  blk_t: 0..BLOCKS - 1;
  page_t: 0..PAGE_COUNT - 1;
  slot_t: 0..SLOT_COUNT - 1;
  buf_t: 0..BUFFER - 1;
  bufn_t: 0..BUFFER;
  left_t: 0..RECORD_LIMIT;

  first_e: enum { FIRST_NONE, FIRST_SEARCH, FIRST_PENDING, FIRST_KNOWN };

  op_e: enum { OP_MPDU, OP_BAR, OP_CHECK, OP_ADD, OP_DEL, OP_FIND, OP_TIME, OP_SKIP };

  -- engine phases of a multi-cycle operation at the decide stage
  phase_e: enum { PH_WAIT, PH_MOVE, PH_RUN, PH_FINAL };

  sess_rec: record
    agr: boolean;
    start: sn_t;
    last_out: sn_t;
    mapped: array[idx_t] of boolean;
    front: array[idx_t] of boolean;
    page: array[idx_t] of page_t;
    first: first_e;
    first_sn: sn_t;
  end;

  pdata_rec: record
    mask: array[pos_t] of boolean;
    slot: array[pos_t] of slot_t;
  end;

  op_rec: record
    kind: op_e;
    sn: sn_t;
    slot: slot_t;
  end;

  stage_rec: record
    valid: boolean;
    op: op_rec;
    st: sess_rec;
    rd_idx: idx_t;
    rd_page: page_t;
    rd_mapped: boolean;
    pd: pdata_rec;
  end;

  -- one decided step: state, page write and outputs, applied at F
  result_rec: record
    valid: boolean;
    st: sess_rec;
    mw_valid: boolean;
    mw_idx: idx_t;
    mw_page: page_t;
    mw_mapped: boolean;
    mw_mask: array[pos_t] of boolean;
    pw_valid: boolean;
    pw_page: page_t;
    pw_pos: pos_t;
    pw_slot: slot_t;
    free_valid: boolean;
    free_page: page_t;
    dir_valid: boolean;
    dir_sn: sn_t;
    dir_delivered: boolean;
    dir_skip: sn_t;
    rel_valid: boolean;
    rel_blk: blk_t;
    rel_mask: array[pos_t] of boolean;
    rel_slot: array[pos_t] of slot_t;
    rel_expect: sn_t;
    follow_valid: boolean;
    follow: op_rec;
    cmd_done: boolean;
  end;

  dir_entry: record
    valid: boolean;
    sn: sn_t;
    delivered: boolean;
    skip: sn_t;
  end;

  rel_entry: record
    valid: boolean;
    blk: blk_t;
    mask: array[pos_t] of boolean;
    slot: array[pos_t] of slot_t;
    expect: sn_t;
  end;

var
  -- RAMs
  sess: sess_rec;
  mask: array[page_t] of array[pos_t] of boolean;
  pslot: array[page_t] of array[pos_t] of slot_t;

  -- store free lists and slot contents (checker)
  page_free: array[page_t] of boolean;
  slot_free: array[slot_t] of boolean;
  content: array[slot_t] of sn_t;

  -- operation buffer: head is at the decide stage, issue is the next to read
  buf: array[buf_t] of op_rec;
  buf_count: bufn_t;
  buf_issue: bufn_t;

  -- stages
  sa: stage_rec;
  sb: stage_rec;
  sc: stage_rec;
  sd: stage_rec;
  se: stage_rec;

  -- decide stage engine
  busy: boolean;
  phase: phase_e;
  target: sn_t;
  step_blk: blk_t;
  rd_wait: 0..2;
  rd_idx: idx_t;
  rd_page: page_t;
  rd_mapped: boolean;
  rd_data: pdata_rec;
  eng_st: sess_rec;
  eng_pd: pdata_rec;
  eng_dir_done: boolean;
  eng_find: boolean;
  eng_slot: slot_t;

  -- write stage and history, youngest first
  fr: result_rec;
  h1: result_rec;
  h2: result_rec;

  -- output queues, one entry each, with their order
  dirq: dir_entry;
  relq: rel_entry;
  rel_older: boolean;

  -- checker
  expect: sn_t;
  records_left: left_t;
  cmd_busy: boolean;
  cmd_mark: boolean;
  agr_after: boolean;
  finished: boolean;

-- ----------------------------------------------------------------------------
-- Sequence helpers
-- ----------------------------------------------------------------------------

function dist(a: sn_t; b: sn_t): sn_t;
begin
  return (b + SN_SPACE - a) % SN_SPACE;
end;

function blk_of(n: sn_t): blk_t;
begin
  return n / PAGE_POS;
end;

function pos_of(n: sn_t): pos_t;
begin
  return n % PAGE_POS;
end;

function idx_of_blk(b: blk_t): idx_t;
begin
  return b % MAP_SIZE;
end;

function bdist(a: blk_t; b: blk_t): blk_t;
begin
  return (b + BLOCKS - a) % BLOCKS;
end;

function sn_at(b: blk_t; p: pos_t): sn_t;
begin
  return b * PAGE_POS + p;
end;

-- held position p of map entry i stands for the sequence number inside the window
function held_sn(st: sess_rec; i: idx_t; p: pos_t): sn_t;
var
  lo: sn_t;
  addr: sn_t;
begin
  lo := st.start % (MAP_SIZE * PAGE_POS);
  addr := i * PAGE_POS + p;
  return (st.start + (addr + MAP_SIZE * PAGE_POS - lo) % (MAP_SIZE * PAGE_POS)) % SN_SPACE;
end;

-- RAM read of one page; a page not written since it was freed reads as empty
procedure read_page(pg: page_t; var pd: pdata_rec);
begin
  for p: pos_t do
    if isundefined(mask[pg][p]) then
      pd.mask[p] := false;
    else
      pd.mask[p] := mask[pg][p];
    endif;
    if isundefined(pslot[pg][p]) then
      undefine pd.slot[p];
    else
      pd.slot[p] := pslot[pg][p];
    endif;
  endfor;
end;

-- ----------------------------------------------------------------------------
-- Forwarding
-- ----------------------------------------------------------------------------

procedure fwd_state(var st: sess_rec; r: result_rec);
begin
  if r.valid then
    st := r.st;
  endif;
end;

procedure fwd_page(var pd: pdata_rec; var hit: boolean; i: idx_t; r: result_rec);
begin
  if r.valid & r.mw_valid & r.mw_idx = i then
    hit := true;
    for p: pos_t do
      pd.mask[p] := r.mw_mask[p];
    endfor;
  endif;
  if r.valid & r.pw_valid & r.mw_valid & r.mw_idx = i & r.mw_page = r.pw_page then
    pd.slot[r.pw_pos] := r.pw_slot;
  endif;
end;

-- page data for entry i as the state st maps it, from a read of (page, mapped)
function page_now(st: sess_rec; i: idx_t; page: page_t; was_mapped: boolean; raw: pdata_rec): pdata_rec;
var
  pd: pdata_rec;
  hit: boolean;
begin
  pd := raw;
  hit := false;
  fwd_page(pd, hit, i, h2);
  fwd_page(pd, hit, i, h1);
  fwd_page(pd, hit, i, fr);
  if !st.mapped[i] then
    for p: pos_t do
      pd.mask[p] := false;
    endfor;
  else
    assert hit | (was_mapped & page = st.page[i]) "page read is stale and nothing forwards it";
  endif;
  return pd;
end;

-- ----------------------------------------------------------------------------
-- Decide stage
-- ----------------------------------------------------------------------------

procedure clear_result(var r: result_rec);
begin
  undefine r;
  r.valid := false;
  r.mw_valid := false;
  r.pw_valid := false;
  r.free_valid := false;
  r.dir_valid := false;
  r.rel_valid := false;
  r.follow_valid := false;
  r.cmd_done := false;
end;

function lowest_free_page(): page_t;
var
  pick: page_t;
begin
  pick := 0;
  for p: page_t do
    if page_free[p] & !page_free[pick] then
      pick := p;
    endif;
  endfor;
  return pick;
end;

function lowest_free_slot(): slot_t;
var
  pick: slot_t;
begin
  pick := 0;
  for s: slot_t do
    if slot_free[s] & !slot_free[pick] then
      pick := s;
    endif;
  endfor;
  return pick;
end;

function any_mapped(st: sess_rec): boolean;
begin
  return exists i: idx_t do st.mapped[i] endexists;
end;

function can_hold(st: sess_rec; n: sn_t): boolean;
begin
  return (exists s: slot_t do slot_free[s] endexists) &
         (st.mapped[idx_of_blk(blk_of(n))] | exists p: page_t do page_free[p] endexists);
end;

-- operations that read the page of their sequence number's block at C
function reads_page(k: op_e): boolean;
begin
  return k = OP_MPDU | k = OP_FIND | k = OP_TIME | k = OP_SKIP;
end;

-- room at the write stage for one direct and one release entry
function room(): boolean;
begin
  return !dirq.valid & !relq.valid & !fr.dir_valid & !fr.rel_valid;
end;

procedure direct(var r: result_rec; var st: sess_rec; n: sn_t; delivered: boolean);
begin
  r.dir_valid := true;
  r.dir_sn := n;
  r.dir_delivered := delivered;
  if delivered then
    r.dir_skip := dist(st.last_out, n);
    st.last_out := (n + 1) % SN_SPACE;
  else
    r.dir_skip := 0;
  endif;
end;

-- The first held frame found by a find on map entry i, from the positions m
-- of its page and the map. The start's entry holds the start's block from
-- the start on and the top of the window below it. A block that a search
-- found ahead of the start holds the first held frame, so its page is taken
-- whole (ahead). Otherwise the nearest mapped block other than the page read
-- is searched next. A frame on the page is pending with its slot.
procedure next_first(var st: sess_rec; i: idx_t; m: array[pos_t] of boolean; sl: array[pos_t] of slot_t; ahead: boolean);
var
  b0: blk_t;
  off: idx_t;
  same: boolean;
  found: boolean;
  c: blk_t;
begin
  b0 := blk_of(st.start);
  off := (i + MAP_SIZE - idx_of_blk(b0)) % MAP_SIZE;
  same := off = 0;
  found := false;
  for p: pos_t do
    if !found & m[p] & ((same & p >= pos_of(st.start)) | (ahead & !same)) then
      found := true;
      st.first := FIRST_PENDING;
      st.first_sn := sn_at((b0 + off) % BLOCKS, p);
      eng_slot := sl[p];
    endif;
  endfor;
  for j: 0..MAP_SIZE - 1 do
    c := (b0 + j) % BLOCKS;
    if !found & st.mapped[idx_of_blk(c)] & !(same & idx_of_blk(c) = i) then
      found := true;
      st.first := FIRST_SEARCH;
      st.first_sn := sn_at(c, 0);
    endif;
  endfor;
  for p: pos_t do
    if !found & same & m[p] & p < pos_of(st.start) then
      found := true;
      st.first := FIRST_PENDING;
      st.first_sn := sn_at((b0 + MAP_SIZE) % BLOCKS, p);
      eng_slot := sl[p];
    endif;
  endfor;
  if !found then
    assert !any_mapped(st) "no first held frame with a page mapped";
    st.first := FIRST_NONE;
    undefine st.first_sn;
  endif;
end;

-- a search found ahead of the start by a find, which names the block of the
-- first held frame
function found_ahead(st: sess_rec): boolean;
begin
  return st.first = FIRST_SEARCH & pos_of(st.first_sn) = 0
         & bdist(blk_of(st.start), blk_of(st.first_sn)) != 0
         & bdist(blk_of(st.start), blk_of(st.first_sn)) < MAP_SIZE;
end;

-- One step on block b toward target t: the held positions before t, then the
-- run from t when t lies in this block. at_end tells that the run filled the
-- block.
procedure step(var r: result_rec; var st: sess_rec; var find: boolean; var at_end: boolean; b: blk_t; t: sn_t; pd: pdata_rec; keep: boolean);
var
  i: idx_t;
  first_pos: posn_t;
  run_end: posn_t;
  released: boolean;
  last: sn_t;
  before_t: boolean;
  m: array[pos_t] of boolean;
begin
  i := idx_of_blk(b);
  for p: pos_t do
    m[p] := st.mapped[i] & pd.mask[p];
  endfor;
  first_pos := 0;
  if blk_of(st.start) = b then
    first_pos := pos_of(st.start);
  endif;
  before_t := bdist(blk_of(st.start), b) < bdist(blk_of(st.start), blk_of(t));
  released := false;
  run_end := PAGE_POS;
  r.rel_blk := b;
  for p: pos_t do
    r.rel_mask[p] := m[p] & p >= first_pos & (before_t | p < pos_of(t));
  endfor;
  if !before_t then
    for p: pos_t do
      if p >= pos_of(t) & !m[p] & run_end = PAGE_POS then
        run_end := p;
      endif;
    endfor;
    for p: pos_t do
      if p >= pos_of(t) & p < run_end then
        r.rel_mask[p] := true;
      endif;
    endfor;
  endif;
  for p: pos_t do
    if r.rel_mask[p] then
      assert m[p] "release of a position not held";
      assert held_sn(st, i, p) = sn_at(b, p) "released position is not of this block";
      released := true;
      last := sn_at(b, p);
      m[p] := false;
      r.rel_slot[p] := pd.slot[p];
    else
      undefine r.rel_slot[p];
    endif;
  endfor;

  -- window start
  if before_t | run_end = PAGE_POS then
    st.start := sn_at((b + 1) % BLOCKS, 0);
  else
    st.start := sn_at(b, run_end);
  endif;

  if released then
    r.rel_valid := true;
    r.rel_expect := st.last_out;
    st.last_out := (last + 1) % SN_SPACE;

    -- page write, and free when empty
    r.mw_valid := true;
    r.mw_idx := i;
    r.mw_page := st.page[i];
    for p: pos_t do
      r.mw_mask[p] := m[p];
    endfor;
    if forall p: pos_t do !m[p] endforall then
      if !keep then
        r.free_valid := true;
        r.free_page := st.page[i];
        r.mw_mapped := false;
        st.mapped[i] := false;
        undefine st.page[i];
      else
        r.mw_mapped := true;
      endif;
    else
      r.mw_mapped := true;
    endif;
    st.front[i] := r.mw_mapped & r.mw_mask[0];
    -- the find that follows looks for the next first held frame from this
    -- block; a page emptied and kept for a hold counts as unmapped here
    find := true;
    if forall j: idx_t do !st.mapped[j] | (j = i & forall p: pos_t do !m[p] endforall) endforall then
      st.first := FIRST_NONE;
      undefine st.first_sn;
    else
      st.first := FIRST_SEARCH;
      st.first_sn := sn_at(b, 1);
    endif;
  else
    undefine r.rel_blk;
    undefine r.rel_mask;
    undefine r.rel_slot;
  endif;
  at_end := !before_t & run_end = PAGE_POS;
end;

-- next mapped block after b, no later than block limit
procedure next_block(st: sess_rec; b: blk_t; limit: blk_t; var found: boolean; var next: blk_t);
begin
  found := false;
  next := b;
  for j: 1..MAP_SIZE do
    if !found & st.mapped[idx_of_blk((b + j) % BLOCKS)] & j <= bdist(b, limit) then
      found := true;
      next := (b + j) % BLOCKS;
    endif;
  endfor;
end;

-- hold n on its page: slot, page when unmapped, and the first held frame
procedure hold(var r: result_rec; var st: sess_rec; n: sn_t; pd: pdata_rec; st0: sess_rec; released: boolean);
var
  i: idx_t;
  pg: page_t;
  s: slot_t;
begin
  i := idx_of_blk(blk_of(n));
  s := lowest_free_slot();
  assert slot_free[s] "slot taken when none is offered";
  slot_free[s] := false;
  content[s] := n;
  r.mw_valid := true;
  r.mw_idx := i;
  r.mw_mapped := true;
  if st.mapped[i] then
    pg := st.page[i];
    for p: pos_t do
      r.mw_mask[p] := pd.mask[p];
    endfor;
  else
    pg := lowest_free_page();
    assert page_free[pg] "page taken when none is offered";
    page_free[pg] := false;
    st.mapped[i] := true;
    st.page[i] := pg;
    for p: pos_t do
      r.mw_mask[p] := false;
    endfor;
  endif;
  assert !r.mw_mask[pos_of(n)] "hold on a held position";
  r.mw_mask[pos_of(n)] := true;
  st.front[i] := r.mw_mask[0];
  r.mw_page := pg;
  r.pw_valid := true;
  r.pw_page := pg;
  r.pw_pos := pos_of(n);
  r.pw_slot := s;
  -- before the first held frame as read (st0), or before the block that a
  -- search found ahead of the start; any other search is left to its find,
  -- which sees the hold
  if st.first = FIRST_NONE then
    st.first := FIRST_KNOWN;
    st.first_sn := n;
  elsif !released & (st0.first != FIRST_SEARCH | found_ahead(st0)) then
    if dist(st0.start, n) < dist(st0.start, st0.first_sn) then
      st.first := FIRST_KNOWN;
      st.first_sn := n;
    endif;
  endif;
end;

-- engine read of the page of block b, used two cycles later
procedure engine_read(st: sess_rec; b: blk_t);
var
  i: idx_t;
begin
  i := idx_of_blk(b);
  step_blk := b;
  rd_wait := 2;
  rd_idx := i;
  rd_mapped := st.mapped[i];
  if st.mapped[i] then
    rd_page := st.page[i];
    read_page(rd_page, rd_data);
  else
    undefine rd_page;
    undefine rd_data;
  endif;
end;

-- end of the moves of an operation: the moved frame, or done
procedure moves_done(var r: result_rec; var st: sess_rec; op: op_rec; var done: boolean);
begin
  if op.kind = OP_MPDU & !eng_dir_done then
    phase := PH_FINAL;
    engine_read(st, blk_of(op.sn));
  else
    done := true;
  endif;
end;

-- move toward target t from the current start
procedure start_move(var r: result_rec; var st: sess_rec; op: op_rec; t: sn_t; var done: boolean);
var
  found: boolean;
  b: blk_t;
begin
  target := t;
  phase := PH_MOVE;
  if st.mapped[idx_of_blk(blk_of(st.start))] then
    engine_read(st, blk_of(st.start));
  else
    next_block(st, blk_of(st.start), blk_of(t), found, b);
    if found then
      engine_read(st, b);
    else
      st.start := t;
      moves_done(r, st, op, done);
    endif;
  endif;
end;

-- end of an operation: follow-up search, delete and command done
procedure finish(var r: result_rec; var st: sess_rec; op: op_rec; find: boolean);
begin
  if find & !r.follow_valid & st.first = FIRST_PENDING then
    r.follow_valid := true;
    r.follow.kind := OP_TIME;
    r.follow.sn := st.first_sn;
    r.follow.slot := eng_slot;
  elsif find & !r.follow_valid & st.first = FIRST_SEARCH then
    r.follow_valid := true;
    r.follow.kind := OP_FIND;
    r.follow.sn := st.first_sn;
    undefine r.follow.slot;
  endif;
  if op.kind = OP_DEL then
    assert !any_mapped(st) "delete leaves pages mapped";
    st.agr := false;
    st.first := FIRST_NONE;
    undefine st.first_sn;
    r.cmd_done := true;
  endif;
  if op.kind = OP_ADD then
    r.cmd_done := true;
  endif;
end;

-- first cycle of an operation at the decide stage
procedure decide(var r: result_rec; var st: sess_rec; pd: pdata_rec; op: op_rec; overdue: boolean; var find: boolean; var done: boolean; var wait: boolean);
var
  d: sn_t;
  b: blk_t;
  at_end: boolean;
  mt: sn_t;
  b0: blk_t;
  span: blk_t;
  own_i: idx_t;
  own: blk_t;
  own_step: boolean;
  alone: boolean;
  st0: sess_rec;
  pd2: pdata_rec;
  rel: boolean;
  run_full: boolean;
  ahead: boolean;
begin
  wait := false;
  if !room() then
    wait := true;
    return;
  endif;
  switch op.kind
  case OP_MPDU:
    d := dist(st.start, op.sn);
    if !st.agr | d >= HALF then
      direct(r, st, op.sn, false);
      done := true;
    elsif d = 0 then
      direct(r, st, op.sn, true);
      st.start := (op.sn + 1) % SN_SPACE;
      eng_dir_done := true;
      b := blk_of(st.start);
      phase := PH_RUN;
      if b = blk_of(op.sn) then
        step(r, st, find, at_end, b, st.start, pd, false);
        if at_end & st.front[idx_of_blk((b + 1) % BLOCKS)] then
          engine_read(st, (b + 1) % BLOCKS);
        else
          done := true;
        endif;
      elsif st.front[idx_of_blk(b)] then
        engine_read(st, b);
      else
        done := true;
      endif;
    elsif d < WINDOW then
      if st.mapped[idx_of_blk(blk_of(op.sn))] & pd.mask[pos_of(op.sn)] then
        direct(r, st, op.sn, false);
        done := true;
      elsif can_hold(st, op.sn) then
        hold(r, st, op.sn, pd, st, false);
        done := true;
      else
        wait := true;
      endif;
    else
      -- A move that crosses no mapped page but the frame's own is decided in
      -- this cycle, with the hold on that page, which stays mapped
      mt := (op.sn + SN_SPACE - WINDOW + 1) % SN_SPACE;
      b0 := blk_of(st.start);
      span := bdist(b0, blk_of(mt));
      own_i := idx_of_blk(blk_of(op.sn));
      own := (b0 + (own_i + MAP_SIZE - idx_of_blk(b0)) % MAP_SIZE) % BLOCKS;
      own_step := st.mapped[own_i] & bdist(b0, own) <= span;
      alone := span < MAP_SIZE;
      for j: 0..MAP_SIZE - 1 do
        if j <= span & idx_of_blk((b0 + j) % BLOCKS) != own_i
           & st.mapped[idx_of_blk((b0 + j) % BLOCKS)] then
          alone := false;
        endif;
      endfor;
      if alone & can_hold(st, op.sn) & !pd.mask[pos_of(op.sn)]
         & !(own_step & own = blk_of(mt) & pd.mask[pos_of(mt)]) then
        st0 := st;
        pd2 := pd;
        rel := false;
        if own_step then
          step(r, st, find, at_end, own, mt, pd, true);
          rel := r.rel_valid;
          if rel then
            for p: pos_t do
              pd2.mask[p] := pd.mask[p] & !r.rel_mask[p];
            endfor;
          endif;
        endif;
        st.start := mt;
        hold(r, st, op.sn, pd2, st0, rel);
        done := true;
      else
        start_move(r, st, op, mt, done);
      endif;
    endif;
  case OP_BAR:
    d := dist(st.start, op.sn);
    if st.agr & d > 0 & d < HALF then
      start_move(r, st, op, op.sn, done);
    else
      done := true;
    endif;
  case OP_CHECK:
    -- an overdue first held frame: the skip decides on the state it reads
    if st.agr & st.first = FIRST_KNOWN then
      r.follow_valid := true;
      r.follow.kind := OP_SKIP;
      r.follow.sn := st.first_sn;
      undefine r.follow.slot;
    endif;
    done := true;
  case OP_SKIP:
    if st.agr & st.first = FIRST_KNOWN & st.first_sn = op.sn then
      b := blk_of(op.sn);
      phase := PH_RUN;
      run_full := forall p: pos_t do p < pos_of(op.sn) | pd.mask[p] endforall
                  & st.front[idx_of_blk((b + 1) % BLOCKS)];
      step(r, st, find, at_end, b, op.sn, pd, false);
      if run_full then
        engine_read(st, (b + 1) % BLOCKS);
      else
        done := true;
      endif;
    else
      done := true;
    endif;
  case OP_DEL:
    if st.agr then
      start_move(r, st, op, (st.start + WINDOW) % SN_SPACE, done);
    else
      done := true;
    endif;
  case OP_ADD:
    st.agr := true;
    st.start := op.sn;
    st.last_out := op.sn;
    for j: idx_t do
      st.mapped[j] := false;
      st.front[j] := false;
    endfor;
    undefine st.page;
    st.first := FIRST_NONE;
    undefine st.first_sn;
    expect := op.sn;
    done := true;
  case OP_FIND:
    -- the map entry of the block a search names
    if st.first = FIRST_SEARCH & st.first_sn = op.sn then
      find := true;
      ahead := found_ahead(st);
      next_first(st, idx_of_blk(blk_of(op.sn)), pd.mask, pd.slot, ahead);
      assert !ahead | st.first = FIRST_PENDING "find ahead found nothing";
    endif;
    done := true;
  case OP_TIME:
    -- a frame overdue already is skipped to at once when its run stays in
    -- its block, and otherwise by a skip
    if st.first = FIRST_PENDING & st.first_sn = op.sn then
      st.first := FIRST_KNOWN;
      if st.agr & overdue then
        b := blk_of(op.sn);
        run_full := forall p: pos_t do p < pos_of(op.sn) | pd.mask[p] endforall
                    & st.front[idx_of_blk((b + 1) % BLOCKS)];
        if !run_full then
          step(r, st, find, at_end, b, op.sn, pd, false);
        else
          r.follow_valid := true;
          r.follow.kind := OP_SKIP;
          r.follow.sn := op.sn;
          undefine r.follow.slot;
        endif;
      endif;
    endif;
    done := true;
  endswitch;
end;

-- engine step on the page read two cycles ago
procedure engine_step(var r: result_rec; var st: sess_rec; pd: pdata_rec; op: op_rec; var find: boolean; var done: boolean);
var
  at_end: boolean;
  found: boolean;
  b: blk_t;
  k: blk_t;
begin
  k := step_blk;
  switch phase
  case PH_MOVE, PH_RUN:
    if phase = PH_RUN then
      step(r, st, find, at_end, k, st.start, pd, false);
    else
      step(r, st, find, at_end, k, target, pd, false);
    endif;
    if at_end then
      if st.front[idx_of_blk((k + 1) % BLOCKS)] then
        phase := PH_RUN;
        engine_read(st, (k + 1) % BLOCKS);
      else
        moves_done(r, st, op, done);
      endif;
    elsif phase = PH_MOVE & blk_of(target) != k then
      next_block(st, k, blk_of(target), found, b);
      if found then
        engine_read(st, b);
      else
        st.start := target;
        moves_done(r, st, op, done);
      endif;
    else
      moves_done(r, st, op, done);
    endif;
  case PH_FINAL:
    if st.start = op.sn then
      direct(r, st, op.sn, true);
      st.start := (op.sn + 1) % SN_SPACE;
      done := true;
    elsif can_hold(st, op.sn) then
      assert dist(st.start, op.sn) < WINDOW "moved frame outside the window";
      hold(r, st, op.sn, pd, st, false);
      done := true;
    else
      engine_read(st, blk_of(op.sn));
    endif;
  endswitch;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

procedure clear_stage(var s: stage_rec);
begin
  undefine s;
  s.valid := false;
end;

procedure clear_engine();
begin
  busy := false;
  undefine phase;
  undefine target;
  undefine step_blk;
  rd_wait := 0;
  undefine rd_idx;
  undefine rd_page;
  undefine rd_mapped;
  undefine rd_data;
  undefine eng_st;
  undefine eng_pd;
  undefine eng_dir_done;
  undefine eng_find;
  undefine eng_slot;
end;

-- agreements starting unaligned, and aligned one block before the wrap
ruleset choice: 0..1 do
startstate "reset"
var
  start: sn_t;
begin
  start := (choice = 1) ? SN_SPACE - PAGE_POS : 1;
  undefine sess;
  sess.agr := true;
  sess.start := start;
  sess.last_out := start;
  sess.first := FIRST_NONE;
  for i: idx_t do
    sess.mapped[i] := false;
    sess.front[i] := false;
  endfor;
  undefine mask;
  undefine pslot;
  for p: page_t do
    page_free[p] := true;
  endfor;
  for s: slot_t do
    slot_free[s] := true;
  endfor;
  undefine content;
  undefine buf;
  buf_count := 0;
  buf_issue := 0;
  clear_stage(sa);
  clear_stage(sb);
  clear_stage(sc);
  clear_stage(sd);
  clear_stage(se);
  clear_engine();
  clear_result(fr);
  clear_result(h1);
  clear_result(h2);
  undefine dirq;
  dirq.valid := false;
  undefine relq;
  relq.valid := false;
  rel_older := false;
  expect := start;
  records_left := RECORD_LIMIT;
  cmd_busy := false;
  cmd_mark := false;
  agr_after := true;
  finished := false;
end;
end;

-- ----------------------------------------------------------------------------
-- Clock
-- ----------------------------------------------------------------------------

-- The environment picks a record kind (0 none, 1 MPDU, 2 BlockAckReq, 3
-- timeout expiry, 4 delete, 5 add) and its sequence number as an offset from
-- the start in the state RAM, and the output unit may stall.
ruleset kind: 0..5; offset: sn_t; stall: boolean; overdue: boolean do
  rule "cycle"
    (kind = 0 | kind = 3 | kind = 4 | kind = 5 -> offset = 0) &
    (kind = 1 -> offset = SN_SPACE - 1 | offset <= WINDOW + 1) &
    (kind = 2 -> offset = 2 | offset = WINDOW + 1) &
    -- order is checked by the half-space rule, so a skip starts only when the
    -- deliveries have nearly caught up with the window start
    ((kind = 2 | (kind = 1 & offset >= WINDOW & offset < HALF)) -> dist(expect, sess.start) <= 1) &
    (kind != 0 -> records_left > 0 & buf_count < BUFFER - 1) &
    (kind >= 4 -> !cmd_busy) &
    (kind = 4 -> agr_after) &
    (kind = 5 -> !agr_after) &
    (stall -> dirq.valid | relq.valid) &
    -- whether the frame of a time operation at the decide stage has waited
    -- its timeout already
    (overdue -> se.valid & !busy & se.op.kind = OP_TIME)
  ==>
  var
    r: result_rec;
    st: sess_rec;
    pd: pdata_rec;
    op: op_rec;
    find: boolean;
    done: boolean;
    wait: boolean;
    acted: boolean;
    flush: boolean;
    read_now: boolean;
    pop_dir: boolean;
    pop_rel: boolean;
    n: sn_t;
  begin
    n := (sess.start + offset) % SN_SPACE;
    if kind = 5 then
      n := SN_SPACE - 2;
    endif;

    -- the output unit takes the older entry unless the host stalls
    pop_dir := !stall & dirq.valid & !(relq.valid & rel_older);
    pop_rel := !stall & relq.valid & !(dirq.valid & !rel_older);

    -- ------------------------------------------------------------------------
    -- output unit
    -- ------------------------------------------------------------------------
    if pop_dir then
      if dirq.delivered then
        assert dirq.skip = dist(expect, dirq.sn) "direct entry skip count wrong";
        assert dist(expect, dirq.sn) < ORDER_SPAN "delivery out of sequence order";
        expect := (dirq.sn + 1) % SN_SPACE;
      endif;
      undefine dirq;
      dirq.valid := false;
    endif;
    if pop_rel then
      assert relq.expect = expect "release entry expect wrong";
      for p: pos_t do
        if relq.mask[p] then
          assert !slot_free[relq.slot[p]] "release names a free slot";
          assert content[relq.slot[p]] = sn_at(relq.blk, p) "release slot holds another frame";
          assert dist(expect, content[relq.slot[p]]) < ORDER_SPAN "release out of sequence order";
          expect := (content[relq.slot[p]] + 1) % SN_SPACE;
          slot_free[relq.slot[p]] := true;
          undefine content[relq.slot[p]];
        endif;
      endfor;
      undefine relq;
      relq.valid := false;
      if cmd_mark then
        cmd_mark := false;
        cmd_busy := false;
      endif;
    endif;

    -- ------------------------------------------------------------------------
    -- reads see the RAMs before this cycle's writes
    -- ------------------------------------------------------------------------
    if sa.valid then
      sa.st := sess;
    endif;
    if sc.valid then
      fwd_state(sc.st, h2);
      fwd_state(sc.st, h1);
      fwd_state(sc.st, fr);
      if reads_page(sc.op.kind) then
        sc.rd_idx := idx_of_blk(blk_of(sc.op.sn));
        sc.rd_mapped := sc.st.mapped[sc.rd_idx];
        if sc.rd_mapped then
          sc.rd_page := sc.st.page[sc.rd_idx];
          read_page(sc.rd_page, sc.pd);
        endif;
      endif;
    endif;
    if sd.valid then
      fwd_state(sd.st, fr);
    endif;
    read_now := rd_wait = 1;
    if rd_wait > 0 then
      rd_wait := rd_wait - 1;
    endif;

    -- ------------------------------------------------------------------------
    -- decide stage
    -- ------------------------------------------------------------------------
    clear_result(r);
    undefine st;
    undefine pd;
    flush := false;
    find := false;
    done := false;
    wait := false;
    acted := false;
    op := se.op;
    if busy then
      st := eng_st;
      find := eng_find;
      pd := eng_pd;
    endif;
    if se.valid & !busy then
      st := se.st;
      fwd_state(st, fr);
      if reads_page(op.kind) then
        pd := page_now(st, se.rd_idx, se.rd_page, se.rd_mapped, se.pd);
      endif;
      eng_dir_done := false;
      decide(r, st, pd, op, overdue, find, done, wait);
      acted := !wait;
      if !done then
        busy := true;
        flush := true;
        if wait then
          phase := PH_WAIT;
          eng_pd := pd;
        endif;
      endif;
    elsif busy & phase = PH_WAIT then
      decide(r, st, pd, op, overdue, find, done, wait);
      acted := !wait;
    elsif busy & read_now then
      pd := page_now(st, rd_idx, rd_page, rd_mapped, rd_data);
      if room() then
        engine_step(r, st, pd, op, find, done);
        acted := true;
      else
        engine_read(st, step_blk);
      endif;
    endif;

    if acted then
      if done then
        finish(r, st, op, find);
      endif;
      r.valid := true;
      r.st := st;
    endif;
    if busy & !done then
      eng_st := st;
      eng_find := find;
      if !wait then
        undefine eng_pd;
      endif;
    endif;

    -- ------------------------------------------------------------------------
    -- write stage
    -- ------------------------------------------------------------------------
    if fr.valid then
      sess := fr.st;
      if fr.mw_valid & fr.mw_mapped then
        for p: pos_t do
          mask[fr.mw_page][p] := fr.mw_mask[p];
        endfor;
      endif;
      if fr.pw_valid then
        pslot[fr.pw_page][fr.pw_pos] := fr.pw_slot;
      endif;
      if fr.free_valid then
        assert !page_free[fr.free_page] "page freed twice";
        page_free[fr.free_page] := true;
        undefine mask[fr.free_page];
        undefine pslot[fr.free_page];
      endif;
      if fr.dir_valid then
        assert !dirq.valid "direct queue overflow";
        dirq.valid := true;
        dirq.sn := fr.dir_sn;
        dirq.delivered := fr.dir_delivered;
        dirq.skip := fr.dir_skip;
        rel_older := relq.valid;
      endif;
      if fr.rel_valid then
        assert !relq.valid "release queue overflow";
        relq.valid := true;
        relq.blk := fr.rel_blk;
        relq.mask := fr.rel_mask;
        relq.slot := fr.rel_slot;
        relq.expect := fr.rel_expect;
        rel_older := !dirq.valid;
      endif;
      if fr.follow_valid then
        assert buf_count < BUFFER "operation buffer overflow";
        buf[buf_count] := fr.follow;
        buf_count := buf_count + 1;
      endif;
      if fr.cmd_done then
        if relq.valid then
          cmd_mark := true;
        else
          cmd_busy := false;
        endif;
      endif;
    endif;

    h2 := h1;
    h1 := fr;
    fr := r;

    -- ------------------------------------------------------------------------
    -- retire, flush and advance
    -- ------------------------------------------------------------------------
    if se.valid & done then
      for j: buf_t do
        if j + 1 < BUFFER then
          buf[j] := buf[j + 1];
        endif;
      endfor;
      undefine buf[BUFFER - 1];
      buf_count := buf_count - 1;
      buf_issue := buf_issue - 1;
      clear_engine();
      clear_stage(se);
    endif;
    if flush then
      -- the operations behind are read again once the engine is done
      buf_issue := 1;
      clear_stage(sa);
      clear_stage(sb);
      clear_stage(sc);
      clear_stage(sd);
    endif;
    if !busy then
      if !se.valid then
        se := sd;
      endif;
      sd := sc;
      sc := sb;
      sb := sa;
      clear_stage(sa);
      if buf_issue < buf_count then
        sa.valid := true;
        sa.op := buf[buf_issue];
        buf_issue := buf_issue + 1;
      endif;
    endif;

    -- environment
    if kind != 0 then
      records_left := records_left - 1;
      switch kind
      case 1:
        buf[buf_count].kind := OP_MPDU;
        buf[buf_count].sn := n;
      case 2:
        buf[buf_count].kind := OP_BAR;
        buf[buf_count].sn := n;
      case 3:
        buf[buf_count].kind := OP_CHECK;
      case 4:
        buf[buf_count].kind := OP_DEL;
        cmd_busy := true;
        agr_after := false;
      case 5:
        buf[buf_count].kind := OP_ADD;
        buf[buf_count].sn := n;
        cmd_busy := true;
        agr_after := true;
      endswitch;
      buf_count := buf_count + 1;
    endif;
  end;
end;

-- The environment has sent its last record and everything has drained. This
-- rule keeps that end from reading as a deadlock, which is then reported only
-- for a pipeline that stops with work left.
rule "traffic over"
  records_left = 0 & buf_count = 0 & !busy & !se.valid & !sa.valid & !sb.valid & !sc.valid & !sd.valid &
  !dirq.valid & !relq.valid & !fr.valid
==>
begin
  finished := !finished;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

-- state as the write stage will leave it
function arch(): sess_rec;
begin
  if fr.valid then
    return fr.st;
  endif;
  return sess;
end;

function arch_mask(pg: page_t; p: pos_t): boolean;
begin
  if fr.valid & fr.mw_valid & fr.mw_mapped & fr.mw_page = pg then
    return fr.mw_mask[p];
  endif;
  return mask[pg][p];
end;

function arch_slot(pg: page_t; p: pos_t): slot_t;
begin
  if fr.valid & fr.pw_valid & fr.pw_page = pg & fr.pw_pos = p then
    return fr.pw_slot;
  endif;
  return pslot[pg][p];
end;

function held_at(i: idx_t; p: pos_t): boolean;
var
  st: sess_rec;
begin
  st := arch();
  if !st.mapped[i] then
    return false;
  endif;
  return arch_mask(st.page[i], p);
end;

-- a slot is free, held in a page, or named by a queued release
function slot_places(s: slot_t): 0..8;
var
  c: 0..8;
  st: sess_rec;
begin
  c := 0;
  st := arch();
  if slot_free[s] then
    c := c + 1;
  endif;
  for i: idx_t do
    for p: pos_t do
      if held_at(i, p) then
        if arch_slot(st.page[i], p) = s then
          c := c + 1;
        endif;
      endif;
    endfor;
  endfor;
  for p: pos_t do
    if relq.valid then
      if relq.mask[p] & relq.slot[p] = s then
        c := c + 1;
      endif;
    endif;
    if fr.valid & fr.rel_valid then
      if fr.rel_mask[p] & fr.rel_slot[p] = s then
        c := c + 1;
      endif;
    endif;
  endfor;
  return c;
end;

function page_places(pg: page_t): 0..4;
var
  c: 0..4;
  st: sess_rec;
begin
  c := 0;
  st := arch();
  if page_free[pg] then
    c := c + 1;
  endif;
  if fr.valid & fr.free_valid then
    if fr.free_page = pg then
      c := c + 1;
    endif;
  endif;
  for i: idx_t do
    if st.mapped[i] then
      if st.page[i] = pg then
        c := c + 1;
      endif;
    endif;
  endfor;
  return c;
end;

function lowest_held(sn: sn_t): boolean;
var
  st: sess_rec;
begin
  st := arch();
  if !held_at(idx_of_blk(blk_of(sn)), pos_of(sn)) then
    return false;
  endif;
  for i: idx_t do
    for p: pos_t do
      if held_at(i, p) then
        if dist(st.start, held_sn(st, i, p)) < dist(st.start, sn) then
          return false;
        endif;
      endif;
    endfor;
  endfor;
  return true;
end;

function held_ok(i: idx_t; p: pos_t): boolean;
var
  st: sess_rec;
begin
  st := arch();
  if !held_at(i, p) then
    return true;
  endif;
  return dist(st.start, held_sn(st, i, p)) < WINDOW & content[arch_slot(st.page[i], p)] = held_sn(st, i, p);
end;

function arch_mapped(i: idx_t): boolean;
var
  st: sess_rec;
begin
  st := arch();
  return st.mapped[i];
end;

function arch_first(): first_e;
var
  st: sess_rec;
begin
  st := arch();
  return st.first;
end;

function arch_first_sn(): sn_t;
var
  st: sess_rec;
begin
  st := arch();
  return st.first_sn;
end;

-- a search has a held frame to find, in the block it names when a find left
-- it ahead of the start
function search_ok(): boolean;
var
  st: sess_rec;
  best: sn_t;
  found: boolean;
begin
  st := arch();
  found := false;
  best := st.start;
  for i: idx_t do
    for p: pos_t do
      if held_at(i, p) then
        if !found | dist(st.start, held_sn(st, i, p)) < dist(st.start, best) then
          found := true;
          best := held_sn(st, i, p);
        endif;
      endif;
    endfor;
  endfor;
  if found_ahead(st) then
    return found & blk_of(best) = blk_of(st.first_sn);
  endif;
  return found;
end;

function arch_front(i: idx_t): boolean;
var
  st: sess_rec;
begin
  st := arch();
  return st.front[i];
end;

function arch_any_mapped(): boolean;
begin
  return exists i: idx_t do arch_mapped(i) endexists;
end;

invariant "each slot in exactly one place"
  forall s: slot_t do slot_places(s) = 1 endforall;

invariant "each page in exactly one place"
  forall pg: page_t do page_places(pg) = 1 endforall;

invariant "a mapped page holds a frame"
  forall i: idx_t do
    arch_mapped(i) -> exists p: pos_t do held_at(i, p) endexists
  endforall;

invariant "held frames inside the window, each in its own slot"
  forall i: idx_t do forall p: pos_t do held_ok(i, p) endforall endforall;

invariant "first held frame is the lowest held"
  (arch_first() = FIRST_KNOWN | arch_first() = FIRST_PENDING) -> lowest_held(arch_first_sn());

invariant "nothing held without a first frame"
  arch_first() = FIRST_NONE -> !arch_any_mapped();

invariant "a search has a held frame to find, in the block it names when ahead"
  arch_first() = FIRST_SEARCH -> search_ok();

invariant "a front bit tells that its page holds position 0"
  forall i: idx_t do arch_front(i) = held_at(i, 0) endforall;
