module bdc_regs_global #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // register access
    input  logic                      access_valid,
    input  logic                      access_write,
    input  logic [               5:0] access_word,
    input  logic [              31:0] access_wdata,
    output logic                      done,
    output logic [              31:0] rdata,
    output logic                      error,
    // ports
    input  logic [bdc_pkg::PORTS-1:0] link_up,
    input  logic [bdc_pkg::PORTS-1:0] rx_ready,
    input  logic                      tx_ready,
    output logic [bdc_pkg::PORTS-1:0] port_enable,
    output logic [bdc_pkg::PORTS-1:0] link,
    output logic [bdc_pkg::PORTS-1:0] link_down,
    output logic                      link_cause,
    output logic [              23:0] tx_latency  [bdc_pkg::PORTS],
    output logic [              23:0] rx_latency  [bdc_pkg::PORTS]
);

  import bdc_pkg::*;

  localparam logic [31:0] Identifier = 32'h4244_4300;
  localparam logic [31:0] Version = 32'h0001_0000;
  localparam logic [31:0] Config0 = {
    8'(Cfg.error_log_depth),
    4'(Cfg.dma_outstanding),
    4'(Cfg.acyclic_slots),
    8'(Cfg.slots),
    4'(PORTS),
    4'(RINGS)
  };
  localparam logic [31:0] Config1 = {16'(Cfg.tags), 16'(Cfg.descriptors)};

  localparam logic [5:0] WordId = 6'd0;
  localparam logic [5:0] WordVersion = 6'd1;
  localparam logic [5:0] WordConfig0 = 6'd2;
  localparam logic [5:0] WordConfig1 = 6'd3;
  localparam logic [5:0] WordControl = 6'd4;
  localparam logic [5:0] WordStatus = 6'd5;
  localparam logic [5:0] WordScratch = 6'd6;
  localparam logic [5:0] WordLatencyFirst = 6'd16;
  localparam logic [5:0] WordLatencyLast = 6'(16 + 2 * PORTS - 1);

  logic [31:0] scratch_q;

  // effective link
  logic [PORTS-1:0] link_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_q <= '0;
      link_down <= '0;
      link_cause <= 1'b0;
    end else begin
      link_q <= link_up & port_enable;
      link_down <= link_q & ~(link_up & port_enable);
      link_cause <= link_q != (link_up & port_enable);
    end
  end

  assign link = link_q;

  // decode
  logic              latency_word;
  logic [PORT_W-1:0] latency_port;
  logic              latency_rx;
  logic              readable;
  logic              writable;

  assign latency_word = access_word >= WordLatencyFirst && access_word <= WordLatencyLast;
  assign latency_port = access_word[PORT_W:1];
  assign latency_rx = access_word[0];
  assign readable = access_word <= WordScratch || latency_word;
  assign writable = access_word == WordControl || access_word == WordScratch || latency_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_enable <= '1;
      scratch_q <= '0;
      tx_latency <= '{default: '0};
      rx_latency <= '{default: '0};
      done <= 1'b0;
      rdata <= '0;
      error <= 1'b0;
    end else begin
      done  <= access_valid;
      error <= 1'b0;
      rdata <= '0;
      if (access_valid) begin
        if (access_write) begin
          error <= !writable;
          if (access_word == WordControl) begin
            port_enable <= access_wdata[PORTS-1:0];
          end
          if (access_word == WordScratch) begin
            scratch_q <= access_wdata;
          end
          if (latency_word && latency_rx) begin
            rx_latency[latency_port] <= access_wdata[23:0];
          end
          if (latency_word && !latency_rx) begin
            tx_latency[latency_port] <= access_wdata[23:0];
          end
        end else if (!readable) begin
          error <= 1'b1;
        end else begin
          case (access_word)
            WordId: rdata <= Identifier;
            WordVersion: rdata <= Version;
            WordConfig0: rdata <= Config0;
            WordConfig1: rdata <= Config1;
            WordControl: rdata <= 32'(port_enable);
            WordStatus: rdata <= {23'd0, tx_ready, rx_ready, link_q};
            WordScratch: rdata <= scratch_q;
            default: begin
              rdata <= {8'd0, latency_rx ? rx_latency[latency_port] : tx_latency[latency_port]};
            end
          endcase
        end
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) (link_down & ~$past(link_q)) == '0)
  else $error("bdc_regs_global: link fall reported for a port that was down");

  assert property (@(posedge clk) disable iff (!rst_n) done |-> !error || rdata == '0)
  else $error("bdc_regs_global: refused access returned data");
`endif

endmodule
