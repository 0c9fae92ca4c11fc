// a frame whose copy is lost on the ring when a forward step follows its
// launch, on one ring of three nodes with 100 ns cables and slots at 0, 3 and
// 5.5 us of a 31.25 us cycle

localparam int unsigned LostNodes = 3;
localparam int unsigned LostSlots = 3;
localparam int unsigned LostFast = 31_250;
localparam int unsigned LostLead = 10_000;
localparam int unsigned LostTimeout = 25_000;
localparam longint LostOffsets[LostSlots] = '{0, 3_000, 5_500};
localparam int unsigned LostInLength[LostSlots] = '{2, 48, 64};
localparam int unsigned LostInOffset[LostSlots] = '{0, 64, 128};
localparam longint LostLoad = 64'd3_400_000_000;
localparam longint unsigned LostStepCycle = 3;
localparam longint unsigned LostProgress = 5;
localparam real LostWindow = 200_000.0;

// Latitude of the testbench for the retirement of a lost frame after its
// deadline has passed, the register read included. The specification gives
// no latency for it.
localparam real LostLatitude = 4_000.0;

typedef struct {
  int unsigned     slot;
  longint unsigned cycle;
  real             at;
} lost_launch_t;

typedef struct {
  longint unsigned cycle;
  logic [31:0]     swaps;
  logic [31:0]     words[LostSlots];
  bytes_t          inputs;
  real             seen_at;
} lost_visible_t;

class step_lost_hook extends bdc_model_return_hook;
  int unsigned        length;
  logic        [15:0] cycle;
  bit                 armed;
  real                dropped_at;

  virtual function bit alter(bdc_model_frame frame, int port);
    if (!armed || !frame.cyclic() || frame.data.size() != length || frame.cycle() != cycle)
      return 1'b1;
    armed = 1'b0;
    dropped_at = $realtime;
    return 1'b0;
  endfunction
endclass

bit lost_on = 1'b0;
int unsigned lost_length[LostSlots];
lost_launch_t lost_launches[$];
lost_visible_t lost_visible[$];
bdc_model_frame lost_returns[longint unsigned][int unsigned];
step_lost_hook lost_hook;

function automatic int lost_slot_of(bdc_model_frame frame);
  for (int unsigned s = 0; s < LostSlots; s++) if (lost_length[s] == frame.data.size()) return s;
  return -1;
endfunction

function automatic logic [31:0] lost_word(bit lost, bit not_launched, int unsigned hop);
  bdc_ref_status_t status;
  status = '{default: 0};
  status.lost = lost;
  status.not_launched = not_launched;
  status.returned_s = !lost && !not_launched;
  status.hop = hop;
  return status_word(status);
endfunction

