-- tag lifecycle of one ring at the message level

const
  TAGS: 2;
  GENS: 2;
  SLOTS: 1;
  NODES: 2;
  CYCLES: 4;
  IN_FLIGHT: 2;
  COPIES: 4;
  DEADLINES: 6;
  BREAKS: 1;
  REFUSALS: 2;

  -- rules that the models led to, 1 as specified
  RX_QUEUES: 1;
  OLDER_OUTPUTS_IGNORED: 1;
  STAGGERED_OPENING: 1;
  HEAL_ORDER: 1;
  DEADLINE_MARK: 1;
  DEFERRED_ZERO: 1;
  OPENING_AFTER_FORWARDING: 1;
  DRAIN_BEFORE_COMPLETION: 1;
  CYCLE_CHECK: 1;
  ARRIVAL_HOLD: 1;

  -- 1 models the arrival marks and the held state; 0 stands in for their effect
  -- by letting a deadline pass in the first mode only once no copy is stored
  MARKS: 1;

type
  tag_t: 0..TAGS-1;
  gen_t: 0..GENS-1;
  cycle_t: 0..CYCLES-1;
  slot_t: 0..SLOTS-1;
  node_t: 1..NODES;
  hop_t: 0..NODES;
  seg_t: 0..NODES;
  dir_t: enum {FWD, REV};
  port_t: enum {P, S};
  queue_kind_t: 0..1;
  mode_t: enum {NORMAL, BROKEN, REVERSED};
  status_t: enum {PENDING, GOOD, FLAGGED, LOST};

  copy_t: record
    tag: tag_t;
    gen: gen_t;
    id: port_t;
    cycle: cycle_t;
    hop: hop_t;
    forwarded: boolean;
    done: array [node_t] of boolean;
    after_opening: boolean;
    current: boolean;
  end;

  queue_t: record
    count: 0..COPIES;
    entry: array [0..COPIES-1] of copy_t;
  end;

  tag_rec_t: record
    live: boolean;
    gen: gen_t;
    cycle: cycle_t;
    slot: slot_t;
    expected: array [port_t] of boolean;
    returned: array [port_t] of boolean;
    forwarded: boolean;
    held: boolean;
    disturbed: boolean;
  end;

  mark_t: record
    valid: boolean;
    gen: gen_t;
    cycle: cycle_t;
    whole: boolean;
  end;

  refusal_t: record
    cycle: cycle_t;
    slot: slot_t;
  end;

  deadline_t: record
    tag: tag_t;
    gen: gen_t;
    forwarded: boolean;
  end;

  area_t: record
    cycle: cycle_t;
    done: array [node_t] of boolean;
    twice: boolean;
  end;

var
  -- checker mode: deadlines pass only once the return processor has taken every copy
-- of their journey, otherwise also while a copy waits in a buffer
  timely: boolean;

  -- tracker
  tags: array [tag_t] of tag_rec_t;
  free_count: 0..TAGS;
  free_list: array [0..TAGS-1] of tag_t;
  marks: array [tag_t] of array [port_t] of mark_t;
  deadline_count: 0..DEADLINES;
  deadlines: array [0..DEADLINES-1] of deadline_t;
  outstanding: array [cycle_t] of 0..TAGS+REFUSALS;
  refusal_count: 0..REFUSALS;
  refusals: array [0..REFUSALS-1] of refusal_t;

  -- pacer and images
  launch_cycle: cycle_t;
  next_slot: slot_t;
  fill_cycle: cycle_t;
  status: array [cycle_t] of array [slot_t] of status_t;
  area: array [slot_t] of area_t;

  -- redundancy
  mode: mode_t;
  link: array [seg_t] of boolean;
  left_closed: array [seg_t] of boolean;
  right_closed: array [seg_t] of boolean;
  opening: boolean;
  breaks_left: 0..BREAKS;
  applied: array [node_t] of cycle_t;

  -- wires and buffers
  wire: array [seg_t] of array [dir_t] of queue_t;
  rx: array [port_t] of array [queue_kind_t] of queue_t;
  forward_out: queue_t;

-- cycle arithmetic

function cycle_after(c: cycle_t): cycle_t;
begin
  return (c + 1) % CYCLES;
end;

