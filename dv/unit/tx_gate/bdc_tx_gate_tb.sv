// The stimulus counts in longint from narrower fields, which widens on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module bdc_tx_gate_tb;

  import bdc_pkg::*;

  `include "bdc_common_tb_random.svh"

  localparam bdc_cfg_t Cfg = BDC_CFG_DEFAULT;
  localparam int unsigned FrameAddressWidth = $clog2(Cfg.tx_memory_bytes / WORD_BYTES);
  localparam longint RunCycles = 200_000;
  // each mux sends whatever it is given, as before copies were decided at launch
  localparam bdc_red_state_t TbRedState = '{mode: MODE_BROKEN, open: '1, default: '0};

  logic                 clk;
  logic                 rst_n;
  longint               cycle_count;
  logic   [       63:0] now_ns;
  logic   [EPOCH_W-1:0] epoch;
  int                   seed;
  logic   [       31:0] state;
  int                   opens;
  int                   closes;
  int                   launches;
  int                   commits;
  // random stimulus stops for the directed cases
  bit                   directed;
  int                   directed_errors;

  bdc_tb_core_clock u_clock (
      .clk        (clk),
      .cycle_count(cycle_count),
      .now_ns     (now_ns)
  );

  function automatic int unsigned random_below(int unsigned limit);
    return (limit == 0) ? 0 : tb_random(state) % limit;
  endfunction

  logic                                       launch_valid;
  logic                                       launch_ready;
  bdc_launch_t                                launch;
  logic                                       frame_read_valid;
  logic                                       frame_read_ready;
  logic               [FrameAddressWidth-1:0] frame_read_address;
  logic                                       frame_data_valid;
  logic               [           WORD_W-1:0] frame_data;
  logic                                       frame_release;
  logic                                       mac_valid;
  logic                                       mac_ready;
  bdc_mac_tx_t                                mac_tx;
  logic                                       mac_report_valid;
  logic                                       mac_report_ready;
  bdc_mac_tx_report_t                         mac_report;
  logic                                       report_valid;
  logic                                       report_ready;
  bdc_launch_report_t                         report;
  logic                                       next_launch_valid;
  logic               [             NS_W-1:0] next_launch_ns;
  logic                                       gate_req_valid;
  logic               [            LEN_W-1:0] gate_req_bytes;
  logic                                       gate_rsp_valid;
  logic                                       gate_rsp_open;
  logic                                       room_valid;
  logic               [                 31:0] room_ns;
  logic                                       gate_commit_valid;
  logic                                       gate_commit_ready;
  logic               [            LEN_W-1:0] gate_commit_bytes;
  logic               [                 31:0] guard_ns;

  bdc_tx_mux #(
      .Cfg(Cfg)
  ) u_mux (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .copy                   (1'b1),
      .now_ns                 (now_ns),
      .epoch                  (epoch),
      .guard_ns               (guard_ns),
      .lead_ns                (32'd10000),
      .red_state              (TbRedState),
      .time_form              ('0),
      .slot_read_valid        (),
      .slot_read_ready        (1'b0),
      .slot_read_slot         (),
      .slot_read_word         (),
      .slot_data_valid        (1'b0),
      .slot_data              ('0),
      .dc_read_valid          (),
      .dc_read_ready          (1'b0),
      .dc_read_word           (),
      .dc_data_valid          (1'b0),
      .dc_data                ('0),
      .forward_valid          (1'b0),
      .forward_ready          (),
      .forward_word           ('0),
      .launch_valid           (launch_valid),
      .launch_ready           (launch_ready),
      .launch                 (launch),
      .frame_read_valid       (frame_read_valid),
      .frame_read_ready       (frame_read_ready),
      .frame_read_address     (frame_read_address),
      .frame_data_valid       (frame_data_valid),
      .frame_data             (frame_data),
      .frame_release          (frame_release),
      .tx_domain_ready        (1'b1),
      .mac_valid              (mac_valid),
      .mac_ready              (mac_ready),
      .mac_tx                 (mac_tx),
      .mac_report_valid       (mac_report_valid),
      .mac_report_ready       (mac_report_ready),
      .mac_report             (mac_report),
      .report_valid           (report_valid),
      .report_ready           (report_ready),
      .report                 (report),
      .next_launch_valid      (next_launch_valid),
      .next_launch_ns         (next_launch_ns),
      .gate_req_valid         (gate_req_valid),
      .gate_req_bytes         (gate_req_bytes),
      .gate_rsp_valid         (gate_rsp_valid),
      .gate_rsp_open          (gate_rsp_open),
      .room_valid             (room_valid),
      .room_ns                (room_ns),
      .gate_commit_valid      (gate_commit_valid),
      .gate_commit_ready      (gate_commit_ready),
      .gate_commit_bytes      (gate_commit_bytes),
      .gate_commit_start_valid(1'b0),
      .gate_commit_start      ('0),
      .gate_skip_valid        (1'b0),
      .gate_skip_ready        ()
  );

  bdc_tx_gate_check u_check (
      .clk              (clk),
      .rst_n            (rst_n),
      .now_ns           (now_ns),
      .epoch            (epoch),
      .guard_ns         (guard_ns),
      .launch_accept    (launch_valid && launch_ready),
      .launch_ns        (launch.launch_ns),
      .launch_bytes     (launch.bytes),
      .commit_accept    (gate_commit_valid && gate_commit_ready),
      .commit_bytes     (gate_commit_bytes),
      .next_launch_valid(next_launch_valid),
      .next_launch_ns   (next_launch_ns),
      .gate_req_valid   (gate_req_valid),
      .gate_req_bytes   (gate_req_bytes),
      .gate_rsp_valid   (gate_rsp_valid),
      .gate_rsp_open    (gate_rsp_open)
  );

  bdc_tx_late_check u_late (
      .clk         (clk),
      .rst_n       (rst_n),
      .now_ns      (now_ns),
      .launch_valid(launch_valid),
      .launch_ready(launch_ready),
      .launch_ns   (launch.launch_ns),
      .drop_late   (u_mux.drop_late)
  );

  // frame memory, MAC and its reports
  int          report_ids [$];
  logic [15:0] open_bytes [$];
  logic [15:0] asked_bytes[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_data_valid <= 1'b0;
      mac_report_valid <= 1'b0;
      report_ids.delete();
      open_bytes.delete();
    end else begin
      frame_data_valid <= frame_read_valid && frame_read_ready;
      frame_data <= tb_random(state);
      if (mac_valid && mac_ready && mac_tx.word.eof) report_ids.push_back(mac_tx.id);
      if (mac_report_valid && mac_report_ready) void'(report_ids.pop_front());
      mac_report_valid <= report_ids.size() > 0 &&
          !(mac_report_valid && mac_report_ready && report_ids.size() == 1);
      if (report_ids.size() > 0) begin
        mac_report <= '0;
        mac_report.id <= (mac_report_valid && mac_report_ready) ?
            ((report_ids.size() > 1) ? report_ids[1] : '0) : report_ids[0];
        mac_report.launched <= 1'b1;
      end
    end
    frame_read_ready <= random_below(4) != 0;
    mac_ready <= random_below(4) != 0;
    report_ready <= random_below(4) != 0;
  end

  // launches, next launch, gate requests and commits of opened frames
  always @(posedge clk) begin
    if (!rst_n) begin
      launch_valid <= 1'b0;
      gate_req_valid <= 1'b0;
      gate_commit_valid <= 1'b0;
      next_launch_valid <= 1'b0;
    end else begin
      if (launch_valid && launch_ready) launches++;
      if (directed) begin
        if (launch_valid && launch_ready) launch_valid <= 1'b0;
      end else if (!launch_valid || launch_ready) begin
        launch_valid <= random_below(3000) == 0;
        launch <= '0;
        launch.base <= 16'(random_below(256) * 4);
        launch.bytes <= LEN_W'(60 + random_below(1455));
        launch.launch_ns <= now_ns + random_below(5_000);
        launch.timed <= 1'b1;
        launch.count_valid <= 1'b1;
      end

      if (!directed && random_below(512) == 0) begin
        next_launch_valid <= random_below(8) != 0;
        next_launch_ns <= now_ns + random_below(60_000) - 64'd2_000;
      end

      gate_req_valid <= !directed && random_below(6) == 0;
      gate_req_bytes <= LEN_W'(random_below(4) == 0 ? random_below(60) : 60 + random_below(1455));
      asked_bytes.push_back(gate_req_valid ? gate_req_bytes : '0);
      if (asked_bytes.size() > 6) void'(asked_bytes.pop_front());

      if (gate_rsp_valid) begin
        if (gate_rsp_open) opens++;
        else closes++;
      end
      if (gate_commit_valid && gate_commit_ready) begin
        commits++;
        gate_commit_valid <= 1'b0;
      end
      if (gate_rsp_valid && gate_rsp_open && !gate_commit_valid && !directed && random_below(
              2
          ) == 0) begin
        gate_commit_valid <= 1'b1;
        gate_commit_bytes <= asked_bytes[0];
      end
      if (!directed && random_below(2000) == 0) guard_ns <= 112 + random_below(4000);
    end
  end

  // Reference of the rule of the acyclic gate: the port is busy until the
  // end of its last frame, an instant that a step or load of the time moves
  // by the step in system time.
  function automatic longint wire_time(longint bytes);
    if (bytes < MIN_FRAME_BYTES) bytes = MIN_FRAME_BYTES;
    return (bytes + FCS_BYTES + PREAMBLE_BYTES + IFG_BYTES) * GMII_PERIOD_NS;
  endfunction

  // One request, with nothing else at the gate, against the reference.
  task automatic directed_request(longint busy_end, longint next_ahead, longint bytes, string name);
    longint now;
    longint margin;
    @(negedge clk);
    now = longint'(now_ns);
    next_launch_valid = 1'b1;
    next_launch_ns = 64'(now + next_ahead);
    repeat (8) @(negedge clk);
    now = longint'(now_ns);
    gate_req_bytes = LEN_W'(bytes);
    gate_req_valid = 1'b1;
    margin = longint'(next_launch_ns) - longint'(guard_ns) - wire_time(bytes) -
        ((busy_end > now + 8) ? busy_end : now + 8);
    @(negedge clk);
    gate_req_valid = 1'b0;
    while (!gate_rsp_valid) @(negedge clk);
    $display("%s: margin %0d ns, gate %s", name, margin, gate_rsp_open ? "open" : "closed");
    if (gate_rsp_open != (margin >= 0)) begin
      $display("ERROR %s: gate %s, margin %0d ns by the rule", name,
               gate_rsp_open ? "open" : "closed", margin);
      directed_errors++;
    end
  endtask

  // A launch makes the port busy, the time steps or is loaded by step_ns,
  // and frames are asked for in gaps of the new grid. A frame that fits
  // after the end of the launch in the new time is released, and one that
  // does not is held.
  task automatic step_while_busy(longint step_ns, string name);
    longint busy_end;
    directed = 1'b1;
    guard_ns = 1000;
    // every frame of the random stimulus ends before the next cyclic launch
    // it was given, at most 58 us ahead
    repeat (30_000) @(negedge clk);
    next_launch_valid = 1'b0;
    launch = '0;
    launch.bytes = LEN_W'(1514);
    launch.launch_ns = now_ns + 64'd400;
    launch.timed = 1'b1;
    launch.count_valid = 1'b1;
    launch.epoch = epoch;
    launch_valid = 1'b1;
    busy_end = longint'(launch.launch_ns) + wire_time(1514);
    // taken at the next edge, where the stimulus drops it
    while (!(launch_valid && launch_ready)) @(negedge clk);
    @(negedge clk);
    repeat (200) @(negedge clk);
    u_clock.step(step_ns);
    @(posedge clk);
    epoch <= epoch + 1'b1;
    busy_end += step_ns;
    // the map and the next launch of the new grid come a few hundred ns later
    repeat (150) @(negedge clk);
    $display("%s: port busy %0d ns after the step", name, busy_end - longint'(now_ns));
    directed_request(busy_end, 25_000, 100, {name, ", fits the gap"});
    directed_request(busy_end, busy_end - longint'(now_ns) + 1500, 300, {
                     name, ", ends in the guard band"});
    directed_request(busy_end, busy_end - longint'(now_ns) + 2200, 100, {
                     name, ", fits after the launch"});
    directed = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    state = tb_seed(seed, 7);
    u_clock.start(64'hFFFF_FFFF - 64'd300_000 + random_below(1000));
    guard_ns = 1000;
    epoch = '0;
    opens = 0;
    closes = 0;
    launches = 0;
    commits = 0;
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    directed_errors = 0;
    directed = 1'b0;
    wait (cycle_count == RunCycles);
    step_while_busy(-73_860, "step back of 73,860 ns");
    step_while_busy(-3_000_000_000, "load back by 3 s");
    step_while_busy(2_505_382_454, "step forward of 2,505,382,454 ns");
    $display("gate answers: %0d open, %0d closed, %0d commits, %0d launches", opens, closes,
             commits, launches);
    if (directed_errors != 0) begin
      $display("FAIL bdc_tx_gate_tb seed %0d: %0d directed gate decisions wrong", seed,
               directed_errors);
    end else if (opens == 0 || closes == 0 || commits == 0 || launches == 0) begin
      $display("FAIL bdc_tx_gate_tb seed %0d: a decision or update was never made", seed);
    end else begin
      $display("PASS bdc_tx_gate_tb seed %0d", seed);
    end
    $finish;
  end

endmodule