// Cycle numbers of these runs stay below 2^16, so the header's low sixteen
// bits are the whole number, on either side of the step.
function automatic void lost_on_wire(int side, bdc_model_frame frame);
  real launch_at;
  real error;
  int slot;
  bdc_ref_frame expected;
  string difference;
  if (!lost_on) return;
  checks++;
  launch_at = frame.sfd_time - PREAMBLE_TIME;
  if (side == 1) begin
    fail($sformatf("ring 0 sent a frame on S at %0.1f ns in normal mode", launch_at));
    return;
  end
  if (!frame.fcs_ok || !frame.cyclic()) begin
    fail($sformatf("ring 0: frame at %0.1f ns with a bad FCS or not cyclic", launch_at));
    return;
  end
  slot = lost_slot_of(frame);
  if (slot < 0) begin
    fail($sformatf(
         "ring 0: frame of %0d bytes at %0.1f ns fits no slot", frame.data.size(), launch_at));
    return;
  end
  error = grid_launch_error(0, slot, launch_at);
  if (grid_abs(error) > grid_worst[0]) grid_worst[0] = grid_abs(error);
  grid_frames[0]++;
  if (grid_abs(error) > GridBound)
    fail($sformatf(
         "ring 0 slot %0d: launch at %0.1f ns is %0.1f ns from its offset in system time",
         slot,
         launch_at,
         error
         ));
  lost_launches.push_back('{slot: slot, cycle: longint'(frame.cycle()), at: launch_at});
  expected   = model.rings[0].build(model.rings[0].active, slot, longint'(frame.cycle()));
  difference = expected.compare(frame.data);
  if (difference != "") fail($sformatf("%s: %s", expected.describe(), difference));
endfunction

function automatic void lost_on_return(int side, bdc_model_frame frame);
  int slot;
  if (!lost_on || !frame.cyclic()) return;
  checks++;
  if (side == 0) begin
    fail($sformatf("ring 0: copy returned on P at %0.1f ns in normal mode", frame.sfd_time));
    return;
  end
  slot = lost_slot_of(frame);
  if (slot >= 0) lost_returns[longint'(frame.cycle())][slot] = frame;
endfunction

task automatic lost_status_watch();
  logic [31:0] last_swaps;
  last_swaps = '0;
  forever begin
    bytes_t first_read;
    bytes_t second_read;
    bytes_t status;
    lost_visible_t entry;
    bit ok;
    #2000.0;
    if (!lost_on) begin
      last_swaps = '0;
      continue;
    end
    image_read(0, IMG_STATUS_CYCLE, 8, first_read, ok);
    if (!ok) begin
      fail("ring 0: image port gave no OKAY read of the swap count");
      continue;
    end
    entry.swaps = {first_read[7], first_read[6], first_read[5], first_read[4]};
    if (entry.swaps == last_swaps) continue;
    image_read(0, IMG_STATUS, 4 * LostSlots, status, ok);
    image_read(0, IMG_INPUT, 256, entry.inputs, ok);
    image_read(0, IMG_STATUS_CYCLE, 8, second_read, ok);
    if (second_read != first_read || !lost_on) continue;
    last_swaps  = entry.swaps;
    entry.cycle = longint'({first_read[3], first_read[2], first_read[1], first_read[0]});
    for (int unsigned s = 0; s < LostSlots; s++)
    entry.words[s] = {status[4*s+3], status[4*s+2], status[4*s+1], status[4*s]};
    entry.seen_at = $realtime;
    lost_visible.push_back(entry);
  end
endtask

task automatic lost_watchers();
  fork
    forever begin
      bdc_model_frame frame;
      get_transmitted(0, 0, frame);
      lost_on_wire(0, frame);
    end
    forever begin
      bdc_model_frame frame;
      get_transmitted(0, 1, frame);
      lost_on_wire(1, frame);
    end
    forever begin
      bdc_model_frame frame;
      get_returned(0, 0, frame);
      lost_on_return(0, frame);
    end
    forever begin
      bdc_model_frame frame;
      get_returned(0, 1, frame);
      lost_on_return(1, frame);
    end
    lost_status_watch();
  join_none
endtask

// inputs and WKC of slot s as the image shows them: those of the copy that
// returned, or zero
function automatic string lost_inputs_differ(lost_visible_t entry, int unsigned s,
                                             bdc_model_frame back);
  bytes_t expected;
  logic [15:0] wkc;
  if (back != null) begin
    expected = back.input_data(0);
    wkc = back.wkc(0);
  end else begin
    expected = {};
    repeat (LostInLength[s]) expected.push_back(8'h00);
    wkc = '0;
  end
  expected.push_back(wkc[7:0]);
  expected.push_back(wkc[15:8]);
  foreach (expected[i])
  if (entry.inputs[LostInOffset[s]+i] !== expected[i])
    return $sformatf(
        "byte %0d reads %h, expected %h", i, entry.inputs[LostInOffset[s]+i], expected[i]
    );
  return "";
endfunction

// the ring from a reset, with the time loaded 3.4 s ahead and RING_START
// 35.5 us after the write of ENABLE
task automatic lost_prepare();
  longint start;
  lost_on = 1'b0;
  reset_all();
  build_ring(0, LostNodes, 16);
  for (int unsigned s = 0; s <= LostNodes; s++) u_ring0.set_cable(s, 100.0, 0.0);
  lost_hook = new();
  u_ring0.return_hook = lost_hook;
  wait_ready();

  reg_write(16'h0110, LostLoad[31:0]);
  reg_write(16'h0114, LostLoad[63:32]);
  reg_write(16'h0120, 32'h1);
  sync_registers();
  calibrate_time();
  check(grid_abs(real'(system_now() - LostLoad)) < 100_000.0, $sformatf(
        "time reads %0d after a load of %0d", system_now(), LostLoad));

  // one short datagram per slot, each its own length
  detection_off(0);
  set_ring(0, LostFast, 1, LostLead, LostTimeout);
  set_desc(0, 0, CMD_BC_RD, 32'h0008_0000, LostNodes, 0, 0, LostInOffset[0], LostInLength[0]);
  for (int unsigned d = 1; d < LostSlots; d++)
    set_desc(0, d, CMD_LOG_RD, 32'h0001_0000, LostNodes, 0, 0, LostInOffset[d], LostInLength[d]);
  for (int unsigned s = 0; s < LostSlots; s++) set_slot(0, s, LostOffsets[s], s, 1);
  commit_table(0, 1'b0);
  grid_slots[0] = LostSlots;
  for (int unsigned s = 0; s < LostSlots; s++) begin
    bdc_ref_frame frame;
    grid_slot_offset[0][s] = longint'(LostOffsets[s]);
    frame = model.rings[0].build(model.rings[0].active, s, 0);
    lost_length[s] = frame.data.size();
  end

  lost_launches.delete();
  lost_visible.delete();
  lost_returns.delete();
  grid_worst[0] = 0.0;
  grid_frames[0] = 0;
  start = system_now() + 35_500;
  ring_write(0, R_START_LO, start[31:0]);
  ring_write(0, R_START_HI, start[63:32]);
  ring_write(0, R_CTRL, 32'h1);
  sync_registers();
  model.rings[0].start(system_now());
  check(model.rings[0].first_cycle == 0, "ring 0 start placed too late");
  lost_on = 1'b1;
endtask

// first boundaries of the new grid that the step allows: the first whose
// build time lies 1,024 ns after the first value of the new time, or 16 ns
// more
function automatic void lost_first_boundaries(grid_step_t step, output longint candidates[$]);
  longint start;
  longint fast;
  candidates = {};
  start = longint'(model.rings[0].start_ns);
  fast = longint'(LostFast);
  for (int unsigned bound = 0; bound < 2; bound++) begin
    longint from;
    longint boundary;
    from = bound == 0 ? longint'(step.from + grid_offset_before) + step.amount + 1_024 :
        longint'(step.upto + grid_offset_before) + step.amount + 3 + 1_040;
    from = from + longint'(LostLead) - start;
    boundary = start + ((from + fast - 1) / fast) * fast;
    if (candidates.size() == 0 || candidates[$] != boundary) candidates.push_back(boundary);
  end
endfunction

// One case: slot 0 of cycle LostStepCycle launches, its copy is lost on the
// ring, and the step follows 0.3 us after the launch. Slots 1 and 2 of that
// step cycle are then not launched. The new deadline of a forward step has
// already passed, so the frame of slot 0 retires LOST as soon as the
// deadlines ahead of it have passed. The step cycle completes with it and
// usually becomes visible for too short a time to be read, because the
// first cycle of the new grid has returned by then. The LostProgress cycles
// after it complete in order within LostWindow of the step.
task automatic lost_case(string label, longint amount);
  longint boundary;
  real launch_sim;
  real deadline_sim;
  real retired_at;
  real retire_low;
  real retire_high;
  grid_step_t step;
  longint candidates[$];
  longint first_boundary;
  longint unsigned number;
  logic [31:0] value;
  logic [31:0] lost_before;
  logic [31:0] not_launched_before;
  logic [31:0] swaps_before;
  logic [31:0] cycle_before;
  logic [31:0] cycle_after;
  logic [31:0] events;
  bit step_seen;
  longint unsigned last;
  int unsigned lost_records;
  error_record_t records[$];

  lost_prepare();
  number = LostStepCycle;
  boundary = model.rings[0].boundary(number);
  lost_hook.length = lost_length[0];
  lost_hook.cycle = 16'(number);
  lost_hook.armed = 1'b1;

  // counters before the step cycle
  wait_system(boundary - 8_000);
  drain_errors();
  logged_errors.delete();
  reg_read(16'(RING_WINDOW + R_FRAMES_LOST), lost_before);
  reg_read(16'(RING_WINDOW + R_NOT_LAUNCHED), not_launched_before);
  reg_read(16'(RING_WINDOW + R_INPUT_SWAPS), swaps_before);
  reg_read(16'(RING_WINDOW + R_INPUT_CYCLE), cycle_before);
  guarded_write(16'(RING_WINDOW + 16'h088), 32'h7F, 4'hF, RESP_OKAY);
  check(longint'(cycle_before) == number - 1 || longint'(cycle_before) == number - 2, $sformatf(
        "%s: cycle %0d visible before the step cycle %0d", label, cycle_before, number));

  launch_sim = sim_of(boundary + LostOffsets[0]);
  grid_step(boundary + 300, amount);
  step = grid_step_list[$];
  red_progress($sformatf(
               "%s: step of %0d ns %0.1f ns after slot 0 of cycle %0d",
               label,
               amount,
               step.from - launch_sim,
               number
               ));
  checks++;
  if (step.upto + 50.0 >= launch_sim + real'(LostOffsets[1]) - 256.0)
    fail($sformatf(
         "%s: the step ended %0.1f ns after the launch, too close to slot 1",
         label,
         step.upto - launch_sim
         ));

  // no deadline honoured early, then the first read of the loss
  deadline_sim = launch_sim + real'(LostTimeout);
  #(deadline_sim - 1_500.0 - $realtime);
  reg_read(16'(RING_WINDOW + R_FRAMES_LOST), value);
  check(value == lost_before, $sformatf(
        "%s: RING_FRAMES_LOST rose by %0d before the deadline", label, value - lost_before));
  retired_at = -1.0;
  while ($realtime < deadline_sim + LostWindow) begin
    reg_read(16'(RING_WINDOW + R_FRAMES_LOST), value);
    if (value != lost_before) begin
      retired_at = $realtime;
      break;
    end
    #250.0;
  end
  if (step.from + LostWindow > $realtime) #(step.from + LostWindow - $realtime);
  lost_on = 1'b0;
  checks++;
  if (lost_hook.armed)
    fail($sformatf("%s: no copy of slot 0 of cycle %0d reached S to be lost", label, number));

  // launches: the step cycle's slot 0 alone, then the new grid
  lost_first_boundaries(step, candidates);
  first_boundary = -1;
  foreach (lost_launches[i]) begin
    lost_launch_t entry;
    entry = lost_launches[i];
    if (entry.at < step.from) continue;
    checks++;
    if (entry.cycle <= number) begin
      fail($sformatf(
           "%s: slot %0d of cycle %0d launched at %0.1f ns, after the step",
           label,
           entry.slot,
           entry.cycle,
           entry.at
           ));
      continue;
    end
    if (entry.cycle == number + 1 && entry.slot == 0 && first_boundary < 0) begin
      foreach (candidates[j])
      if (grid_abs(entry.at + clock_offset - real'(candidates[j])) <= GridBound)
        first_boundary = candidates[j];
      if (first_boundary < 0)
        fail($sformatf(
             "%s: cycle %0d starts at %0.1f ns, expected %0d ns",
             label,
             number + 1,
             entry.at + clock_offset,
             candidates[0]
             ));
    end
  end
  if (first_boundary < 0) first_boundary = candidates[0];

  // The first deadline refreshes the frame's deadline behind the launch
  // deadlines then waiting, which are those of later frames whose lead
  // point has passed. Their frames cannot retire before it, because returns
  // retire in order, so it retires once the last of them has passed. A lead
  // point within 100 ns of the first deadline may fall on either side.
  retire_low  = deadline_sim;
  retire_high = deadline_sim;
  for (longint unsigned k = 0; k <= LostProgress; k++) begin
    for (int unsigned s = 0; s < LostSlots; s++) begin
      longint place;
      real lead_point;
      real due;
      place = first_boundary + longint'(k) * longint'(LostFast) + LostOffsets[s];
      lead_point = sim_of(place - longint'(LostLead));
      due = sim_of(place) + real'(LostTimeout);
      if (lead_point < deadline_sim - 100.0 && due > retire_low) retire_low = due;
      if (lead_point < deadline_sim + 100.0 && due > retire_high) retire_high = due;
    end
  end
  checks++;
  if (retired_at < 0.0)
    fail($sformatf(
         "%s: the frame of slot 0 of cycle %0d was not declared lost in %0.0f us after its deadline",
         label,
         number,
         LostWindow / 1000.0
         ));
  else begin
    $display(
        "%s: RING_FRAMES_LOST seen %0.1f ns after the first deadline, due %0.1f to %0.1f ns after it",
        label, retired_at - deadline_sim, retire_low - deadline_sim, retire_high - deadline_sim);
    if (retired_at < retire_low || retired_at > retire_high + LostLatitude)
      fail($sformatf(
           "%s: the frame was declared lost %0.1f ns after its first deadline, expected %0.1f to %0.1f ns",
           label,
           retired_at - deadline_sim,
           retire_low - deadline_sim,
           retire_high - deadline_sim + LostLatitude
           ));
  end
  for (longint unsigned k = 0; k <= LostProgress; k++) begin
    for (int unsigned s = 0; s < LostSlots; s++) begin
      int unsigned found;
      real place;
      found = 0;
      place = real'(first_boundary + longint'(k) * longint'(LostFast) + LostOffsets[s]);
      foreach (lost_launches[i])
      if (lost_launches[i].cycle == number + 1 + k && lost_launches[i].slot == s) begin
        found++;
        check(grid_abs(lost_launches[i].at + clock_offset - place) <= GridBound, $sformatf(
              "%s: slot %0d of cycle %0d launched %0.1f ns from %0.0f ns",
              label,
              s,
              number + 1 + k,
              lost_launches[i].at + clock_offset - place,
              place
              ));
      end
      check(found == 1, $sformatf(
            "%s: slot %0d of cycle %0d launched %0d times, expected once at %0.0f ns",
            label,
            s,
            number + 1 + k,
            found,
            place
            ));
    end
  end

  // visible cycles: the step cycle, then every later one good and in order
  step_seen = 1'b0;
  last = number - 1;
  foreach (lost_visible[i]) begin
    lost_visible_t entry;
    entry = lost_visible[i];
    if (entry.seen_at < step.from) continue;
    checks++;
    if (entry.cycle <= last && entry.cycle >= number)
      fail($sformatf("%s: cycle %0d became visible after cycle %0d", label, entry.cycle, last));
    if (entry.cycle < number) continue;
    last = entry.cycle;
    if (entry.cycle == number) begin
      logic [31:0] expected[LostSlots];
      step_seen = 1'b1;
      expected  = '{lost_word(1'b1, 1'b0, 0), lost_word(1'b0, 1'b1, 0), lost_word(1'b0, 1'b1, 0)};
      for (int unsigned s = 0; s < LostSlots; s++) begin
        string difference;
        check(entry.words[s] == expected[s], $sformatf(
              "%s: slot %0d of the step cycle %0d reads %h, expected %h",
              label,
              s,
              number,
              entry.words[s],
              expected[s]
              ));
        difference = lost_inputs_differ(entry, s, null);
        check(difference == "", $sformatf(
              "%s: slot %0d of the step cycle %0d inputs and WKC: %s", label, s, number, difference
              ));
      end
    end else begin
      for (int unsigned s = 0; s < LostSlots; s++) begin
        bdc_model_frame back;
        string difference;
        back = null;
        if (lost_returns.exists(entry.cycle) && lost_returns[entry.cycle].exists(s))
          back = lost_returns[entry.cycle][s];
        check(back != null, $sformatf(
              "%s: cycle %0d visible with no copy of slot %0d returned", label, entry.cycle, s));
        check(entry.words[s] == lost_word(1'b0, 1'b0, LostNodes), $sformatf(
              "%s: slot %0d of cycle %0d reads %h, expected %h",
              label,
              s,
              entry.cycle,
              entry.words[s],
              lost_word(
                  1'b0, 1'b0, LostNodes
              )
              ));
        if (back == null) continue;
        difference = lost_inputs_differ(entry, s, back);
        check(difference == "", $sformatf(
              "%s: slot %0d of cycle %0d inputs and WKC: %s", label, s, entry.cycle, difference));
      end
    end
  end
  if (!step_seen)
    $display("%s: the step cycle %0d was not caught as the visible cycle", label, number);
  check(last >= number + LostProgress, $sformatf(
        "%s: cycles up to %0d visible %0.0f us after the step, expected up to %0d or later",
        label,
        last,
        LostWindow / 1000.0,
        number + LostProgress
        ));

  // counters, events and the error log
  reg_read(16'(RING_WINDOW + R_FRAMES_LOST), value);
  check(value - lost_before == 1, $sformatf(
        "%s: RING_FRAMES_LOST rose by %0d, expected 1", label, value - lost_before));
  reg_read(16'(RING_WINDOW + R_NOT_LAUNCHED), value);
  check(value - not_launched_before == 2, $sformatf(
        "%s: RING_NOT_LAUNCHED rose by %0d, expected 2", label, value - not_launched_before));
  reg_read(16'(RING_WINDOW + R_DROPPED), value);
  check(value == 0, $sformatf("%s: RING_DROPPED reads %0d", label, value));
  reg_read(16'(RING_WINDOW + R_INPUT_SWAPS), value);
  reg_read(16'(RING_WINDOW + R_INPUT_CYCLE), cycle_after);
  check(
      value - swaps_before == cycle_after - cycle_before && longint'(cycle_after) >= number + LostProgress,
      $sformatf(
      "%s: %0d swaps for input cycles %0d to %0d, expected up to %0d or later",
      label,
      value - swaps_before,
      cycle_before,
      cycle_after,
      number + LostProgress
      ));
  reg_read(16'(RING_WINDOW + 16'h088), events);
  check(events == 32'h1 << EVENT_MISSING, $sformatf(
        "%s: RED_EVENTS reads %h, expected %h", label, events, 32'h1 << EVENT_MISSING));
  reg_read(16'(RING_WINDOW + R_STATUS), value);
  check(value[0] && !value[2], $sformatf("%s: RING_STATUS %h after the step", label, value));

  drain_errors();
  records = logged_errors;
  logged_errors.delete();
  lost_records = 0;
  foreach (records[i]) begin
    checks++;
    if (records[i].code == 8'h0C && records[i].port == 0) lost_records++;
    else if (!(records[i].code inside {8'h0F, 8'h10}) || records[i].port > 1)
      fail($sformatf(
           "%s: code %02h logged on port %0d for tag %0d",
           label,
           records[i].code,
           records[i].port,
           records[i].tag
           ));
  end
  check(lost_records == 1, $sformatf(
        "%s: ERR_LOST logged %0d times, expected once", label, lost_records));
  $display("%s: %0d launches within %0.2f ns of their offsets, last visible cycle %0d", label,
           grid_frames[0], grid_worst[0], last);
endtask

// A control of 0.5 s, then 2^31 ns plus 0.1 s, plus 0.358 s and plus 1 s,
// then 10 s and 12 s, whose remainders modulo 2^32 ns lie below and above
// 2^31 ns.
task automatic test_far_step_lost();
  longint amounts[6] = '{
      64'd500_000_000,
      64'd2_247_483_648,
      64'd2_505_382_454,
      64'd3_147_483_648,
      64'd10_000_000_000,
      64'd12_000_000_000
  };
  lost_watchers();
  foreach (amounts[a]) lost_case($sformatf("step of %0d ns", amounts[a]), amounts[a]);
endtask

task automatic test_far_step_lost_control();
  lost_watchers();
  lost_case("step of 500000000 ns", 500_000_000);
endtask

`BDC_TB_TEST("far_step_lost", test_far_step_lost())
`BDC_TB_TEST("far_step_lost_control", test_far_step_lost_control())
