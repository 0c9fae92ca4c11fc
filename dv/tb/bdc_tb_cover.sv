// The four-state simulator counts no cover property, so each point also prints
// a COVER line at its first hit, which the coverage report reads from the logs.
module bdc_tb_cover (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      gmii_tx_rst_n,
    input logic [bdc_pkg::PORTS-1:0] gmii_rx_rst_n,
    input logic [bdc_pkg::PORTS-1:0] gmii_tx_en,
    input logic [bdc_pkg::PORTS-1:0] gmii_rx_dv
);

  timeunit 1ns; timeprecision 1fs;

  import bdc_pkg::*;

  // a frame in flight, or on any pin within this many core cycles, counts as traffic
  localparam int unsigned TrafficWindow = 2048;

  bit seen[string];

  function automatic void note(string name);
    if (!seen.exists(name)) begin
      seen[name] = 1'b1;
      $display("COVER %s", name);
    end
  endfunction

  // traffic at the pins

  // starts quiet; the testbench sets its state in declarations
  /* verilator lint_off PROCASSINIT */
  logic [11:0] quiet_cycles = 12'hFFF;
  /* verilator lint_on PROCASSINIT */
  logic        traffic;

  assign traffic = quiet_cycles < 12'(TrafficWindow) ||
      bdc_tb.u_dut.g_ring[0].u_ring.u_tracker.tags_live != '0 ||
      bdc_tb.u_dut.g_ring[1].u_ring.u_tracker.tags_live != '0;

  always_ff @(posedge clk) begin
    if (gmii_tx_en != '0 || gmii_rx_dv != '0) begin
      quiet_cycles <= '0;
    end else if (quiet_cycles != '1) begin
      quiet_cycles <= quiet_cycles + 1'b1;
    end
  end

  // each reset alone under traffic

  reset_core_alone :
  cover property (@(posedge clk) $fell(
      rst_n
  ) && gmii_tx_rst_n && gmii_rx_rst_n == '1 && traffic)
    note("reset_core_alone");

  reset_tx_alone :
  cover property (@(posedge clk) $fell(
      gmii_tx_rst_n
  ) && rst_n && gmii_rx_rst_n == '1 && traffic)
    note("reset_tx_alone");

  reset_rx0_alone :
  cover property (@(posedge clk) $fell(
      gmii_rx_rst_n[0]
  ) && rst_n && gmii_tx_rst_n && (gmii_rx_rst_n | PORTS'(1)) == '1 && traffic)
    note("reset_rx0_alone");

  reset_rx1_alone :
  cover property (@(posedge clk) $fell(
      gmii_rx_rst_n[1]
  ) && rst_n && gmii_tx_rst_n && (gmii_rx_rst_n | PORTS'(2)) == '1 && traffic)
    note("reset_rx1_alone");

  reset_rx2_alone :
  cover property (@(posedge clk) $fell(
      gmii_rx_rst_n[2]
  ) && rst_n && gmii_tx_rst_n && (gmii_rx_rst_n | PORTS'(4)) == '1 && traffic)
    note("reset_rx2_alone");

  reset_rx3_alone :
  cover property (@(posedge clk) $fell(
      gmii_rx_rst_n[3]
  ) && rst_n && gmii_tx_rst_n && (gmii_rx_rst_n | PORTS'(8)) == '1 && traffic)
    note("reset_rx3_alone");

  // time steps

  step_positive :
  cover property (@(posedge clk) bdc_tb.u_dut.u_timebase.ctrl.step &&
                  !bdc_tb.u_dut.u_timebase.ctrl.load &&
                  !bdc_tb.u_dut.u_timebase.ctrl.step_ns[NS_W-1] &&
                  bdc_tb.u_dut.u_timebase.ctrl.step_ns != '0)
    note("step_positive");

  step_negative :
  cover property (@(posedge clk) bdc_tb.u_dut.u_timebase.ctrl.step &&
                  !bdc_tb.u_dut.u_timebase.ctrl.load &&
                  bdc_tb.u_dut.u_timebase.ctrl.step_ns[NS_W-1])
    note("step_negative");

  // DMA completions, one point per error code

  logic       dma_completion;
  logic [2:0] dma_result;
  logic [3:0] dma_detail;

  assign dma_completion = bdc_tb.u_dut.u_dma.u_complete.job_valid &&
      bdc_tb.u_dut.u_dma.u_complete.job_ready && bdc_tb.u_dut.u_dma.u_complete.job_completion;
  assign dma_result = bdc_tb.u_dut.u_dma.u_complete.completion_data[3:1];
  assign dma_detail = bdc_tb.u_dut.u_dma.u_complete.completion_data[7:4];

  dma_rejected_too_long :
  cover property (@(posedge clk) dma_completion && dma_result == 3'd4 && dma_detail == 4'd1)
    note("dma_rejected_too_long");

  dma_rejected_gate_timeout :
  cover property (@(posedge clk) dma_completion && dma_result == 3'd4 && dma_detail == 4'd2)
    note("dma_rejected_gate_timeout");

  dma_error_descriptor_read :
  cover property (@(posedge clk) dma_completion && dma_result == 3'd5 && dma_detail == 4'd1)
    note("dma_error_descriptor_read");

  dma_error_malformed :
  cover property (@(posedge clk) dma_completion && dma_result == 3'd5 && dma_detail == 4'd2)
    note("dma_error_malformed");

  dma_error_buffer_read :
  cover property (@(posedge clk) dma_completion && dma_result == 3'd5 && dma_detail == 4'd3)
    note("dma_error_buffer_read");

  dma_error_buffer_write :
  cover property (@(posedge clk) dma_completion && dma_result == 3'd5 && dma_detail == 4'd4)
    note("dma_error_buffer_write");

  // per ring

  for (genvar r = 0; r < RINGS; r++) begin : g_ring

    // break sources, each alone in the cycle that breaks the ring
    logic [6:0] kinds;
    logic       event_taken;
    logic       enter;

    // A break event on a broken ring that was found closed is no entry into
    // broken mode, so an entry needs another mode in the cycle of the event.
    assign kinds = bdc_tb.u_dut.g_ring[r].u_ring.u_redundancy.kinds_break;
    assign event_taken = bdc_tb.u_dut.g_ring[r].u_ring.u_redundancy.enter_broken;
    assign enter = event_taken && bdc_tb.u_dut.g_ring[r].u_ring.u_redundancy.mode_q != MODE_BROKEN;

    // every break, with the event kinds that gave it
    break_entered :
    cover property (@(posedge clk) enter) begin
      note("break_entered");
      $display("bdc_tb_cover: ring %0d broken by event kinds %b at %0t", r, kinds, $time);
    end

    break_link_down_alone :
    cover property (@(posedge clk) enter && kinds == 7'(1 << EVENT_LINK_DOWN))
      note("break_link_down_alone");

    // a copy back on its launch port also comes back short of hops
    break_wrong_port_alone :
    cover property (@(posedge clk) enter && kinds[EVENT_WRONG_PORT] &&
                    (kinds & ~7'(1 << EVENT_SHORT_HOP)) == 7'(1 << EVENT_WRONG_PORT))
      note("break_wrong_port_alone");

    break_short_hop_alone :
    cover property (@(posedge clk) enter && kinds == 7'(1 << EVENT_SHORT_HOP))
      note("break_short_hop_alone");

    break_truncated_alone :
    cover property (@(posedge clk) enter && kinds == 7'(1 << EVENT_TRUNCATED))
      note("break_truncated_alone");

    break_missing_alone :
    cover property (@(posedge clk) enter && kinds == 7'(1 << EVENT_MISSING))
      note("break_missing_alone");

    break_wkc_short_alone :
    cover property (@(posedge clk) enter && kinds == 7'(1 << EVENT_WKC_SHORT))
      note("break_wkc_short_alone");

    // a break event taken while the ring is already broken
    break_event_broken :
    cover property (@(posedge clk) event_taken && !enter) begin
      note("break_event_broken");
      $display("bdc_tb_cover: ring %0d took a break event in broken mode at %0t", r, $time);
    end

    // a break that cut a frame on its way round
    break_mid_frame :
    cover property (@(posedge clk) enter && kinds[EVENT_TRUNCATED]) note("break_mid_frame");

    // segment of the position, as it is taken
    logic              position_take;
    logic [NODE_W-1:0] position_value;
    logic [NODE_W-1:0] node_count;

    assign position_take = bdc_tb.u_dut.g_ring[r].u_ring.u_redundancy.position_take &&
        bdc_tb.u_dut.g_ring[r].u_ring.u_redundancy.mode_q == MODE_BROKEN && !event_taken;
    assign position_value = bdc_tb.u_dut.g_ring[r].u_ring.u_redundancy.position_value;
    assign node_count = bdc_tb.u_dut.g_ring[r].u_ring.u_redundancy.node_count;

    break_first_segment :
    cover property (@(posedge clk) position_take && position_value == '0)
      note("break_first_segment");

    break_last_segment :
    cover property (@(posedge clk) position_take && position_value == node_count &&
                    node_count > NODE_W'(2))
      note("break_last_segment");

    break_middle_segment :
    cover property (@(posedge clk) position_take && position_value != '0 &&
                    position_value != node_count)
      note("break_middle_segment");

    // shadow bank swapped while frames of the old bank are out
    shadow_swap_in_flight :
    cover property (@(posedge clk) bdc_tb.u_dut.g_ring[r].u_ring.u_sched.swap_fire &&
                    bdc_tb.u_dut.g_ring[r].u_ring.u_tracker.tags_live != '0)
      note("shadow_swap_in_flight");

    // every rejection reason of the commit check
    logic       commit_rejected;
    logic [3:0] commit_reason;

    assign commit_rejected = bdc_tb.u_dut.g_ring[r].u_ring.u_sched.u_table.table_event &&
        bdc_tb.u_dut.g_ring[r].u_ring.u_sched.u_table.rejected;
    assign commit_reason = bdc_tb.u_dut.g_ring[r].u_ring.u_sched.u_table.reason;

    commit_rejected_slot0 :
    cover property (@(posedge clk) commit_rejected && commit_reason == 4'd1)
      note("commit_rejected_slot0");

    commit_rejected_order :
    cover property (@(posedge clk) commit_rejected && commit_reason == 4'd2)
      note("commit_rejected_order");

    commit_rejected_offset :
    cover property (@(posedge clk) commit_rejected && commit_reason == 4'd3)
      note("commit_rejected_offset");

    commit_rejected_range :
    cover property (@(posedge clk) commit_rejected && commit_reason == 4'd4)
      note("commit_rejected_range");

    commit_rejected_length :
    cover property (@(posedge clk) commit_rejected && commit_reason == 4'd5)
      note("commit_rejected_length");

    commit_rejected_image :
    cover property (@(posedge clk) commit_rejected && commit_reason == 4'd6)
      note("commit_rejected_image");

    commit_rejected_command :
    cover property (@(posedge clk) commit_rejected && commit_reason == 4'd7)
      note("commit_rejected_command");

    commit_rejected_overlap :
    cover property (@(posedge clk) commit_rejected && commit_reason == 4'd8)
      note("commit_rejected_overlap");

    // node time wrapping between the two latches that one read returns
    logic dc_node;

    assign dc_node = bdc_tb.u_dut.g_ring[r].u_ring.u_dc_engine.node_valid &&
        bdc_tb.u_dut.g_ring[r].u_ring.u_dc_engine.node_ready &&
        bdc_tb.u_dut.g_ring[r].u_ring.u_dc_engine.node_job.kind inside
        {DC_JOB_READ_FIRST, DC_JOB_READ_LATCH};

    latch_time_wrap :
    cover property (@(posedge clk) dc_node &&
                    bdc_tb.u_dut.g_ring[r].u_ring.u_dc_engine.node_data[63:32] <
                    bdc_tb.u_dut.g_ring[r].u_ring.u_dc_engine.node_data[31:0])
      note("latch_time_wrap");

    for (genvar c = 0; c < COPIES; c++) begin : g_port
      // caught copy sent on from the other port
      forward_launched :
      cover property (@(posedge clk)
                      bdc_tb.u_dut.g_ring[r].u_ring.g_port[c].u_tx_mux.report_valid &&
                      bdc_tb.u_dut.g_ring[r].u_ring.g_port[c].u_tx_mux.report_ready &&
                      bdc_tb.u_dut.g_ring[r].u_ring.g_port[c].u_tx_mux.report.launched &&
                      bdc_tb.u_dut.g_ring[r].u_ring.g_port[c].u_tx_mux.report.source ==
                      SOURCE_FORWARD)
        note("forward_launched");

      // acyclic frame kept back for the guard band
      guard_refused :
      cover property (@(posedge clk)
                      bdc_tb.u_dut.g_ring[r].u_ring.g_port[c].u_tx_mux.gate_rsp_valid &&
                      !bdc_tb.u_dut.g_ring[r].u_ring.g_port[c].u_tx_mux.gate_rsp_open)
        note("guard_refused");
    end
  end

endmodule

bind bdc_tb bdc_tb_cover u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .gmii_tx_rst_n(gmii_tx_rst_n),
    .gmii_rx_rst_n(gmii_rx_rst_n),
    .gmii_tx_en   (gmii_tx_en),
    .gmii_rx_dv   (gmii_rx_dv)
);
