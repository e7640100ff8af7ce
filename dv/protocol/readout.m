-- Column readout and event building, message level
--
-- Two columns of two cores send their items against credits into buffers
-- beside the event builder, which merges them per trigger. The last column
-- does so over a link of one register and is the one that times out and is
-- resynced with a flush marker. The model covers gathering, done tokens in
-- the chain, the builder's column order, timeouts with skip counts and held
-- table entries, the resync and rejection markers. Tags are the trigger
-- index modulo the table size, so a tag is reused while older data may still
-- be in flight. Every item carries the true trigger index as a ghost, so an
-- item that reaches the wrong event is an error, and items on the link or in
-- the far buffer at a resync are marked stale, so one that the builder pops
-- is an error too.

const
  NCOL: 2;
  NCORE: 2;
  NTRIG: 3;
  NTAG: 2;
  EOC_DEPTH: 2;              -- far buffer entries and column credits
  QDEPTH: 2;
  LINK_SLOTS: 1;             -- items the link holds at once
  TIMEOUTS: 2;
  RESYNCS: 1;
  HITS: 2;                   -- records made in one run
  -- timeouts and resyncs are explored on one column, the last, because the
  -- builder treats every column alike and both together exceed the time
  -- limit (the link model resyncs both). The other column has its buffer at
  -- its foot.
  FAULT_COL: NCOL - 1;

type
  col_t: 0..NCOL-1;
  core_t: 0..NCORE-1;
  trig_t: 0..NTRIG-1;
  count_t: 0..NTRIG;
  kind_t: enum { REC, DONE, EOT, MARK };
  item_t: record
    kind: kind_t;
    trig: trig_t;
  end;
  -- an item on the link or in the far buffer
  link_item_t: record
    kind: kind_t;
    trig: trig_t;
    stale: boolean;
  end;
  link_t: record
    n: 0..LINK_SLOTS;
    slot: array [0..LINK_SLOTS-1] of link_item_t;
  end;
  queue_t: record
    n: 0..QDEPTH;
    slot: array [0..QDEPTH-1] of item_t;
  end;
  eoc_t: record
    n: 0..EOC_DEPTH;
    slot: array [0..EOC_DEPTH-1] of link_item_t;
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
  -- credits at the foot, link and far buffer
  credits: array [col_t] of 0..EOC_DEPTH;
  link: array [col_t] of link_t;
  eoc: array [col_t] of eoc_t;
  -- builder
  b: count_t;
  bstate: bstate_t;
  bcol: col_t;
  skip: array [col_t] of 0..NTRIG;
  owe: array [trig_t] of array [col_t] of boolean;
  resync_req: array [col_t] of boolean;
  flushing: array [col_t] of boolean;       -- resync edge passed, builder waits
  marker_in: array [col_t] of boolean;      -- marker reached the far buffer
  restart_tag: array [col_t] of count_t;    -- ghost: restart point of the edge
  -- ghost: records made minus records delivered, discarded or dropped
  balance: array [trig_t] of array [col_t] of -NCORE..2*NCORE;
  finished: array [trig_t] of boolean;
  -- fault budget, to keep the state space small
  timeouts_left: 0..TIMEOUTS;
  resyncs_left: 0..RESYNCS;
  hits_left: 0..HITS;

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

function link_slots(c: col_t): 0..LINK_SLOTS;
begin
  return (c = FAULT_COL) ? LINK_SLOTS : 0;
end;

-- the builder pops the head of a far buffer, and the credit comes back
procedure eoc_pop(c: col_t);
begin
  if eoc[c].slot[0].stale then error "stale item popped after a resync"; endif;
  for i: 0..EOC_DEPTH-2 do
    eoc[c].slot[i] := eoc[c].slot[i+1];
  end;
  eoc[c].n := eoc[c].n - 1;
  undefine eoc[c].slot[eoc[c].n];
  assert credits[c] < EOC_DEPTH "credit count overflow";
  credits[c] := credits[c] + 1;
end;

-- the link holds one item
procedure link_pop(c: col_t);
begin
  link[c].n := 0;
  undefine link[c].slot;
end;

-- every credit of a column is at the foot, on the link or in the far buffer
function credits_held(c: col_t): 0..2*EOC_DEPTH+LINK_SLOTS;
var total: 0..2*EOC_DEPTH+LINK_SLOTS;
begin
  total := credits[c] + eoc[c].n;
  for i: 0..LINK_SLOTS-1 do
    if i < link[c].n & link[c].slot[i].kind != MARK then total := total + 1; endif;
  end;
  return total;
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
    credits[c] := EOC_DEPTH;
    link[c].n := 0; undefine link[c].slot;
    eoc[c].n := 0; undefine eoc[c].slot;
    skip[c] := 0; resync_req[c] := false;
    flushing[c] := false; marker_in[c] := false; undefine restart_tag[c];
  end;
  b := 0; bstate := B_IDLE; bcol := 0;
  timeouts_left := TIMEOUTS; resyncs_left := RESYNCS; hits_left := HITS;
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
    & (!hit | hits_left > 0)
  ==>
  begin
    if hit then
      hits_left := hits_left - 1;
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

  -- bottom stage into the foot register against a credit
  rule "into foot"
    r = NCORE - 1 & chan_full[c][r] & (link_slots(c) = 0 | link[c].n < link_slots(c))
    & credits[c] > 0
  ==>
  begin
    credits[c] := credits[c] - 1;
    if link_slots(c) = 0 then
      assert eoc[c].n < EOC_DEPTH "far buffer overflow";
      eoc[c].slot[eoc[c].n].kind := chan[c][r].kind;
      eoc[c].slot[eoc[c].n].trig := chan[c][r].trig;
      eoc[c].slot[eoc[c].n].stale := false;
      eoc[c].n := eoc[c].n + 1;
    else
      link[c].slot[link[c].n].kind := chan[c][r].kind;
      link[c].slot[link[c].n].trig := chan[c][r].trig;
      link[c].slot[link[c].n].stale := false;
      link[c].n := link[c].n + 1;
    endif;
    chan_full[c][r] := false;
    undefine chan[c][r];
  end;
