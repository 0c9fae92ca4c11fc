module bdc_regs_time #(
    parameter type time_ctrl_t = bdc_pkg::bdc_time_ctrl_t
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    // register access
    input  logic                                      access_valid,
    input  logic                                      access_write,
    input  logic               [                 5:0] access_word,
    input  logic               [                31:0] access_wdata,
    output logic                                      done,
    output logic               [                31:0] rdata,
    output logic                                      error,
    // time base
    input  bdc_pkg::bdc_time_t                        system_time,
    input  logic               [bdc_pkg::EPOCH_W-1:0] epoch,
    output time_ctrl_t                                time_ctrl,
    // TIME_RATE reads the rate the time base applies, and is not writable while the servo is enabled
    input  logic                                      servo_enable,
    input  logic               [bdc_pkg::RATE_W-1:0] applied_rate
);

  import bdc_pkg::*;

  localparam logic [5:0] WordNsLo = 6'd0;
  localparam logic [5:0] WordNsHi = 6'd1;
  localparam logic [5:0] WordFrac = 6'd2;
  localparam logic [5:0] WordEpoch = 6'd3;
  localparam logic [5:0] WordLoadLo = 6'd4;
  localparam logic [5:0] WordLoadHi = 6'd5;
  localparam logic [5:0] WordStepLo = 6'd6;
  localparam logic [5:0] WordStepHi = 6'd7;
  localparam logic [5:0] WordCmd = 6'd8;
  localparam logic [5:0] WordRate = 6'd9;

  // The time base publishes a load or step seven cycles after the command,
  // so the write response waits that long.
  localparam int unsigned CommandCycles = 8;

  localparam logic signed [31:0] RateMax = RATE_LIMIT;
  localparam logic signed [31:0] RateMin = -RATE_LIMIT;

  logic        [   NS_W-1:0] load_q;
  logic        [   NS_W-1:0] step_q;
  logic signed [       31:0] rate_q;
  logic                      load_pulse_q;
  logic                      step_pulse_q;
  logic                      rate_pulse_q;
  bdc_time_t                 snapshot_q;
  logic        [EPOCH_W-1:0] snapshot_epoch_q;
  logic        [        3:0] wait_q;

  always_comb begin
    time_ctrl = '0;
    time_ctrl.load = load_pulse_q;
    time_ctrl.load_ns = load_q;
    time_ctrl.step = step_pulse_q;
    time_ctrl.step_ns = step_q;
    time_ctrl.rate_valid = rate_pulse_q;
    time_ctrl.rate = rate_q;
  end

  // refusals
  logic read_only;
  logic unmapped;
  logic both_commands;
  logic rate_out_of_range;
  logic refused;

  assign unmapped = access_word > WordRate;
  assign read_only = access_word <= WordEpoch;
  assign both_commands = access_word == WordCmd && access_wdata[1:0] == 2'b11;
  assign rate_out_of_range = access_word == WordRate && ($signed(
      access_wdata
  ) > RateMax || $signed(
      access_wdata
  ) < RateMin);
  assign refused = unmapped || (access_write && (read_only || both_commands || rate_out_of_range ||
      (access_word == WordRate && servo_enable)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q <= '0;
      step_q <= '0;
      rate_q <= '0;
      load_pulse_q <= 1'b0;
      step_pulse_q <= 1'b0;
      rate_pulse_q <= 1'b0;
      snapshot_q <= '0;
      snapshot_epoch_q <= '0;
      wait_q <= '0;
      done <= 1'b0;
      rdata <= '0;
      error <= 1'b0;
    end else begin
      load_pulse_q <= 1'b0;
      step_pulse_q <= 1'b0;
      rate_pulse_q <= 1'b0;
      done <= 1'b0;
      rdata <= '0;
      error <= 1'b0;

      if (wait_q != '0) begin
        wait_q <= wait_q - 1'b1;
        done   <= wait_q == 4'd1;
      end

      if (access_valid) begin
        if (refused) begin
          done  <= 1'b1;
          error <= 1'b1;
        end else if (access_write) begin
          case (access_word)
            WordLoadLo: load_q[31:0] <= access_wdata;
            WordLoadHi: load_q[63:32] <= access_wdata;
            WordStepLo: step_q[31:0] <= access_wdata;
            WordStepHi: step_q[63:32] <= access_wdata;
            WordRate: begin
              rate_q <= access_wdata;
              rate_pulse_q <= 1'b1;
            end
            default: begin
            end
          endcase
          if (access_word == WordCmd && access_wdata[1:0] != '0) begin
            load_pulse_q <= access_wdata[0];
            step_pulse_q <= access_wdata[1];
            wait_q <= 4'(CommandCycles);
          end else begin
            done <= 1'b1;
          end
        end else begin
          done <= 1'b1;
          case (access_word)
            WordNsLo: begin
              snapshot_q <= system_time;
              snapshot_epoch_q <= epoch;
              rdata <= system_time.ns[31:0];
            end
            WordNsHi: rdata <= snapshot_q.ns[63:32];
            WordFrac: rdata <= snapshot_q.frac;
            WordEpoch: rdata <= 32'(snapshot_epoch_q);
            WordLoadLo: rdata <= load_q[31:0];
            WordLoadHi: rdata <= load_q[63:32];
            WordStepLo: rdata <= step_q[31:0];
            WordStepHi: rdata <= step_q[63:32];
            WordRate: rdata <= applied_rate;
            default: rdata <= '0;
          endcase
        end
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !(time_ctrl.load && time_ctrl.step))
  else $error("bdc_regs_time: load and step issued together");

  assert property (@(posedge clk) disable iff (!rst_n) access_valid |-> wait_q == '0)
  else $error("bdc_regs_time: access while a command is applied");

  assert property (@(posedge clk) disable iff (!rst_n) rate_q >= RateMin && rate_q <= RateMax)
  else $error("bdc_regs_time: rate outside its limit");
`endif

endmodule
