module bdc_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 req,
    input  logic                 write,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    WIDTH-1:0] wdata,
    output logic [    WIDTH-1:0] rdata
);

`ifdef SYNTHESIS
  localparam bit MacrosPresent = 1'b1;
`elsif BDC_RAM_MACRO_MODELS
  localparam bit MacrosPresent = 1'b1;
`else
  localparam bit MacrosPresent = 1'b0;
`endif

  localparam int unsigned FlopLimitBits = 4096;
  localparam bit UseMacro = MacrosPresent && (DEPTH * WIDTH > FlopLimitBits);

  if (UseMacro) begin : g_macro
    bdc_ram_sp_tiled #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_tiled (
        .clk  (clk),
        .req  (req),
        .write(write),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    // storage is not reset
    always_ff @(posedge clk) begin
      if (req && write) begin
        mem[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (req && !write) begin
        rdata <= mem[addr];
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(req))
  else $error("bdc_ram_sp: unknown request");

  assert property (@(posedge clk) disable iff (!rst_n) req |-> !$isunknown({write, addr}))
  else $error("bdc_ram_sp: unknown write or address");

  if (DEPTH < (1 << AddrWidth)) begin : g_range_check
    assert property (@(posedge clk) disable iff (!rst_n) req |-> 32'(addr) < DEPTH)
    else $error("bdc_ram_sp: address out of range");
  end
`endif

endmodule
