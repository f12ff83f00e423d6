-- One bucket-cache bank, cycle by cycle, with the lane switch and partial buffers

const
  CONTEXT_COUNT: 2;
  -- context c has number c * CONTEXT_STRIDE; a stride of 2 puts all on lane 0
  CONTEXT_STRIDE: 1;
  LINE_COUNT: 2;
  WAY_COUNT: 2;
  MSHR_COUNT: 1;
  LANE_COUNT: 2;
  REQ_COUNT: 2 * CONTEXT_COUNT;
  -- data value of a line held by the other bank
  OTHER_DATA: LINE_COUNT;

type
  context_t: 0..CONTEXT_COUNT - 1;
  req_t: 0..REQ_COUNT - 1;
  pick_t: 0..REQ_COUNT;
  line_t: 0..LINE_COUNT - 1;
  data_t: 0..LINE_COUNT;
  way_t: 0..WAY_COUNT - 1;
  mshr_t: 0..MSHR_COUNT - 1;
  lane_t: 0..LANE_COUNT - 1;
  half_t: 0..1;

  req_state_t: enum {
    REQ_IDLE,
    REQ_QUEUED,
    REQ_PIPE,
    REQ_CHAINED,
    REQ_DIRECT,
    REQ_OTHER,
    REQ_ANSWERED
  };

  op_kind_t: enum {
    OP_NONE,
    OP_LOOKUP,
    OP_FILL_FIRST,
    OP_FILL_NEXT,
    OP_DIRECT
  };

  -- after the tag stage
  access_t: enum {
    ACCESS_NONE,
    ACCESS_READ,
    ACCESS_WRITE,
    ACCESS_PASS
  };

  fill_state_t: enum {
    FILL_EMPTY,
    FILL_NEW,
    FILL_HELD,
    FILL_WALK,
    FILL_DIRECT
  };

  mshr_state_t: enum {
    MSHR_FREE,
    MSHR_READ,
    MSHR_QUEUED
  };

  req_rec: record
    state: req_state_t;
    other_bank: boolean;
    line: line_t;
    next: req_t;
  end;

  step_rec: record
    active: boolean;
    two: boolean;
  end;

  tag_op_rec: record
    kind: op_kind_t;
    req: req_t;
    line: line_t;
  end;

  data_op_rec: record
    access: access_t;
    req: req_t;
    line: line_t;
    way: way_t;
  end;

  out_rec: record
    valid: boolean;
    req: req_t;
    data: data_t;
  end;

  mshr_rec: record
    state: mshr_state_t;
    line: line_t;
    head: req_t;
  end;

  fill_rec: record
    state: fill_state_t;
    mshr: mshr_t;
    line: line_t;
    cursor: req_t;
  end;

  partial_rec: record
    valid: boolean;
    half: half_t;
    data: data_t;
  end;

  lane_stage_rec: record
    valid: boolean;
    req: req_t;
    data: data_t;
    stored: partial_rec;
  end;

var
  req: array [req_t] of req_rec;
  step: array [context_t] of step_rec;

  -- bank state: valid flops, tag file, data array, MSHRs, fill queue
  way_valid: array [way_t] of boolean;
  way_tag: array [way_t] of line_t;
  way_data: array [way_t] of data_t;
  mshr: array [mshr_t] of mshr_rec;
  fill: fill_rec;

  -- pipeline registers in front of the tag stage, the data stage and the switch
  tag_op: tag_op_rec;
  data_op: data_op_rec;
  bank_out: out_rec;

  -- the other bank's output register
  other_out: out_rec;

  -- switch priority per lane: true gives this bank the lane on a conflict
  bank_first: array [lane_t] of boolean;

  -- lanes: stage after the partial-buffer read, and the buffer itself
  lane_stage: array [lane_t] of lane_stage_rec;
  partial: array [context_t] of partial_rec;

-- Requester slots

function context_of(r: req_t): context_t;
begin
  return r / 2;
end;

function half_of(r: req_t): half_t;
begin
  return r % 2;
end;

function lane_of(r: req_t): lane_t;
begin
  return (context_of(r) * CONTEXT_STRIDE) % 2;
end;

function expected_data(r: req_t): data_t;
begin
  if req[r].other_bank then
    return OTHER_DATA;
  end;
  return req[r].line;
end;

