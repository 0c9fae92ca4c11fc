module bdc_tx_mux_gate (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic [ bdc_pkg::NS_W-1:0] now_ns,
    // steady time and the shift of the present epoch into it
    input  logic [              31:0] steady_ns,
    input  logic [              31:0] shift,
    input  logic                      shift_valid,
    input  logic [              31:0] guard_ns,
    input  logic                      tx_domain_ready,
    // cyclic launch taken by the mux
    input  logic                      launch_start,
    // a cyclic start decided for this cycle, which no commit may meet
    input  logic                      launch_armed,
    // low half of the launch time
    input  logic [              31:0] launch_ns,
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

  // The busy-until time is kept in steady time, so a step or load neither
  // moves it nor is seen by it. It is held only while it lies less than 2^30
  // ns behind the steady time, and is then dropped as passed, so it never
  // wraps into the future.
  localparam logic [1:0] LongPassed = 2'b10;

  logic [         31:0] busy_q;
  logic                 busy_live_q;
  logic [          1:0] busy_left;
  logic [          1:0] busy_left_q;
  logic                 busy_checked_q;
  logic [          3:0] update_stage_q;
  logic                 update_start;
  logic [         31:0] update_base;
  logic [    LEN_W-1:0] update_bytes;
  logic [         31:0] update_base_q;
  logic [         31:0] update_shift_q;
  logic                 update_estimate_q;
  logic [WireWidth-1:0] update_wire_q;
  logic [         31:0] update_steady_q;
  logic                 update_behind;
  logic                 update_behind_q;
  logic                 update_live_q;
  logic [         31:0] update_from_q;
  logic                 shift_before_valid_q;
  logic [         31:0] shift_before_q;
  logic                 steady_started_q;

  // Every cyclic launch of the ring counts on this port, sent or not, so the
  // gate never releases a frame into a launch the other mode would use. A
  // commit waits until the steady time runs after reset.
  assign updating = update_stage_q != '0;
  assign gate_commit_ready = !updating && !commit_held && !launch_armed && steady_started_q;
  assign update_start = launch_start || (gate_commit_valid && gate_commit_ready);
  assign update_base = launch_start ? launch_ns : now_ns[31:0];
  assign update_bytes = launch_start ? launch_bytes : gate_commit_bytes;

  // A launch was decided a cycle ahead on a count of that cycle's epoch, so it
  // takes the shift of that cycle. A commit in the cycles after a step, when
  // no shift is valid, is based on the steady time plus one transmit slot,
  // which lies after the present instant.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_before_valid_q <= 1'b0;
      shift_before_q <= '0;
      steady_started_q <= 1'b0;
    end else begin
      shift_before_valid_q <= shift_valid;
      shift_before_q <= shift;
      steady_started_q <= steady_started_q || shift_valid;
    end
  end

  assign busy_left = 2'((busy_q - steady_ns) >> 30);
  assign update_behind = 1'((busy_q - update_steady_q) >> 31);

  // base to steady time, then max of busy and base, then the wire time added
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      busy_live_q <= 1'b0;
      busy_left_q <= '0;
      busy_checked_q <= 1'b0;
      update_stage_q <= '0;
      update_base_q <= '0;
      update_shift_q <= '0;
      update_estimate_q <= 1'b0;
      update_wire_q <= '0;
      update_steady_q <= '0;
      update_behind_q <= 1'b0;
      update_live_q <= 1'b0;
      update_from_q <= '0;
    end else begin
      update_stage_q <= {update_stage_q[2:0], update_start};
      if (update_start) begin
        update_base_q <= update_base;
        update_shift_q <= launch_start ? shift_before_q : shift;
        update_estimate_q <= launch_start ? !shift_before_valid_q : !shift_valid;
        update_wire_q <= wire_ns(update_bytes);
      end
      if (update_stage_q[0]) begin
        update_steady_q <= update_estimate_q ? steady_ns + CommitMarginNs :
            update_base_q + update_shift_q;
      end
      if (update_stage_q[1]) begin
        update_behind_q <= update_behind;
        update_live_q   <= busy_live_q;
      end
      if (update_stage_q[2]) begin
        update_from_q <= (update_live_q && !update_behind_q) ? busy_q : update_steady_q;
      end

      // the distance is taken from the busy time held in the cycle before
      busy_left_q <= busy_left;
      busy_checked_q <= !update_stage_q[3];
      if (update_stage_q[3]) begin
        busy_q <= update_from_q + 32'(update_wire_q);
        busy_live_q <= 1'b1;
      end else if (busy_checked_q && busy_left_q == LongPassed) begin
        busy_live_q <= 1'b0;
      end
    end
  end

  // acyclic gate

  // The times are taken relative to now in system time, so each stage holds
  // one 32-bit add. The busy time goes back to the present epoch with its
  // shift, and no decision is made without one. A decision made while the
  // busy time is being updated is refused.
  logic                 g1_valid_q;
  logic [    LEN_W-1:0] g1_bytes_q;
  logic [     NS_W-1:0] g1_now_q;
  logic                 g1_next_valid_q;
  logic [     NS_W-1:0] g1_next_q;
  logic [         31:0] g1_busy_q;
  logic                 g1_busy_live_q;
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
  logic [         31:0] g2_busy_low_q;
  logic                 g2_busy_live_q;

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

  assign next_high = g2_next_low_q[32] ? g2_next_high_borrow_q : g2_next_high_q;

  // busy time ahead of now, a time already passed as zero
  logic [31:0] busy_ahead;

  assign busy_ahead = (g2_busy_live_q && !g2_busy_low_q[31]) ? g2_busy_low_q : '0;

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
      g1_busy_live_q <= 1'b0;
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
      g2_busy_live_q <= 1'b0;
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
      g1_next_valid_q <= next_launch_valid && tx_domain_ready && shift_valid;
      g1_next_q <= next_launch_ns;
      g1_busy_q <= 32'(split_difference(busy_q, shift));
      g1_busy_live_q <= busy_live_q;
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
      g2_busy_low_q <= g1_busy_q - g1_now_q[31:0];
      g2_busy_live_q <= g1_busy_live_q;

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
      g4_room_q <= split_difference(g3_next_q, g3_guard_q);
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

  // a launch starts on a count of the present epoch, long after a step
  assert property (@(posedge clk) disable iff (!rst_n) launch_start |-> shift_before_valid_q)
  else $error("bdc_tx_mux_gate: cyclic start without the shift of its epoch");

  // a held busy time lies within a frame and a launch lead of the time
  assert property (@(posedge clk) disable iff (!rst_n)
                   busy_live_q && busy_checked_q |-> busy_left_q != 2'b01)
  else $error("bdc_tx_mux_gate: busy time too far ahead");
`endif

endmodule
