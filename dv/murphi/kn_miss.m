-- Miss path of one bucket-cache set and its memory port, message level

const
  CONTEXT_COUNT: 1;
  WALK_COUNT: 1;
  LINE_COUNT: 2;
  WAY_COUNT: 2;
  MSHR_COUNT: 1;
  ID_COUNT: 2;
  ID_DEPTH: 2;
  OWNER_COUNT: CONTEXT_COUNT + WALK_COUNT;
  SLOT_COUNT: 2 * CONTEXT_COUNT + WALK_COUNT;

type
  owner_t: 0..OWNER_COUNT - 1;
  slot_t: 0..SLOT_COUNT - 1;
  line_t: 0..LINE_COUNT - 1;
  way_t: 0..WAY_COUNT - 1;
  mshr_t: 0..MSHR_COUNT - 1;
  id_t: 0..ID_COUNT - 1;
  depth_t: 0..ID_DEPTH - 1;
  count_t: 0..ID_DEPTH;

  slot_state_t: enum {
    SLOT_IDLE,
    SLOT_LOOKUP,
    SLOT_CHAINED,
    SLOT_DIRECT_REQ,
    SLOT_DIRECT,
    SLOT_DONE
  };

  mshr_state_t: enum {
    MSHR_FREE,
    MSHR_REQ,
    MSHR_READ,
    MSHR_FILL
  };

  slot_rec: record
    state: slot_state_t;
    line: line_t;
    failed: boolean;
    next: slot_t;
    -- ghost: toggles on every request from this slot
    generation: boolean;
  end;

  owner_rec: record
    busy: boolean;
    aborted: boolean;
  end;

  mshr_rec: record
    state: mshr_state_t;
    line: line_t;
    head: slot_t;
  end;

  dest_rec: record
    to_mshr: boolean;
    mshr: mshr_t;
    slot: slot_t;
    generation: boolean;
    line: line_t;
  end;

  id_rec: record
    count: count_t;
    queue: array [depth_t] of dest_rec;
  end;

var
  owner: array [owner_t] of owner_rec;
  slot: array [slot_t] of slot_rec;
  way_valid: array [way_t] of boolean;
  way_tag: array [way_t] of line_t;
  mshr: array [mshr_t] of mshr_rec;
  port: array [id_t] of id_rec;

  -- R channel beat on offer
  r_valid: boolean;
  r_id: id_t;
  r_error: boolean;

  -- fill queue, one entry
  fill_valid: boolean;
  fill_started: boolean;
  fill_mshr: mshr_t;
  fill_line: line_t;
  fill_error: boolean;
  fill_cursor: slot_t;

-- Slot map

function owner_of(s: slot_t): owner_t;
begin
  if s < 2 * CONTEXT_COUNT then
    return s / 2;
  end;
  return CONTEXT_COUNT + s - 2 * CONTEXT_COUNT;
end;

function is_context(o: owner_t): boolean;
begin
  return o < CONTEXT_COUNT;
end;

-- A context's slots are half 0 and half 1; a one-bucket step uses half 1
function last_slot(o: owner_t): slot_t;
begin
  if is_context(o) then
    return 2 * o + 1;
  end;
  return 2 * CONTEXT_COUNT + o - CONTEXT_COUNT;
end;

function owner_idle(o: owner_t): boolean;
begin
  return forall s: slot_t do owner_of(s) != o | slot[s].state = SLOT_IDLE end;
end;

function owner_settled(o: owner_t): boolean;
begin
  return (forall s: slot_t do
            owner_of(s) != o | slot[s].state = SLOT_IDLE | slot[s].state = SLOT_DONE
          end)
       & (exists s: slot_t do owner_of(s) = o & slot[s].state = SLOT_DONE end);
end;

function cached(l: line_t): boolean;
begin
  return exists w: way_t do way_valid[w] & way_tag[w] = l end;
end;

-- Requests and responses

procedure request(s: slot_t; l: line_t);
begin
  assert slot[s].state = SLOT_IDLE "request from a busy slot";
  slot[s].state := SLOT_LOOKUP;
  slot[s].line := l;
  slot[s].generation := !slot[s].generation;
end;

procedure respond(s: slot_t; l: line_t; e: boolean; g: boolean; from_fill: boolean);
begin
  if from_fill then
    assert slot[s].state = SLOT_CHAINED "fill response reaches a slot that is not chained";
  else
    assert slot[s].state = SLOT_DIRECT "direct response reaches a slot without a direct read";
  end;
  assert slot[s].generation = g "response reaches a reused slot";
  assert slot[s].line = l "response carries the wrong line";
  slot[s].state := SLOT_DONE;
  slot[s].failed := e;
