module bdc_launch_count #(
    parameter type launch_t = bdc_pkg::bdc_launch_t,
    parameter type map_t = bdc_pkg::bdc_time_map_t
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  map_t                        tx_map,
    input  logic [bdc_pkg::EPOCH_W-1:0] epoch,
    input  logic                        step_keep,
    input  logic [bdc_pkg::EPOCH_W-1:0] step_epoch,
    input  logic [bdc_pkg::CYCLE_W-1:0] step_cycle,
    // launch queue head
    input  logic                        in_valid,
    output logic                        in_ready,
    input  launch_t                     in,
    // to the transmit mux
    output logic                        out_valid,
    input  logic                        out_ready,
    output launch_t                     out
);

  import bdc_pkg::*;

  // request register plus the converter's seven stages
  localparam int unsigned Latency = 8;
  localparam int unsigned AgeWidth = $clog2(Latency + 1);

  // The head's launch time is converted on every cycle through the map of
  // that cycle, so the count handed to the MAC was taken about 20 ns before
  // the hand-off and follows every rate change and step made before then.
  logic                         request_valid_q;
  bdc_time_to_count_req_t       request_q;
  map_t                         map_q;
  logic                         response_valid;
  bdc_time_to_count_rsp_t       response;
  logic                         taken;
  logic   [      EPOCH_W-1:0] epoch_q;
  logic   [      EPOCH_W-1:0] epoch_older_q;
  logic   [     AgeWidth-1:0] age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
      request_q <= '0;
      map_q <= '0;
    end else begin
      request_valid_q <= in_valid;
      if (in_valid) begin
        request_q.ns <= in.launch_ns;
        map_q <= tx_map;
      end
    end
  end

  bdc_time_to_count #(
      .map_t(map_t),
      .req_t(bdc_time_to_count_req_t),
      .rsp_t(bdc_time_to_count_rsp_t)
  ) u_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .map      (map_q),
      .req_valid(request_valid_q),
      .req      (request_q),
      .rsp_valid(response_valid),
      .rsp      (response)
  );

  // answers of the present head and of the present epoch
  // The map is dropped in the cycle after the time shows a step, so the two
  // cycles around a new epoch start the age again.
  logic                fresh;
  logic                held_valid_q;
  logic [COUNT_W-1:0]  held_count_q;
  logic                restart;

  assign taken = out_valid && out_ready;
  assign restart = !in_valid || taken || epoch != epoch_q || epoch_q != epoch_older_q;
  assign fresh = age_q == AgeWidth'(Latency) && response.ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= '0;
      epoch_older_q <= '0;
      age_q <= '0;
      held_valid_q <= 1'b0;
      held_count_q <= '0;
    end else begin
      epoch_q <= epoch;
      epoch_older_q <= epoch_q;
      if (restart) begin
        age_q <= '0;
      end else if (age_q != AgeWidth'(Latency)) begin
        age_q <= age_q + 1'b1;
      end
      if (restart) begin
        held_valid_q <= 1'b0;
      end else if (fresh) begin
        held_valid_q <= 1'b1;
        held_count_q <= response.count;
      end
    end
  end

  // A head built before the last step is dropped by the mux unless its cycle
  // lies before the step cycle. The epoch is compared one cycle late to meet
  // the scheduler's record of the step, and a new head is judged a cycle
  // after it arrives, well before any answer of its own conversion.
  logic stale_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= 1'b0;
    end else begin
      stale_q <= in_valid && !taken && in.epoch != epoch_q &&
          !kept_over_step(step_keep, step_epoch, step_cycle, in.epoch, in.cycle);
    end
  end

  assign in_ready = out_ready;
  assign out_valid = in_valid;

  // While the map is not valid the head keeps the last count converted in the
  // present epoch, which is the count of its request until a step. The count
  // and its mark come from flops, so the epoch input reaches no launch within
  // the cycle. In the cycle in which the epoch changes they still show the old
  // epoch, but the mux arms no start then, because its shift is not valid.
  // From the next cycle on no count is valid until the new map has answered,
  // so a frame of an old epoch always leaves on a count of the new time.
  always_comb begin
    out = in;
    if (fresh) begin
      out.launch_count = response.count;
    end else if (held_valid_q) begin
      out.launch_count = held_count_q;
    end
    out.count_valid = fresh || held_valid_q || in.epoch == epoch_q;
    out.stale = stale_q;
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
                   age_q == AgeWidth'(Latency) |-> response_valid)
  else $error("bdc_launch_count: head without a conversion");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, out_ready, epoch}))
  else $error("bdc_launch_count: unknown control input");
`endif

endmodule
