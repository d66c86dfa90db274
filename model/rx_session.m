-- ============================================================================
-- rx_session.m    Receive reorder session protocol, message model
-- ============================================================================

const
  SESSION_COUNT: 1;
  SN_SPACE: 16;
  HALF: SN_SPACE / 2;
  WINDOW: 4;
  PAGE_POS: 2;
  MAP_SIZE: WINDOW / PAGE_POS;
  PAGE_COUNT: 3;
  SLOT_COUNT: 4;
  DIRECT_DEPTH: 1;
  QUEUE_SIZE: SLOT_COUNT + DIRECT_DEPTH;

  -- other sessions take slots, pages and queue places
  OTHERS: true;

  -- drain to idle as a liveness property, which doubles the run time
  DRAIN_CHECK: false;

  -- variants, all true in make model
  RELEASE_BEFORE_HOLD: true;
  ORDER_BOTH_QUEUES: true;
  FIND_ACROSS_PAGES: true;
  ENTRY_SLOTS: true;
  ADD_NEEDS_DELETE: true;

type
  session_t: scalarset(SESSION_COUNT);
  slot_t: scalarset(SLOT_COUNT);
  page_t: scalarset(PAGE_COUNT);
  sn_t: 0..SN_SPACE - 1;
  pos_t: 0..PAGE_POS - 1;
  fill_t: 0..PAGE_POS;
  index_t: 0..MAP_SIZE - 1;
  held_t: 0..WINDOW - 1;
  queue_t: 0..QUEUE_SIZE - 1;
  length_t: 0..QUEUE_SIZE;

  -- descriptor store. A slot of the other sessions is parked while they
  -- hold it and queued once they release it.
  slot_rec: record
    free: boolean;
    other: boolean;
    parked: boolean;
    session: session_t;
    sn: sn_t;
  end;

  page_rec: record
    free: boolean;
    other: boolean;
    mask: array[pos_t] of boolean;
    slot: array[pos_t] of slot_t;
  end;

  map_rec: record
    valid: boolean;
    page: page_t;
  end;

  -- first_time stands for the arrival time, read from that slot
  session_rec: record
    agreement: boolean;
    start: sn_t;
    held: held_t;
    first: sn_t;
    first_time: slot_t;
    map: array[index_t] of map_rec;
  end;

  kind_t: enum { DIRECT, RELEASE };

  -- a release entry names slots, or with ENTRY_SLOTS false page positions
  entry_rec: record
    kind: kind_t;
    other: boolean;
    session: session_t;
    count: fill_t;
    slot: array[pos_t] of slot_t;
    page: page_t;
    pos: array[pos_t] of pos_t;
  end;

  out_rec: record
    valid: boolean;
    other: boolean;
    session: session_t;
    direct: boolean;
    slot: slot_t;
  end;

  -- session start when the operation began, and the offset after the
  -- last frame it released
  order_rec: record
    start: sn_t;
    mark: 0..HALF;
  end;

  step_rec: record
    valid: boolean;
    index: index_t;
    count: fill_t;
    slot: array[pos_t] of slot_t;
    pos: array[pos_t] of pos_t;
  end;

var
  slots: array[slot_t] of slot_rec;
  pages: array[page_t] of page_rec;
  sessions: array[session_t] of session_rec;
  queue: array[queue_t] of entry_rec;
  queue_length: length_t;
  out: out_rec;
  order: order_rec;

-- ----------------------------------------------------------------------------
-- Sequence numbers and positions
-- ----------------------------------------------------------------------------

function dist(base: sn_t; sn: sn_t): sn_t;
begin
  return (sn + SN_SPACE - base) % SN_SPACE;
end;

function map_index(sn: sn_t): index_t;
begin
  return (sn % WINDOW) / PAGE_POS;
end;

function page_pos(sn: sn_t): pos_t;
begin
  return sn % PAGE_POS;
end;