end;

procedure release_slot(s: slot_t);
begin
  slot[s].state := SLOT_IDLE;
  undefine slot[s].line;
  undefine slot[s].failed;
  undefine slot[s].next;
end;

procedure free_owner(o: owner_t);
begin
  owner[o].busy := false;
  owner[o].aborted := false;
end;

-- Requesters

ruleset o: owner_t; a: line_t do
  rule "one-bucket step"
    owner_idle(o) & !owner[o].aborted
  ==>
  begin
    owner[o].busy := true;
    request(last_slot(o), a);
  end;
end;

ruleset o: owner_t; a: line_t; b: line_t do
  rule "two-bucket step"
    is_context(o) & a != b & owner_idle(o) & !owner[o].aborted
  ==>
  begin
    owner[o].busy := true;
    request(last_slot(o) - 1, a);
    request(last_slot(o), b);
  end;
end;

ruleset o: owner_t do
  rule "abort"
    owner[o].busy & !owner[o].aborted
  ==>
  begin
    owner[o].aborted := true;
  end;

  rule "aborted owner stops at its next event"
    owner[o].busy & owner[o].aborted & owner_idle(o)
  ==>
  begin
    free_owner(o);
  end;

  -- A step ends only when every one of its reads has answered, even after an
  -- error on one half, so a late response never finds the slot reused.
  rule "step ends, owner finishes"
    owner_settled(o)
  ==>
  begin
    for s: slot_t do
      if owner_of(s) = o & slot[s].state = SLOT_DONE then
        release_slot(s);
      end;
    end;
    free_owner(o);
  end;

  rule "step ends, owner goes on"
    owner_settled(o) & !owner[o].aborted
    & (forall s: slot_t do owner_of(s) != o | slot[s].state != SLOT_DONE | !slot[s].failed end)
  ==>
  begin
    for s: slot_t do
      if owner_of(s) = o & slot[s].state = SLOT_DONE then
        release_slot(s);
      end;
    end;
  end;
end;

-- Cache lookup

ruleset s: slot_t do
  rule "lookup"
    slot[s].state = SLOT_LOOKUP
  ==>
  var
    merged: boolean;
    allocated: boolean;
  begin
    if cached(slot[s].line) then
      slot[s].state := SLOT_DONE;
      slot[s].failed := false;
    else
      merged := false;
      for m: mshr_t do
        if !merged & mshr[m].state != MSHR_FREE & mshr[m].line = slot[s].line then
          slot[s].next := mshr[m].head;
          mshr[m].head := s;
          slot[s].state := SLOT_CHAINED;
          merged := true;
        end;
      end;
      allocated := false;
      for m: mshr_t do
        if !merged & !allocated & mshr[m].state = MSHR_FREE then
          mshr[m].state := MSHR_REQ;
          mshr[m].line := slot[s].line;
          mshr[m].head := s;
          undefine slot[s].next;
          slot[s].state := SLOT_CHAINED;
          allocated := true;
        end;
      end;
      if !merged & !allocated then
        slot[s].state := SLOT_DIRECT_REQ;
      end;
    end;
  end;
end;

-- Port: ID allocation and AR issue

ruleset i: id_t; m: mshr_t do
  rule "AR for an MSHR"
    mshr[m].state = MSHR_REQ & port[i].count < ID_DEPTH
  ==>
  begin
    alias d: port[i].queue[port[i].count] do
      d.to_mshr := true;
      d.mshr := m;
      undefine d.slot;
      undefine d.generation;
      d.line := mshr[m].line;
    end;
    port[i].count := port[i].count + 1;
    mshr[m].state := MSHR_READ;
  end;
end;

ruleset i: id_t; s: slot_t do
  rule "AR for a direct read"
    slot[s].state = SLOT_DIRECT_REQ & port[i].count < ID_DEPTH
  ==>
  begin
    alias d: port[i].queue[port[i].count] do
      d.to_mshr := false;
      undefine d.mshr;
      d.slot := s;
      d.generation := slot[s].generation;
      d.line := slot[s].line;
    end;
    port[i].count := port[i].count + 1;
    slot[s].state := SLOT_DIRECT;
  end;
end;

-- Memory returns: any ID, oldest read of that ID first

