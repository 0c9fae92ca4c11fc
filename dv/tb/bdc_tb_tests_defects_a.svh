// register port, receiver, port statistics, port enable, receive reset and
// time rate cases at the pins

// bytes from destination address through FCS counted at the pins
for (genvar p = 0; p < PORTS; p++) begin : g_pin_bytes
  longint unsigned out_bytes = 0;
  longint unsigned in_bytes = 0;
  bit              out_open = 1'b0;
  bit              in_open = 1'b0;

  always @(posedge gmii_tx_clk) begin
    if (gmii_tx_en[p] !== 1'b1) out_open <= 1'b0;
    else if (out_open) out_bytes <= out_bytes + 1;
    else if (gmii_txd[p] === SFD_SYMBOL) out_open <= 1'b1;
  end

  always @(posedge gmii_rx_clk[p]) begin
    if (gmii_rx_dv[p] !== 1'b1) in_open <= 1'b0;
    else if (in_open) in_bytes <= in_bytes + 1;
    else if (gmii_rxd[p] === SFD_SYMBOL) in_open <= 1'b1;
  end
end

function automatic longint unsigned pin_bytes(int unsigned p, bit transmit);
  case (p)
    0: return transmit ? g_pin_bytes[0].out_bytes : g_pin_bytes[0].in_bytes;
    1: return transmit ? g_pin_bytes[1].out_bytes : g_pin_bytes[1].in_bytes;
    2: return transmit ? g_pin_bytes[2].out_bytes : g_pin_bytes[2].in_bytes;
    default: return transmit ? g_pin_bytes[3].out_bytes : g_pin_bytes[3].in_bytes;
  endcase
endfunction

// port statistics
localparam logic [15:0] STAT_FRAMES_OUT = 16'h00;
localparam logic [15:0] STAT_BYTES_OUT = 16'h04;
localparam logic [15:0] STAT_FRAMES_IN = 16'h08;
localparam logic [15:0] STAT_BYTES_IN = 16'h0C;
localparam logic [15:0] STAT_FCS_ERRORS = 16'h10;
localparam logic [15:0] STAT_RUNTS = 16'h14;
localparam logic [15:0] STAT_OVERSIZE = 16'h18;
localparam logic [15:0] STAT_RX_ERRORS = 16'h1C;

localparam int unsigned ReceiveCounters = 6;
localparam logic [15:0] ReceiveCounterOffsets[ReceiveCounters] = '{
    STAT_FRAMES_IN, STAT_FCS_ERRORS, STAT_RUNTS, STAT_OVERSIZE, STAT_RX_ERRORS, STAT_BYTES_IN
};

function automatic string receive_counter_name(int unsigned index);
  case (index)
    0: return "FRAMES_IN";
    1: return "FCS_ERRORS";
    2: return "RUNTS";
    3: return "OVERSIZE";
    4: return "RX_ERRORS";
    default: return "BYTES_IN";
  endcase
endfunction

function automatic logic [15:0] stat_address(int unsigned p, logic [15:0] offset);
  return 16'(RING_WINDOW * (p / 2 + 1) + 16'h100 + 16'h40 * (p % 2) + offset);
endfunction

task automatic stat_read(int unsigned p, logic [15:0] offset, output logic [31:0] value);
  reg_read(stat_address(p, offset), value);
endtask

task automatic receive_counters(int unsigned p, output logic [31:0] values[ReceiveCounters]);
  foreach (values[i]) stat_read(p, ReceiveCounterOffsets[i], values[i]);
endtask

// PHY of port p
function automatic void phy_preamble(int unsigned p, int unsigned bytes);
  case (p)
    0: u_ring0.u_phy_p.preamble_bytes = bytes;
    1: u_ring0.u_phy_s.preamble_bytes = bytes;
    2: u_ring1.u_phy_p.preamble_bytes = bytes;
    default: u_ring1.u_phy_s.preamble_bytes = bytes;
  endcase
endfunction

function automatic void phy_set_link(int unsigned p, bit up);
  case (p)
    0: u_ring0.u_phy_p.set_link(up);
    1: u_ring0.u_phy_s.set_link(up);
    2: u_ring1.u_phy_p.set_link(up);
    default: u_ring1.u_phy_s.set_link(up);
  endcase
endfunction

task automatic phy_send(int unsigned p, bdc_model_frame frame);
  case (p)
    0: u_ring0.u_phy_p.send(frame);
    1: u_ring0.u_phy_s.send(frame);
    2: u_ring1.u_phy_p.send(frame);
    default: u_ring1.u_phy_s.send(frame);
  endcase
endtask

task automatic phy_idle(int unsigned p);
  case (p)
    0: u_ring0.u_phy_p.wait_idle();
    1: u_ring0.u_phy_s.wait_idle();
    2: u_ring1.u_phy_p.wait_idle();
    default: u_ring1.u_phy_s.wait_idle();
  endcase
endtask

// a frame of length bytes before the FCS, under an EtherType that no ring
// uses, so that a frame that passes every check is counted and dropped
// without a record
function automatic bdc_model_frame foreign_frame(int unsigned length, int unsigned salt);
  bdc_model_frame frame;
  bdc_model_random random;
  random = new(run_seed, 1200 + salt);
  frame  = new();
  repeat (6) frame.data.push_back(8'hFF);
  frame.data.push_back(8'h02);
  repeat (5) frame.data.push_back(8'(random.next()));
  frame.data.push_back(8'h08);
  frame.data.push_back(8'h00);
  while (frame.data.size() < length) frame.data.push_back(8'(random.next()));
  return frame;
endfunction

// sends a frame and waits until it must have been counted
task automatic send_and_settle(int unsigned p, bdc_model_frame frame);
  phy_send(p, frame);
  #100.0;
  phy_idle(p);
  #1500.0;
endtask

// the receive counters of port p against their values earlier, plus the
// increments given in the order of ReceiveCounterOffsets; a negative
// increment leaves that counter unchecked
task automatic expect_receive_counters(int unsigned p, logic [31:0] earlier[ReceiveCounters],
                                       int increments[ReceiveCounters], string what,
                                       output logic [31:0] later[ReceiveCounters]);
  receive_counters(p, later);
  foreach (later[i]) begin
    if (increments[i] < 0) continue;
    check(later[i] - earlier[i] == 32'(increments[i]), $sformatf(
          "port %0d after %s: %s moved by %0d, expected %0d", p, what, receive_counter_name(i),
          later[i] - earlier[i], increments[i]));
  end
endtask

// one access on the register port, ended as a hang after a bound
task automatic bounded_access(bit write, logic [15:0] address, logic [31:0] data,
                              output logic [31:0] value, input string context_text);
  localparam int unsigned HangCycles = 400;
  bit done;
  done  = 1'b0;
  value = '0;
  fork
    begin
      if (write) u_axil.write(address, data);
      else u_axil.read(address, value);
      done = 1'b1;
    end
  join_none
  for (int unsigned i = 0; i < HangCycles && !done; i++) @(posedge clk);
  checks++;
  if (!done)
    end_test($sformatf("%s of %h unanswered after %0d cycles, %s", write ? "write" : "read",
                       address, HangCycles, context_text));
endtask

// item 1: a write of BDC_SCRATCH and a read of BDC_ID in progress together,
// the read issued from twelve cycles before the write to twelve after, both
// response readies held high; each pair is answered within the response
// limit and the port then still executes and answers a further write and read
task automatic test_d01_axil_overlap();
  localparam int unsigned HangCycles = 400;
  reset_all();
  wait_ready();
  u_axil.ready_percent = 100;
  u_axil.stall_percent = 0;
  sync_registers();
  for (int offset = -12; offset <= 12; offset++) begin
    logic [31:0] data;
    logic [31:0] identifier;
    logic [31:0] value;
    bit write_done;
    bit read_done;
    string context_text;
    data = 32'hA5C3_0000 + 32'(offset + 100);
    context_text = $sformatf("after a read of BDC_ID issued %0d cycles after a write of BDC_SCRATCH",
                             offset);
    @(posedge clk);
    write_done = 1'b0;
    read_done  = 1'b0;
    identifier = '0;
    fork
      begin
        if (offset < 0) repeat (-offset) @(posedge clk);
        u_axil.write(16'h0018, data);
        write_done = 1'b1;
      end
      begin
        if (offset > 0) repeat (offset) @(posedge clk);
        u_axil.read(16'h0000, identifier);
        read_done = 1'b1;
      end
    join_none
    for (int unsigned i = 0; i < HangCycles && !(write_done && read_done); i++) @(posedge clk);
    checks++;
    if (!(write_done && read_done)) begin
      end_test($sformatf(
               "read of BDC_ID issued %0d cycles after a write of BDC_SCRATCH: %s unanswered after %0d cycles",
               offset, !write_done && !read_done ? "both" : !write_done ? "the write" : "the read",
               HangCycles));
    end
    check(identifier === 32'h4244_4300, $sformatf(
          "BDC_ID read %0d cycles after a write reads %h", offset, identifier));

    // the port keeps working
    bounded_access(1'b0, 16'h0018, '0, value, context_text);
    check(value === data, $sformatf("BDC_SCRATCH reads %h, %h written, %s", value, data, context_text));
    bounded_access(1'b1, 16'h0018, ~data, value, context_text);
    bounded_access(1'b0, 16'h0018, '0, value, context_text);
    check(value === ~data, $sformatf("BDC_SCRATCH reads %h, %h written, %s", value, ~data,
                                     context_text));
    bounded_access(1'b0, 16'h0000, '0, value, context_text);
    check(value === 32'h4244_4300, $sformatf("BDC_ID reads %h, %s", value, context_text));
  end
endtask

// item 2: a good 96-byte frame with zero to seven preamble bytes before the
// SFD on every port is counted once in FRAMES_IN; then a one-node ring whose
// S port PHY passes no preamble returns every frame
task automatic test_d02_no_preamble();
  longint unsigned last[RINGS];
  int unsigned span[RINGS];
  reset_all();
  build_ring(0, 1, 16);
  wait_ready();
  for (int unsigned p = 0; p < PORTS; p++) begin
    for (int preamble = 0; preamble <= 7; preamble++) begin
      logic [31:0] earlier;
      logic [31:0] later;
      stat_read(p, STAT_FRAMES_IN, earlier);
      phy_preamble(p, preamble);
      send_and_settle(p, foreign_frame(96, 8 * p + preamble));
      stat_read(p, STAT_FRAMES_IN, later);
      check(later - earlier == 1, $sformatf(
            "port %0d: a good 96-byte frame with %0d preamble bytes moved FRAMES_IN by %0d", p,
            preamble, later - earlier));
    end
    phy_preamble(p, PREAMBLE_BYTES - 1);
  end
  drain_errors();
  compare_errors();
  logged_errors.delete();
  expected_errors.delete();

  // returns with no preamble
  calibrate_time();
  phy_preamble(1, 0);
  small_ring(0, 1, 40_000, 200_000);
  start_ring(0);
  ring_used = '{1'b1, 1'b0};
  last = '{4, 0};
  span = '{416, 0};
  run_rings(last, span);
  summary();
  check(frames_returned[0] == 3 * 5, $sformatf(
        "%0d of 15 frames returned through a PHY that passes no preamble", frames_returned[0]));
  drain_errors();
  compare_errors();
endtask

// item 3: statistics at the pins. Nine cyclic frames of a one-node ring give
// BYTES_OUT of P and BYTES_IN of S equal to the bytes counted on the pins
// from destination address through FCS. Then on S of the idle ring, one
// frame per case: the counter of the first failing check only, FRAMES_IN for
// every frame and the one record of that check
typedef struct {
  string name;
  int unsigned length;
  bdc_model_inject_e inject;
  int inject_index;
  int cut_after;
  int unsigned counter;
  logic [7:0] code;
} receive_case_t;

task automatic test_d03_port_stats();
  longint unsigned last[RINGS];
  int unsigned span[RINGS];
  longint unsigned out_before;
  longint unsigned in_before;
  logic [31:0] value;
  logic [31:0] earlier[ReceiveCounters];
  logic [31:0] later[ReceiveCounters];
  receive_case_t cases[$];
  reset_all();
  build_ring(0, 1, 16);
  wait_ready();
  calibrate_time();

  // nine cyclic frames
  out_before = pin_bytes(0, 1'b1);
  in_before = pin_bytes(1, 1'b0);
  small_ring(0, 1, 40_000, 200_000);
  start_ring(0);
  ring_used = '{1'b1, 1'b0};
  last = '{2, 0};
  span = '{416, 0};
  run_rings(last, span);
  summary();
  check(frames_seen[0] == 9 && frames_returned[0] == 9, $sformatf(
        "%0d frames sent and %0d returned, 9 expected", frames_seen[0], frames_returned[0]));
  stat_read(0, STAT_FRAMES_OUT, value);
  check(value == 9, $sformatf("FRAMES_OUT of P reads %0d, 9 expected", value));
  stat_read(0, STAT_BYTES_OUT, value);
  check(value == 32'(pin_bytes(0, 1'b1) - out_before), $sformatf(
        "BYTES_OUT of P reads %0d against %0d bytes on its pins", value,
        pin_bytes(0, 1'b1) - out_before));
  stat_read(1, STAT_FRAMES_IN, value);
  check(value == 9, $sformatf("FRAMES_IN of S reads %0d, 9 expected", value));
  stat_read(1, STAT_BYTES_IN, value);
  check(value == 32'(pin_bytes(1, 1'b0) - in_before), $sformatf(
        "BYTES_IN of S reads %0d against %0d bytes on its pins", value,
        pin_bytes(1, 1'b0) - in_before));
  drain_errors();
  compare_errors();
  logged_errors.delete();
  expected_errors.delete();

  // one frame per case on S of the idle ring; counter 0 is none of its own
  cases = '{
      '{"a good frame", 96, INJECT_NONE, 0, -1, 0, 8'h00},
      '{"a bad FCS", 96, INJECT_BAD_FCS, 0, -1, 1, 8'h01},
      '{"a runt", 40, INJECT_NONE, 0, -1, 2, 8'h04},
      '{"an oversize frame", 1600, INJECT_NONE, 0, -1, 3, 8'h03},
      '{"gmii_rx_er", 96, INJECT_RX_ER, 30, -1, 4, 8'h12},
      '{"a runt with a bad FCS", 40, INJECT_BAD_FCS, 0, -1, 2, 8'h04},
      '{"an oversize frame with a bad FCS", 1600, INJECT_BAD_FCS, 0, -1, 3, 8'h03},
      '{"gmii_rx_er in a runt", 40, INJECT_RX_ER, 20, -1, 4, 8'h12},
      '{"a link loss after 120 bytes", 300, INJECT_NONE, 0, 120, 0, 8'h02},
      '{"a link loss after 30 bytes", 300, INJECT_NONE, 0, 30, 0, 8'h02}
  };
  foreach (cases[c]) begin
    bdc_model_frame frame;
    int increments[ReceiveCounters];
    frame = foreign_frame(cases[c].length, 40 + c);
    frame.inject = cases[c].inject;
    frame.inject_index = cases[c].inject_index;
    receive_counters(1, earlier);
    if (cases[c].cut_after < 0) begin
      send_and_settle(1, frame);
    end else begin
      phy_send(1, frame);
      wait (gmii_rx_dv[1] === 1'b1);
      repeat (PREAMBLE_BYTES + cases[c].cut_after) @(posedge gmii_rx_clk[1]);
      phy_set_link(1, 1'b0);
      #2000.0;
      phy_set_link(1, 1'b1);
      #2000.0;
      expect_error(8'h13, 1, '0);
    end
    increments = '{1, 0, 0, 0, 0, -1};
    if (cases[c].counter > 0) increments[cases[c].counter] = 1;
    if (cases[c].code == 8'h00) increments[5] = cases[c].length + FCS_BYTES;
    expect_receive_counters(1, earlier, increments, cases[c].name, later);
    if (cases[c].code != 8'h00) expect_error(cases[c].code, 1, '0);
  end
  drain_errors();
  compare_errors();
endtask

// item 4: ring 0 with two nodes running three slots; S disabled through
// PORT_ENABLE in mid-run. S then sends idle, FRAMES_IN of S stays still,
// and after 250 us the visible cycle, launched after the write, has every
// frame LOST with no copy accepted
task automatic test_d04_port_disable();
  logic [31:0] frames_before;
  logic [31:0] frames_after;
  logic [31:0] value;
  longint disabled_at;
  bit tx_seen;
  bytes_t words;
  bit ok;
  longint unsigned cycle;
  realtime watch_end;
  reset_all();
  build_ring(0, 2, 16);
  wait_ready();
  calibrate_time();
  small_ring(0, 2, 40_000, 60_000);
  start_ring(0);
  wait_system(model.rings[0].boundary(3) + 20_000);
  image_read(0, IMG_STATUS, 12, words, ok);
  check(ok, "image port read of the status words failed");
  for (int unsigned s = 0; s < 3; s++) begin
    value = {words[4*s+3], words[4*s+2], words[4*s+1], words[4*s]};
    check(value[2:0] == 3'b010, $sformatf(
          "slot %0d reads status %h with every port enabled, RETURNED_S expected", s, value));
  end
  stat_read(1, STAT_FRAMES_IN, frames_before);
  reg_write(16'h0010, 32'h0000_000D);
  sync_registers();
  disabled_at = system_now();

  // S idle once any frame in progress has ended
  #3000.0;
  tx_seen = 1'b0;
  watch_end = $realtime + 247_000.0;
  while ($realtime < watch_end) begin
    @(posedge gmii_tx_clk);
    if (gmii_tx_en[1] === 1'b1) tx_seen = 1'b1;
  end
  check(!tx_seen, "S transmitted with its PORT_ENABLE bit clear");
  stat_read(1, STAT_FRAMES_IN, frames_after);
  check(frames_after - frames_before <= 1, $sformatf(
        "FRAMES_IN of S moved by %0d in 250 us with its PORT_ENABLE bit clear",
        frames_after - frames_before));

  image_read(0, IMG_STATUS_CYCLE, 4, words, ok);
  cycle = {words[3], words[2], words[1], words[0]};
  check(ok && model.rings[0].boundary(cycle) > disabled_at, $sformatf(
        "visible cycle %0d began at %0d ns, before S was disabled at %0d ns", cycle,
        model.rings[0].boundary(cycle), disabled_at));
  image_read(0, IMG_STATUS, 12, words, ok);
  for (int unsigned s = 0; s < 3; s++) begin
    value = {words[4*s+3], words[4*s+2], words[4*s+1], words[4*s]};
    check(value[2] === 1'b1 && value[1:0] === 2'b00, $sformatf(
          "cycle %0d slot %0d reads status %h with S disabled, LOST with no copy accepted expected",
          cycle, s, value));
  end
  ring_write(0, R_CTRL, 32'h0);
  reg_write(16'h0010, 32'h0000_000F);
  sync_registers();
endtask

// item 5: a receive reset of 0.1 or 2 us on each port, then a frame whose
// gmii_rx_dv rises in the first receive clock after the release, good or
// with a bad FCS: it is not counted or logged. A frame sent once RX_READY is
// set is counted.
task automatic test_d05_rx_reset_frame();
  logic [31:0] earlier[ReceiveCounters];
  logic [31:0] later[ReceiveCounters];
  logic [31:0] status;
  reset_all();
  wait_ready();
  for (int unsigned p = 0; p < PORTS; p++) begin
    for (int unsigned trial = 0; trial < 4; trial++) begin
      realtime hold;
      bdc_model_frame frame;
      bit ready;
      hold = trial % 2 == 0 ? 100.0 : 2000.0;
      receive_counters(p, earlier);
      @(posedge gmii_rx_clk[p]);
      #1.0;
      gmii_rx_rst_n[p] = 1'b0;
      #(hold);
      gmii_rx_rst_n[p] = 1'b1;
      frame = foreign_frame(96, 100 + 4 * p + trial);
      if (trial >= 2) frame.inject = INJECT_BAD_FCS;
      phy_send(p, frame);
      @(posedge gmii_rx_clk[p]);
      #1.0;
      check(gmii_rx_dv[p] === 1'b1, $sformatf(
            "port %0d: the frame did not start in the first receive clock after the release", p));
      phy_idle(p);

      // ready again, then a frame that is received
      ready = 1'b0;
      for (int unsigned i = 0; i < 40 && !ready; i++) begin
        #200.0;
        reg_read(16'h0014, status);
        ready = status[4+p] === 1'b1;
      end
      check(ready, $sformatf("port %0d: RX_READY clear 8 us after the release", p));
      expect_receive_counters(p, earlier, '{0, 0, 0, 0, 0, 0}, $sformatf(
                              "a %s frame started in the first receive clock after a %0.1f us reset",
                              trial >= 2 ? "bad-FCS" : "good", hold / 1000.0), later);
      send_and_settle(p, foreign_frame(96, 300 + 4 * p + trial));
      expect_receive_counters(p, later, '{1, 0, 0, 0, 0, -1}, "a frame once ready", earlier);
    end
  end
  drain_errors();
  compare_errors();
endtask

// item 17: the rate that the time advances by, from two time snapshots K
// ticks apart: some K that the read windows allow must give the advance
// exactly, within the one fraction unit of the modulo-12 remainder
task automatic snapshot(output longint unsigned fraction_time, output real first_edge,
                        output real last_edge);
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] fraction;
  reg_read(16'h0100, low);
  first_edge = time_read_edges[0];
  last_edge = time_read_edges[$];
  reg_read(16'h0104, high);
  reg_read(16'h0108, fraction);
  fraction_time = {high, low, fraction};
endtask

task automatic measure_rate(int rate, string what);
  longint unsigned first;
  longint unsigned second;
  real first_low;
  real first_high;
  real second_low;
  real second_high;
  longint fewest;
  longint most;
  bit found;
  snapshot(first, first_low, first_high);
  #20000.0;
  snapshot(second, second_low, second_high);
  fewest = longint'((second_low - first_high) / CorePeriod) - 1;
  most   = longint'((second_high - first_low) / CorePeriod) + 1;
  found  = 1'b0;
  for (longint ticks = fewest; ticks <= most; ticks++) begin
    longint difference;
    // 25/12 ns is 2^32 * 25 / 12 fraction units, 8,947,848,533 and a third
    difference = longint'(second - first) - (ticks * 64'sd107_374_182_400 / 12) - ticks * longint'(rate);
    if (difference >= -1 && difference <= 1) found = 1'b1;
  end
  check(found, $sformatf(
        "%s: the time did not advance by %0d per tick over %0d to %0d ticks (advance %0d)", what,
        rate, fewest, most, second - first));
endtask

task automatic test_d17_time_rate();
  localparam int WrittenRate = -3_956_318;
  logic [31:0] value;
  reset_all();
  wait_ready();
  measure_rate(0, "reset rate");

  // servo enabled with no sample: the written rate holds
  reg_write(16'h0124, 32'(WrittenRate));
  sync_registers();
  measure_rate(WrittenRate, "written TIME_RATE");
  reg_write(16'h0200, 32'h0000_0005);
  sync_registers();
  measure_rate(WrittenRate, "servo enabled with no sample");
  reg_read(16'h0124, value);
  check(value === 32'(WrittenRate), $sformatf(
        "TIME_RATE reads %0d with the servo enabled and no sample, %0d in force", int'(value),
        WrittenRate));
  reg_read(16'h0214, value);
  check(value[0] === 1'b0, $sformatf("SERVO_STATUS %h with no sample taken", value));

  // servo disabled again: the last rate holds
  reg_write(16'h0200, 32'h0000_0004);
  sync_registers();
  measure_rate(WrittenRate, "servo disabled after holding");
  reg_read(16'h0124, value);
  check(value === 32'(WrittenRate), $sformatf(
        "TIME_RATE reads %0d after ENABLE was cleared, %0d in force", int'(value), WrittenRate));
endtask

`BDC_TB_TEST("d01_axil_overlap", test_d01_axil_overlap())
`BDC_TB_TEST("d02_no_preamble", test_d02_no_preamble())
`BDC_TB_TEST("d03_port_stats", test_d03_port_stats())
`BDC_TB_TEST("d04_port_disable", test_d04_port_disable())
`BDC_TB_TEST("d05_rx_reset_frame", test_d05_rx_reset_frame())
`BDC_TB_TEST("d17_time_rate", test_d17_time_rate())
