-- Column links and flush markers, message level
--
-- Two columns of one core each send records and done markers over credited
-- links of one and two hops into far buffers beside the event builder. Both
-- columns can time out and be resynced, so both can wait for their flush
-- markers at once and the markers can come in in either order. Items carry
-- their true trigger index, and an item on the link or in the far buffer at
-- a resync is marked stale, so a wrong event or a stale pop is an error.

const
  NCOL: 2;
  NTRIG: 3;
  NTAG: 2;
  EOC_DEPTH: 2;              -- far buffer entries and column credits
  QDEPTH: 2;
  HMAX: 2;                   -- hops of the longest link
  TIMEOUTS: 2;
  RESYNCS: 2;

type
  col_t: 0..NCOL-1;
  trig_t: 0..NTRIG-1;
  count_t: 0..NTRIG;
  kind_t: enum { REC, DONE, MARK };
  item_t: record
    kind: kind_t;
    trig: trig_t;
    stale: boolean;
  end;
  queue_t: record
    n: 0..QDEPTH;
    slot: array [0..QDEPTH-1] of item_t;
  end;
  -- the foot register and the hop stages, as one queue
  link_t: record
    n: 0..HMAX+1;
    slot: array [0..HMAX] of item_t;
  end;
  eoc_t: record
    n: 0..EOC_DEPTH;
    slot: array [0..EOC_DEPTH-1] of item_t;
  end;
  bstate_t: enum { B_IDLE, B_COL, B_END };

var
  -- trigger unit
  accepted: count_t;
  closed: count_t;
  held: array [trig_t] of boolean;
  -- columns
  gathered: array [col_t] of count_t;
  queue: array [col_t] of queue_t;
  credits: array [col_t] of 0..EOC_DEPTH;
  link: array [col_t] of link_t;
  eoc: array [col_t] of eoc_t;
  returning: array [col_t] of 0..EOC_DEPTH;
  -- builder
  b: count_t;
  bstate: bstate_t;
  bcol: col_t;
  skip: array [col_t] of 0..NTRIG;
  owe: array [trig_t] of array [col_t] of boolean;
  resync_req: array [col_t] of boolean;
  flushing: array [col_t] of boolean;
  marker_in: array [col_t] of boolean;
  restart_tag: array [col_t] of count_t;
  -- ghost: records made minus records delivered, discarded or dropped
  balance: array [trig_t] of array [col_t] of -2..2;
  timeouts_left: 0..TIMEOUTS;
  resyncs_left: 0..RESYNCS;

function hops(c: col_t): 1..HMAX;
begin
  return c + 1;
end;

procedure push(var q: queue_t; k: kind_t; t: trig_t);
begin
  assert q.n < QDEPTH "core queue overflow";
  q.slot[q.n].kind := k;
  q.slot[q.n].trig := t;
  q.slot[q.n].stale := false;
  q.n := q.n + 1;
end;

procedure queue_pop(c: col_t);
begin
  for i: 0..QDEPTH-2 do
    queue[c].slot[i] := queue[c].slot[i+1];
  end;
  queue[c].n := queue[c].n - 1;
  undefine queue[c].slot[queue[c].n];
end;

procedure link_pop(c: col_t);
begin
  for i: 0..HMAX-1 do
    link[c].slot[i] := link[c].slot[i+1];
  end;
  link[c].n := link[c].n - 1;
  undefine link[c].slot[link[c].n];
end;

-- the builder pops the head of a far buffer, which returns a credit
procedure eoc_pop(c: col_t);
begin
  if eoc[c].slot[0].stale then error "stale item popped after a resync"; endif;
  for i: 0..EOC_DEPTH-2 do
    eoc[c].slot[i] := eoc[c].slot[i+1];
  end;
  eoc[c].n := eoc[c].n - 1;
  undefine eoc[c].slot[eoc[c].n];
  assert returning[c] < EOC_DEPTH "more credits returned than entries";
  returning[c] := returning[c] + 1;
end;

function credits_held(c: col_t): 0..3*EOC_DEPTH+HMAX+1;
var total: 0..3*EOC_DEPTH+HMAX+1;
begin
  total := credits[c] + eoc[c].n + returning[c];
  for i: 0..HMAX do
    if i < link[c].n & link[c].slot[i].kind != MARK then total := total + 1; endif;
  end;
  return total;
end;

function next_for_column(c: col_t): count_t;
begin
  if (bstate = B_COL & bcol <= c) | bstate = B_IDLE then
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

function finished(): boolean;
begin
  return accepted = NTRIG & b = NTRIG & bstate = B_IDLE
    & forall t: trig_t do !held[t] end
    & forall c: col_t do
        queue[c].n = 0 & skip[c] = 0 & credits[c] = EOC_DEPTH & !resync_req[c] & !flushing[c]
      end;
end;

procedure reset_all();
begin
  accepted := 0; closed := 0;
  for t: trig_t do
    held[t] := false;
    for c: col_t do
      owe[t][c] := false; balance[t][c] := 0;
    end;
  end;
  for c: col_t do
    gathered[c] := 0;
    queue[c].n := 0; undefine queue[c].slot;
    credits[c] := EOC_DEPTH; returning[c] := 0;
    link[c].n := 0; undefine link[c].slot;
    eoc[c].n := 0; undefine eoc[c].slot;
    skip[c] := 0; resync_req[c] := false;
    flushing[c] := false; marker_in[c] := false; undefine restart_tag[c];
  end;
  b := 0; bstate := B_IDLE; bcol := 0;
  timeouts_left := TIMEOUTS; resyncs_left := RESYNCS;
