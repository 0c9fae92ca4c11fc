module bdc_regs_red #(
    parameter type ctrl_t = bdc_pkg::bdc_red_ctrl_t,
    parameter type status_t = bdc_pkg::bdc_red_status_t
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // register access
    input  logic                                 access_valid,
    input  logic                                 access_write,
    // the group spans 16 words, the upper bits are zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [bdc_pkg::REG_EXT_WORD_W-1:0]   access_word,
    /* verilator lint_on UNUSEDSIGNAL */
    // only the low seven bits of any register are writable
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [                     31:0]     access_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                 done,
    output logic [                     31:0]     rdata,
    output logic                                 error,
    // redundancy manager of the ring
    output ctrl_t                                ctrl,
    // the event pulses are shown through the interrupt causes instead
    /* verilator lint_off UNUSEDSIGNAL */
    input  status_t                              status
    /* verilator lint_on UNUSEDSIGNAL */
);

  import bdc_pkg::*;

  localparam logic [3:0] WordCtrl = 4'h0;
  localparam logic [3:0] WordStatus = 4'h1;
  localparam logic [3:0] WordEvents = 4'h2;
  localparam logic [3:0] WordBreaks = 4'h3;
  localparam logic [3:0] WordHeals = 4'h4;
  localparam logic [3:0] WordCmd = 4'h5;
  localparam logic [2:0] CtrlReset = 3'b101;

  logic [3:0] word;
  logic       mapped;
  logic       read_only;
  logic       write_ok;
  logic [2:0] ctrl_q;
  logic [6:0] events_q;
  logic [6:0] events_clear;
  logic       return_q;

  assign word = access_word[3:0];
  assign mapped = word <= WordCmd;
  assign read_only = word == WordStatus || word == WordBreaks || word == WordHeals;
  assign write_ok = access_valid && access_write && mapped && !read_only;
  assign events_clear = (write_ok && word == WordEvents) ? access_wdata[6:0] : '0;

  // RED_EVENTS keeps an event that arrives with its clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= CtrlReset;
      events_q <= '0;
      return_q <= 1'b0;
    end else begin
      return_q <= write_ok && word == WordCmd && access_wdata[0];
      if (write_ok && word == WordCtrl) begin
        ctrl_q <= access_wdata[2:0];
      end
      events_q <= (events_q & ~events_clear) | status.events;
    end
  end

  always_comb begin
    ctrl = '0;
    ctrl.detect = ctrl_q[0];
    ctrl.force_broken = ctrl_q[1];
    ctrl.heal = ctrl_q[2];
    ctrl.return_cmd = return_q;
  end

  // answer one cycle after the access
  logic [31:0] read_value;

  always_comb begin
    read_value = '0;
    case (word)
      WordCtrl: read_value = {29'd0, ctrl_q};
      WordStatus: begin
        read_value[0] = status.broken;
        read_value[1] = status.healing;
        read_value[2] = status.position_valid;
        read_value[3] = status.reversed;
        read_value[4] = status.p_closed;
        read_value[5] = status.s_closed;
        read_value[6] = status.closed;
        read_value[7] = status.returning;
        read_value[8] = status.abandoned;
        read_value[10:9] = status.abandon_reason;
        read_value[24:16] = status.position;
      end
      WordEvents: read_value = {25'd0, events_q};
      WordBreaks: read_value = status.breaks;
      WordHeals: read_value = status.heals;
      default: read_value = '0;
    endcase
  end

  bdc_regs_answer u_answer (
      .clk         (clk),
      .rst_n       (rst_n),
      .access_valid(access_valid),
      .access_write(access_write),
      .refused     (!mapped || (access_write && read_only)),
      .read_value  (read_value),
      .done        (done),
      .rdata       (rdata),
      .error       (error)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) status.events != '0 |=> (events_q &
                                                                               $past(
      status.events
  )) == $past(
      status.events
  ))
  else $error("bdc_regs_red: event lost to its clear");
`endif

endmodule
