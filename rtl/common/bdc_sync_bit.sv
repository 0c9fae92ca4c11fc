module bdc_sync_bit #(
    parameter int unsigned STAGES = 2,
    parameter bit RESET_VALUE = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic async_in,
    output logic sync_out
);

  // a library synchronizer cell can take the place of this chain
  logic [STAGES-1:0] stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage <= {STAGES{RESET_VALUE}};
    end else begin
      stage <= {stage[STAGES-2:0], async_in};
    end
  end

  assign sync_out = stage[STAGES-1];

`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $fatal(1, "bdc_sync_bit: STAGES must be at least 2");
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sync_out))
  else $error("bdc_sync_bit: unknown output");
`endif

endmodule