procedure issue_half(r: req_t; other: boolean; l: line_t);
begin
  assert req[r].state = REQ_IDLE "request from a busy slot";
  req[r].other_bank := other;
  if other then
    req[r].state := REQ_OTHER;
  else
    req[r].state := REQ_QUEUED;
    req[r].line := l;
  end;
end;

procedure release_half(r: req_t);
begin
  req[r].state := REQ_IDLE;
  undefine req[r].other_bank;
  undefine req[r].line;
  undefine req[r].next;
end;

function cached(l: line_t): boolean;
begin
  return exists w: way_t do way_valid[w] & way_tag[w] = l end;
end;

-- Contexts: a step is one bucket (half 1) or two; the other bank serves a half
-- without being modelled beyond its output register

ruleset c: context_t; other: boolean; l: line_t do
  rule "one-bucket step"
    !step[c].active & (!other | l = 0)
  ==>
  begin
    step[c].active := true;
    step[c].two := false;
    issue_half(2 * c + 1, other, l);
  end;
end;

ruleset c: context_t; a: line_t; b: line_t do
  rule "two-bucket step, both halves here"
    !step[c].active & a != b
  ==>
  begin
    step[c].active := true;
    step[c].two := true;
    issue_half(2 * c, false, a);
    issue_half(2 * c + 1, false, b);
  end;
end;

ruleset c: context_t; h: half_t; l: line_t do
  rule "two-bucket step, one half in the other bank"
    !step[c].active
  ==>
  begin
    step[c].active := true;
    step[c].two := true;
    issue_half(2 * c + h, false, l);
    issue_half(2 * c + 1 - h, true, 0);
  end;
end;

-- Other bank: one answer at a time into its output register

ruleset r: req_t do
  rule "other bank answers"
    req[r].state = REQ_OTHER & !other_out.valid
  ==>
  begin
    req[r].state := REQ_ANSWERED;
    other_out.valid := true;
    other_out.req := r;
    other_out.data := OTHER_DATA;
  end;
end;

-- Memory returns into the fill queue, one entry

ruleset m: mshr_t do
  rule "line returns for an MSHR"
    mshr[m].state = MSHR_READ & fill.state = FILL_EMPTY
  ==>
  begin
    mshr[m].state := MSHR_QUEUED;
    fill.state := FILL_NEW;
    fill.mshr := m;
    fill.line := mshr[m].line;
  end;
end;

ruleset r: req_t do
  rule "line returns for a direct read"
    req[r].state = REQ_DIRECT & fill.state = FILL_EMPTY
  ==>
  begin
    fill.state := FILL_DIRECT;
    fill.line := req[r].line;
    fill.cursor := r;
  end;
end;

-- The clock: switch, lanes, data stage, tag stage and input, in one step.
-- pick names the lookup offered this cycle (REQ_COUNT for none), victim the
-- way a fill at the tag stage takes.

