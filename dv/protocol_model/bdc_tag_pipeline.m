-- tag record pipeline of one ring, one rule per core cycle

const
  TAGS: 2;
  GENS: 2;

  -- rules that the model led to, 1 as specified
  RETURN_INTERLOCK: 1;
  DEADLINE_INTERLOCK: 1;

type
  tag_t: scalarset(TAGS);
  gen_t: 0..GENS-1;
  port_t: enum {P, S};
  launch_t: enum {LAUNCH_P, LAUNCH_BOTH};

  record_t: record
    live: boolean;
    gen: gen_t;
    expected: array [port_t] of boolean;
    returned: array [port_t] of boolean;
  end;

  decision_t: record
    accept: boolean;
    first: boolean;
    retire: boolean;
  end;

  return_t: record
    valid: boolean;
    tag: tag_t;
    id: port_t;
    gen: gen_t;
    complete: boolean;
    decision: decision_t;
  end;

  deadline_t: record
    valid: boolean;
    tag: tag_t;
    gen: gen_t;
    retire: boolean;
  end;

var
  tag_ram: array [tag_t] of record_t;
  free_count: 0..TAGS;
  free_list: array [0..TAGS-1] of tag_t;

  -- return processor: lookup, check, update
  lookup: return_t;
  check: return_t;
  update: return_t;

  -- deadline checker: lookup, retire
  deadline_lookup: deadline_t;
  deadline_retire: deadline_t;

  retired: array [tag_t] of 0..1;

function decide(r: record_t; c: return_t): decision_t;
var
  d: decision_t;
begin
  d.accept := r.live;
  if d.accept then
    d.accept := r.gen = c.gen & r.expected[c.id] & !r.returned[c.id];
  endif;
  d.first := false;
  d.retire := false;
  if d.accept then
    d.first := !r.returned[P] & !r.returned[S];
    d.retire := c.complete |
                forall p: port_t do r.expected[p] = (r.returned[p] | p = c.id) endforall;
  endif;
  return d;
end;

function owned_by_return(t: tag_t): boolean;
begin
  return (check.valid & check.tag = t) | (update.valid & update.tag = t);
end;

function owned_by_deadline(t: tag_t): boolean;
begin
  return deadline_retire.valid & deadline_retire.tag = t;
end;

procedure idle_return(var r: return_t);
begin
  undefine r;
  r.valid := false;
end;

procedure idle_deadline(var d: deadline_t);
begin
  undefine d;
  d.valid := false;
end;

procedure free_tag(t: tag_t);
begin
  undefine tag_ram[t].expected;
  undefine tag_ram[t].returned;
  tag_ram[t].live := false;
  free_list[free_count] := t;
  free_count := free_count + 1;
end;

startstate "reset"
var
  free_index: 0..TAGS;
begin
  undefine tag_ram;
  undefine free_list;
  free_index := 0;
  for t: tag_t do
    tag_ram[t].live := false;
    tag_ram[t].gen := 0;
    free_list[free_index] := t;
    free_index := free_index + 1;
    retired[t] := 0;
  endfor;
  free_count := TAGS;
  idle_return(lookup);
  idle_return(check);
  idle_return(update);
  idle_deadline(deadline_lookup);
  idle_deadline(deadline_retire);
end;

-- a return header and a due deadline head wait in their lookup registers for the
-- next edge
ruleset rt: tag_t; rid: port_t; rgen: gen_t; rcomplete: boolean do
  rule "return arrives"
    !lookup.valid
  ==>
  begin
    lookup.valid := true;
    lookup.tag := rt;
    lookup.id := rid;
    lookup.gen := rgen;
    lookup.complete := rcomplete;
  endrule;
endruleset;

ruleset dt: tag_t; dgen: gen_t do
  rule "deadline due"
    !deadline_lookup.valid
  ==>
  begin
    deadline_lookup.valid := true;
    deadline_lookup.tag := dt;
    deadline_lookup.gen := dgen;
  endrule;