function held_at(ss: session_t; sn: sn_t): boolean;
begin
  alias m: sessions[ss].map[map_index(sn)] do
    return m.valid & pages[m.page].mask[page_pos(sn)];
  endalias;
end;

function slot_at(ss: session_t; sn: sn_t): slot_t;
begin
  return pages[sessions[ss].map[map_index(sn)].page].slot[page_pos(sn)];
end;

function direct_count(): length_t;
var
  n: length_t;
begin
  n := 0;
  for i: queue_t do
    if i < queue_length & queue[i].kind = DIRECT then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function same_session(i: queue_t; j: queue_t): boolean;
begin
  return queue[i].other = queue[j].other & (queue[i].other | queue[i].session = queue[j].session);
end;

-- ----------------------------------------------------------------------------
-- Release queue and direct FIFO
-- ----------------------------------------------------------------------------

-- every frame an operation releases lies after the one before it and
-- before the new start, so deliveries keep sequence order in the queues
procedure order_begin(ss: session_t);
begin
  order.start := sessions[ss].start;
  order.mark := 0;
end;

procedure order_check(sn: sn_t);
begin
  assert dist(order.start, sn) >= order.mark & dist(order.start, sn) < HALF "release out of sequence order";
  order.mark := dist(order.start, sn) + 1;
end;

procedure order_end(ss: session_t);
begin
  if sessions[ss].agreement then
    assert dist(order.start, sessions[ss].start) >= order.mark "frame released at or after the new start";
  endif;
  undefine order;
end;

procedure push(e: entry_rec);
begin
  assert queue_length < QUEUE_SIZE "delivery queues overflow";
  queue[queue_length] := e;
  queue_length := queue_length + 1;
end;

procedure remove(i: queue_t);
begin
  for j: queue_t do
    if j >= i & j + 1 < queue_length then
      queue[j] := queue[j + 1];
    endif;
  endfor;
  queue_length := queue_length - 1;
  undefine queue[queue_length];
end;

procedure deliver(ss: session_t; sn: sn_t);
var
  e: entry_rec;
begin
  undefine e;
  e.kind := DIRECT;
  e.other := false;
  e.session := ss;
  order_check(sn);
  push(e);
  sessions[ss].start := (sn + 1) % SN_SPACE;
end;

-- ----------------------------------------------------------------------------
-- Release steps
-- ----------------------------------------------------------------------------

-- one step per page and kind, and the step that empties a page frees it
procedure step_close(ss: session_t; var st: step_rec);
var
  e: entry_rec;
var
  p: page_t;
begin
  if st.valid then
    p := sessions[ss].map[st.index].page;
    undefine e;
    e.kind := RELEASE;
    e.other := false;
    e.session := ss;
    e.count := st.count;
    if ENTRY_SLOTS then
      e.slot := st.slot;
    else
      e.page := p;
      e.pos := st.pos;
    endif;
    push(e);

    if forall i: pos_t do !pages[p].mask[i] endforall then
      sessions[ss].map[st.index].valid := false;
      undefine sessions[ss].map[st.index].page;
      if ENTRY_SLOTS then
        undefine pages[p];
      endif;
      pages[p].free := true;
      pages[p].other := false;
    endif;
  endif;
  undefine st;
  st.valid := false;
end;

procedure step_take(ss: session_t; var st: step_rec; sn: sn_t);
var
  p: page_t;
begin
  if st.valid & st.index != map_index(sn) then
    step_close(ss, st);
  endif;
  if !st.valid then
    st.valid := true;
    st.index := map_index(sn);
    st.count := 0;
  endif;

  p := sessions[ss].map[map_index(sn)].page;
  st.slot[st.count] := pages[p].slot[page_pos(sn)];
  st.pos[st.count] := page_pos(sn);
  st.count := st.count + 1;
  order_check(sn);
  undefine slots[pages[p].slot[page_pos(sn)]].sn;
  pages[p].mask[page_pos(sn)] := false;
  if ENTRY_SLOTS then
    undefine pages[p].slot[page_pos(sn)];
  endif;
  sessions[ss].held := sessions[ss].held - 1;
