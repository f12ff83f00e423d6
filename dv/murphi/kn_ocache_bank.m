-- Bucket-cache bank as built: fill targets answered by a walker beside the
-- pipeline, hit queues per lane with credits, delayed next-pointer writes,
-- search misses that leave the last RESERVE free MSHRs to walk misses, and a
-- reserved place in a port queue for every lookup

const
  SLOT_COUNT: 3;
  LINE_COUNT: 2;
  WAY_COUNT: 1;
  FILL_COUNT: 2;
  HIT_DEPTH: 1;
  REQ_DEPTH: 2;
  -- lanes on which the other bank may compete, 0 to 2
  OTHER_LANES: 2;
  -- the highest slots are walks; a search miss allocates only while more
  -- than RESERVE MSHRs are free
  WALK_SLOTS: 1;
  RESERVE: 1;
  -- 1 lets m_mem_ready fall in any cycle; 0 keeps it high
  MEM_STALLS: 1;

type
  slot_t: 0..SLOT_COUNT - 1;
  pick_t: 0..SLOT_COUNT;
  line_t: 0..LINE_COUNT - 1;
  -- the port of a line is the line itself
  port_t: 0..LINE_COUNT - 1;
  way_t: 0..WAY_COUNT - 1;
  fill_t: 0..FILL_COUNT - 1;
  lane_t: 0..1;
  -- returns: a slot's direct read, the MSHR read, or nothing
  ret_t: 0..SLOT_COUNT + 1;
  -- the other bank takes nothing, lane 0 or lane 1
  other_t: 0..2;
  hit_count_t: 0..HIT_DEPTH;
  hit_index_t: 0..HIT_DEPTH - 1;
  fill_count_t: 0..FILL_COUNT;
  req_count_t: 0..REQ_DEPTH;
  req_index_t: 0..REQ_DEPTH - 1;
  held_t: 0..REQ_DEPTH + 3;
  -- lane sources in priority order: hit queue, walker, direct buffer, other bank
  source_t: 0..3;

  slot_state_t: enum { SLOT_IDLE, SLOT_WAITING };
  kind_t: enum { OP_NONE, OP_LOOKUP, OP_FILL };

  slot_rec: record
    state: slot_state_t;
    line: line_t;
    direct: boolean;
  end;

  p1_rec: record
    kind: kind_t;
    slot: slot_t;
    line: line_t;
    fill: fill_t;
    good: boolean;
    row: array [way_t] of line_t;
    ways_valid: array [way_t] of boolean;
    victim: way_t;
  end;

  p2_rec: record
    kind: kind_t;
    slot: slot_t;
    line: line_t;
    fill: fill_t;
    good: boolean;
    hit: boolean;
    way: way_t;
    row: array [way_t] of line_t;
  end;

  hit_rec: record
    slot: slot_t;
    data: line_t;
  end;

  chain_rec: record
    head: slot_t;
    tail: slot_t;
    fill: fill_t;
    good: boolean;
  end;

  fill_rec: record
    used: boolean;
    line: line_t;
    good: boolean;
  end;

  -- a line read waiting for m_mem: the MSHR's, or a slot's direct read
  req_rec: record
    line: line_t;
    direct: boolean;
    slot: slot_t;
  end;

var
  slot: array [slot_t] of slot_rec;

  way_valid: array [way_t] of boolean;
  tag_ram: array [way_t] of line_t;
  data: array [way_t] of line_t;
  -- the tags as the pipeline has decided them, for the duplicate check
  shadow_tag: array [way_t] of line_t;

  p1: p1_rec;
  p2: p2_rec;
  p3_valid: boolean;
  p3: hit_rec;

  hit_count: array [lane_t] of hit_count_t;
  hit_queue: array [lane_t] of array [hit_index_t] of hit_rec;

  mshr_valid: boolean;
  mshr_line: line_t;
  mshr_head: slot_t;
  mshr_tail: slot_t;
  mshr_read: boolean;

  next: array [slot_t] of slot_t;
  next_write: boolean;
  next_address: slot_t;
  next_data: slot_t;
  -- the pointer RAM's output, held between reads
  ram_slot: slot_t;

  -- reservations held in the port queues, and the request queue
  held: array [port_t] of held_t;
  rel_valid: boolean;
  rel_port: port_t;
  req_count: req_count_t;
  req_queue: array [req_index_t] of req_rec;

  fill_buffer: array [fill_t] of fill_rec;
  inject_count: fill_count_t;
  inject_queue: array [fill_t] of fill_t;
  chain_count: fill_count_t;
  chain_queue: array [fill_t] of chain_rec;

  walk_valid: boolean;
  walk_slot: slot_t;
  walk_tail: slot_t;
  walk_fill: fill_t;
  walk_good: boolean;

  direct_valid: boolean;
  direct_slot: slot_t;
  direct_line: line_t;
  direct_good: boolean;

  lane_pointer: array [lane_t] of source_t;

