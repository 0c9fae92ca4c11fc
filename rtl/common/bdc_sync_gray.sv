module bdc_sync_gray #(
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned STAGES = 2
) (
    input  logic             src_clk,
    input  logic             src_rst_n,
    input  logic [WIDTH-1:0] src_count,
    input  logic             dst_clk,
    input  logic             dst_rst_n,
    output logic [WIDTH-1:0] dst_count
);

  logic [WIDTH-1:0] src_gray;
  logic [WIDTH-1:0] dst_gray;

  // gray register in the source domain
  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_gray <= '0;
    end else begin
      src_gray <= src_count ^ (src_count >> 1);
    end
  end

  for (genvar i = 0; i < WIDTH; i++) begin : g_bit
    bdc_sync_bit #(
        .STAGES(STAGES)
    ) u_sync (
        .clk(dst_clk),
        .rst_n(dst_rst_n),
        .async_in(src_gray[i]),
        .sync_out(dst_gray[i])
    );
  end

  // gray to binary
  always_comb begin
    dst_count[WIDTH-1] = dst_gray[WIDTH-1];
    for (int i = WIDTH - 2; i >= 0; i--) begin
      dst_count[i] = dst_count[i+1] ^ dst_gray[i];
    end
  end

`ifndef SYNTHESIS
  // The source may step by one at most, so one gray bit flips per edge. A
  // reset that starts at time zero without an edge takes effect at the first
  // clock, so the check begins one edge after the release.
  assert property (@(posedge src_clk) disable iff (!src_rst_n) $past(
      src_rst_n
  ) |-> $onehot0(
      src_gray ^ $past(src_gray)
  ))
  else $error("bdc_sync_gray: source count moved by more than one");

  assert property (@(posedge src_clk) disable iff (!src_rst_n) !$isunknown(src_count))
  else $error("bdc_sync_gray: unknown source count");
`endif

endmodule