function distance(origin: cycle_t; target: cycle_t): 0..CYCLES-1;
begin
  return (target + CYCLES - origin) % CYCLES;
end;

function is_older(c: cycle_t; reference: cycle_t): boolean;
begin
  return distance(reference, c) >= CYCLES / 2;
end;

-- queues

procedure push(var q: queue_t; c: copy_t);
begin
  assert q.count < COPIES "queue overflow";
  q.entry[q.count] := c;
  q.count := q.count + 1;
end;

procedure pop(var q: queue_t);
begin
  for i: 0..COPIES-2 do
    if i + 1 < q.count then
      q.entry[i] := q.entry[i + 1];
    endif;
  endfor;
  q.count := q.count - 1;
  undefine q.entry[q.count];
end;

procedure empty_queue(var q: queue_t);
begin
  q.count := 0;
  undefine q.entry;
end;

procedure stale_in(var q: queue_t; t: tag_t; g: gen_t);
begin
  for i: 0..COPIES-1 do
    if i < q.count then
      if q.entry[i].tag = t & q.entry[i].gen = g then
        q.entry[i].current := false;
      endif;
    endif;
  endfor;
end;

function journey_in(q: queue_t; t: tag_t; g: gen_t; f: boolean): boolean;
begin
  for i: 0..COPIES-1 do
    if i < q.count then
      if q.entry[i].tag = t & q.entry[i].gen = g & q.entry[i].forwarded = f then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function journey_on_ring(t: tag_t; g: gen_t; f: boolean): boolean;
begin
  for s: seg_t do
    for d: dir_t do
      if journey_in(wire[s][d], t, g, f) then return true; endif;
    endfor;
  endfor;
  return false;
end;

function journey_stored(t: tag_t; g: gen_t; f: boolean): boolean;
begin
  for p: port_t do
    for k: queue_kind_t do
      if journey_in(rx[p][k], t, g, f) then return true; endif;
    endfor;
  endfor;
  return journey_in(forward_out, t, g, f);
end;

function in_flight_before_opening(): boolean;
begin
  for s: seg_t do
    for d: dir_t do
      for i: 0..COPIES-1 do
        if i < wire[s][d].count then
          if !wire[s][d].entry[i].after_opening then return true; endif;
        endif;
      endfor;
    endfor;
  endfor;
  return forward_out.count > 0;
end;

procedure forget_opening(var q: queue_t);
begin
  for i: 0..COPIES-1 do
    if i < q.count then
      q.entry[i].after_opening := false;
    endif;
  endfor;
end;

-- ring

function ring_whole(): boolean;
begin
  return forall s: seg_t do
    link[s] & !left_closed[s] & !right_closed[s]
  endforall & !opening;
end;

function left_passes(s: seg_t; c: copy_t): boolean;
begin
  return link[s] & (!left_closed[s] | (opening & c.after_opening));
end;

function right_passes(s: seg_t; c: copy_t): boolean;
begin
  return link[s] & (!right_closed[s] | (opening & c.after_opening));
end;

procedure node_process(j: node_t; var c: copy_t);
begin
  if !isundefined(applied[j]) & is_older(c.cycle, applied[j]) then
    if OLDER_OUTPUTS_IGNORED = 0 then
      error "node applied outputs of an older cycle";
    endif;
  else
    applied[j] := c.cycle;
  endif;
  assert !c.done[j] "copy processed twice by one node";
  assert c.hop < NODES "hop count overflow";
  c.hop := c.hop + 1;
  c.done[j] := true;
end;

procedure clear_mark(t: tag_t; q: port_t);
begin
  marks[t][q].valid := false;
  undefine marks[t][q].gen;
  undefine marks[t][q].cycle;
  undefine marks[t][q].whole;
end;

-- a receive buffer reports every frame it queues, stale or not, and the report is
-- written without reading the record
procedure deliver(p: port_t; c: copy_t);
begin
  if RX_QUEUES = 1 & c.forwarded then
    push(rx[p][1], c);
  else
    push(rx[p][0], c);
  endif;
  if MARKS = 1 then
    marks[c.tag][c.id].valid := true;
    marks[c.tag][c.id].gen := c.gen;
    marks[c.tag][c.id].cycle := c.cycle;
    marks[c.tag][c.id].whole := c.hop = NODES;
  endif;
end;

-- tracker