function lane_of(s: slot_t): lane_t;
begin
  return s % 2;
end;

function may_allocate(s: slot_t): boolean;
begin
  return s >= SLOT_COUNT - WALK_SLOTS | 1 > RESERVE;
end;

procedure answer(s: slot_t; l: lane_t; d: line_t; good: boolean);
begin
  assert lane_of(s) = l "answer on the wrong lane";
  assert slot[s].state = SLOT_WAITING "answer for a slot that does not wait";
  if good then
    assert d = slot[s].line "answer carries the wrong line";
  end;
  slot[s].state := SLOT_IDLE;
  undefine slot[s].line;
end;

-- A lookup that finds no room in its port queue does not enter, which to
-- the bank is the same as no lookup offered, so room is not a choice here
-- and only the places taken are counted.
ruleset pick: pick_t; pick_line: line_t; ret: ret_t; ret_good: boolean; other: other_t;
        mem_ready: boolean do
  rule "clock"
    (pick = SLOT_COUNT | slot[pick].state = SLOT_IDLE)
    & (pick != SLOT_COUNT | pick_line = 0)
    & (ret != SLOT_COUNT + 1 | ret_good)
    & other <= OTHER_LANES
    & (req_count > 0 | !mem_ready)
    & (MEM_STALLS = 1 | mem_ready = (req_count > 0))
  ==>
  var
    credit_ok: boolean;
    reserved: array [lane_t] of 0..HIT_DEPTH + 3;
    ram_before: array [way_t] of line_t;
    free_entry: fill_t;
    any_free: boolean;
    inject_before: fill_count_t;
    direct_before: boolean;
    request: array [source_t] of boolean;
    grant: array [lane_t] of source_t;
    granted: array [lane_t] of boolean;
    s: source_t;
    walk_advance: boolean;
    walk_follow: boolean;
    walk_load: boolean;
    walk_granted: boolean;
    free_walk_fill: boolean;
    freed_fill: fill_t;
    new_p1: p1_rec;
    new_p2: p2_rec;
    new_p3_valid: boolean;
    new_p3: hit_rec;
    row: array [way_t] of line_t;
    hit: boolean;
    hit_way: way_t;
    merge_write: boolean;
    merge_address: slot_t;
    merge_data: slot_t;
    victim: way_t;
    found: boolean;
    f: fill_t;
    lane: lane_t;
    hit_before: array [lane_t] of hit_count_t;
    req_before: req_count_t;
    release: boolean;
    release_port: port_t;
  begin
    -- State as it stands at the start of the cycle
    for l: lane_t do
      reserved[l] := hit_count[l];
      hit_before[l] := hit_count[l];
    end;
    if p1.kind = OP_LOOKUP then
      reserved[lane_of(p1.slot)] := reserved[lane_of(p1.slot)] + 1;
    end;
    if p2.kind = OP_LOOKUP then
      reserved[lane_of(p2.slot)] := reserved[lane_of(p2.slot)] + 1;
    end;
    if p3_valid then
      reserved[lane_of(p3.slot)] := reserved[lane_of(p3.slot)] + 1;
    end;
    req_before := req_count;
    credit_ok := reserved[0] < HIT_DEPTH & reserved[1] < HIT_DEPTH
      & req_count + (p1.kind = OP_LOOKUP ? 1 : 0) + (p2.kind = OP_LOOKUP ? 1 : 0) < REQ_DEPTH;
    for w: way_t do
      ram_before[w] := tag_ram[w];
    end;
    any_free := false;
    for e: fill_t do
      if !any_free & !fill_buffer[e].used then
        any_free := true;
        free_entry := e;
      end;
    end;
    inject_before := inject_count;
    direct_before := direct_valid;
    -- Released places from last cycle's data stage, and the line read
    if rel_valid then
      assert held[rel_port] > 0 "place given back that is not held";
      held[rel_port] := held[rel_port] - 1;
    end;
    if mem_ready then
      assert held[req_queue[0].line] > 0 "line read without a reserved place";
      held[req_queue[0].line] := held[req_queue[0].line] - 1;
      if req_queue[0].direct then
        assert !slot[req_queue[0].slot].direct "second direct read for a slot";
        slot[req_queue[0].slot].direct := true;
      else
        assert mshr_valid & !mshr_read & mshr_line = req_queue[0].line "MSHR read out of turn";
        mshr_read := true;
      end;
      for k: req_index_t do
        if k + 1 < req_count then
          req_queue[k] := req_queue[k + 1];
        else
          undefine req_queue[k];
        end;
      end;
      req_count := req_count - 1;
    end;

    -- Lane switch: round-robin over the sources that ask for the lane
    free_walk_fill := false;
    walk_granted := false;
    for l: lane_t do
      request[0] := hit_count[l] > 0;
      request[1] := walk_valid & lane_of(walk_slot) = l;
      request[2] := direct_valid & lane_of(direct_slot) = l;
      request[3] := other = l + 1;
      granted[l] := false;
      for k: source_t do
        s := (lane_pointer[l] + k) % 4;
        if !granted[l] & request[s] then
          granted[l] := true;
          grant[l] := s;
        end;
      end;
      if granted[l] then
        lane_pointer[l] := (grant[l] + 1) % 4;
        switch grant[l]
        case 0:
          answer(hit_queue[l][0].slot, l, hit_queue[l][0].data, true);
          for k: hit_index_t do
            if k + 1 < hit_count[l] then
              hit_queue[l][k] := hit_queue[l][k + 1];
            else
              undefine hit_queue[l][k];
            end;
          end;
          hit_count[l] := hit_count[l] - 1;
        case 1:
          answer(walk_slot, l, fill_buffer[walk_fill].line, walk_good);
          walk_granted := true;
        case 2:
          answer(direct_slot, l, direct_line, direct_good);
          direct_valid := false;
          undefine direct_slot;
          undefine direct_line;
          undefine direct_good;
        else
        end;
      end;
    end;

    -- Walker: the RAM output holds the next pointer of the target on offer
    walk_advance := !walk_valid | walk_granted;
    walk_follow := walk_advance & walk_valid & walk_slot != walk_tail;
    walk_load := walk_follow | (walk_advance & !walk_follow & chain_count > 0);
    if walk_valid & walk_granted & walk_slot = walk_tail then
      free_walk_fill := true;
      freed_fill := walk_fill;
    end;
    if walk_advance then
      if walk_follow then
        walk_slot := ram_slot;
      elsif chain_count > 0 then
        walk_valid := true;
        walk_slot := chain_queue[0].head;
        walk_tail := chain_queue[0].tail;
        walk_fill := chain_queue[0].fill;
        walk_good := chain_queue[0].good;
        for k: fill_t do
          if k + 1 < chain_count then
            chain_queue[k] := chain_queue[k + 1];
          else
            undefine chain_queue[k];
          end;
        end;
        chain_count := chain_count - 1;
      else
        walk_valid := false;
        undefine walk_slot;
        undefine walk_tail;
        undefine walk_fill;
        undefine walk_good;
      end;
    end;
    if walk_load then
      if walk_slot != walk_tail then
        ram_slot := next[walk_slot];
        undefine next[walk_slot];
      else
        undefine ram_slot;
      end;
    end;

    -- Output stage: a hit goes into the queue of its lane
    if p3_valid then
      lane := lane_of(p3.slot);
      assert hit_before[lane] < HIT_DEPTH "hit queue overflow";
      hit_queue[lane][hit_count[lane]] := p3;
      hit_count[lane] := hit_count[lane] + 1;
    end;

    -- Data stage
    new_p3_valid := false;
    undefine new_p3;
    merge_write := false;
    release := false;
    switch p2.kind
    case OP_LOOKUP:
      release := true;
      release_port := p2.line;
      if p2.hit then
        assert data[p2.way] = p2.line "hit reads a line that a fill overwrote";
        new_p3_valid := true;
        new_p3.slot := p2.slot;
        new_p3.data := data[p2.way];
      elsif mshr_valid & mshr_line = p2.line then
        merge_write := true;
        merge_address := p2.slot;
        merge_data := mshr_head;
        mshr_head := p2.slot;
      elsif !mshr_valid & may_allocate(p2.slot) then
        mshr_valid := true;
        mshr_line := p2.line;
        mshr_head := p2.slot;
        mshr_tail := p2.slot;
        mshr_read := false;
        release := false;
        assert req_before < REQ_DEPTH "request queue overflow";
        req_queue[req_count].line := p2.line;
        req_queue[req_count].direct := false;
        req_count := req_count + 1;
      else
        release := false;
        assert req_before < REQ_DEPTH "request queue overflow";
        req_queue[req_count].line := p2.line;
        req_queue[req_count].direct := true;
        req_queue[req_count].slot := p2.slot;
        req_count := req_count + 1;
      end;
    case OP_FILL:
      if p2.good then
        data[p2.way] := fill_buffer[p2.fill].line;
      end;
      assert mshr_valid "fill closes an idle MSHR";
      assert chain_count < FILL_COUNT "chain queue overflow";
      chain_queue[chain_count].head := mshr_head;
      chain_queue[chain_count].tail := mshr_tail;
      chain_queue[chain_count].fill := p2.fill;
      chain_queue[chain_count].good := p2.good;
      chain_count := chain_count + 1;
      mshr_valid := false;
      mshr_read := false;
      undefine mshr_line;
      undefine mshr_head;
      undefine mshr_tail;
    else
    end;

    -- Compare stage: the row comes from the fill one stage ahead when it
    -- wrote the set in the last cycle
    undefine new_p2;
    new_p2.kind := p1.kind;
    if p1.kind != OP_NONE then
      for w: way_t do
        if p2.kind = OP_FILL & p2.good then
          row[w] := p2.row[w];
        else
          row[w] := p1.row[w];
        end;
      end;
      if p1.kind = OP_LOOKUP then
        new_p2.slot := p1.slot;
        new_p2.line := p1.line;
        hit := false;
        for w: way_t do
          if !hit & p1.ways_valid[w] & row[w] = p1.line then
            hit := true;
            hit_way := w;
          end;
        end;
        new_p2.hit := hit;
        if hit then
          new_p2.way := hit_way;
        end;
      else
        new_p2.fill := p1.fill;
        new_p2.good := p1.good;
        new_p2.hit := false;
        new_p2.way := p1.victim;
        if p1.good then
          row[p1.victim] := p1.line;
          for w: way_t do
            tag_ram[w] := row[w];
            new_p2.row[w] := row[w];
          end;
        end;
      end;
    end;

    -- Tag stage: a waiting fill takes the slot, else the offered lookup
    -- enters and takes a place in its port queue
    undefine new_p1;
    new_p1.kind := OP_NONE;
    if inject_before > 0 then
      f := inject_queue[0];
      for k: fill_t do
        if k + 1 < inject_count then
          inject_queue[k] := inject_queue[k + 1];
        else
          undefine inject_queue[k];
        end;
      end;
      inject_count := inject_count - 1;
      found := false;
      for w: way_t do
        if !found & !way_valid[w] then
          found := true;
          victim := w;
        end;
      end;
      if !found then
        victim := 0;
      end;
      new_p1.kind := OP_FILL;
      new_p1.fill := f;
      new_p1.line := fill_buffer[f].line;
      new_p1.good := fill_buffer[f].good;
      new_p1.victim := victim;
      for w: way_t do
        new_p1.row[w] := ram_before[w];
        new_p1.ways_valid[w] := way_valid[w];
      end;
      if fill_buffer[f].good then
        for w: way_t do
          assert w = victim | !way_valid[w] | shadow_tag[w] != fill_buffer[f].line
            "fill meets its own tag in the set";
        end;
        way_valid[victim] := true;
        shadow_tag[victim] := fill_buffer[f].line;
      end;
    elsif pick != SLOT_COUNT & credit_ok then
      slot[pick].state := SLOT_WAITING;
      slot[pick].line := pick_line;
      new_p1.kind := OP_LOOKUP;
      new_p1.slot := pick;
      new_p1.line := pick_line;
      assert held[new_p1.line] < REQ_DEPTH + 3 "more places held than lookups in flight";
      held[new_p1.line] := held[new_p1.line] + 1;
      for w: way_t do
        new_p1.row[w] := ram_before[w];
        new_p1.ways_valid[w] := way_valid[w];
      end;
    end;

    -- Line returns
    if ret = SLOT_COUNT then
      if mshr_read & any_free then
        mshr_read := false;
        fill_buffer[free_entry].used := true;
        fill_buffer[free_entry].line := mshr_line;
        fill_buffer[free_entry].good := ret_good;
        inject_queue[inject_count] := free_entry;
        inject_count := inject_count + 1;
      end;
    elsif ret < SLOT_COUNT then
      if slot[ret].direct & !direct_before then
        slot[ret].direct := false;
        direct_valid := true;
        direct_slot := ret;
        direct_line := slot[ret].line;
        direct_good := ret_good;
      end;
    end;

    -- Next pointers: last cycle's merge lands now
    if next_write then
      next[next_address] := next_data;
    end;
    next_write := merge_write;
    if merge_write then
      next_address := merge_address;
      next_data := merge_data;
    else
      undefine next_address;
      undefine next_data;
    end;

    rel_valid := release;
    if release then
      rel_port := release_port;
    else
      undefine rel_port;
    end;

    if free_walk_fill then
      fill_buffer[freed_fill].used := false;
      undefine fill_buffer[freed_fill].line;
      undefine fill_buffer[freed_fill].good;
    end;

    -- Pipeline registers
    if new_p1.kind = OP_NONE then
      undefine new_p1;
      new_p1.kind := OP_NONE;
    end;
    if new_p2.kind = OP_NONE then
      undefine new_p2;
      new_p2.kind := OP_NONE;
    end;
    p1 := new_p1;
    p2 := new_p2;
    p3_valid := new_p3_valid;
    p3 := new_p3;
  end;
