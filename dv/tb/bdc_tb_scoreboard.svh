// return faults applied by the ring models, and the record of each
typedef enum int {
  FAULT_NONE,
  FAULT_DROP,
  FAULT_BAD_FCS,
  FAULT_WRONG_TAG,
  FAULT_STALE_GEN,
  FAULT_LENGTH
} fault_e;

// any_tag stands for a tag that the test cannot know, which a two-state
// simulator cannot carry as an unknown value
typedef struct {
  logic [7:0]  code;
  int unsigned port;
  logic [9:0]  tag;
  bit          any_tag;
} error_record_t;


`include "bdc_tb_return_hook.svh"

// per-ring scoreboard state
bdc_ref_frame pending_frames[RINGS][$];
bdc_ref_frame in_flight[RINGS][int];
logic [3:0] last_gen[RINGS][int];
bdc_tb_return_hook hooks[RINGS];
longint unsigned predict_next[RINGS];
longint unsigned predict_last[RINGS];
longint unsigned complete_next[RINGS];
bit ring_active[RINGS];
longint commit_done_ns[RINGS];
bit allow_missing[RINGS];
int unsigned frames_seen[RINGS];
int unsigned frames_returned[RINGS];
int unsigned frames_lost[RINGS];
int unsigned frames_missing[RINGS];
int unsigned frames_disabled[RINGS];
int unsigned cycles_checked[RINGS];
int unsigned cycles_completed[RINGS];
real launch_offsets[$];
error_record_t expected_errors[$];
error_record_t logged_errors[$];
bit check_images = 1'b1;
// cycles whose image and status words the image checker compared
bit image_compared[RINGS][longint unsigned];
bit image_port_dead = 1'b0;

// writes that clear ENABLE, from the address handshake to the response
int unsigned control_ring = RINGS;
real         control_aw_at = 0.0;
logic [31:0] control_data = '0;
logic [ 3:0] control_strobe = '0;

always @(posedge clk) begin
  if (s_axil_bvalid && s_axil_bready && control_ring < RINGS) begin
    if (s_axil_bresp == RESP_OKAY && control_strobe[0] && !control_data[0]) begin
      model.rings[control_ring].disabled(longint'(control_aw_at + clock_offset),
                                         longint'($realtime + clock_offset));
    end
    control_ring = RINGS;
  end
  if (s_axil_awvalid && s_axil_awready) begin
    control_ring = RINGS;
    for (int unsigned r = 0; r < RINGS; r++) begin
      if (s_axil_awaddr == 16'(RING_WINDOW * (r + 1) + R_CTRL)) control_ring = r;
    end
    control_aw_at = $realtime;
  end
  if (s_axil_wvalid && s_axil_wready) begin
    control_data   = s_axil_wdata;
    control_strobe = s_axil_wstrb;
  end
end

function automatic void get_tag(const ref byte unsigned data[$], output logic [9:0] tag,
                                output logic [3:0] gen);
  logic [15:0] word;
  word = {data[TAG_OFFSET+1], data[TAG_OFFSET]};
  tag  = word[9:0];
  gen  = word[13:10];
endfunction

function automatic void expect_error(logic [7:0] code, int unsigned port, logic [9:0] tag);
  error_record_t record;
  record.code = code;
  record.port = port;
  record.tag  = tag;
  record.any_tag = $isunknown(tag);
  expected_errors.push_back(record);
endfunction

// frames of the next cycles, predicted once their swap point has passed
task automatic predictor(int unsigned r);
  bdc_ref_ring ring;
  ring = model.rings[r];
  while (ring_active[r] && predict_next[r] <= predict_last[r]) begin
    bdc_ref_frame list[$];
    longint unsigned n;
    n = predict_next[r];
    wait_system(ring.swap_point(n) + 200);
    if (!ring_active[r]) break;
    ring.predict_cycle(n, commit_done_ns[r] < ring.swap_point(n), list);
    foreach (list[i]) begin
      int position;
      position = pending_frames[r].size();
      while (position > 0 && pending_frames[r][position-1].launch_ns > list[i].launch_ns) begin
        position--;
      end
      pending_frames[r].insert(position, list[i]);
    end
    predict_next[r] = n + 1;
  end
endtask

task automatic get_transmitted(int unsigned r, int unsigned side, output bdc_model_frame frame);
  if (r == 0 && side == 0) u_ring0.u_phy_p.get_monitor(frame);
  else if (r == 0) u_ring0.u_phy_s.get_monitor(frame);
  else if (side == 0) u_ring1.u_phy_p.get_monitor(frame);
  else u_ring1.u_phy_s.get_monitor(frame);
endtask

task automatic get_returned(int unsigned r, int unsigned side, output bdc_model_frame frame);
  if (r == 0 && side == 0) u_ring0.u_phy_p.get_returned(frame);
  else if (r == 0) u_ring0.u_phy_s.get_returned(frame);
  else if (side == 0) u_ring1.u_phy_p.get_returned(frame);
  else u_ring1.u_phy_s.get_returned(frame);
endtask

// a frame on the wire of port P or S
function automatic void on_wire(int unsigned r, int unsigned side, bdc_model_frame frame);
  real launch_at;
  longint launch_system;
  int found;
  string difference;
  bdc_ref_frame expected;
  logic [9:0] tag;
  logic [3:0] gen;
  int k;
  // a copy cut by a reset before its area word is matched by its launch time
  if (!frame.cyclic() && !(allow_missing[r] && !frame.fcs_ok &&
                           frame.data.size() < AREA_OFFSET + 2)) begin
    dma_on_wire(r, side, frame);
    return;
  end
  launch_at = frame.sfd_time - PREAMBLE_TIME;
  launch_system = longint'(launch_at + clock_offset);
  checks++;
  if (side == 1) begin
    fail($sformatf("ring %0d sent a frame on S at %0d ns in normal mode", r, launch_system));
    return;
  end
  found = -1;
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
    string nearest;
    nearest = pending_frames[r].size() > 0 ?
        $sformatf("; next expected is %s", pending_frames[r][0].describe()) : "";
    fail($sformatf(
         "ring %0d: unexpected frame launched at %0d ns, %0d bytes, FCS %s%s",
         r,
         launch_system,
         frame.data.size(),
         frame.fcs_ok ? "good" : "bad",
         nearest
         ));
    return;
  end
  expected = pending_frames[r][found];
  pending_frames[r].delete(found);
  if (model.rings[r].disable_outcome(expected) == DISABLE_DROPPED)
    fail($sformatf("%s: launched, although ENABLE was cleared before its build time", expected.describe()));

  // a copy cut short by a transmit reset counts as not launched
  if (!frame.fcs_ok && allow_missing[r]) begin
    model.rings[r].retire(expected, null, 1'b0);
    frames_missing[r]++;
    return;
  end
  difference = expected.compare(frame.data);
  if (difference != "") fail($sformatf("%s: %s", expected.describe(), difference));
  get_tag(frame.data, tag, gen);
  k = int'({gen, tag});
  if (in_flight[r].exists(int'(tag)))
    fail($sformatf("%s: tag %0d reused while in flight", expected.describe(), tag));
  if (last_gen[r].exists(int'(tag)) && gen != last_gen[r][int'(tag)] + 4'd1) begin
    fail($sformatf(
         "%s: tag %0d generation %0d second_read %0d",
         expected.describe(),
         tag,
         gen,
         last_gen[r][int'(tag)]
         ));
  end
  last_gen[r][int'(tag)] = gen;
  expected.seen = 1'b1;
  expected.tag = tag;
  expected.gen = gen;
  expected.sfd_at = frame.sfd_time;
  expected.deadline_at = sim_of(expected.launch_ns + longint'(model.rings[r].timeout_normal_ns));
  in_flight[r][int'(tag)] = expected;
  hooks[r].busy[k] = 1'b1;
  hooks[r].slot_of[k] = expected.slot;
  hooks[r].cycle_of[k] = expected.cycle;
  launch_offsets.push_back(launch_at - real'(expected.launch_ns));
  frames_seen[r]++;
endfunction

// a copy delivered to the block on S
function automatic void on_return(int unsigned r, bdc_model_frame frame);
  logic [9:0] tag;
  logic [3:0] gen;
  int k;
  bdc_ref_frame expected;
  if (!frame.cyclic()) begin
    dma_on_return(r, frame);
    return;
  end
  get_tag(frame.data, tag, gen);
  k = int'({gen, tag});
  if (hooks[r].changed.exists(k) && hooks[r].changed[k] > 0) begin
    hooks[r].changed[k]--;
    return;
  end
  if (frame.inject != INJECT_NONE) return;
  if (!in_flight[r].exists(int'(tag)) || in_flight[r][int'(tag)].gen != gen) begin
    fail($sformatf(
         "ring %0d: a return with tag %0d generation %0d matches no frame in flight", r, tag, gen));
    return;
  end
  expected = in_flight[r][int'(tag)];
  if ($realtime > expected.deadline_at - 2000.0) begin
    fail($sformatf(
         "%s: returned within 2 us of its deadline, which the test must avoid", expected.describe()
         ));
  end
  model.rings[r].retire(expected, frame, 1'b0);
  foreach (expected.descs[d]) begin
    if (frame.wkc(d) < expected.descs[d].expected_wkc) expect_error(8'h0B, 2 * r, tag);
  end
  in_flight[r].delete(int'(tag));
  hooks[r].busy.delete(k);
  frames_returned[r]++;
endfunction

// deadlines, missing launches and cycle completion
task automatic retirer(int unsigned r);
  bdc_ref_ring ring;
  ring = model.rings[r];
  while (ring_active[r]) begin
    int tags[$];
    #500.0;
    foreach (in_flight[r][t]) if (in_flight[r][t].deadline_at <= $realtime) tags.push_back(t);
    foreach (tags[i]) begin
      bdc_ref_frame frame;
      int k;
      fault_e fault;
      frame = in_flight[r][tags[i]];
      k = int'({frame.gen, frame.tag});
      fault = hooks[r].applied.exists(k) ? hooks[r].applied[k] : FAULT_NONE;
      ring.retire(frame, null, fault == FAULT_LENGTH);
      case (fault)
        FAULT_BAD_FCS: expect_error(8'h01, 2 * r + 1, '0);
        FAULT_WRONG_TAG: begin
          expect_error(8'h07, 2 * r + 1, '0);
          expected_errors[$].any_tag = 1'b1;
        end
        FAULT_STALE_GEN: expect_error(8'h08, 2 * r + 1, frame.tag);
        FAULT_LENGTH: expect_error(8'h09, 2 * r + 1, frame.tag);
        default: ;
      endcase
      expect_error(8'h0C, 2 * r, frame.tag);
      in_flight[r].delete(tags[i]);
      hooks[r].busy.delete(k);
      frames_lost[r]++;
    end

    while (pending_frames[r].size() > 0 && sim_of(
        pending_frames[r][0].end_ns()
    ) < $realtime - 2000.0) begin
      bdc_ref_frame frame;
      frame = pending_frames[r].pop_front();
      ring.retire(frame, null, 1'b0);
      frames_missing[r]++;
      if (ring.disable_outcome(frame) != DISABLE_LAUNCHED) frames_disabled[r]++;
      else if (!allow_missing[r]) fail($sformatf("%s: not launched", frame.describe()));
    end

    // a cycle completes once it is closed and all its frames have retired
    while (ring.frames.exists(
        complete_next[r]
    ) && predict_next[r] > complete_next[r]) begin
      bit done;
      done = 1'b1;
      foreach (ring.frames[complete_next[r]][i]) begin
        if (!ring.frames[complete_next[r]][i].retired) done = 1'b0;
      end
      if (!done) break;
      ring.complete(complete_next[r]);
      cycles_completed[r]++;
      complete_next[r]++;
    end
  end
endtask

// images and status words read once per completed cycle through the image
// port, between two reads of the swap count
task automatic image_checker(int unsigned r, int unsigned span);
  logic [31:0] last_swaps;
  bdc_ref_ring ring;
  ring = model.rings[r];
  last_swaps = '0;
  while (ring_active[r] && !image_port_dead) begin
    bytes_t first_read;
    bytes_t second_read;
    bytes_t cycle_bytes;
    bytes_t status;
    bytes_t inputs;
    bit ok;
    logic [31:0] swaps;
    logic [31:0] cycle;
    repeat (400) @(posedge clk);
    image_read(r, IMG_STATUS_CYCLE, 8, first_read, ok);
    if (!ok) begin
      fail($sformatf("ring %0d: image port gave no OKAY read of the swap count", r));
      image_port_dead = 1'b1;
      break;
    end
    swaps = {first_read[7], first_read[6], first_read[5], first_read[4]};
    if (swaps == last_swaps) continue;
    cycle = {first_read[3], first_read[2], first_read[1], first_read[0]};
    image_read(r, IMG_STATUS, SLOTS * 4, status, ok);
    image_read(r, IMG_INPUT, span, inputs, ok);
    image_read(r, IMG_STATUS_CYCLE, 8, second_read, ok);
    if (second_read != first_read) continue;
    last_swaps = swaps;
    checks++;
    for (
        int unsigned wait_steps = 0;
        wait_steps < 200 && !ring.input_image.exists(64'(cycle));
        wait_steps++
    ) begin
      #500.0;
    end
    if (!ring.input_image.exists(64'(cycle))) begin
      fail($sformatf("ring %0d: cycle %0d completed in the block but not in the model", r, cycle));
      continue;
    end
    if (longint'(swaps) != longint'(cycle) - longint'(ring.first_cycle) + 1) begin
      fail($sformatf(
           "ring %0d: %0d swaps with cycle %0d visible, first cycle %0d",
           r,
           swaps,
           cycle,
           ring.first_cycle
           ));
    end
    for (int unsigned s = 0; s < SLOTS; s++) begin
      logic [31:0] word;
      word = {status[4*s+3], status[4*s+2], status[4*s+1], status[4*s]};
      if (word !== ring.status_image[64'(cycle)][s]) begin
        fail($sformatf(
             "ring %0d cycle %0d slot %0d status %h, expected %h",
             r,
             cycle,
             s,
             word,
             ring.status_image[64'(cycle)][s]
             ));
      end
    end
    for (int unsigned i = 0; i < span; i++) begin
      if (inputs[i] !== ring.input_image[64'(cycle)][i]) begin
        fail($sformatf(
             "ring %0d cycle %0d input byte %0d is %02h, expected %02h",
             r,
             cycle,
             i,
             inputs[i],
             ring.input_image[64'(cycle)][i]
             ));
        break;
      end
    end
    image_compared[r][64'(cycle)] = 1'b1;
    cycles_checked[r]++;
  end
endtask

task automatic start_scoreboard(int unsigned r, longint unsigned last_cycle,
                                int unsigned image_span);
  ring_active[r]   = 1'b1;
  predict_next[r]  = model.rings[r].first_cycle;
  predict_last[r]  = last_cycle;
  complete_next[r] = model.rings[r].first_cycle;
  fork
    predictor(r);
    retirer(r);
    forever begin
      bdc_model_frame frame;
      get_transmitted(r, 0, frame);
      on_wire(r, 0, frame);
    end
    forever begin
      bdc_model_frame frame;
      get_transmitted(r, 1, frame);
      on_wire(r, 1, frame);
    end
    forever begin
      bdc_model_frame frame;
      get_returned(r, 1, frame);
      on_return(r, frame);
    end
  join_none
  if (check_images && image_span > 0) begin
    fork
      image_checker(r, image_span);
    join_none
  end
endtask

// launch accuracy against every clock offset that the time snapshot
// allows; the best one must meet the bound, and the spread of the window is
// printed with the figure, because an error of whole core periods within it
// cannot be told from the offset
function automatic void report_launch(real bound_ns);
  real best;
  real worst_all;
  real low;
  real high;
  best = 1.0e9;
  worst_all = 0.0;
  checks++;
  if (launch_offsets.size() == 0) begin
    fail("no cyclic frame was launched, so launch accuracy was not measured");
    return;
  end
  foreach (clock_offsets[c]) begin
    real worst;
    worst = 0.0;
    foreach (launch_offsets[i]) begin
      real error;
      error = launch_offsets[i] + clock_offsets[c];
      if (error < 0.0) error = -error;
      if (error > worst) worst = error;
    end
    if (worst < best) best = worst;
    if (worst > worst_all) worst_all = worst;
  end
  low  = clock_offsets[0];
  high = clock_offsets[0];
  foreach (clock_offsets[c]) begin
    if (clock_offsets[c] < low) low = clock_offsets[c];
    if (clock_offsets[c] > high) high = clock_offsets[c];
  end
  $display(
      "launch accuracy: %0d frames within %0.3f ns of their offsets for the best of %0d clock offsets (window %0.3f ns, %0.3f ns at its worst)",
      launch_offsets.size(), best, clock_offsets.size(), high - low, worst_all);
  if (best > bound_ns) fail($sformatf("launch error %0.3f ns exceeds %0.3f ns", best, bound_ns));
endfunction

// error log drained and compared with the expected records, in any order
task automatic drain_errors();
  logic [31:0] record;
  logic [31:0] count;
  logic [31:0] dropped;
  reg_read(16'h050C, count);
  reg_read(16'h0510, dropped);
  $display("error log: ERR_COUNT %h, ERR_DROPPED %0d", count, dropped);
  do begin
    reg_read(16'h0500, record);
    if (record[31]) begin
      error_record_t entry;
      entry.code = record[7:0];
      entry.port = int'(record[9:8]);
      checks++;
      if (record[12] != record[9] && !(record[7:0] inside {8'h13, [8'h14 : 8'h17]}))
        fail($sformatf(
             "error record %h names ring %0d and port %0d", record, record[12], record[9:8]));
      entry.tag = record[25:16];
      logged_errors.push_back(entry);
    end
  end while (record[31]);
endtask

function automatic void compare_errors();
  error_record_t remaining[$];
  remaining = logged_errors;
  $display("error log: %0d records read, %0d expected", logged_errors.size(),
           expected_errors.size());
  foreach (expected_errors[e]) begin
    int found;
    found = -1;
    foreach (remaining[i]) begin
      if (remaining[i].code == expected_errors[e].code && remaining[i].port == expected_errors[e].port
          && (expected_errors[e].any_tag || remaining[i].tag == expected_errors[e].tag)) begin
        found = i;
        break;
      end
    end
    checks++;
    if (found < 0) begin
      fail($sformatf(
           "error code %02h port %0d tag %0d was not logged",
           expected_errors[e].code,
           expected_errors[e].port,
           expected_errors[e].tag
           ));
    end else begin
      remaining.delete(found);
    end
  end
  foreach (remaining[i]) begin
    fail($sformatf(
         "unexpected error code %02h port %0d tag %0d logged",
         remaining[i].code,
         remaining[i].port,
         remaining[i].tag
         ));
  end
endfunction
