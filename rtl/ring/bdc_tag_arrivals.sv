module bdc_tag_arrivals #(
    parameter int unsigned TAGS = 1024,
    parameter type arrival_t = bdc_pkg::bdc_arrival_t,
    parameter type mark_t = bdc_pkg::bdc_tag_mark_t,
    localparam int unsigned TagWidth = $clog2(TAGS)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic     [ bdc_pkg::HOP_W-1:0] node_count,
    // clear after reset, one record a cycle
    input  logic                           clearing,
    input  logic     [       TagWidth-1:0] clear_index,
    // copies stored in the receive buffers, P then S
    input  logic                           arrival_valid  [bdc_pkg::COPIES],
    input  arrival_t                       arrival        [bdc_pkg::COPIES],
    // marks cleared by an update
    input  logic     [bdc_pkg::COPIES-1:0] mark_clear,
    input  logic     [ bdc_pkg::TAG_W-1:0] mark_clear_tag,
    // both marks cleared by an allocation, only while the arrays are free
    output logic                           alloc_free,
    input  logic                           alloc_clear,
    input  logic     [ bdc_pkg::TAG_W-1:0] alloc_clear_tag,
    // marks read beside the record by the deadline check
    input  logic                           mark_read,
    input  logic     [       TagWidth-1:0] mark_read_index,
    output mark_t                          mark_rdata     [bdc_pkg::COPIES],
    // no report at an input or in a queue
    output logic                           quiet
);

  import bdc_pkg::*;

  localparam int unsigned ArrivalDepth = 8;
  // A port stores at most two copies in a row and then one per 15 cycles (a
  // minimum frame at one MAC word a cycle), while each queue is served at
  // least once in four cycles, so it never holds more than four reports.
  localparam int unsigned ArrivalBound = 4;
  localparam int unsigned CountWidth = $clog2(ArrivalDepth + 1);

  logic                      in_ready   [COPIES];
  logic                      head_valid [COPIES];
  arrival_t                  head       [COPIES];
  logic                      pop        [COPIES];
  logic     [CountWidth-1:0] count      [COPIES];
  logic     [    COPIES-1:0] mark_write;
  logic     [  TagWidth-1:0] mark_index [COPIES];
  mark_t                     mark_wdata [COPIES];

  // a tag beyond the configured count is never live
  function automatic logic in_range(input logic [TAG_W-1:0] tag);
    return 32'(tag) < TAGS;
  endfunction

  for (genvar p = 0; p < COPIES; p++) begin : g_arrivals
    bdc_fifo #(
        .data_t(arrival_t),
        .DEPTH (ArrivalDepth)
    ) u_arrivals (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (arrival_valid[p] && in_ready[p]),
        .in_ready (in_ready[p]),
        .in_data  (arrival[p]),
        .out_valid(head_valid[p]),
        .out_ready(pop[p]),
        .out_data (head[p]),
        .count    (count[p])
    );

    bdc_ram_1r1w #(
        .DEPTH(TAGS),
        .WIDTH($bits(mark_t))
    ) u_marks (
        .clk  (clk),
        .rst_n(rst_n),
        .read (mark_read),
        .raddr(mark_read_index),
        .rdata(mark_rdata[p]),
        .write(mark_write[p]),
        .waddr(mark_index[p]),
        .wdata(mark_wdata[p])
    );
  end

  // An allocation clears the marks its tag's earlier holders left, so that no
  // mark of another allocation can count once the generation comes round. It
  // waits for a cycle in which no report or update wants an array, so the
  // service of the queues is the same as without it.
  assign alloc_free = !clearing && mark_clear == '0 && !head_valid[0] && !head_valid[1];

  // the clear after reset, an update's clear or an allocation's, then the buffers in port order
  always_comb begin
    logic [COPIES-1:0] taken;
    taken = '0;
    for (int c = 0; c < COPIES; c++) begin
      mark_write[c] = 1'b0;
      mark_index[c] = '0;
      mark_wdata[c] = '0;
      if (clearing) begin
        mark_write[c] = 1'b1;
        mark_index[c] = clear_index;
      end else if (mark_clear[c]) begin
        mark_write[c] = 1'b1;
        mark_index[c] = mark_clear_tag[TagWidth-1:0];
      end else if (alloc_clear) begin
        mark_write[c] = 1'b1;
        mark_index[c] = alloc_clear_tag[TagWidth-1:0];
      end
    end
    for (int p = 0; p < COPIES; p++) begin
      logic c;
      c = head[p].tag.copy;
      pop[p] = 1'b0;
      // no tag is in flight during the clear, so its reports are dropped
      if (clearing) begin
        pop[p] = head_valid[p];
      end else if (head_valid[p] && !mark_write[c] && !taken[c]) begin
        pop[p] = 1'b1;
        taken[c] = 1'b1;
        mark_write[c] = in_range(head[p].tag.tag);
        mark_index[c] = head[p].tag.tag[TagWidth-1:0];
        mark_wdata[c].valid = 1'b1;
        mark_wdata[c].gen = head[p].tag.gen;
        mark_wdata[c].cycle = head[p].cycle;
        mark_wdata[c].whole = head[p].hop == node_count;
        mark_wdata[c].first = head[p].first;
        mark_wdata[c].more = head[p].more;
      end
    end
    quiet = 1'b1;
    for (int p = 0; p < COPIES; p++) begin
      if (arrival_valid[p] || head_valid[p]) quiet = 1'b0;
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < COPIES; p++) begin : g_arrival_checks
    assert property (@(posedge clk) disable iff (!rst_n) arrival_valid[p] |-> in_ready[p])
    else $error("bdc_tag_arrivals: arrival report of port %0d lost on a full queue", p);

    assert property (@(posedge clk) disable iff (!rst_n) 32'(count[p]) <= ArrivalBound)
    else $error("bdc_tag_arrivals: arrival queue of port %0d above its bound", p);
  end

  assert property (@(posedge clk) disable iff (!rst_n) alloc_clear |-> alloc_free)
  else $error("bdc_tag_arrivals: allocation clear while a mark array is taken");
`endif

endmodule
