module bdc_async_fifo_tb;

  localparam int unsigned Agents = 5;
  localparam realtime RunTime = 400_000.0;
  localparam realtime DrainTime = 2_000.0;

  int   seed;
  logic stop;
  int   transfers         [Agents];
  int   side_resets       [Agents];
  int   short_resets      [Agents];
  int   first_cycle_writes[Agents];
  int   flush_checks      [Agents];
  int   normal_checks     [Agents];
  int   lost_words        [Agents];
  int   errors            [Agents];
  logic drained           [Agents];

  `define BDC_ASYNC_FIFO_AGENT_PORTS(INDEX) \
      .seed(seed), \
      .stop(stop), \
      .transfers(transfers[INDEX]), \
      .side_resets(side_resets[INDEX]), \
      .short_resets(short_resets[INDEX]), \
      .first_cycle_writes(first_cycle_writes[INDEX]), \
      .flush_checks(flush_checks[INDEX]), \
      .normal_checks(normal_checks[INDEX]), \
      .lost_words(lost_words[INDEX]), \
      .errors(errors[INDEX]), \
      .drained(drained[INDEX])

  // receive side into the core at 125 and 480 MHz
  bdc_async_fifo_agent #(
      .DEPTH(16),
      .WIDTH(10),
      .WR_HALF_PERIOD(4.0),
      .RD_HALF_PERIOD(25.0 / 24.0),
      .STREAM(0)
  ) u_into_core (
      `BDC_ASYNC_FIFO_AGENT_PORTS(0)
  );

  // core into the transmit side
  bdc_async_fifo_agent #(
      .DEPTH(8),
      .WIDTH(36),
      .WR_HALF_PERIOD(25.0 / 24.0),
      .RD_HALF_PERIOD(4.0),
      .STREAM(1)
  ) u_out_of_core (
      `BDC_ASYNC_FIFO_AGENT_PORTS(1)
  );

  // near-equal clocks
  bdc_async_fifo_agent #(
      .DEPTH(4),
      .WIDTH(8),
      .WR_HALF_PERIOD(4.0),
      .RD_HALF_PERIOD(4.05),
      .STREAM(2)
  ) u_near_equal (
      `BDC_ASYNC_FIFO_AGENT_PORTS(2)
  );

  // clock ratios drawn from the seed, one with three synchronizer stages
  bdc_async_fifo_agent #(
      .DEPTH(8),
      .WIDTH(16),
      .WR_HALF_PERIOD(0.0),
      .RD_HALF_PERIOD(0.0),
      .STREAM(3)
  ) u_random (
      `BDC_ASYNC_FIFO_AGENT_PORTS(3)
  );

  bdc_async_fifo_agent #(
      .DEPTH(4),
      .WIDTH(12),
      .STAGES(3),
      .WR_HALF_PERIOD(0.0),
      .RD_HALF_PERIOD(0.0),
      .STREAM(4)
  ) u_random_stages (
      `BDC_ASYNC_FIFO_AGENT_PORTS(4)
  );

  `undef BDC_ASYNC_FIFO_AGENT_PORTS

  initial begin
    int unsigned failures;
    int unsigned total;
    stop = 1'b0;
    seed = 0;
    begin
      int value;
      if (!$value$plusargs("seed=%d", value)) value = 1;
      seed = value;
    end
    #(RunTime);
    stop = 1'b1;
    #(DrainTime);

    failures = 0;
    total = 0;
    $display("bdc_async_fifo_tb: clocks %0.4f/%0.4f ns and %0.4f/%0.4f ns for the drawn agents",
             2.0 * u_random.wr_half, 2.0 * u_random.rd_half, 2.0 * u_random_stages.wr_half,
             2.0 * u_random_stages.rd_half);
    for (int i = 0; i < Agents; i++) begin
      $display(
          "bdc_async_fifo_tb: agent %0d transfers %0d resets %0d short %0d first-cycle writes %0d flush checks %0d normal checks %0d lost %0d errors %0d",
          i, transfers[i], side_resets[i], short_resets[i], first_cycle_writes[i], flush_checks[i],
          normal_checks[i], lost_words[i], errors[i]);
      total += transfers[i];
      failures += errors[i];
      if (transfers[i] < 1000 || side_resets[i] < 20 || short_resets[i] < 3
          || first_cycle_writes[i] == 0 || flush_checks[i] == 0 || normal_checks[i] == 0) begin
        $error("bdc_async_fifo_tb: agent %0d saw too little traffic, reset or checking", i);
        failures++;
      end
      if (!drained[i]) begin
        $error("bdc_async_fifo_tb: agent %0d did not deliver every word that must arrive", i);
        failures++;
      end
    end
    if (failures == 0) $display("PASS bdc_async_fifo_tb seed %0d transfers %0d", seed, total);
    else $display("FAIL bdc_async_fifo_tb seed %0d errors %0d", seed, failures);
    $finish;
  end

endmodule
