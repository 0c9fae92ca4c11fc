module bdc_fifo_tb;

  `include "bdc_common_tb_random.svh"

  localparam int unsigned Agents = 5;
  localparam int unsigned Cycles = 40000;
  localparam int unsigned Watchdog = 60000;

  logic        clk;
  logic        rst_n;
  int          seed;
  int          transfers  [Agents];
  int          full_cycles[Agents];
  int          errors     [Agents];
  logic [31:0] state;

  // flop storage, fall-through, RAM storage with and without fall-through
  bdc_fifo_agent #(
      .DEPTH(8),
      .WIDTH(8),
      .FALL_THROUGH(0),
      .STREAM(0)
  ) u_small (
      .clk(clk),
      .rst_n(rst_n),
      .seed(seed),
      .transfers(transfers[0]),
      .full_cycles(full_cycles[0]),
      .errors(errors[0])
  );
  bdc_fifo_agent #(
      .DEPTH(4),
      .WIDTH(33),
      .FALL_THROUGH(1),
      .STREAM(1)
  ) u_fall_through (
      .clk(clk),
      .rst_n(rst_n),
      .seed(seed),
      .transfers(transfers[1]),
      .full_cycles(full_cycles[1]),
      .errors(errors[1])
  );
  bdc_fifo_agent #(
      .DEPTH(128),
      .WIDTH(33),
      .FALL_THROUGH(0),
      .STREAM(2)
  ) u_ram (
      .clk(clk),
      .rst_n(rst_n),
      .seed(seed),
      .transfers(transfers[2]),
      .full_cycles(full_cycles[2]),
      .errors(errors[2])
  );
  bdc_fifo_agent #(
      .DEPTH(128),
      .WIDTH(40),
      .FALL_THROUGH(1),
      .STREAM(3)
  ) u_ram_fall_through (
      .clk(clk),
      .rst_n(rst_n),
      .seed(seed),
      .transfers(transfers[3]),
      .full_cycles(full_cycles[3]),
      .errors(errors[3])
  );
  bdc_fifo_agent #(
      .DEPTH(2),
      .WIDTH(1),
      .FALL_THROUGH(0),
      .STREAM(4)
  ) u_minimum (
      .clk(clk),
      .rst_n(rst_n),
      .seed(seed),
      .transfers(transfers[4]),
      .full_cycles(full_cycles[4]),
      .errors(errors[4])
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // cycle watchdog
  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "bdc_fifo_tb: watchdog expired");
  end

  initial begin
    int unsigned total;
    int unsigned failures;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    state = tb_seed(seed, 99);
    rst_n = 1'b1;
    #0.01 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // resets land mid-traffic, off the clock edge
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      if (tb_random(state) % 3000 == 0) begin
        #0.3 rst_n = 1'b0;
        repeat (1 + tb_random(state) % 4) @(posedge clk);
        #0.5 rst_n = 1'b1;
      end
    end

    total = 0;
    failures = 0;
    for (int i = 0; i < Agents; i++) begin
      $display("bdc_fifo_tb: agent %0d transfers %0d full cycles %0d errors %0d", i, transfers[i],
               full_cycles[i], errors[i]);
      total += transfers[i];
      failures += errors[i];
      if (transfers[i] < 1000 || full_cycles[i] == 0) begin
        $error("bdc_fifo_tb: agent %0d moved too little traffic or never filled", i);
        failures++;
      end
    end
    if (failures == 0) $display("PASS bdc_fifo_tb seed %0d transfers %0d", seed, total);
    else $display("FAIL bdc_fifo_tb seed %0d errors %0d", seed, failures);
    $finish;
  end

endmodule
