module bdc_tx_mux_gate (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic [ bdc_pkg::NS_W-1:0] now_ns,
    input  logic [              31:0] guard_ns,
    input  logic                      tx_domain_ready,
    // cyclic launch taken by the mux
    input  logic                      launch_start,
    // a cyclic start decided for this cycle, which no commit may meet
    input  logic                      launch_armed,
    input  logic [ bdc_pkg::NS_W-1:0] launch_ns,
    input  logic [bdc_pkg::LEN_W-1:0] launch_bytes,
    // a committed frame not yet started holds the next commit
    input  logic                      commit_held,
    // the busy-until time is being updated
    output logic                      updating,
    // an open answer is being given or held, so no cyclic start may be decided
    output logic                      hold_launch,
    input  logic                      next_launch_valid,
    input  logic [ bdc_pkg::NS_W-1:0] next_launch_ns,
    input  logic                      gate_req_valid,
    input  logic [bdc_pkg::LEN_W-1:0] gate_req_bytes,
    output logic                      gate_rsp_valid,
    output logic                      gate_rsp_open,
    output logic                      room_valid,
    output logic [              31:0] room_ns,
    input  logic                      gate_commit_valid,
    output logic                      gate_commit_ready,
    input  logic [bdc_pkg::LEN_W-1:0] gate_commit_bytes
);

  import bdc_pkg::*;

  localparam int unsigned WireWidth = 19;
  // The commit comes two cycles after the answer, so a frame on an idle port
  // is taken to start one transmit slot after the time sampled with the
  // request. The slot covers the two cycles (4.17 ns) and the start on the
  // wire that they can push to the next slot.
  localparam logic [31:0] CommitMarginNs = 32'd8;

  // wire time of a frame, padded, with FCS, preamble and gap
  function automatic logic [WireWidth-1:0] wire_ns(input logic [LEN_W-1:0] bytes);
    logic [LEN_W-1:0] padded;
    padded = (bytes < LEN_W'(MIN_FRAME_BYTES)) ? LEN_W'(MIN_FRAME_BYTES) : bytes;
    return {padded + LEN_W'(FCS_BYTES + PREAMBLE_BYTES + IFG_BYTES), 3'b000};
  endfunction

  // busy-until time

  logic [     NS_W-1:0] busy_q;
  logic [          3:0] update_stage_q;
  logic                 update_start;
  logic [     NS_W-1:0] update_base;
  logic [    LEN_W-1:0] update_bytes;
  logic [     NS_W-1:0] update_base_q;
  logic [WireWidth-1:0] update_wire_q;
  logic                 busy_high_greater_q;
  logic                 busy_high_equal_q;
  logic                 busy_low_not_less_q;
  logic [     NS_W-1:0] update_from_q;
  logic [         32:0] update_low_q;

  // Every cyclic launch of the ring counts on this port, sent or not, so the
  // gate never releases a frame into a launch the other mode would use.
  assign updating = update_stage_q != '0;
  assign gate_commit_ready = !updating && !commit_held && !launch_armed;
  assign update_start = launch_start || (gate_commit_valid && gate_commit_ready);
  assign update_base = launch_start ? launch_ns : now_ns;
  assign update_bytes = launch_start ? launch_bytes : gate_commit_bytes;

  // max of busy and base, then the wire time added a half at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      update_stage_q <= '0;
      update_base_q <= '0;
      update_wire_q <= '0;
      busy_high_greater_q <= 1'b0;
      busy_high_equal_q <= 1'b0;
      busy_low_not_less_q <= 1'b0;
      update_from_q <= '0;
      update_low_q <= '0;
    end else begin
      update_stage_q <= {update_stage_q[2:0], update_start};
      if (update_start) begin
        update_base_q <= update_base;
        update_wire_q <= wire_ns(update_bytes);
      end
      if (update_stage_q[0]) begin
        busy_high_greater_q <= busy_q[NS_W-1:32] > update_base_q[NS_W-1:32];
        busy_high_equal_q   <= busy_q[NS_W-1:32] == update_base_q[NS_W-1:32];
        busy_low_not_less_q <= busy_q[31:0] >= update_base_q[31:0];
      end
      if (update_stage_q[1]) begin
        update_from_q <= (busy_high_greater_q || (busy_high_equal_q && busy_low_not_less_q)) ?
            busy_q : update_base_q;
      end
      if (update_stage_q[2]) begin
        update_low_q <= {1'b0, update_from_q[31:0]} + 33'(update_wire_q);
      end
      if (update_stage_q[3]) begin
        busy_q <= {update_from_q[NS_W-1:32] + 32'(update_low_q[32]), update_low_q[31:0]};
      end
    end
  end

  // acyclic gate

  // The times are taken relative to now, so each stage holds one 32-bit
  // add. A decision made while the busy time is being updated is refused.
  logic                 g1_valid_q;
  logic [    LEN_W-1:0] g1_bytes_q;
  logic [     NS_W-1:0] g1_now_q;
  logic                 g1_next_valid_q;
  logic [     NS_W-1:0] g1_next_q;
  logic [     NS_W-1:0] g1_busy_q;
  logic [         31:0] g1_guard_q;
  logic                 g1_updating_q;

  logic                 g2_valid_q;
  logic                 g2_next_valid_q;
  logic                 g2_updating_q;
  logic [WireWidth-1:0] g2_wire_q;
  logic [         31:0] g2_guard_q;
  logic [         32:0] g2_next_low_q;
  logic [         31:0] g2_next_high_q;
  logic [         31:0] g2_next_high_borrow_q;
  logic [         32:0] g2_busy_low_q;
  logic [         31:0] g2_busy_high_q;
  logic [         31:0] g2_busy_high_borrow_q;

  logic                 g3_valid_q;
  logic                 g3_next_valid_q;
  logic                 g3_updating_q;
  logic [WireWidth-1:0] g3_wire_q;
  logic [         31:0] g3_guard_q;
  logic [         31:0] g3_next_q;
  logic [         31:0] g3_busy_q;

  logic                 g4_valid_q;
  logic                 g4_allowed_q;
  logic [         32:0] g4_end_q;
  logic [         32:0] g4_room_q;
  logic [         31:0] g4_busy_q;
  logic                 open_next;
  logic                 open_held_q;

  logic [         31:0] next_high;
  logic [         31:0] busy_high;

  assign next_high = g2_next_low_q[32] ? g2_next_high_borrow_q : g2_next_high_q;
  assign busy_high = g2_busy_low_q[32] ? g2_busy_high_borrow_q : g2_busy_high_q;

  // busy time ahead of now, saturated to 32 bits, a time already passed as zero
  logic [31:0] busy_ahead;

  always_comb begin
    if (busy_high == '0) begin
      busy_ahead = g2_busy_low_q[31:0];
    end else begin
      busy_ahead = busy_high[31] ? '0 : '1;
    end
  end

  // An open answer is a promise that a commit two cycles later is taken on the
  // same busy time. It is therefore given only while no update or commit is
  // under way, and no cyclic start is decided while it is being given or held.
  assign open_next = g4_valid_q && g4_allowed_q && !g4_room_q[32] && g4_end_q <= g4_room_q &&
      !updating && !update_start && !commit_held;
  assign hold_launch = open_next || (gate_rsp_valid && gate_rsp_open) || open_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g1_valid_q <= 1'b0;
      g1_bytes_q <= '0;
      g1_now_q <= '0;
      g1_next_valid_q <= 1'b0;
      g1_next_q <= '0;
      g1_busy_q <= '0;
      g1_guard_q <= '0;
      g1_updating_q <= 1'b0;
      g2_valid_q <= 1'b0;
      g2_next_valid_q <= 1'b0;
      g2_updating_q <= 1'b0;
      g2_wire_q <= '0;
      g2_guard_q <= '0;
      g2_next_low_q <= '0;
      g2_next_high_q <= '0;
      g2_next_high_borrow_q <= '0;
      g2_busy_low_q <= '0;
      g2_busy_high_q <= '0;
      g2_busy_high_borrow_q <= '0;
      g3_valid_q <= 1'b0;
      g3_next_valid_q <= 1'b0;
      g3_updating_q <= 1'b0;
      g3_wire_q <= '0;
      g3_guard_q <= '0;
      g3_next_q <= '0;
      g3_busy_q <= '0;
      g4_valid_q <= 1'b0;
      g4_allowed_q <= 1'b0;
      g4_end_q <= '0;
      g4_room_q <= '0;
      g4_busy_q <= '0;
      room_valid <= 1'b0;
      room_ns <= '0;
      gate_rsp_valid <= 1'b0;
      gate_rsp_open <= 1'b0;
      open_held_q <= 1'b0;
    end else begin
      // sample
      g1_valid_q <= gate_req_valid;
      g1_bytes_q <= gate_req_bytes;
      g1_now_q <= now_ns;
      // acyclic frames wait at a gate held shut while the transmitter is in reset
      g1_next_valid_q <= next_launch_valid && tx_domain_ready;
      g1_next_q <= next_launch_ns;
      g1_busy_q <= busy_q;
      g1_guard_q <= guard_ns;
      g1_updating_q <= updating || update_start;

      // differences from now, both borrows prepared
      g2_valid_q <= g1_valid_q;
      g2_next_valid_q <= g1_next_valid_q;
      g2_updating_q <= g1_updating_q;
      g2_wire_q <= wire_ns(g1_bytes_q);
      g2_guard_q <= g1_guard_q;
      g2_next_low_q <= {1'b0, g1_next_q[31:0]} - {1'b0, g1_now_q[31:0]};
      g2_next_high_q <= g1_next_q[NS_W-1:32] - g1_now_q[NS_W-1:32];
      g2_next_high_borrow_q <= g1_next_q[NS_W-1:32] + ~g1_now_q[NS_W-1:32];
      g2_busy_low_q <= {1'b0, g1_busy_q[31:0]} - {1'b0, g1_now_q[31:0]};
      g2_busy_high_q <= g1_busy_q[NS_W-1:32] - g1_now_q[NS_W-1:32];
      g2_busy_high_borrow_q <= g1_busy_q[NS_W-1:32] + ~g1_now_q[NS_W-1:32];

      // saturate to 32 bits, a time already passed counts as zero
      g3_valid_q <= g2_valid_q;
      g3_next_valid_q <= g2_next_valid_q;
      g3_updating_q <= g2_updating_q;
      g3_wire_q <= g2_wire_q;
      g3_guard_q <= g2_guard_q;
      if (next_high == '0) begin
        g3_next_q <= g2_next_low_q[31:0];
      end else begin
        g3_next_q <= next_high[31] ? '0 : '1;
      end
      g3_busy_q <= busy_ahead < CommitMarginNs ? CommitMarginNs : busy_ahead;

      // predicted end and room before the guard band
      g4_valid_q <= g3_valid_q;
      g4_allowed_q <= g3_next_valid_q && !g3_updating_q;
      g4_end_q <= {1'b0, g3_busy_q} + 33'(g3_wire_q);
      g4_room_q <= {1'b0, g3_next_q} - {1'b0, g3_guard_q};
      g4_busy_q <= g3_busy_q;

      // the room is sampled every cycle, whether or not a frame is asked for
      room_valid <= g4_allowed_q && !g4_room_q[32] && g4_room_q[31:0] > g4_busy_q;
      room_ns <= g4_room_q[31:0] - g4_busy_q;

      gate_rsp_valid <= g4_valid_q;
      gate_rsp_open <= open_next;
      open_held_q <= gate_rsp_valid && gate_rsp_open;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {launch_start, commit_held, gate_req_valid, gate_commit_valid}
  ))
  else $error("bdc_tx_mux_gate: unknown control input");

  assert property (@(posedge clk) disable iff (!rst_n) update_start |-> !updating)
  else $error("bdc_tx_mux_gate: busy time updates overlap");

  // the promise holds for a source that commits only two cycles after the answer
  assert property (@(posedge clk) disable iff (!rst_n)
                   gate_rsp_valid && gate_rsp_open && !gate_commit_valid ##1 !gate_commit_valid
                   |=> gate_commit_ready)
  else $error("bdc_tx_mux_gate: commit refused after an open answer");

  assert property (@(posedge clk) disable iff (!rst_n) launch_start |-> launch_armed)
  else $error("bdc_tx_mux_gate: cyclic start not decided a cycle ahead");
`endif

endmodule
