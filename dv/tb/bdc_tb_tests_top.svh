// DMA frames in broken mode, healing into reversed mode and back, and a core
// reset in the middle of a healing, each on top of the redundancy scoreboard

localparam logic [15:0] R_RED_CMD = 16'h094;

// frames that the redundancy scoreboard leaves to others: DMA copies here,
// DC engine frames counted only
bit          top_dma_frames = 1'b0;
int unsigned top_engine_frames[RINGS];

// after a core reset the old frames still on the wire are dropped, and
// nothing may start until the ring is enabled again
bit          top_quiet[RINGS];
real         top_reset_at = -1.0;
int unsigned top_after_reset[RINGS];

// held P returns while the return to P is ordered, until t1 is known
bit          top_hold_p = 1'b0;
real         top_return_ordered = -1.0;
longint      top_t1 = -1;
real         top_delta_ns = 0.0;
int unsigned top_overtaken = 0;

// the last return at the pins before t1 of a HOLD write that a node took
// (CFG_WR of DC_CONTROL with HOLD set and a WKC of 1), by node selector:
// SFD and last byte
bit          top_hold_writes_watch = 1'b0;
real         top_hold_write_sfd[int];
real         top_hold_write_end[int];

function automatic void top_note_hold_writes(bdc_model_frame frame);
  if (!top_hold_writes_watch || top_t1 >= 0 || !frame.fcs_ok || frame.is_cut()) return;
  for (int k = 0; frame.datagram_offset(k) >= 0; k++) begin
    int offset;
    logic [31:0] address;
    bytes_t outputs;
    byte unsigned control;
    offset = frame.datagram_offset(k);
    address = frame.get32(offset + 2);
    if (frame.data[offset] != 8'(CMD_CFG_WR) || address[31:16] != 16'(NODE_DC_CONTROL)) continue;
    outputs = frame.output_data(k);
    if (outputs.size() == 0) continue;
    control = outputs[0];
    if (!control[0] || frame.wkc(k) != 16'd1) continue;
    top_hold_write_sfd[int'(address[15:0])] = frame.sfd_time;
    top_hold_write_end[int'(address[15:0])] = frame.sfd_time + GMII_PERIOD * real'(frame.wire_bytes());
  end
endfunction

function automatic void top_expect_overtaken(int unsigned r, bdc_ref_copies record);
  if (top_t1 < 0 || !record.frame.retired || !record.sent[1] || record.sent[0]) return;
  if (record.frame.launch_ns >= top_t1 || real'(record.frame.launch_ns) < real'(top_t1) - top_delta_ns) return;
  if (record.frame.status.lost || record.frame.status.not_launched) return;
  record.frame.status.overtaken = 1'b1;
  top_overtaken++;
endfunction

task automatic top_wire(int unsigned r, int side);
  forever begin
    bdc_model_frame frame;
    get_transmitted(r, side, frame);
    if (top_quiet[r]) begin
      if (frame.sfd_time > top_reset_at + 1_000.0) begin
        top_after_reset[r]++;
        fail($sformatf("ring %0d side %0d: a frame of %0d bytes sent at %0.1f ns, after the core reset and before the ring was enabled",
                       r, side, frame.data.size(), frame.sfd_time));
      end
      continue;
    end
    if (frame.data.size() > DG_AREA_OFFSET && !frame.cyclic() && !frame.forwarded()) begin
      if (top_dma_frames) top_dma_on_wire(r, side, frame);
      else top_engine_frames[r]++;
      continue;
    end
    red_on_wire(r, side, frame);

    // the first copy on P after the return was ordered gives t1
    if (side == 0 && top_return_ordered >= 0.0 && top_t1 < 0 && frame.cyclic()) begin
      longint launch;
      launch = longint'(frame.sfd_time - PREAMBLE_TIME + clock_offset);
      top_t1 = model.rings[r].boundary(cycle_at(r, frame.sfd_time - PREAMBLE_TIME + 100.0));
      $display("ring %0d: first launch on P after the return was ordered at %0d ns, t1 %0d ns", r, launch, top_t1);
    end
  end
endtask

task automatic top_return(int unsigned r, int side);
  forever begin
    bdc_model_frame frame;
    logic [9:0] tag;
    logic [3:0] gen;
    get_returned(r, side, frame);
    if (top_quiet[r]) continue;
    if (frame.data.size() > DG_AREA_OFFSET && !frame.cyclic() && !frame.forwarded()) begin
      if (top_dma_frames) top_dma_on_return(r, side, frame);
      else top_note_hold_writes(frame);
      continue;
    end
    // A copy launched within delta before t1 returns after t1 is on the
    // wire, so one that is still waiting for t1 delta plus 8 us after its
    // launch was launched before the window.
    if (frame.data.size() > DG_AREA_OFFSET) begin
      get_tag(frame.data, tag, gen);
      if (side == 0 && top_hold_p && red_records[r].exists(red_key(gen, tag))) begin
        real launched;
        launched = sim_of(red_records[r][red_key(gen, tag)].frame.launch_ns);
        while (top_t1 < 0 && $realtime < launched + top_delta_ns + 8_000.0) #200.0;
      end
    end
    red_on_return(r, side, frame);
    if (frame.data.size() <= DG_AREA_OFFSET) continue;
    if (red_records[r].exists(red_key(gen, tag))) top_expect_overtaken(r, red_records[r][red_key(gen, tag)]);
  end
endtask

// the redundancy scoreboard with the other frames split off
task automatic top_scoreboard(int unsigned r, longint unsigned last_cycle, int unsigned image_span);
  ring_active[r] = 1'b1;
  predict_next[r] = model.rings[r].first_cycle;
  predict_last[r] = last_cycle;
  complete_next[r] = model.rings[r].first_cycle;
  red_steps[r].push_back('{0.0, EXPECT_NORMAL});
  fork
    predictor(r);
    red_retirer(r);
    red_watcher(r);
  join_none
  if (image_span > 0) begin
    fork
      red_image_reader(r, image_span);
      red_image_checker(r, image_span);
    join_none
  end
endtask

task automatic top_consumers(int unsigned r);
  fork
    top_wire(r, 0);
    top_wire(r, 1);
    top_return(r, 0);
    top_return(r, 1);
  join_none
endtask

// ring r stops two cycles from now and drains
task automatic top_stop(int unsigned r);
  longint unsigned last;
  longint launch[$];
  int unsigned length[$];
  longint latest;
  longint disable_at;
  last = cycle_at(r, $realtime) + 2;
  predict_last[r] = last;

  // A disable drops every build request not yet made, so it waits for the
  // last slot of cycle last, which can lie past the usual 1.5 us margin.
  model.rings[r].slow_cycle_launches(model.rings[r].active, launch, length);
  latest = 0;
  foreach (launch[i]) if (launch[i] % longint'(model.rings[r].fast_ns) > latest)
    latest = launch[i] % longint'(model.rings[r].fast_ns);
  disable_at = model.rings[r].swap_point(last + 1) - 1_500;
  if (model.rings[r].swap_point(last) + latest + 250 > disable_at)
    disable_at = model.rings[r].swap_point(last) + latest + 250;
  wait_system(disable_at);
  ring_write(r, R_CTRL, 32'h0);
  sync_registers();
  for (int unsigned waited = 0; waited < 600 && complete_next[r] <= last; waited++) #2000.0;
  #20000.0;
  if (complete_next[r] <= last)
    fail($sformatf("ring %0d: model completed cycles up to %0d of %0d", r, complete_next[r] - 1, last));
  ring_active[r] = 1'b0;
endtask

// one ring measured by the DC engine, with the same settings as the break
// tests; START is refused until the ring runs, so it waits for the first cycle
task automatic top_measure(int unsigned r, real limit_ns = 30.0e6, logic [2:0] log2_rounds = 3'd0);
  logic [31:0] status;
  wait_system(model.rings[r].boundary(model.rings[r].first_cycle) + 2_000);
  guarded_write(16'(RING_WINDOW * (r + 1) + 16'h0C8), {24'h0000_18, 5'd0, log2_rounds}, 4'hF, RESP_OKAY);
  guarded_write(16'(RING_WINDOW * (r + 1) + 16'h0C0), 32'h0101_0001, 4'hF, RESP_OKAY);
  guarded_write(16'(RING_WINDOW * (r + 1) + 16'h0C4), 32'h0000_0001, 4'hF, RESP_OKAY);
  status = '0;
  for (real waited = 0.0; waited < limit_ns && status[17:16] == 2'b00; waited += 50_000.0) begin
    #50_000.0;
    reg_read(16'(RING_WINDOW * (r + 1) + 16'h0CC), status);
    if (status[2:0] == 3'd0) end_test($sformatf("ring %0d: no measurement started (DC_STATUS %h)", r, status));
  end
  if (status[16] !== 1'b1) end_test($sformatf("ring %0d: measurement ended with DC_STATUS %h", r, status));
  $display("ring %0d: measured, DC_STATUS %h at %0d ns", r, status, system_now());
endtask

task automatic top_red_read(int unsigned r, logic [15:0] offset, output logic [31:0] value);
  reg_read(16'(RING_WINDOW * (r + 1) + offset), value);
endtask

// DMA frames in broken mode

// copies of each descriptor's frame, by side
bdc_model_frame top_copy       [longint unsigned][2];
real            top_copy_end   [longint unsigned][2];
bit             top_copy_sent  [longint unsigned][2];
int unsigned    top_dma_whole = 0;
int unsigned    top_dma_merged = 0;

function automatic void top_dma_on_wire(int unsigned r, int side, bdc_model_frame frame);
  bdc_tb_dma_post post;
  string difference;
  longint start;
  logic [9:0] tag;
  logic [3:0] gen;
  checks++;
  start = longint'(frame.sfd_time - PREAMBLE_TIME + clock_offset);
  post = null;
  foreach (dma_posts[i]) begin
    if (dma_posts[i].ring == r && dma_posts[i].expect_launch && !top_copy_sent[dma_posts[i].serial][side]) begin
      post = dma_posts[i];
      break;
    end
  end
  if (post == null) begin
    fail($sformatf("ring %0d side %0d: acyclic frame of %0d bytes at %0d ns matches no posted descriptor", r, side,
                   frame.data.size(), start));
    return;
  end
  post.expected = post.frame(model.rings[r], post.area);
  post.expected.data[TAG_OFFSET+1][6] = side[0];
  difference = post.expected.compare(frame.data);
  if (difference != "") fail($sformatf("descriptor %0d (ring %0d) side %0d: %s", post.index, r, side, difference));
  top_copy_sent[post.serial][side] = 1'b1;
  get_tag(frame.data, tag, gen);
  if (post.launched) begin
    check(tag == post.tag && gen == post.gen, $sformatf("descriptor %0d: copies with tags %0d/%0d and %0d/%0d",
                                                        post.index, post.tag, post.gen, tag, gen));
  end else begin
    post.tag = tag;
    post.gen = gen;
    dma_launched[r]++;
  end
  post.launched = 1'b1;
  post.broken = 1'b1;
  if (side == 0 || !top_copy_sent[post.serial][0]) begin
    post.launch_at = frame.sfd_time - PREAMBLE_TIME;
    post.egress_ns = longint'(frame.sfd_time + clock_offset)
        + 64'(model.value[16'(32'h040 + 8 * (2 * r + side))][23:8]);
  end

  // mailbox frames of a ring one at a time
  if (post.mailbox && !(top_copy_sent[post.serial][0] && top_copy_sent[post.serial][1])) begin
    foreach (dma_posts[i]) begin
      bdc_tb_dma_post other;
      other = dma_posts[i];
      if (other.serial >= post.serial || other.ring != r || !other.mailbox || !other.launched) continue;
      if (!other.returned)
        fail($sformatf("mailbox descriptor %0d launched while mailbox descriptor %0d is in flight", post.index,
                       other.index));
    end
  end

  // the frame and its guard band end before the next cyclic launch of the port
  begin
    longint next;
    longint slack;
    next = next_cyclic_launch(r, start - 8);
    slack = next - (start + post.wire_time() + longint'(model.rings[r].guard_ns));
    if (slack < -8)
      fail($sformatf("descriptor %0d (ring %0d) side %0d ends %0d ns inside the guard band before the cyclic launch at %0d ns",
                     post.index, r, side, -slack, next));
  end
endfunction

// two partial copies by "Interface", Merging copies
function automatic bdc_model_frame top_merge(bdc_model_frame first, bdc_model_frame second);
  bdc_model_frame result;
  result = first.copy();
  for (int k = 0; k < first.datagram_count(); k++) begin
    int offset;
    int other;
    int unsigned out_len;
    int unsigned in_len;
    logic [15:0] wkc_first;
    logic [15:0] wkc_second;
    offset = result.datagram_offset(k);
    other = second.datagram_offset(k);
    if (offset < 0 || other < 0) continue;
    out_len = bdc_model_frame::field_length(result.get16(offset + 6));
    in_len = bdc_model_frame::field_length(result.get16(offset + 8));
    wkc_first = first.wkc(k);
    wkc_second = second.wkc(k);
    if (wkc_second != 0) begin
      for (int unsigned i = 0; i < in_len; i++) begin
        int unsigned at;
        at = offset + DG_HEADER_BYTES + out_len + i;
        if (wkc_first == 0) result.data[at] = second.data[other+DG_HEADER_BYTES+out_len+i];
        else result.data[at] |= second.data[other+DG_HEADER_BYTES+out_len+i];
      end
    end
    result.put16(offset + DG_HEADER_BYTES + out_len + in_len, wkc_first + wkc_second);
  end
  result.put16(HOP_OFFSET, first.hop() + second.hop());
  return result;
endfunction

function automatic void top_dma_finish(int unsigned r, bdc_tb_dma_post post, bdc_model_frame result, int first_side,
                                       bit merged);
  bdc_model_frame first;
  first = top_copy[post.serial][first_side];
  post.returned = 1'b1;
  post.merged = merged;
  post.return_at = first.sfd_time;
  post.returned_area = {};
  for (int unsigned i = 0; i < post.length; i++) post.returned_area.push_back(result.data[DG_AREA_OFFSET+i]);
  post.hop = result.hop();
  post.wkc_sum = '0;
  for (int k = 0; k < result.datagram_count(); k++) post.wkc_sum += result.wkc(k);
  post.wkc_first = result.datagram_count() > 0 ? result.wkc(0) : '0;
  post.ingress_ns = longint'(first.sfd_time + GMII_PERIOD + clock_offset)
      - 64'(model.value[16'(32'h044 + 8 * (2 * r + first_side))][23:8]);
  dma_returned[r]++;
  if (merged) top_dma_merged++;
  else top_dma_whole++;
endfunction

// A copy with hop count N completes the frame alone; otherwise the frame
// completes when every copy sent has returned. The first copy accepted is
// the one whose last byte came first.
function automatic void top_dma_on_return(int unsigned r, int side, bdc_model_frame frame);
  logic [9:0] tag;
  logic [3:0] gen;
  bdc_tb_dma_post post;
  real frame_end;
  get_tag(frame.data, tag, gen);
  post = null;
  foreach (dma_posts[i]) begin
    if (dma_posts[i].ring == r && dma_posts[i].launched && dma_posts[i].tag == tag && dma_posts[i].gen == gen
        && !dma_posts[i].completion_responded) begin
      post = dma_posts[i];
      break;
    end
  end
  if (post == null) begin
    fail($sformatf("ring %0d side %0d: acyclic return with tag %0d generation %0d matches no frame in flight", r,
                   side, tag, gen));
    return;
  end
  checks++;
  if (post.returned || frame.cut_len >= 0 || frame.damaged) return;
  frame_end = frame.sfd_time + GMII_PERIOD * real'(frame.data.size());
  if (top_copy[post.serial][side] != null) begin
    fail($sformatf("descriptor %0d: a second return on side %0d", post.index, side));
    return;
  end
  top_copy[post.serial][side] = frame;
  top_copy_end[post.serial][side] = frame_end;
  if (side == 0) post.returned_p = 1'b1;
  else post.returned_s = 1'b1;
  if (int'(frame.hop()) == node_count(r)) begin
    top_dma_finish(r, post, frame, side, 1'b0);
    return;
  end
  if (top_copy_sent[post.serial][1 - side] && top_copy[post.serial][1 - side] == null) return;
  if (!top_copy_sent[post.serial][1 - side]) begin
    top_dma_finish(r, post, frame, side, 1'b0);
    return;
  end
  begin
    int first_side;
    first_side = top_copy_end[post.serial][0] <= top_copy_end[post.serial][1] ? 0 : 1;
    if (top_copy_end[post.serial][1] - top_copy_end[post.serial][0] < 100.0
        && top_copy_end[post.serial][0] - top_copy_end[post.serial][1] < 100.0)
      $display("descriptor %0d: copies ended %0.1f ns apart, INGRESS_NS taken from side %0d", post.index,
               top_copy_end[post.serial][1] - top_copy_end[post.serial][0], first_side);
    top_dma_finish(r, post,
                   top_merge(top_copy[post.serial][first_side], top_copy[post.serial][1-first_side]),
                   first_side, 1'b1);
  end
endfunction

// Ring 0 breaks in its middle segment, so both copies of a DMA frame return
// partial and merge. Ring 1 breaks in its first segment and launches on S
// alone, so its single copy returns with hop count N.
task automatic test_dma_broken();
  bdc_model_random random;
  real seen_at;
  bit done_cause;
  bit error_cause;
  int unsigned total;
  random = new(run_seed, 1700);
  reset_all();
  build_ring(0, 4, 16);
  build_ring(1, 4, 16);
  dma_hooks_install();
  wait_ready();
  calibrate_time();
  dma_memory_setup(60, 70, 40, 200, 4, 60);
  dma_monitor_on = 1'b1;
  top_dma_frames = 1'b1;
  for (int unsigned r = 0; r < RINGS; r++) begin
    red_settings(r, 40_000, 16);
    red_detect_bound[r] = real'(model.rings[r].fast_ns) + real'(ring_loop_ns(r)) + 20_000.0;
  end
  dma_setup(4, 1'b0, 32'd200_000);
  for (int unsigned r = 0; r < RINGS; r++) begin
    start_ring(r);
    top_scoreboard(r, 100_000, 1360);
    top_consumers(r);
  end

  // breaks, then the position on both rings
  wait_system(model.rings[0].boundary(3) + longint'(random.below(40_000)));
  red_break(0, 2);
  red_break(1, 0);
  for (int unsigned r = 0; r < RINGS; r++) begin
    red_wait_status(r, red_breaks[r][0].at, 32'h0000_0005, 32'h0000_0005, 4.0 * real'(model.rings[r].fast_ns),
                    seen_at);
    if (seen_at < 0.0) end_test($sformatf("ring %0d: no broken mode with a position after its break", r));
  end
  wait_system(model.rings[0].boundary(cycle_at(0, $realtime) + 2));

  // plain and mailbox frames on both rings, some with a WKC check
  total = 16;
  for (int k = 0; k < total; k++) begin
    bdc_tb_dma_post post;
    int unsigned r;
    logic [15:0] wkc;
    r = k % 2;
    wkc = k % 3 == 0 ? 16'(node_count(r)) : 16'h0;
    post = dma_make(random, r, dma_area(random, 26 + random.below(500)), k % 4 >= 2, k == total - 1, wkc);
    dma_post(post);
    if (k % 4 == 3) #(real'(5_000 + random.below(20_000)));
  end
  sync_registers();
  dma_wait_all(2_000_000);

  for (int unsigned r = 0; r < RINGS; r++) top_stop(r);
  red_summary();
  $display("dma broken: %0d descriptors, %0d merged from two partial copies, %0d completed by a whole copy", total,
           top_dma_merged, top_dma_whole);

  // copies on the ports that have link
  foreach (top_copy_sent[serial]) begin
    int unsigned r;
    r = int'(serial % 2);
    checks++;
    if (top_copy_sent[serial][0] != (r == 0) || !top_copy_sent[serial][1])
      fail($sformatf("descriptor %0d (ring %0d): copies sent on P %0d and S %0d", serial, r,
                     top_copy_sent[serial][0], top_copy_sent[serial][1]));
  end
  check(top_copy_sent.num() == total, $sformatf("%0d of %0d descriptors launched", top_copy_sent.num(), total));
  check(top_dma_merged == total / 2, $sformatf("%0d merged, %0d expected", top_dma_merged, total / 2));
  check(top_dma_whole == total / 2, $sformatf("%0d whole, %0d expected", top_dma_whole, total / 2));
  for (int unsigned r = 0; r < RINGS; r++) begin
    foreach (dma_posts[i]) begin
      byte unsigned expected[32];
      string seen;
      string wanted;
      if (dma_posts[i].ring != r) continue;
      dma_posts[i].completion(expected);
      seen = "";
      wanted = "";
      for (int b = 0; b < 8; b++) begin
        seen = {seen, $sformatf("%02h", u_memory.peek(dma_posts[i].entry_address + 64'(32 + b)))};
        wanted = {wanted, $sformatf("%02h", expected[b])};
      end
      $display("ring %0d descriptor %0d: completion bytes 32 to 39 %s, expected %s", r, dma_posts[i].index, seen,
               wanted);
      break;
    end
  end
  done_cause = 1'b0;
  error_cause = 1'b0;
  dma_account(done_cause, error_cause);
  dma_check_registers();
  dma_check_causes(done_cause, error_cause, 1'b0);
  check(u_memory.errors == 0, $sformatf("%0d protocol errors at the DMA port", u_memory.errors));
  for (int unsigned r = 0; r < RINGS; r++) red_final(r, 1, 0);
endtask

// healing into reversed mode and the return to P

// HOLD of each node of ring 0 sampled every microsecond, as a list of changes
typedef struct {
  real at;
  bit  hold;
} top_hold_t;

top_hold_t top_holds[int][$];
bit        top_hold_watch = 1'b0;

task automatic top_watch_holds(int unsigned r);
  bit last[int];
  for (int unsigned j = 1; j <= node_count(r); j++) begin
    last[j] = node_of(r, j).hold();
    top_holds[j].push_back('{$realtime, last[j]});
  end
  while (top_hold_watch) begin
    #1_000.0;
    for (int unsigned j = 1; j <= node_count(r); j++) begin
      bit now_held;
      now_held = node_of(r, j).hold();
      if (now_held != last[j]) top_holds[j].push_back('{$realtime, now_held});
      last[j] = now_held;
    end
  end
endtask

// the first change of HOLD of node j to a value within a span, or -1
function automatic real top_hold_change(int unsigned j, bit value, real from, real upto);
  foreach (top_holds[j][i]) begin
    if (top_holds[j][i].at >= from && top_holds[j][i].at <= upto && top_holds[j][i].hold == value)
      return top_holds[j][i].at;
  end
  return -1.0;
endfunction

// segment delays of the last measurement, in units of 1/256 ns
longint top_segments[$];

task automatic top_read_segments(int unsigned r);
  logic [31:0] value;
  top_segments.delete();
  for (int unsigned s = 0; s < node_count(r); s++) begin
    reg_read(16'(RING_WINDOW * (r + 1) + 32'h1000 + 16 * s), value);
    top_segments.push_back(longint'(value));
  end
  reg_read(16'(RING_WINDOW * (r + 1) + 16'h0D4), value);
  top_segments.push_back(longint'(value));
endtask

// a node's path from P or from S out of the measured segments and the nodes'
// forwarding times in each direction
function automatic longint top_path(int unsigned r, int unsigned j, bit from_s);
  longint sum;
  sum = 0;
  if (!from_s) begin
    for (int unsigned s = 0; s < j; s++) sum += top_segments[s];
    for (int unsigned i = 1; i < j; i++) sum += longint'($rtoi(node_of(r, i).forward_ns * 256.0 + 0.5));
  end else begin
    for (int unsigned s = j; s <= node_count(r); s++) sum += top_segments[s];
    for (int unsigned i = j + 1; i <= node_count(r); i++) sum += longint'($rtoi(node_of(r, i).return_ns * 256.0 + 0.5));
  end
  return sum;
endfunction

function automatic void top_check_delay(int unsigned r, int unsigned j, bit from_s, string label);
  longint written;
  longint want;
  longint slack;
  written = longint'(node_of(r, j).peek_field(NODE_DELAY, 4));
  want = top_path(r, j, from_s);
  slack = longint'(node_count(r)) + 2;
  checks++;
  if (written - want > slack || want - written > slack)
    fail($sformatf("%s: node %0d DELAY %0d units, its path from %s sums to %0d", label, j, written,
                   from_s ? "S" : "P", want));
  else
    $display("%s: node %0d DELAY %0d units, path from %s %0d", label, j, written, from_s ? "S" : "P", want);
endfunction

// every microsecond until nodes first to last have HOLD clear, at most limit_ns
task automatic top_wait_released(int unsigned r, int unsigned first, int unsigned last, real limit_ns);
  real deadline;
  bit held;
  deadline = $realtime + limit_ns;
  do begin
    #1_000.0;
    held = 1'b0;
    for (int unsigned j = first; j <= last; j++) if (node_of(r, j).hold()) held = 1'b1;
  end while (held && $realtime < deadline);
  $display("nodes %0d to %0d of ring %0d %s at %0d ns", first, last, r, held ? "still held" : "released",
           system_now());
endtask

task automatic top_dc_status(int unsigned r, output logic [31:0] status);
  reg_read(16'(RING_WINDOW * (r + 1) + 16'h0CC), status);
endtask

// Ring 0 has five nodes, with long cables from segment 2 on. A break of
// segment 2 heals to reversed mode, because node 3 is far from S. The
// difference between node 1's paths from S and from P is set to 73.5 us, so
// that with the table's launches at 0, 2, 20 and 31 us of each 40 us cycle
// every launch lies at least 4.5 us away from both t1 - delta and
// t1 - delta + 9 us, and the OVERTAKEN frames of the return do not depend on
// how the idle time of 9 us is counted.
task automatic test_heal_reversed();
  bdc_model_random random;
  real seen_at;
  real broken_at;
  real healed_at;
  real ordered_at;
  real returned_at;
  real t1_sim;
  real rest;
  logic [31:0] status;
  logic [31:0] value;
  longint unsigned heal_from;
  longint unsigned return_cycle;
  int unsigned count;
  int unsigned k;
  bit first_held;
  random = new(run_seed, 1710);
  k = 2;
  reset_all();
  build_ring(0, 5, 16);
  count = 5;
  dc_attach(0);
  for (int unsigned s = 2; s <= count; s++) u_ring0.set_cable(s, 17_000.0, 2.0);
  rest = dc_model[0].path_from_s(1) - dc_model[0].path_from_p(1) - 4.0 * 17_000.0;
  for (int unsigned s = 2; s <= count; s++) u_ring0.set_cable(s, (73_500.0 - rest) / 4.0, 2.0);
  dc_attach(0);
  top_delta_ns = dc_model[0].path_from_s(1) - dc_model[0].path_from_p(1);
  $display("heal reversed: delta of node 1 %0.1f ns", top_delta_ns);
  if (dc_model[0].path_from_p(k) + node_of(0, k).forward_ns
      >= dc_model[0].path_from_s(k + 1) + node_of(0, k + 1).return_ns)
    end_test("the drawn ring heals to normal mode, so the case is not reached");
  wait_ready();
  calibrate_time();
  dc_rx_latency(0);
  red_settings(0, 40_000, 16);
  red_detect_bound[0] = real'(model.rings[0].fast_ns) + real'(ring_loop_ns(0)) + 20_000.0;
  start_ring(0);
  top_scoreboard(0, 100_000, 1360);
  top_consumers(0);
  top_measure(0, 30.0e6, 3'd4);
  top_read_segments(0);

  // break
  wait_system(model.rings[0].boundary(cycle_at(0, $realtime) + 2) + longint'(random.below(40_000)));
  red_break(0, k);
  broken_at = $realtime;
  red_wait_status(0, broken_at, 32'h0000_0005, 32'h0000_0005, red_detect_bound[0] + 80_000.0, seen_at);
  if (seen_at < 0.0) end_test("no broken mode with a position after the break");
  wait_system(model.rings[0].boundary(cycle_at(0, $realtime) + flight_cycles(0) + 2)
              + longint'(random.below(40_000)));

  // healing into reversed mode
  heal_watch_start(0);
  top_hold_watch = 1'b1;
  fork
    top_watch_holds(0);
  join_none
  heal_from = cycle_at(0, $realtime);
  red_heal(0, k, 40.0 * 40_000.0, healed_at);
  if (healed_at < 0.0) end_test("the ring did not heal");
  check(red_reading_since(0, red_breaks[0][0].healed_at, 32'h0000_0009, 32'h0000_0008) >= 0,
        "the ring did not heal to reversed mode");
  for (int unsigned j = 1; j <= count; j++) begin
    real held;
    held = top_hold_change(j, 1'b1, red_breaks[0][0].healed_at, healed_at);
    checks++;
    if (j <= k && held < 0.0) fail($sformatf("healing: node %0d, whose path changes to S, was not held before t0", j));
    if (j > k && top_hold_change(j, 1'b1, 0.0, healed_at + 20_000.0) >= 0.0)
      fail($sformatf("healing: node %0d was held, its path did not change", j));
  end

  // the healing measurement, aborted after it has started
  status = '0;
  for (int i = 0; i < 200 && !(status[18] && status[2:0] inside {[3'd1 : 3'd4]}); i++) begin
    #10_000.0;
    top_dc_status(0, status);
  end
  if (!status[18]) end_test($sformatf("no healing measurement after the healing (DC_STATUS %h)", status));
  guarded_write(16'(RING_WINDOW + 16'h0C4), 32'h0000_0002, 4'hF, RESP_OKAY);
  for (int i = 0; i < 100 && status[2:0] != 3'd5; i++) begin
    #10_000.0;
    top_dc_status(0, status);
  end
  check(status[2:0] == 3'd5 && status[16] == 1'b0 && status[17] == 1'b1 && status[27:24] == 4'd4, $sformatf(
        "DC_STATUS %h after the abort of the healing measurement, running with FAILED and reason 4 expected", status));
  top_wait_released(0, 2, k, 2.0e6);
  for (int unsigned j = 2; j <= k; j++) begin
    check(!node_of(0, j).hold(), $sformatf("abort: node %0d still held", j));
    top_check_delay(0, j, 1'b1, "abort");
  end
  check(node_of(0, 1).hold(), "abort: node 1 of the reference ring is not held while the ring is reversed");
  for (int unsigned j = k + 1; j <= count; j++) top_check_delay(0, j, 1'b1, "abort, unchanged");
  heal_expect_reversed(0, k, "heal reversed: abort, derived");

  // the return to P, ordered by software
  top_red_read(0, R_RED_STATUS, value);
  check(value[3:0] == 4'b1000, $sformatf("RED_STATUS %h before the return, reversed expected", value));
  first_held = node_of(0, 1).hold();
  heal_watch_start(0);
  top_hold_p = 1'b1;
  ordered_at = $realtime;
  top_return_ordered = ordered_at;
  return_cycle = cycle_at(0, $realtime);
  guarded_write(16'(RING_WINDOW + R_RED_CMD), 32'h0000_0001, 4'hF, RESP_OKAY);
  red_wait_status(0, ordered_at, 32'h0000_008F, 32'h0, 40.0 * 40_000.0, returned_at);
  if (returned_at < 0.0) end_test("the ring did not return to normal mode");
  check(red_reading_since(0, ordered_at, 32'h0000_0080, 32'h0000_0080) >= 0 || returned_at - ordered_at < 4_000.0,
        "RETURNING never seen before the return");
  wait (top_t1 >= 0);
  top_hold_p = 1'b0;
  t1_sim = sim_of(top_t1);
  for (int unsigned j = 1; j <= count; j++) begin
    checks++;
    if (j == 1 && first_held) begin
      if (top_hold_change(1, 1'b0, ordered_at, t1_sim) >= 0.0) fail("return: node 1 released before t1");
    end else if (top_hold_change(j, 1'b1, ordered_at, t1_sim + 1_000.0) < 0.0) begin
      fail($sformatf("return: node %0d not held before t1", j));
    end
  end
  top_wait_released(0, 1, count, 2.0e6);
  top_hold_watch = 1'b0;
  for (int unsigned j = 1; j <= count; j++) begin
    check(!node_of(0, j).hold(), $sformatf("return: node %0d still held 2 ms after t1", j));
    top_check_delay(0, j, 1'b0, "return");
  end
  heal_expect_return(0, "heal reversed: return, derived");

  wait_system(model.rings[0].boundary(cycle_at(0, $realtime) + 2));
  top_stop(0);
  red_summary();
  $display("heal reversed: healed %0.1f us after the repair, return %0.1f us after the order, t1 %0d ns, %0d frames OVERTAKEN",
           (healed_at - red_breaks[0][0].healed_at) / 1.0e3, (returned_at - ordered_at) / 1.0e3, top_t1, top_overtaken);
  check(red_heal_losses(0, heal_from, cycle_at(0, $realtime) - 4) == 0, $sformatf(
        "%0d cycles lost from the repair to the end", red_heal_losses(0, heal_from, cycle_at(0, $realtime) - 4)));
  check(top_overtaken > 0, "no frame launched on S within delta before t1, so the return flagged nothing");
  check(longint'(top_overtaken) <= 4 * ((longint'(top_delta_ns) + 39_999) / 40_000), $sformatf(
        "%0d frames OVERTAKEN, more than ceil(delta / T) cycles hold", top_overtaken));
  top_red_read(0, R_RED_BREAKS, value);
  check(value == 1, $sformatf("RED_BREAKS reads %0d, expected 1", value));
  top_red_read(0, R_RED_HEALS, value);
  $display("heal reversed: RED_HEALS reads %0d after a healing to reversed mode and a return", value);
  check(value >= 1, $sformatf("RED_HEALS reads %0d after a healing", value));
  top_red_read(0, R_RED_STATUS, value);
  check(value[7:0] == 8'h00, $sformatf("RED_STATUS %h after the return", value));
  reg_read(16'h0400, value);
  check(value[4] && value[6], $sformatf("IRQ_STATUS %h, break and healed causes of ring 0 expected", value));
  check(red_mode_errors[0] == 0, $sformatf("%0d launches in the wrong mode", red_mode_errors[0]));
  check_ring_counter(0, R_FRAMES_LOST, frames_lost[0], "RING_FRAMES_LOST");
endtask

// a core reset in the middle of a healing

int unsigned top_release_edges = 0;
int          top_first_accept = -1;
bit          top_ready_early = 1'b0;
bit          top_count_edges = 1'b0;

always @(posedge clk) begin
  if (top_count_edges) begin
    top_release_edges++;
    if (top_release_edges < 1_000 && (s_axil_awready || s_axil_arready || s_axil_wready)) top_ready_early = 1'b1;
    if (top_first_accept < 0 && s_axil_arvalid && s_axil_arready) top_first_accept = int'(top_release_edges);
  end
end

// scoreboard state of a ring cleared, as the core reset clears the block
function automatic void top_forget(int unsigned r);
  red_records[r].delete();
  red_recent[r].delete();
  red_open[r].delete();
  red_catch_order[r].delete();
  red_forward_free[r] = 0.0;
  red_steps[r].delete();
  red_windows[r].delete();
  red_readings[r].delete();
  red_breaks[r].delete();
  red_snapshots[r].delete();
  block_closed[r] = '{1'b0, 1'b0};
  red_broken_once[r] = 1'b0;
  pending_frames[r].delete();
  cycle_seen[r].delete();
  cycle_flagged[r].delete();
  cycle_matched[r].delete();
  cycle_passed_good[r].delete();
  frames_lost[r] = 0;
  frames_returned[r] = 0;
  frames_missing[r] = 0;
  frames_disabled[r] = 0;
  red_mode_errors[r] = 0;
endfunction

task automatic test_heal_reset();
  bdc_model_random random;
  real seen_at;
  real repaired_at;
  logic [31:0] value;
  bit healing;
  bit open_k;
  bit open_next;
  int unsigned k;
  random = new(run_seed, 1720);
  k = 2;
  reset_all();
  build_ring(0, 4, 16);
  wait_ready();
  calibrate_time();
  red_settings(0, 40_000, 16);
  red_detect_bound[0] = real'(model.rings[0].fast_ns) + real'(ring_loop_ns(0)) + 20_000.0;
  // no image reads before the reset, because a read cut by it cannot complete
  start_ring(0);
  top_scoreboard(0, 100_000, 0);
  top_consumers(0);
  top_measure(0);

  // break, then a repair, and the reset once HEALING is seen
  wait_system(model.rings[0].boundary(cycle_at(0, $realtime) + 2) + longint'(random.below(40_000)));
  red_break(0, k);
  red_wait_status(0, red_breaks[0][0].at, 32'h0000_0005, 32'h0000_0005, red_detect_bound[0] + 80_000.0, seen_at);
  if (seen_at < 0.0) end_test("no broken mode with a position after the break");
  wait_system(model.rings[0].boundary(cycle_at(0, $realtime) + 3) + longint'(random.below(40_000)));
  red_repair(0, k);
  repaired_at = $realtime;
  healing = 1'b0;
  while (!healing && $realtime < repaired_at + 30.0 * 40_000.0) begin
    top_red_read(0, R_RED_STATUS, value);
    healing = value[1];
  end
  if (!healing) end_test($sformatf("HEALING never seen after the repair (RED_STATUS %h)", value));
  $display("heal reset: HEALING seen %0.1f us after the repair, core reset now", ($realtime - repaired_at) / 1.0e3);

  // the watcher's last register read must have its answer before the reset
  ring_active[0] = 1'b0;
  #5_000.0;
  sync_registers();
  top_quiet[0] = 1'b1;
  phy_monitors(1'b0);
  @(posedge clk);
  #0.3;
  top_reset_at = $realtime;
  rst_n = 1'b0;
  repeat (2) @(posedge clk);
  check(s_axil_awready === 1'b0 && s_axil_arready === 1'b0 && s_axil_wready === 1'b0
        && s_axil_bvalid === 1'b0 && s_axil_rvalid === 1'b0, "register port ready or valid in core reset");
  check(irq === 1'b0 && sync_out === '0, "irq or a sync output high in core reset");
  #3_000.0;
  check(gmii_tx_en === '0, $sformatf("transmitters not idle 3 us into the core reset (tx_en %b)", gmii_tx_en));
  #17_000.0;

  // an access in the first cycle after the reset
  @(posedge clk);
  #0.3;
  top_count_edges = 1'b1;
  rst_n = 1'b1;
  model.reset();
  top_forget(0);
  reg_read(16'(RING_WINDOW + R_RED_STATUS), value);
  check(top_first_accept > 0 && top_first_accept <= 1_100, $sformatf(
        "first register read after the reset accepted at edge %0d, by edge 1,100 expected", top_first_accept));
  check(!top_ready_early, "register port ready before the clear of 1,024 cycles had ended");
  check(value == 32'h0, $sformatf("RED_STATUS %h after the core reset", value));
  top_count_edges = 1'b0;
  $display("heal reset: first read accepted at edge %0d after the release", top_first_accept);
  top_red_read(0, R_RED_CTRL, value);
  check(value == 32'h5, $sformatf("RED_CTRL %h after the core reset", value));
  top_red_read(0, R_RED_BREAKS, value);
  check(value == 32'h0, $sformatf("RED_BREAKS %h after the core reset", value));
  top_red_read(0, R_RED_HEALS, value);
  check(value == 32'h0, $sformatf("RED_HEALS %h after the core reset", value));
  top_dc_status(0, value);
  check(value == 32'h0, $sformatf("DC_STATUS %h after the core reset", value));
  top_red_read(0, 16'h0C0, value);
  check(value == 32'h1, $sformatf("DC_CTRL %h after the core reset", value));
  top_red_read(0, 16'h0C8, value);
  check(value == 32'h1804, $sformatf("DC_ROUNDS %h after the core reset", value));
  top_red_read(0, R_CTRL, value);
  check(value == 32'h0, $sformatf("RING_CTRL %h after the core reset", value));
  phy_monitors(1'b1);
  wait_ready();
  calibrate_time();

  // Whether the nodes at the repaired segment opened depends on whether
  // their opening times were written before the reset; either way the ring
  // is brought up again unmeasured, so a closed ring stays broken.
  if ($realtime < top_reset_at + 300_000.0) #(top_reset_at + 300_000.0 - $realtime);
  open_k = node_of(0, k).port_open(1, $realtime);
  open_next = node_of(0, k + 1).port_open(0, $realtime);
  $display("heal reset: node %0d port 1 %s, node %0d port 0 %s after the reset", k, open_k ? "open" : "closed",
           k + 1, open_next ? "open" : "closed");
  check(open_k == open_next, "only one of the two ports at the repaired segment opened");
  check(top_after_reset[0] == 0, $sformatf("%0d frames sent while ring 0 was disabled after the reset",
                                           top_after_reset[0]));
  // nodes keep their state over the block's reset, so the valid bit of
  // OUTPUT_CYCLE is cleared in each, as software does with a broadcast write
  for (int unsigned j = 1; j <= node_count(0); j++) node_of(0, j).poke_field(NODE_OUTPUT_CYCLE, 0, 3, $realtime);
  red_settings(0, 40_000, 16);
  red_detect_bound[0] = real'(model.rings[0].fast_ns) + real'(ring_loop_ns(0)) + 20_000.0;
  red_broken_once[0] = !open_k;
  top_quiet[0] = 1'b0;
  start_ring(0);
  top_scoreboard(0, 100_000, 1360);
  wait_system(model.rings[0].boundary(12));
  top_stop(0);
  red_summary();
  // no frame is cut after the restart, so every cycle must be complete
  check(cycles_checked[0] >= 8, $sformatf("only %0d cycles checked after the reset", cycles_checked[0]));
  check(red_heal_losses(0, 0, 10) == 0, $sformatf("%0d cycles incomplete or unequal to the model after the restart",
                                                 red_heal_losses(0, 0, 10)));
  for (longint unsigned n = 0; n <= 10; n++) begin
    if (cycle_passed_good[0].exists(n))
      check(cycle_passed_good[0][n] == 0, $sformatf("cycle %0d: a flagged frame passed as good", n));
  end
  if (!open_k)
    check(red_reading_since(0, 0.0, 32'h0000_0002, 32'h0000_0002) < 0, "HEALING set on a ring not measured since the reset");
  red_final(0, open_k ? 0 : 1, 0);
endtask

`BDC_TB_TEST("dma_broken", test_dma_broken())
`BDC_TB_TEST("heal_reversed", test_heal_reversed())
`BDC_TB_TEST("heal_reset", test_heal_reset())
