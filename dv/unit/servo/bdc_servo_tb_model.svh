// servo model written from the servo's description: exact integers for the
// bit-true answer, and the same loop in double precision beside them

typedef enum int {
  ACTION_NONE,
  ACTION_DISCARD,
  ACTION_STEP,
  ACTION_RATE
} action_e;

longint model_history[$];
bit model_fresh;
logic [EPOCH_W-1:0] model_epoch;
longint model_integrator;
longint model_rate;
longint model_offset;
longint model_samples;
longint model_discards;
longint model_steps;
bit model_locked;
bit model_stepped;
real real_integrator;
real real_rate;
int real_rounds;
real real_gap_worst;
real real_gap_bound_worst;

action_e expected_action;
longint expected_value;

function automatic longint saturate_offset(input logic signed [SAMPLE_W-1:0] raw);
  longint value;
  value = longint'(raw);
  if (value > 64'sd2147483647) return 64'sd2147483647;
  if (value < -64'sd2147483648) return -64'sd2147483648;
  return value;
endfunction

// value / 2^shift, nearest, ties to even, from floor and remainder
function automatic longint round_shift(input longint value, input int shift);
  longint quotient;
  longint remainder;
  longint half;
  if (shift == 0) return value;
  // every product is below 2^47 in magnitude, so such shifts give zero
  if (shift >= 62) return 0;
  quotient = value >>> shift;
  remainder = value - (quotient <<< shift);
  half = 64'sd1 <<< (shift - 1);
  if (remainder > half || (remainder == half && quotient[0])) quotient++;
  return quotient;
endfunction

function automatic longint clamp(input longint value, input longint bound);
  if (value > bound) return bound;
  if (value < -bound) return -bound;
  return value;
endfunction

function automatic real clamp_real(input real value, input real bound);
  if (value > bound) return bound;
  if (value < -bound) return -bound;
  return value;
endfunction

function automatic longint median_of(input longint a, input longint b, input longint c);
  longint sorted[3];
  longint swap;
  sorted = '{a, b, c};
  for (int i = 0; i < 2; i++) begin
    for (int j = 0; j < 2 - i; j++) begin
      if (sorted[j] > sorted[j+1]) begin
        swap = sorted[j];
        sorted[j] = sorted[j+1];
        sorted[j+1] = swap;
      end
    end
  end
  return sorted[1];
endfunction

function automatic void model_reset();
  model_history.delete();
  model_fresh = 1'b1;
  model_epoch = '0;
  model_integrator = 0;
  model_rate = 0;
  model_offset = 0;
  model_samples = 0;
  model_discards = 0;
  model_steps = 0;
  model_locked = 1'b0;
  model_stepped = 1'b0;
  real_integrator = 0.0;
  real_rate = 0.0;
  real_rounds = 0;
endfunction

function automatic void model_restart();
  model_fresh = 1'b1;
endfunction

// what the servo must do with one sample, given the time base epoch
function automatic void model_sample(input bdc_servo_sample_t taken,
                                     input logic [EPOCH_W-1:0] time_epoch);
  longint error;
  longint magnitude;
  longint limit;
  longint proportional;
  longint integral;
  real    real_proportional;

  if (time_epoch != model_epoch) begin
    model_fresh = 1'b1;
    model_epoch = time_epoch;
  end

  if (!settings.enable || hold[settings.ref_ring]) begin
    model_locked = 1'b0;
    expected_action = ACTION_NONE;
    return;
  end

  if (taken.epoch != time_epoch) begin
    model_discards++;
    expected_action = ACTION_DISCARD;
    return;
  end

  model_samples++;
  if (model_fresh) model_history.delete();
  model_fresh = 1'b0;
  model_history.push_front(saturate_offset(taken.offset));
  if (model_history.size() > 3) void'(model_history.pop_back());
  if (model_history.size() == 3) begin
    error = median_of(model_history[0], model_history[1], model_history[2]);
  end else begin
    error = model_history[0];
  end
  model_offset = error;
  magnitude = (error < 0) ? -error : error;

  if (settings.step_enable && magnitude > longint'(settings.step_threshold) * 256) begin
    model_steps++;
    model_integrator = 0;
    real_integrator = 0.0;
    real_rounds = 0;
    model_fresh = 1'b1;
    model_stepped = 1'b1;
    model_locked = 1'b0;
    expected_action = ACTION_STEP;
    expected_value = round_shift(error, OFFSET_FRAC_W);
    return;
  end

  limit = longint'(settings.clamp);
  if (limit > RateLimit) limit = RateLimit;
  proportional = round_shift(longint'(settings.kp_mantissa) * error, int'(settings.kp_shift));
  integral = round_shift(longint'(settings.ki_mantissa) * error, int'(settings.ki_shift));
  model_integrator = clamp(model_integrator + integral, limit);
  model_rate = clamp(proportional + model_integrator, RateLimit);
  model_stepped = 1'b0;
  model_locked = model_history.size() == 3 && proportional + model_integrator <= RateLimit &&
      proportional + model_integrator >= -RateLimit;

  real_proportional = real'(settings.kp_mantissa) * real'(error) / (2.0 ** settings.kp_shift);
  real_integrator = clamp_real(
      real_integrator + real'(settings.ki_mantissa) * real'(error) / (2.0 ** settings.ki_shift),
      real'(limit)
  );
  real_rate = clamp_real(real_proportional + real_integrator, real'(RateLimit));
  real_rounds++;

  expected_action = ACTION_RATE;
  expected_value  = model_rate;
endfunction

// Each update rounds the integrator term and the proportional term once, each
// by at most half a unit, and the clamps never widen a difference. The rate
// can therefore differ from the real loop by half a unit for its own
// proportional term plus half a unit per integrator update since the last clear.
function automatic real real_bound();
  return 0.5 + 0.5 * real'(real_rounds);
endfunction

// compare the servo's answer and status with the model
task automatic check_reply(input bit got_step, input longint got_step_ns, input bit got_rate,
                           input longint got_rate_value);
  real gap;
  case (expected_action)
    ACTION_NONE, ACTION_DISCARD: begin
      if (got_step || got_rate) fail("update for a sample that must be ignored or discarded");
    end
    ACTION_STEP: begin
      if (!got_step || got_rate) fail("step expected");
      else if (got_step_ns != expected_value)
        fail($sformatf("step of %0d ns, expected %0d", got_step_ns, expected_value));
    end
    ACTION_RATE: begin
      if (!got_rate || got_step) fail("rate update expected");
      else if (got_rate_value != expected_value)
        fail($sformatf("rate %0d, expected %0d", got_rate_value, expected_value));
      gap = real'(got_rate_value) - real_rate;
      if (gap < 0.0) gap = -gap;
      if (gap > real_gap_worst) real_gap_worst = gap;
      if (real_bound() > real_gap_bound_worst) real_gap_bound_worst = real_bound();
      if (gap > real_bound())
        fail($sformatf(
             "rate %0d is %.3f from the real loop, bound %.1f", got_rate_value, gap, real_bound()));
    end
    default: ;
  endcase
  if (longint'(status.samples) != model_samples)
    fail($sformatf("samples %0d, expected %0d", status.samples, model_samples));
  if (longint'(status.discards) != model_discards)
    fail($sformatf("discards %0d, expected %0d", status.discards, model_discards));
  if (longint'(status.steps) != model_steps)
    fail($sformatf("steps %0d, expected %0d", status.steps, model_steps));
  if (longint'(status.integrator) != model_integrator)
    fail($sformatf("integrator %0d, expected %0d", status.integrator, model_integrator));
  if (model_samples > 0 && longint'(status.offset) != model_offset)
    fail($sformatf("offset %0d, expected %0d", status.offset, model_offset));
  if (expected_action == ACTION_STEP || expected_action == ACTION_RATE) begin
    if (status.stepped != model_stepped)
      fail($sformatf("stepped %0d, expected %0d", status.stepped, model_stepped));
    if (status.locked != model_locked)
      fail($sformatf("locked %0d, expected %0d", status.locked, model_locked));
    if (model_locked) locked_updates++;
  end
  if (steps_seen != step_events)
    fail($sformatf("%0d step events for %0d steps", step_events, steps_seen));
endtask
