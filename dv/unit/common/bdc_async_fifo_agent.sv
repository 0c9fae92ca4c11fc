module bdc_async_fifo_agent #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 8,
    parameter realtime WR_HALF_PERIOD = 4.0,
    parameter realtime RD_HALF_PERIOD = 1.0415,
    parameter int unsigned STREAM = 0
) (
    input  int   seed,
    input  logic stop,
    output int   transfers,
    output int   side_resets,
    output int   first_cycle_writes,
    output int   errors,
    output logic drained
);

  `include "bdc_common_tb_random.svh"

  typedef logic [WIDTH-1:0] word_t;
  localparam int unsigned CountWidth = $clog2(DEPTH) + 1;
  // release delay of the two-stage synchronizer plus the ready register
  localparam int unsigned ReadyEdges = 3;

  logic                   wr_clk;
  logic                   wr_rst_n;
  logic                   in_valid;
  logic                   in_ready;
  word_t                  in_data;
  logic  [CountWidth-1:0] wr_count;
  logic                   rd_clk;
  logic                   rd_rst_n;
  logic                   out_valid;
  logic                   out_ready;
  word_t                  out_data;
  logic  [CountWidth-1:0] rd_count;

  bdc_async_fifo #(
      .data_t(word_t),
      .DEPTH (DEPTH)
  ) u_dut (
      .wr_clk   (wr_clk),
      .wr_rst_n (wr_rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .wr_count (wr_count),
      .rd_clk   (rd_clk),
      .rd_rst_n (rd_rst_n),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .rd_count (rd_count)
  );

  word_t              expected            [$];
  logic        [31:0] wr_state;
  logic        [31:0] rd_state;
  logic        [31:0] reset_state;
  int unsigned        edges_since_release;
  int unsigned        in_rate;
  int unsigned        out_rate;

  initial begin
    wr_clk = 1'b0;
    #(WR_HALF_PERIOD / 3);
    forever #(WR_HALF_PERIOD) wr_clk = !wr_clk;
  end

  initial begin
    rd_clk = 1'b0;
    forever #(RD_HALF_PERIOD) rd_clk = !rd_clk;
  end

  initial begin
    transfers = 0;
    wr_edges_in_reset = 0;
    rd_edges_in_reset = 0;
    side_resets = 0;
    first_cycle_writes = 0;
    errors = 0;
    in_rate = 50;
    out_rate = 50;
    wait (seed != 0);
    wr_state = tb_seed(seed, 2 * STREAM);
    rd_state = tb_seed(seed, 2 * STREAM + 1);
    reset_state = tb_seed(seed, 2 * STREAM + 40);
  end

  // resets of each side alone and of both, asserted anywhere in a cycle
  initial begin
    // resets fall after time zero, so a random start state sees the edge
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;
    #0.01;
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    wait (seed != 0);
    #(20 * WR_HALF_PERIOD);
    @(posedge wr_clk) #0.1 wr_rst_n = 1'b1;
    @(posedge rd_clk) #0.1 rd_rst_n = 1'b1;
    while (!stop) begin
      int unsigned choice;
      repeat (100 + tb_random(reset_state) % 1500) @(posedge rd_clk);
      if (stop) break;
      choice = tb_random(reset_state) % 3;
      repeat (tb_random(reset_state) % 40) #0.1;
      if (choice != 1) wr_rst_n = 1'b0;
      if (choice != 0) rd_rst_n = 1'b0;
      side_resets++;
      in_rate  = tb_random(reset_state) % 101;
      out_rate = tb_random(reset_state) % 101;
      repeat (1 + tb_random(reset_state) % 12) @(posedge wr_clk);
      if (!wr_rst_n) @(posedge wr_clk) #0.1 wr_rst_n = 1'b1;
      if (!rd_rst_n) @(posedge rd_clk) #0.1 rd_rst_n = 1'b1;
    end
  end

  // either reset flushes everything stored
  always @(negedge wr_rst_n or negedge rd_rst_n) begin
    expected.delete();
  end

  // write side stimulus on the falling edge
  always @(negedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      in_valid <= 1'b0;
      in_data  <= '0;
    end else if (!(in_valid && !in_ready)) begin
      in_valid <= !stop && ((tb_random(wr_state) % 100) < in_rate);
      in_data  <= word_t'({tb_random(wr_state), tb_random(wr_state)});
    end
  end

  // A reset edge that meets a clock edge in the same step is a race in any
  // simulator, so checks of that edge are skipped.
  logic both_high;
  logic both_high_settled;
  logic ambiguous_release;

  // a reset made inside the FIFO may start low without an edge, so the
  // in-reset checks begin at the second edge of a reset
  int unsigned wr_edges_in_reset;
  int unsigned rd_edges_in_reset;

  assign both_high = wr_rst_n && rd_rst_n;
  assign #0.05 both_high_settled = both_high;

  always @(posedge wr_clk) begin
    if (both_high) wr_edges_in_reset <= 0;
    if (!both_high) begin
      edges_since_release <= 0;
      wr_edges_in_reset   <= wr_edges_in_reset + 1;
      ambiguous_release   <= 1'b0;
      if (!both_high_settled && wr_edges_in_reset > 0 && in_ready !== 1'b0) begin
        $error("async fifo %0d: in_ready %b while a side is in reset", STREAM, in_ready);
        errors++;
      end
    end else if (!both_high_settled) begin
      ambiguous_release <= 1'b1;
    end else begin
      if (!ambiguous_release) begin
        if (edges_since_release < ReadyEdges && in_ready !== 1'b0) begin
          $error("async fifo %0d: in_ready early, %0d edges after reset", STREAM,
                 edges_since_release);
          errors++;
        end
        if (edges_since_release == ReadyEdges && in_ready !== 1'b1) begin
          $error("async fifo %0d: in_ready late, %0d edges after reset", STREAM,
                 edges_since_release);
          errors++;
        end
        if (edges_since_release == ReadyEdges && in_valid && in_ready) begin
          first_cycle_writes++;
        end
      end
      if (in_valid && in_ready) begin
        expected.push_back(in_data);
      end
      if (edges_since_release <= ReadyEdges) begin
        edges_since_release <= edges_since_release + 1;
      end
    end
  end

  // read side
  always @(negedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      out_ready <= 1'b0;
    end else begin
      out_ready <= stop || ((tb_random(rd_state) % 100) < out_rate);
    end
  end

  always @(posedge rd_clk) begin
    if (both_high) rd_edges_in_reset <= 0;
    if (!both_high) begin
      rd_edges_in_reset <= rd_edges_in_reset + 1;
      if (!both_high_settled && rd_edges_in_reset > 0 && out_valid !== 1'b0) begin
        $error("async fifo %0d: out_valid %b while a side is in reset", STREAM, out_valid);
        errors++;
      end
    end else if (out_valid && out_ready) begin
      if (expected.size() == 0) begin
        $error("async fifo %0d: word read with nothing expected", STREAM);
        errors++;
      end else begin
        word_t want;
        want = expected.pop_front();
        if (out_data !== want) begin
          $error("async fifo %0d: read %h, expected %h", STREAM, out_data, want);
          errors++;
        end
        transfers++;
      end
    end
  end

  assign drained = (expected.size() == 0) && !out_valid && wr_rst_n && rd_rst_n;

endmodule
