module bdc_sync_io #(
    parameter type ctrl_t = bdc_pkg::bdc_sync_io_ctrl_t,
    parameter type status_t = bdc_pkg::bdc_sync_io_status_t,
    parameter type ring_ctrl_t = bdc_pkg::bdc_ring_ctrl_t
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  ctrl_t                                        ctrl,
    output status_t                                      status,
    // only the cycle settings of each ring are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  ring_ctrl_t                                   ring_ctrl    [bdc_pkg::RINGS],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               [     bdc_pkg::RINGS-1:0] ring_running,
    // first boundary of each ring after a step, from its scheduler
    input  logic               [     bdc_pkg::RINGS-1:0] grid_valid,
    input  logic               [      bdc_pkg::NS_W-1:0] grid_ns      [bdc_pkg::RINGS],
    input  logic               [                   15:0] grid_position[bdc_pkg::RINGS],
    // the fraction is not needed, because every programmed time is whole
    /* verilator lint_off UNUSEDSIGNAL */
    input  bdc_pkg::bdc_time_t                           system_time,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               [   bdc_pkg::EPOCH_W-1:0] epoch,
    output logic               [bdc_pkg::SYNC_LINES-1:0] sync_out,
    input  logic               [bdc_pkg::SYNC_LINES-1:0] latch_in
);

  import bdc_pkg::*;

  localparam int unsigned HalfW = 32;

  // time one cycle late, with the step flag of that value
  logic [   NS_W-1:0] sample_ns_q;
  logic [EPOCH_W-1:0] epoch_q;
  logic               stepped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_ns_q <= '0;
      epoch_q     <= '0;
      stepped_q   <= 1'b0;
    end else begin
      sample_ns_q <= system_time.ns;
      epoch_q     <= epoch;
      stepped_q   <= epoch != epoch_q;
    end
  end

  // ring cycle settings and slow cycle length
  logic [RINGS-1:0] ring_active_q;
  logic [RINGS-1:0] ring_start_q;
  logic [RINGS-1:0] ring_summing_q;
  logic [ NS_W-1:0] ring_start_ns_q[RINGS];
  logic [HalfW-1:0] ring_fast_ns_q [RINGS];
  logic [     15:0] ring_multiple_q[RINGS];
  logic [     15:0] ring_steps_q   [RINGS];
  logic [     32:0] ring_slow_ns_q [RINGS];

  for (genvar r = 0; r < RINGS; r++) begin : g_ring
    logic [HalfW:0] slow_sum_q;
    logic           sum_valid_q;

    // The sum is registered and taken every second cycle, so that the add and
    // the saturation are not one path.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slow_sum_q <= '0;
      end else begin
        slow_sum_q <= {1'b0, ring_slow_ns_q[r][HalfW-1:0]} + {1'b0, ring_fast_ns_q[r]};
      end
    end

    // The slow cycle is summed one fast cycle a step, to avoid a multiplier.
    // Its length only checks the phase, so a sum past 32 bits is held there.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sum_valid_q        <= 1'b0;
        ring_active_q[r]   <= 1'b0;
        ring_start_q[r]    <= 1'b0;
        ring_summing_q[r]  <= 1'b0;
        ring_start_ns_q[r] <= '0;
        ring_fast_ns_q[r]  <= '0;
        ring_multiple_q[r] <= 16'd1;
        ring_steps_q[r]    <= '0;
        ring_slow_ns_q[r]  <= '0;
      end else if (!ring_running[r]) begin
        ring_active_q[r]  <= 1'b0;
        ring_start_q[r]   <= 1'b0;
        ring_summing_q[r] <= 1'b0;
      end else if (!ring_active_q[r] && !ring_summing_q[r]) begin
        ring_start_ns_q[r] <= ring_ctrl[r].start_ns;
        ring_fast_ns_q[r] <= ring_ctrl[r].fast_cycle_ns;
        ring_multiple_q[r] <= (ring_ctrl[r].slow_multiple == '0) ? 16'd1 :
            ring_ctrl[r].slow_multiple;
        ring_steps_q[r] <= '0;
        ring_slow_ns_q[r] <= '0;
        sum_valid_q <= 1'b0;
        ring_summing_q[r] <= ring_ctrl[r].fast_cycle_ns != '0;
      end else if (ring_summing_q[r]) begin
        sum_valid_q <= !sum_valid_q;
        if (sum_valid_q) begin
          if (slow_sum_q[HalfW] || ring_slow_ns_q[r][HalfW]) begin
            ring_slow_ns_q[r][HalfW] <= 1'b1;
          end else begin
            ring_slow_ns_q[r][HalfW-1:0] <= slow_sum_q[HalfW-1:0];
          end
          ring_steps_q[r] <= ring_steps_q[r] + 16'd1;
          if (ring_steps_q[r] + 16'd1 == ring_multiple_q[r]) begin
            ring_summing_q[r] <= 1'b0;
            ring_active_q[r]  <= 1'b1;
            ring_start_q[r]   <= 1'b1;
          end
        end
      end else begin
        ring_start_q[r] <= 1'b0;
      end
    end
  end

  // grid after a step
  logic [RINGS-1:0] grid_valid_q;
  logic [ NS_W-1:0] grid_ns_q      [RINGS];
  logic [     15:0] grid_position_q[RINGS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_valid_q <= '0;
      for (int r = 0; r < RINGS; r++) begin
        grid_ns_q[r]       <= '0;
        grid_position_q[r] <= '0;
      end
    end else begin
      grid_valid_q <= grid_valid;
      for (int r = 0; r < RINGS; r++) begin
        if (grid_valid[r]) begin
          grid_ns_q[r]       <= grid_ns[r];
          grid_position_q[r] <= grid_position[r];
        end
      end
    end
  end

  // sync outputs
  for (genvar k = 0; k < SYNC_LINES; k++) begin : g_sync
    localparam int unsigned Ring = k / SYNC_PER_RING;

    bdc_sync_pulse #(
        .settings_t(bdc_sync_out_ctrl_t)
    ) u_pulse (
        .clk          (clk),
        .rst_n        (rst_n),
        .settings     (ctrl.sync[k]),
        .active       (ring_active_q[Ring] && ring_running[Ring]),
        .start        (ring_start_q[Ring]),
        .start_ns     (ring_start_ns_q[Ring]),
        .fast_ns      (ring_fast_ns_q[Ring]),
        .slow_multiple(ring_multiple_q[Ring]),
        .slow_ns      (ring_slow_ns_q[Ring]),
        .now_ns       (system_time.ns),
        .sample_ns    (sample_ns_q),
        .stepped      (stepped_q),
        .grid_valid   (grid_valid_q[Ring]),
        .grid_ns      (grid_ns_q[Ring]),
        .grid_position(grid_position_q[Ring]),
        .sync_out     (sync_out[k])
    );
  end

  // latch inputs
  logic [SYNC_LINES-1:0] recorded;

  for (genvar k = 0; k < SYNC_LINES; k++) begin : g_latch
    bdc_sync_latch #(
        .record_t(bdc_latch_record_t)
    ) u_latch (
        .clk        (clk),
        .rst_n      (rst_n),
        .latch_in   (latch_in[k]),
        .rise_enable(ctrl.latch_rise[k]),
        .fall_enable(ctrl.latch_fall[k]),
        .clear      (ctrl.latch_clear[k]),
        .edge_ns    (sample_ns_q),
        .record     (status.latch[k]),
        .recorded   (recorded[k])
    );
  end

  assign status.latch_event = |recorded;

`ifndef SYNTHESIS
  for (genvar k = 0; k < SYNC_LINES; k++) begin : g_check
    localparam int unsigned Ring = k / SYNC_PER_RING;

    assert property (@(posedge clk) disable iff (!rst_n) !ring_running[Ring] |=> !sync_out[k])
    else $error("bdc_sync_io: sync output %0d high while its ring is not running", k);
  end

  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      ring_active_q[0]
  ) || $rose(
      ring_active_q[1]
  ) |-> (ring_start_q & ring_active_q) != '0)
  else $error("bdc_sync_io: ring became active without a start");

  assert property (@(posedge clk) disable iff (!rst_n) status.latch_event |-> |recorded)
  else $error("bdc_sync_io: latch event without a record");
`endif

endmodule
