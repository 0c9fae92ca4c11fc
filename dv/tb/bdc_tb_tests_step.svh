// time steps, disable and enable, and resets under the traffic of both rings;
// every cyclic frame on the wire is checked against its slot's grid in system
// time and against the reference model's frame of its cycle number

localparam int unsigned GridNodes = 4;
localparam int unsigned GridSlots = 3;
localparam int unsigned GridSlotsMost = 4;
localparam real GridBound = 8.0;

typedef struct {
  longint unsigned cycle;
  logic [31:0]     swaps;
  int unsigned     slots;
  logic [31:0]     words[GridSlotsMost];
  real             seen_at;
} grid_visible_t;

typedef struct {
  real    from;
  real    upto;
  longint amount;
} grid_step_t;

typedef struct {
  int unsigned     slot;
  longint unsigned cycle;
  real             at;
} grid_launch_t;

longint unsigned        grid_slot_offset                [RINGS]             [GridSlotsMost];
int unsigned            grid_slot_length                [RINGS]             [GridSlotsMost];
int unsigned            grid_slots                      [RINGS] = '{GridSlots, GridSlots};
real                    grid_slot0_launches             [RINGS]             [        $];
longint                 grid_slot0_index                [RINGS]             [        $];
bit                     grid_on                         [RINGS];
int unsigned            grid_frames                     [RINGS];
real                    grid_worst                      [RINGS];
int unsigned            grid_steps_done = 0;
longint unsigned        grid_last_number                [RINGS];
int unsigned            grid_last_steps                 [RINGS];
bit                     grid_number_seen                [RINGS];
int unsigned            grid_number_gaps                [RINGS];
grid_visible_t          grid_visible                    [RINGS]             [        $];
grid_step_t             grid_step_list                  [    $];
real                    grid_offset_before = 0.0;
real                    grid_sync_rises                 [PORTS]             [        $];
longint                 grid_first_expected             [RINGS] = '{-1, -1};
int unsigned            grid_boundaries_checked         [RINGS] = '{0, 0};
int unsigned            grid_boundaries_good            [RINGS] = '{0, 0};
real                    grid_tx_resets                  [    $];
bit                     grid_judged                     [RINGS][longint unsigned];
grid_launch_t           grid_launches                   [RINGS]             [        $];

// register write handshakes, for the window in which a command took effect
real                    grid_command_aw = 0.0;
real                    grid_command_b = 0.0;
logic            [15:0] grid_command_address = 16'hFFFF;

always @(posedge clk) begin
  if (s_axil_awvalid && s_axil_awready && s_axil_awaddr == grid_command_address)
    grid_command_aw = $realtime;
  if (s_axil_bvalid && s_axil_bready) grid_command_b = $realtime;
end

for (genvar k = 0; k < PORTS; k++) begin : g_grid_sync
  always @(posedge sync_out[k]) grid_sync_rises[k].push_back($realtime);
end

// signed distance of a system time from the nearest launch point of slot s
function automatic real grid_error(int unsigned r, int unsigned s, real system_at);
  real fast;
  real phase;
  fast  = real'(model.rings[r].fast_ns);
  phase = system_at - real'(model.rings[r].start_ns) - real'(grid_slot_offset[r][s]);
  phase = phase - fast * $floor(phase / fast);
  return phase > fast / 2.0 ? phase - fast : phase;
endfunction

function automatic real grid_abs(real value);
  return value < 0.0 ? -value : value;
endfunction

// the launch's system time under the offset in force at the launch: the one
// before the latest step for a launch before its register write, and either
// for a launch in the window of that write. A frame is checked once its last
// byte has arrived, which can be after a step that followed its launch.
function automatic real grid_launch_error(int unsigned r, int unsigned s, real launch_at);
  real error;
  if (grid_step_list.size() > 0 && launch_at < grid_step_list[$].from)
    return grid_error(r, s, launch_at + grid_offset_before);
  error = grid_error(r, s, launch_at + clock_offset);
  if (grid_step_list.size() > 0 && launch_at >= grid_step_list[$].from
      && launch_at <= grid_step_list[$].upto) begin
    real other;
    other = grid_error(r, s, launch_at + grid_offset_before);
    if (grid_abs(other) < grid_abs(error)) error = other;
  end
  return error;
endfunction

// grid index of a launch, under the offset in force at it as above
function automatic longint grid_index(int unsigned r, real launch_at);
  real offset;
  real error;
  offset = clock_offset;
  if (grid_step_list.size() > 0 && launch_at < grid_step_list[$].from) offset = grid_offset_before;
  error = launch_at + offset - real'(model.rings[r].start_ns);
  return longint'($floor(error / real'(model.rings[r].fast_ns) + 0.5));
endfunction

// full cycle number nearest the grid index of the launch with the header's
// low sixteen bits
function automatic longint unsigned grid_number(int unsigned r, real system_at, logic [15:0] low);
  longint grid;
  longint number;
  grid = longint
      '($floor((system_at - real'(model.rings[r].start_ns)) / real'(model.rings[r].fast_ns)));
  number = (grid & ~longint'(16'hFFFF)) | longint'(low);
  if (number - grid > 32768) number -= 65536;
  if (grid - number > 32768) number += 65536;
  return longint'(number < 0 ? 0 : number);
endfunction

