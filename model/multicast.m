const
  N_BEATS: 6;
  SEG: 2;
  BUF: 2;
  NPORT: 2;
  PQ: 2;
  N_CHG: 2;
  NDESC: 4;
  -- false gives a ring re-added on a port where its removed ring still drains a context of its own
  TAKE_OVER: true;
  -- false lets a ring read the segment still being filled with no regard to the free space
  FAST_RING_WAITS: true;
  -- false lets a gap run go on across a hand-over
  GAP_SAME_SET: true;
  -- false keeps a pending change that places a ring on a fenced port
  CANCEL_ON_FENCE: true;
  NGEN: TAKE_OVER ? 1 : 2;

type
  seq_t: 0..N_BEATS;
  beat_t: 0..N_BEATS - 1;
  port_t: 0..NPORT - 1;
  -- a context slot is its port plus NPORT times its generation
  slot_t: 0..NGEN * NPORT - 1;
  fate_t: enum { F_NONE, F_OWED, F_ISSUED, F_ACKED, F_ERR, F_LOST };
  mask_t: array [port_t] of boolean;

  desc_t: record
    gap: boolean;
    start: seq_t;
    n: seq_t;
    closed: boolean;
    set: array [slot_t] of boolean;
    iss: array [slot_t] of seq_t;
  end;

  write_t: record
    slot: slot_t;
    start: seq_t;
    len: seq_t;
    acked: boolean;
    credited: boolean;
  end;

var
  -- stream and segment stage
  acc: seq_t;
  torn: boolean;
  seg_drop: boolean;
  seg_bar: boolean;
  desc: array [0..NDESC - 1] of desc_t;
  desc_n: 0..NDESC;

  -- ring set in force and pending change
  mask: mask_t;
  gen: array [port_t] of 0..NGEN - 1;
  shadow: mask_t;
  pending: boolean;
  changes: 0..N_CHG;

  -- memory ports, writes in issue order
  wq: array [port_t] of array [0..PQ - 1] of write_t;
  wq_n: array [port_t] of 0..PQ;
  fenced: array [port_t] of boolean;
  faults: 0..1;

  -- ordering unit
  err_v: boolean;
  err_at: seq_t;
  bar_placed: boolean;
  bar_open: boolean;
  bar_cov: seq_t;

  -- ghost
  fate: array [slot_t] of array [beat_t] of fate_t;
  lost_v: boolean;
  lost_at: seq_t;
  rested: boolean;

function slot_port(r: slot_t): port_t;
begin
  return r % NPORT;
end;

function live_slot(r: slot_t): boolean;
begin
  return mask[slot_port(r)] & gen[slot_port(r)] = r / NPORT;
end;

function any_live(): boolean;
begin
  return exists p: port_t do mask[p] endexists;
end;

-- lowest beat that a context still owes, from its writes and its descriptors
function slot_pos(r: slot_t): seq_t;
var f: seq_t;
    p: port_t;
begin
  f := acc;
  p := slot_port(r);
  for i: 0..PQ - 1 do
    if i < wq_n[p] & wq[p][i].slot = r & !wq[p][i].credited & wq[p][i].start < f then
      f := wq[p][i].start;
    endif;
  endfor;
  for i: 0..NDESC - 1 do
    if i < desc_n & desc[i].set[r] & desc[i].iss[r] < desc[i].n & desc[i].start + desc[i].iss[r] < f then
      f := desc[i].start + desc[i].iss[r];
    endif;
  endfor;
  return f;
end;

function slot_busy(r: slot_t): boolean;
begin
  return slot_pos(r) < acc |
         exists i: 0..PQ - 1 do i < wq_n[slot_port(r)] & wq[slot_port(r)][i].slot = r endexists;
end;

function floor(): seq_t;
var f: seq_t;
begin
  f := acc;
  for r: slot_t do
    if slot_pos(r) < f then f := slot_pos(r); endif;
  endfor;
  return f;
end;

-- buffer space is freed at the oldest beat that a ring of its set has not read
function buf_count(): 0..N_BEATS;
var n: 0..N_BEATS;
    low: seq_t;
    held: boolean;
