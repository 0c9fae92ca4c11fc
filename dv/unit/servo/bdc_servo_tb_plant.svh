// main device against the reference node, one fast cycle per call

real reference_ns;
real reference_ppm;
real wander_slope;
longint main_units;
longint plant_cycle;
logic flight_valid[FlightSlots];
bdc_servo_sample_t flight_sample[FlightSlots];
real spike_ns;
bit deliveries_on;
int empty_cycle_ends;

function automatic bdc_servo_ctrl_t default_settings();
  bdc_servo_ctrl_t value;
  value = '0;
  value.enable = 1'b1;
  value.ref_ring = 1'(seed);
  value.step_enable = 1'b1;
  value.kp_mantissa = 16'd20479;
  value.kp_shift = 6'd8;
  value.ki_mantissa = 16'd32771;
  value.ki_shift = 6'd13;
  value.clamp = 32'h0044_4444;
  value.step_threshold = 32'd10000;
  value.hold_cycles = 8'd1;
  return value;
endfunction

task automatic idle_inputs();
  sample_valid <= '0;
  cycle_end <= '0;
  hold <= '0;
  for (int r = 0; r < RINGS; r++) sample[r] <= '0;
endtask

function automatic void plant_reset(input real offset_ns, input real ppm);
  reference_ns = offset_ns;
  reference_ppm = ppm;
  wander_slope = (next_random() % 2 == 0) ? WanderPpmPerSecond : -WanderPpmPerSecond;
  main_units = 0;
  plant_cycle = 0;
  spike_ns = 0.0;
  deliveries_on = 1'b1;
  empty_cycle_ends = 0;
  step_total_ns = 0;
  steps_seen = 0;
  for (int i = 0; i < FlightSlots; i++) flight_valid[i] = 1'b0;
endfunction

// frames lost to a reset never return
function automatic void plant_flush();
  for (int i = 0; i < FlightSlots; i++) flight_valid[i] = 1'b0;
  step_total_ns = 0;
endfunction

function automatic real true_offset();
  return reference_ns - real'(main_units) / 4294967296.0;
endfunction

// The reference node stamps the arrival on its own 8 ns grid and writes its
// time less the path delay. The mean of the grid error is part of the fixed
// latency that is calibrated out, so the stamp is taken to the nearest edge.
function automatic bdc_servo_sample_t measure_sample();
  bdc_servo_sample_t measured;
  real               jitter;
  real               arrival;
  real               grid_error;
  real               offset;
  real               y;
  y = reference_ppm * 1.0e-6;
  jitter = uniform(-JitterNs, JitterNs);
  arrival = real'(plant_cycle) * CycleNs + PathNs + jitter + reference_ns + y * (PathNs + jitter);
  grid_error = QuantumNs * $floor(arrival / QuantumNs + 0.5) - arrival;
  offset = true_offset() + jitter + y * (PathNs + jitter) + grid_error +
      uniform(-MapErrorNs, MapErrorNs) + spike_ns;
  measured.offset = SAMPLE_W'(longint'(offset * 256.0));
  measured.epoch = epoch;
  return measured;
endfunction

// one sample to the servo with the end of its cycle, and the check of the reply
task automatic deliver(input bit present, input bdc_servo_sample_t taken);
  int     ring;
  int     other;
  bit     got_step;
  longint got_step_ns;
  bit     got_rate;
  longint got_rate_value;
  ring  = int'(settings.ref_ring);
  other = 1 - ring;

  @(posedge clk);
  seen_step = 1'b0;
  seen_rate = 1'b0;
  sample_valid[ring] <= present;
  sample[ring] <= taken;
  cycle_end[ring] <= 1'b1;
  sample_valid[other] <= next_random() % 2 == 0;
  sample[other] <= '{offset: SAMPLE_W'(longint'(next_random())), epoch: epoch};
  cycle_end[other] <= next_random() % 2 == 0;
  expected_action = ACTION_NONE;
  if (present) model_sample(taken, epoch);
  empty_cycle_ends = present ? 0 : empty_cycle_ends + 1;

  @(posedge clk);
  sample_valid <= '0;
  cycle_end <= '0;
  repeat (ReplyCycles) @(posedge clk);
  got_step = seen_step;
  got_step_ns = seen_step_ns;
  got_rate = seen_rate;
  got_rate_value = seen_rate_value;
  check_reply(got_step, got_step_ns, got_rate, got_rate_value);
endtask

// launch this cycle's frame, run the cycle, and deliver the sample due now
task automatic plant_run(output real offset_ns);
  longint            rate_now;
  int                slot;
  bdc_servo_sample_t due;
  bit                present;

  main_units += step_total_ns <<< 32;
  step_total_ns = 0;
  rate_now = longint'(applied_rate);

  offset_ns = true_offset();
  slot = int'((plant_cycle + Flight) % longint'(FlightSlots));
  flight_valid[slot] = 1'b1;
  flight_sample[slot] = measure_sample();

  reference_ns += reference_ppm * 1.0e-6 * CycleNs;
  reference_ppm += wander_slope * CycleNs * 1.0e-9;
  if (pick(2000) == 0) wander_slope = -wander_slope;
  main_units += rate_now * CycleTicks;

  slot = int'(plant_cycle % longint'(FlightSlots));
  present = flight_valid[slot] && deliveries_on;
  due = flight_sample[slot];
  flight_valid[slot] = 1'b0;
  deliver(present, due);
  repeat (CoreCyclesPerUpdate - ReplyCycles - 2) @(posedge clk);
  plant_cycle++;
endtask

// figures over a window of recorded offsets; settled is the first update
// after the last one outside the settling band
task automatic report_window(input string label, input real offsets[], input int first,
                             input int count, output real rms, output real worst,
                             output int settled);
  real sum;
  sum = 0.0;
  worst = 0.0;
  settled = 0;
  for (int i = 0; i < first + count; i++) begin
    if (offsets[i] > SettledNs || offsets[i] < -SettledNs) settled = i + 1;
  end
  for (int i = first; i < first + count; i++) begin
    sum += offsets[i] * offsets[i];
    if (offsets[i] > worst) worst = offsets[i];
    if (-offsets[i] > worst) worst = -offsets[i];
  end
  rms = $sqrt(sum / real'(count));
  $display(
      "servo %s: rms %.3f ns, worst %.3f ns over %0d updates, settled within %.0f ns after %0d updates",
      label, rms, worst, count, SettledNs, settled);
  $display("servo %s: rate against the real loop, worst %.3f units, bound up to %.1f units", label,
           real_gap_worst, real_gap_bound_worst);
  if (settled > first) fail($sformatf("%s: not settled before the measured window", label));
  if (rms > RmsTargetNs) fail($sformatf("%s: rms %.3f ns above %.1f ns", label, rms, RmsTargetNs));
endtask
