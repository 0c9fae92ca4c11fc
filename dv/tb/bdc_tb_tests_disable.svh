// disable in mid-cycle, and frames kept across a time step

localparam int unsigned DisableNodes = 8;
localparam int unsigned DisableSlots = 5;
localparam int unsigned DisableFast = 31_250;
localparam int unsigned DisableLead = 10_000;

// input area of slot s, WKC included
function automatic void disable_area(int unsigned s, output int unsigned first,
                                     output int unsigned length);
  first  = s == 0 ? 0 : 200 * s;
  length = s == 0 ? 2 + 2 : 16 * DisableNodes + 2;
endfunction

// five slots, each with a descriptor and input area of its own
task automatic disable_table(int unsigned r);
  longint offsets[DisableSlots] = '{0, 4_000, 8_000, 20_000, 29_250};
  set_ring(r, DisableFast, 1, DisableLead, 200_000);
  set_desc(r, 0, CMD_BC_RD, 32'h0008_0000, DisableNodes, 0, 0, 0, 2);
  set_desc(r, 1, CMD_LOG_RW, 32'h0001_0000, 3 * DisableNodes, 0, 16 * DisableNodes, 200,
           16 * DisableNodes);
  for (int unsigned d = 2; d < DisableSlots; d++) begin
    set_desc(r, d, CMD_LOG_RD, 32'h0001_0000, DisableNodes, 0, 0, 200 * d, 16 * DisableNodes);
  end
  for (int unsigned s = 0; s < DisableSlots; s++) set_slot(r, s, offsets[s], s, 1);
  commit_table(r, 1'b0);
endtask

// Ring 0 is disabled 4 us after the boundary of its last cycle, between the
// build times of slots 2 and 3, and ring 1 4 us before it, between those of
// slots 1 and 2 ("Interface", Ring settings and status). The frames built
// before the write launch and return; every later frame of that cycle
// retires NOT_LAUNCHED alone, with zero inputs and WKCs, counts in
// RING_NOT_LAUNCHED and logs nothing. The cycle completes and swaps, and
// no frame of a later cycle is requested or launched.
task automatic test_disable_mid_cycle();
  longint unsigned last[RINGS];
  longint phase[RINGS] = '{4_000, -4_000};
  int unsigned order[RINGS];
  int unsigned dropped_expected[RINGS];
  int unsigned seen_at_drain[RINGS];
  longint write_from[RINGS];
  longint write_upto[RINGS];
  bdc_ref_status_t good;
  bdc_ref_status_t dropped;
  good = '{default: 0};
  good.returned_s = 1'b1;
  good.hop = DisableNodes;
  dropped = '{default: 0};
  dropped.not_launched = 1'b1;
  reset_all();
  build_ring(0, DisableNodes, 16);
  build_ring(1, DisableNodes, 16);
  wait_ready();
  calibrate_time();
  for (int unsigned r = 0; r < RINGS; r++) disable_table(r);
  start_ring(0);
  start_ring(1);
  last = '{6, 6};
  for (int unsigned r = 0; r < RINGS; r++) start_scoreboard(r, last[r], 1024);
  order = '{0, 1};
  if (model.rings[1].boundary(last[1]) + phase[1] < model.rings[0].boundary(last[0]) + phase[0])
    order = '{1, 0};

  // the disable writes, each between two build times of the last cycle
  foreach (order[i]) begin
    int unsigned r;
    r = order[i];
    wait_system(model.rings[r].boundary(last[r]) + phase[r]);
    ring_write(r, R_CTRL, 32'h0);
    sync_registers();
    write_from[r] = model.rings[r].disable_from[$];
    write_upto[r] = model.rings[r].disable_upto[$];
  end
  for (int unsigned waited = 0; waited < 200 && (complete_next[0] <= last[0] || complete_next[1] <= last[1]);
       waited++)
    #2000.0;
  #20000.0;
  for (int unsigned r = 0; r < RINGS; r++) begin
    ring_active[r] = 1'b0;
    seen_at_drain[r] = frames_seen[r];
    if (complete_next[r] <= last[r])
      fail($sformatf("ring %0d: model completed cycles up to %0d of %0d", r, complete_next[r] - 1, last[r]));
  end

  // last image: slot by slot from the write instant and each build time
  for (int unsigned r = 0; r < RINGS; r++) begin
    bytes_t words;
    bytes_t inputs;
    bytes_t cycle_read;
    bit ok;
    logic [31:0] visible;
    logic [31:0] value;
    dropped_expected[r] = 0;
    image_read(r, IMG_STATUS_CYCLE, 8, cycle_read, ok);
    image_read(r, IMG_STATUS, 4 * DisableSlots, words, ok);
    image_read(r, IMG_INPUT, 1024, inputs, ok);
    visible = {cycle_read[3], cycle_read[2], cycle_read[1], cycle_read[0]};
    check(visible == 32'(last[r]), $sformatf(
          "ring %0d: cycle %0d visible after the disable, expected %0d", r, visible, last[r]));
    for (int unsigned s = 0; s < DisableSlots; s++) begin
      longint build_ns;
      logic [31:0] word;
      int unsigned first;
      int unsigned length;
      bit zero;
      build_ns = model.rings[r].boundary(last[r]) + longint'(model.rings[r].slots[model.rings[r].active][s].offset_ns)
          - longint'(DisableLead);
      word = {words[4*s+3], words[4*s+2], words[4*s+1], words[4*s]};
      disable_area(s, first, length);
      zero = 1'b1;
      for (int unsigned i = first; i < first + length; i++) if (inputs[i] !== 8'h00) zero = 1'b0;
      if (build_ns < write_from[r] - 10) begin
        check(word == status_word(good), $sformatf(
              "ring %0d slot %0d built %0d ns before the disable: status %h, expected %h", r, s,
              write_from[r] - build_ns, word, status_word(good)));
      end else if (build_ns > write_upto[r] + 10) begin
        dropped_expected[r]++;
        check(word == status_word(dropped), $sformatf(
              "ring %0d slot %0d built %0d ns after the disable: status %h, expected %h", r, s,
              build_ns - write_upto[r], word, status_word(dropped)));
        check(zero, $sformatf("ring %0d slot %0d not launched, but its inputs or WKC are not zero", r, s));
      end else begin
        fail($sformatf("ring %0d slot %0d: build time within 10 ns of the disable, which the test avoids", r, s));
      end
    end
    check(dropped_expected[r] == (r == 0 ? 2 : 3), $sformatf(
          "ring %0d: %0d slots after the disable, the test places %0d", r, dropped_expected[r], r == 0 ? 2 : 3));
    check(frames_disabled[r] == dropped_expected[r], $sformatf(
          "ring %0d: the scoreboard retired %0d frames for the disable, expected %0d", r, frames_disabled[r],
          dropped_expected[r]));
    check_ring_counter(r, R_NOT_LAUNCHED, dropped_expected[r], "RING_NOT_LAUNCHED");
    check_ring_counter(r, R_FRAMES_LOST, 0, "RING_FRAMES_LOST");
    check_ring_counter(r, R_CYCLE, int'(last[r]), "RING_CYCLE");
    reg_read(16'(RING_WINDOW * (r + 1) + R_STATUS), value);
    check(value[1:0] == 2'b00, $sformatf("ring %0d: RING_STATUS %h after the drain", r, value));
  end

  // nothing of a later cycle, on the wire or in the image
  #(3.0 * real'(DisableFast));
  for (int unsigned r = 0; r < RINGS; r++) begin
    check(frames_seen[r] == seen_at_drain[r], $sformatf(
          "ring %0d: %0d frames launched after the drain", r, frames_seen[r] - seen_at_drain[r]));
    check_ring_counter(r, R_CYCLE, int'(last[r]), "RING_CYCLE");
  end
  check_after_drain(1'b0);
  drain_errors();
  compare_errors();
  summary();
endtask


// Frames kept across a step ("Interface", Ring settings and status), on the
// table of top_d16_step_last_slot: slots at 0, 4, 8 and 29.25 us of a
// 31.25 us cycle and RING_LEAD 10 us, so that slot 3 of cycle n is still
// ahead of its MAC when the build time of n + 1 passes. Each step falls 22
// to 25 us into cycle n, so n + 1 is the step cycle and slot 3 of n the
// kept frame.
localparam longint KeptOffset = 29_250;

typedef enum int {
  KEPT_LAUNCHED,
  KEPT_DROPPED,
  KEPT_EITHER
} kept_outcome_e;

typedef struct {
  longint          boundary;
  longint unsigned number;
  real             first_from;
  kept_outcome_e   outcome;
  logic [31:0]     not_launched;
  logic [31:0]     lost;
  logic [31:0]     swaps;
  logic [31:0]     cycle;
} kept_case_t;

task automatic kept_prepare();
  longint offsets[$] = '{0, 4_000, 8_000, KeptOffset};
  grid_prepare(300_000);
  defect_grid_ring0(31_250, 1, 10_000, 300_000, offsets);
  grid_start();
  wait_system(model.rings[0].boundary(3));
endtask

// counters and error log of ring 0 before the steps of one case, read
// 13 us into cycle n, when no cycle of ring 0 is about to complete
task automatic kept_begin(output kept_case_t c);
  c.boundary = grid_next_boundary(0, 45_000);
  wait_system(c.boundary + 13_000);
  drain_errors();
  logged_errors.delete();
  reg_read(16'(RING_WINDOW + R_NOT_LAUNCHED), c.not_launched);
  reg_read(16'(RING_WINDOW + R_FRAMES_LOST), c.lost);
  reg_read(16'(RING_WINDOW + R_INPUT_SWAPS), c.swaps);
  reg_read(16'(RING_WINDOW + R_INPUT_CYCLE), c.cycle);
endtask

// What the first step of a case does to the kept frame, from the first
// value of the new time, which lies between the step's handshake and its
// response. The step keeps frames of cycle n when the build time of n lies
// less than 1,024 ns after that value, with the 16 ns of latitude that the
// boundary rule gives.
function automatic kept_outcome_e kept_rule(longint boundary, grid_step_t step);
  longint launch;
  longint build;
  longint first_low;
  longint first_high;
  launch = boundary + KeptOffset;
  build = boundary - longint'(model.rings[0].lead_ns);
  first_low = longint'(step.from + grid_offset_before) + step.amount;
  first_high = longint'(step.upto + grid_offset_before) + step.amount + 3;
  if (build >= first_high + 1_040) return KEPT_DROPPED;
  if (build >= first_low + 1_024) return KEPT_EITHER;
  if (launch >= first_high + 566) return KEPT_LAUNCHED;
  if (launch < first_low + 256) return KEPT_DROPPED;
  return KEPT_EITHER;
endfunction

// cycle number of n, from the last slot 0 launched before the first step
function automatic longint unsigned kept_number(kept_case_t c);
  for (int i = grid_launches[0].size() - 1; i >= 0; i--) begin
    if (grid_launches[0][i].slot != 0 || grid_launches[0][i].at >= c.first_from) continue;
    checks++;
    if (grid_abs(grid_launches[0][i].at + grid_offset_before - real'(c.boundary)) > GridBound)
      fail($sformatf("ring 0: the last slot 0 before the step launched at %0.1f ns, not at boundary %0d",
                     grid_launches[0][i].at, c.boundary));
    return grid_launches[0][i].cycle;
  end
  fail("ring 0: no slot 0 launched before the step");
  return 0;
endfunction

// After the steps of a case: the kept frame launched at its boundary plus
// its offset in the new time or not at all, the step cycle n + 1 launched
// nowhere and visible with four NOT_LAUNCHED words and zero inputs,
// RING_NOT_LAUNCHED up by the four frames of n + 1 and the kept frame when
// it was not launched, no frame lost, no cycle skipped, every other cycle
// seen good, and one record for each frame not launched (ERR_BUILD_LATE,
// or ERR_TX_LATE on one port or both).
task automatic kept_judge(string label, kept_case_t c, logic [31:0] words[$], bytes_t inputs, bit found);
  bdc_ref_status_t dropped;
  int kept_at;
  int unsigned expected_count;
  logic [31:0] not_launched;
  logic [31:0] lost;
  logic [31:0] swaps;
  logic [31:0] cycle;
  int unsigned build_late[logic [9:0]];
  int unsigned tx_late[logic [9:0]][int unsigned];
  int unsigned good_after;
  dropped = '{default: 0};
  dropped.not_launched = 1'b1;

  kept_at = -1;
  foreach (grid_launches[0][i]) begin
    if (grid_launches[0][i].at < c.first_from) continue;
    if (grid_launches[0][i].cycle == c.number && grid_launches[0][i].slot == 3) kept_at = i;
    checks++;
    if (grid_launches[0][i].cycle == c.number + 1)
      fail($sformatf("%s: slot %0d of the step cycle %0d launched at %0.1f ns", label, grid_launches[0][i].slot,
                     c.number + 1, grid_launches[0][i].at));
  end
  checks++;
  if (kept_at >= 0) begin
    real error;
    error = grid_launches[0][kept_at].at + clock_offset - real'(c.boundary + KeptOffset);
    $display("%s: kept frame of cycle %0d launched %0.2f ns from its offset in the new time", label, c.number,
             error);
    if (c.outcome == KEPT_DROPPED) fail($sformatf("%s: kept frame of cycle %0d launched, expected not launched",
                                                  label, c.number));
    else if (grid_abs(error) > GridBound)
      fail($sformatf("%s: kept frame launched %0.1f ns from its offset in the new time", label, error));
  end else begin
    $display("%s: kept frame of cycle %0d not launched", label, c.number);
    if (c.outcome == KEPT_LAUNCHED) fail($sformatf("%s: kept frame of cycle %0d not launched", label, c.number));
  end
  expected_count = kept_at >= 0 ? 4 : 5;

  // step cycle image
  checks++;
  if (!found) fail($sformatf("%s: the step cycle %0d never became visible", label, c.number + 1));
  else begin
    for (int unsigned s = 0; s < 4; s++) begin
      check(words[s] == status_word(dropped), $sformatf(
            "%s: slot %0d of the step cycle %0d reads %h, expected %h", label, s, c.number + 1, words[s],
            status_word(dropped)));
      check(defect_zero(inputs, s), $sformatf(
            "%s: slot %0d of the step cycle %0d has inputs or a WKC that are not zero", label, s, c.number + 1));
    end
  end

  // counters
  reg_read(16'(RING_WINDOW + R_NOT_LAUNCHED), not_launched);
  reg_read(16'(RING_WINDOW + R_FRAMES_LOST), lost);
  reg_read(16'(RING_WINDOW + R_INPUT_SWAPS), swaps);
  reg_read(16'(RING_WINDOW + R_INPUT_CYCLE), cycle);
  check(not_launched - c.not_launched == expected_count, $sformatf(
        "%s: RING_NOT_LAUNCHED rose by %0d, expected %0d", label, not_launched - c.not_launched,
        expected_count));
  check(lost == c.lost, $sformatf("%s: RING_FRAMES_LOST rose by %0d", label, lost - c.lost));
  check(swaps - c.swaps == cycle - c.cycle && cycle - c.cycle >= 3, $sformatf(
        "%s: %0d swaps for input cycles %0d to %0d", label, swaps - c.swaps, c.cycle, cycle));

  // cycles seen since the step: n as the kept frame left it, n + 1 flagged
  // as above, every later one good
  good_after = 0;
  foreach (grid_visible[0][i]) begin
    grid_visible_t entry;
    entry = grid_visible[0][i];
    if (entry.seen_at < c.first_from) continue;
    checks++;
    if (entry.cycle == c.number) begin
      bit wrong;
      wrong = 1'b0;
      for (int unsigned s = 0; s < 3; s++) if (!grid_word_good(entry.words[s])) wrong = 1'b1;
      if (kept_at >= 0 ? !grid_word_good(entry.words[3]) : entry.words[3] != status_word(dropped)) wrong = 1'b1;
      $display("%s: cycle %0d seen with slot 3 %h", label, c.number, entry.words[3]);
      if (wrong) fail($sformatf("%s: cycle %0d reads %h %h %h %h", label, c.number, entry.words[0],
                                entry.words[1], entry.words[2], entry.words[3]));
    end else if (entry.cycle > c.number + 1) begin
      if (grid_cycle_good(entry)) good_after++;
      else fail($sformatf("%s: cycle %0d after the step cycle is flagged", label, entry.cycle));
    end else if (entry.cycle < c.number) begin
      fail($sformatf("%s: cycle %0d became visible after the step", label, entry.cycle));
    end
  end
  check(good_after >= 2, $sformatf("%s: %0d good cycles seen after the step cycle", label, good_after));

  // error records of ring 0, grouped by tag
  drain_errors();
  foreach (logged_errors[i]) begin
    error_record_t entry;
    entry = logged_errors[i];
    checks++;
    if (entry.port >= 2) begin
      if (!(entry.code inside {8'h0F, 8'h10}))
        fail($sformatf("%s: ring 1 logged code %02h", label, entry.code));
    end else if (entry.code == 8'h0F) begin
      build_late[entry.tag] = build_late.exists(entry.tag) ? build_late[entry.tag] + 1 : 1;
    end else if (entry.code == 8'h10) begin
      if (tx_late.exists(entry.tag) && tx_late[entry.tag].exists(entry.port)) tx_late[entry.tag][entry.port]++;
      else tx_late[entry.tag][entry.port] = 1;
    end else begin
      fail($sformatf("%s: ring 0 logged code %02h for tag %0d", label, entry.code, entry.tag));
    end
  end
  foreach (build_late[tag]) begin
    check(build_late[tag] == 1 && !tx_late.exists(tag), $sformatf(
          "%s: tag %0d logged ERR_BUILD_LATE %0d times and ERR_TX_LATE %0d times", label, tag, build_late[tag],
          tx_late.exists(tag) ? tx_late[tag].size() : 0));
  end
  foreach (tx_late[tag]) begin
    foreach (tx_late[tag][port]) begin
      check(tx_late[tag][port] == 1, $sformatf(
            "%s: tag %0d logged ERR_TX_LATE %0d times on port %0d", label, tag, tx_late[tag][port], port));
    end
  end
  check(build_late.size() + tx_late.size() == expected_count, $sformatf(
        "%s: records for %0d frames (%0d ERR_BUILD_LATE, %0d ERR_TX_LATE), expected %0d", label,
        build_late.size() + tx_late.size(), build_late.size(), tx_late.size(), expected_count));
  logged_errors.delete();
endtask

// one step of a case, 22 to 25 us into cycle n, then the step cycle's image
task automatic kept_case(string label, longint phase, longint amounts[$], longint second_phase = 0);
  kept_case_t c;
  logic [31:0] words[$];
  bytes_t inputs;
  bit found;
  kept_begin(c);
  grid_step(c.boundary + phase, amounts[0]);
  c.first_from = grid_step_list[$].from;
  c.outcome = kept_rule(c.boundary, grid_step_list[$]);
  c.number = kept_number(c);

  // A second step must come before the kept frame reaches its MAC, 256 ns
  // before its launch in the time of the first step.
  if (amounts.size() > 1) begin
    grid_step(c.boundary + second_phase, amounts[1]);
    checks++;
    if (longint'(grid_step_list[$].upto + grid_offset_before) + 50 >= c.boundary + KeptOffset - 256)
      fail($sformatf("%s: the second step came %0.1f ns after the first, too late for the case", label,
                     grid_step_list[$].upto - c.first_from));
    c.outcome = KEPT_DROPPED;
  end
  red_progress($sformatf("%s: step cycle %0d, kept frame of cycle %0d %s", label, c.number + 1, c.number,
                         c.outcome == KEPT_LAUNCHED ? "must launch" : c.outcome == KEPT_DROPPED ?
                         "must not launch" : "may launch"));
  defect_capture(0, c.number + 1, words, inputs, found);
  #(4.0 * 31_250.0);
  kept_judge(label, c, words, inputs, found);
endtask

// forward steps at 22 us: +10 us passes the kept frame's offset, +6.25 us
// leaves it 1 us ahead, +6.85 us leaves it 400 ns ahead, where either
// outcome is allowed but never a launch off its offset
task automatic test_kept_forward();
  kept_prepare();
  kept_case("forward past the offset", 22_000, '{10_000});
  kept_case("forward 1 us short", 22_000, '{6_250});
  kept_case("forward 400 ns short", 22_000, '{6_850});
  grid_report("kept_forward");
endtask

// a step of +1 us at 22 us keeps the frame, and a second one 3.5 us later
// in the new time, +1 us or -0.5 us, drops it before it reaches its MAC,
// although it would then lie 1.75 us or 3.25 us ahead of the new time
task automatic test_kept_second_step();
  kept_prepare();
  kept_case("second step forward", 22_000, '{1_000, 1_000}, 26_500);
  kept_case("second step backward", 22_000, '{1_000, -500}, 26_500);
  grid_report("kept_second_step");
endtask

// backward steps of 120 us at 22 and 25 us, over the kept frame's offset,
// put the build time of cycle n far after the new time and so keep
// nothing: the slot 3 that launches at its place in the new time is that
// of a later cycle
task automatic test_kept_back_120();
  kept_prepare();
  kept_case("back 120 us at 22 us", 22_000, '{-120_000});
  kept_case("back 120 us at 25 us", 25_000, '{-120_000});
  grid_report("kept_back_120");
endtask

`BDC_TB_TEST("disable_mid_cycle", test_disable_mid_cycle())
`BDC_TB_TEST("kept_forward", test_kept_forward())
`BDC_TB_TEST("kept_second_step", test_kept_second_step())
`BDC_TB_TEST("kept_back_120", test_kept_back_120())
