// healing with the DC engine running: ring 0 under the redundancy scoreboard,
// ring 1 running beside it under the grid checks, and the registers of every
// node of ring 0 checked against what "Interface", DC engine, gives them

localparam int unsigned HealNodes = 7;
localparam real HealOffsetLimit = 16.0;

// drops the next latch frames that ring 0 returns, and applies the cyclic
// faults of the scoreboard's hook otherwise
class bdc_tb_heal_hook extends bdc_tb_return_hook;
  int unsigned drop_latches;
  int unsigned dropped;

  function new(int unsigned ring_index, int unsigned seed_value);
    super.new(ring_index, seed_value);
  endfunction

  virtual function bit alter(bdc_model_frame frame, int port);
    if (drop_latches > 0 && frame.data.size() > DG_AREA_OFFSET && frame.data[DG_AREA_OFFSET] == CMD_LATCH) begin
      drop_latches--;
      dropped++;
      return 1'b0;
    end
    return super.alter(frame, port);
  endfunction
endclass

bdc_tb_heal_hook heal_hook;

// OFFSET and DELAY of every node before an event
longint heal_offset_before[int];
longint heal_delay_before[int];

// HOLD of every node of ring 0 sampled each microsecond, with the node's time
// against the main device's at the sample in which its HOLD was seen clear
bit heal_watching = 1'b0;
real heal_released_at[int];
real heal_release_error[int];
real heal_held_at[int];

// with the servo on, the main device's time is steered away from the start's
// calibration, so the calibration is repeated around each healing and the
// offset at a release taken between the two
bit heal_recalibrate = 1'b0;
real heal_calibrated_at;
real heal_calibrated_offset;

task automatic heal_follow_servo();
  heal_recalibrate = 1'b1;
endtask

function automatic void heal_snapshot(int unsigned r);
  for (int unsigned j = 1; j <= node_count(r); j++) begin
    heal_offset_before[j] = node_of(r, j).time_offset();
    heal_delay_before[j]  = node_of(r, j).peek_field(NODE_DELAY, 4);
  end
endfunction

task automatic heal_watch(int unsigned r);
  bit last[int];
  for (int unsigned j = 1; j <= node_count(r); j++) begin
    last[j] = node_of(r, j).hold();
    heal_released_at[j] = -1.0;
    heal_held_at[j] = -1.0;
    heal_release_error[j] = 0.0;
  end
  while (heal_watching) begin
    #1_000.0;
    for (int unsigned j = 1; j <= node_count(r); j++) begin
      bit held;
      held = node_of(r, j).hold();
      if (held && !last[j]) heal_held_at[j] = $realtime;
      if (!held && last[j]) begin
        heal_released_at[j]   = $realtime;
        heal_release_error[j] = node_of(r, j).system_time($realtime) - ($realtime + clock_offset);
      end
      last[j] = held;
    end
  end
endtask

task automatic heal_watch_start(int unsigned r);
  if (heal_recalibrate) calibrate_time();
  heal_calibrated_at = $realtime;
  heal_calibrated_offset = clock_offset;
  heal_snapshot(r);
  heal_watching = 1'b1;
  fork
    heal_watch(r);
  join_none
endtask

// release errors against the main device's time from a calibration after
// the releases, interpolated back to each release
task automatic heal_main_time(int unsigned r);
  real span;
  if (!heal_recalibrate) return;
  calibrate_time();
  span = $realtime - heal_calibrated_at;
  for (int unsigned j = 1; j <= node_count(r); j++) begin
    if (heal_released_at[j] < 0.0 || span <= 0.0) continue;
    heal_release_error[j] -= (clock_offset - heal_calibrated_offset) * (heal_released_at[j] - heal_calibrated_at) / span;
  end
  $display("main device's time moved %0.1f ns against the simulation over %0.3f ms of healing",
           clock_offset - heal_calibrated_offset, span / 1.0e6);
endtask

function automatic real heal_abs(real value);
  return value < 0.0 ? -value : value;