begin
  n := 0;
  held := false;
  for i: 0..NDESC - 1 do
    if i < desc_n & !desc[i].gap then
      if held then
        n := n + desc[i].n;
      else
        low := desc[i].n;
        for r: slot_t do
          if desc[i].set[r] & desc[i].iss[r] < low then low := desc[i].iss[r]; endif;
        endfor;
        if low < desc[i].n then
          held := true;
          n := n + desc[i].n - low;
        endif;
      endif;
    endif;
  endfor;
  return n;
end;

-- first descriptor that a context has not issued in full
function head_of(r: slot_t): 0..NDESC;
var h: 0..NDESC;
begin
  h := NDESC;
  for i: 0..NDESC - 1 do
    if h = NDESC & i < desc_n & desc[i].set[r] & desc[i].iss[r] < desc[i].n then
      h := i;
    endif;
  endfor;
  return h;
end;

function tail_open_gap(): boolean;
begin
  if desc_n = 0 then return false; endif;
  return desc[desc_n - 1].gap & !desc[desc_n - 1].closed;
end;

function tail_open_data(): boolean;
begin
  if desc_n = 0 then return false; endif;
  return !desc[desc_n - 1].gap & !desc[desc_n - 1].closed;
end;

function desc_done(i: 0..NDESC - 1): boolean;
begin
  return desc[i].closed & forall r: slot_t do !desc[i].set[r] | desc[i].iss[r] = desc[i].n endforall;
end;

procedure close_tail_gap();
begin
  if tail_open_gap() then
    desc[desc_n - 1].closed := true;
  endif;
end;

procedure desc_push(gap: boolean; s: seq_t; closed: boolean);
begin
  assert desc_n < NDESC "descriptor queue overflow";
  desc[desc_n].gap := gap;
  desc[desc_n].start := s;
  desc[desc_n].n := 1;
  desc[desc_n].closed := closed;
  for r: slot_t do
    desc[desc_n].set[r] := live_slot(r);
    desc[desc_n].iss[r] := 0;
  endfor;
  desc_n := desc_n + 1;
end;

procedure desc_retire();
begin
  for k: 0..NDESC - 1 do
    if desc_n > 0 & desc_done(0) then
      for i: 0..NDESC - 2 do
        if i + 1 < desc_n then desc[i] := desc[i + 1]; else undefine desc[i]; endif;
      endfor;
      undefine desc[NDESC - 1];
      desc_n := desc_n - 1;
    endif;
  endfor;
end;

procedure add_gap(s: seq_t);
begin
  if tail_open_gap() then
    desc[desc_n - 1].n := desc[desc_n - 1].n + 1;
  else
    desc_push(true, s, false);
  endif;
end;

procedure mark_error(s: seq_t);
begin
  if !err_v | s < err_at then
    err_v := true;
    err_at := s;
  endif;
end;

procedure complete(cov: seq_t; ok: boolean);
var expect_err: boolean;
begin
  expect_err := lost_v & lost_at < cov;
  for r: slot_t do
    for s: beat_t do
      if s < cov then
        assert fate[r][s] != F_OWED & fate[r][s] != F_ISSUED
          "barrier completed ahead of an unacknowledged covered write";
        if fate[r][s] = F_ERR | fate[r][s] = F_LOST then expect_err := true; endif;
      endif;
    endfor;
  endfor;
  cover "barrier completes with success over writes of both ports"
    ok & exists s: beat_t do s < cov & fate[0][s] = F_ACKED & fate[1][s] = F_ACKED endexists;
  cover "barrier completes with an error over a lost write while another ring writes"
    !ok & any_live() & exists r: slot_t do exists s: beat_t do s < cov & fate[r][s] = F_LOST endexists endexists;
  cover "barrier completes with an error over an error response"
    !ok & exists r: slot_t do exists s: beat_t do s < cov & fate[r][s] = F_ERR endexists endexists;
  if ok then
    assert !expect_err "barrier completed with success over a failed or lost write";
  else
    assert expect_err "barrier completed with an error that no covered write had";
  endif;
