module bdc_tag_tracker #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type ctrl_t = bdc_pkg::bdc_ring_ctrl_t,
    parameter type rec_t = bdc_pkg::bdc_tag_rec_t,
    parameter type alloc_req_t = bdc_pkg::bdc_tag_alloc_req_t,
    parameter type alloc_rsp_t = bdc_pkg::bdc_tag_alloc_rsp_t,
    parameter type launch_report_t = bdc_pkg::bdc_launch_report_t,
    parameter type lookup_req_t = bdc_pkg::bdc_tag_lookup_req_t,
    parameter type lookup_rsp_t = bdc_pkg::bdc_tag_lookup_rsp_t,
    parameter type update_t = bdc_pkg::bdc_tag_update_t,
    parameter type retire_t = bdc_pkg::bdc_tag_retire_t,
    parameter type cycle_event_t = bdc_pkg::bdc_cycle_event_t,
    parameter type arrival_t = bdc_pkg::bdc_arrival_t,
    parameter type start_t = bdc_pkg::bdc_tag_release_t,
    parameter type event_t = bdc_pkg::bdc_event_t,
    localparam int unsigned Sources = 1 + bdc_pkg::COPIES,
    localparam int unsigned CountWidth = $clog2(Cfg.tags + 1)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    // only the enable, the node count and the two timeouts are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctrl_t                                 ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [   bdc_pkg::NS_W-1:0] now_ns,
    input  logic           [bdc_pkg::EPOCH_W-1:0] epoch,
    // the last step, from the scheduler
    input  logic                                  step_keep,
    input  logic           [bdc_pkg::EPOCH_W-1:0] step_epoch,
    input  logic           [bdc_pkg::CYCLE_W-1:0] step_cycle,
    input  logic                                  broken,
    input  logic                                  detect,
    output logic                                  ready,
    // allocation from the builder
    input  logic                                  alloc_valid,
    output logic                                  alloc_ready,
    input  alloc_req_t                            alloc,
    output logic                                  alloc_rsp_valid,
    output alloc_rsp_t                            alloc_rsp,
    // launch reports: builder, then the muxes of copies P and S
    input  logic                                  report_valid        [        Sources],
    output logic                                  report_ready        [        Sources],
    // slot, cycle, late, aborted and the count are the return processor's
    /* verilator lint_off UNUSEDSIGNAL */
    input  launch_report_t                        report              [        Sources],
    /* verilator lint_on UNUSEDSIGNAL */
    // return processor
    input  logic                                  lookup_valid,
    output logic                                  lookup_ready,
    input  lookup_req_t                           lookup,
    output logic                                  lookup_rsp_valid,
    output lookup_rsp_t                           lookup_rsp,
    input  logic                                  update_valid,
    output logic                                  update_ready,
    input  update_t                               update,
    output logic                                  retire_valid,
    input  logic                                  retire_ready,
    output retire_t                               retire,
    // copies stored in the receive buffers, P then S
    input  logic                                  arrival_valid       [bdc_pkg::COPIES],
    input  arrival_t                              arrival             [bdc_pkg::COPIES],
    // forwarded frame started, non-cyclic frame released at the gate
    input  logic                                  start_valid,
    output logic                                  start_ready,
    input  start_t                                start,
    input  logic                                  release_valid,
    output logic                                  release_ready,
    input  start_t                                release_frame,
    // a normal-mode deadline passed with a copy missing, pulse
    output logic                                  missing_valid,
    output event_t                                missing,
    // cycles
    input  logic                                  cycle_closed_valid,
    // the slow boundary and bank of a closed event are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cycle_event_t                          cycle_closed,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                  cycle_complete_valid,
    output logic           [bdc_pkg::CYCLE_W-1:0] cycle_complete,
    output logic           [      CountWidth-1:0] tags_free,
    output logic           [      CountWidth-1:0] tags_live,
    output logic           [      CountWidth-1:0] bank_outstanding    [              2],
    output logic                                  idle,
    output logic                                  deadlines_full
);

  import bdc_pkg::*;

  localparam int unsigned Tags = Cfg.tags;
  localparam int unsigned TagWidth = $clog2(Tags);
  localparam int unsigned Queues = TAG_QUEUES;
  localparam int unsigned QueueNormal = TAG_QUEUE_NORMAL;
  localparam int unsigned QueueBroken = TAG_QUEUE_BROKEN;
  localparam int unsigned QueueExtension = TAG_QUEUE_EXTENSION;
  localparam int unsigned QueueForwarding = TAG_QUEUE_FORWARDING;
  localparam int unsigned QueueWidth = TAG_QUEUE_W;
  localparam int unsigned SerialWidth = TAG_SERIAL_W;
  localparam int unsigned RetireDepth = 4;
  localparam int unsigned CycleWindow = 32;
  // the launch reports, then the gate's release and start, each a read and a write
  localparam int unsigned Changers = Sources + 2;
  localparam int unsigned ChangerRelease = Sources;
  localparam int unsigned ChangerStart = Sources + 1;

  typedef bdc_tag_word_t word_t;
  typedef bdc_tag_mark_t mark_t;
  typedef bdc_tag_entry_t entry_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [GEN_W-1:0] gen;
  } free_t;

  function automatic logic [TagWidth-1:0] index_of(input logic [TAG_W-1:0] tag);
    return tag[TagWidth-1:0];
  endfunction

  function automatic logic holds(input logic valid, input logic [TAG_W-1:0] owner,
                                 input logic [TAG_W-1:0] tag);
    return valid && owner == tag;
  endfunction

  // record array, one read and one write port

  logic                 read_enable;
  logic  [TagWidth-1:0] read_index;
  word_t                read_word;
  logic                 write_enable;
  logic  [TagWidth-1:0] write_index;
  word_t                write_word;

  bdc_ram_1r1w #(
      .DEPTH(Tags),
      .WIDTH($bits(word_t))
  ) u_records (
      .clk  (clk),
      .rst_n(rst_n),
      .read (read_enable),
      .raddr(read_index),
      .rdata(read_word),
      .write(write_enable),
      .waddr(write_index),
      .wdata(write_word)
  );

  // clear after reset

  logic [TagWidth:0] clear_index_q;
  logic              clearing;
  logic              ready_q;
  logic              free_in_ready;

  assign clearing = !ready_q;
  assign ready = ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_index_q <= '0;
      ready_q <= 1'b0;
    end else if (clearing && free_in_ready) begin
      clear_index_q <= clear_index_q + 1'b1;
      ready_q <= clear_index_q == (TagWidth + 1)'(Tags - 1);
    end
  end

  // arrival marks, one array per copy
  //
  // A mark is written without reading the record and is checked against the
  // record's generation and cycle when a deadline head is read. The deadline
  // check waits while any report is on its way in, so a copy released before
  // its deadline is marked before the head is read.

  logic                 arrivals_quiet;
  mark_t                mark_rdata      [COPIES];
  logic                 mark_read;
  logic  [TagWidth-1:0] mark_read_index;
  logic  [  COPIES-1:0] mark_clear;
  logic                 marks_free;
  logic                 alloc_grant;
  logic  [   TAG_W-1:0] alloc_tag;

  bdc_tag_arrivals #(
      .TAGS     (Tags),
      .arrival_t(arrival_t),
      .mark_t   (mark_t)
  ) u_arrivals (
      .clk            (clk),
      .rst_n          (rst_n),
      .node_count     (HOP_W'(ctrl.node_count)),
      .clearing       (clearing),
      .clear_index    (clear_index_q[TagWidth-1:0]),
      .arrival_valid  (arrival_valid),
      .arrival        (arrival),
      .mark_clear     (mark_clear),
      .mark_clear_tag (update.tag),
      .alloc_free     (marks_free),
      .alloc_clear    (alloc_grant),
      .alloc_clear_tag(alloc_tag),
      .mark_read      (mark_read),
      .mark_read_index(mark_read_index),
      .mark_rdata     (mark_rdata),
      .quiet          (arrivals_quiet)
  );

  // retirements and the free list

  logic                                  retire_push;
  retire_t                               retire_in;
  logic                                  retire_room;
  logic                                  retire_taken;
  logic                                  free_push;
  free_t                                 free_in;
  logic                                  free_valid;
  free_t                                 free_head;
  logic                                  free_pop;
  logic    [             CountWidth-1:0] free_count;
  // the retirement queue only needs its ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [$clog2(RetireDepth + 1)-1:0] retire_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bdc_fifo #(
      .data_t(retire_t),
      .DEPTH (RetireDepth)
  ) u_retire (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (retire_push),
      .in_ready (retire_room),
      .in_data  (retire_in),
      .out_valid(retire_valid),
      .out_ready(retire_ready),
      .out_data (retire),
      .count    (retire_count)
  );

  assign retire_taken = retire_valid && retire_ready;

  // a retired tag is free again once its retirement is taken
  always_comb begin
    free_push = 1'b0;
    free_in   = '0;
    if (clearing) begin
      free_push   = free_in_ready;
      free_in.tag = TAG_W'(clear_index_q);
    end else if (retire_taken && !retire.no_tag) begin
      free_push   = 1'b1;
      free_in.tag = retire.tag;
      free_in.gen = retire.gen + 1'b1;
    end
  end

  bdc_fifo #(
      .data_t(free_t),
      .DEPTH (Tags)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (free_push),
      .in_ready (free_in_ready),
      .in_data  (free_in),
      .out_valid(free_valid),
      .out_ready(free_pop),
      .out_data (free_head),
      .count    (free_count)
  );

  assign tags_free = free_count;

  // Deadlines are kept in steady time, which steps do not move, so a step
  // makes none of them due early or late. A base in system time is shifted
  // by the offset of its own epoch.
  logic [       31:0] steady_ns;
  logic [EPOCH_W-1:0] push_epoch;
  logic               push_steady;
  logic [       31:0] epoch_shift;

  bdc_tag_time u_time (
      .clk        (clk),
      .rst_n      (rst_n),
      .now_ns     (now_ns[31:0]),
      .epoch      (epoch),
      .steady_ns  (steady_ns),
      .shift_epoch(push_epoch),
      .shift      (epoch_shift)
  );

  // deadline queues

  logic                     push_valid  [Queues];
  logic   [           31:0] push_base;
  logic   [           31:0] push_offset;
  entry_t                   push_entry;
  logic                     queue_room  [Queues];
  logic                     head_valid  [Queues];
  entry_t                   head_entry  [Queues];
  logic                     head_due    [Queues];
  logic                     head_pop    [Queues];
  logic   [SerialWidth-1:0] serial_q;
  logic                     serial_take;

  for (genvar q = 0; q < Queues; q++) begin : g_queues
    bdc_tag_deadline_queue #(
        .DEPTH  (q == QueueForwarding ? 2 * Tags : Tags),
        .entry_t(entry_t)
    ) u_queue (
        .clk        (clk),
        .rst_n      (rst_n),
        .steady_ns  (steady_ns),
        .push_valid (push_valid[q]),
        .push_entry (push_entry),
        .push_base  (push_base),
        .push_offset(push_offset),
        .push_shift (push_steady ? '0 : epoch_shift),
        .room       (queue_room[q]),
        .head_valid (head_valid[q]),
        .head_entry (head_entry[q]),
        .head_due   (head_due[q]),
        .pop        (head_pop[q])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) serial_q <= '0;
    else if (serial_take) serial_q <= serial_q + 1'b1;
  end

  // lookup and update

  logic              lookup_fire;
  logic              update_write;
  word_t             update_word;
  logic              update_retire;
  logic              update_forward;
  logic              update_forward_full;
  logic              update_late;
  logic              owned_valid         [2];
  logic  [TAG_W-1:0] owned_tag           [2];

  bdc_tag_lookup #(
      .TAGS        (Tags),
      .word_t      (word_t),
      .lookup_req_t(lookup_req_t),
      .lookup_rsp_t(lookup_rsp_t),
      .update_t    (update_t)
  ) u_lookup (
      .clk                (clk),
      .rst_n              (rst_n),
      .lookup_fire        (lookup_fire),
      .lookup             (lookup),
      .read_word          (read_word),
      .lookup_rsp_valid   (lookup_rsp_valid),
      .lookup_rsp         (lookup_rsp),
      .update_valid       (update_valid),
      .update_ready       (update_ready),
      .update             (update),
      .retire_room        (retire_room),
      .forward_room       (queue_room[QueueForwarding]),
      .serial             (serial_q),
      .update_write       (update_write),
      .update_word        (update_word),
      .update_retire      (update_retire),
      .update_forward     (update_forward),
      .update_forward_full(update_forward_full),
      .update_late        (update_late),
      .owned_valid        (owned_valid),
      .owned_tag          (owned_tag)
  );

  // an update of another generation leaves the marks, which may be the current holder's
  assign mark_clear = update_write ? update.unarrive : '0;

  // read port: lookup, then launch report, then deadline check
  //
  // The readies of the lookup and of the changers come from registers, so that
  // no input reaches an output within the cycle. A sender holds an offer that
  // is not taken, so each grant is decided one cycle ahead from the offers of
  // this cycle and from every owner that the next cycle can have.

  logic             deadline_start;
  logic [TAG_W-1:0] deadline_start_tag;
  logic             deadline_busy;
  logic [TAG_W-1:0] deadline_tag;
  logic             report_start;
  logic [      2:0] report_pick;
  logic             report_take;
  logic [      2:0] report_turn_q;
  logic             report_busy;
  logic [TAG_W-1:0] report_tag;
  logic             lookup_ready_q;
  logic             take_q;
  logic [      2:0] take_pick_q;

  assign lookup_ready = lookup_ready_q;
  assign lookup_fire = lookup_valid && lookup_ready_q;
  assign mark_read = deadline_start;
  assign mark_read_index = index_of(deadline_start_tag);

  // the sources padded to eight, so that every pick is in range
  logic                             source_offer  [8];
  logic                             source_valid  [8];
  logic                             source_change [8];
  logic            [     TAG_W-1:0] source_tag    [8];
  logic            [     GEN_W-1:0] source_gen    [8];
  logic                             source_copy   [8];
  bdc_tag_change_e                  source_kind   [8];
  logic            [    COPIES-1:0] source_copies [8];
  logic            [QueueWidth-1:0] release_queue;

  // a release waits at the gate until its launch entry fits
  assign release_queue = broken ? QueueWidth'(QueueBroken) : QueueWidth'(QueueNormal);

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      source_offer[i] = 1'b0;
      source_valid[i] = 1'b0;
      source_change[i] = 1'b0;
      source_tag[i] = '0;
      source_gen[i] = '0;
      source_copy[i] = 1'b0;
      source_kind[i] = CHANGE_REPORT;
      source_copies[i] = '0;
    end
    for (int i = 0; i < Sources; i++) begin
      source_offer[i] = report_valid[i];
      source_valid[i] = report_valid[i];
      source_change[i] = !report[i].no_tag && !report[i].launched;
      source_tag[i] = report[i].tag;
      source_gen[i] = report[i].gen;
      source_copy[i] = report[i].copy;
    end
    source_offer[ChangerRelease] = release_valid;
    source_valid[ChangerRelease] = release_valid && queue_room[release_queue];
    source_change[ChangerRelease] = 1'b1;
    source_tag[ChangerRelease] = release_frame.tag;
    source_gen[ChangerRelease] = release_frame.gen;
    source_kind[ChangerRelease] = CHANGE_RELEASE;
    source_copies[ChangerRelease] = release_frame.copies;
    source_offer[ChangerStart] = start_valid;
    source_valid[ChangerStart] = start_valid;
    source_change[ChangerStart] = 1'b1;
    source_tag[ChangerStart] = start.tag;
    source_gen[ChangerStart] = start.gen;
    source_kind[ChangerStart] = CHANGE_START;
  end

  // takes of this cycle, granted in the one before

  assign report_pick  = take_pick_q;
  assign report_take  = take_q && source_offer[take_pick_q];
  assign report_start = report_take && source_change[take_pick_q];

  always_comb begin
    for (int i = 0; i < Sources; i++) report_ready[i] = take_q && take_pick_q == 3'(i);
    release_ready = take_q && take_pick_q == 3'(ChangerRelease);
    start_ready   = take_q && take_pick_q == 3'(ChangerStart);
  end

  logic [2:0] turn_next;

  always_comb begin
    turn_next = report_turn_q;
    if (report_take) begin
      turn_next = (report_pick == 3'(Changers - 1)) ? '0 : report_pick + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) report_turn_q <= '0;
    else report_turn_q <= turn_next;
  end

  // owners of the next cycle: those of this one and those that start in it
  logic       slot_free_next;
  logic       owned_none_next;
  logic [1:0] owned_count;

  always_comb begin
    owned_count = 2'(owned_valid[0]) + 2'(owned_valid[1]) + 2'(lookup_fire) -
        2'(update_valid && update_ready);
    slot_free_next = owned_count < 2'd2;
    owned_none_next = owned_count == '0;
  end

  // Each changer offered in this cycle, other than the one taken, offers the
  // same in the next, and its owners are checked before the pick.
  logic waiting      [8];
  logic blocked      [8];
  logic change_waits;

  always_comb begin
    change_waits = 1'b0;
    for (int i = 0; i < 8; i++) begin
      waiting[i] = source_valid[i] && !(take_q && take_pick_q == 3'(i));
      blocked[i] = holds(owned_valid[0], owned_tag[0], source_tag[i]) ||
          holds(owned_valid[1], owned_tag[1], source_tag[i]) ||
          holds(lookup_fire, lookup.tag, source_tag[i]) ||
          holds(deadline_busy, deadline_tag, source_tag[i]) ||
          holds(deadline_start, deadline_start_tag, source_tag[i]);
      if (waiting[i] && source_change[i]) change_waits = 1'b1;
    end
  end

  // A waiting lookup keeps its tag, so its ready can follow that tag. A new
  // lookup gets ready only while no tag is owned and no change waits.
  logic lookup_waits;
  logic lookup_held;
  logic lookup_next;
  logic lookup_any_next;

  assign lookup_waits = lookup_valid && !lookup_fire;
  always_comb begin
    lookup_held = holds(owned_valid[0], owned_tag[0], lookup.tag) ||
        holds(owned_valid[1], owned_tag[1], lookup.tag) ||
        holds(deadline_busy, deadline_tag, lookup.tag) ||
        holds(deadline_start, deadline_start_tag, lookup.tag) ||
        holds(report_busy, report_tag, lookup.tag) ||
        holds(report_start, source_tag[take_pick_q], lookup.tag);
  end

  assign lookup_next = ready_q && lookup_waits && slot_free_next && !lookup_held;
  assign lookup_any_next = ready_q && owned_none_next && !deadline_busy && !deadline_start &&
      !report_busy && !report_start && !change_waits;

  // changer of the next cycle, the first offered at or after the turn
  logic       next_found;
  logic [2:0] next_pick;
  logic       next_take;

  always_comb begin
    next_found = 1'b0;
    next_pick  = '0;
    for (int i = 0; i < Changers; i++) begin
      logic [3:0] sum;
      logic [2:0] s;
      sum = {1'b0, turn_next} + 4'(i);
      s   = (sum >= 4'(Changers)) ? 3'(sum - 4'(Changers)) : sum[2:0];
      if (!next_found && waiting[s]) begin
        next_found = 1'b1;
        next_pick  = s;
      end
    end
  end

  // a report that changes nothing is taken without a read
  always_comb begin
    next_take = 1'b0;
    if (ready_q && next_found) begin
      next_take = !source_change[next_pick] ||
          (!lookup_next && !report_busy && !report_start && !blocked[next_pick]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_ready_q <= 1'b0;
      take_q <= 1'b0;
      take_pick_q <= '0;
    end else begin
      lookup_ready_q <= lookup_next || lookup_any_next;
      take_q <= next_take;
      take_pick_q <= next_pick;
    end
  end

  always_comb begin
    read_enable = lookup_fire || deadline_start || report_start;
    read_index  = index_of(lookup.tag);
    if (report_start) read_index = index_of(source_tag[report_pick]);
    else if (!lookup_fire && deadline_start) read_index = index_of(deadline_start_tag);
  end

  // launch reports, releases and starts

  logic                   report_write_wanted;
  logic                   report_write_request;
  logic                   report_write;
  word_t                  report_new;
  logic  [     GEN_W-1:0] report_gen;
  logic                   report_retire;
  logic                   report_lost;
  logic                   report_push;
  logic  [QueueWidth-1:0] report_queue;
  logic  [          31:0] report_time;
  logic  [          31:0] report_offset;

  bdc_tag_change #(
      .TAGS  (Tags),
      .word_t(word_t)
  ) u_change (
      .clk              (clk),
      .rst_n            (rst_n),
      .now_ns           (now_ns),
      .epoch            (epoch),
      .steady_ns        (steady_ns),
      .timeout_normal_ns(ctrl.timeout_normal_ns),
      .timeout_broken_ns(ctrl.timeout_broken_ns),
      .broken           (broken),
      .start            (report_start),
      .kind             (source_kind[report_pick]),
      .tag              (source_tag[report_pick]),
      .gen              (source_gen[report_pick]),
      .copy             (source_copy[report_pick]),
      .copies           (source_copies[report_pick]),
      .first            (start.first),
      .more             (start.more),
      .read_word        (read_word),
      .busy             (report_busy),
      .busy_tag         (report_tag),
      .retire_room      (retire_room),
      .queue_room       (queue_room),
      .serial           (serial_q),
      .write_wanted     (report_write_wanted),
      .write_request    (report_write_request),
      .write            (report_write),
      .write_word       (report_new),
      .write_gen        (report_gen),
      .retire           (report_retire),
      .lost             (report_lost),
      .push             (report_push),
      .push_queue       (report_queue),
      .push_base        (report_time),
      .push_offset      (report_offset)
  );

  // deadline check

  // The check takes the epoch, the step record and the timeouts from
  // registers, because its decision feeds the adders of the deadline queues. It
  // judges a due head as it stood a cycle earlier, and waits for the step
  // record after an epoch change.
  logic               step_keep_q;
  logic [EPOCH_W-1:0] step_epoch_q;
  logic [CYCLE_W-1:0] step_cycle_q;
  logic [EPOCH_W-1:0] epoch_q;
  logic [       31:0] timeout_normal_q;
  logic [       31:0] timeout_broken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_keep_q      <= 1'b0;
      step_epoch_q     <= '0;
      step_cycle_q     <= '0;
      epoch_q          <= '0;
      timeout_normal_q <= '0;
      timeout_broken_q <= '0;
    end else begin
      step_keep_q      <= step_keep;
      step_epoch_q     <= step_epoch;
      step_cycle_q     <= step_cycle;
      epoch_q          <= epoch;
      timeout_normal_q <= ctrl.timeout_normal_ns;
      timeout_broken_q <= ctrl.timeout_broken_ns;
    end
  end

  logic                   deadline_write_wanted;
  logic                   deadline_write;
  word_t                  deadline_new;
  logic  [     GEN_W-1:0] deadline_gen;
  logic                   deadline_covered;
  logic                   deadline_retire;
  logic                   deadline_extend_full;
  logic                   deadline_passed;
  logic                   deadline_refresh;
  logic  [QueueWidth-1:0] deadline_refresh_queue;
  logic  [          31:0] deadline_launch_ns;
  rec_t                   deadline_rec;

  bdc_tag_deadline_check #(
      .TAGS   (Tags),
      .word_t (word_t),
      .mark_t (mark_t),
      .entry_t(entry_t),
      .event_t(event_t)
  ) u_deadline (
      .clk           (clk),
      .rst_n         (rst_n),
      .ready         (ready_q),
      .broken        (broken),
      .detect        (detect),
      .now_ns        (now_ns),
      .epoch         (epoch_q),
      .timeout_normal(timeout_normal_q),
      .timeout_broken(timeout_broken_q),
      .step_keep     (step_keep_q),
      .step_epoch    (step_epoch_q),
      .step_cycle    (step_cycle_q),
      .head_valid    (head_valid),
      .head_entry    (head_entry),
      .head_due      (head_due),
      .head_pop      (head_pop),
      .owned_valid   (owned_valid),
      .owned_tag     (owned_tag),
      .change_busy   (report_busy),
      .change_tag    (report_tag),
      // a launch report granted a cycle ahead takes the read port first
      .lookup_fire   (lookup_fire || report_start),
      .arrivals_quiet(arrivals_quiet),
      .start         (deadline_start),
      .start_tag     (deadline_start_tag),
      .read_word     (read_word),
      .marks         (mark_rdata),
      .busy          (deadline_busy),
      .busy_tag      (deadline_tag),
      .extension_room(queue_room[QueueExtension]),
      .serial        (serial_q),
      .write_wanted  (deadline_write_wanted),
      .write         (deadline_write),
      .write_word    (deadline_new),
      .entry_gen     (deadline_gen),
      .covered       (deadline_covered),
      .retire        (deadline_retire),
      .extend_full   (deadline_extend_full),
      .passed        (deadline_passed),
      .refresh       (deadline_refresh),
      .refresh_queue (deadline_refresh_queue),
      .refresh_room  (queue_room[deadline_refresh_queue]),
      .launch_ns     (deadline_launch_ns),
      .retire_rec    (deadline_rec),
      .record_write  (write_enable),
      .record_index  (write_index),
      .missing_valid (missing_valid),
      .missing       (missing)
  );

  // allocation

  word_t                    alloc_word;
  logic                     alloc_push;
  logic    [QueueWidth-1:0] alloc_push_queue;
  logic    [          31:0] alloc_push_base;
  logic    [   EPOCH_W-1:0] alloc_push_epoch;
  logic    [          31:0] alloc_push_offset;
  logic                     alloc_unlaunched;
  retire_t                  alloc_unlaunched_retire;
  logic                     alloc_full;
  logic                     alloc_cyclic_request;
  logic                     alloc_cyclic_grant;
  logic    [   CYCLE_W-1:0] alloc_grant_cycle;
  logic                     alloc_grant_bank;

  assign alloc_tag = free_head.tag;

  bdc_tag_alloc #(
      .Cfg        (Cfg),
      .alloc_req_t(alloc_req_t),
      .alloc_rsp_t(alloc_rsp_t),
      .word_t     (word_t),
      .retire_t   (retire_t)
  ) u_alloc (
      .clk                (clk),
      .rst_n              (rst_n),
      .ready              (ready_q),
      .timeout_normal_ns  (ctrl.timeout_normal_ns),
      .timeout_broken_ns  (ctrl.timeout_broken_ns),
      .alloc_valid        (alloc_valid),
      .alloc_ready        (alloc_ready),
      .alloc              (alloc),
      .alloc_rsp_valid    (alloc_rsp_valid),
      .alloc_rsp          (alloc_rsp),
      .free_count         (free_count),
      .free_valid         (free_valid),
      .free_tag           (free_head.tag),
      .free_gen           (free_head.gen),
      .free_pop           (free_pop),
      .queue_room         (queue_room),
      .serial             (serial_q),
      .retire_room        (retire_room),
      .write_wanted_before(update_write || deadline_write_wanted || report_write_wanted),
      .write_before       (update_write || deadline_write || report_write),
      .marks_free         (marks_free),
      .grant              (alloc_grant),
      .write_word         (alloc_word),
      .push               (alloc_push),
      .push_queue         (alloc_push_queue),
      .push_base          (alloc_push_base),
      .push_epoch         (alloc_push_epoch),
      .push_offset        (alloc_push_offset),
      .unlaunched         (alloc_unlaunched),
      .unlaunched_retire  (alloc_unlaunched_retire),
      .full               (alloc_full),
      .cyclic_request     (alloc_cyclic_request),
      .cyclic_grant       (alloc_cyclic_grant),
      .grant_cycle        (alloc_grant_cycle),
      .grant_bank         (alloc_grant_bank)
  );

  // write port: update, then deadline, then report, then allocation

  logic deadline_missed;

  assign deadline_write = deadline_write_wanted && !update_write &&
      (!deadline_retire || retire_room);
  assign report_write = report_write_request && !update_write && !deadline_write_wanted;

  always_comb begin
    write_enable = 1'b1;
    write_index = '0;
    write_word = '0;
    retire_push = 1'b0;
    retire_in = '0;
    for (int q = 0; q < Queues; q++) push_valid[q] = 1'b0;
    push_base = steady_ns;
    push_epoch = epoch_q;
    push_steady = 1'b1;
    push_offset = ctrl.timeout_broken_ns;
    push_entry = '0;
    serial_take = 1'b0;
    deadline_missed = 1'b0;

    if (update_write) begin
      write_index = index_of(update.tag);
      write_word = update_word;
      push_entry = '{tag: update.tag, gen: update.gen, serial: serial_q};
      push_valid[QueueForwarding] = update_forward;
      serial_take = update_forward;
      deadline_missed = update_forward_full;
      if (update_retire) begin
        retire_push = 1'b1;
        retire_in.tag = update.tag;
        retire_in.gen = update.gen;
        retire_in.lost = update_forward_full || update_late;
        retire_in.rec = update_word.rec;
        retire_in.rec.forwarded = update_word.rec.forwarded &&
            (update_word.started || !retire_in.lost);
      end
    end else if (deadline_write) begin
      write_index = index_of(deadline_tag);
      write_word = deadline_new;
      push_entry = '{tag: deadline_tag, gen: deadline_gen, serial: serial_q};
      push_base = deadline_launch_ns;
      push_epoch = deadline_rec.epoch;
      push_steady = 1'b0;
      push_valid[QueueExtension] = !deadline_retire && !deadline_covered && !deadline_refresh;
      serial_take = !deadline_retire && !deadline_covered;
      if (deadline_refresh) begin
        push_epoch = epoch_q;
        push_offset = deadline_rec.broken ? ctrl.timeout_broken_ns : ctrl.timeout_normal_ns;
        push_valid[deadline_refresh_queue] = 1'b1;
      end
      if (deadline_passed) begin
        push_base   = steady_ns;
        push_offset = '0;
        push_steady = 1'b1;
      end
      deadline_missed = deadline_extend_full;
      if (deadline_retire) begin
        retire_push = 1'b1;
        retire_in.tag = deadline_tag;
        retire_in.gen = deadline_gen;
        retire_in.lost = 1'b1;
        retire_in.rec = deadline_rec;
      end
    end else if (report_write) begin
      write_index = index_of(report_tag);
      write_word = report_new;
      push_entry = '{tag: report_tag, gen: report_gen, serial: serial_q};
      push_base = report_time;
      push_offset = report_offset;
      push_valid[report_queue] = report_push;
      serial_take = report_push;
      deadline_missed = report_lost;
      if (report_retire) begin
        retire_push    = 1'b1;
        retire_in.tag  = report_tag;
        retire_in.gen  = report_gen;
        retire_in.lost = report_lost;
        retire_in.rec  = report_new.rec;
      end
    end else if (alloc_grant) begin
      write_index = index_of(free_head.tag);
      write_word = alloc_word;
      push_entry = '{tag: free_head.tag, gen: free_head.gen, serial: serial_q};
      push_base = alloc_push_base;
      push_epoch = alloc_push_epoch;
      push_steady = 1'b0;
      push_offset = alloc_push_offset;
      push_valid[alloc_push_queue] = alloc_push;
      serial_take = alloc_push;
    end else if (clearing) begin
      write_index = clear_index_q[TagWidth-1:0];
    end else begin
      write_enable = 1'b0;
    end
    if (alloc_unlaunched) begin
      retire_push = 1'b1;
      retire_in   = alloc_unlaunched_retire;
    end
    if (alloc_full) deadline_missed = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) deadlines_full <= 1'b0;
    else deadlines_full <= deadline_missed;
  end

  // counts and cycles

  logic release_cyclic;

  assign release_cyclic = retire_taken && retire.rec.kind == KIND_CYCLIC;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tags_live <= '0;
    else
      tags_live <= tags_live + CountWidth'(free_pop) - CountWidth'(retire_taken && !retire.no_tag);
  end

  logic               cycles_settled;

  // closed events a cycle late, off the input
  logic               closed_valid_q;
  logic [CYCLE_W-1:0] closed_cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_valid_q <= 1'b0;
      closed_cycle_q <= '0;
    end else begin
      closed_valid_q <= cycle_closed_valid;
      closed_cycle_q <= cycle_closed.cycle;
    end
  end

  bdc_tag_cycles #(
      .TAGS  (Tags),
      .WINDOW(CycleWindow)
  ) u_cycles (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (ctrl.enable),
      .request_valid   (alloc_cyclic_request),
      .request_cycle   (alloc.cycle),
      .grant_valid     (alloc_cyclic_grant),
      .grant_cycle     (alloc_grant_cycle),
      .grant_bank      (alloc_grant_bank),
      .release_valid   (release_cyclic),
      .release_cycle   (retire.rec.cycle),
      .release_bank    (retire.rec.bank),
      .closed_valid    (closed_valid_q),
      .closed_cycle    (closed_cycle_q),
      .complete_valid  (cycle_complete_valid),
      .complete_cycle  (cycle_complete),
      .bank_outstanding(bank_outstanding),
      .settled         (cycles_settled)
  );

  assign idle = ready_q && tags_live == '0 && cycles_settled;

