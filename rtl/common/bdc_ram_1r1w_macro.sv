module bdc_ram_1r1w_macro #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic                 clk,
    input  logic                 read,
    input  logic [AddrWidth-1:0] raddr,
    output logic [    WIDTH-1:0] rdata,
    input  logic                 write,
    input  logic [AddrWidth-1:0] waddr,
    input  logic [    WIDTH-1:0] wdata
);

  if (DEPTH == 32 && WIDTH == 46) begin : g_32x46
    fakeregfile_32x46 u_ram (
        .rclk     (clk),
        .ren_in   (read),
        .raddr_in (raddr),
        .rdata_out(rdata),
        .wclk     (clk),
        .wen_in   (write),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in ('1)
    );
  end else if (DEPTH == 64 && WIDTH == 64) begin : g_64x64
    fakeregfile_64x64 u_ram (
        .rclk     (clk),
        .ren_in   (read),
        .raddr_in (raddr),
        .rdata_out(rdata),
        .wclk     (clk),
        .wen_in   (write),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in ('1)
    );
  end else if (DEPTH == 128 && WIDTH == 64) begin : g_128x64
    fakeregfile_128x64 u_ram (
        .rclk     (clk),
        .ren_in   (read),
        .raddr_in (raddr),
        .rdata_out(rdata),
        .wclk     (clk),
        .wen_in   (write),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in ('1)
    );
  end else begin : g_no_macro
    $error("bdc_ram_1r1w_macro: no register file macro of this size");
  end

endmodule
