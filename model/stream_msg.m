const
  N_BEATS: 5;
  SEG: 2;
  BUF: 2;
  PKT_MAX: 2;
  BURST: 2;
  POST: 1;
  BULK_CR: 2;
  BAR_CR: 1;
  N_MBAR: 2;
  N_BAR: 3;
  BQ: 2;
  NDESC: 4;
  INFL: 2;
  NPORT: 2;
  -- false reproduces the flush that never completes behind an open gap
  BARRIER_CLOSES_GAP: true;

type
  seq_t: 0..N_BEATS;
  beat_t: 0..N_BEATS - 1;
  port_t: 0..NPORT - 1;
  bar_id_t: 0..N_BAR - 1;
  bar_cnt_t: 0..N_BAR;
  bar_kind_t: enum { B_FLUSH, B_STOP };
  desc_kind_t: enum { D_DATA, D_GAP };
  fate_t: enum { F_NONE, F_BUFFERED, F_DROPPED, F_ISSUED, F_ACKED, F_LOST };

  bar_t: record
    kind: bar_kind_t;
    cov: seq_t;
    id: bar_id_t;
    auto: boolean;
  end;

  desc_t: record
    kind: desc_kind_t;
    start: seq_t;
    n: seq_t;
    iss: seq_t;
    closed: boolean;
    port: port_t;
  end;

  burst_t: record
    start: seq_t;
    len: seq_t;
  end;

var
  -- module
  m_sent: seq_t;
  m_in_pkt: boolean;
  m_left: 0..PKT_MAX;
  m_bars: 0..N_MBAR;
  m_cr_bulk: 0..BULK_CR;
  m_cr_bar: 0..BAR_CR;
  m_reset: boolean;
  m_fault: boolean;
  m_fault_planned: boolean;
  m_cmpl: bar_cnt_t;
  r_bar: 0..BAR_CR;

  -- receiver, link order
  rx_in_pkt: boolean;
  armed: boolean;
  stopped: boolean;
  torn: boolean;
  fenced: boolean;
  acc: seq_t;
  trig_seen: boolean;
  trig_end: 0..N_BEATS + POST;
  close_valid: boolean;
  close_at: seq_t;
  nbar: bar_cnt_t;
  bulk_q: array [0..BULK_CR - 1] of boolean;
  bulk_n: 0..BULK_CR;
  bar_q: array [0..BAR_CR] of bar_t;
  bar_n: 0..BAR_CR + 1;

  -- segment stage and descriptor queue
  proc: seq_t;
  seg_drop: boolean;
  seg_bar: boolean;
  port_act: port_t;
  port_shadow: port_t;
  shadow_pending: boolean;
  moves: 0..1;
  buf: array [0..BUF - 1] of seq_t;
  buf_wp: 0..BUF - 1;
  buf_rp: 0..BUF - 1;
  buf_n: 0..BUF;
  desc: array [0..NDESC - 1] of desc_t;
  desc_n: 0..NDESC;
  iss_seq: seq_t;

  -- memory ports
  fl: array [port_t] of array [0..INFL - 1] of burst_t;
  fl_n: array [port_t] of 0..INFL;
  failed: array [port_t] of boolean;
  fails: 0..1;

  -- barrier queue
  bq: array [0..BQ - 1] of bar_t;
  bq_n: 0..BQ;

  -- ghost
  fate: array [beat_t] of fate_t;
  rested: boolean;

function accepting(): boolean;
begin
  return armed & !stopped & !torn & !fenced;
end;

function ring_next(i: 0..BUF - 1): 0..BUF - 1;
begin
  if i = BUF - 1 then return 0; else return i + 1; endif;
end;

function floor(): seq_t;
var f: seq_t;
begin
  f := iss_seq;
  for p: port_t do
    if fl_n[p] > 0 & fl[p][0].start < f then
      f := fl[p][0].start;
    endif;
  endfor;
  return f;
end;

function stored_beats(): 0..N_BEATS;
var n: 0..N_BEATS;
begin
  n := 0;
  for s: beat_t do
    if fate[s] = F_BUFFERED then n := n + 1; endif;
  endfor;
  return n;
end;

function tail_open_gap(): boolean;
begin
  if desc_n = 0 then return false; endif;
  return desc[desc_n - 1].kind = D_GAP & !desc[desc_n - 1].closed;
