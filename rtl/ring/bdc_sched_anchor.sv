module bdc_sched_anchor (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start,
    // the run has stopped and the settings may change
    input  logic                     cancel,
    input  logic [bdc_pkg::NS_W-1:0] now_ns,
    input  logic [bdc_pkg::NS_W-1:0] grid_ns,
    input  logic [             31:0] fast_ns,
    input  logic [             31:0] slow_ns,
    input  logic [             15:0] slow_multiple,
    input  logic [             31:0] lead_ns,
    // kept between the sampled time and the first build time
    input  logic [             31:0] margin_ns,
    output logic                     busy,
    output logic                     done,
    output logic [bdc_pkg::NS_W-1:0] boundary_ns,
    output logic [bdc_pkg::NS_W-1:0] slow_boundary_ns,
    output logic [             15:0] position,
    // grid index of the slow boundary, modulo the cycle number's width
    output logic [bdc_pkg::CYCLE_W-1:0] slow_index
);

  import bdc_pkg::*;

  localparam int unsigned DividendWidth = NS_W;
  // The divisors are cut to the longest cycles that ENABLE accepts (10,000,000
  // ns slow, 1,000,000 ns fast). Full 32-bit trial subtractions missed the
  // core clock in the block.
  localparam int unsigned SlowWidth = 24;
  localparam int unsigned FastWidth = 20;

  typedef enum logic [3:0] {
    ANCHOR_IDLE,
    ANCHOR_TARGET_LOW,
    ANCHOR_TARGET_HIGH,
    ANCHOR_OFFSET_LOW,
    ANCHOR_OFFSET_HIGH,
    ANCHOR_SLOW_DIVIDE,
    ANCHOR_SLOW_REST,
    ANCHOR_FAST_DIVIDE,
    ANCHOR_ADDENDS,
    ANCHOR_SUM_LOW,
    ANCHOR_SUM_HIGH,
    ANCHOR_DONE
  } anchor_e;

  anchor_e                 state_q;
  logic    [         32:0] extra_q;
  logic    [     NS_W-1:0] now_q;
  logic    [     NS_W-1:0] target_q;
  logic                    carry_q;
  logic    [     NS_W-1:0] offset_q;
  logic                    before_grid_q;
  logic    [          6:0] step_q;
  logic    [SlowWidth-1:0] slow_remainder_q;
  logic    [FastWidth-1:0] fast_remainder_q;
  logic    [SlowWidth-1:0] fast_dividend_q;
  logic    [         15:0] quotient_q;
  logic    [  CYCLE_W-1:0] slow_quotient_q;
  logic    [  CYCLE_W-1:0] index_q;
  logic    [         31:0] fast_addend_q;
  logic    [         31:0] slow_addend_q;
  logic                    slow_carry_q;
  logic    [  SlowWidth:0] slow_shifted;
  logic    [  FastWidth:0] fast_shifted;
  logic    [SlowWidth+1:0] slow_trial;
  logic    [FastWidth+1:0] fast_trial;
  logic                    multiple_bit;

  assign busy = state_q != ANCHOR_IDLE;

  // one quotient bit a cycle, by restoring division
  assign slow_shifted = {slow_remainder_q, offset_q[DividendWidth-1]};
  assign slow_trial = {1'b0, slow_shifted} - {2'b00, slow_ns[SlowWidth-1:0]};
  assign fast_shifted = {fast_remainder_q, fast_dividend_q[SlowWidth-1]};
  assign fast_trial = {1'b0, fast_shifted} - {2'b00, fast_ns[FastWidth-1:0]};

  // multiple bits from the top, for the index by shift and add
  assign multiple_bit = slow_multiple[~step_q[3:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ANCHOR_IDLE;
      extra_q <= '0;
      now_q <= '0;
      target_q <= '0;
      carry_q <= 1'b0;
      offset_q <= '0;
      before_grid_q <= 1'b0;
      step_q <= '0;
      slow_remainder_q <= '0;
      fast_remainder_q <= '0;
      fast_dividend_q <= '0;
      quotient_q <= '0;
      fast_addend_q <= '0;
      slow_addend_q <= '0;
      slow_carry_q <= 1'b0;
      boundary_ns <= '0;
      slow_boundary_ns <= '0;
      position <= '0;
      slow_quotient_q <= '0;
      index_q <= '0;
      slow_index <= '0;
      done <= 1'b0;
    end else if (cancel) begin
      done <= 1'b0;
      state_q <= ANCHOR_IDLE;
    end else begin
      done <= 1'b0;
      case (state_q)
        ANCHOR_IDLE: begin
          if (start) begin
            now_q   <= now_ns;
            extra_q <= {1'b0, lead_ns} + {1'b0, margin_ns};
            state_q <= ANCHOR_TARGET_LOW;
          end
        end

        // target: the time plus the lead and the margin
        ANCHOR_TARGET_LOW: begin
          {carry_q, target_q[31:0]} <= {1'b0, now_q[31:0]} + {1'b0, extra_q[31:0]};
          state_q <= ANCHOR_TARGET_HIGH;
        end
        ANCHOR_TARGET_HIGH: begin
          target_q[NS_W-1:32] <= now_q[NS_W-1:32] + 32'(carry_q) + 32'(extra_q[32]);
          state_q <= ANCHOR_OFFSET_LOW;
        end

        // offset of the target from the grid origin
        ANCHOR_OFFSET_LOW: begin
          {carry_q, offset_q[31:0]} <= {1'b0, target_q[31:0]} - {1'b0, grid_ns[31:0]};
          state_q <= ANCHOR_OFFSET_HIGH;
        end
        ANCHOR_OFFSET_HIGH: begin
          {before_grid_q, offset_q[NS_W-1:32]} <= {1'b0, target_q[NS_W-1:32]} -
              {1'b0, grid_ns[NS_W-1:32]} - 33'(carry_q);
          slow_remainder_q <= '0;
          step_q <= '0;
          state_q <= ANCHOR_SLOW_DIVIDE;
        end

        // offset modulo the slow cycle
        ANCHOR_SLOW_DIVIDE: begin
          slow_remainder_q <= slow_trial[SlowWidth+1] ? slow_shifted[SlowWidth-1:0] :
              slow_trial[SlowWidth-1:0];
          slow_quotient_q <= {slow_quotient_q[CYCLE_W-2:0], !slow_trial[SlowWidth+1]};
          offset_q <= {offset_q[DividendWidth-2:0], 1'b0};
          step_q <= step_q + 1'b1;
          if (step_q == 7'(DividendWidth - 1)) begin
            state_q <= ANCHOR_SLOW_REST;
          end
        end

        // The fast dividend is loaded from the remainder register a cycle
        // after the last step, not from the last trial, so that the sign of
        // the trial drives the remainder alone.
        ANCHOR_SLOW_REST: begin
          fast_remainder_q <= '0;
          fast_dividend_q <= slow_remainder_q;
          quotient_q <= '0;
          slow_addend_q <= slow_ns - 32'(slow_remainder_q);
          // the slow cycle after the target's, unless it starts on it
          if (slow_remainder_q != '0) begin
            slow_quotient_q <= slow_quotient_q + 1'b1;
          end
          index_q <= '0;
          step_q  <= '0;
          state_q <= ANCHOR_FAST_DIVIDE;
        end

        // Position in the slow cycle, and the rest to its fast boundary. The
        // slow cycles are multiplied by the multiple in the first 16 steps.
        ANCHOR_FAST_DIVIDE: begin
          fast_remainder_q <= fast_trial[FastWidth+1] ? fast_shifted[FastWidth-1:0] :
              fast_trial[FastWidth-1:0];
          quotient_q <= {quotient_q[14:0], !fast_trial[FastWidth+1]};
          fast_dividend_q <= {fast_dividend_q[SlowWidth-2:0], 1'b0};
          if (!step_q[4]) begin
            index_q <= {index_q[CYCLE_W-2:0], 1'b0} + (multiple_bit ? slow_quotient_q : '0);
          end
          step_q <= step_q + 1'b1;
          if (step_q == 7'(SlowWidth - 1)) begin
            state_q <= ANCHOR_ADDENDS;
          end
        end

        ANCHOR_ADDENDS: begin
          fast_addend_q <= fast_remainder_q == '0 ? 32'd0 : fast_ns - 32'(fast_remainder_q);
          if (fast_remainder_q != '0) begin
            quotient_q <= quotient_q + 1'b1;
          end
          state_q <= ANCHOR_SUM_LOW;
        end

        ANCHOR_SUM_LOW: begin
          if (quotient_q == slow_multiple) begin
            quotient_q <= '0;
          end
          {carry_q, boundary_ns[31:0]} <= {1'b0, target_q[31:0]} + {1'b0, fast_addend_q};
          {slow_carry_q, slow_boundary_ns[31:0]} <= {1'b0, target_q[31:0]} + {1'b0, slow_addend_q};
          state_q <= ANCHOR_SUM_HIGH;
        end
        ANCHOR_SUM_HIGH: begin
          boundary_ns[NS_W-1:32] <= target_q[NS_W-1:32] + 32'(carry_q);
          slow_boundary_ns[NS_W-1:32] <= target_q[NS_W-1:32] + 32'(slow_carry_q);
          position <= quotient_q;
          state_q <= ANCHOR_DONE;
        end

        // a target at or before the origin starts at the origin
        ANCHOR_DONE: begin
          slow_index <= before_grid_q ? '0 : index_q;
          if (before_grid_q) begin
            boundary_ns <= grid_ns;
            slow_boundary_ns <= grid_ns;
            position <= '0;
          end else if (position == '0) begin
            slow_boundary_ns <= boundary_ns;
          end
          done <= 1'b1;
          state_q <= ANCHOR_IDLE;
        end

        default: begin
          state_q <= ANCHOR_IDLE;
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) start && !cancel |-> !busy)
  else $error("bdc_sched_anchor: start while busy");

  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == ANCHOR_SLOW_DIVIDE && !cancel |-> 32'(slow_remainder_q) < slow_ns)
  else $error("bdc_sched_anchor: slow remainder not below the slow cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == ANCHOR_FAST_DIVIDE && !cancel |-> 32'(fast_remainder_q) < fast_ns)
  else $error("bdc_sched_anchor: fast remainder not below the fast cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
                   start && !cancel |-> slow_ns[31:SlowWidth] == '0 && fast_ns[31:FastWidth] == '0)
  else $error("bdc_sched_anchor: cycle longer than the divider takes");

  assert property (@(posedge clk) disable iff (!rst_n) done |-> position < slow_multiple)
  else $error("bdc_sched_anchor: position past the slow cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
                   start && !cancel |-> fast_ns != '0 && slow_ns != '0)
  else $error("bdc_sched_anchor: search with an empty cycle");
`endif

endmodule