end;

-- positions are selected by the sequence number recovered from the start
procedure release_before(ss: session_t; new_start: sn_t);
var
  st: step_rec;
var
  sn: sn_t;
begin
  undefine st;
  st.valid := false;
  for o := 1 to WINDOW - 1 do
    sn := (sessions[ss].start + o) % SN_SPACE;
    if o < dist(sessions[ss].start, new_start) & held_at(ss, sn) then
      step_take(ss, st, sn);
    endif;
  endfor;
  step_close(ss, st);
  sessions[ss].start := new_start;
end;

procedure release_run(ss: session_t);
var
  st: step_rec;
begin
  undefine st;
  st.valid := false;
  while sessions[ss].held > 0 & held_at(ss, sessions[ss].start) do
    step_take(ss, st, sessions[ss].start);
    sessions[ss].start := (sessions[ss].start + 1) % SN_SPACE;
  end;
  step_close(ss, st);
end;

procedure release_all(ss: session_t);
var
  st: step_rec;
var
  sn: sn_t;
begin
  undefine st;
  st.valid := false;
  for o := 1 to WINDOW - 1 do
    sn := (sessions[ss].start + o) % SN_SPACE;
    if held_at(ss, sn) then
      step_take(ss, st, sn);
    endif;
  endfor;
  step_close(ss, st);
end;

-- ----------------------------------------------------------------------------
-- First held frame
-- ----------------------------------------------------------------------------

procedure find_first(ss: session_t);
var
  sn: sn_t;
var
  keep: boolean;
begin
  alias se: sessions[ss] do
    keep := false;
    if !FIND_ACROSS_PAGES & !isundefined(se.first) then
      keep := dist(se.start, se.first) >= 1 & dist(se.start, se.first) < WINDOW & held_at(ss, se.first);
    endif;

    if !keep then
      undefine se.first;
      undefine se.first_time;
      for o := 1 to WINDOW - 1 do
        sn := (se.start + o) % SN_SPACE;
        if isundefined(se.first) & held_at(ss, sn) & (FIND_ACROSS_PAGES | map_index(sn) = map_index(se.start)) then
          se.first := sn;
          se.first_time := slot_at(ss, sn);
        endif;
      endfor;
    endif;
  endalias;
end;

-- ----------------------------------------------------------------------------
-- Session decisions
-- ----------------------------------------------------------------------------

procedure hold(ss: session_t; sn: sn_t);
var
  sl: slot_t;
var
  p: page_t;
begin
  alias se: sessions[ss] do
    alias m: se.map[map_index(sn)] do
      -- no space
      if !exists s: slot_t do slots[s].free endexists then
        return;
      endif;
      if !m.valid & !exists q: page_t do pages[q].free endexists then
        return;
      endif;

      -- page take
      if !m.valid then
        for q: page_t do
          if pages[q].free then
            p := q;
          endif;
        endfor;
        pages[p].free := false;
        pages[p].other := false;
        for i: pos_t do
          pages[p].mask[i] := false;
        endfor;
        m.valid := true;
        m.page := p;
      endif;

      for s: slot_t do
        if slots[s].free then
          sl := s;
        endif;
      endfor;
      slots[sl].free := false;
      slots[sl].other := false;
      slots[sl].parked := false;
      slots[sl].session := ss;
      slots[sl].sn := sn;

      pages[m.page].mask[page_pos(sn)] := true;
      pages[m.page].slot[page_pos(sn)] := sl;
      se.held := se.held + 1;

      -- a hold before the first held frame replaces it
      if se.held = 1 | dist(se.start, sn) < dist(se.start, se.first) then
        se.first := sn;
        se.first_time := sl;
      endif;
    endalias;
  endalias;
end;

procedure receive(ss: session_t; sn: sn_t);
var
  d: sn_t;
