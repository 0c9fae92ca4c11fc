module bdc_dc_engine_update #(
    parameter type path_event_t = bdc_pkg::bdc_path_event_t,
    parameter type hold_answer_t = bdc_pkg::bdc_hold_answer_t,
    parameter type update_t = bdc_pkg::bdc_dc_update_t
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 broken,
    input  logic                                 reversed,
    input  logic                                 reference_ring,
    input  logic                 [bdc_pkg::NODE_W-1:0] node_count,
    // path events and the answers to their HOLD requests
    input  logic                                 path_valid,
    input  path_event_t                          path_event,
    output logic                                 hold_answer_valid,
    output hold_answer_t                         hold_answer,
    // the sequence and its frames
    input  logic                                 engine_running,
    input  logic                                 measuring,
    input  logic                                 fallback,
    input  logic                                 table_idle,
    input  logic                                 query_issued,
    input  logic                                 start_request,
    input  logic                                 start_ok,
    input  logic                                 frames_idle,
    input  logic                                 jobs_done,
    input  logic                                 frame_failed,
    input  logic                                 break_done,
    // results of a measurement and of a healing
    input  logic                                 done_event,
    input  logic                                 failed,
    input  logic                                 done,
    input  logic                                 path_change,
    input  logic                                 heal_retry,
    input  logic                                 heal_broken,
    input  logic                                 heal_start,
    input  logic                                 fallback_end,
    input  logic                                 fallback_release,
    input  update_t                              release_update,
    // updates
    output logic                                 update_begin,
    output logic                                 rewrite_fail,
    output logic                                 rewrite_q,
    output logic                                 rewrite_jobs_q,
    output logic                                 rewrite_hold,
    output logic                                 pending_q,
    output update_t                              pending_update_q,
    // held nodes on the near side of a break that ended a healing
    output logic                                 near_start,
    output logic                 [bdc_pkg::NODE_W-1:0] near_first,
    output logic                 [bdc_pkg::NODE_W-1:0] near_last,
    output logic                 [bdc_pkg::NODE_W-1:0] near_position,
    output logic                                 near_from_s,
    // healing
    output logic                                 heal_armed_q,
    output logic                                 heal_reversed_q,
    output logic                 [bdc_pkg::NODE_W-1:0] heal_position_q,
    output logic                 [               1:0] attempt_q,
    // paths in place, by the copy that reaches the nodes
    output logic                                 p_paths_q,
    output logic                                 paths_written_q,
    output logic                                 source_written_q,
    output logic                                 from_reversed_q,
    output logic                                 position_known_q,
    output logic                 [bdc_pkg::NODE_W-1:0] position_q
);

  import bdc_pkg::*;

  bdc_dc_update_e    update_kind_q;
  logic              update_forward_q;
  logic [NODE_W-1:0] update_position_q;
  logic [NODE_W-1:0] update_first_q;
  logic [NODE_W-1:0] update_last_q;
  logic              update_port_q;
  logic              update_hold_first_q;
  logic              update_end;
  logic              last_reversed_q;
  logic              heal_left_q;
  logic              heal_hold_q;
  logic [1:0]        hold_tries_q;
  logic [1:0]        release_tries_q;
  logic              break_near;
  logic              break_waiting;
  logic              closed_start;

  // HOLD requests of the redundancy manager
  logic                 hold_event;
  logic                 hold_owed_q;
  logic [HOLD_ID_W-1:0] hold_owed_id_q;
  logic                 rewrite_current_q;
  logic                 hold_in_hand;
  logic                 hold_finish;
  logic                 hold_answer_due;

  assign rewrite_hold = update_kind_q == UPDATE_HOLD;

  // Path events ask for updates. The walk starts before any frame, and no
  // frame of an update is in flight while the register window reads, so the
  // table's users never meet.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rewrite_q <= 1'b0;
      rewrite_jobs_q <= 1'b0;
      update_kind_q <= UPDATE_BREAK;
      update_forward_q <= 1'b0;
      update_position_q <= '0;
      update_first_q <= '0;
      update_last_q <= '0;
      update_port_q <= 1'b0;
      update_hold_first_q <= 1'b0;
      pending_q <= 1'b0;
      pending_update_q <= '0;
      paths_written_q <= 1'b0;
      p_paths_q <= 1'b1;
      source_written_q <= 1'b0;
      from_reversed_q <= 1'b0;
      last_reversed_q <= 1'b0;
      position_known_q <= 1'b0;
      position_q <= '0;
      heal_armed_q <= 1'b0;
      heal_reversed_q <= 1'b0;
      heal_position_q <= '0;
      heal_left_q <= 1'b0;
      heal_hold_q <= 1'b0;
      hold_tries_q <= '0;
      release_tries_q <= '0;
      attempt_q <= '0;
    end else begin
      if (!broken) begin
        last_reversed_q <= reversed;
      end

      if (update_begin) begin
        pending_q <= 1'b0;
        rewrite_q <= 1'b1;
        rewrite_jobs_q <= !pending_update_q.walk;
        update_kind_q <= pending_update_q.kind;
        update_forward_q <= pending_update_q.forward;
        update_position_q <= pending_update_q.position;
        update_first_q <= pending_update_q.first;
        update_last_q <= pending_update_q.last;
        update_port_q <= pending_update_q.port;
        update_hold_first_q <= pending_update_q.hold_first;
      end
      if (break_done && rewrite_q) begin
        rewrite_jobs_q <= 1'b1;
      end

      if (update_end) begin
        rewrite_q <= 1'b0;
        rewrite_jobs_q <= 1'b0;
        case (update_kind_q)
          UPDATE_BREAK: begin
            if (update_forward_q) begin
              p_paths_q <= 1'b1;
            end else begin
              paths_written_q <= broken;
            end
          end
          UPDATE_RETURN: p_paths_q <= 1'b1;
          default: begin
          end
        endcase
        if (update_kind_q == UPDATE_BREAK && heal_left_q && !break_waiting) begin
          heal_left_q <= 1'b0;
        end
      end
      if (closed_start || start_ok) begin
        heal_left_q <= 1'b0;
      end
      // nodes that a fallback could not read are released with their path
      if (fallback_release) begin
        pending_q <= 1'b1;
        pending_update_q <= release_update;
        release_tries_q <= '0;
      end
      if (rewrite_fail || (rewrite_q && update_kind_q == UPDATE_BREAK && !broken) || start_ok) begin
        rewrite_q <= 1'b0;
        rewrite_jobs_q <= 1'b0;
      end
      // a lost or short HOLD write frame sends the whole range again, up to
      // four times in all
      if (rewrite_fail && update_kind_q == UPDATE_HOLD && rewrite_current_q &&
          hold_tries_q != 2'd3) begin
        hold_tries_q <= hold_tries_q + 1'b1;
        pending_q <= 1'b1;
        pending_update_q <= '0;
        pending_update_q.kind <= UPDATE_HOLD;
        pending_update_q.first <= update_first_q;
        pending_update_q.last <= update_last_q;
        pending_update_q.port <= update_port_q;
      end
      // The release is written again in the same way, unless another update
      // already waits, because that one rewrites or holds these nodes too.
      if (rewrite_fail && update_kind_q == UPDATE_FALLBACK && !pending_q &&
          release_tries_q != 2'd3) begin
        release_tries_q <= release_tries_q + 1'b1;
        pending_q <= 1'b1;
        pending_update_q <= '0;
        pending_update_q.kind <= UPDATE_FALLBACK;
        pending_update_q.walk <= 1'b1;
        pending_update_q.forward <= update_forward_q;
        pending_update_q.position <= update_position_q;
        pending_update_q.first <= update_first_q;
        pending_update_q.last <= update_last_q;
        pending_update_q.port <= update_port_q;
        pending_update_q.hold_first <= update_hold_first_q;
      end
      if (!broken || start_ok) begin
        paths_written_q <= 1'b0;
      end

      // results of a measurement
      if (done_event && !failed && !path_change) begin
        p_paths_q <= !reversed;
        source_written_q <= reversed;
      end
      if (done_event && path_change && heal_reversed_q && done) begin
        source_written_q <= 1'b1;
      end
      if ((update_end && update_kind_q == UPDATE_FALLBACK || fallback_end) && heal_reversed_q) begin
        source_written_q <= 1'b1;
      end

      // healing attempts
      if (heal_start) begin
        heal_armed_q <= 1'b0;
      end
      if (heal_retry) begin
        heal_armed_q <= 1'b1;
        attempt_q <= attempt_q + 1'b1;
      end
      if (heal_broken) begin
        heal_left_q <= 1'b1;
      end
      if (hold_finish && heal_hold_q) begin
        heal_armed_q <= 1'b1;
      end

      if (path_valid) begin
        case (path_event.kind)
          PATH_BREAK: begin
            // a fallback cut short by the break is finished after its position
            if (fallback) begin
              heal_left_q <= 1'b1;
            end
            from_reversed_q <= last_reversed_q;
            position_known_q <= 1'b0;
            paths_written_q <= 1'b0;
            if (last_reversed_q) begin
              p_paths_q <= 1'b0;
            end
            pending_q <= 1'b0;
            rewrite_q <= 1'b0;
            rewrite_jobs_q <= 1'b0;
            heal_armed_q <= 1'b0;
          end
          PATH_POSITION: begin
            // a moved position ends a near-side fallback, which is taken
            // again from the new position
            if (fallback) begin
              heal_left_q <= 1'b1;
            end
            position_q <= path_event.position;
            position_known_q <= 1'b1;
            paths_written_q <= 1'b0;
            if (engine_running) begin
              pending_q <= 1'b1;
              pending_update_q <= '0;
              pending_update_q.kind <= UPDATE_BREAK;
              pending_update_q.walk <= 1'b1;
              pending_update_q.position <= path_event.position;
              if (from_reversed_q) begin
                pending_update_q.forward <= 1'b1;
                pending_update_q.first <= NODE_W'(1);
                pending_update_q.last <= path_event.position;
              end else begin
                pending_update_q.first <= path_event.position + 1'b1;
                pending_update_q.last <= node_count;
                pending_update_q.port <= 1'b1;
                pending_update_q.hold_first <= reference_ring && path_event.position == '0;
              end
            end
          end
          PATH_CLOSED: paths_written_q <= 1'b0;
          PATH_HEAL_NORMAL, PATH_HEAL_REVERSED: begin
            heal_reversed_q <= path_event.kind == PATH_HEAL_REVERSED;
            heal_position_q <= path_event.position;
            heal_left_q <= 1'b0;
            heal_hold_q <= 1'b1;
            hold_tries_q <= '0;
            attempt_q <= '0;
            if (path_event.kind == PATH_HEAL_REVERSED) begin
              source_written_q <= path_event.position == '0 && paths_written_q;
            end
            pending_q <= 1'b1;
            pending_update_q <= '0;
            pending_update_q.kind <= UPDATE_HOLD;
            pending_update_q.first <= path_event.kind == PATH_HEAL_REVERSED ? NODE_W'(1) :
                path_event.position + 1'b1;
            pending_update_q.last <= path_event.kind == PATH_HEAL_REVERSED ?
                path_event.position : node_count;
            pending_update_q.port <= path_event.kind == PATH_HEAL_NORMAL;
          end
          PATH_RETURN_PREPARE: begin
            heal_hold_q <= 1'b0;
            hold_tries_q <= '0;
            pending_q <= 1'b1;
            pending_update_q <= '0;
            pending_update_q.kind <= UPDATE_HOLD;
            pending_update_q.first <= NODE_W'(1);
            pending_update_q.last <= node_count;
            pending_update_q.port <= 1'b1;
          end
          PATH_RETURN_DONE: begin
            p_paths_q <= 1'b0;
            pending_q <= 1'b1;
            pending_update_q <= '0;
            pending_update_q.kind <= UPDATE_RETURN;
            pending_update_q.walk <= 1'b1;
            pending_update_q.forward <= 1'b1;
            pending_update_q.position <= node_count;
            pending_update_q.first <= NODE_W'(1);
            pending_update_q.last <= node_count;
          end
          default: begin
          end
        endcase
      end
    end
  end

  // HOLD requests and their answers. Every request is answered once: OK when
  // its writes have returned, not OK when they failed four times, or when a
  // break, a START, another update or a newer request took their place.

  assign hold_event = path_valid &&
      path_event.kind inside {PATH_HEAL_NORMAL, PATH_HEAL_REVERSED, PATH_RETURN_PREPARE};
  assign hold_in_hand = (pending_q && pending_update_q.kind == UPDATE_HOLD) ||
      (rewrite_q && update_kind_q == UPDATE_HOLD && rewrite_current_q);
  assign hold_finish = update_end && update_kind_q == UPDATE_HOLD && rewrite_current_q;
  assign hold_answer_due = hold_owed_q && (hold_finish || !hold_in_hand || hold_event);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_owed_q <= 1'b0;
      hold_owed_id_q <= '0;
      rewrite_current_q <= 1'b0;
      hold_answer_valid <= 1'b0;
      hold_answer <= '0;
    end else begin
      hold_answer_valid <= hold_answer_due;
      if (hold_answer_due) begin
        hold_answer.id <= hold_owed_id_q;
        hold_answer.ok <= hold_finish;
        hold_owed_q <= 1'b0;
      end
      if (update_begin) begin
        rewrite_current_q <= pending_update_q.kind == UPDATE_HOLD;
      end
      if (hold_event) begin
        hold_owed_q <= 1'b1;
        hold_owed_id_q <= path_event.hold_id;
        rewrite_current_q <= 1'b0;
      end
    end
  end

  assign update_begin = pending_q && !rewrite_q && !measuring && !fallback && frames_idle &&
      !query_issued && table_idle && !start_request;
  assign update_end = rewrite_q && rewrite_jobs_q && jobs_done && frames_idle && !rewrite_fail;
  assign rewrite_fail = rewrite_q && frame_failed;

  // Held nodes on the near side of a new break wait for its writes, and for
  // those of a newer position. A break found closed before its writes leaves
  // every held node to a fallback in normal mode, with its path from P.
  assign break_waiting = (pending_q && pending_update_q.kind == UPDATE_BREAK) ||
      (path_valid && path_event.kind == PATH_POSITION);
  assign break_near = update_end && update_kind_q == UPDATE_BREAK && heal_left_q &&
      !break_waiting &&
      (heal_reversed_q ? update_position_q < heal_position_q :
                         update_position_q > heal_position_q);
  assign closed_start = heal_left_q && !broken && !reversed && engine_running && !rewrite_q &&
      !pending_q && !measuring && !fallback && frames_idle && !start_request;
  assign near_start = break_near || closed_start;
  assign near_from_s = heal_reversed_q && !closed_start;
  assign near_position = closed_start ? node_count : update_position_q;
  always_comb begin
    near_first = heal_reversed_q ? update_position_q + 1'b1 : heal_position_q + 1'b1;
    near_last = heal_reversed_q ? heal_position_q : update_position_q;
    if (closed_start) begin
      near_first = heal_reversed_q ? NODE_W'(1) : heal_position_q + 1'b1;
      near_last = heal_reversed_q ? heal_position_q : node_count;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {path_valid, broken, reversed, measuring, fallback, start_ok, frame_failed, break_done,
       heal_retry, heal_broken, heal_start, fallback_release}
  ))
  else $error("bdc_dc_engine_update: unknown control input");

  assert property (@(posedge clk) disable iff (!rst_n)
                   hold_answer_valid |-> $past(hold_owed_q) && hold_answer.id == $past(hold_owed_id_q))
  else $error("bdc_dc_engine_update: HOLD answer without its request");

  assert property (@(posedge clk) disable iff (!rst_n) hold_event && hold_owed_q |=> hold_answer_valid)
  else $error("bdc_dc_engine_update: HOLD request replaced without an answer");

  assert property (@(posedge clk) disable iff (!rst_n) update_begin |-> !rewrite_q && pending_q)
  else $error("bdc_dc_engine_update: update begun while another runs");

  assert property (@(posedge clk) disable iff (!rst_n) near_start |-> !measuring && !fallback)
  else $error("bdc_dc_engine_update: near-side fallback during a measurement");
`endif

endmodule