end;

function tail_open_data(): boolean;
begin
  if desc_n = 0 then return false; endif;
  return desc[desc_n - 1].kind = D_DATA & !desc[desc_n - 1].closed;
end;

procedure complete(b: bar_t; ok: boolean);
begin
  assert b.id = m_cmpl "barrier completion out of order";
  if ok then
    for s: beat_t do
      if s < b.cov then
        assert fate[s] = F_ACKED "barrier completed ahead of an unacknowledged covered write";
      endif;
    endfor;
  endif;
  m_cmpl := m_cmpl + 1;
end;

procedure fail_pending();
begin
  for i: 0..BQ - 1 do
    if i < bq_n then
      complete(bq[i], false);
      undefine bq[i];
    endif;
  endfor;
  bq_n := 0;
end;

procedure desc_pop();
begin
  for i: 0..NDESC - 2 do
    if i + 1 < desc_n then desc[i] := desc[i + 1]; else undefine desc[i]; endif;
  endfor;
  undefine desc[NDESC - 1];
  desc_n := desc_n - 1;
end;

procedure desc_push(k: desc_kind_t; s: seq_t; closed: boolean);
begin
  assert desc_n < NDESC "descriptor queue overflow";
  desc[desc_n].kind := k;
  desc[desc_n].start := s;
  desc[desc_n].n := 1;
  desc[desc_n].iss := 0;
  desc[desc_n].closed := closed;
  desc[desc_n].port := port_act;
  desc_n := desc_n + 1;
end;

procedure buf_write(s: seq_t);
begin
  assert buf_n < BUF "segment buffer overflow";
  buf[buf_wp] := s;
  buf_wp := ring_next(buf_wp);
  buf_n := buf_n + 1;
  fate[s] := F_BUFFERED;
end;

procedure close_tail_gap();
begin
  if tail_open_gap() then
    desc[desc_n - 1].closed := true;
  endif;
end;

-- a barrier or stop taken in link order
procedure take_barrier(k: bar_kind_t; auto: boolean);
begin
  assert bar_n <= BAR_CR "barrier class fifo overflow";
  bar_q[bar_n].kind := k;
  bar_q[bar_n].cov := acc;
  bar_q[bar_n].id := nbar;
  bar_q[bar_n].auto := auto;
  bar_n := bar_n + 1;
  nbar := nbar + 1;
  if k = B_STOP & accepting() then
    stopped := true;
  endif;
  close_valid := true;
  close_at := acc;
end;

-- whole teardown after a memory port failure
procedure teardown();
begin
  torn := true;
  fail_pending();
  for i: 0..NDESC - 1 do
    if i < desc_n then
      for s: beat_t do
        if s >= desc[i].start + desc[i].iss & s < desc[i].start + desc[i].n then
          fate[s] := F_LOST;
        endif;
      endfor;
    endif;
    undefine desc[i];
  endfor;
  desc_n := 0;
  for i: 0..BUF - 1 do
    undefine buf[i];
  endfor;
  buf_n := 0;
  buf_wp := 0;
  buf_rp := 0;
  seg_drop := false;
  seg_bar := false;
end;

-- a run decides at its start whether the module will break the link, so that
-- a stuck state is still found in the runs without that escape
ruleset plan: boolean do
startstate
begin
  m_fault_planned := plan;
  m_sent := 0;
  m_in_pkt := false;
  m_left := 0;
  m_bars := 0;
  m_cr_bulk := BULK_CR;
  m_cr_bar := BAR_CR;
  m_reset := false;
  m_fault := false;
  m_cmpl := 0;
  r_bar := 0;
  rx_in_pkt := false;
  armed := false;
  stopped := false;
  torn := false;
  fenced := false;
  acc := 0;
  trig_seen := false;
  undefine trig_end;
  close_valid := false;
  undefine close_at;
  nbar := 0;
  undefine bulk_q;
  bulk_n := 0;
  undefine bar_q;
  bar_n := 0;
  proc := 0;
  seg_drop := false;
  seg_bar := false;
  port_act := 0;
  undefine port_shadow;
  shadow_pending := false;
  moves := 0;
  undefine buf;
  buf_wp := 0;
  buf_rp := 0;
  buf_n := 0;
  undefine desc;
  desc_n := 0;
  iss_seq := 0;
  undefine fl;
  for p: port_t do
    fl_n[p] := 0;
    failed[p] := false;
  endfor;
  fails := 0;
  undefine bq;
  bq_n := 0;
  for s: beat_t do
    fate[s] := F_NONE;
  endfor;
  rested := false;