begin
  alias se: sessions[ss] do
    d := dist(se.start, sn);

    -- at the window start
    if d = 0 then
      deliver(ss, sn);
      release_run(ss);
      find_first(ss);
      return;
    endif;

    -- inside the window
    if d < WINDOW then
      if held_at(ss, sn) then
        assert slots[slot_at(ss, sn)].sn = sn "duplicate drop of a frame never held";
      else
        hold(ss, sn);
      endif;
      return;
    endif;

    -- after the window. The frame is decided again once the steps are done
    -- and the first held frame is found, because the run can reach it and
    -- the first it replaces must be current.
    if RELEASE_BEFORE_HOLD then
      release_before(ss, (sn + SN_SPACE - WINDOW + 1) % SN_SPACE);
      release_run(ss);
      find_first(ss);
      if se.start = sn then
        deliver(ss, sn);
      else
        hold(ss, sn);
      endif;
    else
      if held_at(ss, sn) then
        assert slots[slot_at(ss, sn)].sn = sn "duplicate drop of a frame never held";
        return;
      endif;
      hold(ss, sn);
      release_before(ss, (sn + SN_SPACE - WINDOW + 1) % SN_SPACE);
      release_run(ss);
      find_first(ss);
    endif;
  endalias;
end;

-- ----------------------------------------------------------------------------
-- Originator and register port
-- ----------------------------------------------------------------------------

-- An old frame changes no state and is not generated. A frame at the start or
-- past the window may be delivered directly, so it waits for room in the
-- direct FIFO.
ruleset ss: session_t;
sn: sn_t do
  rule "MPDU" sessions[ss].agreement & dist(sessions[ss].start, sn) < HALF & (direct_count() < DIRECT_DEPTH | (dist(sessions[ss].start, sn) != 0 & dist(sessions[ss].start, sn) < WINDOW)) ==> begin
    order_begin(ss);
    receive(ss, sn);
    order_end(ss);
  end;

  rule "BlockAckReq" sessions[ss].agreement & dist(sessions[ss].start, sn) != 0 & dist(sessions[ss].start, sn) < HALF ==> begin
    order_begin(ss);
    release_before(ss, sn);
    release_run(ss);
    find_first(ss);
    order_end(ss);
  end;

  rule "agreement add" !sessions[ss].agreement | !ADD_NEEDS_DELETE ==> begin
    alias se: sessions[ss] do
      se.agreement := true;
      se.start := sn;
      se.held := 0;
      undefine se.first;
      undefine se.first_time;
      for i: index_t do
        se.map[i].valid := false;
        undefine se.map[i].page;
      endfor;
    endalias;
  end;
end;

ruleset ss: session_t do
  rule "reorder timeout" sessions[ss].agreement & sessions[ss].held > 0 ==> begin
    order_begin(ss);
    sessions[ss].start := sessions[ss].first;
    release_run(ss);
    find_first(ss);
    order_end(ss);
  end;

  rule "agreement delete" sessions[ss].agreement ==> begin
    order_begin(ss);
    release_all(ss);
    alias se: sessions[ss] do
      assert se.held = 0 "frames held after delete";
      assert forall i: index_t do !se.map[i].valid endforall "page mapped after delete";
      se.agreement := false;
      undefine se.start;
      undefine se.held;
      undefine se.first;
      undefine se.first_time;
      undefine se.map;
    endalias;
    order_end(ss);
  end;
end;

-- ----------------------------------------------------------------------------
-- Output unit and host
-- ----------------------------------------------------------------------------

-- each queue is a FIFO, and an entry waits for the entries of its own
-- session in the other queue that were pushed before it
function eligible(i: queue_t): boolean;
begin
  if i >= queue_length then
    return false;
  endif;
  for j: queue_t do
    if j < i then
      if queue[j].kind = queue[i].kind then
        return false;
      endif;
      if same_session(i, j) & (queue[i].kind = DIRECT | ORDER_BOTH_QUEUES) then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

