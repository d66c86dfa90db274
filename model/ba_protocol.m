-- ============================================================================
-- ba_protocol.m    BlockAck, retry, aging and delete per station-TID
-- ============================================================================

const
  TID_COUNT: 2;
  RADIO_COUNT: 2;
  DESC_COUNT: 2;
  SN_SPACE: 4;
  WINDOW: 2;
  RETRY_LIMIT: 2;
  TAG_SPACE: 2;
  RADIO_HOLD: 1;

type
  tid_t: scalarset(TID_COUNT);
  radio_t: scalarset(RADIO_COUNT);
  desc_t: scalarset(DESC_COUNT);
  pos_t: 0..DESC_COUNT - 1;
  count_t: 0..DESC_COUNT;
  sn_t: 0..SN_SPACE - 1;
  tag_t: 0..TAG_SPACE - 1;
  mpdu_t: 0..WINDOW - 1;
  mpdus_t: 0..WINDOW;
  retry_t: 0..RETRY_LIMIT - 1;
  hold_t: 0..RADIO_HOLD - 1;
  holds_t: 0..RADIO_HOLD;

  desc_state_t: enum { D_FREE, D_QUEUED, D_OUT };
  holder_t: enum { H_NONE, H_LANE, H_SWEEP, H_FLUSH };
  batch_state_t: enum { B_NONE, B_OPEN, B_FLIGHT, B_LOCAL };

  desc_rec: record
    state: desc_state_t;
    tid: tid_t;
    has_sn: boolean;
    sn: sn_t;
    retries: retry_t;
    aged: boolean;
  end;

  -- chain order: retries first, then frames never sent
  queue_rec: record
    chain: array[pos_t] of desc_t;
    length: count_t;
    retries: count_t;
    ssn: sn_t;
    next_sn: sn_t;
    holder: holder_t;
    batch: batch_state_t;
    radio: radio_t;
    tag: tag_t;
    expired: count_t;
    taken: count_t;
    bar: boolean;
    flushed: boolean;
  end;

  -- host side record, kept apart from the block
  host_rec: record
    unsent: array[pos_t] of desc_t;
    unsent_length: count_t;
  end;

  held_rec: record
    tid: tid_t;
    tag: tag_t;
    count: mpdus_t;
    sn: array[mpdu_t] of sn_t;
    desc: array[mpdu_t] of desc_t;
  end;

  radio_rec: record
    request: boolean;
    lane_open: boolean;
    lane_tid: tid_t;
    next_tag: tag_t;
    held: array[hold_t] of held_rec;
    held_count: holds_t;
  end;

  ack_t: array[mpdu_t] of boolean;

var
  descs: array[desc_t] of desc_rec;
  queues: array[tid_t] of queue_rec;
  hosts: array[tid_t] of host_rec;
  radios: array[radio_t] of radio_rec;
  deleting: boolean;

  -- ----------------------------------------------------------------------------
  -- Helpers
  -- ----------------------------------------------------------------------------

function offset(sn: sn_t; base: sn_t): sn_t;
begin
  return (sn + SN_SPACE - base) % SN_SPACE;
end;

function expired_prefix(t: tid_t): count_t;
var
  n: count_t;
begin
  n := 0;
  while n < queues[t].length & descs[queues[t].chain[n]].aged do
    n := n + 1;
  end;
  return n;
end;

procedure host_forget(t: tid_t; d: desc_t);
var
  i: count_t;
var
  found: boolean;
begin
  found := false;
  for j: pos_t do
    if j < hosts[t].unsent_length then
      if found then
        hosts[t].unsent[j - 1] := hosts[t].unsent[j];
      elsif hosts[t].unsent[j] = d then
        found := true;
      endif;
    endif;
  endfor;
  if found then
    i := hosts[t].unsent_length - 1;
    undefine hosts[t].unsent[i];
    hosts[t].unsent_length := i;
  endif;
end;

