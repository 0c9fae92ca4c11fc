// Cycles of frames under each scenario, and the test phases.

longint next_cycle;

function automatic tb_frame new_frame(int slot, longint cycle, scenario_e scenario);
  tb_frame f;
  bit [1:0] expected;
  int n;
  f = new();
  f.id = frames.size();
  f.slot = slot;
  f.cycle = cycle;
  f.scenario = scenario;
  f.broken = scenario inside {SC_MERGE, SC_REPLACE, SC_LOST_PARTIAL, SC_POSITION};
  expected = f.broken ? 2'b11 : (scenario == SC_NOT_LAUNCHED ? 2'b00 : 2'b01);
  f.expected = expected;
  frames.push_back(f);
  frames_of_cycle[cycle].push_back(f.id);
  scenario_count[scenario]++;
  f.tag = tracker_allocate(slot, cycle, expected, f.broken, f.id);
  f.gen = tags[f.tag].gen;
  return f;
endfunction

// whole results of every datagram, split between two copies when broken
function automatic void fill_copy(tb_copy c, tb_frame f, bit partial, tb_copy other);
  int n;
  n = datagrams_of(f.slot);
  for (int d = 0; d < n; d++) begin
    bdc_desc_t desc;
    int full;
    int share;
    desc = desc_of(f.slot, d);
    full = desc.expected_wkc;
    if (f.scenario == SC_SHORT_WKC && d == 0) full = full - 1;
    c.in_bytes[d] = {};
    if (other != null) other.in_bytes[d] = {};
    if (!partial) begin
      c.wkc[d] = full;
      for (int i = 0; i < desc.in_len; i++) c.in_bytes[d].push_back(8'(tb_random(scenario_state)));
    end else begin
      if (f.scenario == SC_POSITION) share = 1 + random_below(scenario_state, full);
      else share = random_below(scenario_state, full + 1);
      c.wkc[d] = share;
      other.wkc[d] = full - share;
      if (f.scenario == SC_POSITION && other.wkc[d] == 0) begin
        c.wkc[d] = share - 1;
        other.wkc[d] = 1;
      end
      for (int i = 0; i < desc.in_len; i++) begin
        byte unsigned value;
        byte unsigned mask_a;
        byte unsigned mask_b;
        value  = 8'(tb_random(scenario_state));
        mask_a = 8'(tb_random(scenario_state));
        mask_b = ~mask_a | 8'(tb_random(scenario_state));
        if (c.wkc[d] == 0) begin
          mask_a = 8'h00;
          mask_b = 8'hff;
        end else if (other.wkc[d] == 0) begin
          mask_a = 8'hff;
          mask_b = 8'h00;
        end
        c.in_bytes[d].push_back(value & mask_a);
        other.in_bytes[d].push_back(value & mask_b);
      end
    end
  end
endfunction

// both copies counted a position-addressed datagram
function automatic bit position_both(tb_frame f, tb_copy a, tb_copy b);
  for (int d = 0; d < datagrams_of(f.slot); d++) begin
    if (is_position(desc_of(f.slot, d).command) && a.wkc[d] != 0 && b.wkc[d] != 0) return 1;
  end
  return 0;
endfunction

// copies of one frame: the first list goes out at once, the second after
// the frame's first update
function automatic void plan_frame(tb_frame f, ref tb_copy first[$], ref tb_copy second[$]);
  tb_copy c;
  tb_copy other;
  int k;
  k = 1 + random_below(scenario_state, Nodes - 1);
  case (f.scenario)
    SC_NORMAL, SC_SHORT_WKC, SC_BAD_LENGTH, SC_BAD_STRUCTURE, SC_BAD_FCS, SC_FULL_DROPPED: begin
      c = new_copy(f, 0, 1, Nodes);
      fill_copy(c, f, 0, null);
      // a copy that fails its length or structure is dropped, and its frame is lost
      if (f.scenario == SC_BAD_LENGTH) begin
        c.bad_length = 1;
        c.accept = 0;
        f.flagged = 1;
        expected_errors.push_back(record_key(ERR_LENGTH, f.tag));
      end
      if (f.scenario == SC_BAD_STRUCTURE) begin
        c.structure_at = random_below(scenario_state, datagrams_of(f.slot));
        c.accept = 0;
        f.flagged = 1;
        expected_errors.push_back(record_key(ERR_STRUCTURE, f.tag));
      end
      if (f.scenario == SC_SHORT_WKC) expected_errors.push_back(record_key(ERR_WKC_SHORT, f.tag));
      if (f.scenario == SC_BAD_FCS) begin
        c.status.fcs_error = 1'b1;
        c.accept = 0;
        expected_errors.push_back(record_key(ERR_RX_FCS, 0));
      end
      if (f.scenario == SC_FULL_DROPPED) c.accept = 0;
      if (c.accept) begin
        f.accepted[0] = c;
        expect_copy_events(c, 1, f.scenario == SC_SHORT_WKC);
        hops_expected++;
      end
      first.push_back(c);
    end
    SC_MERGE, SC_POSITION: begin
      c = new_copy(f, 0, 0, k);
      other = new_copy(f, 1, 1, Nodes - k);
      fill_copy(c, f, 1, other);
      f.accepted[0] = c;
      f.accepted[1] = other;
      expect_copy_events(c, 0, 0);
      expect_copy_events(other, 0, 0);
      if (position_both(f, c, other)) expected_errors.push_back(record_key(ERR_STRUCTURE, f.tag));
      if (random_below(scenario_state, 2) == 0) begin
        first.push_back(c);
        second.push_back(other);
      end else begin
        first.push_back(other);
        second.push_back(c);
      end
    end
    SC_REPLACE: begin
      c = new_copy(f, 0, 0, k);
      other = new_copy(f, 1, 1, Nodes - k);
      fill_copy(c, f, 1, other);
      other = new_copy(f, 1, 1, Nodes);
      fill_copy(other, f, 0, null);
      f.accepted[0] = c;
      f.accepted[1] = other;
      expect_copy_events(c, 0, 0);
      expect_copy_events(other, 1, 0);
      first.push_back(c);
      second.push_back(other);
    end
    SC_LOST_PARTIAL: begin
      c = new_copy(f, 0, 0, k);
      other = new_copy(f, 1, 1, Nodes - k);
      fill_copy(c, f, 1, other);
      f.accepted[0] = c;
      expect_copy_events(c, 0, 0);
      first.push_back(c);
    end
    SC_FORWARDED: begin
      c = new_copy(f, 0, 1, Nodes);
      c.forwarded = 1;
      fill_copy(c, f, 0, null);
      f.accepted[0] = c;
      expect_copy_events(c, 1, 0);
      hops_expected++;
      first.push_back(c);
    end
    default: ;
  endcase
  foreach (first[i]) if (first[i].frame == f.id) build_bytes(first[i], f);
  foreach (second[i]) if (second[i].frame == f.id) build_bytes(second[i], f);
endfunction

// extra copies that must be dropped
function automatic tb_copy wrong_tag_copy(tb_frame f);
  tb_copy c;
  int t;
  c = new_copy(f, 0, 1, Nodes);
  fill_copy(c, f, 0, null);
  t = f.tag;
  while (tags[t].live) t = (t + 1 + random_below(scenario_state, 7)) % TagCount;
  c.tag = t;
  c.gen = tags[t].gen + 1;
  c.accept = 0;
  build_bytes(c, f);
  expected_errors.push_back(record_key(ERR_UNKNOWN_TAG, t));
  return c;
endfunction

function automatic tb_copy stale_copy(tb_frame f);
  tb_copy c;
  c = new_copy(f, 0, 1, Nodes);
  fill_copy(c, f, 0, null);
  c.gen = f.gen - 1;
  c.accept = 0;
  build_bytes(c, f);
  expected_errors.push_back(record_key(ERR_STALE_GEN, f.tag));
  return c;
endfunction

// a copy of the other ring, numbered for a later cycle so that a hold would show
function automatic tb_copy other_ring_copy(tb_frame f);
  tb_copy c;
  c = new_copy(f, 0, 1, Nodes);
  fill_copy(c, f, 0, null);
  c.other_ring = 1;
  c.cycle = f.cycle + 1;
  c.accept = 0;
  build_bytes(c, f);
  expected_errors.push_back(record_key(ERR_UNKNOWN_TAG, f.tag));
  return c;
endfunction

// a copy of the right tag and generation with another cycle number
function automatic tb_copy other_cycle_copy(tb_frame f);
  tb_copy c;
  c = new_copy(f, 0, 1, Nodes);
  fill_copy(c, f, 0, null);
  c.cycle  = f.cycle - 2;
  c.accept = 0;
  build_bytes(c, f);
  expected_errors.push_back(record_key(ERR_STALE_GEN, f.tag));
  return c;
endfunction

function automatic tb_copy late_copy(tb_frame f);
  tb_copy c;
  c = new_copy(f, 0, 1, Nodes);
  fill_copy(c, f, 0, null);
  c.accept = 0;
  build_bytes(c, f);
  return c;
endfunction

// one cycle at a time: every copy sent, the second copies after the first
// copy of their frame has been taken, deadlines once nothing else can come

scenario_e basic_mix[13] = '{
    SC_NORMAL,
    SC_SHORT_WKC,
    SC_MERGE,
    SC_REPLACE,
    SC_LOST,
    SC_LOST_PARTIAL,
    SC_NOT_LAUNCHED,
    SC_BAD_LENGTH,
    SC_BAD_STRUCTURE,
    SC_BAD_FCS,
    SC_POSITION,
    SC_FORWARDED,
    SC_MERGE
};

