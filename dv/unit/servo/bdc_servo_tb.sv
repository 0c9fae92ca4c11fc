module bdc_servo_tb;

  timeunit 1ns; timeprecision 1ps;

  import bdc_pkg::*;

  // plant: one fast cycle of 31.25 us per update, run on a few core clocks
  localparam int CycleTicks = 15000;
  localparam real CycleNs = 31250.0;
  localparam int CoreCyclesPerUpdate = 64;
  localparam longint Flight = 5;
  localparam int FlightSlots = 16;
  localparam real PathNs = 1000.0;
  localparam real JitterNs = 2.0;
  localparam real QuantumNs = 8.0;
  localparam real MapErrorNs = 0.1;
  localparam real WanderPpmPerSecond = 0.1;

  // targets from the specification
  localparam int WarmUp = 2000;
  localparam int Measured = 2000;
  localparam real RmsTargetNs = 10.0;
  localparam real SettledNs = 20.0;

  // the servo answers well within this, and the plant waits for it
  localparam int ReplyCycles = 32;
  localparam longint WatchdogCycles = 2_000_000;

  localparam longint RateLimit = longint'(RATE_LIMIT);

  logic clk;
  logic rst_n;
  int seed;
  string test_name;
  int failures;
  longint core_cycles;

  initial clk = 1'b0;
  always #1 clk = !clk;

  always @(posedge clk) begin
    core_cycles <= core_cycles + 1;
    if (core_cycles > WatchdogCycles) begin
      $display("FAIL servo %s seed %0d: watchdog after %0d cycles", test_name, seed, core_cycles);
      $fatal(1, "bdc_servo_tb: watchdog");
    end
  end

  task automatic fail(input string message);
    failures++;
    $error("bdc_servo_tb: %s", message);
  endtask

  // seeded stream, the same under every simulator
  logic [31:0] random_state;

  function automatic logic [31:0] next_random();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 17);
    random_state = random_state ^ (random_state << 5);
    return random_state;
  endfunction

  function automatic real uniform(input real low, input real high);
    return low + (high - low) * real'(next_random()) / 4294967296.0;
  endfunction

  function automatic longint pick(input longint range);
    return longint'({32'h0, next_random()}) % range;
  endfunction

  // design under test and the time base it drives
  bdc_servo_ctrl_t                 settings;
  logic              [  RINGS-1:0] sample_valid;
  bdc_servo_sample_t               sample       [RINGS];
  logic              [  RINGS-1:0] cycle_end;
  logic              [  RINGS-1:0] hold;
  bdc_time_ctrl_t                  time_ctrl;
  bdc_servo_status_t               status;
  logic              [EPOCH_W-1:0] epoch;
  logic signed       [ RATE_W-1:0] applied_rate;
  bdc_time_t                       system_time;
  logic              [COUNT_W-1:0] tx_count;
  logic              [COUNT_W-1:0] rx_count     [PORTS];
  bdc_time_map_t                   tx_map;
  bdc_time_map_t                   rx_map       [PORTS];

  bdc_servo u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .settings    (settings),
      .sample_valid(sample_valid),
      .sample      (sample),
      .cycle_end   (cycle_end),
      .hold        (hold),
      .epoch       (epoch),
      .time_ctrl   (time_ctrl),
      .status      (status)
  );

  bdc_timebase u_timebase (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctrl         (time_ctrl),
      .system_time  (system_time),
      .epoch        (epoch),
      .rate         (applied_rate),
      .gmii_tx_clk  (1'b0),
      .gmii_tx_rst_n(1'b0),
      .gmii_tx_count(tx_count),
      .tx_map       (tx_map),
      .gmii_rx_clk  ('0),
      .gmii_rx_rst_n('0),
      .gmii_rx_count(rx_count),
      .rx_map       (rx_map)
  );

  // commands seen since the plant last looked
  logic   seen_step;
  longint seen_step_ns;
  longint step_total_ns;
  logic   seen_rate;
  longint seen_rate_value;
  int     steps_seen;

  // event pulses of the status: one step event with each step command, and a
  // hold event exactly when holding rises
  int   step_events;
  int   hold_events;
  int   hold_rises;
  int   locked_updates;
  logic holding_before;

  always @(posedge clk) begin
    if (!rst_n) begin
      holding_before <= 1'b0;
    end else begin
      if (status.step_event) step_events++;
      if (status.step_event != time_ctrl.step) fail("step event apart from the step command");
      if (status.hold_event) hold_events++;
      if (status.holding && !holding_before) hold_rises++;
      if (status.hold_event != (status.holding && !holding_before)) begin
        fail("hold event apart from the rise of holding");
      end
      holding_before <= status.holding;
    end
  end

  always @(posedge clk) begin
    if (rst_n && time_ctrl.step) begin
      seen_step = 1'b1;
      seen_step_ns = longint'(time_ctrl.step_ns);
      step_total_ns += longint'(time_ctrl.step_ns);
      steps_seen++;
    end
    if (rst_n && time_ctrl.rate_valid) begin
      seen_rate = 1'b1;
      seen_rate_value = longint'(time_ctrl.rate);
    end
  end

  `include "bdc_servo_tb_model.svh"
  `include "bdc_servo_tb_plant.svh"
  `include "bdc_servo_tb_cases.svh"

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "real";
    random_state = 32'h9e37_79b9 ^ (32'h85eb_ca6b * (seed + 1));
    if (random_state == 0) random_state = 1;
    failures = 0;
    core_cycles = 0;
    step_events = 0;
    hold_events = 0;
    hold_rises = 0;
    locked_updates = 0;
    rst_n = 1'b0;
    idle_inputs();
    settings = default_settings();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "real": run_real();
      "step": run_step();
      "outlier": run_outlier();
      "windup": run_windup();
      "hold": run_hold();
      "gains": run_gains();
      "reset": run_reset();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (8) @(posedge clk);
    $display("servo %s: %0d step events, %0d hold events for %0d rises of holding, %0d locked updates",
             test_name, step_events, hold_events, hold_rises, locked_updates);
    if (failures == 0) begin
      $display("PASS servo %s seed %0d", test_name, seed);
    end else begin
      $display("FAIL servo %s seed %0d: %0d failures", test_name, seed, failures);
    end
    $finish;
  end

endmodule