procedure release(t: tid_t; d: desc_t);
begin
  assert descs[d].state != D_FREE "descriptor released twice";
  assert descs[d].tid = t "descriptor released to the wrong station-TID";
  host_forget(t, d);
  undefine descs[d];
  descs[d].state := D_FREE;
end;

procedure clear_batch(t: tid_t);
begin
  queues[t].holder := H_NONE;
  queues[t].batch := B_NONE;
  undefine queues[t].radio;
  undefine queues[t].tag;
  undefine queues[t].expired;
  undefine queues[t].taken;
end;

-- ----------------------------------------------------------------------------
-- Completion walk
-- ----------------------------------------------------------------------------

procedure walk(t: tid_t; ack: ack_t);
var
  kept: array[pos_t] of desc_t;
var
  kept_count: count_t;
var
  survivors: count_t;
var
  unsent_retries: count_t;
var
  d: desc_t;
var
  skipped: boolean;
var
  skipped_sn: sn_t;
var
  old_ssn: sn_t;
begin
  alias q: queues[t] do
    kept_count := 0;
    survivors := 0;
    skipped := false;
    old_ssn := q.ssn;

    for i: pos_t do
      if i < q.length then
        d := q.chain[i];
        if i < q.expired then
          if descs[d].has_sn & !deleting then
            skipped := true;
            skipped_sn := descs[d].sn;
          endif;
          release(t, d);
        elsif i < q.expired + q.taken then
          if deleting | ack[i - q.expired] then
            release(t, d);
          elsif descs[d].retries = RETRY_LIMIT - 1 then
            skipped := true;
            skipped_sn := descs[d].sn;
            release(t, d);
          else
            descs[d].retries := descs[d].retries + 1;
            descs[d].state := D_QUEUED;
            kept[kept_count] := d;
            kept_count := kept_count + 1;
            survivors := survivors + 1;
          endif;
        else
          kept[kept_count] := d;
          kept_count := kept_count + 1;
        endif;
      endif;
    endfor;

    if q.retries > q.expired + q.taken then
      unsent_retries := q.retries - (q.expired + q.taken);
    else
      unsent_retries := 0;
    endif;

    undefine q.chain;
    for i: pos_t do
      if i < kept_count then
        q.chain[i] := kept[i];
      endif;
    endfor;
    q.length := kept_count;
    q.retries := survivors + unsent_retries;

    if q.retries > 0 then
      q.ssn := descs[q.chain[0]].sn;
    else
      q.ssn := q.next_sn;
    endif;
    assert offset(q.ssn, old_ssn) <= WINDOW "SSN moved backwards";

    -- a BlockAckReq covers every SN given up without an acknowledgement
    if skipped then
      assert offset(q.ssn, skipped_sn) >= 1 & offset(q.ssn, skipped_sn) <= WINDOW "SSN does not pass a skipped SN";
      q.bar := true;
    endif;

    clear_batch(t);
  endalias;
end;

-- ----------------------------------------------------------------------------
-- Host
-- ----------------------------------------------------------------------------

ruleset t: tid_t;
d: desc_t do
  rule "enqueue" descs[d].state = D_FREE & !deleting ==> begin
    descs[d].state := D_QUEUED;
    descs[d].tid := t;
    descs[d].has_sn := false;
    descs[d].retries := 0;
    descs[d].aged := false;
    queues[t].chain[queues[t].length] := d;
    queues[t].length := queues[t].length + 1;
    hosts[t].unsent[hosts[t].unsent_length] := d;
    hosts[t].unsent_length := hosts[t].unsent_length + 1;
  end;
end;

-- frames age in chain order. A frame in flight ages once it is back, which
-- reaches the same states with fewer interleavings.
ruleset t: tid_t do
  rule "age" expired_prefix(t) < queues[t].length & descs[queues[t].chain[expired_prefix(t)]].state = D_QUEUED ==> begin
    descs[queues[t].chain[expired_prefix(t)]].aged := true;
  end;
