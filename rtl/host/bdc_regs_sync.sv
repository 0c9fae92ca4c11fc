module bdc_regs_sync #(
    parameter type ctrl_t = bdc_pkg::bdc_sync_io_ctrl_t,
    parameter type status_t = bdc_pkg::bdc_sync_io_status_t
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    // register access, word offset inside the group
    input  logic                                  access_valid,
    input  logic                                  access_write,
    input  logic    [bdc_pkg::REG_EXT_WORD_W-1:0] access_word,
    input  logic    [                       31:0] access_wdata,
    output logic                                  done,
    output logic    [                       31:0] rdata,
    output logic                                  error,
    // sync and latch unit
    output ctrl_t                                 ctrl,
    // the latch event goes to the interrupt group
    /* verilator lint_off UNUSEDSIGNAL */
    input  status_t                               status
    /* verilator lint_on UNUSEDSIGNAL */
);

  import bdc_pkg::*;

  // words of one sync output and one latch input
  localparam logic [1:0] SyncCtrl = 2'd0;
  localparam logic [1:0] SyncPhase = 2'd1;
  localparam logic [1:0] SyncWidth = 2'd2;
  localparam logic [2:0] LatchCtrl = 3'd0;
  localparam logic [2:0] LatchStatus = 3'd1;
  localparam logic [2:0] LatchRiseLo = 3'd2;
  localparam logic [2:0] LatchRiseHi = 3'd3;
  localparam logic [2:0] LatchFallLo = 3'd4;
  localparam logic [2:0] LatchFallHi = 3'd5;

  logic                   area_sync;
  logic                   area_latch;
  logic [            1:0] line;
  logic [            1:0] sync_word;
  logic [            2:0] latch_word;

  assign area_sync = access_word[REG_EXT_WORD_W-1:4] == '0;
  assign area_latch = access_word[REG_EXT_WORD_W-1:5] == 5'd1;
  assign line = area_sync ? access_word[3:2] : access_word[4:3];
  assign sync_word = access_word[1:0];
  assign latch_word = access_word[2:0];

  // settings
  bdc_sync_out_ctrl_t [SYNC_LINES-1:0] sync_q;
  logic               [SYNC_LINES-1:0] rise_q;
  logic               [SYNC_LINES-1:0] fall_q;
  logic               [SYNC_LINES-1:0][3:0] clear_q;

  always_comb begin
    ctrl = '0;
    ctrl.sync = sync_q;
    ctrl.latch_rise = rise_q;
    ctrl.latch_fall = fall_q;
    ctrl.latch_clear = clear_q;
  end

  // decode of one access
  bdc_latch_record_t record;
  logic              mapped;
  logic              writable;
  logic [      31:0] value;

  assign record = status.latch[line];

  always_comb begin
    mapped = 1'b0;
    writable = 1'b0;
    value = '0;
    if (area_sync) begin
      case (sync_word)
        SyncCtrl: begin
          mapped = 1'b1;
          writable = 1'b1;
          value = {30'd0, sync_q[line].slow, sync_q[line].enable};
        end
        SyncPhase: begin
          mapped = 1'b1;
          writable = 1'b1;
          value = sync_q[line].phase_ns;
        end
        SyncWidth: begin
          mapped = 1'b1;
          writable = 1'b1;
          value = sync_q[line].width_ns;
        end
        default: begin
        end
      endcase
    end else if (area_latch) begin
      case (latch_word)
        LatchCtrl: begin
          mapped = 1'b1;
          writable = 1'b1;
          value = {30'd0, fall_q[line], rise_q[line]};
        end
        LatchStatus: begin
          mapped = 1'b1;
          writable = 1'b1;
          value = {28'd0, record.fall_missed, record.rise_missed, record.fall_valid,
                   record.rise_valid};
        end
        LatchRiseLo: begin
          mapped = 1'b1;
          value  = record.rise_ns[31:0];
        end
        LatchRiseHi: begin
          mapped = 1'b1;
          value  = record.rise_ns[63:32];
        end
        LatchFallLo: begin
          mapped = 1'b1;
          value  = record.fall_ns[31:0];
        end
        LatchFallHi: begin
          mapped = 1'b1;
          value  = record.fall_ns[63:32];
        end
        default: begin
        end
      endcase
    end
  end

  logic refused;
  logic write_taken;

  assign refused = !mapped || (access_write && !writable);
  assign write_taken = access_valid && access_write && !refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= '0;
      rise_q <= '0;
      fall_q <= '0;
      clear_q <= '0;
    end else begin
      clear_q <= '0;

      if (write_taken && area_sync) begin
        case (sync_word)
          SyncCtrl: begin
            sync_q[line].enable <= access_wdata[0];
            sync_q[line].slow   <= access_wdata[1];
          end
          SyncPhase: sync_q[line].phase_ns <= access_wdata;
          SyncWidth: sync_q[line].width_ns <= access_wdata;
          default: begin
          end
        endcase
      end
      if (write_taken && area_latch) begin
        case (latch_word)
          LatchCtrl: begin
            rise_q[line] <= access_wdata[0];
            fall_q[line] <= access_wdata[1];
          end
          LatchStatus: clear_q[line] <= access_wdata[3:0];
          default: begin
          end
        endcase
      end
    end
  end

  bdc_regs_answer u_answer (
      .clk         (clk),
      .rst_n       (rst_n),
      .access_valid(access_valid),
      .access_write(access_write),
      .refused     (refused),
      .read_value  (value),
      .done        (done),
      .rdata       (rdata),
      .error       (error)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {|clear_q[3], |clear_q[2], |clear_q[1], |clear_q[0]}
  ))
  else $error("bdc_regs_sync: latch clear of several inputs at once");

  assert property (@(posedge clk) disable iff (!rst_n) clear_q != '0 |-> $past(write_taken))
  else $error("bdc_regs_sync: latch clear without a write");
`endif

endmodule
