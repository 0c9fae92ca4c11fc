module bdc_sync_io_tb;

  timeunit 1ns; timeprecision 1ps;

  import bdc_pkg::*;

  localparam real TickNs = 25.0 / 12.0;
  localparam real HalfPeriodNs = 1.042;
  localparam longint MarkNs = 32;
  localparam longint CatchUpNs = 30;
  localparam longint WatchdogCycles = 2_500_000;

  logic clk;
  logic rst_n;
  longint cycle;
  int seed;
  int failures;
  logic [31:0] random_state;

  function automatic void fail(input string message);
    failures++;
    if (failures <= 20) $display("bdc_sync_io_tb: ERROR at cycle %0d: %s", cycle, message);
  endfunction

  `include "bdc_sync_io_tb_model.svh"

  function automatic logic [31:0] next_random();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 17);
    random_state = random_state ^ (random_state << 5);
    return random_state;
  endfunction

  function automatic longint draw(longint low, longint high);
    return low + longint'({32'h0, next_random()}) % (high - low + 1);
  endfunction


  initial begin
    clk = 1'b0;
    forever #(HalfPeriodNs) clk = !clk;
  end

  // time base and unit
  bdc_time_ctrl_t                       time_ctrl;
  bdc_time_t                            system_time;
  logic                [   EPOCH_W-1:0] epoch;
  logic signed         [    RATE_W-1:0] rate;
  logic                [   COUNT_W-1:0] tx_count;
  logic                [   COUNT_W-1:0] rx_count     [PORTS];
  bdc_time_map_t                        tx_map;
  bdc_time_map_t                        rx_map       [PORTS];
  bdc_sync_io_ctrl_t                    ctrl;
  bdc_sync_io_status_t                  status;
  bdc_ring_ctrl_t                       ring_ctrl    [RINGS];
  logic                [     RINGS-1:0] ring_running;
  logic                [     RINGS-1:0] grid_valid;
  logic                [      NS_W-1:0] grid_ns      [RINGS];
  logic                [          15:0] grid_position[RINGS];
  logic                [SYNC_LINES-1:0] sync_out;
  logic                [SYNC_LINES-1:0] latch_in;

  bdc_timebase u_timebase (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctrl         (time_ctrl),
      .system_time  (system_time),
      .epoch        (epoch),
      .rate         (rate),
      .gmii_tx_clk  (1'b0),
      .gmii_tx_rst_n(1'b0),
      .gmii_tx_count(tx_count),
      .tx_map       (tx_map),
      .gmii_rx_clk  ('0),
      .gmii_rx_rst_n('0),
      .gmii_rx_count(rx_count),
      .rx_map       (rx_map)
  );

  bdc_sync_io u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctrl         (ctrl),
      .status       (status),
      .ring_ctrl    (ring_ctrl),
      .ring_running (ring_running),
      .grid_valid   (grid_valid),
      .grid_ns      (grid_ns),
      .grid_position(grid_position),
      .system_time  (system_time),
      .epoch        (epoch),
      .sync_out     (sync_out),
      .latch_in     (latch_in)
  );

  // checker, one call per rising edge with the values of the cycle before it
  longint previous_ns;
  longint previous_epoch;
  bit     running_seen     [     RINGS];
  longint last_rise_cycle  [SYNC_LINES];
  logic   previous_out     [SYNC_LINES];
  longint pin_edge_fs      [SYNC_LINES] [$];
  longint posedge_fs;
  longint last_posedge_fs;
  longint older_posedge_fs;
  longint time_before_ns;
  real    time_before_real;
  real    previous_real;
  real    now_real;
  longint grid_due_cycle   [     RINGS];
  longint grid_from_ns     [     RINGS];
  longint ring_lead_ns     [     RINGS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (model_high[k]) begin
        model_reset_output(k);
        for (int s = 0; s < 4; s++) begin
          expect_value[k][s] = 1'b0;
          expect_free[k][s]  = 1'b0;
        end
        previous_out[k] = 1'b0;
      end
      foreach (running_seen[r]) running_seen[r] = 1'b0;
      foreach (grid_due_cycle[r]) grid_due_cycle[r] = -1;
      latch_model_reset();
      previous_ns = 0;
      previous_epoch = 0;
    end else begin
      check_edge();
    end
  end

  task automatic check_edge();
    longint now_ns;
    bit stepped;
    int slot;
    int next_slot;
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("FAIL bdc_sync_io_tb: watchdog after %0d cycles", cycle);
      $finish;
    end
    older_posedge_fs = last_posedge_fs;
    last_posedge_fs = posedge_fs;
    posedge_fs = longint'($realtime * 1.0e6);
    now_ns = longint'(system_time.ns);
    stepped = longint'(epoch) != previous_epoch;
    slot = int'(cycle % 4);
    next_slot = int'((cycle + 2) % 4);

    // sync outputs against the values computed two edges ago
    for (int k = 0; k < SYNC_LINES; k++) begin
      int ring = k / SYNC_PER_RING;
      if (!expect_free[k][slot] && sync_out[k] !== expect_value[k][slot]) begin
        fail($sformatf(
             "sync_out[%0d] is %b, expected %b at time %0d",
             k,
             sync_out[k],
             expect_value[k][slot],
             now_ns
             ));
      end else if (!expect_free[k][slot] && sync_out[k] !== previous_out[k] &&
                   edge_at[k][slot] >= 0) begin
        // the edge came with this value of the time, against its programmed time
        real lag_ns = real'(now_ns - edge_at[k][slot]);
        if (edges_checked == 0 || lag_ns < rise_lag_min) rise_lag_min = lag_ns;
        if (edges_checked == 0 || lag_ns > rise_lag_max) rise_lag_max = lag_ns;
        edges_checked++;
      end
      if (expect_free[k][slot]) relaxed_cycles++;
      // the edge reached the pin two edges after the sample that crossed its time
      if (sync_out[k] && !previous_out[k]) begin
        last_rise_cycle[k] = cycle;
        pulses_seen[k]++;
      end
      if (sync_out[k]) high_cycles[k]++;
      if (sync_out[k] && anchor_wait[k]) begin
        anchor_wait[k] = 1'b0;
        anchors_seen++;
      end
      if (!sync_out[k] && previous_out[k]) begin
        if (width_check && running_seen[ring] && width_fixed[k] > 0) begin
          real length_ns = real'(high_cycles[k]) * TickNs;
          if (length_ns < real'(width_fixed[k]) - 2.0 * TickNs - 1.0 ||
              length_ns > real'(width_fixed[k]) + 3.0 * TickNs + 1.0) begin
            fail($sformatf(
                 "sync_out[%0d] pulse of %0.2f ns for a width of %0d ns",
                 k,
                 length_ns,
                 width_fixed[k]
                 ));
          end
        end
        high_cycles[k] = 0;
      end
      previous_out[k] = sync_out[k];
    end

    // ring starts and stops as the unit sees them
    for (int r = 0; r < RINGS; r++) begin
      if (ring_running[r] && !running_seen[r]) begin
        ring_start_ns[r] = longint'(ring_ctrl[r].start_ns);
        ring_fast_ns[r] = longint'(ring_ctrl[r].fast_cycle_ns);
        ring_multiple[r] = (ring_ctrl[r].slow_multiple == 0) ? 1 :
            longint'(ring_ctrl[r].slow_multiple);
        model_start_ring(r, now_ns);
      end
      if (!ring_running[r]) begin
        // the output drops one edge after the ring stops
        for (int i = 0; i < SYNC_PER_RING; i++) begin
          expect_value[r*SYNC_PER_RING+i][int'((cycle+1)%4)] = 1'b0;
          expect_free[r*SYNC_PER_RING+i][int'((cycle+1)%4)] = 1'b0;
          high_cycles[r*SYNC_PER_RING+i] = 0;
        end
      end
      running_seen[r] = ring_running[r];
    end

    for (int r = 0; r < RINGS; r++) begin
      if (grid_valid[r] && ring_running[r]) model_grid(r, longint'(grid_ns[r]), now_ns);
      // the scheduler finds the boundary of the new time some cycles later
      if (stepped && ring_running[r]) begin
        grid_due_cycle[r] = cycle + draw(100, 400);
        grid_from_ns[r]   = now_ns;
      end
    end

    for (int k = 0; k < SYNC_LINES; k++) begin
      model_sync_step(k, now_ns, previous_ns, stepped, ring_running[k/SYNC_PER_RING], ctrl.sync[k],
                      next_slot);
      // lag of each exact rise behind its programmed time
    end

    // latch records after the edge before this one
    for (int k = 0; k < SYNC_LINES; k++) begin
      if (status.latch[k].rise_valid !== record[k].rise_valid ||
          status.latch[k].fall_valid !== record[k].fall_valid ||
          status.latch[k].rise_missed !== record[k].rise_missed ||
          status.latch[k].fall_missed !== record[k].fall_missed ||
          (record[k].rise_valid && longint'(status.latch[k].rise_ns) != record[k].rise_ns) ||
          (record[k].fall_valid && longint'(status.latch[k].fall_ns) != record[k].fall_ns)) begin
        fail($sformatf(
             "latch %0d status %b%b%b%b rise %0d fall %0d, expected %b%b%b%b rise %0d fall %0d",
             k,
             status.latch[k].fall_missed,
             status.latch[k].rise_missed,
             status.latch[k].fall_valid,
             status.latch[k].rise_valid,
             status.latch[k].rise_ns,
             status.latch[k].fall_ns,
             record[k].fall_missed,
             record[k].rise_missed,
             record[k].fall_valid,
             record[k].rise_valid,
             record[k].rise_ns,
             record[k].fall_ns
             ));
        record[k].rise_valid = status.latch[k].rise_valid;
        record[k].fall_valid = status.latch[k].fall_valid;
      end
    end
    if (status.latch_event !== latch_expect_event) begin
      fail($sformatf("latch event %b, expected %b", status.latch_event, latch_expect_event));
    end
    if (status.latch_event) latch_events++;
    latch_expect_event = latch_model_edge(latch_in, ctrl, previous_ns);
    time_before_ns = previous_ns;
    time_before_real = previous_real;
    now_real = real'(now_ns) + real'(system_time.frac) / 4294967296.0;
    check_latch_bounds(now_ns);
    previous_real = now_real;
    previous_ns = now_ns;
    previous_epoch = longint'(epoch);
  endtask

  // Every recorded time lies from the whole nanosecond of the pin edge to one
  // core period after it, the pin edge taken in system time between the two
  // core edges around it.
  bit latch_expect_event;
  longint bound_checks;

  task automatic check_latch_bounds(longint now_ns);
    for (int k = 0; k < SYNC_LINES; k++) begin
      while (pin_edge_fs[k].size() > 0 && pin_edge_fs[k][0] <= last_posedge_fs) begin
        longint edge_fs = pin_edge_fs[k].pop_front();
        real    at_ns;
        real    lead_ns;
        if (edge_fs <= older_posedge_fs || previous_epoch != longint'(epoch)) continue;
        at_ns = time_before_real + (now_real - time_before_real) *
            real'(edge_fs - older_posedge_fs) / real'(last_posedge_fs - older_posedge_fs);
        // the record is the nanosecond part of the time of this edge
        lead_ns = now_real - at_ns;
        if (real'(now_ns) < $floor(at_ns) || real'(now_ns) > at_ns + TickNs + 0.01) begin
          fail($sformatf("latch %0d first sample at %0d for a pin edge at %0.3f", k, now_ns, at_ns
               ));
        end
        if (bound_checks == 0 || lead_ns < latch_lead_min) latch_lead_min = lead_ns;
        if (bound_checks == 0 || lead_ns > latch_lead_max) latch_lead_max = lead_ns;
        bound_checks++;
      end
    end
  endtask

  // stimulus, driven on the falling edge; the random waits are never zero
  /* verilator lint_off ZERODLY */
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic time_command(bit load, longint value);
    @(negedge clk);
    time_ctrl.load = load;
    time_ctrl.step = !load;
    time_ctrl.load_ns = NS_W'(value);
    time_ctrl.step_ns = NS_W'(value);
    @(negedge clk);
    time_ctrl.load = 1'b0;
    time_ctrl.step = 1'b0;
  endtask

  task automatic set_rate(longint rate_units);
    @(negedge clk);
    time_ctrl.rate_valid = 1'b1;
    time_ctrl.rate = RATE_W'(rate_units);
    @(negedge clk);
    time_ctrl.rate_valid = 1'b0;
  endtask


  // The boundary after a step is the first one whose build time lies at
  // least 1,024 ns after the first value of the new time, as "Interface"
  // gives it for the scheduler, and the origin for a time before it.
  initial begin : grid_driver
    grid_valid = '0;
    foreach (grid_ns[r]) begin
      grid_ns[r] = '0;
      grid_position[r] = '0;
      grid_due_cycle[r] = -1;
    end
    forever begin
      @(negedge clk);
      for (int r = 0; r < RINGS; r++) begin
        grid_valid[r] = 1'b0;
        if (cycle == grid_due_cycle[r] && ring_running[r]) begin
          longint target;
          longint n;
          target = grid_from_ns[r] + 1024 + ring_lead_ns[r];
          n = 0;
          if (target > ring_start_ns[r]) begin
            n = (target - ring_start_ns[r] + ring_fast_ns[r] - 1) / ring_fast_ns[r];
          end
          grid_valid[r] = 1'b1;
          grid_ns[r] = NS_W'(boundary(r, n));
          grid_position[r] = 16'(n % ring_multiple[r]);
          grid_due_cycle[r] = -1;
        end
      end
    end
  end

  function automatic longint now_time();
    return longint'(system_time.ns);
  endfunction

  task automatic start_ring(int ring, longint fast_ns, longint multiple);
    longint now_ns;
    longint first;
    @(negedge clk);
    now_ns = now_time();
    // the first boundary is well clear of the start, and a few cycles of the
    // ring lie before it
    first = now_ns + 3000 + draw(0, fast_ns - 5000);
    ring_ctrl[ring] = '0;
    ring_ctrl[ring].enable = 1'b1;
    ring_ctrl[ring].fast_cycle_ns = 32'(fast_ns);
    ring_ctrl[ring].slow_multiple = 16'(multiple);
    ring_ctrl[ring].start_ns = NS_W'(first - draw(0, 3) * multiple * fast_ns);
    ring_ctrl[ring].lead_ns = 32'(draw(1_000, 4_000));
    ring_lead_ns[ring] = longint'(ring_ctrl[ring].lead_ns);
    grid_due_cycle[ring] = -1;
    ring_running[ring] = 1'b1;
  endtask

  task automatic stop_ring(int ring);
    @(negedge clk);
    ring_running[ring] = 1'b0;
    ring_ctrl[ring].enable = 1'b0;
  endtask

  function automatic bdc_sync_out_ctrl_t random_sync(int ring);
    bdc_sync_out_ctrl_t settings;
    longint fast_ns = ring_fast_ns[ring];
    longint length;
    settings.enable = draw(0, 9) != 0;
    settings.slow = ring_multiple[ring] > 1 && draw(0, 3) == 0;
    length = settings.slow ? fast_ns * ring_multiple[ring] : fast_ns;
    case (draw(
        0, 9
    ))
      0: settings.phase_ns = 32'(length + draw(0, 100));
      1: settings.phase_ns = 0;
      2: settings.phase_ns = 32'(length - draw(1, 40));
      default: settings.phase_ns = 32'(draw(0, length - 1));
    endcase
    case (draw(
        0, 11
    ))
      0: settings.width_ns = 0;
      1: settings.width_ns = 32'(draw(1, 3));
      2: settings.width_ns = 32'(length + draw(-50, 2000));
      3: settings.width_ns = 32'(draw(4, 40));
      default: settings.width_ns = 32'(draw(1, length / 2));
    endcase
    return settings;
  endfunction

  // phase 1: exact edges with reprogramming at random instants
  task automatic phase_pulses();
    longint until_ns;
    start_ring(0, draw(8_000, 12_000), draw(1, 3));
    start_ring(1, 31_250, draw(2, 3));
    wait_cycles(8);
    for (int k = 0; k < SYNC_LINES; k++) ctrl.sync[k] = random_sync(k / SYNC_PER_RING);
    until_ns = now_time() + 600_000;
    while (now_time() < until_ns) begin
      int line;
      wait_cycles(int'(draw(200, 6000)));
      line = int'(draw(0, longint'(SYNC_LINES) - 1));
      // half of the changes land while the output is high
      if (draw(0, 1) == 0) begin
        for (int i = 0; i < 20000 && !sync_out[line]; i++) @(negedge clk);
      end
      ctrl.sync[line] = random_sync(line / SYNC_PER_RING);
      if (draw(0, 7) == 0) set_rate(draw(-5_000_000, 5_000_000));
    end
  endtask

  // phase 2: steps and loads with fixed settings
  task automatic wait_high(int line);
    for (int i = 0; i < 40000 && !sync_out[line]; i++) @(negedge clk);
    wait_cycles(int'(draw(2, 200)));
  endtask

  task automatic wait_before_rise(int line, longint ahead_ns);
    longint target;
    for (int i = 0; i < 40000; i++) begin
      @(negedge clk);
      if (pending[line].size() > 0) target = pending[line][0].rise - ahead_ns;
      else
        target = boundary(
            line / SYNC_PER_RING, next_boundary[line]
        ) + longint'(ctrl.sync[line].phase_ns) - ahead_ns;
      if (!sync_out[line] && now_time() >= target - 4 && now_time() <= target) break;
    end
  endtask

  task automatic phase_steps();
    stop_ring(0);
    stop_ring(1);
    wait_cycles(4);
    start_ring(0, draw(8_000, 10_000), 1);
    start_ring(1, draw(8_000, 10_000), 2);
    wait_cycles(2);
    for (int k = 0; k < SYNC_LINES; k++) begin
      ctrl.sync[k].enable = 1'b1;
      ctrl.sync[k].slow = 1'b0;
      ctrl.sync[k].phase_ns = 32'(draw(0, 6000));
      ctrl.sync[k].width_ns = 32'(draw(300, 1500));
      width_fixed[k] = longint'(ctrl.sync[k].width_ns);
    end
    width_check = 1'b1;
    wait_cycles(20_000);

    // a step in the middle of a pulse, each way
    for (int i = 0; i < 6; i++) begin
      wait_high(int'(draw(0, longint'(SYNC_LINES) - 1)));
      time_command(1'b0, (draw(0, 1) == 0) ? draw(10, 250) : -draw(10, 2000));
      wait_cycles(int'(draw(3000, 6000)));
    end

    // a step that lands inside the next pulse, and one that passes it
    wait_before_rise(0, 100);
    time_command(1'b0, 100 + width_fixed[0] / 2);
    wait_cycles(6000);
    wait_before_rise(0, 100);
    time_command(1'b0, 200 + width_fixed[0]);
    wait_cycles(6000);

    // a step back just after a rise, then steps on consecutive cycles
    wait_high(1);
    time_command(1'b0, -draw(5_000, 20_000));
    wait_cycles(12_000);
    wait_high(2);
    @(negedge clk);
    time_ctrl.step = 1'b1;
    time_ctrl.step_ns = NS_W'(40);
    @(negedge clk);
    time_ctrl.step_ns = NS_W'(-30);
    @(negedge clk);
    time_ctrl.step = 1'b0;
    wait_cycles(6000);

    // steps after which the ring runs cycles again, or skips a second of them
    for (int i = 0; i < 4; i++) begin
      longint amount;
      wait_high(int'(draw(0, longint'(SYNC_LINES) - 1)));
      case (i)
        0: amount = -draw(15_000, 40_000);
        1: amount = 64'sd1_000_000_000 + draw(0, 99_999);
        2: amount = -64'sd1_000_000_000 - draw(0, 99_999);
        default: amount = -draw(2_000, 6_000);
      endcase
      time_command(1'b0, amount);
      wait_cycles(12_000);
    end

    // a load far ahead and a step over several cycles
    time_command(1'b1, now_time() + 2_000_000 + draw(0, 9_999));
    wait_cycles(12_000);
    time_command(1'b0, 5 * 10_000 + draw(0, 999));
    wait_cycles(12_000);
    width_check = 1'b0;
  endtask

  // phase 3: latch edges at random instants, some on several pins at once
  task automatic toggle_pins(logic [SYNC_LINES-1:0] pins);
    longint at_fs;
    // never on a clock edge, where the sample would be a race
    if (longint'($realtime * 1000.0) % longint'(HalfPeriodNs * 1000.0) == 0) #0.001;
    at_fs = longint'($realtime * 1.0e6);
    for (int k = 0; k < SYNC_LINES; k++) begin
      if (pins[k]) pin_edge_fs[k].push_back(at_fs);
    end
    latch_in = latch_in ^ pins;
  endtask

  task automatic phase_latch();
    for (int i = 0; i < 600; i++) begin
      logic [SYNC_LINES-1:0] pins;
      #(real'(draw(6300, 40_000)) / 1000.0);
      pins = (draw(0, 3) == 0) ? SYNC_LINES'(draw(1, 15)) : SYNC_LINES'(1 << draw(0, 3));
      toggle_pins(pins);
      if (draw(0, 3) == 0) begin
        @(negedge clk);
        ctrl.latch_rise = SYNC_LINES'(draw(0, 15)) | ctrl.latch_rise;
        ctrl.latch_fall = SYNC_LINES'(draw(0, 15)) | ctrl.latch_fall;
        if (draw(0, 5) == 0) ctrl.latch_rise = SYNC_LINES'(draw(0, 15));
      end
    end
  endtask

  // clears at random and on the cycle that records an edge
  initial begin : clears
    @(posedge rst_n);
    forever begin
      @(negedge clk);
      for (int k = 0; k < SYNC_LINES; k++) begin
        ctrl.latch_clear[k] = (draw(0, 40) == 0) ? 4'(draw(1, 15)) : 4'h0;
        // an edge recorded at the next rising edge meets a clear
        if (rst_n && settle == 3 && stage_two[k] != level_seen[k] && draw(0, 1) == 0) begin
          ctrl.latch_clear[k] = 4'hF;
        end
      end
    end
  end

  // phase 4: reset in mid-pulse, and an access in the first cycle after it
  task automatic phase_reset();
    start_ring(0, 9_000, 1);
    stop_ring(1);
    wait_cycles(4);
    start_ring(1, 9_500, 1);
    for (int k = 0; k < SYNC_LINES; k++) begin
      ctrl.sync[k] = '{
          enable: 1'b1,
          slow: 1'b0,
          phase_ns: 32'(draw(0, 5000)),
          width_ns: 32'(draw(200, 3000))
      };
    end
    wait_cycles(6000);
    wait_high(0);
    #(real'(draw(100, 1900)) / 1000.0);
    rst_n = 1'b0;
    ring_running = '0;
    ring_ctrl[0].enable = 1'b0;
    ring_ctrl[1].enable = 1'b0;
    #(real'(draw(3000, 20_000)) / 1000.0);
    if (sync_out !== '0 || status !== '0) fail("outputs not cleared in reset");
    @(negedge clk);
    rst_n = 1'b1;
    // first cycle after reset: latch settings, a clear and both rings started
    ctrl.latch_rise = '1;
    ctrl.latch_fall = '1;
    for (int k = 0; k < SYNC_LINES; k++) ctrl.latch_clear[k] = 4'hF;
    for (int r = 0; r < RINGS; r++) begin
      ring_ctrl[r] = '0;
      ring_ctrl[r].enable = 1'b1;
      ring_ctrl[r].fast_cycle_ns = 32'd8_000 + 32'(r * 1_000);
      ring_ctrl[r].slow_multiple = 16'd1;
      ring_ctrl[r].start_ns = 64'd4_000 + 64'(r * 500);
    end
    ring_running = '1;
    #(real'(draw(200, 1800)) / 1000.0);
    toggle_pins(SYNC_LINES'(draw(1, 15)));
    wait_cycles(20_000);
    for (int i = 0; i < 40; i++) begin
      #(real'(draw(6300, 40_000)) / 1000.0);
      toggle_pins(SYNC_LINES'(1 << draw(0, 3)));
    end
    wait_cycles(4000);
  endtask

  /* verilator lint_on ZERODLY */

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = 32'h9e37_79b9 ^ (32'(seed) * 32'h85eb_ca6b);
    if (random_state == 0) random_state = 1;
    failures = 0;
    cycle = 0;
    rst_n = 1'b0;
    time_ctrl = '0;
    ctrl = '0;
    ring_running = '0;
    latch_in = '0;
    width_check = 1'b0;
    foreach (ring_ctrl[r]) ring_ctrl[r] = '0;
    foreach (width_fixed[k]) width_fixed[k] = 0;
    foreach (ring_fast_ns[r]) begin
      ring_lead_ns[r]  = 2_000;
      ring_fast_ns[r]  = 1;
      ring_multiple[r] = 1;
      ring_start_ns[r] = 0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    ctrl.latch_rise = '1;
    ctrl.latch_fall = '1;
    wait_cycles(20);
    time_command(1'b1, 64'd1_000_000_000 + draw(0, 1_000_000));
    wait_cycles(10);

    phase_pulses();
    $display("bdc_sync_io_tb: pulses done at cycle %0d, %0d edges checked", cycle, edges_checked);
    phase_steps();
    $display("bdc_sync_io_tb: steps done at cycle %0d, %0d edges checked", cycle, edges_checked);
    phase_latch();
    $display("bdc_sync_io_tb: latch done at cycle %0d", cycle);
    phase_reset();

    $display("bdc_sync_io_tb: %0d sync edges checked exactly, %0d cycles relaxed around steps",
             edges_checked, relaxed_cycles);
    $display("bdc_sync_io_tb: sync edge time less programmed time %0.3f to %0.3f ns", rise_lag_min,
             rise_lag_max);
    $display("bdc_sync_io_tb: %0d pulses sent after a step passed their rise", anchors_seen);
    $display("bdc_sync_io_tb: %0d grids taken after steps, %0d pending pulses dropped",
             grids_taken, pulses_dropped);
    $display("bdc_sync_io_tb: pulses per output %0d %0d %0d %0d", pulses_seen[0], pulses_seen[1],
             pulses_seen[2], pulses_seen[3]);
    $display("bdc_sync_io_tb: %0d latch edges recorded, %0d missed, %0d clears met an edge",
             edges_recorded, edges_missed, clears_with_edge);
    $display(
        "bdc_sync_io_tb: latch first sample after the pin edge %0.3f to %0.3f ns over %0d edges",
        latch_lead_min, latch_lead_max, bound_checks);
    if (edges_checked < 200 || edges_recorded < 200 || clears_with_edge < 5 || anchors_seen < 1 ||
        grids_taken < 10) begin
      fail("too little was checked");
    end
    if (failures == 0) $display("PASS bdc_sync_io_tb seed %0d", seed);
    else $display("FAIL bdc_sync_io_tb seed %0d: %0d errors", seed, failures);
    $finish;
  end

endmodule