procedure push_deadline(t: tag_t; g: gen_t; f: boolean);
begin
  assert deadline_count < DEADLINES "deadline fifo overflow";
  deadlines[deadline_count].tag := t;
  deadlines[deadline_count].gen := g;
  deadlines[deadline_count].forwarded := f;
  deadline_count := deadline_count + 1;
end;

procedure pop_deadline();
begin
  for i: 0..DEADLINES-2 do
    if i + 1 < deadline_count then
      deadlines[i] := deadlines[i + 1];
    endif;
  endfor;
  deadline_count := deadline_count - 1;
  undefine deadlines[deadline_count];
end;

function deadline_matches(e: deadline_t): boolean;
begin
  return tags[e.tag].live & tags[e.tag].gen = e.gen &
         (DEADLINE_MARK = 0 | tags[e.tag].forwarded = e.forwarded);
end;

-- the head is compared every core cycle, so a stale head never lingers
procedure discard_stale_heads();
begin
  while deadline_count > 0 & !deadline_matches(deadlines[0]) do
    pop_deadline();
  end;
end;

function arrived(t: tag_t; q: port_t): boolean;
begin
  return marks[t][q].valid & marks[t][q].gen = tags[t].gen &
         marks[t][q].cycle = tags[t].cycle &
         tags[t].expected[q] & !tags[t].returned[q];
end;

-- every copy still awaited is stored, or one stored with hop count N
function covered(t: tag_t): boolean;
begin
  return forall q: port_t do
           !(tags[t].expected[q] & !tags[t].returned[q]) | arrived(t, q)
         endforall |
         exists q: port_t do arrived(t, q) & marks[t][q].whole endexists;
end;

function copy_stored(t: tag_t): boolean;
begin
  for p: port_t do
    for k: queue_kind_t do
      for i: 0..COPIES-1 do
        if i < rx[p][k].count then
          if rx[p][k].entry[i].tag = t & rx[p][k].entry[i].current then return true; endif;
        endif;
      endfor;
    endfor;
  endfor;
  return false;
end;

function area_good(s: slot_t): boolean;
begin
  return !area[s].twice & forall j: node_t do area[s].done[j] endforall;
end;

procedure retire(t: tag_t; outcome: status_t);
var
  g: gen_t;
  c: cycle_t;
begin
  assert tags[t].live "tag retired twice";
  g := tags[t].gen;
  c := tags[t].cycle;
  if timely & !tags[t].disturbed then
    assert outcome = GOOD "frame lost or flagged with no break during its flight";
  endif;
  status[c][tags[t].slot] := outcome;
  if outcome = LOST & DEFERRED_ZERO = 0 then
    area[tags[t].slot].cycle := c;
    for j: node_t do area[tags[t].slot].done[j] := false; endfor;
    area[tags[t].slot].twice := false;
  endif;

  for s: seg_t do
    for d: dir_t do stale_in(wire[s][d], t, g); endfor;
  endfor;
  for p: port_t do
    for k: queue_kind_t do stale_in(rx[p][k], t, g); endfor;
  endfor;
  stale_in(forward_out, t, g);

  assert outstanding[c] > 0 "outstanding count underflow";
  outstanding[c] := outstanding[c] - 1;
  tags[t].live := false;
  undefine tags[t].cycle;
  undefine tags[t].slot;
  undefine tags[t].expected;
  undefine tags[t].returned;
  undefine tags[t].forwarded;
  undefine tags[t].held;
  undefine tags[t].disturbed;
  free_list[free_count] := t;
  free_count := free_count + 1;
  discard_stale_heads();
end;

function forward_candidate(p: port_t; c: copy_t): boolean;
begin
  return p = P & c.id = P & !c.forwarded & c.hop < NODES &
         tags[c.tag].live & tags[c.tag].gen = c.gen & !tags[c.tag].expected[S];
end;

function must_wait(p: port_t; c: copy_t): boolean;
begin
  return distance(fill_cycle, c.cycle) > 0 & !is_older(c.cycle, fill_cycle) &
         !forward_candidate(p, c);
end;

function s_port_open(): boolean;
begin
  return link[NODES] & (!right_closed[NODES] | opening);
end;

