const
  -- true truncates every sequence comparison to NARROW_BITS bits
  SEQ_NARROW: false;
  NARROW_BITS: 4;

  SEG: 2;
  BUF: 4;
  BURST: 2;
  NPORT: 2;
  BQ: 2;
  N_FLUSH: 2;
  NDESC: 6;
  -- beats formed but not yet read from the segment buffer
  FORM_LIMIT: BUF - SEG;
  -- distance from the floor to the accepted count while nothing was dropped
  D_MAX: BUF + NPORT * 2 * BURST;
  N_BEATS: SEQ_NARROW ? 11 : 8;
  T_LIMIT: SEQ_NARROW ? 12 : 4;
  MOD: SEQ_NARROW ? 16 : 1;

type
  seq_t: 0..N_BEATS;
  beat_t: 0..N_BEATS - 1;
  port_t: 0..NPORT - 1;
  link_t: enum { L_IDLE, L_BEAT, L_FLUSH, L_MOVE };
  mem_t: enum { M_STALL, M_GO, M_GO_B };
  fate_t: enum { F_NONE, F_STORED, F_DROPPED, F_TAKEN, F_READ, F_WRITTEN, F_ACKED, F_LOST };

  desc_t: record
    gap: boolean;
    start: seq_t;
    n: seq_t;
    iss: seq_t;
    closed: boolean;
    port: port_t;
  end;

  burst_t: record
    gap: boolean;
    start: seq_t;
    len: seq_t;
    sent: 0..BURST;
  end;

  ctx_t: record
    fb_v: boolean;
    fb: burst_t;
    wq_v: boolean;
    wq: burst_t;
    pb_v: boolean;
    pb: burst_t;
    iss: seq_t;
    ack: seq_t;
    timer: 0..T_LIMIT;
    failed: boolean;
  end;

  pipe_t: record
    acc: seq_t;
    seg_drop: boolean;
    seg_bar: boolean;
    dropped_any: boolean;
    port_act: port_t;
    shadow: boolean;
    moved: boolean;
    buf_n: 0..BUF;
    unread: 0..BUF;
    iss_seq: seq_t;
    desc: array [0..NDESC - 1] of desc_t;
    desc_n: 0..NDESC;
    tr_v: boolean;
    tr_cov: seq_t;
    bq: array [0..BQ - 1] of seq_t;
    bq_n: 0..BQ;
    nbar: 0..N_FLUSH;
    ncmpl: 0..N_FLUSH;
    floor_r: seq_t;
    err_r: boolean;
    stream_err: boolean;
    ctx: array [port_t] of ctx_t;
  end;

var
  S: pipe_t;
  fate: array [beat_t] of fate_t;
  rested: boolean;

-- sequence comparisons as the logic makes them
function ge(a: seq_t; b: seq_t): boolean;
begin
  if SEQ_NARROW then
    return ((a % MOD) + MOD - (b % MOD)) % MOD < MOD / 2;
  else
    return a >= b;
  endif;
end;

function ne(a: seq_t; b: seq_t): boolean;
begin
  if SEQ_NARROW then
    return a % MOD != b % MOD;
  else
    return a != b;
  endif;
end;

function floor_of(o: pipe_t; exact: boolean): seq_t;
var f: seq_t;
begin
  f := o.iss_seq;
  for p: port_t do
    if !o.ctx[p].failed then
      if exact then
        if o.ctx[p].iss != o.ctx[p].ack & o.ctx[p].ack < f then
          f := o.ctx[p].ack;
        endif;
      elsif ne(o.ctx[p].iss, o.ctx[p].ack) & !ge(o.ctx[p].ack, f) then
        f := o.ctx[p].ack;
      endif;
    endif;
  endfor;
  return f;
end;

function wbeats(b: burst_t): seq_t;
begin
  if b.gap then return 1; else return b.len; endif;
end;

procedure mark(from: seq_t; len: seq_t; was: fate_t; now: fate_t);
begin
  for s: beat_t do
    if s >= from & s < from + len then
      assert fate[s] = was "beat in an unexpected state";
      fate[s] := now;
    endif;
  endfor;
end;

procedure lose(b: burst_t);
begin
  for s: beat_t do
    if s >= b.start & s < b.start + b.len then
      fate[s] := F_LOST;
    endif;
  endfor;
end;

