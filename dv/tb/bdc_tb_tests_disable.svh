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

`BDC_TB_TEST("disable_mid_cycle", test_disable_mid_cycle())
