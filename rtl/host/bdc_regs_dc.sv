module bdc_regs_dc #(
    parameter type settings_t = bdc_pkg::bdc_dc_ctrl_t,
    parameter type status_t = bdc_pkg::bdc_dc_status_t
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // access ports of the register block: DC engine group and DC node window
    input  logic                                    engine_valid,
    input  logic                                    window_valid,
    input  logic      [bdc_pkg::REG_EXT_WORD_W-1:0] access_word,
    input  logic                                    access_write,
    // reserved bits of the writes are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [                       31:0] access_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                    engine_done,
    output logic      [                       31:0] engine_rdata,
    output logic                                    engine_error,
    output logic                                    window_done,
    output logic      [                       31:0] window_rdata,
    output logic                                    window_error,
    // ring and DC engine
    input  logic                                    running,
    input  logic      [        bdc_pkg::NODE_W-1:0] node_count,
    output settings_t                               settings,
    // the event pulse goes to the interrupt controller
    /* verilator lint_off UNUSEDSIGNAL */
    input  status_t                                 status,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                    entry_valid,
    output logic      [                        7:0] entry_index,
    input  logic                                    entry_rsp_valid,
    // the entry also holds the engine's working sums
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [                      255:0] entry_data
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [31:0] CtrlReset = 32'h0000_0001;
  localparam logic [31:0] RoundsReset = 32'h0000_1804;

  typedef enum logic [3:0] {
    WORD_CTRL         = 4'd0,
    WORD_CMD          = 4'd1,
    WORD_ROUNDS       = 4'd2,
    WORD_STATUS       = 4'd3,
    WORD_REF_DELAY    = 4'd4,
    WORD_LAST_SEGMENT = 4'd5
  } word_e;

  logic        ref_time_q;
  logic [15:0] ref_address_q;
  logic [2:0]  log2_rounds_q;
  logic [5:0]  log2_baseline_q;
  logic        start_q;
  logic        stop_q;

  // DC engine group
  logic [3:0] word;
  logic       mapped;
  logic       read_only;
  logic       refused;
  logic       start_allowed;
  logic       rounds_bad;
  logic       write_taken;
  logic [31:0] engine_value;

  assign word = access_word[3:0];
  assign mapped = access_word[bdc_pkg::REG_EXT_WORD_W-1:4] == '0 && word <= WORD_LAST_SEGMENT;
  assign read_only = word >= WORD_STATUS;
  assign start_allowed = running && (status.state == 3'd0 || status.state >= 3'd5) && !status.busy;
  assign rounds_bad = access_wdata[2:0] > 3'd4 || access_wdata[13:8] < 6'd24 ||
      access_wdata[13:8] > 6'd30;

  always_comb begin
    refused = !mapped;
    if (access_write) begin
      if (read_only) begin
        refused = 1'b1;
      end
      if (word == WORD_CMD && (&access_wdata[1:0] || (access_wdata[0] && !start_allowed))) begin
        refused = 1'b1;
      end
      if (word == WORD_ROUNDS && rounds_bad) begin
        refused = 1'b1;
      end
    end
  end

  always_comb begin
    case (word_e'(word))
      WORD_CTRL: engine_value = {ref_address_q, 15'b0, ref_time_q};
      WORD_ROUNDS: engine_value = {18'b0, log2_baseline_q, 5'b0, log2_rounds_q};
      WORD_STATUS: begin
        engine_value = {4'b0, status.reason, 4'b0, status.busy, status.path_change, status.failed,
                        status.done,
                        7'b0, status.round, 1'b0, status.state};
      end
      WORD_REF_DELAY: engine_value = status.ref_delay;
      WORD_LAST_SEGMENT: engine_value = status.last_segment;
      default: engine_value = '0;
    endcase
  end

  assign write_taken = engine_valid && access_write && !refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_time_q <= CtrlReset[0];
      ref_address_q <= CtrlReset[31:16];
      log2_rounds_q <= RoundsReset[2:0];
      log2_baseline_q <= RoundsReset[13:8];
      start_q <= 1'b0;
      stop_q <= 1'b0;
    end else begin
      start_q <= 1'b0;
      stop_q <= 1'b0;
      if (write_taken) begin
        case (word_e'(word))
          WORD_CTRL: begin
            ref_time_q <= access_wdata[0];
            ref_address_q <= access_wdata[31:16];
          end
          WORD_CMD: begin
            start_q <= access_wdata[0];
            stop_q <= access_wdata[1];
          end
          WORD_ROUNDS: begin
            log2_rounds_q <= access_wdata[2:0];
            log2_baseline_q <= access_wdata[13:8];
          end
          default: begin
          end
        endcase
      end
    end
  end

  bdc_regs_answer u_answer (
      .clk         (clk),
      .rst_n       (rst_n),
      .access_valid(engine_valid),
      .access_write(access_write),
      .refused     (refused),
      .read_value  (engine_value),
      .done        (engine_done),
      .rdata       (engine_rdata),
      .error       (engine_error)
  );

  always_comb begin
    settings = '0;
    settings.ref_time = ref_time_q;
    settings.ref_address = ref_address_q;
    settings.log2_rounds = log2_rounds_q;
    settings.log2_baseline = log2_baseline_q;
    settings.start = start_q;
    settings.stop = stop_q;
  end

  // DC node window, 256 entries of four words. The request stays up until the
  // node table answers, because the engine's own accesses go first.
  logic       window_busy_q;
  logic [1:0] field_q;
  logic       beyond;

  assign beyond = bdc_pkg::NODE_W'(access_word[9:2]) >= node_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_busy_q <= 1'b0;
      field_q <= '0;
      entry_valid <= 1'b0;
      entry_index <= '0;
      window_done <= 1'b0;
      window_rdata <= '0;
      window_error <= 1'b0;
    end else begin
      window_done <= 1'b0;
      window_rdata <= '0;
      window_error <= 1'b0;
      if (window_valid) begin
        if (access_write) begin
          window_done <= 1'b1;
          window_error <= 1'b1;
        end else if (beyond) begin
          window_done <= 1'b1;
        end else begin
          window_busy_q <= 1'b1;
          entry_valid <= 1'b1;
          entry_index <= access_word[9:2];
          field_q <= access_word[1:0];
        end
      end
      if (window_busy_q && entry_rsp_valid) begin
        window_busy_q <= 1'b0;
        entry_valid <= 1'b0;
        window_done <= 1'b1;
        case (field_q)
          2'd0: window_rdata <= entry_data[159:128];
          2'd1: window_rdata <= entry_data[191:160];
          2'd2: window_rdata <= entry_data[223:192];
          default: window_rdata <= entry_data[255:224];
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(window_valid))
  else $error("bdc_regs_dc: unknown window access");

  assert property (@(posedge clk) disable iff (!rst_n) window_valid |-> !window_busy_q)
  else $error("bdc_regs_dc: window access while one is in progress");

  assert property (@(posedge clk) disable iff (!rst_n) !(start_q && stop_q))
  else $error("bdc_regs_dc: start and abort together");
`endif

endmodule
