// the acyclic gate and the transmit-reset cutoff after a step or load of the
// time, on one ring of three nodes with slots at 0, 3 and 5.5 us of a
// 31.25 us cycle, RING_LEAD 10 us and the time loaded to 3.5 s first

localparam int unsigned GateNodes = 3;
localparam int unsigned GateSlots = 3;
localparam int unsigned GateFast = 31_250;
localparam int unsigned GateLead = 10_000;
localparam int unsigned GateTimeout = 25_000;
localparam int unsigned GateGuard = 500;
localparam int unsigned GateGateTimeout = 45_000;
localparam longint GateOffsets[GateSlots] = '{0, 3_000, 5_500};
localparam int unsigned GateInLength[GateSlots] = '{2, 32, 48};
localparam int unsigned GateInOffset[GateSlots] = '{0, 64, 128};
localparam longint GateLoadAt = 64'd3_500_000_000;
localparam int unsigned GateWatchCycles = 6;

typedef struct {
  int unsigned     slot;
  int              side;
  longint unsigned cycle;
  longint          boundary;
  real             at;
} gate_launch_t;

typedef struct {
  grid_step_t      step;
  bit              load;
  longint unsigned number;
  longint          first_low;
  logic [31:0]     not_launched;
  logic [31:0]     lost;
  logic [31:0]     dropped;
  int unsigned     dropped_low;
  int unsigned     dropped_high;
} gate_case_t;

bit gate_on = 1'b0;
longint unsigned gate_base = 0;
gate_launch_t gate_launches[$];
bit gate_dma = 1'b0;

function automatic bit gate_word_good(logic [31:0] word);
  bdc_ref_status_t status;
  status = '{default: 0};
  status.returned_s = 1'b1;
  status.hop = GateNodes;
  return word == status_word(status);
endfunction

function automatic bit gate_word_dropped(logic [31:0] word);
  bdc_ref_status_t status;
  status = '{default: 0};
  status.not_launched = 1'b1;
  return word == status_word(status);
endfunction

