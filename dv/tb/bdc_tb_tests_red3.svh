// break sources alone: a frame lost on a cable, a node that passes a frame
// unprocessed, and a WKC shortfall of two partial copies, each the only
// event that breaks the ring, and the same shortfall on a ring that is
// broken and found closed, which is no new break

// a node that passes the copies it would process within a span of time, or
// processes them without adding to any WKC; cycle, when given, must match
// the cycle field of the frame
class red_node_fault extends bdc_model_node_fault;

  int unsigned     nodes   [$];
  real             from    [$];
  real             upto    [$];
  bdc_node_fault_e actions [$];
  int              cycles  [$];
  int unsigned     hits;

  function void add(int unsigned index, real start, real stop, bdc_node_fault_e kind, int cycle = -1);
    nodes.push_back(index);
    from.push_back(start);
    upto.push_back(stop);
    actions.push_back(kind);
    cycles.push_back(cycle);
  endfunction

  virtual function bdc_node_fault_e act(bdc_model_frame frame, int unsigned index, real at);
    foreach (nodes[i]) begin
      if (nodes[i] == index && at >= from[i] && at <= upto[i] &&
          (cycles[i] < 0 || frame.cycle() == 16'(cycles[i]))) begin
        hits++;
        return actions[i];
      end
    end
    return NODE_FAULT_NONE;
  endfunction

endclass

red_node_fault red_faults[RINGS];

// launch of a slot in a cycle, in simulation time
function automatic real red_launch_at(int unsigned r, longint unsigned cycle, int unsigned slot);
  bdc_ref_ring ring;
  ring = model.rings[r];
  return sim_of(ring.boundary(cycle) + longint'(ring.slots[ring.active][slot].offset_ns));
endfunction

// SFD of a launch at node j: port 0 for a P copy, port 1 for an S copy
function automatic real red_arrival(int unsigned r, real launch_at, int unsigned j, bit from_s);
  real at;
  at = launch_at + PREAMBLE_TIME;
  if (!from_s) begin
    for (int unsigned s = 0; s < j; s++) at += cable_ns(r, s);
    for (int unsigned i = 1; i < j; i++) at += node_of(r, i).forward_ns;
  end else begin
    for (int unsigned s = j; s <= node_count(r); s++) at += cable_ns(r, s);
    for (int unsigned i = j + 1; i <= node_count(r); i++) at += node_of(r, i).return_ns;
  end
  return at;
endfunction

// No datagram needs node N, so a copy that node N passed unprocessed comes
// back one hop short with every WKC met. Slots 2 and 3 read node 2 alone,
// and the copies of slot 3 return after the next boundary.
localparam int unsigned RedLastSlotLead = 3_000;

task automatic table_alone(int unsigned r, int unsigned fast_ns);
  int unsigned n;
  n = node_count(r);
  set_desc(r, 0, CMD_CFG_RD, 32'h0000_0101, 1, 0, 0, 0, 2);
  set_desc(r, 1, CMD_LOG_RW, 32'h0001_0000, 3 * (n - 1), 0, 16 * (n - 1), 16, 16 * (n - 1));
  set_desc(r, 2, CMD_CFG_RD, 32'h0000_0102, 1, 0, 0, 1320, 2);
  set_desc(r, 3, CMD_CFG_RD, 32'h0000_0102, 1, 0, 0, 1324, 2);
  set_slot(r, 0, 0, 0, 1);
  set_slot(r, 1, 2_000, 1, 1);
  set_slot(r, 2, longint'(fast_ns) / 2, 2, 1);
  set_slot(r, 3, longint'(fast_ns) - longint'(RedLastSlotLead), 3, 1);
  commit_table(r, 1'b0);
  red_slots[r] = 4;
endtask

// SFD of a copy of a launch at the other port of the block, through every
// node, which passes it on its forward path (P copy) or return path (S copy)
function automatic real red_round(int unsigned r, real launch_at, bit from_s);
  real at;
  at = launch_at + PREAMBLE_TIME;
  for (int unsigned s = 0; s <= node_count(r); s++) at += cable_ns(r, s);
  for (int unsigned j = 1; j <= node_count(r); j++) at += from_s ? node_of(r, j).return_ns : node_of(r, j).forward_ns;
  return at;
endfunction

// Mode checks pause from a fault until its detection bound, and the
// watcher's readings set the modes that follow.
function automatic void red_fault_window(int unsigned r, real from, real upto);
  red_windows[r].push_back('{from, upto});
  red_broken_once[r] = 1'b1;
endfunction

// broken mode from one fault, then the ring found closed and back to normal
// mode; the events seen must be exactly those named
task automatic red_alone_outcome(int unsigned r, string what, real fault_at, real bound, logic [6:0] events,
                                 output real closed_at);
  real broken_at;
  real normal_at;
  int found;
  logic [31:0] value;
  closed_at = -1.0;
  red_wait_status(r, fault_at, 32'h0000_0001, 32'h0000_0001, bound, broken_at);
  check(broken_at >= 0.0, $sformatf("ring %0d, %s: no broken mode within %0.1f us", r, what, bound / 1000.0));
  if (broken_at < 0.0) return;
  red_wait_status(r, broken_at, 32'h0000_0041, 32'h0000_0041, 8.0 * real'(model.rings[r].fast_ns), closed_at);
  check(closed_at >= 0.0, $sformatf("ring %0d, %s: the intact ring never read CLOSED", r, what));
  red_wait_status(r, broken_at, 32'h0000_0001, 32'h0000_0000, 10.0 * real'(model.rings[r].fast_ns), normal_at);
  check(normal_at >= 0.0, $sformatf("ring %0d, %s: still broken 10 cycles after the fault", r, what));
  found = red_reading_since(r, fault_at, 32'h0000_0004, 32'h0000_0004);
  check(found < 0 || red_readings[r][found].at > normal_at, $sformatf(
        "ring %0d, %s: a position was given on an intact ring", r, what));
  reg_read(16'(RING_WINDOW * (r + 1) + R_RED_EVENTS), value);
  check(value[6:0] == events, $sformatf("ring %0d, %s: RED_EVENTS %h, %h expected", r, what, value, events));
  red_progress($sformatf("ring %0d, %s: broken after %0.1f us, closed after %0.1f us, normal after %0.1f us", r, what,
                         (broken_at - fault_at) / 1000.0, (closed_at - fault_at) / 1000.0,
                         (normal_at - fault_at) / 1000.0));
  guarded_write(16'(RING_WINDOW * (r + 1) + R_RED_EVENTS), 32'h0000_007F, 4'hF, RESP_OKAY);
endtask

task automatic red_sources(int unsigned r);
  bdc_ref_ring ring;
  int unsigned n;
  longint unsigned cycle;
  real launch;
  real fault_at;
  real closed_at;
  real bound;
  int unsigned hits;
  ring = model.rings[r];
  n = node_count(r);
  bound = real'(ring.timeout_normal_ns) + 2.0 * real'(ring.fast_ns) + 20_000.0;
  guarded_write(16'(RING_WINDOW * (r + 1) + R_RED_EVENTS), 32'h0000_007F, 4'hF, RESP_OKAY);

  // a frame lost whole on the cable into S
  cycle = cycle_at(r, $realtime) + 2;
  launch = red_launch_at(r, cycle, 1);
  fault_at = launch - 300.0;
  if (r == 0) u_ring0.drop_on_cable(n, 1, red_arrival(r, launch, n, 1'b0) + cable_ns(r, n) - 500.0);
  else u_ring1.drop_on_cable(n, 1, red_arrival(r, launch, n, 1'b0) + cable_ns(r, n) - 500.0);
  red_fault_window(r, fault_at, fault_at + bound);
  red_alone_outcome(r, "a missing return", fault_at, bound, 7'(1 << EVENT_MISSING), closed_at);

  // node N passes one P copy unprocessed
  wait_system(ring.boundary(cycle_at(r, $realtime) + 2) - 2_000);
  cycle = cycle_at(r, $realtime) + 1;
  launch = red_launch_at(r, cycle, 1);
  fault_at = launch - 300.0;
  red_faults[r].add(n, red_arrival(r, launch, n, 1'b0) - 300.0, red_arrival(r, launch, n, 1'b0) + 300.0,
                    NODE_FAULT_PASS);
  hits = red_faults[r].hits;
  red_fault_window(r, fault_at, fault_at + bound);
  red_alone_outcome(r, "a short hop count", fault_at, bound, 7'(1 << EVENT_SHORT_HOP), closed_at);
  check(red_faults[r].hits == hits + 1, $sformatf("ring %0d: node %0d passed %0d copies unprocessed, 1 expected", r,
                                                  n, red_faults[r].hits - hits));

  // a frame lost again, and in the closed ring that follows node 2 passes
  // both copies of the frame of slot 2, whose only datagram reads node 2:
  // their hop counts and launch ports are no break event in broken mode,
  // but their merged WKC falls short. That event clears CLOSED on a ring
  // that never left broken mode, so RED_BREAKS keeps its count and the
  // BREAK cause, cleared here, stays clear.
  wait_system(ring.boundary(cycle_at(r, $realtime) + 2) - 2_000);
  cycle = cycle_at(r, $realtime) + 1;
  launch = red_launch_at(r, cycle, 1);
  fault_at = launch - 300.0;
  if (r == 0) u_ring0.drop_on_cable(n, 1, red_arrival(r, launch, n, 1'b0) + cable_ns(r, n) - 500.0);
  else u_ring1.drop_on_cable(n, 1, red_arrival(r, launch, n, 1'b0) + cable_ns(r, n) - 500.0);
  red_fault_window(r, fault_at, fault_at + bound);
  begin
    real broken_at;
    logic [31:0] breaks;
    logic [31:0] value;
    red_wait_status(r, fault_at, 32'h0000_0041, 32'h0000_0041, bound + 4.0 * real'(ring.fast_ns), closed_at);
    if (closed_at < 0.0) begin
      fail($sformatf("ring %0d: no closed ring after the second missing return", r));
      return;
    end
    cycle = cycle_at(r, closed_at);
    launch = red_launch_at(r, cycle, 2);
    if (launch < $realtime + 1_000.0) begin
      fail($sformatf("ring %0d: the ring read CLOSED after the launch of slot 2 of cycle %0d, so the case is not reached",
                     r, cycle));
      return;
    end
    reg_read(16'(RING_WINDOW * (r + 1) + R_RED_BREAKS), breaks);
    red_breaks_at_clear[r] = breaks;
    guarded_write(16'h0400, 32'(1) << (4 + r), 4'hF, RESP_OKAY);
    hits = red_faults[r].hits;
    red_faults[r].add(2, red_arrival(r, launch, 2, 1'b0) - 300.0, red_arrival(r, launch, 2, 1'b0) + 300.0,
                      NODE_FAULT_PASS);
    red_faults[r].add(2, red_arrival(r, launch, 2, 1'b1) - 300.0, red_arrival(r, launch, 2, 1'b1) + 300.0,
                      NODE_FAULT_PASS);
    red_fault_window(r, launch - 300.0, launch + bound);
    red_wait_status(r, launch, 32'h0000_0041, 32'h0000_0001, bound, broken_at);
    check(red_faults[r].hits == hits + 2, $sformatf(
          "ring %0d: node 2 passed %0d copies of slot 2 of cycle %0d unprocessed, both copies expected", r,
          red_faults[r].hits - hits, cycle));
    check(broken_at >= 0.0, $sformatf(
          "ring %0d: the WKC shortfall of two partial copies did not clear CLOSED with the ring left broken", r));
    reg_read(16'(RING_WINDOW * (r + 1) + R_RED_BREAKS), value);
    check(value == breaks, $sformatf(
          "ring %0d: RED_BREAKS went from %0d to %0d at the WKC shortfall on the closed ring", r, breaks, value));
    reg_read(16'h0400, value);
    check(value[4+r] === 1'b0, $sformatf(
          "IRQ_STATUS %h, the WKC shortfall on the closed ring raised the break cause of ring %0d", value, r));
    red_alone_outcome(r, "a WKC shortfall", launch - 300.0, bound, 7'(1 << EVENT_MISSING | 1 << EVENT_WKC_SHORT |
                                                                     1 << EVENT_SHORT_HOP), closed_at);
  end

  // a frame lost again, and in the closed ring node 2 passes both copies of
  // the frame of slot 3 of that cycle. The ring returns to normal mode at
  // the boundary before the later copy is back, so the merged shortfall
  // enters broken mode from normal mode and counts as a break.
  wait_system(ring.boundary(cycle_at(r, $realtime) + 2) - 2_000);
  guarded_write(16'(RING_WINDOW * (r + 1) + R_RED_EVENTS), 32'h0000_007F, 4'hF, RESP_OKAY);
  cycle = cycle_at(r, $realtime) + 1;
  launch = red_launch_at(r, cycle, 1);
  fault_at = launch - 300.0;
  if (r == 0) u_ring0.drop_on_cable(n, 1, red_arrival(r, launch, n, 1'b0) + cable_ns(r, n) - 500.0);
  else u_ring1.drop_on_cable(n, 1, red_arrival(r, launch, n, 1'b0) + cable_ns(r, n) - 500.0);
  red_fault_window(r, fault_at, fault_at + bound);
  begin
    real boundary_at;
    real later_at;
    real broken_at;
    real normal_at;
    logic [31:0] breaks;
    logic [31:0] value;
    red_wait_status(r, fault_at, 32'h0000_0041, 32'h0000_0041, bound + 4.0 * real'(ring.fast_ns), closed_at);
    if (closed_at < 0.0) begin
      fail($sformatf("ring %0d: no closed ring after the third missing return", r));
      return;
    end
    cycle = cycle_at(r, closed_at);
    launch = red_launch_at(r, cycle, 3);
    boundary_at = sim_of(ring.boundary(cycle + 1));
    later_at = red_round(r, launch, 1'b0);
    if (red_round(r, launch, 1'b1) > later_at) later_at = red_round(r, launch, 1'b1);
    if (launch < $realtime + 1_000.0 || later_at < boundary_at + 1_000.0) begin
      fail($sformatf(
           "ring %0d: slot 3 of cycle %0d launches %0.1f us after CLOSED and its later copy is back %0.1f us after the boundary, so the case is not reached",
           r, cycle, (launch - $realtime) / 1000.0, (later_at - boundary_at) / 1000.0));
      return;
    end
    reg_read(16'(RING_WINDOW * (r + 1) + R_RED_BREAKS), breaks);
    red_breaks_at_clear[r] = breaks;
    guarded_write(16'h0400, 32'(1) << (4 + r), 4'hF, RESP_OKAY);
    hits = red_faults[r].hits;
    red_faults[r].add(2, red_arrival(r, launch, 2, 1'b0) - 300.0, red_arrival(r, launch, 2, 1'b0) + 300.0,
                      NODE_FAULT_PASS, int'(cycle[15:0]));
    red_faults[r].add(2, red_arrival(r, launch, 2, 1'b1) - 300.0, red_arrival(r, launch, 2, 1'b1) + 300.0,
                      NODE_FAULT_PASS, int'(cycle[15:0]));
    red_fault_window(r, launch - 300.0, launch + bound);
    #(later_at + 4_000.0 - $realtime);
    check(red_faults[r].hits == hits + 2, $sformatf(
          "ring %0d: node 2 passed %0d copies of slot 3 of cycle %0d unprocessed, both copies expected", r,
          red_faults[r].hits - hits, cycle));
    reg_read(16'(RING_WINDOW * (r + 1) + R_RED_BREAKS), value);
    check(value == breaks + 1, $sformatf(
          "ring %0d: RED_BREAKS went from %0d to %0d at the WKC shortfall after the return to normal mode, one entry expected",
          r, breaks, value));
    reg_read(16'h0400, value);
    check(value[4+r] === 1'b1, $sformatf(
          "IRQ_STATUS %h, the WKC shortfall after the return to normal mode raised no break cause of ring %0d", value,
          r));
    red_wait_status(r, boundary_at, 32'h0000_0041, 32'h0000_0001, 4.0 * real'(ring.fast_ns), broken_at);
    check(broken_at >= 0.0, $sformatf("ring %0d: no broken mode after the WKC shortfall of slot 3", r));
    red_wait_status(r, later_at, 32'h0000_0041, 32'h0000_0041, 8.0 * real'(ring.fast_ns), closed_at);
    check(closed_at >= 0.0, $sformatf("ring %0d: the intact ring never read CLOSED after the shortfall of slot 3", r));
    red_wait_status(r, later_at, 32'h0000_0001, 32'h0000_0000, 10.0 * real'(ring.fast_ns), normal_at);
    check(normal_at >= 0.0, $sformatf("ring %0d: still broken 10 cycles after the shortfall of slot 3", r));
    reg_read(16'(RING_WINDOW * (r + 1) + R_RED_EVENTS), value);
    check(value[6:0] == 7'(1 << EVENT_MISSING | 1 << EVENT_WKC_SHORT | 1 << EVENT_SHORT_HOP), $sformatf(
          "ring %0d, a WKC shortfall after the boundary: RED_EVENTS %h, %h expected", r, value,
          7'(1 << EVENT_MISSING | 1 << EVENT_WKC_SHORT | 1 << EVENT_SHORT_HOP)));
    red_progress($sformatf(
                 "ring %0d, a WKC shortfall after the boundary: later copy back %0.1f us after it, broken read %0.1f us, closed %0.1f us, normal %0.1f us after it",
                 r, (later_at - boundary_at) / 1000.0, (broken_at - boundary_at) / 1000.0,
                 (closed_at - boundary_at) / 1000.0, (normal_at - boundary_at) / 1000.0));
    guarded_write(16'(RING_WINDOW * (r + 1) + R_RED_EVENTS), 32'h0000_007F, 4'hF, RESP_OKAY);
  end

  // node 2 adds nothing to the WKC of one whole copy: a complete copy,
  // so no break event, and the frame's status shows the shortfall
  wait_system(ring.boundary(cycle_at(r, $realtime) + 2) - 2_000);
  cycle = cycle_at(r, $realtime) + 1;
  launch = red_launch_at(r, cycle, 2);
  hits = red_faults[r].hits;
  red_faults[r].add(2, red_arrival(r, launch, 2, 1'b0) - 300.0, red_arrival(r, launch, 2, 1'b0) + 300.0,
                    NODE_FAULT_NO_WKC);
  wait_system(ring.boundary(cycle + 6));
  check(red_faults[r].hits == hits + 1, $sformatf("ring %0d: node 2 left %0d copies without WKC, 1 expected", r,
                                                  red_faults[r].hits - hits));
  check(red_reading_since(r, launch, 32'h0000_0001, 32'h0000_0001) < 0, $sformatf(
        "ring %0d: a complete copy short of WKC broke the ring", r));
endtask

task automatic test_break_sources();
  reset_all();
  red_done = '{1'b0, 1'b0};
  build_ring(0, 6, 16);
  build_ring(1, 8, 16);
  for (int unsigned r = 0; r < RINGS; r++) begin
    red_faults[r] = new();
    if (r == 0) u_ring0.set_node_fault(red_faults[r]);
    else u_ring1.set_node_fault(red_faults[r]);
  end
  wait_ready();
  calibrate_time();
  for (int unsigned r = 0; r < RINGS; r++) begin
    int unsigned broken;
    broken = ring_loop_ns(r) + 30_000;
    set_ring(r, 40_000, 1, 12_000, ring_forward_ns(r) + 30_000);
    ring_write(r, R_TIMEOUT_BROKEN, broken);
    table_alone(r, 40_000);
    red_detect_bound[r] = 40_000.0 + real'(ring_loop_ns(r)) + 20_000.0;
    start_ring(r);
    start_red_scoreboard(r, 100_000, 1360);
  end
  for (int unsigned r = 0; r < RINGS; r++) begin
    automatic int unsigned ring_index = r;
    fork
      begin
        wait_system(model.rings[ring_index].boundary(model.rings[ring_index].first_cycle + 2));
        red_sources(ring_index);
        red_done[ring_index] = 1'b1;
      end
    join_none
  end
  wait (red_done[0] && red_done[1]);
  red_stop();
  red_summary();
  // five entries into broken mode, each healed; the shortfall on the
  // closed ring is none of them
  for (int unsigned r = 0; r < RINGS; r++) red_final(r, 5, 5);
endtask

`BDC_TB_TEST("break_sources", test_break_sources())
