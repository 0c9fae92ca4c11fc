module bdc_async_fifo_reset_tb;

  localparam int unsigned Agents = 3;
  localparam realtime RunTime = 300_000.0;
  localparam realtime DrainTime = 2_000.0;

  int   seed;
  logic stop;
  int   transfers   [Agents];
  int   resets      [Agents];
  int   short_resets[Agents];
  int   errors      [Agents];

  // receive side into the core, core into transmit, and near-equal clocks
  bdc_async_fifo_reset_agent #(
      .DEPTH(32),
      .WR_HALF_PERIOD(4.0),
      .RD_HALF_PERIOD(1.0415),
      .STREAM(0)
  ) u_into_core (
      .seed(seed),
      .stop(stop),
      .transfers(transfers[0]),
      .resets(resets[0]),
      .short_resets(short_resets[0]),
      .errors(errors[0])
  );

  bdc_async_fifo_reset_agent #(
      .DEPTH(4),
      .WR_HALF_PERIOD(1.0415),
      .RD_HALF_PERIOD(4.0),
      .STREAM(1)
  ) u_out_of_core (
      .seed(seed),
      .stop(stop),
      .transfers(transfers[1]),
      .resets(resets[1]),
      .short_resets(short_resets[1]),
      .errors(errors[1])
  );

  bdc_async_fifo_reset_agent #(
      .DEPTH(8),
      .WR_HALF_PERIOD(4.0),
      .RD_HALF_PERIOD(4.05),
      .STREAM(2)
  ) u_near_equal (
      .seed(seed),
      .stop(stop),
      .transfers(transfers[2]),
      .resets(resets[2]),
      .short_resets(short_resets[2]),
      .errors(errors[2])
  );

  initial begin
    int unsigned failures;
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
    for (int i = 0; i < Agents; i++) begin
      $display("bdc_async_fifo_reset_tb: agent %0d transfers %0d resets %0d short %0d errors %0d",
               i, transfers[i], resets[i], short_resets[i], errors[i]);
      failures += errors[i];
      if (transfers[i] < 1000 || resets[i] < 20 || short_resets[i] < 5) begin
        $error("bdc_async_fifo_reset_tb: agent %0d ran too little traffic or too few resets", i);
        failures++;
      end
    end
    if (failures == 0) $display("PASS bdc_async_fifo_reset_tb seed %0d", seed);
    else $display("FAIL bdc_async_fifo_reset_tb seed %0d errors %0d", seed, failures);
    $finish;
  end

endmodule