ruleset i: queue_t do
  rule "output takes entry" !out.valid & eligible(i) ==> begin
    assert !exists j: queue_t do j < i & same_session(i, j) endexists "entry overtakes an earlier entry of its session";
    alias e: queue[i] do
      out.valid := true;
      out.other := e.other;
      if !e.other then
        out.session := e.session;
      endif;
      if e.kind = DIRECT then
        out.direct := true;
        remove(i);
      else
        out.direct := false;
        if ENTRY_SLOTS then
          out.slot := e.slot[0];
        else
          out.slot := pages[e.page].slot[e.pos[0]];
        endif;
        for j: pos_t do
          if j + 1 < e.count then
            if ENTRY_SLOTS then
              e.slot[j] := e.slot[j + 1];
            else
              e.pos[j] := e.pos[j + 1];
            endif;
          endif;
        endfor;
        undefine e.slot[e.count - 1];
        undefine e.pos[e.count - 1];
        e.count := e.count - 1;
        if e.count = 0 then
          remove(i);
        endif;
      endif;
    endalias;
  end;
end;

rule "host takes descriptor" out.valid ==> begin
  if !out.direct then
    assert !slots[out.slot].free & !slots[out.slot].parked "delivery from a slot not released";
    assert slots[out.slot].other = out.other & (out.other | slots[out.slot].session = out.session) "delivery from a slot of another session";
    undefine slots[out.slot];
    slots[out.slot].free := true;
    slots[out.slot].parked := false;
  endif;
  undefine out;
  out.valid := false;
end;

-- ----------------------------------------------------------------------------
-- Other sessions
-- ----------------------------------------------------------------------------

ruleset sl: slot_t do
  rule "other session holds a frame" OTHERS & slots[sl].free ==> begin
    slots[sl].free := false;
    slots[sl].other := true;
    slots[sl].parked := true;
  end;

  rule "other session releases a frame" slots[sl].parked ==>
  var
    e: entry_rec;
  begin
    undefine e;
    e.kind := RELEASE;
    e.other := true;
    e.count := 1;
    e.slot[0] := sl;
    push(e);
    slots[sl].parked := false;
  end;
end;

rule "other session delivers in order" OTHERS & direct_count() < DIRECT_DEPTH ==>
var
  e: entry_rec;
begin
  undefine e;
  e.kind := DIRECT;
  e.other := true;
  push(e);
end;

ruleset p: page_t do
  rule "other session takes a page" OTHERS & pages[p].free ==> begin
    undefine pages[p];
    pages[p].free := false;
    pages[p].other := true;
  end;

  rule "other session frees a page" pages[p].other ==> begin
    undefine pages[p];
    pages[p].free := true;
    pages[p].other := false;
  end;
end;

-- ----------------------------------------------------------------------------
-- Reset
-- ----------------------------------------------------------------------------

startstate "reset" begin
  undefine slots;
  for s: slot_t do
    slots[s].free := true;
    slots[s].parked := false;
  endfor;
  undefine pages;
  for p: page_t do
    pages[p].free := true;
    pages[p].other := false;
  endfor;
  undefine sessions;
  for ss: session_t do
    sessions[ss].agreement := false;
  endfor;
  undefine queue;
  queue_length := 0;
  undefine out;
  out.valid := false;
  undefine order;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

function places(sl: slot_t): length_t;
var
  n: length_t;
begin
  n := 0;
  if slots[sl].parked then
    n := 1;
  endif;
  for ss: session_t do
    if sessions[ss].agreement then
      for i: index_t do
        alias m: sessions[ss].map[i] do
          if m.valid then
            for j: pos_t do
              if pages[m.page].mask[j] & pages[m.page].slot[j] = sl then
                n := n + 1;
              endif;
            endfor;
          endif;
        endalias;
      endfor;
    endif;
  endfor;
  for i: queue_t do
    if i < queue_length & queue[i].kind = RELEASE then
      for j: pos_t do
        if j < queue[i].count then
          if ENTRY_SLOTS then
            if queue[i].slot[j] = sl then
              n := n + 1;
            endif;
          elsif pages[queue[i].page].slot[queue[i].pos[j]] = sl then
            n := n + 1;
          endif;
        endif;
      endfor;
    endif;
  endfor;
  if out.valid & !out.direct & out.slot = sl then
    n := n + 1;
  endif;
  return n;
