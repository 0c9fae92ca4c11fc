module bdc_regs_irq #(
    parameter int unsigned CAUSES = 21
) (
    input  logic              clk,
    input  logic              rst_n,
    // register access
    input  logic              access_valid,
    input  logic              access_write,
    input  logic [       5:0] access_word,
    // bits above the causes are reserved
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [      31:0] access_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              done,
    output logic [      31:0] rdata,
    output logic              error,
    // causes, one-cycle pulses
    input  logic [CAUSES-1:0] cause,
    output logic              irq
);

  localparam logic [5:0] WordStatus = 6'd0;
  localparam logic [5:0] WordEnable = 6'd1;
  localparam logic [5:0] WordForce = 6'd2;
  localparam logic [5:0] WordPending = 6'd3;

  logic [CAUSES-1:0] status_q;
  logic [CAUSES-1:0] enable_q;
  logic [CAUSES-1:0] clear;
  logic [CAUSES-1:0] force_set;
  logic              refused;

  assign refused = access_word > WordPending || (access_write && access_word == WordPending);
  assign clear = (access_valid && access_write && access_word == WordStatus) ?
      access_wdata[CAUSES-1:0] : '0;
  assign force_set = (access_valid && access_write && access_word == WordForce) ?
      access_wdata[CAUSES-1:0] : '0;

  // a cause in the cycle of its clear keeps the bit set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
      enable_q <= '0;
      irq <= 1'b0;
    end else begin
      status_q <= (status_q & ~clear) | cause | force_set;
      if (access_valid && access_write && access_word == WordEnable) begin
        enable_q <= access_wdata[CAUSES-1:0];
      end
      irq <= (status_q & enable_q) != '0;
    end
  end

  logic [31:0] read_value;

  always_comb begin
    case (access_word)
      WordStatus: read_value = 32'(status_q);
      WordEnable: read_value = 32'(enable_q);
      WordPending: read_value = 32'(status_q & enable_q);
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
  // a cause always leaves its bit set, whatever the write beside it
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> ($past(
      cause
  ) & ~status_q) == '0)
  else $error("bdc_regs_irq: cause lost to a clear");

  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == $past(
      (status_q & enable_q) != '0
  ))
  else $error("bdc_regs_irq: irq does not follow the enabled causes");
`endif

endmodule
