-- Region slots and the core gather engine, cycle level
--
-- One region of a core, with its slots, sees the crossing broadcast at each
-- crossing edge: allocation of leading edges, the decision, flush and tag
-- close. Between edges the core runs a few cycles of its own clock, gathers
-- matched slots into its queue tag by tag and holds its slot updates as
-- pending until the next edge. Leading edges, accepted triggers and queue
-- stalls are free choices. Ghost state follows every hit by its age and by
-- the true index of each trigger that selects it, so a wrong decision, a
-- missed or repeated gather, or a slot that is never read out is an error.

const
  NSLOT: 2;              -- slots of the region
  NTAG: 4;               -- trigger table entries (tag modulo)
  GMOD: 8;               -- ghost trigger index modulo, twice the tags
  WMAX: 2;               -- largest window
  LAT: 1;                -- latency in crossings
  DDEC: 1;               -- decision delay after the last window crossing
  SMOD: 4;               -- stamp modulo, above LAT + WMAX - 1 + DDEC
  CPC: 3;                -- core cycles per crossing
  QDEPTH: 2;             -- core queue entries

type
  slot_index_t: 0..NSLOT-1;
  tag_t: 0..NTAG-1;
  ghost_t: 0..GMOD-1;
  count_t: 0..WMAX;
  stamp_t: 0..SMOD-1;
  age_t: 0..SMOD;
  phase_t: 0..CPC-1;
  slot_state_t: enum { FREE, WAITING, MATCHED };
  slot_t: record
    state: slot_state_t;
    stamp: stamp_t;
    first: tag_t;
    count: count_t;
    -- ghost: crossings since the leading edge, and the run of true trigger
    -- indices that select the hit with how many of them have been gathered
    age: age_t;
    gfirst: ghost_t;
    gcount: count_t;
    gdone: count_t;
  end;

var
  -- time base and broadcast
  window: 1..WMAX;
  phase: phase_t;
  stamp: stamp_t;
  accepted_at: array [0..WMAX-1] of boolean;  -- [0] this crossing, [1] the one before
  next_tag: tag_t;
  held: array [tag_t] of boolean;
  settle: 0..SMOD;
  -- region
  slot: array [slot_index_t] of slot_t;
  -- core
  pending: array [slot_index_t] of count_t;
  gather_tag: tag_t;
  closed_count: 0..NTAG;     -- tags closed and not yet passed by the gather
  queue_count: 0..QDEPTH;
  -- ghost: trigger indices of the next acceptance and of the tag in gather
  gnext: ghost_t;
  ggather: ghost_t;
  gbacklog: 0..NTAG;

function delay(): age_t;
begin
  return LAT + window - 1 + DDEC;
end;

function effective_count(s: slot_index_t): count_t;
begin
  if slot[s].state = MATCHED & pending[s] < slot[s].count then
    return slot[s].count - pending[s];
  else
    return 0;
  endif;
end;

function effective_first(s: slot_index_t): tag_t;
begin
  return (slot[s].first + pending[s]) % NTAG;
end;

function core_awake(): boolean;
begin
  return queue_count > 0
    | closed_count > 0
    | exists s: slot_index_t do effective_count(s) > 0 | pending[s] > 0 end;
end;

procedure free_slot(s: slot_index_t);
begin
  slot[s].state := FREE;
  undefine slot[s].stamp;
  undefine slot[s].first;
  undefine slot[s].count;
  undefine slot[s].age;
  undefine slot[s].gfirst;
  undefine slot[s].gcount;
  undefine slot[s].gdone;
end;

procedure reset_all(w: count_t);
begin
  window := w;
  phase := 0;
  stamp := 0;
  for i: 0..WMAX-1 do
    accepted_at[i] := false;
  end;
  next_tag := 0;
  for t: tag_t do
    held[t] := false;
  end;
  settle := 0;
  for s: slot_index_t do
    free_slot(s);
    pending[s] := 0;
  end;
  gather_tag := 0;
  closed_count := 0;
  queue_count := 0;
  gnext := 0;
  ggather := 0;
  gbacklog := 0;
