module bdc_sched_launches #(
    parameter int unsigned DEPTH = 32,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     push,
    output logic                     push_ready,
    input  logic [bdc_pkg::NS_W-1:0] push_ns,
    // the youngest entries are taken back, for requests dropped at a disable
    input  logic                     drop,
    input  logic [   CountWidth-1:0] drop_count,
    output logic                     head_valid,
    input  logic                     pop,
    output logic [bdc_pkg::NS_W-1:0] head_ns,
    output logic [   CountWidth-1:0] count
);

  import bdc_pkg::*;

  localparam int unsigned AddressWidth = $clog2(DEPTH);

  logic [        NS_W-1:0] memory          [DEPTH];
  logic [AddressWidth-1:0] write_pointer_q;
  logic [AddressWidth-1:0] read_pointer_q;
  logic [  CountWidth-1:0] count_q;
  logic [  CountWidth-1:0] count_next;

  assign push_ready = count_q != CountWidth'(DEPTH);
  assign head_valid = count_q != '0;
  assign head_ns = memory[read_pointer_q];
  assign count = count_q;

  always_comb begin
    count_next = count_q;
    if (drop) begin
      count_next = count_q - drop_count;
    end else begin
      count_next = count_q + CountWidth'(push && push_ready) - CountWidth'(pop && head_valid);
    end
  end

  // entries
  always_ff @(posedge clk) begin
    if (push && push_ready && !drop) begin
      memory[write_pointer_q] <= push_ns;
    end
  end

  // pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      count_q <= '0;
    end else begin
      count_q <= count_next;
      if (drop) begin
        write_pointer_q <= write_pointer_q - AddressWidth'(drop_count);
      end else begin
        if (push && push_ready) begin
          write_pointer_q <= write_pointer_q + 1'b1;
        end
        if (pop && head_valid) begin
          read_pointer_q <= read_pointer_q + 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_ready)
  else $error("bdc_sched_launches: push into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) drop |-> drop_count <= count_q)
  else $error("bdc_sched_launches: more entries dropped than held");

  assert property (@(posedge clk) disable iff (!rst_n) drop |-> !push && !pop)
  else $error("bdc_sched_launches: drop in the cycle of a push or pop");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push, pop, drop}))
  else $error("bdc_sched_launches: unknown control input");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) <= DEPTH)
  else $error("bdc_sched_launches: count past the depth");
`endif

endmodule
