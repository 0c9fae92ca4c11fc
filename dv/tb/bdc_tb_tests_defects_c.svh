// breaks and returns at the pins: the position after a cut last frame, a
// bad FCS on an intact ring, and healing into reversed mode and back

// spare time on top of a bound for the 2 us poll of RED_STATUS and its read
localparam real DefectPollSlack = 2_500.0;

// a return hook that damages the FCS of the S return of one launch, found
// by the SFD of its launch; every other return goes to the usual hook
class defect_fcs_hook extends bdc_tb_return_hook;

  real         launch_sfd = -1.0;
  int          port_wanted = 1;
  int unsigned hits;

  function new(int unsigned ring_index, int unsigned seed_value);
    super.new(ring_index, seed_value);
  endfunction

  virtual function bit alter(bdc_model_frame frame, int port);
    if (launch_sfd > 0.0 && port == port_wanted && frame.cyclic() && frame.sfd_time > launch_sfd - 20.0
        && frame.sfd_time < launch_sfd + 20.0) begin
      frame.inject = INJECT_BAD_FCS;
      hits++;
      return 1'b1;
    end
    return super.alter(frame, port);
  endfunction

endclass

defect_fcs_hook defect_hooks[RINGS];

function automatic void defect_hooks_install();
  for (int unsigned r = 0; r < RINGS; r++) begin
    defect_hooks[r] = new(r, run_seed);
    hooks[r] = defect_hooks[r];
    if (r == 0) u_ring0.return_hook = defect_hooks[r];
    else u_ring1.return_hook = defect_hooks[r];
  end
endfunction

// the first reading at or after an instant, or -1
function automatic int defect_reading_from(int unsigned r, real since);
  foreach (red_readings[r][i]) if (red_readings[r][i].at >= since) return i;
  return -1;
endfunction

