module bdc_fakeram_sp_model #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [    WIDTH-1:0] wd_in,
    output logic [    WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // the macro's read data after a write is not known, so it goes to x
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
