module bdc_tb;

  timeunit 1ns; timeprecision 1fs;

  import bdc_pkg::*;
  import bdc_model_pkg::*;
  import bdc_ref_pkg::*;

  // The testbench reads only the outputs and fields that its checks need, its
  // state is set through handles and tasks that the lint does not follow, and
  // its monitors keep time stamps in blocking assignments.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off PROCASSINIT */
  /* verilator lint_off BLKSEQ */

  localparam real CorePeriod = 25.0 / 12.0;
  localparam int unsigned FirstAccessCycles = 1100;

  // clocks and resets
  logic                  clk = 1'b0;
  logic                  rst_n = 1'b1;
  logic                  gmii_tx_clk = 1'b0;
  logic                  gmii_tx_rst_n = 1'b1;
  logic [PORTS-1:0]      gmii_rx_rst_n = '1;
  logic [PORTS-1:0]      gmii_rx_clk;

  // pins
  logic [PORTS-1:0][7:0] gmii_txd;
  logic [PORTS-1:0]      gmii_tx_en;
  logic [PORTS-1:0]      gmii_tx_er;
  logic [PORTS-1:0][7:0] gmii_rxd;
  logic [PORTS-1:0]      gmii_rx_dv;
  logic [PORTS-1:0]      gmii_rx_er;
  logic [PORTS-1:0]      phy_link;
  logic [PORTS-1:0]      link_mask = '1;
  logic [PORTS-1:0]      sync_out;
  logic [PORTS-1:0]      latch_in = '0;
  logic                  irq;

  // register port
  logic [     15:0]      s_axil_awaddr;
  logic [      2:0]      s_axil_awprot;
  logic                  s_axil_awvalid;
  logic                  s_axil_awready;
  logic [     31:0]      s_axil_wdata;
  logic [      3:0]      s_axil_wstrb;
  logic                  s_axil_wvalid;
  logic                  s_axil_wready;
  logic [      1:0]      s_axil_bresp;
  logic                  s_axil_bvalid;
  logic                  s_axil_bready;
  logic [     15:0]      s_axil_araddr;
  logic [      2:0]      s_axil_arprot;
  logic                  s_axil_arvalid;
  logic                  s_axil_arready;
  logic [     31:0]      s_axil_rdata;
  logic [      1:0]      s_axil_rresp;
  logic                  s_axil_rvalid;
  logic                  s_axil_rready;

  // image port
  logic [      3:0]      s_axi_awid;
  logic [     31:0]      s_axi_awaddr;
  logic [      7:0]      s_axi_awlen;
  logic [      2:0]      s_axi_awsize;
  logic [      1:0]      s_axi_awburst;
  logic                  s_axi_awlock;
  logic [      3:0]      s_axi_awcache;
  logic [      2:0]      s_axi_awprot;
  logic                  s_axi_awvalid;
  logic                  s_axi_awready;
  logic [    127:0]      s_axi_wdata;
  logic [     15:0]      s_axi_wstrb;
  logic                  s_axi_wlast;
  logic                  s_axi_wvalid;
  logic                  s_axi_wready;
  logic [      3:0]      s_axi_bid;
  logic [      1:0]      s_axi_bresp;
  logic                  s_axi_bvalid;
  logic                  s_axi_bready;
  logic [      3:0]      s_axi_arid;
  logic [     31:0]      s_axi_araddr;
  logic [      7:0]      s_axi_arlen;
  logic [      2:0]      s_axi_arsize;
  logic [      1:0]      s_axi_arburst;
  logic                  s_axi_arlock;
  logic [      3:0]      s_axi_arcache;
  logic [      2:0]      s_axi_arprot;
  logic                  s_axi_arvalid;
  logic                  s_axi_arready;
  logic [      3:0]      s_axi_rid;
  logic [    127:0]      s_axi_rdata;
  logic [      1:0]      s_axi_rresp;
  logic                  s_axi_rlast;
  logic                  s_axi_rvalid;
  logic                  s_axi_rready;

  // dma port
  logic [      3:0]      m_axi_awid;
  logic [     63:0]      m_axi_awaddr;
  logic [      7:0]      m_axi_awlen;
  logic [      2:0]      m_axi_awsize;
  logic [      1:0]      m_axi_awburst;
  logic                  m_axi_awlock;
  logic [      3:0]      m_axi_awcache;
  logic [      2:0]      m_axi_awprot;
  logic                  m_axi_awvalid;
  logic                  m_axi_awready;
  logic [    127:0]      m_axi_wdata;
  logic [     15:0]      m_axi_wstrb;
  logic                  m_axi_wlast;
  logic                  m_axi_wvalid;
  logic                  m_axi_wready;
  logic [      3:0]      m_axi_bid;
  logic [      1:0]      m_axi_bresp;
  logic                  m_axi_bvalid;
  logic                  m_axi_bready;
  logic [      3:0]      m_axi_arid;
  logic [     63:0]      m_axi_araddr;
  logic [      7:0]      m_axi_arlen;
  logic [      2:0]      m_axi_arsize;
  logic [      1:0]      m_axi_arburst;
  logic                  m_axi_arlock;
  logic [      3:0]      m_axi_arcache;
  logic [      2:0]      m_axi_arprot;
  logic                  m_axi_arvalid;
  logic                  m_axi_arready;
  logic [      3:0]      m_axi_rid;
  logic [    127:0]      m_axi_rdata;
  logic [      1:0]      m_axi_rresp;
  logic                  m_axi_rlast;
  logic                  m_axi_rvalid;
  logic                  m_axi_rready;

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
      .link_up       (phy_link & link_mask),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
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
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axi_awid    (s_axi_awid),
      .s_axi_awaddr  (s_axi_awaddr),
      .s_axi_awlen   (s_axi_awlen),
      .s_axi_awsize  (s_axi_awsize),
      .s_axi_awburst (s_axi_awburst),
      .s_axi_awlock  (s_axi_awlock),
      .s_axi_awcache (s_axi_awcache),
      .s_axi_awprot  (s_axi_awprot),
      .s_axi_awvalid (s_axi_awvalid),
      .s_axi_awready (s_axi_awready),
      .s_axi_wdata   (s_axi_wdata),
      .s_axi_wstrb   (s_axi_wstrb),
      .s_axi_wlast   (s_axi_wlast),
      .s_axi_wvalid  (s_axi_wvalid),
      .s_axi_wready  (s_axi_wready),
      .s_axi_bid     (s_axi_bid),
      .s_axi_bresp   (s_axi_bresp),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (s_axi_bready),
      .s_axi_arid    (s_axi_arid),
      .s_axi_araddr  (s_axi_araddr),
      .s_axi_arlen   (s_axi_arlen),
      .s_axi_arsize  (s_axi_arsize),
      .s_axi_arburst (s_axi_arburst),
      .s_axi_arlock  (s_axi_arlock),
      .s_axi_arcache (s_axi_arcache),
      .s_axi_arprot  (s_axi_arprot),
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
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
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
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .sync_out      (sync_out),
      .latch_in      (latch_in),
      .irq           (irq)
  );

  // rings, each with its two PHYs
  bdc_ring_model #(
      .RING(0)
  ) u_ring0 (
      .tx_clk (gmii_tx_clk),
      .rx_clk (gmii_rx_clk[1:0]),
      .rxd    (gmii_rxd[1:0]),
      .rx_dv  (gmii_rx_dv[1:0]),
      .rx_er  (gmii_rx_er[1:0]),
      .txd    (gmii_txd[1:0]),
      .tx_en  (gmii_tx_en[1:0]),
      .tx_er  (gmii_tx_er[1:0]),
      .link_up(phy_link[1:0])
  );

  bdc_ring_model #(
      .RING(1)
  ) u_ring1 (
      .tx_clk (gmii_tx_clk),
      .rx_clk (gmii_rx_clk[3:2]),
      .rxd    (gmii_rxd[3:2]),
      .rx_dv  (gmii_rx_dv[3:2]),
      .rx_er  (gmii_rx_er[3:2]),
      .txd    (gmii_txd[3:2]),
      .tx_en  (gmii_tx_en[3:2]),
      .tx_er  (gmii_tx_er[3:2]),
      .link_up(phy_link[3:2])
  );

  // managers and memory
  bdc_axil_master_bfm u_axil (
      .clk    (clk),
      .rst_n  (rst_n),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .bresp  (s_axil_bresp),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready)
  );

  bdc_axi_master_bfm u_image (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (s_axi_awid),
      .awaddr (s_axi_awaddr),
      .awlen  (s_axi_awlen),
      .awsize (s_axi_awsize),
      .awburst(s_axi_awburst),
      .awlock (s_axi_awlock),
      .awcache(s_axi_awcache),
      .awprot (s_axi_awprot),
      .awvalid(s_axi_awvalid),
      .awready(s_axi_awready),
      .wdata  (s_axi_wdata),
      .wstrb  (s_axi_wstrb),
      .wlast  (s_axi_wlast),
      .wvalid (s_axi_wvalid),
      .wready (s_axi_wready),
      .bid    (s_axi_bid),
      .bresp  (s_axi_bresp),
      .bvalid (s_axi_bvalid),
      .bready (s_axi_bready),
      .arid   (s_axi_arid),
      .araddr (s_axi_araddr),
      .arlen  (s_axi_arlen),
      .arsize (s_axi_arsize),
      .arburst(s_axi_arburst),
      .arlock (s_axi_arlock),
      .arcache(s_axi_arcache),
      .arprot (s_axi_arprot),
      .arvalid(s_axi_arvalid),
      .arready(s_axi_arready),
      .rid    (s_axi_rid),
      .rdata  (s_axi_rdata),
      .rresp  (s_axi_rresp),
      .rlast  (s_axi_rlast),
      .rvalid (s_axi_rvalid),
      .rready (s_axi_rready)
  );

  bdc_axi_memory_model u_memory (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  // core clock edges on exact multiples of 25/24 ns, so that simulation
  // time and system time advance together without drift
  longint unsigned core_halves = 0;
  initial begin
    forever begin
      core_halves++;
      #(real'(core_halves) * (CorePeriod / 2.0) - $realtime);
      clk = !clk;
    end
  end

  real tx_phase = 1.3;
  initial begin
    #(tx_phase);
    forever #4.0 gmii_tx_clk = !gmii_tx_clk;
  end

  // watchdog in core cycles
  longint unsigned cycles = 0;
  longint unsigned watchdog_cycles = 2_000_000;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == watchdog_cycles) begin
      $display("FAIL bdc_tb: watchdog after %0d core cycles", cycles);
      report_failures();
      $finish;
    end
  end

  // state of the run
  bdc_ref_model model = new();
  string        test_name;
  int unsigned  run_seed;
  int unsigned  failures = 0;
  int unsigned  checks = 0;

  `include "bdc_tb_log.svh"

bdc_tb_log log = new();

  function automatic void fail(string message);
    log.record_failure(message);
  endfunction

  function automatic void check(bit condition, string message);
    log.record_check(condition, message);
  endfunction


  // Each test runs in a process of its own, started when its name is given, so that the
  // simulator compiles every test as a separate function and not as one large one.
  bit test_go = 1'b0;
  bit test_known = 1'b0;
  bit test_done = 1'b0;

`define BDC_TB_TEST(NAME, CALL) \
  initial begin \
    wait (test_go); \
    if (test_name == NAME) begin \
      test_known = 1'b1; \
      CALL; \
      test_done = 1'b1; \
    end \
  end

  `include "bdc_tb_access.svh"
  `include "bdc_tb_scoreboard.svh"
  `include "bdc_tb_setup.svh"
  `include "bdc_tb_tests.svh"
  `include "bdc_tb_tests_defects_c.svh"

  function automatic void report_failures();
    failures += log.failure_count;
    checks += log.check_count + registers.queued;
    log.failure_count = 0;
    log.check_count   = 0;
    registers.queued  = 0;
    failures += u_axil.errors + u_image.errors + u_memory.errors;
    failures += phy_violations() - phy_violations_before;
    phy_violations_before = phy_violations();
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", run_seed)) run_seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "cyclic";
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 2_000_000;
    $display("bdc_tb: test %s seed %0d", test_name, run_seed);
    u_axil.set_seed(run_seed);
    u_image.set_seed(run_seed);
    u_memory.set_seed(run_seed);
    test_go = 1'b1;
    #1;
    if (test_known) wait (test_done);
    else fail($sformatf("unknown test %s", test_name));
    repeat (20) @(posedge clk);
    report_failures();
    if (failures == 0 && checks > 0) begin
      $display("PASS bdc_tb test %s seed %0d: %0d checks after %0d core cycles", test_name,
               run_seed, checks, cycles);
    end else begin
      $display("FAIL bdc_tb test %s seed %0d: %0d failures in %0d checks", test_name, run_seed,
               failures, checks);
    end
    $finish;
  end

endmodule