function automatic void defect_readings(int unsigned r);
  foreach (red_readings[r][i])
    $display("ring %0d: RED_STATUS %h from %0d ns", r, red_readings[r][i].value,
             longint'(red_readings[r][i].at + clock_offset));
endfunction

task automatic defect_counter(int unsigned r, logic [15:0] offset, output logic [31:0] value);
  reg_read(16'(RING_WINDOW * (r + 1) + offset), value);
endtask

// item 9: segment 2 of a four-node ring breaks while the last frame of a
// cycle crosses it, with a broken-mode timeout of 300 us; the position must
// be read within two cycles of the break
task automatic test_d09_position_late();
  bdc_ref_ring ring;
  longint unsigned cycle;
  longint last_offset;
  real reach;
  real delay;
  red_start(4, 31_250, 31_250, 1'b0);
  for (int unsigned r = 0; r < RINGS; r++) ring_write(r, R_TIMEOUT_BROKEN, 300_000);
  sync_registers();
  ring = model.rings[0];
  cycle = ring.first_cycle + 3;

  // slot 3 is the last launch of every cycle
  last_offset = 0;
  for (int unsigned s = 0; s < SLOTS; s++) begin
    if (ring.slots[ring.active][s].valid && longint'(ring.slots[ring.active][s].offset_ns) > last_offset)
      last_offset = longint'(ring.slots[ring.active][s].offset_ns);
  end
  wait_system(ring.boundary(cycle) + last_offset - 500);
  do @(posedge gmii_tx_clk); while (gmii_tx_en[0] !== 1'b1);
  reach = $realtime + PREAMBLE_TIME;
  for (int unsigned s = 0; s < 2; s++) reach += cable_ns(0, s) + node_of(0, s + 1).forward_ns;
  #(reach - $realtime + 200.0);
  red_break(0, 2);

  wait_system(ring.boundary(cycle + 12));
  delay = red_position_delay(0, red_breaks[0][$], 2) * real'(ring.fast_ns);
  red_progress($sformatf("ring 0: position read %0.1f us after the break", delay / 1000.0));
  check(delay <= 2.0 * real'(ring.fast_ns) + DefectPollSlack, $sformatf(
        "ring 0: position of the break read %0.1f us after it, within two cycles (%0.1f us) expected",
        delay / 1000.0, 2.0 * real'(ring.fast_ns) / 1000.0));
  if (delay > 2.0 * real'(ring.fast_ns) + DefectPollSlack) defect_readings(0);

  red_stop();
  red_summary();
  check(frames_lost[0] > 0, "ring 0: the break cut no frame");
  red_final(0, 1, 0);
  red_final(1, 0, 0);
endtask

// item 10: one S return with a bad FCS on an intact ring. The ring enters
// broken mode and reads CLOSED. The frame's normal deadline falls due
// while the ring is broken and closed, so it is extended once and is no
// second break, and the ring is normal from the boundary after CLOSED.
task automatic d10_table(int unsigned r, int unsigned fast_ns);
  int unsigned n;
  n = node_count(r);
  set_desc(r, 0, CMD_BC_RD, 32'h0008_0000, n, 0, 0, 0, 2);
  set_desc(r, 1, CMD_LOG_RW, 32'h0001_0000, 3 * n, 0, 16 * n, 16, 16 * n);
  set_desc(r, 2, CMD_CFG_RD, 32'h0000_0101, 1, 0, 0, 1320, 8);
  set_desc(r, 3, CMD_BC_RD, 32'h0018_0000, n, 0, 0, 1350, 4);
  set_slot(r, 0, 0, 0, 1);
  set_slot(r, 1, 2_000, 1, 1);
  set_slot(r, 2, 11_000, 2, 1);
  set_slot(r, 3, longint'(fast_ns) - 9_000, 3, 1);
  commit_table(r);
  red_slots[r] = 4;
endtask

task automatic d10_case(int unsigned r);
  bdc_ref_ring ring;
  longint unsigned cycle;
  real launch;
  real fault_at;
  real normal_due;
  real broken_due;
  real broken_at;
  real closed_at;
  real normal_at;
  real boundary_after;
  logic [31:0] value;
  int first;
  ring = model.rings[r];
  cycle = cycle_at(r, $realtime) + 2;
  launch = red_launch_at(r, cycle, 1);
  normal_due = launch + real'(ring.timeout_normal_ns);
  broken_due = launch + real'(ring.timeout_broken_ns);
  fault_at = launch - 300.0;
  defect_hooks[r].launch_sfd = launch + PREAMBLE_TIME;
  red_fault_window(r, fault_at, fault_at + red_detect_bound[r]);

  red_wait_status(r, fault_at, 32'h0000_0001, 32'h0000_0001, red_detect_bound[r], broken_at);
  check(defect_hooks[r].hits == 1, $sformatf("ring %0d: %0d returns damaged, 1 expected", r, defect_hooks[r].hits));
  check(broken_at >= 0.0, $sformatf("ring %0d: no broken mode after a bad FCS", r));
  if (broken_at < 0.0) return;
  red_wait_status(r, broken_at, 32'h0000_0041, 32'h0000_0041, 4.0 * real'(ring.fast_ns), closed_at);
  check(closed_at >= 0.0, $sformatf("ring %0d: the intact ring never read CLOSED", r));
  if (closed_at < 0.0) return;
  boundary_after = sim_of(ring.boundary(cycle_at(r, closed_at - 2_000.0) + 1));
  if (!(closed_at < normal_due && normal_due < boundary_after)) begin
    fail($sformatf("ring %0d: CLOSED read at %0.1f us, normal deadline %0.1f us, next boundary %0.1f us, so the case is not reached",
                   r, closed_at / 1000.0, normal_due / 1000.0, boundary_after / 1000.0));
    return;
  end

  // no loss at the normal deadline, one at the extended one
  wait_system(longint'(normal_due + clock_offset) + 3_000);
  defect_counter(r, R_FRAMES_LOST, value);
  check(value == 0, $sformatf("ring %0d: RING_FRAMES_LOST reads %0d 3 us after the normal deadline, 0 expected", r,
                              value));
  defect_counter(r, R_RED_BREAKS, value);
  check(value == 1, $sformatf("ring %0d: RED_BREAKS reads %0d after the normal deadline of the damaged frame, 1 expected",
                              r, value));

  red_wait_status(r, broken_at, 32'h0000_0001, 32'h0000_0000, 6.0 * real'(ring.fast_ns), normal_at);
  check(normal_at >= 0.0 && normal_at <= boundary_after + DefectPollSlack, $sformatf(
        "ring %0d: normal mode read at %0.1f us, from the boundary at %0.1f us after CLOSED expected", r,
        normal_at / 1000.0, boundary_after / 1000.0));
  first = defect_reading_from(r, closed_at);
  for (int i = first; i >= 0 && i < red_readings[r].size() && red_readings[r][i].at < normal_at; i++) begin
    check(red_readings[r][i].value[6] === 1'b1, $sformatf(
          "ring %0d: RED_STATUS %h at %0.1f us, between CLOSED and normal mode", r, red_readings[r][i].value,
          red_readings[r][i].at / 1000.0));
  end

  wait_system(longint'(broken_due + clock_offset) + 3_000);
  defect_counter(r, R_FRAMES_LOST, value);
  check(value == 1, $sformatf("ring %0d: RING_FRAMES_LOST reads %0d 3 us after the extended deadline, 1 expected", r,
                              value));
  red_progress($sformatf("ring %0d: broken after %0.1f us, closed after %0.1f us, normal after %0.1f us", r,
                         (broken_at - fault_at) / 1000.0, (closed_at - fault_at) / 1000.0,
                         normal_at < 0.0 ? -1.0 : (normal_at - fault_at) / 1000.0));
endtask

task automatic test_d10_fcs_extend();
  reset_all();
  red_done = '{1'b0, 1'b0};
  build_ring(0, 4, 16);
  build_ring(1, 5, 16);
  defect_hooks_install();
  wait_ready();
  calibrate_time();
  for (int unsigned r = 0; r < RINGS; r++) begin
    set_ring(r, 31_250, 1, 12_000, ring_forward_ns(r) + 20_000);
    ring_write(r, R_TIMEOUT_BROKEN, 60_000);
    d10_table(r, 31_250);
    red_detect_bound[r] = 31_250.0 + real'(ring_loop_ns(r)) + 20_000.0;
    start_ring(r);
    start_red_scoreboard(r, 100_000, 1360);
  end
  for (int unsigned r = 0; r < RINGS; r++) begin
    automatic int unsigned ring_index = r;
    fork
      begin
        wait_system(model.rings[ring_index].boundary(model.rings[ring_index].first_cycle + 2));
        d10_case(ring_index);
        red_done[ring_index] = 1'b1;
      end
    join_none
  end
  wait (red_done[0] && red_done[1]);
  wait_system(model.rings[0].boundary(cycle_at(0, $realtime) + 3));
  red_stop();
  red_summary();
  for (int unsigned r = 0; r < RINGS; r++) red_final(r, 1, 1);
endtask

// item 12: a caught frame whose second piece returns with a bad FCS, then
// broken-mode cycles whose two partial copies of slot 1 reach the pins 9 ns
// apart while the input image is read hard through the image port. The
// caught frame holds its cycle until its forwarding deadline, so the returns
// of the next cycles wait in the receive buffers and are then merged in a
// burst, with one input swap and copy after another. Slot 1
// is one frame of 468 bytes that needs two pieces, and its first datagram
// alone needs 2.3 us with the guard band. Seven frames of 2.9 us follow it
// 0.4 us apart, so that the only gap that holds a piece is RING_GAP, 3,220 ns
// at the end of the cycle, and a caught one of them fits no gap with the
// guard band. Each of them reads 300 bytes at a logical address that no node
// maps, so every swap leaves the copy engine some 130 lines.
localparam int unsigned D12_FILLERS = 7;
localparam int unsigned D12_SLOT_BYTES = 468;
localparam int unsigned D12_GAP_NS = 3_220;

task automatic d12_table(int unsigned r);
  int unsigned n;
  n = node_count(r);
  set_desc(r, 0, CMD_BC_RD, 32'h0008_0000, n, 0, 0, 0, 2);
  set_desc(r, 1, CMD_NOP, 32'h0, 0, 200, 180, 400, 0);
  set_desc(r, 2, CMD_LOG_RW, 32'h0001_0000, 3 * n, 0, 16 * n, 16, 16 * n);
  set_desc(r, 3, CMD_BC_RD, 32'h0008_0000, n, 0, 0, 100, 2);
  set_desc(r, 4, CMD_NOP, 32'h0, 0, 400, 72, 400, 0);
  set_desc(r, 5, CMD_BC_RD, 32'h0018_0000, n, 0, 0, 104, 4);
  for (int unsigned f = 0; f < D12_FILLERS; f++)
    set_desc(r, 6 + f, CMD_LOG_RD, 32'h0100_0000, 0, 0, 0, 2_048 + 304 * f, 300);
  set_slot(r, 0, 0, 0, 1);
  set_slot(r, 1, 1_200, 1, 5);
  for (int unsigned f = 0; f < D12_FILLERS; f++) set_slot(r, 2 + f, 5_366 + 3_300 * longint'(f), 6 + f, 1);
  commit_table(r);
  red_slots[r] = 2 + D12_FILLERS;
endtask

// four reads of 16 beats, each walking one quarter of ring r's input image,
// kept outstanding while d12_reads_on is set; short bursts keep the front
// bank busy without holding the image reader's bursts back for long
bit          d12_reads_on = 1'b0;
int unsigned d12_bursts = 0;

task automatic d12_heavy_reads(int unsigned r);
  for (int unsigned q = 0; q < 4; q++) begin
    automatic int unsigned quarter = q;
    fork
      for (int unsigned line = 0; ring_active[r] && !image_port_dead; line = (line + 16) % 256) begin
        logic [127:0] data[$];
        logic [1:0] response[$];
        bit ok;
        if (!d12_reads_on) begin
          @(posedge clk);
          continue;
        end
        u_image.read(4'(4 + quarter), IMG_RING_WINDOW * r + IMG_INPUT + 32'(4096 * quarter + 16 * line), 8'd15,
                     3'd4, AXI_BURST_INCR, data, response);
        ok = data.size() == 16 && response.size() == 16;
        foreach (response[i]) if (response[i] != AXI_OKAY) ok = 1'b0;
        check(ok, $sformatf("ring %0d: read of input quarter %0d gave %0d beats or no OKAY", r, quarter, data.size()));
        d12_bursts++;
      end
    join_none
  end
endtask

// the arrival of a broken-mode P copy on P less that of its S copy on S,
// with segment k broken, from the ring model's delays
function automatic real d12_skew(int unsigned r, int unsigned k);
  real p_trip;
  real s_trip;
  p_trip = 0.0;
  for (int unsigned s = 0; s < k; s++) p_trip += 2.0 * cable_ns(r, s);
  for (int unsigned j = 1; j <= k; j++) p_trip += node_of(r, j).forward_ns + node_of(r, j).return_ns;
  s_trip = 0.0;
  for (int unsigned s = k + 1; s <= node_count(r); s++) s_trip += 2.0 * cable_ns(r, s);
  for (int unsigned j = k + 1; j <= node_count(r); j++) s_trip += node_of(r, j).forward_ns + node_of(r, j).return_ns;
  return p_trip - s_trip;
endfunction

task automatic test_d12_piece_skew();
  bdc_tb_piece_hook piece_hook;
  bdc_ref_ring ring;
  bdc_ref_copies record;
  longint launch[$];
  int unsigned length[$];
  longint unsigned cycle;
  real reach;
  real first_cable;
  int skews[$];
  int unsigned readies[$];
  red_piece_log = 1'b1;
  reset_all();
  red_done = '{1'b0, 1'b0};
  build_ring(0, 4, 16);
  build_ring(1, 6, 16);
  for (int unsigned s = 0; s <= 4; s++) u_ring0.set_cable(s, cable_ns(0, s), 0.0);
  piece_hook = new(1'b1);
  u_ring0.return_hook = piece_hook;
  wait_ready();
  calibrate_time();
  set_ring(0, 31_250, 1, 12_000, ring_forward_ns(0) + 30_000);
  ring_write(0, R_TIMEOUT_BROKEN, ring_loop_ns(0) + 30_000);
  ring_write(0, R_GUARD, 358);
  d12_table(0);
  red_settings(1, 31_250, 16);
  for (int unsigned r = 0; r < RINGS; r++) begin
    red_detect_bound[r] = real'(model.rings[r].fast_ns) + real'(ring_loop_ns(r)) + 20_000.0;
    start_ring(r);
    start_red_scoreboard(r, 100_000, 1360);
  end

  // slot 1 of 468 bytes must need two pieces, each of which fits the gap
  ring = model.rings[0];
  ring.slow_cycle_launches(ring.active, launch, length);
  $display("ring 0: RING_GAP %0d ns, RING_GUARD %0d ns, slot 1 of %0d bytes takes %0d ns on the wire", ring.gap_ns,
           ring.guard_ns, length[1], wire_ns(length[1]));
  check(length[1] == D12_SLOT_BYTES && ring.gap_ns == D12_GAP_NS, $sformatf(
        "ring 0: slot 1 of %0d bytes and RING_GAP %0d ns, %0d and %0d expected", length[1], ring.gap_ns,
        D12_SLOT_BYTES, D12_GAP_NS));
  check(wire_ns(length[1]) + longint'(ring.guard_ns) > longint'(ring.gap_ns), "ring 0: slot 1 fits a gap whole");
  check(wire_ns(length[1]) + longint'(ring.guard_ns) <= 2 * (longint'(ring.gap_ns) - longint'(ring.guard_ns)),
        "ring 0: slot 1 needs more than two pieces");

  // break of segment 1 just before the P copy of slot 1 of cycle 3 reaches
  // node 1, which then turns it back
  cycle = ring.first_cycle + 3;
  reach = red_launch_at(0, cycle, 1) + PREAMBLE_TIME + cable_ns(0, 0);
  #(reach - $realtime - 100.0);
  red_break(0, 1);

  // From cycle 4, the first whose frames go out on both ports, the partial
  // copies of slot 1 reach the pins 9 ns apart, the P copy first and last in
  // turn, and then from 12 ns apart one way to 12 ns the other in steps of
  // 1 ns. From the break on, four reads of the input image stay outstanding,
  // through the merges after the caught frame's deadline and every later
  // merge, with the read data taken on every cycle or on a quarter of them.
  for (int i = 0; i < 20; i++) begin
    skews.push_back(i % 2 == 0 ? 9 : -9);
    readies.push_back(100);
  end
  for (int i = 0; i < 12; i++) begin
    skews.push_back(i % 2 == 0 ? 9 : -9);
    readies.push_back(25);
  end
  for (int step = -12; step <= 12; step++) begin
    skews.push_back(step);
    readies.push_back(60);
  end
  u_image.stall_percent = 0;
  u_image.ready_percent = 100;
  d12_reads_on = 1'b1;
  d12_heavy_reads(0);
  wait_system(ring.boundary(cycle + 1) - 2_000);
  first_cable = cable_ns(0, 0);
  foreach (skews[i]) begin
    real cable;
    cable = first_cable + (real'(skews[i]) - d12_skew(0, 1)) / 2.0;
    if (cable < 5.0) begin
      fail($sformatf("ring 0: a skew of %0d ns needs a first cable of %0.1f ns", skews[i], cable));
      break;
    end
    u_ring0.set_cable(0, cable, 0.0);
    first_cable = cable;
    u_image.ready_percent = readies[i];
    if (i == 0) red_progress($sformatf("ring 0: first cable %0.1f ns, skew of slot 1 %0.1f ns", cable,
                                       d12_skew(0, 1)));
    wait_system(ring.boundary(cycle_at(0, $realtime) + 1) + 1_000);
  end
  d12_reads_on = 1'b0;
  $display("ring 0: %0d reads of 256 bytes of the input image", d12_bursts);
  check(d12_bursts > 0, "ring 0: no read of the input image was made");
  red_stop();
  red_summary();

  check(piece_hook.done, "ring 0: no last piece past datagram 0 returned");
  if (piece_hook.done && red_records[0].exists(piece_hook.damaged_key)) begin
    record = red_records[0][piece_hook.damaged_key];
    $display("%s: %0d pieces, the one from datagram %0d damaged at %0.1f ns", record.frame.describe(),
             record.pieces_sent, piece_hook.damaged_first, piece_hook.damaged_at);
    check(record.frame.slot == 1 && record.frame.cycle == cycle, $sformatf(
          "ring 0: the damaged piece belongs to %s, slot 1 of cycle %0d expected", record.frame.describe(), cycle));
    check(record.pieces_sent == 2, $sformatf("%s: forwarded in %0d pieces, 2 expected", record.frame.describe(),
                                             record.pieces_sent));
    check(record.frame.retired && record.frame.status.lost && record.frame.status.overtaken, $sformatf(
          "%s: not retired LOST and OVERTAKEN after its last piece was lost", record.frame.describe()));
    check(cycle_seen[0].exists(cycle) && cycle_flagged[0][cycle], $sformatf("ring 0: cycle %0d not flagged", cycle));
  end else if (piece_hook.done) begin
    fail("ring 0: the damaged piece belongs to no frame on record");
  end
  for (longint unsigned n = cycle + 1; n < cycle_at(0, $realtime) - flight_cycles(0) - 4; n++) begin
    check(cycle_seen[0].exists(n) && !cycle_flagged[0][n] && cycle_matched[0][n], $sformatf(
          "ring 0: cycle %0d after the break not read, flagged or unequal to the model", n));
  end
  red_final(0, 1, 0);
  red_final(1, 0, 0);
endtask

// frames on the wire and returns taken and dropped, for tests that check
// registers and nodes alone, with RED_STATUS read every 2 us; the SFD of
// every frame sent is kept, with its length and whether it is cyclic
typedef struct {
  real         sfd;
  int unsigned bytes;
  bit          cyclic;
} defect_sent_t;

defect_sent_t defect_sent[RINGS][2][$];

task automatic defect_light_watch(int unsigned r);
  ring_active[r] = 1'b1;
  red_steps[r].push_back('{0.0, EXPECT_NORMAL});
  for (int side = 0; side < 2; side++) begin
    automatic int port_side = side;
    fork
      forever begin
        bdc_model_frame frame;
        get_transmitted(r, port_side, frame);
        defect_sent[r][port_side].push_back('{frame.sfd_time, frame.data.size(),
                                             frame.data.size() > DG_AREA_OFFSET && frame.cyclic()});
      end
      forever begin
        bdc_model_frame frame;
        get_returned(r, port_side, frame);
      end
    join_none
  end
  fork
    red_watcher(r);
  join_none
endtask

// item 15: a reversed ring whose every boundary has 1.25 us of idle time,
// less than delta, so it never returns to P by itself. A step of the time
// during the healing measurement is no idle time, so RETURNING must stay
// clear and the ring reversed.
localparam longint D15_STEP = 16_700_000;

task automatic d15_reversed(bit scoreboard, output real delta, output logic [31:0] status, input bit late_slot = 1'b1);
  real healed_at;
  reset_all();
  u_ring0.min_cable_ns = 400.0;
  u_ring0.max_cable_ns = 700.0;
  build_ring(0, 6, 16);
  dc_attach(0);
  delta = dc_model[0].path_from_s(1) - dc_model[0].path_from_p(1);
  $display("ring 0: delta of node 1 %0.1f ns", delta);
  if (delta < 2_500.0) end_test("delta of node 1 is below twice the idle time, so the case is not reached");
  wait_ready();
  calibrate_time();
  red_settings(0, 31_250, 16);
  set_slot(0, 1, 3_500, 1, 1);
  set_slot(0, 2, 30_000, 2, 1, CLASS_FAST, late_slot);
  set_slot(0, 3, 0, 0, 1, CLASS_FAST, 1'b0);
  commit_table(0);
  red_slots[0] = 3;
  red_detect_bound[0] = real'(model.rings[0].fast_ns) + real'(ring_loop_ns(0)) + 20_000.0;
  start_ring(0);
  if (scoreboard) begin
    top_scoreboard(0, 100_000, 1360);
    top_consumers(0);
  end else begin
    defect_light_watch(0);
  end
  top_measure(0, 30.0e6);

  // break of segment 0 and its healing into reversed mode
  heal_break_and_wait(0, 0);
  red_heal(0, 0, 40.0 * 31_250.0, healed_at);
  if (healed_at < 0.0) end_test("the ring did not heal");
  check(red_reading_since(0, red_breaks[0][0].healed_at, 32'h0000_0009, 32'h0000_0008) >= 0,
        "the ring did not heal to reversed mode");
  heal_engine_started(0, 10.0e6, status);
endtask

task automatic test_d15_step_idle();
  real delta;
  real stepped_at;
  logic [31:0] status;
  logic [31:0] value;
  int first;
  d15_reversed(1'b0, delta, status);
  red_progress($sformatf("ring 0: healing measurement running, DC_STATUS %h", status));

  // the block's time and every node's stepped together, 0.1 ms into a cycle
  wait_system(model.rings[0].boundary(cycle_at(0, $realtime) + 2) + 100);
  reg_write(16'h0118, D15_STEP[31:0]);
  reg_write(16'h011C, D15_STEP[63:32]);
  sync_registers();
  reg_write(16'h0120, 32'h2);
  for (int unsigned j = 1; j <= node_count(0); j++) begin
    bdc_node_model node;
    node = node_of(0, j);
    node.poke_field(NODE_OFFSET, node.time_offset() + D15_STEP, 8, $realtime);
  end
  sync_registers();
  stepped_at = $realtime;
  clock_offset += real'(D15_STEP);
  foreach (clock_offsets[i]) clock_offsets[i] += real'(D15_STEP);
  red_progress($sformatf("ring 0: time stepped by %0d ns", D15_STEP));

  // no return starts after the step, for 40 cycles
  #(40.0 * 31_250.0);
  first = red_reading_since(0, stepped_at, 32'h0000_0080, 32'h0000_0080);
  check(first < 0, $sformatf("ring 0: RETURNING read %0.1f us after the step, with no boundary idle for delta",
                             first < 0 ? 0.0 : (red_readings[0][first].at - stepped_at) / 1000.0));
  first = red_reading_since(0, stepped_at, 32'h0000_0009, 32'h0000_0000);
  check(first < 0, "ring 0: left reversed mode after the step, with no boundary idle for delta");
  top_red_read(0, R_RED_STATUS, value);
  check(value[7:0] == 8'h08, $sformatf("ring 0: RED_STATUS %h 40 cycles after the step, REVERSED alone expected",
                                       value));
  if (first >= 0 || value[7]) defect_readings(0);
  ring_active[0] = 1'b0;
endtask

// item 13: healing into reversed mode on a measured six-node ring whose
// last slot is launched delta/2 before every boundary. From t0 nothing may
// start on P until the last S copies of broken mode have passed node 2,
// which turns them back until the repaired segment 1 is opened.
task automatic test_d13_heal_p_quiet();
  real delta;
  real healed_at;
  real repaired_at;
  real t0;
  real last_dual;
  int unsigned last_bytes;
  real clear_at;
  logic [31:0] status;
  logic [31:0] value;
  int unsigned discarded;
  int unsigned k;
  k = 1;
  reset_all();
  u_ring0.min_cable_ns = 400.0;
  u_ring0.max_cable_ns = 700.0;
  build_ring(0, 6, 16);
  dc_attach(0);
  delta = dc_model[0].path_from_s(1) - dc_model[0].path_from_p(1);
  $display("ring 0: delta of node 1 %0.1f ns", delta);
  if (dc_model[0].path_from_p(k) + node_of(0, k).forward_ns
      >= dc_model[0].path_from_s(k + 1) + node_of(0, k + 1).return_ns)
    end_test("the drawn ring heals to normal mode, so the case is not reached");
  wait_ready();
  calibrate_time();
  red_settings(0, 31_250, 16);
  set_slot(0, 1, 4_000, 1, 1);
  set_slot(0, 2, 8_000, 4, 1);
  set_slot(0, 3, 31_250 - longint'(delta / 2.0), 2, 2);
  commit_table(0);
  red_detect_bound[0] = real'(model.rings[0].fast_ns) + real'(ring_loop_ns(0)) + 20_000.0;
  start_ring(0);
  defect_light_watch(0);
  top_measure(0, 30.0e6);

  // break of segment 1 and its healing into reversed mode
  heal_break_and_wait(0, k);
  red_heal(0, k, 40.0 * 31_250.0, healed_at);
  if (healed_at < 0.0) end_test("the ring did not heal");
  repaired_at = red_breaks[0][0].healed_at;
  check(red_reading_since(0, repaired_at, 32'h0000_0009, 32'h0000_0008) >= 0, "the ring did not heal to reversed mode");
  #(20.0 * 31_250.0);

  // t0 is the first cyclic launch on S with no P copy beside it, and the
  // last dual launch before it is the last S copy of broken mode
  t0 = -1.0;
  last_dual = -1.0;
  last_bytes = 0;
  foreach (defect_sent[0][1][i]) begin
    bit dual;
    if (!defect_sent[0][1][i].cyclic || defect_sent[0][1][i].sfd < repaired_at) continue;
    dual = 1'b0;
    foreach (defect_sent[0][0][j]) begin
      if (defect_sent[0][0][j].cyclic && defect_sent[0][0][j].sfd > defect_sent[0][1][i].sfd - 16.0
          && defect_sent[0][0][j].sfd < defect_sent[0][1][i].sfd + 16.0)
        dual = 1'b1;
    end
    if (dual) begin
      last_dual = defect_sent[0][1][i].sfd;
      last_bytes = defect_sent[0][1][i].bytes;
    end else begin
      t0 = defect_sent[0][1][i].sfd - PREAMBLE_TIME;
      break;
    end
  end
  check(t0 >= 0.0 && last_dual >= 0.0, "no switch from launches on both ports to launches on S alone");
  if (t0 >= 0.0 && last_dual >= 0.0) begin
    // the last S copy of broken mode enters node 2 on port 1, is turned
    // back there and leaves it on port 1 with its last byte
    clear_at = last_dual + dc_model[0].path_from_s(k + 1) + node_of(0, k + 1).return_ns + node_of(0, k + 1).forward_ns +
        GMII_PERIOD * real'((last_bytes < MIN_FRAME_BYTES ? MIN_FRAME_BYTES : last_bytes) + FCS_BYTES);
    red_progress($sformatf("ring 0: t0 at %0.1f us, the last S copy of broken mode clears node %0d at %0.1f us", t0 / 1000.0,
                           k + 1, clear_at / 1000.0));
    foreach (defect_sent[0][0][i]) begin
      checks++;
      if (defect_sent[0][0][i].sfd >= t0 && defect_sent[0][0][i].sfd - PREAMBLE_TIME < clear_at)
        fail($sformatf("ring 0: %s frame of %0d bytes starts on P at %0.1f us, %0.0f ns after t0 and before the last S copy of broken mode has passed node %0d",
                       defect_sent[0][0][i].cyclic ? "a cyclic" : "an acyclic", defect_sent[0][0][i].bytes,
                       defect_sent[0][0][i].sfd / 1000.0, defect_sent[0][0][i].sfd - t0, k + 1));
    end
  end

  // no frame met another at a node, and the healing stands
  discarded = 0;
  for (int unsigned j = 1; j <= node_count(0); j++) begin
    logic [23:0] counters;
    counters = node_of(0, j).error_counters();
    discarded += int'(counters[23:16]);
  end
  check(discarded == 0, $sformatf("ring 0: nodes discarded %0d frames on a busy path after the healing", discarded));
  top_red_read(0, R_RED_BREAKS, value);
  check(value == 1, $sformatf("ring 0: RED_BREAKS reads %0d after the healing, 1 expected", value));
  top_red_read(0, R_RED_HEALS, value);
  check(value == 1, $sformatf("ring 0: RED_HEALS reads %0d after the healing, 1 expected", value));
  top_red_read(0, R_RED_STATUS, value);
  check(value[7:0] == 8'h08, $sformatf("ring 0: RED_STATUS %h after the healing, REVERSED alone expected", value));
  top_dc_status(0, status);
  check(status[17] == 1'b0, $sformatf("ring 0: DC_STATUS %h, the healing measurement failed", status));
  if (value[7:0] != 8'h08) defect_readings(0);
  ring_active[0] = 1'b0;
endtask

// item 15, second part: the ring of item 15 heals into reversed mode with a
// table whose last launch is at 3.5 us, so that every boundary during the
// healing measurement has delta of idle time and the return starts by
// itself, and waits for the measurement. The table with the slot at 30 us
// is committed while the measurement runs, so that no boundary after the
// HOLD answers has delta of idle time. With RING_SLOW_MULTIPLE 1 the return
// then takes place at the first boundary after the HOLD confirmation, as if
// RETURN had been written, with the frames sent on S alone within delta
// before t1 OVERTAKEN, and every node released. The confirmation is taken
// at the pins, no earlier than the last byte of the last HOLD write's
// return and no later than its SFD plus the 14.3 us that "Interface" gives
// a frame's reception and check. The commit is written well clear of a
// build time, because the model cannot tell whether a commit check ends
// before it.
localparam real D15_CHECK_NS = 14_300.0;

task automatic test_d15_return_bound();
  real delta;
  real started;
  real returning_at;
  real returned_at;
  real confirmed_from;
  real confirmed_upto;
  longint first_t1;
  longint last_t1;
  logic [31:0] status;
  logic [31:0] value;
  d15_reversed(1'b1, delta, status, 1'b0);
  red_progress($sformatf("ring 0: healing measurement running, DC_STATUS %h", status));
  top_delta_ns = delta;
  top_hold_p = 1'b1;
  top_hold_write_sfd.delete();
  top_hold_write_end.delete();
  top_hold_writes_watch = 1'b1;
  started = $realtime;
  top_return_ordered = started;

  // four idle boundaries, then the late slot back while the measurement runs
  wait_system(model.rings[0].swap_point(cycle_at(0, $realtime) + 4) + 1_000);
  returning_at = -1.0;
  if (red_reading_since(0, started, 32'h0000_0080, 32'h0000_0080) >= 0)
    returning_at = red_readings[0][red_reading_since(0, started, 32'h0000_0080, 32'h0000_0080)].at;
  top_dc_status(0, status);
  check(status[2:0] inside {[3'd1 : 3'd4]} && status[18], $sformatf(
        "ring 0: the healing measurement ended before the late slot was committed (DC_STATUS %h)", status));
  set_slot(0, 2, 30_000, 2, 1);
  commit_table(0, 1'b1, 1_000);
  red_progress($sformatf("ring 0: slot at 30 us committed, RETURNING %s", returning_at < 0.0 ? "not yet read" :
                         $sformatf("read %0.1f us after the healing measurement started", (returning_at - started) / 1000.0)));

  heal_engine_end(0, 30.0e6, status);
  red_progress($sformatf("ring 0: healing measurement ended, DC_STATUS %h", status));
  red_wait_status(0, started, 32'h0000_008F, 32'h0000_0000, $realtime - started + 24.0 * 31_250.0, returned_at);
  if (returned_at < 0.0) begin
    defect_readings(0);
    top_hold_p = 1'b0;
    end_test("the ring did not return to P");
  end
  wait (top_t1 >= 0);
  top_hold_p = 1'b0;
  top_hold_writes_watch = 1'b0;

  // t1 is the first boundary after the confirmation of every node's HOLD
  check(top_hold_write_sfd.size() == node_count(0), $sformatf(
        "ring 0: HOLD writes of %0d of %0d nodes returned before t1", top_hold_write_sfd.size(), node_count(0)));
  confirmed_from = 0.0;
  confirmed_upto = 0.0;
  foreach (top_hold_write_end[node]) begin
    if (top_hold_write_end[node] > confirmed_from) confirmed_from = top_hold_write_end[node];
    if (top_hold_write_sfd[node] + D15_CHECK_NS > confirmed_upto)
      confirmed_upto = top_hold_write_sfd[node] + D15_CHECK_NS;
  end
  first_t1 = model.rings[0].boundary(cycle_at(0, confirmed_from) + 1);
  last_t1 = model.rings[0].boundary(cycle_at(0, confirmed_upto) + 1);
  red_progress($sformatf("ring 0: HOLD writes back at the pins by %0d ns, t1 %0d ns, expected %0d to %0d ns",
                         longint'(confirmed_from + clock_offset), top_t1, first_t1, last_t1));
  check(top_hold_write_sfd.size() == node_count(0) && top_t1 >= first_t1 && top_t1 <= last_t1, $sformatf(
        "ring 0: the return that started by itself took place at %0d ns, not at the first boundary after the HOLD confirmation (%0d to %0d ns)",
        top_t1, first_t1, last_t1));
  top_wait_released(0, 1, node_count(0), 2.0e6);
  for (int unsigned j = 1; j <= node_count(0); j++)
    check(!node_of(0, j).hold(), $sformatf("return: node %0d still held 2 ms after t1", j));

  wait_system(model.rings[0].boundary(cycle_at(0, $realtime) + 2));
  top_stop(0);
  red_summary();
  $display("ring 0: normal %0.1f us after the healing measurement started, t1 %0d ns, %0d frames OVERTAKEN",
           (returned_at - started) / 1000.0, top_t1, top_overtaken);
  check(top_overtaken > 0, "no frame launched on S within delta before t1, so the case of no idle boundary was not reached");
  top_red_read(0, R_RED_STATUS, value);
  check(value[7:0] == 8'h00, $sformatf("RED_STATUS %h after the return", value));
  top_red_read(0, R_RED_BREAKS, value);
  check(value == 1, $sformatf("RED_BREAKS reads %0d, expected 1", value));
  check(red_mode_errors[0] == 0, $sformatf("%0d launches in the wrong mode", red_mode_errors[0]));
  check_ring_counter(0, R_FRAMES_LOST, frames_lost[0], "RING_FRAMES_LOST");
endtask

`BDC_TB_TEST("d09_position_late", test_d09_position_late())
`BDC_TB_TEST("d10_fcs_extend", test_d10_fcs_extend())
`BDC_TB_TEST("d12_piece_skew", test_d12_piece_skew())
`BDC_TB_TEST("d15_step_idle", test_d15_step_idle())
`BDC_TB_TEST("d13_heal_p_quiet", test_d13_heal_p_quiet())
`BDC_TB_TEST("d15_return_bound", test_d15_return_bound())
