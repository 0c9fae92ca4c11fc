module bdc_fast_cycle_wait (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        waiting,
    input  logic [                31:0] now_low_ns,
    input  logic [bdc_pkg::EPOCH_W-1:0] epoch,
    input  logic [                31:0] fast_cycle_ns,
    input  logic [                15:0] slow_multiple,
    output logic                        waited_out,
    // a step or load of the time came during the present wait
    output logic                        stepped
);

  import bdc_pkg::*;

  logic [       31:0] steady_ns;
  // only the steady time is needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [       31:0] shift;
  logic               shift_valid;
  logic [       31:0] now_aligned_ns;
  logic [EPOCH_W-1:0] epoch_aligned;
  /* verilator lint_on UNUSEDSIGNAL */

  // A step or load does not move steady time, so the wait is a slow cycle
  // of elapsed time whatever the steps in it.
  bdc_steady_time u_time (
      .clk           (clk),
      .rst_n         (rst_n),
      .now_ns        (now_low_ns),
      .epoch         (epoch),
      .steady_ns     (steady_ns),
      .shift         (shift),
      .shift_valid   (shift_valid),
      .now_aligned_ns(now_aligned_ns),
      .epoch_aligned (epoch_aligned)
  );

  logic               waiting_q;
  logic [EPOCH_W-1:0] epoch_q;
  logic               stepped_q;
  logic [       31:0] fast_cycle_q;
  logic [       31:0] mark_q;
  logic [       31:0] elapsed_q;
  logic               cycle_past_q;
  logic [       16:0] cycles_q;
  logic               waited_out_q;
  logic [       16:0] wait_limit;

  assign wait_limit = slow_multiple == '0 ? 17'd1 : {1'b0, slow_multiple};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
      epoch_q <= '0;
      stepped_q <= 1'b0;
      fast_cycle_q <= '0;
      mark_q <= '0;
      elapsed_q <= '0;
      cycle_past_q <= 1'b0;
      cycles_q <= '0;
      waited_out_q <= 1'b0;
    end else begin
      // the cycle length is taken into a flop first, because it comes from
      // across the ring
      fast_cycle_q <= fast_cycle_ns;
      epoch_q <= epoch;
      stepped_q <= waiting && (epoch != epoch_q || (waiting_q && stepped_q));
      elapsed_q <= 32'(split_difference(steady_ns, mark_q));
      cycle_past_q <= elapsed_q >= fast_cycle_q;
      if (!waiting) begin
        waiting_q <= 1'b0;
        cycles_q  <= '0;
      end else if (!waiting_q) begin
        waiting_q <= 1'b1;
        mark_q <= steady_ns;
        elapsed_q <= '0;
        cycle_past_q <= 1'b0;
      end else if (cycle_past_q) begin
        // a fast cycle has passed since the mark; both stages restart from
        // zero, because they still hold the old mark's time
        mark_q <= mark_q + fast_cycle_q;
        elapsed_q <= '0;
        cycle_past_q <= 1'b0;
        cycles_q <= cycles_q + 1'b1;
      end
      waited_out_q <= waiting_q && cycles_q >= wait_limit;
    end
  end

  assign waited_out = waited_out_q;
  assign stepped = stepped_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({waited_out, stepped}))
  else $error("bdc_fast_cycle_wait: unknown output");

  assert property (@(posedge clk) disable iff (!rst_n) waited_out |-> $past(waiting_q))
  else $error("bdc_fast_cycle_wait: waited out without a wait");

  assert property (@(posedge clk) disable iff (!rst_n) stepped |-> $past(waiting))
  else $error("bdc_fast_cycle_wait: step seen outside a wait");
`endif

endmodule
