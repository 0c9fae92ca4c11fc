module bdc_rx_reset_window (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        port_ready,
    // steady time, which a step or load of the system time does not move
    input  logic [31:0] steady_ns,
    input  logic [31:0] timeout_ns,
    output logic        quiet
);

  // The tracker reports a missing return a few hundred ns after its deadline
  // when several heads fall due at once, so the window runs this much longer.
  localparam logic [31:0] MarginNs = 32'd4096;

  logic [ 1:0] ready_q;
  logic [31:0] now_q;
  logic [31:0] limit_q;
  logic [31:0] mark_q;
  logic [31:0] elapsed_q;
  logic        held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= '0;
      now_q <= '0;
      limit_q <= '0;
      mark_q <= '0;
      elapsed_q <= '0;
      held_q <= 1'b1;
    end else begin
      // two stages, so that the time is in its flop before the first mark
      ready_q <= {ready_q[0], port_ready};
      now_q <= steady_ns;
      limit_q <= timeout_ns + MarginNs;
      elapsed_q <= 32'(bdc_pkg::split_difference(now_q, mark_q));

      // the mark follows the time until the port is ready again
      if (!ready_q[1]) begin
        mark_q <= now_q;
        elapsed_q <= '0;
        held_q <= 1'b1;
      end else if (held_q && elapsed_q >= limit_q) begin
        held_q <= 1'b0;
      end
    end
  end

  assign quiet = held_q || !ready_q[1];

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(quiet))
  else $error("bdc_rx_reset_window: unknown output");

  assert property (@(posedge clk) disable iff (!rst_n) !ready_q[1] |=> quiet)
  else $error("bdc_rx_reset_window: window closed while the port is not ready");
`endif

endmodule