procedure write_area(c: copy_t);
begin
  alias a: area[tags[c.tag].slot] do
    if isundefined(a.cycle) then
      a.cycle := c.cycle;
      a.done := c.done;
      a.twice := false;
    elsif a.cycle != c.cycle then
      a.cycle := c.cycle;
      a.done := c.done;
      a.twice := false;
    else
      for j: node_t do
        if a.done[j] & c.done[j] then a.twice := true; endif;
        a.done[j] := a.done[j] | c.done[j];
      endfor;
    endif;
  endalias;
end;

function live_in_cycle(c: cycle_t): 0..TAGS;
var
  n: 0..TAGS;
begin
  n := 0;
  for t: tag_t do
    if tags[t].live then
      if tags[t].cycle = c then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function holders(t: tag_t): 0..TAGS+1;
var
  n: 0..TAGS+1;
begin
  n := 0;
  if tags[t].live then n := 1; endif;
  for i: 0..TAGS-1 do
    if i < free_count then
      if free_list[i] = t then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function launch_port(c: copy_t): port_t;
begin
  if c.forwarded then return S; endif;
  return c.id;
end;

ruleset choice: boolean do
startstate "reset"
begin
  timely := choice;
  undefine tags;
  undefine marks;
  for t: tag_t do
    tags[t].live := false;
    tags[t].gen := 0;
    free_list[t] := t;
    for q: port_t do marks[t][q].valid := false; endfor;
  endfor;
  free_count := TAGS;
  deadline_count := 0;
  undefine deadlines;
  for c: cycle_t do outstanding[c] := 0; endfor;
  refusal_count := 0;
  undefine refusals;
  launch_cycle := 0;
  next_slot := 0;
  fill_cycle := 0;
  undefine status;
  undefine area;
  mode := NORMAL;
  for s: seg_t do
    link[s] := true;
    left_closed[s] := false;
    right_closed[s] := false;
  endfor;
  opening := false;
  breaks_left := BREAKS;
  undefine applied;
  for s: seg_t do
    for d: dir_t do empty_queue(wire[s][d]); endfor;
  endfor;
  for p: port_t do
    for k: queue_kind_t do empty_queue(rx[p][k]); endfor;
  endfor;
  empty_queue(forward_out);
endstartstate;
endruleset;

-- pacer and builder

function copy_on_ring(t: tag_t): boolean;
begin
  for s: seg_t do
    for d: dir_t do
      for i: 0..COPIES-1 do
        if i < wire[s][d].count then
          if wire[s][d].entry[i].tag = t then return true; endif;
        endif;
      endfor;
    endfor;
  endfor;
  return false;
end;

function cycle_in(q: queue_t; c: cycle_t): boolean;
begin
  for i: 0..COPIES-1 do
    if i < q.count then
      if q.entry[i].cycle = c then return true; endif;
    endif;
  endfor;
  return false;
end;

function cycle_seen(c: cycle_t): boolean;
begin
  for s: seg_t do
    for d: dir_t do
      if cycle_in(wire[s][d], c) then return true; endif;
    endfor;
  endfor;
  for p: port_t do
    for k: queue_kind_t do
      if cycle_in(rx[p][k], c) then return true; endif;
    endfor;
  endfor;
  return cycle_in(forward_out, c);
end;

-- a tag comes back round the free list, and a cycle number round its count, long
-- after their copies have gone
rule "launch"
  distance(fill_cycle, launch_cycle) < IN_FLIGHT &
  (free_count = 0 | !copy_on_ring(free_list[0])) &
  (next_slot != 0 | !cycle_seen(launch_cycle))
==>
var
  t: tag_t;
  c: copy_t;
  on_p: boolean;
  on_s: boolean;
