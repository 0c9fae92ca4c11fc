module bdc_tag_time #(
    parameter int unsigned EPOCHS = 4
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // low half of the system time
    input  logic [                31:0] now_ns,
    input  logic [bdc_pkg::EPOCH_W-1:0] epoch,
    // time in ns that a step does not move, modulo 2^32
    output logic [                31:0] steady_ns,
    // added to the low half of a system time of that epoch to give steady time
    input  logic [bdc_pkg::EPOCH_W-1:0] shift_epoch,
    output logic [                31:0] shift
);

  import bdc_pkg::*;

  localparam int unsigned IndexWidth = $clog2(EPOCHS);

  logic [          31:0] now_q;
  logic [          31:0] now_aligned_q;
  logic [   EPOCH_W-1:0] epoch_q;
  logic [   EPOCH_W-1:0] epoch_aligned_q;
  logic [           7:0] advance_q;
  logic [          31:0] steady_q;
  logic                  primed_q;
  logic [          31:0] shift_q         [EPOCHS];
  logic [   EPOCH_W-1:0] shift_epoch_q   [EPOCHS];
  logic [    EPOCHS-1:0] shift_valid_q;
  logic [IndexWidth-1:0] index;
  logic [IndexWidth-1:0] current_index;

  // Steady time follows the advance of the system time, except that a tick
  // which shows a step advances it by 2 ns. It therefore falls behind the
  // true time by less than a nanosecond a step, so a deadline kept in it is
  // honoured late, never early.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
      epoch_q <= '0;
      advance_q <= '0;
      steady_q <= '0;
      now_aligned_q <= '0;
      epoch_aligned_q <= '0;
      primed_q <= 1'b0;
    end else begin
      primed_q <= 1'b1;
      now_q <= now_ns;
      epoch_q <= epoch;
      advance_q <= epoch != epoch_q ? 8'd2 : now_ns[7:0] - now_q[7:0];
      steady_q <= steady_q + 32'(advance_q);
      now_aligned_q <= now_q;
      epoch_aligned_q <= epoch_q;
    end
  end

  assign steady_ns = steady_q;

  // offset of each recent epoch, rewritten while it is current
  assign current_index = epoch_aligned_q[IndexWidth-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_valid_q <= '0;
      for (int e = 0; e < EPOCHS; e++) begin
        shift_q[e] <= '0;
        shift_epoch_q[e] <= '0;
      end
    end else begin
      shift_valid_q[current_index] <= 1'b1;
      shift_q[current_index] <= steady_q - now_aligned_q;
      shift_epoch_q[current_index] <= epoch_aligned_q;
    end
  end

  // An epoch older than the table falls back to the current offset, which
  // the tracker's documents give as the limit of steps a frame may see.
  assign index = shift_epoch[IndexWidth-1:0];
  assign shift = shift_valid_q[index] && shift_epoch_q[index] == shift_epoch ?
      shift_q[index] : shift_q[current_index];

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({now_ns, epoch}))
  else $error("bdc_tag_time: unknown time or epoch");

  // the time advances a few ns a tick between steps
  assert property (@(posedge clk) disable iff (!rst_n)
                   primed_q && epoch == epoch_q |-> now_ns - now_q < 32'd8)
  else $error("bdc_tag_time: the time moved without a new epoch");
`endif

endmodule
