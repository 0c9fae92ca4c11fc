module bdc_dc_engine_mul (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    input  logic signed [31:0] a,
    input  logic signed [31:0] b,
    output logic               done,
    output logic signed [63:0] product
);

  // One 16 x 16 multiply a cycle, and every 64-bit sum is taken as two
  // 32-bit adds in consecutive cycles.
  typedef enum logic [3:0] {
    MUL_IDLE,
    MUL_LOW_LOW,
    MUL_LOW_HIGH,
    MUL_ADD_CROSS,
    MUL_CARRY_CROSS,
    MUL_HIGH_LOW,
    MUL_ADD_SECOND,
    MUL_CARRY_SECOND,
    MUL_ADD_TOP,
    MUL_NEGATE,
    MUL_CARRY_NEGATE,
    MUL_DONE
  } mul_e;

  mul_e        state_q;
  logic [31:0] a_q;
  logic [31:0] b_q;
  logic        negative_q;
  logic [31:0] part_q;
  logic [32:0] low_q;
  logic [31:0] high_q;
  logic [15:0] part_a;
  logic [15:0] part_b;
  logic [31:0] part;

  always_comb begin
    part_a = a_q[15:0];
    part_b = b_q[15:0];
    case (state_q)
      MUL_LOW_HIGH: part_b = b_q[31:16];
      MUL_HIGH_LOW, MUL_ADD_CROSS, MUL_CARRY_CROSS: part_a = a_q[31:16];
      MUL_ADD_SECOND, MUL_CARRY_SECOND: begin
        part_a = a_q[31:16];
        part_b = b_q[31:16];
      end
      default: begin
      end
    endcase
  end
  assign part = part_a * part_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= MUL_IDLE;
      a_q <= '0;
      b_q <= '0;
      negative_q <= 1'b0;
      part_q <= '0;
      low_q <= '0;
      high_q <= '0;
    end else begin
      case (state_q)
        MUL_IDLE: begin
          if (start) begin
            a_q <= a[31] ? -a : a;
            b_q <= b[31] ? -b : b;
            negative_q <= a[31] ^ b[31];
            state_q <= MUL_LOW_LOW;
          end
        end
        MUL_LOW_LOW: begin
          part_q <= part;
          state_q <= MUL_LOW_HIGH;
        end
        MUL_LOW_HIGH: begin
          low_q <= {1'b0, part_q};
          high_q <= '0;
          part_q <= part;
          state_q <= MUL_ADD_CROSS;
        end
        MUL_ADD_CROSS, MUL_HIGH_LOW: begin
          low_q <= {1'b0, low_q[31:0]} + {1'b0, part_q[15:0], 16'b0};
          high_q <= high_q + 32'(part_q[31:16]);
          state_q <= state_q == MUL_ADD_CROSS ? MUL_CARRY_CROSS : MUL_ADD_SECOND;
        end
        MUL_CARRY_CROSS: begin
          high_q <= high_q + 32'(low_q[32]);
          low_q[32] <= 1'b0;
          part_q <= part;
          state_q <= MUL_HIGH_LOW;
        end
        MUL_ADD_SECOND: begin
          high_q <= high_q + 32'(low_q[32]);
          low_q[32] <= 1'b0;
          part_q <= part;
          state_q <= MUL_ADD_TOP;
        end
        MUL_ADD_TOP: begin
          high_q <= high_q + part_q;
          state_q <= negative_q ? MUL_NEGATE : MUL_DONE;
        end
        MUL_NEGATE: begin
          low_q <= {1'b0, ~low_q[31:0]} + 33'd1;
          high_q <= ~high_q;
          state_q <= MUL_CARRY_NEGATE;
        end
        MUL_CARRY_NEGATE: begin
          high_q <= high_q + 32'(low_q[32]);
          low_q[32] <= 1'b0;
          state_q <= MUL_DONE;
        end
        MUL_DONE: begin
          state_q <= MUL_IDLE;
        end
        default: state_q <= MUL_IDLE;
      endcase
    end
  end

  assign done = state_q == MUL_DONE;
  assign product = {high_q, low_q[31:0]};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(start))
  else $error("bdc_dc_engine_mul: unknown start");

  assert property (@(posedge clk) disable iff (!rst_n) start |-> state_q == MUL_IDLE)
  else $error("bdc_dc_engine_mul: start while busy");
`endif

endmodule
