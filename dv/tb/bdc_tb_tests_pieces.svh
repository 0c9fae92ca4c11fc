// forwarding in pieces: caught frames longer than every gap of S, made of
// datagrams that each fit one

localparam int unsigned PIECE_DATAGRAMS = 24;

// slots 1 and 2 each carry one long frame of small datagrams, so the widest
// gap of the cycle, at its end, is shorter than either frame and its guard
// band, while every datagram fits that gap as a piece. The longest datagram
// is a NOP of 92 bytes.
localparam int unsigned PIECE_LONGEST_DATAGRAM = 92;

task automatic table_pieces(int unsigned r, int unsigned first_count = PIECE_DATAGRAMS,
                            int unsigned second_count = PIECE_DATAGRAMS, longint second_at = 13_700,
                            longint first_at = 3_000);
  int unsigned n;
  n = node_count(r);
  set_desc(r, 0, CMD_BC_RD, 32'h0008_0000, n, 0, 0, 0, 2);
  for (int unsigned d = 1; d <= 2 * PIECE_DATAGRAMS; d++) begin
    if (d % 4 == 1) set_desc(r, d, CMD_BC_RD, 32'h0008_0000, n, 0, 0, 16 + 4 * d, 2);
    else if (d % 4 == 3) set_desc(r, d, CMD_BC_RD, 32'h0018_0000, n, 0, 0, 16 + 4 * d, 4);
    else set_desc(r, d, CMD_NOP, 32'h0, 0, 20 * d, 80, 400, 0);
  end
  set_slot(r, 0, 0, 0, 1);
  set_slot(r, 1, first_at, 1, first_count);
  set_slot(r, 2, second_at, 1 + PIECE_DATAGRAMS, second_count);
  commit_table(r);
  red_slots[r] = 3;
endtask

// The active table must need pieces and allow them: its longest cyclic
// frame with the guard band exceeds RING_GAP, and its longest datagram as a
// piece of its own with the guard band fits it ("Interface", Limits of
// redundancy). Slot 0 is left out because the system frame is never cut.
function automatic void piece_check_table(int unsigned r);
  bdc_ref_ring ring;
  longint launch[$];
  int unsigned length[$];
  longint longest;
  longint single;
  ring = model.rings[r];
  ring.slow_cycle_launches(ring.active, launch, length);
  longest = 0;
  foreach (launch[i]) if (launch[i] % longint'(ring.fast_ns) != 0 && wire_ns(length[i]) > longest)
    longest = wire_ns(length[i]);
  single = wire_ns(DG_AREA_OFFSET + PIECE_LONGEST_DATAGRAM);
  $display("ring %0d: RING_GAP %0d ns, RING_GUARD %0d ns, RING_TIMEOUT_BROKEN %0d ns, the longest frame takes %0d ns on the wire, the longest datagram as a piece %0d ns",
           r, ring.gap_ns, ring.guard_ns, ring.timeout_broken_ns, longest, single);
  check(longest + longint'(ring.guard_ns) > longint'(ring.gap_ns),
        $sformatf("ring %0d: the longest frame fits a gap whole, so no piece is needed", r));
  check(single + longint'(ring.guard_ns) <= longint'(ring.gap_ns),
        $sformatf("ring %0d: the longest datagram fits no gap as a piece", r));
endfunction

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

  for (int unsigned r = 0; r < RINGS; r++) piece_check_table(r);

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

// damages the first returned piece that starts past datagram 0 and carries
// the wanted L, so that the frame misses one of its pieces
class bdc_tb_piece_hook extends bdc_model_return_hook;

  bit          want_last;
  bit          done;
  int          damaged_key = -1;
  int unsigned damaged_first;
  real         damaged_at;

  function new(bit last);
    want_last = last;
  endfunction

  virtual function bit alter(bdc_model_frame frame, int port);
    logic [15:0] word;
    byte unsigned field;
    if (done || frame.data.size() <= DG_AREA_OFFSET || !frame.forwarded() || !frame.cyclic()) return 1'b1;
    field = frame.data[bdc_ref_copies::PIECE_OFFSET];
    if (field[6:0] == 7'd0 || field[7] != want_last) return 1'b1;
    frame.inject = INJECT_BAD_FCS;
    word = frame.tag_word();
    damaged_key = int'(word[13:0]);
    damaged_first = int'(field[6:0]);
    damaged_at = $realtime;
    done = 1'b1;
    return 1'b1;
  endfunction

endclass

// Caught frames go out in pieces and one piece of each ring returns with a
// bad FCS: a middle piece on ring 0, whose slot 1 takes three pieces, and
// the last piece on ring 1, whose shorter slot 1 takes two. Ring 1 launches
// slot 1 later, so that the window after the system frame holds what the
// end of the cycle left of it. Each such frame must retire LOST and
// OVERTAKEN with zero inputs and WKCs, and its cycle is flagged.
localparam int unsigned PIECE_SHORT_DATAGRAMS = 16;

task automatic test_break_pieces_lost();
  bdc_model_random random;
  bdc_tb_piece_hook piece_hooks[RINGS];
  int unsigned cut_in[RINGS][int unsigned];
  random = new(run_seed, 93);
  red_piece_log = 1'b1;
  reset_all();
  red_done = '{1'b0, 1'b0};
  build_ring(0, 6, 16);
  build_ring(1, 10, 16);
  for (int unsigned r = 0; r < RINGS; r++) begin
    piece_hooks[r] = new(r == 1);
    if (r == 0) u_ring0.return_hook = piece_hooks[r];
    else u_ring1.return_hook = piece_hooks[r];
  end
  wait_ready();
  calibrate_time();
  for (int unsigned r = 0; r < RINGS; r++) begin
    set_ring(r, 31_250, 1, 12_000, ring_forward_ns(r) + 30_000);
    ring_write(r, R_TIMEOUT_BROKEN, ring_loop_ns(r) + 30_000);
    if (r == 0) table_pieces(r);
    else table_pieces(r, PIECE_SHORT_DATAGRAMS, PIECE_DATAGRAMS, 13_700, 4_500);
  end
  for (int unsigned r = 0; r < RINGS; r++) begin
    red_detect_bound[r] = real'(model.rings[r].fast_ns) + real'(ring_loop_ns(r)) + 20_000.0;
    start_ring(r);
    start_red_scoreboard(r, 100_000, 1360);
  end

  for (int unsigned r = 0; r < RINGS; r++) begin
    automatic int unsigned ring_index = r;
    fork
      begin
        red_break_and_heal(ring_index, node_count(ring_index) / 2 + 1, 4, random, 1'b0, 1'b0, 500);
        red_done[ring_index] = 1'b1;
      end
    join_none
  end
  wait (red_done[0] && red_done[1]);
  red_stop();
  red_summary();

  for (int unsigned r = 0; r < RINGS; r++) begin
    foreach (red_records[r][key]) begin
      if (red_records[r][key].pieces_sent > 1) begin
        int unsigned sent;
        sent = red_records[r][key].pieces_sent;
        cut_in[r][sent] = cut_in[r].exists(sent) ? cut_in[r][sent] + 1 : 1;
      end
    end
    foreach (cut_in[r][count]) $display("ring %0d: %0d caught frames forwarded in %0d pieces", r, cut_in[r][count], count);
  end
  check(cut_in[0].exists(3), "ring 0: no caught frame was forwarded in three pieces");
  check(cut_in[1].exists(2), "ring 1: no caught frame was forwarded in two pieces");

  // the frame that missed a piece: LOST in the model, flagged in the block
  for (int unsigned r = 0; r < RINGS; r++) begin
    bdc_ref_copies record;
    longint unsigned n;
    check(piece_hooks[r].done, $sformatf("ring %0d: no piece with L = %0b past datagram 0 returned", r,
                                         piece_hooks[r].want_last));
    if (!piece_hooks[r].done) continue;
    if (!red_records[r].exists(piece_hooks[r].damaged_key)) begin
      fail($sformatf("ring %0d: the damaged piece belongs to no frame on record", r));
      continue;
    end
    record = red_records[r][piece_hooks[r].damaged_key];
    n = record.frame.cycle;
    $display("%s: piece from datagram %0d of %0d pieces returned with a bad FCS at %0.1f ns, status %s", record.frame.describe(),
             piece_hooks[r].damaged_first, record.pieces_sent, piece_hooks[r].damaged_at,
             record.frame.status.lost ? "LOST" : "not LOST");
    check(record.frame.retired && record.frame.status.lost && record.frame.status.overtaken, $sformatf(
          "%s: the model did not retire the frame LOST and OVERTAKEN after a lost piece", record.frame.describe()));
    check(cycle_seen[r].exists(n), $sformatf("ring %0d: cycle %0d of the damaged frame was not read", r, n));
    if (!cycle_seen[r].exists(n)) continue;
    check(cycle_flagged[r][n], $sformatf("ring %0d: cycle %0d, which lost a piece, is not flagged", r, n));
    check(cycle_matched[r][n], $sformatf("ring %0d: cycle %0d, which lost a piece, differs from the model", r, n));
    check(cycle_passed_good[r][n] == 0, $sformatf("ring %0d: cycle %0d passed a flagged frame as good", r, n));
  end
  for (int unsigned r = 0; r < RINGS; r++) red_final(r, 1, 0);
endtask

// A 256-node ring whose slot 1 fits no gap of S beside a six-node ring with
// the table of top_break_pieces, unmeasured, one break on each. The parts
// share one draw of instants over a cycle and of segments over each ring,
// and each takes one of them, so that the parts run in parallel.
localparam int unsigned PIECE_LONG_PARTS = 3;

task automatic piece_long_rings();
  reset_all();
  red_done = '{1'b0, 1'b0};
  build_ring(0, 6, 16);
  u_ring1.max_cable_ns = 20.0;
  u_ring1.max_forward_ns = 350.0;
  u_ring1.max_return_ns = 100.0;
  build_ring(1, 256, 4);
  wait_ready();
  calibrate_time();
  for (int unsigned r = 0; r < RINGS; r++) begin
    set_ring(r, 31_250, 1, 12_000, ring_forward_ns(r) + 30_000);
    ring_write(r, R_TIMEOUT_BROKEN, ring_loop_ns(r) + 30_000);
  end
  table_pieces(0);
  table_pieces(1, PIECE_DATAGRAMS, 1, 20_000);
  for (int unsigned r = 0; r < RINGS; r++) begin
    red_detect_bound[r] = real'(model.rings[r].fast_ns) + real'(ring_loop_ns(r)) + 20_000.0;
    start_ring(r);
    start_red_scoreboard(r, 100_000, 1360);
  end
endtask

task automatic test_break_pieces_long(int unsigned part);
  bdc_model_random random;
  longint phase[RINGS][PIECE_LONG_PARTS];
  int unsigned segment[RINGS][PIECE_LONG_PARTS];
  random = new(run_seed, 95);
  red_piece_log = 1'b1;
  piece_long_rings();
  for (int unsigned r = 0; r < RINGS; r++) begin
    int unsigned slice;
    int unsigned stride;
    slice = model.rings[r].fast_ns / PIECE_LONG_PARTS;
    stride = (node_count(r) + 1) / PIECE_LONG_PARTS;
    for (int unsigned i = 0; i < PIECE_LONG_PARTS; i++) begin
      phase[r][i] = longint'(i * slice) + longint'(random.below(slice));
      segment[r][i] = 1 + i * stride + random.below(stride);
    end
  end
  for (int unsigned r = 0; r < RINGS; r++) piece_check_table(r);

  for (int unsigned r = 0; r < RINGS; r++) begin
    automatic int unsigned ring_index = r;
    fork
      begin
        red_break_and_heal(ring_index, segment[ring_index][part], 4, random, 1'b0, 1'b0, phase[ring_index][part]);
        red_done[ring_index] = 1'b1;
      end
    join_none
  end
  wait (red_done[0] && red_done[1]);
  red_stop();
  red_summary();
  for (int unsigned r = 0; r < RINGS; r++) begin
    $display("pieces long part %0d ring %0d (%0d nodes): break of segment %0d at %0d ns into cycle 4, %0d frames or pieces forwarded, %0d of them pieces, %0d frames lost",
             part + 1, r, node_count(r), segment[r][part], phase[r][part], red_forwarded[r], red_pieces[r],
             frames_lost[r]);
    red_final(r, 1, 0);
  end
endtask

// Breaks spread over the segments and over one cycle on a 256-node ring
// whose slot 1 fits no gap of S, and on a six-node ring with the table of
// top_break_pieces, each healed at a random instant after a DC measurement.
// The four break figures of the requirements are taken per break and the
// worst of each is printed per ring on a line that starts with "pieces
// sweep".
localparam int unsigned PIECE_SWEEP_BREAKS = 6;

task automatic test_break_sweep_pieces();
  bdc_model_random random;
  real worst_delay[RINGS];
  int unsigned worst_flagged[RINGS];
  int unsigned over_bound[RINGS];
  int unsigned passed_good[RINGS];
  int unsigned incomplete[RINGS];
  int unsigned heal_lost[RINGS];
  int unsigned unseen[RINGS];
  random = new(run_seed, 94);
  red_piece_log = 1'b1;
  piece_long_rings();
  red_measure();
  for (int unsigned r = 0; r < RINGS; r++) piece_check_table(r);

  for (int unsigned r = 0; r < RINGS; r++) begin
    automatic int unsigned ring_index = r;
    worst_delay[r] = 0.0;
    worst_flagged[r] = 0;
    over_bound[r] = 0;
    passed_good[r] = 0;
    incomplete[r] = 0;
    heal_lost[r] = 0;
    unseen[r] = 0;
    fork
      begin
        bdc_ref_ring ring;
        longint unsigned flight;
        ring = model.rings[ring_index];
        flight = flight_cycles(ring_index);
        for (int unsigned i = 0; i < PIECE_SWEEP_BREAKS; i++) begin
          int unsigned segment;
          int unsigned slice;
          longint unsigned break_cycle;
          red_cost_t cost;
          real delay;
          int unsigned lost;
          segment = (1 + i * (node_count(ring_index) + 1) / PIECE_SWEEP_BREAKS + 2 * ring_index)
              % (node_count(ring_index) + 1);
          slice = ring.fast_ns / PIECE_SWEEP_BREAKS;
          red_break_and_heal(ring_index, segment, cycle_at(ring_index, $realtime) + 1, random, 1'b0, 1'b1,
                             longint'(i * slice) + longint'(random.below(slice)));

          // the figures of this break again, for the worst of the sweep
          break_cycle = red_breaks[ring_index][$].cycle;
          delay = red_position_delay(ring_index, red_breaks[ring_index][$], segment);
          cost = red_cost(ring_index, break_cycle > flight ? break_cycle - flight : 0, break_cycle,
                          red_breaks[ring_index][$].heal_cycle - 1);
          lost = red_heal_losses(ring_index, red_breaks[ring_index][$].heal_cycle,
                                 cycle_at(ring_index, $realtime) - flight);
          if (delay > worst_delay[ring_index]) worst_delay[ring_index] = delay;
          if (cost.flagged > worst_flagged[ring_index]) worst_flagged[ring_index] = cost.flagged;
          if (cost.flagged > cost.allowed) over_bound[ring_index]++;
          passed_good[ring_index] += cost.passed_good;
          incomplete[ring_index] += int'(!cost.next_complete);
          unseen[ring_index] += cost.unseen;
          heal_lost[ring_index] += lost;
        end
        red_done[ring_index] = 1'b1;
      end
    join_none
  end
  wait (red_done[0] && red_done[1]);
  red_stop();
  red_summary();
  for (int unsigned r = 0; r < RINGS; r++) begin
    $display(
        "pieces sweep ring %0d (%0d nodes): %0d breaks, at most %0d cycles flagged per break, %0d breaks over the cycles of the frames they cut, %0d flagged frames passed as good, next cycle incomplete after %0d breaks, position within %0.2f cycles at worst, %0d cycles lost at healing, %0d cycles unseen, %0d pieces forwarded",
        r, node_count(r), red_breaks[r].size(), worst_flagged[r], over_bound[r], passed_good[r], incomplete[r],
        worst_delay[r], heal_lost[r], unseen[r], red_pieces[r]);
    check(red_breaks[r].size() == PIECE_SWEEP_BREAKS, $sformatf("ring %0d: %0d breaks swept, %0d expected", r,
                                                                 red_breaks[r].size(), PIECE_SWEEP_BREAKS));
    check(red_pieces[r] > 0, $sformatf("ring %0d: no caught frame was cut", r));
    red_final(r, PIECE_SWEEP_BREAKS, PIECE_SWEEP_BREAKS, 1'b1, red_healed_at(r));
  end
endtask

// A caught DMA frame at a short window. Each ring's DMA frame fits only the
// gap at the end of the cycle, so it launches there on P, and a break in
// segment 2 right behind it turns it back partial. It is caught while the
// window of S after the next system frame is open, and that window is
// shorter than the frame with its guard band, so the frame must wait for
// the end gap and go out whole ("Interface", Limits of redundancy). Its
// completion is taken from the forwarded copy.
bdc_model_frame piece_dma_caught  [longint unsigned];
real            piece_dma_caught_at[longint unsigned];
bdc_model_frame piece_dma_back    [longint unsigned];
int unsigned    piece_dma_forwarded[RINGS];
int unsigned    piece_dma_short   [RINGS];

function automatic bdc_tb_dma_post piece_dma_post(int unsigned r, bdc_model_frame frame);
  logic [9:0] tag;
  logic [3:0] gen;
  get_tag(frame.data, tag, gen);
  foreach (dma_posts[i]) begin
    if (dma_posts[i].ring == r && dma_posts[i].launched && dma_posts[i].tag == tag && dma_posts[i].gen == gen)
      return dma_posts[i];
  end
  return null;
endfunction

// windows of S between the catch and the forwarded start, each from the end
// of a cyclic frame, or the catch, to the next cyclic launch less the guard
// band, that were open but shorter than the frame
function automatic int unsigned piece_short_windows(int unsigned r, longint from, longint upto, longint needed);
  bdc_ref_ring ring;
  longint launch[$];
  int unsigned length[$];
  longint n;
  int unsigned count;
  ring = model.rings[r];
  ring.slow_cycle_launches(ring.active, launch, length);
  count = 0;
  n = (from - longint'(ring.boundary(0))) / longint'(ring.slow_ns());
  for (longint m = n; m <= n + 2; m++) begin
    foreach (launch[i]) begin
      longint base;
      longint open_at;
      longint close_at;
      base = longint'(ring.boundary(0)) + m * longint'(ring.slow_ns());
      open_at = base + launch[i] + wire_ns(length[i]);
      close_at = (i + 1 < launch.size() ? base + launch[i+1] : base + longint'(ring.slow_ns()) + launch[0])
          - longint'(ring.guard_ns);
      if (open_at < from) open_at = from;
      if (close_at > upto) continue;
      if (close_at > open_at && close_at - open_at < needed) count++;
    end
  end
  return count;
endfunction

function automatic void piece_dma_on_forward(int unsigned r, int side, bdc_model_frame frame);
  bdc_tb_dma_post post;
  bdc_model_frame expected;
  longint start;
  longint span;
  longint next;
  checks++;
  post = piece_dma_post(r, frame);
  if (post == null || !piece_dma_caught.exists(post.serial)) begin
    fail($sformatf("ring %0d side %0d: a forwarded acyclic frame that was never caught", r, side));
    return;
  end
  start = longint'(frame.sfd_time - PREAMBLE_TIME + clock_offset);
  span = wire_ns(frame.data.size());
  check(side == 1, $sformatf("descriptor %0d: caught on P and forwarded on side %0d", post.index, side));

  // whole: one piece with first index 0 and L set, the caught copy with F
  expected = piece_dma_caught[post.serial].copy();
  expected.data[AREA_OFFSET+1][6] = 1'b1;
  expected.data[bdc_ref_copies::PIECE_OFFSET] = 8'h80;
  if (frame.data.size() != expected.data.size()) begin
    fail($sformatf("descriptor %0d forwarded with %0d bytes, caught with %0d", post.index, frame.data.size(),
                   expected.data.size()));
  end else begin
    foreach (expected.data[i]) begin
      if (frame.data[i] != expected.data[i]) begin
        fail($sformatf("descriptor %0d forwarded: byte %0d is %02h, expected %02h", post.index, i, frame.data[i],
                       expected.data[i]));
        break;
      end
    end
  end

  // the guard band before the next cyclic launch of S
  next = next_cyclic_launch(r, start - 8);
  check(start + span + longint'(model.rings[r].guard_ns) <= next + 8, $sformatf(
        "descriptor %0d forwarded at %0d ns ends %0d ns inside the guard band before the cyclic launch at %0d ns",
        post.index, start, start + span + longint'(model.rings[r].guard_ns) - next, next));
  piece_dma_short[r] += piece_short_windows(r, longint'(piece_dma_caught_at[post.serial] + clock_offset), start,
                                            span + longint'(model.rings[r].guard_ns));
  $display("descriptor %0d (ring %0d): caught at %0d ns, forwarded whole at %0d ns, %0d ns on the wire, %0d shorter windows of S passed",
           post.index, r, longint'(piece_dma_caught_at[post.serial] + clock_offset), start, span, piece_dma_short[r]);
  piece_dma_forwarded[r]++;
endfunction

function automatic void piece_dma_on_return(int unsigned r, int side, bdc_model_frame frame);
  bdc_tb_dma_post post;
  checks++;
  post = piece_dma_post(r, frame);
  if (post == null) begin
    fail($sformatf("ring %0d side %0d: acyclic return matches no frame in flight", r, side));
    return;
  end
  if (frame.cut_len >= 0 || frame.damaged) return;
  if (frame.forwarded()) begin
    if (piece_dma_back.exists(post.serial)) fail($sformatf("descriptor %0d: a second forwarded return", post.index));
    else piece_dma_back[post.serial] = frame;
    return;
  end
  if (side == 0 && !top_copy_sent[post.serial][1] && int'(frame.hop()) < node_count(r)) begin
    piece_dma_caught[post.serial] = frame;
    piece_dma_caught_at[post.serial] = $realtime;
    return;
  end
  fail($sformatf("descriptor %0d: return on side %0d with hop count %0d, expected only a caught copy on P", post.index,
                 side, frame.hop()));
endfunction

task automatic piece_dma_consumers(int unsigned r);
  for (int side = 0; side < 2; side++) begin
    automatic int port_side = side;
    fork
      forever begin
        bdc_model_frame frame;
        get_transmitted(r, port_side, frame);
        if (frame.data.size() > DG_AREA_OFFSET && !frame.cyclic()) begin
          if (frame.forwarded()) piece_dma_on_forward(r, port_side, frame);
          else top_dma_on_wire(r, port_side, frame);
          continue;
        end
        red_on_wire(r, port_side, frame);
      end
      forever begin
        bdc_model_frame frame;
        get_returned(r, port_side, frame);
        if (frame.data.size() > DG_AREA_OFFSET && !frame.cyclic()) begin
          piece_dma_on_return(r, port_side, frame);
          continue;
        end
        red_on_return(r, port_side, frame);
      end
    join_none
  end
endtask

// the completion and the buffer against the forwarded copy as it returned:
// RESULT RETURNED, the WKCs and the datagram area written back
task automatic piece_dma_check(bdc_tb_dma_post post);
  bdc_model_frame back;
  byte unsigned done;
  logic [15:0] wkc_sum;
  logic [15:0] wkc_first;
  logic [15:0] seen;
  logic [13:0] tag_seen;
  for (int unsigned waited = 0; waited < 200; waited++) begin
    done = u_memory.peek(post.entry_address + 64'd32);
    if (done[0]) break;
    #1000.0;
  end
  checks++;
  if (!done[0]) begin
    fail($sformatf("descriptor %0d: no completion written", post.index));
    return;
  end
  if (!piece_dma_back.exists(post.serial)) begin
    fail($sformatf("descriptor %0d: completed with no forwarded return on record", post.index));
    return;
  end
  back = piece_dma_back[post.serial];
  check(done[3:1] == 3'd1, $sformatf("descriptor %0d: RESULT %0d, expected RETURNED", post.index, done[3:1]));
  wkc_sum = '0;
  for (int k = 0; k < back.datagram_count(); k++) wkc_sum += back.wkc(k);
  wkc_first = back.wkc(0);
  seen = {u_memory.peek(post.entry_address + 64'd37), u_memory.peek(post.entry_address + 64'd36)};
  check(seen == wkc_sum, $sformatf("descriptor %0d: WKC_SUM %0d, expected %0d", post.index, seen, wkc_sum));
  seen = {u_memory.peek(post.entry_address + 64'd39), u_memory.peek(post.entry_address + 64'd38)};
  check(seen == wkc_first, $sformatf("descriptor %0d: WKC_FIRST %0d, expected %0d", post.index, seen, wkc_first));
  tag_seen = 14'({u_memory.peek(post.entry_address + 64'd57), u_memory.peek(post.entry_address + 64'd56)});
  check(tag_seen == {post.gen, post.tag}, $sformatf("descriptor %0d: TAG and GEN %h, expected %h", post.index,
                                                    tag_seen, {post.gen, post.tag}));
  for (int unsigned i = 0; i < post.length; i++) begin
    byte unsigned value;
    value = u_memory.peek(post.buffer + 64'(i));
    if (value != back.data[DG_AREA_OFFSET+i]) begin
      fail($sformatf("descriptor %0d: buffer byte %0d is %02h, expected %02h from the forwarded return",
                     post.index, i, value, back.data[DG_AREA_OFFSET+i]));
      break;
    end
  end
  $display("descriptor %0d: completion %02h%02h, WKC_SUM %0d, HOP %0d", post.index,
           u_memory.peek(post.entry_address + 64'd33), done, wkc_sum,
           {u_memory.peek(post.entry_address + 64'd35), u_memory.peek(post.entry_address + 64'd34)} & 16'h01FF);
endtask

localparam int unsigned PIECE_DMA_AREA = 500;

task automatic test_break_pieces_dma();
  bdc_model_random random;
  bdc_tb_dma_post posts[RINGS];
  random = new(run_seed, 96);
  reset_all();
  red_done = '{1'b0, 1'b0};
  build_ring(0, 6, 16);
  build_ring(1, 10, 16);
  dma_hooks_install();
  wait_ready();
  calibrate_time();
  dma_memory_setup(60, 70, 40, 200, 4, 60);
  for (int unsigned r = 0; r < RINGS; r++) begin
    set_ring(r, 31_250, 1, 12_000, ring_forward_ns(r) + 30_000);
    ring_write(r, R_TIMEOUT_BROKEN, ring_loop_ns(r) + 30_000);
    table_pieces(r);
  end
  dma_setup(4, 1'b0, 32'd200_000);
  for (int unsigned r = 0; r < RINGS; r++) begin
    red_detect_bound[r] = real'(model.rings[r].fast_ns) + real'(ring_loop_ns(r)) + 20_000.0;
    start_ring(r);
    top_scoreboard(r, 100_000, 1360);
    piece_dma_consumers(r);
  end
  for (int unsigned r = 0; r < RINGS; r++) piece_check_table(r);

  // one frame a ring early in cycle 4, which only the gap at its end holds
  wait_system(model.rings[0].boundary(4) + 1_000);
  for (int unsigned r = 0; r < RINGS; r++) begin
    posts[r] = dma_make(random, r, dma_area(random, PIECE_DMA_AREA));
    dma_post(posts[r]);
    check(wire_ns(DG_AREA_OFFSET + PIECE_DMA_AREA) + longint'(model.rings[r].guard_ns) <= longint'(model.rings[r].gap_ns),
          $sformatf("ring %0d: the DMA frame fits no gap", r));
  end
  sync_registers();

  // the break 400 ns after the end gap opens, behind the DMA frame, so that
  // the frame that ends there is cut and its cycle flagged
  for (int unsigned r = 0; r < RINGS; r++) begin
    automatic int unsigned ring_index = r;
    fork
      begin
        red_break_and_heal(ring_index, 2, 4, random, 1'b0, 1'b0,
                           13_700 + wire_ns(model.rings[ring_index].slot_length(model.rings[ring_index].active, 2))
                           + 400);
        red_done[ring_index] = 1'b1;
      end
    join_none
  end
  wait (red_done[0] && red_done[1]);
  for (int unsigned r = 0; r < RINGS; r++) piece_dma_check(posts[r]);
  red_stop();
  red_summary();
  for (int unsigned r = 0; r < RINGS; r++) begin
    check(piece_dma_caught.exists(posts[r].serial), $sformatf("ring %0d: the DMA frame was not caught", r));
    check(piece_dma_forwarded[r] == 1, $sformatf("ring %0d: %0d DMA frames forwarded, expected 1", r,
                                                 piece_dma_forwarded[r]));
    check(piece_dma_short[r] > 0, $sformatf("ring %0d: the caught DMA frame met no window too short for it", r));
    red_final(r, 1, 0);
  end
endtask

`BDC_TB_TEST("break_pieces", test_break_pieces())
`BDC_TB_TEST("break_pieces_dc", test_break_pieces(1'b1))
`BDC_TB_TEST("break_pieces_lost", test_break_pieces_lost())
`BDC_TB_TEST("break_sweep_pieces", test_break_sweep_pieces())
`BDC_TB_TEST("break_pieces_long_1", test_break_pieces_long(0))
`BDC_TB_TEST("break_pieces_long_2", test_break_pieces_long(1))
`BDC_TB_TEST("break_pieces_long_3", test_break_pieces_long(2))
`BDC_TB_TEST("break_pieces_dma", test_break_pieces_dma())