`ifndef SYNTHESIS
  // a shadow bit per tag: set by a grant, cleared by its one retirement
  logic [ Tags-1:0] shadow_live_q;
  logic [GEN_W-1:0] shadow_gen_q  [Tags];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_live_q <= '0;
      for (int t = 0; t < Tags; t++) shadow_gen_q[t] <= '0;
    end else begin
      if (retire_push && !retire_in.no_tag) shadow_live_q[index_of(retire_in.tag)] <= 1'b0;
      if (free_pop) begin
        shadow_live_q[index_of(alloc_rsp.tag)] <= 1'b1;
        shadow_gen_q[index_of(alloc_rsp.tag)]  <= alloc_rsp.gen;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) free_pop |-> !shadow_live_q[index_of(
      alloc_rsp.tag
  )])
  else $error("bdc_tag_tracker: tag %0d allocated before it retired", alloc_rsp.tag);

  assert property (@(posedge clk) disable iff (!rst_n) retire_push && !retire_in.no_tag |->
                   shadow_live_q[index_of(
      retire_in.tag
  )] && shadow_gen_q[index_of(
      retire_in.tag
  )] == retire_in.gen)
  else $error("bdc_tag_tracker: tag %0d retired twice or in another generation", retire_in.tag);

  assert property (@(posedge clk) disable iff (!rst_n) retire_push |-> retire_room)
  else $error("bdc_tag_tracker: retirement without room");

  assert property (@(posedge clk) disable iff (!rst_n)
                   lookup_valid && !lookup_ready |=> lookup_valid && $stable(
      lookup
  ))
  else $error("bdc_tag_tracker: lookup withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n)
                   retire_valid && !retire_ready |=> retire_valid && $stable(
      retire
  ))
  else $error("bdc_tag_tracker: retirement changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        alloc_valid,
        lookup_valid,
        update_valid,
        retire_ready,
        cycle_closed_valid,
        broken,
        detect,
        start_valid,
        release_valid,
        arrival_valid[0],
        arrival_valid[1]
      }
  ))
  else $error("bdc_tag_tracker: unknown control input");

  assert property (@(posedge clk) disable iff (!rst_n)
                   start_valid && !start_ready |=> start_valid && $stable(
      start
  ))
  else $error("bdc_tag_tracker: start withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n)
                   release_valid && !release_ready |=> release_valid && $stable(
      release_frame
  ))
  else $error("bdc_tag_tracker: release withdrawn");

  // the grants of the next cycle rely on every offer being held
  for (genvar i = 0; i < Sources; i++) begin : g_report_held
    logic           waited_q;
    launch_report_t offer_q;

    always_ff @(posedge clk) begin
      waited_q <= report_valid[i] && !report_ready[i];
      offer_q  <= report[i];
    end

    assert property (@(posedge clk) disable iff (!rst_n)
                     waited_q |-> report_valid[i] && report[i] == offer_q)
    else $error("bdc_tag_tracker: report %0d withdrawn", i);
  end

  assert property (@(posedge clk) disable iff (!rst_n) take_q |-> source_offer[take_pick_q])
  else $error("bdc_tag_tracker: changer granted without its offer");

  // a frame whose awaited copies are all stored is never declared lost
  assert property (@(posedge clk) disable iff (!rst_n)
                   deadline_write && deadline_covered |-> !retire_push || update_write)
  else $error("bdc_tag_tracker: frame with its copies stored retired at its deadline");

  // pieces: never more taken than started
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_enable && write_word.live |->
                   write_word.pieces_taken <= write_word.pieces_sent)
  else $error("bdc_tag_tracker: more pieces taken than started");

  // changers in turn: takes of other changers while one is offered
  logic [2:0] passed_over_q[Changers];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < Changers; i++) passed_over_q[i] <= '0;
    end else begin
      for (int i = 0; i < Changers; i++) begin
        if (!source_valid[i] || (report_take && report_pick == 3'(i))) begin
          passed_over_q[i] <= '0;
        end else if (report_take && passed_over_q[i] != '1) begin
          passed_over_q[i] <= passed_over_q[i] + 1'b1;
        end
      end
    end
  end

  for (genvar i = 0; i < Changers; i++) begin : g_turn_checks
    assert property (@(posedge clk) disable iff (!rst_n)
                     source_valid[i] |-> 32'(passed_over_q[i]) < Changers)
    else
      $error(
          "bdc_tag_tracker: changer %0d passed over by %0d takes", i, $sampled(passed_over_q[i])
      );
  end
`endif

endmodule
