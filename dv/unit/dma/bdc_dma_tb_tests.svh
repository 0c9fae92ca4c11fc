// Sequences: post descriptors as software would, follow DMA_HEAD, and check
// every completion and buffer against the reference as it is retired.

longint unsigned base_address;
longint unsigned next_buffer;
int unsigned     tail;
int unsigned     head_seen;
int unsigned     posted_total;
int unsigned     completed_total;
int unsigned     expected_failed_total;
int unsigned     expected_done_events;
int unsigned     expected_counts[int];
int unsigned     last_failed_index;
bit              any_failed;
longint          watchdog_cycles;
int unsigned     time_steps;
int unsigned     halt_count;
int unsigned     outcome_counts[int];

task automatic reg_access(input bit write, input int word, input logic [31:0] value,
                          output logic [31:0] result, output bit refused);
  @(negedge clk);
  access_valid <= 1'b1;
  access_write <= write;
  access_word <= REG_EXT_WORD_W'(word);
  access_wdata <= value;
  @(negedge clk);
  access_valid <= 1'b0;
  while (!access_done) @(negedge clk);
  result = access_rdata;
  refused = access_error;
endtask

task automatic reg_write(input int word, input logic [31:0] value, input bit expect_refused = 1'b0);
  logic [31:0] result;
  bit refused;
  reg_access(1'b1, word, value, result, refused);
  if (refused != expect_refused)
    fail($sformatf("write of %08h to word %0d %s", value, word, refused ? "refused" : "taken"));
endtask

task automatic reg_read(input int word, output logic [31:0] value, input bit expect_refused = 1'b0);
  bit refused;
  reg_access(1'b0, word, '0, value, refused);
  if (refused != expect_refused) fail($sformatf("read of word %0d %s", word, refused ? "refused" : "taken"));
endtask

function automatic int unsigned ring_entries();
  return 1 << log2_entries;
endfunction

// one descriptor at the tail, with its buffer and its planned faults
task automatic post_one();
  bdc_dma_tb_desc d;
  logic [127:0] first;
  d = new();
  d.index = tail;
  d.run = run;
  d.entry_address = base_address + 64 * tail;
  d.length = chance(30) ? 1 + random.below(40) : 1 + random.below(MaxLength);
  if (chance(5)) d.length = MaxLength;
  d.ring = random.below(2);
  d.mailbox = chance(mailbox_percent);
  d.irq = chance(50);
  d.buffer = next_buffer;
  next_buffer += 64'(((d.length + 15) / 16) * 16) + 64'(16 * random.below(4));
  // now and then a buffer runs across a 4 KiB boundary
  if (chance(10)) begin
    longint unsigned across;
    across = (((next_buffer >> 12) + 1) << 12) - 64'(16 * (1 + random.below(8)));
    if (across > next_buffer) next_buffer = across;
  end
  d.expected_wkc = chance(short_percent) ? 1 + random.below(60) : 0;
  d.desc_error = desc_error_entry >= 0 && tail % 16 == 32'(desc_error_entry);
  d.completion_error = completion_error_entry >= 0 && tail % 16 == 32'(completion_error_entry);
  d.malformed = !d.desc_error && chance(malformed_percent);
  d.area = make_area(d.length);
  first = '0;
  first[63:0] = d.buffer;
  first[79:64] = 16'(d.length);
  first[80] = d.ring;
  first[81] = d.mailbox;
  first[82] = d.irq;
  first[111:96] = 16'(d.expected_wkc);
  if (d.malformed) begin
    case (random.below(5))
      0: first[79:64] = 16'd0;
      1: first[79:64] = 16'(MaxLength + 1 + random.below(100));
      2: first[3:0] = 4'(1 + random.below(15));
      3: first[87:83] = 5'(1 + random.below(31));
      default: first[127:112] = 16'(1 + random.below(65535));
    endcase
  end
  d.too_long = !d.malformed && !d.desc_error && gap_check && ring_running[d.ring] &&
      longint'(wire_ns_of(d.length)) + longint'(ring_ctrl[d.ring].guard_ns) > longint'(ring_gap_ns[d.ring]);
  d.read_error = !d.malformed && !d.desc_error && !d.too_long && chance(read_error_percent);
  d.write_error = !d.read_error && chance(write_error_percent);
  for (int k = 0; k < 16; k++) u_memory.poke(d.entry_address + k, first[8*k+:8]);
  for (int k = 16; k < 32; k++) u_memory.poke(d.entry_address + k, byte'(random.below(256)));
  for (int k = 32; k < 64; k++) u_memory.poke(d.entry_address + k, 8'h00);
  for (int k = 0; k < int'(d.length); k++) u_memory.poke(d.buffer + k, d.area[k]);
  for (int k = d.length; k < ((int'(d.length) + 15) / 16) * 16; k++) u_memory.poke(d.buffer + k, 8'hA5);
  if (d.read_error) u_memory.add_error(d.buffer + 16 * random.below((d.length + 15) / 16), d.buffer + d.length - 1, AXI_DECERR);
  posted[tail] = d;
  post_sequence[tail] = next_sequence++;
  tail = (tail + 1) % ring_entries();
  posted_total++;
endtask

// every descriptor between the head seen and the head now is complete
task automatic retire_completed();
  logic [31:0] head;
  reg_read(WordHead, head);
  while (head_seen != head) begin
    bdc_dma_tb_desc d;
    int codes[$];
    d = posted[head_seen];
    check_completion(d);
    if (expected_failed(d)) begin
      expected_failed_total++;
      last_failed_index = d.index;
      any_failed = 1'b1;
    end
    if (d.irq && !d.desc_error) expected_done_events++;
    begin
      int detail;
      int result;
      result = expected_result(d, detail);
      outcome_counts[10 * result + detail]++;
    end
    expected_records(d, codes);
    foreach (codes[k]) expected_counts[codes[k]]++;
    completed_total++;
    posted.delete(head_seen);
    head_seen = (head_seen + 1) % ring_entries();
  end
endtask

function automatic int unsigned posted_count();
  return (tail + ring_entries() - head_seen) % ring_entries();
endfunction

task automatic program_ring(input longint unsigned base);
  base_address = base;
  reg_write(WordCtrl, {30'b0, halt_on_error, 1'b0});
  reg_write(WordBaseLow, base[31:0]);
  reg_write(WordBaseHigh, base[63:32]);
  reg_write(WordSize, 32'(log2_entries));
  reg_write(WordGateTimeout, 32'(gate_timeout_ns));
  tail = 0;
  head_seen = 0;
  for (int i = 0; i < ring_entries(); i++) begin
    if (desc_error_entry >= 0 && i % 16 == desc_error_entry)
      u_memory.add_error(base + 64 * i, base + 64 * i + 31, AXI_SLVERR);
    if (completion_error_entry >= 0 && i % 16 == completion_error_entry)
      u_memory.add_error(base + 64 * i + 32, base + 64 * i + 63, AXI_DECERR);
  end
  reg_write(WordCtrl, {30'b0, halt_on_error, 1'b1});
endtask

task automatic check_register_rules();
  logic [31:0] value;
  reg_read(WordStatus, value);
  if (value != 32'h4) fail($sformatf("DMA_STATUS after reset is %08h", value));
  reg_read(WordCtrl, value);
  if (value != 32'h2) fail($sformatf("DMA_CTRL after reset is %08h", value));
  reg_read(WordSize, value);
  if (value != 32'h4) fail($sformatf("DMA_SIZE after reset is %08h", value));
  reg_read(WordGateTimeout, value);
  if (value != 32'h000F4240) fail($sformatf("DMA_GATE_TIMEOUT after reset is %08h", value));
  reg_write(WordBaseLow, 32'h0000_0020, 1'b1);
  reg_write(WordSize, 32'd0, 1'b1);
  reg_write(WordSize, 32'd17, 1'b1);
  reg_write(WordTail, 32'd16, 1'b1);
  reg_write(WordHead, 32'd1, 1'b1);
  reg_write(WordStatus, 32'd1, 1'b1);
  reg_read(13, value, 1'b1);
  reg_read(WordCmd, value);
  if (value != 0) fail("DMA_CMD reads non-zero");
  reg_write(WordCtrl, 32'h1);
  reg_write(WordBaseHigh, 32'h1, 1'b1);
  reg_write(WordSize, 32'd5, 1'b1);
  reg_write(WordCtrl, 32'h0);
endtask

// random latency and backpressure of the memory
initial begin
  #1;
  forever begin
    repeat (500 + random.below(2000)) @(posedge clk);
    u_memory.read_latency = 1 + random.below(60);
    u_memory.write_latency = 1 + random.below(30);
    u_memory.ready_percent = 20 + random.below(81);
    u_memory.valid_percent = 20 + random.below(81);
  end
end

// gate closed for a while on one ring
initial begin
  #1;
  forever begin
    repeat (1000 + random.below(4000)) @(posedge clk);
    if (hold_ring >= 0) begin
      hold[hold_ring] = 1'b1;
      repeat (1000 + random.below(6000)) @(posedge clk);
      hold[hold_ring] = 1'b0;
    end
  end
end

// steps and loads of the system time: small ones, steps back and forward
// over a slow cycle, and loads far back or far ahead
initial begin
  #1;
  forever begin
    repeat (300 + random.below(1500)) @(posedge clk);
    if (step_time && rst_n) begin
      @(negedge clk);
      case (random.below(4))
        0: step_ns = longint'(random.below(1 << 16)) - (1 << 15);
        1: step_ns = -longint'(60_000 + random.below(90_000));
        2: step_ns = longint'(10_000_000 + random.below(1 << 24));
        default: step_ns = (longint'(random.below(1 << 30)) << 10) - now_ns;
      endcase
      step_request = 1'b1;
      time_steps++;
    end
  end
end

task automatic run_batch(input int count, input bit with_reset);
  int posted_here;
  longint start;
  bit reset_done;
  posted_here = 0;
  start = cycle;
  reset_done = 1'b0;
  while (posted_here < count || posted_count() != 0) begin
    logic [31:0] value;
    if (cycle - start > watchdog_cycles) begin
      fail($sformatf("watchdog: %0d of %0d descriptors done", completed_total, posted_total));
      break;
    end
    while (posted_here < count && posted_count() < ring_entries() - 1 && chance(60)) begin
      post_one();
      posted_here++;
    end
    reg_write(WordTail, tail);
    repeat (random.below(300)) @(posedge clk);
    retire_completed();
    if (halt_on_error) begin
      reg_read(WordStatus, value);
      if (value[1]) begin
        logic [31:0] fetch_before;
        logic [31:0] fetch_after;
        reg_read(WordFetch, fetch_before);
        repeat (200 + random.below(400)) @(posedge clk);
        reg_read(WordFetch, fetch_after);
        if (fetch_before != fetch_after) fail("fetch moved while halted");
        halt_count++;
        reg_write(WordCmd, 32'h1);
      end
    end
    if (with_reset && !reset_done && posted_here > count / 2 && chance(20)) begin
      reset_done = 1'b1;
      return;
    end
  end
endtask

task automatic final_checks();
  logic [31:0] value;
  reg_read(WordCompleted, value);
  if (value != completed_total) fail($sformatf("DMA_COMPLETED %0d, expected %0d", value, completed_total));
  reg_read(WordFailed, value);
  if (value != expected_failed_total) fail($sformatf("DMA_FAILED %0d, expected %0d", value, expected_failed_total));
  if (any_failed) begin
    reg_read(WordErrorIndex, value);
    if (value != last_failed_index) fail($sformatf("DMA_ERROR_INDEX %0d, expected %0d", value, last_failed_index));
  end
  reg_read(WordStatus, value);
  if (!value[2]) fail("not idle at the end");
  if (value[15:8] != 0) fail($sformatf("slots still held at the end: %04h", value[15:8]));
  if (done_events != expected_done_events)
    fail($sformatf("%0d DMA_DONE events, expected %0d", done_events, expected_done_events));
  if (error_events != expected_failed_total)
    fail($sformatf("%0d DMA_ERROR events, expected %0d", error_events, expected_failed_total));
  foreach (expected_counts[code]) begin
    if (!error_counts.exists(code) || error_counts[code] != expected_counts[code])
      fail($sformatf("%0d records of code %02h, expected %0d", error_counts.exists(code) ? error_counts[code] : 0,
                     code, expected_counts[code]));
  end
  foreach (error_counts[code]) begin
    if (!expected_counts.exists(code)) fail($sformatf("%0d unexpected records of code %02h", error_counts[code], code));
  end
  if (u_memory.errors != 0) fail($sformatf("%0d protocol errors at the memory", u_memory.errors));
  if (halt_on_error && any_failed && (halted_events == 0 || halt_count == 0)) fail("no halt seen");
  foreach (presented_ns[i]) begin
    if (posted.exists(i)) continue;
  end
endtask

initial begin
  if (!$value$plusargs("test=%s", test_name)) test_name = "normal";
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  random = new(seed, 7);
  cycle = 0;
  now_ns = 64'h0000_0012_3456_0000;
  elapsed_ns = 0;
  epoch = '0;
  step_ns = 0;
  step_request = 1'b0;
  time_steps = 0;
  tick_phase = 0;
  failures = 0;
  run = 0;
  descriptors = 120;
  log2_entries = 5;
  lost_percent = 10;
  short_percent = 20;
  malformed_percent = 0;
  desc_error_entry = -1;
  completion_error_entry = -1;
  read_error_percent = 0;
  write_error_percent = 0;
  mailbox_percent = 20;
  take_percent = 40;
  merge_percent = 0;
  random_inputs = 1'b0;
  hold_ring = -1;
  halt_on_error = 1'b0;
  gap_check = 1'b0;
  reset_midway = 1'b0;
  step_time = 1'b0;
  gate_timeout_ns = 0;
  watchdog_cycles = 3_000_000;
  next_buffer = BufferBase;
  case (test_name)
    "normal": begin
    end
    "errors": begin
      malformed_percent = 8;
      desc_error_entry = 5;
      completion_error_entry = 11;
      read_error_percent = 8;
      write_error_percent = 8;
      hold_ring = 1;
      gate_timeout_ns = 4000;
      gap_check = 1'b1;
    end
    "halt": begin
      descriptors = 60;
      malformed_percent = 6;
      read_error_percent = 5;
      halt_on_error = 1'b1;
      hold_ring = 0;
      gate_timeout_ns = 6000;
    end
    "reset": begin
      descriptors = 60;
      reset_midway = 1'b1;
      log2_entries = 4;
    end
    "steps": begin
      descriptors = 100;
      hold_ring = 0;
      take_percent = 5;
      gate_timeout_ns = 2500;
      step_time = 1'b1;
    end
    "merge": begin
      descriptors = 80;
      merge_percent = 70;
      mailbox_percent = 60;
      random_inputs = 1'b1;
    end
    default: fail($sformatf("unknown test %s", test_name));
  endcase
  u_memory.set_seed(seed);
  u_memory.check_dma_rules = 1'b1;
  u_memory.read_latency = 20;
  u_memory.write_latency = 8;
  tx_map = '0;
  tx_map.valid = 1'b1;
  tx_map.count = 32'(random.below(1 << 30));
  tx_map.at.ns = 64'h0000_0031_0000_0000 + 64'(random.below(1 << 30));
  for (int p = 0; p < Ports; p++) begin
    rx_map[p] = '0;
    rx_map[p].valid = 1'b1;
    rx_map[p].count = 32'(random.below(1 << 30));
    rx_map[p].at.ns = 64'h0000_0032_0000_0000 + 64'(random.below(1 << 30));
    tx_latency[p] = 24'(random.below(1 << 16));
    rx_latency[p] = 24'(random.below(1 << 16));
  end
  for (int r = 0; r < Rings; r++) begin
    ring_ctrl[r] = '0;
    ring_ctrl[r].destination_mac = {32'h0201_0203, 16'(r)};
    ring_ctrl[r].source_mac = {32'h0A0B_0C0D, 16'(16'h0E00 + r)};
    ring_ctrl[r].ethertype = 16'h88A4 + 16'(r);
    ring_ctrl[r].guard_ns = 112 + 32'(random.below(400));
    ring_running[r] = gap_check;
    ring_gap_ns[r] = gap_check ? 32'(4000 + random.below(8000)) : 32'hFFFF_FFFF;
    next_tag[r] = 1008;
    next_gen[r] = 0;
  end
  ring_reset_state();
  access_valid = 1'b0;
  access_write = 1'b0;
  access_word = '0;
  access_wdata = '0;
  rst_n = 1'b0;
  repeat (10) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;

  check_register_rules();
  program_ring(64'h0000_0000_8000_0000 + 64'(1024 * random.below(64)));
  run_batch(descriptors, reset_midway);

  if (reset_midway) begin
    // core reset with transfers open, then a register access in the first
    // cycle after it and a fresh ring
    repeat (random.below(50)) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    run++;
    repeat (20) @(negedge clk);
    rst_n = 1'b1;
    begin
      logic [31:0] value;
      bit refused;
      @(negedge clk);
      access_valid <= 1'b1;
      access_write <= 1'b0;
      access_word <= REG_EXT_WORD_W'(WordStatus);
      @(negedge clk);
      access_valid <= 1'b0;
      if (!access_done) fail("no answer in the cycle after the first access after reset");
      value = access_rdata;
      refused = access_error;
      if (refused || value != 32'h4) fail($sformatf("DMA_STATUS %08h right after reset", value));
    end
    ring_reset_state();
    posted.delete();
    error_counts.delete();
    expected_counts.delete();
    done_events = 0;
    error_events = 0;
    completed_total = 0;
    expected_failed_total = 0;
    expected_done_events = 0;
    any_failed = 1'b0;
    program_ring(64'h0000_0004_0000_0000);
    run_batch(30, 1'b0);
  end

  repeat (200) @(posedge clk);
  final_checks();
  $display("bdc_dma_tb: %0d posted, %0d completed, %0d taken, %0d returned, %0d lost, most reads %0d, slot peaks %0d %0d, memory reads %0d writes %0d",
           posted_total, completed_total, frames_taken, frames_returned, frames_lost, most_reads,
           slot_peak[0], slot_peak[1], u_memory.reads, u_memory.writes);
  if (step_time) begin
    int unsigned timeouts;
    timeouts = outcome_counts.exists(42) ? outcome_counts[42] : 0;
    $display("bdc_dma_tb: %0d time steps, %0d gate timeouts", time_steps, timeouts);
    if (time_steps < 10) fail("fewer than ten time steps");
    if (timeouts < 5) fail("fewer than five gate timeouts");
  end
  if (merge_percent != 0) begin
    $display("bdc_dma_tb: %0d frames returned as two partial copies, %0d of them with a position datagram in both, %0d with a complete copy",
             merged_returns, position_returns, whole_returns);
    if (merged_returns == 0) fail("no frame returned as two partial copies");
    if (position_returns == 0) fail("no merged frame with a position datagram in both copies");
    if (whole_returns == 0) fail("no frame with a complete copy in broken mode");
  end
  foreach (outcome_counts[k]) $display("bdc_dma_tb: result %0d detail %0d: %0d descriptors", k / 10, k % 10, outcome_counts[k]);
  if (failures == 0) $display("PASS bdc_dma_tb %s seed %0d", test_name, seed);
  else $display("FAIL bdc_dma_tb %s seed %0d: %0d errors", test_name, seed, failures);
  $finish;
end
