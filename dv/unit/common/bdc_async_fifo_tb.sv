module bdc_async_fifo_tb;

  localparam int unsigned Agents = 3;
  localparam realtime RunTime = 400_000.0;
  localparam realtime DrainTime = 2_000.0;

  int   seed;
  logic stop;
  int   transfers         [Agents];
  int   side_resets       [Agents];
  int   first_cycle_writes[Agents];
  int   errors            [Agents];
  logic drained           [Agents];

  // receive side into the core, core into transmit, and near-equal clocks
  bdc_async_fifo_agent #(
      .DEPTH(16),
      .WIDTH(10),
      .WR_HALF_PERIOD(4.0),
      .RD_HALF_PERIOD(1.0415),
      .STREAM(0)
  ) u_into_core (
      .seed(seed),
      .stop(stop),
      .transfers(transfers[0]),
      .side_resets(side_resets[0]),
      .first_cycle_writes(first_cycle_writes[0]),
      .errors(errors[0]),
      .drained(drained[0])
  );
  bdc_async_fifo_agent #(
      .DEPTH(8),
      .WIDTH(36),
      .WR_HALF_PERIOD(1.0415),
      .RD_HALF_PERIOD(4.0),
      .STREAM(1)
  ) u_out_of_core (
      .seed(seed),
      .stop(stop),
      .transfers(transfers[1]),
      .side_resets(side_resets[1]),
      .first_cycle_writes(first_cycle_writes[1]),
      .errors(errors[1]),
      .drained(drained[1])
  );
  bdc_async_fifo_agent #(
      .DEPTH(4),
      .WIDTH(8),
      .WR_HALF_PERIOD(4.0),
      .RD_HALF_PERIOD(4.05),
      .STREAM(2)
  ) u_near_equal (
      .seed(seed),
      .stop(stop),
      .transfers(transfers[2]),
      .side_resets(side_resets[2]),
      .first_cycle_writes(first_cycle_writes[2]),
      .errors(errors[2]),
      .drained(drained[2])
  );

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
    for (int i = 0; i < Agents; i++) begin
      $display(
          "bdc_async_fifo_tb: agent %0d transfers %0d resets %0d first-cycle writes %0d errors %0d",
          i, transfers[i], side_resets[i], first_cycle_writes[i], errors[i]);
      total += transfers[i];
      failures += errors[i];
      if (transfers[i] < 1000 || side_resets[i] < 20 || first_cycle_writes[i] == 0) begin
        $error("bdc_async_fifo_tb: agent %0d saw too little traffic, reset or first-cycle writes",
               i);
        failures++;
      end
      if (!drained[i]) begin
        $error("bdc_async_fifo_tb: agent %0d did not drain", i);
        failures++;
      end
    end
    if (failures == 0) $display("PASS bdc_async_fifo_tb seed %0d transfers %0d", seed, total);
    else $display("FAIL bdc_async_fifo_tb seed %0d errors %0d", seed, failures);
    $finish;
  end

endmodule
