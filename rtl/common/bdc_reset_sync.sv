module bdc_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic sync_rst_n
);

  logic [STAGES-1:0] rst_n_stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_n_stage <= '0;
    end else begin
      rst_n_stage <= {rst_n_stage[STAGES-2:0], 1'b1};
    end
  end

  assign sync_rst_n = rst_n_stage[STAGES-1];

`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $fatal(1, "bdc_reset_sync: STAGES must be at least 2");
  end

  // release only after STAGES clean edges
  assert property (@(posedge clk) $rose(sync_rst_n) |-> $past(rst_n, STAGES - 1))
  else $error("bdc_reset_sync: early release");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sync_rst_n))
  else $error("bdc_reset_sync: unknown output");
`endif

endmodule
