// frames kept across a far time step, on rings of two nodes with slots at 0,
// 4, 8 and 29.25 us of a 31.25 us cycle and RING_LEAD 10 us; each step falls
// 22 to 25 us into cycle n, after the build time of n + 1, so n + 1 is the
// step cycle and slot 3 of n the kept frame

localparam int unsigned FarNodes = 2;
localparam int unsigned FarSlots = 4;
localparam int unsigned FarFast = 31_250;
localparam int unsigned FarLead = 10_000;
localparam int unsigned FarTimeout = 25_000;
localparam int unsigned FarProgress = 20;
localparam longint FarOffsets[FarSlots] = '{0, 4_000, 8_000, 29_250};
localparam int unsigned FarInLength[FarSlots] = '{2, 32, 64, 96};
localparam int unsigned FarInOffset[FarSlots] = '{0, 64, 128, 256};

// Longest build from the lead point with no output swap to wait for:
// RING_LEAD's lower figure less the swap wait of 8.53 us and the 256 ns of
// the hand-off to the MAC ("Interface", Ring settings and status).
localparam longint FarBuildBound = 10_000 - 8_530 - 256;

typedef struct {
  int unsigned     slot;
  int              side;
  longint unsigned cycle;
  real             at;
} far_launch_t;

typedef struct {
  longint unsigned cycle;
  logic [31:0]     swaps;
  logic [31:0]     words[FarSlots];
  bit              zero[FarSlots];
  real             seen_at;
} far_visible_t;

typedef struct {
  longint          boundary;
  longint unsigned number;
  grid_step_t      step;
  kept_outcome_e   outcome;
  bit              slot0_built;
  bit              kept_dropped;
  logic [31:0]     not_launched;
  logic [31:0]     lost;
  logic [31:0]     dropped;
  logic [31:0]     swaps;
  logic [31:0]     cycle;
} far_case_t;

bit           far_on      [RINGS];
bit           far_broken  [RINGS];
int unsigned  far_length  [RINGS][FarSlots];
far_launch_t  far_launches[RINGS][$];
far_visible_t far_visible [RINGS][$];

function automatic bit far_word_good(int unsigned r, logic [31:0] word);
  bdc_ref_status_t status;
  if (far_broken[r]) return status_good(word);
  status = '{default: 0};
  status.returned_s = 1'b1;
  status.hop = FarNodes;
  return word == status_word(status);
endfunction

function automatic logic [31:0] far_dropped_word();
  bdc_ref_status_t status;
  status = '{default: 0};
  status.not_launched = 1'b1;
  return status_word(status);
endfunction

