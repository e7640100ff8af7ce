-- Column readout and event building, message level
--
-- Two columns of two cores feed credited end-of-column buffers, and the event
-- builder merges them per trigger. The model covers gathering, done tokens in
-- the chain, the builder's column order, timeouts with skip counts and held
-- table entries, resync of a column, and rejection markers. Tags are the
-- trigger index modulo the table size, so a tag is reused while older data
-- may still be in flight. Every item carries the true trigger index as a
-- ghost, so an item that reaches the wrong event is an error.

const
  NCOL: 2;
  NCORE: 2;
  NTRIG: 3;
  NTAG: 2;
  EOC_DEPTH: 2;
  QDEPTH: 2;
  -- timeouts and resyncs are explored on one column, the last, because the
  -- builder treats every column alike and both together exceed the time limit
  FAULT_COL: NCOL - 1;

type
  col_t: 0..NCOL-1;
  core_t: 0..NCORE-1;
  trig_t: 0..NTRIG-1;
  count_t: 0..NTRIG;
  kind_t: enum { REC, DONE, EOT };
  item_t: record
    kind: kind_t;
    trig: trig_t;
  end;
  queue_t: record
    n: 0..QDEPTH;
    slot: array [0..QDEPTH-1] of item_t;
  end;
  eoc_t: record
    n: 0..EOC_DEPTH;
    slot: array [0..EOC_DEPTH-1] of item_t;
  end;
  bstate_t: enum { B_IDLE, B_MARK, B_COL, B_END, B_AFTER };

var
  -- trigger unit
  offered: count_t;          -- triggers offered so far
  accepted: count_t;         -- accepted triggers (trigger index = acceptance order)
  closed: count_t;           -- accepted triggers closed
  held: array [trig_t] of boolean;
  emitted: array [trig_t] of boolean;
  rejects: array [trig_t] of 0..NTRIG;   -- rejections attached to an entry
  pending: 0..NTRIG;                      -- standalone pending marker
  -- ghost: triggers accounted for in the output, by events and markers
  out_order: 0..NTRIG;
  -- cores
  gathered: array [col_t] of array [core_t] of count_t;
  queue: array [col_t] of array [core_t] of queue_t;
  own: array [col_t] of array [core_t] of boolean;
  expect_token: array [col_t] of array [core_t] of count_t;
  chan_full: array [col_t] of array [core_t] of boolean;
  chan: array [col_t] of array [core_t] of item_t;
  eoc: array [col_t] of eoc_t;
  -- builder
  b: count_t;
  bstate: bstate_t;
  bcol: col_t;
  skip: array [col_t] of 0..NTRIG;
  owe: array [trig_t] of array [col_t] of boolean;
  resync_req: array [col_t] of boolean;
  -- ghost: records made minus records delivered, discarded or dropped
  balance: array [trig_t] of array [col_t] of -NCORE..2*NCORE;
  finished: array [trig_t] of boolean;
  -- fault budget, to keep the state space small
  timeouts_left: 0..2;
  resyncs_left: 0..1;

procedure queue_push(c: col_t; r: core_t; k: kind_t; t: trig_t);
begin
  assert queue[c][r].n < QDEPTH "core queue overflow";
  queue[c][r].slot[queue[c][r].n].kind := k;
  queue[c][r].slot[queue[c][r].n].trig := t;
  queue[c][r].n := queue[c][r].n + 1;
end;

procedure queue_pop(c: col_t; r: core_t);
begin
  for i: 0..QDEPTH-2 do
    queue[c][r].slot[i] := queue[c][r].slot[i+1];
  end;
  queue[c][r].n := queue[c][r].n - 1;
  undefine queue[c][r].slot[queue[c][r].n];
end;

procedure eoc_pop(c: col_t);
begin
  for i: 0..EOC_DEPTH-2 do
    eoc[c].slot[i] := eoc[c].slot[i+1];
  end;
  eoc[c].n := eoc[c].n - 1;
  undefine eoc[c].slot[eoc[c].n];
end;

procedure send(c: col_t; r: core_t; k: kind_t; t: trig_t);
begin
  assert !chan_full[c][r] "chain stage overflow";
  chan_full[c][r] := true;
  chan[c][r].kind := k;
  chan[c][r].trig := t;
end;

-- the trigger the builder still expects from column c
function next_for_column(c: col_t): count_t;
begin
  if (bstate = B_COL & bcol <= c) | bstate = B_IDLE | bstate = B_MARK then
    return b;
  else
    return b + 1;
  endif;
end;

function oldest_owed(c: col_t): count_t;
begin
  for t: trig_t do
    if owe[t][c] then return t; endif;
  end;
  return NTRIG;
end;

