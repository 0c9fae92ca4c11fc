module bdc_ram_sp_tiled #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 128,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 req,
    input  logic                 write,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    WIDTH-1:0] wdata,
    output logic [    WIDTH-1:0] rdata
);

  // single-port macros of the PDK, area in 0.001 um2
  localparam int unsigned MacroCount = 9;
  localparam int unsigned MacroDepth[MacroCount] = '{64, 64, 64, 64, 128, 256, 256, 256, 2048};
  localparam int unsigned MacroWidth[MacroCount] = '{21, 25, 28, 256, 64, 32, 34, 256, 39};
  localparam int unsigned MacroArea[MacroCount] = '{
      56435,
      67185,
      75247,
      1517411,
      343985,
      343985,
      365484,
      2751883,
      3353857
  };

  // smallest total area, then fewest macros
  function automatic int unsigned pick_macro();
    int unsigned best_area = 0;
    int unsigned best_count = 0;
    int unsigned best = 0;
    for (int unsigned m = 0; m < MacroCount; m++) begin
      int unsigned rows = (DEPTH + MacroDepth[m] - 1) / MacroDepth[m];
      int unsigned cols = (WIDTH + MacroWidth[m] - 1) / MacroWidth[m];
      int unsigned area = rows * cols * MacroArea[m];
      if (m == 0 || area < best_area || (area == best_area && rows * cols < best_count)) begin
        best = m;
        best_area = area;
        best_count = rows * cols;
      end
    end
    return best;
  endfunction

  localparam int unsigned Macro = pick_macro();
  localparam int unsigned TileDepth = MacroDepth[Macro];
  localparam int unsigned TileWidth = MacroWidth[Macro];
  localparam int unsigned TileAddrWidth = $clog2(TileDepth);
  localparam int unsigned Rows = (DEPTH + TileDepth - 1) / TileDepth;
  localparam int unsigned Cols = (WIDTH + TileWidth - 1) / TileWidth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PaddedWidth = Cols * TileWidth;

  logic [  PaddedWidth-1:0] wdata_padded;
  logic [  PaddedWidth-1:0] tile_rdata   [2**RowWidth];
  logic [TileAddrWidth-1:0] tile_addr;
  logic [     RowWidth-1:0] row;
  logic [     RowWidth-1:0] read_row;

  assign wdata_padded = PaddedWidth'(wdata);

  if (AddrWidth > TileAddrWidth) begin : g_row
    assign tile_addr = addr[TileAddrWidth-1:0];
    assign row = RowWidth'(addr[AddrWidth-1:TileAddrWidth]);
  end else begin : g_single_row
    assign tile_addr = TileAddrWidth'(addr);
    assign row = '0;
  end

  for (genvar r = 0; r < Rows; r++) begin : g_rows
    for (genvar c = 0; c < Cols; c++) begin : g_cols
      bdc_ram_sp_macro #(
          .DEPTH(TileDepth),
          .WIDTH(TileWidth)
      ) u_macro (
          .clk(clk),
          .enable(req && (row == RowWidth'(r))),
          .write(write),
          .addr(tile_addr),
          .wdata(wdata_padded[c*TileWidth+:TileWidth]),
          .rdata(tile_rdata[r][c*TileWidth+:TileWidth])
      );
    end
  end

  // rows past the last macro read as zero
  for (genvar r = Rows; r < 2 ** RowWidth; r++) begin : g_unused_rows
    assign tile_rdata[r] = '0;
  end

  // read row select
  always_ff @(posedge clk) begin
    if (req && !write) begin
      read_row <= row;
    end
  end

  assign rdata = WIDTH'(tile_rdata[read_row]);

endmodule
