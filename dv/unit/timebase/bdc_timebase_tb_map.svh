// time maps and conversions against the true time of each gmii edge

typedef struct {
  int                 domain;
  logic [COUNT_W-1:0] count;
  bdc_time_map_t      map;
  longint             due;
  bit                 past;
} c2t_entry_t;

typedef struct {
  int              domain;
  logic [NS_W-1:0] ns;
  bdc_time_map_t   map;
  longint          due;
  bit              past;
  bit              first_cycle;
} t2c_entry_t;

c2t_entry_t c2t_queue[$];

function automatic real magnitude(input real value);
  return (value < 0.0) ? -value : value;
endfunction
t2c_entry_t t2c_queue          [$];

bit         map_monitor;
int         first_cycle_domain;
bit         reset_seen;

always @(negedge rst_n) reset_seen = 1'b1;
bit                          drive_requests;
bdc_time_map_t               map_seen           [Domains];
logic          [EPOCH_W-1:0] epoch_seen;
longint                      jump_fs;
bit                          rejoin_waiting     [Domains];
bit                          converge_waiting   [Domains];
longint                      converge_start_fs  [Domains];
longint                      settle_start_fs    [Domains];
longint                      settling_checks;
real                         settling_worst_ps;
longint                      domain_reset_fs    [Domains];
real                         converge_worst_ns;
real                         rejoin_worst_ns;

real                         map_worst_ps;
real                         map_sum;
real                         map_sum_sq;
longint                      map_samples;
real                         c2t_worst_ps;
real                         c2t_sum;
real                         c2t_sum_sq;
longint                      c2t_samples;
longint                      c2t_exact_checks;
longint                      c2t_rejects;
longint                      t2c_exact_checks;
longint                      t2c_ties;
longint                      t2c_rejects;
longint                      t2c_true_checks;
longint                      t2c_true_near;
longint                      first_cycle_checks;

function automatic bit settled(input int d);
  return real'(core_posedge_fs - settle_start_fs[d]) / 1.0e6 > SettleNs;
endfunction

// Full-scale rate changes. A map converts with the rate that runs now, so a
// count before the change, converted after it, is off by the change of the
// period for every count between the two. Requests of the 20 us after such a
// change are therefore not held to the bound, and forward probes check the
// maps instead.
localparam longint RateSkipEdges = 9_600;
localparam longint RateNearEdges = 480;

bit     rate_hold;
longint rate_walker_value;
longint rate_jump_edges;
real    rate_jump_period_ps;
longint rate_skips;
int     rate_jump_number;

typedef struct {
  int                 domain;
  logic [COUNT_W-1:0] count;
  units_t             expected;
  longint             made;
  int                 generation;
  int                 jump_number;
} probe_entry_t;

probe_entry_t probe_queue           [$];
bit           probe_active;
longint       forward_checks;
longint       forward_near_checks;
real          forward_worst_ps;
real          forward_near_worst_ps;
real          forward_sum_sq;

function automatic bit after_rate_jump(input longint request_edges);
  return rate_jump_edges >= 0 && request_edges > rate_jump_edges &&
      request_edges <= rate_jump_edges + RateSkipEdges;
endfunction

task automatic jump_rate(input longint value);
  @(negedge clk);
  rate_jump_period_ps = 8000.0 * magnitude(real'(value - longint'($signed(rate)))) /
      (4294967296.0 * 25.0 / 12.0);
  rate_jump_edges = core_edges;
  rate_jump_number++;
  ctrl.rate_valid = 1'b1;
  ctrl.rate = RATE_W'(value);
  @(negedge clk);
  ctrl.rate_valid = 1'b0;
endtask

