module bdc_redundancy #(
    parameter type ctrl_t = bdc_pkg::bdc_red_ctrl_t,
    parameter type status_t = bdc_pkg::bdc_red_status_t,
    parameter type state_t = bdc_pkg::bdc_red_state_t,
    parameter type event_t = bdc_pkg::bdc_event_t,
    parameter type seen_t = bdc_pkg::bdc_copy_seen_t,
    parameter type arrival_t = bdc_pkg::bdc_arrival_t,
    parameter type path_event_t = bdc_pkg::bdc_path_event_t,
    parameter type heal_times_t = bdc_pkg::bdc_heal_times_t,
    parameter type sys_dg_t = bdc_pkg::bdc_sys_dg_t,
    parameter type word_t = bdc_pkg::bdc_word_t,
    parameter type dc_return_t = bdc_pkg::bdc_dc_return_t,
    parameter type hold_answer_t = bdc_pkg::bdc_hold_answer_t,
    parameter int unsigned EVENT_INPUTS = 4
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // ring settings
    input  logic                                enable,
    input  logic         [ bdc_pkg::NODE_W-1:0] node_count,
    input  logic         [   bdc_pkg::NS_W-1:0] now_ns,
    input  logic         [bdc_pkg::EPOCH_W-1:0] epoch,
    input  logic         [                31:0] fast_cycle_ns,
    input  logic         [                15:0] slow_multiple,
    input  logic         [                15:0] ref_address,
    // registers
    input  ctrl_t                               ctrl,
    output status_t                             status,
    // mode and ports, to the ring's units
    output state_t                              state,
    // effective link of P and S
    input  logic         [ bdc_pkg::COPIES-1:0] link,
    // break events of the receive buffers, return processor and tracker
    input  logic         [    EVENT_INPUTS-1:0] event_valid,
    input  event_t                              event_record        [   EVENT_INPUTS],
    // every accepted copy; its tag and completion are not needed here
    input  logic                                seen_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  seen_t                               seen,
    /* verilator lint_on UNUSEDSIGNAL */
    // copies stored by the receive buffers of P and S, as they arrive; only
    // the copy bit, hop count and F are needed
    input  logic                                arrival_valid       [bdc_pkg::COPIES],
    /* verilator lint_off UNUSEDSIGNAL */
    input  arrival_t                            arrival             [bdc_pkg::COPIES],
    /* verilator lint_on UNUSEDSIGNAL */
    // launch time of every slot 0 frame, which is its fast-cycle boundary
    input  logic                                boundary_valid,
    input  logic         [   bdc_pkg::NS_W-1:0] boundary_ns,
    // launch time of every build request, in launch order; an idle time
    // fits in its low word
    input  logic                                request_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [   bdc_pkg::NS_W-1:0] request_ns,
    /* verilator lint_on UNUSEDSIGNAL */
    // step epoch of every build request, boundaries included
    input  logic         [bdc_pkg::EPOCH_W-1:0] request_epoch,
    // DC engine
    output logic                                path_valid,
    output path_event_t                         path_event,
    input  logic                                dc_hold_answer_valid,
    input  hold_answer_t                        dc_hold_answer,
    // DC_STATUS.DONE; a ring is healed only once it has been measured
    input  logic                                dc_done,
    output logic                                heal_query_valid,
    output logic         [ bdc_pkg::NODE_W-1:0] heal_query_position,
    input  logic                                heal_answer_valid,
    input  heal_times_t                         heal_answer,
    // S launches overtaken at the last return to P: low word of the launch
    // time less from, below span
    output logic                                overtake_valid,
    output logic         [                31:0] overtake_from,
    output logic         [                31:0] overtake_span,
    // datagrams of the system frame
    output logic                                sys_dg_valid,
    input  logic                                sys_dg_ready,
    output sys_dg_t                             sys_dg,
    input  logic                                sys_data_ready,
    output logic         [ bdc_pkg::WORD_W-1:0] sys_data,
    input  logic                                sys_return_valid,
    input  word_t                               sys_return_word,
    input  dc_return_t                          sys_return_info
);

  import bdc_pkg::*;

  localparam int unsigned EventKinds = 7;
  localparam logic [NS_W-1:0] SwitchLead = NS_W'(512);

  // The isolation wait and the settle time are waits, so they are kept in
  // steady time. Boundaries, switch points and launch times stay in system
  // time, because a step moves the grid with it.
  logic [       31:0] steady_ns;
  logic [       31:0] steady_shift;
  // the shift lags a step by three cycles, which is taken as it is
  /* verilator lint_off UNUSEDSIGNAL */
  logic               steady_shift_valid;
  logic [       31:0] steady_now_ns;
  logic [EPOCH_W-1:0] steady_epoch;
  /* verilator lint_on UNUSEDSIGNAL */

  bdc_steady_time u_steady (
      .clk           (clk),
      .rst_n         (rst_n),
      .now_ns        (now_ns[31:0]),
      .epoch         (epoch),
      .steady_ns     (steady_ns),
      .shift         (steady_shift),
      .shift_valid   (steady_shift_valid),
      .now_aligned_ns(steady_now_ns),
      .epoch_aligned (steady_epoch)
  );

  // effective link, edges

  // The first sample after reset sets the link without an edge.
  logic [COPIES-1:0] link_q;
  logic              link_known_q;
  logic [COPIES-1:0] link_fall;
  logic [COPIES-1:0] link_rise;
  logic              enable_q;
  logic              enable_rise;

  assign link_fall   = link_known_q ? link_q & ~link : '0;
  assign link_rise   = link_known_q ? ~link_q & link : '0;
  assign enable_rise = enable && !enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_q <= '0;
      link_known_q <= 1'b0;
      enable_q <= 1'b0;
    end else begin
      link_q <= link;
      link_known_q <= 1'b1;
      enable_q <= enable;
    end
  end

  // events seen

  logic [EventKinds-1:0] kinds_seen;
  logic [EventKinds-1:0] kinds_break;
  logic                  home_copy;
  logic                  short_copy;
  logic                  crossed_copy;
  logic                  open_failed;

  assign home_copy = seen_valid && !seen.forwarded && seen.port == seen.copy;
  assign short_copy = seen_valid && !seen.forwarded && seen.hop < HOP_W'(node_count);
  assign crossed_copy = seen_valid && !seen.forwarded && seen.dual && seen.port != seen.copy &&
      seen.hop == HOP_W'(node_count);

  // Copies of a frame sent on both ports come back partial by design, so
  // only those of single launches count as breaks. A frame built in broken
  // mode goes out on one port alone while the other is closed, and its copy
  // can still come back on that port after a healing, so it never counts.
  // The return processor's own wrong-port and short-hop events are shown but
  // decide nothing.
  always_comb begin
    kinds_seen  = '0;
    kinds_break = '0;
    for (int unsigned i = 0; i < EVENT_INPUTS; i++) begin
      if (event_valid[i]) begin
        kinds_seen[event_record[i].kind] = 1'b1;
        if (event_record[i].kind inside {EVENT_TRUNCATED, EVENT_MISSING, EVENT_WKC_SHORT}) begin
          kinds_break[event_record[i].kind] = 1'b1;
        end
      end
    end
    if (link_fall != '0) begin
      kinds_seen[EVENT_LINK_DOWN]  = 1'b1;
      kinds_break[EVENT_LINK_DOWN] = 1'b1;
    end
    if (link_rise != '0) begin
      kinds_seen[EVENT_LINK_UP] = 1'b1;
    end
    if (home_copy) begin
      kinds_seen[EVENT_WRONG_PORT]  = 1'b1;
      kinds_break[EVENT_WRONG_PORT] = !seen.dual && !seen.broken;
    end
    // A port that did not open at a healing turns the frames back, so it
    // counts as a copy back on its launch port.
    if (open_failed) begin
      kinds_seen[EVENT_WRONG_PORT]  = 1'b1;
      kinds_break[EVENT_WRONG_PORT] = 1'b1;
    end
    if (short_copy) begin
      kinds_seen[EVENT_SHORT_HOP]  = 1'b1;
      kinds_break[EVENT_SHORT_HOP] = !seen.dual && !seen.broken;
    end
  end

  // position from a copy that came home, as its receive buffer stores it

  // A copy can wait in its buffer behind a cut frame until that frame
  // retires, up to the broken-mode timeout, so the position is taken from the
  // arrival reports. The copies the return processor takes count as well,
  // because the copy that shows a break may arrive before the ring is broken.
  // Only one copy is taken a cycle, P's arrival first, and a later copy
  // gives the same position.
  logic [COPIES-1:0] home_arrival;
  logic              home_copy_bit;
  logic [ HOP_W-1:0] home_hop;

  always_comb begin
    for (int unsigned c = 0; c < COPIES; c++) begin
      home_arrival[c] = arrival_valid[c] && arrival[c].tag.copy == 1'(c) && !arrival[c].forwarded;
    end
    if (home_arrival[0]) begin
      home_copy_bit = 1'b0;
      home_hop      = arrival[0].hop;
    end else if (home_arrival[1]) begin
      home_copy_bit = 1'b1;
      home_hop      = arrival[1].hop;
    end else begin
      home_copy_bit = seen.copy;
      home_hop      = seen.hop;
    end
  end

  logic              home_q;
  logic              home_copy_q;
  logic [ HOP_W-1:0] home_hop_q;
  logic              position_candidate_q;
  logic              position_candidate_copy_q;
  logic [NODE_W-1:0] position_candidate_q_value;
  logic [   HOP_W:0] remaining;

  assign remaining = {1'b0, HOP_W'(node_count)} - {1'b0, home_hop_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      home_q <= 1'b0;
      home_copy_q <= 1'b0;
      home_hop_q <= '0;
      position_candidate_q <= 1'b0;
      position_candidate_copy_q <= 1'b0;
      position_candidate_q_value <= '0;
    end else begin
      home_q <= home_arrival != '0 || home_copy;
      home_copy_q <= home_copy_bit;
      home_hop_q <= home_hop;
      position_candidate_q <= home_q;
      position_candidate_copy_q <= home_copy_q;
      if (home_copy_q == 1'b0) begin
        position_candidate_q_value <= (home_hop_q > HOP_W'(node_count)) ? node_count :
            NODE_W'(home_hop_q);
      end else begin
        position_candidate_q_value <= remaining[HOP_W] ? '0 : NODE_W'(remaining);
      end
    end
  end

  // fast-cycle boundaries

  // A mode change waits for the next boundary and lands 512 ns ahead of it,
  // which lies between the decision point of the boundary's slot 0 frame and
  // that of the last frame before it.
  logic [NS_W-1:0] boundary_q;
  logic            boundary_known_q;
  logic [    32:0] switch_low_q;
  logic [    31:0] switch_high_q;
  logic [     1:0] switch_stage_q;
  logic            switch_armed_q;
  logic            high_past_q;
  logic            high_equal_q;
  logic            low_past_q;
  logic            switch_point;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boundary_q <= '0;
      boundary_known_q <= 1'b0;
      switch_low_q <= '0;
      switch_high_q <= '0;
      switch_stage_q <= '0;
      switch_armed_q <= 1'b0;
      high_past_q <= 1'b0;
      high_equal_q <= 1'b0;
      low_past_q <= 1'b0;
    end else begin
      switch_stage_q <= {switch_stage_q[0], boundary_valid};
      if (boundary_valid) begin
        boundary_q <= boundary_ns;
        boundary_known_q <= 1'b1;
        switch_armed_q <= 1'b0;
        switch_low_q <= {1'b0, boundary_ns[31:0]} - {1'b0, SwitchLead[31:0]};
      end
      if (switch_stage_q[0]) begin
        switch_high_q <= boundary_q[NS_W-1:32] - 32'(switch_low_q[32]);
      end
      if (switch_stage_q[1]) begin
        switch_armed_q <= 1'b1;
      end
      high_past_q  <= now_ns[NS_W-1:32] > switch_high_q;
      high_equal_q <= now_ns[NS_W-1:32] == switch_high_q;
      low_past_q   <= now_ns[31:0] >= switch_low_q[31:0];
      if (switch_point) begin
        switch_armed_q <= 1'b0;
      end
      if (!enable) begin
        boundary_known_q <= 1'b0;
        switch_armed_q   <= 1'b0;
      end
    end
  end

  // The comparison uses the time of two cycles before, so it is taken only
  // once the stages hold the current switch time.
  logic [1:0] compare_fresh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_fresh_q <= '0;
    end else if (boundary_valid || switch_stage_q != '0) begin
      compare_fresh_q <= '0;
    end else begin
      compare_fresh_q <= {compare_fresh_q[0], 1'b1};
    end
  end

  assign switch_point = switch_armed_q && compare_fresh_q[1] && !boundary_valid &&
      (high_past_q || (high_equal_q && low_past_q));

  // mode

  logic                           return_allowed;
  logic                           delta_busy;
  logic                           delta_known;
  bdc_ring_mode_e                 mode_q;
  logic              [COPIES-1:0] open_q;
  logic                           closed_q;
  logic                           position_valid_q;
  logic              [NODE_W-1:0] position_q;
  logic                           returning_q;
  logic                           return_hold_ok;
  logic                           return_ordered_q;
  logic                           return_held_q;
  logic                           return_blocked_q;
  logic                           return_hold_failed;
  logic                           return_overdue_q;
  logic              [      31:0] breaks_q;
  logic              [      31:0] heals_q;
  logic                           break_pulse;
  logic                           heal_pulse;
  logic                           enter_broken;
  logic                           closed_return;
  logic                           reverse_return;
  logic                           break_seen;
  logic                           healing;
  logic                           heal_switch;
  bdc_ring_mode_e                 heal_mode;
  logic                           heal_abandoned;
  bdc_heal_abandon_e              heal_abandon_reason;
  logic              [COPIES-1:0] join_open;
  logic              [      31:0] heal_settle_until;

  // A port of the block without link puts the break next to it at once: the
  // copies that would give the position must otherwise cross the whole ring.
  // Once a P copy has given the position, S copies no longer move it, so a
  // second break on the far side does not make it alternate.
  logic                           position_from_link;
  logic                           position_from_p_q;
  logic                           position_candidate;
  logic                           position_take;
  logic              [NODE_W-1:0] position_value;

  assign position_candidate = position_candidate_q &&
      !(position_candidate_copy_q && position_from_p_q);
  // P without link puts the break nearest P in segment 0 even after a copy
  // has given a position, because no P copy can come home any more.
  assign position_from_link = link_known_q && !position_candidate_q &&
      (link_q != '1 && !position_valid_q || !link_q[0] && position_q != '0);
  assign position_take = (position_candidate || position_from_link) && !closed_q;
  assign position_value = position_candidate ? position_candidate_q_value :
      link_q[0] ? node_count : '0;

  // two breaks

  // The break nearest P comes from the P copies and the one nearest S from the
  // S copies. While they differ the nodes between them are reached by neither
  // copy, which is a second break.
  logic              near_known_q;
  logic [NODE_W-1:0] near_q;
  logic              far_known_q;
  logic [NODE_W-1:0] far_q;
  logic              near_known_next;
  logic [NODE_W-1:0] near_next;
  logic              far_known_next;
  logic [NODE_W-1:0] far_next;
  logic              split_q;
  logic              split_next;
  logic              split_start;
  logic              split_end;
  logic              track;

  always_comb begin
    near_known_next = near_known_q;
    near_next = near_q;
    far_known_next = far_known_q;
    far_next = far_q;
    if (position_candidate_q && !position_candidate_copy_q) begin
      near_known_next = 1'b1;
      near_next = position_candidate_q_value;
    end
    if (position_candidate_q && position_candidate_copy_q) begin
      far_known_next = 1'b1;
      far_next = position_candidate_q_value;
    end
    if (!link_q[0]) begin
      near_known_next = 1'b1;
      near_next = '0;
    end
    if (!link_q[1]) begin
      far_known_next = 1'b1;
      far_next = node_count;
    end
  end

  assign split_next = near_known_next && far_known_next && near_next < far_next;

  assign break_seen = kinds_break != '0 && ctrl.detect;
  assign enter_broken = enable && ((mode_q != MODE_BROKEN || closed_q) && break_seen ||
      mode_q != MODE_BROKEN && ctrl.force_broken);
  assign closed_return = mode_q == MODE_BROKEN && closed_q && !ctrl.force_broken && switch_point &&
      !enter_broken;
  assign reverse_return = mode_q == MODE_REVERSED && returning_q && return_held_q &&
      delta_known && switch_point && (return_ordered_q || return_allowed) && !enter_broken;
  assign track = enable && mode_q == MODE_BROKEN && !closed_q && !enter_broken && !closed_return &&
      !heal_switch && !enable_rise;
  assign split_start = track && !split_q && split_next;
  assign split_end = track && split_q && !split_next;
  // A break event on a closed ring starts broken mode afresh, but the ring
  // never left it, so that is no entry and is neither counted nor raised.
  assign break_pulse = (enter_broken && mode_q != MODE_BROKEN) || split_start;
  assign heal_pulse = closed_return || (heal_switch && mode_q == MODE_BROKEN && !enter_broken) ||
      split_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= MODE_NORMAL;
      open_q <= '0;
      closed_q <= 1'b0;
      position_valid_q <= 1'b0;
      position_from_p_q <= 1'b0;
      position_q <= '0;
      returning_q <= 1'b0;
      return_ordered_q <= 1'b0;
      return_held_q <= 1'b0;
      return_blocked_q <= 1'b0;
      breaks_q <= '0;
      heals_q <= '0;
    end else begin
      // ports close on a link fall, and open on a rise only outside broken mode
      open_q <= open_q & ~link_fall;
      for (int unsigned c = 0; c < COPIES; c++) begin
        if (link_rise[c] && mode_q != MODE_BROKEN && !enter_broken) begin
          open_q[c] <= 1'b1;
        end
      end

      if (mode_q != MODE_REVERSED || ctrl.return_cmd) begin
        return_blocked_q <= 1'b0;
      end

      if (enable_rise) begin
        mode_q <= MODE_NORMAL;
        open_q <= link;
        closed_q <= 1'b0;
        position_valid_q <= 1'b0;
        position_from_p_q <= 1'b0;
        returning_q <= 1'b0;
        return_ordered_q <= 1'b0;
        return_held_q <= 1'b0;
        return_blocked_q <= 1'b0;
      end else if (enter_broken) begin
        mode_q <= MODE_BROKEN;
        closed_q <= 1'b0;
        position_valid_q <= 1'b0;
        position_from_p_q <= 1'b0;
        returning_q <= 1'b0;
        return_ordered_q <= 1'b0;
        return_held_q <= 1'b0;
        if (mode_q != MODE_BROKEN) begin
          breaks_q <= breaks_q + 1'b1;
        end
      end else if (mode_q == MODE_BROKEN) begin
        if (crossed_copy) begin
          closed_q <= 1'b1;
        end
        if (position_take) begin
          position_valid_q <= 1'b1;
          position_q <= position_value;
          if (position_candidate ? !position_candidate_copy_q : !link_q[0]) begin
            position_from_p_q <= 1'b1;
          end
        end
        open_q <= (open_q | (join_open & link)) & ~link_fall;
        if (split_start) begin
          breaks_q <= breaks_q + 1'b1;
        end
        if (split_end) begin
          heals_q <= heals_q + 1'b1;
        end
        if (closed_return) begin
          mode_q <= MODE_NORMAL;
          closed_q <= 1'b0;
          position_valid_q <= 1'b0;
          position_from_p_q <= 1'b0;
          heals_q <= heals_q + 1'b1;
        end else if (heal_switch) begin
          mode_q <= heal_mode;
          open_q <= link;
          closed_q <= 1'b0;
          position_valid_q <= 1'b0;
          position_from_p_q <= 1'b0;
          heals_q <= heals_q + 1'b1;
        end
      end else if (mode_q == MODE_REVERSED) begin
        if (ctrl.return_cmd || (return_allowed && !returning_q && !return_blocked_q)) begin
          returning_q <= 1'b1;
        end
        if (ctrl.return_cmd || return_overdue_q) begin
          return_ordered_q <= 1'b1;
        end
        if (returning_q && return_hold_ok) begin
          return_held_q <= 1'b1;
        end
        if (return_hold_failed) begin
          returning_q <= 1'b0;
          return_ordered_q <= 1'b0;
          return_held_q <= 1'b0;
          return_blocked_q <= 1'b1;
        end
        if (reverse_return) begin
          mode_q <= MODE_NORMAL;
          returning_q <= 1'b0;
          return_ordered_q <= 1'b0;
          return_held_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      near_known_q <= 1'b0;
      near_q <= '0;
      far_known_q <= 1'b0;
      far_q <= '0;
      split_q <= 1'b0;
    end else if (track) begin
      near_known_q <= near_known_next;
      near_q <= near_next;
      far_known_q <= far_known_next;
      far_q <= far_next;
      split_q <= split_next;
    end else if (mode_q != MODE_BROKEN || enter_broken || closed_return || heal_switch ||
                 enable_rise) begin
      near_known_q <= 1'b0;
      far_known_q <= 1'b0;
      split_q <= 1'b0;
    end
  end

  // The nodes between two breaks have received nothing since the second one,
  // which came before it was seen. Once they are isolated they open a port
  // that gains link by themselves ("Fieldbus protocol", Closed ports and timed
  // opening), and only then may a repaired break be joined.
  localparam logic [31:0] IsolationWait = 32'd2_097_152;

  logic [31:0] split_since_q;
  logic [31:0] split_age_q;
  logic [31:0] isolation_end_q;
  logic [31:0] isolated_from_q;
  logic [ 1:0] split_settle_q;
  logic        isolation_reached_q;
  logic        isolated;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_since_q <= '0;
      split_age_q <= '0;
      isolation_end_q <= '0;
      isolated_from_q <= '0;
      split_settle_q <= '0;
      isolation_reached_q <= 1'b0;
    end else begin
      split_age_q <= 32'(split_difference(steady_ns, split_since_q));
      split_settle_q <= {split_settle_q[0], 1'b1};
      // the launch times of the reads are compared in system time
      isolated_from_q <= 32'(split_difference(isolation_end_q, steady_shift));
      if (split_start) begin
        split_since_q   <= steady_ns;
        isolation_end_q <= steady_ns + IsolationWait;
        split_settle_q  <= '0;
      end
      if (!split_q || split_start) begin
        isolation_reached_q <= 1'b0;
      end else if (split_settle_q[1] && split_age_q >= IsolationWait) begin
        isolation_reached_q <= 1'b1;
      end
    end
  end

  assign isolated = split_q && isolation_reached_q;

  // path events for the DC engine, at most one a cycle

  logic returning_start;
  logic position_new;
  logic closed_new;
  logic heal_decided;
  logic heal_reversed;

  assign returning_start = mode_q == MODE_REVERSED && !returning_q && !enter_broken &&
      (ctrl.return_cmd || (return_allowed && !return_blocked_q));
  // A position that a second break moved names nodes that nothing reaches, so
  // the engine hears of it only once the breaks are joined again.
  logic path_position;

  assign position_new = mode_q == MODE_BROKEN && !enter_broken && position_take &&
      (!position_valid_q || position_q != position_value);
  assign path_position = (position_new && !split_next && !split_q) || split_end;
  assign closed_new = mode_q == MODE_BROKEN && !enter_broken && crossed_copy && !closed_q;

  // Each healing and return prepare asks for HOLD writes under a new
  // identifier, and only the engine's answer with that identifier is taken.
  logic                          hold_request;
  logic [bdc_pkg::HOLD_ID_W-1:0] hold_next_id_q;
  logic                          hold_pending_q;
  logic [bdc_pkg::HOLD_ID_W-1:0] hold_pending_id_q;
  logic                          hold_taken;

  assign hold_request = !enter_broken &&
      (heal_decided || (!path_position && !closed_new && returning_start));
  assign hold_taken = dc_hold_answer_valid && hold_pending_q &&
      dc_hold_answer.id == hold_pending_id_q;
  assign return_hold_ok = hold_taken && dc_hold_answer.ok;

  // A return whose HOLD writes failed is given up, and the ring stays reversed
  // until RETURN is written again or its mode changes.
  assign return_hold_failed = hold_taken && !dc_hold_answer.ok && returning_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_next_id_q <= '0;
      hold_pending_q <= 1'b0;
      hold_pending_id_q <= '0;
    end else begin
      if (hold_taken) begin
        hold_pending_q <= 1'b0;
      end
      if (hold_request) begin
        hold_next_id_q <= hold_next_id_q + 1'b1;
        hold_pending_q <= 1'b1;
        hold_pending_id_q <= hold_next_id_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_valid <= 1'b0;
      path_event <= '0;
    end else begin
      path_valid <= 1'b1;
      path_event <= '0;
      path_event.position <= position_q;
      path_event.hold_id <= hold_next_id_q;
      if (enter_broken) begin
        path_event.kind <= PATH_BREAK;
      end else if (heal_decided) begin
        path_event.kind <= heal_reversed ? PATH_HEAL_REVERSED : PATH_HEAL_NORMAL;
      end else if (path_position) begin
        path_event.kind <= PATH_POSITION;
        path_event.position <= position_take ? position_value : position_q;
      end else if (closed_new) begin
        path_event.kind <= PATH_CLOSED;
      end else if (returning_start) begin
        path_event.kind <= PATH_RETURN_PREPARE;
      end else if (reverse_return) begin
        path_event.kind <= PATH_RETURN_DONE;
      end else begin
        path_valid <= 1'b0;
      end
    end
  end

  // return from reversed mode by itself

  // Node 1 is reached first from P and last from S, so its path difference
  // s_S - s_P is the largest of the ring. It is asked of the DC engine each
  // time the ring is reversed: s_S of node 1 comes with segment 0, s_P with
  // segment 1. A healing waits while a question is open, because the engine
  // answers both on one port.
  typedef enum logic [1:0] {
    DELTA_IDLE,
    DELTA_FIRST,
    DELTA_SECOND,
    DELTA_KNOWN
  } delta_state_e;

  delta_state_e               delta_state_q;
  logic                       delta_query_q;
  logic         [ NODE_W-1:0] delta_position_q;
  logic                       delta_open_q;
  logic         [       31:0] node1_s_q;
  logic         [       32:0] delta_q;
  logic         [       31:0] last_request_q;
  logic         [EPOCH_W-1:0] last_epoch_q;
  logic         [       31:0] idle_q;
  logic                       idle_known_q;
  logic                       allowed_q;
  logic                       heal_query;
  logic         [ NODE_W-1:0] heal_position;

  assign delta_busy = delta_open_q || delta_query_q;
  assign delta_known = delta_state_q == DELTA_KNOWN;
  assign return_allowed = allowed_q;
  assign heal_query_valid = heal_query || delta_query_q;
  assign heal_query_position = delta_query_q ? delta_position_q : heal_position;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta_state_q <= DELTA_IDLE;
      delta_query_q <= 1'b0;
      delta_position_q <= '0;
      delta_open_q <= 1'b0;
      node1_s_q <= '0;
      delta_q <= '0;
      last_request_q <= '0;
      last_epoch_q <= '0;
      idle_q <= '0;
      idle_known_q <= 1'b0;
      allowed_q <= 1'b0;
    end else begin
      delta_query_q <= 1'b0;
      if (heal_answer_valid) begin
        delta_open_q <= 1'b0;
      end
      if (delta_query_q) begin
        delta_open_q <= 1'b1;
      end

      case (delta_state_q)
        DELTA_IDLE: begin
          if (mode_q == MODE_REVERSED && !delta_open_q && !heal_query) begin
            delta_state_q <= DELTA_FIRST;
            delta_query_q <= 1'b1;
            delta_position_q <= '0;
          end
        end
        DELTA_FIRST: begin
          if (heal_answer_valid) begin
            delta_state_q <= DELTA_SECOND;
            delta_query_q <= 1'b1;
            delta_position_q <= NODE_W'(1);
            node1_s_q <= heal_answer.s_s;
          end
        end
        DELTA_SECOND: begin
          if (heal_answer_valid) begin
            delta_state_q <= DELTA_KNOWN;
            delta_q <= {1'b0, node1_s_q} - {1'b0, heal_answer.s_p};
          end
        end
        default: ;
      endcase
      if (mode_q != MODE_REVERSED || enable_rise) begin
        delta_state_q <= DELTA_IDLE;
      end

      // idle time from the last launch before the latest boundary to it
      if (request_valid) begin
        last_request_q <= request_ns[31:0];
        last_epoch_q   <= request_epoch;
      end

      // A step between the two launches would count as idle time, so a
      // boundary whose last launch came before a step has no idle time.
      if (boundary_valid) begin
        idle_q <= boundary_ns[31:0] - last_request_q;
        idle_known_q <= request_epoch == last_epoch_q;
      end
      if (!enable) begin
        idle_known_q <= 1'b0;
      end
      allowed_q <= delta_state_q == DELTA_KNOWN && idle_known_q &&
          (delta_q[32] || {1'b0, idle_q} >= delta_q);
    end
  end

  // a return by itself that finds no idle time

  // Every node is held until the return, and the schedule repeats each slow
  // cycle, so a return that has waited a slow cycle of boundaries since the
  // HOLD answer would wait for good. It then takes place at the next switch
  // point as an ordered one, with its overtaken window.
  logic [16:0] return_waits_q;
  logic [16:0] return_wait_limit;

  assign return_wait_limit = slow_multiple == '0 ? 17'd1 : {1'b0, slow_multiple};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_waits_q   <= '0;
      return_overdue_q <= 1'b0;
    end else begin
      return_overdue_q <= 1'b0;
      if (mode_q != MODE_REVERSED || !return_held_q || return_ordered_q) begin
        return_waits_q <= '0;
      end else if (boundary_valid) begin
        return_waits_q <= return_waits_q + 17'd1;
      end
      if (mode_q == MODE_REVERSED && return_held_q && !return_ordered_q &&
          return_waits_q >= return_wait_limit) begin
        return_overdue_q <= 1'b1;
      end
    end
  end

  // frames overtaken at the return

  // The P copy launched at the boundary t1 reaches node 1 before every S copy
  // launched after t1 - delta, so those frames are flagged at retirement. An
  // idle time of delta leaves the window empty. The window is dropped about a
  // second after t1, long after its frames retired, before the low word of
  // the launch time can wrap onto it.
  logic        overtake_valid_q;
  logic [31:0] overtake_from_q;
  logic [31:0] overtake_span_q;
  logic [31:0] overtake_until_q;
  logic        overtake_old_q;
  logic [ 1:0] overtake_settle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overtake_valid_q <= 1'b0;
      overtake_from_q <= '0;
      overtake_span_q <= '0;
      overtake_until_q <= '0;
      overtake_old_q <= 1'b0;
      overtake_settle_q <= '0;
    end else begin
      overtake_old_q <= now_ns[31:0] - overtake_until_q >= 32'h4000_0000 &&
          now_ns[31:0] - overtake_until_q < 32'h8000_0000;
      overtake_settle_q <= {1'b0, overtake_settle_q[1]};
      if (reverse_return) begin
        overtake_settle_q <= 2'b11;
        overtake_valid_q  <= 1'b1;
        overtake_until_q  <= boundary_q[31:0];
        if (delta_q[32] || delta_q[31:0] == '0) begin
          overtake_from_q <= boundary_q[31:0];
          overtake_span_q <= '0;
        end else begin
          overtake_from_q <= boundary_q[31:0] - delta_q[31:0] + 32'd1;
          overtake_span_q <= delta_q[31:0] - 32'd1;
        end
      end else if (overtake_valid_q && overtake_settle_q == '0 && overtake_old_q) begin
        overtake_valid_q <= 1'b0;
      end
    end
  end

  assign overtake_valid = overtake_valid_q;
  assign overtake_from  = overtake_from_q;
  assign overtake_span  = overtake_span_q;

  // healing

  // The opening times come from the DC node table, so nothing is healed
  // before the first measurement since reset has finished.
  logic measured_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      measured_q <= 1'b0;
    end else if (dc_done) begin
      measured_q <= 1'b1;
    end
  end

  bdc_redundancy_heal #(
      .heal_times_t (heal_times_t),
      .sys_dg_t     (sys_dg_t),
      .word_t       (word_t),
      .dc_return_t  (dc_return_t),
      .hold_answer_t(hold_answer_t)
  ) u_heal (
      .clk(clk),
      .rst_n(rst_n),
      .allowed            (ctrl.heal && enable && measured_q && mode_q == MODE_BROKEN &&
                           position_valid_q && !closed_q && !enter_broken && !position_new &&
                           !split_start && !split_end && !delta_busy),
      .confirm_allowed(enable && (mode_q != MODE_BROKEN || heal_switch)),
      .node_count(node_count),
      .position(position_q),
      .split(split_q),
      .isolated(isolated),
      .isolated_from(isolated_from_q),
      .far_segment(split_q ? far_q : position_q),
      .join_open(join_open),
      .link(link),
      .fast_cycle_ns(fast_cycle_ns),
      .ref_address(ref_address),
      .boundary_valid(boundary_valid),
      .switch_point(switch_point),
      .boundary_current(boundary_q),
      .healing(healing),
      .decided(heal_decided),
      .decided_reversed(heal_reversed),
      .dc_hold_pending(hold_pending_q),
      .dc_hold_id(hold_pending_id_q),
      .dc_hold_answer_valid(dc_hold_answer_valid),
      .dc_hold_answer(dc_hold_answer),
      .heal_query_valid(heal_query),
      .heal_query_position(heal_position),
      .heal_answer_valid(heal_answer_valid),
      .heal_answer(heal_answer),
      .switch_valid(heal_switch),
      .switch_mode(heal_mode),
      .settle_until(heal_settle_until),
      .open_failed(open_failed),
      .abandoned(heal_abandoned),
      .abandon_reason(heal_abandon_reason),
      .sys_dg_valid(sys_dg_valid),
      .sys_dg_ready(sys_dg_ready),
      .sys_dg(sys_dg),
      .sys_data_ready(sys_data_ready),
      .sys_data(sys_data),
      .sys_return_valid(sys_return_valid),
      .sys_return_word(sys_return_word),
      .sys_return_info(sys_return_info)
  );

  // port left out of the new mode after a healing

  // The copies that broken mode turned back at the repaired segment can
  // still be in the path of a frame from that port, so it carries no acyclic
  // frame until the healing unit's settle time has passed. Cyclic frames
  // never use it in the new mode.
  logic [COPIES-1:0] settling_q;
  logic [      31:0] settle_end_q;
  logic              settle_over_q;
  logic [       1:0] settle_fresh_q;
  logic [      31:0] settle_past;

  // Steady time stands for the time two ticks (4.17 ns) back, so the end is
  // taken when steady time is 4 ns short of it, which is still after it.
  assign settle_past = 32'(split_difference(steady_ns, settle_end_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settling_q <= '0;
      settle_end_q <= '0;
      settle_over_q <= 1'b0;
      settle_fresh_q <= '0;
    end else begin
      settle_over_q  <= settle_past < 32'h7fff_fffc || settle_past >= 32'hffff_fffc;
      settle_fresh_q <= {settle_fresh_q[0], 1'b1};
      if (enable_rise || enter_broken) begin
        settling_q <= '0;
      end else if (heal_switch && mode_q == MODE_BROKEN) begin
        settling_q <= heal_mode == MODE_REVERSED ? COPIES'(1) : COPIES'(2);
        settle_end_q <= heal_settle_until + steady_shift;
        settle_fresh_q <= '0;
      end else if (settle_fresh_q[1] && settle_over_q) begin
        settling_q <= '0;
      end
    end
  end

  // last healing given up, until the next decision or enable
  logic              abandoned_q;
  bdc_heal_abandon_e abandon_reason_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abandoned_q <= 1'b0;
      abandon_reason_q <= ABANDON_NONE;
    end else if (heal_abandoned) begin
      abandoned_q <= 1'b1;
      abandon_reason_q <= heal_abandon_reason;
    end else if (return_hold_failed && mode_q == MODE_REVERSED) begin
      abandoned_q <= 1'b1;
      abandon_reason_q <= ABANDON_HOLD;
    end else if (enable_rise || heal_decided || returning_start) begin
      abandoned_q <= 1'b0;
      abandon_reason_q <= ABANDON_NONE;
    end
  end

  // outputs

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state  <= '0;
      status <= '0;
    end else begin
      state.mode <= mode_q;
      state.open <= open_q & link;
      state.settling <= settling_q;
      state.detect <= ctrl.detect;
      state.closed <= closed_q;
      state.position_valid <= position_valid_q;
      state.position <= position_q;

      status.broken <= mode_q == MODE_BROKEN;
      status.healing <= healing;
      status.position_valid <= position_valid_q;
      status.reversed <= mode_q == MODE_REVERSED;
      status.p_closed <= mode_q == MODE_BROKEN && link[0] && !open_q[0];
      status.s_closed <= mode_q == MODE_BROKEN && link[1] && !open_q[1];
      status.closed <= closed_q;
      status.returning <= returning_q;
      status.abandoned <= abandoned_q;
      status.abandon_reason <= abandon_reason_q;
      status.position <= position_q;
      status.events <= kinds_seen;
      status.breaks <= breaks_q;
      status.heals <= heals_q;
      status.break_event <= break_pulse;
      status.healed <= heal_pulse;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        event_valid,
        seen_valid,
        boundary_valid,
        link,
        enable,
        dc_hold_answer_valid,
        dc_done,
        heal_answer_valid
      }
  ))
  else $error("bdc_redundancy: unknown control input");

  assert property (@(posedge clk) disable iff (!rst_n) mode_q inside {MODE_NORMAL, MODE_BROKEN,
                                                                     MODE_REVERSED})
  else $error("bdc_redundancy: mode out of range");

  assert property (@(posedge clk) disable iff (!rst_n) closed_q |-> mode_q == MODE_BROKEN)
  else $error("bdc_redundancy: closed outside broken mode");

  assert property (@(posedge clk) disable iff (!rst_n) returning_q |-> mode_q == MODE_REVERSED)
  else $error("bdc_redundancy: returning outside reversed mode");

  assert property (@(posedge clk) disable iff (!rst_n) mode_q != MODE_BROKEN |-> !position_valid_q)
  else $error("bdc_redundancy: position kept outside broken mode");

  assert property (@(posedge clk) disable iff (!rst_n) split_q |-> mode_q == MODE_BROKEN)
  else $error("bdc_redundancy: two breaks outside broken mode");

  assert property (@(posedge clk) disable iff (!rst_n) !(split_start && split_end))
  else $error("bdc_redundancy: second break seen and joined together");

  assert property (@(posedge clk) disable iff (!rst_n) !(closed_return && heal_switch))
  else $error("bdc_redundancy: closed return and healing together");

  assert property (@(posedge clk) disable iff (!rst_n) ctrl.force_broken && enable && $past(
      ctrl.force_broken && enable
  ) && $past(
      ctrl.force_broken && enable, 2
  ) |-> mode_q == MODE_BROKEN)
  else $error("bdc_redundancy: forced broken mode not held");

  assert property (@(posedge clk) disable iff (!rst_n) enter_broken |-> enable)
  else $error("bdc_redundancy: break entered while disabled");

  assert property (@(posedge clk) disable iff (!rst_n)
                   hold_taken |-> hold_pending_q && dc_hold_answer.id == hold_pending_id_q)
  else $error("bdc_redundancy: HOLD answer taken for a request not made");

  assert property (@(posedge clk) disable iff (!rst_n) hold_request |=> path_valid &&
                   path_event.kind inside {PATH_HEAL_NORMAL, PATH_HEAL_REVERSED,
                                           PATH_RETURN_PREPARE} &&
                   path_event.hold_id == hold_pending_id_q)
  else $error("bdc_redundancy: HOLD request not sent with its identifier");

  assert property (@(posedge clk) disable iff (!rst_n)
                   return_hold_failed && mode_q == MODE_REVERSED && !enter_broken && !enable_rise
                   |=> !returning_q && mode_q == MODE_REVERSED)
  else $error("bdc_redundancy: return kept after its HOLD writes failed");

  assert property (@(posedge clk) disable iff (!rst_n)
                   settling_q != '0 |-> mode_q inside {MODE_NORMAL, MODE_REVERSED})
  else $error("bdc_redundancy: port settling outside a healed mode");

  assert property (@(posedge clk) disable iff (!rst_n)
                   return_overdue_q |-> returning_q && return_held_q)
  else $error("bdc_redundancy: overdue return that was not held");

  assert property (@(posedge clk) disable iff (!rst_n) switch_point |=> !switch_point)
  else $error("bdc_redundancy: one boundary switched twice");

  assert property (@(posedge clk) disable iff (!rst_n) switch_point |-> boundary_known_q)
  else $error("bdc_redundancy: switch without a boundary");
`endif

endmodule