end;

-- the last ring is lost: the stream stops and its barriers fail at once
procedure teardown();
begin
  torn := true;
  bar_open := false;
  undefine bar_cov;
  for i: 0..NDESC - 1 do
    if i < desc_n then
      for r: slot_t do
        if desc[i].set[r] then
          for s: beat_t do
            if s >= desc[i].start + desc[i].iss[r] & s < desc[i].start + desc[i].n then
              fate[r][s] := F_LOST;
            endif;
          endfor;
        endif;
      endfor;
    endif;
    undefine desc[i];
  endfor;
  desc_n := 0;
  seg_drop := false;
  seg_bar := false;
  if pending then
    pending := false;
    undefine shadow;
  endif;
end;

-- hand-over at a segment boundary
procedure hand_over();
begin
  cover "hand-over while a gap run is open" tail_open_gap();
  for p: port_t do
    cover "ring added" shadow[p] & !mask[p] & !slot_busy(p + NPORT * gen[p]);
    cover "ring removed with writes owed" !shadow[p] & mask[p] & slot_busy(p + NPORT * gen[p]);
    cover "ring re-added where its removed ring drains" shadow[p] & !mask[p] & slot_busy(p + NPORT * gen[p]);
    if shadow[p] & !mask[p] & !TAKE_OVER & slot_busy(p + NPORT * gen[p]) then
      gen[p] := NGEN - 1 - gen[p];
    endif;
  endfor;
  mask := shadow;
  undefine shadow;
  pending := false;
  if GAP_SAME_SET then
    close_tail_gap();
  endif;
end;

-- a ring on port 0, or rings on both ports
ruleset both: boolean do
startstate
begin
  acc := 0;
  torn := false;
  seg_drop := false;
  seg_bar := false;
  undefine desc;
  desc_n := 0;
  mask[0] := true;
  mask[1] := both;
  for p: port_t do
    gen[p] := 0;
    wq_n[p] := 0;
    fenced[p] := false;
  endfor;
  undefine shadow;
  pending := false;
  changes := 0;
  undefine wq;
  faults := 0;
  err_v := false;
  undefine err_at;
  bar_placed := false;
  bar_open := false;
  undefine bar_cov;
  for r: slot_t do
    for s: beat_t do
      fate[r][s] := F_NONE;
    endfor;
  endfor;
  lost_v := false;
  undefine lost_at;
  rested := false;
end;
endruleset;

-- register block, whose admission refuses a ring on a fenced port
ruleset m0: boolean; m1: boolean do
  rule "ring set change committed"
    !torn & !pending & changes < N_CHG & (m0 | m1) &
    (m0 != mask[0] | m1 != mask[1]) & !(m0 & fenced[0]) & !(m1 & fenced[1])
  ==>
  begin
    shadow[0] := m0;
    shadow[1] := m1;
    pending := true;
    changes := changes + 1;
  end;
endruleset;

-- acquisition port and segment stage in one step
rule "stream accepts beat"
  !torn & acc < N_BEATS
==>
var s: seq_t;
    d: desc_t;
begin
  s := acc;
  acc := acc + 1;
  if s % SEG = 0 then
    seg_bar := false;
    if pending then
      hand_over();
    endif;
    if buf_count() < BUF then
      close_tail_gap();
      seg_drop := false;
      desc_push(false, s, SEG = 1);
    else
      seg_drop := true;
      add_gap(s);
    endif;
  elsif seg_drop then
    add_gap(s);
  elsif buf_count() < BUF then
    assert tail_open_data() "segment continues without its descriptor";
    desc[desc_n - 1].n := desc[desc_n - 1].n + 1;
    if desc[desc_n - 1].n = SEG then
      desc[desc_n - 1].closed := true;
    endif;
  else
    -- buffer full part way through the segment
    d := desc[desc_n - 1];
    assert !d.gap & !d.closed "segment continues without its descriptor";
    for r: slot_t do
      assert !d.set[r] | d.iss[r] = 0 "a ring wrote a beat of a segment that is then dropped";
    endfor;
    cover "segment cut short with two rings in its set" d.set[0] & d.set[1];
    desc[desc_n - 1].gap := true;
    desc[desc_n - 1].n := d.n + 1;
    desc[desc_n - 1].closed := seg_bar;
    seg_bar := false;
    seg_drop := true;
  endif;

  -- every ring in force at the segment owes the beat or its gap record
  for r: slot_t do
    if live_slot(r) then fate[r][s] := F_OWED; endif;
  endfor;
