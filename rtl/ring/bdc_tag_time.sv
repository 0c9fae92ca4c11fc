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

  logic [          31:0] steady;
  logic [          31:0] now_aligned;
  logic [   EPOCH_W-1:0] epoch_aligned;
  logic [          31:0] shift_q       [EPOCHS];
  logic [   EPOCH_W-1:0] shift_epoch_q [EPOCHS];
  logic [    EPOCHS-1:0] shift_valid_q;
  logic [IndexWidth-1:0] index;
  logic [IndexWidth-1:0] current_index;

  // the steady time's own shift is left for the table below
  /* verilator lint_off PINCONNECTEMPTY */
  bdc_steady_time u_steady (
      .clk           (clk),
      .rst_n         (rst_n),
      .now_ns        (now_ns),
      .epoch         (epoch),
      .steady_ns     (steady),
      .shift         (),
      .shift_valid   (),
      .now_aligned_ns(now_aligned),
      .epoch_aligned (epoch_aligned)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign steady_ns = steady;

  // offset of each recent epoch, rewritten while it is current
  assign current_index = epoch_aligned[IndexWidth-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_valid_q <= '0;
      for (int e = 0; e < EPOCHS; e++) begin
        shift_q[e] <= '0;
        shift_epoch_q[e] <= '0;
      end
    end else begin
      shift_valid_q[current_index] <= 1'b1;
      shift_q[current_index] <= steady - now_aligned;
      shift_epoch_q[current_index] <= epoch_aligned;
    end
  end

  // An epoch older than the table falls back to the current offset, which
  // the tracker's documents give as the limit of steps a frame may see.
  assign index = shift_epoch[IndexWidth-1:0];
  assign shift = shift_valid_q[index] && shift_epoch_q[index] == shift_epoch ?
      shift_q[index] : shift_q[current_index];

endmodule
