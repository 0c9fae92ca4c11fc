module bdc_tag_turn_check #(
    parameter int unsigned Changers = 5
) (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] report_turn
);

  logic in_range;

  assign in_range = 32'(report_turn) < Changers;

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (in_range);
    end
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n) in_range)
  else $error("bdc_tag_turn_check: report turn %0d past the last changer", report_turn);
`endif

endmodule
