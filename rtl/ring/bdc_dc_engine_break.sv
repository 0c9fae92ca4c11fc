module bdc_dc_engine_break #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type heal_times_t = bdc_pkg::bdc_heal_times_t,
    localparam int unsigned EntryW = 256,
    localparam int unsigned IndexW = $clog2(Cfg.nodes)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // paths from S of nodes N down to k+1, or with forward set, paths from P
    // of nodes 1 to k
    input  logic                                 start,
    input  logic                                 forward,
    input  logic        [bdc_pkg::NODE_W-1:0]    position,
    input  logic        [bdc_pkg::NODE_W-1:0]    node_count,
    input  logic        [                 31:0]  last_segment,
    // nodes whose entry the walk writes; the others keep the path they hold
    input  logic        [bdc_pkg::NODE_W-1:0]    write_first,
    input  logic        [bdc_pkg::NODE_W-1:0]    write_last,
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
  // segment before it after its own entry is written. The path from P is
  // d_0 + f_1 + d_1 + ... + f_(j-1) + d_(j-1), walked from node 1 up.
  typedef enum logic [3:0] {
    BREAK_IDLE,
    BREAK_READ,
    BREAK_WAIT,
    BREAK_WRITE,
    BREAK_RETURN,
    BREAK_SEGMENT,
    AHEAD_SEGMENT,
    AHEAD_FORWARD,
    BREAK_DONE,
    QUERY_ANSWER
  } break_e;

  break_e            state_q;
  logic [NODE_W-1:0] node_q;
  logic [NODE_W-1:0] position_q;
  logic [NODE_W-1:0] first_q;
  logic [NODE_W-1:0] last_q;
  logic              forward_q;
  logic              quiet_q;
  logic [31:0]       path_q;
  logic [EntryW-1:0] entry_q;

  // A query walks the table without writing it: from P up to node k, then
  // from S down to node k+1, because the entries hold the path of the copy
  // that reaches each node now, which in reversed mode is S for every node.
  function automatic logic [31:0] whole_ns(input logic [31:0] fine);
    return (fine + 32'h80) >> 8;
  endfunction

  assign access_read = state_q == BREAK_READ;
  assign access_index = IndexW'(node_q - 1'b1);
  assign access_write = state_q == BREAK_WRITE && !quiet_q && node_q >= first_q && node_q <= last_q;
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
      first_q <= '0;
      last_q <= '0;
      forward_q <= 1'b0;
      quiet_q <= 1'b0;
      path_q <= '0;
      entry_q <= '0;
      answer <= '0;
    end else begin
      case (state_q)
        BREAK_IDLE: begin
          if (query_valid) begin
            position_q <= query_position;
            answer <= '0;
            quiet_q <= 1'b1;
            forward_q <= query_position != '0;
            node_q <= query_position != '0 ? NODE_W'(1) : node_count;
            path_q <= query_position != '0 ? '0 : last_segment;
            state_q <= query_position != '0 || query_position < node_count ? BREAK_READ :
                QUERY_ANSWER;
          end else if (start && forward) begin
            first_q <= write_first;
            last_q <= write_last;
            node_q <= NODE_W'(1);
            position_q <= position;
            forward_q <= 1'b1;
            quiet_q <= 1'b0;
            path_q <= '0;
            state_q <= position != '0 ? BREAK_READ : BREAK_DONE;
          end else if (start) begin
            first_q <= write_first;
            last_q <= write_last;
            node_q <= node_count;
            position_q <= position;
            forward_q <= 1'b0;
            quiet_q <= 1'b0;
            path_q <= last_segment;
            state_q <= position < node_count ? BREAK_READ : BREAK_DONE;
          end
        end
        BREAK_READ: state_q <= BREAK_WAIT;
        BREAK_WAIT: begin
          entry_q <= access_data;
          state_q <= forward_q ? AHEAD_SEGMENT : BREAK_WRITE;
        end
        AHEAD_SEGMENT: begin
          path_q <= path_q + entry_q[159:128];
          state_q <= BREAK_WRITE;
        end
        AHEAD_FORWARD: begin
          path_q <= path_q + entry_q[95:64];
          node_q <= node_q + 1'b1;
          state_q <= node_q == position_q ? BREAK_DONE : BREAK_READ;
          // a query goes on from S once it has node k from P
          if (node_q == position_q && quiet_q) begin
            forward_q <= 1'b0;
            node_q <= node_count;
            path_q <= last_segment;
            state_q <= position_q < node_count ? BREAK_READ : QUERY_ANSWER;
          end
        end
        BREAK_WRITE: begin
          state_q <= forward_q ? AHEAD_FORWARD : BREAK_RETURN;
          if (quiet_q && forward_q && node_q == position_q) begin
            answer.s_p <= whole_ns(path_q);
            answer.f_k <= whole_ns(entry_q[95:64]);
          end
          if (quiet_q && !forward_q && node_q == position_q + 1'b1) begin
            answer.s_s <= whole_ns(path_q);
            answer.r_k1 <= whole_ns(entry_q[127:96]);
          end
        end
        BREAK_RETURN: begin
          path_q <= path_q + entry_q[127:96];
          state_q <= BREAK_SEGMENT;
        end
        BREAK_SEGMENT: begin
          path_q <= path_q + entry_q[159:128];
          node_q <= node_q - 1'b1;
          state_q <= node_q - 1'b1 == position_q ? (quiet_q ? QUERY_ANSWER : BREAK_DONE) :
              BREAK_READ;
        end
        BREAK_DONE: state_q <= BREAK_IDLE;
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
                   (state_q == BREAK_READ || access_write) && !forward_q |->
                   node_q > position_q && node_q != '0)
  else $error("bdc_dc_engine_break: node before the break rewritten");

  assert property (@(posedge clk) disable iff (!rst_n)
                   (state_q == BREAK_READ || access_write) && forward_q |->
                   node_q <= position_q && node_q != '0)
  else $error("bdc_dc_engine_break: node past the break given its path from P");
`endif

endmodule
