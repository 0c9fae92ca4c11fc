module bdc_tx_late_check #(
    parameter int unsigned Window = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [bdc_pkg::NS_W-1:0] now_ns,
    input logic                     launch_valid,
    input logic                     launch_ready,
    input logic [bdc_pkg::NS_W-1:0] launch_ns,
    input logic                     drop_late
);

  import bdc_pkg::*;

  // system time of the last cycles, most recent first
  logic [NS_W-1:0] now_history[Window];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < Window; i++) now_history[i] <= '0;
    end else begin
      now_history[0] <= now_ns;
      for (int i = 1; i < Window; i++) now_history[i] <= now_history[i-1];
    end
  end

  logic time_came;
  logic late_safe;

  always_comb begin
    time_came = 1'b0;
    for (int i = 0; i < Window; i++) time_came = time_came || now_history[i] >= launch_ns;
  end

  assign late_safe = !(launch_valid && launch_ready && drop_late) || time_came;

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (late_safe);
    end
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n) late_safe)
  else $error("bdc_tx_late_check: launch dropped late before its launch time");
`endif

endmodule