procedure desc_pop(var x: pipe_t);
begin
  for i: 0..NDESC - 2 do
    if i + 1 < x.desc_n then x.desc[i] := x.desc[i + 1]; else undefine x.desc[i]; endif;
  endfor;
  undefine x.desc[NDESC - 1];
  x.desc_n := x.desc_n - 1;
end;

procedure desc_push(var x: pipe_t; gap: boolean; s: seq_t);
begin
  assert x.desc_n < NDESC "descriptor queue overflow";
  x.desc[x.desc_n].gap := gap;
  x.desc[x.desc_n].start := s;
  x.desc[x.desc_n].n := 1;
  x.desc[x.desc_n].iss := 0;
  x.desc[x.desc_n].closed := !gap & SEG = 1;
  x.desc[x.desc_n].port := x.port_act;
  x.desc_n := x.desc_n + 1;
end;

function tail_open(x: pipe_t; gap: boolean): boolean;
begin
  if x.desc_n = 0 then return false; endif;
  return x.desc[x.desc_n - 1].gap = gap & !x.desc[x.desc_n - 1].closed;
end;

procedure close_tail_gap(var x: pipe_t);
begin
  if tail_open(x, true) then
    x.desc[x.desc_n - 1].closed := true;
  endif;
end;

procedure drop_beat(var x: pipe_t; s: seq_t);
begin
  fate[s] := F_DROPPED;
  x.dropped_any := true;
  if tail_open(x, true) then
    x.desc[x.desc_n - 1].n := x.desc[x.desc_n - 1].n + 1;
  else
    desc_push(x, true, s);
  endif;
end;

-- memory port failure: the stream is torn down, writes that already went out
-- on the other port are still acknowledged
procedure teardown(var x: pipe_t);
begin
  x.stream_err := true;
  for i: 0..NDESC - 1 do
    if i < x.desc_n then
      for s: beat_t do
        if s >= x.desc[i].start + x.desc[i].iss & s < x.desc[i].start + x.desc[i].n then
          fate[s] := F_LOST;
        endif;
      endfor;
    endif;
  endfor;
  undefine x.desc;
  x.desc_n := 0;
  for p: port_t do
    if x.ctx[p].fb_v then lose(x.ctx[p].fb); endif;
    if x.ctx[p].wq_v then lose(x.ctx[p].wq); endif;
    x.ctx[p].fb_v := false;
    undefine x.ctx[p].fb;
    x.ctx[p].wq_v := false;
    undefine x.ctx[p].wq;
    if x.ctx[p].failed then
      if x.ctx[p].pb_v then lose(x.ctx[p].pb); endif;
      x.ctx[p].pb_v := false;
      undefine x.ctx[p].pb;
    endif;
  endfor;
  x.buf_n := 0;
  x.unread := 0;
  x.seg_drop := false;
  x.seg_bar := false;
end;

startstate
begin
  undefine S;
  S.acc := 0;
  S.seg_drop := false;
  S.seg_bar := false;
  S.dropped_any := false;
  S.port_act := 0;
  S.shadow := false;
  S.moved := false;
  S.buf_n := 0;
  S.unread := 0;
  S.iss_seq := 0;
  S.desc_n := 0;
  S.tr_v := false;
  S.bq_n := 0;
  S.nbar := 0;
  S.ncmpl := 0;
  S.floor_r := 0;
  S.err_r := false;
  S.stream_err := false;
  for p: port_t do
    S.ctx[p].fb_v := false;
    S.ctx[p].wq_v := false;
    S.ctx[p].pb_v := false;
    S.ctx[p].iss := 0;
    S.ctx[p].ack := 0;
    S.ctx[p].timer := 0;
    S.ctx[p].failed := false;
  endfor;
  for s: beat_t do
    fate[s] := F_NONE;
  endfor;
  rested := false;
end;

