module bdc_regs_servo #(
    parameter type settings_t = bdc_pkg::bdc_servo_ctrl_t,
    parameter type status_t = bdc_pkg::bdc_servo_status_t
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    // access port of the register block
    input  logic                                  access_valid,
    input  logic                                  access_write,
    input  logic      [bdc_pkg::REG_EXT_WORD_W-1:0] access_word,
    input  logic      [                       31:0] access_wdata,
    output logic                                  done,
    output logic      [                       31:0] rdata,
    output logic                                  error,
    // servo
    output settings_t                             settings,
    // the rate and events are read elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input  status_t                               status
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [31:0] CtrlReset = 32'h0000_0004;
  localparam logic [31:0] ClampReset = 32'h0044_4444;
  localparam logic [31:0] ThresholdReset = 32'h0000_2710;

  typedef enum logic [3:0] {
    WORD_CTRL       = 4'd0,
    WORD_KP         = 4'd1,
    WORD_KI         = 4'd2,
    WORD_CLAMP      = 4'd3,
    WORD_THRESHOLD  = 4'd4,
    WORD_STATUS     = 4'd5,
    WORD_OFFSET     = 4'd6,
    WORD_INTEGRATOR = 4'd7,
    WORD_SAMPLES    = 4'd8,
    WORD_DISCARDS   = 4'd9,
    WORD_STEPS      = 4'd10
  } word_e;

  logic [2:0]  ctrl_q;
  logic [21:0] kp_q;
  logic [21:0] ki_q;
  logic [31:0] clamp_q;
  logic [31:0] threshold_q;

  logic        mapped;
  logic        read_only;
  logic [3:0]  word;
  logic [31:0] read_value;
  logic        refused;

  assign word = access_word[3:0];
  assign mapped = access_word[bdc_pkg::REG_EXT_WORD_W-1:4] == '0 && word <= WORD_STEPS;
  assign read_only = word >= WORD_STATUS;
  assign refused = !mapped || (access_write && read_only);

  always_comb begin
    case (word_e'(word))
      WORD_CTRL: read_value = {29'b0, ctrl_q};
      WORD_KP: read_value = {10'b0, kp_q};
      WORD_KI: read_value = {10'b0, ki_q};
      WORD_CLAMP: read_value = clamp_q;
      WORD_THRESHOLD: read_value = threshold_q;
      WORD_STATUS: read_value = {29'b0, status.settling, status.holding, status.running};
      WORD_OFFSET: read_value = status.offset;
      WORD_INTEGRATOR: read_value = status.integrator;
      WORD_SAMPLES: read_value = status.samples;
      WORD_DISCARDS: read_value = status.discards;
      WORD_STEPS: read_value = status.steps;
      default: read_value = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= CtrlReset[2:0];
      kp_q <= '0;
      ki_q <= '0;
      clamp_q <= ClampReset;
      threshold_q <= ThresholdReset;
    end else if (access_valid && access_write && !refused) begin
      case (word_e'(word))
        WORD_CTRL: ctrl_q <= access_wdata[2:0];
        WORD_KP: kp_q <= access_wdata[21:0];
        WORD_KI: ki_q <= access_wdata[21:0];
        WORD_CLAMP: clamp_q <= access_wdata;
        WORD_THRESHOLD: threshold_q <= access_wdata;
        default: begin
        end
      endcase
    end
  end

  bdc_regs_answer u_answer (
      .clk         (clk),
      .rst_n       (rst_n),
      .access_valid(access_valid),
      .access_write(access_write),
      .refused     (refused),
      .read_value  (read_value),
      .done        (done),
      .rdata       (rdata),
      .error       (error)
  );

  always_comb begin
    settings = '0;
    settings.enable = ctrl_q[0];
    settings.ref_ring = ctrl_q[1];
    settings.step_enable = ctrl_q[2];
    settings.kp_mantissa = kp_q[15:0];
    settings.kp_shift = kp_q[21:16];
    settings.ki_mantissa = ki_q[15:0];
    settings.ki_shift = ki_q[21:16];
    settings.clamp = clamp_q;
    settings.step_threshold = threshold_q;
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) access_valid && refused |=> $stable(
      {ctrl_q, kp_q, ki_q, clamp_q, threshold_q}
  ))
  else $error("bdc_regs_servo: settings changed by a refused access");
`endif

endmodule
