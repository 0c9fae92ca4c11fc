module bdc_fast_cycle_wait (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        waiting,
    input  logic [31:0] now_low_ns,
    input  logic [31:0] fast_cycle_ns,
    input  logic [15:0] slow_multiple,
    output logic        waited_out
);

  logic        waiting_q;
  logic [31:0] now_q;
  logic [31:0] fast_cycle_q;
  logic [31:0] mark_q;
  logic [31:0] elapsed_q;
  logic        cycle_past_q;
  logic [16:0] cycles_q;
  logic        waited_out_q;
  logic [16:0] wait_limit;

  assign wait_limit = slow_multiple == '0 ? 17'd1 : {1'b0, slow_multiple};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
      now_q <= '0;
      fast_cycle_q <= '0;
      mark_q <= '0;
      elapsed_q <= '0;
      cycle_past_q <= 1'b0;
      cycles_q <= '0;
      waited_out_q <= 1'b0;
    end else begin
      // the time and the cycle length are taken into flops first, because
      // they come from across the ring
      now_q <= now_low_ns;
      fast_cycle_q <= fast_cycle_ns;
      elapsed_q <= now_q - mark_q;
      cycle_past_q <= elapsed_q >= fast_cycle_q;
      if (!waiting) begin
        waiting_q <= 1'b0;
        cycles_q  <= '0;
      end else if (!waiting_q) begin
        waiting_q <= 1'b1;
        mark_q <= now_q;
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

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(waited_out))
  else $error("bdc_fast_cycle_wait: unknown output");

  assert property (@(posedge clk) disable iff (!rst_n) waited_out |-> $past(waiting_q))
  else $error("bdc_fast_cycle_wait: waited out without a wait");
`endif

endmodule
