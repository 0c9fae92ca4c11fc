module bdc_servo #(
    parameter type sample_t = bdc_pkg::bdc_servo_sample_t,
    parameter type settings_t = bdc_pkg::bdc_servo_ctrl_t,
    parameter type status_t = bdc_pkg::bdc_servo_status_t,
    parameter type ctrl_t = bdc_pkg::bdc_time_ctrl_t
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  settings_t                        settings,
    input  logic      [  bdc_pkg::RINGS-1:0] sample_valid,
    input  sample_t                          sample      [bdc_pkg::RINGS],
    input  logic      [  bdc_pkg::RINGS-1:0] cycle_end,
    input  logic      [  bdc_pkg::RINGS-1:0] hold,
    input  logic      [bdc_pkg::EPOCH_W-1:0] epoch,
    output ctrl_t                            time_ctrl,
    output status_t                          status
);

  localparam int unsigned OffsetW = 32;
  localparam int unsigned FracW = bdc_pkg::OFFSET_FRAC_W;
  localparam int unsigned SampleW = bdc_pkg::SAMPLE_W;
  localparam int unsigned RateW = bdc_pkg::RATE_W;
  localparam int unsigned HalfW = 16;
  localparam int unsigned ProductW = OffsetW + HalfW;
  localparam int unsigned ShiftW = 64;
  localparam int unsigned TermW = 28;
  localparam int unsigned WholeW = OffsetW - FracW;
  localparam int unsigned StepW = WholeW + 1;
  localparam logic signed [RateW-1:0] RateMax = bdc_pkg::RATE_LIMIT;
  localparam logic signed [RateW-1:0] RateMin = -bdc_pkg::RATE_LIMIT;
  localparam logic signed [OffsetW-1:0] OffsetMax = {1'b0, {(OffsetW - 1) {1'b1}}};
  localparam logic signed [OffsetW-1:0] OffsetMin = {1'b1, {(OffsetW - 1) {1'b0}}};
  localparam logic [1:0] HistoryFull = 2'd3;

  typedef logic signed [OffsetW-1:0] offset_t;
  typedef logic signed [RateW-1:0] rate_t;

  // reference ring selection
  logic    ref_valid;
  sample_t ref_sample;
  logic    ref_cycle_end;
  logic    ref_hold;

  assign ref_valid     = sample_valid[settings.ref_ring];
  assign ref_sample    = sample[settings.ref_ring];
  assign ref_cycle_end = cycle_end[settings.ref_ring];
  assign ref_hold      = hold[settings.ref_ring];

  // intake, one update at a time
  logic                               busy;
  logic                               take;
  logic                               in_valid;
  logic signed [         SampleW-1:0] in_offset;
  logic        [bdc_pkg::EPOCH_W-1:0] in_epoch;
  logic                               step_pending;

  // gains and limits, sampled with the sample
  logic                               use_step;
  logic        [                15:0] kp_mantissa;
  logic        [                 5:0] kp_shift;
  logic        [                15:0] ki_mantissa;
  logic        [                 5:0] ki_shift;
  logic        [                31:0] threshold;
  rate_t                              limit;
  rate_t                              limit_low;

  assign take = settings.enable && ref_valid && !ref_hold && !busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid    <= 1'b0;
      in_offset   <= '0;
      in_epoch    <= '0;
      use_step    <= 1'b0;
      kp_mantissa <= '0;
      kp_shift    <= '0;
      ki_mantissa <= '0;
      ki_shift    <= '0;
      threshold   <= '0;
      limit       <= '0;
      limit_low   <= '0;
    end else begin
      in_valid  <= take;
      limit_low <= -limit;
      if (take) begin
        in_offset   <= ref_sample.offset;
        in_epoch    <= ref_sample.epoch;
        use_step    <= settings.step_enable;
        kp_mantissa <= settings.kp_mantissa;
        kp_shift    <= settings.kp_shift;
        ki_mantissa <= settings.ki_mantissa;
        ki_shift    <= settings.ki_shift;
        threshold   <= settings.step_threshold;
        limit       <= (settings.clamp > $unsigned(RateMax)) ? RateMax : rate_t'(settings.clamp);
      end
    end
  end

  // epoch rule and saturation to 32 bits
  logic    accepted;
  logic    discarded;
  offset_t saturated;
  logic    in_range;

  assign accepted = in_valid && in_epoch == epoch && !step_pending;
  assign discarded = in_valid && !accepted;
  assign in_range = in_offset[SampleW-1:OffsetW-1] == '0 || in_offset[SampleW-1:OffsetW-1] == '1;
  assign saturated = in_range ? in_offset[OffsetW-1:0] : (in_offset[SampleW-1] ? OffsetMin : OffsetMax);

  // history restarts
  logic                        ref_ring_q;
  logic [bdc_pkg::EPOCH_W-1:0] epoch_q;
  logic                        epoch_moved;
  logic                        restart;
  logic                        fresh;
  logic                        step_out;

  assign epoch_moved = epoch != epoch_q;
  assign restart = epoch_moved || step_out || ref_hold || !settings.enable ||
      settings.ref_ring != ref_ring_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_ring_q   <= 1'b0;
      epoch_q      <= '0;
      fresh        <= 1'b1;
      step_pending <= 1'b0;
    end else begin
      ref_ring_q <= settings.ref_ring;
      epoch_q    <= epoch;
      if (restart) begin
        fresh <= 1'b1;
      end else if (accepted) begin
        fresh <= 1'b0;
      end
      if (step_out) begin
        step_pending <= 1'b1;
      end else if (epoch_moved) begin
        step_pending <= 1'b0;
      end
    end
  end

  // median history, newest first
  offset_t    history [3];
  logic [1:0] depth;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= '{default: '0};
      depth   <= '0;
    end else if (accepted) begin
      history <= '{saturated, history[0], history[1]};
      if (fresh) begin
        depth <= 2'd1;
      end else if (depth != HistoryFull) begin
        depth <= depth + 1'b1;
      end
    end
  end

  // median of three, compares then select
  logic compare_valid;
  logic median_valid;
  logic order01;
  logic order12;
  logic order02;
  logic settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid <= 1'b0;
      median_valid  <= 1'b0;
      order01       <= 1'b0;
      order12       <= 1'b0;
      order02       <= 1'b0;
      settled       <= 1'b0;
    end else begin
      compare_valid <= accepted;
      median_valid  <= compare_valid;
      order01       <= history[0] >= history[1];
      order12       <= history[1] >= history[2];
      order02       <= history[0] >= history[2];
      settled       <= depth == HistoryFull;
    end
  end

  logic    error_valid;
  offset_t error;
  offset_t median;

  always_comb begin
    if (!settled) begin
      median = history[0];
    end else if (order01 == order12) begin
      median = history[1];
    end else if (order01 != order02) begin
      median = history[0];
    end else begin
      median = history[2];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_valid <= 1'b0;
      error       <= '0;
    end else begin
      error_valid <= median_valid;
      if (median_valid) begin
        error <= median;
      end
    end
  end

  // magnitude and whole nanoseconds for a step
  logic                      magnitude_valid;
  logic        [OffsetW-1:0] magnitude;
  logic                      negative;
  logic signed [  StepW-1:0] step_whole;
  logic signed [  StepW-1:0] error_floor;
  logic        [  FracW-1:0] error_rest;
  logic                      step_round_up;

  assign error_floor = {error[OffsetW-1], error[OffsetW-1:FracW]};
  assign error_rest = error[FracW-1:0];
  assign step_round_up = error_rest[FracW-1] && (error_rest[FracW-2:0] != '0 || error_floor[0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      magnitude_valid <= 1'b0;
      magnitude       <= '0;
      negative        <= 1'b0;
      step_whole      <= '0;
    end else begin
      magnitude_valid <= error_valid;
      if (error_valid) begin
        magnitude  <= error[OffsetW-1] ? -error : error;
        negative   <= error[OffsetW-1];
        step_whole <= error_floor + StepW'(step_round_up);
      end
    end
  end

  // step decision
  logic decide_valid;
  logic over;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_valid <= 1'b0;
      over         <= 1'b0;
    end else begin
      decide_valid <= magnitude_valid;
      over         <= threshold[31:WholeW] == '0 && magnitude > {threshold[WholeW-1:0], FracW'(0)};
    end
  end

  logic step_now;
  logic loop_now;

  assign step_now = decide_valid && use_step && over;
  assign loop_now = decide_valid && !(use_step && over);
  assign step_out = step_now;

  // shared 16x16 multiplier: P low, P high, I low, I high
  logic [      1:0] multiply_index;
  logic             multiply_run;
  logic [HalfW-1:0] multiply_a;
  logic [HalfW-1:0] multiply_b;
  logic [     31:0] product;
  logic             product_valid;
  logic             product_high;
  logic             product_integral;

  assign multiply_a = multiply_index[0] ? magnitude[OffsetW-1:HalfW] : magnitude[HalfW-1:0];
  assign multiply_b = multiply_index[1] ? ki_mantissa : kp_mantissa;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      multiply_index   <= '0;
      multiply_run     <= 1'b0;
      product          <= '0;
      product_valid    <= 1'b0;
      product_high     <= 1'b0;
      product_integral <= 1'b0;
    end else begin
      if (loop_now) begin
        multiply_run   <= 1'b1;
        multiply_index <= '0;
      end else if (multiply_run) begin
        multiply_run   <= multiply_index != 2'd3;
        multiply_index <= multiply_index + 1'b1;
      end
      product_valid    <= multiply_run;
      product_high     <= multiply_index[0];
      product_integral <= multiply_index[1];
      if (multiply_run) begin
        product <= multiply_a * multiply_b;
      end
    end
  end

  // join the halves into a 48-bit product
  logic [        31:0] product_low;
  logic                wide_valid;
  logic                wide_integral;
  logic [ProductW-1:0] wide;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_low   <= '0;
      wide_valid    <= 1'b0;
      wide_integral <= 1'b0;
      wide          <= '0;
    end else begin
      wide_valid <= product_valid && product_high;
      if (product_valid && !product_high) begin
        product_low <= product;
      end
      if (product_valid && product_high) begin
        wide_integral <= product_integral;
        wide          <= {product + 32'(product_low[31:HalfW]), product_low[HalfW-1:0]};
      end
    end
  end

  // right shift with guard and sticky bits
  logic [       5:0] shift;
  logic [       5:0] guard_index;
  logic [ShiftW-1:0] wide_extended;
  logic              shifted_valid;
  logic              shifted_integral;
  logic [ShiftW-1:0] shifted;
  logic              guard;
  logic              sticky;

  assign shift         = wide_integral ? ki_shift : kp_shift;
  assign guard_index   = shift - 1'b1;
  assign wide_extended = ShiftW'(wide);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shifted_valid    <= 1'b0;
      shifted_integral <= 1'b0;
      shifted          <= '0;
      guard            <= 1'b0;
      sticky           <= 1'b0;
    end else begin
      shifted_valid <= wide_valid;
      if (wide_valid) begin
        shifted_integral <= wide_integral;
        shifted <= wide_extended >> shift;
        guard <= shift != '0 && wide_extended[guard_index];
        sticky <= shift > 6'd1 && (wide_extended & ~({ShiftW{1'b1}} << guard_index)) != '0;
      end
    end
  end

  // round to nearest even, saturate far past any clamp
  logic           rounded_valid;
  logic           rounded_integral;
  logic [TermW:0] rounded;
  logic           round_up;
  logic           too_large;

  assign round_up  = guard && (sticky || shifted[0]);
  assign too_large = shifted[ShiftW-1:TermW] != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rounded_valid    <= 1'b0;
      rounded_integral <= 1'b0;
      rounded          <= '0;
    end else begin
      rounded_valid <= shifted_valid;
      if (shifted_valid) begin
        rounded_integral <= shifted_integral;
        rounded <= too_large ? {1'b1, TermW'(0)} : (TermW + 1)'(shifted[TermW-1:0]) + (TermW + 1)'(round_up);
      end
    end
  end

  // signed terms
  rate_t proportional;
  rate_t integral_term;
  logic  integral_term_valid;
  rate_t rounded_signed;

  assign rounded_signed = negative ? -rate_t'(rounded) : rate_t'(rounded);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proportional        <= '0;
      integral_term       <= '0;
      integral_term_valid <= 1'b0;
    end else begin
      integral_term_valid <= rounded_valid && rounded_integral;
      if (rounded_valid && !rounded_integral) begin
        proportional <= rounded_signed;
      end
      if (rounded_valid && rounded_integral) begin
        integral_term <= rounded_signed;
      end
    end
  end

  // integrator with its clamp
  rate_t integrator;
  rate_t integrator_sum;
  logic  integrator_sum_valid;
  logic  integrator_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integrator_sum       <= '0;
      integrator_sum_valid <= 1'b0;
      integrator_valid     <= 1'b0;
      integrator           <= '0;
    end else begin
      integrator_sum_valid <= integral_term_valid;
      integrator_valid     <= integrator_sum_valid;
      if (integral_term_valid) begin
        integrator_sum <= integrator + integral_term;
      end
      if (step_now) begin
        integrator <= '0;
      end else if (integrator_sum_valid) begin
        if (integrator_sum > limit) begin
          integrator <= limit;
        end else if (integrator_sum < limit_low) begin
          integrator <= limit_low;
        end else begin
          integrator <= integrator_sum;
        end
      end
    end
  end

  // rate with the time base limit
  rate_t rate_sum;
  logic  rate_sum_valid;
  rate_t rate;
  logic  rate_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_sum       <= '0;
      rate_sum_valid <= 1'b0;
      rate           <= '0;
      rate_out       <= 1'b0;
    end else begin
      rate_sum_valid <= integrator_valid;
      rate_out       <= rate_sum_valid;
      if (integrator_valid) begin
        rate_sum <= proportional + integrator;
      end
      if (rate_sum_valid) begin
        if (rate_sum > RateMax) begin
          rate <= RateMax;
        end else if (rate_sum < RateMin) begin
          rate <= RateMin;
        end else begin
          rate <= rate_sum;
        end
      end
    end
  end

  // commands to the time base
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_ctrl <= '0;
    end else begin
      time_ctrl.step       <= step_now;
      time_ctrl.rate_valid <= rate_out;
      time_ctrl.rate       <= rate;
      time_ctrl.load       <= 1'b0;
      time_ctrl.load_ns    <= '0;
      if (step_now) begin
        time_ctrl.step_ns <= bdc_pkg::NS_W'(step_whole);
      end
    end
  end

  // one update in flight, from intake to its command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else if (take) begin
      busy <= 1'b1;
    end else if (discarded || step_now || rate_out) begin
      busy <= 1'b0;
    end
  end

  // missed cycles of the reference ring
  logic       heard;
  logic [7:0] missed;
  logic       starved;
  logic       holding;
  logic       holding_q;
  logic       holding_past;
  logic [7:0] hold_cycles;

  assign hold_cycles = (settings.hold_cycles == '0) ? 8'd1 : settings.hold_cycles;
  assign starved = missed >= hold_cycles;
  assign holding = settings.enable && (ref_hold || starved);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heard        <= 1'b0;
      missed       <= '0;
      holding_q    <= 1'b0;
      holding_past <= 1'b0;
    end else begin
      holding_q    <= holding;
      holding_past <= holding_q;
      if (!settings.enable || settings.ref_ring != ref_ring_q) begin
        heard  <= 1'b0;
        missed <= '0;
      end else if (ref_cycle_end) begin
        heard <= 1'b0;
        if (heard || ref_valid) begin
          missed <= '0;
        end else if (missed != '1) begin
          missed <= missed + 1'b1;
        end
      end else if (ref_valid) begin
        heard <= 1'b1;
      end
    end
  end

  // status
  logic           running;
  logic           settling;
  logic           locked;
  logic           stepped;
  logic    [31:0] samples;
  logic    [31:0] discards;
  logic    [31:0] steps;
  offset_t        last_offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running     <= 1'b0;
      settling    <= 1'b0;
      locked      <= 1'b0;
      stepped     <= 1'b0;
      samples     <= '0;
      discards    <= '0;
      steps       <= '0;
      last_offset <= '0;
    end else begin
      if (!settings.enable) begin
        running <= 1'b0;
      end else if (accepted) begin
        running <= 1'b1;
      end
      settling <= settings.enable && (fresh || depth != HistoryFull);
      if (!settings.enable || holding || step_now) begin
        locked <= 1'b0;
      end else if (rate_sum_valid) begin
        locked <= !fresh && depth == HistoryFull && rate_sum <= RateMax && rate_sum >= RateMin;
      end
      if (step_now) begin
        stepped <= 1'b1;
      end else if (rate_out) begin
        stepped <= 1'b0;
      end
      if (accepted) begin
        samples <= samples + 1'b1;
      end
      if (discarded) begin
        discards <= discards + 1'b1;
      end
      if (step_now) begin
        steps <= steps + 1'b1;
      end
      if (error_valid) begin
        last_offset <= error;
      end
    end
  end

  always_comb begin
    status            = '0;
    status.running    = running;
    status.holding    = holding_q;
    status.settling   = settling;
    status.locked     = locked;
    status.stepped    = stepped;
    status.step_event = time_ctrl.step;
    status.hold_event = holding_q && !holding_past;
    status.offset     = last_offset;
    status.integrator = integrator;
    status.rate       = time_ctrl.rate;
    status.samples    = samples;
    status.discards   = discards;
    status.steps      = steps;
  end

`ifndef SYNTHESIS
  localparam int Latency = 20;

  // updates owed: one per accepted sample, none for a discarded one
  int owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed <= 0;
    end else begin
      owed <= owed + int'(accepted) - int'(time_ctrl.step) - int'(time_ctrl.rate_valid);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) owed == 0 || owed == 1)
  else $error("bdc_servo: update without its sample, or two samples in flight");

  assert property (@(posedge clk) disable iff (!rst_n) accepted |-> ##[1:Latency]
                   (time_ctrl.step || time_ctrl.rate_valid))
  else $error("bdc_servo: accepted sample gave no update");

  assert property (@(posedge clk) disable iff (!rst_n) !(time_ctrl.step && time_ctrl.rate_valid))
  else $error("bdc_servo: step and rate change in one update");

  assert property (@(posedge clk) disable iff (!rst_n)
                   time_ctrl.rate >= RateMin && time_ctrl.rate <= RateMax)
  else $error("bdc_servo: rate outside the limit");

  assert property (@(posedge clk) disable iff (!rst_n)
                   integrator >= RateMin && integrator <= RateMax)
  else $error("bdc_servo: integrator past the rate limit");

  assert property (@(posedge clk) disable iff (!rst_n) integrator_valid |->
                   integrator >= -limit && integrator <= limit)
  else $error("bdc_servo: integrator outside its clamp");

  // epoch rule: after a step, nothing is taken until the time base shows a
  // new epoch, and then only samples of that epoch
  logic [bdc_pkg::EPOCH_W-1:0] stepped_from;
  logic                        awaiting_epoch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awaiting_epoch <= 1'b0;
      stepped_from   <= '0;
    end else if (time_ctrl.step) begin
      awaiting_epoch <= 1'b1;
      stepped_from   <= epoch;
    end else if (epoch != stepped_from) begin
      awaiting_epoch <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) accepted |->
                   !awaiting_epoch && in_epoch == epoch)
  else $error("bdc_servo: sample taken across a step");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(time_ctrl))
  else $error("bdc_servo: unknown command");
`endif

endmodule