end;

function map_refs(p: page_t): length_t;
var
  n: length_t;
begin
  n := 0;
  for ss: session_t do
    if sessions[ss].agreement then
      for i: index_t do
        if sessions[ss].map[i].valid & sessions[ss].map[i].page = p then
          n := n + 1;
        endif;
      endfor;
    endif;
  endfor;
  return n;
end;

function mask_count(ss: session_t): length_t;
var
  n: length_t;
begin
  n := 0;
  for i: index_t do
    alias m: sessions[ss].map[i] do
      if m.valid then
        for j: pos_t do
          if pages[m.page].mask[j] then
            n := n + 1;
          endif;
        endfor;
      endif;
    endalias;
  endfor;
  return n;
end;

function frames_in_window(ss: session_t): boolean;
var
  sl: slot_t;
var
  d: sn_t;
begin
  for i: index_t do
    alias m: sessions[ss].map[i] do
      if m.valid then
        for j: pos_t do
          if pages[m.page].mask[j] then
            sl := pages[m.page].slot[j];
            if slots[sl].free | slots[sl].other | slots[sl].session != ss then
              return false;
            endif;
            d := dist(sessions[ss].start, slots[sl].sn);
            if d < 1 | d >= WINDOW | map_index(slots[sl].sn) != i | page_pos(slots[sl].sn) != j then
              return false;
            endif;
          endif;
        endfor;
      endif;
    endalias;
  endfor;
  return true;
end;

-- the tracked first frame is the lowest held after the start, and its time
-- was read from its own slot
function first_tracked(ss: session_t): boolean;
var
  sn: sn_t;
begin
  alias se: sessions[ss] do
    if isundefined(se.first) then
      return false;
    endif;
    for o := 1 to WINDOW - 1 do
      sn := (se.start + o) % SN_SPACE;
      if held_at(ss, sn) then
        return sn = se.first & slot_at(ss, sn) = se.first_time;
      endif;
    endfor;
    return false;
  endalias;
end;

invariant "slot in exactly one place" forall s: slot_t do
  places(s) = (slots[s].free ? 0 : 1)
endforall;

invariant "page free, taken by another session or mapped exactly once" forall p: page_t do
  (pages[p].free -> map_refs(p) = 0 & !pages[p].other) &
  (!pages[p].free -> map_refs(p) + (pages[p].other ? 1 : 0) = 1)
endforall;

invariant "mapped page holds a frame" forall ss: session_t do
  sessions[ss].agreement -> forall i: index_t do
    sessions[ss].map[i].valid -> exists j: pos_t do pages[sessions[ss].map[i].page].mask[j] endexists
  endforall
endforall;

invariant "held count equals mask bits" forall ss: session_t do
  sessions[ss].agreement -> sessions[ss].held = mask_count(ss)
endforall;

invariant "held frame inside the window at its own position" forall ss: session_t do
  sessions[ss].agreement -> frames_in_window(ss)
endforall;

invariant "first held frame tracked" forall ss: session_t do
  (sessions[ss].agreement & sessions[ss].held > 0) -> first_tracked(ss)
endforall;

invariant "timeout can release held frames" forall ss: session_t do
  (sessions[ss].agreement & sessions[ss].held > 0) -> (dist(sessions[ss].start, sessions[ss].first) >= 1 & dist(sessions[ss].start, sessions[ss].first) < WINDOW)
endforall;

invariant "output can drain" queue_length > 0 -> (out.valid | exists i: queue_t do eligible(i) endexists);

liveness "everything delivered" !DRAIN_CHECK | (queue_length = 0 & !out.valid & forall ss: session_t do
  !sessions[ss].agreement | sessions[ss].held = 0
endforall);
