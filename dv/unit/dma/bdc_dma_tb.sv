// The reference counts in int and longint from narrower fields, which widens on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module bdc_dma_tb;

  timeunit 1ns; timeprecision 1ps;

  import bdc_pkg::*;
  import bdc_model_pkg::*;

  localparam int Rings = 2;
  localparam int Ports = 4;
  localparam int MaxLength = 1492;
  localparam int SlotsPerRing = 6;
  localparam int NodeHops = 7;
  localparam int NodeCount = 12;
  localparam longint unsigned BufferBase = 64'h0000_0001_FFFF_0000;

  // results and details of the completion
  localparam int ResultReturned = 1;
  localparam int ResultLost = 2;
  localparam int ResultWkcShort = 3;
  localparam int ResultRejected = 4;
  localparam int ResultError = 5;

  // register words of the DMA group
  localparam int WordCtrl = 0;
  localparam int WordCmd = 1;
  localparam int WordBaseLow = 2;
  localparam int WordBaseHigh = 3;
  localparam int WordSize = 4;
  localparam int WordTail = 5;
  localparam int WordHead = 6;
  localparam int WordFetch = 7;
  localparam int WordGateTimeout = 8;
  localparam int WordStatus = 9;
  localparam int WordCompleted = 10;
  localparam int WordFailed = 11;
  localparam int WordErrorIndex = 12;

  // knobs
  string  test_name;
  int     seed;
  int     descriptors;
  int     log2_entries;
  int     lost_percent;
  int     short_percent;
  int     malformed_percent;
  int     desc_error_entry;
  int     completion_error_entry;
  int     read_error_percent;
  int     write_error_percent;
  int     mailbox_percent;
  int     take_percent;
  int     merge_percent;
  bit     random_inputs;
  int     hold_ring;
  bit     halt_on_error;
  bit     gap_check;
  bit     reset_midway;
  bit     step_time;

  int     failures;
  longint cycle;

  task automatic fail(input string message);
    failures++;
    if (failures <= 30) $display("bdc_dma_tb: ERROR at cycle %0d: %s", cycle, message);
  endtask

  bdc_model_random random = new(1, 7);

  function automatic bit chance(input int percent);
    return random.below(100) < percent;
  endfunction

  // clock, reset and time

  logic clk;
  logic rst_n;
  logic [NS_W-1:0] now_ns;
  logic [EPOCH_W-1:0] epoch;
  // time that no step moves, which the gate wait is checked against
  longint unsigned elapsed_ns;
  longint unsigned step_ns;
  bit step_request;
  int unsigned tick_phase;

  initial begin
    clk = 1'b0;
    forever #1.0415 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    tick_phase <= (tick_phase == 11) ? 0 : tick_phase + 1;
    now_ns <= now_ns + ((tick_phase == 11) ? 3 : 2) + (step_request ? step_ns : 0);
    epoch <= epoch + EPOCH_W'(step_request);
    step_request <= 1'b0;
    elapsed_ns <= elapsed_ns + ((tick_phase == 11) ? 3 : 2);
  end

  // device

  bdc_ring_ctrl_t      ring_ctrl         [Rings];
  logic    [Rings-1:0] ring_running;
  logic    [     31:0] ring_gap_ns       [Rings];
  logic    [Rings-1:0] frame_valid;
  logic    [Rings-1:0] frame_ready;
  bdc_dma_frame_t      frame             [Rings];
  bdc_dma_tag_t        release_tag       [Rings];
  logic    [Ports-1:0] read_valid;
  logic    [Ports-1:0] read_ready;
  bdc_dma_slot_read_t  read              [Ports];
  logic    [Ports-1:0] data_valid;
  bdc_word_t           data              [Ports];
  logic    [Rings-1:0] return_valid;
  logic    [Rings-1:0] return_ready;
  bdc_word_t           return_word       [Rings];
  logic    [TAG_W-1:0] return_tag        [Rings];
  bdc_dc_return_t      return_info       [Rings];
  bdc_time_map_t       tx_map;
  bdc_time_map_t       rx_map            [Ports];
  logic    [     23:0] tx_latency        [Ports];
  logic    [     23:0] rx_latency        [Ports];
  logic    [Ports-1:0] launch_valid;
  bdc_launch_report_t  launch            [Ports];
  logic    [Rings-1:0] retire_valid;
  logic    [Rings-1:0] retire_ready;
  bdc_tag_retire_t     retire            [Rings];
  logic                error_valid;
  bdc_error_t          error_record;
  bdc_dma_ctrl_t       ctrl;
  bdc_dma_status_t     status;

  logic                access_valid;
  logic                access_write;
  logic [REG_EXT_WORD_W-1:0] access_word;
  logic [31:0]         access_wdata;
  logic                access_done;
  logic [31:0]         access_rdata;
  logic                access_error;

  logic [  3:0] awid;
  logic [ 63:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awlock;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         awvalid;
  logic         awready;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
  logic [  3:0] arid;
  logic [ 63:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         arlock;
  logic [  3:0] arcache;
  logic [  2:0] arprot;
  logic         arvalid;
  logic         arready;
  logic [  3:0] rid;
  logic [127:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;

  bdc_regs_dma u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .access_valid(access_valid),
      .access_write(access_write),
      .access_word (access_word),
      .access_wdata(access_wdata),
      .done        (access_done),
      .rdata       (access_rdata),
      .error       (access_error),
      .ctrl        (ctrl),
      .status      (status)
  );

  bdc_dma u_dma (
      .clk              (clk),
      .rst_n            (rst_n),
      .now_ns           (now_ns),
      .epoch            (epoch),
      .ctrl             (ctrl),
      .status           (status),
      .ring_ctrl        (ring_ctrl),
      .ring_running     (ring_running),
      .ring_gap_ns      (ring_gap_ns),
      .tx_map           (tx_map),
      .rx_map           (rx_map),
      .tx_latency       (tx_latency),
      .rx_latency       (rx_latency),
      .launch_valid     (launch_valid),
      .launch           (launch),
      .frame_valid      (frame_valid),
      .frame_ready      (frame_ready),
      .frame            (frame),
      .release_tag      (release_tag),
      .read_valid       (read_valid),
      .read_ready       (read_ready),
      .read             (read),
      .data_valid       (data_valid),
      .data             (data),
      .return_valid     (return_valid),
      .return_ready     (return_ready),
      .return_word      (return_word),
      .return_tag       (return_tag),
      .return_info      (return_info),
      .retire_valid     (retire_valid),
      .retire_ready     (retire_ready),
      .retire           (retire),
      .error_valid      (error_valid),
      .error_record     (error_record),
      .m_axi_awid       (awid),
      .m_axi_awaddr     (awaddr),
      .m_axi_awlen      (awlen),
      .m_axi_awsize     (awsize),
      .m_axi_awburst    (awburst),
      .m_axi_awlock     (awlock),
      .m_axi_awcache    (awcache),
      .m_axi_awprot     (awprot),
      .m_axi_awvalid    (awvalid),
      .m_axi_awready    (awready),
      .m_axi_wdata      (wdata),
      .m_axi_wstrb      (wstrb),
      .m_axi_wlast      (wlast),
      .m_axi_wvalid     (wvalid),
      .m_axi_wready     (wready),
      .m_axi_bid        (bid),
      .m_axi_bresp      (bresp),
      .m_axi_bvalid     (bvalid),
      .m_axi_bready     (bready),
      .m_axi_arid       (arid),
      .m_axi_araddr     (araddr),
      .m_axi_arlen      (arlen),
      .m_axi_arsize     (arsize),
      .m_axi_arburst    (arburst),
      .m_axi_arlock     (arlock),
      .m_axi_arcache    (arcache),
      .m_axi_arprot     (arprot),
      .m_axi_arvalid    (arvalid),
      .m_axi_arready    (arready),
      .m_axi_rid        (rid),
      .m_axi_rdata      (rdata),
      .m_axi_rresp      (rresp),
      .m_axi_rlast      (rlast),
      .m_axi_rvalid     (rvalid),
      .m_axi_rready     (rready)
  );

  bdc_axi_memory_model u_memory (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  `include "bdc_dma_tb_model.svh"
  `include "bdc_dma_tb_ring.svh"
  `include "bdc_dma_tb_checks.svh"
  `include "bdc_dma_tb_tests.svh"

endmodule