end;

-- ----------------------------------------------------------------------------
-- Lanes, one per radio
-- ----------------------------------------------------------------------------

ruleset r: radio_t do
  rule "radio requests batch" !radios[r].request & radios[r].held_count < RADIO_HOLD ==> begin
    radios[r].request := true;
  end;

  rule "lane answers empty, no candidate" radios[r].request & !radios[r].lane_open ==> begin
    radios[r].request := false;
  end;
end;

-- open is a test-and-set of busy, refused while deleting
ruleset r: radio_t;
t: tid_t do
  rule "lane opens station-TID" radios[r].request & !radios[r].lane_open & queues[t].holder = H_NONE & !deleting ==> begin
    queues[t].holder := H_LANE;
    queues[t].batch := B_OPEN;
    queues[t].radio := r;
    radios[r].lane_open := true;
    radios[r].lane_tid := t;
  end;
end;

ruleset r: radio_t do
  -- sleep, TWT, radio mask or enable changed since the candidate was staged
  rule "lane recheck fails" radios[r].lane_open ==> begin
    clear_batch(radios[r].lane_tid);
    radios[r].lane_open := false;
    undefine radios[r].lane_tid;
  end;
end;

function batch_fits(t: tid_t; k: mpdus_t): boolean;
var
  e: count_t;
var
  sn: sn_t;
var
  new_sn: sn_t;
begin
  e := expired_prefix(t);
  if e + k > queues[t].length then
    return false;
  endif;
  new_sn := queues[t].next_sn;
  for i: mpdu_t do
    if i < k then
      if e + i < queues[t].retries then
        sn := descs[queues[t].chain[e + i]].sn;
      else
        sn := new_sn;
        new_sn := (new_sn + 1) % SN_SPACE;
      endif;
      if offset(sn, queues[t].ssn) >= WINDOW then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

ruleset r: radio_t;
k: mpdus_t do
  rule "lane commits batch" radios[r].lane_open & batch_fits(radios[r].lane_tid, k) ==>
  var
    t: tid_t;
  var
    e: count_t;
  var
    p: count_t;
  var
    d: desc_t;
  var
    seen: count_t;
  begin
    t := radios[r].lane_tid;
    alias q: queues[t] do
      e := expired_prefix(t);
      assert radios[r].request "batch header without a request";
      assert q.holder = H_LANE & q.batch = B_OPEN & q.radio = r "commit without open";

      q.expired := e;
      q.taken := k;
      q.tag := radios[r].next_tag;
      radios[r].request := false;
      radios[r].lane_open := false;
      undefine radios[r].lane_tid;

      for i: pos_t do
        if i < e then
          descs[q.chain[i]].state := D_OUT;
        endif;
      endfor;

      if k = 0 then
        q.batch := B_LOCAL;
      else
        q.batch := B_FLIGHT;
        alias h: radios[r].held[radios[r].held_count] do
          h.tid := t;
          h.tag := q.tag;
          h.count := k;
          for i: mpdu_t do
            if i < k then
              p := e + i;
              d := q.chain[p];

              -- retries go first, and never a new frame while a retry waits
              if p >= q.retries then
                assert e + i >= q.retries "new frame sent ahead of a retry";
                assert !descs[d].has_sn "new frame already numbered";
                descs[d].has_sn := true;
                descs[d].sn := q.next_sn;
                q.next_sn := (q.next_sn + 1) % SN_SPACE;

                -- host check: new frames leave in enqueue order past expired ones
                seen := 0;
                while hosts[t].unsent[seen] != d do
                  assert descs[hosts[t].unsent[seen]].aged "new frame overtakes an older live frame";
                  seen := seen + 1;
                end;
                host_forget(t, d);
              endif;

              if i > 0 then
                assert offset(descs[d].sn, q.ssn) > offset(h.sn[i - 1], q.ssn) "batch out of sequence order";
              endif;
              descs[d].state := D_OUT;
              h.sn[i] := descs[d].sn;
              h.desc[i] := d;
            endif;
          endfor;
        endalias;
        radios[r].held_count := radios[r].held_count + 1;
        radios[r].next_tag := (radios[r].next_tag + 1) % TAG_SPACE;
      endif;
    endalias;
  end;