ruleset lk: link_t; m0: mem_t; m1: mem_t do
  rule "clock"
    (lk != L_BEAT | S.acc < N_BEATS) &
    (lk != L_FLUSH | S.nbar < N_FLUSH) &
    (lk != L_MOVE | (!S.moved & !SEQ_NARROW))
  ==>
  var o: pipe_t;
      m: array [port_t] of mem_t;
      d: desc_t;
      b: burst_t;
      s: seq_t;
      len: seq_t;
      older: boolean;
      holds: boolean;
      got_b: boolean;
      fail_now: boolean;
  begin
    o := S;
    m[0] := m0;
    m[1] := m1;
    fail_now := false;

    -- barrier completion from last cycle's floor
    if o.bq_n > 0 then
      if o.err_r | ge(o.floor_r, o.bq[0]) then
        if !o.err_r then
          for t: beat_t do
            if t < o.bq[0] then
              assert fate[t] = F_ACKED "flush completed ahead of an unacknowledged covered write";
            endif;
          endfor;
        endif;
        for i: 0..BQ - 2 do
          if i + 1 < o.bq_n then S.bq[i] := o.bq[i + 1]; else undefine S.bq[i]; endif;
        endfor;
        undefine S.bq[BQ - 1];
        S.bq_n := o.bq_n - 1;
        S.ncmpl := o.ncmpl + 1;
      endif;
    endif;

    -- barrier arrives from the control network
    if o.tr_v then
      assert S.bq_n < BQ "barrier queue overflow";
      S.bq[S.bq_n] := o.tr_cov;
      S.bq_n := S.bq_n + 1;
      S.tr_v := false;
      undefine S.tr_cov;
    endif;

    -- floor register
    S.floor_r := floor_of(o, false);
    S.err_r := o.stream_err;

    for p: port_t do
      got_b := false;

      -- write response, in order per ID
      if o.ctx[p].pb_v & m[p] = M_GO_B & !o.ctx[p].failed then
        b := o.ctx[p].pb;
        mark(b.start, b.len, F_WRITTEN, F_ACKED);
        S.ctx[p].ack := b.start + b.len;
        S.ctx[p].pb_v := false;
        undefine S.ctx[p].pb;
        got_b := true;
      endif;

      -- W beat; the segment buffer is read in formation order
      if o.ctx[p].wq_v & m[p] != M_STALL & !o.ctx[p].failed then
        b := o.ctx[p].wq;
        older := false;
        for q: port_t do
          if q != p & !b.gap then
            if o.ctx[q].fb_v & !o.ctx[q].fb.gap & o.ctx[q].fb.start < b.start then older := true; endif;
            if o.ctx[q].wq_v & !o.ctx[q].wq.gap & o.ctx[q].wq.start < b.start then older := true; endif;
          endif;
        endfor;
        if !older & (b.sent + 1 < wbeats(b) | !o.ctx[p].pb_v) then
          if !b.gap then
            s := b.start + b.sent;
            for t: beat_t do
              if t < s then
                assert fate[t] != F_TAKEN "segment buffer read out of ring order";
              endif;
            endfor;
            mark(s, 1, F_TAKEN, F_READ);
            S.buf_n := S.buf_n - 1;
            S.unread := S.unread - 1;
          endif;
          b.sent := b.sent + 1;
          if b.sent = wbeats(b) then
            mark(b.start, b.len, F_READ, F_WRITTEN);
            S.ctx[p].wq_v := false;
            undefine S.ctx[p].wq;
            S.ctx[p].pb_v := true;
            S.ctx[p].pb := b;
          else
            S.ctx[p].wq := b;
          endif;
        endif;
      endif;

      -- AW dispatch on an egress grant
      if o.ctx[p].fb_v & m[p] != M_STALL & !o.ctx[p].wq_v & !o.ctx[p].failed then
        S.ctx[p].wq_v := true;
        S.ctx[p].wq := o.ctx[p].fb;
        S.ctx[p].fb_v := false;
        undefine S.ctx[p].fb;
      endif;

      -- age timer on the oldest unacknowledged burst
      holds := ne(o.ctx[p].iss, o.ctx[p].ack);
      if !o.ctx[p].failed then
        if !holds | got_b then
          S.ctx[p].timer := 0;
        elsif o.ctx[p].timer + 1 = T_LIMIT then
          S.ctx[p].failed := true;
          S.ctx[p].timer := 0;
          fail_now := true;
        else
          S.ctx[p].timer := o.ctx[p].timer + 1;
        endif;
      endif;

      -- burst formation from the head descriptor
      if o.desc_n > 0 & !o.stream_err then
        d := o.desc[0];
        if d.port = p & !o.ctx[p].fb_v & !o.ctx[p].failed then
          len := 0;
          if d.gap then
            if d.closed then len := d.n; endif;
          elsif d.n - d.iss > 0 then
            len := d.n - d.iss;
            if len > BURST then len := BURST; endif;
            if o.unread + len > FORM_LIMIT then len := 0; endif;
          endif;
          if len > 0 then
            S.ctx[p].fb_v := true;
            S.ctx[p].fb.gap := d.gap;
            S.ctx[p].fb.start := d.start + d.iss;
            S.ctx[p].fb.len := len;
            S.ctx[p].fb.sent := 0;
            assert o.iss_seq = d.start + d.iss "burst formed out of ring order";
            if d.gap then
              mark(d.start, len, F_DROPPED, F_READ);
            else
              mark(d.start + d.iss, len, F_STORED, F_TAKEN);
              S.unread := S.unread + len;
            endif;
            S.iss_seq := o.iss_seq + len;
            if !holds then
              S.ctx[p].ack := d.start + d.iss;
            endif;
            S.ctx[p].iss := d.start + d.iss + len;
            S.desc[0].iss := d.iss + len;
          endif;
          if S.desc[0].closed & S.desc[0].iss = S.desc[0].n then
            desc_pop(S);
          endif;
        endif;
      endif;
    endfor;

    -- link input and segment stage
    if lk = L_BEAT & !o.stream_err then
      s := o.acc;
      S.acc := s + 1;
      if s % SEG = 0 then
        S.seg_bar := false;
        if o.shadow then
          close_tail_gap(S);
          S.port_act := NPORT - 1 - o.port_act;
          S.shadow := false;
        endif;
        if o.buf_n < BUF then
          close_tail_gap(S);
          S.seg_drop := false;
          desc_push(S, false, s);
          S.buf_n := S.buf_n + 1;
          fate[s] := F_STORED;
        else
          S.seg_drop := true;
          drop_beat(S, s);
        endif;
      elsif o.seg_drop then
        drop_beat(S, s);
      elsif o.buf_n < BUF then
        assert tail_open(S, false) "segment continues without its descriptor";
        S.desc[S.desc_n - 1].n := S.desc[S.desc_n - 1].n + 1;
        if S.desc[S.desc_n - 1].n = SEG then
          S.desc[S.desc_n - 1].closed := true;
        endif;
        S.buf_n := S.buf_n + 1;
        fate[s] := F_STORED;
      else
        -- buffer full part way through the segment
        d := S.desc[S.desc_n - 1];
        assert !d.gap & !d.closed "segment continues without its descriptor";
        assert d.iss = 0 "a beat of a dropped segment was formed into a burst";
        mark(d.start, d.n, F_STORED, F_DROPPED);
        fate[s] := F_DROPPED;
        S.dropped_any := true;
        S.buf_n := S.buf_n - d.n;
        S.desc[S.desc_n - 1].gap := true;
        S.desc[S.desc_n - 1].n := d.n + 1;
        S.desc[S.desc_n - 1].closed := o.seg_bar;
        S.seg_bar := false;
        S.seg_drop := true;
      endif;
    elsif lk = L_FLUSH then
      S.tr_v := true;
      S.tr_cov := o.acc;
      S.nbar := o.nbar + 1;
      close_tail_gap(S);
      if tail_open(S, false) then
        S.seg_bar := true;
      endif;
    elsif lk = L_MOVE then
      S.shadow := true;
      S.moved := true;
    endif;

    if fail_now then
      teardown(S);
    endif;
  endrule;
endruleset;

-- end of the input; a ghost bit flips so that a quiescent state with nothing
-- left to complete does not count as a deadlock
rule "rest"
  S.bq_n = 0 & !S.tr_v & S.nbar = N_FLUSH & (S.acc = N_BEATS | S.stream_err) &
  (S.moved | SEQ_NARROW)
==>
begin
  rested := !rested;
end;

invariant "formed beats stay within the limit"
  S.unread <= FORM_LIMIT;

invariant "sequence counters ordered"
  S.iss_seq <= S.acc;

invariant "without drops the floor stays within the buffer and the writes in flight"
  S.dropped_any | S.stream_err | S.acc - floor_of(S, true) <= D_MAX;

invariant "context holds exactly the unacknowledged writes"
  forall p: port_t do
    S.ctx[p].failed | S.ctx[p].iss = S.ctx[p].ack | fate[S.ctx[p].ack] != F_ACKED
  endforall;

liveness "every flush completes"
  S.bq_n = 0 & !S.tr_v;

liveness "every stored beat is written"
  forall s: beat_t do
    fate[s] != F_STORED & fate[s] != F_TAKEN & fate[s] != F_READ & fate[s] != F_WRITTEN
  endforall;