end;

rule "barrier placed"
  !bar_placed
==>
begin
  bar_placed := true;
  if !torn then
    bar_open := true;
    bar_cov := acc;
    close_tail_gap();
    if tail_open_data() then
      seg_bar := true;
    endif;
  endif;
end;

-- ring readers and memory bridges
ruleset r: slot_t do
  rule "ring issues write"
    head_of(r) < NDESC & !fenced[slot_port(r)] & wq_n[slot_port(r)] < PQ &
    (desc[head_of(r)].gap -> desc[head_of(r)].closed) &
    ((desc[head_of(r)].gap | desc[head_of(r)].closed | !FAST_RING_WAITS) |
     BUF - buf_count() >= SEG - desc[head_of(r)].n)
  ==>
  var i: 0..NDESC - 1;
      p: port_t;
      s: seq_t;
      len: seq_t;
  begin
    i := head_of(r);
    p := slot_port(r);
    s := desc[i].start + desc[i].iss[r];
    if desc[i].gap then
      len := desc[i].n;
    else
      len := 1;
    endif;
    for t: beat_t do
      if t < s then
        assert fate[r][t] != F_OWED "ring writes out of sequence order";
      elsif t < s + len then
        assert fate[r][t] = F_OWED "ring writes a beat it does not owe";
        fate[r][t] := F_ISSUED;
      endif;
    endfor;
    desc[i].iss[r] := desc[i].iss[r] + len;
    wq[p][wq_n[p]].slot := r;
    wq[p][wq_n[p]].start := s;
    wq[p][wq_n[p]].len := len;
    wq[p][wq_n[p]].acked := false;
    wq[p][wq_n[p]].credited := false;
    wq_n[p] := wq_n[p] + 1;
    desc_retire();
  endrule;
endruleset;

-- the memory answers a port's writes in issue order; the bridge credits the
-- response to a context of the stream on that port by its AXI ID
ruleset p: port_t; c: slot_t; e: boolean do
  rule "memory acknowledges write"
    !fenced[p] & slot_port(c) = p & (!e | faults = 0) &
    (exists i: 0..PQ - 1 do i < wq_n[p] & !wq[p][i].acked endexists) &
    (exists i: 0..PQ - 1 do i < wq_n[p] & wq[p][i].slot = c & !wq[p][i].credited endexists)
  ==>
  var h: 0..PQ;
      k: 0..PQ;
      w: write_t;
  begin
    h := PQ;
    k := PQ;
    for i: 0..PQ - 1 do
      if h = PQ & i < wq_n[p] & !wq[p][i].acked then h := i; endif;
      if k = PQ & i < wq_n[p] & wq[p][i].slot = c & !wq[p][i].credited then k := i; endif;
    endfor;

    -- what the memory answered
    w := wq[p][h];
    cover "port acknowledges while the other port owes writes"
      exists i: 0..PQ - 1 do i < wq_n[1 - p] & !wq[1 - p][i].acked endexists;
    for t: beat_t do
      if t >= w.start & t < w.start + w.len then
        assert fate[w.slot][t] = F_ISSUED "acknowledged write was not outstanding";
        fate[w.slot][t] := e ? F_ERR : F_ACKED;
      endif;
    endfor;
    wq[p][h].acked := true;

    -- what the bridge credits
    assert wq[p][k].slot = w.slot "write response credited to another context";
    wq[p][k].credited := true;
    if e then
      faults := 1;
      mark_error(wq[p][k].start);
    endif;

    -- entries both answered and credited leave the queue
    for j: 0..PQ - 1 do
      if wq_n[p] > 0 & wq[p][0].acked & wq[p][0].credited then
        for i: 0..PQ - 2 do
          if i + 1 < wq_n[p] then wq[p][i] := wq[p][i + 1]; else undefine wq[p][i]; endif;
        endfor;
        undefine wq[p][PQ - 1];
        wq_n[p] := wq_n[p] - 1;
      endif;
    endfor;
  endrule;
