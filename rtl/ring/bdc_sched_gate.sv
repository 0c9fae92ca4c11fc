module bdc_sched_gate #(
    parameter int unsigned DEPTH = 32
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // settings and run state
    input  logic                       enable,
    input  logic                       enabled,
    input  logic                       running,
    input  logic                       flush_edge,
    input  logic                       anchor_start,
    // the last step keeps the frames of cycles before its step cycle
    input  logic                       step_keep,
    // a step is being handled, and no launch is known
    input  logic                       hold,
    input  logic [  bdc_pkg::NS_W-1:0] now_ns,
    input  logic [  bdc_pkg::NS_W-1:0] start_ns,
    input  logic [               31:0] lead_ns,
    // the item at the lead point and its request
    input  logic                       item_valid,
    input  logic [  bdc_pkg::NS_W-1:0] item_ns,
    input  logic                       push,
    input  logic                       push_boundary,
    input  logic [bdc_pkg::COPIES-1:0] push_copies,
    output logic                       launch_room,
    // requests taken by the builder
    input  logic                       taken,
    input  logic [bdc_pkg::COPIES-1:0] taken_copies,
    // next cyclic launch per copy port
    output logic [bdc_pkg::COPIES-1:0] next_launch_valid,
    output logic [  bdc_pkg::NS_W-1:0] next_launch_ns   [bdc_pkg::COPIES]
);

  import bdc_pkg::*;

  localparam int unsigned LaunchQueueDepth = DEPTH;
  localparam int unsigned LaunchCountWidth = $clog2(LaunchQueueDepth + 1);
  localparam logic [NS_W-1:0] FarFuture = {1'b0, {(NS_W - 1) {1'b1}}};

  logic [COPIES-1:0] launch_queue_ready;
  logic [COPIES-1:0] launch_queue_valid;
  logic [COPIES-1:0] launch_queue_pop;
  logic [NS_W-1:0] launch_queue_head[COPIES];
  logic [LaunchCountWidth-1:0] launch_queue_count[COPIES];
  logic [COPIES-1:0] head_high_passed_q;
  logic [COPIES-1:0] head_high_equal_q;
  logic [COPIES-1:0] head_low_passed_q;
  logic [COPIES-1:0] head_compare_valid_q;
  logic [COPIES-1:0] launch_known_q;

  always_comb begin
    launch_room = 1'b1;
    for (int c = 0; c < COPIES; c++) begin
      if (push_copies[c] && !(32'(launch_queue_count[c]) + 1 < LaunchQueueDepth)) begin
        launch_room = 1'b0;
      end
    end
  end

  // Requests flushed at a disable were never taken by the builder, and
  // they are the youngest of their queue, so their launches are taken back
  // at once instead of holding the gate until their time.
  logic [LaunchCountWidth-1:0] untaken_q            [COPIES];

  // A disabled ring reports the later of RING_START and the time plus the
  // lead. The first launch after an enable lies at RING_START, at least a
  // lead after the enable, so an acyclic frame let through while disabled
  // has ended by then.
  logic [                32:0] bound_low_q;
  logic [                31:0] bound_now_high_q;
  logic [            NS_W-1:0] bound_q;
  logic                        start_high_greater_q;
  logic                        start_high_equal_q;
  logic                        start_low_greater_q;
  logic [            NS_W-1:0] start_copy_q;
  logic [            NS_W-1:0] disabled_next_ns;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_low_q <= '0;
      bound_now_high_q <= '0;
      bound_q <= '0;
      start_high_greater_q <= 1'b0;
      start_high_equal_q <= 1'b0;
      start_low_greater_q <= 1'b0;
      start_copy_q <= '0;
    end else begin
      bound_low_q <= {1'b0, now_ns[31:0]} + {1'b0, lead_ns};
      bound_now_high_q <= now_ns[NS_W-1:32];
      bound_q <= {bound_now_high_q + 32'(bound_low_q[32]), bound_low_q[31:0]};
      start_copy_q <= start_ns;
      start_high_greater_q <= start_ns[NS_W-1:32] > bound_q[NS_W-1:32];
      start_high_equal_q <= start_ns[NS_W-1:32] == bound_q[NS_W-1:32];
      start_low_greater_q <= start_ns[31:0] > bound_q[31:0];
    end
  end

  // the bound is one stage older than the start compare, which only makes it earlier
  assign disabled_next_ns = (start_high_greater_q || (start_high_equal_q && start_low_greater_q)) ?
      start_copy_q : bound_q;

  // A step drops every launch of the queue, so the requests still untaken
  // then are counted apart and leave that count first.
  logic [LaunchCountWidth-1:0] stale_q[COPIES];
  logic [COPIES-1:0] leaving;

  // A step drops the launches of the step cycle, which are the youngest,
  // and keeps those of earlier cycles, which still launch in the new time,
  // unless it keeps no frame at all.
  logic [LaunchCountWidth-1:0] cycle_pushes_q[COPIES];
  logic [LaunchCountWidth-1:0] step_drop    [COPIES];

  for (genvar c = 0; c < COPIES; c++) begin : g_port
    assign leaving[c] = taken && taken_copies[c];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        untaken_q[c] <= '0;
        stale_q[c]   <= '0;
      end else if (!running) begin
        untaken_q[c] <= '0;
        stale_q[c]   <= '0;
      end else if (anchor_start) begin
        untaken_q[c] <= '0;
        stale_q[c]   <= stale_q[c] + untaken_q[c] - LaunchCountWidth'(leaving[c]);
      end else if (stale_q[c] != '0) begin
        untaken_q[c] <= untaken_q[c] + LaunchCountWidth'(push && push_copies[c]);
        stale_q[c]   <= stale_q[c] - LaunchCountWidth'(leaving[c]);
      end else begin
        untaken_q[c] <= untaken_q[c] + LaunchCountWidth'(push && push_copies[c]) -
            LaunchCountWidth'(leaving[c]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cycle_pushes_q[c] <= '0;
      end else if (!running) begin
        cycle_pushes_q[c] <= '0;
      end else if (push && push_boundary) begin
        cycle_pushes_q[c] <= LaunchCountWidth'(push_copies[c]);
      end else if (push && push_copies[c] && cycle_pushes_q[c] != '1) begin
        cycle_pushes_q[c] <= cycle_pushes_q[c] + 1'b1;
      end
    end

    assign step_drop[c] = cycle_pushes_q[c] < launch_queue_count[c] ? cycle_pushes_q[c] :
        launch_queue_count[c];

    // A disable keeps the queue, because the frames already built are still
    // launched and the gate must not release an acyclic frame into them.
    bdc_sched_launches #(
        .DEPTH(LaunchQueueDepth)
    ) u_launches (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (push && push_copies[c]),
        .push_ready(launch_queue_ready[c]),
        .push_ns   (item_ns),
        .drop      (flush_edge || anchor_start),
        .drop_count(!anchor_start ? untaken_q[c] : step_keep ? step_drop[c] :
                    launch_queue_count[c]),
        .head_valid(launch_queue_valid[c]),
        .pop       (launch_queue_pop[c]),
        .head_ns   (launch_queue_head[c]),
        .count     (launch_queue_count[c])
    );

    // a launch leaves the queue once its time has passed
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_compare_valid_q[c] <= 1'b0;
        head_high_passed_q[c] <= 1'b0;
        head_high_equal_q[c] <= 1'b0;
        head_low_passed_q[c] <= 1'b0;
      end else begin
        head_compare_valid_q[c] <= launch_queue_valid[c] && !launch_queue_pop[c] && !flush_edge &&
            !anchor_start;
        head_high_passed_q[c] <= now_ns[NS_W-1:32] > launch_queue_head[c][NS_W-1:32];
        head_high_equal_q[c] <= now_ns[NS_W-1:32] == launch_queue_head[c][NS_W-1:32];
        head_low_passed_q[c] <= now_ns[31:0] > launch_queue_head[c][31:0];
      end
    end

    assign launch_queue_pop[c] = head_compare_valid_q[c] && launch_queue_valid[c] && !flush_edge &&
        !anchor_start &&
        (head_high_passed_q[c] || (head_high_equal_q[c] && head_low_passed_q[c]));

    // A launch not yet requested may still go out on either port, because
    // the copies are taken at the lead point. The value leaves through a
    // register, one cycle older, which keeps it no later than the true next
    // launch because launches are requested in time order.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        launch_known_q[c] <= 1'b1;
      end else begin
        launch_known_q[c] <= !enable || ((launch_queue_valid[c] || item_valid) && !hold);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        next_launch_ns[c] <= FarFuture;
      end else if (launch_queue_valid[c]) begin
        next_launch_ns[c] <= launch_queue_head[c];
      end else if (!enabled) begin
        next_launch_ns[c] <= disabled_next_ns;
      end else if (item_valid) begin
        next_launch_ns[c] <= item_ns;
      end else begin
        next_launch_ns[c] <= '0;
      end
    end

    assign next_launch_valid[c] = launch_known_q[c];
  end

`ifndef SYNTHESIS
  for (genvar c = 0; c < COPIES; c++) begin : g_launch_check
    assert property (@(posedge clk) disable iff (!rst_n)
                     push && push_copies[c] |-> launch_queue_ready[c])
    else $error("bdc_sched_gate: launch queue overflow");

    assert property (@(posedge clk) disable iff (!rst_n)
                     flush_edge |-> 32'(untaken_q[c]) <= 32'(launch_queue_count[c]))
    else $error("bdc_sched_gate: more untaken requests than queued launches");
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push, taken}))
  else $error("bdc_sched_gate: unknown control input");

  assert property (@(posedge clk) disable iff (!rst_n) push |-> running && !flush_edge)
  else $error("bdc_sched_gate: launch pushed while stopped");
`endif

endmodule
