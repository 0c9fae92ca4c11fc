// free-running oscillator with linear frequency wander, times a rate
// correction; times are real nanoseconds
class bdc_node_clock;

  localparam real WANDER_STEP_NS = 1.0e6;

  local real             anchor_time;
  local real             anchor_local;
  local real             anchor_ppm;
  local real             slope;
  local real             step_end;
  local real             correction;
  local bdc_model_random random;
  real                   ppm_limit;
  real                   wander_ppm_per_s;

  function new(real local_start, real ppm, real wander, real limit, bdc_model_random source);
    random = source;
    ppm_limit = limit;
    wander_ppm_per_s = wander;
    anchor_time = 0.0;
    anchor_local = local_start;
    anchor_ppm = ppm;
    step_end = 0.0;
    draw_slope();
  endfunction

  local function void draw_slope();
    slope = random.between(-wander_ppm_per_s, wander_ppm_per_s) * 1.0e-9;
    if (anchor_ppm > ppm_limit && slope > 0.0) slope = -slope;
    if (anchor_ppm < -ppm_limit && slope < 0.0) slope = -slope;
    step_end = step_end + WANDER_STEP_NS;
  endfunction

  local function void integrate(real upto);
    real span;
    span = upto - anchor_time;
    anchor_local = anchor_local + span * (1.0 + correction) * (1.0 + 1.0e-6 * (anchor_ppm + 0.5 * slope * span));
    anchor_ppm = anchor_ppm + slope * span;
    anchor_time = upto;
  endfunction

  local function void advance(real upto);
    while (upto > step_end) begin
      integrate(step_end);
      draw_slope();
    end
    integrate(upto);
  endfunction

  function real local_at(real at);
    if (at < anchor_time) return anchor_local + (at - anchor_time) * (1.0 + correction) * (1.0 + 1.0e-6 * anchor_ppm);
    advance(at);
    return anchor_local;
  endfunction

  // a change dated before the last evaluation takes effect from that evaluation
  function void set_correction(real value, real at);
    if (at > anchor_time) advance(at);
    correction = value;
  endfunction

  function real get_correction();
    return correction;
  endfunction

  function real ppm_at(real at);
    void'(local_at(at));
    return anchor_ppm;
  endfunction

  // frequency error against true time, oscillator and correction together
  function real rate_error_at(real at);
    return (1.0 + correction) * (1.0 + 1.0e-6 * ppm_at(at)) - 1.0;
  endfunction

  function void step_local(real amount);
    anchor_local = anchor_local + amount;
  endfunction

endclass
