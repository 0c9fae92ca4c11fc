module bdc_clock_gate (
    input  logic clk,
    input  logic enable,
    input  logic test_enable,
    output logic gated_clk
);

`ifdef SYNTHESIS
  // integrated clock gate of the standard cell library
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (enable),
      .SE  (test_enable),
      .GCLK(gated_clk)
  );
`else
  logic enable_latched;

  always_latch begin
    if (!clk) begin
      enable_latched = enable || test_enable;
    end
  end

  assign gated_clk = clk && enable_latched;
`endif

`ifndef SYNTHESIS
  assert property (@(posedge clk) !$isunknown({enable, test_enable}))
  else $error("bdc_clock_gate: unknown enable");
`endif

endmodule