tb_copy late_copies[$];
int drops_expected;

task automatic run_cycle(bit extras);
  tb_frame cycle_frames[$];
  tb_copy first[$];
  tb_copy second[$];
  longint cycle;
  cycle = next_cycle++;
  for (int s = 0; s < SlotsUsed; s++) begin
    tb_frame f;
    f = new_frame(s, cycle, basic_mix[random_below(scenario_state, 13)]);
    cycle_frames.push_back(f);
    plan_frame(f, first, second);
  end
  closed[cycle] = 1;

  // late copies of the last cycle, and wrong or stale copies of this one
  while (late_copies.size() > 0) begin
    expected_drop_tags.push_back(late_copies[0].tag);
    drops_expected++;
    send_queue[1].push_back(late_copies.pop_front());
  end
  if (extras) begin
    foreach (cycle_frames[i]) begin
      if (cycle_frames[i].scenario == SC_NORMAL && random_below(scenario_state, 2) == 0) begin
        send_queue[1].push_back(stale_copy(cycle_frames[i]));
        drops_expected++;
      end
    end
    send_queue[1].push_back(wrong_tag_copy(cycle_frames[0]));
    send_queue[1].push_back(other_ring_copy(cycle_frames[1]));
    drops_expected += 2;
    foreach (cycle_frames[i]) begin
      if (cycle_frames[i].scenario == SC_NORMAL) begin
        send_queue[1].push_back(other_cycle_copy(cycle_frames[i]));
        drops_expected++;
        break;
      end
    end
  end
  foreach (first[i]) send_queue[first[i].port].push_back(first[i]);

  // second copies once the first has been taken
  foreach (second[i]) begin
    while (update_order[second[i].frame].size() == 0) @(negedge clk);
    send_queue[second[i].port].push_back(second[i]);
  end

  // nothing more can come for lost frames
  while (send_queue[0].size() > 0 || send_queue[1].size() > 0 || sending[0] || sending[1]) begin
    @(negedge clk);
  end
  foreach (cycle_frames[i]) begin
    tb_frame f;
    f = cycle_frames[i];
    if (f.scenario inside {SC_LOST, SC_BAD_FCS}) tracker_deadline(f.tag);
    if (f.scenario inside {SC_BAD_LENGTH, SC_BAD_STRUCTURE}) begin
      while (!update_empty.exists(f.id)) @(negedge clk);
      tracker_deadline(f.tag);
    end
    if (f.scenario == SC_LOST_PARTIAL) begin
      while (update_order[f.id].size() == 0) @(negedge clk);
      tracker_deadline(f.tag);
    end
  end
  wait_cycle(cycle);
  if (extras) begin
    foreach (cycle_frames[i]) begin
      if (cycle_frames[i].scenario == SC_NORMAL) begin
        late_copies.push_back(late_copy(cycle_frames[i]));
        break;
      end
    end
  end
