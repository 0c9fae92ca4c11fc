module bdc_dc_engine_calc #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    localparam int unsigned EntryW = 256,
    localparam int unsigned IndexW = $clog2(Cfg.nodes)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              start,
    input  logic        [bdc_pkg::NODE_W-1:0] node_count,
    input  logic        [              2:0]   log2_rounds,
    input  logic        [              5:0]   log2_baseline,
    input  logic        [             31:0]   baseline_ns,
    // sums of the main device's own latches, in 1/256 ns
    input  logic        [             31:0]   sum_first,
    input  logic        [             31:0]   sum_last,
    // leave each node's path delay as written to it, for a healing
    input  logic                              keep_paths,
    // node table
    output logic                              access_read,
    output logic        [       IndexW-1:0]   access_index,
    input  logic        [       EntryW-1:0]   access_data,
    output logic                              access_write,
    output logic        [       IndexW-1:0]   access_write_index,
    output logic        [       EntryW-1:0]   access_write_data,
    // results
    output logic                              done,
    output logic        [             31:0]   ref_delay,
    output logic        [             31:0]   last_segment
);

  import bdc_pkg::*;

  localparam int unsigned WideW = 64;

  typedef enum logic [4:0] {
    CALC_IDLE,
    CALC_READ,
    CALC_WAIT,
    CALC_RATE,
    CALC_RATE_WAIT,
    CALC_ROUND_RATE,
    CALC_SCALE,
    CALC_SCALE_WAIT,
    CALC_ROUND_SCALE,
    CALC_SUM,
    CALC_SUM_SCALE,
    CALC_SEGMENT,
    CALC_FORWARD,
    CALC_SEGMENT_LESS,
    CALC_ROUND_SEGMENT,
    CALC_PATH,
    CALC_WRITE,
    CALC_ROUND_ADDEND,
    CALC_ROUND_LOW,
    CALC_ROUND_HIGH,
    CALC_DONE
  } calc_e;

  calc_e                    state_q;
  calc_e                    after_round_q;
  logic [NODE_W:0]          node_q;
  logic [EntryW-1:0]        entry_q;
  logic signed [WideW-1:0]  corr_first_q;
  logic signed [WideW-1:0]  corr_second_q;
  logic signed [WideW-1:0]  sum_q;
  logic signed [WideW-1:0]  sum_prev_q;
  logic signed [WideW-1:0]  diff_q;
  logic [31:0]              forward_prev_q;
  logic [32:0]              pair_q;
  logic [31:0]              path_q;
  logic [31:0]              segment_q;
  logic                     last_q;

  // rounding shift: x + 2^(s-1) - 1 + bit s of x, then shifted, ties to even
  logic signed [WideW-1:0]  round_in_q;
  logic [5:0]               round_shift_q;
  logic [32:0]              round_low_q;
  logic [31:0]              round_high_q;
  logic signed [WideW-1:0]  round_out;
  logic [WideW-1:0]         round_addend;
  logic [WideW-1:0]         round_addend_q;

  always_comb begin
    round_addend = '0;
    if (round_shift_q != '0) begin
      round_addend = (WideW'(1) << (round_shift_q - 1'b1)) - 1'b1 +
          WideW'(round_in_q[round_shift_q]);
    end
  end
  assign round_out = $signed({round_high_q, round_low_q[31:0]}) >>> round_shift_q;

  // shared multiplier
  logic                     mul_start;
  logic signed [31:0]       mul_a;
  logic signed [31:0]       mul_b;
  logic                     mul_done;
  logic signed [WideW-1:0]  mul_product;

  bdc_dc_engine_mul u_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (mul_start),
      .a      (mul_a),
      .b      (mul_b),
      .done   (mul_done),
      .product(mul_product)
  );

  // deviation of the measured baseline from its power of two
  logic signed [31:0] baseline_error;
  logic signed [31:0] baseline_error_q;

  assign baseline_error = $signed(baseline_ns - (32'd1 << log2_baseline));

  // The subtract is registered to keep it apart from the multiplier's
  // negation. Its inputs hold from the rate round to the end of the
  // computation, so the value is current at every scale multiply.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      baseline_error_q <= '0;
    end else begin
      baseline_error_q <= baseline_error;
    end
  end

  assign mul_start = state_q == CALC_RATE || state_q == CALC_SCALE;
  assign mul_a = state_q == CALC_RATE ? $signed(entry_q[31:0]) : corr_first_q[31:0];
  assign mul_b = state_q == CALC_RATE ? $signed(entry_q[63:32]) : baseline_error_q;

  assign access_read = state_q == CALC_READ;
  assign access_index = IndexW'(node_q - 1'b1);
  assign access_write = state_q == CALC_WRITE && !last_q;
  assign access_write_index = IndexW'(node_q - 1'b1);

  always_comb begin
    access_write_data = entry_q;
    access_write_data[159:128] = segment_q;
    if (!keep_paths) begin
      access_write_data[191:160] = path_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CALC_IDLE;
      after_round_q <= CALC_IDLE;
      node_q <= '0;
      entry_q <= '0;
      corr_first_q <= '0;
      corr_second_q <= '0;
      sum_q <= '0;
      sum_prev_q <= '0;
      diff_q <= '0;
      forward_prev_q <= '0;
      pair_q <= '0;
      path_q <= '0;
      segment_q <= '0;
      last_q <= 1'b0;
      round_in_q <= '0;
      round_shift_q <= '0;
      round_low_q <= '0;
      round_high_q <= '0;
      round_addend_q <= '0;
      ref_delay <= '0;
      last_segment <= '0;
    end else begin
      case (state_q)
        CALC_IDLE: begin
          if (start) begin
            node_q <= (NODE_W + 1)'(1);
            sum_prev_q <= WideW'(sum_first);
            forward_prev_q <= '0;
            path_q <= '0;
            last_q <= node_count == '0;
            state_q <= node_count == '0 ? CALC_SUM : CALC_READ;
          end
        end
        CALC_READ: state_q <= CALC_WAIT;
        CALC_WAIT: begin
          entry_q <= access_data;
          state_q <= CALC_RATE;
        end

        // rate correction of the node's sum, sum x eps / baseline
        CALC_RATE: state_q <= CALC_RATE_WAIT;
        CALC_RATE_WAIT: begin
          if (mul_done) begin
            round_in_q <= mul_product;
            round_shift_q <= log2_baseline - 6'd8;
            after_round_q <= CALC_ROUND_RATE;
            state_q <= CALC_ROUND_ADDEND;
          end
        end
        CALC_ROUND_RATE: begin
          corr_first_q <= round_out;
          state_q <= CALC_SCALE;
        end
        CALC_SCALE: state_q <= CALC_SCALE_WAIT;
        CALC_SCALE_WAIT: begin
          if (mul_done) begin
            round_in_q <= mul_product;
            round_shift_q <= log2_baseline;
            after_round_q <= CALC_ROUND_SCALE;
            state_q <= CALC_ROUND_ADDEND;
          end
        end
        CALC_ROUND_SCALE: begin
          corr_second_q <= round_out;
          state_q <= CALC_SUM;
        end
        CALC_SUM: begin
          if (last_q) begin
            sum_q <= WideW'(sum_last);
            entry_q[127:96] <= '0;
            state_q <= CALC_SEGMENT;
          end else begin
            sum_q <= $signed({24'b0, entry_q[31:0], 8'b0}) - corr_first_q;
            state_q <= CALC_SUM_SCALE;
          end
        end
        CALC_SUM_SCALE: begin
          sum_q <= sum_q + corr_second_q;
          state_q <= CALC_SEGMENT;
        end

        // segment j-1 from the sums of j-1 and j, less forward and return times
        CALC_SEGMENT: begin
          diff_q <= sum_prev_q - sum_q;
          pair_q <= {1'b0, forward_prev_q} + {1'b0, entry_q[127:96]};
          state_q <= CALC_FORWARD;
        end
        CALC_FORWARD: begin
          pair_q <= pair_q << log2_rounds;
          state_q <= CALC_SEGMENT_LESS;
        end
        CALC_SEGMENT_LESS: begin
          round_in_q <= diff_q - WideW'(pair_q);
          round_shift_q <= 6'(log2_rounds) + 6'd1;
          after_round_q <= CALC_ROUND_SEGMENT;
          state_q <= CALC_ROUND_ADDEND;
        end
        CALC_ROUND_SEGMENT: begin
          segment_q <= round_out[31:0];
          state_q <= CALC_PATH;
        end
        CALC_PATH: begin
          path_q <= path_q + segment_q;
          state_q <= CALC_WRITE;
        end
        CALC_WRITE: begin
          if (node_q == (NODE_W + 1)'(1)) begin
            ref_delay <= path_q;
          end
          sum_prev_q <= sum_q;
          forward_prev_q <= entry_q[95:64];
          path_q <= path_q + entry_q[95:64];
          node_q <= node_q + 1'b1;
          if (last_q) begin
            last_segment <= segment_q;
            state_q <= CALC_DONE;
          end else begin
            last_q <= node_q == (NODE_W + 1)'(node_count);
            state_q <= node_q == (NODE_W + 1)'(node_count) ? CALC_SUM : CALC_READ;
          end
        end

        // the addend, then a two-cycle rounding add
        CALC_ROUND_ADDEND: begin
          round_addend_q <= round_addend;
          state_q <= CALC_ROUND_LOW;
        end
        CALC_ROUND_LOW: begin
          round_low_q <= {1'b0, round_in_q[31:0]} + {1'b0, round_addend_q[31:0]};
          round_high_q <= round_in_q[63:32] + round_addend_q[63:32];
          state_q <= CALC_ROUND_HIGH;
        end
        CALC_ROUND_HIGH: begin
          round_high_q <= round_high_q + 32'(round_low_q[32]);
          round_low_q[32] <= 1'b0;
          state_q <= after_round_q;
        end
        CALC_DONE: state_q <= CALC_IDLE;
        default: state_q <= CALC_IDLE;
      endcase
    end
  end

  assign done = state_q == CALC_DONE;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(start))
  else $error("bdc_dc_engine_calc: unknown start");

  assert property (@(posedge clk) disable iff (!rst_n) start |-> state_q == CALC_IDLE)
  else $error("bdc_dc_engine_calc: start while computing");

  assert property (@(posedge clk) disable iff (!rst_n) start |-> log2_baseline >= 6'd24 &&
                   log2_baseline <= 6'd30 && log2_rounds <= 3'd4)
  else $error("bdc_dc_engine_calc: settings out of range");

  assert property (@(posedge clk) disable iff (!rst_n) state_q == CALC_SCALE |->
                   baseline_error_q == baseline_error)
  else $error("bdc_dc_engine_calc: registered baseline error is stale");
`endif

endmodule
