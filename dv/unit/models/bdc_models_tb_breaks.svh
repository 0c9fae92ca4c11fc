function automatic bdc_model_datagram type_read();
  return read(CMD_BC_RD, address(NODE_TYPE, 0), 2);
endfunction

// a broadcast read sent on send_port must come back on receive_port with
// hops processed, or not at all when receive_port is negative
task automatic expect_path(string what, int send_port, int receive_port, int hops, bit forwarded = 1'b0);
  bdc_model_frame returned;
  bdc_model_frame frame;
  bdc_model_datagram datagrams[$];
  real sent_at;
  datagrams.push_back(type_read());
  if (receive_port < 0) begin
    u_main.flush();
    frame = build_frame(header(), datagrams);
    set_copy(frame, send_port == 1);
    u_main.send(send_port, frame, sent_at);
    #(ring_timeout());
    check(u_main.received[0].size() == 0 && u_main.received[1].size() == 0, $sformatf("%s: a frame came back", what));
    return;
  end
  round_trip(what, send_port, receive_port, datagrams, hops, returned, header(), forwarded);
  check_wkc(what, returned, 0, hops);
endtask

// a break in every segment, then healing with closed ports and a timed opening
task automatic test_breaks();
  int unsigned count;
  bdc_model_datagram datagrams[$];
  bdc_model_frame returned;
  count = 6;
  $display("bdc_models_tb: breaks");
  u_ring.configure(count, seed);
  assign_addresses();
  expect_path("intact", 0, 1, count);
  expect_path("intact, S copy", 1, 0, count);
  expect_path("intact, forwarded P copy on S", 1, 0, 0, 1'b1);

  for (int unsigned k = 0; k <= count; k++) begin
    string where;
    where = $sformatf("break in segment %0d", k);
    u_ring.break_segment(k);
    #1000;
    check(link_up[0] == (k != 0) && link_up[1] == (k != count), $sformatf("%s: link state", where));
    expect_path({where, " from P"}, 0, k == 0 ? -1 : 0, k);
    expect_path({where, " from S"}, 1, k == count ? -1 : 1, count - k);
    if (k > 0 && k < count) expect_path({where, " forwarded P copy on S"}, 1, 1, count - k, 1'b1);

    // reference node 1 seen only through S, where it is processed last
    if (k == 0) begin
      datagrams = {};
      datagrams.push_back(write(CMD_REF_TIME, {16'h0000, AddressBase + 16'd1}, bytes_of(0, 8)));
      datagrams.push_back(write(CMD_REF_TIME, 32'h0000_FFFF, bytes_of(0, 8)));
      round_trip("reference time through S", 1, 1, datagrams, count, returned);
      check_wkc("reference time from node 1 through S", returned, 0, 1);
      check_wkc("main device reference time through S", returned, 1, count);
    end

    // link back, ports still closed
    u_ring.heal_segment(k);
    #1000;
    if (k == 0) begin
      expect_path({where, " healed, closed, from P"}, 0, 1, count);
      expect_path({where, " healed, closed, from S"}, 1, 1, count);
    end else if (k == count) begin
      expect_path({where, " healed, closed, from P"}, 0, 0, count);
      expect_path({where, " healed, closed, from S"}, 1, 0, count);
    end else begin
      expect_path({where, " healed, closed, from P"}, 0, 0, k);
      expect_path({where, " healed, closed, from S"}, 1, 1, count - k);
      datagrams = {};
      datagrams.push_back(read(CMD_POS_RD, address(NODE_PORT_STATUS, 16'(k - 1)), 2));
      round_trip("port status", 0, 0, datagrams, k, returned);
      check_input({where, " port status of the node before it"}, returned, 0, '{8'h53, 8'h00});

      // the closed port 1 of node k accepts what node k+1 sends it
      u_ring.open_port(k + 1, 0, 0);
      expect_path({where, " one side open, from S"}, 1, 0, count);
      expect_path({where, " one side open, from P"}, 0, 0, k);
    end

    // timed opening 20 us ahead in each node's own system time
    if (k > 0) u_ring.open_port(k, 1, longint'(node(k).system_time($realtime) + 20000.0));
    if (k < count) u_ring.open_port(k + 1, 0, longint'(node(k + 1).system_time($realtime) + 20000.0));
    if (k > 0 && k < count) expect_path({where, " before the opening time"}, 0, 0, k);
    #20000;
    expect_path({where, " after the opening time"}, 0, 1, count);
  end
  settle_ring();
endtask

// two breaks cut nodes 3 and 4 off; the isolated node opens a port that
// regains link at once, and a node that still sees frames waits for the
// main device
task automatic test_isolation();
  int unsigned count;
  real quiet;
  count = 6;
  $display("bdc_models_tb: isolation");
  u_ring.configure(count, seed);
  assign_addresses();
  u_ring.break_segment(2);
  #1000;
  u_ring.break_segment(4);
  quiet = node(3).last_frame();
  check(!node(3).isolated(quiet + NODE_ISOLATION_NS - 1.0), "node 3 isolated too early");
  check(node(3).isolated(quiet + NODE_ISOLATION_NS), "node 3 not isolated at the end of its timer");

  // the outer nodes keep seeing frames from both ends
  while ($realtime < quiet + NODE_ISOLATION_NS + 10_000.0) begin
    expect_path("two breaks, from P", 0, 0, 2);
    expect_path("two breaks, from S", 1, 1, count - 4);
    #200_000;
  end
  for (int unsigned j = 1; j <= count; j++)
    check(node(j).isolated($realtime) == (j == 3 || j == 4), $sformatf("node %0d isolation", j));

  // first repair: only the isolated side opens by itself
  u_ring.heal_segment(2);
  #1000;
  check(node(3).port_open(0, $realtime), "isolated node 3 kept port 0 closed");
  check(!node(2).port_open(1, $realtime), "node 2 opened port 1 without the main device");
  expect_path("first repair, from P", 0, 0, 2);
  u_ring.open_port(2, 1, 0);
  expect_path("first repair opened, from P", 0, 0, 4);
  check(!node(3).isolated($realtime) && !node(4).isolated($realtime), "isolation timer not restarted by a frame");

  // second repair: both nodes see frames, so both wait
  u_ring.heal_segment(4);
  #1000;
  check(!node(4).port_open(1, $realtime) && !node(5).port_open(0, $realtime), "a node that sees frames opened");
  expect_path("second repair, from P", 0, 0, 4);
  u_ring.open_port(4, 1, 0);
  u_ring.open_port(5, 0, 0);
  expect_path("second repair opened, from P", 0, 1, count);
  settle_ring();
endtask

// a frame lost whole on a cable, a node that passes frames unprocessed and
// one that processes them without adding to a WKC
task automatic test_faults();
  int unsigned count;
  bdc_model_datagram datagrams[$];
  bdc_model_frame returned;
  bdc_model_node_fault fault;
  count = 5;
  $display("bdc_models_tb: faults");
  u_ring.configure(count, seed);
  assign_addresses();
  fault = new();
  u_ring.set_node_fault(fault);
  datagrams.push_back(type_read());

  u_ring.drop_on_cable(3, 1, $realtime);
  expect_path("one frame dropped on cable 3", 0, -1, 0);
  expect_path("the next frame over cable 3", 0, 1, count);

  fault.node = 2;
  fault.action = NODE_FAULT_PASS;
  round_trip("node 2 passes", 0, 1, datagrams, count - 1, returned);
  check_wkc("node 2 passes", returned, 0, count - 1);
  fault.action = NODE_FAULT_NO_WKC;
  round_trip("node 2 adds no WKC", 0, 1, datagrams, count, returned);
  check_wkc("node 2 adds no WKC", returned, 0, count - 1);
  check_input("node 2 adds no WKC, its data still read", returned, 0, '{8'(NODE_TYPE_VALUE), 8'(NODE_TYPE_VALUE >> 8)});
  fault.action = NODE_FAULT_NONE;
  round_trip("no fault", 0, 1, datagrams, count, returned);
  check_wkc("no fault", returned, 0, count);
  u_ring.set_node_fault(null);
  settle_ring();
endtask

// a long frame cut in segment 2 while it passes, then one cut in the last segment
task automatic test_mid_frame();
  bdc_model_datagram datagrams[$];
  bdc_model_frame frame;
  bdc_model_frame returned;
  bytes_t pattern;
  real sent_at;
  real arrival;
  $display("bdc_models_tb: mid-frame break");
  u_ring.configure(4, seed);
  assign_addresses();
  for (int i = 0; i < 1000; i++) pattern.push_back(8'(i + 1));
  datagrams.push_back(write(CMD_BC_WR, address(NODE_PROCESS_DATA + 'h100, 0), pattern));
  frame = build_frame(header(), datagrams);

  u_main.flush();
  fork
    u_main.send(0, frame, sent_at);
    begin
      @(posedge tx_en[0]);
      arrival = $realtime + 64.0 + u_ring.segment_delay(0) + node(1).forward_ns + u_ring.segment_delay(1)
          + node(2).forward_ns + u_ring.segment_delay(2);
      #(arrival + 2000.0 - $realtime);
      u_ring.break_segment(2);
    end
  join
  u_main.receive(1, ring_timeout(), returned);
  check(returned != null, "cut frame: nothing on S");
  if (returned != null) begin
    check(!returned.fcs_ok, "cut frame: FCS good");
    check(returned.data.size() > 200 && returned.data.size() < 300,
          $sformatf("cut frame: %0d bytes before the FCS, expected about 250", returned.data.size()));
  end
  check(u_main.received[0].size() == 0, "cut frame: a frame came back on P");
  #(ring_timeout());
  for (int unsigned j = 1; j <= 4; j++)
    check((node(j).peek(NODE_PROCESS_DATA + 'h100) == 8'h01) == (j <= 2),
          $sformatf("cut frame: node %0d writes %s", j, j <= 2 ? "lost" : "applied"));
  check(node(3).error_counters() == 24'h000100, $sformatf("node 3 error counters %h", node(3).error_counters()));
  check(node(4).error_counters() == 24'h000001, $sformatf("node 4 error counters %h", node(4).error_counters()));

  // a cut in the cable into S ends the frame with no FCS at all; the ring is
  // made long enough that the frame has left the main device before it arrives
  u_ring.configure(4, seed + 1);
  for (int unsigned s = 0; s <= 4; s++) u_ring.set_cable(s, 500.0, 2.0);
  for (int unsigned j = 1; j <= 4; j++) u_ring.set_node_timing(j, 600.0, 200.0);
  datagrams = {};
  pattern = {};
  for (int i = 0; i < 280; i++) pattern.push_back(8'(i + 1));
  datagrams.push_back(write(CMD_BC_WR, address(NODE_PROCESS_DATA + 'h100, 0), pattern));
  frame = build_frame(header(), datagrams);
  u_main.flush();
  fork
    u_main.send(0, frame, sent_at);
    begin
      @(posedge tx_en[0]);
      arrival = $realtime + 64.0 + u_ring.segment_delay(0) + u_ring.segment_delay(1) + u_ring.segment_delay(2)
          + u_ring.segment_delay(3) + u_ring.segment_delay(4);
      for (int unsigned j = 1; j <= 4; j++) arrival += node(j).forward_ns;
      #(arrival + 800.0 - $realtime);
      u_ring.break_segment(4);
    end
  join
  u_main.receive(1, ring_timeout(), returned);
  check(returned != null, "frame cut into S: nothing on S");
  if (returned != null) begin
    check(!returned.fcs_ok, "frame cut into S: FCS good");
    check(returned.data.size() >= 92 && returned.data.size() <= 100,
          $sformatf("frame cut into S: %0d bytes before the last four, expected about 96", returned.data.size()));
  end
  settle_ring();
endtask
