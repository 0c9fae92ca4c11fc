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

  localparam int unsigned AnswerEdges = STAGES + 5;
  localparam int unsigned RunWidth = $clog2(AnswerEdges + 1);

  logic                request_q;
  logic                settle_q;
  logic [RunWidth-1:0] answer_run_q;
  logic                answer_fresh;
  logic                request_at_dst;
  logic                acknowledge_q;
  logic                acknowledge_at_src;

  // The request is set by the source reset and held until the destination
  // has answered it, so a reset of any length is seen there. Every register
  // is reset by its own domain alone.
  //
  // A reset soon after the last release can find the answer to the earlier
  // request still high, from a destination that is about to leave its flush.
  // The request therefore falls only after the answer has been seen on
  // AnswerEdges consecutive source edges. A stale answer falls at most
  // STAGES - 1 destination periods after the new reset, so it breaks the run
  // while (AnswerEdges - 2) source periods, one edge being lost to a late
  // synchronizer, cover STAGES - 1 destination periods. This holds for a
  // destination period of up to 5 source periods at STAGES = 2, and of up to
  // 3 at STAGES = 3.
  assign answer_fresh = acknowledge_at_src && answer_run_q == RunWidth'(AnswerEdges - 1);

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      request_q    <= 1'b1;
      settle_q     <= 1'b1;
      answer_run_q <= '0;
    end else begin
      request_q <= request_q && !answer_fresh;
      settle_q  <= request_q;
      if (!acknowledge_at_src) begin
        answer_run_q <= '0;
      end else if (answer_run_q != RunWidth'(AnswerEdges)) begin
        answer_run_q <= answer_run_q + 1'b1;
      end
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

  // the request falls only on a full run of the answer
  assert property (@(posedge src_clk) disable iff (!src_rst_n) $fell(
      request_q
  ) |-> $past(
      answer_run_q
  ) == RunWidth'(AnswerEdges - 1))
  else $error("bdc_reset_bridge: request released on a short answer");
`endif

endmodule
