-- ============================================================================
-- ring_update.m    Scheduler ring-update pipeline, event model
-- ============================================================================

const
  STA_COUNT:   2;
  RING_COUNT:  1;
  LIST_SLOTS:  STA_COUNT + 1;
  QUANTUM:     1;
  CHARGE_MAX:  1;
  DEF_MIN:     -1;
  DEF_MAX:     1;

  -- placement by credit round
  PLACE_BY_ROUND: true;

  -- writes forwarded into the write stage: 0 none, 1 its own from the cycle
  -- before, 2 every write since the read (own, take, withdrawal)
  FORWARD_LEVEL: 2;

  -- a job is not issued for the station of the job just ahead of it
  JOBS_APART: true;

  -- true: a presented candidate can fail its lead-time test at any time,
  -- false: it is withdrawn only while another ring holds it taken
  LEAD_TIME_FAIL: true;

  -- one completion correction per take, at any time after it
  CORRECTION: false;

  -- corrections of one station and ring that can wait at once, because
  -- the walk queues corrections and a station can be taken again before
  -- the correction of its last batch has issued
  OWED_MAX: 2;

type
  sta_t:     scalarset(STA_COUNT);
  ring_t:    scalarset(RING_COUNT);
  list_t:    0..1;
  slot_t:    0..LIST_SLOTS - 1;
  count_t:   0..LIST_SLOTS;
  deficit_t: DEF_MIN..DEF_MAX;
  delta_t:   -CHARGE_MAX..CHARGE_MAX;

  -- both TIDs of the AC folded: ready when one TID is backlogged, not busy
  -- and not withheld, held when backlogged but none is ready
  queue_state_t: enum { Q_EMPTY, Q_READY, Q_HELD };

  place_t: enum { P_OUT, P_LIST0, P_LIST1, P_TAKEN };

  -- credit round relative to the ring round
  credit_t: enum { CR_OLD, CR_CUR, CR_NEXT };

  entry_rec: record
    place:   place_t;
    deficit: deficit_t;
    credit:  credit_t;
  end;

  ring_rec: record
    current: list_t;
    count:   array[list_t] of count_t;
    list:    array[list_t] of array[slot_t] of sta_t;
  end;

  -- a close or a correction acts on its own ring and evaluates the others
  job_t: enum { JOB_EVAL, JOB_CLOSE, JOB_CORR };

  stage_rec: record
    valid:    boolean;
    sta:      sta_t;
    kind:     job_t;
    ring:     ring_t;
    delta:    delta_t;
    backlog:  boolean;
    servable: array[ring_t] of boolean;
    entry:    array[ring_t] of entry_rec;
  end;

var
  -- station inputs
  queue:   array[sta_t] of queue_state_t;
  allowed: array[sta_t] of array[ring_t] of boolean;

  -- ring tables
  entry: array[sta_t] of array[ring_t] of entry_rec;
  ring:  array[ring_t] of ring_rec;

  -- pending flags, popped in any order
  pending: array[sta_t] of boolean;

  -- taken batches whose completion corrections have not yet issued
  owed: array[sta_t] of array[ring_t] of 0..OWED_MAX;

  -- pipeline: read, then decide and write
  rd: stage_rec;
  wr: stage_rec;

  -- deficit applied at each event, and credits given in each round
  ledger:   array[sta_t] of array[ring_t] of deficit_t;
  credited: array[sta_t] of array[ring_t] of array[list_t] of boolean;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function saturate(value: -8..8): deficit_t;
begin
  if value < DEF_MIN then
    return DEF_MIN;
  elsif value > DEF_MAX then
    return DEF_MAX;
  endif;
  return value;
end;

function backlogged(s: sta_t): boolean;
begin
  return queue[s] != Q_EMPTY;
end;

function servable(s: sta_t; r: ring_t): boolean;
begin
  return allowed[s][r] & queue[s] = Q_READY;
end;

function list_place(l: list_t): place_t;
begin
  if l = 0 then
    return P_LIST0;
  endif;
  return P_LIST1;
end;

function in_list(p: place_t): boolean;
begin
  return p = P_LIST0 | p = P_LIST1;
end;

function list_of(p: place_t): list_t;
begin
  if p = P_LIST0 then
    return 0;
  endif;
  return 1;
end;

function held(r: ring_t): count_t;
var
  n: count_t;
begin
  n := 0;
  for s: sta_t do
    if entry[s][r].place = P_TAKEN then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function taken_elsewhere(s: sta_t; r: ring_t): boolean;
