module bdc_dc_engine_break #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type heal_times_t = bdc_pkg::bdc_heal_times_t,
    localparam int unsigned EntryW = 256,
    localparam int unsigned IndexW = $clog2(Cfg.nodes)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // a break in segment k: nodes k+1 to N are now reached from S
    input  logic                                 start,
    input  logic        [bdc_pkg::NODE_W-1:0]    position,
    input  logic        [bdc_pkg::NODE_W-1:0]    node_count,
    input  logic        [                 31:0]  last_segment,
    // node table
    output logic                                 access_read,
    output logic        [       IndexW-1:0]      access_index,
    input  logic        [       EntryW-1:0]      access_data,
    output logic                                 access_write,
    output logic        [       IndexW-1:0]      access_write_index,
    output logic        [       EntryW-1:0]      access_write_data,
    output logic                                 done,
    // path times around a segment for the redundancy manager's healing
    input  logic                                 query_valid,
    input  logic        [bdc_pkg::NODE_W-1:0]    query_position,
    output logic                                 answer_valid,
    output heal_times_t                          answer
);

  import bdc_pkg::*;

  // The path from S to node j is d_N + r_N + d_(N-1) + ... + r_(j+1) + d_j, so
  // the walk goes from node N down and adds each node's return time and the
  // segment before it after its own entry is written.
  typedef enum logic [3:0] {
    BREAK_IDLE,
    BREAK_READ,
    BREAK_WAIT,
    BREAK_WRITE,
    BREAK_RETURN,
    BREAK_SEGMENT,
    BREAK_DONE,
    QUERY_BEFORE,
    QUERY_BEFORE_WAIT,
    QUERY_AFTER,
    QUERY_AFTER_WAIT,
    QUERY_ANSWER
  } break_e;

  break_e            state_q;
  logic [NODE_W-1:0] node_q;
  logic [NODE_W-1:0] position_q;
  logic [31:0]       path_q;
  logic [EntryW-1:0] entry_q;

  // Node k is entry k-1 and node k+1 entry k. The entries of the nodes past
  // the break hold their path from S once the break has been rewritten.
  function automatic logic [31:0] whole_ns(input logic [31:0] fine);
    return (fine + 32'h80) >> 8;
  endfunction

  assign access_read = state_q inside {BREAK_READ, QUERY_BEFORE, QUERY_AFTER};
  always_comb begin
    access_index = IndexW'(node_q - 1'b1);
    if (state_q == QUERY_BEFORE) begin
      access_index = IndexW'(position_q - 1'b1);
    end else if (state_q == QUERY_AFTER) begin
      access_index = IndexW'(position_q);
    end
  end
  assign access_write = state_q == BREAK_WRITE;
  assign access_write_index = IndexW'(node_q - 1'b1);

  always_comb begin
    access_write_data = entry_q;
    access_write_data[191:160] = path_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BREAK_IDLE;
      node_q <= '0;
      position_q <= '0;
      path_q <= '0;
      entry_q <= '0;
      answer <= '0;
    end else begin
      case (state_q)
        BREAK_IDLE: begin
          if (query_valid) begin
            position_q <= query_position;
            answer <= '0;
            if (query_position != '0) begin
              state_q <= QUERY_BEFORE;
            end else begin
              state_q <= query_position < node_count ? QUERY_AFTER : QUERY_ANSWER;
            end
          end else if (start) begin
            node_q <= node_count;
            position_q <= position;
            path_q <= last_segment;
            state_q <= position < node_count ? BREAK_READ : BREAK_DONE;
          end
        end
        BREAK_READ: state_q <= BREAK_WAIT;
        BREAK_WAIT: begin
          entry_q <= access_data;
          state_q <= BREAK_WRITE;
        end
        BREAK_WRITE: state_q <= BREAK_RETURN;
        BREAK_RETURN: begin
          path_q <= path_q + entry_q[127:96];
          state_q <= BREAK_SEGMENT;
        end
        BREAK_SEGMENT: begin
          path_q <= path_q + entry_q[159:128];
          node_q <= node_q - 1'b1;
          state_q <= node_q - 1'b1 == position_q ? BREAK_DONE : BREAK_READ;
        end
        BREAK_DONE: state_q <= BREAK_IDLE;
        QUERY_BEFORE: state_q <= QUERY_BEFORE_WAIT;
        QUERY_BEFORE_WAIT: begin
          answer.s_p <= whole_ns(access_data[191:160]);
          answer.f_k <= whole_ns(access_data[95:64]);
          state_q <= position_q < node_count ? QUERY_AFTER : QUERY_ANSWER;
        end
        QUERY_AFTER: state_q <= QUERY_AFTER_WAIT;
        QUERY_AFTER_WAIT: begin
          answer.s_s <= whole_ns(access_data[191:160]);
          answer.r_k1 <= whole_ns(access_data[127:96]);
          state_q <= QUERY_ANSWER;
        end
        QUERY_ANSWER: state_q <= BREAK_IDLE;
        default: state_q <= BREAK_IDLE;
      endcase
    end
  end

  assign done = state_q == BREAK_DONE;
  assign answer_valid = state_q == QUERY_ANSWER;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(start))
  else $error("bdc_dc_engine_break: unknown start");

  assert property (@(posedge clk) disable iff (!rst_n) start |-> state_q == BREAK_IDLE)
  else $error("bdc_dc_engine_break: start while walking");

  assert property (@(posedge clk) disable iff (!rst_n) !(start && query_valid))
  else $error("bdc_dc_engine_break: break and query together");

  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == BREAK_READ || access_write |-> node_q > position_q && node_q != '0)
  else $error("bdc_dc_engine_break: node before the break rewritten");
`endif

endmodule