begin
  if next_slot = 0 & mode = BROKEN & ring_whole() then
    mode := NORMAL;
  endif;

  on_p := mode != REVERSED & link[0] & (!left_closed[0] | opening);
  on_s := (mode = BROKEN | mode = REVERSED) & s_port_open();

  if free_count = 0 then
    -- a frame refused a tag passes the retirement queue once, with no tag, and
    -- counts in its cycle until the return processor takes it
    assert refusal_count < REFUSALS "refusal queue overflow";
    refusals[refusal_count].cycle := launch_cycle;
    refusals[refusal_count].slot := next_slot;
    refusal_count := refusal_count + 1;
    outstanding[launch_cycle] := outstanding[launch_cycle] + 1;
    status[launch_cycle][next_slot] := PENDING;
  elsif !on_p & !on_s then
    status[launch_cycle][next_slot] := LOST;
  else
    t := free_list[0];
    for i: 0..TAGS-2 do
      if i + 1 < free_count then free_list[i] := free_list[i + 1]; endif;
    endfor;
    free_count := free_count - 1;
    undefine free_list[free_count];

    assert !tags[t].live "tag allocated before it retired";
    tags[t].live := true;
    tags[t].gen := (tags[t].gen + 1) % GENS;
    tags[t].cycle := launch_cycle;
    tags[t].slot := next_slot;
    tags[t].expected[P] := on_p;
    tags[t].expected[S] := on_s;
    tags[t].returned[P] := false;
    tags[t].returned[S] := false;
    tags[t].forwarded := false;
    tags[t].held := false;
    tags[t].disturbed := false;
    outstanding[launch_cycle] := outstanding[launch_cycle] + 1;
    status[launch_cycle][next_slot] := PENDING;
    push_deadline(t, tags[t].gen, false);

    c.tag := t;
    c.gen := tags[t].gen;
    c.cycle := launch_cycle;
    c.hop := 0;
    c.forwarded := false;
    for j: node_t do c.done[j] := false; endfor;
    c.after_opening := opening;
    c.current := true;
    if on_p then
      c.id := P;
      push(wire[0][FWD], c);
    endif;
    if on_s then
      c.id := S;
      push(wire[NODES][REV], c);
    endif;
  endif;

  if next_slot = SLOTS - 1 then
    next_slot := 0;
    launch_cycle := cycle_after(launch_cycle);
  else
    next_slot := next_slot + 1;
  endif;
endrule;

-- wires and nodes

-- a frame from the opening on comes out of the repaired segment only behind every
-- older copy, which the choice of healing direction guarantees
function held_at_opening(s: seg_t; c: copy_t): boolean;
begin
  return HEAL_ORDER = 1 & opening & c.after_opening &
         (left_closed[s] | right_closed[s]) & in_flight_before_opening();
end;

ruleset s: seg_t do
  rule "forward hop"
    wire[s][FWD].count > 0 &
    !held_at_opening(s, wire[s][FWD].entry[0])
  ==>
  var
    c: copy_t;
  begin
    c := wire[s][FWD].entry[0];
    pop(wire[s][FWD]);
    if s = NODES then
      deliver(S, c);
    else
      if c.id = P then node_process(s + 1, c); endif;
      if left_passes(s + 1, c) then
        push(wire[s + 1][FWD], c);
      else
        assert c.id = P & right_passes(s, c) "frame turned back at both ports";
        push(wire[s][REV], c);
      endif;
    endif;
  endrule;

  rule "reverse hop"
    wire[s][REV].count > 0 &
    !held_at_opening(s, wire[s][REV].entry[0])
  ==>
  var
    c: copy_t;
  begin
    c := wire[s][REV].entry[0];
    pop(wire[s][REV]);
    if s = 0 then
      deliver(P, c);
    else
      if c.id = S then node_process(s, c); endif;
      if right_passes(s - 1, c) then
        push(wire[s - 1][REV], c);
      else
        if c.id = P then node_process(s, c); endif;
        assert left_passes(s, c) "frame turned back at both ports";
        push(wire[s][FWD], c);
      endif;
    endif;
  endrule;
endruleset;

rule "send forwarded copy"
  forward_out.count > 0 & s_port_open()
==>
var
  c: copy_t;
begin
  c := forward_out.entry[0];
  pop(forward_out);
  c.after_opening := opening;
  push(wire[NODES][REV], c);
endrule;

-- return processor

