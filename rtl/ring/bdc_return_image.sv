module bdc_return_image #(
    parameter type chunk_t = bdc_pkg::bdc_return_chunk_t,
    parameter type req_t = bdc_pkg::bdc_image_req_t,
    parameter type rsp_t = bdc_pkg::bdc_image_rsp_t,
    parameter int unsigned PENDING = 4
) (
    input  logic   clk,
    input  logic   rst_n,
    // byte chunks in image order
    input  logic   chunk_valid,
    output logic   chunk_ready,
    input  chunk_t chunk,
    // input image back bank
    output logic   image_req_valid,
    input  logic   image_req_ready,
    output req_t   image_req,
    input  logic   image_rsp_valid,
    input  rsp_t   image_rsp,
    // nothing held or outstanding
    output logic   idle
);

  import bdc_pkg::*;

  // The queues leave their fill level open.
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned LaneWidth = $clog2(LINE_BYTES);
  localparam int unsigned PendingWidth = $clog2(PENDING);
  localparam int unsigned PendingCountWidth = $clog2(PENDING + 1);

  typedef logic [IMAGE_LINE_W-1:0] line_t;

  typedef struct packed {
    line_t                 line;
    logic [LINE_W-1:0]     data;
    logic [LINE_BYTES-1:0] strobe;
    logic                  merge;
  } op_t;

  // line assembly

  logic                   held_q;
  op_t                    held_op_q;
  line_t                  chunk_line;
  logic  [ LaneWidth-1:0] chunk_lane;
  logic  [           4:0] first_part;
  logic                   spills;
  logic                   mismatch;
  logic                   op_push;
  logic                   op_in_ready;
  op_t                    op_in;
  logic                   take;
  op_t                    placed;
  logic  [    LINE_W-1:0] spill_data;
  logic  [LINE_BYTES-1:0] spill_strobe;

  assign chunk_line = chunk.address[IMAGE_ADDR_W-1:LaneWidth];
  assign chunk_lane = chunk.address[LaneWidth-1:0];
  assign first_part = 5'(LINE_BYTES) - 5'(chunk_lane);
  assign spills = 5'(chunk.bytes) > first_part;
  assign mismatch = held_q && (held_op_q.line != chunk_line || held_op_q.merge != chunk.merge);

  // the chunk placed into its first line, and the part that spills over
  always_comb begin
    logic [LaneWidth-1:0] lane;
    lane = '0;
    placed = held_q && !mismatch ? held_op_q : '0;
    placed.line = chunk_line;
    placed.merge = chunk.merge;
    spill_data = '0;
    spill_strobe = '0;
    for (int unsigned i = 0; i < WORD_BYTES; i++) begin
      if (i < 32'(chunk.bytes)) begin
        // the lane wraps into the next line past the end of this one
        lane = chunk_lane + LaneWidth'(i);
        if (32'(chunk_lane) + i < LINE_BYTES) begin
          placed.strobe[lane] = 1'b1;
          if (chunk.merge) begin
            placed.data[8*lane+:8] = placed.data[8*lane+:8] | chunk.data[8*i+:8];
          end else begin
            placed.data[8*lane+:8] = chunk.data[8*i+:8];
          end
        end else begin
          spill_strobe[lane] = 1'b1;
          spill_data[8*lane+:8] = chunk.data[8*i+:8];
        end
      end
    end
  end

  // A line leaves when the next chunk belongs elsewhere, when a chunk fills
  // past its end, or when a chunk closes a datagram. One line leaves a cycle,
  // so a chunk that needs a second push waits.
  logic flush_spill_q;
  logic needs_push;

  assign needs_push = spills || chunk.last;

  always_comb begin
    op_push = 1'b0;
    op_in = placed;
    take = 1'b0;
    if (op_in_ready) begin
      if (flush_spill_q) begin
        op_push = 1'b1;
        op_in   = held_op_q;
      end else if (chunk_valid && mismatch) begin
        op_push = 1'b1;
        op_in = held_op_q;
        take = !needs_push;
      end else if (chunk_valid) begin
        op_push = needs_push;
        take = 1'b1;
      end
    end
  end

  assign chunk_ready = take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      held_op_q <= '0;
      flush_spill_q <= 1'b0;
    end else if (op_in_ready) begin
      flush_spill_q <= 1'b0;
      if (flush_spill_q) begin
        held_q <= 1'b0;
      end else if (take && spills) begin
        held_q <= 1'b1;
        held_op_q.line <= chunk_line + line_t'(1);
        held_op_q.data <= spill_data;
        held_op_q.strobe <= spill_strobe;
        held_op_q.merge <= chunk.merge;
        flush_spill_q <= chunk.last;
      end else if (take) begin
        held_q <= !chunk.last;
        held_op_q <= placed;
      end else if (op_push) begin
        held_q <= 1'b0;
      end
    end
  end

  logic op_valid;
  logic op_pop;
  op_t  op;

  bdc_fifo #(
      .data_t(op_t),
      .DEPTH (4)
  ) u_ops (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (op_push),
      .in_ready (op_in_ready),
      .in_data  (op_in),
      .out_valid(op_valid),
      .out_ready(op_pop),
      .out_data (op),
      .count    ()
  );

  // issue, with a read before every merged line

  op_t                          pending_q       [PENDING];
  logic [          PENDING-1:0] pending_valid_q;
  logic [     PendingWidth-1:0] pending_head_q;
  logic [     PendingWidth-1:0] pending_tail_q;
  logic [PendingCountWidth-1:0] pending_count_q;
  logic                         conflict;
  logic                         rdata_valid;
  logic [           LINE_W-1:0] rdata;
  logic                         writeback;
  logic                         issue;
  logic                         read_issue;
  logic [           LINE_W-1:0] merged_data;
  op_t                          pending_head;

  // an op waits while a merge of its line has not been written back
  always_comb begin
    conflict = 1'b0;
    for (int unsigned i = 0; i < PENDING; i++) begin
      if (pending_valid_q[i] && pending_q[i].line == op.line) begin
        conflict = 1'b1;
      end
    end
  end

  bdc_fifo #(
      .data_t(logic [LINE_W-1:0]),
      .DEPTH (PENDING)
  ) u_rdata (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (image_rsp_valid),
      .in_ready (),
      .in_data  (image_rsp.rdata),
      .out_valid(rdata_valid),
      .out_ready(writeback && image_req_ready),
      .out_data (rdata),
      .count    ()
  );

  // A write back goes ahead of an op, except of one already offered and not
  // taken, because a request must stay unchanged until the bank takes it.
  logic op_waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_waiting_q <= 1'b0;
    end else begin
      op_waiting_q <= issue && !image_req_ready;
    end
  end

  assign pending_head = pending_q[pending_head_q];
  assign merged_data = rdata | pending_head.data;
  assign writeback = rdata_valid && !op_waiting_q;
  assign issue = !writeback && op_valid && !conflict &&
      !(op.merge && 32'(pending_count_q) == PENDING);
  assign read_issue = issue && op.merge;
  assign op_pop = issue && image_req_ready;

  always_comb begin
    image_req_valid = writeback || issue;
    image_req = '0;
    if (writeback) begin
      image_req.write  = 1'b1;
      image_req.line   = pending_head.line;
      image_req.wdata  = merged_data;
      image_req.strobe = pending_head.strobe;
    end else begin
      image_req.write  = !op.merge;
      image_req.line   = op.line;
      image_req.wdata  = op.data;
      image_req.strobe = op.merge ? '0 : op.strobe;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= '0;
      pending_head_q  <= '0;
      pending_tail_q  <= '0;
      pending_count_q <= '0;
    end else begin
      if (read_issue && image_req_ready) begin
        pending_valid_q[pending_tail_q] <= 1'b1;
        pending_tail_q <= pending_tail_q + PendingWidth'(1);
      end
      if (writeback && image_req_ready) begin
        pending_valid_q[pending_head_q] <= 1'b0;
        pending_head_q <= pending_head_q + PendingWidth'(1);
      end
      pending_count_q <= pending_count_q + PendingCountWidth'(read_issue && image_req_ready) -
          PendingCountWidth'(writeback && image_req_ready);
    end
  end

  // pending data is not reset
  always_ff @(posedge clk) begin
    if (read_issue && image_req_ready) begin
      pending_q[pending_tail_q] <= op;
    end
  end

  assign idle = !held_q && !op_valid && pending_count_q == '0 && !flush_spill_q;

  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  initial begin
    assert (PENDING == (1 << PendingWidth))
    else $fatal(1, "bdc_return_image: PENDING must be a power of two");
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {chunk_valid, image_req_ready, image_rsp_valid}
  ))
  else $error("bdc_return_image: unknown handshake input");

  assert property (@(posedge clk) disable iff (!rst_n)
                   chunk_valid && !chunk_ready |=> chunk_valid && $stable(
      chunk
  ))
  else $error("bdc_return_image: chunk withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n)
                   chunk_valid |-> chunk.bytes != '0 && chunk.bytes <= 3'(WORD_BYTES))
  else $error("bdc_return_image: chunk without bytes");

  assert property (@(posedge clk) disable iff (!rst_n)
                   image_req_valid && !image_req_ready |=> image_req_valid && $stable(
      image_req
  ))
  else $error("bdc_return_image: image request withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) op_waiting_q |-> issue)
  else $error("bdc_return_image: waiting op no longer issued");

  assert property (@(posedge clk) disable iff (!rst_n) image_rsp_valid |-> pending_count_q != '0)
  else $error("bdc_return_image: image response without a read");

  assert property (@(posedge clk) disable iff (!rst_n) writeback |-> pending_head.merge)
  else $error("bdc_return_image: write back of a line that was not merged");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(pending_count_q) <= PENDING)
  else $error("bdc_return_image: more merges outstanding than tracked");
`endif

endmodule
