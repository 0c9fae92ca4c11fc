// closed loop over a warm-up and the measured window
task automatic run_window(input string label, input int warm_up);
  real offsets [];
  real rms;
  real worst;
  int  settled;
  offsets = new[warm_up + Measured];
  for (int i = 0; i < warm_up + Measured; i++) plant_run(offsets[i]);
  report_window(label, offsets, warm_up, Measured, rms, worst, settled);
endtask

function automatic real start_ppm();
  if (seed == 1) return 100.0;
  if (seed == 2) return -100.0;
  return uniform(-100.0, 100.0);
endfunction

// convergence from a reference up to 100 ppm off, and the sync figure
task automatic run_real();
  model_reset();
  plant_reset(uniform(-1000.0, 1000.0), start_ppm());
  $display("servo real: reference %.3f ppm, start offset %.1f ns", reference_ppm, reference_ns);
  run_window("real", WarmUp);
endtask

// a large offset steps once; samples launched before the step are discarded
task automatic run_step();
  real offset;
  model_reset();
  offset = (seed % 2 == 0) ? -4.0e6 : 4.0e6;
  plant_reset(offset, start_ppm() / 2.0);
  $display("servo step: reference %.3f ppm, start offset %.1f ns", reference_ppm, reference_ns);
  run_window("step", WarmUp);
  if (steps_seen != 1) fail($sformatf("%0d steps, expected exactly one", steps_seen));
  // frames launched in the cycles from the first delivery back to the first
  // launch after the step still carry the old epoch
  if (status.discards != 32'(Flight))
    fail($sformatf("%0d discards, expected %0d", status.discards, Flight));
endtask

// isolated spikes, below and above the step threshold, never reach the loop
task automatic run_outlier();
  real offsets[];
  real rms;
  real worst;
  int settled;
  int quiet;
  int spikes;
  longint largest;
  model_reset();
  plant_reset(uniform(-1000.0, 1000.0), start_ppm());
  offsets = new[WarmUp + Measured];
  quiet   = 0;
  spikes  = 0;
  largest = 0;
  for (int i = 0; i < WarmUp + Measured; i++) begin
    spike_ns = 0.0;
    if (quiet >= 3 && pick(5) == 0) begin
      spike_ns = (pick(2) == 0) ? 5000.0 : -30000.0;
      quiet = 0;
      spikes++;
    end else begin
      quiet++;
    end
    plant_run(offsets[i]);
    if (i >= WarmUp && (model_offset > largest || -model_offset > largest)) begin
      largest = (model_offset < 0) ? -model_offset : model_offset;
    end
  end
  spike_ns = 0.0;
  report_window("outlier", offsets, WarmUp, Measured, rms, worst, settled);
  $display("servo outlier: %0d spikes, largest median offset %.3f ns after warm-up", spikes,
           real'(largest) / 256.0);
  if (steps_seen != 0) fail($sformatf("%0d steps from isolated spikes", steps_seen));
  if (largest > 64'd100 * 256) fail("a spike reached the loop through the median");
endtask

// integrator and rate at their clamps, and recovery
task automatic run_windup();
  real    offset;
  longint top;
  model_reset();
  plant_reset(0.0, 600.0);
  settings.step_enable = 1'b0;
  settings.clamp = 32'hFFFF_FFFF;
  top = 0;
  for (int i = 0; i < 600; i++) begin
    plant_run(offset);
    if (model_integrator > top) top = model_integrator;
  end
  $display("servo windup: at 600 ppm the rate reads %0d and the integrator %0d", applied_rate,
           status.integrator);
  if (longint'(applied_rate) != RateLimit) fail("rate not at the limit beyond 500 ppm");
  if (top != RateLimit) fail("integrator did not stop at the rate limit");

  reference_ppm = 100.0;
  run_window("windup recovery", WarmUp);

  settings.clamp = 32'd200000;
  for (int i = 0; i < 1500; i++) plant_run(offset);
  $display("servo windup: clamp 200000 holds the integrator at %0d, offset %.2f ns",
           status.integrator, offset);
  if (status.integrator != 32'sd200000) fail("integrator not held at its clamp");
endtask

// samples that stop, then the hold input
task automatic run_hold();
  real                offset;
  logic signed [31:0] rate_before;
  model_reset();
  plant_reset(uniform(-1000.0, 1000.0), start_ppm());
  settings.hold_cycles = 8'd3;
  for (int i = 0; i < 1000; i++) plant_run(offset);

  rate_before   = applied_rate;
  deliveries_on = 1'b0;
  for (int i = 1; i <= 10; i++) begin
    plant_run(offset);
    if (status.holding != (i >= 3))
      fail($sformatf("holding %0d after %0d empty cycles", status.holding, i));
    if (applied_rate != rate_before) fail("rate changed without samples");
  end
  deliveries_on = 1'b1;
  // the frames of the empty cycles never return, so the first sample comes
  // back a flight later
  for (int i = 0; i < int'(Flight) + 2; i++) plant_run(offset);
  if (status.holding) fail("still holding after samples resumed");

  hold[settings.ref_ring] <= 1'b1;
  model_restart();
  @(posedge clk);
  rate_before = applied_rate;
  for (int i = 0; i < 10; i++) begin
    plant_run(offset);
    if (!status.holding) fail("hold input not shown in the status");
    if (applied_rate != rate_before) fail("rate changed under the hold input");
  end
  hold <= '0;
  @(posedge clk);
  plant_run(offset);
  if (!status.settling) fail("history did not restart after the hold");
  run_window("hold", 1000);
  if (status.holding) fail("holding at the end");
endtask

// random settings and samples against the exact model, open loop
function automatic logic [15:0] draw_mantissa();
  case (pick(
      4
  ))
    0: return 16'h0000;
    1: return 16'hFFFF;
    2: return 16'h0001;
    default: return 16'(next_random());
  endcase
endfunction

function automatic logic [5:0] draw_shift();
  case (pick(
      6
  ))
    0: return 6'd0;
    1: return 6'd63;
    2: return 6'd1;
    3: return 6'(47 + pick(3));
    default: return 6'(next_random());
  endcase
endfunction

function automatic logic signed [SAMPLE_W-1:0] draw_offset();
  longint big;
  big = longint'(next_random()) <<< 8 | pick(256);
  case (pick(
      12
  ))
    0: return '0;
    1: return SAMPLE_W'(64'sd384);
    2: return SAMPLE_W'(-64'sd384);
    3: return SAMPLE_W'(64'sd2147483647);
    4: return SAMPLE_W'(-64'sd2147483648);
    5: return {1'b0, {(SAMPLE_W - 1) {1'b1}}};
    6: return {1'b1, {(SAMPLE_W - 1) {1'b0}}};
    7: return SAMPLE_W'(big);
    8: return SAMPLE_W'(pick(65536) - 32768);
    9: return SAMPLE_W'(64'sd1 <<< pick(40));
    default: return SAMPLE_W'(pick(4096) - 2048);
  endcase
