module bdc_sync_pulse #(
    parameter type settings_t = bdc_pkg::bdc_sync_out_ctrl_t
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  settings_t                     settings,
    input  logic                          active,
    input  logic                          start,
    input  logic      [bdc_pkg::NS_W-1:0] start_ns,
    input  logic      [             31:0] fast_ns,
    input  logic      [             15:0] slow_multiple,
    input  logic      [             32:0] slow_ns,
    input  logic      [bdc_pkg::NS_W-1:0] now_ns,
    input  logic      [bdc_pkg::NS_W-1:0] sample_ns,
    input  logic                          stepped,
    input  logic                          grid_valid,
    input  logic      [bdc_pkg::NS_W-1:0] grid_ns,
    input  logic      [             15:0] grid_position,
    output logic                          sync_out
);

  import bdc_pkg::*;

  localparam int unsigned HalfW = 32;
  localparam int unsigned QuarterW = HalfW / 2;
  localparam int unsigned Contexts = 2;

  // Each boundary is taken up this long before it, so the pulse of a cycle
  // with phase zero is ready before the time reaches its rising edge.
  localparam logic [HalfW-1:0] MarkNs = 32'd32;

  typedef enum logic [2:0] {
    PREP_IDLE,
    PREP_BASE_HIGH,
    PREP_MARK_HIGH,
    PREP_WAIT,
    PREP_FALL_LOW,
    PREP_FALL_HIGH,
    PREP_ADVANCE,
    PREP_HOLD
  } prep_e;

  // settings stage
  logic             slow_setting_q;
  logic [HalfW-1:0] phase_setting_q;
  logic [HalfW-1:0] width_setting_q;
  logic             phase_fast_ok_q;
  logic             phase_slow_ok_q;
  logic             pulse_ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slow_setting_q  <= 1'b0;
      phase_setting_q <= '0;
      width_setting_q <= '0;
      phase_fast_ok_q <= 1'b0;
      phase_slow_ok_q <= 1'b0;
      pulse_ok_q      <= 1'b0;
    end else begin
      slow_setting_q  <= settings.slow;
      phase_setting_q <= settings.phase_ns;
      width_setting_q <= settings.width_ns;
      phase_fast_ok_q <= settings.phase_ns < fast_ns;
      phase_slow_ok_q <= {1'b0, settings.phase_ns} < slow_ns;
      pulse_ok_q      <= settings.enable && settings.width_ns != '0;
    end
  end

  // contexts, written by the boundary walk and retired in order
  logic  [    NS_W-1:0] context_rise_q         [Contexts];
  logic  [    NS_W-1:0] context_fall_q         [Contexts];
  logic  [   HalfW-1:0] context_width_q        [Contexts];
  logic  [Contexts-1:0] context_valid_q;
  logic  [Contexts-1:0] context_seen_q;
  logic  [Contexts-1:0] context_first_q;
  logic  [Contexts-1:0] context_stale_q;
  logic  [Contexts-1:0] context_rise_greater_q;
  logic  [Contexts-1:0] context_rise_equal_q;
  logic  [Contexts-1:0] context_rise_reached_q;
  logic  [Contexts-1:0] context_fall_greater_q;
  logic  [Contexts-1:0] context_fall_equal_q;
  logic  [Contexts-1:0] context_fall_reached_q;
  logic  [Contexts-1:0] context_rise_due;
  logic  [Contexts-1:0] context_fall_due;
  logic  [Contexts-1:0] context_retire;
  logic                 head_q;
  logic                 write_q;

  // boundary walk
  prep_e                prep_q;
  logic  [    NS_W-1:0] base_q;
  logic                 base_carry_q;
  logic  [    NS_W-1:0] mark_q;
  logic                 mark_borrow_q;
  logic  [        15:0] position_q;
  logic                 searching_q;
  logic                 slow_mode_q;
  logic                 prep_carry_q;
  logic                 mark_high_greater_q;
  logic                 mark_high_equal_q;
  logic                 mark_low_reached_q;
  logic                 mark_seen_q;
  logic                 mark_first_q;
  logic                 mark_due;
  logic                 mark_take;
  logic                 slow_next;
  logic                 pulse_wanted;
  logic                 context_free;
  logic  [        15:0] position_next;
  logic                 hold_pending_q;
  logic                 grid_pending_q;
  logic                 walk_free;
  logic                 grid_take;
  logic                 hold_take;
  logic                 head_due;

  // After a step the walk stops until the scheduler has found the boundary of
  // the new time, and then starts again there, so the pulses follow the cycles
  // that the ring runs. A context write in progress is finished first.
  assign walk_free = prep_q != PREP_IDLE && prep_q != PREP_FALL_LOW && prep_q != PREP_FALL_HIGH;
  assign grid_take = active && (grid_pending_q || grid_valid) && walk_free && !head_due;
  assign hold_take = active && (hold_pending_q || stepped) && walk_free && !grid_take;

  assign mark_due = mark_seen_q &&
      (mark_high_greater_q || (mark_high_equal_q && mark_low_reached_q));
  assign slow_next = (position_q == '0) ? slow_setting_q : slow_mode_q;
  assign pulse_wanted = pulse_ok_q && (slow_next ? phase_slow_ok_q : phase_fast_ok_q) &&
      (!slow_next || position_q == '0) && !(searching_q && mark_first_q);
  assign context_free = !context_valid_q[write_q];
  assign mark_take = prep_q == PREP_WAIT && mark_due && (!pulse_wanted || context_free) &&
      !grid_take && !hold_take;
  assign position_next = (position_q + 16'd1 >= slow_multiple) ? '0 : position_q + 16'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_q         <= PREP_IDLE;
      base_q         <= '0;
      base_carry_q   <= 1'b0;
      mark_q         <= '0;
      mark_borrow_q  <= 1'b0;
      position_q     <= '0;
      searching_q    <= 1'b0;
      slow_mode_q    <= 1'b0;
      prep_carry_q   <= 1'b0;
      write_q        <= 1'b0;
      hold_pending_q <= 1'b0;
      grid_pending_q <= 1'b0;
      for (int c = 0; c < Contexts; c++) begin
        context_rise_q[c]  <= '0;
        context_fall_q[c]  <= '0;
        context_width_q[c] <= '0;
      end
    end else if (!active) begin
      prep_q         <= PREP_IDLE;
      searching_q    <= 1'b0;
      write_q        <= 1'b0;
      hold_pending_q <= 1'b0;
      grid_pending_q <= 1'b0;
    end else if (grid_take) begin
      // a boundary of the new grid already behind the time is skipped
      base_q <= grid_ns;
      base_carry_q <= 1'b0;
      position_q <= grid_position;
      searching_q <= 1'b1;
      write_q <= 1'b0;
      grid_pending_q <= 1'b0;
      hold_pending_q <= stepped;
      prep_q <= PREP_BASE_HIGH;
    end else if (hold_take) begin
      hold_pending_q <= 1'b0;
      grid_pending_q <= grid_pending_q || grid_valid;
      prep_q <= PREP_HOLD;
    end else begin
      if (stepped) begin
        hold_pending_q <= 1'b1;
      end
      if (grid_valid) begin
        grid_pending_q <= 1'b1;
      end
      case (prep_q)
        PREP_IDLE: begin
          if (start) begin
            base_q       <= start_ns;
            base_carry_q <= 1'b0;
            position_q   <= '0;
            searching_q  <= 1'b1;
            prep_q       <= PREP_BASE_HIGH;
          end
        end
        PREP_BASE_HIGH: begin
          base_q[NS_W-1:HalfW] <= base_q[NS_W-1:HalfW] + HalfW'(base_carry_q);
          {mark_borrow_q, mark_q[HalfW-1:0]} <= {1'b0, base_q[HalfW-1:0]} - {1'b0, MarkNs};
          prep_q <= PREP_MARK_HIGH;
        end
        PREP_MARK_HIGH: begin
          mark_q[NS_W-1:HalfW] <= base_q[NS_W-1:HalfW] - HalfW'(mark_borrow_q);
          prep_q <= PREP_WAIT;
        end
        PREP_WAIT: begin
          // a boundary already behind the time when the walk reaches it is
          // skipped while searching for the first cycle after the start
          if (mark_seen_q && !mark_due) begin
            searching_q <= 1'b0;
          end
          if (mark_take) begin
            if (position_q == '0) begin
              slow_mode_q <= slow_setting_q;
            end
            if (pulse_wanted) begin
              {prep_carry_q, context_rise_q[write_q][HalfW-1:0]} <=
                  {1'b0, base_q[HalfW-1:0]} + {1'b0, phase_setting_q};
              context_width_q[write_q] <= width_setting_q;
              prep_q <= PREP_FALL_LOW;
            end else begin
              prep_q <= PREP_ADVANCE;
            end
          end
        end
        PREP_FALL_LOW: begin
          context_rise_q[write_q][NS_W-1:HalfW] <= base_q[NS_W-1:HalfW] + HalfW'(prep_carry_q);
          {prep_carry_q, context_fall_q[write_q][HalfW-1:0]} <=
              {1'b0, context_rise_q[write_q][HalfW-1:0]} + {1'b0, context_width_q[write_q]};
          prep_q <= PREP_FALL_HIGH;
        end
        PREP_FALL_HIGH: begin
          context_fall_q[write_q][NS_W-1:HalfW] <=
              context_rise_q[write_q][NS_W-1:HalfW] + HalfW'(prep_carry_q);
          write_q <= !write_q;
          prep_q <= PREP_ADVANCE;
        end
        PREP_ADVANCE: begin
          {base_carry_q, base_q[HalfW-1:0]} <= {1'b0, base_q[HalfW-1:0]} + {1'b0, fast_ns};
          position_q <= position_next;
          prep_q <= PREP_BASE_HIGH;
        end
        PREP_HOLD: begin
        end
        default: begin
          prep_q <= PREP_IDLE;
        end
      endcase
    end
  end

  // boundary compare, split in halves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_high_greater_q <= 1'b0;
      mark_high_equal_q   <= 1'b0;
      mark_low_reached_q  <= 1'b0;
      mark_seen_q         <= 1'b0;
      mark_first_q        <= 1'b0;
    end else begin
      mark_high_greater_q <= now_ns[NS_W-1:HalfW] > mark_q[NS_W-1:HalfW];
      mark_high_equal_q   <= now_ns[NS_W-1:HalfW] == mark_q[NS_W-1:HalfW];
      mark_low_reached_q  <= now_ns[HalfW-1:0] >= mark_q[HalfW-1:0];
      mark_seen_q         <= active && prep_q == PREP_WAIT && !mark_take;
      mark_first_q        <= active && prep_q == PREP_WAIT && !mark_take && !mark_seen_q;
    end
  end

  // context compares, split in halves
  for (genvar c = 0; c < Contexts; c++) begin : g_context
    logic written;

    assign written = active && prep_q == PREP_FALL_HIGH && write_q == 1'(c);
    assign context_rise_due[c] = context_rise_greater_q[c] ||
        (context_rise_equal_q[c] && context_rise_reached_q[c]);
    assign context_fall_due[c] = context_fall_greater_q[c] ||
        (context_fall_equal_q[c] && context_fall_reached_q[c]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        context_valid_q[c]        <= 1'b0;
        context_seen_q[c]         <= 1'b0;
        context_first_q[c]        <= 1'b0;
        context_stale_q[c]        <= 1'b0;
        context_rise_greater_q[c] <= 1'b0;
        context_rise_equal_q[c]   <= 1'b0;
        context_rise_reached_q[c] <= 1'b0;
        context_fall_greater_q[c] <= 1'b0;
        context_fall_equal_q[c]   <= 1'b0;
        context_fall_reached_q[c] <= 1'b0;
      end else begin
        context_rise_greater_q[c] <= now_ns[NS_W-1:HalfW] > context_rise_q[c][NS_W-1:HalfW];
        context_rise_equal_q[c] <= now_ns[NS_W-1:HalfW] == context_rise_q[c][NS_W-1:HalfW];
        context_rise_reached_q[c] <= now_ns[HalfW-1:0] >= context_rise_q[c][HalfW-1:0];
        context_fall_greater_q[c] <= now_ns[NS_W-1:HalfW] > context_fall_q[c][NS_W-1:HalfW];
        context_fall_equal_q[c] <= now_ns[NS_W-1:HalfW] == context_fall_q[c][NS_W-1:HalfW];
        context_fall_reached_q[c] <= now_ns[HalfW-1:0] >= context_fall_q[c][HalfW-1:0];
        context_seen_q[c] <= active && context_valid_q[c] && !context_retire[c];
        context_first_q[c]     <= active && context_valid_q[c] && !context_retire[c] &&
            !context_seen_q[c];
        if (!active || context_retire[c] || grid_take) begin
          context_valid_q[c] <= 1'b0;
        end else if (written) begin
          context_valid_q[c] <= 1'b1;
        end
        // a rise first seen on the first compare or on a stepped time is stale
        if (written) begin
          context_stale_q[c] <= 1'b0;
        end else if (context_seen_q[c] && context_rise_due[c] &&
                     (context_first_q[c] || stepped)) begin
          context_stale_q[c] <= 1'b1;
        end
      end
    end
  end

  // head decision
  logic head_clean;
  logic rise_clean;
  logic rise_anchor;

  assign head_due = active && context_seen_q[head_q] && context_rise_due[head_q];
  assign head_clean = !context_first_q[head_q] && !context_stale_q[head_q] && !stepped;
  assign rise_clean = head_due && head_clean;
  assign rise_anchor = head_due && !head_clean && !context_fall_due[head_q];

  always_comb begin
    context_retire = '0;
    context_retire[head_q] = head_due;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= 1'b0;
    end else if (!active || grid_take) begin
      head_q <= 1'b0;
    end else if (head_due) begin
      head_q <= !head_q;
    end
  end

  // fall of the pulse on the output
  logic [    NS_W-1:0] fall_q;
  logic                fall_valid_q;
  logic [   HalfW-1:0] width_q;
  logic                fall_seen_q;
  logic                fall_high_greater_q;
  logic                fall_high_equal_q;
  logic                fall_low_reached_q;
  logic                fall_reached;
  logic [  QuarterW:0] remaining_low_q;
  logic [QuarterW-1:0] remaining_high_q;
  logic [QuarterW-1:0] remaining_high_less_q;
  logic [   HalfW-1:0] remaining;
  logic [   HalfW-1:0] left_q;
  logic                left_valid_q;
  logic                just_rose_q;
  logic                anchoring_q;
  logic [   HalfW-1:0] anchor_high_q;
  logic                anchor_carry_q;
  logic [   HalfW-1:0] anchor_extra_q;
  logic [   HalfW-1:0] step_extra;
  logic [     HalfW:0] anchor_sum_rise;
  logic [     HalfW:0] anchor_sum_step;
  logic                fall_due;
  logic                step_anchor;
  logic                fall_load;

  assign fall_reached = fall_high_greater_q || (fall_high_equal_q && fall_low_reached_q);
  assign remaining = {
    remaining_low_q[QuarterW] ? remaining_high_less_q : remaining_high_q,
    remaining_low_q[QuarterW-1:0]
  };
  assign fall_due = just_rose_q ? context_fall_due[!head_q] : (fall_seen_q && fall_reached);
  assign step_anchor = active && sync_out && stepped && !rise_clean && !rise_anchor;
  assign fall_load = rise_clean || rise_anchor || step_anchor || anchoring_q;

  // The width left before a step is kept across it, less the 2 ns of the
  // tick that carried the step. Without a fresh figure the extra of a step
  // just taken or the whole width is used, which can only lengthen the pulse.
  assign step_extra = left_valid_q ? left_q : (anchoring_q ? anchor_extra_q : width_q);
  assign anchor_sum_rise = {1'b0, sample_ns[HalfW-1:0]} + {1'b0, context_width_q[head_q]};
  assign anchor_sum_step = {1'b0, sample_ns[HalfW-1:0]} + {1'b0, step_extra};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fall_high_greater_q   <= 1'b0;
      fall_high_equal_q     <= 1'b0;
      fall_low_reached_q    <= 1'b0;
      fall_seen_q           <= 1'b0;
      remaining_low_q       <= '0;
      remaining_high_q      <= '0;
      remaining_high_less_q <= '0;
      left_q                <= '0;
      left_valid_q          <= 1'b0;
    end else begin
      fall_high_greater_q   <= now_ns[NS_W-1:HalfW] > fall_q[NS_W-1:HalfW];
      fall_high_equal_q     <= now_ns[NS_W-1:HalfW] == fall_q[NS_W-1:HalfW];
      fall_low_reached_q    <= now_ns[HalfW-1:0] >= fall_q[HalfW-1:0];
      fall_seen_q           <= fall_valid_q && !fall_load;
      left_valid_q          <= fall_seen_q && !fall_load;

      // The time left to the fall is taken in two halves, with the high half
      // ready for either borrow, because the whole 32-bit subtraction from the
      // system time misses the core clock.
      remaining_low_q       <= {1'b0, fall_q[QuarterW-1:0]} - {1'b0, now_ns[QuarterW-1:0]};
      remaining_high_q      <= fall_q[HalfW-1:QuarterW] - now_ns[HalfW-1:QuarterW];
      remaining_high_less_q <= fall_q[HalfW-1:QuarterW] + ~now_ns[HalfW-1:QuarterW];

      if (fall_reached || remaining <= 32'd2) begin
        left_q <= '0;
      end else begin
        left_q <= remaining - 32'd2;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_out       <= 1'b0;
      fall_q         <= '0;
      fall_valid_q   <= 1'b0;
      width_q        <= '0;
      just_rose_q    <= 1'b0;
      anchoring_q    <= 1'b0;
      anchor_high_q  <= '0;
      anchor_carry_q <= 1'b0;
      anchor_extra_q <= '0;
    end else if (!active) begin
      sync_out     <= 1'b0;
      fall_valid_q <= 1'b0;
      just_rose_q  <= 1'b0;
      anchoring_q  <= 1'b0;
    end else begin
      just_rose_q <= rise_clean;
      if (rise_clean) begin
        sync_out     <= 1'b1;
        fall_q       <= context_fall_q[head_q];
        fall_valid_q <= 1'b1;
        width_q      <= context_width_q[head_q];
        anchoring_q  <= 1'b0;
      end else if (rise_anchor || step_anchor) begin
        // the new fall is the stepped time plus the width to keep
        sync_out <= 1'b1;
        fall_valid_q <= 1'b0;
        anchoring_q <= 1'b1;
        anchor_high_q <= sample_ns[NS_W-1:HalfW];
        if (rise_anchor) begin
          {anchor_carry_q, fall_q[HalfW-1:0]} <= anchor_sum_rise;
          anchor_extra_q <= context_width_q[head_q];
          width_q <= context_width_q[head_q];
        end else begin
          {anchor_carry_q, fall_q[HalfW-1:0]} <= anchor_sum_step;
          anchor_extra_q <= step_extra;
        end
      end else if (anchoring_q) begin
        fall_q[NS_W-1:HalfW] <= anchor_high_q + HalfW'(anchor_carry_q);
        fall_valid_q <= 1'b1;
        anchoring_q <= 1'b0;
      end else if (sync_out && fall_due) begin
        sync_out     <= 1'b0;
        fall_valid_q <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  logic [3:0] step_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_history_q <= '0;
    end else begin
      step_history_q <= {step_history_q[2:0], stepped};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sync_out))
  else $error("bdc_sync_pulse: unknown output");

  assert property (@(posedge clk) disable iff (!rst_n) !active |=> !sync_out)
  else $error("bdc_sync_pulse: output high while the ring is not running");

  assert property (@(posedge clk) disable iff (!rst_n) grid_take |-> grid_position < slow_multiple)
  else $error("bdc_sync_pulse: new grid position past the slow cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
                   active && prep_q == PREP_FALL_LOW |-> !context_valid_q[write_q])
  else $error("bdc_sync_pulse: context written while in use");

  // split time left against the whole difference
  logic [HalfW-1:0] difference;

  assign difference = fall_q[HalfW-1:0] - now_ns[HalfW-1:0];

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> remaining == $past(difference))
  else $error("bdc_sync_pulse: time left to the fall differs from the difference");

  // contexts retire in time order
  assert property (@(posedge clk) disable iff (!rst_n)
                   active && &context_valid_q |->
                   context_rise_q[head_q] <= context_rise_q[!head_q])
  else $error("bdc_sync_pulse: contexts out of order");

  // the fall is never further ahead than the width, so no step holds the
  // output high
  assert property (@(posedge clk) disable iff (!rst_n)
                   active && sync_out && fall_seen_q && !fall_reached && step_history_q == '0 &&
                   !stepped |-> remaining <= width_q)
  else $error("bdc_sync_pulse: fall further ahead than the width");
`endif

endmodule
