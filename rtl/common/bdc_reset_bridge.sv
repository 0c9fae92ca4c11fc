module bdc_reset_bridge #(
    parameter int unsigned STAGES = 2
) (
    input  logic src_clk,
    input  logic src_rst_n,
    output logic src_hold,
    input  logic dst_clk,
    input  logic dst_rst_n,
    output logic dst_down
);

  logic request_q;
  logic settle_q;
  logic request_at_dst;
  logic acknowledge_q;
  logic acknowledge_at_src;

  // The request is set by the source reset and held until the destination
  // has answered it, so a reset of any length is seen there. Every register
  // is reset by its own domain alone.
  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      request_q <= 1'b1;
      settle_q  <= 1'b1;
    end else begin
      request_q <= request_q && !acknowledge_at_src;
      settle_q  <= request_q;
    end
  end

  // The answer can arrive in the same destination edge as a change that it
  // covers, so the hold lasts one source edge longer than the request.
  assign src_hold = request_q || settle_q;

  bdc_sync_bit #(
      .STAGES(STAGES)
  ) u_request_sync (
      .clk     (dst_clk),
      .rst_n   (dst_rst_n),
      .async_in(request_q),
      .sync_out(request_at_dst)
  );

  // The answer rises at the first edge at which the destination acts on the
  // request, and it keeps the destination down until it falls again.
  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      acknowledge_q <= 1'b0;
    end else begin
      acknowledge_q <= request_at_dst;
    end
  end

  assign dst_down = request_at_dst || acknowledge_q;

  bdc_sync_bit #(
      .STAGES(STAGES)
  ) u_acknowledge_sync (
      .clk     (src_clk),
      .rst_n   (src_rst_n),
      .async_in(acknowledge_q),
      .sync_out(acknowledge_at_src)
  );

`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $fatal(1, "bdc_reset_bridge: STAGES must be at least 2");
  end

  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) !$isunknown(dst_down))
  else $error("bdc_reset_bridge: unknown destination state");

  assert property (@(posedge src_clk) disable iff (!src_rst_n) !$isunknown(src_hold))
  else $error("bdc_reset_bridge: unknown source hold");
`endif

endmodule