function automatic bit far_zero(bytes_t inputs, int unsigned s);
  for (int unsigned i = FarInOffset[s]; i < FarInOffset[s] + FarInLength[s] + 2; i++)
  if (inputs[i] !== 8'h00) return 1'b0;
  return 1'b1;
endfunction

// every copy on the wire: its slot by length, on the grid of the time in
// force, and its bytes against the model's frame of the cycle it carries
function automatic void far_on_wire(int unsigned r, int side, bdc_model_frame frame);
  real launch_at;
  real error;
  int slot;
  longint unsigned number;
  bdc_ref_frame expected;
  string difference;
  if (!far_on[r]) return;
  checks++;
  launch_at = frame.sfd_time - PREAMBLE_TIME;
  if (side == 1 && !far_broken[r]) begin
    fail($sformatf("ring %0d sent a frame on S at %0.1f ns in normal mode", r, launch_at));
    return;
  end
  // a frame caught by the break and sent on out of the other port is no
  // launch
  if (frame.forwarded()) return;
  if (!frame.fcs_ok || !frame.cyclic()) begin
    fail($sformatf("ring %0d side %0d: frame at %0.1f ns with a bad FCS or not cyclic", r, side, launch_at));
    return;
  end
  slot = -1;
  for (int unsigned s = 0; s < FarSlots; s++) if (far_length[r][s] == frame.data.size()) slot = s;
  if (slot < 0) begin
    fail($sformatf("ring %0d: frame of %0d bytes at %0.1f ns fits no slot", r, frame.data.size(), launch_at));
    return;
  end
  error = grid_launch_error(r, slot, launch_at);
  if (grid_abs(error) > grid_worst[r]) grid_worst[r] = grid_abs(error);
  grid_frames[r]++;
  if (grid_abs(error) > GridBound)
    fail($sformatf("ring %0d slot %0d side %0d: launch at %0.1f ns is %0.1f ns from its offset in system time",
                   r, slot, side, launch_at, error));
  number = grid_number(r, launch_at + clock_offset, frame.cycle());
  far_launches[r].push_back('{slot: slot, side: side, cycle: number, at: launch_at});
  expected = model.rings[r].build(model.rings[r].active, slot, number);
  expected.data[TAG_OFFSET+1][6] = side[0];
  difference = expected.compare(frame.data);
  if (difference != "") fail($sformatf("%s side %0d: %s", expected.describe(), side, difference));
endfunction

// status words and inputs of every cycle that becomes visible, polled every
// 2 us so that a cycle that completes close behind another is seen too
task automatic far_status_watch(int unsigned r);
  logic [31:0] last_swaps;
  last_swaps = '0;
  while (far_on[r]) begin
    bytes_t first_read;
    bytes_t second_read;
    bytes_t status;
    bytes_t inputs;
    bit ok;
    far_visible_t entry;
    #2000.0;
    image_read(r, IMG_STATUS_CYCLE, 8, first_read, ok);
    if (!ok) begin
      fail($sformatf("ring %0d: image port gave no OKAY read of the swap count", r));
      break;
    end
    entry.swaps = {first_read[7], first_read[6], first_read[5], first_read[4]};
    if (entry.swaps == last_swaps) continue;
    image_read(r, IMG_STATUS, 4 * FarSlots, status, ok);
    image_read(r, IMG_INPUT, 384, inputs, ok);
    image_read(r, IMG_STATUS_CYCLE, 8, second_read, ok);
    if (second_read != first_read) continue;
    last_swaps = entry.swaps;
    entry.cycle = longint'({first_read[3], first_read[2], first_read[1], first_read[0]});
    for (int unsigned s = 0; s < FarSlots; s++) begin
      entry.words[s] = {status[4*s+3], status[4*s+2], status[4*s+1], status[4*s]};
      entry.zero[s] = far_zero(inputs, s);
    end
    entry.seen_at = $realtime;
    far_visible[r].push_back(entry);
  end
endtask

// one datagram per slot, each of its own length and input area
task automatic far_table(int unsigned r);
  set_ring(r, FarFast, 1, FarLead, FarTimeout);
  set_desc(r, 0, CMD_BC_RD, 32'h0008_0000, FarNodes, 0, 0, FarInOffset[0], FarInLength[0]);
  for (int unsigned d = 1; d < FarSlots; d++)
  set_desc(r, d, CMD_LOG_RD, 32'h0001_0000, FarNodes, 0, 0, FarInOffset[d], FarInLength[d]);
  for (int unsigned s = 0; s < FarSlots; s++) set_slot(r, s, FarOffsets[s], s, 1);
  commit_table(r, 1'b0);
  grid_slots[r] = FarSlots;
  for (int unsigned s = 0; s < FarSlots; s++) begin
    bdc_ref_frame frame;
    grid_slot_offset[r][s] = longint'(FarOffsets[s]);
    frame = model.rings[r].build(model.rings[r].active, s, 0);
    far_length[r][s] = frame.data.size();
  end
endtask

// the rings given start on one RING_START, so that a step falls at the same
// point of the cycle of each
task automatic far_prepare(bit [RINGS-1:0] rings);
  longint start;
  reset_all();
  build_ring(0, FarNodes, 16);
  build_ring(1, FarNodes, 16);
  wait_ready();
  calibrate_time();
  for (int unsigned r = 0; r < RINGS; r++) if (rings[r]) far_table(r);
  start = ((system_now() + 60_000) / 1000) * 1000;
  for (int unsigned r = 0; r < RINGS; r++) begin
    if (!rings[r]) continue;
    ring_write(r, R_START_LO, start[31:0]);
    ring_write(r, R_START_HI, start[63:32]);
  end
  for (int unsigned r = 0; r < RINGS; r++) if (rings[r]) ring_write(r, R_CTRL, 32'h1);
  sync_registers();
  for (int unsigned r = 0; r < RINGS; r++) begin
    if (!rings[r]) continue;
    model.rings[r].start(system_now());
    check(model.rings[r].first_cycle == 0, $sformatf("ring %0d start placed too late", r));
    grid_worst[r] = 0.0;
    grid_frames[r] = 0;
    far_on[r] = 1'b1;
  end
  for (int unsigned r = 0; r < RINGS; r++) begin
    automatic int unsigned ring = r;
    if (!rings[r]) continue;
    fork
      forever begin
        bdc_model_frame frame;
        get_transmitted(ring, 0, frame);
        far_on_wire(ring, 0, frame);
      end
      forever begin
        bdc_model_frame frame;
        get_transmitted(ring, 1, frame);
        far_on_wire(ring, 1, frame);
      end
      far_status_watch(ring);
    join_none
  end
  wait_system(model.rings[0].boundary(3) + 5_000);
endtask

// What the step does to the kept frame, from the first value of the new
// time, which lies between the step's handshake and its response. Frames of
// cycle n are kept when its build time lies less than 1,024 ns after that
// value, with the 16 ns of latitude that the boundary rule gives.
function automatic kept_outcome_e far_rule(int unsigned r, longint boundary, grid_step_t step);
  longint launch;
  longint build;
  longint first_low;
  longint first_high;
  launch = boundary + FarOffsets[3];
  build = boundary - longint'(model.rings[r].lead_ns);
  first_low = longint'(step.from + grid_offset_before) + step.amount;
  first_high = longint'(step.upto + grid_offset_before) + step.amount + 3;
  if (build >= first_high + 1_040) return KEPT_DROPPED;
  if (build >= first_low + 1_024) return KEPT_EITHER;
  if (launch >= first_high + 566) return KEPT_LAUNCHED;
  if (launch < first_low + 256) return KEPT_DROPPED;
  return KEPT_EITHER;
endfunction

// cycle number of n, from the last slot 0 launched before the step
function automatic longint unsigned far_number(int unsigned r, far_case_t c);
  for (int i = far_launches[r].size() - 1; i >= 0; i--) begin
    if (far_launches[r][i].slot != 0 || far_launches[r][i].at >= c.step.from) continue;
    checks++;
    if (grid_abs(far_launches[r][i].at + grid_offset_before - real'(c.boundary)) > GridBound)
      fail($sformatf("ring %0d: the last slot 0 before the step launched at %0.1f ns, not at boundary %0d", r,
                     far_launches[r][i].at, c.boundary));
    return far_launches[r][i].cycle;
  end
  fail($sformatf("ring %0d: no slot 0 launched before the step", r));
  return 0;
endfunction

// Launches after the step: the kept frame at its boundary plus its offset
// in the new time or not at all, nothing of the step cycle, and every slot
// of the FarProgress cycles from n + 2 on once on each port that the mode
// sends, within one 8 ns slot of its place on the grid of the new time.
// Cycle n + 2 starts at the first boundary whose build time lies at least
// 1,024 ns after the first value of the new time, or 16 ns more.
function automatic void far_judge_launches(string label, int unsigned r, far_case_t c);
  int unsigned sides;
  longint start;
  longint fast;
  longint lead;
  longint candidates[$];
  longint first_boundary;
  bit started;
  int unsigned kept_seen;
  int unsigned missing;
  int unsigned stray;
  sides = far_broken[r] ? 2 : 1;
  start = longint'(model.rings[r].start_ns);
  fast = longint'(model.rings[r].fast_ns);
  lead = longint'(model.rings[r].lead_ns);

  // kept frame and step cycle
  kept_seen = 0;
  foreach (far_launches[r][i]) begin
    far_launch_t entry;
    entry = far_launches[r][i];
    if (entry.at < c.step.from) continue;
    checks++;
    if (entry.cycle == c.number + 1) begin
      fail($sformatf("%s ring %0d: slot %0d of the step cycle %0d launched at %0.1f ns", label, r, entry.slot,
                     c.number + 1, entry.at));
    end else if (entry.cycle == c.number && entry.slot == 3) begin
      real error;
      kept_seen++;
      error = entry.at + clock_offset - real'(c.boundary + FarOffsets[3]);
      $display("%s ring %0d: kept frame of cycle %0d launched on side %0d %0.2f ns from its offset in the new time",
               label, r, c.number, entry.side, error);
      if (c.outcome == KEPT_DROPPED)
        fail($sformatf("%s ring %0d: kept frame of cycle %0d launched, expected not launched", label, r,
                       c.number));
      else if (grid_abs(error) > GridBound)
        fail($sformatf("%s ring %0d: kept frame launched %0.1f ns from its offset in the new time", label, r,
                       error));
    end else if (entry.cycle <= c.number) begin
      fail($sformatf("%s ring %0d: slot %0d of cycle %0d launched at %0.1f ns, after the step", label, r,
                     entry.slot, entry.cycle, entry.at));
    end
  end
  checks++;
  if (c.outcome == KEPT_LAUNCHED && kept_seen != sides)
    fail($sformatf("%s ring %0d: kept frame of cycle %0d launched %0d times, expected %0d", label, r, c.number,
                   kept_seen, sides));
  if (c.outcome == KEPT_EITHER && kept_seen != 0 && kept_seen != sides)
    fail($sformatf("%s ring %0d: kept frame of cycle %0d launched %0d times", label, r, c.number, kept_seen));
  if (kept_seen == 0) $display("%s ring %0d: kept frame of cycle %0d not launched", label, r, c.number);

  // first boundary of the new grid
  for (int unsigned bound = 0; bound < 2; bound++) begin
    longint from;
    longint boundary;
    from = bound == 0 ? longint'(c.step.from + grid_offset_before) + c.step.amount + 1_024 :
        longint'(c.step.upto + grid_offset_before) + c.step.amount + 3 + 1_040;
    from = from + lead - start;
    boundary = start + ((from + fast - 1) / fast) * fast;
    if (candidates.size() == 0 || candidates[$] != boundary) candidates.push_back(boundary);
  end
  first_boundary = -1;
  started = 1'b0;
  foreach (far_launches[r][i]) begin
    if (far_launches[r][i].at < c.step.from || far_launches[r][i].cycle != c.number + 2
        || far_launches[r][i].slot != 0)
      continue;
    started = 1'b1;
    foreach (candidates[j])
    if (grid_abs(far_launches[r][i].at + clock_offset - real'(candidates[j])) <= GridBound)
      first_boundary = candidates[j];
    if (first_boundary < 0)
      fail($sformatf("%s ring %0d: cycle %0d starts at %0.1f ns, expected %0d ns", label, r, c.number + 2,
                     far_launches[r][i].at + clock_offset, candidates[0]));
    break;
  end
  checks++;
  if (!started)
    fail($sformatf("%s ring %0d: no cycle %0d started on the new grid at %0d ns", label, r, c.number + 2,
                   candidates[0]));
  if (first_boundary < 0) first_boundary = candidates[0];

  // every frame of the cycles after the step cycle
  missing = 0;
  stray = 0;
  for (int unsigned k = 0; k < FarProgress; k++) begin
    for (int unsigned s = 0; s < FarSlots; s++) begin
      for (int side = 0; side < int'(sides); side++) begin
        int unsigned found;
        real place;
        found = 0;
        place = real'(first_boundary + longint'(k) * fast + FarOffsets[s]);
        foreach (far_launches[r][i]) begin
          if (far_launches[r][i].cycle != c.number + 2 + longint'(k) || far_launches[r][i].slot != s
              || far_launches[r][i].side != side || far_launches[r][i].at < c.step.from)
            continue;
          found++;
          if (grid_abs(far_launches[r][i].at + clock_offset - place) > GridBound) stray++;
        end
        checks++;
        if (found != 1) begin
          missing++;
          if (missing <= 4)
            fail($sformatf("%s ring %0d: slot %0d of cycle %0d launched %0d times on side %0d, expected once at %0.0f ns",
                           label, r, s, c.number + 2 + longint'(k), found, side, place));
        end
      end
    end
  end
  checks++;
  if (missing > 0 || stray > 0)
    fail($sformatf("%s ring %0d: of %0d cycles after the step cycle, %0d launches missing or repeated and %0d off their place on the new grid",
                   label, r, FarProgress, missing, stray));
endfunction

// Cycles visible since the step: n with slots 0 to 2 good and slot 3 as
// the kept frame left it, when its short time as the visible cycle was
// caught; n + 1 with four NOT_LAUNCHED words and zero inputs and WKCs; the
// FarProgress cycles after it each good and in order.
function automatic void far_judge_cycles(string label, int unsigned r, far_case_t c);
  bit seen[longint unsigned];
  longint unsigned last;
  last = c.number - 1;
  foreach (far_visible[r][i]) begin
    far_visible_t entry;
    entry = far_visible[r][i];
    if (entry.seen_at < c.step.from) continue;
    checks++;
    if ((seen.num() > 0 && entry.cycle <= last) || entry.cycle < c.number)
      fail($sformatf("%s ring %0d: cycle %0d became visible after cycle %0d", label, r, entry.cycle, last));
    last = entry.cycle;
    seen[entry.cycle] = 1'b1;
    if (entry.cycle == c.number) begin
      bit wrong;
      wrong = 1'b0;
      for (int unsigned s = 0; s < 3; s++) if (!far_word_good(r, entry.words[s])) wrong = 1'b1;
      case (c.outcome)
        KEPT_LAUNCHED: if (!far_word_good(r, entry.words[3])) wrong = 1'b1;
        KEPT_DROPPED: if (entry.words[3] != far_dropped_word() || !entry.zero[3]) wrong = 1'b1;
        default:
        if (!far_word_good(r, entry.words[3]) && (entry.words[3] != far_dropped_word() || !entry.zero[3]))
          wrong = 1'b1;
      endcase
      $display("%s ring %0d: cycle %0d seen with slot 3 %h", label, r, c.number, entry.words[3]);
      if (wrong)
        fail($sformatf("%s ring %0d: cycle %0d reads %h %h %h %h (slot 3 inputs %s)", label, r, c.number,
                       entry.words[0], entry.words[1], entry.words[2], entry.words[3],
                       entry.zero[3] ? "zero" : "not zero"));
    end else if (entry.cycle == c.number + 1) begin
      for (int unsigned s = 0; s < FarSlots; s++) begin
        check(entry.words[s] == far_dropped_word(), $sformatf(
              "%s ring %0d: slot %0d of the step cycle %0d reads %h, expected %h", label, r, s, c.number + 1,
              entry.words[s], far_dropped_word()));
        check(entry.zero[s], $sformatf(
              "%s ring %0d: slot %0d of the step cycle %0d has inputs or a WKC that are not zero", label, r, s,
              c.number + 1));
      end
    end else if (entry.cycle < c.number + 2 + longint'(FarProgress)) begin
      bit good;
      good = 1'b1;
      for (int unsigned s = 0; s < FarSlots; s++) if (!far_word_good(r, entry.words[s])) good = 1'b0;
      if (!good)
        fail($sformatf("%s ring %0d: cycle %0d after the step cycle reads %h %h %h %h", label, r, entry.cycle,
                       entry.words[0], entry.words[1], entry.words[2], entry.words[3]));
    end
  end
  if (!seen.exists(c.number)) $display("%s ring %0d: cycle %0d was not caught as the visible cycle", label, r,
                                       c.number);
  checks++;
  if (!seen.exists(c.number + 1))
    fail($sformatf("%s ring %0d: the step cycle %0d never became visible", label, r, c.number + 1));
  for (longint unsigned n = c.number + 2; n < c.number + 2 + longint'(FarProgress); n++) begin
    checks++;
    if (!seen.exists(n)) begin
      fail($sformatf("%s ring %0d: cycle %0d after the step cycle never became visible (last seen %0d)", label, r,
                     n, last));
      break;
    end
  end
endfunction

// Error records of ring r, grouped by tag. Each frame not launched logs one
// record: ERR_BUILD_LATE on P while the builder has it, ERR_TX_LATE once
// the build has finished. Slots 1 to 3 of the step cycle are requested
// after the step, so they log ERR_BUILD_LATE. Slot 0 of the step cycle,
// built before the step, logs ERR_TX_LATE on each port of the ring, and
// either record when its build may not have finished. The kept frame,
// built 3 us or more before the step, logs ERR_TX_LATE on each port that
// holds a copy, both ports in broken mode. Whether P alone or both hold a
// copy in normal mode is not settled, so S is allowed there.
function automatic void far_judge_records(string label, int unsigned r, far_case_t c, error_record_t records[$]);
  int unsigned build_late[logic [9:0]];
  int unsigned tx_late[logic [9:0]][int unsigned];
  int unsigned tags;
  int unsigned tx_tags;
  int unsigned tx_both;
  int unsigned tx_low;
  int unsigned tx_high;
  int unsigned dropped_low;
  foreach (records[i]) begin
    error_record_t entry;
    entry = records[i];
    if (entry.port / 2 != r) continue;
    checks++;
    if (entry.code == 8'h0F && entry.port == 2 * r) begin
      build_late[entry.tag] = build_late.exists(entry.tag) ? build_late[entry.tag] + 1 : 1;
    end else if (entry.code == 8'h10) begin
      if (tx_late.exists(entry.tag) && tx_late[entry.tag].exists(entry.port)) tx_late[entry.tag][entry.port]++;
      else tx_late[entry.tag][entry.port] = 1;
    end else begin
      fail($sformatf("%s ring %0d: code %02h logged on port %0d for tag %0d", label, r, entry.code, entry.port,
                     entry.tag));
    end
  end
  foreach (build_late[tag])
  check(build_late[tag] == 1 && !tx_late.exists(tag), $sformatf(
        "%s ring %0d: tag %0d logged ERR_BUILD_LATE %0d times and ERR_TX_LATE on %0d ports", label, r, tag,
        build_late[tag], tx_late.exists(tag) ? tx_late[tag].size() : 0));
  tx_both = 0;
  foreach (tx_late[tag]) begin
    foreach (tx_late[tag][port])
    check(tx_late[tag][port] == 1, $sformatf(
          "%s ring %0d: tag %0d logged ERR_TX_LATE %0d times on port %0d", label, r, tag, tx_late[tag][port],
          port));
    check(tx_late[tag].exists(2 * r), $sformatf(
          "%s ring %0d: tag %0d logged ERR_TX_LATE on S but not on P", label, r, tag));
    if (tx_late[tag].exists(2 * r) && tx_late[tag].exists(2 * r + 1)) tx_both++;
    else if (far_broken[r])
      fail($sformatf("%s ring %0d: tag %0d logged ERR_TX_LATE on one port in broken mode, expected both", label, r,
                     tag));
  end

  $display("%s ring %0d: %0d frames logged ERR_BUILD_LATE and %0d ERR_TX_LATE, %0d of them on both ports", label, r,
           build_late.size(), tx_late.size(), tx_both);

  // how many frames log which record: slots 1 to 3 of the step cycle, its
  // slot 0 and the kept frame when it was not launched
  tags = build_late.size() + tx_late.size();
  tx_tags = tx_late.size();
  dropped_low = c.kept_dropped ? 5 : 4;
  tx_low = (c.kept_dropped ? 1 : 0) + (c.slot0_built ? 1 : 0);
  tx_high = (c.kept_dropped ? 1 : 0) + 1;
  checks++;
  if (tags != dropped_low || tx_tags < tx_low || tx_tags > tx_high)
    fail($sformatf("%s ring %0d: records for %0d frames (%0d ERR_BUILD_LATE, %0d ERR_TX_LATE), expected %0d with %0d to %0d ERR_TX_LATE",
                   label, r, tags, build_late.size(), tx_tags, dropped_low, tx_low, tx_high));

  // slot 0 of the step cycle names both ports
  checks++;
  if (tx_tags == tx_high && tx_both == 0)
    fail($sformatf("%s ring %0d: no frame logged ERR_TX_LATE on both ports, as slot 0 of the step cycle must",
                   label, r));
endfunction

// counters and error log before the step, read 13 us into cycle n, when no
// cycle is about to complete
task automatic far_begin(bit [RINGS-1:0] rings, output far_case_t cases[RINGS]);
  longint boundary;
  boundary = grid_next_boundary(rings[0] ? 0 : 1, 45_000);
  wait_system(boundary + 13_000);
  drain_errors();
  logged_errors.delete();
  for (int unsigned r = 0; r < RINGS; r++) begin
    cases[r].boundary = boundary;
    if (!rings[r]) continue;
    reg_read(16'(RING_WINDOW * (r + 1) + R_NOT_LAUNCHED), cases[r].not_launched);
    reg_read(16'(RING_WINDOW * (r + 1) + R_FRAMES_LOST), cases[r].lost);
    reg_read(16'(RING_WINDOW * (r + 1) + R_DROPPED), cases[r].dropped);
    reg_read(16'(RING_WINDOW * (r + 1) + R_INPUT_SWAPS), cases[r].swaps);
    reg_read(16'(RING_WINDOW * (r + 1) + R_INPUT_CYCLE), cases[r].cycle);
  end
endtask

// one step at the given point of cycle n, then FarProgress cycles after the
// step cycle, judged on each ring given
task automatic far_case(string label, bit [RINGS-1:0] rings, longint phase, longint amount);
  far_case_t cases[RINGS];
  error_record_t records[$];
  far_begin(rings, cases);
  grid_step(cases[rings[0] ? 0 : 1].boundary + phase, amount);
  for (int unsigned r = 0; r < RINGS; r++) begin
    if (!rings[r]) continue;
    cases[r].step = grid_step_list[$];
    cases[r].outcome = far_rule(r, cases[r].boundary, cases[r].step);
    cases[r].number = far_number(r, cases[r]);
    cases[r].slot0_built = cases[r].step.from + grid_offset_before >= real'(cases[r].boundary + longint'(FarFast)
        - longint'(FarLead) + FarBuildBound + 20);

    // the step must fall after the build time of n + 1 and before the kept
    // frame reaches its MAC
    checks++;
    if (longint'(cases[r].step.from + grid_offset_before) < cases[r].boundary + longint'(FarFast)
        - longint'(FarLead) + 10 || longint'(cases[r].step.upto + grid_offset_before) + 50
        >= cases[r].boundary + FarOffsets[3] - 256)
      fail($sformatf("%s ring %0d: the step came %0.1f ns into the cycle, outside the case", label, r,
                     cases[r].step.from + grid_offset_before - real'(cases[r].boundary)));
    red_progress($sformatf("%s ring %0d: step of %0d ns %0d ns into cycle %0d, kept frame %s", label, r, amount,
                           phase, cases[r].number, cases[r].outcome == KEPT_LAUNCHED ? "must launch" :
                           cases[r].outcome == KEPT_DROPPED ? "must not launch" : "may launch"));
  end

  #(real'(FarProgress + 4) * real'(FarFast));
  drain_errors();
  records = logged_errors;
  logged_errors.delete();
  for (int unsigned r = 0; r < RINGS; r++) begin
    logic [31:0] not_launched;
    logic [31:0] lost;
    logic [31:0] dropped;
    logic [31:0] swaps;
    logic [31:0] cycle;
    logic [31:0] status;
    int unsigned expected_count;
    if (!rings[r]) begin
      foreach (records[i])
      if (records[i].port / 2 == r)
        fail($sformatf("%s: idle ring %0d logged code %02h", label, r, records[i].code));
      continue;
    end
    far_judge_launches(label, r, cases[r]);
    cases[r].kept_dropped = cases[r].outcome == KEPT_DROPPED;
    if (cases[r].outcome == KEPT_EITHER) begin
      cases[r].kept_dropped = 1'b1;
      foreach (far_launches[r][i])
      if (far_launches[r][i].at >= cases[r].step.from && far_launches[r][i].cycle == cases[r].number
          && far_launches[r][i].slot == 3)
        cases[r].kept_dropped = 1'b0;
    end
    far_judge_cycles(label, r, cases[r]);
    far_judge_records(label, r, cases[r], records);

    // counters and mode
    reg_read(16'(RING_WINDOW * (r + 1) + R_NOT_LAUNCHED), not_launched);
    reg_read(16'(RING_WINDOW * (r + 1) + R_FRAMES_LOST), lost);
    reg_read(16'(RING_WINDOW * (r + 1) + R_DROPPED), dropped);
    reg_read(16'(RING_WINDOW * (r + 1) + R_INPUT_SWAPS), swaps);
    reg_read(16'(RING_WINDOW * (r + 1) + R_INPUT_CYCLE), cycle);
    reg_read(16'(RING_WINDOW * (r + 1) + R_STATUS), status);
    expected_count = cases[r].kept_dropped ? 5 : 4;
    check(not_launched - cases[r].not_launched == expected_count, $sformatf(
          "%s ring %0d: RING_NOT_LAUNCHED rose by %0d, expected %0d", label, r,
          not_launched - cases[r].not_launched, expected_count));
    check(lost == cases[r].lost, $sformatf("%s ring %0d: RING_FRAMES_LOST rose by %0d", label, r,
                                           lost - cases[r].lost));
    check(dropped == cases[r].dropped, $sformatf("%s ring %0d: RING_DROPPED rose by %0d", label, r,
                                                 dropped - cases[r].dropped));
    check(swaps - cases[r].swaps == cycle - cases[r].cycle && cycle >= 32'(cases[r].number + 1 + longint'(FarProgress)),
          $sformatf("%s ring %0d: %0d swaps for input cycles %0d to %0d, expected up to %0d or later", label, r,
                    swaps - cases[r].swaps, cases[r].cycle, cycle, cases[r].number + 1 + longint'(FarProgress)));
    check(status[0] && status[2] == far_broken[r], $sformatf(
          "%s ring %0d: RING_STATUS %h after the step", label, r, status));
  end
endtask

function automatic void far_report(string label, bit [RINGS-1:0] rings);
  for (int unsigned r = 0; r < RINGS; r++) begin
    if (!rings[r]) continue;
    $display("%s ring %0d: %0d copies within %0.2f ns of their offsets, %0d cycles seen", label, r, grid_frames[r],
             grid_worst[r], far_visible[r].size());
    checks++;
    if (grid_frames[r] == 0) fail($sformatf("ring %0d launched no frame", r));
  end
endfunction

// a forward step of 1,007,589 ns 23 us into a cycle of ring 0
task automatic test_kept_far_forward();
  far_prepare(2'b01);
  far_case("far forward", 2'b01, 23_000, 1_007_589);
  far_report("kept_far_forward", 2'b01);
endtask

// Both rings on one grid. A forward step of 2^17 + 28 ns leaves the kept
// frame's launch 124.9 us behind the new time, the next 131.6 us behind,
// just past 2^17 ns, and steps of 0.2 ms and 5 ms leave it further. The
// step of 0.2 ms comes 950 ns after the build time of the step cycle, so
// its slot 0 may not be built.
task automatic test_kept_far_sweep();
  far_prepare(2'b11);
  far_case("forward 2^17 + 28 ns", 2'b11, 23_000, 131_100);
  far_case("forward past 2^17 ns", 2'b11, 23_000, 137_900);
  far_case("forward 0.2 ms", 2'b11, 22_200, 200_000);
  far_case("forward 5 ms", 2'b11, 24_500, 5_000_000);
  far_report("kept_far_sweep", 2'b11);
endtask

// A step back of 30 us keeps the frame 36.75 us ahead of the new time. A
// step back by a cycle plus 1,024 ns keeps none, so no kept frame of this
// table lies more than about 39 us ahead. It launches at its offset in the
// new time. Its first deadline falls due
// 31.75 us after the step, before that launch, so a new deadline is taken
// and the frame returns good, with no break event.
task automatic test_kept_far_back();
  far_prepare(2'b11);
  far_case("back 30 us", 2'b11, 22_500, -30_000);
  far_report("kept_far_back", 2'b11);
endtask

// Ring 0 broken between its two nodes, so that every frame is sent on both
// ports and the kept frame logs ERR_TX_LATE on each: a step of 2^17 + 28 ns,
// then that of top_kept_far_forward.
task automatic test_kept_far_broken();
  real limit;
  logic [31:0] status;
  far_prepare(2'b01);
  far_broken[0] = 1'b1;
  u_ring0.break_segment(1);
  red_progress("ring 0: break of segment 1");
  limit = $realtime + 300_000.0;
  status = '0;
  while (!status[2] && $realtime < limit) begin
    #2000.0;
    reg_read(16'(RING_WINDOW + R_STATUS), status);
  end
  check(status[2] === 1'b1, $sformatf("ring 0: RING_STATUS %h 300 us after the break", status));
  #(4.0 * real'(FarFast));
  far_case("broken forward 2^17 + 28 ns", 2'b01, 23_000, 131_100);
  far_case("broken far forward", 2'b01, 23_000, 1_007_589);
  far_report("kept_far_broken", 2'b01);
endtask

`BDC_TB_TEST("kept_far_forward", test_kept_far_forward())
`BDC_TB_TEST("kept_far_sweep", test_kept_far_sweep())
`BDC_TB_TEST("kept_far_broken", test_kept_far_broken())
`BDC_TB_TEST("kept_far_back", test_kept_far_back())