// full cycle number from the header's low sixteen bits, nearest the last one
// seen; the grid index is no guide, because a far step moves it and the
// numbers count on
function automatic longint unsigned gate_number(logic [15:0] low);
  longint number;
  number = (longint'(gate_base) & ~longint'(16'hFFFF)) | longint'(low);
  if (number - longint'(gate_base) > 32768) number -= 65536;
  if (longint'(gate_base) - number > 32768) number += 65536;
  return longint'(number < 0 ? 0 : number);
endfunction

// boundary in system time of a launch of slot s, under the offset in force
// at it
function automatic longint gate_boundary(int unsigned s, real launch_at);
  real offset;
  real phase;
  longint fast;
  offset = clock_offset;
  if (grid_step_list.size() > 0 && launch_at < grid_step_list[$].from) offset = grid_offset_before;
  fast  = longint'(model.rings[0].fast_ns);
  phase = launch_at + offset - real'(model.rings[0].start_ns) - real'(GateOffsets[s]);
  return longint'(model.rings[0].start_ns) + longint'($floor(phase / real'(fast) + 0.5)) * fast;
endfunction

function automatic void gate_on_wire(int side, bdc_model_frame frame);
  real launch_at;
  real error;
  int slot;
  longint unsigned number;
  bdc_ref_frame expected;
  string difference;
  if (!gate_on) return;
  checks++;
  launch_at = frame.sfd_time - PREAMBLE_TIME;
  if (side == 1) begin
    fail($sformatf("ring 0 sent a frame on S at %0.1f ns in normal mode", launch_at));
    return;
  end
  if (!frame.fcs_ok) begin
    fail($sformatf("ring 0: frame with a bad FCS launched at %0.1f ns", launch_at));
    return;
  end
  if (!frame.cyclic()) begin
    fail($sformatf("ring 0 sent a frame that is not cyclic at %0.1f ns", launch_at));
    return;
  end
  slot = -1;
  for (int unsigned s = 0; s < GateSlots; s++) if (grid_slot_length[0][s] == frame.data.size()) slot = s;
  if (slot < 0) begin
    fail($sformatf("ring 0: frame of %0d bytes at %0.1f ns fits no slot", frame.data.size(), launch_at));
    return;
  end
  error = grid_launch_error(0, slot, launch_at);
  if (grid_abs(error) > grid_worst[0]) grid_worst[0] = grid_abs(error);
  grid_frames[0]++;
  if (grid_abs(error) > GridBound)
    fail($sformatf(
         "ring 0 slot %0d: launch at %0.1f ns is %0.1f ns from its offset in system time", slot, launch_at, error));
  number = gate_number(frame.cycle());
  gate_base = number;
  gate_launches.push_back('{slot: slot, side: side, cycle: number, boundary: gate_boundary(slot, launch_at),
                          at: launch_at});
  expected   = model.rings[0].build(model.rings[0].active, slot, number);
  difference = expected.compare(frame.data);
  if (difference != "") fail($sformatf("%s: %s", expected.describe(), difference));
endfunction

// Acyclic frames go to the DMA scoreboard with its own guard check off
// (ring_active stays clear), because that check takes every grid point as a
// launch, also those that a step passes over. The guard band is judged
// against the cyclic launches seen instead.
function automatic void gate_on_acyclic(int side, bdc_model_frame frame);
  foreach (dma_posts[i]) begin
    bdc_tb_dma_post post;
    byte unsigned   word;
    post = dma_posts[i];
    if (post.launched || !post.expect_launch || !post.completion_responded) continue;
    word = u_memory.peek(post.entry_address + 32);
    post.expect_launch = 1'b0;
    post.gate_timeout = word[3:1] == 3'd4 && word[7:4] == 4'd2;
  end
  dma_on_wire(0, side, frame);
endfunction

task automatic gate_consumers();
  fork
    forever begin
      bdc_model_frame frame;
      get_transmitted(0, 0, frame);
      if (gate_dma && frame.fcs_ok && !frame.cyclic()) gate_on_acyclic(0, frame);
      else gate_on_wire(0, frame);
    end
    forever begin
      bdc_model_frame frame;
      get_transmitted(0, 1, frame);
      gate_on_wire(1, frame);
    end
    forever begin
      bdc_model_frame frame;
      get_returned(0, 1, frame);
      if (!frame.cyclic() && gate_dma) dma_on_return(0, frame);
    end
    grid_status_watch(0);
  join_none
endtask

// ring 0 of three nodes, the time loaded to 3.5 s, RING_START 36 us ahead
task automatic gate_setup(bit with_dma);
  bdc_model_random random;
  reset_all();
  build_ring(0, GateNodes, 16);
  if (with_dma) dma_hooks_install();
  wait_ready();
  reg_write(16'h0110, GateLoadAt[31:0]);
  reg_write(16'h0114, GateLoadAt[63:32]);
  reg_write(16'h0120, 32'h1);
  sync_registers();
  calibrate_time();
  check(system_now() >= GateLoadAt && system_now() < GateLoadAt + 10_000, $sformatf(
        "time %0d ns after a load of %0d ns", system_now(), GateLoadAt));

  set_ring(0, GateFast, 1, GateLead, GateTimeout);
  ring_write(0, R_GUARD, GateGuard);
  set_desc(0, 0, CMD_BC_RD, 32'h0008_0000, GateNodes, 0, 0, GateInOffset[0], GateInLength[0]);
  set_desc(0, 1, CMD_LOG_RD, 32'h0001_0000, 2, 0, 0, GateInOffset[1], GateInLength[1]);
  set_desc(0, 2, CMD_LOG_RD, 32'h0001_0000, 3, 0, 0, GateInOffset[2], GateInLength[2]);
  for (int unsigned s = 0; s < GateSlots; s++) set_slot(0, s, GateOffsets[s], s, 1);
  commit_table(0, 1'b0);
  grid_slots[0] = GateSlots;
  for (int unsigned s = 0; s < GateSlots; s++) begin
    bdc_ref_frame frame;
    grid_slot_offset[0][s] = longint'(GateOffsets[s]);
    frame = model.rings[0].build(model.rings[0].active, s, 0);
    grid_slot_length[0][s] = frame.data.size();
  end
  check(
      grid_slot_length[0][0] != grid_slot_length[0][1] && grid_slot_length[0][1] != grid_slot_length[0][2]
        && grid_slot_length[0][0] != grid_slot_length[0][2],
      "slot frames of equal length");

  if (with_dma) begin
    dma_memory_setup(100, 100, 2, 6, 2, 6);
    dma_monitor_on = 1'b1;
    dma_setup(4, 1'b0, GateGateTimeout);
    gate_dma = 1'b1;
  end
  grid_worst[0]  = 0.0;
  grid_frames[0] = 0;
  grid_visible[0].delete();
  start_ring(0, 36_000);
  gate_on = 1'b1;
  grid_on[0] = 1'b1;
  gate_consumers();
  wait_system(model.rings[0].boundary(8));
endtask

// A load, timed like grid_step. The command is applied between the write's
// address handshake and its response, so the amount is read back from a
// fresh snapshot and the first value of the new time lies in that window.
task automatic gate_load(longint at_ns, longint amount);
  grid_step_t entry;
  longint value;
  real offset_before;
  value = at_ns + amount;
  reg_write(16'h0110, value[31:0]);
  reg_write(16'h0114, value[63:32]);
  sync_registers();
  grid_command_address = 16'h0120;
  wait_system(at_ns);
  entry.from = $realtime;
  reg_write(16'h0120, 32'h1);
  sync_registers();
  entry.from = grid_command_aw > entry.from ? grid_command_aw : entry.from;
  entry.upto = grid_command_b;
  offset_before = clock_offset;
  #2000.0;
  calibrate_time();
  entry.amount = longint'(clock_offset - offset_before);
  grid_offset_before = offset_before;
  grid_step_list.push_back(entry);
  grid_steps_done++;
  check(clock_offset >= real'(value) - entry.upto - 3.0 && clock_offset <= real'(value) - entry.from + 3.0, $sformatf(
        "time after a load of %0d ns is off by %0.1f ns from the load window",
        value,
        clock_offset - (real'(value) - entry.from)
        ));
endtask

// counters before a case, and its command at the given system time
task automatic gate_counters(ref gate_case_t c);
  reg_read(16'(RING_WINDOW + R_NOT_LAUNCHED), c.not_launched);
  reg_read(16'(RING_WINDOW + R_FRAMES_LOST), c.lost);
  reg_read(16'(RING_WINDOW + R_DROPPED), c.dropped);
endtask

task automatic gate_command(bit load, longint at_ns, longint amount, ref gate_case_t c);
  c.load = load;
  checks++;
  if (at_ns + amount < longint'(model.rings[0].start_ns) + 2 * longint'(GateFast))
    fail($sformatf(
         "a command of %0d ns at %0d ns leaves the time before RING_START %0d", amount, at_ns, model.rings[0].start_ns
         ));
  if (load) gate_load(at_ns, amount);
  else grid_step(at_ns, amount);
  c.step   = grid_step_list[$];
  c.number = 0;
  foreach (gate_launches[i])
    if (gate_launches[i].slot == 0 && gate_launches[i].at < c.step.from) c.number = gate_launches[i].cycle;
  c.first_low = longint'(c.step.from + clock_offset);
endtask

// Launches after the command ("Interface", Ring settings and status): none
// before the first boundary whose build time lies at least 1,024 ns after
// the first value of the new time (or 16 ns more), that boundary numbered
// one above the step cycle, and every slot of every boundary from it until
// now launched once, in the new time. Nothing here is handed to the MAC
// within 256 ns of a command, so no frame of the step cycle launches after
// it.
function automatic void gate_judge_launches(string label, gate_case_t c, output real first_at);
  longint start;
  longint fast;
  longint lead;
  longint earliest;
  longint latest;
  longint first_boundary;
  longint last_boundary;
  int unsigned seen[longint][int unsigned];
  int unsigned misnumbered;
  start = longint'(model.rings[0].start_ns);
  fast = longint'(model.rings[0].fast_ns);
  lead = longint'(model.rings[0].lead_ns);
  earliest = longint'(c.step.from + clock_offset) + 1_024 + lead - start;
  latest = longint'(c.step.upto + clock_offset) + 1_040 + lead - start;
  earliest = start + ((earliest + fast - 1) / fast) * fast;
  latest = start + ((latest + fast - 1) / fast) * fast;
  first_at = -1.0;
  first_boundary = -1;
  misnumbered = 0;
  foreach (gate_launches[i]) begin
    gate_launch_t entry;
    entry = gate_launches[i];
    if (entry.at < c.step.from) continue;
    if (first_boundary < 0) begin
      checks++;
      if (entry.slot != 0 || (entry.boundary != earliest && entry.boundary != latest)) begin
        fail($sformatf(
             "%s: first launch after the command is slot %0d of boundary %0d at %0.1f ns, %0.1f ns after it; slot 0 of boundary %0d expected, %0d ns after the command",
             label,
             entry.slot,
             entry.boundary,
             entry.at,
             entry.at - c.step.from,
             earliest,
             earliest - longint'(c.step.from + clock_offset)
             ));
      end
      first_boundary = entry.boundary;
      first_at = entry.at;
      check(entry.cycle == c.number + 1, $sformatf(
            "%s: first cycle after the command is %0d, expected %0d", label, entry.cycle, c.number + 1));
    end
    checks++;
    if (entry.boundary < first_boundary) begin
      fail($sformatf(
           "%s: slot %0d of boundary %0d launched at %0.1f ns, before the first boundary %0d",
           label,
           entry.slot,
           entry.boundary,
           entry.at,
           first_boundary
           ));
      continue;
    end
    if (entry.cycle != c.number + 1 + longint'((entry.boundary - first_boundary) / fast)) begin
      if (misnumbered == 0)
        fail($sformatf(
             "%s: slot %0d of boundary %0d carries cycle %0d, expected %0d",
             label,
             entry.slot,
             entry.boundary,
             entry.cycle,
             c.number + 1 + longint'((entry.boundary - first_boundary) / fast)
             ));
      misnumbered++;
    end
    if (seen.exists(entry.boundary) && seen[entry.boundary].exists(entry.slot)) seen[entry.boundary][entry.slot]++;
    else seen[entry.boundary][entry.slot] = 1;
  end
  checks++;
  if (first_boundary < 0) begin
    fail($sformatf(
         "%s: no cyclic frame launched in the %0.1f us after the command, first boundary %0d expected %0d ns after it",
         label,
         ($realtime - c.step.from) / 1000.0,
         earliest,
         earliest - longint'(c.step.from + clock_offset)
         ));
    return;
  end
  if (misnumbered > 1)
    $display("%s: %0d frames after the command carry a cycle number off the count", label, misnumbered);
  $display("%s: first launch after the command %0.1f ns after it, at boundary %0d", label, first_at - c.step.from,
           first_boundary);

  // every slot of the boundaries whose last frame has surely completed
  last_boundary = first_boundary;
  while (last_boundary + fast + GateOffsets[GateSlots-1] + 3_000 < system_now()) last_boundary += fast;
  for (longint b = first_boundary; b <= last_boundary; b += fast) begin
    for (int unsigned s = 0; s < GateSlots; s++) begin
      int unsigned count;
      count = seen.exists(b) && seen[b].exists(s) ? seen[b][s] : 0;
      check(count == 1, $sformatf(
            "%s: slot %0d of boundary %0d (cycle %0d) launched %0d times",
            label,
            s,
            b,
            c.number + 1 + longint'((b - first_boundary) / fast),
            count
            ));
    end
  end
  check(last_boundary - first_boundary >= 3 * fast, $sformatf(
        "%s: only %0d whole cycles after the first boundary", label, (last_boundary - first_boundary) / fast + 1));
endfunction

// counters after a case: RING_NOT_LAUNCHED by the frames that may be not
// launched, and no frame lost or copy dropped
task automatic gate_judge_counters(string label, gate_case_t c);
  logic [31:0] not_launched;
  logic [31:0] lost;
  logic [31:0] dropped;
  reg_read(16'(RING_WINDOW + R_NOT_LAUNCHED), not_launched);
  reg_read(16'(RING_WINDOW + R_FRAMES_LOST), lost);
  reg_read(16'(RING_WINDOW + R_DROPPED), dropped);
  check(not_launched - c.not_launched >= c.dropped_low && not_launched - c.not_launched <= c.dropped_high, $sformatf(
        "%s: RING_NOT_LAUNCHED rose by %0d, expected %0d to %0d",
        label,
        not_launched - c.not_launched,
        c.dropped_low,
        c.dropped_high
        ));
  check(lost == c.lost, $sformatf("%s: RING_FRAMES_LOST rose by %0d", label, lost - c.lost));
  check(dropped == c.dropped, $sformatf("%s: RING_DROPPED rose by %0d", label, dropped - c.dropped));
endtask

// every cycle that became visible from the command on: good, or for a frame
// given in the list of cycle and slot, NOT_LAUNCHED with kind 1 and either
// with kind 2
function automatic void gate_judge_cycles(string label, gate_case_t c, int kinds[longint unsigned][int unsigned]);
  int unsigned count;
  bit wrong;
  count = 0;
  foreach (grid_visible[0][i]) begin
    grid_visible_t entry;
    entry = grid_visible[0][i];
    if (entry.seen_at < c.step.from) continue;
    count++;
    wrong = 1'b0;
    for (int unsigned s = 0; s < GateSlots; s++) begin
      int kind;
      logic [31:0] word;
      kind = kinds.exists(entry.cycle) && kinds[entry.cycle].exists(s) ? kinds[entry.cycle][s] : 0;
      word = entry.words[s];
      checks++;
      if ((kind == 0 && !gate_word_good(
              word
          )) || (kind == 1 && !gate_word_dropped(
              word
          )) || (kind == 2 && !gate_word_good(
              word
          ) && !gate_word_dropped(
              word
          )))
        wrong = 1'b1;
    end
    if (wrong)
      fail($sformatf(
           "%s: cycle %0d reads %h %h %h, expected %s",
           label,
           entry.cycle,
           entry.words[0],
           entry.words[1],
           entry.words[2],
           kinds.exists(
               entry.cycle
           ) ? "as the transmit reset allows" : "every frame good"
           ));
  end
  check(count >= 3, $sformatf("%s: %0d cycles became visible after the command", label, count));
endfunction

// DMA frames of one group: each launched within the bound of its posting,
// its frame and guard band ending at or before the next cyclic launch seen
// on P ("Interface", Meeting points), and completed as returned
function automatic void gate_judge_dma(string label, bdc_tb_dma_post posts[$], real bound);
  foreach (posts[k]) begin
    bdc_tb_dma_post post;
    real next;
    real room;
    byte unsigned word;
    post = posts[k];
    checks++;
    if (!post.launched) begin
      fail($sformatf(
           "%s: DMA descriptor %0d posted at %0.1f ns was not sent (%0.1f us later)%s",
           label,
           post.index,
           post.posted_at,
           ($realtime - post.posted_at) / 1000.0,
           post.completion_responded ? "" : " and has no completion"
           ));
    end else begin
      $display("%s: DMA descriptor %0d sent %0.1f ns after its posting", label, post.index,
               post.launch_at - post.posted_at);
      if (post.launch_at - post.posted_at > bound)
        fail($sformatf(
             "%s: DMA descriptor %0d sent %0.1f ns after its posting, more than %0.0f ns",
             label,
             post.index,
             post.launch_at - post.posted_at,
             bound
             ));
      next = -1.0;
      foreach (gate_launches[i]) begin
        if (gate_launches[i].side != 0 || gate_launches[i].at < post.launch_at - 8.0) continue;
        if (next < 0.0 || gate_launches[i].at < next) next = gate_launches[i].at;
      end
      checks++;
      if (next < 0.0) begin
        fail($sformatf("%s: no cyclic launch seen after DMA descriptor %0d", label, post.index));
      end else begin
        room = next - (post.launch_at + real'(post.wire_time()) + real'(model.rings[0].guard_ns));
        if (room < -8.0)
          fail($sformatf(
               "%s: DMA descriptor %0d at %0.1f ns ends %0.1f ns inside the guard band before the cyclic launch at %0.1f ns",
               label,
               post.index,
               post.launch_at,
               -room,
               next
               ));
      end
    end
    checks++;
    if (!post.completion_responded) begin
      if (post.launched) fail($sformatf("%s: DMA descriptor %0d has no completion", label, post.index));
      continue;
    end
    word = u_memory.peek(post.entry_address + 32);
    if (word[3:1] != 3'd1)
      fail($sformatf(
           "%s: DMA descriptor %0d completed with result %0d detail %0d, RETURNED expected%s",
           label,
           post.index,
           word[3:1],
           word[7:4],
           word[3:1] == 3'd4 && word[7:4] == 4'd2 ? " (GATE_TIMEOUT)" : ""
           ));
    if (post.launched) dma_check_memory(post);
  end
endfunction

// completed frames handed to the model's DMA; the error records they raise
// are not compared, because the steps log records of their own
function automatic void gate_dma_settle();
  bit done_cause;
  bit error_cause;
  done_cause  = 1'b0;
  error_cause = 1'b0;
  dma_account(done_cause, error_cause);
endfunction

// a group of short DMA frames posted at once
function automatic void gate_post(bdc_model_random random, int unsigned count, ref bdc_tb_dma_post posts[$]);
  posts = {};
  for (int unsigned k = 0; k < count; k++) begin
    bdc_tb_dma_post post;
    post = dma_make(random, 0, dma_area_exact(random, 40 + 8 * k));
    dma_post(post);
    posts.push_back(post);
  end
endfunction

// one step or load 10 us into a cycle, between its last launch and the
// next build time, then six DMA frames from 3 us after it
task automatic gate_dma_case(string label, bdc_model_random random, bit load, longint amount);
  int unsigned failures_before;
  gate_case_t c;
  bdc_tb_dma_post posts[$];
  real first_at;
  int kinds[longint unsigned][int unsigned];
  longint boundary;
  failures_before = log.failure_count;
  boundary = grid_next_boundary(0, 45_000);
  gate_counters(c);
  gate_command(load, boundary + 10_000, amount, c);
  c.dropped_low  = 0;
  c.dropped_high = 0;
  red_progress($sformatf("%s: %s of %0d ns at %0.1f ns", label, load ? "load" : "step", c.step.amount, c.step.from));
  if ($realtime < c.step.from + 3_000.0) #(c.step.from + 3_000.0 - $realtime);
  gate_post(random, 6, posts);
  sync_registers();
  #(real'(GateWatchCycles) * real'(GateFast));
  gate_judge_launches(label, c, first_at);
  gate_judge_dma(label, posts, real'(GateFast));
  gate_judge_cycles(label, c, kinds);
  gate_judge_counters(label, c);
  gate_dma_settle();
  $display("%s: %0d failures in this case", label, log.failure_count - failures_before);
endtask

// DMA frames after steps back of 73,860 ns and 150 us, a forward step of
// 3 s and a load back by 3 s, which leaves the time after RING_START
task automatic test_step_back_gate();
  bdc_model_random random;
  bdc_tb_dma_post posts[$];
  longint boundary;
  random = new(run_seed, 3500);
  gate_setup(1'b1);

  // before any step
  boundary = grid_next_boundary(0, 20_000);
  wait_system(boundary + 7_000);
  gate_post(random, 4, posts);
  sync_registers();
  #40_000.0;
  gate_judge_dma("before the step", posts, 13_000.0);
  gate_dma_settle();

  gate_dma_case("step back 73,860 ns", random, 1'b0, -73_860);
  gate_dma_case("step back 150 us", random, 1'b0, -150_000);
  gate_dma_case("step forward 3 s", random, 1'b0, 64'sd3_000_000_000);
  gate_dma_case("load back by 3 s", random, 1'b1, -64'sd3_000_000_000);

  gate_on = 1'b0;
  grid_on[0] = 1'b0;
  gate_dma = 1'b0;
  check(u_memory.errors == 0, $sformatf("%0d protocol errors at the DMA port", u_memory.errors));
  $display("step_back_gate: %0d copies within %0.2f ns of their offsets, %0d acyclic frames sent and %0d returned",
           grid_frames[0], grid_worst[0], dma_launched[0], dma_returned[0]);
  check(grid_frames[0] > 0, "ring 0 launched no frame");
endtask

// Which frames requested before the step a transmit reset may leave not
// launched ("Interface", Transmit reset), judged in the time before the
// step: kind 1 not launched, 2 either. The steps here keep no frame of an
// earlier cycle, so a frame whose launch time had not come at the step is
// not launched either, and one within 256 ns of it may go either way.
function automatic void gate_reset_kinds(real reset_at, real release_at, grid_step_t step,
                                         ref int kinds[longint unsigned][int unsigned], output int unsigned low,
                                         output int unsigned high);
  longint fast;
  longint last_boundary;
  longint unsigned last_number;
  low = 0;
  high = 0;
  fast = longint'(model.rings[0].fast_ns);
  last_boundary = -1;
  last_number = 0;
  foreach (gate_launches[i]) begin
    if (gate_launches[i].at >= step.from) continue;
    last_boundary = gate_launches[i].boundary;
    last_number   = gate_launches[i].cycle;
  end
  if (last_boundary < 0) return;
  for (longint b = last_boundary - 2 * fast; b <= last_boundary + 2 * fast; b += fast) begin
    longint unsigned n;
    n = longint'(last_number) + (b - last_boundary) / fast;
    for (int unsigned s = 0; s < GateSlots; s++) begin
      real launch;
      real lead_point;
      int  kind;
      launch = real'(b + GateOffsets[s]) - grid_offset_before;
      lead_point = launch - real'(model.rings[0].lead_ns);
      if (lead_point >= step.from) continue;
      kind = 0;
      if (launch >= step.upto + 256.0) kind = 1;
      else if (launch >= step.from) kind = 2;
      if (launch >= reset_at && lead_point < reset_at) kind = 1;
      else if (launch < reset_at && launch + real'(wire_ns(grid_slot_length[0][s])) > reset_at && kind == 0) kind = 2;
      if (lead_point >= reset_at && lead_point <= release_at) kind = 1;
      else if (lead_point > release_at && lead_point < release_at + 2_048.0 && kind == 0) kind = 2;
      if (kind == 0) continue;
      kinds[n][s] = kind;
      if (kind == 1) low++;
      high++;
    end
  end
endfunction

// A transmit reset 3 us after the last launch of a cycle, then a step back
// after TX_READY. The cycles after the step launch on the grid of the new
// time from its first boundary, about a cycle after the step.
task automatic gate_reset_case(string label, real low_ns, longint amount, real after_ready_ns);
  int unsigned failures_before;
  gate_case_t c;
  longint boundary;
  real reset_at;
  real release_at;
  real ready_at;
  real first_at;
  logic [31:0] status;
  int kinds[longint unsigned][int unsigned];
  int unsigned low;
  int unsigned high;
  failures_before = log.failure_count;
  boundary = grid_next_boundary(0, 45_000);
  gate_counters(c);
  wait_system(boundary + GateOffsets[GateSlots-1] + 3_000);
  reset_at = $realtime;
  u_ring0.u_phy_p.note_tx_reset($realtime);
  u_ring0.u_phy_s.note_tx_reset($realtime);
  u_ring1.u_phy_p.note_tx_reset($realtime);
  u_ring1.u_phy_s.note_tx_reset($realtime);
  gmii_tx_rst_n = 1'b0;
  #(low_ns);
  gmii_tx_rst_n = 1'b1;
  release_at = $realtime;

  // TX_READY, polled from the release
  ready_at = -1.0;
  while (ready_at < 0.0 && $realtime < release_at + 4_000.0) begin
    reg_read(16'h0014, status);
    if (status[8] === 1'b1) ready_at = $realtime;
  end
  if ($realtime < release_at + 2_100.0) #(release_at + 2_100.0 - $realtime);
  reg_read(16'h0014, status);
  check(status[8] === 1'b1, $sformatf("%s: TX_READY clear 2.1 us after the transmit reset", label));
  if (ready_at < 0.0) ready_at = $realtime;
  $display("%s: TX_READY seen %0.1f ns after the release", label, ready_at - release_at);

  if (ready_at + after_ready_ns > $realtime) #(ready_at + after_ready_ns - $realtime);
  gate_command(1'b0, system_now(), amount, c);
  gate_reset_kinds(reset_at, release_at, c.step, kinds, low, high);
  c.dropped_low  = low;
  c.dropped_high = high;
  red_progress($sformatf(
               "%s: reset of %0.0f ns, step of %0d ns %0.1f ns after the assertion, %0d to %0d frames may be not launched",
               label,
               low_ns,
               amount,
               c.step.from - reset_at,
               low,
               high
               ));
  #(real'(GateWatchCycles) * real'(GateFast));
  gate_judge_launches(label, c, first_at);
  checks++;
  if (first_at >= 0.0 && first_at - c.step.from > real'(GateFast + GateLead + 1_040) + GridBound)
    fail($sformatf(
         "%s: first whole cycle of the new grid launched %0.1f ns after the step", label, first_at - c.step.from));
  gate_judge_cycles(label, c, kinds);
  gate_judge_counters(label, c);
  $display("%s: %0d failures in this case", label, log.failure_count - failures_before);
endtask

// transmit resets of 0.5 to 2 us, each followed by a step back of 60 to
// 150 us 1.5 to 5 us after TX_READY
task automatic test_tx_reset_step_back();
  gate_setup(1'b0);
  gate_reset_case("reset 500 ns, step -76,533 ns", 500.0, -76_533, 1_500.0);
  gate_reset_case("reset 2 us, step -76,533 ns", 2_000.0, -76_533, 5_000.0);
  gate_reset_case("reset 1 us, step -60,000 ns", 1_000.0, -60_000, 3_000.0);
  gate_reset_case("reset 1.5 us, step -150,000 ns", 1_500.0, -150_000, 2_000.0);
  gate_on = 1'b0;
  grid_on[0] = 1'b0;
  $display("tx_reset_step_back: %0d copies within %0.2f ns of their offsets, %0d cycles seen", grid_frames[0],
           grid_worst[0], grid_visible[0].size());
  check(grid_frames[0] > 0, "ring 0 launched no frame");
endtask

`BDC_TB_TEST("step_back_gate", test_step_back_gate())
`BDC_TB_TEST("tx_reset_step_back", test_tx_reset_step_back())
