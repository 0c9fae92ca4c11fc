// cable redundancy at the top level: breaks, broken mode, forwarding,
// position and healing, every copy checked against the reference model

localparam logic [15:0] R_RED_CTRL = 16'h080;
localparam logic [15:0] R_RED_STATUS = 16'h084;
localparam logic [15:0] R_RED_EVENTS = 16'h088;
localparam logic [15:0] R_RED_BREAKS = 16'h08C;
localparam logic [15:0] R_RED_HEALS = 16'h090;

typedef enum int {
  EXPECT_NORMAL,
  EXPECT_BROKEN,
  EXPECT_REVERSED
} red_mode_e;

typedef struct {
  real       from;
  red_mode_e mode;
} red_step_t;

typedef struct {
  real from;
  real upto;
} red_window_t;

typedef struct {
  real         at;
  logic [31:0] value;
} red_reading_t;

typedef struct {
  real             at;
  longint          system_at;
  int unsigned     segment;
  longint unsigned cycle;
  real             healed_at;
  longint unsigned heal_cycle;
  int unsigned     cut_cycles;
} red_break_t;

// scoreboard state of each ring in the redundancy tests
bdc_ref_copies   red_records      [RINGS][int];
bdc_ref_copies   red_recent       [RINGS][$];
bdc_ref_copies   red_open         [RINGS][$];
bdc_ref_copies   red_catch_order  [RINGS][$];
real             red_forward_free [RINGS];
red_step_t       red_steps        [RINGS][$];
red_window_t     red_windows      [RINGS][$];
red_reading_t    red_readings     [RINGS][$];
red_break_t      red_breaks       [RINGS][$];
bit              block_closed     [RINGS][2];
bit              red_broken_once  [RINGS];
int unsigned     red_slots        [RINGS];
int unsigned     red_forwarded    [RINGS];
int unsigned     red_pieces       [RINGS];
int unsigned     red_later_pieces [RINGS];
int unsigned     red_high_index   [RINGS];
int unsigned     red_time_patched [RINGS];
int unsigned     red_system_forwarded[RINGS];
bit              red_piece_log;
int unsigned     red_dual         [RINGS];
int unsigned     red_acyclic      [RINGS];
int unsigned     red_mode_errors  [RINGS];
real             red_detect_bound [RINGS];
int unsigned     red_breaks_at_clear[RINGS];

// per completed cycle, from the block's status words
bit              cycle_seen       [RINGS][longint unsigned];
bit              cycle_flagged    [RINGS][longint unsigned];
bit              cycle_matched    [RINGS][longint unsigned];
int unsigned     cycle_passed_good[RINGS][longint unsigned];

function automatic int red_key(logic [3:0] gen, logic [9:0] tag);
  return int'({gen, tag});
endfunction

// A progress line goes out at once with the wall clock beside it, because
// the simulator holds its output until the run ends when it goes to a pipe.
function automatic void red_progress(string text);
  $display("%s (%0.1f us simulated)", text, $realtime / 1000.0);
  $fflush();
  void'($system("date -u +'  wall clock %H:%M:%S'"));
endfunction

function automatic bit status_good(logic [31:0] word);
  return (word[0] || word[1]) && !word[2] && !word[3] && !word[5] && !word[6];
endfunction

// mode expected of a launch at a given instant
function automatic bit red_any(int unsigned r, real at);
  foreach (red_windows[r][i]) if (at >= red_windows[r][i].from && at <= red_windows[r][i].upto) return 1'b1;
  return 1'b0;
endfunction

function automatic red_mode_e red_mode_at(int unsigned r, real at);
  red_mode_e mode;
  real latest;
  mode = EXPECT_NORMAL;
  latest = -1.0;
  foreach (red_steps[r][i]) begin
    if (red_steps[r][i].from <= at && red_steps[r][i].from >= latest) begin
      mode = red_steps[r][i].mode;
      latest = red_steps[r][i].from;
    end
  end
  return mode;
endfunction

