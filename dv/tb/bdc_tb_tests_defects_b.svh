// cases at the pins around transmit resets, time steps, rate changes and
// failed DC measurements

// ring 0 of the grid set up again with its own cycle, lead and offsets; slot s
// takes descriptor s, and a fourth slot reads 48 bytes so that its frame
// length differs from the other three
task automatic defect_grid_ring0(int unsigned fast_ns, int unsigned slow_multiple,
                                 int unsigned lead_ns, int unsigned timeout_ns, longint offsets[$]);
  set_ring(0, fast_ns, slow_multiple, lead_ns, timeout_ns);
  if (offsets.size() > GridSlots) set_desc(0, 3, CMD_LOG_RD, 32'h0001_0000, 3, 0, 0, 600, 48);
  foreach (offsets[s]) set_slot(0, s, offsets[s], s, 1);
  commit_table(0, 1'b0);
  grid_slots[0] = offsets.size();
  for (int unsigned s = 0; s < grid_slots[0]; s++) begin
    bdc_ref_frame frame;
    grid_slot_offset[0][s] = longint'(model.rings[0].slots[model.rings[0].active][s].offset_ns);
    frame = model.rings[0].build(model.rings[0].active, s, 0);
    grid_slot_length[0][s] = frame.data.size();
  end
endtask

// input area of slot s of the grid table, WKC included
function automatic void defect_area(int unsigned s, output int unsigned first,
                                    output int unsigned length);
  case (s)
    0: begin
      first  = 0;
      length = 2 + 2;
    end
    1: begin
      first  = 16;
      length = 16 * GridNodes + 2;
    end
    2: begin
      first  = 400;
      length = 16 * GridNodes + 2;
    end
    default: begin
      first  = 600;
      length = 48 + 2;
    end
  endcase
endfunction

function automatic bit defect_zero(bytes_t inputs, int unsigned s);
  int unsigned first;
  int unsigned length;
  defect_area(s, first, length);
  for (int unsigned i = first; i < first + length; i++) if (inputs[i] !== 8'h00) return 1'b0;
  return 1'b1;
endfunction

// status words and inputs of one cycle of ring r, read between two reads of
// the cycle and swap count while that cycle is the visible one
task automatic defect_capture(int unsigned r, longint unsigned cycle, output logic [31:0] words[$],
                              output bytes_t inputs, output bit found);
  found = 1'b0;
  words = {};
  for (int unsigned polls = 0; polls < 400 && !found; polls++) begin
    bytes_t first_read;
    bytes_t second_read;
    bytes_t status;
    bit ok;
    longint unsigned visible;
    #4000.0;
    image_read(r, IMG_STATUS_CYCLE, 8, first_read, ok);
    if (!ok) continue;
    visible = longint'({first_read[3], first_read[2], first_read[1], first_read[0]});
    if (visible < cycle || {first_read[7], first_read[6], first_read[5], first_read[4]} == 32'h0)
      continue;
    if (visible > cycle) begin
      fail($sformatf("ring %0d: cycle %0d was visible for less than 4 us", r, cycle));
      return;
    end
    image_read(r, IMG_STATUS, 4 * grid_slots[r], status, ok);
    image_read(r, IMG_INPUT, 1024, inputs, ok);
    image_read(r, IMG_STATUS_CYCLE, 8, second_read, ok);
    if (second_read != first_read) continue;
    for (int unsigned s = 0; s < grid_slots[r]; s++)
    words.push_back({status[4*s+3], status[4*s+2], status[4*s+1], status[4*s]});
    found = 1'b1;
  end
endtask

function automatic bit defect_logged(logic [7:0] code, int unsigned port);
  foreach (logged_errors[i])
  if (logged_errors[i].code == code && logged_errors[i].port == port) return 1'b1;
  return 1'b0;
endfunction

// A transmit reset of 3 us from 1 us before the lead point of slot 0 of
// cycle 2 ("Interface", Transmit reset): slot 0 is not launched, so its
// status word is NOT_LAUNCHED alone and its inputs and WKC read zero
// ("Interface", Frame status word). Slot 1's lead point falls before the
// domain is surely ready and may go either way, slot 2 launches normally.
task automatic test_d06_tx_reset_lead();
  longint offsets[$] = '{0, 3_000, 10_000};
  longint unsigned target;
  real lead_at;
  real resets[$];
  real releases[$];
  logic [31:0] words[$];
  bytes_t inputs;
  bit found;
  grid_prepare(300_000);
  defect_grid_ring0(31_250, 1, 10_000, 300_000, offsets);
  grid_start();
  target = model.rings[0].first_cycle + 2;
  lead_at = sim_of(model.rings[0].boundary(target) - longint'(model.rings[0].lead_ns));
  fork
    defect_capture(0, target, words, inputs, found);
    begin
      #(lead_at - 1_000.0 - $realtime);
      grid_tx_resets.push_back($realtime);
      resets.push_back($realtime);
      u_ring0.u_phy_p.note_tx_reset($realtime);
      u_ring0.u_phy_s.note_tx_reset($realtime);
      u_ring1.u_phy_p.note_tx_reset($realtime);
      u_ring1.u_phy_s.note_tx_reset($realtime);
      gmii_tx_rst_n = 1'b0;
      #3000.0;
      gmii_tx_rst_n = 1'b1;
      releases.push_back($realtime);
    end
  join
  #(4.0 * 50_000.0);
  for (int unsigned r = 0; r < RINGS; r++) grid_on[r] = 1'b0;
  #1000.0;

  check(found, $sformatf("ring 0: cycle %0d never seen through the image port", target));
  if (found) begin
    for (int unsigned s = 0; s < grid_slots[0]; s++) begin
      int kind;
      bit not_launched;
      kind = grid_reset_class(0, target, s, resets, releases);
      not_launched = words[s] == 32'h0000_0008 && defect_zero(inputs, s);
      checks++;
      if (s == 0 && kind != 1) fail($sformatf("slot 0 of cycle %0d is not in the reset", target));
      if ((kind == 0 && !grid_word_good(
              words[s]
          )) || (kind == 1 && !not_launched) || (kind == 2 && !grid_word_good(
              words[s]
          ) && !not_launched)) begin
        fail($sformatf(
             "ring 0 cycle %0d slot %0d: status %h, inputs and WKC %s, expected %s",
             target,
             s,
             words[s],
             defect_zero(inputs, s) ? "zero" : "not zero",
             kind == 0 ? "good" : kind == 1 ? "00000008 with zero inputs and WKC" : "either"
             ));
      end
    end
  end
  drain_errors();
  check(defect_logged(8'h0D, 0), "ring 0 logged no ERR_NOT_LAUNCHED for the reset");
  grid_report("d06");
endtask

// returns on S of ring 0: arrival, cycle and length
real defect_return_at[$];
logic [15:0] defect_return_cycle[$];
int unsigned defect_return_length[$];

task automatic defect_watch_returns();
  forever begin
    bdc_model_frame frame;
    get_returned(0, 1, frame);
    if (!frame.cyclic()) continue;
    defect_return_at.push_back(frame.sfd_time);
    defect_return_cycle.push_back(frame.cycle());
    defect_return_length.push_back(frame.data.size());
  end
endtask

// Forward steps longer than RING_TIMEOUT_NORMAL (25 us), 4 us into a cycle of
// ring 0, when slot 1 (3 us) is in flight and slot 2 (10 us) is not yet with
// its MAC ("Interface", Ring settings and status): slot 2 retires
// NOT_LAUNCHED, slot 1 retires with its returned data, and no frame is lost,
// because a deadline is never honoured early. The step cycle is told by the
// cycle number of its slot 0 on the wire, since the numbers keep counting
// through a step while the grid moves.
task automatic test_d07_step_timeout();
  longint amounts[3] = '{40_000, 250_000, 1_200_000_000};
  longint unsigned step_cycles[$];
  grid_setup(25_000);
  fork
    defect_watch_returns();
  join_none
  wait_system(model.rings[0].boundary(3));
  foreach (amounts[a]) begin
    longint at;
    at = grid_next_boundary(0, 45_000) + 4_000;
    wait_system(at - 1_000);
    step_cycles.push_back(grid_last_number[0]);
    grid_step(at, amounts[a]);
    red_progress($sformatf("step %0d of %0d ns in cycle %0d", a, amounts[a], step_cycles[$]));
    #(5.0 * 50_000.0);
  end
  for (int unsigned r = 0; r < RINGS; r++) grid_on[r] = 1'b0;
  #1000.0;

  foreach (step_cycles[i]) begin
    bit seen;
    bit in_flight;
    seen = 1'b0;
    foreach (grid_visible[0][j]) begin
      if (grid_visible[0][j].cycle != step_cycles[i]) continue;
      seen = 1'b1;
      checks++;
      if (!grid_word_good(grid_visible[0][j].words[0]) || !grid_word_good(grid_visible[0][j].words[1])
          || grid_visible[0][j].words[2] != 32'h0000_0008) begin
        fail($sformatf(
             "ring 0 step cycle %0d (step of %0d ns): status %h %h %h, expected slots 0 and 1 returned and slot 2 00000008",
             step_cycles[i],
             amounts[i],
             grid_visible[0][j].words[0],
             grid_visible[0][j].words[1],
             grid_visible[0][j].words[2]
             ));
      end
    end
    check(seen, $sformatf("ring 0 step cycle %0d never seen through the image port", step_cycles[i]));

    // the case needs slot 1's copy still on the ring at the step
    in_flight = 1'b0;
    foreach (defect_return_at[k]) begin
      if (defect_return_cycle[k] == 16'(step_cycles[i]) && defect_return_length[k] == grid_slot_length[0][1]
          && defect_return_at[k] > grid_step_list[i].upto)
        in_flight = 1'b1;
    end
    check(in_flight, $sformatf(
          "slot 1 of ring 0 step cycle %0d returned before the step, so the case was not made", step_cycles[i]));
  end
  drain_errors();
  for (int unsigned r = 0; r < RINGS; r++) begin
    check(!defect_logged(8'h0C, 2 * r), $sformatf("ring %0d logged ERR_LOST after a step", r));
    check(!defect_logged(8'h07, 2 * r + 1), $sformatf("ring %0d logged ERR_UNKNOWN_TAG after a step", r));
    check_ring_counter(r, R_FRAMES_LOST, 0, "RING_FRAMES_LOST");
    check_ring_counter(r, R_DROPPED, 0, "RING_DROPPED");
  end
  grid_report("d07");
endtask

// a rise of sync output k within the window around a programmed time in
// simulation time: one core period late plus the output path, and the
// launch's own 4 ns on either side
function automatic bit defect_rise_near(int unsigned k, real programmed);
  foreach (grid_sync_rises[k][i])
  if (grid_sync_rises[k][i] >= programmed - 8.0 && grid_sync_rises[k][i] <= programmed + 24.0)
    return 1'b1;
  return 1'b0;
endfunction

// Backward, forward and back steps 8.5 to 17 us into a cycle of ring 0
// (31.25 us, slow multiple 2) with output 0 of the fast class and output 1
// of the slow class ("Interface", Sync outputs): every cycle that the ring
// runs, told by its slot 0 launch at its boundary B, has a fast pulse at
// B + 1.5 us, and every one whose grid index is even a slow pulse at
// B + 3.7 us. The phases keep every step clear of B to B + SYNC_PHASE.
task automatic test_d08_step_sync();
  longint offsets[$] = '{0, 3_000, 10_000};
  longint amounts[4] = '{-38_069, -120_500, 1_000_032_219, -1_000_060_650};
  longint phases[4] = '{12_000, 17_000, 8_500, 14_000};
  real from_at;
  real upto_at;
  int unsigned judged;
  int unsigned missed[2];
  grid_prepare(300_000);
  defect_grid_ring0(31_250, 2, 10_000, 300_000, offsets);
  grid_start();
  dc_sync_out(0, 32'h1, 1_500, 1_000);
  dc_sync_out(1, 32'h3, 3_700, 1_000);
  wait_system(model.rings[0].boundary(4));
  from_at = $realtime;
  foreach (amounts[a]) begin
    grid_step(grid_next_boundary(0, 40_000) + phases[a], amounts[a]);
    red_progress($sformatf("step %0d of %0d ns", a, amounts[a]));
    #(5.0 * 31_250.0);
  end
  upto_at = $realtime - 10_000.0;
  for (int unsigned r = 0; r < RINGS; r++) grid_on[r] = 1'b0;
  #1000.0;

  judged = 0;
  missed = '{0, 0};
  foreach (grid_slot0_launches[0][i]) begin
    real launch;
    launch = grid_slot0_launches[0][i];
    if (launch < from_at || launch > upto_at) continue;
    judged++;
    checks++;
    if (!defect_rise_near(0, launch + 1_500.0)) begin
      missed[0]++;
      fail($sformatf("sync_out[0]: no pulse 1.5 us after the boundary launched at %0.1f ns", launch));
    end
    if (grid_slot0_index[0][i] % 2 == 0) begin
      checks++;
      if (!defect_rise_near(1, launch + 3_700.0)) begin
        missed[1]++;
        fail($sformatf("sync_out[1]: no pulse 3.7 us after the slow boundary launched at %0.1f ns",
                       launch));
      end
    end
  end
  $display("d08: %0d boundaries judged, %0d fast and %0d slow pulses missing", judged, missed[0],
           missed[1]);
  check(judged >= 20, $sformatf("only %0d boundaries of ring 0 judged", judged));
  grid_report("d08");
endtask

// Measurements of ring 0 ended by a lost latch frame with DETECT clear, by
// ABORT, and by a break of segment 0 with DETECT set ("Interface", DC
// engine): each logs ERR_DC_FAILED on port 0 with TAG the reason of
// DC_STATUS ("Interface", Error log).
task automatic defect_pop_all(ref logic [31:0] records[$]);
  logic [31:0] record;
  do begin
    reg_read(16'h0500, record);
    if (record[31]) records.push_back(record);
  end while (record[31]);
endtask

task automatic defect_dc_records(int unsigned reason, logic [31:0] records[$]);
  int unsigned count;
  count = 0;
  foreach (records[i]) begin
    if (records[i][7:0] != 8'h18) continue;
    count++;
    checks++;
    if (records[i][9:8] != 2'd0 || records[i][25:16] != 10'(reason)) begin
      fail($sformatf("ERR_DC_FAILED record %h after a failure with reason %0d, expected port 0 and TAG %0d",
                     records[i], reason, reason));
    end
  end
  check(count > 0, $sformatf("no ERR_DC_FAILED logged for a failure with reason %0d", reason));
  $display("d11: reason %0d, %0d ERR_DC_FAILED records", reason, count);
endtask

task automatic test_d11_dc_failed_tag();
  logic [31:0] status;
  logic [31:0] records[$];
  bdc_tb_dc_hook hook;
  real deadline;
  reset_all();
  build_ring(0, 4, 4);
  wait_ready();
  calibrate_time();
  dc_ring(0, 4, 60_000);
  detection_off(0);
  start_ring(0);

  // lost latch frame
  hook = new();
  hook.drop_latches = 1;
  u_ring0.return_hook = hook;
  defect_pop_all(records);
  records = {};
  dc_start(0);
  dc_follow(0, 5.0e6, status);
  dc_check_end(0, status, 1'b0, REF_DC_LOST);
  defect_pop_all(records);
  defect_dc_records(REF_DC_LOST, records);
  records = {};

  // abort after a round
  dc_write(0, R_DC_CMD, 32'h1);
  do begin
    #20_000.0;
    dc_read(0, R_DC_STATUS, status);
  end while (status[8:4] < 5'd1 && status[2:0] inside {[3'(REF_DC_LATCHING) : 3'(REF_DC_WRITING)]});
  dc_write(0, R_DC_CMD, 32'h2);
  dc_read(0, R_DC_STATUS, status);
  dc_check_end(0, status, 1'b0, REF_DC_ABORTED);
  #5_000.0;
  defect_pop_all(records);
  defect_dc_records(REF_DC_ABORTED, records);
  records = {};

  // break of segment 0 with detection on; the log is read while the engine
  // runs so that the records of the break cannot fill it
  checks++;
  guarded_write(16'(RING_WINDOW + 16'h080), 32'h0000_0005, 4'hF, RESP_OKAY);
  #100_000.0;
  defect_pop_all(records);
  records = {};
  dc_write(0, R_DC_CMD, 32'h1);
  do begin
    #10_000.0;
    dc_read(0, R_DC_STATUS, status);
  end while (status[8:4] < 5'd1 && status[2:0] inside {[3'(REF_DC_LATCHING) : 3'(REF_DC_WRITING)]});
  u_ring0.break_segment(0);
  deadline = $realtime + 5.0e6;
  do begin
    #10_000.0;
    dc_read(0, R_DC_STATUS, status);
    defect_pop_all(records);
  end while (status[2:0] inside {[3'(REF_DC_LATCHING) : 3'(REF_DC_WRITING)]} && $realtime < deadline);
  dc_check_end(0, status, 1'b0, REF_DC_BROKEN);
  #50_000.0;
  defect_pop_all(records);
  defect_dc_records(REF_DC_BROKEN, records);
  begin
    logic [31:0] count;
    reg_read(16'h050C, count);
    check(count[16] === 1'b0, "the error log overflowed, so records may be missing");
  end
  ring_write(0, R_CTRL, 32'h0);
  sync_registers();
endtask

// system time at a simulation time under the rate writes made so far: the
// rate is taken to change halfway between the write's address handshake and
// its response, which are a few core cycles apart
real defect_rate_at[$];
real defect_rate_slope[$];

function automatic real defect_system_at(real at);
  real system;
  real slope;
  system = at + clock_offset;
  slope  = 0.0;
  foreach (defect_rate_at[i]) begin
    if (at > defect_rate_at[i]) system += (at - defect_rate_at[i]) * (defect_rate_slope[i] - slope);
    slope = defect_rate_slope[i];
  end
  return system;
endfunction

task automatic defect_rate(logic signed [31:0] rate);
  grid_command_address = 16'h0124;
  grid_command_aw = 0.0;
  reg_write(16'h0124, rate);
  sync_registers();
  defect_rate_at.push_back((grid_command_aw + grid_command_b) / 2.0);
  defect_rate_slope.push_back(real'(rate) / 4294967296.0 / CorePeriod);
endtask

// the followed time against a fresh snapshot, so that a slip in the test's
// own time cannot pass for a launch error; the offsets of the first
// calibration are kept for report_launch
task automatic defect_time_check();
  real kept_offset;
  real kept_offsets[$];
  real followed;
  real measured;
  kept_offset  = clock_offset;
  kept_offsets = clock_offsets;
  calibrate_time();
  measured = clock_offset;
  clock_offset = kept_offset;
  followed = defect_system_at(time_read_edges[0]) - time_read_edges[0];
  clock_offsets = kept_offsets;
  check(grid_abs(measured - followed) < 3.0, $sformatf(
        "the time followed from the rates written is %0.2f ns from a snapshot", measured - followed));
  $display("d14: followed time %0.2f ns from a snapshot, %0.2f ns from the first calibration",
           measured - followed, followed - kept_offset);
endtask

// launches of ring 0 against their offsets in the time base, kept as in
// report_launch, and the worst in each span between rate writes
real defect_span_worst[$];
real defect_span_last_off[$];
int unsigned defect_span_beyond[$];

task automatic defect_watch_launches(longint offsets[$]);
  forever begin
    bdc_model_frame frame;
    real launch_at;
    real phase;
    real best;
    real fast;
    get_transmitted(0, 0, frame);
    if (!frame.cyclic()) continue;
    launch_at = frame.sfd_time - PREAMBLE_TIME;
    fast = real'(model.rings[0].fast_ns);
    best = 1.0e9;
    foreach (offsets[s]) begin
      real error;
      error = defect_system_at(launch_at) - real'(model.rings[0].start_ns) - real'(offsets[s]);
      error = error - fast * $floor(error / fast + 0.5);
      if (grid_abs(error) < grid_abs(best)) best = error;
    end
    launch_offsets.push_back(best - clock_offset);
    while (defect_span_worst.size() <= defect_rate_at.size()) begin
      defect_span_worst.push_back(0.0);
      defect_span_last_off.push_back(0.0);
      defect_span_beyond.push_back(0);
    end
    if (grid_abs(best) > grid_abs(defect_span_worst[defect_rate_at.size()]))
      defect_span_worst[defect_rate_at.size()] = best;
    if (grid_abs(best) > 4.1) begin
      defect_span_beyond[defect_rate_at.size()]++;
      if (defect_rate_at.size() > 0)
        defect_span_last_off[defect_rate_at.size()] = launch_at - defect_rate_at[$];
    end
  end
endtask

// Slots at 0, 3, 5.5 and 8 us of a 31.25 us cycle with RING_LEAD 10 us, and
// TIME_RATE written +4,473,924, 600 us later -4,473,924 and 600 us later 0:
// every first preamble byte lies within 4.1 ns of its offset in the time
// base's own time ("Interface", GMII transmit), which the test follows from
// the rates written.
task automatic test_d14_rate_launch();
  longint offsets[$] = '{0, 3_000, 5_500, 8_000};
  logic signed [31:0] rates[3] = '{32'sd4_473_924, -32'sd4_473_924, 32'sd0};
  reset_all();
  build_ring(0, 4, 16);
  wait_ready();
  calibrate_time();
  set_ring(0, 31_250, 1, 10_000, 200_000);
  foreach (offsets[s]) begin
    set_desc(0, s, CMD_NOP, 32'h0, 0, 0, 0, 0, 0);
    set_slot(0, s, offsets[s], s, 1);
  end
  commit_table(0, 1'b0);
  start_ring(0);
  fork
    defect_watch_launches(offsets);
  join_none
  wait_system(model.rings[0].boundary(2));
  foreach (rates[i]) begin
    defect_rate(rates[i]);
    #600_000.0;
    defect_time_check();
  end
  ring_write(0, R_CTRL, 32'h0);
  sync_registers();
  #20_000.0;
  foreach (defect_span_worst[i]) begin
    $display(
        "d14: worst launch error %0.2f ns at rate %0d, %0d launches beyond 4.1 ns, the last %0.1f us after the write",
        defect_span_worst[i], i == 0 ? 0 : rates[i-1], defect_span_beyond[i],
        defect_span_last_off[i] / 1000.0);
  end
  report_launch(4.1);

endtask

// Slots at 0, 4, 8 and 29.25 us of a 31.25 us cycle with RING_LEAD 10 us,
// so that the next build time (21.25 us) comes before the last launch, and
// steps of +3, -12, +5 and -20 us 22 to 25 us into a cycle ("Interface",
// Ring settings and status): the step cycle is the next one, whose four
// frames retire NOT_LAUNCHED, and it is the only cycle flagged. The forward
// steps leave the last slot of the cycle before ahead in the new time.
task automatic test_d16_step_last_slot();
  longint offsets[$] = '{0, 4_000, 8_000, 29_250};
  longint amounts[4] = '{3_000, -12_000, 5_000, -20_000};
  longint phases[4] = '{22_000, 24_000, 22_500, 25_000};
  real marks[$];
  grid_prepare(300_000);
  defect_grid_ring0(31_250, 1, 10_000, 300_000, offsets);
  grid_start();
  wait_system(model.rings[0].boundary(3));
  marks.push_back($realtime);
  foreach (amounts[a]) begin
    logic [31:0] counted_before;
    logic [31:0] counted_after;
    reg_read(16'(RING_WINDOW + R_NOT_LAUNCHED), counted_before);
    grid_step(grid_next_boundary(0, 45_000) + phases[a], amounts[a]);
    marks.push_back(grid_step_list[$].from);
    red_progress($sformatf("step %0d of %0d ns at %0d ns into the cycle", a, amounts[a], phases[a]));
    #(5.0 * 31_250.0);
    reg_read(16'(RING_WINDOW + R_NOT_LAUNCHED), counted_after);
    check(counted_after - counted_before == grid_slots[0], $sformatf(
          "ring 0: %0d frames not launched for the step of %0d ns, expected the %0d of the step cycle",
          counted_after - counted_before,
          amounts[a],
          grid_slots[0]
          ));
  end
  marks.push_back($realtime);
  for (int unsigned r = 0; r < RINGS; r++) grid_on[r] = 1'b0;
  #1000.0;

  for (int unsigned r = 0; r < RINGS; r++) begin
    for (int i = 0; i + 1 < marks.size(); i++) begin
      int unsigned seen;
      int unsigned flagged;
      bit tail_good;
      grid_window(r, marks[i], marks[i+1], seen, flagged, tail_good);
      checks++;
      if (seen < (i == 0 ? 1 : 3) || flagged > (i == 0 ? 0 : 1) || (i > 0 && !tail_good)) begin
        fail($sformatf(
             "ring %0d after step %0d (%0d ns): %0d cycles completed, %0d flagged, last two %s",
             r,
             i,
             i == 0 ? 0 : grid_step_list[i-1].amount,
             seen,
             flagged,
             tail_good ? "good" : "not good"
             ));
      end
    end
  end
  check_ring_counter(0, R_FRAMES_LOST, 0, "RING_FRAMES_LOST");
  grid_report("d16");
endtask

`BDC_TB_TEST("d06_tx_reset_lead", test_d06_tx_reset_lead())
`BDC_TB_TEST("d07_step_timeout", test_d07_step_timeout())
`BDC_TB_TEST("d08_step_sync", test_d08_step_sync())
`BDC_TB_TEST("d11_dc_failed_tag", test_d11_dc_failed_tag())
`BDC_TB_TEST("d14_rate_launch", test_d14_rate_launch())
`BDC_TB_TEST("d16_step_last_slot", test_d16_step_last_slot())