end;

-- One core cycle: gather one matched slot of the current tag, or close the
-- tag with its end-of-tag entry when none is left. The chain takes the queue
-- head when ready.
procedure core_cycle(ready: boolean);
var
  found: boolean;
  pick: slot_index_t;
begin
  if !core_awake() then
    return;
  endif;

  -- gather
  cover "gather stalled by a full queue" closed_count > 0 & queue_count = QDEPTH;
  if closed_count > 0 & queue_count < QDEPTH then
    assert gbacklog > 0 "gather of a tag that has not closed";
    found := false;
    for s: slot_index_t do
      if !found & effective_count(s) > 0 & effective_first(s) = gather_tag then
        found := true;
        pick := s;
      endif;
    end;
    if found then
      assert slot[pick].gdone < slot[pick].gcount
        & (slot[pick].gfirst + slot[pick].gdone) % GMOD = ggather
        "slot gathered for a tag outside its run";
      slot[pick].gdone := slot[pick].gdone + 1;
      pending[pick] := pending[pick] + 1;
      cover "slot gathered for two tags between edges" pending[pick] = WMAX;
      queue_count := queue_count + 1;
    else
      for s: slot_index_t do
        if slot[s].state = MATCHED then
          assert !(slot[s].gdone < slot[s].gcount
                   & (slot[s].gfirst + slot[s].gdone) % GMOD = ggather)
            "slot missed by the gather of its tag";
        endif;
      end;
      assert held[gather_tag] "end of a tag that is not held";
      held[gather_tag] := false;
      gather_tag := (gather_tag + 1) % NTAG;
      closed_count := closed_count - 1;
      queue_count := queue_count + 1;
      ggather := (ggather + 1) % GMOD;
      gbacklog := gbacklog - 1;
    endif;
  endif;

  -- chain
  if ready & queue_count > 0 then
    queue_count := queue_count - 1;
  endif;
end;

function can_accept(): boolean;
begin
  return settle = 0 & !held[next_tag];
end;

function can_flush(): boolean;
begin
  return forall t: tag_t do !held[t] end;
end;

ruleset w: 1..WMAX do
  startstate "reset"
    reset_all(w);
  end;
end;

ruleset ready: boolean do
  rule "core cycle"
    phase < CPC - 1
  ==>
  begin
    core_cycle(ready);
    phase := phase + 1;
  end;
end;

