// test bodies, chosen by +test=name

// registers outside the ring windows: reset values, then a write of every
// writable bit and a read back, all against the model
task automatic test_register_group(logic [15:0] low, logic [15:0] high);
  bdc_model_random random;
  random = new(run_seed, 30);
  foreach (model.regs[i]) begin
    if (model.regs[i].address < low || model.regs[i].address > high) continue;
    if (model.regs[i].address inside {16'h0100, 16'h0500}) continue;
    reg_check(model.regs[i].address);
  end
  foreach (model.regs[i]) begin
    logic [31:0] data;
    if (model.regs[i].address < low || model.regs[i].address > high) continue;
    if (model.regs[i].access != ACCESS_RW) continue;
    if (model.regs[i].address inside {16'h0010, 16'h0120, 16'h0200, 16'h0600}) continue;
    data = 32'(random.next());
    if (model.regs[i].address == 16'h0124) data = random.below(4_000_000);
    if (model.regs[i].address == 16'h0608) data[5:0] = '0;
    if (model.regs[i].address == 16'h0610) data = 1 + random.below(16);
    reg_write(model.regs[i].address, data);
    reg_check(model.regs[i].address);
  end
endtask

task automatic test_regs();
  logic [31:0] value;
  reset_all();
  build_ring(0, 4, 16);
  build_ring(1, 4, 16);
  wait_ready();

  // built groups
  test_register_group(16'h0000, 16'h01FF);
  test_register_group(16'h0400, 16'h05FF);
  test_interrupt_causes();
  test_error_log();

  // refusals
  reg_write(16'h0000, 32'h0);
  reg_write(16'h0018, 32'h1234_5678, 4'h7);
  reg_write(16'h0120, 32'h3);
  reg_write(16'h0124, 32'd4_473_925);
  reg_write(16'h0124, -32'sd4_473_925);
  reg_write(16'h0124, -32'sd4_473_924);
  reg_check(16'h0124);
  reg_check(16'h00FC);
  reg_check(16'h3FFC);
  reg_write(16'h3000, 32'h1);
  reg_check(16'hC000);

  // ring settings, both rings
  for (int unsigned r = 0; r < RINGS; r++) begin
    for (logic [15:0] offset = 16'h000; offset <= 16'h07C; offset += 4) ring_check(r, offset);
    ring_write(r, R_GUARD, 32'd111);
    ring_write(r, R_GUARD, 32'd112);
    ring_write(r, R_NODES, 32'h0000_FFFF);
    ring_write(r, R_FAST, 32'd20_000);
    ring_write(r, R_CTRL, 32'h1);
    ring_write(r, R_FAST, 32'd31_250);
    ring_write(r, R_NODES, 32'd4);
    ring_write(r, R_LEAD, 32'd31_250);
    ring_write(r, R_CTRL, 32'h1);
    ring_write(r, R_LEAD, 32'd5_000);
    ring_write(r, R_CTRL, 32'h1);
    for (logic [15:0] offset = 16'h000; offset <= 16'h03C; offset += 4) ring_check(r, offset);
    port_statistics_zero(r);
  end

  // table: each rejection reason in turn, then a good commit and its gap;
  // every end of a commit raises the ring's table cause
  reg_write(16'h0400, 32'h0000_0300);
  for (int unsigned r = 0; r < RINGS; r++) begin
    set_slot(r, 0, 0, 0, 1, CLASS_FAST, 1'b0);
    commit_table(r);
    expect_cause(8 + r, 1'b1, "a rejected commit");
    set_slot(r, 0, 0, 0, 1);
    set_slot(r, 1, 5_000, 1, 1);
    set_slot(r, 2, 4_000, 2, 1);
    set_desc(r, 0, CMD_BC_RD, 32'h0008_0000, 4, 0, 0, 0, 2);
    set_desc(r, 1, CMD_LOG_RW, 32'h0001_0000, 12, 0, 64, 16, 64);
    set_desc(r, 2, CMD_LOG_RD, 32'h0001_0000, 4, 0, 0, 100, 64);
    commit_table(r);
    set_slot(r, 2, 40_000, 2, 1);
    commit_table(r);
    set_slot(r, 2, 6_000, 2, 1);
    set_slot(r, 3, 7_000, 510, 3);
    commit_table(r);
    set_slot(r, 3, 7_000, 3, 1);
    set_desc(r, 3, CMD_LOG_WR, 32'h0001_0000, 4, 0, 1500, 200, 0);
    commit_table(r);
    set_desc(r, 3, CMD_LOG_WR, 32'h0001_0000, 4, 16_000, 400, 200, 0);
    commit_table(r);
    set_desc(r, 3, CMD_LOG_RD, 32'h0001_0000, 4, 0, 40, 200, 0);
    commit_table(r);
    set_desc(r, 3, CMD_LOG_WR, 32'h0001_0000, 3, 200, 40, 300, 0);
    ring_write(r, 16'(int'(R_DESC_WINDOW) + 16 * 4 + 4), 32'h0000_000D);
    ring_write(r, 16'(int'(R_DESC_WINDOW) + 16 * 4 + 4), 32'h0000_000E);
    ring_write(r, 16'(int'(R_DESC_WINDOW) + 16 * 4 + 4), 32'h0000_0020);
    reg_write(16'h0400, 32'h0000_0300);
    commit_table(r);
    expect_cause(8 + r, 1'b1, "a good commit");
    for (int unsigned d = 0; d < 5; d++) begin
      for (int unsigned w = 0; w < 4; w++) ring_check(r, 16'(int'(R_DESC_WINDOW) + 16 * d + 4 * w));
    end
    for (int unsigned s = 0; s < 5; s++) begin
      ring_check(r, 16'(int'(R_SLOT_WINDOW) + 8 * s));
      ring_check(r, 16'(int'(R_SLOT_WINDOW) + 8 * s + 4));
    end
    ring_write(r, R_NODES, 32'd0);
    ring_write(r, R_CTRL, 32'h1);
    ring_write(r, R_NODES, 32'd4);
    ring_write(r, R_LEAD, 32'd12_000);
    ring_write(r, R_TIMEOUT_NORMAL, 32'd100_000);
    ring_write(r, R_TIMEOUT_BROKEN, 32'd200_000);
  end

  // enable with a good table; settings are then locked, and the cycles
  // that run raise the cycle cause of each ring
  calibrate_time();
  reg_write(16'h0400, 32'h0000_0003);
  for (int unsigned r = 0; r < RINGS; r++) begin
    start_ring(r, 40_000);
    ring_write(r, R_ETHERTYPE, 32'h0000_1234);
    ring_write(r, R_NODES, 32'd5);
    ring_write(r, R_GUARD, 32'd2_000);
    ring_write(r, R_TIMEOUT_NORMAL, 32'd90_000);
    for (logic [15:0] offset = 16'h000; offset <= 16'h03C; offset += 4) ring_check(r, offset);
  end
  sync_registers();
  wait_system(model.rings[0].boundary(4));
  for (int unsigned r = 0; r < RINGS; r++) ring_write(r, R_CTRL, 32'h0);
  sync_registers();
  #150000.0;
  reg_read(16'h0400, value);
  check(value[1:0] == 2'b11, $sformatf("IRQ_STATUS %h, cycle causes of both rings expected", value));
  for (int unsigned r = 0; r < RINGS; r++) begin
    reg_read(16'(RING_WINDOW * (r + 1) + R_STATUS), value);
    check(value[1:0] == 2'b00, $sformatf("ring %0d RING_STATUS %h after it drained", r, value));
    reg_read(16'(RING_WINDOW * (r + 1) + R_INPUT_SWAPS), value);
    check(value >= 3, $sformatf("ring %0d completed %0d cycles, at least 3 expected", r, value));
  end

  // time snapshot never goes backward without a command
  test_time_monotonic(40);
endtask

// every statistics counter of both ports of ring r reads zero
task automatic port_statistics_zero(int unsigned r);
  for (logic [15:0] offset = 16'h100; offset <= 16'h168; offset += 4) begin
    logic [31:0] value;
    if (offset > 16'h128 && offset < 16'h140) continue;
    reg_read(16'(RING_WINDOW * (r + 1) + offset), value);
    check(value == 0, $sformatf("ring %0d statistics at +%03h read %0d after reset", r, offset, value));
  end
endtask

// one interrupt cause: its status bit, the pending bit and the pin
task automatic expect_cause(int unsigned bit_index, bit expected, string why);
  logic [31:0] value;
  sync_registers();
  reg_read(16'h0400, value);
  check(value[bit_index] === expected, $sformatf("IRQ_STATUS %h, cause %0d expected %0d after %s",
                                                value, bit_index, expected, why));
endtask

// each cause set by IRQ_FORCE whether enabled or not, seen in IRQ_PENDING
// and on irq only while enabled, and cleared by writing one; reserved bits
// neither set nor read
task automatic test_interrupt_causes();
  logic [31:0] value;
  reg_write(16'h0404, 32'h0);
  reg_write(16'h0400, 32'hFFFF_FFFF);
  sync_registers();
  for (int unsigned c = 0; c < 21; c++) begin
    reg_write(16'h0408, 32'h1 << c);
    sync_registers();
    reg_read(16'h0400, value);
    check(value[c] === 1'b1, $sformatf("IRQ_FORCE of cause %0d leaves IRQ_STATUS %h", c, value));
    reg_read(16'h040C, value);
    check(value === 32'h0, $sformatf("IRQ_PENDING %h with cause %0d forced and not enabled", value, c));
    repeat (3) @(posedge clk);
    check(irq === 1'b0, $sformatf("irq high with cause %0d forced and not enabled", c));
    reg_write(16'h0404, 32'h1 << c);
    reg_check(16'h0404);
    sync_registers();
    repeat (2) @(posedge clk);
    check(irq === 1'b1, $sformatf("irq low two cycles after cause %0d was enabled", c));
    reg_read(16'h040C, value);
    check(value[c] === 1'b1, $sformatf("IRQ_PENDING %h, cause %0d enabled and set", value, c));
    reg_write(16'h0400, 32'h1 << c);
    sync_registers();
    repeat (2) @(posedge clk);
    check(irq === 1'b0, $sformatf("irq high two cycles after cause %0d was cleared", c));
    reg_read(16'h0400, value);
    check(value[c] === 1'b0, $sformatf("IRQ_STATUS %h after a write of one to cause %0d", value, c));
    reg_write(16'h0404, 32'h0);
  end
  reg_write(16'h0408, 32'hFFE0_0000);
  sync_registers();
  reg_read(16'h0400, value);
  check(value === 32'h0, $sformatf("IRQ_STATUS %h after a force of reserved bits", value));
  reg_write(16'h0404, 32'hFFFF_FFFF);
  reg_check(16'h0404);
  reg_write(16'h0404, 32'h0);
  sync_registers();
endtask

// the error log filled by link falls of every port through PORT_ENABLE:
// 32 records kept in order with their times, two dropped and counted,
// then pops, an empty pop, the overflow clear and the flush
task automatic test_error_log();
  logic [31:0] value;
  logic [31:0] status;
  longint last_time;
  int unsigned ports[$];
  reg_write(16'h0514, 32'h3);
  reg_write(16'h0400, 32'hFFFF_FFFF);
  sync_registers();
  reg_read(16'h0014, status);
  check(status[3:0] === 4'hF, $sformatf("BDC_STATUS %h, every link up expected", status));
  for (int unsigned k = 0; k < 34; k++) begin
    int unsigned p;
    p = k % PORTS;
    reg_write(16'h0010, 32'hF & ~(32'h1 << p));
    sync_registers();
    repeat (8) @(posedge clk);
    reg_read(16'h0014, status);
    check(status[p] === 1'b0, $sformatf("BDC_STATUS %h with PORT_ENABLE of port %0d clear", status, p));
    reg_write(16'h0010, 32'hF);
    sync_registers();
    repeat (8) @(posedge clk);
    ports.push_back(p);
  end
  reg_read(16'h050C, value);
  check(value === 32'h0001_0020, $sformatf("ERR_COUNT %h after 34 records, 32 and OVERFLOW expected", value));
  reg_read(16'h0510, value);
  check(value === 32'd2, $sformatf("ERR_DROPPED %0d after 34 records into 32 places", value));
  reg_read(16'h0400, value);
  check(value[14:12] === 3'b111, $sformatf("IRQ_STATUS %h, LINK, ERROR and ERROR_OVERFLOW expected", value));
  last_time = -1;
  for (int unsigned k = 0; k < 32; k++) begin
    logic [31:0] low;
    logic [31:0] high;
    longint at;
    reg_read(16'h0500, value);
    reg_read(16'h0504, low);
    reg_read(16'h0508, high);
    at = longint'({high, low});
    check(value[31] === 1'b1 && value[7:0] === 8'h13 && value[9:8] === 2'(ports[k]) && value[25:16] === '0,
          $sformatf("record %0d reads %h, link down of port %0d expected", k, value, ports[k]));
    check(at >= last_time && at > 0, $sformatf("record %0d time %0d after %0d", k, at, last_time));
    last_time = at;
  end
  reg_read(16'h0500, value);
  check(value === 32'h0, $sformatf("ERR_POP of an empty log reads %h", value));
  reg_read(16'h0504, value);
  check(value === 32'(last_time), "ERR_TIME changed by a pop of an empty log");
  reg_read(16'h050C, value);
  check(value === 32'h0001_0000, $sformatf("ERR_COUNT %h when empty with OVERFLOW", value));
  reg_write(16'h0514, 32'h1);
  sync_registers();
  reg_read(16'h050C, value);
  check(value === 32'h0, $sformatf("ERR_COUNT %h after CLEAR_OVERFLOW", value));
  reg_read(16'h0510, value);
  check(value === 32'h0, $sformatf("ERR_DROPPED %0d after CLEAR_OVERFLOW", value));

  // three more records, then a flush
  for (int unsigned k = 0; k < 3; k++) begin
    reg_write(16'h0010, 32'hE);
    sync_registers();
    repeat (8) @(posedge clk);
    reg_write(16'h0010, 32'hF);
    sync_registers();
    repeat (8) @(posedge clk);
  end
  reg_read(16'h050C, value);
  check(value === 32'h3, $sformatf("ERR_COUNT %h after three records", value));
  reg_write(16'h0514, 32'h2);
  sync_registers();
  reg_read(16'h050C, value);
  check(value === 32'h0, $sformatf("ERR_COUNT %h after FLUSH", value));
  reg_read(16'h0500, value);
  check(value === 32'h0, $sformatf("ERR_POP %h after FLUSH", value));
  reg_write(16'h0400, 32'hFFFF_FFFF);
  sync_registers();
endtask

// groups whose units are not in every landing, checked against the
// specification all the same
task automatic test_regs_unbuilt();
  logic [31:0] value;
  reset_all();
  wait_ready();
  test_register_group(16'h0200, 16'h03FF);
  test_register_group(16'h0600, 16'h06FF);
  for (int unsigned r = 0; r < RINGS; r++) begin
    for (logic [15:0] offset = 16'h080; offset <= 16'h094; offset += 4) ring_check(r, offset);
    for (logic [15:0] offset = 16'h0C0; offset <= 16'h0D4; offset += 4) ring_check(r, offset);
    for (logic [15:0] offset = 16'h100; offset <= 16'h168; offset += 4) ring_check(r, offset);
    ring_check(r, R_DC_NODE_WINDOW);
  end

  // DMA refusals: base alignment, ring size, tail range, and the ring
  // settings while enabled
  reg_write(16'h0608, 32'h0000_0020);
  reg_write(16'h0610, 32'd0);
  reg_write(16'h0610, 32'd17);
  reg_write(16'h0610, 32'd3);
  reg_write(16'h0614, 32'd8);
  reg_write(16'h0614, 32'd7);
  reg_write(16'h0610, 32'd3);
  reg_check(16'h0614);
  reg_write(16'h0600, 32'h1);
  reg_write(16'h0608, 32'h0000_0040);
  reg_write(16'h060C, 32'h1);
  reg_write(16'h0610, 32'd5);
  reg_write(16'h0604, 32'h1);
  reg_write(16'h0600, 32'h2);
  for (logic [15:0] address = 16'h0600; address <= 16'h0630; address += 4) reg_check(address);
  reg_check(16'h0634);
  reg_write(16'h0634, 32'h0);

  // a rate written while the servo is enabled is refused
  reg_write(16'h0200, 32'h5);
  reg_write(16'h0124, 32'd100);
  reg_write(16'h0200, 32'h4);
  reg_write(16'h0124, 32'd100);
  reg_check(16'h0124);
  reg_write(16'h0124, 32'd0);

  // causes raised by the units themselves
  test_latch_cause();
  test_dma_causes();
endtask

// an enabled rising edge on each latch input records its time and raises
// the latch cause; a second edge while recorded sets MISSED; a write of
// one clears the record
task automatic test_latch_cause();
  logic [31:0] value;
  calibrate_time();
  for (int unsigned k = 0; k < PORTS; k++) begin
    longint edge_ns;
    longint recorded;
    logic [31:0] high;
    reg_write(16'h0400, 32'hFFFF_FFFF);
    reg_write(16'(16'h380 + 16'h20 * k), 32'h1);
    sync_registers();
    edge_ns = system_now();
    latch_in[k] = 1'b1;
    repeat (10) @(posedge clk);
    latch_in[k] = 1'b0;
    repeat (10) @(posedge clk);
    reg_read(16'(16'h384 + 16'h20 * k), value);
    check(value[3:0] === 4'b0001, $sformatf("LATCH_STATUS[%0d] %h after one rising edge", k, value));
    reg_read(16'(16'h388 + 16'h20 * k), value);
    reg_read(16'(16'h38C + 16'h20 * k), high);
    recorded = longint'({high, value});
    check(recorded >= edge_ns - 20 && recorded <= edge_ns + 40, $sformatf(
          "LATCH_RISE[%0d] %0d for an edge at about %0d ns", k, recorded, edge_ns));
    expect_cause(20, 1'b1, $sformatf("an edge on latch input %0d", k));
    latch_in[k] = 1'b1;
    repeat (10) @(posedge clk);
    latch_in[k] = 1'b0;
    repeat (10) @(posedge clk);
    reg_read(16'(16'h384 + 16'h20 * k), value);
    check(value[3:0] === 4'b0101, $sformatf("LATCH_STATUS[%0d] %h after a second rising edge", k, value));
    reg_write(16'(16'h384 + 16'h20 * k), 32'hF);
    sync_registers();
    reg_read(16'(16'h384 + 16'h20 * k), value);
    check(value[3:0] === 4'b0000, $sformatf("LATCH_STATUS[%0d] %h after its clear", k, value));
    reg_write(16'(16'h380 + 16'h20 * k), 32'h0);
  end
  reg_write(16'h0400, 32'hFFFF_FFFF);
  sync_registers();
endtask

// a malformed descriptor with its IRQ flag under HALT_ON_ERROR, the reset
// setting: DMA_DONE, DMA_ERROR and DMA_HALTED, each on irq when enabled
task automatic test_dma_causes();
  logic [31:0] value;
  longint unsigned entry;
  entry = 64'h0000_0000_8000_0000;
  for (int i = 0; i < 64; i++) u_memory.poke(entry + 64'(i), 8'h00);
  u_memory.poke(entry + 10, 8'h04);
  u_memory.check_dma_rules = 1'b1;
  reg_write(16'h0400, 32'hFFFF_FFFF);
  reg_write(16'h0608, entry[31:0]);
  reg_write(16'h060C, entry[63:32]);
  reg_write(16'h0610, 32'd2);
  reg_write(16'h0600, 32'h3);
  reg_write(16'h0614, 32'd1);
  sync_registers();
  #20000.0;
  value = {u_memory.peek(entry + 35), u_memory.peek(entry + 34), u_memory.peek(entry + 33),
           u_memory.peek(entry + 32)};
  check(value === 32'h0000_002B, $sformatf(
        "completion word %h of a malformed descriptor, DONE with ERROR and MALFORMED expected", value));
  reg_read(16'h0400, value);
  check(value[17:15] === 3'b111, $sformatf("IRQ_STATUS %h, DMA_DONE, DMA_ERROR and DMA_HALTED expected",
                                           value));
  reg_read(16'h0624, value);
  check(value[2:0] === 3'b110, $sformatf("DMA_STATUS %h, halted and idle expected", value));
  reg_read(16'h0500, value);
  check(value[31] === 1'b1 && value[7:0] === 8'h15 && value[25:16] === 10'd0, $sformatf(
        "record %h, malformed descriptor 0 expected", value));
  reg_read(16'h062C, value);
  check(value === 32'd1, $sformatf("DMA_FAILED %0d", value));
  reg_write(16'h0404, 32'h0003_8000);
  sync_registers();
  repeat (2) @(posedge clk);
  check(irq === 1'b1, "irq low with the DMA causes enabled");
  reg_write(16'h0604, 32'h1);
  reg_write(16'h0400, 32'h0003_8000);
  sync_registers();
  repeat (2) @(posedge clk);
  check(irq === 1'b0, "irq high after the DMA causes were cleared");
  reg_read(16'h0624, value);
  check(value[2:0] === 3'b101, $sformatf("DMA_STATUS %h after RESTART, running and idle expected", value));
  reg_write(16'h0404, 32'h0);
  reg_write(16'h0600, 32'h2);
  sync_registers();
  check(u_memory.errors == 0, $sformatf("%0d protocol errors at the DMA port", u_memory.errors));
endtask

// time read through the registers: each snapshot later than the one
// before, unless the step epoch has changed; one backward step on the way
task automatic test_time_monotonic(int unsigned reads);
  longint last;
  logic [7:0] last_epoch;
  last = -1;
  last_epoch = '0;
  for (int unsigned i = 0; i < reads; i++) begin
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] epoch;
    longint now;
    if (i == reads / 2) begin
      reg_write(16'h0118, -32'sd1_000_000);
      reg_write(16'h011C, 32'hFFFF_FFFF);
      reg_write(16'h0120, 32'h2);
    end
    reg_read(16'h0100, low);
    reg_read(16'h0104, high);
    reg_read(16'h010C, epoch);
    now = longint'({high, low});
    check(now > last || epoch[7:0] != last_epoch, $sformatf(
          "time read %0d after %0d in epoch %0d", now, last, epoch[7:0]));
    check(epoch[7:0] == (i > reads / 2 ? last_epoch : epoch[7:0]),
          "step epoch changed without a command");
    if (i == reads / 2)
      check(now < last && epoch[7:0] == last_epoch + 8'd1, "backward step not seen");
    last = now;
    last_epoch = epoch[7:0];
    repeat (1 + i % 7) @(posedge clk);
  end
endtask

// time read in the background while the rings run, never going backward
task automatic time_watcher(int unsigned r);
  longint last;
  last = -1;
  while (ring_active[r]) begin
    logic [31:0] low;
    logic [31:0] high;
    longint now;
    #5000.0;
    reg_read(16'h0100, low);
    reg_read(16'h0104, high);
    now = longint'({high, low});
    check(now > last, $sformatf("time read %0d after %0d with no step", now, last));
    last = now;
  end
endtask

// table of the cyclic tests: fast and slow classes, a minimum frame, a
// maximum frame and a frame per node group; inputs never overlap
task automatic table_mixed(int unsigned r, int unsigned fast_ns, int unsigned span);
  int unsigned n;
  int unsigned exchanged;
  int unsigned reached;
  n = node_count(r);
  exchanged = n * span <= 600 ? n * span : 600;
  reached = (exchanged + span - 1) / span;
  set_desc(r, 0, CMD_BC_RD, 32'h0008_0000, n, 0, 0, 0, 2);
  set_desc(r, 1, CMD_LOG_RW, 32'h0001_0000, 3 * reached, 0, exchanged, 16, exchanged);
  set_desc(r, 2, CMD_NOP, 32'h0, 0, 0, 0, 1300, 0);
  set_desc(r, 3, CMD_LOG_WR, 32'h0001_0000, n, 2000, 1480, 1310, 0);
  set_desc(r, 4, CMD_CFG_RD, 32'h0000_0101, 1, 0, 0, 1320, 8);
  set_desc(r, 5, CMD_POS_RW, 32'h1000_0002, 3, 4000, 4, 1340, 4);
  set_slot(r, 0, 0, 0, 1);
  set_slot(r, 1, 2_000, 1, 1);
  set_slot(r, 2, longint'(fast_ns) - 6_250, 4, 2);
  set_slot(r, 3, longint'(fast_ns) - 5_000, 2, 1);
  set_slot(r, 4, longint'(fast_ns) + 12_500, 3, 1, CLASS_SLOW);
  commit_table(r, 1'b0);
endtask

// run the rings in use until each has completed its last cycle, stopping
// each between two cycles where no build request is near, then let them drain
bit ring_used[RINGS] = '{1'b1, 1'b1};
bit wait_complete = 1'b1;

task automatic run_rings(longint unsigned last[RINGS], int unsigned span[RINGS]);
  bit done;
  int unsigned order[RINGS];
  for (int unsigned r = 0; r < RINGS; r++) if (ring_used[r]) start_scoreboard(r, last[r], span[r]);
  order = '{0, 1};
  if (ring_used[0] && ring_used[1] && model.rings[1].swap_point(
          last[1] + 1
      ) < model.rings[0].swap_point(
          last[0] + 1
      ))
    order = '{1, 0};
  foreach (order[i]) begin
    if (!ring_used[order[i]]) continue;
    wait_system(model.rings[order[i]].swap_point(last[order[i]] + 1) - 1_500);
    ring_write(order[i], R_CTRL, 32'h0);
    sync_registers();
  end
  done = !wait_complete;
  while (!done) begin
    #2000.0;
    done = 1'b1;
    for (int unsigned r = 0; r < RINGS; r++)
    if (ring_used[r] && complete_next[r] <= last[r]) done = 1'b0;
  end
  #20000.0;
  for (int unsigned r = 0; r < RINGS; r++) ring_active[r] = 1'b0;
endtask

task automatic summary();
  for (int unsigned r = 0; r < RINGS; r++) begin
    $display(
        "ring %0d: %0d frames on the wire, %0d returned, %0d lost, %0d not launched, %0d cycles completed, %0d images checked",
        r, frames_seen[r], frames_returned[r], frames_lost[r], frames_missing[r],
        cycles_completed[r], cycles_checked[r]);
  end
endtask

// transmit side only: frames and their launch times on both rings
task automatic test_tx();
  longint unsigned last[RINGS];
  int unsigned span[RINGS];
  reset_all();
  build_ring(0, 8, 16);
  build_ring(1, 256, 4);
  wait_ready();
  calibrate_time();
  check_images = 1'b0;
  set_ring(0, 50_000, 4, 12_000, 300_000);
  set_ring(1, 31_250, 2, 12_000, 450_000);
  table_mixed(0, 50_000, 16);
  table_mixed(1, 31_250, 4);
  start_ring(0);
  start_ring(1);
  last = '{7, 11};
  span = '{0, 0};
  run_rings(last, span);
  summary();
  check(frames_seen[0] > 0 && frames_seen[1] > 0, "no frame on the wire");
  report_launch(4.1);
endtask

// after the rings have drained: swap counts and visible cycle against the
// model, and the interrupt causes that the run must have raised
task automatic check_after_drain(bit frame_errors);
  logic [31:0] causes;
  for (int unsigned r = 0; r < RINGS; r++) begin
    if (!ring_used[r]) continue;
    check_ring_counter(r, R_INPUT_SWAPS, int'(model.rings[r].swaps), "RING_INPUT_SWAPS");
    check_ring_counter(r, R_INPUT_CYCLE, int'(complete_next[r]) - 1, "RING_INPUT_CYCLE");
  end
  reg_read(16'h0400, causes);
  for (int unsigned r = 0; r < RINGS; r++) begin
    if (!ring_used[r]) continue;
    check(causes[r] === 1'b1, $sformatf("IRQ_STATUS %h lacks the cycle cause of ring %0d", causes, r
          ));
    check(causes[2+r] === (frame_errors || frames_disabled[r] > 0), $sformatf(
          "IRQ_STATUS %h, frame error cause of ring %0d", causes, r));
  end
  check(causes[13] === frame_errors, $sformatf("IRQ_STATUS %h, error cause", causes));
endtask

// cyclic exchange with outputs and inputs through the image port
task automatic test_cyclic();
  longint unsigned last[RINGS];
  int unsigned span[RINGS];
  bdc_model_random random;
  reset_all();
  build_ring(0, 8, 16);
  build_ring(1, 256, 4);
  wait_ready();
  calibrate_time();
  random = new(run_seed, 60);
  for (int unsigned r = 0; r < RINGS; r++) begin
    bytes_t outputs;
    outputs = {};
    repeat (3600) outputs.push_back(8'(random.next()));
    image_write(r, 0, outputs);
    ring_write(r, R_OUTPUT_COMMIT, 32'h1);
  end
  set_ring(0, 50_000, 4, 12_000, 300_000);
  set_ring(1, 31_250, 2, 12_000, 450_000);
  table_mixed(0, 50_000, 16);
  table_mixed(1, 31_250, 4);
  start_ring(0);
  start_ring(1);
  last = '{11, 13};
  span = '{1360, 1360};
  fork
    begin
      #1000.0;
      time_watcher(0);
    end
  join_none
  run_rings(last, span);
  summary();
  for (int unsigned r = 0; r < RINGS; r++) begin
    check(cycles_checked[r] >= 3, $sformatf(
          "ring %0d: only %0d cycles checked through the image port", r, cycles_checked[r]));
  end
  check_after_drain(1'b0);
  drain_errors();
  compare_errors();
  report_launch(4.1);
endtask

// launch accuracy: one slot for each residue of the offset modulo 8 ns
task automatic test_launch();
  longint unsigned last[RINGS];
  int unsigned span[RINGS];
  reset_all();
  build_ring(0, 4, 16);
  build_ring(1, 4, 16);
  wait_ready();
  calibrate_time();
  check_images = 1'b0;
  for (int unsigned r = 0; r < RINGS; r++) begin
    set_ring(r, 40_000 + 1_000 * r, 1, 12_000, 200_000);
    for (int unsigned d = 0; d < 33; d++) set_desc(r, d, CMD_NOP, 32'h0, 0, 0, 0, 0, 0);
    set_slot(r, 0, 0, 0, 1);
    for (int unsigned s = 1; s < 33; s++) begin
      set_slot(r, s, longint'(1_000 * s) + longint'(s) % 8 + longint'(3 * r), s, 1);
    end
    commit_table(r, 1'b0);
    start_ring(r);
  end
  last = '{5, 5};
  span = '{0, 0};
  run_rings(last, span);
  summary();
  report_launch(4.1);
endtask

// one small ring with a table of three frames; span is the input area used
task automatic small_ring(int unsigned r, int unsigned nodes, int unsigned fast_ns,
                          int unsigned timeout_ns, int unsigned short_wkc = 0,
                          bit detect_off = 1'b0);
  set_ring(r, fast_ns, 1, 12_000, timeout_ns);
  set_desc(r, 0, CMD_BC_RD, 32'h0008_0000, nodes, 0, 0, 0, 2);
  set_desc(r, 1, CMD_LOG_RW, 32'h0001_0000, 3 * nodes, 0, 16 * nodes, 16, 16 * nodes);
  set_desc(r, 2, CMD_LOG_RD, 32'h0001_0000, nodes + short_wkc, 0, 0, 400, 16 * nodes);
  set_slot(r, 0, 0, 0, 1);
  set_slot(r, 1, 3_000, 1, 1);
  set_slot(r, 2, 10_000, 2, 1);
  commit_table(r, 1'b0);
  if (detect_off) detection_off(r);
endtask

task automatic check_ring_counter(int unsigned r, logic [15:0] offset, int unsigned expected,
                                  string what);
  logic [31:0] value;
  reg_read(16'(RING_WINDOW * (r + 1) + offset), value);
  check(value == expected, $sformatf("ring %0d %s reads %0d, expected %0d", r, what, value, expected
        ));
endtask

// returns with a bad FCS, a wrong tag, a stale generation, a wrong length,
// a lost copy and a WKC shortfall in every cycle
task automatic test_returns();
  longint unsigned last[RINGS];
  int unsigned span[RINGS];
  reset_all();
  build_ring(0, 8, 16);
  wait_ready();
  calibrate_time();
  small_ring(0, 8, 40_000, 200_000, 1, 1'b1);
  hooks[0].plan[2][1] = FAULT_BAD_FCS;
  hooks[0].plan[3][1] = FAULT_WRONG_TAG;
  hooks[0].plan[4][1] = FAULT_STALE_GEN;
  hooks[0].plan[5][1] = FAULT_LENGTH;
  hooks[0].plan[6][0] = FAULT_DROP;
  start_ring(0);
  ring_used = '{1'b1, 1'b0};
  last = '{8, 0};
  span = '{560, 0};
  run_rings(last, span);
  summary();
  check_after_drain(1'b1);
  drain_errors();
  compare_errors();
  check_ring_counter(0, R_FRAMES_LOST, 5, "RING_FRAMES_LOST");
  check_ring_counter(0, R_DROPPED, 2, "RING_DROPPED");
  check(cycles_checked[0] >= 4, $sformatf("only %0d cycles checked", cycles_checked[0]));
endtask

// whole cycles lost on the 256-node ring, found by timeout
task automatic test_lost();
  longint unsigned last[RINGS];
  int unsigned span[RINGS];
  reset_all();
  build_ring(1, 256, 4);
  wait_ready();
  calibrate_time();
  set_ring(1, 31_250, 2, 12_000, 450_000);
  table_mixed(1, 31_250, 4);
  detection_off(1);
  for (int unsigned s = 0; s < 5; s++) hooks[1].plan[3][s] = FAULT_DROP;
  hooks[1].plan[6][1] = FAULT_DROP;
  start_ring(1);
  ring_used = '{1'b0, 1'b1};
  last = '{0, 11};
  span = '{0, 1360};
  run_rings(last, span);
  summary();
  drain_errors();
  compare_errors();
  check_ring_counter(1, R_FRAMES_LOST, frames_lost[1], "RING_FRAMES_LOST");
  check(frames_lost[1] == 6, $sformatf("%0d frames lost, expected 6", frames_lost[1]));
  check(cycles_checked[1] >= 3, $sformatf("only %0d cycles checked", cycles_checked[1]));
endtask

// a full free list: no copy returns, so after 1,008 cyclic frames no tag is
// left and every further frame is not launched and logged. The timeout is
// above its 500 us limit on purpose, because within it a ring launches at most
// 774 frames per timeout and cannot empty the free list.
task automatic test_tags_full();
  longint unsigned last[RINGS];
  int unsigned span[RINGS];
  logic [31:0] value;
  reset_all();
  build_ring(0, 2, 16);
  wait_ready();
  calibrate_time();
  check_images = 1'b0;
  set_ring(0, 45_000, 1, 12_000, 3_000_000);
  for (int unsigned d = 0; d < SLOTS - 1; d++) set_desc(0, d, CMD_NOP, 32'h0, 0, 0, 0, 0, 0);
  set_slot(0, 0, 0, 0, 1);
  for (int unsigned s = 1; s < SLOTS - 1; s++) set_slot(0, s, longint'(680 * s), s, 1);
  commit_table(0, 1'b0);
  detection_off(0);
  hooks[0].all_faults = FAULT_DROP;
  allow_missing[0] = 1'b1;
  start_ring(0);
  ring_used = '{1'b1, 1'b0};
  wait_complete = 1'b0;
  last = '{17, 0};
  span = '{0, 0};
  run_rings(last, span);
  summary();
  check(frames_seen[0] == CYCLIC_TAGS, $sformatf(
        "%0d frames launched, expected %0d", frames_seen[0], CYCLIC_TAGS));
  check(frames_missing[0] == 18 * 63 - CYCLIC_TAGS, $sformatf(
        "%0d frames not launched", frames_missing[0]));
  reg_read(16'h050C, value);
  check(value == 32'h0001_0020, $sformatf("ERR_COUNT reads %h", value));
  reg_read(16'h0510, value);
  check(value == 18 * 63 - CYCLIC_TAGS - 32, $sformatf("ERR_DROPPED reads %0d", value));
  for (int unsigned i = 0; i < 32; i++) begin
    reg_read(16'h0500, value);
    check(value[31] && value[7:0] == 8'h0E && value[9:8] == 2'd0, $sformatf(
          "record %0d reads %h, expected tags exhausted on port 0", i, value));
  end
  check_ring_counter(0, R_NOT_LAUNCHED, frames_missing[0], "RING_NOT_LAUNCHED");
endtask

// a held cycle keeps later returns in the receive buffer of S: below its
// 64 KiB all are kept (C4), above it copies are dropped and flagged. The
// overflowing run sets a timeout above its 500 us limit on purpose, because
// within it a buffer receives at most 62.5 KB while a cycle is held.
task automatic test_backlog(bit overflow);
  longint unsigned last[RINGS];
  int unsigned span[RINGS];
  logic [31:0] value;
  reset_all();
  build_ring(0, 8, 16);
  wait_ready();
  calibrate_time();
  set_ring(0, 50_000, 1, 12_000, overflow ? 1_000_000 : 500_000);
  set_desc(0, 0, CMD_BC_RD, 32'h0008_0000, 8, 0, 0, 0, 2);
  set_slot(0, 0, 0, 0, 1);
  for (int unsigned k = 1; k < 4; k++) begin
    set_desc(0, k, CMD_LOG_RD, 32'h0001_0000, 8, 0, 0, 16 + 1402 * (k - 1), 1400);
    set_slot(0, k, 3_000 + 13_000 * (longint'(k) - 1), k, 1);
  end
  commit_table(0, 1'b0);
  detection_off(0);
  hooks[0].plan[2][1] = FAULT_DROP;
  start_ring(0);
  ring_used = '{1'b1, 1'b0};
  check_images = !overflow;
  last = overflow ? '{44, 0} : '{20, 0};
  span = overflow ? '{0, 0} : '{4224, 0};

  // RING_FRAMES_LOST counts frames as they retire, up to a timeout after
  // the drop of their copy, so the overflowing run keeps the log from
  // filling and reads the counter once the ring has drained
  if (overflow) begin
    fork
      while (ring_active[0]) begin
        #20000.0;
        drain_errors();
      end
    join_none
  end
  run_rings(last, span);
  summary();
  if (overflow) begin
    logic [31:0] status;
    status = 32'h2;
    for (int i = 0; i < 150 && status[1]; i++) begin
      #10000.0;
      reg_read(16'(RING_WINDOW + R_STATUS), status);
    end
    check(status[1] == 1'b0, $sformatf("ring 0 still draining 1.5 ms after it was disabled, RING_STATUS %h",
                                       status));
  end
  drain_errors();
  if (!overflow) begin
    compare_errors();
    check(cycles_checked[0] >= 2, $sformatf("only %0d cycles checked", cycles_checked[0]));
  end else begin
    int unsigned full;
    full = 0;
    foreach (logged_errors[i]) begin
      if (logged_errors[i].code == 8'h06 && logged_errors[i].port == 1) full++;
    end
    check(full > 0, "no copy was dropped for a full receive buffer");
    check_ring_counter(0, R_FRAMES_LOST, 1 + full, "RING_FRAMES_LOST");
    reg_read(16'h0510, value);
    check(value == 0, $sformatf("ERR_DROPPED %0d, so the log lost records that the count needs", value));
  end
endtask

// one copy lost with the broken-mode timeout far longer than the normal
// one: its cycle completes at the normal deadline, and tags keep flowing
task automatic test_r4();
  longint unsigned last[RINGS];
  int unsigned span[RINGS];
  reset_all();
  build_ring(0, 8, 16);
  wait_ready();
  calibrate_time();
  small_ring(0, 8, 40_000, 150_000, 0, 1'b1);
  ring_write(0, R_TIMEOUT_BROKEN, 32'd500_000);
  hooks[0].plan[1][1] = FAULT_DROP;
  hooks[0].plan[2][2] = FAULT_DROP;
  start_ring(0);
  ring_used = '{1'b1, 1'b0};
  last = '{14, 0};
  span = '{560, 0};
  run_rings(last, span);
  summary();
  drain_errors();
  compare_errors();
  check(cycles_checked[0] >= 4, $sformatf("only %0d cycles checked", cycles_checked[0]));
endtask

// the input copy after each swap races the first return of the next cycle:
// a one-node ring returns slot 0 within microseconds while the copy of
// 16 KiB of inputs written in the cycle before is still running
task automatic test_r7();
  longint unsigned last[RINGS];
  int unsigned span[RINGS];
  reset_all();
  build_ring(0, 1, 4096);
  u_ring0.set_cable(0, 20.0, 0.0);
  u_ring0.set_cable(1, 20.0, 0.0);
  wait_ready();
  calibrate_time();
  set_ring(0, 200_000, 1, 20_000, 150_000);
  set_desc(0, 0, CMD_LOG_RD, 32'h0001_0000, 1, 0, 0, 0, 8);
  set_desc(0, 1, CMD_LOG_RD, 32'h0001_0008, 1, 0, 0, 16_360, 8);
  set_desc(0, 2, CMD_LOG_WR, 32'h0001_0000, 1, 0, 1400, 16_370, 0);
  set_slot(0, 0, 0, 0, 2);
  set_slot(0, 1, 2_000, 2, 1);
  for (int unsigned k = 2; k < 13; k++) begin
    set_desc(0, k + 1, CMD_LOG_RD, 32'h0001_0000, 1, 0, 0, 16 + 1402 * (k - 2), 1400);
    set_slot(0, k, k == 12 ? 185_000 : 40_000 + 13_000 * (longint'(k) - 2), k + 1, 1);
  end
  commit_table(0, 1'b0);
  start_ring(0);
  ring_used = '{1'b1, 1'b0};
  last = '{8, 0};
  span = '{16_384, 0};
  fork
    output_writer(0, 0, 1400);
  join_none
  run_rings(last, span);
  summary();
  check(cycles_checked[0] >= 5, $sformatf("only %0d cycles checked", cycles_checked[0]));
endtask

// a short ring returns slot 0 long before the last slot launches: the
// cycle must stay open until the last slot has returned
task automatic test_r8();
  longint unsigned last[RINGS];
  int unsigned span[RINGS];
  reset_all();
  build_ring(0, 1, 64);
  wait_ready();
  calibrate_time();
  set_ring(0, 100_000, 1, 12_000, 80_000);
  set_desc(0, 0, CMD_LOG_RW, 32'h0001_0000, 3, 0, 32, 0, 32);
  set_desc(0, 1, CMD_LOG_RW, 32'h0001_0020, 3, 32, 32, 64, 32);
  set_slot(0, 0, 0, 0, 1);
  set_slot(0, 1, 95_000, 1, 1);
  commit_table(0, 1'b0);
  start_ring(0);
  ring_used = '{1'b1, 1'b0};
  last = '{9, 0};
  span = '{112, 0};
  fork
    output_writer(0, 0, 64);
  join_none
  run_rings(last, span);
  summary();
  check(cycles_checked[0] >= 5, $sformatf("only %0d cycles checked", cycles_checked[0]));
endtask

// outputs written over several swap points without a commit are never
// sent in part; a commit sends them all in the next cycle
task automatic test_c2();
  longint unsigned last[RINGS];
  int unsigned span[RINGS];
  bdc_model_random random;
  reset_all();
  build_ring(0, 8, 16);
  wait_ready();
  calibrate_time();
  random = new(run_seed, 61);
  small_ring(0, 8, 40_000, 200_000);
  start_ring(0);
  ring_used = '{1'b1, 1'b0};
  last = '{14, 0};
  span = '{560, 0};
  fork
    begin
      bdc_ref_ring ring;
      ring = model.rings[0];
      for (longint unsigned n = 1; n < 12; n++) begin
        bytes_t part;
        wait_system(ring.swap_point(n) + 2_000);
        part = {};
        repeat (16) part.push_back(8'(random.next()));
        image_write(0, 16 * int'(n % 8), part);
        if (n % 4 == 0) begin
          ring_write(0, R_OUTPUT_COMMIT, 32'h1);
          sync_registers();
          commit_done_ns[0] = system_now() + 200;
        end
      end
    end
  join_none
  run_rings(last, span);
  summary();
  check(cycles_checked[0] >= 5, $sformatf("only %0d cycles checked", cycles_checked[0]));
endtask

// each reset alone in mid-traffic, and an access in the first cycle after
task automatic receive_reset(int unsigned p, longint at_ns);
  logic [31:0] value;
  wait_system(at_ns);
  gmii_rx_rst_n[p] = 1'b0;
  #3000.0;
  gmii_rx_rst_n[p] = 1'b1;
  @(posedge clk);
  reg_read(16'h0014, value);
  check(value[4+p] === 1'b0, $sformatf(
        "RX_READY of port %0d set in the first cycle after its reset", p));
  check(value[p] === 1'b1, $sformatf("LINK of port %0d changed by its receive reset", p));
  #2100.0;
  reg_read(16'h0014, value);
  check(value[4+p] === 1'b1, $sformatf("RX_READY of port %0d clear 2.1 us after its reset", p));
endtask

task automatic test_resets();
  longint unsigned last[RINGS];
  int unsigned span[RINGS];
  logic [31:0] value;
  bit framed;
  logic [PORTS-1:0] in_progress;
  int unsigned cut_before[PORTS];
  int unsigned cut_after[PORTS];
  reset_all();
  build_ring(0, 8, 16);
  build_ring(1, 8, 16);
  wait_ready();
  calibrate_time();
  check_images = 1'b0;
  u_axil.stall_percent = 0;
  for (int unsigned r = 0; r < RINGS; r++) begin
    small_ring(r, 8, 40_000, 200_000);
    allow_missing[r] = 1'b1;
    start_ring(r);
  end
  wait_complete = 1'b0;
  last = '{14, 14};
  span = '{0, 0};
  fork
    run_rings(last, span);
  join_none

  // transmit reset across the launch of slot 1 of cycle 3
  wait_system(model.rings[0].boundary(3) + 2_500);
  in_progress = gmii_tx_en;
  cut_before = '{u_ring0.u_phy_p.frames_cut_by_reset, u_ring0.u_phy_s.frames_cut_by_reset,
                 u_ring1.u_phy_p.frames_cut_by_reset, u_ring1.u_phy_s.frames_cut_by_reset};
  u_ring0.u_phy_p.note_tx_reset($realtime);
  u_ring0.u_phy_s.note_tx_reset($realtime);
  u_ring1.u_phy_p.note_tx_reset($realtime);
  u_ring1.u_phy_s.note_tx_reset($realtime);
  gmii_tx_rst_n = 1'b0;
  #1000.0;
  gmii_tx_rst_n = 1'b1;
  @(posedge clk);
  reg_read(16'h0014, value);
  check(value[8] === 1'b0, "TX_READY set in the first cycle after the transmit reset");
  #2100.0;
  reg_read(16'h0014, value);
  check(value[8] === 1'b1, "TX_READY clear 2.1 us after the transmit reset");

  // every port sending at the reset loses exactly that frame
  cut_after = '{u_ring0.u_phy_p.frames_cut_by_reset, u_ring0.u_phy_s.frames_cut_by_reset,
                u_ring1.u_phy_p.frames_cut_by_reset, u_ring1.u_phy_s.frames_cut_by_reset};
  for (int unsigned p = 0; p < PORTS; p++)
    check(cut_after[p] - cut_before[p] == int'(in_progress[p] === 1'b1), $sformatf(
          "port %0d: %0d frames cut by the transmit reset, %0d in progress at it", p,
          cut_after[p] - cut_before[p], in_progress[p] === 1'b1));

  // each receiver alone, S across the return of slot 1, P with nothing on it
  receive_reset(1, model.rings[0].boundary(5) + 3_500);
  receive_reset(3, model.rings[1].boundary(7) + 3_500);
  receive_reset(0, model.rings[0].boundary(9) + 1_000);
  receive_reset(2, model.rings[1].boundary(10) + 1_000);

  // core reset in mid-frame: readies low, transmitters idle, then an access
  // in the first cycle after the reset
  framed = 1'b0;
  for (int unsigned i = 0; i < 100_000 && !framed; i++) begin
    @(posedge gmii_tx_clk);
    framed = gmii_tx_en[0] === 1'b1;
  end
  check(framed, "no frame on port 0 to reset the core in");
  #200.0;
  rst_n = 1'b0;
  repeat (3) @(posedge clk);
  check(
      s_axil_awready === 1'b0 && s_axil_arready === 1'b0 && s_axi_awready === 1'b0
        && s_axi_arready === 1'b0,
      "a ready is high in core reset");
  repeat (40) @(posedge clk);
  check(gmii_tx_en === '0, "a transmitter is not idle in core reset");
  for (int unsigned r = 0; r < RINGS; r++) ring_active[r] = 1'b0;
  rst_n = 1'b1;
  model.reset();
  reg_check(16'h0000);
  reg_check(16'h0018);
  ring_check(0, R_CTRL);
  ring_check(1, R_CTRL);
  repeat (2000) @(posedge clk);
  check(gmii_tx_en === '0, "a frame was sent after the core reset with no ring enabled");
endtask

// random tables, node counts and outputs, with AXI back-pressure
task automatic test_random();
  longint unsigned last[RINGS];
  int unsigned span[RINGS];
  bdc_model_random random;
  reset_all();
  random = new(run_seed, 62);
  u_axil.ready_percent = 20 + random.below(80);
  u_axil.stall_percent = random.below(60);
  u_image.ready_percent = 20 + random.below(80);
  u_image.stall_percent = random.below(60);
  build_ring(0, 1 + random.below(16), 16);
  build_ring(1, 16 + random.below(200), 4);
  wait_ready();
  calibrate_time();
  for (int unsigned r = 0; r < RINGS; r++) begin
    int unsigned slots;
    int unsigned fast;
    longint offset;
    int unsigned in_offset;
    fast = 50_000 + 10_000 * random.below(3);
    set_ring(r, fast, 1 + random.below(3), 12_000, 450_000);
    slots = 2 + random.below(8);
    offset = 0;
    in_offset = 0;
    for (int unsigned s = 0; s < slots; s++) begin
      int unsigned length;
      length = 1 + random.below(200);
      case (random.below(
          3
      ))
        0: set_desc(r, s, CMD_BC_RD, 32'h0008_0000, node_count(r), 0, 0, in_offset, 2);
        1: set_desc(r, s, CMD_LOG_RD, 32'h0001_0000, 1, 0, 0, in_offset, length);
        default: set_desc(r, s, CMD_LOG_RW, 32'h0001_0000, 1, 64 * s, length, in_offset, length);
      endcase
      in_offset += 4 + length;
      set_slot(r, s, offset, s, 1);
      offset += 4_000 + longint'(random.below(1_000));
    end
    commit_table(r, 1'b0);
    start_ring(r);
  end
  last = '{9, 9};
  span = '{2048, 2048};
  fork
    output_writer(0, 0, 1024, 2);
    output_writer(1, 0, 1024, 3);
    begin
      #1000.0;
      time_watcher(0);
    end
  join_none
  run_rings(last, span);
  summary();
  drain_errors();
  for (int unsigned r = 0; r < RINGS; r++) begin
    check(cycles_checked[r] >= 3, $sformatf(
          "ring %0d: only %0d cycles checked", r, cycles_checked[r]));
  end
  report_launch(4.1);
endtask

// the model's frames against frames built by the node models' own encoder
// from the same table and outputs, with no block involved
task automatic test_ref_self();
  bdc_model_random random;
  bdc_ref_ring ring;
  reset_all();
  random = new(run_seed, 63);
  ring   = model.rings[0];
  for (int unsigned trial = 0; trial < 20; trial++) begin
    bdc_ref_frame list  [$];
    int unsigned  count;
    ring.reset();
    ring.fast_ns = 100_000;
    ring.start_ns = 64'(random.below(1_000_000));
    ring.source_mac = {16'h0200, 32'(random.next())};
    ring.destination_mac = {16'(random.next()), 32'(random.next())};
    ring.ethertype = 16'(random.next());
    foreach (ring.output_latest[i]) ring.output_latest[i] = 8'(random.next());
    void'(ring.write(R_OUTPUT_COMMIT, 32'h1));
    count = random.below(6);
    for (int unsigned k = 0; k < count; k++) begin
      bdc_desc_t desc;
      desc = '0;
      desc.command = bdc_cmd_e'(random.below(13));
      desc.address = 32'(random.next());
      desc.out_offset = 14'(random.below(8000));
      desc.in_offset = 14'(random.below(8000));
      if (!(desc.command inside {CMD_POS_RD, CMD_CFG_RD, CMD_BC_RD, CMD_LOG_RD}))
        desc.out_len = 11'(random.below(200));
      if (!(desc.command inside {CMD_NOP, CMD_POS_WR, CMD_CFG_WR, CMD_BC_WR, CMD_LOG_WR}))
        desc.in_len = 11'(random.below(200));
      ring.descs[1][k] = desc;
    end
    ring.slots[1][0] = '{
        valid: 1'b1,
        cycle_class: CLASS_FAST,
        offset_ns: 32'd0,
        first_desc: 9'd0,
        desc_count: 10'(count)
    };
    check(ring.commit_table() == RESP_OKAY && !ring.table_rejected, $sformatf(
          "trial %0d table rejected", trial));
    ring.table_copied();
    ring.start(longint'(ring.start_ns) - 200_000);
    ring.predict_cycle(longint'(trial), 1'b1, list);
    check(list.size() == 1, "one frame per cycle");
    if (list.size() == 1) begin
      bdc_model_header_t header;
      bdc_model_datagram datagrams[$];
      bdc_model_frame built;
      string difference;
      header = '{default: '0};
      header.destination = ring.destination_mac;
      header.source = ring.source_mac;
      header.ethertype = ring.ethertype;
      header.cyclic = 1'b1;
      header.cycle = 16'(trial);
      for (int unsigned k = 0; k < count; k++) begin
        bdc_model_datagram datagram;
        bdc_desc_t desc;
        desc = ring.descs[0][k];
        datagram = new(desc.command, desc.address, int'(desc.in_len));
        for (int unsigned i = 0; i < int'(desc.out_len); i++) begin
          datagram.out_data.push_back(ring.output_latest[int'(desc.out_offset)+i]);
        end
        datagrams.push_back(datagram);
      end
      built = build_frame(header, datagrams);
      difference = list[0].compare(built.data);
      check(difference == "", $sformatf("trial %0d: %s", trial, difference));
      check(list[0].launch_ns == longint'(ring.start_ns) + 100_000 * longint'(trial), $sformatf(
            "trial %0d launch %0d", trial, list[0].launch_ns));
    end
  end
  check(ring.compute_gap(ring.active) == 32'(100_000 - wire_ns(ring.slot_length(ring.active, 0))),
        "gap of slot 0 alone");
endtask

`include "bdc_tb_tests_red.svh"
`include "bdc_tb_tests_red2.svh"
`include "bdc_tb_tests_red3.svh"
`include "bdc_tb_tests_dma.svh"
`include "bdc_tb_tests_dc.svh"
`include "bdc_tb_tests_top.svh"
`include "bdc_tb_tests_step.svh"
`include "bdc_tb_tests_heal.svh"
`include "bdc_tb_tests_pieces.svh"
`include "bdc_tb_tests_due.svh"
`include "bdc_tb_tests_defects_b.svh"
`include "bdc_tb_tests_defects_a.svh"
`include "bdc_tb_tests_disable.svh"
`include "bdc_tb_tests_reset_phase.svh"
`include "bdc_tb_tests_far_step.svh"
`include "bdc_tb_tests_step_lost.svh"
`include "bdc_tb_tests_step_gate.svh"

`BDC_TB_TEST("regs", test_regs())
`BDC_TB_TEST("ref_self", test_ref_self())
`BDC_TB_TEST("regs_unbuilt", test_regs_unbuilt())
`BDC_TB_TEST("tx", test_tx())
`BDC_TB_TEST("cyclic", test_cyclic())
`BDC_TB_TEST("launch", test_launch())
`BDC_TB_TEST("returns", test_returns())
`BDC_TB_TEST("lost", test_lost())
`BDC_TB_TEST("tags_full", test_tags_full())
`BDC_TB_TEST("c4", test_backlog(1'b0))
`BDC_TB_TEST("rx_full", test_backlog(1'b1))
`BDC_TB_TEST("r4", test_r4())
`BDC_TB_TEST("r7", test_r7())
`BDC_TB_TEST("r8", test_r8())
`BDC_TB_TEST("c2", test_c2())
`BDC_TB_TEST("resets", test_resets())
`BDC_TB_TEST("random", test_random())
