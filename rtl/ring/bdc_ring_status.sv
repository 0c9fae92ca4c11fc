module bdc_ring_status #(
    parameter type report_t = bdc_pkg::bdc_launch_report_t,
    parameter type retire_t = bdc_pkg::bdc_tag_retire_t,
    parameter type frame_status_t = bdc_pkg::bdc_frame_status_t,
    parameter type cycle_event_t = bdc_pkg::bdc_cycle_event_t,
    parameter type build_req_t = bdc_pkg::bdc_build_req_t,
    parameter type error_t = bdc_pkg::bdc_error_t,
    localparam int unsigned Reporters = 1 + bdc_pkg::COPIES
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 ring,
    input  logic                                 enable,
    // launch reports of the builder, then of the mux of each port
    input  logic          [       Reporters-1:0] report_valid,
    input  logic          [       Reporters-1:0] report_ready,
    input  report_t                              report               [Reporters],
    input  logic                                 launch_unmapped,
    input  logic                                 retire_valid,
    input  logic                                 retire_ready,
    // only some fields of the retirements, swaps, status words and build
    // requests are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  retire_t                              retire,
    /* verilator lint_on UNUSEDSIGNAL */
    // error records
    output logic          [       Reporters-1:0] report_error_valid,
    output error_t                               report_error         [Reporters],
    output logic                                 sched_error_valid,
    output error_t                               sched_error,
    output logic                                 lost_error_valid,
    output error_t                               lost_error,
    // cycle completion and the fill cycle
    input  logic                                 cycle_complete_valid,
    input  logic          [bdc_pkg::CYCLE_W-1:0] cycle_complete,
    output logic                                 completed_valid,
    output logic          [bdc_pkg::CYCLE_W-1:0] completed_cycle,
    input  logic                                 input_swap_take,
    input  logic                                 ring_quiet,
    input  logic                                 cycle_swap_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cycle_event_t                         cycle_swap,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [bdc_pkg::CYCLE_W-1:0] fill_cycle,
    // input swaps and frame faults
    input  logic          [                31:0] input_swaps,
    output logic          [                31:0] input_swaps_seen,
    input  logic                                 status_valid,
    input  logic                                 status_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_status_t                        frame_status,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                 swap_fault,
    // running state, cycle and hop count
    input  logic                                 build_req_valid,
    input  logic                                 build_req_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  build_req_t                           build_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 hops_valid,
    input  logic          [ bdc_pkg::NODE_W-1:0] hops,
    output logic                                 running,
    output logic          [bdc_pkg::CYCLE_W-1:0] cycle,
    output logic                                 hops_seen_valid,
    output logic          [ bdc_pkg::NODE_W-1:0] hops_seen
);

  import bdc_pkg::*;

  localparam int unsigned ReportBuilder = 0;
  // The tracker completes at most the 32 cycles of its window at once, and
  // each input swap waits for the copy of the one before.
  localparam int unsigned CompleteDepth = 32;

  // launch reports to the error log

  // Every report goes to the tracker, and the error log takes its record in
  // the cycle the tracker accepts it, so a report held by the tracker is
  // logged exactly once. A frame not built logs one record, not one per copy.
  logic                 builder_logged_q;
  logic [   SLOT_W-1:0] builder_slot_q;
  logic [  CYCLE_W-1:0] builder_cycle_q;
  logic [Reporters-1:0] report_taken;

  for (genvar i = 0; i < Reporters; i++) begin : g_report_log
    assign report_taken[i] = report_valid[i] && report_ready[i];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      builder_logged_q <= 1'b0;
      builder_slot_q   <= '0;
      builder_cycle_q  <= '0;
    end else if (report_taken[ReportBuilder]) begin
      builder_logged_q <= 1'b1;
      builder_slot_q   <= report[ReportBuilder].slot;
      builder_cycle_q  <= report[ReportBuilder].cycle;
    end
  end

  logic builder_repeat;

  assign builder_repeat = builder_logged_q && report[ReportBuilder].slot == builder_slot_q &&
      report[ReportBuilder].cycle == builder_cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_error_valid <= '0;
      for (int unsigned reporter = 0; reporter < Reporters; reporter++) begin
        report_error[reporter] <= '0;
      end
    end else begin
      report_error_valid[ReportBuilder] <= report_taken[ReportBuilder] && !builder_repeat &&
          (report[ReportBuilder].no_tag || report[ReportBuilder].late);
      report_error[ReportBuilder] <= '0;
      report_error[ReportBuilder].code <=
          report[ReportBuilder].no_tag ? ERR_TAGS_EXHAUSTED : ERR_BUILD_LATE;
      report_error[ReportBuilder].ring <= ring;
      report_error[ReportBuilder].port <= {ring, 1'b0};
      report_error[ReportBuilder].tag <=
          report[ReportBuilder].no_tag ? '0 : report[ReportBuilder].tag;

      for (int unsigned copy = 0; copy < COPIES; copy++) begin
        report_error_valid[1+copy] <= report_taken[1+copy] && (report[1+copy].late || report[1+copy].aborted);
        report_error[1+copy] <= '0;
        report_error[1+copy].code <= report[1+copy].late ? ERR_TX_LATE : ERR_TX_ABORTED;
        report_error[1+copy].ring <= ring;
        report_error[1+copy].port <= {ring, 1'(copy)};
        report_error[1+copy].tag <= report[1+copy].tag;
      end
    end
  end

  // a launch with no transmit count finds the transmit domain not ready

  // The record is registered with its valid, because a unit input taken
  // straight to an output has no time on either side. The ring number is
  // constant, so the record is the same whenever it is valid.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_error_valid <= 1'b0;
      sched_error <= '0;
    end else begin
      sched_error_valid <= launch_unmapped;
      sched_error <= '0;
      sched_error.code <= ERR_NOT_LAUNCHED;
      sched_error.ring <= ring;
      sched_error.port <= {ring, 1'b0};
    end
  end

  // no unit logs a frame lost at its deadline, so its retirement does here
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_error_valid <= 1'b0;
      lost_error <= '0;
    end else begin
      lost_error_valid <= retire_valid && retire_ready && retire.lost && retire.rec.expected != '0;
      lost_error <= '0;
      lost_error.code <= ERR_LOST;
      lost_error.ring <= ring;
      lost_error.port <= {ring, 1'b0};
      lost_error.tag <= retire.tag;
    end
  end

  // cycle completion

  // The tracker's completions wait here until the return processor has
  // nothing of the fill cycle left, and the fill cycle moves on when the
  // image memory takes the swap, whose writes it then holds back itself.
  logic                               completed_ready;
  // the fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(CompleteDepth+1)-1:0] completed_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bdc_fifo #(
      .data_t(logic [CYCLE_W-1:0]),
      .DEPTH (CompleteDepth)
  ) u_completed (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (cycle_complete_valid),
      .in_ready (completed_ready),
      .in_data  (cycle_complete),
      .out_valid(completed_valid),
      .out_ready(input_swap_take),
      .out_data (completed_cycle),
      .count    (completed_count)
  );

  // The fill cycle starts at the first cycle of a run, taken from its swap
  // point while nothing of an earlier run is left. An enable is refused until
  // then, so the first swap after it is taken even while acyclic frames hold
  // tags, which would otherwise leave the run's copies held for ever.
  logic               run_first_q;
  logic [CYCLE_W-1:0] fill_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_first_q <= 1'b1;
    end else if (!enable) begin
      run_first_q <= 1'b1;
    end else if (cycle_swap_valid) begin
      run_first_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (input_swap_take) begin
      fill_q <= completed_cycle + 1'b1;
    end else if (cycle_swap_valid && (ring_quiet || (enable && run_first_q))) begin
      fill_q <= cycle_swap.cycle;
    end
  end

  assign fill_cycle = fill_q;

  // input swaps and frame faults

  logic [31:0] input_swaps_seen_q;
  logic        frame_fault;
  logic        cycle_fault_q;
  logic        swap_fault_q;

  assign frame_fault = status_valid && status_ready && (frame_status.lost ||
      frame_status.not_launched || frame_status.wkc_short || frame_status.length_error);

  // a faulty frame marks the cycle whose status words are being written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_swaps_seen_q <= '0;
      cycle_fault_q <= 1'b0;
      swap_fault_q <= 1'b0;
    end else begin
      input_swaps_seen_q <= input_swaps;
      if (input_swap_take) begin
        swap_fault_q  <= cycle_fault_q || frame_fault;
        cycle_fault_q <= 1'b0;
      end else if (frame_fault) begin
        cycle_fault_q <= 1'b1;
      end
    end
  end

  assign input_swaps_seen = input_swaps_seen_q;
  assign swap_fault = swap_fault_q;

  // running state, cycle and hop count

  logic               running_q;
  logic [CYCLE_W-1:0] cycle_q;
  logic               hops_valid_q;
  logic [ NODE_W-1:0] hops_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      cycle_q <= '0;
      hops_valid_q <= 1'b0;
      hops_q <= '0;
    end else begin
      if (!enable) begin
        running_q <= 1'b0;
      end else if (build_req_valid && build_req_ready) begin
        running_q <= 1'b1;
      end
      if (build_req_valid && build_req_ready) begin
        cycle_q <= build_req.cycle;
      end
      if (hops_valid) begin
        hops_valid_q <= 1'b1;
        hops_q <= hops;
      end
    end
  end

  assign running = running_q;
  assign cycle = cycle_q;
  assign hops_seen_valid = hops_valid_q;
  assign hops_seen = hops_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {report_error_valid, sched_error_valid, lost_error_valid, completed_valid}
  ))
  else $error("bdc_ring_status: unknown valid");

  assert property (@(posedge clk) disable iff (!rst_n) $stable(ring))
  else $error("bdc_ring_status: ring number changed");

  assert property (@(posedge clk) disable iff (!rst_n) cycle_complete_valid |-> completed_ready)
  else $error("bdc_ring_status: cycle completion queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) completed_valid |-> completed_cycle == fill_q)
  else $error("bdc_ring_status: cycle completed out of fill order");

  assert property (@(posedge clk) disable iff (!rst_n) input_swap_take |-> completed_valid)
  else $error("bdc_ring_status: input swap without a completed cycle");
`endif

endmodule
