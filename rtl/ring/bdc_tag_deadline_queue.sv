module bdc_tag_deadline_queue #(
    parameter int unsigned DEPTH = 1024,
    parameter type entry_t = logic [15:0]
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic   [bdc_pkg::NS_W-1:0] now_ns,
    input  logic                       push_valid,
    input  entry_t                     push_entry,
    input  logic   [bdc_pkg::NS_W-1:0] push_base,
    input  logic   [             31:0] push_offset,
    output logic                       room,
    output logic                       head_valid,
    output entry_t                     head_entry,
    output logic                       head_due,
    input  logic                       pop
);

  import bdc_pkg::*;

  localparam int unsigned CountWidth = $clog2(DEPTH + 1);

  typedef struct packed {
    entry_t          entry;
    logic [NS_W-1:0] deadline;
  } stored_t;

  // deadline added a half at a time
  logic                     low_valid_q;
  entry_t                   low_entry_q;
  logic    [          32:0] low_sum_q;
  logic    [          31:0] low_base_high_q;
  logic                     high_valid_q;
  stored_t                  high_q;
  logic                     fifo_ready;
  logic    [CountWidth-1:0] fifo_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_valid_q <= 1'b0;
      low_entry_q <= '0;
      low_sum_q <= '0;
      low_base_high_q <= '0;
      high_valid_q <= 1'b0;
      high_q <= '0;
    end else begin
      low_valid_q <= push_valid;
      if (push_valid) begin
        low_entry_q <= push_entry;
        low_sum_q <= {1'b0, push_base[31:0]} + {1'b0, push_offset};
        low_base_high_q <= push_base[NS_W-1:32];
      end
      high_valid_q <= low_valid_q;
      if (low_valid_q) begin
        high_q.entry <= low_entry_q;
        high_q.deadline <= {low_base_high_q + 32'(low_sum_q[32]), low_sum_q[31:0]};
      end
    end
  end

  // room for one more beside the two in the adder
  assign room = fifo_ready &&
      32'(fifo_count) + 32'(low_valid_q) + 32'(high_valid_q) + 32'd1 <= DEPTH;

  logic    out_valid;
  stored_t out_data;

  bdc_fifo #(
      .data_t(stored_t),
      .DEPTH (DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (high_valid_q),
      .in_ready (fifo_ready),
      .in_data  (high_q),
      .out_valid(out_valid),
      .out_ready(pop),
      .out_data (out_data),
      .count    (fifo_count)
  );

  // The head is compared with the time in halves, so its due flag settles two
  // cycles after the head changes.
  logic [1:0] age_q;
  logic       high_later_q;
  logic       high_equal_q;
  logic       low_reached_q;
  logic       due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
      high_later_q <= 1'b0;
      high_equal_q <= 1'b0;
      low_reached_q <= 1'b0;
      due_q <= 1'b0;
    end else begin
      if (pop || !out_valid) age_q <= '0;
      else if (age_q != 2'd2) age_q <= age_q + 1'b1;
      high_later_q <= now_ns[NS_W-1:32] > out_data.deadline[NS_W-1:32];
      high_equal_q <= now_ns[NS_W-1:32] == out_data.deadline[NS_W-1:32];
      low_reached_q <= now_ns[31:0] >= out_data.deadline[31:0];
      due_q <= high_later_q || (high_equal_q && low_reached_q);
    end
  end

  assign head_valid = out_valid && age_q == 2'd2;
  assign head_entry = out_data.entry;
  assign head_due   = due_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) high_valid_q |-> fifo_ready)
  else $error("bdc_tag_deadline_queue: push into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid)
  else $error("bdc_tag_deadline_queue: pop of an unsettled head");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push_valid, pop}))
  else $error("bdc_tag_deadline_queue: unknown control input");
`endif

endmodule
