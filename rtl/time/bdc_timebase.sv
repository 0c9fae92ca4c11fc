module bdc_timebase #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type ctrl_t = bdc_pkg::bdc_time_ctrl_t,
    parameter type map_t = bdc_pkg::bdc_time_map_t
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  ctrl_t                                     ctrl,
    output bdc_pkg::bdc_time_t                        system_time,
    output logic               [bdc_pkg::EPOCH_W-1:0] epoch,
    output logic signed        [ bdc_pkg::RATE_W-1:0] rate,
    input  logic                                      gmii_tx_clk,
    input  logic                                      gmii_tx_rst_n,
    output logic               [bdc_pkg::COUNT_W-1:0] gmii_tx_count,
    output map_t                                      tx_map,
    input  logic               [  bdc_pkg::PORTS-1:0] gmii_rx_clk,
    input  logic               [  bdc_pkg::PORTS-1:0] gmii_rx_rst_n,
    output logic               [bdc_pkg::COUNT_W-1:0] gmii_rx_count[bdc_pkg::PORTS],
    output map_t                                      rx_map       [bdc_pkg::PORTS]
);

  localparam int unsigned HalfW = 32;
  localparam int unsigned Domains = bdc_pkg::PORTS + 1;
  localparam logic [HalfW-1:0] TickNs = bdc_pkg::TICK_NS;
  localparam logic [HalfW-1:0] TickFrac = bdc_pkg::TICK_FRAC;
  localparam logic [3:0] Remainder = 4'(bdc_pkg::TICK_REMAINDER);
  localparam logic [3:0] Modulus = 4'(bdc_pkg::TICK_MODULUS);
  localparam logic signed [bdc_pkg::RATE_W-1:0] RateMax = bdc_pkg::RATE_LIMIT;
  localparam logic signed [bdc_pkg::RATE_W-1:0] RateMin = -bdc_pkg::RATE_LIMIT;

  // The parts start two ticks past zero, so the skewed parts agree from the
  // first edge and the published time leaves reset at exactly zero.
  localparam logic [HalfW-1:0] ResetFrac = 2 * TickFrac + HalfW'(2 * Remainder >= Modulus);
  localparam logic [3:0] ResetRemainder = (2 * Remainder) % Modulus;
  localparam logic [HalfW-1:0] ResetNsLo = TickNs;

  // command intake
  logic                     cmd0_load;
  logic                     cmd0_step;
  logic [bdc_pkg::NS_W-1:0] cmd0_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd0_load  <= 1'b0;
      cmd0_step  <= 1'b0;
      cmd0_value <= '0;
    end else begin
      cmd0_load <= ctrl.load;
      cmd0_step <= ctrl.step && !ctrl.load;
      if (ctrl.load) begin
        cmd0_value <= ctrl.load_ns;
      end else if (ctrl.step) begin
        cmd0_value <= ctrl.step_ns;
      end
    end
  end

  // nanosecond addend, low half then high half
  logic             cmd1_load;
  logic             cmd1_step;
  logic [HalfW-1:0] cmd1_add_lo;
  logic             cmd1_carry;
  logic [HalfW-1:0] cmd1_value_hi;
  logic [HalfW-1:0] cmd0_base_lo;
  logic [HalfW-1:0] cmd0_base_hi;

  assign cmd0_base_lo = (cmd0_load || cmd0_step) ? cmd0_value[HalfW-1:0] : '0;
  assign cmd0_base_hi = (cmd0_load || cmd0_step) ? cmd0_value[2*HalfW-1:HalfW] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd1_load     <= 1'b0;
      cmd1_step     <= 1'b0;
      cmd1_add_lo   <= TickNs;
      cmd1_carry    <= 1'b0;
      cmd1_value_hi <= '0;
    end else begin
      cmd1_load                 <= cmd0_load;
      cmd1_step                 <= cmd0_step;
      {cmd1_carry, cmd1_add_lo} <= {1'b0, cmd0_base_lo} + {1'b0, cmd0_load ? '0 : TickNs};
      cmd1_value_hi             <= cmd0_base_hi;
    end
  end

  logic             cmd2_load;
  logic             cmd2_step;
  logic [HalfW-1:0] cmd2_add_lo;
  logic [HalfW-1:0] cmd2_add_hi;
  logic             cmd3_load;
  logic             cmd3_step;
  logic [HalfW-1:0] cmd3_add_lo;
  logic [HalfW-1:0] cmd3_add_hi;
  logic             cmd4_load;
  logic             cmd4_step;
  logic [HalfW-1:0] cmd4_add_hi;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd2_load   <= 1'b0;
      cmd2_step   <= 1'b0;
      cmd2_add_lo <= TickNs;
      cmd2_add_hi <= '0;
      cmd3_load   <= 1'b0;
      cmd3_step   <= 1'b0;
      cmd3_add_lo <= TickNs;
      cmd3_add_hi <= '0;
      cmd4_load   <= 1'b0;
      cmd4_step   <= 1'b0;
      cmd4_add_hi <= '0;
    end else begin
      cmd2_load   <= cmd1_load;
      cmd2_step   <= cmd1_step;
      cmd2_add_lo <= cmd1_add_lo;
      cmd2_add_hi <= cmd1_value_hi + HalfW'(cmd1_carry);
      cmd3_load   <= cmd2_load;
      cmd3_step   <= cmd2_step;
      cmd3_add_lo <= cmd2_add_lo;
      cmd3_add_hi <= cmd2_add_hi;
      cmd4_load   <= cmd3_load;
      cmd4_step   <= cmd3_step;
      cmd4_add_hi <= cmd3_add_hi;
    end
  end

  // rate clamp and per-tick fraction increment
  logic signed [bdc_pkg::RATE_W-1:0] rate_request;
  logic        [          HalfW-1:0] increment;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_request <= '0;
      rate         <= '0;
      increment    <= TickFrac;
    end else begin
      if (ctrl.rate_valid) begin
        rate_request <= ctrl.rate;
      end
      if (rate_request > RateMax) begin
        rate <= RateMax;
      end else if (rate_request < RateMin) begin
        rate <= RateMin;
      end else begin
        rate <= rate_request;
      end
      increment <= TickFrac + $unsigned(rate);
    end
  end

  // Sum of the applied rate, in step with the published fraction, so the maps
  // can take the rate out of a span of system time. Only differences are
  // used, so it wraps and ignores steps and loads.
  localparam int unsigned RateSumW = bdc_pkg::RATE_SUM_W;

  logic signed [bdc_pkg::RATE_W-1:0] rate_applied;
  logic        [          HalfW-1:0] rate_sum_lo;
  logic                              rate_sum_carry;
  logic                              rate_sign;
  logic        [ RateSumW-HalfW-1:0] rate_sum_hi;
  logic        [          HalfW-1:0] rate_sum_lo_delay1;
  logic        [          HalfW-1:0] rate_sum_lo_delay2;
  logic        [ RateSumW-HalfW-1:0] rate_sum_hi_delay1;
  logic        [       RateSumW-1:0] rate_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_applied       <= '0;
      rate_sum_lo        <= '0;
      rate_sum_carry     <= 1'b0;
      rate_sign          <= 1'b0;
      rate_sum_hi        <= '0;
      rate_sum_lo_delay1 <= '0;
      rate_sum_lo_delay2 <= '0;
      rate_sum_hi_delay1 <= '0;
    end else begin
      rate_applied <= rate;
      {rate_sum_carry, rate_sum_lo} <= {1'b0, rate_sum_lo} + {1'b0, $unsigned(rate_applied)};
      rate_sign <= rate_applied[bdc_pkg::RATE_W-1];
      rate_sum_hi <= rate_sum_hi + {(RateSumW - HalfW) {rate_sign}} +
          (RateSumW - HalfW)'(rate_sum_carry);
      rate_sum_lo_delay1 <= rate_sum_lo;
      rate_sum_lo_delay2 <= rate_sum_lo_delay1;
      rate_sum_hi_delay1 <= rate_sum_hi;
    end
  end

  assign rate_sum = {rate_sum_hi_delay1, rate_sum_lo_delay2};

  // The period of a GMII clock in system time is its period at the nominal
  // rate times 1 + rate / (25/12 ns x 2^32), so the rate adds 96/25 of itself
  // to the skew. The factor is taken as 4 - 41/256, within 0.004 %.
  logic signed [          HalfW-1:0] skew_rate_40;
  logic signed [          HalfW-1:0] skew_rate_41;
  logic signed [          HalfW-1:0] skew_rate_part;
  logic signed [bdc_pkg::RATE_W-1:0] skew_rate_base [3];
  logic signed [bdc_pkg::SKEW_W-1:0] rate_skew;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skew_rate_40   <= '0;
      skew_rate_41   <= '0;
      skew_rate_part <= '0;
      skew_rate_base <= '{default: '0};
      rate_skew      <= '0;
    end else begin
      skew_rate_base[0] <= rate;
      skew_rate_base[1] <= skew_rate_base[0];
      skew_rate_base[2] <= skew_rate_base[1];
      skew_rate_40 <= (rate <<< 5) + (rate <<< 3);
      skew_rate_41 <= skew_rate_40 + skew_rate_base[0];
      // divide by 256, to nearest with ties to even
      skew_rate_part <= (skew_rate_41 + 32'sd127 + $signed({31'b0, skew_rate_41[8]})) >>> 8;
      rate_skew <= bdc_pkg::SKEW_W'((skew_rate_base[2] <<< 2) - skew_rate_part);
    end
  end

  // fraction with the modulo-12 remainder
  logic [HalfW-1:0] frac;
  logic             frac_carry;
  logic [      3:0] remainder;
  logic             remainder_wrap;

  assign remainder_wrap = (remainder + Remainder) >= Modulus;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frac       <= ResetFrac;
      frac_carry <= 1'b0;
      remainder  <= ResetRemainder;
    end else if (cmd2_load) begin
      frac       <= '0;
      frac_carry <= 1'b0;
      remainder  <= '0;
    end else begin
      {frac_carry, frac} <= {1'b0, frac} + {1'b0, increment} + (HalfW + 1)'(remainder_wrap);
      remainder <= remainder_wrap ? remainder + Remainder - Modulus : remainder + Remainder;
    end
  end

  // nanoseconds, one tick behind per part
  logic [HalfW-1:0] ns_lo;
  logic             ns_lo_carry;
  logic [HalfW-1:0] ns_hi;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ns_lo       <= ResetNsLo;
      ns_lo_carry <= 1'b0;
    end else if (cmd3_load) begin
      ns_lo       <= cmd3_add_lo;
      ns_lo_carry <= 1'b0;
    end else begin
      {ns_lo_carry, ns_lo} <= {1'b0, ns_lo} + {1'b0, cmd3_add_lo} + (HalfW + 1)'(frac_carry);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ns_hi <= '0;
    end else if (cmd4_load) begin
      ns_hi <= cmd4_add_hi;
    end else begin
      ns_hi <= ns_hi + cmd4_add_hi + HalfW'(ns_lo_carry);
    end
  end

  // realign the parts for every reader
  logic [HalfW-1:0] frac_delay1;
  logic [HalfW-1:0] frac_delay2;
  logic [HalfW-1:0] ns_lo_delay1;
  logic             jump_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frac_delay1  <= TickFrac;
      frac_delay2  <= '0;
      ns_lo_delay1 <= '0;
    end else begin
      frac_delay1  <= frac;
      frac_delay2  <= frac_delay1;
      ns_lo_delay1 <= ns_lo;
    end
  end

  assign system_time.ns = {ns_hi, ns_lo_delay1};
  assign system_time.frac = frac_delay2;

  // step epoch, counted when the step reaches the published time
  assign jump_next = cmd4_load || cmd4_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch <= '0;
    end else if (jump_next) begin
      epoch <= epoch + 1'b1;
    end
  end

  // gmii domains, transmit first
  logic                        domain_clk  [Domains];
  logic                        domain_rst_n[Domains];
  logic [bdc_pkg::COUNT_W-1:0] domain_count[Domains];
  map_t                        domain_map  [Domains];

  assign domain_clk[0]   = gmii_tx_clk;
  assign domain_rst_n[0] = gmii_tx_rst_n;
  assign gmii_tx_count   = domain_count[0];
  assign tx_map          = domain_map[0];

  for (genvar p = 0; p < bdc_pkg::PORTS; p++) begin : g_rx_port
    assign domain_clk[p+1]   = gmii_rx_clk[p];
    assign domain_rst_n[p+1] = gmii_rx_rst_n[p];
    assign gmii_rx_count[p]  = domain_count[p+1];
    assign rx_map[p]         = domain_map[p+1];
  end

  for (genvar d = 0; d < Domains; d++) begin : g_domain
    logic [bdc_pkg::COUNT_W-1:0] seen_count;
    logic                        domain_up;

    // the synchronizer forms its own gray register from the binary count
    /* verilator lint_off PINCONNECTEMPTY */
    bdc_gmii_counter u_counter (
        .clk  (domain_clk[d]),
        .rst_n(domain_rst_n[d]),
        .count(domain_count[d]),
        .gray ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // the map calibration counts on exactly two synchronizer stages
    bdc_sync_gray #(
        .WIDTH (bdc_pkg::COUNT_W),
        .STAGES(2)
    ) u_count_sync (
        .src_clk  (domain_clk[d]),
        .src_rst_n(domain_rst_n[d]),
        .src_count(domain_count[d]),
        .dst_clk  (clk),
        .dst_rst_n(rst_n),
        .dst_count(seen_count)
    );

    bdc_sync_bit u_up_sync (
        .clk     (clk),
        .rst_n   (rst_n),
        .async_in(domain_rst_n[d]),
        .sync_out(domain_up)
    );

    bdc_time_map #(
        .Cfg  (Cfg),
        .map_t(map_t)
    ) u_map (
        .clk        (clk),
        .rst_n      (rst_n),
        .domain_up  (domain_up),
        .seen_count (seen_count),
        .system_time(system_time),
        .epoch      (epoch),
        .jump_next  (jump_next),
        .rate_sum   (rate_sum),
        .rate_skew  (rate_skew),
        .map        (domain_map[d])
    );
  end

