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
    input  logic                                  report_valid        [Sources],
    output logic                                  report_ready        [Sources],
    // slot, cycle, late, aborted and the count are the return processor's
    /* verilator lint_off UNUSEDSIGNAL */
    input  launch_report_t                        report              [Sources],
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
    output logic           [      CountWidth-1:0] bank_outstanding    [      2],
    output logic                                  idle,
    output logic                                  deadlines_full
);

  import bdc_pkg::*;

  localparam int unsigned Tags = Cfg.tags;
  localparam int unsigned TagWidth = $clog2(Tags);
  localparam int unsigned Queues = 4;
  localparam int unsigned QueueNormal = 0;
  localparam int unsigned QueueBroken = 1;
  localparam int unsigned QueueExtension = 2;
  localparam int unsigned QueueForwarding = 3;
  localparam int unsigned QueueWidth = 2;
  localparam int unsigned SerialWidth = 16;
  localparam int unsigned RetireDepth = 4;
  localparam int unsigned CycleWindow = 32;
  // the launch reports, then the gate's release and start, each a read and a write
  localparam int unsigned Changers = Sources + 2;
  localparam int unsigned ChangerRelease = Sources;
  localparam int unsigned ChangerStart = Sources + 1;

  typedef enum logic [1:0] {
    CHANGE_REPORT,
    CHANGE_RELEASE,
    CHANGE_START
  } change_e;

  // held: a due deadline was dropped because every copy it waited for had arrived;
  // started: a caught frame went out on the other port; pieces of a forwarded
  // frame: started, taken, first index of the next to take, and whether the
  // last one has started
  typedef struct packed {
    logic                   live;
    logic [GEN_W-1:0]       gen;
    logic                   extended;
    logic                   held;
    logic                   started;
    logic [SerialWidth-1:0] serial;
    logic [PIECE_W-1:0]     pieces_sent;
    logic [PIECE_W-1:0]     pieces_taken;
    logic [PIECE_W-1:0]     next_first;
    logic                   last_sent;
    rec_t                   rec;
  } word_t;

  // arrival mark of one copy, valid for one generation and cycle, with the
  // piece field of a forwarded frame
  typedef struct packed {
    logic                    valid;
    logic [GEN_W-1:0]        gen;
    logic [WIRE_CYCLE_W-1:0] cycle;
    logic                    whole;
    logic [PIECE_W-1:0]      first;
    logic                    more;
  } mark_t;

  typedef struct packed {
    logic [TAG_W-1:0]       tag;
    logic [GEN_W-1:0]       gen;
    logic [SerialWidth-1:0] serial;
  } entry_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [GEN_W-1:0] gen;
  } free_t;

  // RP owned tags, between lookup and update
  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
    logic [GEN_W-1:0] gen;
    logic             captured;
    word_t            word;
  } owned_t;

  function automatic logic [TagWidth-1:0] index_of(input logic [TAG_W-1:0] tag);
    return tag[TagWidth-1:0];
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

  localparam int unsigned ArrivalDepth = 8;
  // A port stores at most two copies in a row and then one per 15 cycles (a
  // minimum frame at one MAC word a cycle), while each queue is served at
  // least once in four cycles, so it never holds more than four reports.
  localparam int unsigned ArrivalBound = 4;

  logic              arrival_in_ready [COPIES];
  logic              arrival_head_valid[COPIES];
  arrival_t          arrival_head     [COPIES];
  logic              arrival_pop      [COPIES];
  logic              arrivals_quiet;
  logic [$clog2(ArrivalDepth + 1)-1:0] arrival_count[COPIES];
  logic [COPIES-1:0] mark_write;
  logic [TagWidth-1:0] mark_index     [COPIES];
  mark_t             mark_wdata       [COPIES];
  mark_t             mark_rdata       [COPIES];
  logic              mark_read;
  logic [TagWidth-1:0] mark_read_index;
  logic [COPIES-1:0] mark_clear;
  logic [TAG_W-1:0]  mark_clear_tag;

  for (genvar p = 0; p < COPIES; p++) begin : g_arrivals
    bdc_fifo #(
        .data_t(arrival_t),
        .DEPTH (ArrivalDepth)
    ) u_arrivals (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (arrival_valid[p] && arrival_in_ready[p]),
        .in_ready (arrival_in_ready[p]),
        .in_data  (arrival[p]),
        .out_valid(arrival_head_valid[p]),
        .out_ready(arrival_pop[p]),
        .out_data (arrival_head[p]),
        .count    (arrival_count[p])
    );

    bdc_ram_1r1w #(
        .DEPTH(Tags),
        .WIDTH($bits(mark_t))
    ) u_marks (
        .clk  (clk),
        .rst_n(rst_n),
        .read (mark_read),
        .raddr(mark_read_index),
        .rdata(mark_rdata[p]),
        .write(mark_write[p]),
        .waddr(mark_index[p]),
        .wdata(mark_wdata[p])
    );
  end

  // the clear after reset, then an update's clear, then the buffers in port order
  always_comb begin
    logic [COPIES-1:0] taken;
    taken = '0;
    for (int c = 0; c < COPIES; c++) begin
      mark_write[c] = 1'b0;
      mark_index[c] = '0;
      mark_wdata[c] = '0;
      if (!ready_q) begin
        mark_write[c] = 1'b1;
        mark_index[c] = clear_index_q[TagWidth-1:0];
      end else if (mark_clear[c]) begin
        mark_write[c] = 1'b1;
        mark_index[c] = index_of(mark_clear_tag);
      end
    end
    for (int p = 0; p < COPIES; p++) begin
      logic c;
      c = arrival_head[p].tag.copy;
      arrival_pop[p] = 1'b0;
      // no tag is in flight during the clear, so its reports are dropped
      if (!ready_q) begin
        arrival_pop[p] = arrival_head_valid[p];
      end else if (arrival_head_valid[p] && !mark_write[c] && !taken[c]) begin
        arrival_pop[p] = 1'b1;
        taken[c] = 1'b1;
        mark_write[c] = in_range(arrival_head[p].tag.tag);
        mark_index[c] = index_of(arrival_head[p].tag.tag);
        mark_wdata[c].valid = 1'b1;
        mark_wdata[c].gen = arrival_head[p].tag.gen;
        mark_wdata[c].cycle = arrival_head[p].cycle;
        mark_wdata[c].whole = arrival_head[p].hop == HOP_W'(ctrl.node_count);
        mark_wdata[c].first = arrival_head[p].first;
        mark_wdata[c].more = arrival_head[p].more;
      end
    end
    arrivals_quiet = 1'b1;
    for (int p = 0; p < COPIES; p++) begin
      if (arrival_valid[p] || arrival_head_valid[p]) arrivals_quiet = 1'b0;
    end
  end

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

  // deadline queues

  logic                     push_valid  [Queues];
  logic   [       NS_W-1:0] push_base;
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
        .now_ns     (now_ns),
        .push_valid (push_valid[q]),
        .push_entry (push_entry),
        .push_base  (push_base),
        .push_offset(push_offset),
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

  // owners of a record between its read and its write

  owned_t             owned_q         [2];
  logic               report_busy_q;
  logic   [TAG_W-1:0] report_tag_q;
  logic               deadline_busy_q;
  logic   [TAG_W-1:0] deadline_tag_q;

  // a tag beyond the configured count is never live
  function automatic logic in_range(input logic [TAG_W-1:0] tag);
    return 32'(tag) < Tags;
  endfunction

  function automatic logic holds(input logic valid, input logic [TAG_W-1:0] owner,
                                 input logic [TAG_W-1:0] tag);
    return valid && owner == tag;
  endfunction

  // read port: lookup, then deadline check, then launch report

  logic                  lookup_fire;
  logic                  deadline_start;
  logic [QueueWidth-1:0] deadline_pick;
  logic                  deadline_found;
  logic                  queue_checked_q [Queues];
  logic [QueueWidth-1:0] deadline_turn_q;
  logic                  report_start;
  logic [           2:0] report_pick;
  logic                  report_found;
  logic [           2:0] report_turn_q;

  logic                  by_return       [     2];
  logic                  by_report;
  logic                  by_deadline;

  always_comb begin
    by_return[0] = holds(owned_q[0].valid, owned_q[0].tag, lookup.tag);
    by_return[1] = holds(owned_q[1].valid, owned_q[1].tag, lookup.tag);
    by_report = holds(report_busy_q, report_tag_q, lookup.tag);
    by_deadline = holds(deadline_busy_q, deadline_tag_q, lookup.tag);
  end

  assign lookup_ready = ready_q && !(owned_q[0].valid && owned_q[1].valid) && !by_return[0] &&
      !by_return[1] && !by_report && !by_deadline;
  assign lookup_fire = lookup_valid && lookup_ready;

  // the heads are served in turn, each while unchecked or due
  always_comb begin
    deadline_found = 1'b0;
    deadline_pick  = '0;
    for (int i = 0; i < Queues; i++) begin
      logic [QueueWidth-1:0] q;
      logic                  head_held;
      q = deadline_turn_q + QueueWidth'(i);
      head_held = holds(owned_q[0].valid, owned_q[0].tag, head_entry[q].tag) ||
          holds(owned_q[1].valid, owned_q[1].tag, head_entry[q].tag) ||
          holds(report_busy_q, report_tag_q, head_entry[q].tag);
      if (!deadline_found && head_valid[q] && (head_due[q] || !queue_checked_q[q]) &&
          !head_held) begin
        deadline_found = 1'b1;
        deadline_pick  = q;
      end
    end
  end

  assign deadline_start = ready_q && !lookup_fire && !deadline_busy_q && deadline_found &&
      arrivals_quiet;
  assign mark_read = deadline_start;
  assign mark_read_index = index_of(head_entry[deadline_pick].tag);

  // the sources padded to eight, so that every pick is in range
  logic             source_valid [8];
  logic             source_change[8];
  logic [TAG_W-1:0] source_tag   [8];
  logic [GEN_W-1:0] source_gen   [8];
  logic             source_copy  [8];
  change_e          source_kind  [8];
  logic [COPIES-1:0] source_copies[8];
  logic             report_take;
  logic [PIECE_W-1:0] start_first;
  logic             start_more;
  logic [QueueWidth-1:0] release_queue;

  // a release waits at the gate until its launch entry fits
  assign release_queue = broken ? QueueWidth'(QueueBroken) : QueueWidth'(QueueNormal);

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      source_valid[i] = 1'b0;
      source_change[i] = 1'b0;
      source_tag[i] = '0;
      source_gen[i] = '0;
      source_copy[i] = 1'b0;
      source_kind[i] = CHANGE_REPORT;
      source_copies[i] = '0;
    end
    for (int i = 0; i < Sources; i++) begin
      source_valid[i] = report_valid[i];
      source_change[i] = !report[i].no_tag && !report[i].launched;
      source_tag[i] = report[i].tag;
      source_gen[i] = report[i].gen;
      source_copy[i] = report[i].copy;
    end
    source_valid[ChangerRelease] = release_valid && queue_room[release_queue];
    source_change[ChangerRelease] = 1'b1;
    source_tag[ChangerRelease] = release_frame.tag;
    source_gen[ChangerRelease] = release_frame.gen;
    source_kind[ChangerRelease] = CHANGE_RELEASE;
    source_copies[ChangerRelease] = release_frame.copies;
    source_valid[ChangerStart] = start_valid;
    source_change[ChangerStart] = 1'b1;
    source_tag[ChangerStart] = start.tag;
    source_gen[ChangerStart] = start.gen;
    source_kind[ChangerStart] = CHANGE_START;
    start_first = start.first;
    start_more = start.more;
  end

  always_comb begin
    report_found = 1'b0;
    report_pick  = '0;
    for (int i = 0; i < Changers; i++) begin
      logic [3:0] sum;
      logic [2:0] s;
      sum = {1'b0, report_turn_q} + 4'(i);
      s   = (sum >= 4'(Changers)) ? 3'(sum - 4'(Changers)) : sum[2:0];
      if (!report_found && source_valid[s]) begin
        report_found = 1'b1;
        report_pick  = s;
      end
    end
  end

  // a report that changes nothing is taken without a read
  logic report_held;

  always_comb begin
    report_held = holds(owned_q[0].valid, owned_q[0].tag, source_tag[report_pick]) ||
        holds(owned_q[1].valid, owned_q[1].tag, source_tag[report_pick]) ||
        holds(deadline_busy_q, deadline_tag_q, source_tag[report_pick]);
  end

  always_comb begin
    report_take  = 1'b0;
    report_start = 1'b0;
    if (ready_q && report_found) begin
      if (!source_change[report_pick]) begin
        report_take = 1'b1;
      end else if (!lookup_fire && !deadline_start && !report_busy_q && !report_held) begin
        report_take  = 1'b1;
        report_start = 1'b1;
      end
    end
    for (int i = 0; i < Sources; i++) report_ready[i] = report_take && report_pick == 3'(i);
    release_ready = report_take && report_pick == 3'(ChangerRelease);
    start_ready = report_take && report_pick == 3'(ChangerStart);
  end

  always_comb begin
    read_enable = lookup_fire || deadline_start || report_start;
    read_index  = index_of(lookup.tag);
    if (!lookup_fire && deadline_start) read_index = index_of(head_entry[deadline_pick].tag);
    else if (!lookup_fire && report_start) read_index = index_of(source_tag[report_pick]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deadline_turn_q <= '0;
      report_turn_q   <= '0;
    end else begin
      if (deadline_start) deadline_turn_q <= deadline_pick + 1'b1;
      if (report_take) begin
        report_turn_q <= (report_pick == 3'(Changers - 1)) ? '0 : report_pick + 1'b1;
      end
    end
  end

  // lookup and update

  logic                capture_lookup_q;
  logic                capture_slot_q;
  logic                update_fire;
  word_t               update_word;
  logic                update_write;
  logic                update_retire;
  logic                update_forward;
  logic                update_forward_full;
  logic                update_late;
  logic                update_in_order;
  logic                update_last_blocked;
  logic   [COPIES-1:0] update_returned;
  owned_t              owned_next          [2];
  logic                lookup_slot;

  assign lookup_rsp_valid = capture_lookup_q;

  always_comb begin
    lookup_rsp = '0;
    lookup_rsp.live = read_word.live && in_range(owned_q[capture_slot_q].tag);
    lookup_rsp.valid = lookup_rsp.live && read_word.gen == owned_q[capture_slot_q].gen;
    lookup_rsp.first = read_word.next_first;
    lookup_rsp.rec = read_word.rec;
  end

  assign update_ready = owned_q[0].valid && owned_q[0].captured && retire_room;
  assign update_fire  = update_valid && update_ready;

  // The held word is the record as the lookup read it, which no one else can
  // have written since.
  always_comb begin
    update_word = owned_q[0].word;
    update_write = 1'b0;
    update_retire = 1'b0;
    update_forward = 1'b0;
    update_forward_full = 1'b0;
    update_late = 1'b0;
    update_returned = owned_q[0].word.rec.returned | (update.returned &
                                                      owned_q[0].word.rec.expected);
    // A forwarded frame takes its pieces in order, and only its last piece
    // with every earlier one taken may complete it.
    // A frame whose start has not been taken yet can only come back whole.
    update_in_order = update.first == owned_q[0].word.next_first;
    update_last_blocked = owned_q[0].word.rec.forwarded && !(update_in_order &&
        ((owned_q[0].word.last_sent &&
          owned_q[0].word.pieces_taken + 1'b1 == owned_q[0].word.pieces_sent) ||
         (owned_q[0].word.pieces_sent == '0 && update.first == '0)));
    if (update_fire && owned_q[0].word.live && owned_q[0].word.gen == update.gen) begin
      update_write = 1'b1;
      update_word.rec.returned = update_returned;
      if (update.piece) begin
        update_word.rec.returned = owned_q[0].word.rec.returned;
        if (owned_q[0].word.rec.forwarded && update_in_order &&
            owned_q[0].word.pieces_taken < owned_q[0].word.pieces_sent) begin
          update_word.pieces_taken = owned_q[0].word.pieces_taken + 1'b1;
          update_word.next_first = owned_q[0].word.next_first + update.datagrams;
        end
      end else if ((update.returned != '0 || update.complete) && update_last_blocked) begin
        // A last piece out of order leaves the frame to its deadline, or
        // retires it lost at once when its deadline has already passed.
        update_word.rec.returned = owned_q[0].word.rec.returned;
        if (owned_q[0].word.held) begin
          update_late = 1'b1;
          update_retire = 1'b1;
        end
      end else if (update.complete ||
          (update.returned != '0 && update_returned == owned_q[0].word.rec.expected)) begin
        update_retire = 1'b1;
      end else if (update.forwarded) begin
        update_word.held = 1'b0;
        if (queue_room[QueueForwarding]) begin
          update_forward = 1'b1;
          update_word.rec.forwarded = 1'b1;
          update_word.serial = serial_q;
        end else begin
          update_forward_full = 1'b1;
          update_retire = 1'b1;
        end
      end else if (update.unarrive != '0 && owned_q[0].word.held) begin
        // the copy that held the passed deadline was dropped, so the frame is lost now
        update_late = 1'b1;
        update_retire = 1'b1;
      end
      if (update_retire) update_word.live = 1'b0;
    end
  end

  assign mark_clear = update_fire ? update.unarrive : '0;
  assign mark_clear_tag = update.tag;

  // updates leave from slot 0, so slot 1 moves down
  always_comb begin
    owned_next = owned_q;
    if (capture_lookup_q) begin
      owned_next[capture_slot_q].captured = 1'b1;
      owned_next[capture_slot_q].word = read_word;
      owned_next[capture_slot_q].word.live = lookup_rsp.live;
    end
    if (update_fire) begin
      owned_next[0] = owned_next[1];
      owned_next[1] = '0;
    end
    lookup_slot = 1'b0;
    if (lookup_fire) begin
      lookup_slot = owned_next[0].valid;
      if (!owned_next[0].valid) begin
        owned_next[0] = '0;
        owned_next[0].valid = 1'b1;
        owned_next[0].tag = lookup.tag;
        owned_next[0].gen = lookup.gen;
      end else begin
        owned_next[1] = '0;
        owned_next[1].valid = 1'b1;
        owned_next[1].tag = lookup.tag;
        owned_next[1].gen = lookup.gen;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '{'0, '0};
      capture_lookup_q <= 1'b0;
      capture_slot_q <= 1'b0;
    end else begin
      owned_q <= owned_next;
      capture_lookup_q <= lookup_fire;
      capture_slot_q <= lookup_slot;
    end
  end

  // launch reports

  logic              report_capture_q;
  logic  [GEN_W-1:0] report_gen_q;
  logic              report_copy_q;
  word_t             report_word_q;
  logic              report_ready_q;
  word_t             report_new;
  logic              report_write_wanted;
  logic              report_retire;
  logic              report_lost;
  logic              report_push;
  logic              report_write;
  change_e           report_kind_q;
  logic  [NS_W-1:0]  report_time_q;
  logic  [31:0]      report_offset_q;
  logic  [COPIES-1:0] report_copies_q;
  logic  [PIECE_W-1:0] report_first_q;
  logic              report_more_q;
  logic  [QueueWidth-1:0] report_queue_q;

  word_t             report_read;

  always_comb begin
    report_read = read_word;
    report_read.live = read_word.live && in_range(report_tag_q);
  end

  always_comb begin
    report_new = report_word_q;
    report_write_wanted = report_ready_q && report_word_q.live && report_word_q.gen == report_gen_q;
    report_retire = 1'b0;
    report_lost = 1'b0;
    report_push = 1'b0;
    case (report_kind_q)
      CHANGE_RELEASE: begin
        // the gate says which copies it sends; with none the frame is not launched
        report_new.serial = serial_q;
        report_new.rec.launch_ns = report_time_q;
        report_new.rec.expected = report_copies_q;
        report_new.rec.broken = report_queue_q == QueueWidth'(QueueBroken);
        report_retire = report_copies_q == '0;
        report_push = !report_retire;
      end
      CHANGE_START: begin
        // only a frame handed to forwarding starts on the other port
        report_write_wanted = report_write_wanted && report_word_q.rec.forwarded &&
            !report_word_q.last_sent;
        report_new.serial = serial_q;
        report_new.started = 1'b1;
        report_new.pieces_sent = report_word_q.pieces_sent + 1'b1;
        report_new.last_sent = !report_more_q;
        report_push = queue_room[QueueForwarding];
        report_lost = !queue_room[QueueForwarding];
        report_retire = report_lost;
      end
      default: begin
        report_new.rec.expected[report_copy_q] = 1'b0;
        report_retire = report_new.rec.expected == '0 ||
            (report_new.rec.returned != '0 && report_new.rec.returned == report_new.rec.expected);
      end
    endcase
    if (report_retire) report_new.live = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_busy_q <= 1'b0;
      report_tag_q <= '0;
      report_gen_q <= '0;
      report_copy_q <= 1'b0;
      report_kind_q <= CHANGE_REPORT;
      report_time_q <= '0;
      report_offset_q <= '0;
      report_copies_q <= '0;
      report_first_q <= '0;
      report_more_q <= 1'b0;
      report_queue_q <= '0;
      report_capture_q <= 1'b0;
      report_ready_q <= 1'b0;
      report_word_q <= '0;
    end else begin
      report_capture_q <= report_start;
      if (report_start) begin
        report_busy_q  <= 1'b1;
        report_tag_q   <= source_tag[report_pick];
        report_gen_q   <= source_gen[report_pick];
        report_copy_q  <= source_copy[report_pick];
        report_kind_q  <= source_kind[report_pick];
        // the time and the timeout as the gate gave them
        report_time_q  <= now_ns;
        report_copies_q <= source_copies[report_pick];
        report_first_q <= start_first;
        report_more_q <= start_more;
        report_offset_q <= source_kind[report_pick] == CHANGE_RELEASE &&
            release_queue == QueueWidth'(QueueNormal) ?
            ctrl.timeout_normal_ns : ctrl.timeout_broken_ns;
        report_queue_q <= source_kind[report_pick] == CHANGE_START ?
            QueueWidth'(QueueForwarding) : release_queue;
        report_ready_q <= 1'b0;
      end
      if (report_capture_q) begin
        report_word_q  <= report_read;
        report_ready_q <= 1'b1;
      end
      if (report_ready_q && (!report_write_wanted || report_write)) begin
        report_busy_q  <= 1'b0;
        report_ready_q <= 1'b0;
      end
    end
  end

  // deadline check

  logic                    deadline_capture_q;
  logic   [QueueWidth-1:0] deadline_queue_q;
  entry_t                  deadline_entry_q;
  word_t                   deadline_word_q;
  logic                    deadline_ready_q;
  logic                    deadline_stale;
  logic                    deadline_due;
  logic                    deadline_extend;
  logic                    deadline_extend_full;
  logic                    deadline_write_wanted;
  logic                    deadline_write;
  logic                    deadline_done;
  word_t                   deadline_new;
  mark_t                   deadline_marks_q [COPIES];
  logic       [COPIES-1:0] deadline_arrived;
  logic                    deadline_whole;
  logic                    deadline_covered;
  logic                    deadline_missing;
  logic       [COPIES-1:0] deadline_absent;

  // every copy still awaited has arrived, or one arrived whole
  always_comb begin
    deadline_whole = 1'b0;
    for (int c = 0; c < COPIES; c++) begin
      deadline_arrived[c] = deadline_marks_q[c].valid &&
          deadline_marks_q[c].gen == deadline_word_q.gen &&
          (deadline_word_q.rec.kind != KIND_CYCLIC ||
           deadline_marks_q[c].cycle == deadline_word_q.rec.cycle[WIRE_CYCLE_W-1:0]) &&
          deadline_word_q.rec.expected[c] && !deadline_word_q.rec.returned[c] &&
          (!deadline_word_q.rec.forwarded ||
           (!deadline_marks_q[c].more &&
            deadline_marks_q[c].first == deadline_word_q.next_first &&
            ((deadline_word_q.last_sent &&
              deadline_word_q.pieces_taken + 1'b1 == deadline_word_q.pieces_sent) ||
             (deadline_word_q.pieces_sent == '0 && deadline_marks_q[c].first == '0))));
      if (deadline_arrived[c] && deadline_marks_q[c].whole) deadline_whole = 1'b1;
    end
    deadline_absent = deadline_word_q.rec.expected & ~deadline_word_q.rec.returned &
        ~deadline_arrived;
    deadline_covered = deadline_absent == '0 || deadline_whole;
  end

  always_comb begin
    deadline_stale = !deadline_word_q.live || deadline_word_q.gen != deadline_entry_q.gen ||
        deadline_word_q.serial != deadline_entry_q.serial;
    deadline_due = head_due[deadline_queue_q];
    deadline_missing = deadline_queue_q == QueueWidth'(QueueNormal) &&
        !deadline_word_q.extended && !deadline_covered;
    deadline_extend = deadline_missing && (broken || detect);
    deadline_extend_full = deadline_extend && !queue_room[QueueExtension];
    deadline_write_wanted = deadline_ready_q && !deadline_stale && deadline_due;
    deadline_new = deadline_word_q;
    if (deadline_covered) begin
      deadline_new.held = 1'b1;
    end else if (deadline_extend && !deadline_extend_full) begin
      deadline_new.extended = 1'b1;
      deadline_new.serial   = serial_q;
    end else begin
      deadline_new.live = 1'b0;
    end
    deadline_done = deadline_ready_q && (!deadline_write_wanted || deadline_write);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deadline_busy_q <= 1'b0;
      deadline_tag_q <= '0;
      deadline_capture_q <= 1'b0;
      deadline_queue_q <= '0;
      deadline_entry_q <= '0;
      deadline_word_q <= '0;
      deadline_marks_q <= '{default: '0};
      deadline_ready_q <= 1'b0;
      for (int q = 0; q < Queues; q++) queue_checked_q[q] <= 1'b0;
    end else begin
      deadline_capture_q <= deadline_start;
      if (deadline_start) begin
        deadline_busy_q  <= 1'b1;
        deadline_tag_q   <= head_entry[deadline_pick].tag;
        deadline_queue_q <= deadline_pick;
        deadline_entry_q <= head_entry[deadline_pick];
        deadline_ready_q <= 1'b0;
      end
      if (deadline_capture_q) begin
        deadline_word_q  <= read_word;
        deadline_marks_q <= mark_rdata;
        deadline_ready_q <= 1'b1;
      end
      if (deadline_done) begin
        deadline_busy_q  <= 1'b0;
        deadline_ready_q <= 1'b0;
      end

      // a head found current but not due is read again once due, or once
      // its record is written
      for (int q = 0; q < Queues; q++) begin
        if (head_pop[q] || !head_valid[q] || (write_enable && write_index == index_of(
                head_entry[q].tag
            ))) begin
          queue_checked_q[q] <= 1'b0;
        end else if (deadline_done && deadline_queue_q == QueueWidth'(q) && !deadline_stale &&
                     !deadline_due) begin
          queue_checked_q[q] <= 1'b1;
        end
      end
    end
  end

  // a missing return, for the redundancy manager
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      missing_valid <= 1'b0;
      missing <= '0;
    end else begin
      missing_valid <= deadline_write && deadline_missing;
      missing <= '0;
      missing.kind <= EVENT_MISSING;
      missing.tag <= deadline_entry_q.tag;
      missing.copy <= !deadline_absent[0];
      missing.port <= deadline_absent[0];
    end
  end

  for (genvar q = 0; q < Queues; q++) begin : g_pop
    assign head_pop[q] = deadline_done && deadline_queue_q == QueueWidth'(q) &&
        (deadline_stale || deadline_due);
  end

  // allocation

  logic                        alloc_busy_q;
  alloc_req_t                  alloc_q;
  logic                        alloc_enough;
  logic       [QueueWidth-1:0] alloc_queue;
  logic                        alloc_fits;
  logic                        alloc_refuse;
  logic                        alloc_unlaunched;
  logic                        alloc_decline;
  logic                        alloc_full;
  logic                        alloc_grant;
  logic                        alloc_rsp_valid_q;
  logic                        alloc_unlaunched_q;
  alloc_rsp_t                  alloc_rsp_q;
  word_t                       alloc_word;

  assign alloc_ready = ready_q && !alloc_busy_q && !alloc_rsp_valid_q;
  assign alloc_enough = (alloc_q.kind == KIND_CYCLIC) ?
      32'(free_count) > Cfg.reserved_tags : free_count != '0;
  assign alloc_queue = alloc_q.broken ? QueueWidth'(QueueBroken) : QueueWidth'(QueueNormal);
  // a non-cyclic frame takes its deadline at its release
  assign alloc_fits = queue_room[alloc_queue] || alloc_q.kind != KIND_CYCLIC;

  // a cyclic frame without a tag or a deadline is not launched, any other
  // waits for its deadline to fit
  assign alloc_refuse = alloc_busy_q && (!alloc_enough ||
                                         (!alloc_fits && alloc_q.kind == KIND_CYCLIC));
  assign alloc_unlaunched = alloc_refuse && alloc_q.kind == KIND_CYCLIC;
  assign alloc_full = alloc_decline && alloc_enough;

  always_comb begin
    alloc_word = '0;
    alloc_word.live = 1'b1;
    alloc_word.gen = free_head.gen;
    alloc_word.serial = serial_q;
    alloc_word.rec.kind = alloc_q.kind;
    alloc_word.rec.slot = alloc_q.slot;
    alloc_word.rec.cycle = alloc_q.cycle;
    alloc_word.rec.bank = alloc_q.bank;
    alloc_word.rec.launch_ns = alloc_q.launch_ns;
    alloc_word.rec.epoch = alloc_q.epoch;
    alloc_word.rec.expected = alloc_q.expected;
    alloc_word.rec.broken = alloc_q.broken;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_busy_q <= 1'b0;
      alloc_q <= '0;
      alloc_rsp_valid_q <= 1'b0;
      alloc_unlaunched_q <= 1'b0;
      alloc_rsp_q <= '0;
    end else begin
      alloc_rsp_valid_q <= 1'b0;
      alloc_unlaunched_q <= alloc_decline && alloc_unlaunched;
      if (alloc_valid && alloc_ready) begin
        alloc_busy_q <= 1'b1;
        alloc_q <= alloc;
      end
      if (alloc_decline || alloc_grant) begin
        alloc_busy_q <= 1'b0;
        alloc_rsp_valid_q <= 1'b1;
        alloc_rsp_q <= '0;
        alloc_rsp_q.ok <= alloc_grant;
        alloc_rsp_q.tag <= free_head.tag;
        alloc_rsp_q.gen <= free_head.gen;
      end
    end
  end

  assign alloc_rsp_valid = alloc_rsp_valid_q;
  assign alloc_rsp = alloc_rsp_q;
  assign free_pop = alloc_rsp_valid_q && alloc_rsp_q.ok;

  // write port: update, then deadline, then report, then allocation

  logic deadline_retire;
  logic alloc_wanted;

  assign deadline_retire = deadline_write_wanted && !deadline_covered &&
      !(deadline_extend && !deadline_extend_full);
  assign deadline_write = deadline_write_wanted && !update_write &&
      (!deadline_retire || retire_room);
  assign report_write = report_write_wanted && !update_write && !deadline_write_wanted &&
      (!report_retire || retire_room) &&
      (report_kind_q != CHANGE_RELEASE || queue_room[report_queue_q]);
  assign alloc_wanted = alloc_busy_q && alloc_enough && alloc_fits && free_valid;
  assign alloc_grant = alloc_wanted && !update_write && !deadline_write_wanted &&
      !report_write_wanted;

  // a refused cyclic frame retires as not launched, so it waits for the retirement queue
  assign alloc_decline = alloc_refuse && (!alloc_unlaunched || (retire_room && !update_write &&
                                                                !deadline_write &&
                                                                !report_write));

  always_comb begin
    write_enable = 1'b1;
    write_index = '0;
    write_word = '0;
    retire_push = 1'b0;
    retire_in = '0;
    for (int q = 0; q < Queues; q++) push_valid[q] = 1'b0;
    push_base = now_ns;
    push_offset = ctrl.timeout_broken_ns;
    push_entry = '0;
    serial_take = 1'b0;
    deadlines_full = 1'b0;

    if (update_write) begin
      write_index = index_of(update.tag);
      write_word = update_word;
      push_entry = '{tag: update.tag, gen: update.gen, serial: serial_q};
      push_valid[QueueForwarding] = update_forward;
      serial_take = update_forward;
      deadlines_full = update_forward_full;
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
      write_index = index_of(deadline_entry_q.tag);
      write_word = deadline_new;
      push_entry = '{tag: deadline_entry_q.tag, gen: deadline_entry_q.gen, serial: serial_q};
      push_base = deadline_word_q.rec.launch_ns;
      push_valid[QueueExtension] = !deadline_retire && !deadline_covered;
      serial_take = !deadline_retire && !deadline_covered;
      deadlines_full = deadline_extend_full;
      if (deadline_retire) begin
        retire_push = 1'b1;
        retire_in.tag = deadline_entry_q.tag;
        retire_in.gen = deadline_entry_q.gen;
        retire_in.lost = 1'b1;
        retire_in.rec = deadline_word_q.rec;
        // a caught frame lost before it went out on the other port was not overtaken
        retire_in.rec.forwarded = deadline_word_q.rec.forwarded && deadline_word_q.started;
      end
    end else if (report_write) begin
      write_index = index_of(report_tag_q);
      write_word  = report_new;
      push_entry = '{tag: report_tag_q, gen: report_gen_q, serial: serial_q};
      push_base = report_time_q;
      push_offset = report_offset_q;
      push_valid[report_queue_q] = report_push;
      serial_take = report_push;
      deadlines_full = report_lost;
      if (report_retire) begin
        retire_push    = 1'b1;
        retire_in.tag  = report_tag_q;
        retire_in.gen  = report_gen_q;
        retire_in.lost = report_lost;
        retire_in.rec  = report_new.rec;
      end
    end else if (alloc_grant) begin
      write_index = index_of(free_head.tag);
      write_word = alloc_word;
      push_entry = '{tag: free_head.tag, gen: free_head.gen, serial: serial_q};
      push_base = alloc_q.launch_ns;
      push_offset = alloc_q.broken ? ctrl.timeout_broken_ns : ctrl.timeout_normal_ns;
      push_valid[alloc_queue] = alloc_q.kind == KIND_CYCLIC;
      serial_take = alloc_q.kind == KIND_CYCLIC;
    end else if (clearing) begin
      write_index = clear_index_q[TagWidth-1:0];
    end else begin
      write_enable = 1'b0;
    end
    if (alloc_decline && alloc_unlaunched) begin
      retire_push = 1'b1;
      retire_in = '0;
      retire_in.no_tag = 1'b1;
      retire_in.rec.kind = alloc_q.kind;
      retire_in.rec.slot = alloc_q.slot;
      retire_in.rec.cycle = alloc_q.cycle;
      retire_in.rec.bank = alloc_q.bank;
      retire_in.rec.launch_ns = alloc_q.launch_ns;
      retire_in.rec.epoch = alloc_q.epoch;
      retire_in.rec.broken = alloc_q.broken;
    end
    if (alloc_full) deadlines_full = 1'b1;
  end

  // counts and cycles

  logic alloc_request_cyclic;
  logic grant_cyclic;
  logic release_cyclic;

  assign alloc_request_cyclic = alloc_valid && alloc_ready && alloc.kind == KIND_CYCLIC;
  // a refused cyclic frame counts in its cycle, from its response until its retirement is taken
  assign grant_cyclic = (free_pop && alloc_q.kind == KIND_CYCLIC) || alloc_unlaunched_q;
  assign release_cyclic = retire_taken && retire.rec.kind == KIND_CYCLIC;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tags_live <= '0;
    else
      tags_live <= tags_live + CountWidth'(free_pop) - CountWidth'(retire_taken && !retire.no_tag);
  end

  logic cycles_settled;

  bdc_tag_cycles #(
      .TAGS  (Tags),
      .WINDOW(CycleWindow)
  ) u_cycles (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (ctrl.enable),
      .request_valid   (alloc_request_cyclic),
      .request_cycle   (alloc.cycle),
      .grant_valid     (grant_cyclic),
      .grant_cycle     (alloc_q.cycle),
      .grant_bank      (alloc_q.bank),
      .release_valid   (release_cyclic),
      .release_cycle   (retire.rec.cycle),
      .release_bank    (retire.rec.bank),
      .closed_valid    (cycle_closed_valid),
      .closed_cycle    (cycle_closed.cycle),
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
        shadow_live_q[index_of(alloc_rsp_q.tag)] <= 1'b1;
        shadow_gen_q[index_of(alloc_rsp_q.tag)]  <= alloc_rsp_q.gen;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) free_pop |-> !shadow_live_q[index_of(
      alloc_rsp_q.tag
  )])
  else $error("bdc_tag_tracker: tag %0d allocated before it retired", alloc_rsp_q.tag);

  assert property (@(posedge clk) disable iff (!rst_n) retire_push && !retire_in.no_tag |->
                   shadow_live_q[index_of(
      retire_in.tag
  )] && shadow_gen_q[index_of(
      retire_in.tag
  )] == retire_in.gen)
  else $error("bdc_tag_tracker: tag %0d retired twice or in another generation", retire_in.tag);

  assert property (@(posedge clk) disable iff (!rst_n) retire_push |-> retire_room)
  else $error("bdc_tag_tracker: retirement without room");

  assert property (@(posedge clk) disable iff (!rst_n) free_pop |-> free_valid)
  else $error("bdc_tag_tracker: grant from an empty free list");

  assert property (@(posedge clk) disable iff (!rst_n)
                   update_valid |-> owned_q[0].valid && update.tag == owned_q[0].tag)
  else $error("bdc_tag_tracker: update without its lookup");

  assert property (@(posedge clk) disable iff (!rst_n)
                   update_fire && update_write |->
                       (update.returned & ~(owned_q[0].word.rec.expected &
                                            ~owned_q[0].word.rec.returned)) == '0)
  else $error("bdc_tag_tracker: update returns a copy not expected or returned before");

  assert property (@(posedge clk) disable iff (!rst_n)
                   alloc_valid && !alloc_ready |=> alloc_valid && $stable(
      alloc
  ))
  else $error("bdc_tag_tracker: allocation request withdrawn");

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

  for (genvar p = 0; p < COPIES; p++) begin : g_arrival_checks
    assert property (@(posedge clk) disable iff (!rst_n) arrival_valid[p] |-> arrival_in_ready[p])
    else $error("bdc_tag_tracker: arrival report of port %0d lost on a full queue", p);

    assert property (@(posedge clk) disable iff (!rst_n) 32'(arrival_count[p]) <= ArrivalBound)
    else $error("bdc_tag_tracker: arrival queue of port %0d above its bound", p);
  end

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

  // a frame whose awaited copies are all stored is never declared lost
  assert property (@(posedge clk) disable iff (!rst_n)
                   deadline_write && deadline_covered |-> !retire_push || update_write)
  else $error("bdc_tag_tracker: frame with its copies stored retired at its deadline");

  assert property (@(posedge clk) disable iff (!rst_n)
                   deadline_start |-> arrivals_quiet)
  else $error("bdc_tag_tracker: deadline read with an arrival on its way");

  // pieces: taken in order, never more than started, and none after the last
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_enable && write_word.live |->
                   write_word.pieces_taken <= write_word.pieces_sent)
  else $error("bdc_tag_tracker: more pieces taken than started");

  assert property (@(posedge clk) disable iff (!rst_n)
                   report_ready_q && report_kind_q == CHANGE_START && report_word_q.live &&
                   report_word_q.gen == report_gen_q && report_word_q.rec.forwarded |->
                   !report_word_q.last_sent &&
                   (report_word_q.pieces_sent != '0 || report_first_q == '0))
  else $error("bdc_tag_tracker: piece started after the last, or first piece past index 0");

  assert property (@(posedge clk) disable iff (!rst_n)
                   update_fire && update_write && update.piece |-> update.returned == '0 &&
                   !update.complete && update.datagrams != '0)
  else $error("bdc_tag_tracker: piece update returns a copy or holds no datagram");

  // a forwarded frame retires complete only with its last piece taken after every earlier one
  assert property (@(posedge clk) disable iff (!rst_n)
                   update_fire && update_retire && !update_late && !update_forward_full &&
                   owned_q[0].word.rec.forwarded |->
                   update.first == owned_q[0].word.next_first &&
                   ((owned_q[0].word.last_sent &&
                     owned_q[0].word.pieces_taken + 1'b1 == owned_q[0].word.pieces_sent) ||
                    (owned_q[0].word.pieces_sent == '0 && update.first == '0)))
  else $error("bdc_tag_tracker: forwarded frame completed without every piece");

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