endruleset;

-- containment fences a memory port, and its rings and their owed writes are lost
ruleset p: port_t do
  rule "memory port fenced"
    faults = 0 & !fenced[p] & !torn &
    (mask[p] | exists g: 0..NGEN - 1 do slot_busy(p + NPORT * g) endexists)
  ==>
  var r: slot_t;
      at: seq_t;
      ghost_at: seq_t;
      hit: boolean;
  begin
    cover "pending change onto the fenced port" pending & shadow[p];
    cover "fenced port holds a draining ring only" !mask[p] & slot_busy(p);
    for g: 0..NGEN - 1 do
      r := p + NPORT * g;
      if live_slot(r) | slot_busy(r) then
        -- the stream is marked at the lowest beat that the lost ring has not written
        at := slot_pos(r);
        mark_error(at);
        ghost_at := acc;
        hit := false;
        for s: beat_t do
          if !hit & (fate[r][s] = F_OWED | fate[r][s] = F_ISSUED) then
            ghost_at := s;
            hit := true;
          endif;
        endfor;
        if !lost_v | ghost_at < lost_at then
          lost_v := true;
          lost_at := ghost_at;
        endif;
        for s: beat_t do
          if fate[r][s] = F_OWED | fate[r][s] = F_ISSUED then
            fate[r][s] := F_LOST;
          endif;
        endfor;
      endif;
      for i: 0..NDESC - 1 do
        if i < desc_n then
          desc[i].set[r] := false;
          desc[i].iss[r] := 0;
        endif;
      endfor;
    endfor;
    undefine wq[p];
    wq_n[p] := 0;
    fenced[p] := true;
    faults := 1;
    mask[p] := false;
    if CANCEL_ON_FENCE & pending then
      if shadow[p] then
        pending := false;
        undefine shadow;
      endif;
    endif;
    desc_retire();
    cover "other ring keeps writing" any_live();
    if !any_live() then
      teardown();
    endif;
  endrule;
endruleset;

-- ordering unit
rule "barrier completes"
  bar_open & !torn & floor() >= bar_cov
==>
begin
  complete(bar_cov, !(err_v & err_at < bar_cov));
  bar_open := false;
  undefine bar_cov;
end;

-- quiescent end state; it flips a ghost bit so that no deadlock mode counts it
rule "idle"
  (acc = N_BEATS | torn) & bar_placed & !bar_open &
  (forall q: port_t do wq_n[q] = 0 endforall) &
  (desc_n = 0 | (desc_n = 1 & tail_open_gap()))
==>
begin
  for r: slot_t do
    for s: beat_t do
      if s < acc then
        assert fate[r][s] = F_NONE | fate[r][s] = F_ACKED | fate[r][s] = F_ERR | fate[r][s] = F_LOST |
               (fate[r][s] = F_OWED & desc_n = 1 & desc[0].set[r] & s >= desc[0].start)
          "accepted beat neither written nor covered by a gap record";
      else
        assert fate[r][s] = F_NONE "beat beyond the accepted count has a fate";
      endif;
    endfor;
  endfor;
  rested := !rested;
end;

invariant "every live ring sits on a port that is up"
  forall p: port_t do !mask[p] | !fenced[p] endforall;

invariant "a context of the stream per port"
  forall r: slot_t do
    forall q: slot_t do
      r = q | slot_port(r) != slot_port(q) | !slot_busy(r) | !slot_busy(q)
    endforall
  endforall;

invariant "buffer within its size"
  buf_count() <= BUF;