end;

startstate
begin
  for s: slot_t do
    slot[s].state := SLOT_IDLE;
    slot[s].direct := false;
  end;
  for w: way_t do
    way_valid[w] := false;
    tag_ram[w] := 0;
    data[w] := 0;
    shadow_tag[w] := 0;
  end;
  p1.kind := OP_NONE;
  p2.kind := OP_NONE;
  p3_valid := false;
  for l: lane_t do
    hit_count[l] := 0;
    lane_pointer[l] := 0;
  end;
  mshr_valid := false;
  mshr_read := false;
  next_write := false;
  for p: port_t do
    held[p] := 0;
  end;
  rel_valid := false;
  req_count := 0;
  for e: fill_t do
    fill_buffer[e].used := false;
  end;
  inject_count := 0;
  chain_count := 0;
  walk_valid := false;
  direct_valid := false;
end;

invariant "a valid way holds the tag the pipeline gave it"
  forall w: way_t do
    !way_valid[w] | tag_ram[w] = shadow_tag[w]
    | (p1.kind = OP_FILL & p1.good & p1.victim = w)
  end;

invariant "every buffer entry in use belongs to a fill on its way"
  forall e: fill_t do
    !fill_buffer[e].used
    | (exists k: fill_t do k < inject_count & inject_queue[k] = e end)
    | (p1.kind = OP_FILL & p1.fill = e)
    | (p2.kind = OP_FILL & p2.fill = e)
    | (exists k: fill_t do k < chain_count & chain_queue[k].fill = e end)
    | (walk_valid & walk_fill = e)
  end;

-- Every place held is one of a lookup in the pipeline, a release on its
-- way, or a read in the request queue, so each is used or given back once
invariant "places held match the lookups that hold them"
  forall p: port_t do
    held[p] = (p1.kind = OP_LOOKUP & p1.line = p ? 1 : 0)
      + (p2.kind = OP_LOOKUP & p2.line = p ? 1 : 0)
      + (rel_valid & rel_port = p ? 1 : 0)
      + (req_count > 0 & req_queue[0].line = p ? 1 : 0)
      + (req_count > 1 & req_queue[1].line = p ? 1 : 0)
  end;

liveness "everything drains"
  (forall s: slot_t do slot[s].state = SLOT_IDLE end)
  & p1.kind = OP_NONE & p2.kind = OP_NONE & !p3_valid
  & hit_count[0] = 0 & hit_count[1] = 0 & !mshr_valid & !walk_valid & !direct_valid
  & inject_count = 0 & chain_count = 0 & req_count = 0
  & held[0] = 0 & held[1] = 0;