ruleset i: id_t; e: boolean do
  rule "R beat offered"
    !r_valid & port[i].count > 0
  ==>
  begin
    r_valid := true;
    r_id := i;
    r_error := e;
  end;
end;

rule "R beat accepted"
  r_valid
  & (!port[r_id].queue[0].to_mshr | !fill_valid)
==>
var
  d: dest_rec;
begin
  d := port[r_id].queue[0];
  for k: depth_t do
    if k < ID_DEPTH - 1 then
      port[r_id].queue[k] := port[r_id].queue[k + 1];
    end;
  end;
  undefine port[r_id].queue[ID_DEPTH - 1];
  port[r_id].count := port[r_id].count - 1;

  if d.to_mshr then
    assert mshr[d.mshr].state = MSHR_READ "R beat for an MSHR without a read";
    assert mshr[d.mshr].line = d.line "R beat for an MSHR carries another line";
    mshr[d.mshr].state := MSHR_FILL;
    fill_valid := true;
    fill_started := false;
    fill_mshr := d.mshr;
    fill_error := r_error;
  else
    respond(d.slot, d.line, r_error, d.generation, false);
  end;

  r_valid := false;
  undefine r_id;
  undefine r_error;
end;

-- Fill: write the line unless it failed and take the chain, which frees the
-- MSHR; then answer the chain one target a step

procedure take_chain();
begin
  fill_started := true;
  fill_line := mshr[fill_mshr].line;
  fill_cursor := mshr[fill_mshr].head;
  mshr[fill_mshr].state := MSHR_FREE;
  undefine mshr[fill_mshr].line;
  undefine mshr[fill_mshr].head;
  undefine fill_mshr;
end;

ruleset w: way_t do
  rule "fill writes a way"
    fill_valid & !fill_started & !fill_error
  ==>
  begin
    assert !cached(mshr[fill_mshr].line) "fill meets its own tag in the set";
    way_valid[w] := true;
    way_tag[w] := mshr[fill_mshr].line;
    take_chain();
  end;
end;

rule "failed fill writes nothing"
  fill_valid & !fill_started & fill_error
==>
begin
  take_chain();
end;

rule "fill answers a target"
  fill_valid & fill_started
==>
var
  s: slot_t;
  following: slot_t;
  last: boolean;
begin
  s := fill_cursor;
  last := isundefined(slot[s].next);
  if !last then
    following := slot[s].next;
  end;
  respond(s, fill_line, fill_error, slot[s].generation, true);
  undefine slot[s].next;
  if last then
    fill_valid := false;
    fill_started := false;
    undefine fill_line;
    undefine fill_error;
    undefine fill_cursor;
  else
    fill_cursor := following;
  end;
end;

startstate
begin
  for o: owner_t do
    owner[o].busy := false;
    owner[o].aborted := false;
  end;
  for s: slot_t do
    slot[s].state := SLOT_IDLE;
    slot[s].generation := false;
  end;
  for w: way_t do
    way_valid[w] := false;
  end;
  for m: mshr_t do
    mshr[m].state := MSHR_FREE;
  end;
  for i: id_t do
    port[i].count := 0;
  end;
  r_valid := false;
  fill_valid := false;
  fill_started := false;
end;

-- Properties

invariant "no set holds one tag twice"
  forall a: way_t do forall b: way_t do
    a = b | !way_valid[a] | !way_valid[b] | way_tag[a] != way_tag[b]
  end end;

invariant "one MSHR per line"
  forall a: mshr_t do forall b: mshr_t do
    a = b | mshr[a].state = MSHR_FREE | mshr[b].state = MSHR_FREE
    | mshr[a].line != mshr[b].line
  end end;

invariant "line in flight is not cached"
  forall m: mshr_t do
    mshr[m].state = MSHR_FREE | !cached(mshr[m].line)
  end;

invariant "reads in flight match their requesters"
  forall i: id_t do forall k: depth_t do
    k >= port[i].count
    | (port[i].queue[k].to_mshr & mshr[port[i].queue[k].mshr].state = MSHR_READ)
    | (!port[i].queue[k].to_mshr & slot[port[i].queue[k].slot].state = SLOT_DIRECT)
  end end;

liveness "everything drains"
  (forall s: slot_t do slot[s].state = SLOT_IDLE end)
  & (forall m: mshr_t do mshr[m].state = MSHR_FREE end)
  & (forall i: id_t do port[i].count = 0 end)
  & !r_valid & !fill_valid;
