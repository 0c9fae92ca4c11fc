module bdc_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 read,
    input  logic [AddrWidth-1:0] raddr,
    output logic [    WIDTH-1:0] rdata,
    input  logic                 write,
    input  logic [AddrWidth-1:0] waddr,
    input  logic [    WIDTH-1:0] wdata
);

`ifdef SYNTHESIS
  localparam bit MacrosPresent = 1'b1;
`elsif BDC_RAM_MACRO_MODELS
  localparam bit MacrosPresent = 1'b1;
`else
  localparam bit MacrosPresent = 1'b0;
`endif

  // Over the flop limit the array is tiled from the PDK's one-read one-write
  // register files. A pair of single-port macros is never used in their place.
  localparam int unsigned FlopLimitBits = 4096;
  localparam bit UseMacro = MacrosPresent && (DEPTH * WIDTH > FlopLimitBits);

  if (UseMacro) begin : g_macro
    bdc_ram_1r1w_tiled #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_tiled (
        .clk  (clk),
        .read (read),
        .raddr(raddr),
        .rdata(rdata),
        .write(write),
        .waddr(waddr),
        .wdata(wdata)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    // storage is not reset
    always_ff @(posedge clk) begin
      if (write) begin
        mem[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (read) begin
        rdata <= mem[raddr];
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({read, write}))
  else $error("bdc_ram_1r1w: unknown enable");

  assert property (@(posedge clk) disable iff (!rst_n) read |-> !$isunknown(raddr))
  else $error("bdc_ram_1r1w: unknown read address");

  assert property (@(posedge clk) disable iff (!rst_n) write |-> !$isunknown(waddr))
  else $error("bdc_ram_1r1w: unknown write address");

  if (DEPTH < (1 << AddrWidth)) begin : g_range_check
    assert property (@(posedge clk) disable iff (!rst_n) read |-> 32'(raddr) < DEPTH)
    else $error("bdc_ram_1r1w: read address out of range");

    assert property (@(posedge clk) disable iff (!rst_n) write |-> 32'(waddr) < DEPTH)
    else $error("bdc_ram_1r1w: write address out of range");
  end
`endif

endmodule