end;
endruleset;

-- register block
rule "arm stream"
  !armed & !torn & !fenced
==>
begin
  armed := true;
end;

rule "move stream to the other port"
  armed & moves = 0 & !shadow_pending & !torn
==>
begin
  port_shadow := NPORT - 1 - port_act;
  shadow_pending := true;
  moves := 1;
end;

-- module sends on the link
ruleset len: 1..PKT_MAX; mark: boolean do
  rule "module sends bulk beat"
    !m_reset & m_sent < N_BEATS & m_cr_bulk > 0 & (!m_in_pkt | len = 1)
  ==>
  var first: boolean;
  begin
    first := !m_in_pkt;
    if first then
      m_left := len - 1;
    else
      m_left := m_left - 1;
    endif;
    m_in_pkt := m_left > 0;
    m_cr_bulk := m_cr_bulk - 1;
    m_sent := m_sent + 1;

    -- link receiver
    assert first = !rx_in_pkt "malformed flit from a well-behaved module";
    rx_in_pkt := m_in_pkt;
    assert bulk_n < BULK_CR "bulk lane credit overflow from a well-behaved module";
    bulk_q[bulk_n] := accepting();
    bulk_n := bulk_n + 1;
    if accepting() then
      acc := acc + 1;
      if mark & !trig_seen then
        trig_seen := true;
        trig_end := acc + POST;
      endif;
      if trig_seen & acc = trig_end then
        take_barrier(B_STOP, true);
      endif;
    endif;
  endrule;
endruleset;

ruleset k: bar_kind_t do
  rule "module sends barrier flit"
    !m_reset & m_bars < N_MBAR & m_cr_bar > 0
  ==>
  begin
    m_cr_bar := m_cr_bar - 1;
    m_bars := m_bars + 1;
    take_barrier(k, false);
  endrule;
endruleset;

-- a flit without credit or out of framing; the receiver drops it and contains the port
rule "module breaks link protocol"
  m_fault_planned & !m_fault & !m_reset & !fenced
==>
begin
  m_fault := true;
  m_reset := true;
  fenced := true;
  close_valid := true;
  close_at := acc;
  fail_pending();
end;

rule "barrier credit returns"
  r_bar > 0
==>
begin
  r_bar := r_bar - 1;
  m_cr_bar := m_cr_bar + 1;
end;

-- segment stage
rule "segment stage takes bulk beat"
  bulk_n > 0 & !(close_valid & close_at = proc & bulk_q[0])
==>
var a: boolean;
    s: seq_t;
    d: desc_t;