function automatic void grid_on_wire(int unsigned r, int side, bdc_model_frame frame);
  real launch_at;
  real error;
  int slot;
  longint unsigned number;
  bdc_ref_frame expected;
  string difference;
  if (!grid_on[r]) return;
  checks++;
  if (side == 1) begin
    fail($sformatf("ring %0d sent a frame on S at %0.1f ns in normal mode", r, $realtime));
    return;
  end
  launch_at = frame.sfd_time - PREAMBLE_TIME;

  // a copy cut by a transmit reset counts as not launched
  if (!frame.fcs_ok) begin
    foreach (grid_tx_resets[i]) begin
      if (launch_at <= grid_tx_resets[i] && launch_at > grid_tx_resets[i] - 13_000.0) return;
    end
    fail($sformatf("ring %0d: frame with a bad FCS launched at %0.1f ns", r, launch_at));
    return;
  end
  if (!frame.cyclic()) begin
    fail($sformatf("ring %0d sent a frame that is not cyclic at %0.1f ns", r, $realtime));
    return;
  end
  slot = -1;
  for (int unsigned s = 0; s < grid_slots[r]; s++)
  if (grid_slot_length[r][s] == frame.data.size()) slot = s;
  if (slot < 0) begin
    fail($sformatf(
         "ring %0d: frame of %0d bytes at %0.1f ns fits no slot", r, frame.data.size(), launch_at));
    return;
  end
  error = grid_launch_error(r, slot, launch_at);
  if (grid_abs(error) > grid_worst[r]) grid_worst[r] = grid_abs(error);
  grid_frames[r]++;
  if (grid_abs(error) > GridBound) begin
    fail($sformatf(
         "ring %0d slot %0d: launch at %0.1f ns is %0.1f ns from its offset in system time (step %0d)",
         r,
         slot,
         launch_at,
         error,
         grid_steps_done
         ));
  end

  // contents against the model's frame of the cycle number carried
  number = grid_number(r, launch_at + clock_offset, frame.cycle());
  grid_launches[r].push_back('{slot: slot, cycle: number, at: launch_at});
  expected = model.rings[r].build(model.rings[r].active, slot, number);
  difference = expected.compare(frame.data);
  if (difference != "") fail($sformatf("%s: %s", expected.describe(), difference));

  // cycle numbers of slot 0 count up by one; a step or a transmit reset may
  // cost one cycle
  if (slot == 0) begin
    int unsigned steps_before;
    grid_slot0_launches[r].push_back(launch_at);
    grid_slot0_index[r].push_back(grid_index(r, launch_at));
    steps_before = 0;
    foreach (grid_step_list[i]) if (grid_step_list[i].from <= launch_at) steps_before++;
    foreach (grid_tx_resets[i]) if (grid_tx_resets[i] <= launch_at) steps_before++;
    grid_check_first_boundary(r, launch_at);
    if (!grid_number_seen[r] && grid_first_expected[r] >= 0) begin
      if (number != longint'(grid_first_expected[r])) begin
        fail($sformatf(
             "ring %0d: first cycle after the enable is %0d, expected %0d",
             r,
             number,
             grid_first_expected[r]
             ));
      end
    end else if (grid_number_seen[r]) begin
      longint unsigned jump;
      jump = number - grid_last_number[r];
      if (jump == 0 || number < grid_last_number[r]) begin
        fail($sformatf(
             "ring %0d: cycle number %0d launched after %0d", r, number, grid_last_number[r]));
      end else if (jump > 2 || (jump == 2 && grid_last_steps[r] == steps_before)) begin
        fail($sformatf(
             "ring %0d: cycle number %0d after %0d, across %0d steps",
             r,
             number,
             grid_last_number[r],
             steps_before - grid_last_steps[r]
             ));
      end
      if (jump != 1) grid_number_gaps[r]++;
    end
    grid_number_seen[r] = 1'b1;
    grid_last_number[r] = number;
    grid_last_steps[r]  = steps_before;
  end
endfunction

// the first slot 0 launch after a step: the first boundary of the grid
// whose build time lies at least 1,024 ns after the first value of the new
// time, or 16 ns more ("Interface", Ring settings and status)
function automatic void grid_check_first_boundary(int unsigned r, real launch_at);
  int unsigned steps;
  grid_step_t entry;
  longint start;
  longint fast;
  longint lead;
  longint earliest;
  longint latest;
  longint observed;
  steps = 0;
  foreach (grid_step_list[i]) if (grid_step_list[i].upto < launch_at) steps++;
  if (steps <= grid_boundaries_checked[r]) return;
  grid_boundaries_checked[r] = steps;
  entry = grid_step_list[steps-1];
  start = longint'(model.rings[r].start_ns);
  fast = longint'(model.rings[r].fast_ns);
  lead = longint'(model.rings[r].lead_ns);
  earliest = longint'(entry.from + clock_offset) + 1_024 + lead - start;
  latest = longint'(entry.upto + clock_offset) + 1_040 + lead - start;
  earliest = start + ((earliest + fast - 1) / fast) * fast;
  latest = start + ((latest + fast - 1) / fast) * fast;
  observed = longint'(launch_at + clock_offset) - start;
  observed = start + ((observed + fast / 2) / fast) * fast;
  checks++;
  if (observed < earliest || observed > latest) begin
    fail($sformatf(
         "ring %0d: first boundary after step %0d at %0d ns, %0d to %0d ns expected",
         r,
         steps,
         observed,
         earliest,
         latest
         ));
  end else begin
    grid_boundaries_good[r]++;
  end
endfunction

// status words of every cycle that becomes visible, read between two reads
// of the cycle and swap count
task automatic grid_status_watch(int unsigned r);
  logic [31:0] last_swaps;
  last_swaps = '0;
  while (grid_on[r]) begin
    bytes_t first_read;
    bytes_t second_read;
    bytes_t status;
    bit ok;
    grid_visible_t entry;
    #(real'(model.rings[r].fast_ns) / 4.0);
    image_read(r, IMG_STATUS_CYCLE, 8, first_read, ok);
    if (!ok) begin
      fail($sformatf("ring %0d: image port gave no OKAY read of the swap count", r));
      break;
    end
    entry.swaps = {first_read[7], first_read[6], first_read[5], first_read[4]};
    if (entry.swaps == last_swaps) continue;
    image_read(r, IMG_STATUS, 4 * grid_slots[r], status, ok);
    image_read(r, IMG_STATUS_CYCLE, 8, second_read, ok);
    if (second_read != first_read) continue;
    if (entry.swaps != last_swaps + 1 && last_swaps != 0) begin
      $display("ring %0d: %0d swaps between two reads at %0.1f ns", r, entry.swaps - last_swaps,
               $realtime);
    end
    last_swaps  = entry.swaps;
    entry.cycle = longint'({first_read[3], first_read[2], first_read[1], first_read[0]});
    entry.slots = grid_slots[r];
    for (int unsigned s = 0; s < grid_slots[r]; s++)
    entry.words[s] = {status[4*s+3], status[4*s+2], status[4*s+1], status[4*s]};
    entry.seen_at = $realtime;
    grid_visible[r].push_back(entry);
  end
endtask

// a good word of this testbench's intact rings: returned on S with hop N and
// no flag
function automatic bit grid_word_good(logic [31:0] word);
  bdc_ref_status_t status;
  status = '{default: 0};
  status.returned_s = 1'b1;
  status.hop = GridNodes;
  return word == status_word(status);
endfunction

function automatic bit grid_cycle_good(grid_visible_t entry);
  for (int unsigned s = 0; s < entry.slots; s++) if (!grid_word_good(entry.words[s])) return 1'b0;
  return 1'b1;
endfunction

// both rings of four nodes with three slots each: 0, 3 us and 10 us into
// cycles of 40 us and 50 us
task automatic grid_setup(int unsigned timeout_ns = 300_000);
  grid_prepare(timeout_ns);
  grid_start();
endtask

task automatic grid_prepare(int unsigned timeout_ns);
  reset_all();
  build_ring(0, GridNodes, 16);
  build_ring(1, GridNodes, 16);
  wait_ready();
  calibrate_time();
  for (int unsigned r = 0; r < RINGS; r++) begin
    small_ring(r, GridNodes, 40_000 + 10_000 * r, timeout_ns);
    for (int unsigned s = 0; s < GridSlots; s++) begin
      bdc_ref_frame frame;
      grid_slot_offset[r][s] = longint'(model.rings[r].slots[model.rings[r].active][s].offset_ns);
      frame = model.rings[r].build(model.rings[r].active, s, 0);
      grid_slot_length[r][s] = frame.data.size();
    end
    grid_worst[r] = 0.0;
    grid_frames[r] = 0;
    grid_number_seen[r] = 1'b0;
    grid_number_gaps[r] = 0;
    grid_visible[r].delete();
  end
endtask

task automatic grid_start();
  dc_sync_out(0, 32'h1, 7_000, 1_000);
  dc_sync_out(2, 32'h1, 9_000, 1_000);
  for (int unsigned r = 0; r < RINGS; r++) begin
    start_ring(r);
    grid_on[r] = 1'b1;
  end
  for (int unsigned r = 0; r < RINGS; r++) begin
    automatic int unsigned ring = r;
    fork
      forever begin
        bdc_model_frame frame;
        get_transmitted(ring, 0, frame);
        grid_on_wire(ring, 0, frame);
      end
      forever begin
        bdc_model_frame frame;
        get_transmitted(ring, 1, frame);
        grid_on_wire(ring, 1, frame);
      end
      grid_status_watch(ring);
    join_none
  end
endtask

// next boundary of ring r at least ahead_ns from now, in system time
function automatic longint grid_next_boundary(int unsigned r, longint ahead_ns);
  longint from;
  longint fast;
  from = system_now() + ahead_ns - longint'(model.rings[r].start_ns);
  fast = longint'(model.rings[r].fast_ns);
  return longint'(model.rings[r].start_ns) + ((from + fast - 1) / fast) * fast;
endfunction

// a software step at system time at_ns; the clock offset moves by exactly
// the step, which a fresh snapshot must confirm
task automatic grid_step(longint at_ns, longint amount);
  real predicted;
  real measured;
  grid_step_t entry;
  reg_write(16'h0118, amount[31:0]);
  reg_write(16'h011C, amount[63:32]);
  sync_registers();
  grid_command_address = 16'h0120;
  wait_system(at_ns);
  entry.from = $realtime;
  reg_write(16'h0120, 32'h2);
  sync_registers();
  entry.from = grid_command_aw > entry.from ? grid_command_aw : entry.from;
  entry.upto = grid_command_b;
  entry.amount = amount;
  grid_offset_before = clock_offset;
  grid_step_list.push_back(entry);
  clock_offset += real'(amount);
  foreach (clock_offsets[i]) clock_offsets[i] += real'(amount);
  grid_steps_done++;
  predicted = clock_offset;
  #2000.0;
  calibrate_time();
  measured = clock_offset;
  clock_offset = predicted;
  check(grid_abs(measured - predicted) < 3.0, $sformatf(
        "time after a step of %0d ns is %0.1f ns from the time before plus the step",
        amount,
        measured - predicted
        ));
endtask

// sync rises of output k against the grid of ring r, away from the steps
function automatic void grid_check_sync(int unsigned k, int unsigned r, longint phase_ns);
  real low;
  real high;
  real offset;
  int unsigned counted;
  int unsigned stepped;
  real fast;
  fast = real'(model.rings[r].fast_ns);
  low = 1.0e9;
  high = -1.0e9;
  counted = 0;
  stepped = 0;
  foreach (grid_sync_rises[k][i]) begin
    real at;
    real error;
    bit  near;
    at = grid_sync_rises[k][i];
    offset = -1.0e18;
    near = 1'b0;
    // offset in force at the rise: the latest step before it, or the first calibration
    foreach (grid_step_list[j]) begin
      if (at >= grid_step_list[j].from - fast && at <= grid_step_list[j].upto + fast) near = 1'b1;
    end
    if (near) begin
      stepped++;
      continue;
    end
    offset = clock_offset;
    for (int j = grid_step_list.size() - 1; j >= 0; j--) begin
      if (at < grid_step_list[j].from) offset -= real'(grid_step_list[j].amount);
    end
    error = at + offset - real'(model.rings[r].start_ns) - real'(phase_ns);
    error = error - fast * $floor(error / fast);
    if (error > fast / 2.0) error -= fast;
    if (error < low) low = error;
    if (error > high) high = error;
    counted++;
  end
  checks++;
  $display(
      "sync_out[%0d]: %0d rises %0.2f to %0.2f ns after their programmed time, %0d left out near a step",
      k, counted, low, high, stepped);
  if (counted < 4) fail($sformatf("sync_out[%0d]: only %0d rises away from the steps", k, counted));
  if (high - low > 2.0 * CorePeriod + 1.0 || low < -2.0 || high > 20.0) begin
    fail($sformatf(
         "sync_out[%0d] rises spread from %0.2f to %0.2f ns around their programmed time",
         k,
         low,
         high
         ));
  end
endfunction

function automatic void grid_report(string label);
  for (int unsigned r = 0; r < RINGS; r++) begin
    $display(
        "%s ring %0d: %0d frames within %0.2f ns of their offsets, %0d cycles seen, %0d gaps in the cycle numbers, %0d of %0d first boundaries after a step as expected",
        label, r, grid_frames[r], grid_worst[r], grid_visible[r].size(), grid_number_gaps[r],
        grid_boundaries_good[r], grid_boundaries_checked[r]);
    checks++;
    if (grid_frames[r] == 0) fail($sformatf("ring %0d launched no frame", r));
  end
endfunction

// cycles visible in a window: how many, how many flagged, and whether the
// last two are good
function automatic void grid_window(int unsigned r, real from, real upto, output int unsigned seen,
                                    output int unsigned flagged, output bit tail_good);
  int unsigned good_tail;
  seen = 0;
  flagged = 0;
  good_tail = 0;
  foreach (grid_visible[r][i]) begin
    if (grid_visible[r][i].seen_at < from || grid_visible[r][i].seen_at >= upto) continue;
    if (grid_judged[r].exists(grid_visible[r][i].cycle)) continue;
    seen++;
    if (grid_cycle_good(grid_visible[r][i])) good_tail++;
    else begin
      flagged++;
      good_tail = 0;
    end
  end
  tail_good = good_tail >= 2;
endfunction

// the cycle in progress at the latest write that cleared ENABLE of ring r,
// the cycle of the last build time before the write
function automatic longint unsigned grid_disable_cycle(int unsigned r);
  bdc_ref_ring ring;
  ring = model.rings[r];
  return longint'((ring.disable_from[$] + longint'(ring.lead_ns) - longint'(ring.start_ns)) /
                  longint'(ring.fast_ns));
endfunction

// status words of the last cycle of a run: a slot built before the disable
// is good, a later one NOT_LAUNCHED alone, and within 10 ns of the write
// either; the cycle must have become visible
function automatic void grid_check_last_cycle(int unsigned r, longint unsigned n);
  bdc_ref_status_t dropped;
  int found;
  dropped = '{default: 0};
  dropped.not_launched = 1'b1;
  found = -1;
  foreach (grid_visible[r][i]) if (grid_visible[r][i].cycle == n) found = i;
  checks++;
  if (found < 0) begin
    fail($sformatf("ring %0d: the last cycle %0d before a disable never became visible", r, n));
    return;
  end
  for (int unsigned s = 0; s < grid_slots[r]; s++) begin
    bdc_ref_frame frame;
    disable_outcome_e outcome;
    logic [31:0] word;
    bit good;
    frame = model.rings[r].build(model.rings[r].active, s, n);
    outcome = model.rings[r].disable_outcome(frame);
    word = grid_visible[r][found].words[s];
    good = grid_word_good(word);
    checks++;
    if ((outcome == DISABLE_LAUNCHED && !good) || (outcome == DISABLE_DROPPED && word != status_word(dropped))
        || (outcome == DISABLE_EITHER && !good && word != status_word(dropped))) begin
      fail($sformatf(
           "ring %0d: slot %0d of the last cycle %0d before a disable reads %h, expected %s",
           r,
           s,
           n,
           word,
           outcome == DISABLE_LAUNCHED ? "good" : outcome == DISABLE_DROPPED ? "NOT_LAUNCHED" :
           "good or NOT_LAUNCHED"
           ));
    end
  end
endfunction

// steps of both signs, small and of three fast cycles of ring 0, each at
// four points of ring 0's cycle: after slot 0, during slot 2, after the
// build point and just before the boundary
task automatic test_step();
  longint amounts[4] = '{12_345, -20_000, 120_000, -120_000};
  longint phases[4] = '{1_500, 10_100, 28_500, 39_000};
  real marks[$];
  grid_setup();
  wait_system(model.rings[0].boundary(3));
  marks.push_back($realtime);
  foreach (amounts[a]) begin
    foreach (phases[p]) begin
      grid_step(grid_next_boundary(0, 45_000) + phases[p], amounts[a]);
      marks.push_back(grid_step_list[$].from);
      red_progress(
          $sformatf(
          "step %0d of %0d ns at %0d ns into the cycle", grid_steps_done, amounts[a], phases[p]));
      #(5.0 * 50_000.0);
    end
  end
  marks.push_back($realtime);
  for (int unsigned r = 0; r < RINGS; r++) grid_on[r] = 1'b0;
  #1000.0;

  // before the first step no flag; after each at most one flagged cycle,
  // the last two good and the cycles counting on
  for (int unsigned r = 0; r < RINGS; r++) begin
    int unsigned most_flagged;
    int unsigned fewest_seen;
    most_flagged = 0;
    fewest_seen  = 1000;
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
      if (i > 0 && flagged > most_flagged) most_flagged = flagged;
      if (seen < fewest_seen) fewest_seen = seen;
    end
    $display(
        "step: ring %0d, %0d steps, at most %0d flagged cycles for one step, at least %0d cycles completed between steps",
        r, grid_step_list.size(), most_flagged, fewest_seen);
  end
  grid_check_sync(0, 0, 7_000);
  grid_check_sync(2, 1, 9_000);
  grid_report("step");
endtask

// try a write and return its response, whatever it is
task automatic grid_try_write(logic [15:0] address, logic [31:0] data, output logic [1:0] response);
  sync_registers();
  u_axil.any_response = 1'b1;
  guarded_write(address, data, 4'hF, RESP_OKAY);
  u_axil.any_response = 1'b0;
  response = u_axil.last_response;
endtask

// ring 0 disabled and enabled again after a delay swept from zero to 6 us,
// at the build point, where the builder holds the cycle's requests, and
// after slot 0; ring 1 runs throughout. A refused enable (the ring still
// draining) is tried again every microsecond.
task automatic test_reenable();
  int unsigned delays[8] = '{0, 200, 500, 1_000, 2_000, 3_000, 4_000, 6_000};
  longint phases[2] = '{28_200, 1_000};
  logic [15:0] control;
  real disabled_at[$];
  real enabled_at[$];
  int unsigned refusals[$];
  longint unsigned last_cycles[$];
  control = 16'(RING_WINDOW + R_CTRL);
  grid_setup();
  wait_system(model.rings[0].boundary(4));
  foreach (phases[p]) begin
    foreach (delays[d]) begin
      logic [1:0] response;
      int unsigned tries;
      wait_system(grid_next_boundary(0, 45_000) + phases[p]);
      ring_write(0, R_CTRL, 32'h0);
      sync_registers();
      disabled_at.push_back($realtime);
      last_cycles.push_back(grid_disable_cycle(0));
      #(real'(delays[d]));
      tries = 0;
      do begin
        grid_try_write(control, 32'h1, response);
        tries++;
        if (response != RESP_OKAY) #1000.0;
      end while (response != RESP_OKAY && tries < 700);
      if (response != RESP_OKAY) begin
        end_test($sformatf("ring 0 enable refused %0d times after a disable", tries));
      end
      void'(model.write(control, 32'h1, 4'hF));
      model.rings[0].start(system_now());
      grid_number_seen[0] = 1'b0;
      grid_first_expected[0] = longint'(model.rings[0].first_cycle);
      enabled_at.push_back($realtime);
      refusals.push_back(tries - 1);
      red_progress($sformatf(
                   "ring 0 enabled again %0.1f ns after its disable at %0d ns into the cycle, %0d refusals",
                   $realtime - disabled_at[$],
                   phases[p],
                   tries - 1
                   ));
      #(4.0 * 40_000.0 + 20_000.0);
    end
  end
  disabled_at.push_back($realtime);
  for (int unsigned r = 0; r < RINGS; r++) grid_on[r] = 1'b0;
  #1000.0;

  // every cycle of a new run good, and at least two of them before the
  // next disable; the last cycle of each run is judged by its slots
  foreach (last_cycles[k]) begin
    grid_check_last_cycle(0, last_cycles[k]);
    grid_judged[0][last_cycles[k]] = 1'b1;
  end
  foreach (enabled_at[i]) begin
    int unsigned seen;
    int unsigned flagged;
    bit tail_good;
    grid_window(0, enabled_at[i], disabled_at[i+1], seen, flagged, tail_good);
    checks++;
    if (seen < 2 || flagged > 0) begin
      fail($sformatf(
           "ring 0 run %0d, enabled %0.1f ns after its disable: %0d cycles completed, %0d flagged",
           i,
           enabled_at[i] - disabled_at[i],
           seen,
           flagged
           ));
    end
  end
  begin
    int unsigned seen;
    int unsigned flagged;
    bit tail_good;
    grid_window(1, 0.0, $realtime, seen, flagged, tail_good);
    checks++;
    if (flagged > 0) fail($sformatf("ring 1: %0d of %0d cycles flagged", flagged, seen));
  end
  begin
    int unsigned most;
    most = 0;
    foreach (refusals[i]) if (refusals[i] > most) most = refusals[i];
    $display(
        "reenable: %0d disables with delays of 0 to 6000 ns, at most %0d refused enables before one was taken",
        enabled_at.size(), most);
  end
  grid_report("reenable");
endtask

// classify a frame of a cycle against the transmit resets, by its launch
// and its lead point ("Interface", Transmit reset): 0 good, 1 not launched,
// 2 either
function automatic int grid_reset_class(int unsigned r, longint unsigned n, int unsigned s,
                                        real resets[$], real releases[$]);
  real launch;
  real lead_point;
  launch = sim_of(longint'(model.rings[r].start_ns) + longint'(n) * longint'(model.rings[r].fast_ns)
                  + longint'(grid_slot_offset[r][s]));
  lead_point = launch - real'(model.rings[r].lead_ns);
  foreach (resets[i]) begin
    if (launch < resets[i]) begin
      if (launch + real'(wire_ns(grid_slot_length[r][s])) > resets[i]) return 2;
      continue;
    end
    if (lead_point <= releases[i]) return 1;
    if (lead_point < releases[i] + 2_048.0) return 2;
  end
  return 0;
endfunction

// transmit resets of 1 us placed so that frames requested before them
// launch after the release: 5 us before a boundary of ring 0, 1.5 us after
// one, and across the launch of slot 2. A frame requested before a reset
// and launching after its assertion is not launched, and so is one whose
// lead point falls in the reset.
task automatic test_tx_restart();
  longint places[3] = '{-5_000, 1_500, 9_500};
  real resets[$];
  real releases[$];
  int unsigned judged[3];
  grid_setup();
  for (int unsigned r = 0; r < RINGS; r++) allow_missing[r] = 1'b1;
  wait_system(model.rings[0].boundary(3));
  foreach (places[i]) begin
    logic [31:0] value;
    wait_system(grid_next_boundary(0, 50_000) + places[i]);
    grid_tx_resets.push_back($realtime);
    resets.push_back($realtime);
    u_ring0.u_phy_p.note_tx_reset($realtime);
    u_ring0.u_phy_s.note_tx_reset($realtime);
    u_ring1.u_phy_p.note_tx_reset($realtime);
    u_ring1.u_phy_s.note_tx_reset($realtime);
    gmii_tx_rst_n = 1'b0;
    #1000.0;
    gmii_tx_rst_n = 1'b1;
    releases.push_back($realtime);
    #2100.0;
    reg_read(16'h0014, value);
    check(value[8] === 1'b1, "TX_READY clear 2.1 us after the transmit reset");
    red_progress($sformatf("transmit reset %0d, %0d ns from a boundary of ring 0", i, places[i]));
    #(4.0 * 50_000.0);
  end
  for (int unsigned r = 0; r < RINGS; r++) grid_on[r] = 1'b0;
  #1000.0;

  // each slot of each cycle seen: launched and good, or not launched where
  // the launch fell in a reset
  judged = '{0, 0, 0};
  for (int unsigned r = 0; r < RINGS; r++) begin
    foreach (grid_visible[r][i]) begin
      for (int unsigned s = 0; s < GridSlots; s++) begin
        logic [31:0] word;
        int kind;
        bit not_launched;
        word = grid_visible[r][i].words[s];
        kind = grid_reset_class(r, grid_visible[r][i].cycle, s, resets, releases);
        not_launched = word[3] && !word[0] && !word[1] && !word[2];
        judged[kind]++;
        checks++;
        if ((kind == 0 && !grid_word_good(
                word
            )) || (kind == 1 && !not_launched) || (kind == 2 && !grid_word_good(
                word
            ) && !not_launched)) begin
          fail($sformatf(
               "ring %0d cycle %0d slot %0d: status %h, expected %s",
               r,
               grid_visible[r][i].cycle,
               s,
               word,
               kind == 0 ? "good" : kind == 1 ? "NOT_LAUNCHED" : "good or NOT_LAUNCHED"
               ));
        end
      end
    end
  end
  $display("tx_restart: %0d frames judged good, %0d not launched, %0d either", judged[0],
           judged[1], judged[2]);
  check(judged[1] > 0, "no frame fell inside a transmit reset");
  grid_report("tx_restart");
endtask

// receive resets of 1 ns, below a core period, on S of each ring in the
// middle of a returning copy: the port must go unready, and the copy is
// truncated and its frame lost and flagged with no break event
task automatic test_rx_short();
  int unsigned ports[2] = '{1, 3};
  longint unsigned cut_cycle[2];
  grid_setup(100_000);
  wait_system(model.rings[0].boundary(3));
  foreach (ports[i]) begin
    logic [31:0] value;
    int unsigned r;
    bit framed;
    r = ports[i] / 2;
    wait_system(grid_next_boundary(r, 20_000) + 10_000);
    framed = 1'b0;
    for (int unsigned k = 0; k < 20_000 && !framed; k++) begin
      @(posedge gmii_rx_clk[ports[i]]);
      framed = gmii_rx_dv[ports[i]] === 1'b1;
    end
    check(framed, $sformatf("no return on port %0d to reset its receiver in", ports[i]));
    cut_cycle[i] = longint'((system_now() - longint'(model.rings[r].start_ns)) / longint'(model.rings[r].fast_ns));
    #200.3;
    gmii_rx_rst_n[ports[i]] = 1'b0;
    #1.0;
    gmii_rx_rst_n[ports[i]] = 1'b1;
    #2100.0;
    reg_read(16'h0014, value);
    check(value[4+ports[i]] === 1'b1, $sformatf(
          "RX_READY of port %0d clear 2.1 us after its receive reset", ports[i]));
    red_progress($sformatf("receive reset of 1 ns on port %0d in cycle %0d", ports[i], cut_cycle[i]
                 ));
    #300_000.0;
  end
  for (int unsigned r = 0; r < RINGS; r++) grid_on[r] = 1'b0;
  #1000.0;

  // the cut cycle flagged by a lost frame, every other cycle good
  foreach (ports[i]) begin
    int unsigned r;
    bit found;
    r = ports[i] / 2;
    found = 1'b0;
    foreach (grid_visible[r][j]) begin
      bit lost_seen;
      lost_seen = 1'b0;
      for (int unsigned s = 0; s < GridSlots; s++) lost_seen |= grid_visible[r][j].words[s][2];
      checks++;
      if (grid_visible[r][j].cycle == cut_cycle[i]) begin
        found = 1'b1;
        if (!lost_seen)
          fail($sformatf(
               "ring %0d cycle %0d has no lost frame after the receive reset", r, cut_cycle[i]));
      end else if (!grid_cycle_good(grid_visible[r][j])) begin
        fail($sformatf(
             "ring %0d cycle %0d flagged, only cycle %0d expected",
             r,
             grid_visible[r][j].cycle,
             cut_cycle[i]
             ));
      end
    end
    // cycles that complete together are seen as the last of them only
    if (!found)
      $display(
          "rx_short: cycle %0d of ring %0d completed together with a later one", cut_cycle[i], r
      );
    check_ring_counter(r, R_FRAMES_LOST, 1, "RING_FRAMES_LOST");
  end
  begin
    logic [31:0] value;
    reg_read(16'(RING_WINDOW + R_STATUS), value);
    check(value[2] === 1'b0, "ring 0 broken after a receive reset");
    reg_read(16'(2 * RING_WINDOW + R_STATUS), value);
    check(value[2] === 1'b0, "ring 1 broken after a receive reset");
  end
  drain_errors();
  begin
    int unsigned truncated[2];
    truncated = '{0, 0};
    foreach (logged_errors[i]) begin
      if (logged_errors[i].code == 8'h02 && logged_errors[i].port == 1) truncated[0]++;
      if (logged_errors[i].code == 8'h02 && logged_errors[i].port == 3) truncated[1]++;
    end
    $display("rx_short: ERR_RX_TRUNCATED logged %0d times on port 1 and %0d on port 3",
             truncated[0], truncated[1]);
    check(truncated[0] == 1 && truncated[1] == 1,
          "a receive reset of 1 ns did not log exactly one ERR_RX_TRUNCATED on its port");
  end
  grid_report("rx_short");
endtask

// frames of a grid ring with acyclic frames beside the cyclic ones
task automatic grid_dma_consumers(int unsigned r);
  fork
    forever begin
      bdc_model_frame frame;
      get_transmitted(r, 0, frame);
      if (frame.cyclic() || !frame.fcs_ok) grid_on_wire(r, 0, frame);
      else dma_on_wire(r, 0, frame);
    end
    forever begin
      bdc_model_frame frame;
      get_transmitted(r, 1, frame);
      grid_on_wire(r, 1, frame);
    end
    forever begin
      bdc_model_frame frame;
      get_returned(r, 1, frame);
      if (!frame.cyclic()) dma_on_return(r, frame);
    end
    grid_status_watch(r);
  join_none
endtask

// ring 0 disabled and enabled again with the acyclic queue full: an acyclic
// frame released while the ring is disabled must end its guard band before
// the first cyclic launch after the enable, and acyclic frames must still
// go out after every enable
task automatic test_dma_reenable();
  int unsigned delays[3] = '{0, 1_000, 3_000};
  longint phases[2] = '{28_200, 1_000};
  logic [15:0] control;
  bdc_model_random random;
  real enabled_at[$];
  real disabled_at[$];
  int unsigned launched_at_enable[$];
  int unsigned launched_at_disable[$];
  longint unsigned last_cycles[$];
  bit done_cause;
  bit error_cause;
  control = 16'(RING_WINDOW + R_CTRL);
  random  = new(run_seed, 1800);
  reset_all();
  build_ring(0, GridNodes, 16);
  build_ring(1, GridNodes, 16);
  dma_hooks_install();
  wait_ready();
  calibrate_time();
  dma_memory_setup(80, 90, 4, 40, 2, 20);
  dma_monitor_on = 1'b1;
  for (int unsigned r = 0; r < RINGS; r++) begin
    small_ring(r, GridNodes, 40_000 + 10_000 * r, 300_000);
    ring_write(r, R_GUARD, 32'd200);
    for (int unsigned s = 0; s < GridSlots; s++) begin
      bdc_ref_frame frame;
      grid_slot_offset[r][s] = longint'(model.rings[r].slots[model.rings[r].active][s].offset_ns);
      frame = model.rings[r].build(model.rings[r].active, s, 0);
      grid_slot_length[r][s] = frame.data.size();
    end
  end
  for (int unsigned r = 0; r < RINGS; r++) begin
    start_ring(r);
    grid_on[r] = 1'b1;
    ring_active[r] = 1'b1;
    grid_dma_consumers(r);
  end
  dma_setup(6, 1'b0, 32'd100_000);
  dma_watching = 1'b1;
  fork
    dma_slot_watcher();
    while (dma_watching) begin
      while (dma_watching && dma_open() >= 20) #500.0;
      if (!dma_watching) break;
      begin
        bdc_tb_dma_post post;
        post = dma_make(random, random.below(2), dma_area(random, 40 + random.below(560)));
        dma_post(post);
        sync_registers();
      end
    end
  join_none
  wait_system(model.rings[0].boundary(4));

  foreach (phases[p]) begin
    foreach (delays[d]) begin
      logic [1:0] response;
      int unsigned tries;
      wait_system(grid_next_boundary(0, 45_000) + phases[p]);
      ring_write(0, R_CTRL, 32'h0);
      sync_registers();
      disabled_at.push_back($realtime);
      launched_at_disable.push_back(dma_launched[0]);
      last_cycles.push_back(grid_disable_cycle(0));
      #(real'(delays[d]));
      tries = 0;
      do begin
        grid_try_write(control, 32'h1, response);
        tries++;
        if (response != RESP_OKAY) #1000.0;
      end while (response != RESP_OKAY && tries < 700);
      if (response != RESP_OKAY)
        end_test($sformatf("ring 0 enable refused %0d times after a disable", tries));
      void'(model.write(control, 32'h1, 4'hF));
      model.rings[0].start(system_now());
      grid_number_seen[0] = 1'b0;
      grid_first_expected[0] = longint'(model.rings[0].first_cycle);
      enabled_at.push_back($realtime);
      launched_at_enable.push_back(dma_launched[0]);
      red_progress($sformatf(
                   "ring 0 enabled again %0.1f ns after its disable at %0d ns into the cycle, %0d refusals, acyclic queue full",
                   $realtime - disabled_at[$],
                   phases[p],
                   tries - 1
                   ));
      #(4.0 * 40_000.0 + 20_000.0);
    end
  end
  disabled_at.push_back($realtime);
  launched_at_disable.push_back(dma_launched[0]);
  dma_watching = 1'b0;
  dma_wait_all(400_000);
  for (int unsigned r = 0; r < RINGS; r++) grid_on[r] = 1'b0;
  #1000.0;

  // The cycle in progress at each disable completes with its frames built
  // after the write NOT_LAUNCHED, and every other cycle of a run is good.
  foreach (last_cycles[k]) begin
    grid_check_last_cycle(0, last_cycles[k]);
    grid_judged[0][last_cycles[k]] = 1'b1;
  end
  foreach (enabled_at[i]) begin
    int unsigned seen;
    int unsigned flagged;
    bit tail_good;
    grid_window(0, enabled_at[i], disabled_at[i+1], seen, flagged, tail_good);
    checks++;
    if (seen < 2 || flagged > 0)
      fail($sformatf("ring 0 run %0d: %0d cycles completed, %0d flagged", i, seen, flagged));
    checks++;
    if (launched_at_disable[i+1] == launched_at_enable[i])
      fail($sformatf("ring 0 run %0d: no acyclic frame sent after the enable", i));
  end
  done_cause  = 1'b0;
  error_cause = 1'b0;
  dma_account(done_cause, error_cause);
  begin
    real least;
    least = 1.0e9;
    foreach (dma_gate_slack[i]) if (dma_gate_slack[i] < least) least = dma_gate_slack[i];
    $display(
        "dma_reenable: %0d acyclic frames on ring 0 and %0d on ring 1, at most %0d of 8 slots held, least room before a cyclic launch %0.1f ns",
        dma_launched[0], dma_launched[1], dma_most_slots, least);
  end
  check(dma_most_slots == 8, $sformatf(
        "the DMA held at most %0d of the eight acyclic slots", dma_most_slots));
  check(u_memory.errors == 0, $sformatf("%0d protocol errors at the DMA port", u_memory.errors));
  grid_report("dma_reenable");
endtask

// two valid slots sharing a descriptor are refused with OVERLAP, a slot
// with no descriptor shares none, and the table of three slots then runs;
// the commits are made with the rings stopped, so that each status is
// compared with the model's
task automatic test_table_overlap();
  grid_prepare(300_000);
  for (int unsigned r = 0; r < RINGS; r++) begin
    set_slot(r, 3, 20_000, 1, 2);
    commit_table(r);
    check(model.rings[r].table_rejected && model.rings[r].table_reason == REASON_OVERLAP, $sformatf(
          "ring %0d: the model gives reason %0d for two slots sharing descriptors 1 and 2",
          r,
          model.rings[r].table_reason
          ));
    set_slot(r, 3, 20_000, 1, 0);
    commit_table(r);
    check(!model.rings[r].table_rejected, $sformatf(
          "ring %0d: the model refuses a slot with no descriptor (reason %0d)",
          r,
          model.rings[r].table_reason
          ));
    set_slot(r, 3, 20_000, 1, 0, CLASS_FAST, 1'b0);
    commit_table(r);
  end
  grid_start();
  #(6.0 * 50_000.0);
  for (int unsigned r = 0; r < RINGS; r++) grid_on[r] = 1'b0;
  #1000.0;
  for (int unsigned r = 0; r < RINGS; r++) begin
    int unsigned seen;
    int unsigned flagged;
    bit tail_good;
    grid_window(r, 0.0, $realtime, seen, flagged, tail_good);
    checks++;
    if (seen < 4 || flagged > 0)
      fail($sformatf("ring %0d: %0d cycles completed, %0d flagged", r, seen, flagged));
  end
  grid_report("table_overlap");
endtask

`BDC_TB_TEST("step", test_step())
`BDC_TB_TEST("table_overlap", test_table_overlap())
`BDC_TB_TEST("dma_reenable", test_dma_reenable())
`BDC_TB_TEST("reenable", test_reenable())
`BDC_TB_TEST("tx_restart", test_tx_restart())
`BDC_TB_TEST("rx_short", test_rx_short())
