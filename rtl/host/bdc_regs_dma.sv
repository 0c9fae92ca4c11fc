module bdc_regs_dma #(
    parameter type ctrl_t = bdc_pkg::bdc_dma_ctrl_t,
    parameter type status_t = bdc_pkg::bdc_dma_status_t
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    // register access
    input  logic                                  access_valid,
    input  logic                                  access_write,
    // the group spans 64 words
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [bdc_pkg::REG_EXT_WORD_W-1:0]    access_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [                        31:0]   access_wdata,
    output logic                                  done,
    output logic [                        31:0]   rdata,
    output logic                                  error,
    // DMA
    output ctrl_t                                 ctrl,
    // the events go to the interrupt causes elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input  status_t                               status
    /* verilator lint_on UNUSEDSIGNAL */
);

  import bdc_pkg::*;

  localparam logic [5:0] WordCtrl = 6'h00;
  localparam logic [5:0] WordCmd = 6'h01;
  localparam logic [5:0] WordBaseLow = 6'h02;
  localparam logic [5:0] WordBaseHigh = 6'h03;
  localparam logic [5:0] WordSize = 6'h04;
  localparam logic [5:0] WordTail = 6'h05;
  localparam logic [5:0] WordHead = 6'h06;
  localparam logic [5:0] WordFetch = 6'h07;
  localparam logic [5:0] WordGateTimeout = 6'h08;
  localparam logic [5:0] WordStatus = 6'h09;
  localparam logic [5:0] WordCompleted = 6'h0A;
  localparam logic [5:0] WordFailed = 6'h0B;
  localparam logic [5:0] WordErrorIndex = 6'h0C;

  logic [ 5:0] word;
  logic        ring_locked;
  logic        read_only;
  logic        refused;
  logic        writing;
  logic [16:0] ring_entries;
  logic [31:0] read_value;

  assign word = access_word[5:0];
  assign ring_locked = ctrl.enable || !status.idle;
  assign ring_entries = 17'd1 << ctrl.log2_entries;
  assign read_only = word inside {WordHead, WordFetch, WordStatus, WordCompleted, WordFailed,
                                  WordErrorIndex};

  always_comb begin
    refused = word > WordErrorIndex || access_word[REG_EXT_WORD_W-1:6] != '0;
    if (access_write) begin
      case (word)
        WordBaseLow: refused = refused || ring_locked || access_wdata[5:0] != '0;
        WordBaseHigh: refused = refused || ring_locked;
        WordSize: begin
          refused = refused || ring_locked || access_wdata[4:0] == '0 ||
              access_wdata[4:0] > 5'd16;
        end
        WordTail: refused = refused || access_wdata >= 32'(ring_entries);
        default: refused = refused || read_only;
      endcase
    end
  end

  assign writing = access_valid && access_write && !refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl <= '0;
      ctrl.halt_on_error <= 1'b1;
      ctrl.log2_entries <= 5'd4;
      ctrl.gate_timeout_ns <= 32'd1_000_000;
    end else begin
      ctrl.restart <= 1'b0;
      ctrl.reset_ring <= 1'b0;
      if (writing) begin
        case (word)
          WordCtrl: begin
            ctrl.enable <= access_wdata[0];
            ctrl.halt_on_error <= access_wdata[1];
          end
          WordCmd: ctrl.restart <= access_wdata[0];
          WordBaseLow: ctrl.base[31:0] <= access_wdata;
          WordBaseHigh: ctrl.base[63:32] <= access_wdata;
          WordSize: begin
            ctrl.log2_entries <= access_wdata[4:0];
            ctrl.tail <= '0;
            ctrl.reset_ring <= 1'b1;
          end
          WordTail: ctrl.tail <= access_wdata[DMA_INDEX_W-1:0];
          WordGateTimeout: ctrl.gate_timeout_ns <= access_wdata;
          default: begin
          end
        endcase
      end
    end
  end

  always_comb begin
    case (word)
      WordCtrl: read_value = {30'b0, ctrl.halt_on_error, ctrl.enable};
      WordBaseLow: read_value = ctrl.base[31:0];
      WordBaseHigh: read_value = ctrl.base[63:32];
      WordSize: read_value = 32'(ctrl.log2_entries);
      WordTail: read_value = 32'(ctrl.tail);
      WordHead: read_value = 32'(status.head);
      WordFetch: read_value = 32'(status.fetch);
      WordGateTimeout: read_value = ctrl.gate_timeout_ns;
      WordStatus: begin
        read_value = {16'b0, status.ring_slots_1, status.ring_slots_0, status.reads, 1'b0,
                      status.idle, status.halted, status.running};
      end
      WordCompleted: read_value = status.completed;
      WordFailed: read_value = status.failed;
      WordErrorIndex: read_value = 32'(status.error_index);
      default: read_value = '0;
    endcase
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

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) ctrl.reset_ring |-> $past(
      !ctrl.enable && status.idle
  ))
  else $error("bdc_regs_dma: descriptor ring reset while in use");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(ctrl.tail) < 32'(ring_entries))
  else $error("bdc_regs_dma: tail outside the ring");
`endif

endmodule