end;

startstate "reset"
  reset_all();
end;

-- Trigger unit
-- A trigger waits while the entry of its tag is held, which stands in for
-- the rejection that the readout model covers.
rule "trigger"
  accepted < NTRIG & (accepted < NTAG | !held[accepted - NTAG])
==>
begin
  held[accepted] := true;
  accepted := accepted + 1;
end;

rule "close"
  closed < accepted
==>
begin
  closed := closed + 1;
end;

-- Columns
ruleset c: col_t; hit: boolean do
  rule "gather"
    gathered[c] < closed & queue[c].n + (hit ? 2 : 1) <= QDEPTH
  ==>
  begin
    if hit then
      push(queue[c], REC, gathered[c]);
      balance[gathered[c]][c] := balance[gathered[c]][c] + 1;
    endif;
    push(queue[c], DONE, gathered[c]);
    gathered[c] := gathered[c] + 1;
  end;
end;

ruleset c: col_t do
  rule "into foot"
    queue[c].n > 0 & link[c].n <= hops(c) & credits[c] > 0
  ==>
  begin
    credits[c] := credits[c] - 1;
    link[c].slot[link[c].n] := queue[c].slot[0];
    link[c].n := link[c].n + 1;
    queue_pop(c);
  end;

  -- Links
  -- The stages never stall, because the credits keep room in the far
  -- buffer. With free interleaving they only add delay, so the foot register
  -- and the stages are one queue of their size, and the credit pipe a count.
  rule "into far buffer"
    link[c].n > 0 & link[c].slot[0].kind != MARK
  ==>
  begin
    assert eoc[c].n < EOC_DEPTH "far buffer overflow";
    eoc[c].slot[eoc[c].n] := link[c].slot[0];
    eoc[c].n := eoc[c].n + 1;
    link_pop(c);
  end;

  rule "flush marker arrives"
    link[c].n > 0 & link[c].slot[0].kind = MARK
  ==>
  begin
    assert flushing[c] & !marker_in[c] "flush marker without its resync";
    cover "flush marker discards a record"
      exists i: 0..EOC_DEPTH-1 do i < eoc[c].n & eoc[c].slot[i].kind = REC end;
    cover "flush marker in with an item behind it" link[c].n > 1;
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
    assert returning[c] + eoc[c].n <= EOC_DEPTH "more credits returned than entries";
    returning[c] := returning[c] + eoc[c].n;
    eoc[c].n := 0; undefine eoc[c].slot;
    link_pop(c);
    marker_in[c] := true;
  end;

  rule "credit back at the foot"
    returning[c] > 0
  ==>
  begin
    assert credits[c] < EOC_DEPTH "credit count overflow";
    credits[c] := credits[c] + 1;
    returning[c] := returning[c] - 1;
  end;
end;

-- Builder
rule "start event"
  bstate = B_IDLE & b < accepted
==>
begin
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
    bstate = B_COL & bcol = c & eoc[c].n = 0 & closed > b & timeouts_left > 0 & !flushing[c]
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

  -- The core restarts at the tag the builder expects next and the foot sends
  -- the marker behind every item already on the link.
  rule "resync edge"
    resync_req[c] & link[c].n <= hops(c)
  ==>
  var restart: count_t;
  begin
    restart := next_for_column(c);
    cover "resync with a record on the link"
      exists i: 0..HMAX do i < link[c].n & link[c].slot[i].kind = REC end;
    cover "resync with a credit on its way back" returning[c] > 0;
    cover "resync while the other column waits for its marker" flushing[1 - c];
    for i: 0..QDEPTH-1 do
      if i < queue[c].n & queue[c].slot[i].kind = REC then
        balance[queue[c].slot[i].trig][c] := balance[queue[c].slot[i].trig][c] - 1;
      endif;
    end;
    queue[c].n := 0; undefine queue[c].slot;
    gathered[c] := restart;
    for i: 0..HMAX do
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
  b := b + 1;
  bstate := B_IDLE;
end;

ruleset t: trig_t do
  rule "release"
    held[t] & t < b & forall c: col_t do !owe[t][c] end
  ==>
  begin
    held[t] := false;
  end;
end;

rule "all done"
  finished()
==>
begin
  for t: trig_t do
    for c: col_t do
      if balance[t][c] != 0 then error "record lost or duplicated"; endif;
    end;
  end;
  reset_all();
end;

invariant "credits are conserved"
  forall c: col_t do credits_held(c) = EOC_DEPTH end;

invariant "a marker is on the link only while its column waits"
  forall c: col_t do forall i: 0..HMAX do
    (i < link[c].n & link[c].slot[i].kind = MARK) -> (flushing[c] & !marker_in[c])
  end end;

cover "two columns wait for their flush markers" flushing[0] & flushing[1];

cover "marker of column 0 in while column 1 waits"
  marker_in[0] & flushing[1] & !marker_in[1];

cover "marker of column 1 in while column 0 waits"
  marker_in[1] & flushing[0] & !marker_in[0];