endtask

task automatic wait_cycle(longint cycle);
  while (fill <= cycle) @(negedge clk);
endtask

// a DC engine frame is passed whole to its port and retires through its update

task automatic run_dc();
  tb_frame f;
  tb_copy c;
  int tag;
  int words;
  int retired_before;
  f   = frames[frames.size()-1];
  tag = tracker_allocate_dc();
  c   = new_copy(f, 0, 1, Nodes);
  fill_copy(c, f, 0, null);
  c.tag = tag;
  c.gen = tags[tag].gen;
  c.cycle = 0;
  c.dc_frame = 1;
  build_bytes(c, f);
  words = (c.data.size() + 3) / 4;
  for (int w = 0; w < words; w++) begin
    logic [31:0] word;
    word = '0;
    for (int b = 0; b < 4; b++) if (4 * w + b < c.data.size()) word[8*b+:8] = c.data[4*w+b];
    dc_expected.push_back(word);
  end
  dc_tag_expected = tag;
  hops_expected++;
  retired_before = dc_retired;
  send_queue[1].push_back(c);
  while (dc_retired == retired_before || dc_expected.size() > 0) @(negedge clk);
endtask

// a later cycle's copies wait at the head of S while P completes the cycle

task automatic run_hold();
  tb_copy early[$];
  tb_copy late[$];
  tb_copy p_first[$];
  tb_copy p_later[$];
  longint cycle;
  cycle = next_cycle;
  next_cycle += 2;
  for (int c = 0; c < 2; c++) begin
    for (int s = 0; s < SlotsUsed; s++) begin
      tb_frame f;
      tb_copy  first [$];
      tb_copy  second[$];
      f = new_frame(s, cycle + c, SC_MERGE);
      plan_frame(f, first, second);
      foreach (second[i]) first.push_back(second[i]);
      foreach (first[i]) begin
        if (first[i].port == 1 && c == 0) early.push_back(first[i]);
        else if (first[i].port == 1) late.push_back(first[i]);
        else if (c == 0) p_first.push_back(first[i]);
        else p_later.push_back(first[i]);
      end
    end
    closed[cycle+c] = 1;
  end
  foreach (early[i]) send_queue[1].push_back(early[i]);
  foreach (late[i]) send_queue[1].push_back(late[i]);
  while (send_queue[1].size() > 0 || sending[1]) @(negedge clk);
  repeat (200) @(negedge clk);
  if (fill != cycle) fail("cycle completed without its P copies");
  if (!main_valid[1]) fail("no later copy waiting at the head of S");
  foreach (p_first[i]) send_queue[0].push_back(p_first[i]);
  foreach (p_later[i]) send_queue[0].push_back(p_later[i]);
  wait_cycle(cycle + 1);