endfunction

// the expectations of one node, derived from "Interface", DC engine and
// Redundancy: a node whose path did not change keeps OFFSET and DELAY
// exactly; a written node gets the delay of its path (from S when from_s),
// which must lie within 3 ns a segment of the ring model's true path; and a
// node written a new offset has, when its HOLD is seen clear, the main
// device's time plus the error of its written DELAY within 16 ns, because
// the offset adds the written delay and not the true one
typedef enum int {
  HEAL_UNCHANGED,
  HEAL_PATH_NEW_OFFSET,
  HEAL_PATH_KEEP_OFFSET,
  HEAL_PATH_HELD
} heal_expect_e;

real heal_worst_delay = 0.0;
real heal_worst_offset = 0.0;

function automatic void heal_expect(int unsigned r, int unsigned j, heal_expect_e kind, bit from_s,
                                    string label);
  bdc_node_model node;
  real written;
  real truth;
  real bound;
  node = node_of(r, j);
  checks++;
  if (node.hold() != (kind == HEAL_PATH_HELD)) begin
    fail($sformatf(
         "%s: node %0d %s", label, j, node.hold() ? "still held" : "released, held expected"));
    return;
  end
  if (kind == HEAL_UNCHANGED) begin
    if (node.time_offset() != heal_offset_before[j] || node.peek_field(
            NODE_DELAY, 4
        ) != heal_delay_before[j])
      fail($sformatf(
           "%s: node %0d OFFSET %0h DELAY %0h, %0h and %0h before, its path did not change (HOLD %s)",
           label,
           j,
           node.time_offset(),
           node.peek_field(
               NODE_DELAY, 4
           ),
           heal_offset_before[j],
           heal_delay_before[j],
           heal_held_at.exists(j) && heal_held_at[j] >= 0.0 ?
               $sformatf("last set at %0d ns", longint'(heal_held_at[j] + clock_offset)) : "not seen set"
           ));
    return;
  end
  written = real'(node.peek_field(NODE_DELAY, 4)) / 256.0;
  truth   = from_s ? dc_model[r].path_from_s(j) : dc_model[r].path_from_p(j);
  bound   = DcDelayLimit * real'(from_s ? node_count(r) + 1 - j : j);
  if (heal_abs(written - truth) > heal_worst_delay) heal_worst_delay = heal_abs(written - truth);
  checks++;
  if (heal_abs(written - truth) > bound)
    fail($sformatf(
         "%s: node %0d DELAY %0.3f ns, its path from %s is %0.3f ns",
         label,
         j,
         written,
         from_s ? "S" : "P",
         truth
         ));
  if (kind == HEAL_PATH_HELD) return;
  if (kind == HEAL_PATH_KEEP_OFFSET) begin
    if (node.time_offset() != heal_offset_before[j])
      fail($sformatf(
           "%s: node %0d OFFSET %0h, %0h expected kept",
           label,
           j,
           node.time_offset(),
           heal_offset_before[j]
           ));
    return;
  end
  checks++;
  if (heal_released_at[j] < 0.0) begin
    fail($sformatf("%s: node %0d was never seen released", label, j));
    return;
  end
  if (heal_abs(heal_release_error[j]) > heal_worst_offset)
    heal_worst_offset = heal_abs(heal_release_error[j]);
  if (heal_abs(heal_release_error[j] - (written - truth)) > HealOffsetLimit + 110.0e-6 * 1_000.0)
    fail($sformatf(
         "%s: node %0d time %0.1f ns from the main device's at its release, its DELAY %0.3f ns off",
         label,
         j,
         heal_release_error[j],
         written - truth
         ));
  $display(
      "%s: node %0d DELAY %0.3f ns (true %0.3f ns), %0.1f ns from the main device's time at its release",
      label, j, written, truth, heal_release_error[j]);
endfunction

// after a healing of segment k to normal mode, or its fallback: nodes past k
// written, the others unchanged
task automatic heal_expect_normal(int unsigned r, int unsigned k, string label);
  heal_watching = 1'b0;
  #2_000.0;
  heal_main_time(r);
  for (int unsigned j = 1; j <= node_count(r); j++)
    heal_expect(r, j, j > k ? HEAL_PATH_NEW_OFFSET : HEAL_UNCHANGED, 1'b0, label);
  $display("%s: DELAY within %0.3f ns of the true paths, new offsets within %0.1f ns", label,
           heal_worst_delay, heal_worst_offset);
endtask

// after a healing of segment k to reversed mode, or its fallback: nodes 1
// to k written on their path from S, node 1 of the reference ring held
task automatic heal_expect_reversed(int unsigned r, int unsigned k, string label);
  heal_watching = 1'b0;
  #2_000.0;
  heal_main_time(r);
  for (int unsigned j = 1; j <= node_count(r); j++)
    heal_expect(r, j,
                j > k ? HEAL_UNCHANGED : j == 1 && r == 0 ? HEAL_PATH_HELD : HEAL_PATH_NEW_OFFSET,
                1'b1, label);
  $display("%s: DELAY within %0.3f ns of the true paths, new offsets within %0.1f ns", label,
           heal_worst_delay, heal_worst_offset);
endtask

// after a return to P: every node on its path from P with its offset kept
task automatic heal_expect_return(int unsigned r, string label);
  heal_watching = 1'b0;
  #2_000.0;
  for (int unsigned j = 1; j <= node_count(r); j++)
    heal_expect(r, j, HEAL_PATH_KEEP_OFFSET, 1'b0, label);
  $display("%s: DELAY within %0.3f ns of the true paths", label, heal_worst_delay);
endtask

// after the return to P that follows a healing of segment k to reversed
// mode: every node on its path from P, nodes 1 to k with the offset of the
// healing and the others with the offset they had before it
task automatic heal_expect_returned(int unsigned r, int unsigned k, string label);
  heal_watching = 1'b0;
  #2_000.0;
  heal_main_time(r);
  for (int unsigned j = 1; j <= node_count(r); j++)
    heal_expect(r, j, j > k ? HEAL_PATH_KEEP_OFFSET : HEAL_PATH_NEW_OFFSET, 1'b0, label);
  $display("%s: DELAY within %0.3f ns of the true paths, new offsets within %0.1f ns", label,
           heal_worst_delay, heal_worst_offset);
endtask

// the direction of a healing of segment k ("Architecture", Healing)
function automatic bit heal_to_normal(int unsigned r, int unsigned k);
  real near_end;
  real far_end;
  near_end = dc_model[r].path_from_p(k) + node_of(r, k).forward_ns;
  far_end  = dc_model[r].path_from_s(k + 1) + node_of(r, k + 1).return_ns;
  return near_end >= far_end;
endfunction

// segment whose repair heals to normal mode, nearest the middle
function automatic int heal_normal_segment(int unsigned r);
  int best;
  int middle;
  best   = -1;
  middle = int'(node_count(r)) / 2;
  for (int unsigned k = 2; k + 1 < node_count(r); k++) begin
    if (!heal_to_normal(r, k)) continue;
    if (best < 0 || (int'(k) - middle) ** 2 < (best - middle) ** 2) best = k;
  end
  return best;
endfunction

// DC_STATUS until the engine has left its measuring states, at most limit_ns
task automatic heal_engine_end(int unsigned r, real limit_ns, output logic [31:0] status);
  real deadline;
  deadline = $realtime + limit_ns;
  do begin
    #20_000.0;
    top_dc_status(r, status);
  end while (status[2:0] inside {[3'd1 : 3'd4]} && $realtime < deadline);
  if (status[2:0] inside {[3'd1 : 3'd4]})
    end_test(
        $sformatf(
        "ring %0d engine still measuring %0.1f ms on (DC_STATUS %h)", r, limit_ns / 1.0e6, status));
endtask

task automatic heal_engine_started(int unsigned r, real limit_ns, output logic [31:0] status);
  real deadline;
  deadline = $realtime + limit_ns;
  status   = '0;
  while (!(status[18] && status[2:0] inside {[3'd1 : 3'd4]}) && $realtime < deadline) begin
    #10_000.0;
    top_dc_status(r, status);
  end
  if (!status[18])
    end_test($sformatf("no healing measurement on ring %0d (DC_STATUS %h)", r, status));
endtask

// ring 1 of four nodes with the grid checks alone
task automatic heal_ring1();
  small_ring(1, GridNodes, 50_000, 300_000);
  for (int unsigned s = 0; s < GridSlots; s++) begin
    bdc_ref_frame frame;
    grid_slot_offset[1][s] = longint'(model.rings[1].slots[model.rings[1].active][s].offset_ns);
    frame = model.rings[1].build(model.rings[1].active, s, 0);
    grid_slot_length[1][s] = frame.data.size();
  end
  start_ring(1);
  grid_on[1] = 1'b1;
  fork
    forever begin
      bdc_model_frame frame;
      get_transmitted(1, 0, frame);
      grid_on_wire(1, 0, frame);
    end
    forever begin
      bdc_model_frame frame;
      get_transmitted(1, 1, frame);
      grid_on_wire(1, 1, frame);
    end
    grid_status_watch(1);
  join_none
endtask

task automatic heal_ring1_end();
  int unsigned seen;
  int unsigned flagged;
  bit tail_good;
  grid_on[1] = 1'b0;
  grid_window(1, 0.0, $realtime, seen, flagged, tail_good);
  checks++;
  if (seen < 10 || flagged > 0)
    fail($sformatf("ring 1: %0d cycles completed, %0d flagged", seen, flagged));
  $display(
      "ring 1 beside the healings: %0d frames within %0.2f ns of their offsets, %0d cycles, %0d flagged",
      grid_frames[1], grid_worst[1], seen, flagged);
endtask

// ring 0 of seven nodes measured, under the redundancy scoreboard, and
// ring 1 running
task automatic heal_setup(output int unsigned k);
  int found;
  reset_all();
  build_ring(0, HealNodes, 16);
  heal_hook = new(0, run_seed);
  hooks[0] = heal_hook;
  u_ring0.return_hook = heal_hook;
  dc_attach(0);
  build_ring(1, GridNodes, 16);
  wait_ready();
  calibrate_time();
  dc_rx_latency(0);
  found = heal_normal_segment(0);
  if (found < 0) end_test("no segment of the drawn ring heals to normal mode");
  k = found;
  red_settings(0, 40_000, 16);
  red_detect_bound[0] = real'(model.rings[0].fast_ns) + real'(ring_loop_ns(0)) + 20_000.0;
  heal_ring1();
  start_ring(0);
  top_scoreboard(0, 100_000, 1360);
  top_consumers(0);
  top_measure(0, 30.0e6, 3'd4);
  top_read_segments(0);
endtask

task automatic heal_break_and_wait(int unsigned r, int unsigned segment);
  real seen_at;
  logic [31:0] value;
  wait_system(model.rings[r].boundary(cycle_at(r, $realtime) + 2) + 13_000);
  red_break(r, segment);
  red_wait_status(r, red_breaks[r][$].at, 32'h0000_0005, 32'h0000_0005,
                  red_detect_bound[r] + 80_000.0, seen_at);
  if (seen_at < 0.0) end_test("no broken mode with a position after the break");
  top_red_read(r, R_RED_STATUS, value);
  check(value[24:16] == 9'(segment), $sformatf(
        "RED_STATUS %h, position %0d expected", value, segment));
  wait_system(model.rings[r].boundary(cycle_at(r, $realtime) + flight_cycles(r) + 2) + 7_000);
endtask

// DETECT of ring r; a lost engine frame is a missing return, so detection
// is off while latch frames are dropped, or the loss would end the
// measurement with reason 3 instead of 1
task automatic heal_detect(int unsigned r, bit on);
  checks++;
  guarded_write(16'(RING_WINDOW * (r + 1) + R_RED_CTRL), on ? 32'h5 : 32'h4, 4'hF, RESP_OKAY);
endtask

// a lost latch frame in a healing measurement: first one frame, which the
// second attempt survives; then every latch frame until the fourth attempt
// has failed, after which the fallback writes the held nodes
task automatic test_heal_lost();
  int unsigned k;
  real healed_at;
  logic [31:0] status;
  int unsigned dropped;
  heal_setup(k);

  // one latch frame lost
  heal_break_and_wait(0, k);
  heal_watch_start(0);
  heal_hook.drop_latches = 1;
  heal_hook.dropped = 0;
  heal_detect(0, 1'b0);
  red_heal(0, k, 40.0 * 40_000.0, healed_at);
  if (healed_at < 0.0) end_test("the ring did not heal");
  heal_engine_started(0, 10.0e6, status);
  heal_engine_end(0, 80.0e6, status);
  heal_hook.drop_latches = 0;
  heal_detect(0, 1'b1);
  check(heal_hook.dropped == 1, $sformatf(
        "%0d latch frames dropped, one expected", heal_hook.dropped));
  check((status & 32'h0F07_0007) == 32'h0005_0005, $sformatf(
        "DC_STATUS %h after a healing that lost one latch frame, running, DONE and PATH_CHANGE expected",
        status
        ));
  top_wait_released(0, 1, HealNodes, 2.0e6);
  heal_expect_normal(0, k, "lost once");

  // every latch frame lost: four attempts, then the fallback
  heal_break_and_wait(0, k);
  heal_watch_start(0);
  heal_hook.drop_latches = 1_000_000;
  heal_hook.dropped = 0;
  heal_detect(0, 1'b0);
  red_heal(0, k, 40.0 * 40_000.0, healed_at);
  if (healed_at < 0.0) end_test("the ring did not heal");
  heal_engine_started(0, 10.0e6, status);
  heal_engine_end(0, 80.0e6, status);
  dropped = heal_hook.dropped;
  heal_hook.drop_latches = 0;
  heal_detect(0, 1'b1);
  check((status & 32'h0F07_0007) == 32'h0106_0005, $sformatf(
        "DC_STATUS %h after four failed attempts, running, FAILED, PATH_CHANGE and reason 1 expected",
        status
        ));
  top_wait_released(0, 1, HealNodes, 2.0e6);
  heal_expect_normal(0, k, "fallback");

  wait_system(model.rings[0].boundary(cycle_at(0, $realtime) + 2));
  top_stop(0);
  heal_ring1_end();
  red_summary();
  $display(
      "heal lost: segment %0d, %0d latch frames dropped over the four attempts, DELAY within %0.3f ns of the true paths, new offsets within %0.1f ns",
      k, dropped, heal_worst_delay, heal_worst_offset);
  red_final(0, 2, 2);
endtask

// a break during the healing measurement, on the P side (far_side clear) or
// the S side of the healed segment, then its repair and a full healing
task automatic test_heal_break(bit far_side);
  int unsigned k;
  int unsigned second;
  real healed_at;
  real returned_at;
  logic [31:0] status;
  logic [31:0] value;
  bit to_normal;
  int reading;
  heal_setup(k);
  second = far_side ? k + 1 : k - 1;

  heal_break_and_wait(0, k);
  heal_watch_start(0);
  red_heal(0, k, 40.0 * 40_000.0, healed_at);
  if (healed_at < 0.0) end_test("the ring did not heal");
  heal_engine_started(0, 10.0e6, status);
  #(2.0e6 + real'(run_seed % 7) * 137_000.0);
  top_dc_status(0, status);
  check(status[2:0] inside {[3'd1 : 3'd4]}, $sformatf(
        "DC_STATUS %h, healing measurement expected running", status));
  red_break(0, second);
  heal_engine_end(0, 20.0e6, status);
  check((status & 32'h0F07_0007) == 32'h0306_0005, $sformatf(
        "DC_STATUS %h after a break in the healing, running, FAILED, PATH_CHANGE and reason 3 expected",
        status
        ));
  red_wait_status(0, red_breaks[0][$].at, 32'h0000_0005, 32'h0000_0005,
                  red_detect_bound[0] + 80_000.0, healed_at);
  top_red_read(0, R_RED_STATUS, value);
  check(value[24:16] == 9'(second), $sformatf("RED_STATUS %h, position %0d expected", value, second
        ));
  top_wait_released(0, 1, HealNodes, 2.0e6);
  #100_000.0;
  heal_watching = 1'b0;
  #2_000.0;

  // nodes between the healed segment and a new break after it are read and
  // written on their path from P; every other node keeps its offset, on
  // its present path
  for (int unsigned j = 1; j <= HealNodes; j++) begin
    heal_expect_e kind;
    kind = far_side && j > k && j <= second ? HEAL_PATH_NEW_OFFSET : HEAL_PATH_KEEP_OFFSET;
    heal_expect(0, j, kind, j > second, $sformatf("break in segment %0d in the healing", second));
  end

  // the second break repaired and healed in full, in the direction that the
  // model's paths give; a reversed ring then returns to P by itself
  wait_system(model.rings[0].boundary(cycle_at(0, $realtime) + flight_cycles(0) + 2) + 7_000);
  to_normal = heal_to_normal(0, second);
  $display("second healing: segment %0d heals to %s mode", second, to_normal ? "normal" : "reversed");
  heal_watch_start(0);
  red_heal(0, second, 40.0 * 40_000.0, healed_at);
  if (healed_at < 0.0) end_test("the ring did not heal after the second repair");
  reading = red_reading_since(0, red_breaks[0][$].healed_at, 32'h0000_0001, 32'h0000_0000);
  check(reading >= 0 && red_readings[0][reading].value[3] == !to_normal, $sformatf(
        "second healing: RED_STATUS %h when broken mode ended, %s mode expected",
        reading >= 0 ? red_readings[0][reading].value : 32'hx, to_normal ? "normal" : "reversed"));
  heal_engine_started(0, 10.0e6, status);
  heal_engine_end(0, 80.0e6, status);
  check((status & 32'h0F07_0007) == 32'h0005_0005, $sformatf(
        "DC_STATUS %h after the second healing, running, DONE and PATH_CHANGE expected", status));
  if (to_normal) begin
    top_wait_released(0, 1, HealNodes, 2.0e6);
    heal_expect_normal(0, second, "second healing");
  end else begin
    red_wait_status(0, healed_at, 32'h0000_008F, 32'h0, $realtime - healed_at + 40.0 * 40_000.0, returned_at);
    if (returned_at < 0.0) end_test("the ring did not return to P after the second healing");
    top_wait_released(0, 1, HealNodes, 2.0e6);
    heal_expect_returned(0, second, "second healing and return to P");
  end

  wait_system(model.rings[0].boundary(cycle_at(0, $realtime) + 2));
  top_stop(0);
  heal_ring1_end();
  red_summary();
  $display(
      "heal break: healing of segment %0d broken in segment %0d, DELAY within %0.3f ns of the true paths, new offsets within %0.1f ns",
      k, second, heal_worst_delay, heal_worst_offset);
  red_final(0, 2, 2);
endtask

// After the core reset of top_heal_reset, a fresh START of the DC engine and
// the healing of a new break. Nodes keep their state over the block's reset,
// so a port at the old break that the healing had not opened yet is opened
// as software would, with its own frames, here by the ring model's back door.
task automatic test_heal_reset_start();
  real healed_at;
  real repaired_at;
  logic [31:0] value;
  logic [31:0] breaks;
  logic [31:0] heals;
  int unsigned lost;
  int unsigned k;
  longint unsigned heal_from;
  test_heal_reset();
  $display("heal reset start: the reset test ended, with %0d failures", failures);

  if (!node_of(0, 2).port_open(1, $realtime)) u_ring0.open_port(2, 1, 0);
  if (!node_of(0, 3).port_open(0, $realtime)) u_ring0.open_port(3, 0, 0);
  #100_000.0;
  lost = frames_lost[0];
  top_forget(0);
  frames_lost[0] = lost;
  dc_attach(0);
  for (int unsigned j = 1; j <= node_count(0); j++) node_of(0, j).poke_field(NODE_OUTPUT_CYCLE, 0, 3, $realtime);
  dc_rx_latency(0);
  red_settings(0, 40_000, 16);
  red_detect_bound[0] = real'(model.rings[0].fast_ns) + real'(ring_loop_ns(0)) + 20_000.0;
  start_ring(0);
  top_scoreboard(0, 100_000, 1360);
  wait_system(model.rings[0].boundary(6));
  top_red_read(0, R_RED_STATUS, value);
  check(value[7:0] == 8'h00, $sformatf("RED_STATUS %h once the ring runs again, normal mode expected", value));
  top_red_read(0, R_RED_BREAKS, breaks);
  top_red_read(0, R_RED_HEALS, heals);

  // a fresh measurement, then a break nearer S, whose repair heals to
  // normal mode because node 3 is reached from P later than node 4 from S
  top_measure(0, 30.0e6, 3'd4);
  top_read_segments(0);
  k = 3;
  heal_break_and_wait(0, k);
  heal_watch_start(0);
  heal_from = cycle_at(0, $realtime);
  red_heal(0, k, 40.0 * 40_000.0, healed_at);
  if (healed_at < 0.0) end_test("the new break did not heal after the fresh measurement");
  check(red_reading_since(0, red_breaks[0][$].healed_at, 32'h0000_0009, 32'h0000_0000) >= 0,
        "the new break did not heal to normal mode");
  repaired_at = red_breaks[0][$].healed_at;
  heal_engine_started(0, 2.0e6, value);
  heal_engine_end(0, 30.0e6, value);
  check(value[16] && !value[17] && value[18], $sformatf(
        "DC_STATUS %h after the healing measurement, DONE and PATH_CHANGE expected", value));
  top_wait_released(0, k + 1, node_count(0), 2.0e6);
  heal_expect_normal(0, k, "heal reset start: healing after the fresh measurement, derived");
  wait_system(model.rings[0].boundary(cycle_at(0, $realtime) + 2));
  top_stop(0);
  red_summary();
  $display("heal reset start: healed %0.1f us after the repair", (healed_at - repaired_at) / 1.0e3);
  check(red_heal_losses(0, heal_from, cycle_at(0, $realtime) - 4) == 0, $sformatf(
        "%0d cycles lost from the repair to the end", red_heal_losses(0, heal_from, cycle_at(0, $realtime) - 4)));
  // a ring left broken by the reset test came out of broken mode when it
  // was enabled again, which counts in neither counter
  red_final(0, breaks + 1, heals + 1, 1'b0, -1.0, breaks - heals);
endtask

// A break while reversed, on the rings of top_c6: a break in segment 1
// heals to reversed mode, after whose healing measurement node 1 of ring 0
// must hold the delay of its path from S and stay held, and the other nodes
// their registers unchanged. A break in segment 3 is then handled with P
// and S exchanged ("Architecture",
// Breaks in reversed mode). Nodes 1 to 3 of ring 0 must then hold the delay
// of their path from P with HOLD clear and their OFFSET kept, and nodes 4
// and 5 their registers unchanged ("Interface", DC engine). The repair of
// segment 3 heals the ring. The DC engine frames caught in broken mode are
// compared with their forwarded frames.
task automatic test_break_reversed();
  bdc_model_random random;
  random = new(run_seed, 99);
  red_acyclic_forward_check = 1'b1;
  red_start_long_cables(5, 2, 25_000.0, 40_000);
  dc_attach(0);
  dc_rx_latency(0);
  red_measure(30.0e6, DcRounds);
  for (int unsigned r = 0; r < RINGS; r++) begin
    automatic int unsigned ring_index = r;
    fork
      begin
        bdc_ref_ring ring;
        logic [31:0] status;
        real healed_at;
        longint unsigned break_cycle;
        longint unsigned heal_from;
        longint unsigned flight;
        ring = model.rings[ring_index];
        flight = flight_cycles(ring_index);

        // the healing to reversed mode
        wait_system(ring.boundary(cycle_at(ring_index, $realtime) + 2) + longint'(random.below(ring.fast_ns)));
        red_break(ring_index, 1);
        break_cycle = red_breaks[ring_index][$].cycle;
        wait_system(ring.boundary(break_cycle + 2 + flight) + longint'(random.below(ring.fast_ns)));
        if (ring_index == 0) heal_watch_start(0);
        heal_from = cycle_at(ring_index, $realtime);
        red_heal(ring_index, 1, 40.0 * real'(ring.fast_ns), healed_at);
        red_break_checks(ring_index, 1, break_cycle, heal_from);
        check(red_reading_since(ring_index, red_breaks[ring_index][0].healed_at, 32'h9, 32'h8) >= 0, $sformatf(
              "ring %0d did not heal to reversed mode", ring_index));
        heal_engine_started(ring_index, 2.0e6, status);
        heal_engine_end(ring_index, 30.0e6, status);
        check(status[16] && status[18], $sformatf("ring %0d: DC_STATUS %h after the healing measurement", ring_index,
                                                   status));
        if (ring_index == 0) begin
          #20_000.0;
          heal_expect_reversed(0, 1, "healing to reversed mode, derived");
        end
        top_red_read(ring_index, R_RED_STATUS, status);
        check(status[7:0] == 8'h08, $sformatf("ring %0d: RED_STATUS %h before the break, REVERSED alone expected",
                                              ring_index, status));

        // the break while reversed
        if (ring_index == 0) heal_snapshot(0);
        wait_system(ring.boundary(cycle_at(ring_index, $realtime) + 2) + longint'(random.below(ring.fast_ns)));
        red_break(ring_index, 3);
        break_cycle = red_breaks[ring_index][$].cycle;
        wait_system(ring.boundary(break_cycle + 4 + flight) + longint'(random.below(ring.fast_ns)));
        if (ring_index == 0) begin
          heal_worst_delay = 0.0;
          for (int unsigned j = 1; j <= node_count(0); j++)
            heal_expect(0, j, j <= 3 ? HEAL_PATH_KEEP_OFFSET : HEAL_UNCHANGED, 1'b0,
                        "break while reversed, derived");
          $display("break while reversed, derived: DELAY of nodes 1 to 3 within %0.3f ns of their paths from P",
                   heal_worst_delay);
        end
        heal_from = cycle_at(ring_index, $realtime);
        red_heal(ring_index, 3, 40.0 * real'(ring.fast_ns), healed_at);
        red_break_checks(ring_index, 3, break_cycle, heal_from);
        red_done[ring_index] = 1'b1;
      end
    join_none
  end
  wait (red_done[0] && red_done[1]);
  red_stop();
  red_summary();
  $display("break while reversed: %0d and %0d DC engine frames forwarded, each equal to its caught copy",
           red_acyclic_forwarded[0], red_acyclic_forwarded[1]);
  check(red_acyclic_forwarded[0] + red_acyclic_forwarded[1] > 0,
        "no DC engine frame was caught and forwarded, so their check was not exercised");
  for (int unsigned r = 0; r < RINGS; r++) red_final(r, 2, 2, 1'b1, red_healed_at(r));
endtask

`BDC_TB_TEST("heal_lost", test_heal_lost())
`BDC_TB_TEST("heal_break_near", test_heal_break(1'b0))
`BDC_TB_TEST("heal_break_far", test_heal_break(1'b1))
`BDC_TB_TEST("heal_reset_start", test_heal_reset_start())
`BDC_TB_TEST("break_reversed", test_break_reversed())