ruleset p: port_t; k: queue_kind_t do
  rule "serve return"
    rx[p][k].count > 0 & !must_wait(p, rx[p][k].entry[0])
  ==>
  var
    c: copy_t;
    t: tag_t;
    outcome: status_t;
  begin
    c := rx[p][k].entry[0];
    pop(rx[p][k]);
    t := c.tag;

    if is_older(c.cycle, fill_cycle) then
      assert !c.current "copy of a completed cycle still current";
    elsif !tags[t].live | tags[t].gen != c.gen |
          (CYCLE_CHECK = 1 & tags[t].cycle != c.cycle) then
      assert !c.current "current copy dropped as stale";
    else
      assert c.current "stale copy accepted";
      assert tags[t].cycle = c.cycle "copy accepted into another cycle";

      if forward_candidate(p, c) & tags[t].held then
        -- the hand-off clears the mark that held the frame and completes nothing, so
        -- the frame retires lost; the design still sends the copy and drops its return
        -- as stale, which the model leaves out
        clear_mark(t, P);
        retire(t, LOST);
      elsif forward_candidate(p, c) then
        assert s_port_open() "partial copy with no way out of S";
        clear_mark(t, P);
        tags[t].forwarded := true;
        push_deadline(t, c.gen, true);
        discard_stale_heads();
        c.forwarded := true;
        push(forward_out, c);
        mode := BROKEN;
      else
        assert tags[t].expected[c.id] "copy from a port that was not launched on";
        assert !tags[t].returned[c.id] "copy returned twice";
        assert c.cycle = fill_cycle "copy written outside the cycle being filled";
        write_area(c);
        tags[t].returned[c.id] := true;

        if c.hop < NODES & launch_port(c) = p then
          mode := BROKEN;
        endif;

        if c.hop = NODES |
           forall q: port_t do tags[t].returned[q] = tags[t].expected[q] endforall then
          if area_good(tags[t].slot) then outcome := GOOD; else outcome := FLAGGED; endif;
          retire(t, outcome);
        endif;
      endif;
    endif;
  endrule;
endruleset;

rule "take refusal"
  refusal_count > 0
==>
var
  e: refusal_t;
begin
  e := refusals[0];
  for i: 0..REFUSALS-2 do
    if i + 1 < refusal_count then refusals[i] := refusals[i + 1]; endif;
  endfor;
  refusal_count := refusal_count - 1;
  undefine refusals[refusal_count];
  status[e.cycle][e.slot] := LOST;
  assert outstanding[e.cycle] > 0 "outstanding count underflow";
  outstanding[e.cycle] := outstanding[e.cycle] - 1;
endrule;

-- deadline fifo, head only

-- a caught copy of a frame launched on P alone, stored and not yet handed to forwarding
function caught_stored(t: tag_t; g: gen_t; f: boolean): boolean;
begin
  return !f & !tags[t].expected[S] & journey_in(rx[P][0], t, g, false);
end;

function deadline_may_pass(e: deadline_t): boolean;
begin
  if journey_on_ring(e.tag, e.gen, e.forwarded) then return false; endif;
  if !timely then return true; endif;
  if MARKS = 0 then return !journey_stored(e.tag, e.gen, e.forwarded); endif;
  return !journey_in(forward_out, e.tag, e.gen, e.forwarded) &
         !caught_stored(e.tag, e.gen, e.forwarded);
end;

-- in the first mode a deadline passes only once no copy of its journey is on the
-- ring, waits to be forwarded or is a caught copy still to be handed over, so the
-- arrival marks must keep a frame whose copies are stored from being lost
rule "deadline"
  deadline_count > 0 &
  (!deadline_matches(deadlines[0]) | deadline_may_pass(deadlines[0]))
==>
var
  e: deadline_t;
begin
  e := deadlines[0];
  pop_deadline();
  if deadline_matches(e) then
    if MARKS = 1 & ARRIVAL_HOLD = 1 & covered(e.tag) then
      tags[e.tag].held := true;
    else
      retire(e.tag, LOST);
      mode := BROKEN;
    endif;
  endif;
endrule;

-- cycle completion and image swap

function return_of_fill_waiting(): boolean;
begin
  return exists p: port_t do
    exists k: queue_kind_t do
      rx[p][k].count > 0 & distance(fill_cycle, rx[p][k].entry[0].cycle) != 1
    endexists
  endexists;
end;

rule "complete cycle"
  fill_cycle != launch_cycle & outstanding[fill_cycle] = 0 &
  (DRAIN_BEFORE_COMPLETION = 0 | !return_of_fill_waiting())
