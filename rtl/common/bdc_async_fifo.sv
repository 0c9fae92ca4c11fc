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

  logic                   wr_hold;
  logic                   rd_down_at_wr;
  logic                   wr_flush;
  logic                   rd_hold;
  logic                   wr_down_at_rd;
  logic                   rd_flush;
  logic  [CountWidth-1:0] write_pointer;
  logic  [CountWidth-1:0] write_pointer_next;
  logic  [CountWidth-1:0] write_gray;
  logic  [CountWidth-1:0] write_gray_at_rd;
  logic  [CountWidth-1:0] write_pointer_at_rd;
  logic  [CountWidth-1:0] write_pointer_seen;
  logic  [CountWidth-1:0] read_pointer;
  logic  [CountWidth-1:0] read_pointer_next;
  logic  [CountWidth-1:0] read_gray;
  logic  [CountWidth-1:0] read_gray_at_wr;
  logic  [CountWidth-1:0] read_pointer_at_wr;
  logic  [CountWidth-1:0] read_pointer_seen;
  logic  [CountWidth-1:0] write_fill;
  logic  [CountWidth-1:0] read_fill;
  logic                   in_ready_q;
  logic                   push;
  logic                   pop;
  data_t                  memory              [DEPTH];

  // reset of each side as the other sees it
  //
  // A side in its own reset holds until the other side has answered, and a
  // side that sees the other down flushes on its own clock. Either way the
  // side offers nothing and keeps its pointer at zero until both are up.
  bdc_reset_bridge #(
      .STAGES(STAGES)
  ) u_wr_reset_bridge (
      .src_clk  (wr_clk),
      .src_rst_n(wr_rst_n),
      .src_hold (wr_hold),
      .dst_clk  (rd_clk),
      .dst_rst_n(rd_rst_n),
      .dst_down (wr_down_at_rd)
  );

  bdc_reset_bridge #(
      .STAGES(STAGES)
  ) u_rd_reset_bridge (
      .src_clk  (rd_clk),
      .src_rst_n(rd_rst_n),
      .src_hold (rd_hold),
      .dst_clk  (wr_clk),
      .dst_rst_n(wr_rst_n),
      .dst_down (rd_down_at_wr)
  );

  assign wr_flush = wr_hold || rd_down_at_wr;
  assign rd_flush = rd_hold || wr_down_at_rd;

  // write side
  //
  // Both pointers are zero when a flush ends, so the ready register is kept
  // set through the flush and the first word is taken at once.
  assign write_fill = write_pointer - read_pointer_seen;
  assign in_ready = in_ready_q && !wr_flush;
  assign wr_count = wr_flush ? '0 : write_fill;
  assign push = in_valid && in_ready;
  assign write_pointer_next = wr_flush ? '0 : write_pointer + CountWidth'(push);

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      write_pointer <= '0;
      write_gray <= '0;
      in_ready_q <= 1'b0;
    end else begin
      write_pointer <= write_pointer_next;
      write_gray <= write_pointer_next ^ (write_pointer_next >> 1);
      in_ready_q <= wr_flush || (write_pointer_next - read_pointer_seen) != CountWidth'(DEPTH);
    end
  end

  always_ff @(posedge wr_clk) begin
    if (push) begin
      memory[write_pointer[AddrWidth-1:0]] <= in_data;
    end
  end

  // pointer crossings
  //
  // A reset clears a pointer at once, which can change several Gray bits.
  // The crossed pointer is registered once more than the reset request, so
  // the other side is flushing before such a sample reaches its logic.
  for (genvar i = 0; i < CountWidth; i++) begin : g_pointer_sync
    bdc_sync_bit #(
        .STAGES(STAGES)
    ) u_write_sync (
        .clk     (rd_clk),
        .rst_n   (rd_rst_n),
        .async_in(write_gray[i]),
        .sync_out(write_gray_at_rd[i])
    );

    bdc_sync_bit #(
        .STAGES(STAGES)
    ) u_read_sync (
        .clk     (wr_clk),
        .rst_n   (wr_rst_n),
        .async_in(read_gray[i]),
        .sync_out(read_gray_at_wr[i])
    );
  end

  // gray to binary
  always_comb begin
    write_pointer_at_rd[CountWidth-1] = write_gray_at_rd[CountWidth-1];
    read_pointer_at_wr[CountWidth-1]  = read_gray_at_wr[CountWidth-1];
    for (int i = CountWidth - 2; i >= 0; i--) begin
      write_pointer_at_rd[i] = write_pointer_at_rd[i+1] ^ write_gray_at_rd[i];
      read_pointer_at_wr[i]  = read_pointer_at_wr[i+1] ^ read_gray_at_wr[i];
    end
  end

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      write_pointer_seen <= '0;
    end else begin
      write_pointer_seen <= write_pointer_at_rd;
    end
  end

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      read_pointer_seen <= '0;
    end else begin
      read_pointer_seen <= read_pointer_at_wr;
    end
  end

  // read side
  assign read_fill = write_pointer_seen - read_pointer;
  assign rd_count = rd_flush ? '0 : read_fill;
  assign out_valid = !rd_flush && read_fill != '0;
  assign pop = out_valid && out_ready;
  assign read_pointer_next = rd_flush ? '0 : read_pointer + CountWidth'(pop);

  // The word is written at least one write clock before its pointer
  // crosses. It is masked while nothing is offered, because the write side
  // can fill that entry on its own clock.
  assign out_data = out_valid ? memory[read_pointer[AddrWidth-1:0]] : '0;

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      read_pointer <= '0;
      read_gray <= '0;
    end else begin
      read_pointer <= read_pointer_next;
      read_gray <= read_pointer_next ^ (read_pointer_next >> 1);
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
    else $fatal(1, "bdc_async_fifo: DEPTH must be a power of two of at least 2");
  end

  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) !$isunknown(in_valid))
  else $error("bdc_async_fifo: unknown write valid");

  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) !$isunknown({in_ready, wr_count}))
  else $error("bdc_async_fifo: unknown write control");

  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) !$isunknown(out_ready))
  else $error("bdc_async_fifo: unknown read ready");

  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) !$isunknown({out_valid, rd_count}))
  else $error("bdc_async_fifo: unknown read control");

  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_count <= CountWidth'(DEPTH))
  else $error("bdc_async_fifo: write count past depth");

  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_count <= CountWidth'(DEPTH))
  else $error("bdc_async_fifo: read count past depth");

  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) push |-> wr_count < CountWidth'(DEPTH))
  else $error("bdc_async_fifo: write when full");

  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) pop |-> rd_count != '0)
  else $error("bdc_async_fifo: read when empty");

  // a flush withdraws the word without a handshake
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
                   out_valid && !out_ready |=> rd_flush || out_valid && $stable(
      out_data
  ))
  else $error("bdc_async_fifo: output changed while stalled");

  // Outside a flush each pointer moves by one at most, so one gray bit flips
  // per edge. A reset shorter than a period leaves the hold set behind it.
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) $past(
      wr_rst_n && !wr_flush
  ) && !wr_hold |-> $onehot0(
      write_gray ^ $past(write_gray)
  ))
  else $error("bdc_async_fifo: write pointer moved by more than one");

  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) $past(
      rd_rst_n && !rd_flush
  ) && !rd_hold |-> $onehot0(
      read_gray ^ $past(read_gray)
  ))
  else $error("bdc_async_fifo: read pointer moved by more than one");

  // a flush leaves both pointers at zero
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) $past(
      wr_flush
  ) |-> write_pointer == '0)
  else $error("bdc_async_fifo: write pointer kept through a flush");

  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) $past(rd_flush) |-> read_pointer == '0)
  else $error("bdc_async_fifo: read pointer kept through a flush");

  assert property (@(posedge wr_clk) !wr_rst_n |-> !in_ready && wr_count == '0)
  else $error("bdc_async_fifo: ready in reset");

  assert property (@(posedge rd_clk) !rd_rst_n |-> !out_valid && rd_count == '0)
  else $error("bdc_async_fifo: valid in reset");
`endif

endmodule
