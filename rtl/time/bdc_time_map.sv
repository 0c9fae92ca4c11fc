module bdc_time_map #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type map_t = bdc_pkg::bdc_time_map_t,
    parameter int unsigned FIRST_SHIFT = 7,
    parameter int unsigned BASELINE_SHIFT = 14
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         domain_up,
    input  logic               [   bdc_pkg::COUNT_W-1:0] seen_count,
    input  bdc_pkg::bdc_time_t                           system_time,
    input  logic               [   bdc_pkg::EPOCH_W-1:0] epoch,
    input  logic                                         jump_next,
    // sum of the applied rate, and the skew that the rate adds
    input  logic               [bdc_pkg::RATE_SUM_W-1:0] rate_sum,
    input  logic signed        [    bdc_pkg::SKEW_W-1:0] rate_skew,
    output map_t                                         map
);

  localparam int unsigned HalfW = 32;
  localparam int unsigned CountW = bdc_pkg::COUNT_W;
  localparam int unsigned EpochW = bdc_pkg::EPOCH_W;
  localparam int unsigned SkewW = bdc_pkg::SKEW_W;
  localparam int unsigned RateSumW = bdc_pkg::RATE_SUM_W;
  localparam int unsigned Window = Cfg.map_window;
  localparam int unsigned IndexW = $clog2(Window + 1);
  localparam int unsigned WindowShift = $clog2(Window);
  localparam int unsigned BaselineWindows = (1 << BASELINE_SHIFT) / Window;
  localparam int unsigned BaselineW = $clog2(BaselineWindows);
  localparam int unsigned ShiftW = 4;

  // Residuals run in units of 2^-16 ns. The calibration is two core ticks of
  // synchronizer and capture delay plus 1/50 of a tick, the mean of the
  // earliest arrival over the 25 beat phases.
  localparam int unsigned ResidualShift = 16;
  localparam logic [18:0] Calibration = 19'd275797;
  localparam logic signed [HalfW-1:0] ResidualFloor = -(32'sd4 <<< ResidualShift);

  // arrival of a new count
  logic [CountW-1:0] seen_q;
  logic              seen_prev;
  logic              arrival;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q    <= '0;
      seen_prev <= 1'b0;
    end else begin
      seen_q    <= seen_count;
      seen_prev <= seen_q[0];
    end
  end

  assign arrival = domain_up && (seen_q[0] != seen_prev);

  // stage a, capture count and time
  logic                              a_valid;
  logic               [  CountW-1:0] a_count;
  bdc_pkg::bdc_time_t                a_time;
  logic               [  EpochW-1:0] a_epoch;
  logic               [RateSumW-1:0] a_rate_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      a_count <= '0;
      a_time <= '0;
      a_epoch <= '0;
      a_rate_sum <= '0;
    end else begin
      a_valid <= arrival;
      if (arrival) begin
        a_count <= seen_q;
        a_time <= system_time;
        a_epoch <= epoch;
        a_rate_sum <= rate_sum;
      end
    end
  end

  // stage b, sequence and window index
  logic                              tracking;
  logic               [  CountW-1:0] expected;
  logic               [  EpochW-1:0] last_epoch;
  logic               [  IndexW-1:0] index;
  logic                              a_in_sequence;
  logic                              a_first;

  logic                              b_valid;
  logic                              b_first;
  logic                              b_joined;
  logic               [  IndexW-1:0] b_index;
  logic               [  CountW-1:0] b_count;
  logic               [   HalfW-1:0] b_arrival;

  // full time of the window's first arrival, and a copy for publishing taken
  // at its last arrival, before the next window can overwrite it
  bdc_pkg::bdc_time_t                base_time;
  bdc_pkg::bdc_time_t                hold_time;
  logic               [RateSumW-1:0] base_rate_sum;
  logic               [RateSumW-1:0] hold_rate_sum;
  logic               [  EpochW-1:0] b_epoch;

  // An arrival out of sequence only restarts tracking. Its time is not a
  // count edge (a jump after a reset, or a step), so no window starts on it.
  assign a_in_sequence = tracking && (a_count == expected) && (a_epoch == last_epoch);
  assign a_first       = index == IndexW'(Window);

  logic rejoin;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking      <= 1'b0;
      expected      <= '0;
      last_epoch    <= '0;
      index         <= IndexW'(Window);
      rejoin        <= 1'b0;
      b_valid       <= 1'b0;
      b_first       <= 1'b0;
      b_joined      <= 1'b0;
      b_index       <= '0;
      b_count       <= '0;
      b_arrival     <= '0;
      base_time     <= '0;
      hold_time     <= '0;
      base_rate_sum <= '0;
      hold_rate_sum <= '0;
      b_epoch       <= '0;
    end else begin
      b_valid <= a_valid && a_in_sequence && domain_up;
      if (!domain_up) begin
        tracking <= 1'b0;
        index    <= IndexW'(Window);
        rejoin   <= 1'b0;
      end else if (a_valid) begin
        tracking   <= 1'b1;
        expected   <= a_count + 1'b1;
        last_epoch <= a_epoch;
        if (!a_in_sequence) begin
          index  <= IndexW'(Window);
          rejoin <= 1'b0;
        end else begin
          index   <= a_first ? IndexW'(1) : index + 1'b1;
          b_first <= a_first;
          b_index <= a_first ? IndexW'(1) : index + 1'b1;
          if (a_first) begin
            b_joined <= rejoin;
            rejoin   <= 1'b1;
          end
          b_count <= a_count;
          // arrivals are compared at the nominal rate, so a rate change in
          // the window does not bias the earliest
          b_arrival <= {a_time.ns[15:0], a_time.frac[HalfW-1:ResidualShift]} -
              a_rate_sum[RateSumW-1:ResidualShift];
          if (a_first) begin
            base_time <= a_time;
            base_rate_sum <= a_rate_sum;
          end
          if (index == IndexW'(Window - 1)) begin
            hold_time <= base_time;
            hold_rate_sum <= base_rate_sum;
          end
          b_epoch <= a_epoch;
        end
      end
    end
  end

  // stage c, period correction for the count offset
  logic signed [ SkewW-1:0] skew;
  logic signed [      11:0] skew_coarse;
  logic                     c_valid;
  logic                     c_first;
  logic                     c_joined;
  logic        [IndexW-1:0] c_index;
  logic signed [      18:0] c_product;
  logic        [CountW-1:0] c_count;
  logic        [ HalfW-1:0] c_arrival;
  logic        [EpochW-1:0] c_epoch;

  assign skew_coarse = 12'(skew >>> ResidualShift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid   <= 1'b0;
      c_first   <= 1'b0;
      c_joined  <= 1'b0;
      c_index   <= '0;
      c_product <= '0;
      c_count   <= '0;
      c_arrival <= '0;
      c_epoch   <= '0;
    end else begin
      c_valid <= b_valid && domain_up;
      if (b_valid) begin
        c_first   <= b_first;
        c_joined  <= b_joined;
        c_index   <= b_index;
        c_product <= 19'($signed({1'b0, b_index}) * skew_coarse);
        c_count   <= b_count;
        c_arrival <= b_arrival;
        c_epoch   <= b_epoch;
      end
    end
  end

  // stage d, delay to subtract from the arrival
  logic              d_valid;
  logic              d_first;
  logic              d_joined;
  logic              d_last;
  logic [ HalfW-1:0] d_delay;
  logic [ HalfW-1:0] d_arrival;
  logic [CountW-1:0] d_count;
  logic [EpochW-1:0] d_epoch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid   <= 1'b0;
      d_first   <= 1'b0;
      d_joined  <= 1'b0;
      d_last    <= 1'b0;
      d_delay   <= '0;
      d_arrival <= '0;
      d_count   <= '0;
      d_epoch   <= '0;
    end else begin
      d_valid <= c_valid && domain_up;
      if (c_valid) begin
        d_first   <= c_first;
        d_joined  <= c_joined;
        d_last    <= c_index == IndexW'(Window);
        d_delay   <= HalfW'({c_index, Calibration}) + HalfW'(c_product);
        d_arrival <= c_arrival;
        d_count   <= c_count;
        d_epoch   <= c_epoch;
      end
    end
  end

  // stage e, distance from the first arrival of the window
  logic [ HalfW-1:0] base_arrival;
  logic [ HalfW-1:0] base_delay;
  logic [CountW-1:0] base_count;
  logic              base_joined;
  logic [EpochW-1:0] base_epoch;

  logic [ HalfW-1:0] hold_delay;
  logic [CountW-1:0] hold_count;
  logic              hold_joined;
  logic [EpochW-1:0] hold_epoch;

  logic              e_valid;
  logic              e_first;
  logic              e_last;
  logic [ HalfW-1:0] e_arrival_step;
  logic [ HalfW-1:0] e_delay_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_arrival   <= '0;
      base_delay     <= '0;
      base_count     <= '0;
      base_joined    <= 1'b0;
      base_epoch     <= '0;
      hold_delay     <= '0;
      hold_count     <= '0;
      hold_joined    <= 1'b0;
      hold_epoch     <= '0;
      e_valid        <= 1'b0;
      e_first        <= 1'b0;
      e_last         <= 1'b0;
      e_arrival_step <= '0;
      e_delay_step   <= '0;
    end else begin
      e_valid <= d_valid && domain_up;
      if (d_valid) begin
        e_first <= d_first;
        e_last  <= d_last;
        if (d_first) begin
          base_arrival   <= d_arrival;
          base_delay     <= d_delay;
          base_count     <= d_count;
          base_joined    <= d_joined;
          base_epoch     <= d_epoch;
          e_arrival_step <= '0;
          e_delay_step   <= '0;
        end else begin
          e_arrival_step <= d_arrival - base_arrival;
          e_delay_step   <= d_delay - base_delay;
        end
        // the next window overwrites the base, so keep it for publishing
        if (d_last) begin
          hold_delay  <= base_delay;
          hold_count  <= base_count;
          hold_joined <= base_joined;
          hold_epoch  <= base_epoch;
        end
      end
    end
  end

  // stages f and g, earliest arrival of the window
  logic                    f_valid;
  logic                    f_first;
  logic                    f_last;
  logic signed [HalfW-1:0] f_residual;
  logic signed [HalfW-1:0] earliest;
  logic                    window_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_valid    <= 1'b0;
      f_first    <= 1'b0;
      f_last     <= 1'b0;
      f_residual <= '0;
    end else begin
      f_valid <= e_valid && domain_up;
      if (e_valid) begin
        f_first    <= e_first;
        f_last     <= e_last;
        f_residual <= $signed(e_arrival_step - e_delay_step);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      earliest    <= '0;
      window_done <= 1'b0;
    end else begin
      window_done <= f_valid && f_last && domain_up;
      if (f_valid) begin
        if (f_first || f_residual < earliest) begin
          earliest <= f_residual;
        end
      end
    end
  end

  // publish, one part of the time per stage
  logic                            h_valid;
  logic                            h_ok;
  logic               [ HalfW-1:0] h_delay;
  logic                            i_valid;
  logic                            i_ok;
  logic               [ HalfW-1:0] i_frac;
  logic                            i_borrow;
  logic               [      15:0] i_delay_ns;
  logic                            j_valid;
  logic                            j_ok;
  logic               [ HalfW-1:0] j_ns_lo;
  logic                            j_borrow;
  logic               [ HalfW-1:0] k_ns_hi;
  logic                            publish;
  logic                            publish_ok;

  logic                            map_valid;
  logic               [CountW-1:0] map_count;
  bdc_pkg::bdc_time_t              map_at;
  logic signed        [ SkewW-1:0] map_skew;
  logic signed        [ SkewW-1:0] map_skew_nominal;
  logic                            skew_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_valid    <= 1'b0;
      h_ok       <= 1'b0;
      h_delay    <= '0;
      i_valid    <= 1'b0;
      i_ok       <= 1'b0;
      i_frac     <= '0;
      i_borrow   <= 1'b0;
      i_delay_ns <= '0;
      j_valid    <= 1'b0;
      j_ok       <= 1'b0;
      j_ns_lo    <= '0;
      j_borrow   <= 1'b0;
    end else begin
      h_valid <= window_done && domain_up;
      h_ok <= earliest >= ResidualFloor;
      h_delay <= hold_delay - $unsigned(earliest);
      i_valid <= h_valid && domain_up;
      i_ok <= h_ok;
      {i_borrow, i_frac} <= {1'b0, hold_time.frac} - {1'b0, h_delay[15:0], 16'h0};
      i_delay_ns <= h_delay[HalfW-1:16];
      j_valid <= i_valid && domain_up;
      j_ok <= i_ok;
      {j_borrow, j_ns_lo} <= {1'b0, hold_time.ns[HalfW-1:0]} - {17'h0, i_delay_ns}
                             - (HalfW + 1)'(i_borrow);
    end
  end

  assign k_ns_hi    = hold_time.ns[2*HalfW-1:HalfW] - HalfW'(j_borrow);
  assign publish    = j_valid && domain_up;
  assign publish_ok = publish && j_ok && (hold_epoch == epoch) && !jump_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_valid        <= 1'b0;
      map_count        <= '0;
      map_at           <= '0;
      map_skew_nominal <= '0;
    end else if (!domain_up || jump_next) begin
      map_valid <= 1'b0;
    end else if (publish) begin
      map_valid        <= publish_ok && skew_valid;
      map_count        <= hold_count;
      map_at           <= {k_ns_hi, j_ns_lo, i_frac};
      map_skew_nominal <= skew;
    end
  end

  // The period is kept at the nominal rate, and the skew of the rate is added
  // on every cycle, so a rate change reaches the map at once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_skew <= '0;
    end else if (domain_up && !jump_next && publish) begin
      map_skew <= skew + rate_skew;
    end else begin
      map_skew <= map_skew_nominal + rate_skew;
    end
  end

  assign map.valid = map_valid;
  assign map.count = map_count;
  assign map.at    = map_at;
  assign map.skew  = map_skew;

  // Period over a baseline that doubles from 2^FIRST_SHIFT counts up to
  // 2^BASELINE_SHIFT counts on one anchor, so the map is usable soon after a
  // reset and reaches full accuracy later. At full length the anchor moves on.
  logic                baseline_run;
  logic [ BaselineW:0] baseline_windows;
  logic [ BaselineW:0] baseline_target;
  logic [  ShiftW-1:0] baseline_shift;
  logic                baseline_full;
  logic [   HalfW-1:0] anchor_frac;
  logic [   HalfW-1:0] anchor_ns;
  logic [RateSumW-1:0] anchor_rate_sum;
  logic                baseline_end;

  assign baseline_target = (BaselineW + 1)'(1) << (baseline_shift - ShiftW'(WindowShift));
  assign baseline_full = baseline_shift == ShiftW'(BASELINE_SHIFT);
  assign baseline_end    = publish_ok && hold_joined && baseline_run
                           && (baseline_windows + 1'b1 == baseline_target);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      baseline_run     <= 1'b0;
      baseline_windows <= '0;
      baseline_shift   <= ShiftW'(FIRST_SHIFT);
      anchor_frac      <= '0;
      anchor_ns        <= '0;
      anchor_rate_sum  <= '0;
    end else if (!domain_up) begin
      baseline_run   <= 1'b0;
      baseline_shift <= ShiftW'(FIRST_SHIFT);
    end else if (publish) begin
      if (!publish_ok) begin
        baseline_run <= 1'b0;
      end else if (!(hold_joined && baseline_run) || (baseline_end && baseline_full)) begin
        baseline_run     <= 1'b1;
        baseline_windows <= '0;
        anchor_frac      <= i_frac;
        anchor_ns        <= j_ns_lo;
        anchor_rate_sum  <= hold_rate_sum;
      end else begin
        baseline_windows <= baseline_windows + 1'b1;
        if (baseline_end) begin
          baseline_shift <= baseline_shift + 1'b1;
        end
      end
    end else if (jump_next) begin
      baseline_run <= 1'b0;
    end
  end

  localparam int unsigned SumHighW = RateSumW - HalfW;

  logic                       q1_valid;
  logic        [   HalfW-1:0] q1_frac;
  logic                       q1_borrow;
  logic        [   HalfW-1:0] q1_now_ns;
  logic        [   HalfW-1:0] q1_anchor_ns;
  logic        [   HalfW-1:0] q1_sum_lo;
  logic                       q1_sum_borrow;
  logic        [SumHighW-1:0] q1_sum_hi_now;
  logic        [SumHighW-1:0] q1_sum_hi_anchor;
  logic        [  ShiftW-1:0] q1_shift;
  logic                       q2_valid;
  logic        [   HalfW-1:0] q2_ns;
  logic        [   HalfW-1:0] q2_frac;
  logic                       q2_frac_borrow;
  logic signed [SumHighW-1:0] q2_sum_hi;
  logic        [  ShiftW-1:0] q2_shift;
  logic                       q3_valid;
  logic        [   HalfW-1:0] q3_ns;
  logic        [   HalfW-1:0] q3_frac;
  logic                       q3_round_carry;
  logic        [  ShiftW-1:0] q3_shift;
  logic                       q4_valid;
  logic        [ 2*HalfW-1:0] q4_deviation;
  logic        [  ShiftW-1:0] q4_shift;
  logic                       q5_valid;
  logic signed [ 2*HalfW-1:0] q5_skew;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q1_valid         <= 1'b0;
      q1_frac          <= '0;
      q1_borrow        <= 1'b0;
      q1_now_ns        <= '0;
      q1_anchor_ns     <= '0;
      q1_sum_lo        <= '0;
      q1_sum_borrow    <= 1'b0;
      q1_sum_hi_now    <= '0;
      q1_sum_hi_anchor <= '0;
      q1_shift         <= '0;
      q2_valid         <= 1'b0;
      q2_ns            <= '0;
      q2_frac          <= '0;
      q2_frac_borrow   <= 1'b0;
      q2_sum_hi        <= '0;
      q2_shift         <= '0;
      q3_valid         <= 1'b0;
      q3_ns            <= '0;
      q3_frac          <= '0;
      q3_round_carry   <= 1'b0;
      q3_shift         <= '0;
      q4_valid         <= 1'b0;
      q4_deviation     <= '0;
      q4_shift         <= '0;
      q5_valid         <= 1'b0;
      q5_skew          <= '0;
    end else begin
      q1_valid <= baseline_end;
      if (baseline_end) begin
        {q1_borrow, q1_frac} <= {1'b0, i_frac} - {1'b0, anchor_frac};
        q1_now_ns <= j_ns_lo;
        q1_anchor_ns <= anchor_ns;
        {q1_sum_borrow, q1_sum_lo} <= {1'b0, hold_rate_sum[HalfW-1:0]} -
            {1'b0, anchor_rate_sum[HalfW-1:0]};
        q1_sum_hi_now <= hold_rate_sum[RateSumW-1:HalfW];
        q1_sum_hi_anchor <= anchor_rate_sum[RateSumW-1:HalfW];
        q1_shift <= baseline_shift;
      end

      // the rate's share of the baseline is taken out
      q2_valid <= q1_valid && domain_up;
      q2_ns <= q1_now_ns - q1_anchor_ns - HalfW'(q1_borrow);
      {q2_frac_borrow, q2_frac} <= {1'b0, q1_frac} - {1'b0, q1_sum_lo};
      q2_sum_hi <= q1_sum_hi_now - q1_sum_hi_anchor - SumHighW'(q1_sum_borrow);
      q2_shift <= q1_shift;

      // half a unit of the result for rounding
      q3_valid <= q2_valid && domain_up;
      q3_ns <= q2_ns - HalfW'(q2_sum_hi) - HalfW'(q2_frac_borrow);
      {q3_round_carry, q3_frac} <= {1'b0, q2_frac} + ((HalfW + 1)'(1) << (q2_shift - 1'b1));
      q3_shift <= q2_shift;

      // less the nominal length of the baseline
      q4_valid <= q3_valid && domain_up;
      q4_deviation <= {
        q3_ns - (bdc_pkg::GMII_PERIOD_NS << q3_shift) + HalfW'(q3_round_carry), q3_frac
      };
      q4_shift <= q3_shift;

      q5_valid <= q4_valid && domain_up;
      q5_skew <= $signed(q4_deviation) >>> q4_shift;
    end
  end

  // the period deviation must fit the skew field
  logic [2*HalfW-SkewW:0] q5_top;
  logic                   q5_fits;

  assign q5_top  = q5_skew[2*HalfW-1:SkewW-1];
  assign q5_fits = (q5_top == '0) || (q5_top == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skew       <= '0;
      skew_valid <= 1'b0;
    end else if (!domain_up) begin
      skew       <= '0;
      skew_valid <= 1'b0;
    end else if (q5_valid) begin
      if (q5_fits) begin
        skew       <= q5_skew[SkewW-1:0];
        skew_valid <= 1'b1;
      end else begin
        skew_valid <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (Window >= 25 && (1 << WindowShift) == Window && Window <= (1 << FIRST_SHIFT)
            && FIRST_SHIFT <= BASELINE_SHIFT && BASELINE_SHIFT < 16)
    else $fatal(1, "bdc_time_map: map_window must be a power of two from 32 up to the baseline");
  end

  // a 125 MHz count cannot move on two core edges in a row
  assert property (@(posedge clk) disable iff (!rst_n) a_valid && tracking |=> !a_valid)
  else $error("bdc_time_map: count arrivals on consecutive cycles");

  // the first arrival of a window is its own reference
  assert property (@(posedge clk) disable iff (!rst_n) f_valid && f_first |-> f_residual == 0)
  else $error("bdc_time_map: first residual of a window is not zero");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(map_valid) |-> skew_valid && domain_up)
  else $error("bdc_time_map: map published before the period was measured");

  // successive joined windows are one window of counts apart
  assert property (@(posedge clk) disable iff (!rst_n) publish_ok && hold_joined && $past(
      map_valid
  ) && map_valid |=> map_count == $past(
      map_count
  ) + Window)
  else $error("bdc_time_map: joined windows are not one window apart");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(map_valid))
  else $error("bdc_time_map: unknown map valid");
`endif

endmodule
