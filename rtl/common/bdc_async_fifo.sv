module bdc_async_fifo #(
    parameter type data_t = logic [7:0],
    parameter int unsigned DEPTH = 16,
    parameter int unsigned STAGES = 2,
    localparam int unsigned CountWidth = $clog2(DEPTH) + 1
) (
    input  logic                   wr_clk,
    input  logic                   wr_rst_n,
    input  logic                   in_valid,
    output logic                   in_ready,
    input  data_t                  in_data,
    output logic  [CountWidth-1:0] wr_count,
    input  logic                   rd_clk,
    input  logic                   rd_rst_n,
    output logic                   out_valid,
    input  logic                   out_ready,
    output data_t                  out_data,
    output logic  [CountWidth-1:0] rd_count
);

  localparam int unsigned AddrWidth = $clog2(DEPTH);

  logic                   either_rst_n;
  logic                   wr_side_rst_n;
  logic                   rd_side_rst_n;
  logic  [CountWidth-1:0] write_pointer;
  logic  [CountWidth-1:0] write_pointer_next;
  logic  [CountWidth-1:0] read_pointer;
  logic  [CountWidth-1:0] read_pointer_at_wr;
  logic  [CountWidth-1:0] write_pointer_at_rd;
  logic                   in_ready_q;
  logic                   push;
  logic                   pop;
  data_t                  memory              [DEPTH];

  // Each side is held in reset while either reset is asserted, and leaves it
  // through its own synchronizer, so both pointers restart from zero together.
  assign either_rst_n = wr_rst_n & rd_rst_n;

  bdc_reset_sync #(
      .STAGES(STAGES)
  ) u_wr_reset_sync (
      .clk       (wr_clk),
      .rst_n     (either_rst_n),
      .sync_rst_n(wr_side_rst_n)
  );

  bdc_reset_sync #(
      .STAGES(STAGES)
  ) u_rd_reset_sync (
      .clk       (rd_clk),
      .rst_n     (either_rst_n),
      .sync_rst_n(rd_side_rst_n)
  );

  // write side
  assign in_ready = in_ready_q;
  assign push = in_valid && in_ready_q;
  assign write_pointer_next = write_pointer + CountWidth'(push);
  assign wr_count = write_pointer - read_pointer_at_wr;

  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      write_pointer <= '0;
      in_ready_q <= 1'b0;
    end else begin
      write_pointer <= write_pointer_next;
      in_ready_q <= (write_pointer_next - read_pointer_at_wr) != CountWidth'(DEPTH);
    end
  end

  always_ff @(posedge wr_clk) begin
    if (push) begin
      memory[write_pointer[AddrWidth-1:0]] <= in_data;
    end
  end

  // pointer crossings
  bdc_sync_gray #(
      .WIDTH (CountWidth),
      .STAGES(STAGES)
  ) u_write_pointer_sync (
      .src_clk  (wr_clk),
      .src_rst_n(wr_side_rst_n),
      .src_count(write_pointer),
      .dst_clk  (rd_clk),
      .dst_rst_n(rd_side_rst_n),
      .dst_count(write_pointer_at_rd)
  );

  bdc_sync_gray #(
      .WIDTH (CountWidth),
      .STAGES(STAGES)
  ) u_read_pointer_sync (
      .src_clk  (rd_clk),
      .src_rst_n(rd_side_rst_n),
      .src_count(read_pointer),
      .dst_clk  (wr_clk),
      .dst_rst_n(wr_side_rst_n),
      .dst_count(read_pointer_at_wr)
  );

  // read side
  assign rd_count = write_pointer_at_rd - read_pointer;
  assign out_valid = rd_count != '0;
  assign pop = out_valid && out_ready;

  // the word is written at least one write clock before its pointer crosses
  assign out_data = memory[read_pointer[AddrWidth-1:0]];

  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      read_pointer <= '0;
    end else if (pop) begin
      read_pointer <= read_pointer + 1'b1;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
    else $fatal(1, "bdc_async_fifo: DEPTH must be a power of two of at least 2");
  end

  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n) !$isunknown(in_valid))
  else $error("bdc_async_fifo: unknown write valid");

  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n) !$isunknown({in_ready, wr_count}))
  else $error("bdc_async_fifo: unknown write control");

  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n) !$isunknown(out_ready))
  else $error("bdc_async_fifo: unknown read ready");

  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n) !$isunknown(
      {out_valid, rd_count}
  ))
  else $error("bdc_async_fifo: unknown read control");

  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n) wr_count <= CountWidth'(DEPTH))
  else $error("bdc_async_fifo: write count past depth");

  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n) rd_count <= CountWidth'(DEPTH))
  else $error("bdc_async_fifo: read count past depth");

  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n) push |-> wr_count < CountWidth'(DEPTH))
  else $error("bdc_async_fifo: write when full");

  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n) pop |-> rd_count != '0)
  else $error("bdc_async_fifo: read when empty");

  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n)
                   out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("bdc_async_fifo: output changed while stalled");

  // a reset that starts at time zero without an edge takes effect at the
  // first clock, so the check begins one edge later
  assert property (@(posedge wr_clk) !wr_side_rst_n [* 2] |-> !in_ready)
  else $error("bdc_async_fifo: ready in reset");

  assert property (@(posedge rd_clk) !rd_side_rst_n [* 2] |-> !out_valid)
  else $error("bdc_async_fifo: valid in reset");
`endif

endmodule
