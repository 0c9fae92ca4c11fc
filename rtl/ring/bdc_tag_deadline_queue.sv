module bdc_tag_deadline_queue #(
    parameter int unsigned DEPTH = 1024,
    parameter type entry_t = logic [15:0]
) (
    input  logic          clk,
    input  logic          rst_n,
    // steady time, which steps do not move, modulo 2^32
    input  logic   [31:0] steady_ns,
    input  logic          push_valid,
    input  entry_t        push_entry,
    // low half of the base time, the timeout, and the shift to steady time
    input  logic   [31:0] push_base,
    input  logic   [31:0] push_offset,
    input  logic   [31:0] push_shift,
    output logic          room,
    output logic          head_valid,
    output entry_t        head_entry,
    output logic          head_due,
    input  logic          pop
);


  localparam int unsigned CountWidth = $clog2(DEPTH + 1);

  // Deadlines lie less than 2^31 ns from the time, so steady time modulo
  // 2^32 orders them by the sign of a difference.
  typedef struct packed {
    entry_t      entry;
    logic [31:0] deadline;
  } stored_t;

  // timeout, then shift
  logic                     sum_valid_q;
  entry_t                   sum_entry_q;
  logic    [          31:0] sum_q;
  logic    [          31:0] shift_q;
  logic                     high_valid_q;
  stored_t                  high_q;
  logic                     fifo_ready;
  logic    [CountWidth-1:0] fifo_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q <= 1'b0;
      sum_entry_q <= '0;
      sum_q <= '0;
      shift_q <= '0;
      high_valid_q <= 1'b0;
      high_q <= '0;
    end else begin
      sum_valid_q <= push_valid;
      if (push_valid) begin
        sum_entry_q <= push_entry;
        sum_q <= push_base + push_offset;
        shift_q <= push_shift;
      end
      high_valid_q <= sum_valid_q;
      if (sum_valid_q) begin
        high_q.entry <= sum_entry_q;
        high_q.deadline <= sum_q + shift_q;
      end
    end
  end

  // room for one more beside the two in the adder
  assign room = fifo_ready &&
      32'(fifo_count) + 32'(sum_valid_q) + 32'(high_valid_q) + 32'd1 <= DEPTH;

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

  // The head's distance from the time is registered before its sign, so its
  // due flag settles two cycles after the head changes.
  logic [ 1:0] age_q;
  logic [31:0] ahead_q;
  logic        due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q   <= '0;
      ahead_q <= '0;
      due_q   <= 1'b0;
    end else begin
      if (pop || !out_valid) age_q <= '0;
      else if (age_q != 2'd2) age_q <= age_q + 1'b1;
      ahead_q <= 32'(bdc_pkg::split_difference(out_data.deadline, steady_ns));
      due_q   <= ahead_q == '0 || ahead_q[31];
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
