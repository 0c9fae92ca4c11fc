// forwarding in pieces: caught frames longer than every gap of S, made of
// datagrams that each fit one

localparam int unsigned PIECE_DATAGRAMS = 24;

// slots 1 and 2 each carry one long frame of small datagrams, so the widest
// gap of the cycle, at its end, is shorter than either frame and its guard
// band, while every datagram fits that gap as a piece
task automatic table_pieces(int unsigned r);
  int unsigned n;
  n = node_count(r);
  set_desc(r, 0, CMD_BC_RD, 32'h0008_0000, n, 0, 0, 0, 2);
  for (int unsigned d = 1; d <= 2 * PIECE_DATAGRAMS; d++) begin
    if (d % 4 == 1) set_desc(r, d, CMD_BC_RD, 32'h0008_0000, n, 0, 0, 16 + 4 * d, 2);
    else if (d % 4 == 3) set_desc(r, d, CMD_BC_RD, 32'h0018_0000, n, 0, 0, 16 + 4 * d, 4);
    else set_desc(r, d, CMD_NOP, 32'h0, 0, 20 * d, 80, 400, 0);
  end
  set_slot(r, 0, 0, 0, 1);
  set_slot(r, 1, 3_000, 1, PIECE_DATAGRAMS);
  set_slot(r, 2, 13_700, 1 + PIECE_DATAGRAMS, PIECE_DATAGRAMS);
  commit_table(r);
  red_slots[r] = 3;
endtask

// with measured set, the DC engine runs before the break, so the forwarded
// system frame carries time datagrams and the ring heals after the repair
task automatic test_break_pieces(bit measured = 1'b0);
  bdc_model_random random;
  int unsigned fast_ns;
  fast_ns = 31_250;
  random = new(run_seed, 92);
  red_piece_log = 1'b1;
  reset_all();
  red_done = '{1'b0, 1'b0};
  build_ring(0, 6, 16);
  build_ring(1, 10, 16);
  wait_ready();
  calibrate_time();
  for (int unsigned r = 0; r < RINGS; r++) begin
    int unsigned broken;
    broken = ring_loop_ns(r) + 30_000;
    set_ring(r, fast_ns, 1, 12_000, ring_forward_ns(r) + 30_000);
    ring_write(r, R_TIMEOUT_BROKEN, broken);
    table_pieces(r);
  end
  for (int unsigned r = 0; r < RINGS; r++) begin
    red_detect_bound[r] = real'(model.rings[r].fast_ns) + real'(ring_loop_ns(r)) + 20_000.0;
    start_ring(r);
    start_red_scoreboard(r, 100_000, 1360);
  end
  if (measured) red_measure();

  // the table must need pieces and allow them
  for (int unsigned r = 0; r < RINGS; r++) begin
    bdc_ref_ring ring;
    longint launch[$];
    int unsigned length[$];
    longint longest;
    ring = model.rings[r];
    ring.slow_cycle_launches(ring.active, launch, length);
    longest = 0;
    foreach (launch[i]) if (launch[i] % longint'(ring.fast_ns) != 0 && wire_ns(length[i]) > longest)
      longest = wire_ns(length[i]);
    $display("ring %0d: RING_GAP %0d ns, RING_GUARD %0d ns, the longest frame takes %0d ns on the wire", r, ring.gap_ns,
             ring.guard_ns, longest);
    check(longest + longint'(ring.guard_ns) > longint'(ring.gap_ns),
          $sformatf("ring %0d: the longest frame fits a gap whole, so no piece is needed", r));
  end

  for (int unsigned r = 0; r < RINGS; r++) begin
    automatic int unsigned ring_index = r;
    fork
      begin
        red_break_and_heal(ring_index, node_count(ring_index) / 2 + 1,
                           measured ? cycle_at(ring_index, $realtime) + 2 : 4, random, 1'b0, measured, 500);
        red_done[ring_index] = 1'b1;
      end
    join_none
  end
  wait (red_done[0] && red_done[1]);
  red_stop();
  red_summary();
  for (int unsigned r = 0; r < RINGS; r++) begin
    $display("ring %0d: %0d frames or pieces forwarded, %0d of them pieces, %0d past datagram 0, %0d past datagram 7",
             r, red_forwarded[r], red_pieces[r], red_later_pieces[r], red_high_index[r]);
    $display("ring %0d: %0d system frames forwarded, %0d of them with time datagrams", r, red_system_forwarded[r],
             red_time_patched[r]);
    check(red_pieces[r] > 0, $sformatf("ring %0d: no caught frame was cut", r));
    check(red_later_pieces[r] > 0, $sformatf("ring %0d: no piece started past datagram 0", r));
    check(red_high_index[r] > 0, $sformatf("ring %0d: no piece started past datagram 7", r));
    check(red_system_forwarded[r] > 0, $sformatf("ring %0d: no system frame was forwarded", r));
    if (measured) check(red_time_patched[r] > 0, $sformatf("ring %0d: no forwarded system frame carried time datagrams", r));
    red_final(r, 1, int'(measured), measured, measured ? red_healed_at(r) : -1.0);
  end
endtask

`BDC_TB_TEST("break_pieces", test_break_pieces())
`BDC_TB_TEST("break_pieces_dc", test_break_pieces(1'b1))
