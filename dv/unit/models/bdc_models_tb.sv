module bdc_models_tb;

  import bdc_pkg::*;
  import bdc_model_pkg::*;

  // The testbench reads only the bits, outputs and response fields that its
  // checks need.
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned WatchdogCycles = 40_000_000;
  localparam logic [15:0] AddressBase = 16'h1000;

  logic                  tx_clk;
  logic [1:0]            rx_clk;
  logic [1:0][7:0]       rxd;
  logic [1:0]            rx_dv;
  logic [1:0]            rx_er;
  logic [1:0][7:0]       txd;
  logic [1:0]            tx_en;
  logic [1:0]            tx_er;
  logic [1:0]            link_up;

  int unsigned           seed;
  int unsigned           checks;
  int unsigned           failures;
  string                 only;

  bdc_ring_model #(
      .RING(0)
  ) u_ring (
      .tx_clk (tx_clk),
      .rx_clk (rx_clk),
      .rxd    (rxd),
      .rx_dv  (rx_dv),
      .rx_er  (rx_er),
      .txd    (txd),
      .tx_en  (tx_en),
      .tx_er  (tx_er),
      .link_up(link_up)
  );

  bdc_models_main u_main (
      .tx_clk(tx_clk),
      .txd   (txd),
      .tx_en (tx_en),
      .tx_er (tx_er),
      .rx_clk(rx_clk),
      .rxd   (rxd),
      .rx_dv (rx_dv),
      .rx_er (rx_er)
  );


  bdc_models_axi_tb u_axi ();

  initial begin
    tx_clk = 1'b0;
    forever #4 tx_clk = !tx_clk;
  end

  // cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge tx_clk);
    $fatal(1, "bdc_models_tb: watchdog expired after %0d cycles", WatchdogCycles);
  end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      $display("FAIL bdc_models_tb at %0t: %s", $realtime, what);
    end
  endfunction

  function automatic bit selected(string name);
    return only == "" || only == name;
  endfunction

  `include "bdc_models_tb_frames.svh"
  `include "bdc_models_tb_commands.svh"
  `include "bdc_models_tb_breaks.svh"
  `include "bdc_models_tb_timing.svh"
  `include "bdc_models_tb_phy.svh"

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("only=%s", only)) only = "";
    #1000;

    if (selected("commands")) test_commands();
    if (selected("cyclic")) test_cyclic();
    if (selected("breaks")) test_breaks();
    if (selected("isolation")) test_isolation();
    if (selected("faults")) test_faults();
    if (selected("mid_frame")) test_mid_frame();
    if (selected("phy")) test_phy_errors();
    if (selected("latch")) test_latch_example();
    if (selected("delay")) test_delay_and_sync();
    if (selected("ring256")) test_ring256();
    if (selected("axi")) begin
      int unsigned axi_checks;
      int unsigned axi_failures;
      u_axi.run(seed, axi_checks, axi_failures);
      checks += axi_checks;
      failures += axi_failures;
    end

    if (failures == 0) $display("PASS bdc_models_tb seed %0d checks %0d", seed, checks);
    else $display("FAIL bdc_models_tb seed %0d failures %0d of %0d checks", seed, failures, checks);
    $finish;
  end

endmodule