endruleset;

-- inputs at the edge: an allocation and whether the frame in check still streams
ruleset allocate: boolean; launch: launch_t; streaming: boolean do
  rule "core cycle"
    allocate | launch = LAUNCH_P
  ==>
  var
    port_busy: boolean;
    capture: boolean;
    captured: record_t;
    deadline_capture: boolean;
    deadline_captured: record_t;
    now: decision_t;
    t: tag_t;
  begin
    -- reads see the array as it was at the start of the cycle
    capture := lookup.valid & !(check.valid & streaming);
    if capture & RETURN_INTERLOCK = 1 & owned_by_return(lookup.tag) then
      capture := false;
    endif;
    if capture & DEADLINE_INTERLOCK = 1 & owned_by_deadline(lookup.tag) then
      capture := false;
    endif;
    if capture then captured := tag_ram[lookup.tag]; endif;

    -- one read port, the return first
    deadline_capture := deadline_lookup.valid & !deadline_retire.valid & !capture;
    if deadline_capture & DEADLINE_INTERLOCK = 1 & owned_by_return(deadline_lookup.tag) then
      deadline_capture := false;
    endif;
    if deadline_capture then deadline_captured := tag_ram[deadline_lookup.tag]; endif;

    -- single write port, update first
    port_busy := false;
    if update.valid then
      if update.decision.accept then
        t := update.tag;
        now := decide(tag_ram[t], update);
        assert now.accept "update of a copy that is no longer accepted";
        assert now.first = update.decision.first "merge decided on a stale record";
        assert now.retire = update.decision.retire "retire decided on a stale record";
        tag_ram[t].returned[update.id] := true;
        if update.decision.retire then
          assert retired[t] = 0 "tag retired twice";
          retired[t] := 1;
          free_tag(t);
        endif;
        port_busy := true;
      endif;
      idle_return(update);
    endif;

    if deadline_retire.valid then
      if !deadline_retire.retire then
        idle_deadline(deadline_retire);
      elsif !port_busy then
        t := deadline_retire.tag;
        assert tag_ram[t].live & tag_ram[t].gen = deadline_retire.gen
          "deadline retired a tag that is no longer live";
        assert retired[t] = 0 "tag retired twice";
        retired[t] := 1;
        free_tag(t);
        port_busy := true;
        idle_deadline(deadline_retire);
      endif;
    endif;

    if allocate & free_count > 0 & !port_busy then
      t := free_list[0];
      for i: 0..TAGS-2 do
        if i + 1 < free_count then free_list[i] := free_list[i + 1]; endif;
      endfor;
      free_count := free_count - 1;
      undefine free_list[free_count];
      assert !tag_ram[t].live "tag allocated before it retired";
      tag_ram[t].live := true;
      tag_ram[t].gen := (tag_ram[t].gen + 1) % GENS;
      tag_ram[t].expected[P] := true;
      tag_ram[t].expected[S] := launch = LAUNCH_BOTH;
      tag_ram[t].returned[P] := false;
      tag_ram[t].returned[S] := false;
      retired[t] := 0;
    endif;

    -- advance the return pipeline
    if check.valid & !streaming then
      update := check;
      idle_return(check);
    endif;
    if capture then
      check := lookup;
      check.decision := decide(captured, lookup);
      idle_return(lookup);
    endif;

    -- advance the deadline checker
    if deadline_capture then
      deadline_retire := deadline_lookup;
      deadline_retire.retire := deadline_captured.live &
                                deadline_captured.gen = deadline_lookup.gen;
      idle_deadline(deadline_lookup);
    endif;
  endrule;
endruleset;

invariant "every tag is live or free exactly once"
  forall t: tag_t do
    (tag_ram[t].live &
     !exists i: 0..TAGS-1 do i < free_count & free_list[i] = t endexists) |
    (!tag_ram[t].live &
     exists i: 0..TAGS-1 do i < free_count & free_list[i] = t endexists)
  endforall;
