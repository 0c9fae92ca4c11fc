// phases of the test, run in order

task automatic wait_cycles(int unsigned count);
  repeat (count) @(posedge clk);
endtask

function automatic bit model_empty();
  for (int t = 0; t < Tags; t++) if (model_tags[t].live) return 1'b0;
  return 1'b1;
endfunction

function automatic bit stimulus_empty();
  for (int s = 0; s < Sources; s++) if (report_queue[s].size() > 0) return 1'b0;
  return alloc_script.size() == 0 && !alloc_waiting && !alloc_valid && lookup_flight.size() == 0 &&
      start_queue.size() == 0 && piece_start_queue.size() == 0;
endfunction

// stop new frames, close the cycle in progress and wait for every tag and
// cycle to finish
task automatic drain(longint limit_cycles = 200_000);
  longint start;
  start = cycle_count;
  frames_max = 0;
  acyclic_percent = 0;
  hold_closing = 1'b0;
  wait (frames_left == 0 && !alloc_waiting && !alloc_valid && alloc_script.size() == 0 ||
        cycle_count - start > limit_cycles);
  wait_cycles(2);
  if (frames_left == 0 && !alloc_waiting && !cycle_closed_valid) begin
    close_request = 1'b1;
    wait (!close_request || cycle_count - start > limit_cycles);
  end
  traffic = 1'b0;
  wait ((model_empty() && stimulus_empty() && (!model_seeded || model_head == model_closed_next)) ||
        cycle_count - start > limit_cycles);
  wait_cycles(20);
  if (!model_empty()) fail("tags still in flight after the drain");
  if (model_seeded && model_head != model_closed_next) begin
    fail($sformatf("cycle %0d not completed after the drain", model_head));
  end
  if (tags_free != CountWidth'(model_free.size())) begin
    fail($sformatf("%0d tags free, expected %0d", tags_free, model_free.size()));
  end
  if (tags_live != '0) fail($sformatf("%0d tags live after the drain", tags_live));
  if (!idle) fail("not idle after the drain");
  return_queue.delete();
endtask

// a new run of cycles after the ring was disabled
task automatic restart_cycles();
  ctrl.enable = 1'b0;
  wait_cycles(4);
  launch_cycle = launch_cycle + 100 + random_below(1000);
  ctrl.enable  = 1'b1;
endtask

task automatic random_phase(string name, longint cycles);
  phase   = name;
  traffic = 1'b1;
  wait_cycles(cycles);
  drain();
  restart_cycles();
  default_scenario();
endtask

function automatic alloc_item_t directed_alloc(bdc_frame_kind_e kind, logic [COPIES-1:0] expected,
                                               int fate, longint delay, bit complete);
  alloc_item_t item;
  item.request = '0;
  item.request.kind = kind;
  item.request.slot = random_below(64);
  item.request.cycle = launch_cycle;
  item.request.bank = random_below(2);
  item.request.launch_ns = now_ns + 200;
  item.request.epoch = random_below(256);
  item.request.broken = broken;
  item.request.expected = expected;
  for (int c = 0; c < COPIES; c++) begin
    item.fate[c] = fate;
    item.delay[c] = delay;
    item.complete[c] = complete;
  end
  return item;
endfunction

task automatic wait_allocated();
  wait (alloc_script.size() == 0 && !alloc_waiting && !alloc_valid);
  wait_cycles(2);
endtask

task automatic close_cycle();
  wait_allocated();
  close_request = 1'b1;
  wait (!close_request);
endtask

// reset at the start, with an allocation and a lookup offered from the first
// cycle after the release
task automatic reset_phase(int unsigned length);
  longint released;
  @(negedge clk);
  rst_n = 1'b0;
  wait_cycles(length);
  @(negedge clk);
  alloc_script.delete();
  for (int s = 0; s < Sources; s++) report_queue[s].delete();
  return_queue.delete();
  start_queue.delete();
  piece_start_queue.delete();
  lookup_flight.delete();
  model_reset();
  bank_expected = '{0, 0};
  frames_left   = 0;
  ctrl.enable   = 1'b1;
  alloc_script.push_back(directed_alloc(KIND_CYCLIC, 2'b01, FateReturn, 300, 1'b1));
  rst_n = 1'b1;
  released = cycle_count;
  wait (ready || cycle_count - released > ClearCycles);
  if (!ready) fail($sformatf("not ready %0d cycles after reset", ClearCycles));
  wait_allocated();
  close_cycle();
endtask

task automatic extension_phase();
  phase = "extension";
  broken = 1'b0;
  ctrl.timeout_normal_ns = 3000;
  ctrl.timeout_broken_ns = 9000;
  // launched in normal mode, due while broken: extended once
  repeat (4) alloc_script.push_back(directed_alloc(KIND_CYCLIC, 2'b10, FateSilent, 0, 1'b0));
  // launched in normal mode, one returns after the normal deadline
  alloc_script.push_back(directed_alloc(KIND_CYCLIC, 2'b10, FateReturn, 5000, 1'b1));
  wait_allocated();
  close_cycle();
  wait_cycles(600);
  broken = 1'b1;
  // launched in broken mode: never extended
  repeat (2) alloc_script.push_back(directed_alloc(KIND_DC, 2'b11, FateSilent, 0, 1'b0));
  wait_allocated();
  wait_cycles(6000);
  drain();
  broken = 1'b0;
  wait_cycles(10);
  // due while not broken: lost at the normal deadline
  repeat (2) alloc_script.push_back(directed_alloc(KIND_ACYCLIC, 2'b10, FateSilent, 0, 1'b0));
  wait_allocated();
  drain();
  restart_cycles();
endtask

task automatic out_of_order_phase();
  phase = "deadlines out of order";
  ctrl.timeout_normal_ns = 8000;
  alloc_script.push_back(directed_alloc(KIND_ACYCLIC, 2'b10, FateSilent, 0, 1'b0));
  wait_allocated();
  ctrl.timeout_normal_ns = 1000;
  repeat (3) alloc_script.push_back(directed_alloc(KIND_ACYCLIC, 2'b10, FateSilent, 0, 1'b0));
  wait_allocated();
  drain();
  // the long head completes, so the short ones behind it go at their time
  ctrl.timeout_normal_ns = 8000;
  alloc_script.push_back(directed_alloc(KIND_ACYCLIC, 2'b10, FateReturn, 1500, 1'b1));
  wait_allocated();
  ctrl.timeout_normal_ns = 1000;
  repeat (3) alloc_script.push_back(directed_alloc(KIND_ACYCLIC, 2'b10, FateSilent, 0, 1'b0));
  wait_allocated();
  drain();
  ctrl.timeout_normal_ns = 3000;
endtask

// every cyclic request is granted until 16 tags remain, which only
// non-cyclic frames get
task automatic free_list_phase();
  int granted;
  phase = "full free list";
  ctrl.timeout_normal_ns = 40_000;
  ctrl.timeout_broken_ns = 40_000;
  for (int i = 0; i < Tags - Cfg.reserved_tags + 2; i++) begin
    alloc_script.push_back(directed_alloc(KIND_CYCLIC, 2'b10, FateSilent, 0, 1'b0));
  end
  for (int i = 0; i < Cfg.reserved_tags + 2; i++) begin
    alloc_script.push_back(directed_alloc(i % 2 ? KIND_DC : KIND_ACYCLIC, 2'b10, FateSilent, 0, 1'b0
                           ));
  end
  wait_allocated();
  granted = 0;
  for (int t = 0; t < Tags; t++) if (model_tags[t].live) granted++;
  if (granted != Tags) fail($sformatf("%0d tags granted of %0d", granted, Tags));
  if (tags_free != '0) fail($sformatf("%0d tags free with every tag granted", tags_free));
  close_cycle();
  drain(400_000);
  ctrl.timeout_normal_ns = 3000;
  ctrl.timeout_broken_ns = 6000;
  restart_cycles();
endtask

// a cycle completes only when closed and every frame has retired, in order
task automatic closing_phase();
  int completed;
  phase = "cycle closing";
  alloc_script.push_back(directed_alloc(KIND_CYCLIC, 2'b10, FateReturn, 300, 1'b1));
  alloc_script.push_back(directed_alloc(KIND_CYCLIC, 2'b10, FateReturn, 2500, 1'b1));
  close_cycle();
  alloc_script.push_back(directed_alloc(KIND_CYCLIC, 2'b10, FateReturn, 300, 1'b1));
  wait_allocated();
  completed = cycles_completed;
  // the second cycle's frame returns first and its cycle stays open, while the
  // first waits for its late frame
  wait_cycles(600);
  if (cycles_completed != completed) fail("a cycle completed before its last frame or its close");
  wait_cycles(1400);
  if (cycles_completed != completed + 1) fail("the first cycle did not complete alone");
  close_cycle();
  wait_cycles(3000);
  drain();
  restart_cycles();
endtask

// counterexamples of the pipeline and message models, as directed cases
task automatic counterexample_phase();
  phase = "return interlock";
  same_tag_lookups = 1'b1;
  hold_max = 20;
  dual_percent = 100;
  repeat (4) begin
    alloc_script.push_back(directed_alloc(KIND_CYCLIC, 2'b11, FateReturn, 600, 1'b0));
  end
  close_cycle();
  wait_cycles(3000);
  drain();
  same_tag_lookups = 1'b0;

  // Reports that come after the returns, which the specification rules out,
  // still meet the interlock with a lookup.
  phase = "late reports";
  hold_max = 300;
  report_delay_max = 1500;
  repeat (6) alloc_script.push_back(directed_alloc(KIND_CYCLIC, 2'b11, FateReturn, 250, 1'b0));
  repeat (4) begin
    alloc_item_t item;
    item = directed_alloc(KIND_CYCLIC, 2'b11, FateReturn, 250, 1'b0);
    item.fate[1] = FateAborted;
    alloc_script.push_back(item);
  end
  close_cycle();
  wait_cycles(5000);
  drain();
  report_delay_max = 40;

  phase = "deadline interlock";
  ctrl.timeout_normal_ns = 2000;
  hold_max = 2000;
  repeat (3) alloc_script.push_back(directed_alloc(KIND_CYCLIC, 2'b10, FateReturn, 1900, 1'b1));
  repeat (3) alloc_script.push_back(directed_alloc(KIND_CYCLIC, 2'b10, FateReturn, 2200, 1'b1));
  close_cycle();
  hold_max = 0;
  for (int d = 2150; d < 2260; d += 2) begin
    alloc_script.push_back(directed_alloc(KIND_ACYCLIC, 2'b10, FateReturn, d, 1'b1));
  end
  wait_allocated();
  wait_cycles(4000);
  drain();

  phase = "deadline mark";
  ctrl.timeout_normal_ns = 2000;
  ctrl.timeout_broken_ns = 8000;
  forward_percent = 100;
  // the forwarded copy returns after the launch deadline has passed
  forward_delay_ns = 2500;
  return_delay_ns = 1000;
  repeat (3) alloc_script.push_back(directed_alloc(KIND_CYCLIC, 2'b01, FateReturn, 500, 1'b0));
  close_cycle();
  wait_cycles(6000);
  drain();
  ctrl.timeout_normal_ns = 3000;
  ctrl.timeout_broken_ns = 6000;
  restart_cycles();
  default_scenario();
endtask

// A non-cyclic frame takes the mode of its release, not of its grant.
task automatic release_mode_phase();
  phase = "mode at release";
  for (int m = 0; m < 2; m++) begin
    broken = m[0];
    repeat (4) begin
      alloc_item_t item;
      item = directed_alloc(KIND_ACYCLIC, 2'b11, FateReturn, 400, 1'b1);
      item.request.broken = !broken;
      alloc_script.push_back(item);
      item = directed_alloc(KIND_DC, 2'b01, FateSilent, 0, 1'b0);
      item.request.broken = !broken;
      alloc_script.push_back(item);
    end
    wait_allocated();
    wait_cycles(200);
    drain();
  end
  broken = 1'b0;
  restart_cycles();
  default_scenario();
endtask

// Caught frames whose forwarded copy never returns: a frame started on the
// other port retires lost and forwarded, one never started lost alone.
task automatic forwarded_lost_phase();
  int earlier[2];
  phase = "forwarded and lost";
  earlier = forwarded_lost_count;
  broken = 1'b1;
  forward_percent = 100;
  forward_return_percent = 0;
  start_percent = 50;
  repeat (12) alloc_script.push_back(directed_alloc(KIND_CYCLIC, 2'b01, FateReturn, 300, 1'b0));
  close_cycle();
  wait_cycles(8000);
  drain();
  if (forwarded_lost_count[0] == earlier[0] || forwarded_lost_count[1] == earlier[1]) begin
    fail($sformatf("forwarded frames lost: %0d never started, %0d started, both wanted",
                   forwarded_lost_count[0] - earlier[0], forwarded_lost_count[1] - earlier[1]));
  end
  broken = 1'b0;
  restart_cycles();
  default_scenario();
endtask

// Reports of all three sources and releases are held back, then offered at
// once and at full rate, so that each changer waits behind the others.
task automatic turn_phase();
  phase = "changers in turn";
  changers_paused = 1'b1;
  for (int i = 0; i < 12; i++) begin
    alloc_item_t item;
    item = directed_alloc(KIND_CYCLIC, 2'b11, FateReturn, 1500, 1'b1);
    if (i % 2 == 1) item.fate[0] = FateBuildLate;
    alloc_script.push_back(item);
    alloc_script.push_back(directed_alloc(i % 2 ? KIND_DC : KIND_ACYCLIC, 2'b11, FateReturn, 1500,
                                          1'b1));
  end
  wait_allocated();
  source_percent  = 100;
  passed_over_peak = 0;
  changers_paused = 1'b0;
  close_cycle();
  wait_cycles(4000);
  if (passed_over_peak < Changers - 2) begin
    fail($sformatf("no changer waited behind three others (at most %0d takes)", passed_over_peak));
  end
  drain();
  restart_cycles();
  default_scenario();
endtask

// the script is empty a moment before its last request is driven, so the
// response is awaited once more after a few cycles
task automatic wait_granted();
  wait_allocated();
  wait_cycles(6);
  wait (alloc_script.size() == 0 && !alloc_waiting && !alloc_valid);
endtask

task automatic wait_releases();
  wait (release_queue.size() == 0 && !release_valid);
  @(negedge clk);
endtask

// a receive buffer releases a copy of the tag, which marks it
task automatic send_arrival(int t, logic [GEN_W-1:0] gen, logic copy, logic [31:0] cycle,
                            int unsigned hop);
  arrival_item_t item;
  item.port = copy ? 0 : 1;
  item.value = '{
      tag: '{ring: 1'b0, copy: copy, gen: gen, tag: TAG_W'(t)},
      cycle: WIRE_CYCLE_W'(cycle),
      hop: HOP_W'(hop),
      default: '0
  };
  arrival_script.push_back(item);
  wait (arrival_script.size() == 0);
  wait_cycles(2);
endtask

task automatic wait_retired(int t, longint limit_ns);
  longint start;
  start = longint'(now_ns);
  wait (!model_tags[t].live || longint'(now_ns) - start > limit_ns);
  if (model_tags[t].live) fail($sformatf("tag %0d not retired within %0d ns", t, limit_ns));
endtask

// A mark left by an earlier holder of a tag never counts. The S copy of a
// tag is marked once, the tag then comes round to the same generation 16
// allocations later, with every other tag in flight, and goes to a
// non-cyclic frame in broken mode whose S copy never comes. At its deadline
// the frame must retire lost, not be held.
task automatic stale_mark_phase();
  int               t;
  logic [GEN_W-1:0] gen;
  alloc_item_t      item;
  phase = "stale arrival mark";
  arrival_stress = 1'b0;
  wait_cycles(8);
  if (model_free.size() != Tags) fail($sformatf("%0d tags free at the start", model_free.size()));
  ctrl.timeout_normal_ns = 60_000;
  ctrl.timeout_broken_ns = 60_000;
  t = model_free[0].tag;
  gen = model_free[0].gen;

  // the first holder's S copy is stored, then returns and completes it
  alloc_script.push_back(directed_alloc(KIND_ACYCLIC, 2'b10, FateReturn, 1500, 1'b1));
  wait_granted();
  send_arrival(t, gen, 1'b1, launch_cycle, 1);
  wait_retired(t, 4000);

  // every other tag stays in flight, so the tag is granted next each time
  for (int i = 0; i < Tags - 1; i++) begin
    bdc_frame_kind_e kind;
    kind = (i < Tags - Cfg.reserved_tags) ? KIND_CYCLIC : KIND_ACYCLIC;
    alloc_script.push_back(directed_alloc(kind, 2'b01, FateSilent, 0, 1'b0));
  end
  wait_granted();
  if (model_free.size() != 1 || model_free[0].tag != t) begin
    fail($sformatf("%0d tags free, expected tag %0d alone", model_free.size(), t));
  end

  // The fillers fill the normal queue, so the holders after them are
  // released in broken mode. The mode and the timeout change only while no
  // release is offered, because a release waiting for its queue would see
  // them change under it.
  wait_releases();
  broken = 1'b1;

  // 15 holders in between, none of which reports an S copy
  for (int k = 1; k < 16; k++) begin
    alloc_script.push_back(directed_alloc(KIND_ACYCLIC, 2'b01, FateAborted, 0, 1'b0));
    wait_granted();
    // an aborted holder may have retired already, and its generation stays
    if (model_tags[t].gen != gen + GEN_W'(k)) begin
      fail($sformatf("holder %0d of tag %0d not granted with generation %0d", k, t, gen + k));
    end
    wait_retired(t, 4000);
  end

  // the holder of the first generation again, whose P copy returns alone
  wait_releases();
  ctrl.timeout_broken_ns = 3000;
  item = directed_alloc(KIND_ACYCLIC, 2'b11, FateReturn, 300, 1'b0);
  item.fate[1] = FateSilent;
  alloc_script.push_back(item);
  wait_granted();
  if (!model_tags[t].live || model_tags[t].gen != gen) begin
    fail($sformatf("tag %0d not granted again with generation %0d", t, gen));
  end
  begin
    int lost_before;
    lost_before = retired_count[1];
    wait_retired(t, 3000 + OverdueNs);
    if (retired_count[1] != lost_before + 1) fail($sformatf("tag %0d did not retire lost", t));
  end
  wait_releases();
  broken = 1'b0;
  close_cycle();
  drain(400_000);
  ctrl.timeout_normal_ns = 3000;
  ctrl.timeout_broken_ns = 6000;
  arrival_stress = 1'b1;
  restart_cycles();
  default_scenario();
endtask

// The counterexample ARRIVAL_HOLD of the protocol model: a copy stored in a
// receive buffer when its frame's deadline passes holds the frame, which
// retires complete when the copy is taken, or lost when it is dropped.
task automatic arrival_hold_phase();
  int               t;
  logic [GEN_W-1:0] gen;
  int               counts[3];
  phase = "copy stored at the deadline";
  arrival_stress = 1'b0;
  ctrl.timeout_normal_ns = 3000;
  for (int drop = 0; drop < 2; drop++) begin
    wait_cycles(8);
    t = model_free[0].tag;
    gen = model_free[0].gen;
    counts = retired_count;
    // the copy returns 6 us after the grant, past the deadline of about 3.2 us
    alloc_script.push_back(directed_alloc(KIND_CYCLIC, 2'b01, FateReturn, 6000, 1'b0));
    wait_granted();
    foreach (return_queue[i]) if (return_queue[i].tag == t) return_queue[i].drop = drop[0];
    wait_cycles(200);
    send_arrival(t, gen, 1'b0, model_tags[t].rec.cycle, 1);
    close_cycle();
    // held past the deadline
    wait (longint'(now_ns) > longint'(model_tags[t].rec.launch_ns) + 4000);
    if (!model_tags[t].live || !model_tags[t].held) fail($sformatf("tag %0d not held", t));
    wait_retired(t, 4000);
    if (drop == 0 && retired_count[0] != counts[0] + 1) begin
      fail($sformatf("held tag %0d did not retire complete", t));
    end
    if (drop == 1 && retired_count[1] != counts[1] + 1) begin
      fail($sformatf("held tag %0d did not retire lost after its copy was dropped", t));
    end
    drain();
  end
  ctrl.timeout_normal_ns = 3000;
  arrival_stress = 1'b1;
  restart_cycles();
  default_scenario();
endtask

task automatic reset_traffic_phase();
  phase = "reset in traffic";
  traffic = 1'b1;
  dual_percent = 50;
  wait_cycles(3000 + random_below(2000));
  @(negedge clk);
  traffic = 1'b0;
  launch_cycle = launch_cycle + 7;
  reset_phase(3 + random_below(10));
  default_scenario();
  random_phase("after reset", 8000);
endtask

// A step moves now_ns and the epoch at the same edge, as the time base does.
task automatic time_step(longint delta_ns);
  @(negedge clk);
  u_clock.step(delta_ns);
  epoch_steps[int'(epoch + 8'd1)] = step_total + delta_ns;
  @(posedge clk);
  epoch <= epoch + 8'd1;
  step_total <= step_total + delta_ns;
  @(negedge clk);
endtask

// Deadlines run in time that steps do not move ("Interface", Ring settings
// and status: a deadline is never honoured early). A frame in flight at the
// step returns 10 us after its launch, inside its 25 us timeout, or returns
// never and is lost 25 us after its launch, whatever the step. A frame of the
// step cycle requested after the step carries the old epoch and time and is
// reported not launched by the builder a few microseconds later, before its
// deadline.
task automatic step_phase();
  longint steps[4] = '{40_000, 300_000, 1_000_000_000, -40_000};
  int saved_delay;
  phase = "time steps";
  broken = 1'b0;
  detect = 1'b0;
  ctrl.timeout_normal_ns = 25_000;
  ctrl.timeout_broken_ns = 60_000;
  saved_delay = report_delay_max;
  // no random frames after the closed events, so each drain ends at once
  frames_max = 0;
  foreach (steps[i]) begin
    alloc_item_t flight;
    alloc_item_t late;
    logic [7:0] old_epoch;
    int counts_before[3];
    int wanted[3];
    counts_before = retired_count;
    wanted = steps[i] > 0 ? '{1, 0, 1} : '{0, 1, 1};
    flight = directed_alloc(KIND_CYCLIC, 2'b10, steps[i] > 0 ? FateReturn : FateSilent, 10_000,
                            1'b1);
    flight.request.epoch = epoch;
    report_delay_max = 40;
    alloc_script.push_back(flight);
    wait_allocated();
    wait_cycles(2000);
    old_epoch = epoch;
    time_step(steps[i]);
    late = directed_alloc(KIND_CYCLIC, 2'b10, FateBuildLate, 0, 1'b0);
    late.request.epoch = old_epoch;
    late.request.launch_ns = now_ns - steps[i] + 3000;
    report_delay_max = 3000;
    alloc_script.push_back(late);
    close_cycle();
    wait_cycles(14_000);
    drain();
    for (int k = 0; k < 3; k++) begin
      if (retired_count[k] - counts_before[k] != wanted[k]) begin
        fail($sformatf("step of %0d ns: %0d complete, %0d lost, %0d not launched, expected %p",
                       steps[i], retired_count[0] - counts_before[0], retired_count[1] - counts_before[1],
                       retired_count[2] - counts_before[2], wanted));
        break;
      end
    end
    restart_cycles();
  end
  report_delay_max = saved_delay;
  default_scenario();
endtask

// A cyclic frame built before a backward step of 40 us, longer than its
// 25 us timeout, for a cycle before the step cycle launches at its time in
// the new time ("Interface", Ring settings and status), 40 us later than in
// the old, and returns 5 us after that. Its deadline must follow it, so it
// retires complete, where the deadline of its old epoch would lose it.
task automatic kept_frame_phase();
  int               t;
  logic [GEN_W-1:0] gen;
  alloc_item_t      flight;
  int               counts_before[3];
  phase = "frame kept through a step";
  broken = 1'b0;
  detect = 1'b0;
  ctrl.timeout_normal_ns = 25_000;
  ctrl.timeout_broken_ns = 60_000;
  frames_max = 0;
  wait_cycles(8);
  counts_before = retired_count;
  t = model_free[0].tag;
  gen = model_free[0].gen;
  flight = directed_alloc(KIND_CYCLIC, 2'b01, FateReturn, 45_000, 1'b1);
  flight.request.epoch = epoch;
  alloc_script.push_back(flight);
  wait_granted();
  step_epoch = epoch;
  step_cycle = flight.request.cycle + 1;
  step_keep = 1'b1;
  time_step(-40_000);
  close_cycle();
  wait_retired(t, 80_000);
  drain();
  if (retired_count[0] - counts_before[0] != 1 || retired_count[1] != counts_before[1])
    fail($sformatf("kept frame: %0d complete, %0d lost, expected one complete",
                   retired_count[0] - counts_before[0], retired_count[1] - counts_before[1]));
  step_keep = 1'b0;
  restart_cycles();
  default_scenario();
endtask

// A frame of the step cycle built before a backward step of 40 us that
// keeps the frames of earlier cycles can wait behind a kept frame in its
// launch queue. Here both muxes report it not launched 35 us after its
// launch time, past its 25 us timeout. Its deadline is taken again from its
// launch time in the new time ("Interface", Ring settings and status), so it
// retires not launched and reports no missing return.
task automatic step_cycle_frame_phase();
  int          t;
  alloc_item_t flight;
  int          counts_before[3];
  int          missing_before;
  phase = "step cycle frame behind a kept one";
  broken = 1'b0;
  detect = 1'b0;
  ctrl.timeout_normal_ns = 25_000;
  ctrl.timeout_broken_ns = 60_000;
  frames_max = 0;
  wait_cycles(8);
  counts_before = retired_count;
  missing_before = missing_count;
  t = model_free[0].tag;
  flight = directed_alloc(KIND_CYCLIC, 2'b11, FateTxLate, 0, 1'b0);
  flight.request.epoch = epoch;
  // 35 us of core cycles
  report_delay_min = 16_800;
  report_delay_max = 0;
  alloc_script.push_back(flight);
  wait_granted();
  step_epoch = epoch;
  step_cycle = flight.request.cycle;
  step_keep = 1'b1;
  time_step(-40_000);
  close_cycle();
  wait_retired(t, 80_000);
  drain();
  if (retired_count[2] - counts_before[2] != 1 || retired_count[1] != counts_before[1] ||
      retired_count[0] != counts_before[0])
    fail($sformatf("step cycle frame: %0d complete, %0d lost, %0d not launched, expected one not launched",
                   retired_count[0] - counts_before[0], retired_count[1] - counts_before[1],
                   retired_count[2] - counts_before[2]));
  if (missing_count != missing_before)
    fail($sformatf("step cycle frame: %0d missing returns reported, expected none",
                   missing_count - missing_before));
  step_keep = 1'b0;
  restart_cycles();
  default_scenario();
endtask

// A frame of the step cycle built before a forward step of more than 2^31 ns
// that keeps frames never returns. Its launch deadline is taken again from
// its launch time read in the new time, which passed long ago, so it must
// retire lost at once ("Interface", Ring settings and status). In the first
// round a frame launched after that is queued behind it in the normal queue
// and must retire lost at its own deadline. In the second the ring breaks
// before the first deadline, so the frame is extended from the same launch
// time, which has passed as well.
task automatic far_step_phase();
  longint far_step_ns = 64'd2_505_382_454;
  phase = "forward step past 2^31 ns";
  detect = 1'b0;
  ctrl.timeout_normal_ns = 25_000;
  ctrl.timeout_broken_ns = 60_000;
  frames_max = 0;
  for (int round = 0; round < 2; round++) begin
    int          t;
    int          behind_tag;
    alloc_item_t flight;
    alloc_item_t behind;
    longint      first_due;
    longint      behind_due;
    int          counts_before[3];
    int          wanted[3];
    broken = 1'b0;
    wait_cycles(8);
    counts_before = retired_count;
    t = model_free[0].tag;
    flight = directed_alloc(KIND_CYCLIC, 2'b10, FateSilent, 0, 1'b0);
    flight.request.epoch = epoch;
    alloc_script.push_back(flight);
    wait_granted();
    first_due = steady_of(flight.request.launch_ns, flight.request.epoch) +
        longint'(ctrl.timeout_normal_ns);
    step_epoch = epoch;
    step_cycle = flight.request.cycle;
    step_keep = 1'b1;
    time_step(far_step_ns);
    close_cycle();
    if (round == 1) broken = 1'b1;
    while (steady_now() < first_due) @(posedge clk);
    // checked by the model too, but only to its 20 us bound
    wait_retired(t, 1000);
    if (round == 0) begin
      wait_cycles(100);
      behind_tag = model_free[0].tag;
      behind = directed_alloc(KIND_CYCLIC, 2'b10, FateSilent, 0, 1'b0);
      behind.request.epoch = epoch;
      alloc_script.push_back(behind);
      wait_granted();
      behind_due = steady_of(behind.request.launch_ns, behind.request.epoch) +
          longint'(ctrl.timeout_normal_ns);
      while (steady_now() < behind_due) @(posedge clk);
      wait_retired(behind_tag, 1000);
      close_cycle();
    end
    drain();
    wanted = round == 0 ? '{0, 2, 0} : '{0, 1, 0};
    for (int k = 0; k < 3; k++) begin
      if (retired_count[k] - counts_before[k] != wanted[k]) begin
        fail($sformatf("step of %0d ns, round %0d: %0d complete, %0d lost, %0d not launched, expected %p",
                       far_step_ns, round, retired_count[0] - counts_before[0],
                       retired_count[1] - counts_before[1], retired_count[2] - counts_before[2],
                       wanted));
        break;
      end
    end
    step_keep = 1'b0;
    restart_cycles();
  end
  broken = 1'b0;
  default_scenario();
endtask

task automatic run_phases();
  phase = "reset";
  ctrl.enable = 1'b1;
  reset_phase(5);

  random_phase("random normal", 20_000);

  phase = "random broken";
  broken = 1'b1;
  dual_percent = 90;
  complete_percent = 30;
  forward_percent = 20;
  start_percent = 60;
  release_broken_flip = 1'b1;
  random_phase("random broken", 20_000);

  // caught frames forwarded in up to four pieces, some of them lost
  complete_percent = 60;
  dual_percent = 0;
  forward_percent = 60;
  pieces_max = 4;
  piece_lose_percent = 20;
  random_phase("pieces", 30_000);
  if (pieces_taken_seen == 0 || pieces_lost_seen == 0 || pieces_completed_seen == 0) begin
    fail($sformatf("pieces phase: %0d pieces taken, %0d frames lost with a piece missing, %0d completed from pieces",
                   pieces_taken_seen, pieces_lost_seen, pieces_completed_seen));
  end
  pieces_max = 1;
  piece_lose_percent = 0;
  broken = 1'b0;

  extension_phase();
  out_of_order_phase();
  free_list_phase();
  closing_phase();
  counterexample_phase();
  release_mode_phase();
  forwarded_lost_phase();
  turn_phase();

  retire_percent = 5;
  source_percent = 10;
  lookup_percent = 20;
  hold_max = 40;
  dual_percent = 50;
  random_phase("backpressure", 20_000);

  arrival_hold_phase();
  stale_mark_phase();

  reset_traffic_phase();

  // last, because the requests of every other phase carry random epochs
  step_phase();
  kept_frame_phase();
  step_cycle_frame_phase();
  far_step_phase();
endtask