begin
  a := bulk_q[0];
  for i: 0..BULK_CR - 2 do
    if i + 1 < bulk_n then bulk_q[i] := bulk_q[i + 1]; else undefine bulk_q[i]; endif;
  endfor;
  undefine bulk_q[BULK_CR - 1];
  bulk_n := bulk_n - 1;
  -- the bulk credit goes straight back; the barrier class models the return path
  if !m_reset then
    m_cr_bulk := m_cr_bulk + 1;
  endif;

  if a then
    s := proc;
    proc := proc + 1;
    if torn then
      fate[s] := F_LOST;
    elsif s % SEG = 0 then
      -- segment boundary
      seg_bar := false;
      if shadow_pending then
        close_tail_gap();
        port_act := port_shadow;
        undefine port_shadow;
        shadow_pending := false;
      endif;
      if buf_n < BUF then
        close_tail_gap();
        seg_drop := false;
        desc_push(D_DATA, s, SEG = 1);
        buf_write(s);
      else
        seg_drop := true;
        fate[s] := F_DROPPED;
        if tail_open_gap() then
          desc[desc_n - 1].n := desc[desc_n - 1].n + 1;
        else
          desc_push(D_GAP, s, false);
        endif;
      endif;
    elsif seg_drop then
      fate[s] := F_DROPPED;
      if tail_open_gap() then
        desc[desc_n - 1].n := desc[desc_n - 1].n + 1;
      else
        desc_push(D_GAP, s, false);
      endif;
    elsif buf_n < BUF then
      assert tail_open_data() "segment continues without its descriptor";
      desc[desc_n - 1].n := desc[desc_n - 1].n + 1;
      if desc[desc_n - 1].n = SEG then
        desc[desc_n - 1].closed := true;
      endif;
      buf_write(s);
    else
      -- buffer full part way through the segment
      d := desc[desc_n - 1];
      assert d.kind = D_DATA & !d.closed "segment continues without its descriptor";
      assert d.iss = 0 "a beat of a dropped segment was issued";
      for i: 0..SEG - 1 do
        if i < d.n then
          if buf_wp = 0 then buf_wp := BUF - 1; else buf_wp := buf_wp - 1; endif;
          assert buf[buf_wp] = d.start + d.n - 1 - i "dropped beat is not the newest in the buffer";
          undefine buf[buf_wp];
          fate[d.start + i] := F_DROPPED;
        endif;
      endfor;
      buf_n := buf_n - d.n;
      fate[s] := F_DROPPED;
      desc[desc_n - 1].kind := D_GAP;
      desc[desc_n - 1].n := d.n + 1;
      desc[desc_n - 1].closed := seg_bar & BARRIER_CLOSES_GAP;
      seg_bar := false;
      seg_drop := true;
    endif;
  endif;
end;

-- the segment stage reached a barrier's covered position
rule "segment stage closes at barrier"
  close_valid & close_at = proc
==>
begin
  if BARRIER_CLOSES_GAP | stopped | fenced then
    close_tail_gap();
  endif;
  if (stopped | fenced) & tail_open_data() then
    desc[desc_n - 1].closed := true;
  elsif tail_open_data() then
    seg_bar := true;
  endif;
  close_valid := false;
  undefine close_at;
end;

-- memory bridge
ruleset len: 1..BURST do
  rule "bridge issues burst from head descriptor"
    desc_n > 0 & !torn & !failed[desc[0].port] & fl_n[desc[0].port] < INFL &
    ((desc[0].kind = D_DATA & desc[0].n - desc[0].iss >= len) |
     (desc[0].kind = D_GAP & desc[0].closed & len = 1))
  ==>
  var p: port_t;
      d: desc_t;
  begin
    d := desc[0];
    p := d.port;
    assert iss_seq = d.start + d.iss "descriptor issued out of ring order";
    if d.kind = D_DATA then
      for i: 0..BURST - 1 do
        if i < len then
          assert buf[buf_rp] = iss_seq + i "segment buffer returned the wrong beat";
          assert fate[iss_seq + i] = F_BUFFERED "beat written twice or never stored";
          fate[iss_seq + i] := F_ISSUED;
          undefine buf[buf_rp];
          buf_rp := ring_next(buf_rp);
        endif;
      endfor;
      buf_n := buf_n - len;
      fl[p][fl_n[p]].start := iss_seq;
      fl[p][fl_n[p]].len := len;
      iss_seq := iss_seq + len;
      desc[0].iss := d.iss + len;
      if d.iss + len = d.n & d.closed then
        desc_pop();
      endif;
    else
      for s: beat_t do
        if s >= d.start & s < d.start + d.n then
          assert fate[s] = F_DROPPED "gap record covers a beat it does not own";
          fate[s] := F_ISSUED;
        endif;
      endfor;
      fl[p][fl_n[p]].start := d.start;
      fl[p][fl_n[p]].len := d.n;
      iss_seq := iss_seq + d.n;
      desc_pop();
    endif;
    fl_n[p] := fl_n[p] + 1;
  endrule;
endruleset;

rule "bridge retires finished descriptor"
  desc_n > 0 & desc[0].kind = D_DATA & desc[0].closed & desc[0].iss = desc[0].n
==>
begin
  desc_pop();
end;

