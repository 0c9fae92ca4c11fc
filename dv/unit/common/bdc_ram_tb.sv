module bdc_ram_tb;

  `include "bdc_common_tb_random.svh"

  localparam int unsigned Agents = 6;
  localparam int unsigned Cycles = 30000;

  logic        clk;
  logic        rst_n;
  int          seed;
  int          reads     [Agents];
  int          collisions[Agents];
  int          errors    [Agents];
  logic [31:0] state;

  // flop sizes, then sizes that tile macros when macro models are compiled in
  bdc_ram_agent #(
      .DEPTH(64),
      .WIDTH(16),
      .TWO_PORT(0),
      .STREAM(0)
  ) u_sp_small (
      .clk(clk),
      .rst_n(rst_n),
      .seed(seed),
      .reads(reads[0]),
      .collisions(collisions[0]),
      .errors(errors[0])
  );
  bdc_ram_agent #(
      .DEPTH(1024),
      .WIDTH(128),
      .TWO_PORT(0),
      .STREAM(1)
  ) u_sp_image (
      .clk(clk),
      .rst_n(rst_n),
      .seed(seed),
      .reads(reads[1]),
      .collisions(collisions[1]),
      .errors(errors[1])
  );
  bdc_ram_agent #(
      .DEPTH(300),
      .WIDTH(45),
      .TWO_PORT(0),
      .STREAM(2)
  ) u_sp_odd (
      .clk(clk),
      .rst_n(rst_n),
      .seed(seed),
      .reads(reads[2]),
      .collisions(collisions[2]),
      .errors(errors[2])
  );
  bdc_ram_agent #(
      .DEPTH(32),
      .WIDTH(8),
      .TWO_PORT(1),
      .STREAM(3)
  ) u_two_port_small (
      .clk(clk),
      .rst_n(rst_n),
      .seed(seed),
      .reads(reads[3]),
      .collisions(collisions[3]),
      .errors(errors[3])
  );
  bdc_ram_agent #(
      .DEPTH(256),
      .WIDTH(64),
      .TWO_PORT(1),
      .STREAM(4)
  ) u_two_port_large (
      .clk(clk),
      .rst_n(rst_n),
      .seed(seed),
      .reads(reads[4]),
      .collisions(collisions[4]),
      .errors(errors[4])
  );
  bdc_ram_agent #(
      .DEPTH(200),
      .WIDTH(50),
      .TWO_PORT(1),
      .STREAM(5)
  ) u_two_port_odd (
      .clk(clk),
      .rst_n(rst_n),
      .seed(seed),
      .reads(reads[5]),
      .collisions(collisions[5]),
      .errors(errors[5])
  );

`ifdef BDC_RAM_MACRO_MODELS
  // these names exist only when the large arrays were built from macros
  initial begin
    $display("bdc_ram_tb: macro tiles %0dx%0d, %0dx%0d, %0dx%0d, %0dx%0d",
             u_sp_image.g_single_port.u_dut.g_macro.u_tiled.Rows,
             u_sp_image.g_single_port.u_dut.g_macro.u_tiled.Cols,
             u_sp_odd.g_single_port.u_dut.g_macro.u_tiled.Rows,
             u_sp_odd.g_single_port.u_dut.g_macro.u_tiled.Cols,
             u_two_port_large.g_two_port.u_dut.g_macro.u_tiled.Rows,
             u_two_port_large.g_two_port.u_dut.g_macro.u_tiled.Cols,
             u_two_port_odd.g_two_port.u_dut.g_macro.u_tiled.Rows,
             u_two_port_odd.g_two_port.u_dut.g_macro.u_tiled.Cols);
  end
`endif

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    int unsigned failures;
    int unsigned total;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    state = tb_seed(seed, 98);
    rst_n = 1'b1;
    #0.01 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // a reset leaves the contents in place
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      if (tb_random(state) % 5000 == 0) begin
        #0.3 rst_n = 1'b0;
        repeat (1 + tb_random(state) % 4) @(posedge clk);
        #0.5 rst_n = 1'b1;
      end
    end
    repeat (2) @(posedge clk);

    failures = 0;
    total = 0;
    for (int i = 0; i < Agents; i++) begin
      $display("bdc_ram_tb: agent %0d reads %0d same-address collisions %0d errors %0d", i,
               reads[i], collisions[i], errors[i]);
      total += reads[i];
      failures += errors[i];
      if (reads[i] < 2000) begin
        $error("bdc_ram_tb: agent %0d checked too few reads", i);
        failures++;
      end
      if (i >= 3 && collisions[i] < 100) begin
        $error("bdc_ram_tb: agent %0d saw too few same-address collisions", i);
        failures++;
      end
    end
    if (failures == 0) $display("PASS bdc_ram_tb seed %0d reads %0d", seed, total);
    else $display("FAIL bdc_ram_tb seed %0d errors %0d", seed, failures);
    $finish;
  end

endmodule
