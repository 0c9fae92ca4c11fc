module bdc_sync_gray_agent #(
    parameter int unsigned WIDTH = 6,
    parameter realtime SRC_HALF_PERIOD = 4.0,
    parameter realtime DST_HALF_PERIOD = 1.0415,
    parameter int unsigned STREAM = 0
) (
    input  int   seed,
    input  logic stop,
    output int   steps,
    output int   errors
);

  `include "bdc_common_tb_random.svh"

  typedef logic [WIDTH-1:0] count_t;
  localparam int unsigned Stages = 2;
  // source steps that fit in one destination period, rounded up
  localparam int unsigned StepsPerDst = int'((DST_HALF_PERIOD + SRC_HALF_PERIOD - 0.001) /
                                             SRC_HALF_PERIOD);
  // register, synchronizer and sampling phase, in source steps
  localparam int unsigned LagLimit = 1 + StepsPerDst * (Stages + 1) + 1;

  logic               src_clk;
  logic               dst_clk;
  logic               rst_n;
  count_t             src_count;
  count_t             dst_count;
  count_t             previous;
  logic        [31:0] state;
  int unsigned        dst_edges;

  bdc_sync_gray #(
      .WIDTH(WIDTH)
  ) u_dut (
      .src_clk  (src_clk),
      .src_rst_n(rst_n),
      .src_count(src_count),
      .dst_clk  (dst_clk),
      .dst_rst_n(rst_n),
      .dst_count(dst_count)
  );

  initial begin
    src_clk = 1'b0;
    #(SRC_HALF_PERIOD / 7);
    forever #(SRC_HALF_PERIOD) src_clk = !src_clk;
  end

  initial begin
    dst_clk = 1'b0;
    forever #(DST_HALF_PERIOD) dst_clk = !dst_clk;
  end

  initial begin
    steps  = 0;
    errors = 0;
    rst_n  = 1'b0;
    wait (seed != 0);
    state = tb_seed(seed, 60 + STREAM);
    repeat (4) @(posedge src_clk);
    #0.1 rst_n = 1'b1;
  end

  // the count steps by one or holds
  always @(posedge src_clk or negedge rst_n) begin
    if (!rst_n) begin
      src_count <= '0;
    end else if (!stop && tb_random(state) % 4 != 0) begin
      src_count <= src_count + 1'b1;
      steps++;
    end
  end

  always @(posedge dst_clk or negedge rst_n) begin
    if (!rst_n) begin
      previous  <= '0;
      dst_edges <= 0;
    end else begin
      count_t moved;
      count_t lag;
      moved = dst_count - previous;
      lag   = src_count - dst_count;
      if (moved > count_t'(StepsPerDst + 1)) begin
        $error("sync gray %0d: moved %0d in one edge", STREAM, moved);
        errors++;
      end
      if (lag > count_t'(LagLimit)) begin
        $error("sync gray %0d: %0d steps behind", STREAM, lag);
        errors++;
      end
      if (stop && dst_edges > 8 && lag != 0) begin
        $error("sync gray %0d: settled %0d steps behind", STREAM, lag);
        errors++;
      end
      previous <= dst_count;
      if (stop) dst_edges <= dst_edges + 1;
    end
  end

endmodule