ruleset p: port_t do
  rule "memory acknowledges oldest write"
    fl_n[p] > 0 & !failed[p]
  ==>
  begin
    for s: beat_t do
      if s >= fl[p][0].start & s < fl[p][0].start + fl[p][0].len then
        assert fate[s] = F_ISSUED "acknowledged write was not outstanding";
        fate[s] := F_ACKED;
      endif;
    endfor;
    for i: 0..INFL - 2 do
      if i + 1 < fl_n[p] then fl[p][i] := fl[p][i + 1]; else undefine fl[p][i]; endif;
    endfor;
    undefine fl[p][INFL - 1];
    fl_n[p] := fl_n[p] - 1;
  endrule;

  -- age timer expiry; responses still owed are drained and dropped
  rule "memory response timeout"
    fl_n[p] > 0 & !failed[p] & fails = 0
  ==>
  begin
    failed[p] := true;
    fails := 1;
    for i: 0..INFL - 1 do
      if i < fl_n[p] then
        for s: beat_t do
          if s >= fl[p][i].start & s < fl[p][i].start + fl[p][i].len then
            fate[s] := F_LOST;
          endif;
        endfor;
      endif;
    endfor;
    undefine fl[p];
    fl_n[p] := 0;
    teardown();
  endrule;
endruleset;

-- barrier unit
rule "barrier unit takes barrier"
  bar_n > 0 & bq_n < BQ
==>
var b: bar_t;
begin
  b := bar_q[0];
  for i: 0..BAR_CR - 1 do
    if i + 1 < bar_n then bar_q[i] := bar_q[i + 1]; else undefine bar_q[i]; endif;
  endfor;
  undefine bar_q[BAR_CR];
  bar_n := bar_n - 1;
  if !b.auto & !m_reset then
    r_bar := r_bar + 1;
  endif;
  if torn | fenced then
    complete(b, false);
  else
    bq[bq_n] := b;
    bq_n := bq_n + 1;
  endif;
end;

rule "barrier completes"
  bq_n > 0 & !torn & floor() >= bq[0].cov
==>
begin
  complete(bq[0], true);
  for i: 0..BQ - 2 do
    if i + 1 < bq_n then bq[i] := bq[i + 1]; else undefine bq[i]; endif;
  endfor;
  undefine bq[BQ - 1];
  bq_n := bq_n - 1;
end;

-- containment of the acquisition port ends once its queues are empty
rule "acquisition port cleared and brought back up"
  fenced & bulk_n = 0 & bar_n = 0 & desc_n = 0 & !close_valid
==>
begin
  fenced := false;
  torn := true;
  m_reset := false;
  m_in_pkt := false;
  m_left := 0;
  rx_in_pkt := false;
  m_cr_bulk := BULK_CR;
  m_cr_bar := BAR_CR;
  r_bar := 0;
end;

-- quiescent end state; it flips a ghost bit so that no deadlock mode counts it
rule "idle"
  !m_reset & m_sent = N_BEATS & m_bars = N_MBAR &
  bulk_n = 0 & bar_n = 0 & bq_n = 0 & r_bar = 0 &
  fl_n[0] = 0 & fl_n[1] = 0 & !close_valid & buf_n = 0 &
  (desc_n = 0 |
   (desc_n = 1 & tail_open_gap() & !stopped & !fenced & !torn) |
   (desc_n = 1 & tail_open_data() & desc[0].iss = desc[0].n))
==>
begin
  assert m_cmpl = nbar "barrier never completed";
  for s: beat_t do
    if s < acc then
      assert fate[s] = F_ACKED | fate[s] = F_LOST |
             (fate[s] = F_DROPPED & desc_n = 1) "accepted beat neither written nor covered";
    else
      assert fate[s] = F_NONE "beat beyond the accepted count has a fate";
    endif;
  endfor;
  rested := !rested;
end;

invariant "bulk credits conserved"
  m_reset | m_cr_bulk + bulk_n = BULK_CR;

invariant "barrier credits conserved"
  m_reset | (m_cr_bar + r_bar + bar_n =
             BAR_CR + (exists i: 0..BAR_CR do i < bar_n & bar_q[i].auto endexists ? 1 : 0));

invariant "sequence counters ordered"
  iss_seq <= proc & proc <= acc;

invariant "buffer count matches stored beats"
  torn | buf_n = stored_beats();

invariant "lost beats only after a memory port failure"
  fails = 1 | forall s: beat_t do fate[s] != F_LOST endforall;

invariant "no success completion after teardown"
  !torn | bq_n = 0;
