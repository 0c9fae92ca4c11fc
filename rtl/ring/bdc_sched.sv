module bdc_sched #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type table_req_t = bdc_pkg::bdc_table_req_t,
    parameter type table_rsp_t = bdc_pkg::bdc_table_rsp_t,
    parameter type table_read_t = bdc_pkg::bdc_table_read_t,
    parameter type build_req_t = bdc_pkg::bdc_build_req_t,
    parameter type cycle_event_t = bdc_pkg::bdc_cycle_event_t,
    parameter type map_t = bdc_pkg::bdc_time_map_t
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    // the ring settings also serve the builder and the tracker
    /* verilator lint_off UNUSEDSIGNAL */
    input  bdc_pkg::bdc_ring_ctrl_t                        ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    [   bdc_pkg::NS_W-1:0] now_ns,
    input  map_t                                           tx_map,
    input  logic                    [ bdc_pkg::COPIES-1:0] launch_copies,
    input  logic                                           broken,
    input  logic                    [bdc_pkg::EPOCH_W-1:0] epoch,
    // the last step: the epoch before it and its step cycle, whose frames
    // and those of later cycles are dropped, while earlier ones are kept
    output logic                                           step_keep,
    output logic                    [bdc_pkg::EPOCH_W-1:0] step_epoch,
    output logic                    [bdc_pkg::CYCLE_W-1:0] step_cycle,
    // register access
    input  logic                                           table_req_valid,
    output logic                                           table_req_ready,
    input  table_req_t                                     table_req,
    output logic                                           table_rsp_valid,
    output table_rsp_t                                     table_rsp,
    // builder read
    input  logic                                           build_read_valid,
    output logic                                           build_read_ready,
    input  table_read_t                                    build_read,
    output logic                                           build_data_valid,
    output table_rsp_t                                     build_data,
    // return processor read
    input  logic                                           return_read_valid,
    output logic                                           return_read_ready,
    input  table_read_t                                    return_read,
    output logic                                           return_data_valid,
    output table_rsp_t                                     return_data,
    // build requests
    output logic                                           build_req_valid,
    input  logic                                           build_req_ready,
    output build_req_t                                     build_req,
    input  logic                                           build_done,
    // tracker: no frame of bank b in flight
    input  logic                    [                 1:0] bank_idle,
    // cycle events
    output logic                                           cycle_closed_valid,
    output cycle_event_t                                   cycle_closed,
    output logic                                           cycle_swap_valid,
    output cycle_event_t                                   cycle_swap,
    // next cyclic launch per copy port
    output logic                    [ bdc_pkg::COPIES-1:0] next_launch_valid,
    output logic                    [   bdc_pkg::NS_W-1:0] next_launch_ns    [bdc_pkg::COPIES],
    // errors
    output logic                                           table_error_valid,
    output logic                    [ bdc_pkg::SLOT_W-1:0] table_error_slot,
    output logic                                           launch_unmapped,
    // requests of the last run still held by the builder
    output logic                                           draining,
    // first boundary after a step and its position in the slow cycle
    output logic                                           grid_valid,
    output logic                    [   bdc_pkg::NS_W-1:0] grid_ns,
    output logic                    [                15:0] grid_position,
    // table banks, for RING_TABLE_STATUS, RING_GAP and the TABLE cause
    output logic                                           table_bank,
    output logic                                           table_busy,
    output logic                                           table_pending,
    output logic                                           table_rejected,
    output logic                    [                 3:0] table_reason,
    output logic                    [                31:0] table_gap,
    output logic                                           table_event
);

  import bdc_pkg::*;

  localparam int unsigned PendingDepth = 4;
  localparam int unsigned LaunchQueueDepth = 32;
  localparam int unsigned DoneWidth = 16;
  // After a step the first build time is kept this far after the sampled
  // time, which covers the search and the cursors' first items.
  localparam logic [31:0] StepMarginNs = 32'd1024;


  // run control

  typedef enum logic [2:0] {
    RUN_IDLE,
    RUN_SLOW_LENGTH,
    RUN_SEARCH,
    RUN_START,
    RUN_ACTIVE
  } run_e;

  run_e            run_q;
  logic            draining_q;
  logic            request_idle;
  logic [NS_W-1:0] start_ns_q;
  logic [    31:0] fast_ns_q;
  logic [    15:0] slow_multiple_q;
  logic [    31:0] lead_ns_q;
  logic [    31:0] slow_ns_q;
  logic [    15:0] slow_steps_q;
  logic            running;
  logic            cursor_start;
  logic            enable_q;
  logic            stopping_q;
  logic            stop_done;
  logic            summing_q;
  logic            search_go_q;
  logic [NS_W-1:0] first_ns_q;
  logic [CYCLE_W-1:0] first_cycle_q;
  logic               anchor_busy;
  logic               anchor_done;
  logic [   NS_W-1:0] anchor_slow_boundary_ns;
  logic [CYCLE_W-1:0] anchor_slow_index;

  // The enable is taken through a flop, so no output of the scheduler
  // depends on the settings input within the cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= ctrl.enable;
    end
  end

  // The slow cycle length is summed one fast cycle a step, to avoid a
  // multiplier. Settings are taken when the ring is enabled.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= RUN_IDLE;
      summing_q <= 1'b0;
      search_go_q <= 1'b0;
      first_ns_q <= '0;
      first_cycle_q <= '0;
      start_ns_q <= '0;
      fast_ns_q <= '0;
      slow_multiple_q <= '0;
      lead_ns_q <= '0;
    end else if (stopping_q) begin
      // a new enable waits for the end of the stop
      if (stop_done) begin
        run_q <= RUN_IDLE;
      end
    end else if (!enable_q) begin
      run_q <= RUN_IDLE;
      summing_q <= 1'b0;
      search_go_q <= 1'b0;
    end else begin
      case (run_q)
        // A new run waits until the builder has finished the requests of the
        // last one and no count conversion is left, because their done
        // pulses and responses would be counted in the new run.
        RUN_IDLE: begin
          start_ns_q <= ctrl.start_ns;
          fast_ns_q <= ctrl.fast_cycle_ns;
          slow_multiple_q <= (ctrl.slow_multiple == '0) ? 16'd1 : ctrl.slow_multiple;
          lead_ns_q <= ctrl.lead_ns;
          if (!draining_q && request_idle && !anchor_busy) begin
            run_q <= RUN_SLOW_LENGTH;
            summing_q <= 1'b1;
          end
        end
        RUN_SLOW_LENGTH: begin
          if (slow_steps_q + 1'b1 == slow_multiple_q) begin
            run_q <= RUN_SEARCH;
            search_go_q <= 1'b1;
            summing_q <= 1'b0;
          end
        end
        // the first slow boundary whose lead point lies ahead
        RUN_SEARCH: begin
          search_go_q <= 1'b0;
          if (anchor_done) begin
            first_ns_q <= anchor_slow_boundary_ns;
            first_cycle_q <= anchor_slow_index;
            run_q <= RUN_START;
          end
        end
        RUN_START: begin
          run_q <= RUN_ACTIVE;
        end
        default: begin
        end
      endcase
    end
  end

  // The sum steps on its own flag, which keeps the state decode off the
  // carry chain.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slow_ns_q <= '0;
      slow_steps_q <= '0;
    end else if (summing_q) begin
      slow_ns_q <= slow_ns_q + fast_ns_q;
      slow_steps_q <= slow_steps_q + 1'b1;
    end else if (run_q == RUN_IDLE) begin
      slow_ns_q <= '0;
      slow_steps_q <= '0;
    end
  end

  assign running = (enable_q || stopping_q) && (run_q == RUN_START || run_q == RUN_ACTIVE);
  assign cursor_start = enable_q && run_q == RUN_START;

  // time steps

  // A step of system time comes with a new epoch in the same cycle. The
  // frames of the cycle in progress that were not yet requested are then
  // requested at once with the old epoch, so the builder takes a tag for
  // each, drops it and reports it not launched, and their slots retire with
  // zero inputs. The pacer then stops, drops what it has walked and searches
  // the first boundary of the grid whose lead point lies ahead of the first
  // value of the new time. Requests made before the step carry the old epoch
  // and are dropped by the builder or the transmit mux.
  logic [EPOCH_W-1:0] epoch_q;
  logic               step_request_q;
  logic               step_seen;
  logic [   NS_W-1:0] step_now_q;
  logic               skipping_q;
  logic [EPOCH_W-1:0] skip_epoch_q;
  logic               skip_end;
  logic               withdrawing_q;
  logic               withdraw_end;
  logic               cycle_end_next;
  logic               request_withdrawn;
  logic               request_empty;
  logic               open_next;
  logic               anchor_start;
  logic [   NS_W-1:0] anchor_boundary_ns;
  logic [       15:0] anchor_position;
  logic               stepping;
  // cycles left before the step's record is final
  logic [        1:0] keep_wait_q;
  logic               restart_pending;
  logic               open_q;

  assign step_seen = epoch != epoch_q && enable_q && !stopping_q && run_q != RUN_IDLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= '0;
      step_request_q <= 1'b0;
      step_now_q <= '0;
      skipping_q <= 1'b0;
      skip_epoch_q <= '0;
    end else begin
      epoch_q <= epoch;
      if (step_seen) begin
        step_request_q <= 1'b1;
        step_now_q <= now_ns;
      end else if (anchor_start || !enable_q || run_q == RUN_IDLE) begin
        step_request_q <= 1'b0;
      end
      // only a cycle still open has slots left to record
      if (step_seen && running && run_q == RUN_ACTIVE && open_q && !stepping) begin
        skipping_q <= 1'b1;
        skip_epoch_q <= epoch_q;
      end else if (skip_end || !running) begin
        skipping_q <= 1'b0;
      end
    end
  end

  assign anchor_start = step_request_q && running && run_q == RUN_ACTIVE && !anchor_busy &&
      !restart_pending && !skipping_q && keep_wait_q == '0;
  assign stepping = step_request_q || anchor_busy || anchor_done;

  bdc_sched_anchor u_anchor (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (anchor_start || search_go_q),
      .cancel          (!enable_q),
      .now_ns          (run_q == RUN_SEARCH ? now_ns : step_now_q),
      .grid_ns         (start_ns_q),
      .fast_ns         (fast_ns_q),
      .slow_ns         (slow_ns_q),
      .slow_multiple   (slow_multiple_q),
      .lead_ns         (lead_ns_q),
      .margin_ns       (run_q == RUN_SEARCH ? 32'd0 : StepMarginNs),
      .busy            (anchor_busy),
      .done            (anchor_done),
      .boundary_ns     (anchor_boundary_ns),
      .slow_boundary_ns(anchor_slow_boundary_ns),
      .position        (anchor_position),
      .slow_index      (anchor_slow_index)
  );

  assign grid_valid = anchor_done && running;
  assign grid_ns = anchor_boundary_ns;
  assign grid_position = anchor_position;

  // table banks

  logic [       1:0] list_read;
  logic [  SLOT_W:0] list_address[2];
  bdc_slot_t         list_data   [2];
  logic              swap_ready;
  logic              swap_now;
  logic              old_requests_done;
  logic [15:0]       table_multiple;

  assign table_multiple = ctrl.slow_multiple;

  bdc_sched_table #(
      .Cfg         (Cfg),
      .table_req_t (table_req_t),
      .table_rsp_t (table_rsp_t),
      .table_read_t(table_read_t)
  ) u_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .fast_cycle_ns    (ctrl.fast_cycle_ns),
      .slow_multiple    (table_multiple),
      .running          (running),
      .table_req_valid  (table_req_valid),
      .table_req_ready  (table_req_ready),
      .table_req        (table_req),
      .table_rsp_valid  (table_rsp_valid),
      .table_rsp        (table_rsp),
      .list_read        (list_read),
      .list_address     (list_address),
      .list_data        (list_data),
      .build_read_valid (build_read_valid),
      .build_read_ready (build_read_ready),
      .build_read       (build_read),
      .build_data_valid (build_data_valid),
      .build_data       (build_data),
      .return_read_valid(return_read_valid),
      .return_read_ready(return_read_ready),
      .return_read      (return_read),
      .return_data_valid(return_data_valid),
      .return_data      (return_data),
      .swap_ready       (swap_ready),
      .swap_now         (swap_now),
      .old_requests_done(old_requests_done),
      .bank_idle        (bank_idle),
      .active_bank      (table_bank),
      .busy             (table_busy),
      .pending          (table_pending),
      .rejected         (table_rejected),
      .reason           (table_reason),
      .gap_ns           (table_gap),
      .table_event      (table_event)
  );

  // The lists are walked from the walk bank. A swap takes effect at the
  // build request of slot 0 of a slow cycle, which carries the new bank. The
  // walk bank then turns, and both cursors start again at that boundary, the
  // fast one after slot 0.
  logic               walk_bank_q;
  logic               restart_q;
  logic [   NS_W-1:0] restart_ns_q;
  logic [CYCLE_W-1:0] restart_cycle_q;
  logic               swap_fire;
  logic               fire_bank;
  logic               cursor_restart;
  logic [   NS_W-1:0] cursor_start_ns;
  logic [CYCLE_W-1:0] cursor_start_cycle;

  logic [   NS_W-1:0] slow_start_ns;
  logic [CYCLE_W-1:0] anchor_cycle;
  logic               walking;
  logic               listing;

  assign restart_pending = restart_q;
  assign walking = running && !stepping && !stopping_q;
  assign listing = walking || skipping_q || withdrawing_q;
  assign cursor_restart = cursor_start || restart_q || (anchor_done && running);
  assign cursor_start_ns = anchor_done ? anchor_boundary_ns :
      (restart_q ? restart_ns_q : first_ns_q);
  assign slow_start_ns = anchor_done ? anchor_slow_boundary_ns :
      (restart_q ? restart_ns_q : first_ns_q);
  assign cursor_start_cycle = anchor_done ? anchor_cycle :
      (restart_q ? restart_cycle_q : first_cycle_q);

  // fast and slow lists

  logic               fast_valid;
  logic               fast_ready;
  logic               fast_boundary;
  logic               fast_build;
  logic [ SLOT_W-1:0] fast_slot;
  logic [CYCLE_W-1:0] fast_cycle;
  logic [   NS_W-1:0] fast_launch_ns;
  logic [   NS_W-1:0] fast_lead_ns;
  logic               fast_error_valid;
  logic [ SLOT_W-1:0] fast_error_slot;
  logic               slow_valid;
  logic               slow_ready;
  logic               slow_boundary;
  logic               slow_build;
  logic [ SLOT_W-1:0] slow_slot;
  // slow items take the cycle of the fast boundary before them
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CYCLE_W-1:0] slow_cycle;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   NS_W-1:0] slow_launch_ns;
  logic [   NS_W-1:0] slow_lead_ns;
  logic               slow_error_valid;
  logic [ SLOT_W-1:0] slow_error_slot;

  bdc_sched_cursor #(
      .Cfg(Cfg)
  ) u_fast (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (listing || (anchor_done && running)),
      .start         (cursor_restart),
      .start_cycle   (cursor_start_cycle),
      .start_after_boundary(restart_q),
      .cycle_class   (CLASS_FAST),
      .bank          (walk_bank_q),
      .start_ns      (cursor_start_ns),
      .period_ns     (fast_ns_q),
      .lead_ns       (lead_ns_q),
      .slot_read     (list_read[0]),
      .slot_address  (list_address[0]),
      .slot_data     (list_data[0]),
      .item_valid    (fast_valid),
      .item_ready    (fast_ready),
      .item_boundary (fast_boundary),
      .item_build    (fast_build),
      .item_slot     (fast_slot),
      .item_cycle    (fast_cycle),
      .item_launch_ns(fast_launch_ns),
      .item_lead_ns  (fast_lead_ns),
      .error_valid   (fast_error_valid),
      .error_slot    (fast_error_slot)
  );

  bdc_sched_cursor #(
      .Cfg(Cfg)
  ) u_slow (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (listing || (anchor_done && running)),
      .start         (cursor_restart),
      .start_cycle   (cursor_start_cycle),
      .start_after_boundary(1'b0),
      .cycle_class   (CLASS_SLOW),
      .bank          (walk_bank_q),
      .start_ns      (slow_start_ns),
      .period_ns     (slow_ns_q),
      .lead_ns       (lead_ns_q),
      .slot_read     (list_read[1]),
      .slot_address  (list_address[1]),
      .slot_data     (list_data[1]),
      .item_valid    (slow_valid),
      .item_ready    (slow_ready),
      .item_boundary (slow_boundary),
      .item_build    (slow_build),
      .item_slot     (slow_slot),
      .item_cycle    (slow_cycle),
      .item_launch_ns(slow_launch_ns),
      .item_lead_ns  (slow_lead_ns),
      .error_valid   (slow_error_valid),
      .error_slot    (slow_error_slot)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_error_valid <= 1'b0;
      table_error_slot  <= '0;
    end else begin
      table_error_valid <= fast_error_valid || slow_error_valid;
      table_error_slot  <= fast_error_valid ? fast_error_slot : slow_error_slot;
    end
  end

  // merge in launch order

  typedef struct packed {
    logic               boundary;
    logic               build;
    logic               slow_boundary;
    logic [SLOT_W-1:0]  slot;
    logic [CYCLE_W-1:0] cycle;
    logic [NS_W-1:0]    launch_ns;
    logic [NS_W-1:0]    lead_ns;
    logic               bank;
  } next_t;

  logic                         compare_valid_q;
  logic                         fast_high_less_q;
  logic                         high_equal_q;
  logic                         fast_low_not_greater_q;
  logic                         pick_fast;
  logic                         select;
  logic                         pop_fast;
  logic                         pop_slow;
  logic                         next_valid_q;
  next_t                        next_q;
  logic                         fire;
  logic                         next_free;
  logic         [  CYCLE_W-1:0] cycle_q;
  logic         [         15:0] slow_position_q;
  logic         [         15:0] slow_position_next;
  logic                         closing;
  logic                         closed_pending_q;
  cycle_event_t                 closed_event_q;
  logic         [DoneWidth-1:0] closed_target_q;
  logic         [DoneWidth-1:0] fired_count_q;
  logic         [DoneWidth-1:0] resolved_count_q;
  logic                         resolved_all;

  // The 64-bit order compare is split into registered halves. A pop makes
  // the next compare wait one cycle for the new heads.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid_q <= 1'b0;
      fast_high_less_q <= 1'b0;
      high_equal_q <= 1'b0;
      fast_low_not_greater_q <= 1'b0;
    end else begin
      compare_valid_q <= listing && fast_valid && slow_valid && !pop_fast && !pop_slow &&
          !swap_fire && !restart_q;
      fast_high_less_q <= fast_launch_ns[NS_W-1:32] < slow_launch_ns[NS_W-1:32];
      high_equal_q <= fast_launch_ns[NS_W-1:32] == slow_launch_ns[NS_W-1:32];
      fast_low_not_greater_q <= fast_launch_ns[31:0] <= slow_launch_ns[31:0];
    end
  end

  assign pick_fast = fast_high_less_q || (high_equal_q && fast_low_not_greater_q);
  assign next_free = !next_valid_q || fire;

  // A cycle closes when the next boundary is chosen with its work done. Only
  // an open cycle closes, which leaves out the first boundary of a run and a
  // boundary chosen again after a step.
  assign closing = pick_fast && fast_boundary && (open_q || (fire && next_q.boundary));
  // While the step cycle is recorded, the walk stops at the next boundary.
  assign select = listing && epoch == epoch_q && compare_valid_q && fast_valid && slow_valid &&
      next_free && !(closing && closed_pending_q) && !swap_fire && !restart_q &&
      !((skipping_q || withdrawing_q) && pick_fast && fast_boundary);
  assign cycle_end_next = next_valid_q ? next_q.boundary :
      (compare_valid_q && fast_valid && slow_valid && pick_fast && fast_boundary);
  assign skip_end = skipping_q && cycle_end_next;
  assign withdraw_end = withdrawing_q && cycle_end_next;
  assign pop_fast = select && pick_fast;
  assign pop_slow = select && !pick_fast;
  assign fast_ready = pop_fast;
  assign slow_ready = pop_slow;

  always_comb begin
    slow_position_next = slow_position_q + 1'b1;
    if (slow_position_next == slow_multiple_q) begin
      slow_position_next = '0;
    end
  end

  // bank swap at the first build request of a slow cycle
  logic swap_taken_q;

  assign swap_fire = fire && next_q.boundary && next_q.slow_boundary && swap_ready &&
      !swap_taken_q;
  assign fire_bank = swap_fire ? !walk_bank_q : next_q.bank;
  assign swap_now = swap_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_bank_q <= 1'b0;
      restart_q <= 1'b0;
      restart_ns_q <= '0;
      restart_cycle_q <= '0;
      swap_taken_q <= 1'b0;
    end else begin
      restart_q <= swap_fire;
      if (cursor_start) begin
        walk_bank_q <= table_bank;
      end else if (swap_fire) begin
        walk_bank_q <= !walk_bank_q;
        restart_ns_q <= next_q.launch_ns;
        restart_cycle_q <= next_q.cycle;
      end
      if (swap_fire) begin
        swap_taken_q <= 1'b1;
      end else if (!swap_ready || !running) begin
        swap_taken_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
      next_q <= '0;
      cycle_q <= '0;
      slow_position_q <= '0;
    end else if (!running) begin
      next_valid_q <= 1'b0;
      cycle_q <= '0;
      slow_position_q <= '0;
    end else if (cursor_start) begin
      // the first boundary of a run starts a slow cycle
      slow_position_q <= slow_multiple_q - 1'b1;
      cycle_q <= first_cycle_q;
    end else if (stepping && !skipping_q && !withdrawing_q) begin
      next_valid_q <= 1'b0;
      if (anchor_done) begin
        slow_position_q <= (anchor_position == '0 ? slow_multiple_q : anchor_position) - 1'b1;
      end
    end else begin
      if (fire) begin
        next_valid_q <= 1'b0;
      end
      if (pop_fast) begin
        next_valid_q <= 1'b1;
        next_q.boundary <= fast_boundary;
        next_q.build <= fast_build;
        next_q.slow_boundary <= fast_boundary && slow_position_next == '0;
        next_q.slot <= fast_slot;
        next_q.cycle <= fast_boundary ? fast_cycle : cycle_q;
        next_q.launch_ns <= fast_launch_ns;
        next_q.lead_ns <= fast_lead_ns;
        next_q.bank <= walk_bank_q;
        if (fast_boundary) begin
          cycle_q <= fast_cycle;
          slow_position_q <= slow_position_next;
        end
      end else if (pop_slow && !slow_boundary) begin
        // the slow list's own boundary only paces it and is dropped here
        next_valid_q <= 1'b1;
        next_q.boundary <= 1'b0;
        next_q.build <= slow_build;
        next_q.slow_boundary <= 1'b0;
        next_q.slot <= slow_slot;
        next_q.cycle <= cycle_q;
        next_q.launch_ns <= slow_launch_ns;
        next_q.lead_ns <= slow_lead_ns;
        next_q.bank <= walk_bank_q;
      end
    end
  end

  // lead point

  logic lead_valid_q;
  logic now_high_greater_q;
  logic now_high_equal_q;
  logic now_low_not_less_q;
  logic lead_reached;
  logic pending_room;
  logic launch_room;
  logic fire_build;
  logic swap_allowed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_valid_q <= 1'b0;
      now_high_greater_q <= 1'b0;
      now_high_equal_q <= 1'b0;
      now_low_not_less_q <= 1'b0;
    end else begin
      lead_valid_q <= running && next_valid_q && !fire;
      now_high_greater_q <= now_ns[NS_W-1:32] > next_q.lead_ns[NS_W-1:32];
      now_high_equal_q <= now_ns[NS_W-1:32] == next_q.lead_ns[NS_W-1:32];
      now_low_not_less_q <= now_ns[31:0] >= next_q.lead_ns[31:0];
    end
  end

  assign lead_reached = lead_valid_q && next_valid_q &&
      (now_high_greater_q || (now_high_equal_q && now_low_not_less_q));

  // The output image swaps between the last image read of one cycle and the
  // first of the next, so a boundary waits until every earlier request is done.
  assign swap_allowed = !next_q.boundary || resolved_all;
  assign fire_build = next_q.build;
  // the frames of the step cycle go at once, whatever their lead point
  logic skip_fire;

  assign skip_fire = running && (skipping_q || withdrawing_q) && next_valid_q &&
      !next_q.boundary && (!fire_build || (pending_room && (stopping_q || launch_room)));
  assign fire = skip_fire || (walking && epoch == epoch_q && lead_reached &&
      swap_allowed && (!fire_build || (pending_room && launch_room)));

  // transmit count and build request

  bdc_sched_request #(
      .build_req_t(build_req_t),
      .map_t      (map_t),
      .DEPTH      (PendingDepth)
  ) u_request (
      .clk            (clk),
      .rst_n          (rst_n),
      .running        (running),
      .tx_map         (tx_map),
      .push           (fire && fire_build),
      .push_slot      (next_q.slot),
      .push_cycle     (next_q.cycle),
      .push_ns        (next_q.launch_ns),
      .push_copies    (launch_copies),
      .push_broken    (broken),
      .push_epoch     (skipping_q ? skip_epoch_q : epoch),
      .push_bank      (fire_bank),
      .push_skip      (skipping_q),
      .push_withdrawn (stopping_q),
      .room           (pending_room),
      .build_req_valid(build_req_valid),
      .build_req_ready(build_req_ready),
      .build_req      (build_req),
      .build_req_withdrawn(request_withdrawn),
      .launch_unmapped(launch_unmapped),
      .idle           (request_idle),
      .empty          (request_empty)
  );

  // A disable ends the run only once the rest of the cycle in progress has
  // been requested as withdrawn and taken by the builder. Each such frame
  // then takes a tag and retires not launched, so no slot of the last
  // cycle keeps the data of the cycle before.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopping_q <= 1'b0;
      withdrawing_q <= 1'b0;
    end else if (enable_q && !ctrl.enable && run_q == RUN_ACTIVE && !stopping_q) begin
      stopping_q <= 1'b1;
      withdrawing_q <= open_next && !stepping;
    end else begin
      if (withdraw_end) begin
        withdrawing_q <= 1'b0;
      end
      if (stop_done) begin
        stopping_q <= 1'b0;
      end
    end
  end

  assign stop_done = stopping_q && !withdrawing_q && !skipping_q && request_empty;

  // cycle events

  assign resolved_all = fired_count_q == resolved_count_q;

  // The run ends with every request taken by the builder, so the drain
  // waits for their done pulses. The cycle in progress then closes with the
  // slow flag set, because its slow cycle ends with it.
  logic [  CYCLE_W-1:0] open_cycle_q;
  logic                 open_bank_q;
  logic [DoneWidth-1:0] taken_count_q;
  logic [DoneWidth-1:0] done_count_q;
  logic                 drain_done;

  assign drain_done = taken_count_q == done_count_q;
  assign open_next = !(select && closing) && (open_q || (fire && next_q.boundary));

  // the first cycle after a step follows the last one whose boundary was requested
  assign anchor_cycle = open_q ? cycle_q + 1'b1 : cycle_q;
  assign draining = draining_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_count_q <= '0;
      done_count_q  <= '0;
    end else if (!running && !draining_q) begin
      taken_count_q <= '0;
      done_count_q  <= '0;
    end else begin
      taken_count_q <= taken_count_q + DoneWidth'(build_req_valid && build_req_ready);
      done_count_q  <= done_count_q + DoneWidth'(build_done);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fired_count_q <= '0;
      resolved_count_q <= '0;
      closed_pending_q <= 1'b0;
      closed_event_q <= '0;
      closed_target_q <= '0;
      draining_q <= 1'b0;
      open_q <= 1'b0;
      open_cycle_q <= '0;
      open_bank_q <= 1'b0;
      cycle_closed_valid <= 1'b0;
      cycle_closed <= '0;
      cycle_swap_valid <= 1'b0;
      cycle_swap <= '0;
    end else begin
      cycle_closed_valid <= 1'b0;
      cycle_swap_valid   <= 1'b0;
      if (!running) begin
        fired_count_q <= '0;
        resolved_count_q <= '0;

        // drain, the pending close first
        if (draining_q && drain_done) begin
          if (closed_pending_q) begin
            // the cycle of the last swap ends its slow cycle at a disable
            closed_pending_q <= 1'b0;
            cycle_closed_valid <= 1'b1;
            cycle_closed <= closed_event_q;
            cycle_closed.slow_boundary <= closed_event_q.slow_boundary ||
                closed_event_q.cycle == open_cycle_q;
          end else if (open_q) begin
            open_q <= 1'b0;
            cycle_closed_valid <= 1'b1;
            cycle_closed.cycle <= open_cycle_q;
            cycle_closed.slow_boundary <= 1'b1;
            cycle_closed.bank <= open_bank_q;
          end else begin
            draining_q <= 1'b0;
          end
        end else if (!draining_q) begin
          closed_pending_q <= 1'b0;
          open_q <= 1'b0;
        end
      end else begin
        draining_q <= 1'b1;
        fired_count_q <= fired_count_q + DoneWidth'(fire && fire_build);
        resolved_count_q <= resolved_count_q + DoneWidth'(build_done);

        if (select && closing) begin
          closed_pending_q <= 1'b1;
          closed_event_q.cycle <= fast_cycle - 1'b1;
          closed_event_q.slow_boundary <= slow_position_next == '0;
          closed_event_q.bank <= open_bank_q;
          closed_target_q <= fired_count_q + DoneWidth'(fire && fire_build);
        end else if (closed_pending_q && resolved_count_q == closed_target_q) begin
          closed_pending_q <= 1'b0;
          cycle_closed_valid <= 1'b1;
          cycle_closed <= closed_event_q;
          // the last cycle of a stopped run ends its slow cycle
          cycle_closed.slow_boundary <= closed_event_q.slow_boundary ||
              (stopping_q && closed_event_q.cycle == open_cycle_q);
        end

        if (fire && next_q.boundary) begin
          cycle_swap_valid <= 1'b1;
          cycle_swap.cycle <= next_q.cycle;
          cycle_swap.slow_boundary <= next_q.slow_boundary;
          cycle_swap.bank <= fire_bank;
          open_q <= 1'b1;
          open_cycle_q <= next_q.cycle;
          open_bank_q <= fire_bank;
        end
        if (select && closing) begin
          open_q <= 1'b0;
        end
      end
    end
  end

  // The step cycle is the cycle of the last boundary requested, open or
  // closed. A step seen while the ring has no grid keeps nothing.
  //
  // A kept frame launches before the step cycle's boundary. The first
  // boundary after the step is the first grid point at or after the new time
  // plus the lead and StepMarginNs, so it lies at or after the step cycle's
  // boundary exactly when the boundary before that one lies below this
  // target. Otherwise a kept frame could launch after frames of the new
  // grid, and the step keeps nothing. The floor below follows the boundary
  // of the step cycle two cycles late, so the test is made two cycles after
  // the step, and step_keep stands provisionally until then. No kept frame
  // can reach its mux in that time, because the launch count has no count
  // for a frame of an old epoch in the first eight cycles of a new one.
  logic [  NS_W-1:0] open_boundary_ns_q;
  logic [      32:0] reach_q;
  logic [      32:0] floor_low_q;
  logic [      31:0] floor_boundary_high_q;
  logic [  NS_W-1:0] floor_q;
  logic              floor_under_q;
  logic [  NS_W-1:0] step_new_ns_q;
  logic              step_far_q;
  logic [      32:0] floor_high;

  assign floor_high = {1'b0, floor_boundary_high_q} - 33'(reach_q[32]) - 33'(floor_low_q[32]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_boundary_ns_q <= '0;
      reach_q <= '0;
      floor_low_q <= '0;
      floor_boundary_high_q <= '0;
      floor_q <= '0;
      floor_under_q <= 1'b1;
    end else begin
      if (fire && next_q.boundary) begin
        open_boundary_ns_q <= next_q.launch_ns;
      end
      reach_q <= {1'b0, fast_ns_q} + {1'b0, lead_ns_q} + {1'b0, StepMarginNs};
      floor_low_q <= {1'b0, open_boundary_ns_q[31:0]} - {1'b0, reach_q[31:0]};
      floor_boundary_high_q <= open_boundary_ns_q[NS_W-1:32];
      floor_q <= {floor_high[31:0], floor_low_q[31:0]};
      floor_under_q <= floor_high[32];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_keep <= 1'b0;
      step_epoch <= '0;
      step_cycle <= '0;
      step_new_ns_q <= '0;
      keep_wait_q <= '0;
      step_far_q <= 1'b0;
    end else if (epoch != epoch_q) begin
      step_keep <= running && run_q == RUN_ACTIVE;
      step_epoch <= epoch_q;
      step_cycle <= open_cycle_q;
      step_new_ns_q <= now_ns;
      keep_wait_q <= 2'd3;
    end else if (keep_wait_q != '0) begin
      keep_wait_q <= keep_wait_q - 1'b1;
      if (keep_wait_q == 2'd2) begin
        step_far_q <= !floor_under_q && step_new_ns_q <= floor_q;
      end
      if (keep_wait_q == 2'd1 && step_far_q) begin
        step_keep <= 1'b0;
      end
    end
  end

  // requests of the old bank still unresolved after a swap; they resolve
  // in request order, so a count is enough
  logic [DoneWidth-1:0] old_left_q;
  assign old_requests_done = old_left_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_left_q <= '0;
    end else if (!running && (!draining_q || drain_done)) begin
      old_left_q <= '0;
    end else if (swap_now) begin
      old_left_q <= fired_count_q - resolved_count_q - DoneWidth'(build_done);
    end else if (old_left_q <= DoneWidth'(build_done)) begin
      old_left_q <= '0;
    end else begin
      old_left_q <= old_left_q - DoneWidth'(build_done);
    end
  end

  // next cyclic launch per port

  logic running_was_q;
  logic flush_edge;

  assign flush_edge = running_was_q && !running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_was_q <= 1'b0;
    end else begin
      running_was_q <= running;
    end
  end

  bdc_sched_gate #(
      .DEPTH(LaunchQueueDepth)
  ) u_gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (ctrl.enable),
      .enabled          (enable_q),
      .running          (running),
      .flush_edge       (flush_edge),
      .anchor_start     (anchor_start),
      .step_keep        (step_keep),
      .hold             (stepping),
      .now_ns           (now_ns),
      .start_ns         (ctrl.start_ns),
      .lead_ns          (ctrl.lead_ns),
      .item_valid       (next_valid_q),
      .item_ns          (next_q.launch_ns),
      .push             (fire && fire_build && !stopping_q),
      .push_boundary    (next_q.boundary),
      .push_copies      (launch_copies),
      .launch_room      (launch_room),
      .taken            (build_req_valid && build_req_ready && !request_withdrawn),
      .taken_copies     (build_req.copies),
      .next_launch_valid(next_launch_valid),
      .next_launch_ns   (next_launch_ns)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {table_req_valid, build_read_valid, return_read_valid, build_req_ready, build_done}
  ))
  else $error("bdc_sched: unknown control input");

  assert property (@(posedge clk) disable iff (!rst_n)
                   build_req_valid && !build_req_ready ##1 running |->
                   build_req_valid && $stable(
      build_req
  ))
  else $error("bdc_sched: build request changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
                   run_q == RUN_SLOW_LENGTH |-> !draining_q && request_idle)
  else $error("bdc_sched: run started before the last one drained");

  assert property (@(posedge clk) disable iff (!rst_n)
                   table_req_valid && !table_req_ready ##1 1 |-> table_req_valid)
  else $error("bdc_sched: table request withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) build_read_valid |-> !$isunknown(build_read))
  else $error("bdc_sched: unknown builder read");

  assert property (@(posedge clk) disable iff (!rst_n) running && build_done |->
                   resolved_count_q != fired_count_q)
  else $error("bdc_sched: build done without a request");

  assert property (@(posedge clk) disable iff (!rst_n) summing_q == (run_q == RUN_SLOW_LENGTH))
  else $error("bdc_sched: sum flag out of step with the state");

  assert property (@(posedge clk) disable iff (!rst_n) swap_fire |-> next_q.slot == '0)
  else $error("bdc_sched: bank swap away from slot 0");

  assert property (@(posedge clk) disable iff (!rst_n) restart_q |-> !select)
  else $error("bdc_sched: item taken while the cursors restart");

  assert property (@(posedge clk) disable iff (!rst_n) stepping && !skipping_q |-> !fire && !select)
  else $error("bdc_sched: request made during a step");

  assert property (@(posedge clk) disable iff (!rst_n)
                   skipping_q && fire |-> !next_q.boundary && !swap_fire)
  else $error("bdc_sched: boundary requested while the step cycle is recorded");

  assert property (@(posedge clk) disable iff (!rst_n) anchor_start |-> !skipping_q)
  else $error("bdc_sched: boundary search started before the step cycle was recorded");

  assert property (@(posedge clk) disable iff (!rst_n) anchor_start |-> !restart_q && !flush_edge)
  else $error("bdc_sched: step search started with a restart");

  assert property (@(posedge clk) disable iff (!rst_n)
                   anchor_done && running |-> !next_valid_q && !fast_valid && !slow_valid)
  else $error("bdc_sched: items of the old time left at a step");

  assert property (@(posedge clk) disable iff (!rst_n) fire |-> next_valid_q)
  else $error("bdc_sched: fire without an item");

  assert property (@(posedge clk) disable iff (!rst_n) !running |-> !build_req_valid)
  else $error("bdc_sched: build request while disabled");

  assert property (@(posedge clk) disable iff (!rst_n) build_done |-> taken_count_q != done_count_q)
  else $error("bdc_sched: build done without a taken request");
`endif

endmodule
