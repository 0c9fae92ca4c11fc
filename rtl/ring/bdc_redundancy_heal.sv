module bdc_redundancy_heal #(
    parameter type heal_times_t = bdc_pkg::bdc_heal_times_t,
    parameter type sys_dg_t = bdc_pkg::bdc_sys_dg_t,
    parameter type word_t = bdc_pkg::bdc_word_t,
    parameter type dc_return_t = bdc_pkg::bdc_dc_return_t,
    parameter type hold_answer_t = bdc_pkg::bdc_hold_answer_t
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    // broken with a position, HEAL set
    input  logic                                                allowed,
    // enabled and not broken, so the openings can still be confirmed
    input  logic                                                confirm_allowed,
    input  logic                       [   bdc_pkg::NODE_W-1:0] node_count,
    input  logic                       [   bdc_pkg::NODE_W-1:0] position,
    // a second break: the nodes after far_segment are reached from S, those
    // between position and far_segment by neither copy, and isolated once
    // isolated is set
    input  logic                                                split,
    input  logic                                                isolated,
    // low word of the time from which they are isolated
    input  logic                       [                  31:0] isolated_from,
    input  logic                       [   bdc_pkg::NODE_W-1:0] far_segment,
    // open a port of the block at once, pulse
    output logic                       [   bdc_pkg::COPIES-1:0] join_open,
    input  logic                       [   bdc_pkg::COPIES-1:0] link,
    input  logic                       [                  31:0] fast_cycle_ns,
    input  logic                       [                  15:0] ref_address,
    // fast-cycle boundaries
    input  logic                                                boundary_valid,
    input  logic                                                switch_point,
    input  logic                       [     bdc_pkg::NS_W-1:0] boundary_current,
    // to the mode
    output logic                                                healing,
    output logic                                                decided,
    output logic                                                decided_reversed,
    output logic                                                switch_valid,
    output bdc_pkg::bdc_ring_mode_e                             switch_mode,
    // low word of the time until which the port left out of the new mode
    // carries no acyclic frame
    output logic                       [                  31:0] settle_until,
    // a port at the healed segment did not open, pulse
    output logic                                                open_failed,
    // the healing was given up, pulse, with its reason
    output logic                                                abandoned,
    output bdc_pkg::bdc_heal_abandon_e                          abandon_reason,
    // DC engine
    // the manager's HOLD request and the engine's answers
    input  logic                                                dc_hold_pending,
    input  logic                       [bdc_pkg::HOLD_ID_W-1:0] dc_hold_id,
    input  logic                                                dc_hold_answer_valid,
    input  hold_answer_t                                        dc_hold_answer,
    output logic                                                heal_query_valid,
    output logic                       [   bdc_pkg::NODE_W-1:0] heal_query_position,
    input  logic                                                heal_answer_valid,
    input  heal_times_t                                         heal_answer,
    // datagrams of the system frame
    output logic                                                sys_dg_valid,
    input  logic                                                sys_dg_ready,
    output sys_dg_t                                             sys_dg,
    input  logic                                                sys_data_ready,
    output logic                       [   bdc_pkg::WORD_W-1:0] sys_data,
    input  logic                                                sys_return_valid,
    // the byte count of a word is not needed, the chain gives the lengths
    /* verilator lint_off UNUSEDSIGNAL */
    input  word_t                                               sys_return_word,
    /* verilator lint_on UNUSEDSIGNAL */
    // the return's port, tag and times are not needed, its datagrams are
    /* verilator lint_off UNUSEDSIGNAL */
    input  dc_return_t                                          sys_return_info
    /* verilator lint_on UNUSEDSIGNAL */
);

  import bdc_pkg::*;

  localparam logic [15:0] PortStatus = 16'h0008;
  localparam logic [15:0] PortControl = 16'h000A;
  localparam logic [15:0] SystemTime = 16'h0030;
  localparam logic [31:0] LaunchMark = {SystemTime, 16'hFFFF};
  localparam logic [DG_LEN_W-1:0] TimeBytes = DG_LEN_W'(4);
  localparam logic [DG_LEN_W-1:0] StatusBytes = DG_LEN_W'(2);
  localparam logic [DG_LEN_W-1:0] ConfirmBytes = DG_LEN_W'(4);
  localparam logic [DG_LEN_W-1:0] OpeningBytes = DG_LEN_W'(14);
  localparam int unsigned OpeningWords = 4;
  localparam logic [31:0] OpeningLead = 32'd336;
  // A node's time error changes by up to 600 ppm (100 ppm of oscillator and
  // 500 ppm of correction held), so the 336 ns margin lasts 560 us.
  localparam logic [31:0] ReadAgeLimit = 32'd560_000;
  localparam int unsigned PosWidth = 12;
  localparam int unsigned WindowBytes = 16;
  localparam logic [7:0] Link0 = 8'h01;
  localparam logic [7:0] Link1 = 8'h10;
  localparam logic [7:0] Open0 = 8'h02;
  localparam logic [7:0] Open1 = 8'h20;
  // The turned-back copies of broken mode on the far side of the repaired
  // segment may still be in the path that a frame from the port left out of
  // the new mode takes. That port waits for the difference of the two path
  // times plus the longest frame with preamble and gap (1,538 bytes), and the
  // margin of the opening times.
  localparam logic [31:0] SettleFrame = 32'd12_304 + 32'd336;
  localparam int unsigned ConfirmLists = 8;
  localparam int unsigned ConfirmBoundaries = 32;

  typedef enum logic [3:0] {
    HEAL_IDLE,
    HEAL_POLL,
    HEAL_QUERY,
    HEAL_HOLD,
    HEAL_PLAN,
    HEAL_WRITE,
    HEAL_WAIT,
    HEAL_CONFIRM,
    HEAL_STOPPED,
    HEAL_JOIN,
    HEAL_JOINED
  } heal_state_e;

  heal_state_e        state_q;
  logic               near_open_q;
  logic               far_open_q;
  logic               confirm_done;
  logic               confirm_closed;

  // nodes at the break; node 0 and node N+1 are the main device's own ports

  // A new position stops the sequence for a cycle, so these may follow it a
  // cycle late.
  logic               near_exists;
  logic               far_exists;
  logic        [15:0] near_address_q;
  logic        [15:0] far_address_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      near_exists <= 1'b0;
      far_exists <= 1'b0;
      near_address_q <= '0;
      far_address_q <= '0;
    end else begin
      near_exists <= position != '0;
      far_exists <= far_segment < node_count;
      near_address_q <= ref_address + 16'(position) - 16'd1;
      far_address_q <= ref_address + 16'(far_segment);
    end
  end

  // link reported by the nodes at the break

  logic near_link_q;
  logic far_link_q;
  logic result_valid;
  logic result_near;
  logic [7:0] result_status;
  logic [15:0] result_wkc;
  logic [31:0] result_word;
  logic result_status_read;

  logic near_link;
  logic far_link;
  logic near_quiet_q;
  logic far_quiet_q;
  logic join_near_ready;
  logic join_far_ready;

  assign near_link = near_exists ? near_link_q : link[0];
  assign far_link = far_exists ? far_link_q : link[1];

  // A break is joined only when its port gained link while the nodes between
  // were isolated, so that the node past it has opened its own port, and
  // while the other break still has no link, so that nothing passes it.
  assign join_near_ready = isolated && near_quiet_q && near_link && far_quiet_q && !far_link;
  assign join_far_ready = isolated && far_quiet_q && far_link && near_quiet_q && !near_link;

  // datagram queue

  logic [NS_W-1:0] t0_q;
  logic [NS_W-1:0] opening_near_q;
  logic [NS_W-1:0] opening_far_q;
  logic [     2:0] dg_index_q;
  logic [     1:0] data_index_q;
  logic            write_taken_q;
  logic            send_near;
  logic            send_far;
  logic            dg_second;
  logic            dg_is_near;
  logic            dg_mark;
  logic            dg_time;
  logic            dg_last;
  logic            list_long;
  logic            list_timed;
  logic [     2:0] node_index;
  logic            dg_taken;
  logic            dg_done;
  logic            data_last;
  logic            offering;
  logic            offer_write;
  logic            content_write;
  logic            list_open_q;
  logic            list_write_q;
  logic            list_long_q;

  // A join writes one node alone, the one whose port is opened.
  logic            join_far_q;
  logic            offer_join;
  logic            content_join;
  logic            list_join_q;

  assign offer_join = state_q == HEAL_JOIN && !write_taken_q;
  assign content_join = list_open_q ? list_join_q : offer_join;
  assign send_near = near_exists && !(content_join && join_far_q);
  assign send_far = far_exists && !(content_join && !join_far_q);
  // The write is offered until the second boundary after the plan has been
  // announced, so it leaves at the latest in that boundary's frame and never
  // in the frame launched at t0 itself.
  // The port status reads are offered at every other time, and a list that
  // the builder has started is kept until its last datagram.
  logic [1:0] boundaries_q;

  assign offer_write = state_q == HEAL_WRITE && !write_taken_q && boundaries_q < 2'd2;
  assign content_write = list_open_q ? list_write_q : offer_write || offer_join;
  assign list_long = list_open_q ? list_long_q : state_q == HEAL_CONFIRM;

  // A status list before the switch starts with a NOP that carries the
  // launch time of its frame (the latest boundary) and ends with a read of
  // each node's SYSTEM_TIME, so the returned copy gives the node's own time at
  // the SFD of a frame launched at a known time.
  assign list_timed = !content_write && !list_long;
  assign node_index = dg_index_q - 3'd1;

  always_comb begin
    if (list_timed) begin
      dg_mark   = dg_index_q == '0;
      dg_time   = !dg_mark && node_index >= ((send_near && send_far) ? 3'd2 : 3'd1);
      dg_second = send_near && send_far && node_index[0] == 1'b1;
      dg_last   = dg_index_q == ((send_near && send_far) ? 3'd4 : 3'd2);
    end else begin
      dg_mark   = 1'b0;
      dg_time   = 1'b0;
      dg_second = dg_index_q[0];
      dg_last   = dg_index_q[0] || !(send_near && send_far);
    end
  end

  assign dg_is_near = !dg_second && send_near;
  // After the last confirmation list only the answers are awaited.
  logic [     $clog2(ConfirmLists+1)-1:0] confirm_lists_q;
  logic [$clog2(ConfirmBoundaries+1)-1:0] confirm_boundaries_q;
  logic                                   confirm_quiet;
  localparam logic [3:0] JoinBoundaries = 4'd8;
  logic [3:0] join_boundaries_q;

  assign confirm_quiet = state_q == HEAL_CONFIRM && 32'(confirm_lists_q) == ConfirmLists &&
      !list_open_q;
  assign offering = !(state_q inside {HEAL_IDLE, HEAL_STOPPED}) && (send_near || send_far) &&
      !confirm_quiet;
  assign sys_dg_valid = offering;
  assign dg_taken = sys_dg_valid && sys_dg_ready;
  assign data_last = data_index_q == 2'(OpeningWords - 1);

  assign dg_done = content_write ? sys_data_ready && data_last :
      dg_mark ? sys_data_ready : dg_taken;

  always_comb begin
    sys_dg = '0;
    sys_dg.address = {
      content_write ? PortControl : dg_time ? SystemTime : PortStatus,
      dg_is_near ? near_address_q : far_address_q
    };
    if (dg_mark) begin
      sys_dg.command = CMD_NOP;
      sys_dg.address = LaunchMark;
      sys_dg.out_len = TimeBytes;
    end else if (content_write) begin
      sys_dg.command = CMD_CFG_WR;
      sys_dg.out_len = OpeningBytes;
    end else begin
      sys_dg.command = CMD_CFG_RD;
      sys_dg.in_len  = dg_time ? TimeBytes : list_long ? ConfirmBytes : StatusBytes;
    end
    sys_dg.last = dg_last;
  end

  // output data of the opening write: PORT_CONTROL, ERROR_COUNTERS (read-only,
  // so ignored by the node) and OPENING_TIME, so that the arm and the time land
  // together
  logic [NS_W-1:0] opening;
  logic [    15:0] arm;

  // a join opens at the next frame, so its opening time is one long past
  assign opening = content_join ? '0 : dg_is_near ? opening_near_q : opening_far_q;
  assign arm = dg_is_near ? 16'h0002 : 16'h0001;

  always_comb begin
    case (data_index_q)
      2'd0: sys_data = dg_mark ? boundary_current[31:0] : {16'h0000, arm};
      2'd1: sys_data = {opening[15:0], 16'h0000};
      2'd2: sys_data = opening[47:16];
      default: sys_data = {16'h0000, opening[63:48]};
    endcase
  end

  // The builder takes a write's four data words after the datagram itself, so
  // the index moves to the next datagram on its last word.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dg_index_q <= '0;
      data_index_q <= '0;
      write_taken_q <= 1'b0;
      list_open_q <= 1'b0;
      list_write_q <= 1'b0;
      list_join_q <= 1'b0;
      list_long_q <= 1'b0;
    end else begin
      if (dg_taken) begin
        list_open_q  <= 1'b1;
        list_write_q <= content_write;
        list_join_q  <= content_join;
        list_long_q  <= list_open_q ? list_long_q : state_q == HEAL_CONFIRM;
      end
      if (sys_data_ready) begin
        data_index_q <= data_index_q + 1'b1;
      end
      if (dg_done) begin
        data_index_q <= '0;
        if (sys_dg.last) begin
          dg_index_q  <= '0;
          list_open_q <= 1'b0;
          if (content_write) begin
            write_taken_q <= 1'b1;
          end
        end else begin
          dg_index_q <= dg_index_q + 3'd1;
        end
      end
      if (state_q inside {HEAL_PLAN, HEAL_POLL}) begin
        write_taken_q <= 1'b0;
      end
      if (state_q == HEAL_IDLE) begin
        dg_index_q   <= '0;
        data_index_q <= '0;
        list_open_q  <= 1'b0;
      end
    end
  end

  // node times at the SFD of a frame of known launch time, as offsets from it
  logic        mark_valid_q;
  logic [31:0] mark_q;
  logic        near_arrival_valid_q;
  logic        far_arrival_valid_q;
  logic [31:0] near_arrival_q;
  logic [31:0] far_arrival_q;
  logic [31:0] near_launch_q;
  logic [31:0] far_launch_q;
  logic        arrivals_open;

  // decision and opening times

  logic [32:0] via_p_q;
  logic [32:0] via_s_q;
  logic [ 1:0] answer_stage_q;
  logic        reversed_q;
  logic [31:0] three_cycles_q;
  logic [32:0] t0_low_q;
  logic [32:0] near_low_q;
  logic [32:0] far_low_q;
  logic [31:0] near_high_q;
  logic [31:0] far_high_q;
  logic [ 2:0] plan_stage_q;
  logic        hold_asked_q;
  logic [31:0] near_offset_q;
  logic [31:0] far_offset_q;
  logic [31:0] near_age_q;
  logic [31:0] far_age_q;
  logic        reads_fresh_q;
  logic [31:0] gap_p_q;
  logic [31:0] gap_s_q;
  logic [31:0] settle_q;
  logic [31:0] settle_until_q;

  // Only the answer to this healing's own request is taken. The request goes
  // out a cycle after the decision, so an answer to an earlier one can still
  // arrive in between.
  logic        plan_start;
  logic        hold_take;
  logic        hold_failed;

  assign hold_take = state_q == HEAL_HOLD && hold_asked_q && dc_hold_pending &&
      dc_hold_answer_valid && dc_hold_answer.id == dc_hold_id;
  assign plan_start = hold_take && dc_hold_answer.ok;
  // HOLD writes that failed give the healing up, and the ring stays broken
  assign hold_failed = hold_take && !dc_hold_answer.ok;
  assign heal_query_position = position;
  assign decided = answer_stage_q[1];
  assign decided_reversed = reversed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      via_p_q <= '0;
      via_s_q <= '0;
      answer_stage_q <= '0;
      reversed_q <= 1'b0;
      near_offset_q <= '0;
      far_offset_q <= '0;
      three_cycles_q <= '0;
      t0_low_q <= '0;
      near_low_q <= '0;
      far_low_q <= '0;
      near_high_q <= '0;
      far_high_q <= '0;
      t0_q <= '0;
      opening_near_q <= '0;
      opening_far_q <= '0;
      plan_stage_q <= '0;
      near_age_q <= '0;
      far_age_q <= '0;
      reads_fresh_q <= 1'b0;
      gap_p_q <= '0;
      gap_s_q <= '0;
      settle_q <= '0;
      settle_until_q <= '0;
    end else begin
      answer_stage_q <= {answer_stage_q[0], state_q == HEAL_QUERY && heal_answer_valid};
      if (state_q == HEAL_QUERY && heal_answer_valid) begin
        via_p_q <= {1'b0, heal_answer.s_p} + {1'b0, heal_answer.f_k};
        via_s_q <= {1'b0, heal_answer.s_s} + {1'b0, heal_answer.r_k1};
      end
      if (answer_stage_q[0]) begin
        reversed_q <= via_p_q < via_s_q;
        gap_p_q <= via_p_q[31:0] - via_s_q[31:0];
        gap_s_q <= via_s_q[31:0] - via_p_q[31:0];
      end
      if (answer_stage_q[1]) begin
        settle_q <= (reversed_q ? gap_s_q : gap_p_q) + SettleFrame;
      end

      // t0 three fast cycles after the latest boundary, then the two opening
      // times, each add split at bit 32
      three_cycles_q <= fast_cycle_ns + {fast_cycle_ns[30:0], 1'b0};
      plan_stage_q   <= {plan_stage_q[1:0], plan_start};
      if (plan_start) begin
        t0_low_q <= {1'b0, boundary_current[31:0]} + {1'b0, three_cycles_q};
        near_offset_q <= near_arrival_q - OpeningLead;
        far_offset_q <= far_arrival_q - OpeningLead;
      end
      if (plan_stage_q[0]) begin
        t0_q <= {boundary_current[NS_W-1:32] + 32'(t0_low_q[32]), t0_low_q[31:0]};
        near_age_q <= t0_low_q[31:0] - near_launch_q;
        far_age_q <= t0_low_q[31:0] - far_launch_q;
      end
      if (plan_stage_q[1]) begin
        reads_fresh_q <= (!near_exists || near_age_q <= ReadAgeLimit) &&
            (!far_exists || far_age_q <= ReadAgeLimit);
        settle_until_q <= t0_q[31:0] + settle_q;
      end
      if (plan_stage_q[1]) begin
        near_low_q  <= {1'b0, t0_q[31:0]} + {1'b0, near_offset_q};
        far_low_q   <= {1'b0, t0_q[31:0]} + {1'b0, far_offset_q};
        near_high_q <= t0_q[NS_W-1:32] - 32'(near_offset_q[31]);
        far_high_q  <= t0_q[NS_W-1:32] - 32'(far_offset_q[31]);
      end
      if (plan_stage_q[2]) begin
        opening_near_q <= {near_high_q + 32'(near_low_q[32]), near_low_q[31:0]};
        opening_far_q  <= {far_high_q + 32'(far_low_q[32]), far_low_q[31:0]};
      end
    end
  end

  // state

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= HEAL_IDLE;
      heal_query_valid <= 1'b0;
      hold_asked_q <= 1'b0;
      boundaries_q <= '0;
      switch_valid <= 1'b0;
      switch_mode <= MODE_NORMAL;
      open_failed <= 1'b0;
      abandoned <= 1'b0;
      abandon_reason <= ABANDON_NONE;
      confirm_lists_q <= '0;
      confirm_boundaries_q <= '0;
      join_open <= '0;
      join_far_q <= 1'b0;
      join_boundaries_q <= '0;
    end else begin
      heal_query_valid <= 1'b0;
      switch_valid <= 1'b0;
      join_open <= '0;
      if (state_q != HEAL_JOINED) begin
        join_boundaries_q <= '0;
      end else if (boundary_valid && join_boundaries_q != JoinBoundaries) begin
        join_boundaries_q <= join_boundaries_q + 1'b1;
      end
      if (state_q != HEAL_HOLD) begin
        hold_asked_q <= 1'b0;
      end else if (decided) begin
        hold_asked_q <= 1'b1;
      end
      if (!(state_q inside {HEAL_PLAN, HEAL_WRITE, HEAL_WAIT})) begin
        boundaries_q <= '0;
      end else if (boundary_valid && boundaries_q != 2'd3) begin
        boundaries_q <= boundaries_q + 1'b1;
      end
      open_failed <= 1'b0;
      abandoned   <= 1'b0;

      // confirmation lists sent, then boundaries waited for their answers
      if (state_q != HEAL_CONFIRM) begin
        confirm_lists_q <= '0;
        confirm_boundaries_q <= '0;
      end else begin
        if (dg_done && sys_dg.last && 32'(confirm_lists_q) != ConfirmLists) begin
          confirm_lists_q <= confirm_lists_q + 1'b1;
        end
        if (confirm_quiet && boundary_valid && 32'(confirm_boundaries_q) != ConfirmBoundaries) begin
          confirm_boundaries_q <= confirm_boundaries_q + 1'b1;
        end
      end

      if (state_q == HEAL_CONFIRM) begin
        if (!confirm_allowed || confirm_done) begin
          state_q <= HEAL_IDLE;
        end
        if (confirm_allowed && confirm_closed) begin
          open_failed <= 1'b1;
          state_q <= HEAL_IDLE;
        end else if (confirm_allowed && !confirm_done &&
                     32'(confirm_boundaries_q) == ConfirmBoundaries) begin
          abandoned <= 1'b1;
          abandon_reason <= ABANDON_UNANSWERED;
          state_q <= HEAL_IDLE;
        end
      end else if (!allowed) begin
        state_q <= HEAL_IDLE;
      end else begin
        case (state_q)
          HEAL_IDLE: state_q <= HEAL_POLL;
          HEAL_POLL: begin
            if (split) begin
              if (join_near_ready || join_far_ready) begin
                join_far_q <= !join_near_ready;
                if (join_near_ready ? near_exists : far_exists) begin
                  state_q <= HEAL_JOIN;
                end else begin
                  join_open <= join_near_ready ? 2'b01 : 2'b10;
                  state_q   <= HEAL_JOINED;
                end
              end
            end else if (near_link && far_link && (near_arrival_valid_q || !near_exists) &&
                         (far_arrival_valid_q || !far_exists)) begin
              state_q <= HEAL_QUERY;
              heal_query_valid <= 1'b1;
            end
          end
          HEAL_JOIN: begin
            if (write_taken_q) begin
              state_q <= HEAL_JOINED;
            end
          end
          // The manager restarts the unit when the copies show the line
          // joined; without that the port status is read again.
          HEAL_JOINED: begin
            if (join_boundaries_q == JoinBoundaries) begin
              state_q <= HEAL_IDLE;
            end
          end
          HEAL_QUERY: begin
            if (heal_answer_valid) begin
              state_q <= HEAL_HOLD;
            end
          end
          HEAL_HOLD: begin
            if (plan_start) begin
              state_q <= HEAL_PLAN;
            end else if (hold_failed) begin
              abandoned <= 1'b1;
              abandon_reason <= ABANDON_HOLD;
              state_q <= HEAL_STOPPED;
            end
          end
          // Opening times from a time read older than the margin allows at
          // t0 are not written, and the healing starts again from the reads.
          HEAL_PLAN: begin
            if (plan_stage_q[2] && !list_open_q) begin
              state_q <= reads_fresh_q ? HEAL_WRITE : HEAL_IDLE;
            end
          end
          HEAL_WRITE: begin
            if (!(send_near || send_far) || write_taken_q) begin
              state_q <= HEAL_WAIT;
            end else if (boundaries_q == 2'd2 && !list_open_q) begin
              state_q <= HEAL_POLL;
            end
          end
          HEAL_WAIT: begin
            // t0 is the third boundary after the plan
            if (boundaries_q == 2'd3 && switch_point) begin
              switch_valid <= 1'b1;
              switch_mode <= reversed_q ? MODE_REVERSED : MODE_NORMAL;
              state_q <= HEAL_CONFIRM;
            end
          end
          HEAL_STOPPED: ;
          default: state_q <= HEAL_IDLE;
        endcase
      end
    end
  end

  assign settle_until = settle_until_q;

  assign healing = state_q inside {HEAL_HOLD, HEAL_PLAN, HEAL_WRITE, HEAL_WAIT} ||
      (state_q == HEAL_QUERY);

  // returned block datagrams

  // The returned words pass a register first, so the walk below starts from
  // flops.
  logic  return_valid_q;
  // the byte count of a word is not needed, the chain gives the lengths
  /* verilator lint_off UNUSEDSIGNAL */
  word_t return_word_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid_q <= 1'b0;
      return_word_q  <= '0;
    end else begin
      return_valid_q <= sys_return_valid;
      return_word_q  <= sys_return_word;
    end
  end

  // The datagram chain of each returned system copy is walked as its words
  // pass, keeping the last 16 bytes. A datagram is at least 12 bytes long, so
  // at most one header ends in any word, and every datagram of this unit ends
  // before the header of the next one does.
  logic [WindowBytes-1:0][7:0] window_q;
  logic [WindowBytes-1:0][7:0] window;
  logic [   PosWidth-1:0]      word_end;
  logic [   PosWidth-1:0]      word_end_q;
  logic [   PosWidth-1:0]      header_q;
  logic                        walking_q;
  logic                        capture_q;
  logic                        capture_near_q;
  logic                        capture_long_q;
  logic                        capture_time_q;
  logic                        capture_mark_q;
  logic [   PosWidth-1:0]      capture_end_q;
  logic [   PosWidth-1:0]      header_end;
  logic                        header_here;
  logic [   PosWidth-1:0]      area_length;

  always_comb begin
    window = window_q;
    if (return_valid_q) begin
      window = {return_word_q.data, window_q[WindowBytes-1:4]};
    end
  end

  assign word_end = return_word_q.sof ? PosWidth'(3) : word_end_q + PosWidth'(4);
  assign header_end = header_q + PosWidth'(9);
  assign header_here = return_valid_q && walking_q && header_end <= word_end;

  function automatic logic [7:0] byte_at(input logic [WindowBytes-1:0][7:0] bytes,
                                         input logic [3:0] last, input logic [3:0] at);
    logic [3:0] back;
    logic [3:0] index;
    back  = last - at;
    index = 4'(WindowBytes - 1) - back;
    return bytes[index];
  endfunction

  logic [         7:0] dg_command;
  logic                dg_more;
  logic [        31:0] dg_address;
  logic [DG_LEN_W-1:0] dg_out;
  logic [DG_LEN_W-1:0] dg_in;
  logic                dg_mine_read_near;
  logic                dg_mine_read_far;
  logic                dg_long_read;
  logic                dg_mine_time_near;
  logic                dg_mine_time_far;
  logic                dg_mine_mark;

  always_comb begin
    dg_command = byte_at(window, word_end[3:0], header_q[3:0]);
    dg_more = byte_at(window, word_end[3:0], header_q[3:0] + 4'd1) >> 7 != 8'h00;
    dg_address = {
      byte_at(window, word_end[3:0], header_q[3:0] + 4'd5),
      byte_at(window, word_end[3:0], header_q[3:0] + 4'd4),
      byte_at(window, word_end[3:0], header_q[3:0] + 4'd3),
      byte_at(window, word_end[3:0], header_q[3:0] + 4'd2)
    };
    dg_out = DG_LEN_W'({
      byte_at(window, word_end[3:0], header_q[3:0] + 4'd7),
      byte_at(window, word_end[3:0], header_q[3:0] + 4'd6)
    });
    dg_in = DG_LEN_W'({
      byte_at(window, word_end[3:0], header_q[3:0] + 4'd9),
      byte_at(window, word_end[3:0], header_q[3:0] + 4'd8)
    });
  end

  assign area_length = PosWidth'(dg_out) + PosWidth'(dg_in);
  // The reads made after the switch are four bytes long, so that no read
  // queued before it is taken for a confirmation.
  assign dg_long_read = dg_in == ConfirmBytes;
  assign dg_mine_read_near = near_exists && dg_command == CMD_CFG_RD &&
      dg_address == {PortStatus, near_address_q} && (dg_in == StatusBytes || dg_long_read);
  assign dg_mine_read_far = far_exists && dg_command == CMD_CFG_RD &&
      dg_address == {PortStatus, far_address_q} && (dg_in == StatusBytes || dg_long_read);
  assign dg_mine_time_near = near_exists && dg_command == CMD_CFG_RD &&
      dg_address == {SystemTime, near_address_q} && dg_in == TimeBytes;
  assign dg_mine_time_far = far_exists && dg_command == CMD_CFG_RD &&
      dg_address == {SystemTime, far_address_q} && dg_in == TimeBytes;
  assign dg_mine_mark = dg_command == CMD_NOP && dg_address == LaunchMark && dg_out == TimeBytes &&
      dg_in == '0;

  logic capture_here;

  assign capture_here = return_valid_q && capture_q && capture_end_q <= word_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
      word_end_q <= '0;
      header_q <= '0;
      walking_q <= 1'b0;
      capture_q <= 1'b0;
      capture_near_q <= 1'b0;
      capture_long_q <= 1'b0;
      capture_time_q <= 1'b0;
      capture_mark_q <= 1'b0;
      capture_end_q <= '0;
    end else begin
      if (return_valid_q) begin
        window_q   <= window;
        word_end_q <= word_end;
      end
      if (return_valid_q && return_word_q.sof) begin
        walking_q <= 1'b1;
        capture_q <= 1'b0;
        header_q  <= PosWidth'(2);
      end else if (header_here) begin
        header_q  <= header_q + PosWidth'(12) + area_length;
        walking_q <= dg_more;
        if (dg_mine_read_near || dg_mine_read_far || dg_mine_time_near || dg_mine_time_far ||
            dg_mine_mark) begin
          capture_q <= 1'b1;
          capture_near_q <= dg_mine_read_near || dg_mine_time_near;
          capture_long_q <= dg_long_read && !dg_mine_mark;
          capture_time_q <= dg_mine_time_near || dg_mine_time_far;
          capture_mark_q <= dg_mine_mark;
          capture_end_q <= header_q + PosWidth'(11) + area_length;
        end
      end
      if (capture_here) begin
        capture_q <= 1'b0;
      end
      if (return_valid_q && return_word_q.eof) begin
        walking_q <= 1'b0;
        if (!capture_here) begin
          capture_q <= 1'b0;
        end
      end
    end
  end

  assign result_valid = capture_here;
  assign result_near = capture_near_q;
  assign result_wkc = {
    byte_at(window, word_end[3:0], capture_end_q[3:0]),
    byte_at(window, word_end[3:0], capture_end_q[3:0] - 4'd1)
  };
  assign result_status = byte_at(
      window, word_end[3:0], capture_end_q[3:0] - (capture_long_q ? 4'd5 : 4'd3)
  );
  assign result_word = {
    byte_at(window, word_end[3:0], capture_end_q[3:0] - 4'd2),
    byte_at(window, word_end[3:0], capture_end_q[3:0] - 4'd3),
    byte_at(window, word_end[3:0], capture_end_q[3:0] - 4'd4),
    byte_at(window, word_end[3:0], capture_end_q[3:0] - 4'd5)
  };
  assign result_status_read = result_valid && !capture_time_q && !capture_mark_q;

  assign arrivals_open = state_q inside {HEAL_POLL, HEAL_QUERY, HEAL_HOLD};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_valid_q <= 1'b0;
      mark_q <= '0;
      near_arrival_valid_q <= 1'b0;
      far_arrival_valid_q <= 1'b0;
      near_arrival_q <= '0;
      far_arrival_q <= '0;
      near_launch_q <= '0;
      far_launch_q <= '0;
    end else begin
      if (return_valid_q && return_word_q.sof) begin
        mark_valid_q <= 1'b0;
      end
      if (result_valid && capture_mark_q) begin
        mark_valid_q <= 1'b1;
        mark_q <= result_word;
      end
      if (result_valid && capture_time_q && result_wkc != '0 && mark_valid_q && arrivals_open) begin
        if (result_near) begin
          near_arrival_valid_q <= 1'b1;
          near_arrival_q <= result_word - mark_q;
          near_launch_q <= mark_q;
        end else begin
          far_arrival_valid_q <= 1'b1;
          far_arrival_q <= result_word - mark_q;
          far_launch_q <= mark_q;
        end
      end
      if (state_q == HEAL_IDLE) begin
        near_arrival_valid_q <= 1'b0;
        far_arrival_valid_q  <= 1'b0;
      end
    end
  end

  // A result counts only from the copy that reached the node, which is the one
  // with a nonzero WKC.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      near_link_q <= 1'b0;
      far_link_q  <= 1'b0;
    end else begin
      if (state_q == HEAL_IDLE) begin
        near_link_q <= 1'b0;
        far_link_q  <= 1'b0;
      end
      if (result_status_read && result_wkc != '0 && !capture_long_q && state_q == HEAL_POLL) begin
        if (result_near) begin
          near_link_q <= (result_status & Link1) != '0;
        end else begin
          far_link_q <= (result_status & Link0) != '0;
        end
      end
    end
  end

  // no link seen at a break while the nodes between were isolated
  logic launch_before_isolation;

  assign launch_before_isolation = mark_q - isolated_from >= 32'h8000_0000;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      near_quiet_q <= 1'b0;
      far_quiet_q  <= 1'b0;
    end else if (!isolated) begin
      near_quiet_q <= 1'b0;
      far_quiet_q  <= 1'b0;
    end else if (state_q == HEAL_POLL) begin
      if (!near_exists && !link[0]) begin
        near_quiet_q <= 1'b1;
      end
      if (!far_exists && !link[1]) begin
        far_quiet_q <= 1'b1;
      end
      // only a read whose copy was launched once the nodes were isolated
      if (result_status_read && result_wkc != '0 && !capture_long_q && mark_valid_q &&
          !launch_before_isolation) begin
        if (result_near && (result_status & Link1) == '0) begin
          near_quiet_q <= 1'b1;
        end
        if (!result_near && (result_status & Link0) == '0) begin
          far_quiet_q <= 1'b1;
        end
      end
    end
  end

  // confirmation after the switch: port 1 of node k and port 0 of node k+1
  // report open, and a port the main device stands in for is open already
  assign confirm_done = (near_open_q || !near_exists) && (far_open_q || !far_exists);
  assign confirm_closed = result_status_read && result_wkc != '0 && capture_long_q &&
      (result_near ? (result_status & Open1) == '0 : (result_status & Open0) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      near_open_q <= 1'b0;
      far_open_q  <= 1'b0;
    end else if (state_q != HEAL_CONFIRM) begin
      near_open_q <= 1'b0;
      far_open_q  <= 1'b0;
    end else if (result_status_read && result_wkc != '0 && capture_long_q) begin
      if (result_near) begin
        near_open_q <= near_open_q || (result_status & Open1) != '0;
      end else begin
        far_open_q <= far_open_q || (result_status & Open0) != '0;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        allowed,
        sys_dg_ready,
        sys_data_ready,
        sys_return_valid,
        heal_answer_valid,
        dc_hold_answer_valid
      }
  ))
  else $error("bdc_redundancy_heal: unknown control input");

  assert property (@(posedge clk) disable iff (!rst_n)
                   list_open_q && allowed && !sys_dg_ready && !sys_data_ready |=>
                   sys_dg_valid && $stable(
      sys_dg
  ))
  else $error("bdc_redundancy_heal: datagram list changed while the builder takes it");

  assert property (@(posedge clk) disable iff (!rst_n) sys_data_ready |-> list_open_q &&
                                                                           (list_write_q || dg_mark))
  else $error("bdc_redundancy_heal: output data asked for a read");

  assert property (@(posedge clk) disable iff (!rst_n) dg_taken && content_write |=>
                   !dg_taken || !list_open_q)
  else $error("bdc_redundancy_heal: next datagram taken before the write data");

  assert property (@(posedge clk) disable iff (!rst_n) abandoned |-> $past(
      state_q
  ) inside {HEAL_CONFIRM, HEAL_HOLD})
  else $error("bdc_redundancy_heal: healing given up outside its waits");

  assert property (@(posedge clk) disable iff (!rst_n) hold_failed && allowed |=>
                   state_q == HEAL_STOPPED && abandoned && abandon_reason == ABANDON_HOLD)
  else $error("bdc_redundancy_heal: failed HOLD answer not taken as the end of the healing");

  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == HEAL_STOPPED |-> !sys_dg_valid && !healing)
  else $error("bdc_redundancy_heal: datagrams offered by a healing given up");

  assert property (@(posedge clk) disable iff (!rst_n)
                   dg_taken && state_q == HEAL_CONFIRM |-> 32'(confirm_lists_q) < ConfirmLists ||
                                                           list_open_q)
  else $error("bdc_redundancy_heal: confirmation read past its bound");

  assert property (@(posedge clk) disable iff (!rst_n) hold_take |-> dc_hold_pending &&
                   dc_hold_answer.id == dc_hold_id && $past(
      hold_asked_q
  ))
  else $error("bdc_redundancy_heal: HOLD answer taken for a request not made");

  assert property (@(posedge clk) disable iff (!rst_n) join_open != '0 |-> split && isolated)
  else $error("bdc_redundancy_heal: port of the block joined without a split ring");

  assert property (@(posedge clk) disable iff (!rst_n) dg_taken && content_join |->
                   sys_dg.last && sys_dg.command == CMD_CFG_WR && !dg_mark)
  else $error("bdc_redundancy_heal: join write not a list of its own");

  assert property (@(posedge clk) disable iff (!rst_n) switch_valid |-> !healing)
  else $error("bdc_redundancy_heal: switch while still healing");

  assert property (@(posedge clk) disable iff (!rst_n) header_here |-> header_q + PosWidth'(
      WindowBytes
  ) > word_end)
  else $error("bdc_redundancy_heal: datagram header left the window");

  assert property (@(posedge clk) disable iff (!rst_n) capture_here |-> capture_end_q + PosWidth'(
      WindowBytes
  ) > word_end + PosWidth'(3))
  else $error("bdc_redundancy_heal: datagram result left the window");
`endif

endmodule
