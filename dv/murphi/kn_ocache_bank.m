-- Bucket-cache bank as built: a fill beside a lookup in one pipeline slot,
-- line writes queued behind hits, fill targets answered by a walker beside
-- the pipeline, hit queues per lane with credits, delayed next-pointer
-- writes, search misses that leave the last RESERVE free MSHRs to walk
-- misses, and a place in a port queue taken for every lookup at the pick

const
  SLOT_COUNT: 3;
  LINE_COUNT: 2;
  WAY_COUNT: 1;
  FILL_COUNT: 2;
  WRITE_COUNT: 2;
  -- A lookup enters only with a credit on both lanes, so with one entry
  -- per hit queue no two lookups would ever share the pipeline
  HIT_DEPTH: 2;
  REQ_DEPTH: 2;
  -- lanes on which the other bank may compete, 0 to 2
  OTHER_LANES: 0;
  -- the highest slots are walks; a search miss allocates only while more
  -- than RESERVE MSHRs are free
  WALK_SLOTS: 1;
  RESERVE: 1;
  -- 1 lets m_mem_ready fall in any cycle; 0 keeps it high
  MEM_STALLS: 0;
  -- 1 lets the port queues hold their reads in any cycle; 0 sends one a cycle
  SEND_STALLS: 0;
  -- port queue places, and the headroom of the registered open bit (the
  -- most places one cycle's picks can take on one port)
  PORT_DEPTH: 3;
  HEADROOM: 1;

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
  other_t: 0..OTHER_LANES;
  mem_stall_t: 0..MEM_STALLS;
  send_stall_t: 0..SEND_STALLS;
  hit_count_t: 0..HIT_DEPTH;
  hit_index_t: 0..HIT_DEPTH - 1;
  fill_count_t: 0..FILL_COUNT;
  write_count_t: 0..WRITE_COUNT;
  write_index_t: 0..WRITE_COUNT - 1;
  req_count_t: 0..REQ_DEPTH;
  req_index_t: 0..REQ_DEPTH - 1;
  held_t: 0..REQ_DEPTH + 4;
  entries_t: 0..PORT_DEPTH;
  -- lane sources in priority order: hit queue, walker, direct buffer, other bank
  source_t: 0..3;

  slot_state_t: enum { SLOT_IDLE, SLOT_WAITING };

  slot_rec: record
    state: slot_state_t;
    line: line_t;
    direct: boolean;
  end;

  -- a slot of the pipeline: a fill, a lookup or both, the fill first
  p1_rec: record
    lookup: boolean;
    slot: slot_t;
    line: line_t;
    ways_valid: array [way_t] of boolean;
    row: array [way_t] of line_t;
    fill: boolean;
    entry: fill_t;
    fill_line: line_t;
    good: boolean;
    victim: way_t;
  end;

  p2_rec: record
    lookup: boolean;
    slot: slot_t;
    line: line_t;
    hit: boolean;
    way: way_t;
    fill: boolean;
    entry: fill_t;
    good: boolean;
    victim: way_t;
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
    written: boolean;
    answered: boolean;
  end;

  write_rec: record
    entry: fill_t;
    way: way_t;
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

  in_valid: boolean;
  in_slot: slot_t;
  in_line: line_t;

  p1: p1_rec;
  p2: p2_rec;
  p3_valid: boolean;
  p3: hit_rec;

  hit_count: array [lane_t] of hit_count_t;
  hit_queue: array [lane_t] of array [hit_index_t] of hit_rec;

  write_count: write_count_t;
  write_queue: array [write_index_t] of write_rec;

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

  -- port queues: places reserved by the lookups, reads queued, and the
  -- registered open bit
  held: array [port_t] of held_t;
  entries: array [port_t] of entries_t;
  open: array [port_t] of boolean;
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

-- The held lookup enters the tag stage with its credits and write room, so
-- the input register takes a pick when it is empty or its lookup enters
function write_room(): boolean;
begin
  return write_count + (p1.fill & p1.good ? 1 : 0) + (p2.fill & p2.good ? 1 : 0) < WRITE_COUNT;
end;

function credit_ok(): boolean;
var
  reserved: array [lane_t] of 0..HIT_DEPTH + 3;
begin
  for l: lane_t do
    reserved[l] := hit_count[l];
  end;
  if p1.lookup then
    reserved[lane_of(p1.slot)] := reserved[lane_of(p1.slot)] + 1;
  end;
  if p2.lookup then
    reserved[lane_of(p2.slot)] := reserved[lane_of(p2.slot)] + 1;
  end;
  if p3_valid then
    reserved[lane_of(p3.slot)] := reserved[lane_of(p3.slot)] + 1;
  end;
  return reserved[0] < HIT_DEPTH & reserved[1] < HIT_DEPTH
    & req_count + (p1.lookup ? 1 : 0) + (p2.lookup ? 1 : 0) < REQ_DEPTH;
end;

function lookup_ready(): boolean;
begin
  return !in_valid | (credit_ok() & write_room());
end;

function carries_line(s: slot_t; d: line_t): boolean;
begin
  return slot[s].state != SLOT_WAITING | d = slot[s].line;
end;

procedure answer(s: slot_t; l: lane_t);
begin
  assert lane_of(s) = l "answer on the wrong lane";
  assert slot[s].state = SLOT_WAITING "answer for a slot that does not wait";
  slot[s].state := SLOT_IDLE;
  undefine slot[s].line;
end;

function free_entry_exists(): boolean;
begin
  return exists e: fill_t do !fill_buffer[e].used end;
end;

-- A return is offered only where it takes effect: the MSHR read or a direct
-- read is out, or enters its port queue in this cycle
function return_takes(ret: ret_t; mem_ready: boolean): boolean;
begin
  if ret = SLOT_COUNT then
    return free_entry_exists()
      & (mshr_read | (mem_ready & !req_queue[0].direct));
  elsif ret < SLOT_COUNT then
    return !direct_valid
      & (slot[ret].direct | (mem_ready & req_queue[0].direct & req_queue[0].slot = ret));
  else
    return true;
  end;
end;

-- Each firing is one cycle. The parameters are the cycle's choices: the
-- lookup picked (a slot, or none), the line returned, the other bank on the
-- lanes, and stalls of m_mem_ready and of the port queues.
ruleset pick: pick_t; pick_line: line_t; ret: ret_t; ret_good: boolean; other: other_t;
        mem_stall: mem_stall_t; send_stall: send_stall_t do
  rule "clock"
    (pick != SLOT_COUNT | pick_line = 0)
    & (ret != SLOT_COUNT + 1 | ret_good)
    & (mem_stall = 0 | req_count > 0)
    & (send_stall = 0 | exists p: port_t do entries[p] > 0 end)
    & return_takes(ret, req_count > 0 & mem_stall = 0)
    & (pick = SLOT_COUNT | (lookup_ready() & open[pick_line] & slot[pick].state = SLOT_IDLE))
  ==>
  var
    mem_ready: boolean;
    send: boolean;
    enter_fill: boolean;
    enter_lookup: boolean;
    ram_before: array [way_t] of line_t;
    valid_before: array [way_t] of boolean;
    free_entry: fill_t;
    any_free: boolean;
    inject_before: fill_count_t;
    direct_before: boolean;
    mshr_before: boolean;
    request: array [source_t] of boolean;
    grant: array [lane_t] of source_t;
    granted: array [lane_t] of boolean;
    s: source_t;
    walk_advance: boolean;
    walk_follow: boolean;
    walk_load: boolean;
    walk_granted: boolean;
    new_p1: p1_rec;
    new_p2: p2_rec;
    new_p3_valid: boolean;
    new_p3: hit_rec;
    row: array [way_t] of line_t;
    hit: boolean;
    hit_way: way_t;
    read_data: line_t;
    port_busy: boolean;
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
    mem_ready := req_count > 0 & mem_stall = 0;
    send := send_stall = 0 & exists p: port_t do entries[p] > 0 end;
    for l: lane_t do
      hit_before[l] := hit_count[l];
    end;
    req_before := req_count;
    enter_fill := inject_count > 0 & write_room();
    enter_lookup := in_valid & credit_ok() & write_room();
    for w: way_t do
      ram_before[w] := tag_ram[w];
      valid_before[w] := way_valid[w];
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
    mshr_before := mshr_valid;

    -- Places: last cycle's release, a line read entering its port queue and
    -- a queued read sent on
    if rel_valid then
      assert held[rel_port] > 0 "place given back that is not held";
      held[rel_port] := held[rel_port] - 1;
    end;
    if mem_ready then
      assert held[req_queue[0].line] > 0 "line read without a reserved place";
      held[req_queue[0].line] := held[req_queue[0].line] - 1;
      entries[req_queue[0].line] := entries[req_queue[0].line] + 1;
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
    if send then
      for p: port_t do
        if entries[p] > 0 then
          entries[p] := entries[p] - 1;
        end;
      end;
    end;

    -- Lane switch: round-robin over the sources that ask for the lane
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
        -- Without the other bank, its turn is the hit queue's
        if OTHER_LANES = 0 & lane_pointer[l] = 3 then
          lane_pointer[l] := 0;
        end;
        switch grant[l]
        case 0:
          assert carries_line(hit_queue[l][0].slot, hit_queue[l][0].data)
            "answer carries the wrong line";
          answer(hit_queue[l][0].slot, l);
          for k: hit_index_t do
            if k + 1 < hit_count[l] then
              hit_queue[l][k] := hit_queue[l][k + 1];
            else
              undefine hit_queue[l][k];
            end;
          end;
          hit_count[l] := hit_count[l] - 1;
        case 1:
          assert !walk_good | carries_line(walk_slot, fill_buffer[walk_fill].line)
            "answer carries the wrong line";
          answer(walk_slot, l);
          walk_granted := true;
        case 2:
          assert !direct_good | carries_line(direct_slot, direct_line)
            "answer carries the wrong line";
          answer(direct_slot, l);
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
      fill_buffer[walk_fill].answered := true;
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

    -- Data stage. The fill of the slot closes its MSHR first; a hit owns the
    -- data port and takes its line from the youngest write of its way that
    -- is not yet in the array.
    new_p3_valid := false;
    undefine new_p3;
    merge_write := false;
    release := false;
    port_busy := p2.lookup & p2.hit;
    if p2.fill then
      assert mshr_valid "fill closes an idle MSHR";
      assert chain_count < FILL_COUNT "chain queue overflow";
      chain_queue[chain_count].head := mshr_head;
      chain_queue[chain_count].tail := mshr_tail;
      chain_queue[chain_count].fill := p2.entry;
      chain_queue[chain_count].good := p2.good;
      chain_count := chain_count + 1;
      mshr_valid := false;
      mshr_read := false;
      undefine mshr_line;
      undefine mshr_head;
      undefine mshr_tail;
    end;
    if p2.lookup then
      release := true;
      release_port := p2.line;
      if p2.hit then
        read_data := data[p2.way];
        for k: write_index_t do
          if k < write_count & write_queue[k].way = p2.way then
            read_data := fill_buffer[write_queue[k].entry].line;
          end;
        end;
        if p2.fill & p2.good & p2.victim = p2.way then
          read_data := fill_buffer[p2.entry].line;
        end;
        assert read_data = p2.line "hit reads a line that a fill overwrote";
        new_p3_valid := true;
        new_p3.slot := p2.slot;
        new_p3.data := read_data;
      elsif mshr_valid & mshr_line = p2.line then
        merge_write := true;
        merge_address := p2.slot;
        merge_data := mshr_head;
        mshr_head := p2.slot;
      elsif !mshr_before & may_allocate(p2.slot) then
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
    end;
    if !port_busy & write_count > 0 then
      data[write_queue[0].way] := fill_buffer[write_queue[0].entry].line;
      fill_buffer[write_queue[0].entry].written := true;
      for k: write_index_t do
        if k + 1 < write_count then
          write_queue[k] := write_queue[k + 1];
        else
          undefine write_queue[k];
        end;
      end;
      write_count := write_count - 1;
      port_busy := true;
    end;
    if p2.fill then
      if !p2.good then
        fill_buffer[p2.entry].written := true;
      elsif !port_busy then
        data[p2.victim] := fill_buffer[p2.entry].line;
        fill_buffer[p2.entry].written := true;
      else
        assert write_count < WRITE_COUNT "write queue overflow";
        write_queue[write_count].entry := p2.entry;
        write_queue[write_count].way := p2.victim;
        write_count := write_count + 1;
      end;
    end;

    -- Compare stage: the row comes from the fill one slot ahead when it
    -- wrote the set in the last cycle, and a lookup sees the fill of its
    -- own slot in the victim way
    undefine new_p2;
    new_p2.lookup := p1.lookup;
    new_p2.fill := p1.fill;
    if p2.fill & p2.good then
      row := p2.row;
    else
      row := p1.row;
    end;
    if p1.lookup then
      new_p2.slot := p1.slot;
      new_p2.line := p1.line;
      hit := false;
      for w: way_t do
        if p1.fill & p1.good & p1.victim = w then
          if !hit & p1.fill_line = p1.line then
            hit := true;
            hit_way := w;
          end;
        elsif !hit & p1.ways_valid[w] & row[w] = p1.line then
          hit := true;
          hit_way := w;
        end;
      end;
      new_p2.hit := hit;
      if hit then
        new_p2.way := hit_way;
      end;
    end;
    if p1.fill then
      new_p2.entry := p1.entry;
      new_p2.good := p1.good;
      if p1.good then
        new_p2.victim := p1.victim;
        row[p1.victim] := p1.fill_line;
        for w: way_t do
          tag_ram[w] := row[w];
          new_p2.row[w] := row[w];
        end;
      end;
    end;

    -- Tag stage: a waiting fill and the held lookup enter together, while
    -- every good fill in the pipeline still has a place in the write queue
    undefine new_p1;
    new_p1.lookup := false;
    new_p1.fill := false;
    if enter_fill then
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
      new_p1.fill := true;
      new_p1.entry := f;
      new_p1.good := fill_buffer[f].good;
      if fill_buffer[f].good then
        new_p1.fill_line := fill_buffer[f].line;
        new_p1.victim := victim;
        for w: way_t do
          assert w = victim | !way_valid[w] | shadow_tag[w] != fill_buffer[f].line
            "fill meets its own tag in the set";
        end;
        way_valid[victim] := true;
        shadow_tag[victim] := fill_buffer[f].line;
      end;
    end;
    -- Only the tags that the compare stage reads: valid ways for the
    -- lookup, the ways a good fill keeps
    for w: way_t do
      if (enter_lookup & valid_before[w] & !(new_p1.fill & new_p1.good & new_p1.victim = w))
         | (new_p1.fill & new_p1.good & new_p1.victim != w) then
        new_p1.row[w] := ram_before[w];
      end;
    end;
    if enter_lookup then
      new_p1.lookup := true;
      new_p1.slot := in_slot;
      new_p1.line := in_line;
      for w: way_t do
        new_p1.ways_valid[w] := valid_before[w];
      end;
      in_valid := false;
      undefine in_slot;
      undefine in_line;
    end;

    -- Input register: the picked lookup, with its place
    if pick != SLOT_COUNT then
      slot[pick].state := SLOT_WAITING;
      slot[pick].line := pick_line;
      in_valid := true;
      in_slot := pick;
      in_line := pick_line;
      held[pick_line] := held[pick_line] + 1;
    end;

    -- Line returns
    if ret = SLOT_COUNT then
      if mshr_read & any_free then
        mshr_read := false;
        fill_buffer[free_entry].used := true;
        if ret_good then
          fill_buffer[free_entry].line := mshr_line;
        end;
        fill_buffer[free_entry].good := ret_good;
        fill_buffer[free_entry].written := false;
        fill_buffer[free_entry].answered := false;
        inject_queue[inject_count] := free_entry;
        inject_count := inject_count + 1;
      end;
    elsif ret < SLOT_COUNT then
      if slot[ret].direct & !direct_before then
        slot[ret].direct := false;
        direct_valid := true;
        direct_slot := ret;
        if ret_good then
          direct_line := slot[ret].line;
        end;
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

    -- A buffer entry is free once written, or not to be written, and answered
    for e: fill_t do
      if fill_buffer[e].used & fill_buffer[e].written & fill_buffer[e].answered then
        undefine fill_buffer[e];
        fill_buffer[e].used := false;
      end;
    end;

    -- Port queues never overflow, and the open bit is registered with the
    -- headroom of one cycle's picks
    for p: port_t do
      assert entries[p] + held[p] <= PORT_DEPTH "port queue overflow";
      open[p] := entries[p] + held[p] + HEADROOM <= PORT_DEPTH;
    end;

    -- Pipeline registers
    if !new_p1.lookup & !new_p1.fill then
      undefine new_p1;
      new_p1.lookup := false;
      new_p1.fill := false;
    end;
    if !new_p2.lookup & !new_p2.fill then
      undefine new_p2;
      new_p2.lookup := false;
      new_p2.fill := false;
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
  in_valid := false;
  p1.lookup := false;
  p1.fill := false;
  p2.lookup := false;
  p2.fill := false;
  p3_valid := false;
  for l: lane_t do
    hit_count[l] := 0;
    lane_pointer[l] := 0;
  end;
  write_count := 0;
  mshr_valid := false;
  mshr_read := false;
  next_write := false;
  for p: port_t do
    held[p] := 0;
    entries[p] := 0;
    open[p] := true;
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
    | (p1.fill & p1.good & p1.victim = w)
  end;

invariant "every buffer entry in use belongs to a fill on its way"
  forall e: fill_t do
    !fill_buffer[e].used
    | (exists k: fill_t do k < inject_count & inject_queue[k] = e end)
    | (p1.fill & p1.entry = e)
    | (p2.fill & p2.entry = e)
    | (exists k: fill_t do k < chain_count & chain_queue[k].fill = e end)
    | (walk_valid & walk_fill = e)
    | (exists k: write_index_t do k < write_count & write_queue[k].entry = e end)
  end;

-- Every place held is one of a lookup in the input register or the
-- pipeline, a release on its way, or a read in the request queue, so each
-- is used or given back once
invariant "places held match the lookups that hold them"
  forall p: port_t do
    held[p] = (in_valid & in_line = p ? 1 : 0)
      + (p1.lookup & p1.line = p ? 1 : 0)
      + (p2.lookup & p2.line = p ? 1 : 0)
      + (rel_valid & rel_port = p ? 1 : 0)
      + (req_count > 0 & req_queue[0].line = p ? 1 : 0)
      + (req_count > 1 & req_queue[1].line = p ? 1 : 0)
  end;

liveness "everything drains"
  (forall s: slot_t do slot[s].state = SLOT_IDLE end)
  & !in_valid & !p1.lookup & !p1.fill & !p2.lookup & !p2.fill & !p3_valid
  & hit_count[0] = 0 & hit_count[1] = 0 & !mshr_valid & !walk_valid & !direct_valid
  & inject_count = 0 & chain_count = 0 & req_count = 0 & write_count = 0
  & (forall e: fill_t do !fill_buffer[e].used end)
  & (forall p: port_t do held[p] = 0 & entries[p] = 0 end);
