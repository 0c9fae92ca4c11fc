module bdc_top_smoke_tb;

  timeunit 1ns; timeprecision 1fs;

  import bdc_pkg::*;

  // figures of the interface specification
  localparam logic [31:0] ExpectedId = 32'h4244_4300;
  localparam logic [31:0] ExpectedVersion = 32'h0001_0000;
  localparam logic [31:0] ExpectedConfig0 = 32'h2088_4042;
  localparam logic [31:0] ExpectedConfig1 = 32'h0400_0200;
  localparam int unsigned FirstAccessCycles = 1100;
  localparam int unsigned ResponseCycles = 128;
  localparam int unsigned ReadyPolls = 1000;
  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] Slverr = 2'b10;
  localparam logic [1:0] Decerr = 2'b11;

  // register addresses
  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrVersion = 16'h0004;
  localparam logic [15:0] AddrConfig0 = 16'h0008;
  localparam logic [15:0] AddrConfig1 = 16'h000C;
  localparam logic [15:0] AddrStatus = 16'h0014;
  localparam logic [15:0] AddrScratch = 16'h0018;
  localparam logic [15:0] AddrTimeNsLo = 16'h0100;
  localparam logic [15:0] AddrTimeNsHi = 16'h0104;
  localparam logic [15:0] AddrTimeEpoch = 16'h010C;
  localparam logic [15:0] AddrTimeLoadLo = 16'h0110;
  localparam logic [15:0] AddrTimeLoadHi = 16'h0114;
  localparam logic [15:0] AddrTimeCmd = 16'h0120;
  localparam logic [15:0] AddrTimeRate = 16'h0124;
  localparam logic [15:0] AddrServoCtrl = 16'h0200;
  localparam logic [15:0] AddrErrPop = 16'h0500;
  localparam logic [15:0] AddrErrCount = 16'h050C;
  localparam logic [15:0] AddrErrCtrl = 16'h0514;
  localparam logic [15:0] AddrPortLatency = 16'h0040;
  localparam logic [15:0] AddrIrqStatus = 16'h0400;
  localparam logic [15:0] AddrIrqEnable = 16'h0404;
  localparam logic [15:0] AddrIrqForce = 16'h0408;

  // ring settings: offset, reset value, writable mask
  typedef struct {
    logic [15:0] offset;
    logic [31:0] reset;
    logic [31:0] mask;
  } setting_t;

  localparam int Settings = 14;
  setting_t settings[Settings] = '{
      '{16'h004, 32'h0000_88B5, 32'h0000_FFFF},
      '{16'h008, 32'h0000_0000, 32'hFFFF_FFFF},
      '{16'h00C, 32'h0000_0000, 32'h0000_FFFF},
      '{16'h010, 32'hFFFF_FFFF, 32'hFFFF_FFFF},
      '{16'h014, 32'h0000_FFFF, 32'h0000_FFFF},
      '{16'h018, 32'h0000_0000, 32'h0000_01FF},
      '{16'h020, 32'h0000_0000, 32'hFFFF_FFFF},
      '{16'h024, 32'h0000_0000, 32'hFFFF_FFFF},
      '{16'h028, 32'h000F_4240, 32'hFFFF_FFFF},
      '{16'h02C, 32'h0000_0001, 32'h0000_FFFF},
      '{16'h030, 32'h0000_2710, 32'hFFFF_FFFF},
      '{16'h034, 32'h0000_03E8, 32'hFFFF_FFFF},
      '{16'h038, 32'h0007_A120, 32'hFFFF_FFFF},
      '{16'h03C, 32'h000F_4240, 32'hFFFF_FFFF}
  };

  // clocks and resets
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic gmii_tx_clk = 1'b0;
  logic gmii_tx_rst_n = 1'b1;
  logic [PORTS-1:0] gmii_rx_clk = '0;
  logic [PORTS-1:0] gmii_rx_rst_n = '1;

  // GMII and pins
  logic [PORTS-1:0][7:0] gmii_txd;
  logic [PORTS-1:0] gmii_tx_en;
  logic [PORTS-1:0] gmii_tx_er;
  logic [PORTS-1:0][7:0] gmii_rxd = '0;
  logic [PORTS-1:0] gmii_rx_dv = '0;
  logic [PORTS-1:0] gmii_rx_er = '0;
  logic [PORTS-1:0] link_up = '1;
  logic [PORTS-1:0] sync_out;
  logic [PORTS-1:0] latch_in = '0;
  logic irq;

  // AXI4-Lite
  logic [15:0] s_axil_awaddr = '0;
  logic s_axil_awvalid = 1'b0;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready = 1'b0;
  logic [15:0] s_axil_araddr = '0;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready = 1'b0;

  // AXI4 image port, single beats of one line
  logic [31:0] s_axi_awaddr = '0;
  logic s_axi_awvalid = 1'b0;
  logic [127:0] s_axi_wdata = '0;
  logic [15:0] s_axi_wstrb = '0;
  logic s_axi_wvalid = 1'b0;
  logic s_axi_bready = 1'b0;
  logic [31:0] s_axi_araddr = '0;
  logic s_axi_arvalid = 1'b0;
  logic s_axi_rready = 1'b0;
  logic s_axi_awready;
  logic s_axi_wready;
  logic [3:0] s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic s_axi_bvalid;
  logic s_axi_arready;
  logic [3:0] s_axi_rid;
  logic [127:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic s_axi_rvalid;

  // AXI4 DMA port, answered by nothing
  logic [3:0] m_axi_awid;
  logic [63:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_arid;
  logic [63:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_rready;

  bdc_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .gmii_tx_clk   (gmii_tx_clk),
      .gmii_tx_rst_n (gmii_tx_rst_n),
      .gmii_rx_clk   (gmii_rx_clk),
      .gmii_rx_rst_n (gmii_rx_rst_n),
      .gmii_txd      (gmii_txd),
      .gmii_tx_en    (gmii_tx_en),
      .gmii_tx_er    (gmii_tx_er),
      .gmii_rxd      (gmii_rxd),
      .gmii_rx_dv    (gmii_rx_dv),
      .gmii_rx_er    (gmii_rx_er),
      .link_up       (link_up),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (3'b000),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axi_awid    ('0),
      .s_axi_awaddr  (s_axi_awaddr),
      .s_axi_awlen   ('0),
      .s_axi_awsize  (3'd4),
      .s_axi_awburst (2'b01),
      .s_axi_awlock  (1'b0),
      .s_axi_awcache ('0),
      .s_axi_awprot  ('0),
      .s_axi_awvalid (s_axi_awvalid),
      .s_axi_awready (s_axi_awready),
      .s_axi_wdata   (s_axi_wdata),
      .s_axi_wstrb   (s_axi_wstrb),
      .s_axi_wlast   (1'b1),
      .s_axi_wvalid  (s_axi_wvalid),
      .s_axi_wready  (s_axi_wready),
      .s_axi_bid     (s_axi_bid),
      .s_axi_bresp   (s_axi_bresp),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (s_axi_bready),
      .s_axi_arid    ('0),
      .s_axi_araddr  (s_axi_araddr),
      .s_axi_arlen   ('0),
      .s_axi_arsize  (3'd4),
      .s_axi_arburst (2'b01),
      .s_axi_arlock  (1'b0),
      .s_axi_arcache ('0),
      .s_axi_arprot  ('0),
      .s_axi_arvalid (s_axi_arvalid),
      .s_axi_arready (s_axi_arready),
      .s_axi_rid     (s_axi_rid),
      .s_axi_rdata   (s_axi_rdata),
      .s_axi_rresp   (s_axi_rresp),
      .s_axi_rlast   (s_axi_rlast),
      .s_axi_rvalid  (s_axi_rvalid),
      .s_axi_rready  (s_axi_rready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (1'b1),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (1'b1),
      .m_axi_bid     ('0),
      .m_axi_bresp   ('0),
      .m_axi_bvalid  (1'b0),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arlock  (m_axi_arlock),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (1'b1),
      .m_axi_rid     ('0),
      .m_axi_rdata   ('0),
      .m_axi_rresp   ('0),
      .m_axi_rlast   (1'b0),
      .m_axi_rvalid  (1'b0),
      .m_axi_rready  (m_axi_rready),
      .sync_out      (sync_out),
      .latch_in      (latch_in),
      .irq           (irq)
  );

  // 480 MHz core, 125 MHz transmit, receive clocks at their own phases
  int unsigned seed;
  int          failures = 0;
  longint      cycles = 0;
  longint      watchdog_cycles = 400_000;

  always #(25.0 / 24.0) clk = !clk;
  always #4.0 gmii_tx_clk = !gmii_tx_clk;

  for (genvar p = 0; p < PORTS; p++) begin : g_rx_clock
    initial begin
      #(0.7 + 1.3 * p);
      forever #4.0 gmii_rx_clk[p] = !gmii_rx_clk[p];
    end
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == watchdog_cycles) begin
      $display("FAIL bdc_top_smoke_tb: watchdog after %0d core cycles", cycles);
      $finish;
    end
  end

  task automatic fail(input string message);
    failures++;
    $display("FAIL bdc_top_smoke_tb at %0t: %s", $realtime, message);
  endtask

  // the DMA is never enabled here, so its manager requests nothing
  always @(posedge clk) begin
    if (rst_n && (m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0 || m_axi_arvalid !== 1'b0 ||
                  $isunknown({m_axi_bready, m_axi_rready}))) begin
      fail("DMA manager left idle");
    end
  end

  // every output known
  task automatic check_outputs_known();
    if ($isunknown({gmii_txd, gmii_tx_en, gmii_tx_er, sync_out, irq})) begin
      fail("unknown GMII, sync or interrupt output");
    end
    if ($isunknown(
            {
              s_axil_awready,
              s_axil_wready,
              s_axil_bresp,
              s_axil_bvalid,
              s_axil_arready,
              s_axil_rdata,
              s_axil_rresp,
              s_axil_rvalid
            }
        )) begin
      fail("unknown register port output");
    end
    // a response's payload need only be known while its valid is high
    if ($isunknown({s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid})) begin
      fail("unknown image port control");
    end
    if (s_axi_bvalid === 1'b1 && $isunknown({s_axi_bid, s_axi_bresp})) begin
      fail("unknown image port write response");
    end
    if (s_axi_rvalid === 1'b1 && $isunknown(
            {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
        )) begin
      fail("unknown image port read data");
    end
    if ($isunknown({m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready})) begin
      fail("unknown DMA port control");
    end
    if (m_axi_awvalid === 1'b1 && $isunknown(
            {
              m_axi_awid,
              m_axi_awaddr,
              m_axi_awlen,
              m_axi_awsize,
              m_axi_awburst,
              m_axi_awlock,
              m_axi_awcache,
              m_axi_awprot
            }
        )) begin
      fail("unknown DMA write address");
    end
    if (m_axi_wvalid === 1'b1 && $isunknown({m_axi_wdata, m_axi_wstrb, m_axi_wlast})) begin
      fail("unknown DMA write data");
    end
    if (m_axi_arvalid === 1'b1 && $isunknown(
            {
              m_axi_arid,
              m_axi_araddr,
              m_axi_arlen,
              m_axi_arsize,
              m_axi_arburst,
              m_axi_arlock,
              m_axi_arcache,
              m_axi_arprot
            }
        )) begin
      fail("unknown DMA read address");
    end
  endtask

  // register port transfers, each bounded by the response time
  task automatic axil_write(input logic [15:0] address, input logic [31:0] data,
                            input logic [3:0] strobes, output logic [1:0] response);
    int unsigned waited;
    @(posedge clk);
    s_axil_awaddr  <= address;
    s_axil_awvalid <= 1'b1;
    s_axil_wdata   <= data;
    s_axil_wstrb   <= strobes;
    s_axil_wvalid  <= 1'b1;
    s_axil_bready  <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      if (s_axil_awready) s_axil_awvalid <= 1'b0;
      if (s_axil_wready) s_axil_wvalid <= 1'b0;
      waited++;
    end while (!s_axil_bvalid && waited < ResponseCycles + 8);
    if (!s_axil_bvalid) begin
      fail($sformatf("no write response at %h", address));
      response = 2'bxx;
    end else begin
      response = s_axil_bresp;
    end
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_bready  <= 1'b0;
  endtask

  task automatic axil_read(input logic [15:0] address, output logic [31:0] data,
                           output logic [1:0] response);
    int unsigned waited;
    @(posedge clk);
    s_axil_araddr  <= address;
    s_axil_arvalid <= 1'b1;
    s_axil_rready  <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      if (s_axil_arready) s_axil_arvalid <= 1'b0;
      waited++;
    end while (!s_axil_rvalid && waited < ResponseCycles + 8);
    if (!s_axil_rvalid) begin
      fail($sformatf("no read response at %h", address));
      data = 'x;
      response = 2'bxx;
    end else begin
      data = s_axil_rdata;
      response = s_axil_rresp;
    end
    s_axil_arvalid <= 1'b0;
    s_axil_rready  <= 1'b0;
  endtask

  task automatic expect_read(input logic [15:0] address, input logic [31:0] expected,
                             input logic [1:0] expected_response);
    logic [31:0] data;
    logic [ 1:0] response;
    axil_read(address, data, response);
    if (response !== expected_response || data !== expected) begin
      fail($sformatf(
           "read %h gave %h resp %b, expected %h resp %b",
           address,
           data,
           response,
           expected,
           expected_response
           ));
    end
  endtask

  task automatic expect_write(input logic [15:0] address, input logic [31:0] data,
                              input logic [3:0] strobes, input logic [1:0] expected_response);
    logic [1:0] response;
    axil_write(address, data, strobes, response);
    if (response !== expected_response) begin
      fail($sformatf("write %h gave resp %b, expected %b", address, response, expected_response));
    end
  endtask

  // the table windows show the shadow bank, so a table takes effect by a commit,
  // which a stopped ring swaps at once; BUSY clears once the shadow is a copy
  task automatic commit_table(input logic [15:0] base);
    logic [31:0] status;
    logic [ 1:0] response;
    int unsigned polls;
    expect_write(base + 16'h050, 32'h1, 4'hF, Okay);
    polls = 0;
    do begin
      repeat (20) @(posedge clk);
      axil_read(base + 16'h054, status, response);
      polls++;
    end while (status[0] !== 1'b0 && polls < 1000);
    if (status[0] !== 1'b0) fail("table commit still busy after 1,000 polls");
  endtask

  // image port transfers of one line, each bounded by the response time
  task automatic axi_write(input logic [31:0] address, input logic [127:0] data,
                           input logic [15:0] strobes, output logic [1:0] response);
    int unsigned waited;
    @(posedge clk);
    s_axi_awaddr  <= address;
    s_axi_awvalid <= 1'b1;
    s_axi_wdata   <= data;
    s_axi_wstrb   <= strobes;
    s_axi_wvalid  <= 1'b1;
    s_axi_bready  <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      if (s_axi_awready) s_axi_awvalid <= 1'b0;
      if (s_axi_wready) s_axi_wvalid <= 1'b0;
      waited++;
    end while (!s_axi_bvalid && waited < ResponseCycles);
    if (!s_axi_bvalid) begin
      fail($sformatf("no image write response at %h", address));
      response = 2'bxx;
    end else begin
      response = s_axi_bresp;
    end
    s_axi_awvalid <= 1'b0;
    s_axi_wvalid  <= 1'b0;
    s_axi_bready  <= 1'b0;
  endtask

  task automatic axi_read(input logic [31:0] address, output logic [127:0] data,
                          output logic [1:0] response);
    int unsigned waited;
    @(posedge clk);
    s_axi_araddr  <= address;
    s_axi_arvalid <= 1'b1;
    s_axi_rready  <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      if (s_axi_arready) s_axi_arvalid <= 1'b0;
      waited++;
    end while (!s_axi_rvalid && waited < ResponseCycles);
    if (!s_axi_rvalid) begin
      fail($sformatf("no image read data at %h", address));
      data = 'x;
      response = 2'bxx;
    end else begin
      data = s_axi_rdata;
      response = s_axi_rresp;
      if (s_axi_rlast !== 1'b1) fail($sformatf("image read at %h without rlast", address));
    end
    s_axi_arvalid <= 1'b0;
    s_axi_rready  <= 1'b0;
  endtask

  task automatic expect_image(input logic [31:0] address, input logic [127:0] expected,
                              input logic [1:0] expected_response);
    logic [127:0] data;
    logic [  1:0] response;
    axi_read(address, data, response);
    if (response !== expected_response || data !== expected) begin
      fail($sformatf(
           "image read %h gave %h resp %b, expected %h resp %b",
           address,
           data,
           response,
           expected,
           expected_response
           ));
    end
  endtask

  // loop of a ring's P port to its S port through one node

  // The node of the loop test stands for the whole ring: it adds one to the
  // hop count and to each WKC and fills every input byte with a pattern of
  // the datagram's address, then sends the frame to the S port with a new
  // FCS.
  localparam int unsigned LoopNodes = 1;
  localparam logic [15:0] LoopEthertype = 16'h88B5;

  typedef byte unsigned frame_t[$];

  string  test_name;
  frame_t sent_frames            [$];
  frame_t loop_frames            [$];
  frame_t tx_wire;
  logic   loop_drop_write = 1'b0;
  int     loop_ring = 0;

  initial begin
    if (!$value$plusargs("loop_ring=%d", loop_ring)) loop_ring = 0;
  end
  int loop_bad_fcs = 0;

  function automatic logic [31:0] crc32(frame_t bytes);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (bytes[i]) begin
      crc ^= 32'(bytes[i]);
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  function automatic byte unsigned input_pattern(logic [31:0] address, int index);
    return 8'(address[7:0] + 8'(index)) ^ 8'hA5;
  endfunction

  function automatic frame_t node_process(frame_t frame);
    frame_t out;
    int position;
    int area_end;
    out = frame;
    if (out.size() < 22 || {out[12], out[13]} != LoopEthertype) return out;
    {out[17], out[16]} = {out[17], out[16]} + 16'd1;
    area_end = 22 + int'({out[19][2:0], out[18]});
    position = 22;
    while (position + 12 <= area_end) begin
      logic [31:0] address;
      int outputs;
      int inputs;
      logic [15:0] wkc;
      address = {out[position+5], out[position+4], out[position+3], out[position+2]};
      outputs = int'({out[position+7][2:0], out[position+6]});
      inputs  = int'({out[position+9][2:0], out[position+8]});
      if (position + 12 + outputs + inputs > area_end) break;
      if (out[position] != 8'h00) begin
        for (int i = 0; i < inputs; i++) begin
          out[position+10+outputs+i] = input_pattern(address, i);
        end
        wkc = {out[position+11+outputs+inputs], out[position+10+outputs+inputs]} + 16'd1;
        {out[position+11+outputs+inputs], out[position+10+outputs+inputs]} = wkc;
      end
      if (!out[position+1][7]) break;
      position += 12 + outputs + inputs;
    end
    return out;
  endfunction

  // frames leaving the P port, checked against their own FCS
  always @(posedge gmii_tx_clk) begin
    if (gmii_tx_en[2*loop_ring] === 1'b1) begin
      tx_wire.push_back(gmii_txd[2*loop_ring]);
    end else if (tx_wire.size() > 0) begin
      frame_t frame;
      logic [31:0] fcs;
      int start;
      int last;
      start = 0;
      last  = tx_wire.size() - 1;
      while (start <= last && tx_wire[start] == 8'h55) start++;
      if (start <= last && tx_wire[start] == 8'hD5 && last - start >= 64) begin
        frame = tx_wire[start+1:last-4];
        fcs   = {tx_wire[last], tx_wire[last-1], tx_wire[last-2], tx_wire[last-3]};
        if (fcs != crc32(frame)) loop_bad_fcs++;
        sent_frames.push_back(frame);
        if (test_name == "loop" && !(loop_drop_write && frame[22] == loop_descs[2].command)) begin
          loop_frames.push_back(node_process(frame));
        end
      end else begin
        loop_bad_fcs++;
      end
      tx_wire = {};
    end
  end

  // processed frames into the S port of the ring, one at a time with the
  // minimum gap
  for (genvar r = 0; r < RINGS; r++) begin : g_loop_rx
    initial begin
      frame_t frame;
      logic [31:0] fcs;
      forever begin
        @(posedge gmii_rx_clk[2*r+1]);
        if (loop_ring == r && loop_frames.size() > 0) begin
          frame = loop_frames.pop_front();
          fcs   = crc32(frame);
          for (int i = 0; i < 4; i++) frame.push_back(fcs[8*i+:8]);
          for (int i = 0; i < 8; i++) begin
            gmii_rxd[2*r+1]   <= (i == 7) ? 8'hD5 : 8'h55;
            gmii_rx_dv[2*r+1] <= 1'b1;
            @(posedge gmii_rx_clk[2*r+1]);
          end
          foreach (frame[i]) begin
            gmii_rxd[2*r+1] <= frame[i];
            @(posedge gmii_rx_clk[2*r+1]);
          end
          gmii_rxd[2*r+1]   <= 8'h00;
          gmii_rx_dv[2*r+1] <= 1'b0;
          repeat (12) @(posedge gmii_rx_clk[2*r+1]);
        end
      end
    end
  end

  // descriptors of the loop table: command, address, out, in, expected WKC
  typedef struct {
    logic [7:0]  command;
    logic [31:0] address;
    int          out_offset;
    int          out_len;
    int          in_offset;
    int          in_len;
  } loop_desc_t;

  localparam int LoopDescs = 3;
  loop_desc_t loop_descs[LoopDescs] = '{
      '{8'h0C, 32'h0001_1000, 32'h040, 4, 32'h100, 6},
      '{8'h0A, 32'h0001_2000, 32'h000, 0, 32'h120, 5},
      '{8'h0B, 32'h0001_3000, 32'h080, 8, 32'h140, 0}
  };

  task automatic run_loop();
    logic [15:0] base;
    logic [31:0] image;
    logic [127:0] output_line[2];
    logic [31:0] data;
    logic [1:0] response;
    logic [31:0] low;
    logic [31:0] high;
    logic [63:0] start;
    logic [31:0] swaps;
    logic [31:0] cycle;
    int unsigned polls;
    base  = 16'(16'h4000 * (loop_ring + 1));
    image = 32'h0001_0000 * loop_ring;

    // ring settings, a table of slot 0 with two datagrams and slot 1 with one;
    // break detection is off, because the lost frame below is meant to stay lost
    expect_write(base + 16'h080, 32'h0000_0004, 4'hF, Okay);
    expect_write(base + 16'h018, LoopNodes, 4'hF, Okay);
    expect_write(base + 16'h028, 32'd40_000, 4'hF, Okay);
    expect_write(base + 16'h02C, 32'd1, 4'hF, Okay);
    expect_write(base + 16'h030, 32'd8_000, 4'hF, Okay);
    expect_write(base + 16'h034, 32'd1_000, 4'hF, Okay);
    expect_write(base + 16'h038, 32'd20_000, 4'hF, Okay);
    for (int d = 0; d < LoopDescs; d++) begin
      logic [15:0] entry;
      entry = base + 16'h2000 + 16'(16 * d);
      expect_write(entry + 16'h0, loop_descs[d].address, 4'hF, Okay);
      expect_write(entry + 16'h4, {16'd1, 8'd0, loop_descs[d].command}, 4'hF, Okay);
      expect_write(entry + 16'h8, {
                   5'd0, 11'(loop_descs[d].out_len), 2'd0, 14'(loop_descs[d].out_offset)}, 4'hF,
                   Okay);
      expect_write(entry + 16'hC, {
                   5'd0, 11'(loop_descs[d].in_len), 2'd0, 14'(loop_descs[d].in_offset)}, 4'hF,
                   Okay);
    end
    expect_write(base + 16'h400, 32'd0, 4'hF, Okay);
    expect_write(base + 16'h404, {1'b1, 1'b0, 4'd0, 10'd2, 7'd0, 9'd0}, 4'hF, Okay);
    expect_write(base + 16'h408, 32'd15_000, 4'hF, Okay);
    expect_write(base + 16'h40C, {1'b1, 1'b0, 4'd0, 10'd1, 7'd0, 9'd2}, 4'hF, Okay);
    commit_table(base);

    // output image lines, committed for the first swap point
    for (int i = 0; i < 2; i++) begin
      output_line[i] = {$urandom, $urandom, $urandom, $urandom};
      axi_write(image + 32'h0000_0040 + 32'h40 * i, output_line[i], 16'hFFFF, response);
      if (response !== Okay) fail($sformatf("output image write gave %b", response));
    end
    expect_write(base + 16'h040, 32'h1, 4'hF, Okay);
    expect_read(base + 16'h044, 32'h1, Okay);

    // start a little after now and wait for the first completed cycle
    axil_read(AddrTimeNsLo, low, response);
    axil_read(AddrTimeNsHi, high, response);
    start = {high, low} + 64'd30_000;
    expect_write(base + 16'h020, start[31:0], 4'hF, Okay);
    expect_write(base + 16'h024, start[63:32], 4'hF, Okay);
    expect_write(base + 16'h000, 32'h1, 4'hF, Okay);
    polls = 0;
    do begin
      repeat (500) @(posedge clk);
      axil_read(base + 16'h048, swaps, response);
      polls++;
    end while (swaps == 0 && polls < 400);
    if (swaps == 0) begin
      fail("no input swap after 200,000 core cycles of running");
      return;
    end

    // frames on the wire carry the committed outputs
    if (sent_frames.size() < 2) fail($sformatf("%0d frames left the P port", sent_frames.size()));
    if (loop_bad_fcs != 0)
      fail($sformatf("%0d frames left the P port with a bad FCS", loop_bad_fcs));
    foreach (sent_frames[f]) begin
      frame_t frame;
      int first;
      int last;
      int position;
      frame = sent_frames[f];
      first = (frame[22] == loop_descs[2].command) ? 2 : 0;
      last  = (first == 2) ? 2 : 1;
      if ({frame[12], frame[13]} != LoopEthertype || {frame[17], frame[16]} != 16'd0) begin
        fail("frame on the P port is not a fresh fieldbus frame");
        continue;
      end
      position = 22;
      for (int d = first; d <= last; d++) begin
        if (frame[position] != loop_descs[d].command) begin
          fail($sformatf("datagram %0d of a frame has command %h", d, frame[position]));
          break;
        end
        for (int i = 0; i < loop_descs[d].out_len; i++) begin
          if (frame[position+10+i] != output_line[d/2][8*i+:8]) begin
            fail($sformatf("output byte %0d of datagram %0d is %h", i, d, frame[position+10+i]));
            break;
          end
        end
        position += 12 + loop_descs[d].out_len + loop_descs[d].in_len;
      end
    end

    // input image, status words and counters of the completed cycle
    begin
      logic [127:0] line;
      logic [ 31:0] swaps_port;
      axi_read(image + 32'h0000_8100, line, response);
      cycle = line[31:0];
      swaps_port = line[63:32];
      if (response !== Okay || swaps_port == 0) fail($sformatf("counter line reads %h", line));
      for (int d = 0; d < LoopDescs; d++) begin
        logic [15:0] wkc;
        int offset;
        offset = loop_descs[d].in_offset;
        axi_read(image + 32'h0000_4000 + 32'(offset), line, response);
        for (int i = 0; i < loop_descs[d].in_len; i++) begin
          if (line[8*i+:8] !== input_pattern(loop_descs[d].address, i)) begin
            fail($sformatf("input byte %0d of datagram %0d reads %h", i, d, line[8*i+:8]));
          end
        end
        wkc = line[8*loop_descs[d].in_len+:16];
        if (wkc !== 16'd1) fail($sformatf("WKC of datagram %0d reads %h", d, wkc));
      end
      axi_read(image + 32'h0000_8000, line, response);
      if (line[31:0] !== {16'd0, 9'(LoopNodes), 7'b000_0010} ||
          line[63:32] !== {16'd0, 9'(LoopNodes), 7'b000_0010}) begin
        fail($sformatf("status words of slots 0 and 1 read %h", line[63:0]));
      end
    end
    expect_read(base + 16'h04C, cycle, Okay);
    axil_read(base + 16'h06C, data, response);
    if (data !== 32'd0) fail($sformatf("RING_FRAMES_LOST reads %0d", data));
    axil_read(AddrIrqStatus, data, response);
    if (data[loop_ring] !== 1'b1)
      fail($sformatf("IRQ_STATUS reads %h without the CYCLE cause", data));
    axil_read(base + 16'h100, data, response);
    if (data < 32'd2) fail($sformatf("FRAMES_OUT of the P port reads %0d", data));
    axil_read(base + 16'h148, data, response);
    if (data < 32'd2) fail($sformatf("FRAMES_IN of the S port reads %0d", data));
    if (data[2+loop_ring] !== 1'b0) begin
      fail($sformatf("IRQ_STATUS reads %h with the FRAME_ERROR cause", data));
    end

    // the node loses every frame of slot 1, which is then lost at its deadline
    loop_drop_write = 1'b1;
    begin
      logic [127:0] line;
      logic found;
      polls = 0;
      do begin
        repeat (500) @(posedge clk);
        axi_read(image + 32'h0000_8000, line, response);
        polls++;
      end while (line[34] !== 1'b1 && polls < 400);
      if (line[63:32] !== 32'h0000_0004 || line[31:0] !== {16'd0, 9'(LoopNodes), 7'b000_0010}) begin
        fail($sformatf("status words after a lost frame read %h", line[63:0]));
      end
      axi_read(image + 32'h0000_4140, line, response);
      if (line[15:0] !== 16'd0) fail($sformatf("WKC of a lost frame reads %h", line[15:0]));
      axil_read(base + 16'h06C, data, response);
      if (data == 32'd0) fail("RING_FRAMES_LOST did not move");
      axil_read(AddrIrqStatus, data, response);
      if (data[2+loop_ring] !== 1'b1) begin
        fail($sformatf("IRQ_STATUS reads %h without the FRAME_ERROR cause", data));
      end
      found = 1'b0;
      for (int i = 0; i < 32 && !found; i++) begin
        axil_read(AddrErrPop, data, response);
        if (data[31] !== 1'b1) break;
        found = data[7:0] == 8'h0C && data[9:8] == 2'(2 * loop_ring);
      end
      if (!found) fail("no ERR_LOST record on the P port");
    end
    loop_drop_write = 1'b0;

    // a disabled ring drains and stops
    expect_write(base + 16'h000, 32'h0, 4'hF, Okay);
    polls = 0;
    do begin
      repeat (500) @(posedge clk);
      axil_read(base + 16'h060, data, response);
      polls++;
    end while (data[1:0] != 2'b00 && polls < 200);
    if (data[1:0] != 2'b00) fail($sformatf("RING_STATUS reads %h after the disable", data));
  endtask

  // Assertions are held off until every domain has seen its reset on a clock
  // edge. A synchronizer that starts low passes no reset edge on, so the
  // flops behind it reset only at their first clock and are random until then.
  // The core leaves reset last.
  task automatic reset_all();
    $assertoff;
    #0.5;
    rst_n = 1'b0;
    gmii_tx_rst_n = 1'b0;
    gmii_rx_rst_n = '0;
    repeat (40) @(posedge clk);
    $asserton;
    gmii_tx_rst_n <= 1'b1;
    gmii_rx_rst_n <= '1;
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  logic [31:0] ring_values  [RINGS][Settings];
  logic [31:0] status_ready;

  initial begin
    int unsigned first_ready;
    logic [15:0] base;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    void'($urandom(seed));
    $display("bdc_top_smoke_tb: test %s seed %0d", test_name, seed);

    reset_all();

    // first transfer accepted within the specified number of edges
    first_ready = 0;
    while (!s_axil_awready && first_ready <= FirstAccessCycles) begin
      @(posedge clk);
      first_ready++;
    end
    if (!s_axil_awready) fail("register port not ready after the clear");
    repeat (300) @(posedge clk);
    check_outputs_known();

    // GMII domains ready, within the specified time or, for the smoke run,
    // whenever their time maps first become valid
    begin
      logic [31:0] data;
      logic [1:0] response;
      int unsigned polls;
      axil_read(AddrStatus, data, response);
      if (test_name == "ready") begin
        if (data !== 32'h0000_01FF) begin
          fail($sformatf("BDC_STATUS reads %h at the first access after reset", data));
        end
      end else begin
        polls = 0;
        while (data[8:4] !== 5'h1F && polls < ReadyPolls) begin
          repeat (100) @(posedge clk);
          axil_read(AddrStatus, data, response);
          polls++;
        end
        if (data !== 32'h0000_01FF) fail($sformatf("BDC_STATUS reads %h", data));
      end
      status_ready = data;
    end

    if (test_name == "loop") begin
      run_loop();
    end else begin
      // identification
      expect_read(AddrId, ExpectedId, Okay);
      expect_read(AddrVersion, ExpectedVersion, Okay);
      expect_read(AddrConfig0, ExpectedConfig0, Okay);
      expect_read(AddrConfig1, ExpectedConfig1, Okay);

      // scratch and refusals
      expect_write(AddrScratch, 32'h5A5A_0001 ^ $urandom, 4'hF, Okay);
      expect_write(AddrId, 32'h0, 4'hF, Slverr);
      expect_read(AddrServoCtrl, 32'h0000_0004, Okay);
      expect_write(AddrScratch, 32'h1234_5678, 4'h7, Slverr);
      expect_read(AddrErrPop, 32'h0, Okay);
      expect_read(AddrErrCount, 32'h0, Okay);

      // ring settings: reset values, then writes read back
      for (int r = 0; r < RINGS; r++) begin
        base = 16'(16'h4000 * (r + 1));
        for (int i = 0; i < Settings; i++) begin
          expect_read(base + settings[i].offset, settings[i].reset, Okay);
        end
        expect_read(base + 16'h058, 32'hFFFF_FFFF, Okay);
        for (int i = 0; i < Settings; i++) begin
          ring_values[r][i] = $urandom & settings[i].mask;
        end
        // keep the guard legal, because a guard below 112 is refused
        ring_values[r][11] = 32'd112 + ($urandom % 32'd100_000);
        for (int i = 0; i < Settings; i++) begin
          expect_write(base + settings[i].offset, ring_values[r][i], 4'hF, Okay);
        end
      end
      for (int r = 0; r < RINGS; r++) begin
        base = 16'(16'h4000 * (r + 1));
        for (int i = 0; i < Settings; i++) begin
          expect_read(base + settings[i].offset, ring_values[r][i], Okay);
        end
        expect_write(base + 16'h034, 32'd111, 4'hF, Slverr);
        expect_read(base + 16'h034, ring_values[r][11], Okay);
      end

      // a slot and a descriptor word by word
      expect_write(16'h4000 + 16'h400 + 16'h8 * 5, 32'h0001_2345, 4'hF, Okay);
      expect_write(16'h4000 + 16'h404 + 16'h8 * 5, 32'h8003_0007, 4'hF, Okay);
      expect_read(16'h4000 + 16'h400 + 16'h8 * 5, 32'h0001_2345, Okay);
      expect_read(16'h4000 + 16'h404 + 16'h8 * 5, 32'h8003_0007, Okay);
      expect_write(16'h8000 + 16'h2000 + 16'h10 * 300 + 16'h4, 32'h0003_0005, 4'hF, Okay);
      expect_write(16'h8000 + 16'h2000 + 16'h10 * 300 + 16'h8, 32'h0010_0040, 4'hF, Okay);
      expect_write(16'h8000 + 16'h2000 + 16'h10 * 300 + 16'h4, 32'h0000_000D, 4'hF, Slverr);
      expect_read(16'h8000 + 16'h2000 + 16'h10 * 300 + 16'h4, 32'h0003_0005, Okay);
      expect_read(16'h8000 + 16'h2000 + 16'h10 * 300 + 16'h8, 32'h0010_0040, Okay);
      expect_read(16'h8000 + 16'h2000 + 16'h10 * 300 + 16'h0, 32'h0000_0000, Okay);

      // only the links coming up have raised a cause, and none is enabled
      expect_read(AddrIrqStatus, 32'h0000_1000, Okay);
      if (irq !== 1'b0) fail("irq raised with no enabled cause");
      expect_write(AddrIrqStatus, 32'h0000_1000, 4'hF, Okay);
      expect_read(AddrIrqStatus, 32'h0, Okay);
      expect_write(AddrIrqEnable, 32'h0000_0100, 4'hF, Okay);
      expect_write(AddrIrqForce, 32'h0000_0100, 4'hF, Okay);
      repeat (2) @(posedge clk);
      if (irq !== 1'b1) fail("forced and enabled cause left irq low");
      expect_write(AddrIrqStatus, 32'h0000_0100, 4'hF, Okay);
      repeat (2) @(posedge clk);
      if (irq !== 1'b0) fail("irq stayed high after its cause was cleared");

      // all four links fall in one cycle: four records, none lost
      link_up <= '0;
      repeat (20) @(posedge clk);
      expect_read(AddrStatus, status_ready & 32'h0000_01F0, Okay);
      expect_read(AddrErrCount, 32'h0000_0004, Okay);
      begin
        logic [ 3:0] ports_seen;
        logic [31:0] data;
        logic [ 1:0] response;
        ports_seen = '0;
        for (int i = 0; i < 4; i++) begin
          axil_read(AddrErrPop, data, response);
          if (response !== Okay || data[31] !== 1'b1 || data[7:0] !== 8'h13 ||
            data[12] !== data[9] || data[30:13] !== '0 || data[11:10] !== '0) begin
            fail($sformatf("link down record %0d reads %h", i, data));
          end else begin
            ports_seen[data[9:8]] = 1'b1;
          end
        end
        if (ports_seen !== 4'hF) fail($sformatf("link down records cover ports %b", ports_seen));
      end
      expect_read(AddrErrPop, 32'h0, Okay);
      expect_read(AddrErrCount, 32'h0, Okay);
      expect_read(AddrIrqStatus, 32'h0000_3000, Okay);
      link_up <= '1;

      // a second set of link records: clearing the overflow keeps them, a flush removes them
      repeat (20) @(posedge clk);
      link_up <= '0;
      repeat (20) @(posedge clk);
      expect_read(AddrErrCount, 32'h0000_0004, Okay);
      expect_write(AddrErrCtrl, 32'h0000_0001, 4'hF, Okay);
      expect_read(AddrErrCount, 32'h0000_0004, Okay);
      expect_write(AddrErrCtrl, 32'h0000_0002, 4'hF, Okay);
      expect_read(AddrErrCount, 32'h0, Okay);
      expect_read(AddrErrPop, 32'h0, Okay);
      link_up <= '1;
      repeat (20) @(posedge clk);
      expect_write(AddrIrqStatus, 32'hFFFF_FFFF, 4'hF, Okay);

      // port latency calibration: 24 bits each, reset zero, every port and direction apart
      for (int port = 0; port < 4; port++) begin
        expect_read(AddrPortLatency + 16'(8 * port), 32'h0, Okay);
        expect_read(AddrPortLatency + 16'(8 * port + 4), 32'h0, Okay);
      end
      for (int port = 0; port < 4; port++) begin
        expect_write(AddrPortLatency + 16'(8 * port), 32'hFF00_0000 | 32'(24'h1100 + port), 4'hF,
                     Okay);
        expect_write(AddrPortLatency + 16'(8 * port + 4), 32'hFF00_0000 | 32'(24'h2200 + port),
                     4'hF, Okay);
      end
      for (int port = 0; port < 4; port++) begin
        expect_read(AddrPortLatency + 16'(8 * port), 32'(24'h1100 + port), Okay);
        expect_read(AddrPortLatency + 16'(8 * port + 4), 32'(24'h2200 + port), Okay);
      end

      // time load, then a snapshot at or after the loaded time with a new epoch
      expect_write(AddrTimeLoadLo, 32'h1000_0000, 4'hF, Okay);
      expect_write(AddrTimeLoadHi, 32'h0000_0002, 4'hF, Okay);
      expect_write(AddrTimeCmd, 32'h3, 4'hF, Slverr);
      expect_write(AddrTimeCmd, 32'h1, 4'hF, Okay);
      begin
        logic [31:0] low;
        logic [31:0] high;
        logic [ 1:0] response;
        axil_read(AddrTimeNsLo, low, response);
        axil_read(AddrTimeNsHi, high, response);
        if (high !== 32'h2 || low < 32'h1000_0000 || low > 32'h1000_0000 + 32'd1000) begin
          fail($sformatf("time after load reads %h_%h", high, low));
        end
        expect_read(AddrTimeEpoch, 32'h1, Okay);
      end
      expect_write(AddrTimeRate, 32'd4_473_925, 4'hF, Slverr);
      expect_write(AddrTimeRate, -32'sd4_473_924, 4'hF, Okay);

      // ring enable is refused without a valid slot 0, then accepted
      base = 16'h4000;
      expect_write(base + 16'h028, 32'd31_250, 4'hF, Okay);
      expect_write(base + 16'h02C, 32'd4, 4'hF, Okay);
      expect_write(base + 16'h030, 32'd10_000, 4'hF, Okay);
      expect_write(base + 16'h034, 32'd1_000, 4'hF, Okay);
      expect_write(base + 16'h038, 32'd500_000, 4'hF, Okay);
      expect_write(base + 16'h03C, 32'd1_000_000, 4'hF, Okay);
      expect_write(base + 16'h018, 32'd8, 4'hF, Okay);
      expect_write(base + 16'h400, 32'd0, 4'hF, Okay);
      expect_write(base + 16'h404, 32'h0000_0000, 4'hF, Okay);
      expect_write(base + 16'h000, 32'h1, 4'hF, Slverr);
      expect_read(base + 16'h000, 32'h0, Okay);
      expect_write(base + 16'h404, 32'h8000_0000, 4'hF, Okay);
      expect_write(base + 16'h404 + 16'h8 * 5, 32'hC003_0007, 4'hF, Okay);
      expect_write(base + 16'h400 + 16'h8 * 5, 32'd125_000, 4'hF, Okay);
      commit_table(base);
      expect_write(base + 16'h000, 32'h1, 4'hF, Slverr);
      expect_write(base + 16'h400 + 16'h8 * 5, 32'd124_999, 4'hF, Okay);
      commit_table(base);
      expect_write(base + 16'h000, 32'h1, 4'hF, Okay);
      expect_read(base + 16'h000, 32'h1, Okay);
      expect_write(base + 16'h004, 32'h0000_1234, 4'hF, Slverr);
      expect_write(base + 16'h034, 32'd2_000, 4'hF, Okay);
      expect_write(base + 16'h000, 32'h0, 4'hF, Okay);
      expect_write(base + 16'h004, 32'h0000_1234, 4'hF, Okay);

      // image port: each ring's output back bank keeps its own line, the input
      // image and counters read zero before the first cycle completes
      begin
        logic [127:0] line[RINGS];
        logic [1:0] response;
        for (int r = 0; r < RINGS; r++) begin
          line[r] = {$urandom, $urandom, $urandom, $urandom};
          axi_write(32'h0001_0000 * r + 32'h0000_0120, line[r], 16'hFFFF, response);
          if (response !== Okay) fail($sformatf("image write of ring %0d gave %b", r, response));
        end
        axi_write(32'h0000_0120, 128'h0, 16'h0000, response);
        if (response !== Okay) fail($sformatf("image write without strobes gave %b", response));
        axi_write(32'h0000_4000, 128'h1, 16'hFFFF, response);
        if (response !== Slverr) fail($sformatf("input image write gave %b", response));
        for (int r = 0; r < RINGS; r++) begin
          expect_image(32'h0001_0000 * r + 32'h0000_0120, line[r], Okay);
          expect_image(32'h0001_0000 * r + 32'h0000_4120, 128'h0, Okay);
          expect_image(32'h0001_0000 * r + 32'h0000_8100, 128'h0, Okay);
        end
        expect_image(32'h0002_0000, 128'h0, Decerr);
      end

    end

    check_outputs_known();
    repeat (50) @(posedge clk);

    if (failures == 0) begin
      $display("PASS bdc_top_smoke_tb test %s seed %0d after %0d core cycles", test_name, seed,
               cycles);
    end else begin
      $display("FAIL bdc_top_smoke_tb: %0d failures", failures);
    end
    $finish;
  end

endmodule
