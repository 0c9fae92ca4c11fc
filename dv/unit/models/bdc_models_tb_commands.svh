// every command on an intact ring of four nodes, against values worked by hand
task automatic test_commands();
  bdc_model_datagram datagrams[$];
  bdc_model_frame returned;
  bytes_t pattern;
  bytes_t expected;
  real sent_at;
  $display("bdc_models_tb: commands");
  u_ring.jitter_ns = 0.0;
  u_ring.configure(4, seed);
  u_ring.jitter_ns = 2.0;
  assign_addresses();

  // reads by position, configured address and broadcast
  datagrams = {};
  datagrams.push_back(read(CMD_CFG_RD, address(NODE_CONFIGURED_ADDRESS, AddressBase + 3), 2));
  datagrams.push_back(read(CMD_CFG_RD, address(NODE_TYPE, 16'h1234), 2));
  datagrams.push_back(read(CMD_POS_RD, address(NODE_ETHERTYPE, 2), 2));
  datagrams.push_back(read(CMD_BC_RD, address(NODE_TYPE, 0), 2));
  datagrams.push_back(write(CMD_NOP, 32'h0, '{8'hAA}));
  datagrams.push_back(write(bdc_cmd_e'(8'h0F), address(NODE_PROCESS_DATA, 0), '{8'hAB}));
  round_trip("reads", 0, 1, datagrams, 4, returned);
  check_wkc("cfg read", returned, 0, 1);
  check_input("cfg read", returned, 0, '{8'h03, 8'h10});
  check_wkc("cfg read of no node", returned, 1, 0);
  check_input("cfg read of no node", returned, 1, '{8'h00, 8'h00});
  check_wkc("position read", returned, 2, 1);
  check_input("position read", returned, 2, '{8'hB5, 8'h88});
  check_wkc("broadcast read", returned, 3, 4);
  check_input("broadcast read", returned, 3, '{NODE_TYPE_VALUE[7:0], NODE_TYPE_VALUE[15:8]});
  check_wkc("nop", returned, 4, 0);
  check_wkc("reserved command", returned, 5, 0);
  check(node(1).peek(NODE_PROCESS_DATA) == 8'h00, "reserved command wrote");

  // writes take effect after the frame, so a read-write sees the old value
  datagrams = {};
  datagrams.push_back(write(CMD_CFG_WR, address(NODE_PROCESS_DATA, AddressBase + 2), '{8'h11, 8'h22, 8'h33, 8'h44}));
  datagrams.push_back(write(CMD_BC_WR, address(NODE_PROCESS_DATA + 'h10, 0), '{8'h5A}));
  datagrams.push_back(write(CMD_CFG_WR, address(NODE_TYPE, AddressBase + 2), '{8'hFF, 8'hFF}));
  round_trip("writes", 0, 1, datagrams, 4, returned);
  check_wkc("cfg write", returned, 0, 1);
  check_wkc("broadcast write", returned, 1, 4);
  check_wkc("write of a read-only register", returned, 2, 1);

  datagrams = {};
  datagrams.push_back(write(CMD_CFG_RW, address(NODE_PROCESS_DATA, AddressBase + 2), '{8'h55, 8'h66, 8'h77, 8'h88}, 4));
  datagrams.push_back(write(CMD_CFG_RW, address(NODE_PROCESS_DATA, AddressBase + 2), '{8'h99, 8'h99, 8'h99, 8'h99}, 4));
  datagrams.push_back(read(CMD_BC_RD, address(NODE_PROCESS_DATA + 'h10, 0), 1));
  datagrams.push_back(write(CMD_BC_RW, address(NODE_PROCESS_DATA + 'h10, 0), '{8'h01}, 1));
  datagrams.push_back(read(CMD_CFG_RD, address(NODE_TYPE, AddressBase + 2), 2));
  round_trip("read-writes", 0, 1, datagrams, 4, returned);
  check_wkc("cfg read-write", returned, 0, 3);
  check_input("cfg read-write", returned, 0, '{8'h11, 8'h22, 8'h33, 8'h44});
  check_wkc("second cfg read-write", returned, 1, 3);
  check_input("second cfg read-write", returned, 1, '{8'h11, 8'h22, 8'h33, 8'h44});
  check_wkc("broadcast read", returned, 2, 4);
  check_input("broadcast read", returned, 2, '{8'h5A});
  check_wkc("broadcast read-write", returned, 3, 12);
  check_input("broadcast read-write", returned, 3, '{8'h5A});
  check_input("read-only register kept", returned, 4, '{NODE_TYPE_VALUE[7:0], NODE_TYPE_VALUE[15:8]});

  // the later of two writes to one byte wins; a part of zero length counts nothing
  datagrams = {};
  datagrams.push_back(read(CMD_CFG_RD, address(NODE_PROCESS_DATA, AddressBase + 2), 4));
  datagrams.push_back(read(CMD_BC_RD, address(NODE_PROCESS_DATA + 'h10, 0), 1));
  datagrams.push_back(write(CMD_POS_RW, address(NODE_PROCESS_DATA + 'h20, 0), '{8'h09}, 0));
  datagrams.push_back(read(CMD_POS_RW, address(NODE_PROCESS_DATA + 'h20, 1), 1));
  round_trip("read back", 0, 1, datagrams, 4, returned);
  check_wkc("read back", returned, 0, 1);
  check_input("read back", returned, 0, '{8'h99, 8'h99, 8'h99, 8'h99});
  check_input("broadcast read back", returned, 1, '{8'h01});
  check_wkc("read-write with write part only", returned, 2, 2);
  check_wkc("read-write with read part only", returned, 3, 1);

  // logical windows, four bytes per node from logical 0x10000
  datagrams = {};
  for (int unsigned j = 1; j <= 4; j++) begin
    bytes_t window;
    window = bytes_of(64'h0001_0000 + 64'(4 * j - 4), 4);
    window = {window, bytes_of(4, 2), bytes_of(64'(NODE_PROCESS_DATA + 'h100), 2), bytes_of(3, 1)};
    datagrams.push_back(write(CMD_CFG_WR, address(NODE_MAPPING_WINDOW, AddressBase + 16'(j)), window));
  end
  round_trip("windows", 0, 1, datagrams, 4, returned);
  for (int k = 0; k < 4; k++) check_wkc("window write", returned, k, 1);

  pattern = {};
  for (int i = 0; i < 16; i++) pattern.push_back(8'(16 + i));
  datagrams = {};
  datagrams.push_back(write(CMD_LOG_WR, 32'h0001_0000, pattern));
  round_trip("logical write", 0, 1, datagrams, 4, returned);
  check_wkc("logical write", returned, 0, 4);
  for (int unsigned j = 1; j <= 4; j++)
    check(node(j).peek_field(NODE_PROCESS_DATA + 'h100, 4) == value_of(pattern[4*(j-1):4*(j-1)+3]),
          $sformatf("logical write to node %0d", j));

  datagrams = {};
  datagrams.push_back(read(CMD_LOG_RD, 32'h0001_0000, 16));
  datagrams.push_back(read(CMD_LOG_RD, 32'h0002_0000, 4));
  datagrams.push_back(read(CMD_LOG_RD, 32'h0001_000E, 4));
  round_trip("logical read", 0, 1, datagrams, 4, returned);
  check_wkc("logical read", returned, 0, 4);
  check_input("logical read", returned, 0, pattern);
  check_wkc("logical read outside every window", returned, 1, 0);
  check_wkc("logical read across the last window", returned, 2, 1);
  check_input("logical read across the last window", returned, 2, '{8'(30), 8'(31), 8'h00, 8'h00});

  expected = pattern;
  for (int i = 0; i < 16; i++) pattern[i] = 8'(128 + i);
  datagrams = {};
  datagrams.push_back(write(CMD_LOG_RW, 32'h0001_0000, pattern, 16));
  round_trip("logical read-write", 0, 1, datagrams, 4, returned);
  check_wkc("logical read-write", returned, 0, 12);
  check_input("logical read-write", returned, 0, expected);
  for (int unsigned j = 1; j <= 4; j++)
    check(node(j).peek_field(NODE_PROCESS_DATA + 'h100, 4) == value_of(pattern[4*(j-1):4*(j-1)+3]),
          $sformatf("logical read-write to node %0d", j));

  // reference time from the main device and from a source node
  datagrams = {};
  datagrams.push_back(write(CMD_REF_TIME, 32'h0000_FFFF, bytes_of(64'd1_000_000, 8)));
  datagrams.push_back(write(CMD_REF_TIME, {16'h0000, AddressBase + 16'd1}, bytes_of(0, 8)));
  datagrams.push_back(write(CMD_REF_TIME, {16'h0000, AddressBase + 16'd3}, bytes_of(0, 8)));
  u_ring.set_cable(0, u_ring.segment_delay(0), 0.0);
  exchange(0, 1, build_frame(header(), datagrams), returned, sent_at);
  check(returned != null, "reference time: no frame");
  if (returned != null) begin
    longint expected_time;
    check_wkc("reference time from the main device", returned, 0, 4);
    check_wkc("reference time from node 1", returned, 1, 4);
    check_wkc("reference time from node 3", returned, 2, 2);
    expected_time = node(1).local_stamp(sent_at + u_ring.segment_delay(0)) + node(1).time_offset();
    check(value_of(returned.output_data(1)) == expected_time,
          $sformatf("reference time of node 1 %0d, expected %0d", value_of(returned.output_data(1)), expected_time));
    check(value_of(returned.output_data(0)) == 64'd1_000_000, "main device time changed");
  end

  // a node on hold takes no time
  datagrams = {};
  datagrams.push_back(write(CMD_CFG_WR, address(NODE_DC_CONTROL, AddressBase + 2), '{8'h01, 8'h00}));
  round_trip("hold", 0, 1, datagrams, 4, returned);
  datagrams = {};
  datagrams.push_back(write(CMD_REF_TIME, 32'h0000_FFFF, bytes_of(64'd1_000_000, 8)));
  datagrams.push_back(write(CMD_CFG_WR, address(NODE_DC_CONTROL, AddressBase + 2), '{8'h00, 8'h00}));
  round_trip("reference time with a node on hold", 0, 1, datagrams, 4, returned);
  check_wkc("reference time with a node on hold", returned, 0, 3);

  // another EtherType passes unprocessed
  begin
    bdc_model_header_t head;
    head = header();
    head.ethertype = 16'h0800;
    datagrams = {};
    datagrams.push_back(read(CMD_BC_RD, address(NODE_TYPE, 0), 2));
    round_trip("other EtherType", 0, 1, datagrams, 0, returned, head);
    check_wkc("other EtherType", returned, 0, 0);
  end
  settle_ring();
endtask

// output cycle rule on node 2
task automatic test_cyclic();
  bdc_model_datagram datagrams[$];
  bdc_model_frame returned;
  logic [15:0] cycles[$];
  byte unsigned values[$];
  bit applies[$];
  $display("bdc_models_tb: output cycle");
  u_ring.configure(4, seed);
  assign_addresses();
  cycles = '{16'd10, 16'd9, 16'd10, 16'h800A, 16'h4000, 16'h0005};
  values = '{8'hA1, 8'hB2, 8'hC3, 8'hD4, 8'hE5, 8'hF6};
  applies = '{1'b1, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0};
  foreach (cycles[i]) begin
    datagrams = {};
    datagrams.push_back(write(CMD_CFG_WR, address(NODE_PROCESS_DATA + 'h40, AddressBase + 2), '{values[i]}));
    datagrams.push_back(read(CMD_CFG_RD, address(NODE_CONFIGURED_ADDRESS, AddressBase + 2), 2));
    round_trip($sformatf("cycle %0h", cycles[i]), 0, 1, datagrams, 4, returned, header(1'b1, cycles[i]));
    check_wkc("cyclic write", returned, 0, 1);
    check_wkc("cyclic read", returned, 1, 1);
    check_input("cyclic read", returned, 1, '{8'h02, 8'h10});
    check((node(2).peek(NODE_PROCESS_DATA + 'h40) == values[i]) == applies[i],
          $sformatf("cycle %0h outputs %s", cycles[i], applies[i] ? "not applied" : "applied"));
  end

  // frames without the cyclic flag always apply
  datagrams = {};
  datagrams.push_back(write(CMD_CFG_WR, address(NODE_PROCESS_DATA + 'h40, AddressBase + 2), '{8'h17}));
  round_trip("acyclic write", 0, 1, datagrams, 4, returned);
  check(node(2).peek(NODE_PROCESS_DATA + 'h40) == 8'h17, "acyclic write not applied");

  // clearing the valid bit lets an older cycle apply
  datagrams = {};
  datagrams.push_back(write(CMD_BC_WR, address(NODE_OUTPUT_CYCLE, 0), '{8'h00, 8'h00, 8'h00, 8'h00}));
  round_trip("clear output cycle", 0, 1, datagrams, 4, returned);
  datagrams = {};
  datagrams.push_back(write(CMD_CFG_WR, address(NODE_PROCESS_DATA + 'h40, AddressBase + 2), '{8'h28}));
  round_trip("cycle after clear", 0, 1, datagrams, 4, returned, header(1'b1, 16'd3));
  check(node(2).peek(NODE_PROCESS_DATA + 'h40) == 8'h28, "cycle after clearing the valid bit not applied");
  settle_ring();
endtask
