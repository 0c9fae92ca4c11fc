module bdc_sync_tb;

  `include "bdc_common_tb_random.svh"

  localparam int unsigned Cycles = 20000;

  logic        clk;
  logic        rst_n;
  logic        sync_rst_n_2;
  logic        sync_rst_n_3;
  logic        async_in;
  logic        sync_out;
  logic        stop;
  int          seed;
  int          errors;
  int          releases;
  int          toggles;
  int          gray_steps   [2];
  int          gray_errors  [2];
  logic [31:0] state;

  bdc_reset_sync #(
      .STAGES(2)
  ) u_reset_sync_2 (
      .clk       (clk),
      .rst_n     (rst_n),
      .sync_rst_n(sync_rst_n_2)
  );

  bdc_reset_sync #(
      .STAGES(3)
  ) u_reset_sync_3 (
      .clk       (clk),
      .rst_n     (rst_n),
      .sync_rst_n(sync_rst_n_3)
  );

  bdc_sync_bit #(
      .STAGES(2)
  ) u_sync_bit (
      .clk     (clk),
      .rst_n   (sync_rst_n_2),
      .async_in(async_in),
      .sync_out(sync_out)
  );

  logic gate_enable;
  logic gate_test_enable;
  logic gated_clk;
  int   gated_edges;
  int   enabled_edges;

  bdc_clock_gate u_clock_gate (
      .clk        (clk),
      .enable     (gate_enable),
      .test_enable(gate_test_enable),
      .gated_clk  (gated_clk)
  );

  // the gated clock pulses exactly on edges where an enable was high
  always @(posedge gated_clk) gated_edges++;
  always @(posedge clk) if (gate_enable || gate_test_enable) enabled_edges++;

  always @(negedge clk) begin
    gate_enable <= tb_random(state) % 2 == 0;
    gate_test_enable <= tb_random(state) % 16 == 0;
  end

  bdc_sync_gray_agent #(
      .WIDTH(5),
      .SRC_HALF_PERIOD(4.0),
      .DST_HALF_PERIOD(1.0415),
      .STREAM(0)
  ) u_gray_up (
      .seed  (seed),
      .stop  (stop),
      .steps (gray_steps[0]),
      .errors(gray_errors[0])
  );
  bdc_sync_gray_agent #(
      .WIDTH(7),
      .SRC_HALF_PERIOD(1.0415),
      .DST_HALF_PERIOD(4.0),
      .STREAM(1)
  ) u_gray_down (
      .seed  (seed),
      .stop  (stop),
      .steps (gray_steps[1]),
      .errors(gray_errors[1])
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // reset synchronizers: assertion at once, release after STAGES clean edges
  int unsigned edges_high;
  logic        clean_release;
  realtime     release_time;

  always @(negedge rst_n) begin
    #0.01;
    if (sync_rst_n_2 !== 1'b0 || sync_rst_n_3 !== 1'b0) begin
      $error("bdc_sync_tb: reset synchronizer did not assert at once");
      errors++;
    end
  end

  always @(posedge rst_n) release_time = $realtime;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_high <= 0;
      clean_release <= 1'b1;
    end else begin
      if (edges_high == 0 && $realtime - release_time < 0.05) clean_release <= 1'b0;
      if (clean_release && $realtime - release_time >= 0.05) begin
        if (sync_rst_n_2 !== (edges_high >= 2)) begin
          $error("bdc_sync_tb: two-stage release wrong after %0d edges", edges_high);
          errors++;
        end
        if (sync_rst_n_3 !== (edges_high >= 3)) begin
          $error("bdc_sync_tb: three-stage release wrong after %0d edges", edges_high);
          errors++;
        end
        if (edges_high == 2) releases++;
      end
      if (edges_high < 8) edges_high <= edges_high + 1;
    end
  end

  // bit synchronizer: a level held long enough arrives after two or three edges
  int unsigned edges_since_toggle;
  logic        expected_level;

  always @(posedge clk or negedge sync_rst_n_2) begin
    if (!sync_rst_n_2) begin
      edges_since_toggle <= 100;
      expected_level <= 1'b0;
    end else begin
      if (sync_out !== expected_level && edges_since_toggle >= 3) begin
        $error("bdc_sync_tb: synchronized bit %b, expected %b", sync_out, expected_level);
        errors++;
      end
      if (async_in !== expected_level) begin
        expected_level <= async_in;
        edges_since_toggle <= 0;
        toggles++;
      end else if (edges_since_toggle < 100) begin
        edges_since_toggle <= edges_since_toggle + 1;
      end
    end
  end

  initial begin
    int unsigned failures;
    errors = 0;
    gated_edges = 0;
    enabled_edges = 0;
    gate_enable = 1'b0;
    gate_test_enable = 1'b0;
    releases = 0;
    toggles = 0;
    stop = 1'b0;
    async_in = 1'b0;
    release_time = 0.0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    state = tb_seed(seed, 97);
    rst_n = 1'b1;
    #0.01 rst_n = 1'b0;
    #5.3 rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      repeat (tb_random(state) % 19) #0.1;
      if (tb_random(state) % 5 == 0) async_in = !async_in;
      if (tb_random(state) % 200 == 0) begin
        rst_n = 1'b0;
        repeat (1 + tb_random(state) % 30) #0.1;
        rst_n = 1'b1;
      end
      repeat (4) @(posedge clk);
    end
    stop = 1'b1;
    repeat (100) @(posedge clk);

    failures = errors + gray_errors[0] + gray_errors[1];
    if (gated_edges != enabled_edges || enabled_edges < 1000) begin
      $error("bdc_sync_tb: gated clock %0d edges, enabled on %0d", gated_edges, enabled_edges);
      failures++;
    end
    $display("bdc_sync_tb: releases %0d toggles %0d gray steps %0d %0d errors %0d", releases,
             toggles, gray_steps[0], gray_steps[1], failures);
    if (releases < 50 || toggles < 1000 || gray_steps[0] < 1000 || gray_steps[1] < 1000) begin
      $error("bdc_sync_tb: too little activity");
      failures++;
    end
    if (failures == 0) $display("PASS bdc_sync_tb seed %0d", seed);
    else $display("FAIL bdc_sync_tb seed %0d errors %0d", seed, failures);
    $finish;
  end

endmodule
