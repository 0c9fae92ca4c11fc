module bdc_tb_core_clock (
    output logic        clk,
    output longint      cycle_count,
    output logic [63:0] now_ns
);

  int     tick_remainder;
  // a step of the time, applied at the next edge
  longint step_ns = 0;

  initial begin
    clk = 1'b0;
    forever #1.0415 clk = ~clk;
  end

  // 25/12 ns a tick, kept exact
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (tick_remainder == 11) begin
      now_ns <= now_ns + 3 + step_ns;
      tick_remainder <= 0;
    end else begin
      now_ns <= now_ns + 2 + step_ns;
      tick_remainder <= tick_remainder + 1;
    end
    step_ns = 0;
  end

  function automatic void step(longint delta_ns);
    step_ns = delta_ns;
  endfunction

  function automatic void start(logic [63:0] start_ns);
    now_ns = start_ns;
    tick_remainder = 0;
    cycle_count = 0;
  endfunction

endmodule