function automatic void red_expect(int unsigned r, real from, real upto, red_mode_e after);
  red_windows[r].push_back('{from, upto});
  red_steps[r].push_back('{upto, after});
endfunction

function automatic bit port_usable(int unsigned r, int side);
  return phy_link[2*r+side] === 1'b1 && !block_closed[r][side];
endfunction

// copies of a launch against the mode of the ring at its decision point
function automatic void red_check_mode(int unsigned r, bdc_ref_copies record);
  int unsigned mask;
  int unsigned wanted;
  real at;
  at = sim_of(record.frame.launch_ns) - 256.0;
  mask = {30'd0, record.sent[1], record.sent[0]};
  if (red_any(r, at)) return;
  case (red_mode_at(r, at))
    EXPECT_NORMAL: wanted = 1;
    EXPECT_REVERSED: wanted = 2;
    default: wanted = {30'd0, port_usable(r, 1), port_usable(r, 0)};
  endcase
  checks++;
  if (mask != wanted) begin
    red_mode_errors[r]++;
    fail($sformatf("%s: copies %b sent, %b expected in %s mode", record.frame.describe(), mask, wanted,
                   red_mode_at(r, at).name()));
  end
endfunction

// a forwarded frame or piece against the caught copy: cut only when the
// caught frame fits no gap whole, whole datagrams in order, the piece field,
// and the time datagrams patched in the piece with first index 0 only
function automatic void red_check_piece(int unsigned r, bdc_ref_copies record, bdc_model_frame frame);
  bdc_model_frame expected;
  int unsigned first;
  int count;
  int total;
  bit cut;
  string name;
  name = record.frame.describe();
  if (record.caught_raw == null) begin
    fail($sformatf("%s: forwarded with no caught copy on record", name));
    return;
  end
  first = bdc_ref_copies::piece_first(frame);
  count = frame.datagram_count();
  total = record.caught_raw.datagram_count();
  cut = record.cut_expected(model.rings[r].gap_ns, model.rings[r].guard_ns);
  checks++;
  if (count <= 0 || int'(first) + count > total) begin
    fail($sformatf("%s: forwarded piece with first index %0d and %0d datagrams, the caught copy holds %0d", name,
                   first, count, total));
    return;
  end
  if (first != record.piece_sent_next)
    fail($sformatf("%s: piece with first index %0d, expected %0d", name, first, record.piece_sent_next));
  if (!cut && !(first == 0 && count == total))
    fail($sformatf("%s: %0d bytes fit a gap of %0d ns whole, and were cut at datagrams %0d to %0d", name,
                   record.caught_raw.data.size(), model.rings[r].gap_ns, first, int'(first) + count - 1));
  if (cut && first == 0 && count == total)
    fail($sformatf("%s: %0d bytes fit no gap of %0d ns, and were forwarded whole", name,
                   record.caught_raw.data.size(), model.rings[r].gap_ns));
  if (red_piece_log)
    $display("%s: forwarded datagrams %0d to %0d of %0d, L = %0b, %s, SFD at %0d ns", name, first,
             int'(first) + count - 1, total, bdc_ref_copies::piece_last(frame), cut ? "in pieces" : "whole",
             longint'(frame.sfd_time + clock_offset));
  if (bdc_ref_copies::piece_last(frame) != (int'(first) + count == total))
    fail($sformatf("%s: piece from datagram %0d of %0d carries L = %0b", name, first, total,
                   bdc_ref_copies::piece_last(frame)));
  record.piece_sent_next = first + count;
  record.pieces_sent++;
  expected = record.expected_piece(first, count, total);
  if (frame.data.size() != expected.data.size()) begin
    fail($sformatf("%s: forwarded piece from datagram %0d of %0d bytes, expected %0d", name, first,
                   frame.data.size(), expected.data.size()));
  end else begin
    foreach (expected.data[i]) begin
      if (frame.data[i] != expected.data[i]) begin
        fail($sformatf("%s: forwarded piece from datagram %0d byte %0d is %02h, expected %02h", name, first, i,
                       frame.data[i], expected.data[i]));
        break;
      end
    end
  end
  if (!(first == 0 && count == total)) red_pieces[r]++;
  if (first > 0) red_later_pieces[r]++;
  if (first > 7) red_high_index[r]++;
  if (record.system_frame()) red_system_forwarded[r]++;
  if (first == 0 && record.time_datagrams()) red_time_patched[r]++;
endfunction

// Caught DC engine and DMA frames, and the check of their forwarded frames
// against them ("Architecture", Receive path; "Fieldbus protocol", Pieces):
// the frame as it returned, with F set and a piece field of first index 0
// and L set. Such frames are never cut, and only the system frame carries
// time datagrams. Tests that set red_acyclic_forward_check apply it.
bit             red_acyclic_forward_check = 1'b0;
bdc_model_frame red_acyclic_returns   [RINGS][int];
int unsigned    red_acyclic_forwarded [RINGS];

function automatic void red_check_acyclic_forward(int unsigned r, int side, bdc_model_frame frame);
  logic [9:0] tag;
  logic [3:0] gen;
  int key;
  bdc_model_frame expected;
  get_tag(frame.data, tag, gen);
  key = 2 * red_key(gen, tag) + (1 - side);
  checks++;
  if (!red_acyclic_returns[r].exists(key)) begin
    fail($sformatf("ring %0d: forwarded non-cyclic frame with tag %0d generation %0d on side %0d, no copy caught on side %0d",
                   r, tag, gen, side, 1 - side));
    return;
  end
  expected = red_acyclic_returns[r][key].copy();
  expected.data[AREA_OFFSET+1][AREA_FORWARDED_BIT-8] = 1'b1;
  expected.data[bdc_ref_copies::PIECE_OFFSET] = 8'h80;
  if (frame.data.size() != expected.data.size()) begin
    fail($sformatf("ring %0d: forwarded non-cyclic frame with tag %0d generation %0d of %0d bytes, caught copy %0d", r,
                   tag, gen, frame.data.size(), expected.data.size()));
    return;
  end
  foreach (expected.data[i]) begin
    if (frame.data[i] != expected.data[i]) begin
      fail($sformatf("ring %0d: forwarded non-cyclic frame with tag %0d generation %0d byte %0d is %02h, the caught copy gives %02h",
                     r, tag, gen, i, frame.data[i], expected.data[i]));
      return;
    end
  end
  red_acyclic_forwarded[r]++;
  $display("ring %0d: forwarded non-cyclic frame with tag %0d generation %0d on side %0d equals its caught copy, %0d bytes",
           r, tag, gen, side, frame.data.size());
endfunction

// a copy on the wire of P (side 0) or S (side 1)
function automatic void red_on_wire(int unsigned r, int side, bdc_model_frame frame);
  real launch_at;
  longint launch_system;
  logic [9:0] tag;
  logic [3:0] gen;
  int key;
  int found;
  bdc_ref_copies record;
  bdc_model_frame view;
  byte unsigned expected[$];
  byte unsigned header;
  string difference;
  launch_at = frame.sfd_time - PREAMBLE_TIME;
  launch_system = longint'(launch_at + clock_offset);
  checks++;
  if (frame.data.size() <= DG_AREA_OFFSET) begin
    fail($sformatf("ring %0d side %0d: frame of %0d bytes at %0d ns", r, side, frame.data.size(), launch_system));
    return;
  end
  get_tag(frame.data, tag, gen);
  key = red_key(gen, tag);

  // a caught cyclic frame sent on out of the other port; caught frames of
  // the DC engine and the DMA are forwarded too, and are theirs to check
  if (frame.forwarded() && frame.cyclic()) begin
    if (!red_records[r].exists(key) || red_records[r][key].caught == null) begin
      fail($sformatf("ring %0d: forwarded frame with tag %0d generation %0d on side %0d was never caught", r, tag,
                     gen, side));
      return;
    end
    record = red_records[r][key];
    view = software_view(frame, record.frame.descs.size());
    check(side == 1 - record.caught_side, $sformatf("%s: forwarded out of the side it was caught on",
                                                    record.frame.describe()));
    if (record.forwarded == null) record.forwarded = view;
    record.forwarded_at = $realtime;
    if (bdc_ref_copies::piece_last(frame)) record.forward_done_at = $realtime;
    red_check_piece(r, record, frame);
    red_forwarded[r]++;
    return;
  end

  // frames of the DC engine and the DMA are theirs to check, but for their
  // forwarding
  if (!frame.cyclic()) begin
    if (frame.forwarded() && red_piece_log)
      $display("ring %0d: forwarded non-cyclic frame of %0d bytes on side %0d, SFD at %0d ns", r,
               frame.data.size(), side, longint'(frame.sfd_time + clock_offset));
    if (frame.forwarded() && red_acyclic_forward_check) red_check_acyclic_forward(r, side, frame);
    red_acyclic[r]++;
    return;
  end

  // second copy of a launch in both ports' slot
  found = -1;
  foreach (red_recent[r][i]) begin
    longint distance;
    distance = red_recent[r][i].frame.launch_ns - launch_system;
    if (distance < 0) distance = -distance;
    if (distance <= 16 && !red_recent[r][i].sent[side]) begin
      found = i;
      break;
    end
  end
  if (found >= 0) begin
    record = red_recent[r][found];
    check(record.tag == tag && record.gen == gen, $sformatf(
          "%s: the copies carry tags %0d/%0d and %0d/%0d", record.frame.describe(), record.tag, record.gen, tag, gen));
    red_dual[r]++;
  end else begin
    foreach (pending_frames[r][i]) begin
      longint distance;
      distance = pending_frames[r][i].launch_ns - launch_system;
      if (distance < 0) distance = -distance;
      if (distance <= 16) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      fail($sformatf("ring %0d: unexpected frame on side %0d at %0d ns, %0d bytes", r, side, launch_system,
                     frame.data.size()));
      return;
    end
    record = new(pending_frames[r][found], node_count(r));
    pending_frames[r].delete(found);
    if (model.rings[r].disable_outcome(record.frame) == DISABLE_DROPPED)
      fail($sformatf("%s: launched, although ENABLE was cleared before its build time", record.frame.describe()));
    if (red_records[r].exists(key) && !red_records[r][key].frame.retired)
      fail($sformatf("%s: tag %0d generation %0d reused while in flight", record.frame.describe(), tag, gen));
    record.tag = tag;
    record.gen = gen;
    record.frame.tag = tag;
    record.frame.gen = gen;
    record.frame.seen = 1'b1;
    red_records[r][key] = record;
    red_recent[r].push_back(record);
    red_open[r].push_back(record);
    launch_offsets.push_back(launch_at - real'(record.frame.launch_ns));
    frames_seen[r]++;
  end
  record.sent[side] = 1'b1;
  record.sent_at[side] = $realtime;
  record.sfd_at[side] = frame.sfd_time;
  // the copy bit is compared under the tag mask, so the frame's own bytes
  // carry the side's bit for the comparison
  view = software_view(frame, record.frame.descs.size());
  header = record.frame.data[TAG_OFFSET+1];
  record.frame.data[TAG_OFFSET+1][6] = side[0];
  difference = record.frame.compare(view.data);
  record.frame.data[TAG_OFFSET+1] = header;
  if (difference != "") fail($sformatf("%s side %0d: %s", record.frame.describe(), side, difference));
endfunction

// a copy delivered to the block on a side
function automatic void red_on_return(int unsigned r, int side, bdc_model_frame frame);
  logic [9:0] tag;
  logic [3:0] gen;
  int key;
  bdc_ref_copies record;
  bdc_model_frame view;
  if (frame.data.size() <= DG_AREA_OFFSET) return;
  get_tag(frame.data, tag, gen);
  key = red_key(gen, tag);
  if (!frame.cyclic()) begin
    if (!frame.forwarded() && frame.cut_len < 0 && !frame.damaged && frame.inject == INJECT_NONE
        && bdc_ref_copies::side_of_copy(frame) == side)
      red_acyclic_returns[r][2 * key + side] = frame.copy();
    return;
  end
  if (!red_records[r].exists(key)) begin
    fail($sformatf("ring %0d: a return on side %0d with tag %0d generation %0d matches no launch", r, side, tag,
                   gen));
    return;
  end
  record = red_records[r][key];
  if (frame.cut_len >= 0 || frame.damaged || frame.inject != INJECT_NONE) begin
    record.damaged[side] = 1'b1;
    return;
  end
  if (record.frame.retired) return;
  view = software_view(frame, record.frame.descs.size());
  record.forwardable = port_usable(r, 1 - side);
  begin
    bit was_caught;
    was_caught = record.caught != null;
    if (record.take_return(side, view)) red_retire(r, record);
    if (!was_caught && record.caught != null) red_catch_order[r].push_back(record);
  end
  if (record.caught == view && record.caught_raw == null) record.caught_raw = frame;
endfunction

function automatic void red_retire(int unsigned r, bdc_ref_copies record);
  record.finish();
  record.retired_at = $realtime;
  if (record.frame.status.lost) begin
    $display("%s: lost at %0d ns, %s", record.frame.describe(), longint'($realtime + clock_offset),
             record.caught == null ? "no copy caught" :
             record.forwarded == null ? $sformatf("caught on side %0d at %0d ns, never forwarded", record.caught_side,
                                                  longint'(record.caught_at + clock_offset)) :
             $sformatf("caught on side %0d, forwarded at %0d ns, no forwarded return", record.caught_side,
                       longint'(record.forwarded_at + clock_offset)));
  end
  if (record.frame.status.lost) frames_lost[r]++;
  else if (record.frame.status.not_launched) frames_missing[r]++;
  else frames_returned[r]++;
endfunction

// when the forwarder was done with a caught frame: its last piece sent, or
// its retirement, which gives it up or drops it; negative while neither
function automatic real red_forward_done(bdc_ref_copies record);
  if (record.forward_done_at >= 0.0) return record.forward_done_at;
  return record.retired_at;
endfunction

// the latest hand-off to forwarding of a caught frame. Caught frames are
// handed off one at a time in the order of their catch, so a frame waits
// for the one before it; negative while that one is still in the forwarder.
function automatic real red_handoff_bound(int unsigned r, bdc_ref_copies record);
  real free;
  free = red_forward_free[r];
  foreach (red_catch_order[r][i]) begin
    real done;
    if (red_catch_order[r][i] == record) break;
    done = red_forward_done(red_catch_order[r][i]);
    if (done < 0.0) return -1.0;
    if (done > free) free = done;
  end
  return record.caught_at > free ? record.caught_at : free;
endfunction

// the last deadline that "Interface" (Ring settings and status) can give a
// frame; none yet for a caught frame whose hand-off may still be to come
function automatic real red_deadline(int unsigned r, bdc_ref_copies record);
  real deadline;
  real launch;
  real handoff;
  bdc_ref_ring ring;
  ring = model.rings[r];
  launch = sim_of(record.frame.launch_ns);
  deadline = launch + real'(red_broken_once[r] ? ring.timeout_broken_ns : ring.timeout_normal_ns);
  if (record.caught != null && record.forwarded == null) begin
    handoff = red_handoff_bound(r, record);
    if (handoff < 0.0) return $realtime + 1_000_000.0;
    if (handoff + real'(ring.timeout_broken_ns) > deadline) deadline = handoff + real'(ring.timeout_broken_ns);
  end
  if (record.caught != null && record.caught_at + real'(ring.timeout_broken_ns) > deadline)
    deadline = record.caught_at + real'(ring.timeout_broken_ns);
  if (record.forwarded != null && record.forwarded_at + real'(ring.timeout_broken_ns) > deadline)
    deadline = record.forwarded_at + real'(ring.timeout_broken_ns);
  return deadline + 3000.0;
endfunction

function automatic real first_sent_at(bdc_ref_copies record);
  return record.sent[0] ? record.sent_at[0] : record.sent_at[1];
endfunction

task automatic red_retirer(int unsigned r);
  bdc_ref_ring ring;
  ring = model.rings[r];
  while (ring_active[r]) begin
    #500.0;

    // launch decision once both copies had their chance
    while (red_recent[r].size() > 0 && first_sent_at(red_recent[r][0]) < $realtime - 1000.0) begin
      red_check_mode(r, red_recent[r].pop_front());
    end

    // deadlines
    while (red_catch_order[r].size() > 0 && red_forward_done(red_catch_order[r][0]) >= 0.0) begin
      real done;
      done = red_forward_done(red_catch_order[r].pop_front());
      if (done > red_forward_free[r]) red_forward_free[r] = done;
    end
    for (int i = red_open[r].size() - 1; i >= 0; i--) begin
      if (red_open[r][i].frame.retired) red_open[r].delete(i);
      else if (red_deadline(r, red_open[r][i]) <= $realtime) begin
        red_retire(r, red_open[r][i]);
        red_open[r].delete(i);
      end
    end

    // frames with no copy at all
    while (pending_frames[r].size() > 0 && sim_of(pending_frames[r][0].end_ns()) < $realtime - 2000.0) begin
      bdc_ref_copies record;
      record = new(pending_frames[r].pop_front(), node_count(r));
      red_retire(r, record);
      if (ring.disable_outcome(record.frame) != DISABLE_LAUNCHED) frames_disabled[r]++;
      else if (!red_any(r, sim_of(record.frame.launch_ns) - 256.0))
        fail($sformatf("%s: not launched outside a mode change", record.frame.describe()));
    end

    while (ring.frames.exists(complete_next[r]) && predict_next[r] > complete_next[r]) begin
      bit done;
      done = 1'b1;
      foreach (ring.frames[complete_next[r]][i]) if (!ring.frames[complete_next[r]][i].retired) done = 1'b0;
      if (!done) break;
      ring.complete(complete_next[r]);
      cycles_completed[r]++;
      complete_next[r]++;
    end
  end
endtask

// the input image and status words of one completed cycle, as read
typedef struct {
  longint unsigned cycle;
  logic [31:0]     swaps;
  bytes_t          status;
  bytes_t          inputs;
  real             at;
} red_snapshot_t;

red_snapshot_t red_snapshots[RINGS][$];
int unsigned   red_swaps_missed[RINGS];

// The reader only copies the image out and leaves the comparison to the
// checker, because the model may complete a held cycle long after the block
// and the block then completes the cycles behind it within a microsecond.
// The status words, STATUS_CYCLE and INPUT_SWAPS come in one burst, which is
// coherent, and the inputs count only when INPUT_SWAPS read before them
// equals the one read after them.
task automatic red_image_reader(int unsigned r, int unsigned span);
  logic [31:0] last_swaps;
  last_swaps = '0;
  while (ring_active[r] && !image_port_dead) begin
    bytes_t count_read;
    bytes_t inputs;
    bytes_t block;
    bit ok;
    bit inputs_ok;
    logic [31:0] swaps;
    logic [31:0] swaps_after;
    red_snapshot_t snapshot;

    repeat (8) @(posedge clk);
    image_read(r, IMG_STATUS_CYCLE + 4, 4, count_read, ok);
    if (!ok) begin
      fail($sformatf("ring %0d: image port gave no OKAY read of the swap count", r));
      image_port_dead = 1'b1;
      break;
    end
    swaps = {count_read[3], count_read[2], count_read[1], count_read[0]};
    if (swaps == last_swaps) continue;

    image_read(r, IMG_INPUT, span, inputs, inputs_ok);
    image_read(r, IMG_STATUS, IMG_STATUS_CYCLE + 8 - IMG_STATUS, block, ok);
    if (!ok || !inputs_ok) begin
      fail($sformatf("ring %0d: image port gave no OKAY read of the image", r));
      image_port_dead = 1'b1;
      break;
    end
    swaps_after = {block[263], block[262], block[261], block[260]};
    if (swaps_after != swaps) continue;
    if (last_swaps != '0 && swaps != last_swaps + 1) red_swaps_missed[r] += swaps - last_swaps - 1;
    last_swaps = swaps;

    snapshot.cycle = 64'({block[259], block[258], block[257], block[256]});
    snapshot.swaps = swaps;
    snapshot.status = block[0:4*red_slots[r]-1];
    snapshot.inputs = inputs;
    snapshot.at = $realtime;
    red_snapshots[r].push_back(snapshot);
  end
endtask

// every snapshot against the model once the model has completed its cycle
task automatic red_image_checker(int unsigned r, int unsigned span);
  bdc_ref_ring ring;
  ring = model.rings[r];
  while (ring_active[r] || red_snapshots[r].size() > 0) begin
    red_snapshot_t snapshot;
    longint unsigned n;
    bit matched;
    if (red_snapshots[r].size() == 0) begin
      repeat (8) @(posedge clk);
      continue;
    end
    snapshot = red_snapshots[r].pop_front();
    n = snapshot.cycle;
    checks++;
    cycle_seen[r][n] = 1'b1;
    cycle_flagged[r][n] = 1'b0;
    cycle_passed_good[r][n] = 0;
    while (!ring.input_image.exists(n) && $realtime < snapshot.at + 650_000.0) #500.0;
    if (!ring.input_image.exists(n)) begin
      fail($sformatf("ring %0d: cycle %0d completed in the block but not in the model", r, n));
      cycle_matched[r][n] = 1'b0;
      continue;
    end
    matched = 1'b1;
    foreach (ring.frames[n][i]) begin
      int unsigned s;
      logic [31:0] word;
      s = ring.frames[n][i].slot;
      word = {snapshot.status[4*s+3], snapshot.status[4*s+2], snapshot.status[4*s+1], snapshot.status[4*s]};
      if (!status_good(word)) begin
        cycle_flagged[r][n] = 1'b1;
        $display("ring %0d cycle %0d slot %0d flagged, status %h (%s)", r, n, s, word,
                 ring.frames[n][i].describe());
      end
      if (status_good(word) && !status_good(ring.status_image[n][s])) cycle_passed_good[r][n]++;
      if (word !== ring.status_image[n][s]) begin
        matched = 1'b0;
        fail($sformatf("ring %0d cycle %0d slot %0d status %h, expected %h", r, n, s, word,
                       ring.status_image[n][s]));
      end
    end
    for (int unsigned i = 0; i < span; i++) begin
      if (snapshot.inputs[i] !== ring.input_image[n][i]) begin
        matched = 1'b0;
        fail($sformatf("ring %0d cycle %0d input byte %0d is %02h, expected %02h", r, n, i, snapshot.inputs[i],
                       ring.input_image[n][i]));
        break;
      end
    end
    cycle_matched[r][n] = matched;
    cycles_checked[r]++;
  end
endtask

// RED_STATUS in the background; every change opens a window in which the
// launches may follow either mode, and sets the mode that follows
task automatic red_watcher(int unsigned r);
  logic [31:0] last;
  real last_at;
  last = '0;
  last_at = $realtime;
  while (ring_active[r]) begin
    logic [31:0] value;
    #2000.0;
    reg_read(16'(RING_WINDOW * (r + 1) + R_RED_STATUS), value);
    if (value !== last) begin
      red_mode_e mode;
      red_readings[r].push_back('{$realtime, value});
      mode = value[0] ? EXPECT_BROKEN : value[3] ? EXPECT_REVERSED : EXPECT_NORMAL;
      red_expect(r, last_at - real'(model.rings[r].fast_ns), $realtime + 2000.0, mode);
      if (!value[0]) block_closed[r] = '{1'b0, 1'b0};
      last = value;
    end
    last_at = $realtime;
  end
endtask

task automatic start_red_scoreboard(int unsigned r, longint unsigned last_cycle, int unsigned image_span);
  ring_active[r] = 1'b1;
  predict_next[r] = model.rings[r].first_cycle;
  predict_last[r] = last_cycle;
  complete_next[r] = model.rings[r].first_cycle;
  red_steps[r].push_back('{0.0, EXPECT_NORMAL});
  fork
    predictor(r);
    red_retirer(r);
    red_watcher(r);
    forever begin
      bdc_model_frame frame;
      get_transmitted(r, 0, frame);
      red_on_wire(r, 0, frame);
    end
    forever begin
      bdc_model_frame frame;
      get_transmitted(r, 1, frame);
      red_on_wire(r, 1, frame);
    end
    forever begin
      bdc_model_frame frame;
      get_returned(r, 0, frame);
      red_on_return(r, 0, frame);
    end
    forever begin
      bdc_model_frame frame;
      get_returned(r, 1, frame);
      red_on_return(r, 1, frame);
    end
  join_none
  if (image_span > 0) begin
    fork
      red_image_reader(r, image_span);
      red_image_checker(r, image_span);
    join_none
  end
endtask

// rings, tables and stimulus

// round trip from P to a node that turns frames back, and the forward and
// round trips of the whole ring, from the ring model's true timing
function automatic real cable_ns(int unsigned r, int unsigned segment);
  return r == 0 ? u_ring0.segment_delay(segment) : u_ring1.segment_delay(segment);
endfunction

function automatic int unsigned ring_path_ns(int unsigned r, int unsigned node);
  real total;
  total = 0.0;
  for (int unsigned s = 0; s < node; s++) begin
    total += 2.0 * cable_ns(r, s) + node_of(r, s + 1).forward_ns + node_of(r, s + 1).return_ns;
  end
  return int'(total);
endfunction

function automatic int unsigned ring_loop_ns(int unsigned r);
  return ring_path_ns(r, node_count(r)) + int'(2.0 * cable_ns(r, node_count(r)));
endfunction

function automatic int unsigned ring_forward_ns(int unsigned r);
  real total;
  total = cable_ns(r, node_count(r));
  for (int unsigned j = 1; j <= node_count(r); j++) total += cable_ns(r, j - 1) + node_of(r, j).forward_ns;
  return int'(total);
endfunction

// configured and logical addressing only, because positions name other
// nodes in the two copies of a broken ring; the logical areas start at node
// first_node and carry at most exchange_limit bytes
task automatic table_red(int unsigned r, int unsigned fast_ns, int unsigned span,
                         int unsigned exchange_limit = 600, int unsigned first_node = 1);
  int unsigned n;
  int unsigned exchanged;
  int unsigned reached;
  logic [31:0] logical;
  n = node_count(r);
  exchanged = (n - first_node + 1) * span;
  if (exchanged > exchange_limit) exchanged = exchange_limit;
  reached = (exchanged + span - 1) / span;
  logical = 32'h0001_0000 + 32'(span * (first_node - 1));
  set_desc(r, 0, CMD_BC_RD, 32'h0008_0000, n, 0, 0, 0, 2);
  set_desc(r, 1, CMD_LOG_RW, logical, 3 * reached, 0, exchanged, 16, exchanged);
  set_desc(r, 2, CMD_CFG_RD, 32'h0000_0101, 1, 0, 0, 1320, 8);
  set_desc(r, 3, CMD_LOG_WR, logical, reached, 2000, exchanged, 1340, 0);
  set_desc(r, 4, CMD_BC_RD, 32'h0018_0000, n, 0, 0, 1350, 4);
  set_slot(r, 0, 0, 0, 1);
  set_slot(r, 1, 2_000, 1, 1);
  set_slot(r, 2, longint'(fast_ns) / 2, 4, 1);
  set_slot(r, 3, longint'(fast_ns) - 9_000, 2, 2);
  commit_table(r, 1'b0);
  red_slots[r] = 4;
endtask

task automatic red_settings(int unsigned r, int unsigned fast_ns, int unsigned span,
                            int unsigned slow_multiple = 1, int unsigned exchange_limit = 600,
                            int unsigned first_node = 1);
  int unsigned flight;
  int unsigned normal;
  int unsigned broken;
  flight = ring_loop_ns(r);
  normal = ring_forward_ns(r) + 30_000;
  broken = flight + 30_000;
  if (broken > 500_000) broken = 500_000;
  set_ring(r, fast_ns, slow_multiple, 12_000, normal);
  ring_write(r, R_TIMEOUT_BROKEN, broken);
  table_red(r, fast_ns, span, exchange_limit, first_node);
endtask

function automatic longint unsigned cycle_at(int unsigned r, real at);
  longint system_at;
  system_at = longint'(at + clock_offset);
  return longint'((system_at - longint'(model.rings[r].start_ns)) / longint'(model.rings[r].fast_ns));
endfunction

// a break at the current instant
// a copy on the cable of a segment at an instant, from its SFD at the pins
// and the ring model's cable and forwarding delays
function automatic bit red_on_cable(int unsigned r, bdc_ref_copies record, int side, real at,
                                    int unsigned segment);
  real near_sfd;
  real far_sfd;
  int unsigned bytes;
  if (!record.sent[side]) return 1'b0;
  near_sfd = record.sfd_at[side];
  if (side == 0) begin
    for (int unsigned s = 0; s < segment; s++) near_sfd += cable_ns(r, s) + node_of(r, s + 1).forward_ns;
  end else begin
    for (int unsigned s = node_count(r); s > segment; s--) near_sfd += cable_ns(r, s) + node_of(r, s).forward_ns;
  end
  far_sfd = near_sfd + cable_ns(r, segment);
  bytes = record.frame.length() < MIN_FRAME_BYTES ? MIN_FRAME_BYTES : record.frame.length();
  return at >= near_sfd - PREAMBLE_TIME && at < far_sfd + GMII_PERIOD * real'(bytes + FCS_BYTES);
endfunction

// The cycles of the frames on the broken cable, which the break cuts. They
// are counted once every copy on the cable has been handed to the
// scoreboard, because a copy is handed over only after its last byte.
task automatic red_count_cut(int unsigned r, int unsigned index);
  bit cycles[longint unsigned];
  red_break_t entry;
  entry = red_breaks[r][index];
  #(real'(wire_ns(MAX_FRAME_BYTES)) + 2_000.0);
  foreach (red_records[r][key]) begin
    for (int side = 0; side < 2; side++) begin
      if (red_on_cable(r, red_records[r][key], side, entry.at, entry.segment))
        cycles[red_records[r][key].frame.cycle] = 1'b1;
    end
  end
  red_breaks[r][index].cut_cycles = cycles.num();
  $display("ring %0d: the break of segment %0d cut frames of %0d cycles", r, entry.segment, cycles.num());
endtask

task automatic red_break(int unsigned r, int unsigned segment);
  red_break_t entry;
  real bound;
  entry.at = $realtime;
  entry.system_at = system_now();
  entry.segment = segment;
  entry.cycle = cycle_at(r, $realtime);
  entry.healed_at = 0.0;
  entry.heal_cycle = 0;
  entry.cut_cycles = 0;
  if (r == 0) u_ring0.break_segment(segment);
  else u_ring1.break_segment(segment);
  if (segment == 0) block_closed[r][0] = 1'b1;
  if (segment == node_count(r)) block_closed[r][1] = 1'b1;
  red_broken_once[r] = 1'b1;
  bound = segment == 0 || segment == node_count(r) ? 5_000.0 : red_detect_bound[r];
  red_expect(r, $realtime - 300.0, $realtime + bound, EXPECT_BROKEN);
  red_breaks[r].push_back(entry);
  red_progress($sformatf("ring %0d: break of segment %0d at %0d ns, cycle %0d", r, segment, entry.system_at,
                         entry.cycle));
  begin
    automatic int unsigned index = red_breaks[r].size() - 1;
    fork
      red_count_cut(r, index);
    join_none
  end
endtask

task automatic red_repair(int unsigned r, int unsigned segment);
  bit isolated[2];
  isolated[0] = segment > 0 && node_of(r, segment).isolated($realtime);
  isolated[1] = segment < node_count(r) && node_of(r, segment + 1).isolated($realtime);
  if (r == 0) u_ring0.heal_segment(segment);
  else u_ring1.heal_segment(segment);
  if (isolated[0])
    red_progress($sformatf("ring %0d: isolated node %0d %s port 1 at the repair", r, segment,
                           node_of(r, segment).port_open(1, $realtime) ? "opened" : "did not open"));
  if (isolated[1])
    red_progress($sformatf("ring %0d: isolated node %0d %s port 0 at the repair", r, segment + 1,
                           node_of(r, segment + 1).port_open(0, $realtime) ? "opened" : "did not open"));
  red_windows[r].push_back('{$realtime, $realtime + 1.0e9});
  if (red_breaks[r].size() > 0) begin
    red_breaks[r][$].healed_at = $realtime;
    red_breaks[r][$].heal_cycle = cycle_at(r, $realtime);
  end
  red_progress($sformatf("ring %0d: segment %0d repaired at %0d ns", r, segment, system_now()));
endtask

// the first reading since a given instant that satisfies the test, or -1
function automatic int red_reading_since(int unsigned r, real since, logic [31:0] mask, logic [31:0] value);
  foreach (red_readings[r][i]) begin
    if (red_readings[r][i].at >= since && (red_readings[r][i].value & mask) == value) return i;
  end
  return -1;
endfunction

task automatic red_wait_status(int unsigned r, real since, logic [31:0] mask, logic [31:0] value, real limit_ns,
                               output real seen_at);
  int found;
  seen_at = -1.0;
  found = red_reading_since(r, since, mask, value);
  while (found < 0 && $realtime < since + limit_ns) begin
    #2000.0;
    found = red_reading_since(r, since, mask, value);
  end
  if (found >= 0) seen_at = red_readings[r][found].at;
endtask

// healing ends the window opened at the repair once the ring is found
// normal or reversed; the steps that the break set for later are moved
// back to the repair so that the state read after healing governs
task automatic red_heal(int unsigned r, int unsigned segment, real limit_ns, output real healed_at,
                        input bit expect_heal = 1'b1);
  real repaired;
  red_repair(r, segment);
  repaired = $realtime;
  red_wait_status(r, repaired, 32'h0000_0001, 32'h0, limit_ns, healed_at);
  if (expect_heal)
    check(healed_at >= 0.0, $sformatf("ring %0d: still broken %0.0f us after segment %0d was repaired", r,
                                      limit_ns / 1000.0, segment));
  red_progress(healed_at < 0.0 ? $sformatf("ring %0d: not healed", r) :
               $sformatf("ring %0d: healed %0.1f us after the repair", r, (healed_at - repaired) / 1000.0));
  if (healed_at < 0.0) return;
  foreach (red_windows[r][i]) if (red_windows[r][i].from == repaired) red_windows[r][i].upto = $realtime + 2000.0;
  foreach (red_steps[r][i]) if (red_steps[r][i].from > repaired && red_steps[r][i].from < healed_at) red_steps[r][i].from = repaired;
  block_closed[r] = '{1'b0, 1'b0};
endtask

// a repair on a ring that the DC engine has not measured: with no path
// times the manager cannot time the openings, so the ring stays broken and
// keeps running on both ports
task automatic red_repair_unmeasured(int unsigned r, int unsigned segment);
  real repaired;
  int found;
  red_repair(r, segment);
  repaired = $realtime;
  foreach (red_windows[r][i]) if (red_windows[r][i].from == repaired) red_windows[r][i].upto = repaired;
  #(6.0 * real'(model.rings[r].fast_ns));
  found = red_reading_since(r, repaired, 32'h0000_0003, 32'h0000_0000);
  check(found < 0, $sformatf("ring %0d left broken mode after a repair with no measurement", r));
  found = red_reading_since(r, repaired, 32'h0000_0002, 32'h0000_0002);
  check(found < 0, $sformatf("ring %0d started healing with no measurement", r));
endtask

// position against the segment, from the first reading after the break
function automatic real red_position_delay(int unsigned r, red_break_t entry, int unsigned segment);
  int found;
  found = red_reading_since(r, entry.at, 32'h01FF_0005, {7'd0, 9'(segment), 16'h0005});
  checks++;
  if (found < 0) begin
    fail($sformatf("ring %0d: position %0d of the break at %0d ns never reported", r, segment, entry.system_at));
    return 1.0e9;
  end
  return (red_readings[r][found].at - entry.at) / real'(model.rings[r].fast_ns);
endfunction

// break cost around one break: cycles flagged, flagged frames passed as
// good, the cycle after the break complete and equal to the model
typedef struct {
  int unsigned flagged;
  int unsigned passed_good;
  bit          next_complete;
  int unsigned unseen;
  longint      flagged_cycle;
  int unsigned allowed;
} red_cost_t;

function automatic red_cost_t red_cost(int unsigned r, longint unsigned from, longint unsigned break_cycle,
                                       longint unsigned upto);
  red_cost_t cost;
  longint unsigned next;
  cost = '{0, 0, 1'b1, 0, -1, 1};

  // only the cycle of the break, or the cycles of the frames it cut where
  // the broken cable held frames of more than one cycle
  foreach (red_breaks[r][i]) begin
    if (red_breaks[r][i].cycle == break_cycle && red_breaks[r][i].cut_cycles > 1)
      cost.allowed = red_breaks[r][i].cut_cycles;
  end
  for (longint unsigned n = from; n <= upto; n++) begin
    if (!cycle_seen[r].exists(n)) begin
      cost.unseen++;
      continue;
    end
    cost.passed_good += cycle_passed_good[r][n];
    if (cycle_flagged[r][n]) begin
      cost.flagged++;
      if (cost.flagged_cycle < 0) cost.flagged_cycle = longint'(n);
    end
  end
  next = cost.flagged_cycle > longint'(break_cycle) ? longint'(cost.flagged_cycle) + 1 : break_cycle + 1;
  cost.next_complete = cycle_seen[r].exists(next) && !cycle_flagged[r][next] && cycle_matched[r][next];
  return cost;
endfunction

// cycles in a span that are not seen, flagged or unequal to the model
function automatic int unsigned red_heal_losses(int unsigned r, longint unsigned from, longint unsigned upto);
  int unsigned lost;
  lost = 0;
  for (longint unsigned n = from; n <= upto; n++) begin
    if (!cycle_seen[r].exists(n) || cycle_flagged[r][n] || !cycle_matched[r][n]) lost++;
  end
  return lost;
endfunction

function automatic longint unsigned flight_cycles(int unsigned r);
  int unsigned cycles_in_flight;
  cycles_in_flight = (ring_loop_ns(r) + 20_000) / model.rings[r].fast_ns + 2;
  return longint'(cycles_in_flight);
endfunction

// both rings stop two cycles from now and drain
task automatic red_stop();
  bit done;
  longint unsigned last[RINGS];
  int unsigned order[RINGS];
  for (int unsigned r = 0; r < RINGS; r++) begin
    last[r] = cycle_at(r, $realtime) + 2;
    predict_last[r] = last[r];
  end
  red_progress("stopping both rings");
  order = '{0, 1};
  if (model.rings[1].swap_point(last[1] + 1) < model.rings[0].swap_point(last[0] + 1)) order = '{1, 0};
  foreach (order[i]) begin
    wait_system(model.rings[order[i]].swap_point(last[order[i]] + 1) - 1_500);
    ring_write(order[i], R_CTRL, 32'h0);
    sync_registers();
  end
  done = 1'b0;
  for (int unsigned waited = 0; waited < 600 && !done; waited++) begin
    #2000.0;
    done = 1'b1;
    for (int unsigned r = 0; r < RINGS; r++) if (complete_next[r] <= last[r]) done = 1'b0;
  end
  #20000.0;
  for (int unsigned r = 0; r < RINGS; r++) begin
    if (complete_next[r] <= last[r])
      fail($sformatf("ring %0d: model completed cycles up to %0d of %0d", r, complete_next[r] - 1, last[r]));
    ring_active[r] = 1'b0;
  end
endtask

// idle time before a boundary against delta of node 1, the condition of
// "Interface" (Redundancy) for a return to P by itself
function automatic bit red_return_due(int unsigned r);
  bdc_ref_ring ring;
  real delta;
  longint last_launch;
  ring = model.rings[r];
  delta = -cable_ns(r, 0);
  for (int unsigned s = 1; s <= node_count(r); s++) delta += cable_ns(r, s);
  for (int unsigned j = 2; j <= node_count(r); j++) delta += node_of(r, j).return_ns;
  last_launch = 0;
  for (int unsigned s = 0; s < SLOTS; s++) begin
    if (ring.slots[ring.active][s].valid && longint'(ring.slots[ring.active][s].offset_ns) > last_launch)
      last_launch = longint'(ring.slots[ring.active][s].offset_ns);
  end
  $display("ring %0d: idle time %0d ns before a boundary, delta of node 1 %0.1f ns", r,
           longint'(ring.fast_ns) - last_launch, delta);
  return real'(longint'(ring.fast_ns) - last_launch) >= delta;
endfunction

// the first reading out of broken mode since the last repair, or -1
function automatic real red_healed_at(int unsigned r);
  int found;
  if (red_breaks[r].size() == 0 || red_breaks[r][$].healed_at <= 0.0) return -1.0;
  found = red_reading_since(r, red_breaks[r][$].healed_at, 32'h0000_0001, 32'h0000_0000);
  return found < 0 ? -1.0 : red_readings[r][found].at;
endfunction

// counters and status after the run. A break ends with a healing or when
// the ring is enabled again, and re_enabled counts the breaks ended by an
// enable. A ring that healed to reversed mode
// less than the healing measurement's rate baseline of 2^24 ns before the
// end cannot have returned to P yet, because the return waits for that
// measurement. It must read REVERSED, with RETURNING set exactly when the
// table's idle time allows the return. The BREAK cause must be set exactly
// when RED_BREAKS has counted past its reading at the last clear of that
// cause by the test.
task automatic red_final(int unsigned r, int unsigned breaks, int unsigned heals, bit reversed_allowed = 1'b0,
                         real healed_at = -1.0, int unsigned re_enabled = 0);
  bit left_broken;
  logic [31:0] value;
  int unsigned discarded;
  reg_read(16'(RING_WINDOW * (r + 1) + R_RED_BREAKS), value);
  check(value == breaks, $sformatf("ring %0d RED_BREAKS reads %0d, expected %0d", r, value, breaks));
  if (value != breaks) begin
    foreach (red_readings[r][i])
      $display("ring %0d: RED_STATUS %h from %0d ns", r, red_readings[r][i].value,
               longint'(red_readings[r][i].at + clock_offset));
  end
  reg_read(16'(RING_WINDOW * (r + 1) + R_RED_HEALS), value);
  check(value == heals, $sformatf("ring %0d RED_HEALS reads %0d, expected %0d", r, value, heals));
  left_broken = heals + re_enabled < breaks;
  reg_read(16'(RING_WINDOW * (r + 1) + R_RED_STATUS), value);
  if (left_broken) begin
    check(value[0] && value[2], $sformatf("ring %0d RED_STATUS reads %h, expected broken with a position", r,
                                          value));
  end else if (reversed_allowed && value[3] && healed_at >= 0.0 && $realtime - healed_at < 16_777_216.0) begin
    bit returning;
    returning = red_return_due(r);
    check(value[2:0] == 3'b000 && value[6:4] == 3'b000 && value[7] == returning, $sformatf(
          "ring %0d RED_STATUS reads %h %0.1f us after healing to reversed mode, REVERSED%s expected", r, value,
          ($realtime - healed_at) / 1000.0, returning ? " and RETURNING" : " alone"));
  end else begin
    check(value[2:0] == 3'b000 && value[7:4] == 4'h0 && (reversed_allowed || !value[3]), $sformatf(
          "ring %0d RED_STATUS reads %h after healing", r, value));
  end
  check_ring_counter(r, R_FRAMES_LOST, frames_lost[r], "RING_FRAMES_LOST");
  reg_read(16'h0400, value);
  check(value[4+r] === (breaks > red_breaks_at_clear[r]), $sformatf("IRQ_STATUS %h, break cause of ring %0d", value,
                                                                     r));
  check(value[6+r] === (heals > 0), $sformatf("IRQ_STATUS %h, healed cause of ring %0d", value, r));

  // no two streams met at a node, and every port is open again
  discarded = 0;
  for (int unsigned j = 1; j <= node_count(r); j++) begin
    bdc_node_model node;
    logic [23:0] counters;
    node = node_of(r, j);
    counters = node.error_counters();
    discarded += int'(counters[23:16]);
    if (!left_broken) begin
      check(node.port_open(0, $realtime) && node.port_open(1, $realtime), $sformatf(
            "ring %0d node %0d has a port closed after healing", r, j));
    end
  end
  check(discarded == 0, $sformatf("ring %0d: nodes discarded %0d frames on a busy path", r, discarded));
  check(red_mode_errors[r] == 0, $sformatf("ring %0d: %0d launches in the wrong mode", r, red_mode_errors[r]));
endtask

task automatic red_summary();
  summary();
  for (int unsigned r = 0; r < RINGS; r++) begin
    $display("ring %0d: %0d dual launches, %0d frames forwarded, %0d frames of other units, %0d input swaps not read",
             r, red_dual[r], red_forwarded[r], red_acyclic[r], red_swaps_missed[r]);
  end
endtask

// the instant at which the middle of the first frame of a cycle is on the
// cable of a segment
task automatic red_wait_mid_frame(int unsigned r, int unsigned segment, longint boundary_ns);
  real reach;
  wait_system(boundary_ns - 500);
  do @(posedge gmii_tx_clk); while (gmii_tx_en[2*r] !== 1'b1);
  reach = $realtime + PREAMBLE_TIME;
  for (int unsigned s = 0; s < segment; s++) reach += cable_ns(r, s) + node_of(r, s + 1).forward_ns;
  #(reach - $realtime + 200.0);
endtask

// one break at a random instant of a cycle, its cost, then a repair at a
// random instant and the healing
bit red_done[RINGS];

task automatic red_break_and_heal(int unsigned r, int unsigned segment, longint unsigned cycle,
                                  bdc_model_random random, bit mid_frame = 1'b0, bit heal = 1'b1,
                                  longint break_offset = -1);
  real healed_at;
  bdc_ref_ring ring;
  longint unsigned heal_from;
  longint unsigned break_cycle;
  longint unsigned flight;
  ring = model.rings[r];
  flight = flight_cycles(r);
  if (mid_frame) red_wait_mid_frame(r, segment, ring.boundary(cycle));
  else if (break_offset >= 0) wait_system(ring.boundary(cycle) + break_offset);
  else wait_system(ring.boundary(cycle) + longint'(random.below(ring.fast_ns)));
  red_break(r, segment);
  break_cycle = red_breaks[r][$].cycle;
  wait_system(ring.boundary(break_cycle + 2 + flight) + longint'(random.below(ring.fast_ns)));
  heal_from = cycle_at(r, $realtime);
  if (heal) red_heal(r, segment, 40.0 * real'(ring.fast_ns), healed_at);
  else red_repair_unmeasured(r, segment);
  red_break_checks(r, segment, break_cycle, heal_from);
endtask

// position, break cost and losses at healing of the last break, two cycles
// plus the flight after the repair
task automatic red_break_checks(int unsigned r, int unsigned segment, longint unsigned break_cycle,
                                longint unsigned heal_from);
  red_cost_t cost;
  real delay;
  bdc_ref_ring ring;
  int unsigned heal_lost;
  longint unsigned flight;
  ring = model.rings[r];
  flight = flight_cycles(r);
  wait_system(ring.boundary(cycle_at(r, $realtime) + 2 + flight));
  delay = red_position_delay(r, red_breaks[r][$], segment);
  cost = red_cost(r, break_cycle > flight ? break_cycle - flight : 0, break_cycle, heal_from - 1);
  heal_lost = red_heal_losses(r, heal_from, cycle_at(r, $realtime) - flight);
  $display(
      "ring %0d: segment %0d, position after %0.2f cycles, %0d cycles flagged (cycle %0d), %0d passed as good, next cycle %s, %0d unseen, %0d cycles lost at healing",
      r, segment, delay, cost.flagged, cost.flagged_cycle, cost.passed_good,
      cost.next_complete ? "complete" : "incomplete", cost.unseen, heal_lost);
  check(delay <= 2.0, $sformatf("ring %0d: position reported after %0.2f cycles", r, delay));
  check(cost.flagged <= cost.allowed, $sformatf("ring %0d: %0d cycles flagged by one break, %0d allowed", r,
                                                cost.flagged, cost.allowed));
  check(cost.passed_good == 0, $sformatf("ring %0d: %0d flagged frames passed as good", r, cost.passed_good));
  check(cost.next_complete, $sformatf("ring %0d: the cycle after the break is not complete and correct", r));
  check(cost.unseen == 0, $sformatf("ring %0d: %0d cycles around the break not seen", r, cost.unseen));
  check(heal_lost == 0, $sformatf("ring %0d: %0d cycles lost at healing", r, heal_lost));
endtask

// one measurement of each ring before any break, because the healing
// times its openings from the DC node table and the nodes' system times
task automatic red_measure(real limit_ns = 30.0e6, logic [31:0] rounds = 32'h0000_1800);
  logic [31:0] status[RINGS];
  bit ended;
  bit idle;

  // START is refused until the ring launches cycles
  for (int unsigned r = 0; r < RINGS; r++) wait_system(model.rings[r].boundary(model.rings[r].first_cycle) + 2_000);
  for (int unsigned r = 0; r < RINGS; r++) begin
    guarded_write(16'(RING_WINDOW * (r + 1) + 16'h0C8), rounds, 4'hF, RESP_OKAY);
    guarded_write(16'(RING_WINDOW * (r + 1) + 16'h0C0), 32'h0101_0001, 4'hF, RESP_OKAY);
    guarded_write(16'(RING_WINDOW * (r + 1) + 16'h0C4), 32'h0000_0001, 4'hF, RESP_OKAY);
  end
  ended = 1'b0;
  idle = 1'b0;
  for (real waited = 0.0; waited < limit_ns && !ended && !idle; waited += 50_000.0) begin
    #50_000.0;
    ended = 1'b1;
    for (int unsigned r = 0; r < RINGS; r++) begin
      reg_read(16'(RING_WINDOW * (r + 1) + 16'h0CC), status[r]);
      if (status[r][17:16] == 2'b00) ended = 1'b0;
      if (status[r][2:0] == 3'd0) idle = 1'b1;
    end
    if (int'(waited / 50_000.0) % 20 == 19)
      red_progress($sformatf("measuring, DC_STATUS %h and %h", status[0], status[1]));
  end
  for (int unsigned r = 0; r < RINGS; r++) begin
    check(status[r][16] === 1'b1, $sformatf("ring %0d: measurement ended with DC_STATUS %h", r, status[r]));
    red_progress($sformatf("ring %0d: measured, DC_STATUS %h at %0d ns", r, status[r], system_now()));
  end
endtask

// the tests

// a ring short enough in time that a 256-node run stays within a few
// dozen cycles: short cables and quick nodes
task automatic red_start(int unsigned few, int unsigned fast_few, int unsigned fast_other, bit long_ring,
                         int unsigned slow_multiple = 1, bit fit = 1'b0);
  reset_all();
  red_done = '{1'b0, 1'b0};
  build_ring(0, few, 16);
  if (long_ring) begin
    u_ring1.max_cable_ns = 20.0;
    u_ring1.max_forward_ns = 350.0;
    u_ring1.max_return_ns = 100.0;
    build_ring(1, 256, 4);
  end else begin
    build_ring(1, few + 2, 16);
  end
  wait_ready();
  calibrate_time();
  red_settings(0, fast_few, 16, slow_multiple);
  if (fit) red_settings(1, fast_other, 4, slow_multiple, 200, node_count(1) / 2 - 23);
  else red_settings(1, fast_other, long_ring ? 4 : 16, slow_multiple);
  for (int unsigned r = 0; r < RINGS; r++) begin
    red_detect_bound[r] = real'(model.rings[r].fast_ns) + real'(ring_loop_ns(r)) + 20_000.0;
    start_ring(r);
    start_red_scoreboard(r, 100_000, 1360);
  end
endtask

// The forwarding bound of "Architecture" (Break cost) for the active table:
// the widest gap must hold the longest frame and its guard band, and the
// caught frames must be forwarded within the flight budget. Slot 0 is taken
// with the whole system reserve, because the block's own datagrams lead it.
function automatic void red_check_fit(int unsigned r);
  bdc_ref_ring ring;
  longint launch[$];
  int unsigned length[$];
  real period;
  real guard;
  real busy;
  real usable;
  real longest;
  real widest;
  real window;
  real flight;
  ring = model.rings[r];
  ring.slow_cycle_launches(ring.active, launch, length);
  period = real'(ring.slow_ns());
  guard = real'(ring.guard_ns);
  busy = 0.0;
  longest = 0.0;
  foreach (launch[i]) begin
    if (launch[i] % longint'(ring.fast_ns) == 0) length[i] += SYSTEM_RESERVE;
    busy += real'(wire_ns(length[i]));
    if (real'(wire_ns(length[i])) > longest) longest = real'(wire_ns(length[i]));
  end
  busy /= period;
  usable = 0.0;
  widest = 0.0;
  foreach (launch[i]) begin
    real room;
    room = real'(i + 1 < launch.size() ? launch[i+1] : launch[0] + longint'(period)) - real'(launch[i]) -
           real'(wire_ns(length[i]));
    if (room > widest) widest = room;
    if (room > longest + guard) usable += room - longest - guard;
  end
  usable /= period;
  window = real'(ring_loop_ns(r)) + 13_300.0;
  flight = real'(ring_loop_ns(r)) + real'(ring.fast_ns);
  if (busy > usable) flight += usable > 0.0 ? (busy - usable) * window / usable : 1.0e9;
  $display("ring %0d: longest frame %0.0f ns, widest gap %0.0f ns, load %0.2f, usable share %0.2f, flight %0.1f us",
           r, longest, widest, busy, usable, flight / 1000.0);
  check(widest > longest + guard, $sformatf("ring %0d: the table's longest frame fits no gap", r));
  check(flight <= 500_000.0, $sformatf("ring %0d: caught frames need %0.1f us of flight", r, flight / 1000.0));
endfunction

// one break position on both rings, healed at a random instant; with fit
// set, ring 1 runs a table whose caught frames meet the forwarding bound
task automatic test_break_at(string where, bit mid_frame, bit fit = 1'b0);
  bdc_model_random random;
  random = new(run_seed, 90);
  red_start(4, 40_000, 31_250, 1'b1, 1, fit);
  if (fit) red_check_fit(1);
  for (int unsigned r = 0; r < RINGS; r++) begin
    automatic int unsigned ring_index = r;
    automatic int unsigned segment;
    case (where)
      "first": segment = 0;
      "last": segment = node_count(ring_index);
      default: segment = node_count(ring_index) / 2 + 1;
    endcase
    fork
      begin
        red_break_and_heal(ring_index, segment, 4, random, mid_frame, 1'b0);
        red_done[ring_index] = 1'b1;
      end
    join_none
  end
  wait (red_done[0] && red_done[1]);
  red_stop();
  red_summary();
  for (int unsigned r = 0; r < RINGS; r++) begin
    if (mid_frame) check(frames_lost[r] > 0, $sformatf("ring %0d: the break cut no frame", r));
    if (fit && r == 1) check(red_forwarded[r] > 0, $sformatf("ring %0d: the break caught no frame", r));
    red_final(r, 1, 0);
  end
endtask

// Break instants over a cycle and over the segments, each healed before the
// next, with the worst figure of each measure printed. The 32 breaks are
// drawn together and dealt to the parts of the sweep by their index, so
// that the parts run as separate tests and still cover every instant.
localparam int unsigned SWEEP_BREAKS = 16;

task automatic test_break_sweep(int unsigned part, int unsigned parts);
  bdc_model_random random;
  real worst_delay;
  int unsigned worst_flagged;
  int unsigned over_bound;
  int unsigned passed_good;
  int unsigned incomplete;
  int unsigned heal_lost;
  int unsigned unseen;
  int unsigned share;
  longint phase[RINGS][SWEEP_BREAKS];
  longint heal_phase[RINGS][SWEEP_BREAKS];
  random = new(run_seed, 91);
  reset_all();
  red_done = '{1'b0, 1'b0};
  build_ring(0, 8, 16);
  build_ring(1, 6, 16);
  wait_ready();
  calibrate_time();
  red_settings(0, 40_000, 16);
  red_settings(1, 40_000, 16);

  // instants of every break of the sweep, whatever the part
  for (int unsigned i = 0; i < SWEEP_BREAKS; i++) begin
    for (int unsigned r = 0; r < RINGS; r++) begin
      int unsigned slice;
      slice = (2 * i + r) * model.rings[r].fast_ns / (2 * SWEEP_BREAKS);
      slice += random.below(model.rings[r].fast_ns / (2 * SWEEP_BREAKS));
      phase[r][i] = longint'(slice);
      heal_phase[r][i] = longint'(random.below(model.rings[r].fast_ns));
    end
  end
  share = 0;
  for (int unsigned i = part; i < SWEEP_BREAKS; i += parts) share++;

  for (int unsigned r = 0; r < RINGS; r++) begin
    red_detect_bound[r] = real'(model.rings[r].fast_ns) + real'(ring_loop_ns(r)) + 20_000.0;
    start_ring(r);
    start_red_scoreboard(r, 100_000, 1360);
  end
  red_measure();
  worst_delay = 0.0;
  worst_flagged = 0;
  over_bound = 0;
  passed_good = 0;
  incomplete = 0;
  heal_lost = 0;
  unseen = 0;
  for (int unsigned r = 0; r < RINGS; r++) begin
    automatic int unsigned ring_index = r;
    fork
      begin
        bdc_ref_ring ring;
        longint unsigned cycle;
        ring = model.rings[ring_index];
        cycle = cycle_at(ring_index, $realtime) + 2;
        for (int unsigned i = part; i < SWEEP_BREAKS; i += parts) begin
          int unsigned segment;
          red_cost_t cost;
          real delay;
          real healed_at;
          longint unsigned heal_from;
          longint unsigned break_cycle;
          int unsigned lost;
          segment = (i + 3 * ring_index) % (node_count(ring_index) + 1);
          if (i == 0 && ring_index == 0) red_wait_mid_frame(ring_index, segment, ring.boundary(cycle));
          else wait_system(ring.boundary(cycle) + phase[ring_index][i]);
          red_break(ring_index, segment);
          break_cycle = red_breaks[ring_index][$].cycle;
          wait_system(ring.boundary(break_cycle + 4) + heal_phase[ring_index][i]);
          heal_from = cycle_at(ring_index, $realtime);
          red_heal(ring_index, segment, 20.0 * real'(ring.fast_ns), healed_at);
          wait_system(ring.boundary(cycle_at(ring_index, $realtime) + 4));
          delay = red_position_delay(ring_index, red_breaks[ring_index][$], segment);
          cost = red_cost(ring_index, break_cycle - 1, break_cycle, heal_from - 1);
          lost = red_heal_losses(ring_index, heal_from, cycle_at(ring_index, $realtime) - 2);
          if (delay > worst_delay) worst_delay = delay;
          if (cost.flagged > worst_flagged) worst_flagged = cost.flagged;
          if (cost.flagged > cost.allowed) over_bound++;
          passed_good += cost.passed_good;
          incomplete += int'(!cost.next_complete);
          unseen += cost.unseen;
          heal_lost += lost;
          red_progress($sformatf(
              "sweep ring %0d break %0d: segment %0d at %0d ns into cycle %0d, position after %0.2f cycles, %0d cycles flagged, %0d passed as good, next cycle %s, %0d lost at healing",
              ring_index, i, segment, red_breaks[ring_index][$].system_at - ring.boundary(break_cycle),
              break_cycle, delay, cost.flagged, cost.passed_good, cost.next_complete ? "complete" : "incomplete",
              lost));
          cycle = cycle_at(ring_index, $realtime) + 1;
        end
        red_done[ring_index] = 1'b1;
      end
    join_none
  end
  wait (red_done[0] && red_done[1]);
  red_stop();
  red_summary();
  $display(
      "break sweep part %0d of %0d: %0d breaks, at most %0d cycles flagged per break, %0d flagged frames passed as good, next cycle incomplete after %0d breaks, position within %0.2f cycles at worst, %0d cycles lost at healing, %0d cycles unseen",
      part + 1, parts, red_breaks[0].size() + red_breaks[1].size(), worst_flagged, passed_good, incomplete,
      worst_delay, heal_lost, unseen);
  check(red_breaks[0].size() + red_breaks[1].size() == RINGS * share, $sformatf(
        "%0d breaks swept, %0d expected", red_breaks[0].size() + red_breaks[1].size(), RINGS * share));
  check(over_bound == 0, $sformatf("%0d breaks flagged more cycles than those of the frames they cut, worst %0d",
                                   over_bound, worst_flagged));
  check(passed_good == 0, $sformatf("%0d flagged frames passed as good", passed_good));
  check(incomplete == 0, $sformatf("the next cycle was incomplete after %0d breaks", incomplete));
  check(worst_delay <= 2.0, $sformatf("position reported after %0.2f cycles", worst_delay));
  check(heal_lost == 0, $sformatf("%0d cycles lost at healing", heal_lost));
  check(unseen == 0, $sformatf("%0d cycles not seen, so not measured", unseen));
  for (int unsigned r = 0; r < RINGS; r++) red_final(r, share, share, 1'b1);
endtask

// link down and up again within one cycle: the port stays closed, the ring
// runs broken and heals by the timed opening. A healing into reversed mode
// is followed to the end of the return to P.
task automatic test_break_flap();
  bdc_model_random random;
  real healed[RINGS];
  // one healing measurement (2^24 ns of baseline, its reads and writes) and
  // the HOLD of the return, which "Architecture" puts well under 10 ms
  localparam real RETURN_LIMIT = 16_777_216.0 + 8_000_000.0 + 10_000_000.0;
  random = new(run_seed, 92);
  healed = '{-1.0, -1.0};
  red_start(4, 40_000, 40_000, 1'b0);
  red_measure();
  for (int unsigned r = 0; r < RINGS; r++) begin
    automatic int unsigned ring_index = r;
    fork
      begin
        int unsigned segment;
        bdc_ref_ring ring;
        red_cost_t cost;
        real healed_at;
        real returned_at;
        logic [31:0] status;
        bit returning;
        ring = model.rings[ring_index];
        segment = ring_index == 0 ? 0 : 2;
        wait_system(ring.boundary(cycle_at(ring_index, $realtime) + 2) + longint'(random.below(ring.fast_ns / 2)));
        red_break(ring_index, segment);
        #(real'(random.below(ring.fast_ns / 2)) + 1000.0);
        red_heal(ring_index, segment, 30.0 * real'(ring.fast_ns), healed_at);
        healed[ring_index] = healed_at;
        wait_system(ring.boundary(cycle_at(ring_index, $realtime) + 4));
        cost = red_cost(ring_index, red_breaks[ring_index][0].cycle - 1, red_breaks[ring_index][0].cycle,
                        cycle_at(ring_index, $realtime) - 2);
        check(cost.flagged <= cost.allowed, $sformatf("ring %0d: %0d cycles flagged by a short link loss",
                                                      ring_index, cost.flagged));
        check(cost.passed_good == 0, $sformatf("ring %0d: flagged frames passed as good", ring_index));
        check(cost.unseen == 0, $sformatf("ring %0d: %0d cycles not seen", ring_index, cost.unseen));
        check(red_reading_since(ring_index, red_breaks[ring_index][0].at, 32'h1, 32'h1) >= 0, $sformatf(
              "ring %0d: broken mode never seen after the link loss", ring_index));

        // reversed until the healing measurement ends, then back to P
        status = red_readings[ring_index][$].value;
        if (healed_at >= 0.0 && status[3]) begin
          returning = red_return_due(ring_index);
          check(status[2:0] == 3'b000 && status[6:4] == 3'b000 && status[7] == returning, $sformatf(
                "ring %0d RED_STATUS reads %h %0.1f us after healing to reversed mode, REVERSED%s expected",
                ring_index, status, ($realtime - healed_at) / 1000.0, returning ? " and RETURNING" : " alone"));
          if (returning) begin
            red_wait_status(ring_index, healed_at, 32'h0000_00FF, 32'h0, RETURN_LIMIT, returned_at);
            check(returned_at >= 0.0, $sformatf("ring %0d: still reversed %0.1f ms after the healing", ring_index,
                                                RETURN_LIMIT / 1e6));
            if (returned_at >= 0.0) begin
              check(returned_at - healed_at > 16_777_216.0 - 2_000.0, $sformatf(
                    "ring %0d: returned to P %0.1f us after the healing, before its measurement could end",
                    ring_index, (returned_at - healed_at) / 1000.0));
              red_progress($sformatf("ring %0d: returned to P %0.1f us after the healing", ring_index,
                                     (returned_at - healed_at) / 1000.0));
            end
            wait_system(ring.boundary(cycle_at(ring_index, $realtime) + 4));
            check(red_heal_losses(ring_index, cycle_at(ring_index, healed_at) + 1, cycle_at(ring_index, $realtime) - 2)
                  == 0, $sformatf("ring %0d: cycles lost between the healing and the end of the return", ring_index));
          end
        end
        red_done[ring_index] = 1'b1;
      end
    join_none
  end
  wait (red_done[0] && red_done[1]);
  red_stop();
  red_summary();
  for (int unsigned r = 0; r < RINGS; r++) red_final(r, 1, 1, 1'b1, healed[r]);
endtask

// Waits until the nodes between two breaks are isolated ("Fieldbus
// protocol", Closed ports and timed opening), so that the first repair
// finds the node on its far side ready to open by itself.
task automatic red_wait_isolated(int unsigned r, int unsigned first, int unsigned second);
  real last;
  int unsigned low;
  int unsigned high;
  low = first < second ? first : second;
  high = first < second ? second : first;
  last = 0.0;
  for (int unsigned j = low + 1; j <= high; j++) if (node_of(r, j).last_frame() > last) last = node_of(r, j).last_frame();
  if (last + NODE_ISOLATION_NS + 1_000.0 > $realtime) #(last + NODE_ISOLATION_NS + 1_000.0 - $realtime);

  // the main device counts the isolation from its own sight of the second
  // break, which may come two cycles after the break, and joins only after a
  // read launched past that count ("Architecture", Second break)
  #(3.0 * real'(model.rings[r].fast_ns) + real'(ring_loop_ns(r)));
  for (int unsigned j = 1; j <= node_count(r); j++) begin
    check(node_of(r, j).isolated($realtime) == (j > low && j <= high), $sformatf(
          "ring %0d: node %0d %s isolated between breaks in segments %0d and %0d", r, j,
          node_of(r, j).isolated($realtime) ? "is" : "is not", low, high));
  end
  red_progress($sformatf("ring %0d: nodes %0d to %0d isolated", r, low + 1, high));
endtask

// a second break while broken cuts off the nodes between the two, so
// those cycles are short of WKC and never good. Once those nodes are
// isolated, repairing the first break heals it, the second is then found
// as a new break, and its repair heals the ring.
task automatic test_break_second();
  bdc_model_random random;
  random = new(run_seed, 93);
  red_start(6, 40_000, 40_000, 1'b0);
  red_measure();
  for (int unsigned r = 0; r < RINGS; r++) begin
    automatic int unsigned ring_index = r;
    fork
      begin
        bdc_ref_ring ring;
        real delay;
        real healed_at;
        red_cost_t cost;
        longint unsigned first_cycle;
        ring = model.rings[ring_index];
        first_cycle = cycle_at(ring_index, $realtime) + 2;
        wait_system(ring.boundary(first_cycle) + longint'(random.below(ring.fast_ns)));
        red_break(ring_index, 2);
        wait_system(ring.boundary(first_cycle + 4) + longint'(random.below(ring.fast_ns)));
        red_break(ring_index, 4);
        wait_system(ring.boundary(first_cycle + 8) + longint'(random.below(ring.fast_ns)));
        delay = red_position_delay(ring_index, red_breaks[ring_index][0], 2);
        check(delay <= 2.0, $sformatf("ring %0d: first position after %0.2f cycles", ring_index, delay));
        red_wait_isolated(ring_index, 2, 4);
        wait_system(ring.boundary(cycle_at(ring_index, $realtime) + 1) + longint'(random.below(ring.fast_ns)));
        red_heal(ring_index, 2, 20.0 * real'(ring.fast_ns), healed_at, 1'b0);
        wait_system(ring.boundary(cycle_at(ring_index, $realtime) + 6) + longint'(random.below(ring.fast_ns)));
        red_heal(ring_index, 4, 30.0 * real'(ring.fast_ns), healed_at);
        wait_system(ring.boundary(cycle_at(ring_index, $realtime) + 6));
        check(red_heal_losses(ring_index, cycle_at(ring_index, healed_at) + 1, cycle_at(ring_index, $realtime) - 2)
              == 0, $sformatf("ring %0d: cycles lost after the last repair", ring_index));
        cost = red_cost(ring_index, first_cycle - 1, first_cycle, cycle_at(ring_index, $realtime) - 2);
        check(cost.passed_good == 0, $sformatf("ring %0d: flagged frames passed as good", ring_index));
        red_done[ring_index] = 1'b1;
      end
    join_none
  end
  wait (red_done[0] && red_done[1]);
  red_stop();
  red_summary();
  for (int unsigned r = 0; r < RINGS; r++) red_final(r, 2, 2, 1'b1);
endtask

// a break while a table commit waits for the next slow cycle: the new
// table takes effect at that boundary in broken mode as in normal mode
task automatic test_break_commit();
  bdc_model_random random;
  random = new(run_seed, 94);
  red_start(4, 40_000, 40_000, 1'b0, 4);
  wait_system(model.rings[0].swap_point(1) + 1_000);
  for (int unsigned r = 0; r < RINGS; r++) begin
    set_slot(r, 2, longint'(model.rings[r].fast_ns) / 2 + 1_000, 4, 1);
    ring_write(r, R_TABLE_COMMIT, 32'h1);
  end
  sync_registers();
  for (int unsigned r = 0; r < RINGS; r++) begin
    automatic int unsigned ring_index = r;
    check(model.rings[r].table_pending, $sformatf("ring %0d: no commit pending at the break", r));
    fork
      begin
        red_break_and_heal(ring_index, 1 + ring_index, 2, random, 1'b0, 1'b0);
        red_done[ring_index] = 1'b1;
      end
    join_none
  end
  wait (red_done[0] && red_done[1]);
  red_stop();
  red_summary();
  for (int unsigned r = 0; r < RINGS; r++) begin
    check(model.rings[r].slots[model.rings[r].active][2].offset_ns == model.rings[r].fast_ns / 2 + 1_000,
          $sformatf("ring %0d: the committed table never took effect", r));
    red_final(r, 1, 0);
  end
endtask

// design review R10 at 60 % cyclic load: caught frames leave through the
// idle time of the other port. Ring 0 breaks near P, where the backlog
// stays within the break cost bound and only the break cycle is flagged.
// Ring 1 breaks near S, outside the bound, where a caught frame may miss
// its deadline but is then flagged, never passed as good.
task automatic table_load(int unsigned r);
  int unsigned n;
  n = node_count(r);
  set_desc(r, 0, CMD_BC_RD, 32'h0008_0000, n, 0, 0, 0, 2);
  for (int unsigned k = 0; k < 3; k++) begin
    set_desc(r, 1 + 2 * k, CMD_LOG_RW, 32'h0001_0000, 3 * n, 0, 16 * n, 16 + 300 * k, 16 * n);
    set_desc(r, 2 + 2 * k, CMD_NOP, 32'h0, 0, 200, 428, 16 + 300 * k + 140, 0);
    set_slot(r, 1 + k, 800 + 6_100 * longint'(k), 1 + 2 * k, 2);
  end
  set_slot(r, 0, 0, 0, 1);
  commit_table(r, 1'b0);
  red_slots[r] = 4;
endtask

task automatic test_r10();
  bdc_model_random random;
  red_cost_t cost[RINGS];
  longint busy_ns;
  random = new(run_seed, 95);
  reset_all();
  red_done = '{1'b0, 1'b0};
  for (int unsigned r = 0; r < RINGS; r++) begin
    build_ring(r, 8, 16);
    for (int unsigned s = 0; s <= 8; s++) begin
      if (r == 0) u_ring0.set_cable(s, 10_000.0, 2.0);
      else u_ring1.set_cable(s, 10_000.0, 2.0);
    end
  end
  wait_ready();
  calibrate_time();
  for (int unsigned r = 0; r < RINGS; r++) begin
    set_ring(r, 31_250, 1, 12_000, ring_forward_ns(r) + 30_000);
    ring_write(r, R_TIMEOUT_BROKEN, 32'd500_000);
    table_load(r);
    red_detect_bound[r] = 31_250.0 + real'(ring_loop_ns(r)) + 20_000.0;
    start_ring(r);
    start_red_scoreboard(r, 100_000, 1360);
  end
  busy_ns = 0;
  for (int unsigned s = 0; s < 4; s++) busy_ns += wire_ns(model.rings[0].slot_length(model.rings[0].active, s));
  $display("R10: cyclic load %0.1f %% of each port", 100.0 * real'(busy_ns) / 31_250.0);
  check(busy_ns >= 18_500 && busy_ns <= 19_000, $sformatf("cyclic load of %0d ns is not 60 %%", busy_ns));
  for (int unsigned r = 0; r < RINGS; r++) begin
    automatic int unsigned ring_index = r;
    fork
      begin
        bdc_ref_ring ring;
        longint unsigned break_cycle;
        ring = model.rings[ring_index];
        wait_system(ring.boundary(6) + longint'(random.below(ring.fast_ns)));
        red_break(ring_index, ring_index == 0 ? 2 : 7);
        break_cycle = red_breaks[ring_index][0].cycle;
        wait_system(ring.boundary(break_cycle + 24) + longint'(random.below(ring.fast_ns)));
        red_repair_unmeasured(ring_index, ring_index == 0 ? 2 : 7);
        wait_system(ring.boundary(cycle_at(ring_index, $realtime) + 4));
        cost[ring_index] = red_cost(ring_index, 1, break_cycle, break_cycle + 23);
        red_done[ring_index] = 1'b1;
      end
    join_none
  end
  wait (red_done[0] && red_done[1]);
  red_stop();
  red_summary();
  $display(
      "R10: within the bound %0d cycles flagged and %0d frames passed as good; outside it %0d cycles flagged and %0d passed as good",
      cost[0].flagged, cost[0].passed_good, cost[1].flagged, cost[1].passed_good);
  check(cost[0].flagged <= 1, $sformatf("within the bound %0d cycles flagged", cost[0].flagged));
  check(cost[0].next_complete, "within the bound the cycle after the break is not complete");
  check(cost[0].unseen == 0, $sformatf("%0d cycles not seen", cost[0].unseen));
  check(cost[0].passed_good + cost[1].passed_good == 0, "a flagged frame was passed as good");
  check(red_forwarded[0] > 0 && red_forwarded[1] > 0, "no caught frame was forwarded");
  for (int unsigned r = 0; r < RINGS; r++) red_final(r, 1, 0);
endtask

// rings with long cables, so that many frames are in flight at a break
task automatic red_start_long_cables(int unsigned nodes, int unsigned first_long, real long_ns,
                                     int unsigned fast_ns);
  reset_all();
  red_done = '{1'b0, 1'b0};
  for (int unsigned r = 0; r < RINGS; r++) begin
    build_ring(r, nodes, 16);
    for (int unsigned s = first_long; s <= nodes; s++) begin
      if (r == 0) u_ring0.set_cable(s, long_ns, 2.0);
      else u_ring1.set_cable(s, long_ns, 2.0);
    end
  end
  wait_ready();
  calibrate_time();
  for (int unsigned r = 0; r < RINGS; r++) begin
    red_settings(r, fast_ns, 16);
    red_detect_bound[r] = real'(fast_ns) + real'(ring_loop_ns(r)) + 20_000.0;
    start_ring(r);
    start_red_scoreboard(r, 100_000, 1360);
  end
endtask

// second review C1: frames forwarded after a break carry older outputs
// than the nodes past the break have applied; those nodes skip them, keep
// the later outputs and still count, and the frames are flagged OVERTAKEN
task automatic test_c1();
  bdc_model_random random;
  int unsigned overtaken;
  int unsigned skipped;
  random = new(run_seed, 96);
  red_start_long_cables(6, 0, 8_000.0, 31_250);
  fork
    output_writer(0, 2000, 96);
    output_writer(1, 2000, 96);
  join_none
  for (int unsigned r = 0; r < RINGS; r++) begin
    automatic int unsigned ring_index = r;
    fork
      begin
        red_break_and_heal(ring_index, 2 + ring_index, 6, random, 1'b0, 1'b0);
        red_done[ring_index] = 1'b1;
      end
    join_none
  end
  wait (red_done[0] && red_done[1]);
  red_stop();
  red_summary();
  overtaken = 0;
  skipped = 0;
  for (int unsigned r = 0; r < RINGS; r++) begin
    foreach (red_records[r][k]) if (red_records[r][k].frame.status.overtaken) overtaken++;
    for (int unsigned j = 1; j <= node_count(r); j++) skipped += node_of(r, j).outputs_skipped;
  end
  $display("C1: %0d frames forwarded and overtaken, %0d output sets skipped by nodes", overtaken, skipped);
  check(overtaken > 0, "no frame was forwarded, so C1 was not exercised");
  check(skipped > 0, "no node skipped older outputs, so C1 was not exercised");
  for (int unsigned r = 0; r < RINGS; r++) red_final(r, 1, 0);
endtask

// second review C5: forwarded frames return on S behind copies of later
// cycles, which wait for them, and none may expire
task automatic test_c5();
  bdc_model_random random;
  random = new(run_seed, 97);
  red_start_long_cables(4, 0, 20_000.0, 40_000);
  for (int unsigned r = 0; r < RINGS; r++) begin
    automatic int unsigned ring_index = r;
    fork
      begin
        red_break_and_heal(ring_index, 3, 6, random, 1'b0, 1'b0);
        red_done[ring_index] = 1'b1;
      end
    join_none
  end
  wait (red_done[0] && red_done[1]);
  red_stop();
  red_summary();
  check(red_forwarded[0] > 0 && red_forwarded[1] > 0, "no caught frame was forwarded, so C5 was not exercised");
  for (int unsigned r = 0; r < RINGS; r++) red_final(r, 1, 0);
endtask

// second review C6: a break after node 1 whose copies from S reach node 2
// long after those from P reach node 1 heals to reversed mode, and no
// node has to send two streams out of one port
task automatic test_c6();
  bdc_model_random random;
  random = new(run_seed, 98);
  red_start_long_cables(5, 2, 25_000.0, 40_000);
  red_measure();
  for (int unsigned r = 0; r < RINGS; r++) begin
    automatic int unsigned ring_index = r;
    fork
      begin
        red_break_and_heal(ring_index, 1, cycle_at(ring_index, $realtime) + 2, random);
        check(red_reading_since(ring_index, red_breaks[ring_index][0].healed_at, 32'h9, 32'h8) >= 0, $sformatf(
              "ring %0d did not heal to reversed mode", ring_index));
        red_done[ring_index] = 1'b1;
      end
    join_none
  end
  wait (red_done[0] && red_done[1]);
  red_stop();
  red_summary();
  for (int unsigned r = 0; r < RINGS; r++) red_final(r, 1, 1, 1'b1);
endtask

`BDC_TB_TEST("break_first", test_break_at("first", 1'b0))
`BDC_TB_TEST("break_last", test_break_at("last", 1'b0))
`BDC_TB_TEST("break_middle", test_break_at("middle", 1'b0))
`BDC_TB_TEST("break_frame", test_break_at("middle", 1'b1))
`BDC_TB_TEST("break_middle_fit", test_break_at("middle", 1'b0, 1'b1))
`BDC_TB_TEST("break_frame_fit", test_break_at("middle", 1'b1, 1'b1))
`BDC_TB_TEST("break_sweep", test_break_sweep(0, 2))
`BDC_TB_TEST("break_sweep_2", test_break_sweep(1, 2))
`BDC_TB_TEST("break_flap", test_break_flap())
`BDC_TB_TEST("break_second", test_break_second())
`BDC_TB_TEST("break_commit", test_break_commit())
`BDC_TB_TEST("r10", test_r10())
`BDC_TB_TEST("c1", test_c1())
`BDC_TB_TEST("c5", test_c5())
`BDC_TB_TEST("c6", test_c6())
