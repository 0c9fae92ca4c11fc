module bdc_steady_time (
    input  logic                        clk,
    input  logic                        rst_n,
    // low half of the system time
    input  logic [                31:0] now_ns,
    input  logic [bdc_pkg::EPOCH_W-1:0] epoch,
    // time in ns that a step or load does not move, modulo 2^32
    output logic [                31:0] steady_ns,
    // added to the low half of a time of the present epoch to give steady time
    output logic [                31:0] shift,
    output logic                        shift_valid,
    // the low half of the system time at the instant steady_ns stands for
    output logic [                31:0] now_aligned_ns,
    output logic [bdc_pkg::EPOCH_W-1:0] epoch_aligned
);

  import bdc_pkg::*;

  logic [       31:0] now_q;
  logic [       31:0] now_aligned_q;
  logic [EPOCH_W-1:0] epoch_q;
  logic [EPOCH_W-1:0] epoch_aligned_q;
  logic [        7:0] advance_q;
  logic [       31:0] steady_q;
  logic [       31:0] shift_q;
  logic [EPOCH_W-1:0] shift_epoch_q;
  logic [        2:0] primed_q;

  // Steady time follows the advance of the system time, except that the
  // tick which shows a step or load advances it by 2 ns. It therefore falls
  // behind elapsed time by less than a nanosecond a step, so a time kept in
  // it is reached late, never early. The first tick after a reset has no
  // earlier time to take a difference from, so it advances by 2 ns as well.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
      now_aligned_q <= '0;
      epoch_q <= '0;
      epoch_aligned_q <= '0;
      advance_q <= '0;
      steady_q <= '0;
      shift_q <= '0;
      shift_epoch_q <= '0;
      primed_q <= '0;
    end else begin
      primed_q <= {primed_q[1:0], 1'b1};
      now_q <= now_ns;
      epoch_q <= epoch;
      advance_q <= (epoch != epoch_q || !primed_q[0]) ? 8'd2 : now_ns[7:0] - now_q[7:0];
      steady_q <= steady_q + 32'(advance_q);
      now_aligned_q <= now_q;
      epoch_aligned_q <= epoch_q;
      shift_q <= steady_q - now_aligned_q;
      shift_epoch_q <= epoch_aligned_q;
    end
  end

  assign steady_ns = steady_q;
  assign now_aligned_ns = now_aligned_q;
  assign epoch_aligned = epoch_aligned_q;
  assign shift = shift_q;
  assign shift_valid = primed_q[2] && shift_epoch_q == epoch;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({now_ns, epoch}))
  else $error("bdc_steady_time: unknown time or epoch");

  // the time advances a few ns a tick between steps
  assert property (@(posedge clk) disable iff (!rst_n)
                   primed_q[0] && epoch == epoch_q |-> now_ns - now_q < 32'd8)
  else $error("bdc_steady_time: the time moved without a new epoch");

  // steady time stands for the aligned system time plus the shift
  assert property (@(posedge clk) disable iff (!rst_n)
                   shift_valid && epoch_aligned_q == epoch |->
                   steady_q == now_aligned_q + shift_q)
  else $error("bdc_steady_time: steady time and shift disagree");
`endif

endmodule