// A probe converts a count 2,000 to 2,500 counts ahead of the map, about the
// lead time plus the offset of a launch, and is held against the true edge
// when that count comes. In the first microsecond after a rate change the map
// can still have an anchor from before it, for up to 72 counts.
always @(negedge clk) begin
  probe_entry_t entry;
  real error_ps;
  real allowed_ps;
  logic [BufferBits-1:0] index;
  if (!rst_n) begin
    probe_queue.delete();
  end else begin
    for (int i = probe_queue.size() - 1; i >= 0; i--) begin
      entry = probe_queue[i];
      index = slot(longint'(entry.count));
      // a probe made before a change cannot know of it
      if (entry.generation != domain_generation[entry.domain] ||
          entry.jump_number != rate_jump_number || core_edges - entry.made > 12_000) begin
        probe_queue.delete(i);
      end else if (domain_count_log[entry.domain][index] == entry.count &&
                   domain_gen_log[entry.domain][index] == entry.generation) begin
        probe_queue.delete(i);
        if (count_error(entry.domain, entry.count, entry.expected, error_ps)) begin
          if (entry.made - rate_jump_edges <= RateNearEdges) begin
            forward_near_checks++;
            allowed_ps = MapBoundPs + 72.0 * rate_jump_period_ps;
            if (magnitude(error_ps) > forward_near_worst_ps)
              forward_near_worst_ps = magnitude(error_ps);
          end else begin
            forward_checks++;
            allowed_ps = MapBoundPs;
            forward_sum_sq += error_ps * error_ps;
            if (magnitude(error_ps) > forward_worst_ps) forward_worst_ps = magnitude(error_ps);
          end
          if (magnitude(error_ps) > allowed_ps)
            fail($sformatf(
                 "domain %0d count %0d converted %0d edges after a rate change is %0.1f ps off",
                 entry.domain,
                 entry.count,
                 entry.made - rate_jump_edges,
                 error_ps
                 ));
        end
      end
    end
  end
end

task automatic probe_driver();
  logic [31:0] state;
  state = seed_stream(5);
  forever begin
    repeat (int'(draw(state, 300)) + 100) @(negedge clk);
    if (probe_active && rst_n) begin
      for (int d = 0; d < 2; d++) begin
        probe_entry_t  entry;
        bdc_time_map_t m;
        m = domain_map[d];
        if (m.valid && settled(d)) begin
          entry.domain = d;
          entry.count = m.count + COUNT_W'(draw(state, 501) + 2000);
          entry.made = core_edges;
          entry.generation = domain_generation[d];
          entry.jump_number = rate_jump_number;
          if (c2t_expected(m, entry.count, entry.expected)) probe_queue.push_back(entry);
        end
      end
    end
  end
endtask

// new maps, convergence and invalidation
always @(negedge clk) begin
  bdc_time_map_t m;
  real error_ps;
  longint now_fs;
  if (map_monitor && rst_n) begin
    now_fs = core_posedge_fs;
    if (epoch != epoch_seen) begin
      epoch_seen = epoch;
      core_generation++;
      jump_fs = now_fs;
      for (int d = 0; d < Domains; d++) begin
        if (domain_map[d].valid) fail($sformatf("domain %0d map valid across a step", d));
        if (domain_rst_n[d] && !converge_waiting[d]) rejoin_waiting[d] = 1'b1;
        if (converge_waiting[d]) converge_start_fs[d] = now_fs;
        if (!settled(d)) settle_start_fs[d] = now_fs;
      end
    end
    for (int d = 0; d < Domains; d++) begin
      m = domain_map[d];
      if (!domain_rst_n[d] && now_fs - domain_reset_fs[d] > 12_000_000 && m.valid)
        fail($sformatf("domain %0d map valid in its reset", d));
      if (m.valid && (!map_seen[d].valid || m.count != map_seen[d].count)) begin
        // a map after a step must start from a count seen after the step
        if (domain_count_log[d][slot(
                longint'(m.count)
            )] == m.count && domain_fs_log[d][slot(
                longint'(m.count)
            )] < jump_fs - 20_000_000)
          fail($sformatf("domain %0d map from before a step, count %0d", d, m.count));
        if (count_error(d, m.count, {m.at.ns, m.at.frac}, error_ps)) begin
          map_samples++;
          map_sum += error_ps;
          map_sum_sq += error_ps * error_ps;
          if (magnitude(error_ps) > map_worst_ps) map_worst_ps = magnitude(error_ps);
          if (magnitude(error_ps) > MapBoundPs)
            fail($sformatf("domain %0d map error %0.1f ps at count %0d", d, error_ps, m.count));
        end
        if (converge_waiting[d]) begin
          converge_waiting[d] = 1'b0;
          if (real'(now_fs - converge_start_fs[d]) / 1.0e6 > converge_worst_ns)
            converge_worst_ns = real'(now_fs - converge_start_fs[d]) / 1.0e6;
          if (real'(now_fs - converge_start_fs[d]) / 1.0e6 > ConvergeBoundNs)
            fail($sformatf(
                 "domain %0d map took %0.1f ns to converge",
                 d,
                 real'(now_fs - converge_start_fs[d]) / 1.0e6
                 ));
        end
        if (rejoin_waiting[d]) begin
          rejoin_waiting[d] = 1'b0;
          if (real'(now_fs - jump_fs) / 1.0e6 > rejoin_worst_ns)
            rejoin_worst_ns = real'(now_fs - jump_fs) / 1.0e6;
          if (real'(now_fs - jump_fs) / 1.0e6 > RejoinBoundNs)
            fail($sformatf(
                 "domain %0d map took %0.1f ns to return after a step",
                 d,
                 real'(now_fs - jump_fs) / 1.0e6
                 ));
        end
      end
      map_seen[d] = m;
    end
  end
end

function automatic longint floor_divide(input longint numerator, input longint divisor);
  longint quotient;
  quotient = numerator / divisor;
  if (numerator % divisor != 0 && numerator < 0) quotient--;
  return quotient;
endfunction

// exact count-to-time from a map
function automatic bit c2t_expected(input bdc_time_map_t map, input logic [COUNT_W-1:0] count,
                                    output units_t at);
  longint distance;
  longint period;
  distance = longint'($signed(count - map.count));
  period = (64'sd8 <<< 32) + longint'(map.skew);
  at = {map.at.ns, map.at.frac} + units_t'(distance * period);
  return map.valid && distance >= -(1 <<< 14) && distance < (1 <<< 14);
endfunction

always @(negedge clk) begin
  c2t_entry_t entry;
  units_t expected;
  bit ok;
  real error_ps;
  real distance;
  if (!rst_n) begin
    c2t_queue.delete();
  end else if (reset_seen) begin
    if (c2t_queue.size() != 0 && c2t_queue[0].due == core_edges && !c2t_rsp_valid)
      fail("count-to-time response missing");
    if (c2t_rsp_valid) begin
      if (c2t_queue.size() == 0 || c2t_queue[0].due != core_edges) begin
        fail("count-to-time response without a request");
      end else begin
        entry = c2t_queue.pop_front();
        ok = c2t_expected(entry.map, entry.count, expected);
        if (c2t_rsp.ok != ok) begin
          fail($sformatf("count-to-time ok %0d expected %0d", c2t_rsp.ok, ok));
        end else if (ok) begin
          c2t_exact_checks++;
          if ({c2t_rsp.at.ns, c2t_rsp.at.frac} != expected)
            fail($sformatf(
                 "count-to-time %h expected %h", {c2t_rsp.at.ns, c2t_rsp.at.frac}, expected));
          // until the full baseline the bound grows with the distance from the map
          if (entry.past && after_rate_jump(entry.due - CountToTimeLatency)) begin
            rate_skips++;
          end else if (entry.past && !settled(
                  entry.domain
              ) && count_error(
                  entry.domain, entry.count, {c2t_rsp.at.ns, c2t_rsp.at.frac}, error_ps
              )) begin
            settling_checks++;
            distance = real'($signed(entry.count - entry.map.count));
            if (magnitude(error_ps) - SettlingPsPerCount * magnitude(distance) > settling_worst_ps)
              settling_worst_ps = magnitude(error_ps) - SettlingPsPerCount * magnitude(distance);
            if (magnitude(error_ps) > MapBoundPs + SettlingPsPerCount * magnitude(distance))
              fail($sformatf(
                   "domain %0d settling timestamp error %0.1f ps at distance %0.0f",
                   entry.domain,
                   error_ps,
                   distance
                   ));
          end else if (entry.past && count_error(
                  entry.domain, entry.count, {c2t_rsp.at.ns, c2t_rsp.at.frac}, error_ps
              )) begin
            c2t_samples++;
            c2t_sum += error_ps;
            c2t_sum_sq += error_ps * error_ps;
            if (magnitude(error_ps) > c2t_worst_ps) c2t_worst_ps = magnitude(error_ps);
            if (magnitude(error_ps) > MapBoundPs)
              fail($sformatf(
                   "domain %0d timestamp error %0.1f ps at count %0d",
                   entry.domain,
                   error_ps,
                   entry.count
                   ));
          end
        end else begin
          c2t_rejects++;
        end
      end
    end
  end
end

// exact nearest count from a map, with a flag for times near a midpoint
function automatic bit t2c_expected(input bdc_time_map_t map, input logic [NS_W-1:0] ns,
                                    output logic [COUNT_W-1:0] count, output bit near_tie);
  longint distance_ns;
  longint numerator;
  longint period;
  longint twice;
  longint offset;
  longint residue;
  real    margin_ps;
  distance_ns = longint'(ns - map.at.ns);
  period = (64'sd8 <<< 32) + longint'(map.skew);
  count = map.count;
  near_tie = 1'b0;
  if (!map.valid || distance_ns < -(1 <<< 17) || distance_ns >= (1 <<< 17)) return 0;
  if (longint'(map.skew) < -(1 <<< 25) || longint'(map.skew) >= (1 <<< 25)) return 0;
  numerator = (distance_ns <<< 32) - longint'({32'h0, map.at.frac});
  twice = 2 * numerator + period;
  offset = floor_divide(twice, 2 * period);
  residue = twice - offset * 2 * period;
  margin_ps = real'((residue < period) ? residue : 2 * period - residue)
              / real'(2 * period) * 8000.0;
  near_tie = margin_ps < TieBoundPs;
  count = map.count + COUNT_W'(offset);
  return 1;
endfunction

// distance in ps from a time in ns to the true start of count n
function automatic bit edge_distance(input int d, input logic [COUNT_W-1:0] n,
                                     input logic [NS_W-1:0] ns, output real distance_ps);
  real error_ps;
  if (!count_error(d, n, {ns, 32'h0}, error_ps)) return 0;
  distance_ps = magnitude(error_ps);
  return 1;
endfunction

always @(negedge clk) begin
  t2c_entry_t entry;
  logic [COUNT_W-1:0] expected;
  logic [COUNT_W-1:0] nearest;
  bit ok;
  bit near_tie;
  bit known;
  real distance_ps;
  real best_ps;
  real own_ps;
  real allowed_ps;
  if (!rst_n) begin
    t2c_queue.delete();
  end else if (reset_seen) begin
    if (t2c_queue.size() != 0 && t2c_queue[0].due == core_edges && !t2c_rsp_valid)
      fail("time-to-count response missing");
    if (t2c_rsp_valid) begin
      if (t2c_queue.size() == 0 || t2c_queue[0].due != core_edges) begin
        fail("time-to-count response without a request");
      end else begin
        entry = t2c_queue.pop_front();
        ok = t2c_expected(entry.map, entry.ns, expected, near_tie);
        if (entry.first_cycle) begin
          first_cycle_checks++;
          if (ok) fail("map valid in the first cycle after reset");
        end
        if (t2c_rsp.ok != ok) begin
          fail($sformatf("time-to-count ok %0d expected %0d", t2c_rsp.ok, ok));
        end else if (ok) begin
          t2c_exact_checks++;
          if (t2c_rsp.count != expected) begin
            if (near_tie && (t2c_rsp.count == expected + 1 || t2c_rsp.count == expected - 1))
              t2c_ties++;
            else fail($sformatf("time-to-count %0d expected %0d", t2c_rsp.count, expected));
          end
          if (entry.past && after_rate_jump(entry.due - TimeToCountLatency)) begin
            rate_skips++;
          end else if (entry.past && edge_distance(
                  entry.domain, t2c_rsp.count, entry.ns, own_ps
              )) begin
            known   = 1'b1;
            best_ps = own_ps;
            nearest = t2c_rsp.count;
            for (int k = -1; k <= 1; k += 2) begin
              if (!edge_distance(
                      entry.domain, t2c_rsp.count + COUNT_W'(k), entry.ns, distance_ps
                  )) begin
                known = 1'b0;
              end else if (distance_ps < best_ps) begin
                best_ps = distance_ps;
                nearest = t2c_rsp.count + COUNT_W'(k);
              end
            end
            if (known) begin
              t2c_true_checks++;
              if (nearest != t2c_rsp.count) begin
                t2c_true_near++;
                allowed_ps = 2.0 * MapBoundPs;
                if (!settled(entry.domain))
                  allowed_ps += 2.0 * SettlingPsPerCount * magnitude(
                      real'($signed(t2c_rsp.count - entry.map.count))
                  );
                if (own_ps - best_ps > allowed_ps)
                  fail($sformatf(
                       "time-to-count %0d, true nearest %0d by %0.1f ps",
                       t2c_rsp.count,
                       nearest,
                       own_ps - best_ps
                       ));
              end
            end
          end
        end else begin
          t2c_rejects++;
        end
      end
    end
  end
end

function automatic bdc_time_map_t random_map(ref logic [31:0] state);
  bdc_time_map_t map;
  map.valid   = draw(state, 16) != 0;
  map.count   = xorshift(state);
  map.at.ns   = {xorshift(state), xorshift(state)};
  map.at.frac = xorshift(state);
  if (draw(state, 8) == 0) map.skew = SKEW_W'(xorshift(state));
  else map.skew = SKEW_W'(draw(state, 1 << 26) - (1 << 25));
  return map;
endfunction

// random requests at falling edges
task automatic issue_requests(ref logic [31:0] state, input bit first_cycle);
  int d;
  logic [31:0] pick;
  logic [COUNT_W-1:0] n;
  logic [NS_W-1:0] ns;
  units_t base;
  real offset;
  logic [BufferBits-1:0] index;
  bit past;
  bdc_time_map_t synthetic;

  // count to time
  d = int'(draw(state, longint'(Domains)));
  pick = xorshift(state);
  past = 1'b0;
  case (pick % 10)
    0, 1, 2, 3, 4, 5: begin
      n = domain_latest[d] - COUNT_W'(draw(state, 2000));
      past = 1'b1;
    end
    6, 7: n = domain_latest[d] + COUNT_W'(draw(state, 15000));
    8:
    n = domain_map[d].count + ((pick[31]) ? -COUNT_W'(1 << 14) - COUNT_W'(1) + COUNT_W'(pick[3:0])
                                             : COUNT_W'(1 << 14) - COUNT_W'(8) + COUNT_W'(pick[3:0]));
    default: n = xorshift(state);
  endcase
  // some requests take a made-up map with a skew far beyond the PHYs'
  synthetic = random_map(state);
  if (!first_cycle && draw(state, 4) == 0) begin
    n = synthetic.count + COUNT_W'(draw(state, 2 * (1 << 14) + 200) - (1 << 14) - 100);
    past = 1'b0;
  end else begin
    synthetic = domain_map[d];
  end
  if (first_cycle || draw(state, 3) == 0) begin
    c2t_map = synthetic;
    c2t_req.count = n;
    c2t_req_valid = 1'b1;
    c2t_queue.push_back('{d, n, synthetic, core_edges + CountToTimeLatency, past});
  end else begin
    c2t_req_valid = 1'b0;
  end

  // time to count
  d = int'(draw(state, longint'(Domains)));
  pick = xorshift(state);
  past = 1'b0;
  ns = system_time.ns + NS_W'(draw(state, 120_000));
  case (pick % 10)
    0, 1, 2, 3, 4: begin
      n = domain_latest[d] - COUNT_W'(1 + draw(state, 2000));
      index = slot(longint'(n));
      if (domain_count_log[d][index] == n && domain_gen_log[d][index] == domain_generation[d]
          && time_at(
              domain_fs_log[d][index], base, offset
          )) begin
        ns   = (base[NS_W+FRAC_W-1:FRAC_W]) + NS_W'(int'(draw(state, 11)) - 5);
        past = 1'b1;
      end
    end
    5, 6: ns = system_time.ns + NS_W'(draw(state, 120_000));
    7: ns = system_time.ns - NS_W'(140_000 + draw(state, 1_000_000));
    8:
    ns = domain_map[d].at.ns + ((pick[31]) ? -NS_W'(1 << 17) - NS_W'(pick[1:0])
                                              : NS_W'(1 << 17) - NS_W'(pick[1:0]));
    default: ns = {xorshift(state), xorshift(state)};
  endcase
  synthetic = random_map(state);
  if (!first_cycle && draw(state, 4) == 0) begin
    ns   = synthetic.at.ns + NS_W'(draw(state, 2 * (1 << 17) + 200) - (1 << 17) - 100);
    past = 1'b0;
  end else begin
    synthetic = domain_map[d];
  end
  if (first_cycle || draw(state, 3) == 0) begin
    t2c_map = synthetic;
    t2c_req.ns = ns;
    t2c_req_valid = 1'b1;
    t2c_queue.push_back('{d, ns, synthetic, core_edges + TimeToCountLatency, past, first_cycle});
  end else begin
    t2c_req_valid = 1'b0;
  end
endtask

// both helpers on the map of a domain whose reset has just ended
task automatic issue_domain_requests(ref logic [31:0] state, input int d);
  c2t_map = domain_map[d];
  c2t_req.count = domain_latest[d];
  c2t_req_valid = 1'b1;
  c2t_queue.push_back('{d, domain_latest[d], domain_map[d], core_edges + CountToTimeLatency, 1'b0});
  t2c_map = domain_map[d];
  t2c_req.ns = system_time.ns + NS_W'(draw(state, 1000));
  t2c_req_valid = 1'b1;
  t2c_queue.push_back('{d, t2c_req.ns, domain_map[d], core_edges + TimeToCountLatency, 1'b0, 1'b1});
endtask

task automatic request_driver();
  logic [31:0] state;
  state = seed_stream(3);
  forever begin
    @(negedge clk);
    if (drive_requests && rst_n && first_cycle_domain >= 0) begin
      issue_domain_requests(state, first_cycle_domain);
      first_cycle_domain = -1;
    end else if (drive_requests && rst_n) begin
      issue_requests(state, 1'b0);
    end else begin
      c2t_req_valid = 1'b0;
      t2c_req_valid = 1'b0;
    end
  end
endtask

// slow rate changes, as the servo makes once a cycle
task automatic rate_walker();
  logic [31:0] state;
  longint value;
  state = seed_stream(4);
  value = 268_435;
  forever begin
    @(negedge clk);
    if (rst_n && !rate_hold) begin
      ctrl.rate_valid = 1'b1;
      ctrl.rate = RATE_W'(value);
      @(negedge clk);
      ctrl.rate_valid = 1'b0;
    end
    value = value + longint'(draw(state, 8949)) - 4474;
    if (value > 447_392) value = 447_392;
    if (value < -447_392) value = -447_392;
    rate_walker_value = value;
    repeat (15_000) @(negedge clk);
  end
endtask

task automatic drive_step(input logic [NS_W-1:0] step_ns);
  @(negedge clk);
  ctrl.step = 1'b1;
  ctrl.step_ns = step_ns;
  @(negedge clk);
  ctrl.step = 1'b0;
endtask

task automatic domain_release(input int d);
  @(negedge domain_clk[d]);
  domain_rst_n[d] = 1'b1;
  domain_fresh[d] = 1'b1;
  if (drive_requests) first_cycle_domain = d;
  converge_waiting[d]  = 1'b1;
  converge_start_fs[d] = domain_posedge_fs[d] + 4_000_000;
  settle_start_fs[d]   = converge_start_fs[d];
endtask

task automatic domain_reset(input int d, input real hold_ns);
  domain_rst_n[d] = 1'b0;
  domain_generation[d]++;
  domain_reset_fs[d] = core_posedge_fs;
  rejoin_waiting[d]  = 1'b0;
  #(hold_ns);
  domain_release(d);
endtask

task automatic run_map();
  logic [31:0] state;
  state = seed_stream(2);
  watchdog_limit = 900_000;
  domain_ppm[0] = 100.0;
  domain_ppm[1] = -100.0;
  for (int d = 2; d < Domains; d++) domain_ppm[d] = real'(int'(draw(state, 201)) - 100);
  wander_ppm = 1.0;
  wander_period_fs = 1.0e9;
  map_worst_ps = 0.0;
  c2t_worst_ps = 0.0;
  converge_worst_ns = 0.0;
  rejoin_worst_ns = 0.0;
  for (int d = 0; d < Domains; d++) begin
    map_seen[d] = '0;
    rejoin_waiting[d] = 1'b0;
    converge_waiting[d] = 1'b0;
  end
  epoch_seen = '0;
  jump_fs = 0;
  first_cycle_domain = -1;
  rate_hold = 1'b0;
  rate_jump_edges = -1;
  rate_skips = 0;
  rate_jump_number = 0;
  probe_active = 1'b0;
  forward_checks = 0;
  forward_near_checks = 0;
  forward_worst_ps = 0.0;
  forward_near_worst_ps = 0.0;
  forward_sum_sq = 0.0;

  core_reset(4, 0.3);
  map_monitor = 1'b1;
  fork
    rate_walker();
    request_driver();
    probe_driver();
  join_none

  // domains start at scattered times
  for (int d = 0; d < Domains; d++) begin
    #(real'(draw(state, 1000)));
    domain_release(d);
  end
  drive_requests = 1'b1;
  #(140_000.0);
  for (int d = 0; d < Domains; d++)
    if (converge_waiting[d]) fail($sformatf("domain %0d did not converge", d));

  // steps with the maps running
  #(20_000.0);
  drive_step(64'd123_456_789);
  #(20_000.0);
  drive_step(-64'd98_765);

  // one receive domain reset in mid-traffic
  #(20_000.0 + real'(draw(state, 1000)) + real'(draw(state, 1000)) / 1000.0);
  domain_reset(2, 2_000.0);
  #(140_000.0);
  for (int d = 0; d < Domains; d++)
    if (converge_waiting[d] || rejoin_waiting[d])
      fail($sformatf("domain %0d did not return after steps and reset", d));

  // the rate to +500 ppm and 300 us later to -500 ppm, then back to the walk
  rate_hold = 1'b1;
  probe_active = 1'b1;
  jump_rate(RateLimit);
  #(300_000.0 + real'(draw(state, 1000)));
  jump_rate(-RateLimit);
  #(300_000.0 + real'(draw(state, 1000)));
  probe_active = 1'b0;
  jump_rate(rate_walker_value);
  rate_hold = 1'b0;
  #(25_000.0);

  // core reset in mid-traffic, then requests in the first cycle after it
  drive_requests = 1'b0;
  core_reset(20, 0.77);
  epoch_seen = '0;
  jump_fs = 0;
  for (int d = 0; d < Domains; d++) begin
    converge_waiting[d] = 1'b1;
    converge_start_fs[d] = core_posedge_fs + 1_100_000;
    settle_start_fs[d] = converge_start_fs[d];
    rejoin_waiting[d] = 1'b0;
    map_seen[d] = '0;
  end
  issue_requests(state, 1'b1);
  @(negedge clk);
  drive_requests = 1'b1;

  // a step while converging restarts the period baseline
  #(30_000.0);
  drive_step(64'd5_000);
  #(150_000.0);
  for (int d = 0; d < Domains; d++)
    if (converge_waiting[d]) fail($sformatf("domain %0d did not converge after core reset", d));

  drive_requests = 1'b0;
  repeat (20) @(negedge clk);
  map_monitor = 1'b0;

  $display("bdc_timebase_tb: map error over %0d maps: worst %0.1f ps, rms %0.1f ps, mean %0.1f ps",
           map_samples, map_worst_ps, $sqrt(map_sum_sq / real'(map_samples)),
           map_sum / real'(map_samples));
  $display(
      "bdc_timebase_tb: timestamp error over %0d counts: worst %0.1f ps, rms %0.1f ps, mean %0.1f ps",
      c2t_samples, c2t_worst_ps, $sqrt(c2t_sum_sq / real'(c2t_samples)),
      c2t_sum / real'(c2t_samples));
  $display(
      "bdc_timebase_tb: timestamp error before the full baseline, %0d counts: worst %0.1f ps beyond %0.2f ps per count of distance",
      settling_checks, settling_worst_ps, SettlingPsPerCount);
  $display("bdc_timebase_tb: count-to-time exact %0d rejected %0d", c2t_exact_checks, c2t_rejects);
  $display(
      "bdc_timebase_tb: time-to-count exact %0d near midpoint %0d rejected %0d true %0d true near %0d",
      t2c_exact_checks, t2c_ties, t2c_rejects, t2c_true_checks, t2c_true_near);
  $display("bdc_timebase_tb: convergence worst %0.1f ns, return after step worst %0.1f ns",
           converge_worst_ns, rejoin_worst_ns);
  $display(
      "bdc_timebase_tb: forward conversions across full-scale rate changes, %0d probes: worst %0.1f ps, rms %0.1f ps",
      forward_checks, forward_worst_ps, $sqrt(forward_sum_sq / real'(forward_checks)));
  $display(
      "bdc_timebase_tb: forward conversions made in the first microsecond after a change, %0d probes: worst %0.1f ps",
      forward_near_checks, forward_near_worst_ps);
  $display("bdc_timebase_tb: %0d past-count checks skipped in the 20 us after a rate change",
           rate_skips);
  if (map_samples < 1000 || c2t_samples < 5000 || t2c_true_checks < 5000
      || c2t_rejects < 100 || t2c_rejects < 100 || first_cycle_checks < 2 || fresh_checks < 6
      || forward_checks < 500)
    fail("too few measurements");
endtask