==>
begin
  for s: slot_t do
    assert status[fill_cycle][s] != PENDING "cycle completed with a frame pending";
    if status[fill_cycle][s] = LOST & DEFERRED_ZERO = 1 then
      area[s].cycle := fill_cycle;
      for j: node_t do area[s].done[j] := false; endfor;
      area[s].twice := false;
    endif;
    assert !isundefined(area[s].cycle) "area never written";
    assert area[s].cycle = fill_cycle "image mixes two cycles";
  endfor;
  undefine status[fill_cycle];
  fill_cycle := cycle_after(fill_cycle);
endrule;

-- breaks and healing

ruleset s: seg_t do
  rule "break"
    breaks_left > 0 & ring_whole()
  ==>
  begin
    breaks_left := breaks_left - 1;
    link[s] := false;
    empty_queue(wire[s][FWD]);
    empty_queue(wire[s][REV]);
    for t: tag_t do
      if tags[t].live then tags[t].disturbed := true; endif;
    endfor;
    if s = 0 | s = NODES then
      mode := BROKEN;
    endif;
  endrule;

  rule "link restored"
    !link[s]
  ==>
  begin
    link[s] := true;
    left_closed[s] := true;
    right_closed[s] := true;
  endrule;

  rule "open ports"
    STAGGERED_OPENING = 1 & next_slot = 0 & mode = BROKEN &
    link[s] & left_closed[s] & right_closed[s] & !opening &
    (OPENING_AFTER_FORWARDING = 0 |
     !exists t: tag_t do tags[t].live & !tags[t].expected[S] endexists)
  ==>
  begin
    opening := true;
    mode := NORMAL;
  endrule;

  rule "open ports reversed"
    STAGGERED_OPENING = 1 & next_slot = 0 & mode = BROKEN &
    link[s] & left_closed[s] & right_closed[s] & !opening &
    (OPENING_AFTER_FORWARDING = 0 |
     !exists t: tag_t do tags[t].live & !tags[t].expected[S] endexists)
  ==>
  begin
    opening := true;
    mode := REVERSED;
  endrule;

  rule "open left end"
    STAGGERED_OPENING = 0 & link[s] & left_closed[s]
  ==>
  begin
    left_closed[s] := false;
  endrule;

  rule "open right end"
    STAGGERED_OPENING = 0 & link[s] & right_closed[s]
  ==>
  begin
    right_closed[s] := false;
  endrule;
endruleset;

function ring_idle(): boolean;
begin
  return forall s: seg_t do
    wire[s][FWD].count = 0 & wire[s][REV].count = 0
  endforall & forward_out.count = 0;
end;

rule "back to launching on P"
  mode = REVERSED & next_slot = 0 & ring_whole() & ring_idle()
==>
begin
  mode := NORMAL;
endrule;

rule "ports open"
  opening & !in_flight_before_opening()
==>
begin
  for s: seg_t do
    left_closed[s] := false;
    right_closed[s] := false;
  endfor;
  opening := false;
  for s: seg_t do
    for d: dir_t do forget_opening(wire[s][d]); endfor;
  endfor;
  for p: port_t do
    for k: queue_kind_t do forget_opening(rx[p][k]); endfor;
  endfor;
  forget_opening(forward_out);
endrule;

-- invariants

function refused_in_cycle(c: cycle_t): 0..REFUSALS;
var
  n: 0..REFUSALS;
begin
  n := 0;
  for i: 0..REFUSALS-1 do
    if i < refusal_count then
      if refusals[i].cycle = c then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

invariant "outstanding count matches live tags and refusals"
  forall c: cycle_t do outstanding[c] = live_in_cycle(c) + refused_in_cycle(c) endforall;

invariant "every tag is live or free exactly once"
  forall t: tag_t do holders(t) = 1 endforall;

invariant "every live tag has its deadline queued"
  forall t: tag_t do
    (tags[t].live & !tags[t].held) ->
      exists i: 0..DEADLINES-1 do
        i < deadline_count & deadlines[i].tag = t & deadlines[i].gen = tags[t].gen &
        deadlines[i].forwarded = tags[t].forwarded
      endexists
  endforall;

invariant "live tags belong to cycles in flight"
  forall t: tag_t do
    tags[t].live -> distance(fill_cycle, tags[t].cycle) < IN_FLIGHT
  endforall;

invariant "a held frame has a copy stored"
  forall t: tag_t do
    (tags[t].live & tags[t].held) -> copy_stored(t)
  endforall;