endtask

// the forwarded queue is served while the main head of S waits (C5)

task automatic run_forwarded();
  tb_copy normal[$];
  tb_copy later[$];
  tb_copy forwarded[$];
  longint cycle;
  cycle = next_cycle;
  next_cycle += 2;
  for (int c = 0; c < 2; c++) begin
    for (int s = 0; s < SlotsUsed; s++) begin
      tb_frame f;
      tb_copy  first [$];
      tb_copy  second[$];
      f = new_frame(s, cycle + c, (c == 0 && s == SlotsUsed - 1) ? SC_FORWARDED : SC_NORMAL);
      plan_frame(f, first, second);
      foreach (first[i]) begin
        if (f.scenario == SC_FORWARDED) forwarded.push_back(first[i]);
        else if (c == 0) normal.push_back(first[i]);
        else later.push_back(first[i]);
      end
    end
    closed[cycle+c] = 1;
  end
  foreach (normal[i]) send_queue[1].push_back(normal[i]);
  foreach (later[i]) send_queue[1].push_back(later[i]);
  foreach (forwarded[i]) send_queue[1].push_back(forwarded[i]);
  wait_cycle(cycle + 1);
endtask

// A partial P copy of a frame launched on P alone comes back on P while S is
// open. It is caught and passed whole, writes nothing, and its forwarded
// return on S completes the frame with OVERTAKEN set.