ruleset pick: pick_t; victim: way_t do
  rule "clock"
    pick = REQ_COUNT | req[pick].state = REQ_QUEUED
  ==>
  var
    bank_wants: boolean;
    other_wants: boolean;
    bank_lane: lane_t;
    other_lane: lane_t;
    bank_moves: boolean;
    other_moves: boolean;
    arrival: array [lane_t] of out_rec;
    written: array [lane_t] of boolean;
    written_context: array [lane_t] of context_t;
    written_value: array [lane_t] of partial_rec;
    next_data_op: data_op_rec;
    next_tag_op: tag_op_rec;
    next_out: out_rec;
    r: req_t;
    c: context_t;
    hit_way: way_t;
    hit: boolean;
    placed: boolean;
    m: mshr_t;
    fill_at_start: fill_state_t;
  begin
    fill_at_start := fill.state;

    -- Switch. On a conflict the loser keeps its output, and a losing bank
    -- holds its whole pipeline for the cycle.
    for l: lane_t do
      arrival[l].valid := false;
      written[l] := false;
    end;
    bank_wants := bank_out.valid;
    other_wants := other_out.valid;
    bank_moves := true;
    other_moves := true;
    if bank_wants then
      bank_lane := lane_of(bank_out.req);
    end;
    if other_wants then
      other_lane := lane_of(other_out.req);
    end;
    if bank_wants & other_wants then
      if bank_lane = other_lane then
        if bank_first[bank_lane] then
          other_moves := false;
        else
          bank_moves := false;
        end;
        bank_first[bank_lane] := !bank_first[bank_lane];
      end;
    end;
    if bank_wants & bank_moves then
      arrival[bank_lane] := bank_out;
    end;
    if other_wants & other_moves then
      arrival[other_lane] := other_out;
      other_out.valid := false;
      undefine other_out.req;
      undefine other_out.data;
    end;

    -- Lane second stage: combine with the stored half or store this one
    for l: lane_t do
      if lane_stage[l].valid then
        r := lane_stage[l].req;
        c := context_of(r);
        assert step[c].active "step result for a context with no step";
        assert req[r].state = REQ_ANSWERED "lane holds a half that was not answered";
        assert lane_stage[l].data = expected_data(r) "half carries the wrong line";
        if !step[c].two then
          step[c].active := false;
          undefine step[c].two;
          release_half(r);
        elsif lane_stage[l].stored.valid then
          assert lane_stage[l].stored.half != half_of(r) "one half combined with itself";
          assert lane_stage[l].stored.data = expected_data(2 * c + lane_stage[l].stored.half)
            "stored half carries the wrong line";
          step[c].active := false;
          undefine step[c].two;
          release_half(2 * c);
          release_half(2 * c + 1);
          written[l] := true;
          written_context[l] := c;
          written_value[l].valid := false;
          undefine written_value[l].half;
          undefine written_value[l].data;
        else
          written[l] := true;
          written_context[l] := c;
          written_value[l].valid := true;
          written_value[l].half := half_of(r);
          written_value[l].data := lane_stage[l].data;
        end;
      end;
    end;

    -- Lane first stage: read the partial buffer, with the write of this
    -- cycle forwarded to it
    for l: lane_t do
      if arrival[l].valid then
        r := arrival[l].req;
        c := context_of(r);
        assert lane_of(r) = l "half steered to the wrong lane";
        lane_stage[l].valid := true;
        lane_stage[l].req := r;
        lane_stage[l].data := arrival[l].data;
        if written[l] & written_context[l] = c then
          lane_stage[l].stored := written_value[l];
        else
          lane_stage[l].stored := partial[c];
        end;
      else
        lane_stage[l].valid := false;
        undefine lane_stage[l].req;
        undefine lane_stage[l].data;
        undefine lane_stage[l].stored;
      end;
      if written[l] then
        partial[written_context[l]] := written_value[l];
      end;
    end;

    if bank_moves then
      -- Data stage: the one data port reads for a hit or writes for a fill
      next_out.valid := false;
      switch data_op.access
      case ACCESS_READ:
        assert way_data[data_op.way] = data_op.line "hit reads a line that a fill overwrote";
        next_out.valid := true;
        next_out.req := data_op.req;
        next_out.data := way_data[data_op.way];
      case ACCESS_WRITE:
        way_data[data_op.way] := data_op.line;
        next_out.valid := true;
        next_out.req := data_op.req;
        next_out.data := data_op.line;
      case ACCESS_PASS:
        next_out.valid := true;
        next_out.req := data_op.req;
        next_out.data := data_op.line;
      else
      end;
      if next_out.valid then
        assert req[next_out.req].state = REQ_PIPE "answer for a slot that is not waiting";
        req[next_out.req].state := REQ_ANSWERED;
      else
        undefine next_out.req;
        undefine next_out.data;
      end;
      bank_out := next_out;

      -- Tag stage: tag compare, MSHR search and fill tag write in one cycle
      undefine next_data_op;
      next_data_op.access := ACCESS_NONE;
      switch tag_op.kind
      case OP_LOOKUP:
        r := tag_op.req;
        hit := false;
        for w: way_t do
          if !hit & way_valid[w] & way_tag[w] = tag_op.line then
            hit := true;
            hit_way := w;
          end;
        end;
        if hit then
          next_data_op.access := ACCESS_READ;
          next_data_op.req := r;
          next_data_op.line := tag_op.line;
          next_data_op.way := hit_way;
        else
          placed := false;
          for m: mshr_t do
            if !placed & mshr[m].state != MSHR_FREE & mshr[m].line = tag_op.line then
              req[r].next := mshr[m].head;
              mshr[m].head := r;
              req[r].state := REQ_CHAINED;
              placed := true;
            end;
          end;
          for m: mshr_t do
            if !placed & mshr[m].state = MSHR_FREE then
              mshr[m].state := MSHR_READ;
              mshr[m].line := tag_op.line;
              mshr[m].head := r;
              undefine req[r].next;
              req[r].state := REQ_CHAINED;
              placed := true;
            end;
          end;
          if !placed then
            req[r].state := REQ_DIRECT;
          end;
        end;
      case OP_FILL_FIRST:
        assert !cached(tag_op.line) "fill meets its own tag in the set";
        way_valid[victim] := true;
        way_tag[victim] := tag_op.line;
        m := fill.mshr;
        r := mshr[m].head;
        assert req[r].state = REQ_CHAINED "fill target is not chained";
        req[r].state := REQ_PIPE;
        next_data_op.access := ACCESS_WRITE;
        next_data_op.req := r;
        next_data_op.line := tag_op.line;
        next_data_op.way := victim;
        if isundefined(req[r].next) then
          fill.state := FILL_EMPTY;
          undefine fill.mshr;
          undefine fill.line;
          undefine fill.cursor;
        else
          fill.state := FILL_WALK;
          fill.cursor := req[r].next;
        end;
        mshr[m].state := MSHR_FREE;
        undefine mshr[m].line;
        undefine mshr[m].head;
        undefine req[r].next;
      case OP_FILL_NEXT:
        next_data_op.access := ACCESS_PASS;
        next_data_op.req := tag_op.req;
        next_data_op.line := tag_op.line;
      case OP_DIRECT:
        next_data_op.access := ACCESS_PASS;
        next_data_op.req := tag_op.req;
        next_data_op.line := tag_op.line;
      else
      end;
      data_op := next_data_op;

      -- Input: a fill pass takes the slot; a lookup enters otherwise. The
      -- input sees the fill queue as it was at the start of the cycle, so
      -- a chain's second pass follows its first by two cycles.
      undefine next_tag_op;
      next_tag_op.kind := OP_NONE;
      switch fill_at_start
      case FILL_NEW:
        next_tag_op.kind := OP_FILL_FIRST;
        next_tag_op.line := fill.line;
        fill.state := FILL_HELD;
      case FILL_WALK:
        r := fill.cursor;
        assert req[r].state = REQ_CHAINED "fill target is not chained";
        req[r].state := REQ_PIPE;
        next_tag_op.kind := OP_FILL_NEXT;
        next_tag_op.req := r;
        next_tag_op.line := fill.line;
        if isundefined(req[r].next) then
          fill.state := FILL_EMPTY;
          undefine fill.mshr;
          undefine fill.line;
          undefine fill.cursor;
        else
          fill.cursor := req[r].next;
        end;
        undefine req[r].next;
      case FILL_DIRECT:
        r := fill.cursor;
        assert req[r].state = REQ_DIRECT "direct line for a slot without a direct read";
        req[r].state := REQ_PIPE;
        next_tag_op.kind := OP_DIRECT;
        next_tag_op.req := r;
        next_tag_op.line := fill.line;
        fill.state := FILL_EMPTY;
        undefine fill.line;
        undefine fill.cursor;
      else
        if pick != REQ_COUNT then
          req[pick].state := REQ_PIPE;
          next_tag_op.kind := OP_LOOKUP;
          next_tag_op.req := pick;
          next_tag_op.line := req[pick].line;
        end;
      end;
      tag_op := next_tag_op;
    end;
  end;
end;

startstate
begin
  for r: req_t do
    req[r].state := REQ_IDLE;
  end;
  for c: context_t do
    step[c].active := false;
    partial[c].valid := false;
  end;
  for w: way_t do
    way_valid[w] := false;
  end;
  for m: mshr_t do
    mshr[m].state := MSHR_FREE;
  end;
  fill.state := FILL_EMPTY;
  tag_op.kind := OP_NONE;
  data_op.access := ACCESS_NONE;
  bank_out.valid := false;
  other_out.valid := false;
  for l: lane_t do
    bank_first[l] := true;
    lane_stage[l].valid := false;
  end;
end;

-- Properties

invariant "no set holds one tag twice"
  forall a: way_t do forall b: way_t do
    a = b | !way_valid[a] | !way_valid[b] | way_tag[a] != way_tag[b]
  end end;

invariant "partial buffer empty without a two-bucket step"
  forall c: context_t do !partial[c].valid | (step[c].active & step[c].two) end;

liveness "every step completes"
  forall c: context_t do !step[c].active end
  & tag_op.kind = OP_NONE & data_op.access = ACCESS_NONE & !bank_out.valid
  & fill.state = FILL_EMPTY;