-- The last core cycle of a crossing ends at the crossing edge. Its gather
-- sees the region before the edge, and its update waits for the next edge.
ruleset hit: boolean; trigger: boolean; flush: boolean; ready: boolean do
  rule "crossing edge"
    phase = CPC - 1
    & (!trigger | can_accept())
    & (!flush | (can_flush() & !trigger))
  ==>
  var
    applied: array [slot_index_t] of count_t;
    count: count_t;
    first: tag_t;
    decide: stamp_t;
    placed: boolean;
    freed: array [slot_index_t] of boolean;
  begin
    for s: slot_index_t do
      freed[s] := false;
    end;

    for s: slot_index_t do
      applied[s] := pending[s];
    end;
    core_cycle(ready);
    cover "gather in the edge cycle held for the next edge"
      exists s: slot_index_t do pending[s] > applied[s] end;
    for s: slot_index_t do
      pending[s] := pending[s] - applied[s];
    end;

    -- apply the updates held since the last edge
    for s: slot_index_t do
      if applied[s] > 0 then
        assert slot[s].state = MATCHED "update of a slot that is not matched";
        if applied[s] >= slot[s].count then
          assert slot[s].gdone = slot[s].gcount "slot freed before its last tag";
          free_slot(s);
          freed[s] := true;
        else
          slot[s].first := (slot[s].first + applied[s]) % NTAG;
          slot[s].count := slot[s].count - applied[s];
        endif;
      endif;
    end;

    for s: slot_index_t do
      if slot[s].state = WAITING then
        slot[s].age := slot[s].age + 1;
      endif;
    end;

    -- trigger for crossing c - DDEC, selecting stamps c - delay to
    -- c - delay + window - 1
    accepted_at[1] := accepted_at[0];
    accepted_at[0] := trigger;
    if trigger then
      held[next_tag] := true;
      for s: slot_index_t do
        if slot[s].state = WAITING
           & slot[s].age + window > delay() & slot[s].age <= delay() then
          if slot[s].gcount = 0 then
            slot[s].gfirst := gnext;
          endif;
          slot[s].gcount := slot[s].gcount + 1;
        endif;
      end;
      next_tag := (next_tag + 1) % NTAG;
      gnext := (gnext + 1) % GMOD;
    endif;

    -- flush of undecided slots
    if flush then
      cover "flush frees a waiting slot"
        exists s: slot_index_t do slot[s].state = WAITING end;
      for s: slot_index_t do
        if slot[s].state = WAITING then
          assert slot[s].gcount = 0 "flush dropped a selected hit";
          free_slot(s);
        endif;
      end;
      settle := delay() - 1;
    elsif settle > 0 then
      settle := settle - 1;
    endif;

    -- decision
    count := 0;
    for i: 0..WMAX-1 do
      if i < window & accepted_at[i] then
        count := count + 1;
      endif;
    end;
    first := (next_tag + NTAG - count) % NTAG;
    decide := (stamp + SMOD - delay()) % SMOD;
    for s: slot_index_t do
      if slot[s].state = WAITING & slot[s].stamp = decide then
        assert slot[s].age = delay() "slot decided at the wrong crossing";
        assert slot[s].gcount = count "decision with the wrong trigger count";
        if count = 0 then
          free_slot(s);
          freed[s] := true;
        else
          assert slot[s].gfirst % NTAG = first "decision with the wrong first tag";
          cover "slot matched for the whole window" count = WMAX;
          slot[s].state := MATCHED;
          slot[s].first := first;
          slot[s].count := count;
          undefine slot[s].stamp;
          undefine slot[s].age;
        endif;
      endif;
    end;
    for s: slot_index_t do
      assert !(slot[s].state = WAITING & slot[s].age >= delay())
        "slot left undecided";
    end;

    -- close of the oldest trigger of the window
    if accepted_at[window - 1] then
      closed_count := closed_count + 1;
      gbacklog := gbacklog + 1;
    endif;

    -- allocation of the lowest free slot
    if hit then
      placed := false;
      for s: slot_index_t do
        if !placed & slot[s].state = FREE then
          assert pending[s] = 0 "slot allocated with an update pending";
          cover "slot freed at this edge taken by a leading edge" freed[s];
          placed := true;
          slot[s].state := WAITING;
          slot[s].stamp := stamp;
          slot[s].age := 0;
          slot[s].gcount := 0;
          slot[s].gdone := 0;
        endif;
      end;
      cover "leading edge lost" !placed;
    endif;

    stamp := (stamp + 1) % SMOD;
    phase := 0;
  end;
end;

invariant "pending updates only on matched slots, within the run"
  forall s: slot_index_t do
    (slot[s].state = MATCHED -> pending[s] <= slot[s].count)
    & (slot[s].state != MATCHED -> pending[s] = 0)
  end;

invariant "a matched slot keeps its trigger run"
  forall s: slot_index_t do
    slot[s].state = MATCHED ->
      (slot[s].count = slot[s].gcount - slot[s].gdone + pending[s]
       & slot[s].first = (slot[s].gfirst + slot[s].gdone + NTAG - pending[s]) % NTAG)
  end;

-- From every state the environment can stop and let the core drain, so a
-- matched slot that is never read out, or a gather that hangs, fails here.
liveness "everything drains"
  queue_count = 0 & gbacklog = 0
  & forall s: slot_index_t do slot[s].state != MATCHED & pending[s] = 0 end;

cover "table full" forall t: tag_t do held[t] end;

cover "every tag closed and waiting for the gather" gbacklog = NTAG;
