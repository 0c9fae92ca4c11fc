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
  int unsigned     errors;
  int unsigned     writes;
  int unsigned     reads;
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
    while (random.below(100) < stall_percent) @(posedge clk);
  endtask

  // address and data go out in either order
  task automatic write(logic [ADDR_W-1:0] address, logic [DATA_W-1:0] data,
                       logic [DATA_W/8-1:0] strobe = '1, logic [1:0] expected = AXI_OKAY);
    logic [1:0] response;
    stall();
    fork
      begin
        stall();
        awaddr <= address;
        awvalid <= 1'b1;
        do @(posedge clk); while (!awready);
        awvalid <= 1'b0;
      end
      begin
        stall();
        wdata <= data;
        wstrb <= strobe;
        wvalid <= 1'b1;
        do @(posedge clk); while (!wready);
        wvalid <= 1'b0;
      end
    join
    do @(posedge clk); while (!(bvalid && bready));
    response = bresp;
    writes++;
    if (response != expected) begin
      errors++;
      $display("FAIL bdc_axil_master_bfm: write of %h response %0d, expected %0d", address, response, expected);
    end
  endtask

  task automatic read(logic [ADDR_W-1:0] address, output logic [DATA_W-1:0] data,
                      input logic [1:0] expected = AXI_OKAY);
    stall();
    araddr <= address;
    arvalid <= 1'b1;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    do @(posedge clk); while (!(rvalid && rready));
    data = rdata;
    reads++;
    if (rresp != expected) begin
      errors++;
      $display("FAIL bdc_axil_master_bfm: read of %h response %0d, expected %0d", address, rresp, expected);
    end
  endtask

  task automatic read_check(logic [ADDR_W-1:0] address, logic [DATA_W-1:0] expected_data,
                            logic [DATA_W-1:0] mask = '1, logic [1:0] expected = AXI_OKAY);
    logic [DATA_W-1:0] data;
    read(address, data, expected);
    if ((data & mask) != (expected_data & mask)) begin
      errors++;
      $display("FAIL bdc_axil_master_bfm: read of %h gave %h, expected %h", address, data & mask,
               expected_data & mask);
    end
  endtask

endmodule