end;

-- an empty batch gets no completion from the radio
ruleset t: tid_t do
  rule "local completion of empty batch" queues[t].batch = B_LOCAL ==>
  var
    ack: ack_t;
  begin
    undefine ack;
    walk(t, ack);
  end;
end;

-- ----------------------------------------------------------------------------
-- Radio completions
-- ----------------------------------------------------------------------------

-- tags count batches with MPDUs and completions return in order, so the
-- tag of the last completion follows from what the radio still holds
function last_tag(r: radio_t): tag_t;
begin
  if radios[r].held_count > 0 then
    return (radios[r].held[0].tag + TAG_SPACE - 1) % TAG_SPACE;
  else
    return (radios[r].next_tag + TAG_SPACE - 1) % TAG_SPACE;
  endif;
end;

function matches(r: radio_t; t: tid_t; tag: tag_t): boolean;
begin
  return queues[t].holder = H_LANE & queues[t].batch = B_FLIGHT & queues[t].radio = r & queues[t].tag = tag;
end;

procedure deliver(r: radio_t; with_bitmap: boolean; start: sn_t; bits: ack_t);
var
  ack: ack_t;
var
  o: sn_t;
var
  valid: boolean;
var
  last: sn_t;
var
  t: tid_t;
var
  tag: tag_t;
begin
  alias h: radios[r].held[0] do
    t := h.tid;
    tag := h.tag;
    assert matches(r, t, tag) "completion for the batch in flight rejected";
    assert queues[t].taken = h.count "batch record and radio disagree";

    -- start SN after the last SN plus one: treat as no bitmap
    last := h.sn[h.count - 1];
    valid := with_bitmap;
    if valid then
      o := offset(start, (last + 1) % SN_SPACE);
      if o >= 1 & o < SN_SPACE / 2 then
        valid := false;
      endif;
    endif;

    for i := 0 to WINDOW - 1 do
      ack[i] := false;
    endfor;
    for i: mpdu_t do
      if i < h.count then
        assert queues[t].chain[queues[t].expired + i] = h.desc[i] "walk reads another descriptor than was sent";
        assert descs[h.desc[i]].sn = h.sn[i] "stored SN differs from the SN sent";
        if valid then
          o := offset(h.sn[i], start);
          if o < WINDOW then
            ack[i] := bits[o];
          elsif o >= SN_SPACE / 2 then
            ack[i] := true;
          endif;
        endif;
      endif;
    endfor;
  endalias;

  walk(t, ack);

  for i: hold_t do
    if i + 1 < RADIO_HOLD then
      radios[r].held[i] := radios[r].held[i + 1];
    endif;
  endfor;
  undefine radios[r].held[RADIO_HOLD - 1];
  radios[r].held_count := radios[r].held_count - 1;
end;

ruleset r: radio_t;
start: sn_t;
b0: boolean;
b1: boolean do
  rule "radio completes with bitmap" radios[r].held_count > 0 ==>
  var
    bits: ack_t;
  begin
    bits[0] := b0;
    bits[1] := b1;
    deliver(r, true, start, bits);
  end;
end;

