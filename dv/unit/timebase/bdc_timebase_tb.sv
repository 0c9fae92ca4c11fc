module bdc_timebase_tb;

  timeunit 1ns; timeprecision 1fs;

  import bdc_pkg::*;

  localparam int Domains = PORTS + 1;
  localparam int unsigned BufferBits = 16;
  localparam longint CountToTimeLatency = 6;
  localparam longint TimeToCountLatency = 7;
  localparam longint ControlLatency = 5;

  // figures from the specification, recomputed here
  localparam longint TickTwelfths = 64'd25 << 32;
  localparam longint RateLimit = 64'd4473924;
  localparam real MapBoundPs = 100.0;
  localparam real ConvergeBoundNs = 194.0 * 8.0 * 1.000101 + 24.0 * 25.0 / 12.0;
  localparam real SettleNs = 16_450.0 * 8.0 * 1.000101 + 24.0 * 25.0 / 12.0;
  localparam real SettlingPsPerCount = 84.0 / 128.0;
  localparam real RejoinBoundNs = 34.0 * 8.0 * 1.000101 + 16.0 * 25.0 / 12.0;
  localparam real TieBoundPs = 10.0;
  localparam real CoreHalfFs = 25.0e6 / 24.0;

  typedef logic [NS_W+FRAC_W-1:0] units_t;

  // core clock and resets
  logic                 clk;
  logic                 rst_n;
  longint               core_posedge_fs;
  longint               core_edges;
  logic   [Domains-1:0] domain_clk;
  logic   [Domains-1:0] domain_rst_n;
  longint               domain_posedge_fs[Domains];

  int                   seed;
  string                test_name;
  int                   failures;
  longint               watchdog_limit;

  function automatic logic [31:0] xorshift(ref logic [31:0] state);
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  function automatic logic [31:0] seed_stream(input int unsigned stream);
    logic [31:0] mixed;
    mixed = (32'h9e37_79b9 * (seed + 1)) ^ (32'h85eb_ca6b * (stream + 1));
    return (mixed == 0) ? 32'h1 : mixed;
  endfunction

  function automatic longint draw(ref logic [31:0] state, input longint range);
    return longint'({32'h0, xorshift(state)}) % range;
  endfunction

  function automatic logic [BufferBits-1:0] slot(input longint value);
    return value[BufferBits-1:0];
  endfunction

  task automatic fail(input string message);
    failures++;
    $display("bdc_timebase_tb: ERROR at %0t: %s", $realtime, message);
  endtask

  // each edge lands on its own exact femtosecond, so no error accumulates
  initial begin : core_clock
    longint half;
    longint at_fs;
    longint next_fs;
    clk = 1'b0;
    half = 0;
    at_fs = 0;
    core_edges = 0;
    forever begin
      half++;
      next_fs = (half * 25_000_000 + 12) / 24;
      #(real'(next_fs - at_fs) / 1.0e6);
      at_fs = next_fs;
      if (!clk) begin
        core_posedge_fs = at_fs;
        core_edges++;
      end
      clk = !clk;
    end
  end

  // gmii clocks: offset, slow wander and a random start phase
  real domain_ppm[Domains];
  real wander_ppm;
  real wander_period_fs;

  for (genvar d = 0; d < Domains; d++) begin : g_gmii_clock
    initial begin
      real    edge_fs;
      real    ppm;
      real    wander_phase;
      longint at_fs;
      longint next_fs;
      logic [31:0] state;
      domain_clk[d] = 1'b0;
      #0;
      state = seed_stream(100 + d);
      edge_fs = real'(draw(state, 8_000_000));
      wander_phase = 6.283185307179586 * real'(draw(state, 1000)) / 1000.0;
      at_fs = 0;
      forever begin
        ppm = domain_ppm[d] +
            wander_ppm * $sin(6.283185307179586 * edge_fs / wander_period_fs + wander_phase);
        edge_fs = edge_fs + 4.0e6 * (1.0 + ppm * 1.0e-6);
        next_fs = longint'(edge_fs);
        #(real'(next_fs - at_fs) / 1.0e6);
        at_fs = next_fs;
        if (!domain_clk[d]) domain_posedge_fs[d] = at_fs;
        domain_clk[d] = !domain_clk[d];
      end
    end
  end

  // design under test
  bdc_time_ctrl_t               ctrl;
  bdc_time_t                    system_time;
  logic           [EPOCH_W-1:0] epoch;
  logic signed    [ RATE_W-1:0] rate;
  logic           [COUNT_W-1:0] tx_count;
  logic           [COUNT_W-1:0] rx_count    [  PORTS];
  bdc_time_map_t                tx_map;
  bdc_time_map_t                rx_map      [  PORTS];
  logic           [COUNT_W-1:0] domain_count[Domains];
  bdc_time_map_t                domain_map  [Domains];

  bdc_timebase u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctrl         (ctrl),
      .system_time  (system_time),
      .epoch        (epoch),
      .rate         (rate),
      .gmii_tx_clk  (domain_clk[0]),
      .gmii_tx_rst_n(domain_rst_n[0]),
      .gmii_tx_count(tx_count),
      .tx_map       (tx_map),
      .gmii_rx_clk  (domain_clk[Domains-1:1]),
      .gmii_rx_rst_n(domain_rst_n[Domains-1:1]),
      .gmii_rx_count(rx_count),
      .rx_map       (rx_map)
  );

  assign domain_count[0] = tx_count;
  assign domain_map[0]   = tx_map;
  for (genvar p = 0; p < PORTS; p++) begin : g_port_view
    assign domain_count[p+1] = rx_count[p];
    assign domain_map[p+1]   = rx_map[p];
  end

  bdc_time_map_t          c2t_map;
  logic                   c2t_req_valid;
  bdc_count_to_time_req_t c2t_req;
  logic                   c2t_rsp_valid;
  bdc_count_to_time_rsp_t c2t_rsp;
  bdc_time_map_t          t2c_map;
  logic                   t2c_req_valid;
  bdc_time_to_count_req_t t2c_req;
  logic                   t2c_rsp_valid;
  bdc_time_to_count_rsp_t t2c_rsp;

  bdc_count_to_time u_count_to_time (
      .clk      (clk),
      .rst_n    (rst_n),
      .map      (c2t_map),
      .req_valid(c2t_req_valid),
      .req      (c2t_req),
      .rsp_valid(c2t_rsp_valid),
      .rsp      (c2t_rsp)
  );

  bdc_time_to_count u_time_to_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .map      (t2c_map),
      .req_valid(t2c_req_valid),
      .req      (t2c_req),
      .rsp_valid(t2c_rsp_valid),
      .rsp      (t2c_rsp)
  );

  // record of core edges and their published time
  longint core_fs_log     [1<<BufferBits];
  units_t core_units_log  [1<<BufferBits];
  int     core_gen_log    [1<<BufferBits];
  int     core_generation;
  longint core_edge_index;

  always @(negedge clk) begin
    longint p;
    p = core_edges;
    core_edge_index = p;
    core_fs_log[slot(p)] = core_posedge_fs;
    core_units_log[slot(p)] = {system_time.ns, system_time.frac};
    core_gen_log[slot(p)] = rst_n ? core_generation : -1;
  end

  // record of gmii count starts
  longint               domain_fs_log    [Domains] [1<<BufferBits];
  logic   [COUNT_W-1:0] domain_count_log [Domains] [1<<BufferBits];
  int                   domain_gen_log   [Domains] [1<<BufferBits];
  int                   domain_generation[Domains];
  logic   [COUNT_W-1:0] domain_latest    [Domains];
  logic                 domain_running   [Domains];
  logic                 domain_fresh     [Domains];
  longint               domain_edges     [Domains];
  int                   fresh_checks;

  for (genvar d = 0; d < Domains; d++) begin : g_gmii_log
    always @(posedge domain_clk[d]) domain_edges[d] = domain_rst_n[d] ? domain_edges[d] + 1 : 0;

    always @(negedge domain_clk[d]) begin
      logic [COUNT_W-1:0] n;
      n = domain_count[d];
      if (domain_rst_n[d] && domain_fresh[d] && domain_edges[d] == 1) begin
        domain_fresh[d] = 1'b0;
        if (n != 1) fail($sformatf("domain %0d count %0d in the first cycle after reset", d, n));
        fresh_checks++;
      end
      if (domain_rst_n[d] && n != 0) begin
        domain_fs_log[d][slot(longint'(n))] = domain_posedge_fs[d];
        domain_count_log[d][slot(longint'(n))] = n;
        domain_gen_log[d][slot(longint'(n))] = domain_generation[d];
        domain_latest[d] = n;
        domain_running[d] = 1'b1;
      end else begin
        domain_running[d] = 1'b0;
      end
    end
  end

  // system time at a wall-clock instant, between the two core edges around it
  function automatic bit time_at(input longint at_fs, output units_t base, output real offset);
    longint p;
    logic [BufferBits-1:0] index;
    logic [BufferBits-1:0] index_next;
    p = longint'((real'(at_fs) / CoreHalfFs + 1.0) / 2.0);
    if (p < 2) return 0;
    while (p > 1 && core_fs_log[slot(p)] > at_fs) p--;
    while (p + 1 < core_edge_index && core_fs_log[slot(p+1)] <= at_fs) p++;
    if (p + 1 >= core_edge_index || core_edge_index - p > (1 << BufferBits) - 8) return 0;
    index = slot(p);
    index_next = slot(p + 1);
    if (core_fs_log[index] > at_fs) return 0;
    if (core_gen_log[index] != core_generation || core_gen_log[index_next] != core_generation)
      return 0;
    base = core_units_log[index];
    offset = real'(at_fs - core_fs_log[index])
             / real'(core_fs_log[index_next] - core_fs_log[index])
             * real'(core_units_log[index_next] - core_units_log[index]);
    return 1;
  endfunction

  // error of a time against the true start of count n, in ps
  function automatic bit count_error(input int d, input logic [COUNT_W-1:0] n, input units_t value,
                                     output real error_ps);
    units_t base;
    real    offset;
    logic [BufferBits-1:0] index;
    longint difference;
    index = slot(longint'(n));
    if (domain_count_log[d][index] != n || domain_gen_log[d][index] != domain_generation[d])
      return 0;
    if (!time_at(domain_fs_log[d][index], base, offset)) return 0;
    difference = longint'(value - base);
    error_ps   = (real'(difference) - offset) / 4294967296.0 * 1000.0;
    return 1;
  endfunction

  // watchdog on core cycles
  always @(posedge clk) begin
    if (core_edges > watchdog_limit) begin
      $display("FAIL bdc_timebase_tb seed %0d watchdog after %0d core cycles", seed, core_edges);
      $fatal(1, "bdc_timebase_tb: watchdog");
    end
  end

  `include "bdc_timebase_tb_exact.svh"
  `include "bdc_timebase_tb_map.svh"

  initial begin
    int value;
    failures = 0;
    fresh_checks = 0;
    reset_seen = 1'b0;
    map_monitor = 1'b0;
    drive_requests = 1'b0;
    model_enable = 1'b0;
    post_edges = 0;
    core_generation = 0;
    ctrl = '0;
    rst_n = 1'b1;
    domain_rst_n = '1;
    for (int i = 0; i < (1 << BufferBits); i++) begin
      core_gen_log[i] = -1;
      for (int d = 0; d < Domains; d++) begin
        domain_gen_log[d][i]   = -1;
        domain_count_log[d][i] = '0;
      end
    end
    c2t_req_valid = 1'b0;
    c2t_req = '0;
    c2t_map = '0;
    t2c_req_valid = 1'b0;
    t2c_req = '0;
    t2c_map = '0;
    wander_ppm = 0.0;
    wander_period_fs = 1.0e12;
    for (int d = 0; d < Domains; d++) begin
      domain_generation[d] = 0;
      domain_running[d] = 1'b0;
      domain_fresh[d] = 1'b0;
      domain_edges[d] = 0;
      domain_latest[d] = '0;
      domain_ppm[d] = 0.0;
    end
    if (!$value$plusargs("seed=%d", value)) value = 1;
    seed = value;
    if (!$value$plusargs("test=%s", test_name)) test_name = "exact";
    watchdog_limit = 3_000_000;
    #(1.0);
    rst_n = 1'b0;
    domain_rst_n = '0;

    case (test_name)
      "exact": run_exact();
      "map":   run_map();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (failures == 0) $display("PASS bdc_timebase_tb test %s seed %0d", test_name, seed);
    else $display("FAIL bdc_timebase_tb test %s seed %0d errors %0d", test_name, seed, failures);
    $finish;
  end

endmodule