task automatic run_catch();
  tb_frame caught;
  tb_copy  home;
  tb_copy  back;
  tb_copy  others[$];
  longint  cycle;
  int      catches_before;
  int      seen_before;
  int      waited;
  cycle = next_cycle++;
  for (int s = 0; s < SlotsUsed; s++) begin
    tb_frame f;
    tb_copy  first [$];
    tb_copy  second[$];
    f = new_frame(s, cycle, s == 0 ? SC_CAUGHT : SC_NORMAL);
    if (s == 0) begin
      caught = f;
      f.caught = 1;
    end else begin
      plan_frame(f, first, second);
      foreach (first[i]) others.push_back(first[i]);
    end
  end
  closed[cycle] = 1;

  home = new_copy(caught, 0, 0, 1 + random_below(scenario_state, Nodes - 1));
  fill_copy(home, caught, 0, null);
  build_bytes(home, caught);
  expect_copy_events(home, 0, 0);
  back = new_copy(caught, 0, 1, Nodes);
  back.forwarded = 1;
  fill_copy(back, caught, 0, null);
  build_bytes(back, caught);
  caught.accepted[0] = back;
  expect_copy_events(back, 1, 0);
  hops_expected++;
  for (int w = 0; w < (home.data.size() + 3) / 4; w++) begin
    logic [31:0] word;
    word = '0;
    for (int b = 0; b < 4; b++) if (4 * w + b < home.data.size()) word[8*b+:8] = home.data[4*w+b];
    catch_expected.push_back(word);
  end
  catch_tag_expected = caught.tag;
  catches_before = catches_seen;

  // The forwarder is busy at first: the home copy waits at its head, and the
  // returns of S go on meanwhile.
  catch_free = 1'b0;
  seen_before = seen_on_s;
  catch_open = 1'b1;
  send_queue[0].push_back(home);
  foreach (others[i]) send_queue[1].push_back(others[i]);
  waited = 0;
  while (seen_on_s - seen_before < others.size() && waited < 200_000) begin
    @(negedge clk);
    waited++;
  end
  if (seen_on_s - seen_before < others.size()) begin
    fail($sformatf("%0d of %0d copies on S accepted while the forwarder was busy",
                   seen_on_s - seen_before, others.size()));
  end
  repeat (200) @(negedge clk);
  if (catches_seen != catches_before) fail("copy caught while the forwarder was busy");
  catch_free = 1'b1;
  while (catches_seen == catches_before) @(negedge clk);
  catch_open = 1'b0;
  send_queue[1].push_back(back);
  wait_cycle(cycle);
endtask

// held copies of later cycles fill the buffer of S until one is dropped