begin
  return exists other: ring_t do other != r & entry[s][other].place = P_TAKEN endexists;
end;

function closing_now(s: sta_t; r: ring_t): boolean;
begin
  return (rd.valid & rd.kind = JOB_CLOSE & rd.sta = s & rd.ring = r) |
         (wr.valid & wr.kind = JOB_CLOSE & wr.sta = s & wr.ring = r);
end;

function in_pipeline(s: sta_t): boolean;
begin
  return (rd.valid & rd.sta = s) | (wr.valid & wr.sta = s);
end;

procedure link(r: ring_t; l: list_t; s: sta_t);
begin
  assert ring[r].count[l] < LIST_SLOTS - 1 "list holds more entries than stations";
  ring[r].list[l][ring[r].count[l]] := s;
  ring[r].count[l] := ring[r].count[l] + 1;
end;

procedure unlink(r: ring_t; l: list_t; s: sta_t);
var
  found: boolean;
begin
  found := false;
  for k: slot_t do
    if !found & k < ring[r].count[l] & ring[r].list[l][k] = s then
      found := true;
    endif;
    if found then
      if k < ring[r].count[l] - 1 then
        ring[r].list[l][k] := ring[r].list[l][k + 1];
      else
        undefine ring[r].list[l][k];
      endif;
    endif;
  endfor;
  assert found "unlink of a station not in the list";
  ring[r].count[l] := ring[r].count[l] - 1;
end;

procedure give_credit(s: sta_t; r: ring_t; round: list_t; var e: entry_rec);
begin
  assert !credited[s][r][round] "second credit in one round";
  credited[s][r][round] := true;
  e.deficit := saturate(e.deficit + QUANTUM);
  ledger[s][r] := saturate(ledger[s][r] + QUANTUM);
end;

procedure shift_credit(var e: entry_rec);
begin
  if !isundefined(e.credit) then
    if e.credit = CR_NEXT then
      e.credit := CR_CUR;
    elsif e.credit = CR_CUR then
      e.credit := CR_OLD;
    endif;
  endif;
end;

procedure swap(r: ring_t);
begin
  assert ring[r].count[ring[r].current] = 0 & ring[r].count[1 - ring[r].current] > 0 & held(r) = 0
    "swap with a station in the current list or taken";
  ring[r].current := 1 - ring[r].current;
  for s: sta_t do
    shift_credit(entry[s][r]);
    credited[s][r][0] := credited[s][r][1];
    credited[s][r][1] := false;
  endfor;
  if FORWARD_LEVEL < 2 then
    if rd.valid then
      shift_credit(rd.entry[r]);
    endif;
    if wr.valid then
      shift_credit(wr.entry[r]);
    endif;
  endif;
end;

-- a positive deficit is lost with the backlog, a negative one is repaid
procedure drop_credit(s: sta_t; r: ring_t; var e: entry_rec);
begin
  if e.deficit > 0 then
    e.deficit := 0;
    ledger[s][r] := 0;
  endif;
end;

-- ----------------------------------------------------------------------------
-- Placement
-- ----------------------------------------------------------------------------

-- returns 0 for the current list and 1 for the next list
function place_round(s: sta_t; r: ring_t; var e: entry_rec): list_t;
begin
  if !PLACE_BY_ROUND then
    if e.deficit > 0 then
      return 0;
    endif;
    give_credit(s, r, 1, e);
    return 1;
  endif;

  if e.credit = CR_OLD then
    give_credit(s, r, 0, e);
    e.credit := CR_CUR;
  endif;
  if e.credit = CR_CUR then
    if e.deficit > 0 then
      return 0;
    endif;
    give_credit(s, r, 1, e);
    e.credit := CR_NEXT;
  endif;
  return 1;
end;

procedure write_ring(r: ring_t);
var
  e: entry_rec;
var
  s: sta_t;
var
  special: boolean;
var
  closing: boolean;
var
  both_empty: boolean;
var
  target: list_t;
var
  swap_now: boolean;