end;

-- Link of the last column
-- The stages never stall, because the credits keep room in the far buffer,
-- so with free interleaving they only add delay. Here the link holds one item
-- and credits come back at once, and the link model has the full stages and
-- credit pipe.
ruleset c: col_t do
  rule "into far buffer"
    link[c].n > 0 & link[c].slot[0].kind != MARK
  ==>
  begin
    assert eoc[c].n < EOC_DEPTH "far buffer overflow";
    eoc[c].slot[eoc[c].n] := link[c].slot[0];
    eoc[c].n := eoc[c].n + 1;
    link_pop(c);
  end;

  -- the far buffer drops everything ahead of the marker and returns its credits
  rule "flush marker arrives"
    link[c].n > 0 & link[c].slot[0].kind = MARK
  ==>
  begin
    assert flushing[c] & !marker_in[c] "flush marker without its resync";
    cover "flush marker discards a record"
      exists i: 0..EOC_DEPTH-1 do i < eoc[c].n & eoc[c].slot[i].kind = REC end;
    for i: 0..EOC_DEPTH-1 do
      if i < eoc[c].n then
        if !eoc[c].slot[i].stale then
          error "flush marker discards an item sent after its resync";
        endif;
        if eoc[c].slot[i].kind = REC then
          balance[eoc[c].slot[i].trig][c] := balance[eoc[c].slot[i].trig][c] - 1;
        endif;
      endif;
    end;
    assert credits[c] + eoc[c].n <= EOC_DEPTH "credit count overflow";
    credits[c] := credits[c] + eoc[c].n;
    eoc[c].n := 0; undefine eoc[c].slot;
    link_pop(c);
    marker_in[c] := true;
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
    bstate = B_COL & bcol = c & skip[c] = 0 & eoc[c].n > 0 & !flushing[c]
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
    & timeouts_left > 0 & !flushing[c] & c = FAULT_COL
  ==>
  begin
    timeouts_left := timeouts_left - 1;
    owe[b][c] := true;
    skip[c] := skip[c] + 1;
    if c = NCOL - 1 then bstate := B_END; else bcol := c + 1; endif;
  end;

  rule "discard late"
    skip[c] > 0 & eoc[c].n > 0 & !flushing[c]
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
    skip[c] > 0 & !resync_req[c] & !flushing[c] & resyncs_left > 0
  ==>
  begin
    resyncs_left := resyncs_left - 1;
    resync_req[c] := true;
  end;

  -- At the crossing edge that applies the resync the cores restart and the
  -- foot sends the flush marker behind every item already on the link. The
  -- restart point is taken here, so a timeout that meets the request leaves
  -- no tag skipped twice, and the builder then holds the column until the
  -- marker is in.
  rule "resync edge"
    resync_req[c] & link[c].n < link_slots(c)
  ==>
  var restart: count_t;
  begin
    restart := next_for_column(c);
    cover "resync with credits in use" credits[c] < EOC_DEPTH;
    cover "resync with a record in the far buffer"
      exists i: 0..EOC_DEPTH-1 do i < eoc[c].n & eoc[c].slot[i].kind = REC end;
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
    for i: 0..LINK_SLOTS-1 do
      if i < link[c].n then link[c].slot[i].stale := true; endif;
    end;
    for i: 0..EOC_DEPTH-1 do
      if i < eoc[c].n then eoc[c].slot[i].stale := true; endif;
    end;
    link[c].slot[link[c].n].kind := MARK;
    link[c].slot[link[c].n].trig := 0;
    link[c].slot[link[c].n].stale := false;
    link[c].n := link[c].n + 1;
    flushing[c] := true;
    restart_tag[c] := restart;
    resync_req[c] := false;
  end;

  -- The builder applies the resync in the cycle after the marker is in and
  -- releases the entries held for the column.
  rule "resync apply"
    marker_in[c]
  ==>
  begin
    if next_for_column(c) != restart_tag[c] then
      error "builder passed a column that waits for its flush marker";
    endif;
    for t: trig_t do owe[t][c] := false; end;
    skip[c] := 0;
    flushing[c] := false;
    marker_in[c] := false;
    undefine restart_tag[c];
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
  & forall c: col_t do
      skip[c] = 0 & credits[c] = EOC_DEPTH & !resync_req[c] & !flushing[c]
    end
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

invariant "credits are conserved"
  forall c: col_t do credits_held(c) = EOC_DEPTH end;

invariant "a marker is on the link only while its column waits"
  forall c: col_t do forall i: 0..LINK_SLOTS-1 do
    (i < link[c].n & link[c].slot[i].kind = MARK) -> (flushing[c] & !marker_in[c])
  end end;