task automatic run_full();
  tb_copy p_copies[$];
  tb_copy s_copies[$];
  tb_copy held[$];
  longint cycle;
  int cycles;
  cycle  = next_cycle;
  cycles = 8;
  next_cycle += cycles;
  for (int s = 0; s < SlotsUsed; s++) begin
    tb_frame f;
    tb_copy  first [$];
    tb_copy  second[$];
    f = new_frame(s, cycle, SC_MERGE);
    plan_frame(f, first, second);
    foreach (second[i]) first.push_back(second[i]);
    foreach (first[i]) begin
      if (first[i].port == 0) p_copies.push_back(first[i]);
      else s_copies.push_back(first[i]);
    end
  end
  closed[cycle] = 1;
  for (int c = 1; c < cycles; c++) begin
    for (int s = 0; s < SlotsUsed; s++) begin
      tb_frame f;
      tb_copy  first [$];
      tb_copy  second[$];
      f = new_frame(s, cycle + c, SC_FULL_DROPPED);
      plan_frame(f, first, second);
      // a copy that finds room is taken like a normal one
      first[0].accept = 1;
      f.accepted[0]   = first[0];
      expect_copy_events(first[0], 1, 0);
      hops_expected++;
      held.push_back(first[0]);
    end
    closed[cycle+c] = 1;
  end
  foreach (s_copies[i]) send_queue[1].push_back(s_copies[i]);
  foreach (held[i]) send_queue[1].push_back(held[i]);
  while (send_queue[1].size() > 0 || sending[1]) @(negedge clk);
  repeat (100) @(negedge clk);
  foreach (p_copies[i]) send_queue[0].push_back(p_copies[i]);
  wait_cycle(cycle + cycles - 1);
endtask

// the copies that were dropped raise no events and count no hop
function automatic void settle_full_drops();
  foreach (frames[i]) begin
    if (frames[i].scenario == SC_FULL_DROPPED && frames[i].flagged) begin
      tb_copy c;
      c = frames[i].accepted[0];
      frames[i].accepted[0] = null;
      hops_expected--;
      for (int e = expected_events.size() - 1; e >= 0; e--) begin
        if (expected_events[e] == record_key(
                EVENT_SHORT_HOP, c.tag
            ) || expected_events[e] == record_key(
                EVENT_WRONG_PORT, c.tag
            )) begin
          expected_events.delete(e);
        end
      end
      frames[i].scenario = SC_LOST;
    end
  end
endfunction

// reset with copies in flight, then a retirement and a word offered at once