begin
  s := wr.sta;

  -- the entry as read, or as it stands now when every write since the read is forwarded
  e := wr.entry[r];
  if FORWARD_LEVEL = 2 then
    e := entry[s][r];
  endif;
  special := wr.kind != JOB_EVAL & wr.ring = r;
  closing := special & wr.kind = JOB_CLOSE & e.place = P_TAKEN;
  both_empty := ring[r].count[0] = 0 & ring[r].count[1] = 0;
  swap_now := false;

  -- close or correction on its own ring
  if special then
    assert wr.kind = JOB_CORR | closing "close of a station not taken";
    e.deficit := saturate(e.deficit + wr.delta);
    ledger[s][r] := saturate(ledger[s][r] + wr.delta);
  endif;
  if closing then
    e.place := P_OUT;
  endif;

  -- a correction changes the deficit only
  if special & !closing then
    entry[s][r] := e;
  elsif e.place != P_TAKEN then
    assert entry[s][r].place != P_TAKEN | closing "pipeline moves a taken station";

    if wr.servable[r] & e.place = P_OUT then
      if place_round(s, r, e) = 0 then
        target := ring[r].current;
      else
        target := 1 - ring[r].current;
      endif;
      link(r, target, s);
      e.place := list_place(target);

      -- first station for the next round with both lists empty
      swap_now := target != ring[r].current & both_empty;
    elsif !wr.servable[r] & in_list(e.place) then
      unlink(r, list_of(e.place), s);
      e.place := P_OUT;
      if !wr.backlog then
        drop_credit(s, r, e);
      endif;
    elsif !in_list(e.place) & !wr.backlog then
      drop_credit(s, r, e);
    endif;
    entry[s][r] := e;
  endif;

  -- a close that frees the last taken station swaps in the same step
  if closing & held(r) = 0 & ring[r].count[ring[r].current] = 0 & ring[r].count[1 - ring[r].current] > 0 then
    swap_now := true;
  endif;
  if swap_now & held(r) = 0 then
    swap(r);
  endif;
end;

-- one issue slot: the write stage places and the read stage moves up
procedure advance();
begin
  if wr.valid then
    for r: ring_t do
      write_ring(r);
    endfor;
  endif;

  -- without forwarding from its own write, the next stage keeps the entry it read
  wr := rd;
  if FORWARD_LEVEL = 1 & wr.valid then
    for r: ring_t do
      wr.entry[r] := entry[wr.sta][r];
    endfor;
  endif;

  undefine rd;
  rd.valid := false;
end;

procedure issue(s: sta_t);
begin
  rd.valid := true;
  rd.sta := s;
  rd.kind := JOB_EVAL;
  rd.backlog := backlogged(s);
  for r: ring_t do
    rd.servable[r] := servable(s, r);
    if FORWARD_LEVEL < 2 then
      rd.entry[r] := entry[s][r];
    endif;
  endfor;
end;

function may_issue(s: sta_t): boolean;
begin
  return !JOBS_APART | !rd.valid | rd.sta != s;
end;

-- ----------------------------------------------------------------------------
-- Rules
-- ----------------------------------------------------------------------------

-- backlog, head and busy events, including a head change that leaves the
-- station as servable as before
ruleset s: sta_t; next: queue_state_t do
  rule "queue event" true ==>
  begin
    queue[s] := next;
    pending[s] := true;
  end;
end;

-- the background refresh, and a job of the station for another ring
ruleset s: sta_t do
  rule "refresh" !pending[s] ==>
  begin
    pending[s] := true;
  end;
end;

-- station commit, TWT period start or end, radio mask change
ruleset s: sta_t; r: ring_t do
  rule "allow change" true ==>
  begin
    allowed[s][r] := !allowed[s][r];
    pending[s] := true;
  end;
end;

-- a lane takes one of the first two stations of the current list
ruleset r: ring_t; k: slot_t do
  rule "take" k < 2 & k < ring[r].count[ring[r].current] ==>
  var
    s: sta_t;
  begin
    s := ring[r].list[ring[r].current][k];
    assert entry[s][r].place = list_place(ring[r].current) "presented station not in the current list";
    unlink(r, ring[r].current, s);
    entry[s][r].place := P_TAKEN;
    if CORRECTION & owed[s][r] < OWED_MAX then
      owed[s][r] := owed[s][r] + 1;
    endif;
  end;
end;

-- a presented candidate that fails its lead-time test, or whose station-TID
-- another radio has taken, leaves the list with its deficit and round
ruleset r: ring_t; k: slot_t do
  rule "withdraw"
    k < 2 & k < ring[r].count[ring[r].current] &
    (LEAD_TIME_FAIL | taken_elsewhere(ring[r].list[ring[r].current][k], r)) ==>
  var
    s: sta_t;
  begin
    s := ring[r].list[ring[r].current][k];
    unlink(r, ring[r].current, s);
    entry[s][r].place := P_OUT;
    pending[s] := true;
  end;
end;