`ifndef SYNTHESIS
  localparam int unsigned TimeW = bdc_pkg::NS_W + bdc_pkg::FRAC_W;
  localparam logic [TimeW-1:0] TickUnits = {bdc_pkg::NS_W'(bdc_pkg::TICK_NS), TickFrac};
  localparam logic [TimeW-1:0] RateUnits = TimeW'(bdc_pkg::RATE_LIMIT);
  // three nominal ticks make exactly 6.25 ns
  localparam logic [TimeW-1:0] ThreeTickUnits = {bdc_pkg::NS_W'(6), 32'h4000_0000};

  logic [TimeW-1:0] time_units;
  logic [TimeW-1:0] time_past    [3];
  logic [      4:0] nominal_past;
  logic [      2:0] jump_past;
  logic [      4:0] run_past;
  logic [TimeW-1:0] time_delta;
  logic [TimeW-1:0] time_delta3;

  assign time_units = {system_time.ns, system_time.frac};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_past    <= '{default: '0};
      nominal_past <= '0;
      jump_past    <= '0;
      run_past     <= '0;
    end else begin
      time_past    <= '{time_units, time_past[0], time_past[1]};
      nominal_past <= {nominal_past[3:0], increment == TickFrac};
      jump_past    <= {jump_past[1:0], jump_next};
      run_past     <= {run_past[3:0], 1'b1};
    end
  end

  assign time_delta  = time_units - time_past[0];
  assign time_delta3 = time_units - time_past[2];

  assert property (@(posedge clk) disable iff (!rst_n)
                   run_past[4] && (&nominal_past[4:2]) && jump_past == '0
                   |-> time_delta3 == ThreeTickUnits)
  else $error("bdc_timebase: three nominal ticks did not make 6.25 ns");

  assert property (@(posedge clk) disable iff (!rst_n)
                   run_past[2] && nominal_past[2] && !jump_past[0]
                   |-> time_delta == TickUnits || time_delta == TickUnits + 1'b1)
  else $error("bdc_timebase: nominal tick is not 25/12 ns");

  // never backward and never faster than the rate limit allows
  assert property (@(posedge clk) disable iff (!rst_n)
                   run_past[0] && !jump_past[0]
                   |-> time_delta >= TickUnits - RateUnits && time_delta <= TickUnits + RateUnits + 1'b1)
  else $error("bdc_timebase: time moved outside one tick at the rate limit");

  assert property (@(posedge clk) disable iff (!rst_n) rate >= RateMin && rate <= RateMax)
  else $error("bdc_timebase: rate outside its limit");

  assert property (@(posedge clk) disable iff (!rst_n) run_past[0] |-> (epoch != $past(
      epoch
  )) == jump_past[0])
  else $error("bdc_timebase: epoch moved without a step or load");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(system_time))
  else $error("bdc_timebase: unknown time");
`endif

endmodule