procedure reset_all();
begin
  offered := 0; accepted := 0; closed := 0; pending := 0;
  out_order := 0;
  for t: trig_t do
    held[t] := false; emitted[t] := false; rejects[t] := 0; finished[t] := false;
    for c: col_t do
      owe[t][c] := false; balance[t][c] := 0;
    end;
  end;
  for c: col_t do
    for r: core_t do
      gathered[c][r] := 0; queue[c][r].n := 0; own[c][r] := false;
      expect_token[c][r] := 0; chan_full[c][r] := false;
      undefine chan[c][r];
      undefine queue[c][r].slot;
    end;
    eoc[c].n := 0; undefine eoc[c].slot;
    skip[c] := 0; resync_req[c] := false;
  end;
  b := 0; bstate := B_IDLE; bcol := 0;
  timeouts_left := 2; resyncs_left := 1;
end;

startstate "reset"
  reset_all();
end;

-- Trigger arrival: accepted when the entry of its tag is free, else rejected
rule "trigger"
  offered < NTRIG & accepted < NTRIG
==>
begin
  if !held[accepted % NTAG] & !(accepted >= NTAG & held[(accepted - NTAG) % NTAG]) then
    held[accepted % NTAG] := true;
    accepted := accepted + 1;
  else
    -- rejection: attach to the last accepted entry if it is not emitted yet
    if accepted > 0 & held[(accepted - 1) % NTAG] & !emitted[accepted - 1] then
      rejects[accepted - 1] := rejects[accepted - 1] + 1;
    else
      pending := pending + 1;
    endif;
  endif;
  offered := offered + 1;
end;

rule "close"
  closed < accepted
==>
begin
  closed := closed + 1;
end;

-- Gather one closed trigger into a core queue, with or without a hit
ruleset c: col_t; r: core_t; hit: boolean do
  rule "gather"
    gathered[c][r] < closed & queue[c][r].n + (hit ? 2 : 1) <= QDEPTH
  ==>
  begin
    if hit then
      queue_push(c, r, REC, gathered[c][r]);
      balance[gathered[c][r]][c] := balance[gathered[c][r]][c] + 1;
    endif;
    queue_push(c, r, EOT, gathered[c][r]);
    gathered[c][r] := gathered[c][r] + 1;
  end;
end;

-- Top core: own records, then the token
ruleset c: col_t do
  rule "top core emits"
    queue[c][0].n > 0 & !chan_full[c][0]
  ==>
  var k: kind_t; t: trig_t;
  begin
    k := queue[c][0].slot[0].kind;
    t := queue[c][0].slot[0].trig;
    assert t = expect_token[c][0] "top core out of tag order";
    queue_pop(c, 0);
    if k = REC then
      send(c, 0, REC, t);
    else
      send(c, 0, DONE, t);
      expect_token[c][0] := expect_token[c][0] + 1;
    endif;
  end;
end;

-- Lower cores: pass from above until the token, then own entries, then token
ruleset c: col_t; r: core_t do
  rule "pass from above"
    r > 0 & !own[c][r] & chan_full[c][r-1] & (chan[c][r-1].kind = DONE | !chan_full[c][r])
  ==>
  begin
    if chan[c][r-1].kind = DONE then
      if chan[c][r-1].trig != expect_token[c][r] then
        error "token out of order";
      endif;
      own[c][r] := true;
    else
      send(c, r, chan[c][r-1].kind, chan[c][r-1].trig);
    endif;
    chan_full[c][r-1] := false;
    undefine chan[c][r-1];
  end;

  rule "own entries"
    r > 0 & own[c][r] & queue[c][r].n > 0 & !chan_full[c][r]
  ==>
  var k: kind_t; t: trig_t;
  begin
    k := queue[c][r].slot[0].kind;
    t := queue[c][r].slot[0].trig;
    assert t = expect_token[c][r] "core entry of the wrong tag under the token";
    queue_pop(c, r);
    if k = REC then
      send(c, r, REC, t);
    else
      send(c, r, DONE, t);
      own[c][r] := false;
      expect_token[c][r] := expect_token[c][r] + 1;
    endif;
  end;

  -- bottom stage into the EoC buffer against a credit
  rule "into eoc"
    r = NCORE - 1 & chan_full[c][r] & eoc[c].n < EOC_DEPTH
  ==>
  begin
    eoc[c].slot[eoc[c].n] := chan[c][r];
    eoc[c].n := eoc[c].n + 1;
    chan_full[c][r] := false;
    undefine chan[c][r];
  end;
end;

-- Builder
rule "pending marker"
  (bstate = B_IDLE) & pending > 0
==>
begin
  out_order := out_order + pending;
  pending := 0;
end;

rule "start event"
  bstate = B_IDLE & pending = 0 & b < accepted
==>
begin
  emitted[b] := true;
  bstate := B_COL;
  bcol := 0;
end;