endfunction

task automatic run_gains();
  bdc_servo_sample_t taken;
  int                ring;
  model_reset();
  for (int i = 0; i < 4000; i++) begin
    settings.kp_mantissa = draw_mantissa();
    settings.kp_shift = draw_shift();
    settings.ki_mantissa = draw_mantissa();
    settings.ki_shift = draw_shift();
    case (pick(
        6
    ))
      0: settings.clamp = 32'd0;
      1: settings.clamp = 32'(RateLimit);
      2: settings.clamp = 32'(RateLimit + 1);
      3: settings.clamp = 32'hFFFF_FFFF;
      default: settings.clamp = next_random() % 32'h0050_0000;
    endcase
    case (pick(
        6
    ))
      0: settings.step_threshold = 32'd0;
      1: settings.step_threshold = 32'h00FF_FFFF;
      2: settings.step_threshold = 32'h0100_0000;
      default: settings.step_threshold = 32'hFFFF_FFFF;
    endcase
    settings.step_enable = pick(4) == 0;
    taken.offset = draw_offset();
    taken.epoch = (pick(8) == 0) ? epoch + 8'(1 + pick(255)) : epoch;
    deliver(1'b1, taken);
  end

  // a second sample while the first is in progress is ignored
  settings = default_settings();
  settings.step_enable = 1'b0;
  ring = int'(settings.ref_ring);
  taken.offset = SAMPLE_W'(64'sd1000);
  taken.epoch = epoch;
  @(posedge clk);
  sample_valid[ring] <= 1'b1;
  sample[ring] <= taken;
  model_sample(taken, epoch);
  seen_rate = 1'b0;
  @(posedge clk);
  sample[ring] <= '{offset: SAMPLE_W'(-64'sd900000), epoch: epoch};
  @(posedge clk);
  sample_valid <= '0;
  repeat (ReplyCycles) @(posedge clk);
  check_reply(seen_step, seen_step_ns, seen_rate, seen_rate_value);
  $display("servo gains: 4000 samples with random settings matched the model");
endtask

// reset in mid-update, a sample in the first cycle after each reset
task automatic reset_with_sample();
  bdc_servo_sample_t taken;
  int                ring;
  real               offset;
  bit                got_rate;
  ring = int'(settings.ref_ring);
  for (int i = 0; i < 3; i++) plant_run(offset);
  @(posedge clk);
  sample_valid[ring] <= 1'b1;
  sample[ring] <= measure_sample();
  @(posedge clk);
  sample_valid <= '0;
  repeat (5) @(posedge clk);
  rst_n <= 1'b0;
  repeat (3) @(posedge clk);

  plant_flush();
  model_reset();
  taken = measure_sample();
  taken.epoch = '0;
  rst_n <= 1'b1;
  sample_valid[ring] <= 1'b1;
  sample[ring] <= taken;
  model_sample(taken, '0);
  seen_rate = 1'b0;
  seen_step = 1'b0;
  @(posedge clk);
  sample_valid <= '0;
  repeat (ReplyCycles) @(posedge clk);
  got_rate = seen_rate;
  check_reply(seen_step, seen_step_ns, got_rate, seen_rate_value);
  if (!got_rate) fail("no update for the sample in the first cycle after reset");
endtask

task automatic run_reset();
  real offset;
  model_reset();
  plant_reset(uniform(-1000.0, 1000.0), start_ppm());
  for (int i = 0; i < 800; i++) plant_run(offset);
  reset_with_sample();
  for (int i = 0; i < 50; i++) plant_run(offset);
  reset_with_sample();
  run_window("reset", WarmUp);
endtask
