module bdc_fifo #(
    parameter type data_t = logic [7:0],
    parameter int unsigned DEPTH = 8,
    parameter bit FALL_THROUGH = 1'b0,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   flush,
    input  logic                   in_valid,
    output logic                   in_ready,
    input  data_t                  in_data,
    output logic                   out_valid,
    input  logic                   out_ready,
    output data_t                  out_data,
    output logic  [CountWidth-1:0] count
);

  localparam int unsigned Width = $bits(data_t);
  localparam int unsigned AddrWidth = $clog2(DEPTH);
  localparam int unsigned FlopLimitBits = 4096;
  localparam bit UseRam = DEPTH * Width > FlopLimitBits;

  logic  [CountWidth-1:0] count_q;
  logic  [CountWidth-1:0] count_next;
  logic                   in_ready_q;
  logic                   push;
  logic                   pop;
  logic                   bypass;
  logic                   store;
  logic                   unload;
  logic                   stored_valid;
  data_t                  stored_data;
  logic  [ AddrWidth-1:0] write_pointer;
  logic  [ AddrWidth-1:0] read_pointer;

  // port handshakes
  assign bypass = FALL_THROUGH && (count_q == '0);
  assign in_ready = in_ready_q && !flush;
  assign push = in_valid && in_ready;
  assign out_valid = (bypass ? in_valid && in_ready_q : stored_valid) && !flush;
  assign out_data = bypass ? in_data : stored_data;
  assign pop = out_valid && out_ready;
  assign store = push && !(bypass && out_ready);
  assign unload = pop && !bypass;
  assign count = count_q;

  always_comb begin
    count_next = count_q;
    if (flush) begin
      count_next = '0;
    end else if (store && !unload) begin
      count_next = count_q + 1'b1;
    end else if (unload && !store) begin
      count_next = count_q - 1'b1;
    end
  end

  // ready is registered and low in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      in_ready_q <= 1'b0;
    end else begin
      count_q <= count_next;
      in_ready_q <= count_next != CountWidth'(DEPTH);
    end
  end

  if (!UseRam) begin : g_flops
    data_t memory[DEPTH];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_pointer <= '0;
        read_pointer  <= '0;
      end else if (flush) begin
        write_pointer <= '0;
        read_pointer  <= '0;
      end else begin
        if (store) begin
          write_pointer <= write_pointer + 1'b1;
        end
        if (unload) begin
          read_pointer <= read_pointer + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (store) begin
        memory[write_pointer] <= in_data;
      end
    end

    assign stored_valid = count_q != '0;
    assign stored_data  = memory[read_pointer];
  end else begin : g_ram
    // A two-entry output buffer hides the read latency of the RAM. A word
    // goes straight to the buffer when the RAM holds nothing older.
    logic  [CountWidth-1:0] ram_count;
    logic                   pending;
    logic                   issue;
    logic                   direct;
    logic                   ram_write;
    logic  [     Width-1:0] ram_rdata;
    data_t                  buffer           [2];
    logic                   buffer_head;
    logic  [           1:0] buffer_count;
    logic  [           1:0] buffer_after_pop;
    logic                   first_write;
    logic                   second_write;
    logic                   first_slot;
    data_t                  first_data;

    assign buffer_after_pop = buffer_count - 2'(unload);
    // the word read last cycle is older than a direct one
    assign direct = store && (ram_count == '0) && (buffer_after_pop + 2'(pending) < 2'd2);
    assign ram_write = store && !direct;
    assign issue = (ram_count != '0) && (buffer_after_pop + 2'(pending) < 2'd2) && !flush;
    assign first_write = pending || direct;
    assign second_write = pending && direct;
    assign first_slot = buffer_head ^ buffer_count[0];
    assign first_data = pending ? data_t'(ram_rdata) : in_data;

    bdc_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(Width)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .read (issue),
        .raddr(read_pointer),
        .rdata(ram_rdata),
        .write(ram_write),
        .waddr(write_pointer),
        .wdata(Width'(in_data))
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_pointer <= '0;
        read_pointer  <= '0;
        ram_count     <= '0;
        pending       <= 1'b0;
        buffer_head   <= 1'b0;
        buffer_count  <= '0;
      end else if (flush) begin
        write_pointer <= '0;
        read_pointer  <= '0;
        ram_count     <= '0;
        pending       <= 1'b0;
        buffer_head   <= 1'b0;
        buffer_count  <= '0;
      end else begin
        if (ram_write) begin
          write_pointer <= write_pointer + 1'b1;
        end
        if (issue) begin
          read_pointer <= read_pointer + 1'b1;
        end
        if (ram_write && !issue) begin
          ram_count <= ram_count + 1'b1;
        end else if (issue && !ram_write) begin
          ram_count <= ram_count - 1'b1;
        end
        pending <= issue;
        if (unload) begin
          buffer_head <= !buffer_head;
        end
        buffer_count <= buffer_after_pop + 2'(pending) + 2'(direct);
      end
    end

    always_ff @(posedge clk) begin
      if (first_write) begin
        buffer[first_slot] <= first_data;
      end
      if (second_write) begin
        buffer[!first_slot] <= in_data;
      end
    end

    assign stored_valid = buffer_count != '0;
    assign stored_data  = buffer[buffer_head];

`ifndef SYNTHESIS
    assert property (@(posedge clk) disable iff (!rst_n)
                     count_q == ram_count + CountWidth'(pending) + CountWidth'(buffer_count))
    else $error("bdc_fifo: storage count mismatch");

    assert property (@(posedge clk) disable iff (!rst_n) buffer_count <= 2'd2)
    else $error("bdc_fifo: output buffer overflow");
`endif
  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
    else $fatal(1, "bdc_fifo: DEPTH must be a power of two of at least 2");
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({flush, in_valid, out_ready}))
  else $error("bdc_fifo: unknown control input");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_ready, out_valid, count}))
  else $error("bdc_fifo: unknown control output");

  assert property (@(posedge clk) disable iff (!rst_n) count_q <= CountWidth'(DEPTH))
  else $error("bdc_fifo: count past depth");

  assert property (@(posedge clk) disable iff (!rst_n) push |-> count_q < CountWidth'(DEPTH))
  else $error("bdc_fifo: write when full");

  assert property (@(posedge clk) disable iff (!rst_n) unload |-> count_q != '0)
  else $error("bdc_fifo: read when empty");

  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && !out_ready && !flush ##1 !flush |-> out_valid && $stable(
      out_data
  ))
  else $error("bdc_fifo: output changed while stalled");
`endif

endmodule
