module bdc_fifo_agent #(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned WIDTH = 8,
    parameter bit FALL_THROUGH = 1'b0,
    parameter int unsigned STREAM = 0
) (
    input  logic clk,
    input  logic rst_n,
    input  int   seed,
    output int   transfers,
    output int   full_cycles,
    output int   errors
);

  `include "bdc_common_tb_random.svh"

  typedef logic [WIDTH-1:0] word_t;
  localparam int unsigned CountWidth = $clog2(DEPTH + 1);

  logic                   flush;
  logic                   in_valid;
  logic                   in_ready;
  word_t                  in_data;
  logic                   out_valid;
  logic                   out_ready;
  word_t                  out_data;
  logic  [CountWidth-1:0] count;

  bdc_fifo #(
      .data_t      (word_t),
      .DEPTH       (DEPTH),
      .FALL_THROUGH(FALL_THROUGH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  word_t              expected            [$];
  logic        [31:0] state;
  int unsigned        in_rate;
  int unsigned        out_rate;
  int unsigned        cycles_out_of_reset;
  int unsigned        phase_left;

  // stimulus changes on the falling edge
  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      out_ready <= 1'b0;
      flush <= 1'b0;
      in_data <= '0;
    end else begin
      if (phase_left == 0) begin
        // bursts, stalls and balanced traffic in turn
        in_rate = tb_random(state) % 101;
        out_rate = tb_random(state) % 101;
        phase_left = 20 + tb_random(state) % 400;
      end else begin
        phase_left--;
      end

      // a held word stays put until taken
      if (!(in_valid && !in_ready) || flush) begin
        in_valid <= (tb_random(state) % 100) < in_rate;
        in_data <= word_t'({
          tb_random(state), tb_random(state), tb_random(state), tb_random(state)
        });
      end
      out_ready <= (tb_random(state) % 100) < out_rate;
      flush <= (tb_random(state) % 1000) == 0;
    end
  end

  initial begin
    transfers = 0;
    full_cycles = 0;
    errors = 0;
    phase_left = 0;
    cycles_out_of_reset = 0;
    wait (seed != 0);
    state = tb_seed(seed, STREAM);
  end

  // reference queue and checks on the rising edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
      cycles_out_of_reset <= 0;
    end else begin
      int unsigned size;
      logic expect_ready;
      logic expect_valid;
      size = expected.size();
      expect_ready = (cycles_out_of_reset > 0) && (size < DEPTH) && !flush;
      expect_valid = ((size != 0) || (FALL_THROUGH && in_valid && expect_ready)) && !flush;

      if (count !== CountWidth'(size)) begin
        $error("fifo %0d: count %0d, expected %0d", STREAM, count, size);
        errors++;
      end
      if (in_ready !== expect_ready) begin
        $error("fifo %0d: in_ready %b, expected %b", STREAM, in_ready, expect_ready);
        errors++;
      end
      if (out_valid !== expect_valid) begin
        $error("fifo %0d: out_valid %b, expected %b size %0d", STREAM, out_valid, expect_valid,
               size);
        errors++;
      end

      if (size == DEPTH) begin
        full_cycles++;
      end

      if (in_valid && in_ready) begin
        expected.push_back(in_data);
      end
      if (out_valid && out_ready) begin
        if (expected.size() == 0) begin
          $error("fifo %0d: word read with nothing expected", STREAM);
          errors++;
        end else begin
          word_t want;
          want = expected.pop_front();
          if (out_data !== want) begin
            $error("fifo %0d: read %h, expected %h", STREAM, out_data, want);
            errors++;
          end
          transfers++;
        end
      end
      if (flush) begin
        expected.delete();
      end
      cycles_out_of_reset <= cycles_out_of_reset + 1;
    end
  end

endmodule
