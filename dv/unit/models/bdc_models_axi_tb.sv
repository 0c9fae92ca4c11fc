// AXI managers against the AXI memory, checked by a shadow of every byte
module bdc_models_axi_tb;

  import bdc_model_pkg::*;

  // The testbench reads only the bits, outputs and response fields that its
  // checks need.
  /* verilator lint_off UNUSEDSIGNAL */

  logic clk;
  logic rst_n;

  // image-port manager onto a 32-bit address memory
  logic [3:0] awid, bid, arid, rid;
  logic [31:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [3:0] awcache, arcache;
  logic awlock, arlock, awvalid, awready, wlast, wvalid, wready, bvalid, bready;
  logic arvalid, arready, rlast, rvalid, rready;
  logic [127:0] wdata, rdata;
  logic [15:0] wstrb;

  // register-port manager onto a 32-bit memory
  logic [15:0] lite_awaddr, lite_araddr;
  logic [2:0] lite_awprot, lite_arprot;
  logic [31:0] lite_wdata, lite_rdata;
  logic [3:0] lite_wstrb;
  logic [1:0] lite_bresp, lite_rresp;
  logic lite_awvalid, lite_awready, lite_wvalid, lite_wready, lite_bvalid, lite_bready;
  logic lite_arvalid, lite_arready, lite_rvalid, lite_rready, lite_rlast;
  logic [0:0] lite_bid, lite_rid;

  int unsigned checks;
  int unsigned failures;
  byte unsigned shadow[longint unsigned];

  bdc_axi_master_bfm #(
      .ADDR_W(32),
      .DATA_W(128),
      .ID_W  (4)
  ) u_master (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awlock (awlock),
      .awcache(awcache),
      .awprot (awprot),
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
      .arlock (arlock),
      .arcache(arcache),
      .arprot (arprot),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  bdc_axi_memory_model #(
      .ADDR_W(32),
      .DATA_W(128),
      .ID_W  (4)
  ) u_memory (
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

  bdc_axil_master_bfm #(
      .ADDR_W(16),
      .DATA_W(32)
  ) u_lite (
      .clk    (clk),
      .rst_n  (rst_n),
      .awaddr (lite_awaddr),
      .awprot (lite_awprot),
      .awvalid(lite_awvalid),
      .awready(lite_awready),
      .wdata  (lite_wdata),
      .wstrb  (lite_wstrb),
      .wvalid (lite_wvalid),
      .wready (lite_wready),
      .bresp  (lite_bresp),
      .bvalid (lite_bvalid),
      .bready (lite_bready),
      .araddr (lite_araddr),
      .arprot (lite_arprot),
      .arvalid(lite_arvalid),
      .arready(lite_arready),
      .rdata  (lite_rdata),
      .rresp  (lite_rresp),
      .rvalid (lite_rvalid),
      .rready (lite_rready)
  );

  // the lite manager seen as single-beat bursts of four bytes
  bdc_axi_memory_model #(
      .ADDR_W(16),
      .DATA_W(32),
      .ID_W  (1)
  ) u_lite_memory (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (1'b0),
      .awaddr (lite_awaddr),
      .awlen  (8'd0),
      .awsize (3'd2),
      .awburst(AXI_BURST_INCR),
      .awvalid(lite_awvalid),
      .awready(lite_awready),
      .wdata  (lite_wdata),
      .wstrb  (lite_wstrb),
      .wlast  (1'b1),
      .wvalid (lite_wvalid),
      .wready (lite_wready),
      .bid    (lite_bid),
      .bresp  (lite_bresp),
      .bvalid (lite_bvalid),
      .bready (lite_bready),
      .arid   (1'b0),
      .araddr (lite_araddr),
      .arlen  (8'd0),
      .arsize (3'd2),
      .arburst(AXI_BURST_INCR),
      .arvalid(lite_arvalid),
      .arready(lite_arready),
      .rid    (lite_rid),
      .rdata  (lite_rdata),
      .rresp  (lite_rresp),
      .rlast  (lite_rlast),
      .rvalid (lite_rvalid),
      .rready (lite_rready)
  );

  // the clock runs only for this test, so that it costs the others nothing
  event start;

  // reset starts high so that its fall reaches every model
  initial begin
    clk = 1'b0;
    rst_n = 1'b1;
    @(start);
    forever #(25.0 / 24.0) clk = !clk;
  end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      $display("FAIL bdc_models_axi_tb at %0t: %s", $realtime, what);
    end
  endfunction

  // one manager process on its own address region, so the shadow needs no ordering
  task automatic traffic(int unsigned id, int unsigned seed);
    bdc_model_random random;
    longint unsigned region;
    random = new(seed, 300 + id);
    region = 64'h0001_0000 * (64'(id) + 1);
    for (int n = 0; n < 30; n++) begin
      longint unsigned address;
      int unsigned size;
      int unsigned count;
      bytes_t data;
      bytes_t back;
      logic [1:0] response;
      size = random.below(5);
      count = 1 + random.below(120);
      address = region + 64'(random.below(4096 - 256));
      if ((address % 4096) + 64'(count) + 16 > 4096) address = address - 64'(count) - 16;
      for (int unsigned i = 0; i < count; i++) data.push_back(8'(random.next()));
      u_master.write_bytes(4'(id), 32'(address), data, 3'(size));
      foreach (data[i]) shadow[address+64'(i)] = data[i];
      u_master.read_bytes(4'(id), 32'(address), count, 3'(random.below(5)), back, response);
      check(back == data && response == AXI_OKAY, $sformatf("manager %0d burst %0d at %h read back", id, n, address));
    end
  endtask

  // bursts whose data are not checked, for traffic that a reset cuts
  task automatic loose_traffic(int unsigned id, int unsigned seed);
    bdc_model_random random;
    random = new(seed, 400 + id);
    for (int n = 0; n < 20; n++) begin
      bytes_t data;
      bytes_t back;
      logic [1:0] response;
      for (int unsigned i = 0; i < 1 + random.below(60); i++) data.push_back(8'(random.next()));
      u_master.write_bytes(4'(id), 32'h0009_0000 + 256 * n, data, 3'd4);
      u_master.read_bytes(4'(id), 32'h0009_0000 + 256 * n, data.size(), 3'd4, back, response);
    end
  endtask

  task automatic run(input int unsigned seed, output int unsigned checks_out, output int unsigned failures_out);
    logic [127:0] beats[$];
    logic [15:0] strobes[$];
    logic [127:0] data[$];
    logic [1:0] responses[$];
    bytes_t back;
    bytes_t narrow;
    bytes_t expected;
    logic [1:0] response;
    $display("bdc_models_tb: AXI models");
    rst_n = 1'b0;
    ->start;
    u_master.set_seed(seed);
    u_memory.set_seed(seed);
    u_lite.set_seed(seed);
    u_lite_memory.set_seed(seed + 7);
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // four managers with their own ids at once
    fork
      traffic(0, seed);
      traffic(1, seed);
      traffic(2, seed);
      traffic(3, seed);
    join
    check(u_memory.most_reads_open >= 2, $sformatf("at most %0d reads open at once", u_memory.most_reads_open));

    // wrapping burst of four beats from 0x2020 lands at 0x2020, 0x2030, 0x2000, 0x2010
    beats = {};
    strobes = {};
    for (int beat = 0; beat < 4; beat++) begin
      beats.push_back({16{8'(8'hA0 + beat)}});
      strobes.push_back('1);
    end
    u_master.write(4'd5, 32'h2020, 8'd3, 3'd4, AXI_BURST_WRAP, beats, strobes);
    u_master.read_bytes(4'd5, 32'h2000, 64, 3'd4, back, response);
    for (int i = 0; i < 64; i++)
      check(back[i] == 8'(8'hA0 + ((i / 16 + 2) % 4)), $sformatf("wrapping burst byte %0d is %h", i, back[i]));

    // narrow beats of one byte from an odd address
    narrow = '{8'h11, 8'h22, 8'h33, 8'h44, 8'h55};
    expected = '{8'h00, 8'h00, 8'h00, 8'h11, 8'h22, 8'h33, 8'h44, 8'h55};
    u_master.write_bytes(4'd6, 32'h3003, narrow, 3'd0);
    u_master.read_bytes(4'd6, 32'h3000, 8, 3'd4, back, response);
    check(back == expected, "narrow write");

    // error responses at chosen addresses
    u_memory.add_error(64'h7000, 64'h70FF, AXI_SLVERR);
    u_memory.add_error(64'h8000, 64'h80FF, AXI_DECERR);
    narrow = '{8'h01, 8'h02};
    u_master.write_bytes(4'd7, 32'h7010, narrow, 3'd4, AXI_SLVERR);
    check(u_memory.peek(64'h7010) == 8'h00, "write in an error range took effect");
    u_master.read(4'd7, 32'h70F0, 8'd1, 3'd4, AXI_BURST_INCR, data, responses);
    check(responses.size() == 2 && responses[0] == AXI_SLVERR && responses[1] == AXI_OKAY,
          "read across the end of an error range");
    u_master.read_bytes(4'd8, 32'h8000, 16, 3'd4, back, response);
    check(response == AXI_DECERR, "read in a decode error range");
    check(u_master.errors == 0, $sformatf("%0d errors in the AXI manager", u_master.errors));
    check(u_memory.errors == 0, $sformatf("%0d protocol errors at the AXI memory", u_memory.errors));

    // register manager: partial strobes and an error
    u_lite_memory.add_error(64'h0F00, 64'h0F03, AXI_SLVERR);
    for (int n = 0; n < 40; n++) begin
      logic [15:0] where;
      logic [31:0] value;
      where = 16'(16'h0100 + 4 * n);
      value = 32'h1000_0000 * n + 32'h0012_3456;
      u_lite.write(where, value);
      u_lite.write(where, 32'hFFFF_FFFF, 4'b0010);
      u_lite.read_check(where, {value[31:16], 8'hFF, value[7:0]});
    end
    u_lite.write(16'h0F00, 32'h1, 4'b1111, AXI_SLVERR);
    u_lite.read_check(16'h0F00, 32'h0, 32'hFFFF_FFFF, AXI_SLVERR);
    check(u_lite.errors == 0, $sformatf("%0d errors in the register manager", u_lite.errors));
    check(u_lite_memory.errors == 0, $sformatf("%0d protocol errors at the register memory", u_lite_memory.errors));

    // the DMA rules of the memory catch a burst with a nonzero id and a short
    // size, and its data when the manager happens to send them ahead of the address
    begin
      int unsigned errors_before;
      u_memory.check_dma_rules = 1'b1;
      u_memory.report = 1'b0;
      errors_before = u_memory.errors;
      u_master.write_bytes(4'd3, 32'h2000, narrow, 3'd3);
      check(u_memory.errors >= errors_before + 2 && u_memory.errors <= errors_before + 3,
            $sformatf("DMA rules found %0d faults in a burst with two or three", u_memory.errors - errors_before));
      u_memory.check_dma_rules = 1'b0;
      u_memory.report = 1'b1;
    end

    // a reset in mid-traffic ends every burst, and an access in the first
    // cycle after it completes
    begin
      int unsigned aborts;
      int unsigned memory_errors;
      aborts = u_master.reset_aborts + u_lite.reset_aborts;
      memory_errors = u_memory.errors;
      fork
        loose_traffic(0, seed);
        loose_traffic(1, seed);
        begin
          for (int n = 0; n < 100; n++) u_lite.write(16'h0200, n);
        end
        begin
          repeat (200) @(posedge clk);
          #0.3 rst_n = 1'b0;
          repeat (3) @(posedge clk);
          #0.5 rst_n = 1'b1;
        end
      join
      check(u_master.reset_aborts + u_lite.reset_aborts > aborts, "reset cut no access short");
      @(posedge clk);
      u_lite.write(16'h0300, 32'h5A5A_0001);
      u_lite.read_check(16'h0300, 32'h5A5A_0001);
      check(u_lite.errors == 0 && u_master.errors == 0 && u_memory.errors == memory_errors
            && u_lite_memory.errors == 0,
            $sformatf("AXI models after a reset in mid-traffic, errors %0d %0d %0d %0d", u_lite.errors,
                      u_master.errors, u_memory.errors, u_lite_memory.errors));
    end

    checks_out = checks;
    failures_out = failures;
  endtask

endmodule