ruleset r: radio_t do
  rule "radio completes with no bitmap" radios[r].held_count > 0 ==>
  var
    bits: ack_t;
  begin
    undefine bits;
    deliver(r, false, 0, bits);
  end;

  -- protocol errors: the block drains them and changes nothing
  rule "radio repeats its last completion" true ==> begin
    assert forall t: tid_t do
      !matches(r, t, last_tag(r)) endforall "duplicate completion accepted";
    end;
  end;

  ruleset r: radio_t;
  skew: tag_t do
    rule "radio completes with a wrong tag" radios[r].held_count > 0 & skew != 0 ==> begin
      assert !matches(r, radios[r].held[0].tid, (radios[r].held[0].tag + skew) % TAG_SPACE) "wrong-tag completion accepted";
    end;
  end;

  -- ----------------------------------------------------------------------------
  -- BlockAckReq
  -- ----------------------------------------------------------------------------

  ruleset t: tid_t do
    rule "send BlockAckReq" queues[t].bar ==> begin
      -- the SN is read when the request is sent, so it never trails a later walk
      for d: desc_t do
        if descs[d].state != D_FREE & descs[d].tid = t & descs[d].has_sn then
          assert offset(descs[d].sn, queues[t].ssn) < WINDOW "BlockAckReq moves past a frame still held";
        endif;
      endfor;
      queues[t].bar := false;
    end;
  end;

  -- ----------------------------------------------------------------------------
  -- Aging sweep
  -- ----------------------------------------------------------------------------

  ruleset t: tid_t do
    rule "sweep opens station-TID" queues[t].holder = H_NONE & !deleting ==> begin
      queues[t].holder := H_SWEEP;
    end;

    rule "sweep releases expired prefix" queues[t].holder = H_SWEEP ==>
    var
      ack: ack_t;
    begin
      queues[t].expired := expired_prefix(t);
      queues[t].taken := 0;
      undefine ack;
      walk(t, ack);
    end;
  end;

  -- ----------------------------------------------------------------------------
  -- Station delete
  -- ----------------------------------------------------------------------------

  rule "delete station" !deleting ==> begin
    deleting := true;
    for t: tid_t do
      queues[t].flushed := false;
    endfor;
  end;

  ruleset t: tid_t do
    rule "flush takes busy" deleting & !queues[t].flushed & queues[t].holder = H_NONE ==> begin
      queues[t].holder := H_FLUSH;
    end;

    rule "flush releases queue" queues[t].holder = H_FLUSH ==> begin
      alias q: queues[t] do
        for i: pos_t do
          if i < q.length then
            assert descs[q.chain[i]].state = D_QUEUED "flush finds a frame in flight";
            release(t, q.chain[i]);
          endif;
        endfor;
        undefine q.chain;
        q.length := 0;
        q.retries := 0;
        q.ssn := 0;
        q.next_sn := 0;
        q.bar := false;
        q.flushed := true;
        q.holder := H_NONE;
        undefine hosts[t];
        hosts[t].unsent_length := 0;
      endalias;
    end;
  end;

  rule "station re-enabled" deleting & forall t: tid_t do
    queues[t].flushed endforall ==> begin
      deleting := false;
      for t: tid_t do
        undefine queues[t].flushed;
      endfor;
    end;

    -- ----------------------------------------------------------------------------
    -- Reset
    -- ----------------------------------------------------------------------------

    procedure initialise();
    begin
      undefine descs;
      for d: desc_t do
        descs[d].state := D_FREE;
      endfor;

      undefine queues;
      undefine hosts;
      for t: tid_t do
        queues[t].length := 0;
        queues[t].retries := 0;
        queues[t].ssn := 0;
        queues[t].next_sn := 0;
        queues[t].holder := H_NONE;
        queues[t].batch := B_NONE;
        queues[t].bar := false;
        hosts[t].unsent_length := 0;
      endfor;

      undefine radios;
      for r: radio_t do
        radios[r].request := false;
        radios[r].lane_open := false;
        radios[r].next_tag := 0;
        radios[r].held_count := 0;
      endfor;

      deleting := false;
    end;

    startstate "reset" begin
      initialise();
    end;

    -- ----------------------------------------------------------------------------
    -- Properties
    -- ----------------------------------------------------------------------------

    invariant "descriptor in exactly one place" forall d: desc_t do
      (descs[d].state = D_FREE -> forall t: tid_t do
        forall i: pos_t do
          i < queues[t].length -> queues[t].chain[i] != d endforall endforall) & (descs[d].state != D_FREE -> exists i: pos_t do
            i < queues[descs[d].tid].length & queues[descs[d].tid].chain[i] = d & forall j: pos_t do
              (j < queues[descs[d].tid].length & j != i) -> queues[descs[d].tid].chain[j] != d endforall
            endexists
            ) endforall;

            invariant "outstanding exactly the batch segment" forall t: tid_t do
              forall i: pos_t do
                i < queues[t].length -> ((descs[queues[t].chain[i]].state = D_OUT) = ((queues[t].batch = B_FLIGHT | queues[t].batch = B_LOCAL) & i < queues[t].expired + queues[t].taken)) endforall endforall;

                invariant "SNs in use lie in the window in chain order" forall t: tid_t do
                  forall i: pos_t do
                    i < queues[t].length -> (i < queues[t].retries -> descs[queues[t].chain[i]].has_sn) & ((i >= queues[t].retries & descs[queues[t].chain[i]].has_sn) -> descs[queues[t].chain[i]].state = D_OUT) & (descs[queues[t].chain[i]].has_sn -> offset(descs[queues[t].chain[i]].sn, queues[t].ssn) < offset(queues[t].next_sn, queues[t].ssn)) & forall j: pos_t do
                      (j < i & descs[queues[t].chain[i]].has_sn & descs[queues[t].chain[j]].has_sn) -> offset(descs[queues[t].chain[j]].sn, queues[t].ssn) < offset(descs[queues[t].chain[i]].sn, queues[t].ssn) endforall endforall endforall;

                      invariant "window holds every SN in use" forall t: tid_t do
                        offset(queues[t].next_sn, queues[t].ssn) <= WINDOW endforall;

                        invariant "SSN is the first retry" forall t: tid_t do
                          queues[t].retries > 0 -> descs[queues[t].chain[0]].sn = queues[t].ssn endforall;

                          invariant "host sees frames never sent in enqueue order" forall t: tid_t do
                            hosts[t].unsent_length <= queues[t].length & forall i: pos_t do
                              i < hosts[t].unsent_length -> !descs[hosts[t].unsent[i]].has_sn & descs[hosts[t].unsent[i]].tid = t endforall endforall;

                              invariant "busy held by exactly one client" forall t: tid_t do
                                (queues[t].batch = B_OPEN) = (queues[t].holder = H_LANE & exists r: radio_t do
                                  radios[r].lane_open & radios[r].lane_tid = t
                                endexists
                                ) & ((queues[t].batch = B_FLIGHT | queues[t].batch = B_LOCAL) -> queues[t].holder = H_LANE) & ((queues[t].holder = H_SWEEP | queues[t].holder = H_FLUSH | queues[t].holder = H_NONE) -> queues[t].batch = B_NONE) endforall;

                                invariant "radio holds exactly the batches in flight" forall t: tid_t do
                                  (queues[t].batch = B_FLIGHT) = exists r: radio_t do
                                    exists h: hold_t do
                                      h < radios[r].held_count & radios[r].held[h].tid = t & queues[t].radio = r & queues[t].tag = radios[r].held[h].tag
                                    endexists
                                  endexists
                                  endforall;

                                  -- progress: every busy flag and open request has an enabled step that
                                  -- releases it, the radio completing in batch order
                                  invariant "busy and requests can always be released" forall t: tid_t do
                                    (queues[t].batch = B_OPEN -> radios[queues[t].radio].lane_open & radios[queues[t].radio].lane_tid = t) & (queues[t].batch = B_FLIGHT -> (radios[queues[t].radio].held_count > 0 & radios[queues[t].radio].held[0].tid = t)) endforall & forall r: radio_t do
                                      radios[r].request | radios[r].held_count < RADIO_HOLD | radios[r].held_count > 0 endforall;
