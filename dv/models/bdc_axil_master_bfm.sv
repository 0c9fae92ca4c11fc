module bdc_axil_master_bfm #(
    parameter int unsigned ADDR_W = 16,
    parameter int unsigned DATA_W = 32
) (
    input logic clk,
    input logic rst_n,

    output logic [  ADDR_W-1:0] awaddr,
    output logic [         2:0] awprot,
    output logic                awvalid,
    input  logic                awready,
    output logic [  DATA_W-1:0] wdata,
    output logic [DATA_W/8-1:0] wstrb,
    output logic                wvalid,
    input  logic                wready,
    input  logic [         1:0] bresp,
    input  logic                bvalid,
    output logic                bready,
    output logic [  ADDR_W-1:0] araddr,
    output logic [         2:0] arprot,
    output logic                arvalid,
    input  logic                arready,
    input  logic [  DATA_W-1:0] rdata,
    input  logic [         1:0] rresp,
    input  logic                rvalid,
    output logic                rready
);

  import bdc_model_pkg::*;

  // percentages of cycles with ready high and with a request held back
  int unsigned     ready_percent = 70;
  int unsigned     stall_percent = 30;

  // cycles with the response ready high that a response may take
  int unsigned     response_limit = 128;

  // a write whose response the caller judges from last_response, which only
  // the caller reads
  bit              any_response = 1'b0;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0]      last_response = '0;
  /* verilator lint_on UNUSEDSIGNAL */

  int unsigned     errors;
  int unsigned     writes;
  int unsigned     reads;
  int unsigned     reset_aborts;
  bdc_model_random random = new(1, 40);

  function automatic void set_seed(int unsigned seed);
    random = new(seed, 40);
  endfunction

  initial begin
    awaddr = '0;
    awprot = '0;
    awvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    wvalid = 1'b0;
    araddr = '0;
    arprot = '0;
    arvalid = 1'b0;
  end

  // response readies are random every cycle and low in reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready <= 1'b0;
      rready <= 1'b0;
    end else begin
      bready <= random.below(100) < ready_percent;
      rready <= random.below(100) < ready_percent;
    end
  end

  task automatic stall();
    while (random.below(100) < stall_percent || !rst_n) @(posedge clk);
  endtask

  function automatic void fail(string what);
    errors++;
    $display("FAIL bdc_axil_master_bfm at %0t: %s", $realtime, what);
  endfunction

  // readies and response valids low in reset, checked from the second edge
  // of the first reset because flops keep their start state until the first
  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (reset_seen && rst_n === 1'b0
        && (awready === 1'b1 || wready === 1'b1 || arready === 1'b1 || bvalid === 1'b1 || rvalid === 1'b1))
      fail("ready or response valid high in reset");
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  // waits for a response; returns zero when reset cut the access short
  task automatic await_response(bit write_side, output bit done);
    int unsigned waited;
    waited = 0;
    done = 1'b0;
    while (rst_n) begin
      @(posedge clk);
      if (!rst_n) break;
      if (write_side ? bvalid && bready : rvalid && rready) begin
        done = 1'b1;
        return;
      end
      if (write_side ? bready : rready) waited++;
      if (waited == response_limit + 1)
        fail($sformatf("%s response after more than %0d cycles", write_side ? "write" : "read", response_limit));
    end
    reset_aborts++;
  endtask

  // address and data go out in either order
  task automatic write(logic [ADDR_W-1:0] address, logic [DATA_W-1:0] data,
                       logic [DATA_W/8-1:0] strobe = '1, logic [1:0] expected = AXI_OKAY);
    bit done;
    stall();
    fork
      begin
        stall();
        awaddr <= address;
        awvalid <= 1'b1;
        do @(posedge clk or negedge rst_n); while (!awready && rst_n);
        awvalid <= 1'b0;
      end
      begin
        stall();
        wdata <= data;
        wstrb <= strobe;
        wvalid <= 1'b1;
        do @(posedge clk or negedge rst_n); while (!wready && rst_n);
        wvalid <= 1'b0;
      end
    join
    await_response(1'b1, done);
    if (!done) return;
    writes++;
    last_response = bresp;
    if (bresp != expected && !any_response) fail($sformatf("write of %h response %0d, expected %0d", address, bresp, expected));
  endtask

  task automatic read(logic [ADDR_W-1:0] address, output logic [DATA_W-1:0] data,
                      input logic [1:0] expected = AXI_OKAY);
    bit done;
    stall();
    araddr <= address;
    arvalid <= 1'b1;
    do @(posedge clk or negedge rst_n); while (!arready && rst_n);
    arvalid <= 1'b0;
    await_response(1'b0, done);
    data = rdata;
    if (!done) return;
    reads++;
    if (rresp != expected) fail($sformatf("read of %h response %0d, expected %0d", address, rresp, expected));
  endtask

  task automatic read_check(logic [ADDR_W-1:0] address, logic [DATA_W-1:0] expected_data,
                            logic [DATA_W-1:0] mask = '1, logic [1:0] expected = AXI_OKAY);
    logic [DATA_W-1:0] data;
    int unsigned aborts;
    aborts = reset_aborts;
    read(address, data, expected);
    if (reset_aborts == aborts && (data & mask) != (expected_data & mask))
      fail($sformatf("read of %h gave %h, expected %h", address, data & mask, expected_data & mask));
  endtask

endmodule
