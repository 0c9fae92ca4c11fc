// first edge of the transmit clock at or after a time
function automatic real tx_edge(real at);
  return 8.0 * $ceil((at - 4.0) / 8.0) + 4.0;
endfunction

// one latch round: the first frame from P, the second from S once the first
// has arrived; times are the main device's sfd times
task automatic latch_round(real start_at, output real launch_p, output real arrive_s, output real launch_s,
                           output real arrive_p, output bit ok);
  bdc_model_datagram datagrams[$];
  bdc_model_frame frame;
  bdc_model_frame returned;
  datagrams.push_back(read(CMD_LATCH, 32'h0, 0));
  frame = build_frame(header(), datagrams);
  u_main.flush();
  u_main.send(0, frame, launch_p, start_at);
  u_main.receive(1, ring_timeout(), returned);
  ok = returned != null && returned.fcs_ok && returned.hop() == 16'(u_ring.node_count)
       && returned.wkc(0) == 16'(u_ring.node_count);
  if (returned == null) return;
  arrive_s = returned.sfd_time;
  frame = build_frame(header(), datagrams);
  set_copy(frame, 1'b1);
  u_main.send(1, frame, launch_s, tx_edge(arrive_s + 2000.0) - 64.0);
  u_main.receive(0, ring_timeout(), returned);
  ok = ok && returned != null && returned.fcs_ok && returned.hop() == 16'(u_ring.node_count)
       && returned.wkc(0) == 16'(u_ring.node_count);
  if (returned == null) return;
  arrive_p = returned.sfd_time;
endtask

// receive times of every node through one frame of position reads
task automatic read_latches(output logic [31:0] time_0[$], output logic [31:0] time_1[$]);
  bdc_model_datagram datagrams[$];
  bdc_model_frame returned;
  time_0 = {};
  time_1 = {};
  for (int unsigned j = 1; j <= u_ring.node_count; j++)
    datagrams.push_back(read(CMD_POS_RD, address(NODE_RECEIVE_TIME_0, 16'(j - 1)), 8));
  round_trip("latch read", 0, 1, datagrams, u_ring.node_count, returned);
  time_0.push_back('0);
  time_1.push_back('0);
  for (int unsigned j = 1; j <= u_ring.node_count; j++) begin
    longint value;
    value = returned == null ? 0 : value_of(returned.input_data(j - 1));
    time_0.push_back(value[31:0]);
    time_1.push_back(value[63:32]);
  end
endtask

// the worked example of the protocol specification, with node 2 wrapping
task automatic test_latch_example();
  real forward[4];
  real return_time[4];
  real segment[4];
  real launch_p;
  real arrive_s;
  real launch_s;
  real arrive_p;
  real first_sfd;
  logic [31:0] time_0[$];
  logic [31:0] time_1[$];
  real latch_span[5];
  real expected_span[5];
  $display("bdc_models_tb: latch example");
  forward = '{0.0, 600.0, 640.0, 600.0};
  return_time = '{0.0, 280.0, 300.0, 280.0};
  segment = '{500.0, 120.0, 1000.0, 300.0};
  expected_span = '{12780.0, 11500.0, 10360.0, 7440.0, 6240.0};
  u_ring.configure(3, seed);
  for (int unsigned s = 0; s <= 3; s++) u_ring.set_cable(s, segment[s], 0.0);
  for (int unsigned j = 1; j <= 3; j++) u_ring.set_node_timing(j, forward[j], return_time[j]);

  first_sfd = tx_edge($realtime + 1000.0) + 64.0;
  u_ring.set_node_clock(1, 0.0, 0.0, 0.0);
  u_ring.set_node_clock(2, 4294966000.0 - (first_sfd + 1220.0), 0.0, 0.0);
  u_ring.set_node_clock(3, 0.0, 0.0, 0.0);
  u_main.flush();

  // launch the second frame exactly 10,000 ns after the first
  begin
    bdc_model_datagram datagrams[$];
    bdc_model_frame frame;
    bdc_model_frame returned;
    datagrams.push_back(read(CMD_LATCH, 32'h0, 0));
    frame = build_frame(header(), datagrams);
    u_main.send(0, frame, launch_p, first_sfd - 64.0);
    u_main.receive(1, ring_timeout(), returned);
    check(returned != null && returned.hop() == 16'd3 && returned.wkc(0) == 16'd3, "first latch frame on S");
    arrive_s = returned == null ? 0.0 : returned.sfd_time;
    frame = build_frame(header(), datagrams);
    set_copy(frame, 1'b1);
    u_main.send(1, frame, launch_s, launch_p + 10000.0 - 64.0);
    u_main.receive(0, ring_timeout(), returned);
    check(returned != null && returned.hop() == 16'd3 && returned.wkc(0) == 16'd3, "second latch frame on P");
    arrive_p = returned == null ? 0.0 : returned.sfd_time;
  end
  check(launch_p == first_sfd && launch_s == first_sfd + 10000.0, "latch launches off their slots");

  read_latches(time_0, time_1);
  check(time_0[2] == 32'd4294966000 && time_1[2] == 32'd9064,
        $sformatf("node 2 receive times %0d and %0d, expected 4294966000 and 9064", time_0[2], time_1[2]));

  // spans against the table, within one 8 ns timestamp period
  latch_span[0] = arrive_p - launch_p;
  latch_span[4] = launch_s - arrive_s;
  for (int j = 1; j <= 3; j++) latch_span[j] = real'(time_1[j] - time_0[j]);
  foreach (latch_span[j])
    check(latch_span[j] - expected_span[j] > -8.0 && latch_span[j] - expected_span[j] < 8.0,
          $sformatf("L_%0d %.1f, expected %.1f", j, latch_span[j], expected_span[j]));
  check(latch_span[2] == 10360.0, "node 2 span across the wrap");

  // delay formula, within one timestamp period
  for (int j = 0; j <= 3; j++) begin
    real delay;
    delay = (latch_span[j] - latch_span[j+1] - forward[j] - (j + 1 <= 3 ? return_time[j+1] : 0.0)) / 2.0;
    check(delay - segment[j] > -8.0 && delay - segment[j] < 8.0,
          $sformatf("segment %0d delay %.1f, expected %.1f", j, delay, segment[j]));
  end
  settle_ring();
endtask

// sixteen latch rounds with drifting clocks and jitter, rate-corrected
// delays against the true ones, then the node loop run from the results
task automatic test_delay_and_sync();
  localparam int Rounds = 16;
  localparam real RoundSpacing = 250000.0;
  localparam real HalfPeriod = 4.0;
  int unsigned count;
  real launch_p[Rounds];
  real arrive_s[Rounds];
  real launch_s[Rounds];
  real arrive_p[Rounds];
  logic [31:0] time_0[Rounds][$];
  logic [31:0] time_1[Rounds][$];
  real forward[$];
  real return_time[$];
  real rate[$];
  real delay[$];
  real path[$];
  real start_at;
  bit ok;
  bdc_model_datagram datagrams[$];
  bdc_model_frame returned;
  real worst;
  real square_sum;
  int unsigned samples;

  count = 8;
  $display("bdc_models_tb: delay measurement and node loop");
  u_ring.configure(count, seed);
  // node 3 and node 6 wrap their 32-bit time during the rounds
  u_ring.set_node_clock(3, 4294967296.0 - $realtime - 1.5e6, 60.0, 0.1);
  u_ring.set_node_clock(6, 3.0 * 4294967296.0 - $realtime - 3.2e6, -45.0, 0.1);
  assign_addresses();

  // forward and return times from the registers
  datagrams = {};
  for (int unsigned j = 1; j <= count; j++)
    datagrams.push_back(read(CMD_POS_RD, address(NODE_FORWARD_TIME, 16'(j - 1)), 8));
  round_trip("forward times", 0, 1, datagrams, count, returned);
  forward.push_back(0.0);
  return_time.push_back(0.0);
  for (int unsigned j = 1; j <= count; j++) begin
    longint value;
    value = returned == null ? 0 : value_of(returned.input_data(j - 1));
    forward.push_back(real'(value[31:0]) / 256.0);
    return_time.push_back(real'(value[63:32]) / 256.0);
  end
  return_time.push_back(0.0);

  start_at = tx_edge($realtime + 1000.0);
  for (int r = 0; r < Rounds; r++) begin
    latch_round(start_at + r * RoundSpacing + 8.0 * (r * 37 % 11), launch_p[r], arrive_s[r], launch_s[r], arrive_p[r], ok);
    check(ok, $sformatf("latch round %0d", r));
    read_latches(time_0[r], time_1[r]);
  end

  // node rates against the main device from the first and last port-0 latches
  rate.push_back(1.0);
  for (int unsigned j = 1; j <= count; j++)
    rate.push_back((launch_p[Rounds-1] - launch_p[0]) / real'(time_0[Rounds-1][j] - time_0[0][j]));
  rate.push_back(1.0);

  // rounding of the receive edge is taken as half a period of fixed latency
  for (int unsigned j = 0; j <= count; j++) begin
    real sum;
    sum = 0.0;
    for (int r = 0; r < Rounds; r++) begin
      real span_this;
      real span_next;
      span_this = j == 0 ? (arrive_p[r] - HalfPeriod) - launch_p[r] : rate[j] * real'(time_1[r][j] - time_0[r][j]);
      span_next = j == count ? launch_s[r] - (arrive_s[r] - HalfPeriod)
          : rate[j+1] * real'(time_1[r][j+1] - time_0[r][j+1]);
      sum += (span_this - span_next - forward[j] - return_time[j+1]) / 2.0;
    end
    delay.push_back(sum / Rounds);
    check(delay[j] - u_ring.segment_delay(j) >= -3.0 && delay[j] - u_ring.segment_delay(j) <= 3.0,
          $sformatf("segment %0d delay %.2f, true %.2f", j, delay[j], u_ring.segment_delay(j)));
  end

  // path delays from the main device, and offsets from one read of every system time
  path.push_back(0.0);
  path.push_back(delay[0]);
  for (int unsigned j = 2; j <= count; j++) path.push_back(path[j-1] + forward[j-1] + delay[j-1]);
  datagrams = {};
  for (int unsigned j = 1; j <= count; j++)
    datagrams.push_back(read(CMD_POS_RD, address(NODE_SYSTEM_TIME, 16'(j - 1)), 8));
  begin
    real sent_at;
    exchange(0, 1, build_frame(header(), datagrams), returned, sent_at);
    check(returned != null, "system time read");
    datagrams = {};
    for (int unsigned j = 1; j <= count; j++) begin
      longint seen;
      longint offset;
      seen = returned == null ? 0 : value_of(returned.input_data(j - 1));
      offset = longint'(sent_at + path[j]) - seen;
      datagrams.push_back(write(CMD_POS_WR, address(NODE_OFFSET, 16'(j - 1)), bytes_of(offset, 8)));
      datagrams.push_back(write(CMD_POS_WR, address(NODE_DELAY, 16'(j - 1)), bytes_of(longint'(path[j] * 256.0), 4)));
    end
    round_trip("offsets and delays", 0, 1, datagrams, count, returned);
  end

  // one reference time a 31.25 us cycle with node 1 as source
  worst = 0.0;
  square_sum = 0.0;
  samples = 0;
  start_at = tx_edge($realtime + 1000.0);
  for (int cycle = 0; cycle < 300; cycle++) begin
    real sent_at;
    datagrams = {};
    datagrams.push_back(write(CMD_REF_TIME, {16'h0000, AddressBase + 16'd1}, bytes_of(0, 8)));
    u_main.send(0, build_frame(header(1'b1, 16'(cycle)), datagrams), sent_at, start_at + cycle * 31250.0);
    if (cycle >= 100) begin
      for (int unsigned j = 2; j <= count; j++) begin
        real error;
        error = u_ring.time_error(j);
        if (error > worst) worst = error;
        if (-error > worst) worst = -error;
        square_sum += error * error;
        samples++;
      end
    end
  end
  $display("bdc_models_tb: node time against node 1 over 200 cycles, worst %.2f ns, rms %.2f ns", worst,
           $sqrt(square_sum / samples));
  check(worst <= 20.0, $sformatf("node time off node 1 by %.2f ns", worst));
  u_main.receive(1, ring_timeout(), returned);
  check(returned != null && returned.wkc(0) == 16'(count), "reference time wkc");
  settle_ring();
endtask

// a long ring: every frame must return complete; reports simulated time
task automatic test_ring256();
  bdc_model_datagram datagrams[$];
  bdc_model_frame returned;
  real started;
  real sent_at;
  int unsigned frames;
  int unsigned good;
  $display("bdc_models_tb: 256 nodes");
  u_ring.configure(256, seed);
  started = $realtime;
  u_main.flush();
  frames = 200;
  datagrams.push_back(type_read());
  datagrams.push_back(write(CMD_BC_WR, address(NODE_PROCESS_DATA, 0), bytes_of(64'h0123_4567_89AB_CDEF, 8)));
  fork
    for (int unsigned i = 0; i < frames; i++) u_main.send(0, build_frame(header(1'b1, 16'(i)), datagrams), sent_at,
                                                          started + 5000.0 * i);
    begin
      good = 0;
      for (int unsigned i = 0; i < frames; i++) begin
        u_main.receive(1, ring_timeout(), returned);
        if (returned != null && returned.fcs_ok && returned.hop() == 16'd256 && returned.wkc(0) == 16'd256
            && returned.wkc(1) == 16'd256)
          good++;
      end
    end
  join
  check(good == frames, $sformatf("256 nodes: %0d of %0d frames complete", good, frames));

  u_ring.break_segment(100);
  #1000;
  expect_path("256 nodes broken, from P", 0, 0, 100);
  expect_path("256 nodes broken, from S", 1, 1, 156);
  $display("bdc_models_tb: 256 nodes simulated %.0f ns, %0d node visits", $realtime - started, u_ring.node_visits);
  settle_ring();
endtask