ruleset r: ring_t do
  rule "swap" ring[r].count[ring[r].current] = 0 & ring[r].count[1 - ring[r].current] > 0 & held(r) = 0 ==>
  begin
    swap(r);
  end;
end;

-- issue slots of the ring-update pipeline: none, a pending station, a close
rule "pipeline, no issue" rd.valid | wr.valid ==>
begin
  advance();
end;

ruleset s: sta_t do
  rule "pipeline, pending station" pending[s] & may_issue(s) ==>
  begin
    pending[s] := false;
    advance();
    issue(s);
  end;
end;

ruleset s: sta_t; r: ring_t; charge: 0..CHARGE_MAX do
  rule "pipeline, close"
    entry[s][r].place = P_TAKEN & !closing_now(s, r) & may_issue(s) ==>
  begin
    advance();
    issue(s);
    rd.kind := JOB_CLOSE;
    rd.ring := r;
    rd.delta := -charge;
  end;
end;

ruleset s: sta_t; r: ring_t; delta: delta_t do
  rule "pipeline, correction" owed[s][r] > 0 & delta != 0 & may_issue(s) ==>
  begin
    owed[s][r] := owed[s][r] - 1;
    advance();
    issue(s);
    rd.kind := JOB_CORR;
    rd.ring := r;
    rd.delta := delta;
  end;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

startstate "reset" begin
  for s: sta_t do
    queue[s] := Q_EMPTY;
    for r: ring_t do
      allowed[s][r] := false;
      entry[s][r].place := P_OUT;
      entry[s][r].deficit := 0;
      entry[s][r].credit := CR_OLD;
      ledger[s][r] := 0;
      owed[s][r] := 0;
      credited[s][r][0] := false;
      credited[s][r][1] := false;
    endfor;
    pending[s] := false;
  endfor;
  undefine ring;
  for r: ring_t do
    ring[r].current := 0;
    ring[r].count[0] := 0;
    ring[r].count[1] := 0;
  endfor;
  undefine rd;
  undefine wr;
  rd.valid := false;
  wr.valid := false;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

function occurrences(r: ring_t; l: list_t; s: sta_t): count_t;
var
  n: count_t;
begin
  n := 0;
  for k: slot_t do
    if k < ring[r].count[l] & ring[r].list[l][k] = s then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function listed(r: ring_t; l: list_t): count_t;
var
  n: count_t;
begin
  n := 0;
  for k: slot_t do
    if !isundefined(ring[r].list[l][k]) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function idle(): boolean;
begin
  return !rd.valid & !wr.valid & forall s: sta_t do !pending[s] endforall;
end;

invariant "at most one list per ring, matching its place"
  forall r: ring_t do
    forall s: sta_t do
      occurrences(r, 0, s) + occurrences(r, 1, s) <= 1 &
      ((occurrences(r, 0, s) = 1) = (entry[s][r].place = P_LIST0)) &
      ((occurrences(r, 1, s) = 1) = (entry[s][r].place = P_LIST1))
    endforall
  endforall;

invariant "counts match"
  forall r: ring_t do
    forall l: list_t do
      ring[r].count[l] = listed(r, l)
    endforall
  endforall;

invariant "no taken station is linked"
  forall r: ring_t do
    forall s: sta_t do
      entry[s][r].place = P_TAKEN -> occurrences(r, 0, s) + occurrences(r, 1, s) = 0
    endforall
  endforall;

invariant "list matches credit round"
  PLACE_BY_ROUND -> forall r: ring_t do
    forall s: sta_t do
      (entry[s][r].place = list_place(ring[r].current) -> entry[s][r].credit = CR_CUR) &
      (entry[s][r].place = list_place(1 - ring[r].current) -> entry[s][r].credit = CR_NEXT)
    endforall
  endforall;

invariant "no deficit update lost"
  forall r: ring_t do
    forall s: sta_t do
      entry[s][r].deficit = ledger[s][r]
    endforall
  endforall;

invariant "two jobs of one station never overlap"
  JOBS_APART -> !(rd.valid & wr.valid & rd.sta = wr.sta);

invariant "settled when idle"
  idle() -> forall r: ring_t do
    forall s: sta_t do
      entry[s][r].place != P_TAKEN -> (servable(s, r) = in_list(entry[s][r].place))
    endforall
  endforall;

liveness "drains and settles"
  idle() & forall r: ring_t do
    forall s: sta_t do
      entry[s][r].place != P_TAKEN & (servable(s, r) = in_list(entry[s][r].place))
    endforall
  endforall;
