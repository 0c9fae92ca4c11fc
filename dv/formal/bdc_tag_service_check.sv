module bdc_tag_service_check #(
    parameter int unsigned Changers = 5
) (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] report_turn,
    input logic       offered    [Changers],
    input logic       take,
    input logic [2:0] pick
);

  // Takes of other changers while one is offered. A changer that stays
  // offered is passed over at most once for each changer between the turn and
  // itself, so the count and that distance together stay within four.
  logic [2:0] passed_q[Changers];
  logic       bounded [Changers];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < Changers; i++) passed_q[i] <= '0;
    end else begin
      for (int i = 0; i < Changers; i++) begin
        if (!offered[i] || (take && pick == 3'(i))) passed_q[i] <= '0;
        else if (take && passed_q[i] != '1) passed_q[i] <= passed_q[i] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < Changers; i++) begin
      logic [3:0] distance;
      distance = 32'(i) >= 32'(report_turn) ? 4'(i) - 4'(report_turn) :
          4'(i) + 4'(Changers) - 4'(report_turn);
      bounded[i] = !offered[i] || 4'(passed_q[i]) + distance <= 4'(Changers - 1);
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < Changers; i++) assert (bounded[i]);
    end
  end
`else
  for (genvar i = 0; i < Changers; i++) begin : g_checks
    assert property (@(posedge clk) disable iff (!rst_n) bounded[i])
    else $error("bdc_tag_service_check: changer %0d passed over %0d times", i, passed_q[i]);
  end
`endif

endmodule