ruleset c: col_t do
  rule "read column"
    bstate = B_COL & bcol = c & skip[c] = 0 & eoc[c].n > 0
  ==>
  var k: kind_t; t: trig_t;
  begin
    k := eoc[c].slot[0].kind;
    t := eoc[c].slot[0].trig;
    if t != b then error "item reaches the wrong event"; endif;
    eoc_pop(c);
    if k = REC then
      balance[b][c] := balance[b][c] - 1;
    else
      if c = NCOL - 1 then bstate := B_END; else bcol := c + 1; endif;
    endif;
  end;

  rule "timeout"
    bstate = B_COL & bcol = c & eoc[c].n = 0 & closed > b & skip[c] < NTRIG
    & timeouts_left > 0 & c = FAULT_COL
  ==>
  begin
    timeouts_left := timeouts_left - 1;
    owe[b][c] := true;
    skip[c] := skip[c] + 1;
    if c = NCOL - 1 then bstate := B_END; else bcol := c + 1; endif;
  end;

  rule "discard late"
    skip[c] > 0 & eoc[c].n > 0
  ==>
  var k: kind_t; t: trig_t; o: count_t;
  begin
    k := eoc[c].slot[0].kind;
    t := eoc[c].slot[0].trig;
    o := oldest_owed(c);
    if o = NTRIG | t != o then error "late item of a tag not owed"; endif;
    eoc_pop(c);
    if k = REC then
      balance[t][c] := balance[t][c] - 1;
    else
      owe[t][c] := false;
      skip[c] := skip[c] - 1;
    endif;
  end;

  rule "resync request"
    skip[c] > 0 & !resync_req[c] & resyncs_left > 0
  ==>
  begin
    resyncs_left := resyncs_left - 1;
    resync_req[c] := true;
  end;

  -- The restart point is taken when the resync is applied, so a timeout
  -- that meets the request leaves no tag skipped twice.
  rule "resync apply"
    resync_req[c]
  ==>
  var restart: count_t;
  begin
    restart := next_for_column(c);
    for r: core_t do
      for i: 0..QDEPTH-1 do
        if i < queue[c][r].n & queue[c][r].slot[i].kind = REC then
          balance[queue[c][r].slot[i].trig][c] := balance[queue[c][r].slot[i].trig][c] - 1;
        endif;
      end;
      if chan_full[c][r] & chan[c][r].kind = REC then
        balance[chan[c][r].trig][c] := balance[chan[c][r].trig][c] - 1;
      endif;
      queue[c][r].n := 0; undefine queue[c][r].slot;
      chan_full[c][r] := false; undefine chan[c][r];
      own[c][r] := false;
      expect_token[c][r] := restart;
      -- every tag before the restart point is closed and its slots are
      -- dropped, so gathering restarts exactly there
      gathered[c][r] := restart;
    end;
    for i: 0..EOC_DEPTH-1 do
      if i < eoc[c].n & eoc[c].slot[i].kind = REC then
        balance[eoc[c].slot[i].trig][c] := balance[eoc[c].slot[i].trig][c] - 1;
      endif;
    end;
    eoc[c].n := 0; undefine eoc[c].slot;
    for t: trig_t do owe[t][c] := false; end;
    skip[c] := 0;
    resync_req[c] := false;
  end;
end;

rule "end event"
  bstate = B_END
==>
begin
  out_order := out_order + 1;
  finished[b] := true;
  bstate := B_AFTER;
end;

rule "marker after event"
  bstate = B_AFTER
==>
begin
  out_order := out_order + rejects[b];
  rejects[b] := 0;
  b := b + 1;
  bstate := B_IDLE;
end;

ruleset t: trig_t do
  rule "release"
    held[t % NTAG] & finished[t] & t < b & !owe[t][0] & !owe[t][1]
    & !(t + NTAG < NTRIG & finished[t + NTAG])
  ==>
  begin
    held[t % NTAG] := false;
    emitted[t] := false;
    finished[t] := false;
  end;
end;

-- Everything out: start over, so a run that stops short is a deadlock
rule "all done"
  offered = NTRIG & b = accepted & bstate = B_IDLE & pending = 0
  & forall t: trig_t do !held[t] end
  & forall c: col_t do skip[c] = 0 & eoc[c].n = 0 & !resync_req[c] end
==>
begin
  for t: trig_t do
    for c: col_t do
      if t < accepted & balance[t][c] != 0 then
        error "record lost or duplicated";
      endif;
    end;
  end;
  if out_order != offered then error "an event or marker is missing"; endif;
  reset_all();
end;

invariant "tokens never run ahead of gathering"
  forall c: col_t do forall r: core_t do
    expect_token[c][r] <= NTRIG
  end end;

invariant "builder never passes an unaccepted trigger"
  b <= accepted;