task automatic run_reset();
  tb_frame f;
  tb_copy first[$];
  tb_copy second[$];
  longint cycle;
  int edges;
  // the records of everything before are settled here
  check_records();
  cycle = next_cycle++;
  for (int s = 0; s < SlotsUsed; s++) begin
    f = new_frame(s, cycle, SC_MERGE);
    plan_frame(f, first, second);
  end
  foreach (first[i]) send_queue[first[i].port].push_back(first[i]);
  repeat (150 + random_below(scenario_state, 300)) @(negedge clk);
  rst_n = 1'b0;
  completion_running = 0;
  repeat (3) begin
    @(negedge clk);
    if (retire_ready || lookup_valid || update_valid || image_req_valid || status_valid ||
        read_valid != '0 || main_pop != '0 || forward_pop != '0) begin
      fail("the return processor is active in reset");
    end
  end

  // everything in flight is gone, and the image is cleared after a reset
  send_queue[0].delete();
  send_queue[1].delete();
  mac_valid[0] = 1'b0;
  mac_valid[1] = 1'b0;
  tracker_reset();
  foreach (image_mem[i]) image_mem[i] = 8'h00;
  foreach (expected_mem[i]) expected_mem[i] = 8'h00;
  foreach (status_mem[i]) status_mem[i] = '0;
  foreach (frames[i]) begin
    if (!frames[i].retired) frames[i].retired = 1;
  end
  expected_events.delete();
  expected_errors.delete();
  seen_events.delete();
  seen_errors.delete();
  expected_drop_tags.delete();
  late_copies.delete();
  drops_expected = 0;
  drops_seen = 0;
  hops_expected = 0;
  hops_seen = 0;
  next_cycle = 1000;
  fill = 1000;

  // a not launched frame retires in the first cycle after the release
  f = new_frame(0, 1000, SC_NOT_LAUNCHED);
  closed[1000] = 1;
  rst_n = 1'b1;
  edges = 0;
  #0.1;
  while (!(retire_valid && retire_ready)) begin
    @(negedge clk);
    #0.1;
    edges++;
    if (edges > 3000) begin
      fail("retirement not taken after reset");
      break;
    end
  end
  // taken at the second rising edge after the release, as every port
  if (edges != 1) fail($sformatf("retirement taken %0d cycles after the release", edges));
  completion_running = 1;
  next_cycle = 1001;
  wait_cycle(1000);
  first.delete();
  second.delete();
endtask


function automatic void check_records();
  int unmatched[$];
  unmatched = seen_errors;
  foreach (expected_errors[i]) begin
    int found[$];
    found = unmatched.find_first_index(x) with (x == expected_errors[i]);
    if (found.size() == 0) begin
      fail($sformatf(
           "missing error record %0h for tag %0d",
           expected_errors[i] / 4096,
           expected_errors[i] % 4096
           ));
    end else begin
      unmatched.delete(found[0]);
    end
  end
  foreach (expected_drop_tags[i]) begin
    int found[$];
    found = unmatched.find_first_index(x)
        with (x == record_key(ERR_UNKNOWN_TAG, expected_drop_tags[i]) ||
              x == record_key(ERR_STALE_GEN, expected_drop_tags[i]));
    if (found.size() == 0)
      fail($sformatf("late copy of tag %0d not dropped", expected_drop_tags[i]));
    else unmatched.delete(found[0]);
  end
  foreach (unmatched[i]) begin
    fail($sformatf(
         "unexpected error record %0h for tag %0d", unmatched[i] / 4096, unmatched[i] % 4096));
  end
  unmatched = seen_events;
  foreach (expected_events[i]) begin
    int found[$];
    found = unmatched.find_first_index(x) with (x == expected_events[i]);
    if (found.size() == 0) begin
      fail($sformatf(
           "missing event %0d for tag %0d", expected_events[i] / 4096, expected_events[i] % 4096));
    end else begin
      unmatched.delete(found[0]);
    end
  end
  foreach (unmatched[i]) begin
    fail($sformatf("unexpected event %0d for tag %0d", unmatched[i] / 4096, unmatched[i] % 4096));
  end
  if (drops_seen != drops_expected)
    fail($sformatf("%0d copies dropped, expected %0d", drops_seen, drops_expected));
  if (hops_seen != hops_expected)
    fail($sformatf("%0d hop reports, expected %0d", hops_seen, hops_expected));
endfunction

initial begin
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  model_state = tb_seed(seed, 0);
  scenario_state = tb_seed(seed, 1);
  driver_state[0] = tb_seed(seed, 2);
  driver_state[1] = tb_seed(seed, 3);
  errors = 0;
  cycle_count = 0;
  completion_running = 0;
  rst_n = 1'b1;
  tracker_reset();
  foreach (image_mem[i]) image_mem[i] = 8'h00;
  foreach (expected_mem[i]) expected_mem[i] = 8'h00;
  foreach (status_mem[i]) status_mem[i] = '0;
  setup_table();
  fill = FirstCycle;
  next_cycle = FirstCycle;
  #0.5 rst_n = 1'b0;
  repeat (4) @(negedge clk);
  rst_n = 1'b1;
  completion_running = 1;

  for (int n = 0; n < 10; n++) run_cycle(1);
  run_dc();
  run_hold();
  run_forwarded();
  run_catch();
  run_full();
  settle_full_drops();
  for (int n = 0; n < 4; n++) run_cycle(1);
  run_reset();
  for (int n = 0; n < 6; n++) run_cycle(1);
  repeat (200) @(negedge clk);
  check_records();

  $display("return_proc: %0d cycles, %0d frames, %0d lookups, %0d status words", cycles_completed,
           frames.size(), lookups, status_writes);
  foreach (scenario_count[s]) $display("  %s %0d", s.name(), scenario_count[s]);
  $display("  merged with P first %0d, with S first %0d, copies dropped on a full buffer %0d",
           merged_orders[0], merged_orders[1], full_drops);
  if (merged_orders[0] == 0 || merged_orders[1] == 0 || full_drops == 0 || dc_words_seen == 0 ||
      catches_seen == 0) begin
    fail("a merge order or the full buffer was never exercised");
  end
  if (errors == 0) $display("PASS return_proc seed %0d", seed);
  else $display("FAIL return_proc seed %0d with %0d errors", seed, errors);
  $finish;
end
