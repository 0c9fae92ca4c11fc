// The stimulus mixes int and longint arithmetic on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module bdc_redundancy_tb;

  import bdc_pkg::*;

  `include "bdc_common_tb_random.svh"

  localparam int unsigned Events = 3;
  localparam longint FastNs = 6000;
  localparam longint AnnounceNs = 2000;
  localparam int SlowMultiple = 3;
  localparam logic [15:0] RefAddress = 16'h0101;

  logic        clk;
  logic        rst_n;
  longint      cycle;
  logic [63:0] now_ns;
  int          seed;
  logic [31:0] random_state;
  int          failures;
  int          checks;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic int unsigned random_below(int unsigned limit);
    return (limit == 0) ? 0 : tb_random(random_state) % limit;
  endfunction

  function automatic void fail(input string message);
    failures++;
    $display("FAIL %0t cycle %0d: %s", $time, cycle, message);
  endfunction

  `include "bdc_redundancy_tb_model.svh"

  // design

  logic                              enable;
  logic            [   NODE_W-1:0]   node_count;
  bdc_red_ctrl_t                     ctrl;
  bdc_red_status_t                   status;
  bdc_red_state_t                    state;
  logic            [   COPIES-1:0]   link;
  logic            [   Events-1:0]   event_valid;
  bdc_event_t                        event_record   [Events];
  logic                              seen_valid;
  bdc_copy_seen_t                    seen;
  logic                              arrival_valid [COPIES];
  bdc_arrival_t                      arrival       [COPIES];
  logic                              boundary_valid;
  logic            [     NS_W-1:0]   boundary_ns;
  logic                              request_valid;
  logic            [     NS_W-1:0]   request_ns;
  logic            [  EPOCH_W-1:0]   request_epoch;
  logic            [  EPOCH_W-1:0]   epoch_now;
  logic                              path_valid;
  bdc_path_event_t                   path_event;
  logic                              dc_hold_answer_valid;
  bdc_hold_answer_t                  dc_hold_answer;
  logic                              dc_done;
  logic                              heal_query_valid;
  logic            [   NODE_W-1:0]   heal_query_position;
  logic                              heal_answer_valid;
  bdc_heal_times_t                   heal_answer;
  logic                              sys_dg_valid;
  logic                              sys_dg_ready;
  bdc_sys_dg_t                       sys_dg;
  logic                              sys_data_ready;
  logic            [   WORD_W-1:0]   sys_data;
  logic                              sys_return_valid;
  bdc_word_t                         sys_return_word;
  bdc_dc_return_t                    sys_return_info;
  logic                              overtake_valid;
  logic            [         31:0]   overtake_from;
  logic            [         31:0]   overtake_span;

  bdc_redundancy #(
      .EVENT_INPUTS(Events)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .enable             (enable),
      .node_count         (node_count),
      .now_ns             (now_ns),
      .epoch              (epoch_now),
      .fast_cycle_ns      (32'(FastNs)),
      .slow_multiple      (16'(SlowMultiple)),
      .ref_address        (RefAddress),
      .ctrl               (ctrl),
      .status             (status),
      .state              (state),
      .link               (link),
      .event_valid        (event_valid),
      .event_record       (event_record),
      .seen_valid         (seen_valid),
      .seen               (seen),
      .arrival_valid      (arrival_valid),
      .arrival            (arrival),
      .boundary_valid     (boundary_valid),
      .boundary_ns        (boundary_ns),
      .request_valid      (request_valid),
      .request_ns         (request_ns),
      .request_epoch      (request_epoch),
      .path_valid         (path_valid),
      .path_event         (path_event),
      .dc_hold_answer_valid(dc_hold_answer_valid),
      .dc_hold_answer     (dc_hold_answer),
      .dc_done            (dc_done),
      .heal_query_valid   (heal_query_valid),
      .heal_query_position(heal_query_position),
      .heal_answer_valid  (heal_answer_valid),
      .heal_answer        (heal_answer),
      .overtake_valid     (overtake_valid),
      .overtake_from      (overtake_from),
      .overtake_span      (overtake_span),
      .sys_dg_valid       (sys_dg_valid),
      .sys_dg_ready       (sys_dg_ready),
      .sys_dg             (sys_dg),
      .sys_data_ready     (sys_data_ready),
      .sys_data           (sys_data),
      .sys_return_valid   (sys_return_valid),
      .sys_return_word    (sys_return_word),
      .sys_return_info    (sys_return_info)
  );

  // time and boundaries: each boundary is announced a while before it, as the
  // build request of slot 0 is

  longint next_boundary;
  longint last_boundary;
  int     boundaries_passed;
  bit     boundaries_on;

  longint jump_ns;
  // time still to pass at the fast rate, 7 ns a tick
  longint skip_left;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (skip_left > 0) begin
      now_ns <= now_ns + 64'(skip_left < 7 ? skip_left : 7);
      skip_left = skip_left < 7 ? 0 : skip_left - 7;
    end else begin
      now_ns <= now_ns + 2 + 64'(jump_ns);
    end
    if (jump_ns != 0) epoch_now <= epoch_now + 1'b1;
    jump_ns = 0;
  end

  // the last launch of each cycle lies idle_ns before the next boundary, and
  // its build request comes just ahead of the boundary's own
  longint idle_ns = 1000;
  bit     ports_opened;
  bit     confirm_silent;
  bit     time_silent;
  // launch time of the system frame taken last, and each node's own time at
  // its SFD less that launch time (path time and time error together)
  longint frame_launch;
  longint arrive_near;
  longint arrive_far;
  bit     last_asked;

  always @(posedge clk) begin
    boundary_valid <= 1'b0;
    request_valid <= 1'b0;
    if (boundaries_on && !last_asked && longint'(now_ns) >= next_boundary - AnnounceNs - 100) begin
      request_valid <= 1'b1;
      request_ns <= 64'(next_boundary - idle_ns);
      request_epoch <= epoch_now;
      last_asked = 1'b1;
    end else if (boundaries_on && longint'(now_ns) >= next_boundary - AnnounceNs) begin
      boundary_valid <= 1'b1;
      request_valid <= 1'b1;
      boundary_ns <= 64'(next_boundary);
      request_ns <= 64'(next_boundary);
      request_epoch <= epoch_now;
      last_boundary = next_boundary;
      next_boundary += FastNs;
      last_asked = 1'b0;
    end
  end

  // the DC engine's answers about node 1 while reversed: s_S with segment 0,
  // s_P with segment 1
  longint node1_s_s = 3000;
  longint node1_s_p = 200;
  int     delta_questions;

  always @(posedge clk) begin
    if (rst_n && heal_query_valid && state.mode == MODE_REVERSED) begin
      automatic logic [NODE_W-1:0] asked = heal_query_position;
      delta_questions++;
      repeat (3) @(posedge clk);
      heal_answer_valid <= 1'b1;
      heal_answer <= '0;
      if (asked == 0) heal_answer.s_s <= 32'(node1_s_s);
      else heal_answer.s_p <= 32'(node1_s_p);
      @(posedge clk);
      heal_answer_valid <= 1'b0;
    end
  end

  // The boundary t1 of the last return to P, where the mode changed
  longint         return_boundary;
  bdc_ring_mode_e mode_before;

  always @(posedge clk) begin
    if (rst_n && state.mode == MODE_NORMAL && mode_before == MODE_REVERSED) begin
      return_boundary = last_boundary;
    end
    mode_before = state.mode;
    // the window comes a cycle ahead of the state
    if (rst_n && return_boundary == 0 && overtake_valid === 1'b1 && state.mode != MODE_REVERSED) begin
      fail("a window of overtaken launches with no return since reset");
    end
  end

  // After a healing the port left out of the new mode carries no acyclic
  // frame from the switch until t0 + |(s_S + r_(k+1)) - (s_P + f_k)| +
  // 12,640 ns ("Interface", Redundancy). The healing task arms the check with
  // the path times it answered.
  bit             settle_armed;
  bit             settle_open;
  int             settle_windows;
  longint         settle_gap;
  longint         settle_end;
  logic    [ 1:0] settle_port;
  bdc_ring_mode_e settle_mode_before;

  always @(posedge clk) begin
    if (!rst_n) begin
      settle_armed = 1'b0;
      settle_open = 1'b0;
    end else begin
      if (settle_armed && state.mode != MODE_BROKEN && settle_mode_before == MODE_BROKEN) begin
        settle_armed = 1'b0;
        settle_open = 1'b1;
        settle_port = state.mode == MODE_REVERSED ? 2'b01 : 2'b10;
        settle_end = last_boundary + settle_gap + 12_640;
      end
      if (settle_open && state.mode == MODE_BROKEN) settle_open = 1'b0;
      if (settle_open && longint'(now_ns) <= settle_end - 4 && state.settling !== settle_port)
        fail($sformatf("settling %b at %0d, expected %b until %0d", state.settling, now_ns,
                       settle_port, settle_end));
      if (settle_open && longint'(now_ns) >= settle_end + 20) begin
        settle_open = 1'b0;
        settle_windows++;
        if (state.settling !== '0)
          fail($sformatf("settling %b at %0d, after its end at %0d", state.settling, now_ns,
                         settle_end));
      end
    end
    settle_mode_before = state.mode;
  end

  // A frame launched on S at L is overtaken at the return when the P copy
  // launched at t1 reaches node 1 first: t1 - delta < L < t1, delta being
  // node 1's s_S - s_P. Launch times around each edge of that window, the
  // cycle's last launch and far ones are tried against the design's window.
  task automatic check_overtaken(string where);
    longint delta;
    longint t1;
    longint launches[$];
    delta = node1_s_s - node1_s_p;
    t1 = return_boundary;
    checks++;
    if (overtake_valid !== 1'b1) begin
      fail($sformatf("%s: no window of overtaken launches after the return", where));
      return;
    end
    launches = '{t1 - delta - 1, t1 - delta, t1 - delta + 1, t1 - delta / 2, t1 - idle_ns,
                 t1 - 1, t1, t1 + 1, t1 - FastNs, t1 + FastNs - idle_ns};
    foreach (launches[i]) begin
      bit want;
      bit got;
      want = launches[i] > t1 - delta && launches[i] < t1;
      got = 32'(launches[i]) - overtake_from < overtake_span;
      if (got != want) begin
        fail($sformatf("%s: S launch at %0d (t1 %0d, delta %0d) overtaken %b, expected %b", where,
                       launches[i], t1, delta, got, want));
      end
    end
  endtask

  // every event the design shows, gathered between checks

  bit [6:0]       shown_events;
  int unsigned    shown_breaks;
  int unsigned    shown_heals;
  bdc_path_kind_e shown_paths  [$];
  logic [HOLD_ID_W-1:0] hold_request_id;
  int unsigned    hold_requests;
  int             path_positions[$];

  always @(posedge clk) begin
    if (rst_n) begin
      shown_events |= status.events;
      if (status.break_event) shown_breaks++;
      if (status.healed) shown_heals++;
      if (path_valid) begin
        shown_paths.push_back(path_event.kind);
        path_positions.push_back(int'(path_event.position));
        if (path_event.kind inside {PATH_HEAL_NORMAL, PATH_HEAL_REVERSED, PATH_RETURN_PREPARE}) begin
          if (hold_requests > 0 && path_event.hold_id == hold_request_id)
            fail("HOLD request with the identifier of the one before");
          hold_request_id = path_event.hold_id;
          hold_requests++;
        end
      end
    end
  end

  // the DC engine's answer to the last HOLD request
  task automatic answer_hold(bit ok = 1'b1);
    dc_hold_answer_valid <= 1'b1;
    dc_hold_answer <= '{id: hold_request_id, ok: ok};
    @(posedge clk);
    dc_hold_answer_valid <= 1'b0;
  endtask

  task automatic settle(int cycles = 12);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic compare(string where);
    checks++;
    if (state.mode !== model.mode)
      fail($sformatf("%s: mode %s, expected %s", where, state.mode.name(), model.mode.name()));
    if (state.open !== model.open)
      fail($sformatf("%s: open %b, expected %b", where, state.open, model.open));
    if (status.broken !== (model.mode == MODE_BROKEN)) fail($sformatf("%s: BROKEN", where));
    if (status.reversed !== (model.mode == MODE_REVERSED)) fail($sformatf("%s: REVERSED", where));
    if (status.closed !== model.closed)
      fail($sformatf("%s: CLOSED %b, expected %b", where, status.closed, model.closed));
    if (status.position_valid !== model.position_valid)
      fail($sformatf("%s: POSITION_VALID %b, expected %b", where, status.position_valid,
                     model.position_valid));
    if (model.position_valid && status.position !== NODE_W'(model.position))
      fail($sformatf("%s: POSITION %0d, expected %0d", where, status.position, model.position));
    if (status.p_closed !== (model.mode == MODE_BROKEN && model.link[0] && !model.open[0]))
      fail($sformatf("%s: P_CLOSED %b", where, status.p_closed));
    if (status.s_closed !== (model.mode == MODE_BROKEN && model.link[1] && !model.open[1]))
      fail($sformatf("%s: S_CLOSED %b", where, status.s_closed));
    if (status.abandoned !== model.abandoned || int'(status.abandon_reason) != model.abandon_reason)
      fail($sformatf("%s: ABANDONED %b reason %0d, expected %b reason %0d", where, status.abandoned,
                     status.abandon_reason, model.abandoned, model.abandon_reason));
    if (status.returning !== model.returning)
      fail($sformatf("%s: RETURNING %b, expected %b", where, status.returning, model.returning));
    if (status.breaks !== model.breaks || shown_breaks != model.breaks)
      fail($sformatf("%s: RED_BREAKS %0d and %0d pulses, expected %0d", where, status.breaks,
                     shown_breaks, model.breaks));
    if (status.heals !== model.heals || shown_heals != model.heals)
      fail($sformatf("%s: RED_HEALS %0d and %0d pulses, expected %0d", where, status.heals,
                     shown_heals, model.heals));
    if (shown_events !== model.events)
      fail($sformatf("%s: events %b, expected %b", where, shown_events, model.events));
    if (state.detect !== model.detect) fail($sformatf("%s: detect", where));
    if (shown_paths.size() != expected_paths.size()) begin
      fail($sformatf("%s: %0d path events, expected %0d", where, shown_paths.size(),
                     expected_paths.size()));
    end else begin
      foreach (shown_paths[i])
        if (shown_paths[i] != expected_paths[i])
          fail($sformatf("%s: path event %0d is %s, expected %s", where, i, shown_paths[i].name(),
                         expected_paths[i].name()));
    end
    shown_events = '0;
    model.events = '0;
    shown_paths.delete();
    path_positions.delete();
    expected_paths.delete();
  endtask

  // stimulus

  task automatic set_link(int port, bit up);
    link[port] <= up;
    model_link(port, up);
    settle();
  endtask

  task automatic send_event(bdc_event_kind_e kind, int input_index = 0);
    event_valid[input_index] <= 1'b1;
    event_record[input_index] <= '0;
    event_record[input_index].kind <= kind;
    @(posedge clk);
    event_valid[input_index] <= 1'b0;
    model_event(kind);
    settle();
  endtask

  task automatic send_seen(bit copy, bit port, int hop, bit forwarded = 0, bit dual = 0,
                          bit built_broken = 0);
    // the receive buffer reports the copy as it stores it, here in the same
    // cycle as the return processor
    arrival_valid[port] <= 1'b1;
    arrival[port] <= '0;
    arrival[port].tag.copy <= copy;
    arrival[port].hop <= HOP_W'(hop);
    arrival[port].forwarded <= forwarded;
    seen_valid <= 1'b1;
    seen <= '0;
    seen.broken <= built_broken;
    seen.copy <= copy;
    seen.port <= port;
    seen.hop <= HOP_W'(hop);
    seen.forwarded <= forwarded;
    seen.dual <= dual;
    seen.complete <= hop == model.nodes;
    @(posedge clk);
    seen_valid <= 1'b0;
    arrival_valid[port] <= 1'b0;
    model_seen(copy, port, hop, forwarded, dual, built_broken);
    settle();
  endtask

  // a copy stored by a receive buffer that the return processor has not
  // taken yet, as behind a cut frame that waits for its timeout
  task automatic send_arrival(bit copy, bit port, int hop, bit forwarded = 0);
    arrival_valid[port] <= 1'b1;
    arrival[port] <= '0;
    arrival[port].tag.copy <= copy;
    arrival[port].hop <= HOP_W'(hop);
    arrival[port].forwarded <= forwarded;
    @(posedge clk);
    arrival_valid[port] <= 1'b0;
    model_arrival(copy, port, hop, forwarded);
    settle();
  endtask

  // the position from arrivals alone
  task automatic position_on_arrival(int nodes);
    int k;
    reset_all(nodes);
    start_ring(nodes);
    k = 1 + random_below(nodes - 1);
    send_event(EVENT_TRUNCATED, 0);
    compare("broken, no copy yet");
    send_arrival(1'b1, 1'b0, nodes);
    send_arrival(1'b0, 1'b1, nodes);
    send_arrival(1'b1, 1'b1, nodes - k, 1'b1);
    compare("copies that give no position");
    send_arrival(1'b1, 1'b1, nodes - k);
    compare("position from an S copy as it arrives");
    send_arrival(1'b0, 1'b0, k);
    compare("position from a P copy as it arrives");
    send_arrival(1'b1, 1'b1, nodes - k + 1);
    compare("S copy after a P copy");
    // both ports in one cycle: P gives the position
    reset_all(nodes);
    start_ring(nodes);
    send_event(EVENT_TRUNCATED, 0);
    arrival_valid[0] <= 1'b1;
    arrival[0] <= '0;
    arrival[0].hop <= HOP_W'(k);
    arrival_valid[1] <= 1'b1;
    arrival[1] <= '0;
    arrival[1].tag.copy <= 1'b1;
    arrival[1].hop <= HOP_W'(nodes - k - 1);
    @(posedge clk);
    arrival_valid[0] <= 1'b0;
    arrival_valid[1] <= 1'b0;
    model_arrival(1'b0, 1'b0, k, 1'b0);
    settle();
    compare("P and S copies arrive together");
  endtask

  task automatic set_ctrl(bit detect, bit force_broken, bit heal = 1);
    ctrl.detect <= detect;
    ctrl.force_broken <= force_broken;
    ctrl.heal <= heal;
    model.detect = detect;
    model_force(force_broken);
    settle();
  endtask

  // wait until a boundary's switch point has passed, then the model takes it
  task automatic pass_boundary();
    longint target;
    target = next_boundary;
    while (longint'(now_ns) < target + 100) @(posedge clk);
    model_boundary();
    settle();
  endtask

  task automatic start_ring(int nodes);
    node_count <= NODE_W'(nodes);
    model.nodes = nodes;
    enable <= 1'b0;
    settle(4);
    enable <= 1'b1;
    model_enable();
    settle();
  endtask

  task automatic reset_all(int nodes);
    rst_n <= 1'b0;
    enable <= 1'b0;
    link <= 2'b11;
    ctrl <= '{detect: 1'b1, force_broken: 1'b0, heal: 1'b1, return_cmd: 1'b0};
    event_valid <= '0;
    for (int i = 0; i < Events; i++) event_record[i] <= '0;
    seen_valid <= 1'b0;
    seen <= '0;
    for (int c = 0; c < COPIES; c++) begin
      arrival_valid[c] <= 1'b0;
      arrival[c] <= '0;
    end
    last_asked = 1'b0;
    idle_ns = 1000;
    dc_hold_answer_valid <= 1'b0;
    dc_hold_answer <= '0;
    hold_requests = 0;
    dc_done <= 1'b0;
    heal_answer_valid <= 1'b0;
    heal_answer <= '0;
    sys_dg_ready <= 1'b0;
    sys_data_ready <= 1'b0;
    sys_return_valid <= 1'b0;
    sys_return_word <= '0;
    sys_return_info <= '0;
    node_count <= NODE_W'(nodes);
    repeat (4) @(posedge clk);
    model_reset(nodes);
    model.link = 2'b11;
    shown_events = '0;
    shown_breaks = 0;
    shown_heals = 0;
    shown_paths.delete();
    return_boundary = 0;
    rst_n <= 1'b1;
    boundaries_on = 1'b1;
    next_boundary = (longint'(now_ns) / FastNs + 2) * FastNs;
    settle(4);
    if (state.mode !== MODE_NORMAL || status.breaks !== '0 || status.heals !== '0)
      fail("state after reset");
  endtask

  // each source alone

  task automatic source_alone(int which, int nodes);
    string name;
    reset_all(nodes);
    start_ring(nodes);
    compare("started");
    unique case (which)
      0: begin
        name = "P link down";
        set_link(0, 1'b0);
      end
      1: begin
        name = "S link down";
        set_link(1, 1'b0);
      end
      2: begin
        name = "truncated";
        send_event(EVENT_TRUNCATED, 0);
      end
      3: begin
        name = "missing";
        send_event(EVENT_MISSING, 2);
      end
      4: begin
        name = "WKC shortfall";
        send_event(EVENT_WKC_SHORT, 2);
      end
      5: begin
        name = "copy home on P";
        send_seen(1'b0, 1'b0, nodes / 2);
      end
      6: begin
        name = "short hop on S";
        send_seen(1'b0, 1'b1, nodes - 1);
      end
      default: begin
        name = "copy home on S";
        send_seen(1'b1, 1'b1, nodes / 3);
      end
    endcase
    compare(name);
    if (model.mode != MODE_BROKEN) fail($sformatf("%s did not break the ring", name));
  endtask

  // with DETECT clear every source is shown and the mode stays
  task automatic sources_without_detect(int nodes);
    reset_all(nodes);
    set_ctrl(1'b0, 1'b0);
    start_ring(nodes);
    send_event(EVENT_TRUNCATED, 1);
    send_event(EVENT_MISSING, 2);
    send_event(EVENT_WKC_SHORT, 2);
    send_seen(1'b0, 1'b0, 3);
    set_link(1, 1'b0);
    compare("no detect");
    set_link(1, 1'b1);
    compare("no detect, S back");
    if (model.mode != MODE_NORMAL) fail("mode changed without DETECT");
  endtask

  // copies of a dual launch and the return processor's own reports never break
  task automatic not_breaks(int nodes);
    reset_all(nodes);
    start_ring(nodes);
    send_seen(1'b0, 1'b0, 2, 1'b0, 1'b1);
    send_seen(1'b1, 1'b1, 2, 1'b0, 1'b1);
    send_seen(1'b0, 1'b1, nodes, 1'b1, 1'b0);
    send_event(EVENT_WRONG_PORT, 2);
    send_event(EVENT_SHORT_HOP, 2);
    send_event(EVENT_LINK_UP, 2);
    compare("no break");
    if (model.mode != MODE_NORMAL) fail("dual or forwarded copy broke the ring");
  endtask

  // break, position from either copy, closed ring back to normal
  task automatic position_and_closed(int nodes);
    int k;
    k = 1 + random_below(nodes - 1);
    reset_all(nodes);
    start_ring(nodes);
    send_event(EVENT_TRUNCATED, 0);
    send_seen(1'b1, 1'b1, nodes - k, 1'b0, 1'b1);
    compare("position from S");
    send_seen(1'b0, 1'b0, k, 1'b0, 1'b1);
    compare("position from P");
    send_seen(1'b0, 1'b0, k + 1, 1'b0, 1'b1);
    compare("position moved");
    send_seen(1'b0, 1'b1, nodes, 1'b0, 1'b1);
    compare("found closed");
    pass_boundary();
    compare("closed, back to normal");
    if (model.mode != MODE_NORMAL || model.heals != 1) fail("closed ring not healed");
  endtask

  // forced broken mode holds on a closed ring and ends once cleared
  task automatic forced(int nodes);
    reset_all(nodes);
    start_ring(nodes);
    set_ctrl(1'b1, 1'b1);
    compare("forced");
    send_seen(1'b0, 1'b1, nodes, 1'b0, 1'b1);
    pass_boundary();
    compare("forced and closed");
    set_ctrl(1'b1, 1'b0);
    pass_boundary();
    compare("released");
    // a break while found closed keeps the ring broken and clears CLOSED,
    // without a count because the ring never left broken mode
    set_ctrl(1'b1, 1'b1);
    send_seen(1'b0, 1'b1, nodes, 1'b0, 1'b1);
    send_event(EVENT_MISSING, 2);
    compare("break while closed");
  endtask

  // a port that regains link while broken stays closed until enabled again
  task automatic closed_ports(int nodes);
    reset_all(nodes);
    start_ring(nodes);
    set_link(0, 1'b0);
    set_link(0, 1'b1);
    compare("P back while broken");
    set_link(1, 1'b0);
    set_link(1, 1'b1);
    compare("S back while broken");
    start_ring(nodes);
    compare("enabled again");
    set_link(1, 1'b0);
    compare("S down after restart");
  endtask

  // healing

  typedef struct {
    bdc_sys_dg_t dg;
    logic [31:0] data[4];
  } taken_dg_t;

  taken_dg_t taken[$];
  int        healing_position;
  bit        near_link_up;
  bit        far_link_up;
  int        system_frames;
  int        user_datagrams;

  function automatic void put_le(ref byte unsigned area[$], input longint value, input int bytes);
    for (int i = 0; i < bytes; i++) area.push_back(8'(value >> (8 * i)));
  endfunction

  // the block area of one returned copy: time datagrams, a datagram of the DC
  // engine, this unit's datagrams and a datagram of slot 0's descriptors
  function automatic void build_area(ref byte unsigned area[$], input bit p_copy);
    int k;
    k = healing_position;
    area.delete();
    for (int t = 0; t < 2; t++) begin
      area.push_back(8'(CMD_NOP));
      area.push_back(8'h80);
      put_le(area, t == 0 ? RefAddress : 16'hFFFF, 4);
      put_le(area, 8, 2);
      put_le(area, 0, 2);
      put_le(area, 0, 8);
      put_le(area, 0, 2);
    end
    area.push_back(8'(CMD_CFG_RD));
    area.push_back(8'h80);
    put_le(area, {16'h0040, RefAddress}, 4);
    put_le(area, 0, 2);
    put_le(area, 5, 2);
    put_le(area, 0, 5);
    put_le(area, 1, 2);
    foreach (taken[i]) begin
      bit near;
      bit reached;
      near = taken[i].dg.address[15:0] == 16'(RefAddress + k - 1) && k != 0;
      reached = near ? p_copy : !p_copy;
      area.push_back(taken[i].dg.command);
      area.push_back(8'h80);
      put_le(area, taken[i].dg.address, 4);
      put_le(area, taken[i].dg.out_len, 2);
      put_le(area, taken[i].dg.in_len, 2);
      for (int b = 0; b < taken[i].dg.out_len; b++)
        area.push_back(8'(taken[i].data[b/4] >> (8 * (b % 4))));
      if (taken[i].dg.command == CMD_NOP) begin
        // the launch mark passes every node untouched
        put_le(area, 0, 2);
      end else if (taken[i].dg.address[31:16] == 16'h0030) begin
        // SYSTEM_TIME of the node at its SFD
        longint node_time;
        node_time = frame_launch + (near ? arrive_near : arrive_far);
        put_le(area, reached && !time_silent ? node_time : 0, 4);
        put_le(area, reached && !time_silent ? 1 : 0, 2);
      end else begin
        if (taken[i].dg.in_len == 2) begin
          if (!reached) put_le(area, 0, 2);
          else if (near) put_le(area, near_link_up ? 16'h0013 : 16'h0003, 2);
          else put_le(area, far_link_up ? 16'h0031 : 16'h0030, 2);
        end
        // PORT_STATUS and PORT_CONTROL after the switch
        if (taken[i].dg.in_len == 4) begin
          if (!reached || confirm_silent) put_le(area, 0, 4);
          else if (near) put_le(area, ports_opened ? 16'h0033 : 16'h0013, 4);
          else put_le(area, ports_opened ? 16'h0033 : 16'h0031, 4);
        end
        put_le(area, reached && !(confirm_silent && taken[i].dg.in_len == 4) ? 1 : 0, 2);
      end
    end
    area.push_back(8'(CMD_LOG_RD));
    area.push_back(8'h00);
    put_le(area, 32'h0000_1000, 4);
    put_le(area, 0, 2);
    put_le(area, 3, 2);
    put_le(area, 32'h00AB_CDEF, 3);
    put_le(area, user_datagrams, 2);
  endfunction

  // frame words from byte 20, the cycle number first
  task automatic return_copy(bit p_copy);
    byte unsigned area[$];
    byte unsigned bytes[$];
    int words;
    build_area(area, p_copy);
    bytes.push_back(8'h34);
    bytes.push_back(8'h12);
    foreach (area[i]) bytes.push_back(area[i]);
    while (bytes.size() % 4 != 0) bytes.push_back(8'h00);
    words = bytes.size() / 4;
    for (int w = 0; w < words; w++) begin
      if (random_below(3) == 0) begin
        sys_return_valid <= 1'b0;
        @(posedge clk);
      end
      sys_return_valid <= 1'b1;
      sys_return_word.data <= {bytes[4*w+3], bytes[4*w+2], bytes[4*w+1], bytes[4*w]};
      sys_return_word.bytes <= 3'd4;
      sys_return_word.sof <= w == 0;
      sys_return_word.eof <= w == words - 1;
      sys_return_info <= '0;
      sys_return_info.port <= p_copy ? 1'b0 : 1'b1;
      @(posedge clk);
    end
    sys_return_valid <= 1'b0;
    settle(4);
  endtask

  // a system frame cut short by a disabled fork leaves no handshake high
  task automatic end_frames();
    sys_return_valid <= 1'b0;
    sys_dg_ready <= 1'b0;
    sys_data_ready <= 1'b0;
    @(posedge clk);
  endtask

  // take the datagrams offered for one system frame, as the builder does
  // Outputs are sampled at the falling edge, away from the design's updates.
  task automatic take_datagrams();
    taken.delete();
    @(negedge clk);
    if (!sys_dg_valid) return;
    forever begin
      taken_dg_t entry;
      @(posedge clk);
      sys_dg_ready <= 1'b1;
      @(negedge clk);
      entry.dg = sys_dg;
      @(posedge clk);
      sys_dg_ready <= 1'b0;
      if (entry.dg.out_len != 0) sys_data_ready <= 1'b1;
      for (int w = 0; w < (entry.dg.out_len + 3) / 4; w++) begin
        @(negedge clk);
        entry.data[w] = sys_data;
        @(posedge clk);
      end
      sys_data_ready <= 1'b0;
      taken.push_back(entry);
      if (entry.dg.last) break;
      @(negedge clk);
      if (!sys_dg_valid) begin
        fail("datagram list ended without its last one");
        break;
      end
    end
  endtask

  task automatic system_frame();
    while (!boundary_valid) @(posedge clk);
    frame_launch = longint'(boundary_ns);
    @(posedge clk);
    system_frames++;
    user_datagrams = random_below(100);
    take_datagrams();
    if (taken.size() > 0) begin
      return_copy(1'b1);
      return_copy(1'b0);
    end
  endtask

  function automatic int check_reads(int k, int nodes, int m = -1);
    int n;
    int expected;
    if (m < 0) m = k;
    n = int'(k != 0) + int'(m != nodes);
    expected = 1 + 2 * n;
    if (taken.size() != expected) begin
      fail($sformatf("%0d datagrams in the read list for segment %0d, expected %0d", taken.size(), k,
                     expected));
      return taken.size();
    end
    if (taken[0].dg.command != CMD_NOP || taken[0].dg.address != 32'h0030_FFFF ||
        taken[0].dg.out_len != 4 || taken[0].dg.in_len != 0 || taken[0].data[0] != 32'(frame_launch))
      fail($sformatf("launch mark malformed: %p, data %h", taken[0].dg, taken[0].data[0]));
    for (int i = 1; i < expected; i++) begin
      bit time_read;
      bit near;
      time_read = i > n;
      near = k != 0 && (time_read ? i == n + 1 : i == 1);
      if (taken[i].dg.command != CMD_CFG_RD ||
          taken[i].dg.address[31:16] != (time_read ? 16'h0030 : 16'h0008) ||
          taken[i].dg.in_len != (time_read ? 4 : 2) || taken[i].dg.out_len != 0)
        fail($sformatf("read %0d malformed: %p", i, taken[i].dg));
      if (taken[i].dg.address[15:0] != 16'(RefAddress + (near ? k - 1 : m)))
        fail($sformatf("read %0d to %h, node %0d expected", i, taken[i].dg.address[15:0],
                       near ? k : m + 1));
    end
    return taken.size();
  endfunction

  // a whole healing of segment k, the decision forced either way by the times
  task automatic healing(int nodes, int k, bit want_reversed, bit break_reversed = 0,
                         bit measured = 1, bit by_itself = 0, bit open_fails = 0,
                         bit silent = 0, int hold_fails = 0, int return_case = 0);
    longint s_p, f_k, s_s, r_k1;
    longint opening_near, opening_far;
    longint switch_boundary;
    bit reversed;
    bit decided;
    reset_all(nodes);
    node1_s_p = 100 + random_below(500);
    node1_s_s = 2000 + random_below(2000);
    delta_questions = 0;
    idle_ns = node1_s_s - node1_s_p - 1 - random_below(500);
    boundaries_on = 1'b1;
    next_boundary = (longint'(now_ns) / FastNs + 2) * FastNs;
    start_ring(nodes);
    if (measured) begin
      dc_done <= 1'b1;
      @(posedge clk);
      dc_done <= 1'b0;
    end
    healing_position = k;
    // each node's time error, up to 3 us either way, is part of what it reports
    arrive_near = 500 + random_below(100000) + random_below(6000) - 3000;
    arrive_far = 500 + random_below(100000) + random_below(6000) - 3000;
    near_link_up = 1'b0;
    far_link_up = 1'b0;
    if (k == 0) set_link(0, 1'b0);
    else if (k == nodes) set_link(1, 1'b0);
    else send_event(EVENT_TRUNCATED, 0);
    send_seen(k == 0 ? 1'b1 : 1'b0, k == 0 ? 1'b1 : 1'b0, k == 0 ? nodes : k, 1'b0, 1'b1);
    compare($sformatf("broken in segment %0d", k));

    // reads each system frame until both sides report link
    if (measured) begin
      repeat (2) begin
        system_frame();
        void'(check_reads(k, nodes));
      end
    end
    if (status.healing) fail("healing before the link came back");
    near_link_up = 1'b1;
    far_link_up = 1'b1;
    if (k == 0) begin
      link[0] <= 1'b1;
      model_link(0, 1'b1);
    end
    if (k == nodes) begin
      link[1] <= 1'b1;
      model_link(1, 1'b1);
    end
    settle();
    compare("repaired, still broken");

    // a ring never measured since reset is not healed
    if (!measured) begin
      repeat (4) begin
        system_frame();
        if (taken.size() != 0 || status.healing) fail("healing of a ring that was never measured");
      end
      compare("not measured, still broken");
      boundaries_on = 1'b0;
      return;
    end
    fork
      begin
        repeat (2) system_frame();
      end
      begin
        while (!heal_query_valid) @(posedge clk);
      end
    join_any
    disable fork;
    end_frames();
    if (heal_query_position != NODE_W'(k)) fail("healing times asked for the wrong segment");
    s_p = k == 0 ? 0 : 500 + random_below(100000);
    f_k = k == 0 ? 0 : random_below(2000);
    s_s = k == nodes ? 0 : 500 + random_below(100000);
    r_k1 = k == nodes ? 0 : random_below(2000);
    if (k != 0 && k != nodes) begin
      if (want_reversed && s_p + f_k >= s_s + r_k1) s_s = s_p + f_k + 1 + random_below(50);
      if (!want_reversed && s_p + f_k < s_s + r_k1) s_p = s_s + r_k1 + random_below(50);
    end
    reversed = s_p + f_k < s_s + r_k1;
    settle_gap = reversed ? s_s + r_k1 - s_p - f_k : s_p + f_k - s_s - r_k1;
    settle_armed = 1'b1;
    settle_end = 0;
    if (state.settling !== '0) fail($sformatf("settling %b while broken", state.settling));
    settle(3);
    heal_answer_valid <= 1'b1;
    heal_answer <= '{s_p: 32'(s_p), f_k: 32'(f_k), s_s: 32'(s_s), r_k1: 32'(r_k1)};
    @(posedge clk);
    heal_answer_valid <= 1'b0;
    settle(8);
    if (!status.healing) fail("HEALING not set while the healing runs");
    model_decided(reversed);
    if (shown_paths.size() == 0 || shown_paths[$] != expected_paths[$])
      fail("healing decision not given to the DC engine");
    else if (path_positions[$] != k) fail("healing decision names the wrong segment");

    // HOLD writes that failed: the healing is given up and the ring stays
    // broken, with no write and no read, until HEAL is set again
    if (hold_fails == 1) begin
      answer_hold(1'b0);
      settle();
      model_abandoned(1);
      if (status.healing) fail("HEALING kept after the HOLD writes failed");
      compare("HOLD writes failed");
      repeat (4) begin
        system_frame();
        if (taken.size() != 0) fail("datagrams offered by a healing given up");
      end
      compare("healing given up");
      set_ctrl(1'b1, 1'b0, 1'b0);
      set_ctrl(1'b1, 1'b0, 1'b1);
      system_frame();
      void'(check_reads(k, nodes));
      compare("HEAL set again");
      boundaries_on = 1'b0;
      return;
    end
    answer_hold();

    // the opening writes go out once, and the switch comes three boundaries on
    decided = 1'b0;
    while (!decided) begin
      system_frame();
      if (taken.size() > 0) begin
        decided = 1'b1;
        if (taken.size() != (k != 0) + (k != nodes))
          fail($sformatf("%0d opening writes, expected %0d", taken.size(),
                         int'(k != 0) + int'(k != nodes)));
        foreach (taken[i]) begin
          bit near;
          longint opening;
          near = k != 0 && i == 0;
          opening = {taken[i].data[3][15:0], taken[i].data[2], taken[i].data[1][31:16]};
          if (taken[i].dg.command != CMD_CFG_WR || taken[i].dg.address[31:16] != 16'h000A ||
              taken[i].dg.out_len != 14 || taken[i].dg.in_len != 0)
            fail($sformatf("opening write %0d malformed: %p", i, taken[i].dg));
          if (taken[i].data[0] != (near ? 32'h0000_0002 : 32'h0000_0001))
            fail($sformatf("opening write %0d arms %h", i, taken[i].data[0]));
          if (near) opening_near = opening;
          else opening_far = opening;
        end
      end
      if (!decided && system_frames > 40) begin
        fail("no opening write");
        break;
      end
    end
    switch_boundary = 0;
    fork
      begin
        while (state.mode == MODE_BROKEN) @(posedge clk);
        switch_boundary = last_boundary;
      end
      begin
        repeat (6) system_frame();
      end
    join_any
    disable fork;
    end_frames();
    if (switch_boundary == 0) fail("ring never left broken mode");
    if (longint'(now_ns) > switch_boundary - 256 || longint'(now_ns) < switch_boundary - 700)
      fail($sformatf("mode changed at %0d for the boundary at %0d", now_ns, switch_boundary));
    if (k != 0 && opening_near != switch_boundary + arrive_near - 336)
      fail($sformatf("node %0d opens at %0d, expected %0d", k, opening_near,
                     switch_boundary + arrive_near - 336));
    if (k != nodes && opening_far != switch_boundary + arrive_far - 336)
      fail($sformatf("node %0d opens at %0d, expected %0d", k + 1, opening_far,
                     switch_boundary + arrive_far - 336));
    model_healed(reversed);
    settle();
    compare($sformatf("healed segment %0d", k));
    if (k == 0 && !reversed) fail("segment 0 healed to normal mode");
    if (k == nodes && reversed) fail("segment N healed to reversed mode");

    // nodes that never answer: a bounded number of read lists, then the
    // healing is given up with its reason
    if (silent) begin
      int lists;
      int quiet;
      confirm_silent = 1'b1;
      lists = 0;
      quiet = 0;
      for (int frame = 0; frame < 60 && quiet < 40; frame++) begin
        system_frame();
        if (taken.size() > 0) begin
          lists++;
          quiet = 0;
          foreach (taken[i])
            if (taken[i].dg.command != CMD_CFG_RD || taken[i].dg.in_len != 4)
              fail($sformatf("confirmation read %0d malformed: %p", i, taken[i].dg));
        end else begin
          quiet++;
        end
      end
      if (lists != 8) fail($sformatf("%0d confirmation read lists, expected 8", lists));
      if (sys_dg_valid) fail("confirmation reads go on after the healing was given up");
      settle();
      model_abandoned(2);
      compare("confirmation never answered");
      confirm_silent = 1'b0;
      boundaries_on = 1'b0;
      return;
    end

    // the nodes report both ports open, or one of them still closed
    ports_opened = !open_fails;
    fork
      begin
        repeat (3) system_frame();
      end
      begin
        while (sys_dg_valid || taken.size() == 0 || state.mode == MODE_BROKEN && !open_fails) @(posedge clk);
      end
    join_any
    disable fork;
    end_frames();
    settle();
    if (open_fails) begin
      model_open_failed();
      compare("a port did not open");
      boundaries_on = 1'b0;
      return;
    end
    if (sys_dg_valid) fail("port status reads go on after the openings were confirmed");
    compare("openings confirmed");

    // the last copies sent on one port alone in broken mode come back on that
    // port after the switch, and are no break
    if (k == 0 || k == nodes) begin
      send_seen(k == 0 ? 1'b1 : 1'b0, k == 0 ? 1'b1 : 1'b0, nodes, 1'b0, 1'b0, 1'b1);
      send_seen(k == 0 ? 1'b1 : 1'b0, k == 0 ? 1'b1 : 1'b0, nodes - 1, 1'b0, 1'b0, 1'b1);
      compare("copies of broken launches after the healing");
    end

    // a break while reversed, or back to launching on P
    if (reversed && break_reversed) begin
      send_event(EVENT_WKC_SHORT, 2);
      compare("break while reversed");
      send_seen(1'b1, 1'b1, nodes - 1, 1'b0, 1'b1);
      compare("position while broken from reversed");
    end else if (reversed && return_case == 1) begin
      // a step between the cycle's last launch and its boundary is no idle
      // time, however long it is
      repeat (3) pass_boundary();
      compare("idle time too short before the step");
      while (!last_asked) @(posedge clk);
      step_time(2 * FastNs + node1_s_s);
      repeat (3) pass_boundary();
      compare("step before a boundary");
    end else if (reversed && return_case == 2) begin
      // a return by itself whose later boundaries have too little idle time
      // takes place a slow cycle of boundaries after its HOLD answer, with
      // the window of overtaken launches
      idle_ns = node1_s_s - node1_s_p + random_below(3);
      repeat (3) pass_boundary();
      model_return_allowed(1'b1);
      compare("returning by itself");
      idle_ns = node1_s_s - node1_s_p - 1 - random_below(500);
      pass_boundary();
      model_return_allowed(1'b0);
      answer_hold();
      settle();
      model_hold_done();
      repeat (SlowMultiple - 1) begin
        pass_boundary();
        compare("return by itself waits for idle time");
      end
      pass_boundary();
      compare("return by itself after a slow cycle");
      check_overtaken("return by itself after a slow cycle");
    end else if (reversed && by_itself) begin
      // an idle time that covers node 1's path difference returns the ring
      idle_ns = node1_s_s - node1_s_p + random_below(3);
      repeat (3) pass_boundary();
      if (delta_questions != 2) fail($sformatf("%0d questions for the path difference", delta_questions));
      model_return_allowed(1'b1);
      compare("returning by itself");
      answer_hold();
      settle();
      model_hold_done();
      pass_boundary();
      compare("returned to P by itself");
      check_overtaken("returned to P by itself");
    end else if (reversed) begin
      // an idle time short of the path difference keeps the ring reversed
      repeat (3) pass_boundary();
      compare("idle time too short for the return");
      ctrl.return_cmd <= 1'b1;
      @(posedge clk);
      ctrl.return_cmd <= 1'b0;
      model_return_command();
      settle();
      compare("returning");
      pass_boundary();
      compare("returning waits for the holds");
      // HOLD writes of the return that failed: the return is given up and
      // waits for the next RETURN
      if (hold_fails == 2) begin
        answer_hold(1'b0);
        settle();
        model.returning = 1'b0;
        model.return_ordered = 1'b0;
        model_abandoned(1);
        compare("return HOLD writes failed");
        repeat (2) pass_boundary();
        compare("return given up");
        ctrl.return_cmd <= 1'b1;
        @(posedge clk);
        ctrl.return_cmd <= 1'b0;
        model_return_command();
        model.abandoned = 1'b0;
        model.abandon_reason = 0;
        settle();
        compare("returning again");
      end
      answer_hold();
      settle();
      model_hold_done();
      pass_boundary();
      compare("returned to P");
      check_overtaken("returned to P");
    end
    boundaries_on = 1'b0;
  endtask

  // time passes with no frame, as while the nodes between two breaks become
  // isolated; the boundaries move with it. The time runs fast meanwhile
  // rather than jumping, because a jump without a step is no elapsed time to
  // the design.
  task automatic skip_time(longint ns);
    longint step;
    step = (ns + FastNs - 1) / FastNs * FastNs;
    @(negedge clk);
    next_boundary += step;
    skip_left = step;
    while (skip_left > 0) @(posedge clk);
    settle();
  endtask

  // a step of the time, with its new epoch on the same edge; the settle time
  // of a healing is elapsed time, so its end moves with the step
  task automatic step_time(longint ns);
    longint step;
    step = (ns + FastNs - 1) / FastNs * FastNs;
    @(negedge clk);
    jump_ns = step;
    next_boundary += step;
    settle_end += step;
    @(posedge clk);
    settle();
  endtask

  // a break in segment k as the copies and the links show it
  task automatic break_from_p(int k, int nodes);
    if (k == 0) set_link(0, 1'b0);
    else send_seen(1'b0, 1'b0, k, 1'b0, 1'b1);
  endtask

  task automatic break_from_s(int m, int nodes);
    if (m == nodes) set_link(1, 1'b0);
    else send_seen(1'b1, 1'b1, nodes - m, 1'b0, 1'b1);
  endtask

  // repair of one side, the main device's own port or a node's
  task automatic repair_side(bit near, int segment, int nodes);
    if (near && segment == 0) begin
      link[0] <= 1'b1;
      model_link(0, 1'b1);
      settle();
    end else if (!near && segment == nodes) begin
      link[1] <= 1'b1;
      model_link(1, 1'b1);
      settle();
    end else if (near) begin
      near_link_up = 1'b1;
    end else begin
      far_link_up = 1'b1;
    end
  endtask

  // the remaining break healed as a first one, to normal mode except in
  // segment 0
  task automatic heal_remaining(int nodes, int k);
    bit reversed;
    int writes;
    healing_position = k;
    near_link_up = 1'b0;
    far_link_up = 1'b0;
    system_frame();
    void'(check_reads(k, nodes));
    if (taken.size() == 0) fail("no reads of the remaining break");
    repair_side(1'b1, k, nodes);
    repair_side(1'b0, k, nodes);
    near_link_up = 1'b1;
    far_link_up = 1'b1;
    compare("remaining break repaired");
    fork
      repeat (3) system_frame();
      while (!heal_query_valid) @(posedge clk);
    join_any
    disable fork;
    end_frames();
    if (heal_query_position != NODE_W'(k)) fail("healing times asked for the wrong segment");
    reversed = k == 0;
    settle(3);
    heal_answer_valid <= 1'b1;
    heal_answer <= '{s_p: reversed ? 32'd0 : 32'd90000, f_k: 32'd100, s_s: k == nodes ? 32'd0 : 32'd800,
                     r_k1: 32'd100};
    @(posedge clk);
    heal_answer_valid <= 1'b0;
    settle(8);
    model_decided(reversed);
    answer_hold();
    writes = 0;
    for (int f = 0; f < 8 && writes == 0; f++) begin
      system_frame();
      foreach (taken[i]) if (taken[i].dg.command == CMD_CFG_WR) writes++;
    end
    if (writes != int'(k != 0) + int'(k != nodes))
      fail($sformatf("%0d opening writes for the remaining break, expected %0d", writes,
                     int'(k != 0) + int'(k != nodes)));
    fork
      while (state.mode == MODE_BROKEN) @(posedge clk);
      repeat (6) system_frame();
    join_any
    disable fork;
    end_frames();
    model_healed(reversed);
    settle();
    compare($sformatf("remaining break in segment %0d healed", k));
    ports_opened = 1'b1;
    fork
      repeat (3) system_frame();
      while (sys_dg_valid || taken.size() == 0) @(posedge clk);
    join_any
    disable fork;
    end_frames();
    settle();
    compare("openings of the remaining break confirmed");
  endtask

  // Two breaks, in segments k < m, in either order. The second counts as a
  // break, the position stays at the break nearest P, and the nodes k+1 to m
  // are reached by neither copy. A repair before those nodes are isolated is
  // never joined. One after it is joined at once by opening the near port, and
  // the other break is then healed as a first one.
  task automatic second_break(int nodes, int k, int m, bit near_first, bit near_repaired_first,
                              bit early = 0);
    bit joined;
    reset_all(nodes);
    boundaries_on = 1'b1;
    next_boundary = (longint'(now_ns) / FastNs + 2) * FastNs;
    start_ring(nodes);
    dc_done <= 1'b1;
    @(posedge clk);
    dc_done <= 1'b0;
    healing_position = k;
    arrive_near = 500 + random_below(100000);
    arrive_far = 500 + random_below(100000);
    near_link_up = 1'b0;
    far_link_up = 1'b0;
    ports_opened = 1'b0;

    // breaks
    if (near_first) begin
      if (k != 0) send_event(EVENT_TRUNCATED, 0);
      break_from_p(k, nodes);
      if (k != nodes) send_seen(1'b1, 1'b1, nodes - k, 1'b0, 1'b1);
      compare($sformatf("first break in segment %0d", k));
      break_from_s(m, nodes);
    end else begin
      if (m != nodes) send_event(EVENT_TRUNCATED, 0);
      break_from_s(m, nodes);
      if (m != 0) send_seen(1'b0, 1'b0, m, 1'b0, 1'b1);
      compare($sformatf("first break in segment %0d", m));
      break_from_p(k, nodes);
    end
    compare($sformatf("second break in segment %0d", near_first ? m : k));
    if (model.breaks != 2 || !model.split || model.position != k)
      fail($sformatf("second break: %0d breaks, split %b, position %0d", model.breaks, model.split,
                     model.position));

    // reads of the node reached first from each side
    system_frame();
    void'(check_reads(k, nodes, m));
    if (early) repair_side(near_repaired_first, near_repaired_first ? k : m, nodes);
    repeat (2) begin
      system_frame();
      foreach (taken[i])
        if (taken[i].dg.command == CMD_CFG_WR) fail("join before the nodes between were isolated");
    end
    skip_time(2 ** 21 + 2 ** 18 + FastNs);
    repeat (2) begin
      system_frame();
      foreach (taken[i]) if (taken[i].dg.command == CMD_CFG_WR) fail("join with no break repaired");
    end
    if (early) begin
      repeat (4) begin
        system_frame();
        foreach (taken[i])
          if (taken[i].dg.command == CMD_CFG_WR) fail("join of a port that gained link too early");
      end
      compare("repaired before the nodes between were isolated");
      boundaries_on = 1'b0;
      return;
    end

    // join
    repair_side(near_repaired_first, near_repaired_first ? k : m, nodes);
    joined = 1'b0;
    for (int f = 0; f < 4 && !joined; f++) begin
      system_frame();
      foreach (taken[i]) begin
        if (taken[i].dg.command == CMD_CFG_WR) begin
          joined = 1'b1;
          if (taken.size() != 1 || taken[i].dg.address !=
              {16'h000A, 16'(RefAddress + (near_repaired_first ? k - 1 : m))} ||
              taken[i].dg.out_len != 14 || taken[i].dg.in_len != 0 ||
              taken[i].data[0] != (near_repaired_first ? 32'h0000_0002 : 32'h0000_0001) ||
              taken[i].data[1][31:16] != 0 || taken[i].data[2] != 0 || taken[i].data[3][15:0] != 0)
            fail($sformatf("join write malformed: %0d datagrams, %p, data %h %h %h %h", taken.size(),
                           taken[i].dg, taken[i].data[0], taken[i].data[1], taken[i].data[2],
                           taken[i].data[3]));
        end
      end
      if (near_repaired_first && k == 0 && state.open[0]) joined = 1'b1;
      if (!near_repaired_first && m == nodes && state.open[1]) joined = 1'b1;
    end
    if (!joined) fail("repaired break never joined");
    if (near_repaired_first && k == 0) model.open[0] = 1'b1;
    if (!near_repaired_first && m == nodes) model.open[1] = 1'b1;
    compare("joined");

    // the line from one side lengthens to the other break
    if (near_repaired_first) send_seen(1'b0, 1'b0, m, 1'b0, 1'b1);
    else send_seen(1'b1, 1'b1, nodes - k, 1'b0, 1'b1);
    compare("line lengthened");
    if (model.heals != 1 || model.split) fail("join not counted as a healing");
    if (path_positions.size() != 0) fail("position events left over");
    heal_remaining(nodes, near_repaired_first ? m : k);
    if (model.breaks != 2 || model.heals != 2) fail("second break not healed twice");
    boundaries_on = 1'b0;
  endtask

  // design review Q1: a healing whose last time reads are older than 560 us
  // at t0 writes no opening time and starts again from the reads, and the
  // next one opens from fresh reads
  task automatic stale_reads(int nodes, int k);
    int writes;
    int decisions;
    longint opening;
    longint switch_boundary;
    reset_all(nodes);
    boundaries_on = 1'b1;
    next_boundary = (longint'(now_ns) / FastNs + 2) * FastNs;
    start_ring(nodes);
    dc_done <= 1'b1;
    @(posedge clk);
    dc_done <= 1'b0;
    healing_position = k;
    arrive_near = 500 + random_below(100000);
    arrive_far = 500 + random_below(100000);
    near_link_up = 1'b0;
    far_link_up = 1'b0;
    time_silent = 1'b0;
    send_event(EVENT_TRUNCATED, 0);
    send_seen(1'b0, 1'b0, k, 1'b0, 1'b1);
    compare("broken before stale reads");
    near_link_up = 1'b1;
    far_link_up = 1'b1;
    decisions = 0;
    while (decisions < 2) begin
      fork
        repeat (4) system_frame();
        while (!heal_query_valid) @(posedge clk);
      join_any
      disable fork;
      end_frames();
      if (!heal_query_valid && !status.healing) begin
        fail("no healing decision asked");
        break;
      end
      settle(3);
      heal_answer_valid <= 1'b1;
      heal_answer <= '{s_p: 32'd90000, f_k: 32'd100, s_s: 32'd800, r_k1: 32'd100};
      @(posedge clk);
      heal_answer_valid <= 1'b0;
      settle(8);
      model_decided(1'b0);
      decisions++;
      if (decisions == 1) begin
        // the nodes stop answering the time reads for longer than the margin
        time_silent = 1'b1;
        skip_time(600_000);
        while (!boundary_valid) @(posedge clk);
        settle();
        answer_hold();
        writes = 0;
        repeat (4) begin
          system_frame();
          foreach (taken[i]) if (taken[i].dg.command == CMD_CFG_WR) writes++;
        end
        if (writes != 0) fail($sformatf("%0d opening writes from time reads older than 560 us", writes));
        if (status.healing) fail("HEALING kept after stale time reads");
        compare("stale time reads");
        time_silent = 1'b0;
      end
    end
    answer_hold();
    writes = 0;
    for (int f = 0; f < 8 && writes == 0; f++) begin
      system_frame();
      foreach (taken[i]) begin
        if (taken[i].dg.command == CMD_CFG_WR) begin
          writes++;
          if (taken[i].dg.address[15:0] == 16'(RefAddress + k - 1))
            opening = {taken[i].data[3][15:0], taken[i].data[2], taken[i].data[1][31:16]};
        end
      end
    end
    if (writes != 2) fail($sformatf("%0d opening writes from fresh reads, expected 2", writes));
    switch_boundary = 0;
    fork
      begin
        while (state.mode == MODE_BROKEN) @(posedge clk);
        switch_boundary = last_boundary;
      end
      repeat (6) system_frame();
    join_any
    disable fork;
    end_frames();
    if (switch_boundary == 0) fail("ring never left broken mode after fresh reads");
    else if (opening != switch_boundary + arrive_near - 336)
      fail($sformatf("node %0d opens at %0d after fresh reads, expected %0d", k, opening,
                     switch_boundary + arrive_near - 336));
    model_healed(1'b0);
    settle();
    compare("healed from fresh reads");
    boundaries_on = 1'b0;
  endtask

  // random sequences against the model
  // random sequences against the model

  task automatic random_run(int steps, int nodes);
    reset_all(nodes);
    boundaries_on = 1'b1;
    next_boundary = (longint'(now_ns) / FastNs + 2) * FastNs;
    start_ring(nodes);
    for (int step = 0; step < steps; step++) begin
      unique case (random_below(12))
        0: set_link(random_below(2), random_below(3) != 0);
        1: send_event(EVENT_TRUNCATED, random_below(2));
        2: send_event(EVENT_MISSING, 2);
        3: send_event(EVENT_WKC_SHORT, 2);
        4: send_seen(random_below(2), random_below(2), random_below(nodes + 1), random_below(4) == 0,
                     random_below(2), random_below(4) == 0);
        5: send_seen(1'b0, 1'b1, nodes, 1'b0, 1'b1);
        6: set_ctrl(random_below(4) != 0, random_below(5) == 0);
        7: pass_boundary();
        8: start_ring(nodes);
        9: send_seen(random_below(2), random_below(2), random_below(nodes), 1'b0, 1'b1);
        10: send_event(bdc_event_kind_e'(random_below(7)), 2);
        default: settle(random_below(50));
      endcase
      compare($sformatf("random step %0d", step));
    end
    boundaries_on = 1'b0;
  endtask

  int watchdog_cycles;

  always @(posedge clk) begin
    if (cycle > 64'(watchdog_cycles)) begin
      $display("FAIL bdc_redundancy_tb: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  initial begin
    int nodes;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = tb_seed(seed, 0);
    watchdog_cycles = 4_000_000;
    cycle = 0;
    now_ns = 64'd1000 + 64'(seed) * 64'd4_000_000_000;
    rst_n = 1'b0;
    boundaries_on = 1'b0;
    boundary_valid = 1'b0;
    boundary_ns = '0;
    epoch_now = '0;
    request_epoch = '0;
    ctrl = '0;
    nodes = 2 + random_below(255);

    for (int which = 0; which < 8; which++) source_alone(which, nodes);
    sources_without_detect(nodes);
    not_breaks(nodes);
    position_and_closed(nodes);
    position_and_closed(3);
    position_on_arrival(nodes < 3 ? 3 : nodes);
    forced(nodes);
    closed_ports(nodes);
    healing(nodes, 1 + random_below(nodes - 1), 1'b0);
    healing(nodes, 1 + random_below(nodes - 1), 1'b1);
    healing(nodes, 0, 1'b1);
    healing(nodes, nodes, 1'b0);
    healing(4, 2, 1'b1);
    healing(nodes, 1 + random_below(nodes - 1), 1'b1, 1'b1);
    healing(nodes, 1 + random_below(nodes - 1), 1'b0, 1'b0, 1'b0);
    healing(nodes, 1 + random_below(nodes - 1), 1'b1, 1'b0, 1'b1, 1'b1);
    healing(nodes, 0, 1'b1, 1'b0, 1'b1, 1'b1);
    healing(nodes, 1 + random_below(nodes - 1), random_below(2), 1'b0, 1'b1, 1'b0, 1'b1);
    healing(nodes, nodes, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1);
    healing(nodes, 1 + random_below(nodes - 1), random_below(2), 1'b0, 1'b1, 1'b0, 1'b0, 1'b1);
    healing(nodes, 0, 1'b1, 1'b0, 1'b1, 1'b0, 1'b0, 1'b1);
    healing(nodes, 1 + random_below(nodes - 1), random_below(2), 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 1);
    healing(nodes, 1 + random_below(nodes - 1), 1'b1, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 2);
    healing(nodes, 1 + random_below(nodes - 1), 1'b1, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 0, 1);
    healing(nodes, 0, 1'b1, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 0, 2);
    healing(4, 2, 1'b1, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 0, 2);
    begin
      int k;
      int m;
      int n;
      n = 4 + random_below(60);
      k = 1 + random_below(n - 3);
      m = k + 1 + random_below(n - k - 2);
      second_break(n, k, m, 1'b1, 1'b1);
      second_break(n, k, m, 1'b1, 1'b0);
      second_break(n, k, m, 1'b0, 1'b1);
      second_break(n, k, m, 1'b0, 1'b0);
      second_break(n, 0, m, random_below(2), 1'b1);
      second_break(n, k, n, random_below(2), 1'b0);
      second_break(n, k, m, random_below(2), random_below(2), 1'b1);
    end
    stale_reads(nodes < 3 ? 3 : nodes, 1 + random_below((nodes < 3 ? 3 : nodes) - 1));
    random_run(300, nodes);
    random_run(200, 3);

    if (checks < 300) fail($sformatf("only %0d comparisons", checks));
    if (settle_windows < 4) fail($sformatf("only %0d settling windows checked", settle_windows));
    if (failures == 0) $display("PASS bdc_redundancy_tb seed %0d (%0d comparisons)", seed, checks);
    else $display("FAIL bdc_redundancy_tb seed %0d: %0d errors", seed, failures);
    $finish;
  end

endmodule
