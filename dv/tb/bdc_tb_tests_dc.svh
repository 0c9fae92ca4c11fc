// distributed clocks: delay measurement, reference time, servo, sync outputs
// and latch inputs

localparam logic [15:0] DcRefAddress = 16'h0101;
localparam logic [31:0] DcRounds = 32'h0000_1804;
localparam logic [31:0] DcServoKp = {10'h0, 6'd8, 16'd20479};
localparam logic [31:0] DcServoKi = {10'h0, 6'd13, 16'd32771};
localparam int unsigned DcFastCycle = 31_250;
localparam longint DcBaselineNs = 64'd16_777_216;
localparam real DcDelayLimit = 3.0;
localparam real DcNodeLimit = 20.0;
localparam real DcMainRmsLimit = 10.0;

// The PHY model samples the SFD on the first receive edge at or after its
// arrival and the block names the edge after that, so every ingress stamp is
// 8 ns plus a wait of 0 to 8 ns late. The receive latency removes the 8 ns and
// the mean wait, and the receive clocks run a few ppm off so that the wait
// changes from round to round.
localparam logic [31:0] DcRxLatency = 32'd3072;

// block time at a sync edge less its programmed time: the first core edge at
// or past it, then two cycles of output path ("Sync and latch", Latency)
localparam real DcSyncEdgeLate = 2.5 * CorePeriod;

bdc_ref_dc dc_model[RINGS];

// drops the next latch frames that a ring returns to the block
class bdc_tb_dc_hook extends bdc_model_return_hook;
  int unsigned drop_latches;
  int unsigned dropped;

  virtual function bit alter(bdc_model_frame frame, int port);
    if (drop_latches > 0 && frame.data.size() > DG_AREA_OFFSET && frame.data[DG_AREA_OFFSET] == CMD_LATCH) begin
      drop_latches--;
      dropped++;
      return 1'b0;
    end
    return 1'b1;
  endfunction
endclass

function automatic logic [15:0] dc_address(int unsigned r, logic [15:0] offset);
  return 16'(RING_WINDOW * (r + 1) + offset);
endfunction

function automatic longint dc_u64(bdc_model_frame frame, int unsigned offset);
  longint value;
  value = 0;
  for (int i = 7; i >= 0; i--) value = (value << 8) | longint'(frame.data[offset+i]);
  return value;
endfunction

// register access

task automatic dc_write(int unsigned r, logic [15:0] offset, logic [31:0] data);
  logic [1:0] expected;
  expected = dc_model[r].write(offset, data, model.rings[r].running);
  checks++;
  guarded_write(dc_address(r, offset), data, 4'hF, expected);
endtask

task automatic dc_read(int unsigned r, logic [15:0] offset, output logic [31:0] value);
  reg_read(dc_address(r, offset), value);
endtask

// ring setup

function automatic void dc_attach(int unsigned r);
  dc_model[r] = new(r);
  if (r == 0) dc_model[r].attach(u_ring0.nodes, u_ring0.cables);
  else dc_model[r].attach(u_ring1.nodes, u_ring1.cables);
endfunction

// PORT_RX_LATENCY of both ports of ring r, as software calibrates it; a
// test that checks a delay against its true value needs it
task automatic dc_rx_latency(int unsigned r);
  reg_write(16'(16'h0044 + 16 * r), DcRxLatency);
  reg_write(16'(16'h004C + 16 * r), DcRxLatency);
  sync_registers();
endtask

// a ring of count nodes addressed from DcRefAddress, slot 0 alone in its
// table, and the engine's registers; the ring model draws the rest
task automatic dc_ring(int unsigned r, int unsigned count, int unsigned timeout_ns);
  build_ring(r, count, 4);
  dc_attach(r);
  if (r == 0) begin
    u_ring0.u_phy_p.set_clock(31.0, 0.1, run_seed + 11);
    u_ring0.u_phy_s.set_clock(-23.0, 0.1, run_seed + 12);
  end else begin
    u_ring1.u_phy_p.set_clock(-17.0, 0.1, run_seed + 13);
    u_ring1.u_phy_s.set_clock(41.0, 0.1, run_seed + 14);
  end
  dc_rx_latency(r);
  set_ring(r, DcFastCycle, 1, 12_000, timeout_ns);
  set_desc(r, 0, CMD_BC_RD, {16'(NODE_TYPE), 16'h0000}, count, 0, 0, 0, 2);
  set_slot(r, 0, 0, 0, 1);
  commit_table(r, 1'b0);
  sync_registers();
  dc_write(r, R_DC_CTRL, {DcRefAddress, 16'h0001});
  dc_write(r, R_DC_ROUNDS, DcRounds);
endtask

// the ring model draws its shape from min_ and max_ settings; these keep a
// long ring's flight short
function automatic void dc_short_hops(int unsigned r);
  if (r == 0) begin
    u_ring0.min_cable_ns = 5.0;
    u_ring0.max_cable_ns = 120.0;
    u_ring0.min_forward_ns = 250.0;
    u_ring0.max_forward_ns = 450.0;
  end else begin
    u_ring1.min_cable_ns = 5.0;
    u_ring1.max_cable_ns = 120.0;
    u_ring1.min_forward_ns = 250.0;
    u_ring1.max_forward_ns = 450.0;
  end
endfunction

function automatic void dc_node_clock(int unsigned r, int unsigned j, real local_start, real ppm);
  if (r == 0) u_ring0.set_node_clock(j, local_start, ppm, u_ring0.wander_ppm_per_s);
  else u_ring1.set_node_clock(j, local_start, ppm, u_ring1.wander_ppm_per_s);
endfunction

// node rates spread evenly over +-100 ppm in a scrambled order, kept at
// least 1.5 ppm from the main device and from each neighbour ("Architecture",
// Timestamp accuracy, and design review S7); every node in wrapping gets a
// 32-bit local time that wraps at its wrap_at (simulation time)
function automatic void dc_spread_rates(int unsigned r, int unsigned wrapping[$] = {}, real wrap_at[$] = {});
  int unsigned count;
  real previous;
  count = dc_model[r].count;
  previous = 1000.0;
  for (int unsigned j = 1; j <= count; j++) begin
    real ppm;
    real start;
    ppm = -100.0 + 200.0 * real'((97 * j + 31 * r) % count) / real'(count > 1 ? count - 1 : 1);
    if (ppm > -1.5 && ppm < 1.5) ppm = ppm < 0.0 ? -1.5 : 1.5;
    if (ppm - previous > -1.5 && ppm - previous < 1.5) ppm = ppm + (ppm > 0.0 ? -1.6 : 1.6);
    start = 4096.0 * real'((j * 2654435761) % 1000003);
    foreach (wrapping[i]) if (wrapping[i] == j) start = 3.0 * 4294967296.0 - wrap_at[i] * (1.0 + 1.0e-6 * ppm);
    dc_node_clock(r, j, start, ppm);
    previous = ppm;
  end
endfunction

// start and follow

task automatic dc_start(int unsigned r);
  wait_system(model.rings[r].boundary(model.rings[r].first_cycle) + 2_000);
  dc_write(r, R_DC_CMD, 32'h1);
endtask

real dc_last_latching[RINGS];
real dc_ended_at[RINGS];

// DC_STATUS every 20 us end_at the engine ends: the round count never goes
// back and the state stays among the measuring states
task automatic dc_follow(int unsigned r, real limit_ns, output logic [31:0] status);
  real deadline;
  int last_round;
  int unsigned polls;
  deadline = $realtime + limit_ns;
  last_round = 0;
  polls = 0;
  forever begin
    #20_000.0;
    dc_read(r, R_DC_STATUS, status);
    polls++;
    checks++;
    if (int'(status[8:4]) < last_round)
      fail($sformatf("ring %0d DC_STATUS ROUND went from %0d to %0d", r, last_round, status[8:4]));
    last_round = int'(status[8:4]);
    if (status[2:0] == 3'(REF_DC_LATCHING)) dc_last_latching[r] = $realtime;
    if (status[2:0] inside {3'(REF_DC_RUNNING), 3'(REF_DC_FAILED)}) break;
    if (!(status[2:0] inside {[3'(REF_DC_LATCHING) : 3'(REF_DC_WRITING)]})) begin
      end_test($sformatf("ring %0d DC engine in state %0d after START (DC_STATUS %h)", r, status[2:0], status));
    end
    if ($realtime > deadline) begin
      end_test($sformatf("ring %0d DC engine still measuring after %0.1f ms (DC_STATUS %h)", r, limit_ns / 1.0e6,
                         status));
    end
  end
  dc_ended_at[r] = $realtime;
  $display("dc: ring %0d engine ended in state %0d after %0.3f ms, %0d polls", r, status[2:0],
           (dc_ended_at[r] - dc_last_latching[r]) / 1.0e6, polls);
endtask

// the ended status against the model, and the ring's RING_DC cause
task automatic dc_check_end(int unsigned r, logic [31:0] status, bit ok, int unsigned reason = 0);
  logic [31:0] expected;
  logic [31:0] causes;
  logic [31:0] mask;
  dc_model[r].finish(ok, reason);
  expected = dc_model[r].status_ended();
  mask = 32'h0F07_0007;
  if (ok) begin
    mask[8:4] = '1;
    expected[8:4] = 5'(dc_model[r].round_count());
  end
  check((status & mask) == (expected & mask), $sformatf("ring %0d DC_STATUS %h, expected %h under mask %h", r,
                                                       status, expected, mask));
  if (ok && status[2:0] != 3'(REF_DC_RUNNING)) end_test($sformatf("ring %0d measurement failed", r));
  reg_read(16'h0400, causes);
  check(causes[10+r] === 1'b1, $sformatf("IRQ_STATUS %h lacks RING%0d_DC", causes, r));
  reg_write(16'h0400, 32'(1) << (10 + r));
endtask

// results

real dc_worst_segment;
real dc_segment_squares;
int unsigned dc_segments;

// every entry of the DC node window against the ring's true delays and the
// registers written into the nodes
task automatic dc_check_results(int unsigned r);
  int unsigned count;
  logic [31:0] word[4];
  logic [31:0] last_segment;
  logic [31:0] reference_delay;
  longint segment_sum;
  longint forward_sum;
  real worst_path;
  real worst_offset;
  real main_now;
  real elapsed;
  real worst;
  count = dc_model[r].count;
  segment_sum = 0;
  forward_sum = 0;
  worst_path = 0.0;
  worst_offset = 0.0;
  worst = 0.0;
  elapsed = $realtime - dc_last_latching[r];
  for (int unsigned j = 0; j < count; j++) begin
    bdc_node_model node;
    real error;
    for (int unsigned w = 0; w < 4; w++) dc_read(r, 16'(int'(R_DC_NODE_WINDOW) + 16 * j + 4 * w), word[w]);
    node = node_of(r, j + 1);

    // segment j against its true delay
    error = real'(word[0]) / 256.0 - dc_model[r].segment_delay(j);
    check(error >= -DcDelayLimit && error <= DcDelayLimit, $sformatf(
          "ring %0d segment %0d delay %0.3f ns, true %0.3f ns", r, j, real'(word[0]) / 256.0,
          dc_model[r].segment_delay(j)));
    if (error < 0.0) error = -error;
    if (error > worst) worst = error;
    dc_segment_squares += error * error;
    dc_segments++;

    // path delay: as written, and the sum of the window's segments and the
    // nodes' forward times, within the rounding of each term
    check(word[1] == 32'(node.peek_field(NODE_DELAY, 4)), $sformatf(
          "ring %0d node %0d PATH_DELAY %h, node DELAY %h", r, j + 1, word[1], node.peek_field(NODE_DELAY, 4)));
    segment_sum += longint'(word[0]);
    if (j > 0) forward_sum += longint'($rtoi(node_of(r, j).forward_ns * 256.0 + 0.5));
    check(longint'(word[1]) - (segment_sum + forward_sum) <= longint'(j) + 2
          && (segment_sum + forward_sum) - longint'(word[1]) <= longint'(j) + 2, $sformatf(
          "ring %0d node %0d PATH_DELAY %0d units, segments and forward times sum to %0d", r, j + 1, word[1],
          segment_sum + forward_sum));
    error = real'(word[1]) / 256.0 - dc_model[r].path_from_p(j + 1);
    if (error < 0.0) error = -error;
    if (error > worst_path) worst_path = error;
    check(node.hold() == 1'b0, $sformatf("ring %0d node %0d left with HOLD set", r, j + 1));

    // offset: as written, and the node's time then that of the main device,
    // apart from the node's drift since the latch rounds ended
    check({word[3], word[2]} == 64'(node.time_offset()), $sformatf(
          "ring %0d node %0d OFFSET %h%h, node OFFSET %h", r, j + 1, word[3], word[2], node.time_offset()));
    main_now = $realtime + clock_offset;
    elapsed = $realtime - dc_last_latching[r];
    error = node.system_time($realtime) - main_now;
    if (error < 0.0) error = -error;
    if (error > worst_offset) worst_offset = error;
    check(error <= 16.0 + 110.0e-6 * elapsed, $sformatf(
          "ring %0d node %0d system time %0.1f ns from the main device's after its offset was written", r,
          j + 1, error));
  end
  dc_read(r, R_DC_LAST_SEGMENT, last_segment);
  begin
    real error;
    error = real'(last_segment) / 256.0 - dc_model[r].segment_delay(count);
    check(error >= -DcDelayLimit && error <= DcDelayLimit, $sformatf(
          "ring %0d last segment delay %0.3f ns, true %0.3f ns", r, real'(last_segment) / 256.0,
          dc_model[r].segment_delay(count)));
    if (error < 0.0) error = -error;
    if (error > worst) worst = error;
    dc_segment_squares += error * error;
    dc_segments++;
  end
  dc_read(r, R_DC_REF_DELAY, reference_delay);
  check(reference_delay == 32'(node_of(r, 1).peek_field(NODE_DELAY, 4)), $sformatf(
        "ring %0d DC_REF_DELAY %h, node 1 DELAY %h", r, reference_delay, node_of(r, 1).peek_field(NODE_DELAY, 4)));
  if (count < 256) begin
    for (int unsigned w = 0; w < 4; w++) begin
      dc_read(r, 16'(int'(R_DC_NODE_WINDOW) + 16 * count + 4 * w), word[w]);
      check(word[w] == 32'h0, $sformatf("ring %0d node window entry %0d word %0d reads %h", r, count, w, word[w]));
    end
  end
  if (worst > dc_worst_segment) dc_worst_segment = worst;
  $display("dc delay: ring %0d, %0d nodes: %0d segments, worst error %0.3f ns (limit %0.1f ns)", r, count,
           count + 1, worst, DcDelayLimit);
  $display("dc delay: ring %0d path delays, worst error %0.3f ns; node times %0.1f ns from the main device at most, %0.3f ms after the last rounds",
           r, worst_path, worst_offset, elapsed / 1.0e6);
endtask

// wraps of the 32-bit node times: each listed node's latches are watched,
// and a wrap between the two latches of one round counts as mid-round
int unsigned dc_wraps;
int unsigned dc_mid_round_wraps;

task automatic dc_watch_wraps(int unsigned r, int unsigned nodes[$], real end_at);
  logic [31:0] last_0[$];
  logic [31:0] last_1[$];
  bit fresh_0[$];
  bit seen_wrap[$];
  foreach (nodes[i]) begin
    last_0.push_back(node_of(r, nodes[i]).latched(0));
    last_1.push_back(node_of(r, nodes[i]).latched(1));
    fresh_0.push_back(1'b0);
    seen_wrap.push_back(1'b0);
  end
  while ($realtime < end_at) begin
    #5_000.0;
    foreach (nodes[i]) begin
      bdc_node_model node;
      logic [31:0] now_0;
      logic [31:0] now_1;
      node = node_of(r, nodes[i]);
      now_0 = node.latched(0);
      now_1 = node.latched(1);
      if (now_0 != last_0[i]) begin
        if (now_0 < last_0[i] && !seen_wrap[i]) begin
          seen_wrap[i] = 1'b1;
          dc_wraps++;
          $display("dc wrap: ring %0d node %0d wrapped between rounds", r, nodes[i]);
        end
        last_0[i] = now_0;
        fresh_0[i] = 1'b1;
      end
      if (now_1 != last_1[i]) begin
        if (fresh_0[i] && now_1 < now_0 && !seen_wrap[i]) begin
          seen_wrap[i] = 1'b1;
          dc_wraps++;
          dc_mid_round_wraps++;
          $display("dc wrap: ring %0d node %0d wrapped in mid-round, RECEIVE_TIME_0 %0d, RECEIVE_TIME_1 %0d", r,
                   nodes[i], now_0, now_1);
        end
        last_1[i] = now_1;
        fresh_0[i] = 1'b0;
      end
    end
  end
endtask

// time datagrams

int unsigned dc_system_frames[RINGS];

// slot 0 frames on P: the two time datagrams in the forms of the ring, and
// the egress timestamp of the copy in both, against the launch time
task automatic dc_watch_system_frames(int unsigned r, bit reference_ring, real end_at);
  while ($realtime < end_at) begin
    bdc_model_frame frame;
    get_transmitted(r, 0, frame);
    if (!frame.cyclic() || frame.data.size() < 62) continue;
    dc_check_time_datagrams(r, reference_ring, frame, 1'b0);
  end
endtask

function automatic void dc_check_time_datagrams(int unsigned r, bit reference_ring, bdc_model_frame frame,
                                                bit s_copy, int broken_at = -1, bit written = 1'b1);
  bdc_ref_time_forms_t forms;
  longint stamp;
  longint launch;
  longint n;
  bit source_ok;
  bit main_ok;
  forms = dc_model[r].forms(reference_ring, s_copy, broken_at, written);
  checks++;
  dc_system_frames[r]++;
  source_ok = frame.data[DG_AREA_OFFSET] == (forms.source_ref_time ? CMD_REF_TIME : CMD_NOP)
      && frame.get32(DG_AREA_OFFSET + 2) == {16'h0000, DcRefAddress} && frame.get16(DG_AREA_OFFSET + 6) == 16'd8
      && frame.get16(DG_AREA_OFFSET + 8) == 16'd0 && (frame.data[DG_AREA_OFFSET+1] & MORE_FOLLOWS) != 0;
  main_ok = frame.data[DG_AREA_OFFSET+20] == (forms.main_ref_time ? CMD_REF_TIME : CMD_NOP)
      && frame.get32(DG_AREA_OFFSET + 22) == 32'h0000_FFFF && frame.get16(DG_AREA_OFFSET + 26) == 16'd8
      && frame.get16(DG_AREA_OFFSET + 28) == 16'd0;
  if (!source_ok || !main_ok) begin
    fail($sformatf("ring %0d %s copy of the system frame at %0.1f ns: time datagrams %02h %h and %02h %h, expected %s and %s",
                   r, s_copy ? "S" : "P", frame.sfd_time, frame.data[DG_AREA_OFFSET], frame.get32(DG_AREA_OFFSET + 2),
                   frame.data[DG_AREA_OFFSET+20], frame.get32(DG_AREA_OFFSET + 22),
                   forms.source_ref_time ? "REF_TIME" : "NOP", forms.main_ref_time ? "REF_TIME" : "NOP"));
    return;
  end

  // both carry the egress timestamp; slot 0 launches on the boundary, and
  // its SFD edge is 64 ns after the first preamble byte
  stamp = dc_u64(frame, DG_AREA_OFFSET + 10);
  n = (stamp - 64 - longint'(model.rings[r].start_ns) + longint'(DcFastCycle) / 2) / longint'(DcFastCycle);
  launch = longint'(model.rings[r].start_ns) + n * longint'(DcFastCycle) + 64;
  check(dc_u64(frame, DG_AREA_OFFSET + 30) == stamp, $sformatf(
        "ring %0d system frame: main-time data %0d, source data %0d", r, dc_u64(frame, DG_AREA_OFFSET + 30),
        stamp));
  check(stamp - launch >= -4 && stamp - launch <= 5, $sformatf(
        "ring %0d system frame egress timestamp %0d, %0d ns from its launch SFD", r, stamp, stamp - launch));
endfunction

// latch inputs and sync outputs

// edges on latch_in[k] at the given simulation times, recorded in order
real dc_latch_edges[PORTS][$];

task automatic dc_latch_pulse(int unsigned k, real rise_at, real fall_at);
  if (rise_at > $realtime) #(rise_at - $realtime);
  latch_in[k] = 1'b1;
  dc_latch_edges[k].push_back($realtime);
  if (fall_at > $realtime) #(fall_at - $realtime);
  latch_in[k] = 1'b0;
  dc_latch_edges[k].push_back($realtime);
endtask

task automatic dc_latch_record(int unsigned k, output logic [31:0] status, output longint rise,
                               output longint fall);
  logic [31:0] low;
  logic [31:0] high;
  reg_read(16'(16'h0384 + 32 * k), status);
  reg_read(16'(16'h0388 + 32 * k), low);
  reg_read(16'(16'h038C + 32 * k), high);
  rise = longint'({high, low});
  reg_read(16'(16'h0390 + 32 * k), low);
  reg_read(16'(16'h0394 + 32 * k), high);
  fall = longint'({high, low});
  reg_write(16'(16'h0384 + 32 * k), 32'hF);
endtask

// rising and falling edges of sync_out[k], in simulation time
real dc_sync_rises[PORTS][$];
real dc_sync_falls[PORTS][$];
bit dc_sync_watch = 1'b0;

int unsigned dc_sync_count[2] = '{0, 0};
real dc_sync_last[2];
event dc_sync_rose;
event dc_sync_tick;

initial forever #10_000.0 ->dc_sync_tick;

always @(posedge sync_out[0]) begin
  dc_sync_count[0]++;
  dc_sync_last[0] = $realtime;
  if (dc_sync_watch) dc_sync_rises[0].push_back($realtime);
  ->dc_sync_rose;
end
always @(negedge sync_out[0]) if (dc_sync_watch) dc_sync_falls[0].push_back($realtime);
always @(posedge sync_out[1]) begin
  dc_sync_count[1]++;
  dc_sync_last[1] = $realtime;
  if (dc_sync_watch) dc_sync_rises[1].push_back($realtime);
  ->dc_sync_rose;
end
always @(negedge sync_out[1]) if (dc_sync_watch) dc_sync_falls[1].push_back($realtime);

// sync_out[0] drives latch_in[0] 0.4 ns later, so that the latch records the
// sync edges in the block's own time
bit dc_sync_loop = 1'b0;
always @(sync_out[0]) if (dc_sync_loop) latch_in[0] <= #0.4 sync_out[0];

// latch pulses on input k at odd instants, each record read and cleared
// after its pulse
real dc_latch_at[$];
longint dc_latch_stamp[$];

task automatic dc_latch_series(int unsigned k, int unsigned pulses);
  for (int unsigned c = 0; c < pulses; c++) begin
    logic [31:0] latch_status;
    longint rise;
    longint fall;
    real rise_at;
    real fall_at;
    rise_at = $realtime + 20_000.0 + 1.0e3 * real'(c % 17) + 0.137 * real'(c % 13);
    fall_at = rise_at + 2_500.0 + 0.291 * real'(c % 7);
    dc_latch_pulse(k, rise_at, fall_at);
    #2_000.0;
    dc_latch_record(k, latch_status, rise, fall);
    checks++;
    if (latch_status[3:0] != 4'b0011) begin
      fail($sformatf("LATCH_STATUS[%0d] %h after one pulse", k, latch_status));
      continue;
    end
    dc_latch_at.push_back(rise_at);
    dc_latch_stamp.push_back(rise);
    dc_latch_at.push_back(fall_at);
    dc_latch_stamp.push_back(fall);
  end
endtask

// block time at simulation time at, from the rising edges of sync_out[0]
// around it, each at its programmed time plus the output path; -1 if none
function automatic real dc_block_time(real at, real phase_ns);
  for (int i = 0; i + 1 < dc_sync_rises[0].size(); i++) begin
    real first_at;
    real second_at;
    real first_time;
    real second_time;
    first_at = dc_sync_rises[0][i];
    second_at = dc_sync_rises[0][i+1];
    if (at < first_at || at >= second_at) continue;
    first_time = dc_programmed(first_at, phase_ns) + DcSyncEdgeLate;
    second_time = dc_programmed(second_at, phase_ns) + DcSyncEdgeLate;
    return first_time + (at - first_at) * (second_time - first_time) / (second_at - first_at);
  end
  return -1.0;
endfunction

// programmed time of the sync edge of ring 0 nearest to simulation time at,
// found through the reference node's time
function automatic real dc_programmed(real at, real phase_ns);
  real reference_time;
  longint n;
  reference_time = dc_model[0].system_time(1, at);
  n = longint'($floor((reference_time - real'(model.rings[0].start_ns) - phase_ns) / real'(DcFastCycle) + 0.5));
  return real'(model.rings[0].start_ns) + real'(n) * real'(DcFastCycle) + phase_ns;
endfunction

// each latch record within the resolution of "Interface", Latch inputs, of
// the block time at its pin edge (one more ns for the whole-ns record, and
// the spread of the sync edge on either side); also the figure against the
// reference node's true time
function automatic void dc_check_latches(int unsigned k, bit against_reference);
  real worst;
  real square;
  worst = 0.0;
  square = 0.0;
  foreach (dc_latch_at[i]) begin
    real block;
    real error;
    block = dc_block_time(dc_latch_at[i], 3_000.0);
    checks++;
    if (block < 0.0) begin
      fail($sformatf("latch edge at %0.1f ns has no sync edges around it", dc_latch_at[i]));
      continue;
    end
    error = real'(dc_latch_stamp[i]) - block;
    if (error < -1.0 - CorePeriod / 2.0 || error > 4.17 + CorePeriod / 2.0)
      fail($sformatf("latch input %0d stamped %0d, %0.2f ns from the block time at its edge", k, dc_latch_stamp[i],
                     error));
    if (against_reference) begin
      error = real'(dc_latch_stamp[i]) - dc_model[0].system_time(1, dc_latch_at[i]);
      square += error * error;
      if (error < 0.0) error = -error;
      if (error > worst) worst = error;
    end
  end
  if (against_reference && dc_latch_at.size() > 0)
    $display("dc latch: %0d edges, stamps within %0.2f ns of the reference node's time, %0.2f ns RMS",
             dc_latch_at.size(), worst, $sqrt(square / real'(dc_latch_at.size())));
  check(dc_latch_at.size() > 0, "no latch edge recorded");
endfunction

function automatic void dc_flush(int unsigned r);
  if (r == 0) begin
    u_ring0.u_phy_p.monitor.frames.delete();
    u_ring0.u_phy_s.monitor.frames.delete();
  end else begin
    u_ring1.u_phy_p.monitor.frames.delete();
    u_ring1.u_phy_s.monitor.frames.delete();
  end
endfunction

// the next rising edge of sync_out[k]; a pulse missing for two fast
// cycles ends the test
task automatic dc_sync_edge(int unsigned k, output real edge_at);
  real limit;
  int unsigned count_before;
  count_before = dc_sync_count[k];
  limit = $realtime + 2.0 * real'(DcFastCycle) + 10_000.0;
  // Sleeps until a pulse or the last tick before the limit, then takes the
  // clock edges that a poll on every edge would have taken.
  while (dc_sync_count[k] == count_before && $realtime < limit - 20_000.0) @(dc_sync_rose or dc_sync_tick);
  do @(posedge clk); while (dc_sync_count[k] == count_before && $realtime < limit);
  if (dc_sync_count[k] == count_before) end_test($sformatf("no pulse on sync_out[%0d] for two fast cycles", k));
  edge_at = dc_sync_last[k];
endtask

task automatic dc_sync_cycles(int unsigned cycles);
  real edge_at;
  repeat (cycles) dc_sync_edge(0, edge_at);
endtask

// ring-by-ring sync figure over a window of cycles of the reference ring:
// at every rising edge of sync_out[0] each node against node 1 of ring 0, and
// the main device's time at the edge against node 1's true time
real dc_main_errors[$];
real dc_worst_node;

task automatic dc_sync_window(int unsigned cycles, bit use_ring1, string label);
  real node_worst[RINGS];
  real main_sum;
  real main_square;
  real main_worst;
  int unsigned first;
  first = dc_main_errors.size();
  node_worst = '{0.0, 0.0};
  main_sum = 0.0;
  main_square = 0.0;
  main_worst = 0.0;
  for (int unsigned c = 0; c < cycles; c++) begin
    real edge_at;
    real reference_time;
    real programmed;
    longint n;
    dc_sync_edge(0, edge_at);
    reference_time = dc_model[0].system_time(1, edge_at);
    programmed = dc_programmed(edge_at, 3_000.0);
    n = longint'((programmed - 3_000.0 - real'(model.rings[0].start_ns)) / real'(DcFastCycle));
    dc_main_errors.push_back(reference_time - (programmed + DcSyncEdgeLate));
    for (int unsigned r = 0; r < RINGS; r++) begin
      if (r == 1 && !use_ring1) continue;
      for (int unsigned j = 1; j <= dc_model[r].count; j++) begin
        real error;
        error = dc_model[r].system_time(j, edge_at) - reference_time;
        if (error < 0.0) error = -error;
        checks++;
        if (error > node_worst[r]) node_worst[r] = error;
        if (error > DcNodeLimit)
          fail($sformatf("%s: ring %0d node %0d %0.2f ns from the reference node in cycle %0d", label, r, j, error, n));
      end
    end
  end
  for (int i = first; i < dc_main_errors.size(); i++) begin
    real error;
    error = dc_main_errors[i];
    main_sum += error;
    main_square += error * error;
    if (error < 0.0) error = -error;
    if (error > main_worst) main_worst = error;
  end
  main_square = $sqrt(main_square / real'(cycles));
  $display("dc sync: %s: %0d cycles, ring 0 nodes within %0.2f ns of the reference node (limit %0.1f ns)", label,
           cycles, node_worst[0], DcNodeLimit);
  if (use_ring1)
    $display("dc sync: %s: %0d cycles, ring 1 nodes within %0.2f ns of the reference node (limit %0.1f ns)", label,
             cycles, node_worst[1], DcNodeLimit);
  $display("dc sync: %s: main device %0.2f ns RMS from the reference node (limit %0.1f ns), worst %0.2f ns, mean %0.2f ns",
           label, main_square, DcMainRmsLimit, main_worst, main_sum / real'(cycles));
  check(main_square <= DcMainRmsLimit, $sformatf("%s: main device %0.2f ns RMS from the reference node", label,
                                                 main_square));
  if (node_worst[0] > dc_worst_node) dc_worst_node = node_worst[0];
  if (node_worst[1] > dc_worst_node) dc_worst_node = node_worst[1];
endtask

// servo settings: the gains of the servo's own closed-loop tests
task automatic dc_servo_on();
  reg_write(16'h0204, DcServoKp);
  reg_write(16'h0208, DcServoKi);
  reg_write(16'h0200, 32'h0000_0005);
  dc_sync_out(0, 32'h1, 3_000, 1_000);
endtask

task automatic dc_sync_out(int unsigned k, logic [31:0] control, int unsigned phase_ns, int unsigned width_ns);
  reg_write(16'(16'h0300 + 16 * k), control);
  reg_write(16'(16'h0304 + 16 * k), phase_ns);
  reg_write(16'(16'h0308 + 16 * k), width_ns);
  sync_registers();
endtask

// tests

// delay: a 256-node ring with rates spread over +-100 ppm and a short ring,
// measured together, with node times wrapping 2^32 during the rounds
task automatic test_dc_delay();
  logic [31:0] status[RINGS];
  int unsigned wrapping[RINGS][$];
  real wrap_at[RINGS][$];
  real start_at;
  reset_all();
  dc_short_hops(1);
  build_ring(0, 8, 4);
  build_ring(1, 256, 4);
  wait_ready();
  calibrate_time();
  dc_ring(0, 8, 100_000);
  dc_ring(1, 256, 250_000);
  start_ring(0);
  start_ring(1);
  start_at = sim_of(model.rings[1].boundary(model.rings[1].first_cycle));

  // Wraps between rounds on the short ring. On the long ring round k starts
  // no earlier than k x 2^20 ns after the first ("DC engine", Measurement),
  // and node 16k + 8 wraps halfway between its two latches of round k, which
  // lie some 0.1 ms apart there.
  for (int unsigned i = 0; i < 3; i++) begin
    wrapping[0].push_back(2 + 3 * i);
    wrap_at[0].push_back(start_at + 2.0e6 + 5.3e6 * real'(i));
  end
  for (int unsigned k = 0; k < 16; k++) begin
    int unsigned j;
    j = 16 * k + 8;
    wrapping[1].push_back(j);
    wrap_at[1].push_back(start_at + 5_000.0 + real'(k) * 1048576.0
                         + 0.5 * (dc_model[1].path_from_p(j) + dc_model[1].loop_time() + 3_000.0
                                  + dc_model[1].path_from_s(j)));
  end
  dc_spread_rates(0, wrapping[0], wrap_at[0]);
  dc_spread_rates(1, wrapping[1], wrap_at[1]);

  fork
    dc_watch_wraps(0, wrapping[0], start_at + 30.0e6);
    dc_watch_wraps(1, wrapping[1], start_at + 30.0e6);
  join_none
  fork
    begin
      dc_start(0);
      dc_follow(0, 30.0e6, status[0]);
    end
    begin
      dc_start(1);
      dc_follow(1, 30.0e6, status[1]);
    end
  join
  for (int unsigned r = 0; r < RINGS; r++) dc_check_end(r, status[r], 1'b1);
  for (int unsigned r = 0; r < RINGS; r++) dc_check_results(r);
  $display("dc delay: %0d segments, worst error %0.3f ns, RMS %0.3f ns (limit %0.1f ns)", dc_segments,
           dc_worst_segment, $sqrt(dc_segment_squares / real'(dc_segments)), DcDelayLimit);
  $display("dc wrap: %0d nodes wrapped during the latch sequence, %0d of them in mid-round", dc_wraps,
           dc_mid_round_wraps);
  check(dc_mid_round_wraps >= 8, "fewer than eight nodes wrapped in mid-round, so the case was not reached");
  for (int unsigned r = 0; r < RINGS; r++) ring_write(r, R_CTRL, 32'h0);
  sync_registers();
endtask

// both rings measured, the servo tracking node 1 of ring 0, and ring 1 on
// the main device's time; 200 cycles of the sync figure after convergence,
// with latch edges stamped against the reference node's true time
localparam int unsigned DcWarmCycles = 160;
localparam int unsigned DcSyncCycles = 200;

task automatic test_dc_sync();
  logic [31:0] status[RINGS];
  logic [31:0] value;
  reset_all();
  build_ring(0, 8, 4);
  build_ring(1, 16, 4);
  wait_ready();
  calibrate_time();
  dc_ring(0, 8, 100_000);
  dc_ring(1, 16, 100_000);
  dc_servo_on();
  reg_write(16'h03A0, 32'h3);
  start_ring(0);
  start_ring(1);
  fork
    begin
      dc_start(0);
      dc_follow(0, 30.0e6, status[0]);
    end
    begin
      dc_start(1);
      dc_follow(1, 30.0e6, status[1]);
    end
  join
  for (int unsigned r = 0; r < RINGS; r++) dc_check_end(r, status[r], 1'b1);
  dc_flush(0);
  dc_flush(1);
  fork
    dc_watch_system_frames(0, 1'b1, $realtime + 3.0e6);
    dc_watch_system_frames(1, 1'b0, $realtime + 3.0e6);
  join_none

  // convergence, then the window
  dc_sync_cycles(DcWarmCycles);
  reg_read(16'h0214, value);
  check(value[0] === 1'b1 && value[1] === 1'b0, $sformatf("SERVO_STATUS %h after %0d cycles", value, DcWarmCycles));
  reg_read(16'h0220, value);
  check(value >= DcWarmCycles - 10, $sformatf("SERVO_SAMPLES %0d after %0d cycles", value, DcWarmCycles));
  reg_read(16'h0228, value);
  $display("dc sync: servo stepped %0d times during convergence", value);
  // one sync edge is recorded ahead of the first latch pulse, which gives
  // the block time at that pulse
  dc_sync_rises[0].delete();
  dc_sync_watch = 1'b1;
  dc_sync_cycles(1);
  fork
    dc_sync_window(DcSyncCycles, 1'b1, "ring 0 reference");
    dc_latch_series(1, DcSyncCycles / 5);
  join
  dc_sync_watch = 1'b0;
  dc_check_latches(1, 1'b1);
  $display("dc sync: reference time checked in %0d system frames of ring 0 and %0d of ring 1", dc_system_frames[0],
           dc_system_frames[1]);
  check(dc_system_frames[0] > 50 && dc_system_frames[1] > 50, "too few system frames checked");
  for (int unsigned r = 0; r < RINGS; r++) ring_write(r, R_CTRL, 32'h0);
  sync_registers();
endtask

// R6 and hold: a ring on long cables keeps about three system frames in
// flight; every node steps 40 us at once, which must give exactly one servo
// step, and then the reference time is withheld for 48 cycles
task automatic dc_servo_counts(output logic [31:0] steps, output logic [31:0] discards, output logic [31:0] samples,
                               output logic [7:0] epoch);
  logic [31:0] value;
  reg_read(16'h0228, steps);
  reg_read(16'h0224, discards);
  reg_read(16'h0220, samples);
  reg_read(16'h0100, value);
  reg_read(16'h010C, value);
  epoch = value[7:0];
endtask

task automatic test_dc_servo();
  logic [31:0] status;
  logic [31:0] steps[3];
  logic [31:0] discards[3];
  logic [31:0] samples[3];
  logic [7:0] epoch[3];
  logic [31:0] rate;
  logic [31:0] held_rate;
  logic [31:0] value;
  real flight;
  reset_all();
  u_ring0.min_cable_ns = 11_000.0;
  u_ring0.max_cable_ns = 13_000.0;
  build_ring(0, 6, 4);
  wait_ready();
  calibrate_time();
  dc_ring(0, 6, 200_000);
  dc_servo_on();
  start_ring(0);
  flight = dc_model[0].loop_time();
  $display("dc servo: ring 0 loop %0.1f us, %0.1f system frames in flight", flight / 1.0e3,
           flight / real'(DcFastCycle));
  check(flight > 2.0 * real'(DcFastCycle), "ring too short to keep system frames in flight");
  dc_start(0);
  dc_follow(0, 30.0e6, status);
  dc_check_end(0, status, 1'b1);
  dc_sync_cycles(120);
  dc_sync_window(30, 1'b0, "before the step");

  // every node 40 us ahead at once
  reg_write(16'h0400, 32'h000C_0000);
  dc_servo_counts(steps[0], discards[0], samples[0], epoch[0]);
  for (int unsigned j = 1; j <= dc_model[0].count; j++) begin
    bdc_node_model node;
    node = node_of(0, j);
    node.poke_field(NODE_OFFSET, node.time_offset() + 40_000, 8, $realtime);
  end
  dc_sync_cycles(12);
  dc_servo_counts(steps[1], discards[1], samples[1], epoch[1]);
  reg_read(16'h0400, value);
  check(steps[1] == steps[0] + 1, $sformatf("SERVO_STEPS went from %0d to %0d after the 40 us step", steps[0],
                                            steps[1]));
  check(epoch[1] == epoch[0] + 8'd1, $sformatf("TIME_EPOCH went from %0d to %0d", epoch[0], epoch[1]));
  check(discards[1] > discards[0], $sformatf("SERVO_DISCARDS stayed %0d, so no frame was in flight across the step",
                                             discards[0]));
  check(value[18] === 1'b1, $sformatf("IRQ_STATUS %h lacks SERVO_STEP", value));
  $display("dc servo: the 40 us step gave %0d servo step, %0d samples discarded, epoch %0d to %0d",
           steps[1] - steps[0], discards[1] - discards[0], epoch[0], epoch[1]);
  dc_sync_cycles(40);
  dc_servo_counts(steps[2], discards[2], samples[2], epoch[2]);
  check(steps[2] == steps[1] && epoch[2] == epoch[1], $sformatf(
        "SERVO_STEPS %0d and TIME_EPOCH %0d after the step settled, expected %0d and %0d", steps[2], epoch[2],
        steps[1], epoch[1]));
  dc_sync_window(30, 1'b0, "after the step");

  // samples stop: no reference time for 48 cycles, the rate holds
  dc_write(0, R_DC_CTRL, {DcRefAddress, 16'h0000});
  dc_sync_cycles(8);
  reg_read(16'h0124, held_rate);
  dc_servo_counts(steps[0], discards[0], samples[0], epoch[0]);
  for (int unsigned i = 0; i < 4; i++) begin
    dc_sync_cycles(10);
    reg_read(16'h0124, rate);
    check(rate == held_rate, $sformatf("TIME_RATE %0d while samples stopped, held %0d", $signed(rate),
                                       $signed(held_rate)));
  end
  reg_read(16'h0214, status);
  check(status[1] === 1'b1, $sformatf("SERVO_STATUS %h without samples, HOLD expected", status));
  reg_read(16'h0400, value);
  check(value[19] === 1'b1, $sformatf("IRQ_STATUS %h lacks SERVO_HOLD", value));
  dc_servo_counts(steps[1], discards[1], samples[1], epoch[1]);
  check(samples[1] == samples[0] && steps[1] == steps[0], $sformatf(
        "SERVO_SAMPLES %0d to %0d and SERVO_STEPS %0d to %0d while no reference time was sent", samples[0],
        samples[1], steps[0], steps[1]));

  // samples resume: tracking without a step
  dc_write(0, R_DC_CTRL, {DcRefAddress, 16'h0001});
  dc_sync_cycles(40);
  dc_servo_counts(steps[2], discards[2], samples[2], epoch[2]);
  reg_read(16'h0214, status);
  check(steps[2] == steps[1] && samples[2] > samples[1] + 30 && status[1] === 1'b0, $sformatf(
        "after samples resumed: SERVO_STEPS %0d to %0d, SERVO_SAMPLES %0d to %0d, SERVO_STATUS %h", steps[1],
        steps[2], samples[1], samples[2], status));
  $display("dc servo: rate held at %0d for 48 cycles without samples, then %0d samples and no step",
           $signed(held_rate), samples[2] - samples[1]);
  dc_sync_window(30, 1'b0, "after the hold");
  ring_write(0, R_CTRL, 32'h0);
  sync_registers();
endtask

// sync pulses and latches against system time with the servo off, where
// system time is simulation time plus the snapshot offset, across a
// forward and a backward software step
localparam int unsigned DcPulseCycles = 24;

task automatic test_dc_pulse();
  longint step_total;
  real step_windows[$];
  longint step_amounts[$];
  int unsigned slow_multiple;
  real best;
  reset_all();
  build_ring(0, 4, 4);
  wait_ready();
  calibrate_time();
  slow_multiple = 4;
  set_ring(0, DcFastCycle, slow_multiple, 12_000, 100_000);
  set_desc(0, 0, CMD_BC_RD, {16'(NODE_TYPE), 16'h0000}, 4, 0, 0, 0, 2);
  set_slot(0, 0, 0, 0, 1);
  commit_table(0, 1'b0);
  dc_sync_out(0, 32'h1, 3_000, 1_000);
  dc_sync_out(1, 32'h3, 7_000, 45_000);
  reg_write(16'h0380, 32'h3);
  reg_write(16'h03A0, 32'h3);
  sync_registers();
  dc_sync_loop = 1'b1;
  dc_sync_watch = 1'b1;
  start_ring(0);

  // one pin pulse per cycle on latch input 1, the loop-back record of input 0
  // read after each sync pulse, and two steps in mid-cycle
  step_total = 0;
  for (int unsigned c = 0; c < DcPulseCycles; c++) begin
    logic [31:0] latch_status;
    longint rise;
    longint fall;
    real edge_at;
    dc_sync_edge(0, edge_at);
    #3_000.0;
    dc_latch_record(0, latch_status, rise, fall);
    dc_check_loop_record(latch_status, rise, fall);
    dc_latch_pulse(1, edge_at + 6_000.0 + 0.31 * real'(c), edge_at + 6_500.0 + 1.07 * real'(c));
    #1_000.0;
    dc_latch_record(1, latch_status, rise, fall);
    checks++;
    if (latch_status[3:0] != 4'b0011) fail($sformatf("LATCH_STATUS[1] %h after one pulse", latch_status));
    dc_latch_at.push_back(dc_latch_edges[1][$-1]);
    dc_latch_stamp.push_back(rise);
    dc_latch_at.push_back(dc_latch_edges[1][$]);
    dc_latch_stamp.push_back(fall);
    // the steps fall in cycles where the slow output is low
    if (c == 10 || c == 18) begin
      longint amount;
      amount = c == 10 ? 64'sd12_345 : -64'sd20_000;
      if (edge_at + 11_000.0 > $realtime) #(edge_at + 11_000.0 - $realtime);
      reg_write(16'h0118, amount[31:0]);
      reg_write(16'h011C, amount[63:32]);
      sync_registers();
      step_windows.push_back($realtime);
      reg_write(16'h0120, 32'h2);
      sync_registers();
      step_windows.push_back($realtime);
      step_amounts.push_back(amount);
      step_total += amount;
    end
  end
  dc_sync_watch = 1'b0;
  dc_sync_loop = 1'b0;

  // the best of the snapshot's clock offsets must place every edge
  best = 1.0e9;
  foreach (clock_offsets[o]) begin
    real worst;
    worst = dc_pulse_misfit(clock_offsets[o], step_windows, step_amounts, 1'b0);
    if (worst < best) best = worst;
  end
  checks++;
  if (best > 0.0) begin
    foreach (clock_offsets[o]) void'(dc_pulse_misfit(clock_offsets[o], step_windows, step_amounts, 1'b1));
    fail($sformatf("no clock offset places every sync and latch edge, %0.3f ns off at best", best));
  end
  $display("dc pulse: %0d fast pulses and %0d slow pulses in phase and width, %0d latch edges, across steps of %0d and %0d ns",
           dc_sync_rises[0].size(), dc_sync_rises[1].size(), dc_latch_at.size(), step_amounts[0], step_amounts[1]);
  check(dc_sync_rises[1].size() >= DcPulseCycles / slow_multiple - 1 && dc_sync_rises[1].size() <=
        DcPulseCycles / slow_multiple + 1, $sformatf("%0d slow pulses in %0d fast cycles", dc_sync_rises[1].size(),
                                                    DcPulseCycles));
  ring_write(0, R_CTRL, 32'h0);
  sync_registers();
endtask

// the loop-back record of input 0 in the block's own time: rise and fall
// each two to three core cycles after their programmed times, plus the 0.4 ns
// of the loop and the latch resolution
function automatic void dc_check_loop_record(logic [31:0] latch_status, longint rise, longint fall);
  longint boundary;
  longint n;
  checks++;
  if (latch_status[3:0] != 4'b0011) begin
    fail($sformatf("LATCH_STATUS[0] %h after one sync pulse", latch_status));
    return;
  end
  n = (rise - 3_000 - longint'(model.rings[0].start_ns) + longint'(DcFastCycle) / 2) / longint'(DcFastCycle);
  boundary = longint'(model.rings[0].start_ns) + n * longint'(DcFastCycle);
  if (real'(rise - boundary - 3_000) < 2.0 * CorePeriod - 1.0 || real'(rise - boundary - 3_000) > 3.0 * CorePeriod
      + 0.4 + 4.17)
    fail($sformatf("sync rise stamped %0d ns after its programmed time", rise - boundary - 3_000));
  if (real'(fall - rise - 1_000) < -CorePeriod - 1.0 || real'(fall - rise - 1_000) > CorePeriod + 1.0)
    fail($sformatf("sync pulse stamped %0d ns wide, programmed 1000", fall - rise));
endfunction

// worst distance of any edge outside its window for one clock offset, with
// the steps added after their windows; zero when every edge fits
function automatic real dc_pulse_misfit(real offset, real step_windows[$], longint step_amounts[$], bit show);
  real worst;
  worst = 0.0;
  for (int unsigned k = 0; k < 2; k++) begin
    real phase;
    real width;
    longint last_n;
    phase = k == 0 ? 3_000.0 : 7_000.0;
    width = k == 0 ? 1_000.0 : 45_000.0;
    last_n = -1;
    foreach (dc_sync_rises[k][i]) begin
      real block;
      real boundary_time;
      real late;
      longint n;
      if (dc_near_step(dc_sync_rises[k][i], step_windows)) continue;
      block = dc_step_time(dc_sync_rises[k][i], offset, step_windows, step_amounts);
      n = longint'($floor((block - phase - real'(model.rings[0].start_ns)) / real'(DcFastCycle) + 0.5));
      boundary_time = real'(model.rings[0].start_ns) + real'(n) * real'(DcFastCycle);
      late = block - boundary_time - phase;
      if (n <= last_n) begin
        if (1.0 > worst) worst = 1.0;
        if (show) $display("dc pulse: sync %0d pulsed twice for cycle %0d", k, n);
      end
      last_n = n;
      if (late < 2.0 * CorePeriod - 0.01 && 2.0 * CorePeriod - 0.01 - late > worst) worst = 2.0 * CorePeriod - late;
      if (late > 3.0 * CorePeriod + 0.01 && late - 3.0 * CorePeriod > worst) worst = late - 3.0 * CorePeriod;
      if (k == 1 && n % 4 != 0 && 1.0 > worst) worst = 1.0;
      if (show && (late < 2.0 * CorePeriod - 0.01 || late > 3.0 * CorePeriod + 0.01 || (k == 1 && n % 4 != 0)))
        $display("dc pulse: offset %0.3f: sync %0d rise of cycle %0d %0.3f ns after its programmed time", offset, k,
                 n, late);
      if (i < dc_sync_falls[k].size()) begin
        late = dc_sync_falls[k][i] - dc_sync_rises[k][i] - width;
        if (late < -CorePeriod - 0.01 || late > CorePeriod + 0.01) begin
          if ((late < 0.0 ? -late : late) > worst) worst = late < 0.0 ? -late : late;
          if (show) $display("dc pulse: sync %0d pulse of cycle %0d %0.3f ns off its width", k, n, late);
        end
      end
    end
  end
  foreach (dc_latch_at[i]) begin
    real late;
    if (dc_near_step(dc_latch_at[i], step_windows)) continue;
    late = real'(dc_latch_stamp[i]) - dc_step_time(dc_latch_at[i], offset, step_windows, step_amounts);
    if (late < -1.0 && -1.0 - late > worst) worst = -1.0 - late;
    if (late > 4.17 && late - 4.17 > worst) worst = late - 4.17;
    if (show && (late < -1.0 || late > 4.17))
      $display("dc pulse: offset %0.3f: latch edge at %0.1f stamped %0.3f ns after it", offset, dc_latch_at[i], late);
  end
  return worst;
endfunction

function automatic bit dc_near_step(real at, real step_windows[$]);
  for (int i = 0; i + 1 < step_windows.size(); i += 2)
    if (at > step_windows[i] - 100.0 && at < step_windows[i+1] + 100.0) return 1'b1;
  return 1'b0;
endfunction

function automatic real dc_step_time(real at, real offset, real step_windows[$], longint step_amounts[$]);
  real value;
  value = at + offset;
  for (int i = 0; i + 1 < step_windows.size(); i += 2) if (at > step_windows[i+1]) value += real'(step_amounts[i/2]);
  return value;
endfunction

// failures: START on a stopped ring, a lost latch frame, a node that passes
// every frame without processing it, and an abort in mid-sequence
task automatic test_dc_fail();
  logic [31:0] status;
  bdc_tb_dc_hook hook;
  bdc_model_frame frame;
  bdc_node_model silent;
  int unsigned latches;
  real aborted_at;
  reset_all();
  build_ring(0, 4, 4);
  wait_ready();
  calibrate_time();
  dc_ring(0, 4, 60_000);

  // a lost or short engine frame is also a break event, which would fail the
  // measurement with reason 3, so break detection is off here
  detection_off(0);

  // refusals of "Interface", DC engine
  dc_write(0, R_DC_ROUNDS, 32'h0000_1805);
  dc_write(0, R_DC_ROUNDS, 32'h0000_1704);
  dc_write(0, R_DC_ROUNDS, 32'h0000_1F04);
  dc_write(0, R_DC_CMD, 32'h3);
  dc_write(0, R_DC_CMD, 32'h2);
  dc_write(0, R_DC_ROUNDS, DcRounds);
  dc_read(0, R_DC_ROUNDS, status);
  check(status == DcRounds, $sformatf("DC_ROUNDS %h after refused writes, expected %h", status, DcRounds));
  dc_write(0, R_DC_CMD, 32'h1);
  dc_read(0, R_DC_STATUS, status);
  check(status == 32'h0, $sformatf("DC_STATUS %h after START on a stopped ring", status));
  start_ring(0);

  // lost latch frame
  hook = new();
  hook.drop_latches = 1;
  u_ring0.return_hook = hook;
  dc_start(0);
  dc_write(0, R_DC_CMD, 32'h1);
  dc_follow(0, 5.0e6, status);
  dc_check_end(0, status, 1'b0, REF_DC_LOST);
  check(hook.dropped == 1, "the latch frame to lose never returned");

  // no reference time after a failure
  dc_flush(0);
  for (int unsigned i = 0; i < 3; i++) begin
    do get_transmitted(0, 0, frame); while (!frame.cyclic());
    check(frame.data[DG_AREA_OFFSET] == CMD_BC_RD, $sformatf(
          "system frame after a failed measurement starts with command %02h", frame.data[DG_AREA_OFFSET]));
  end

  // a node that does not answer
  silent = node_of(0, 3);
  silent.ethertype = 16'h1234;
  dc_write(0, R_DC_CMD, 32'h1);
  dc_follow(0, 5.0e6, status);
  dc_check_end(0, status, 1'b0, REF_DC_SHORT);
  silent.ethertype = 16'h88B5;

  // abort after two rounds
  dc_write(0, R_DC_CMD, 32'h1);
  do begin
    #20_000.0;
    dc_read(0, R_DC_STATUS, status);
  end while (status[8:4] < 5'd2 && status[2:0] inside {[3'(REF_DC_LATCHING) : 3'(REF_DC_WRITING)]});
  check(status[2:0] inside {[3'(REF_DC_LATCHING) : 3'(REF_DC_WRITING)]}, $sformatf(
        "DC_STATUS %h before the abort", status));
  dc_write(0, R_DC_CMD, 32'h2);
  aborted_at = $realtime;
  dc_read(0, R_DC_STATUS, status);
  dc_check_end(0, status, 1'b0, REF_DC_ABORTED);

  // a frame already past the gate may still leave, but no round starts
  dc_flush(0);
  #200_000.0;
  latches = 0;
  while (u_ring0.u_phy_p.monitor.try_get(frame))
    if (frame.data[DG_AREA_OFFSET] == CMD_LATCH && frame.sfd_time > aborted_at + 20_000.0) latches++;
  while (u_ring0.u_phy_s.monitor.try_get(frame))
    if (frame.data[DG_AREA_OFFSET] == CMD_LATCH && frame.sfd_time > aborted_at + 20_000.0) latches++;
  check(latches == 0, $sformatf("%0d latch frames sent from 20 us to 200 us after the abort", latches));
  for (int unsigned j = 1; j <= 4; j++) check(!node_of(0, j).hold(), $sformatf("node %0d held after the abort", j));
  ring_write(0, R_CTRL, 32'h0);
  sync_registers();
endtask

// design review C3: a break in segment 5 of an eight-node reference ring;
// the S copies carry both time datagrams as NOP end_at nodes 6 to 8 have their
// delays of the path from S, which they meanwhile take no sample of, and the
// nodes past the break then keep within the sync limit on the main device's
// time
localparam int unsigned DcBreakSegment = 5;

task automatic test_dc_c3();
  logic [31:0] status;
  logic [31:0] value;
  real old_delay[$];
  int unsigned old_samples[$];
  int unsigned nop_copies;
  int unsigned time_copies;
  reset_all();
  build_ring(0, 8, 4);
  wait_ready();
  calibrate_time();
  dc_ring(0, 8, 100_000);
  dc_servo_on();
  start_ring(0);
  dc_start(0);
  dc_follow(0, 30.0e6, status);
  dc_check_end(0, status, 1'b1);
  dc_sync_cycles(60);
  for (int unsigned j = 0; j <= dc_model[0].count; j++) begin
    old_delay.push_back(j == 0 ? 0.0 : dc_model[0].written_delay(j, $realtime));
    old_samples.push_back(0);
  end
  dc_flush(0);
  u_ring0.break_segment(DcBreakSegment);

  // a frame that passed node 6 just before the break still takes its sample
  // at its last byte, so the counts are taken a little later, long before
  // the block can have seen the break
  #3_000.0;
  foreach (old_samples[j]) if (j > 0) old_samples[j] = node_of(0, j).samples;

  // every copy of the system frame for 40 cycles
  nop_copies = 0;
  time_copies = 0;
  fork
    begin
      real end_at;
      end_at = $realtime + 40.0 * real'(DcFastCycle);
      while ($realtime < end_at) begin
        bdc_model_frame frame;
        get_transmitted(0, 1, frame);
        if (!frame.cyclic() || frame.data.size() < 62) continue;
        dc_c3_copy(frame, old_delay, old_samples, nop_copies, time_copies);
      end
    end
    begin
      real end_at;
      end_at = $realtime + 40.0 * real'(DcFastCycle);
      while ($realtime < end_at) begin
        bdc_model_frame frame;
        get_transmitted(0, 0, frame);
        if (!frame.cyclic() || frame.data.size() < 62) continue;
        dc_check_time_datagrams(0, 1'b1, frame, 1'b0, int'(DcBreakSegment), 1'b1);
      end
    end
  join
  $display("dc c3: %0d S copies with both time datagrams NOP, then %0d with the main device's time", nop_copies,
           time_copies);
  check(nop_copies > 0 && time_copies > 10, "the S copies did not pass from NOP to the main device's time");
  reg_read(dc_address(0, 16'h084), value);
  check(value[0] === 1'b1 && value[2] === 1'b1 && value[24:16] == 9'(DcBreakSegment), $sformatf(
        "RED_STATUS %h, broken in segment %0d expected", value, DcBreakSegment));
  for (int unsigned j = DcBreakSegment + 1; j <= dc_model[0].count; j++) begin
    check(!node_of(0, j).hold(), $sformatf("node %0d held after the break", j));
    $display("dc c3: node %0d DELAY %0.3f ns, true path from S %0.3f ns", j, dc_model[0].written_delay(j, $realtime),
             dc_model[0].path_from_s(j));
  end
  dc_sync_window(60, 1'b0, "broken in segment 5");
  ring_write(0, R_CTRL, 32'h0);
  sync_registers();
endtask

// one S copy of the system frame after the break: NOP in both while any node
// past the break still holds its delay from P, and no sample taken by those
// nodes before their new delay
function automatic void dc_c3_copy(bdc_model_frame frame, real old_delay[$], int unsigned old_samples[$],
                                   ref int unsigned nop_copies, ref int unsigned time_copies);
  bit written;
  written = 1'b1;
  for (int unsigned j = DcBreakSegment + 1; j <= dc_model[0].count; j++) begin
    if (dc_model[0].written_delay(j, frame.sfd_time) == old_delay[j]) begin
      written = 1'b0;
      check(node_of(0, j).samples == old_samples[j], $sformatf(
            "node %0d took a reference time sample past the break before its new delay", j));
    end
  end
  checks++;
  if (frame.data[DG_AREA_OFFSET] != CMD_NOP) fail("an S copy carries the source datagram as REF_TIME");
  if (frame.data[DG_AREA_OFFSET+20] == CMD_REF_TIME) begin
    time_copies++;
    if (!written) fail("an S copy carries the main device's time before the new delays are written");
  end else begin
    nop_copies++;
  end
endfunction

// healing after a break in segment 5 of an eight-node reference ring: first a
// healing measurement run to its end with LOG2_BASELINE at 30, then, after a
// second break, one aborted in mid-sequence
localparam int unsigned DcHealSegment = 5;

// segment delays of the DC node window, read while DONE is set
logic [31:0] dc_window_segment[$];

task automatic dc_read_segments(int unsigned r);
  logic [31:0] value;
  dc_window_segment.delete();
  for (int unsigned j = 0; j < dc_model[r].count; j++) begin
    dc_read(r, 16'(int'(R_DC_NODE_WINDOW) + 16 * j), value);
    dc_window_segment.push_back(value);
  end
endtask

// node j's path from P out of those segments and the nodes' forward times,
// in 1/256 ns
function automatic longint dc_window_path(int unsigned r, int unsigned j);
  longint sum;
  sum = 0;
  for (int unsigned s = 0; s < j; s++) sum += longint'(dc_window_segment[s]);
  for (int unsigned i = 1; i < j; i++) sum += longint'($rtoi(node_of(r, i).forward_ns * 256.0 + 0.5));
  return sum;
endfunction

// HOLD of every node of ring 0, sampled each microsecond: when it was first
// set and last cleared, and no reference time sample while it is set
real dc_hold_set_at[$];
real dc_hold_clear_at[$];
bit dc_hold_watch = 1'b0;

task automatic dc_watch_holds();
  int unsigned count;
  bit held[$];
  real held_since[$];
  bit frozen[$];
  int unsigned frozen_samples[$];
  count = dc_model[0].count;
  dc_hold_set_at.delete();
  dc_hold_clear_at.delete();
  for (int unsigned j = 0; j <= count; j++) begin
    dc_hold_set_at.push_back(-1.0);
    dc_hold_clear_at.push_back(-1.0);
    held.push_back(1'b0);
    held_since.push_back(0.0);
    frozen.push_back(1'b0);
    frozen_samples.push_back(0);
  end
  while (dc_hold_watch) begin
    #1_000.0;
    for (int unsigned j = 1; j <= count; j++) begin
      bdc_node_model node;
      node = node_of(0, j);
      if (node.hold() && !held[j]) begin
        held[j] = 1'b1;
        held_since[j] = $realtime;
        frozen[j] = 1'b0;
        if (dc_hold_set_at[j] < 0.0) dc_hold_set_at[j] = $realtime;
      end else if (!node.hold() && held[j]) begin
        held[j] = 1'b0;
        dc_hold_clear_at[j] = $realtime;
      end else if (held[j]) begin
        // a frame that began its visit before the HOLD write still takes
        // its sample at its last byte
        if (!frozen[j] && $realtime - held_since[j] >= 3_000.0) begin
          frozen[j] = 1'b1;
          frozen_samples[j] = node.samples;
        end else if (frozen[j] && node.samples != frozen_samples[j]) begin
          fail($sformatf("node %0d took a reference time sample while held", j));
          frozen_samples[j] = node.samples;
        end
      end
    end
  end
endtask

// copies launched on ring 0: cyclic launches on S, latch frames on P while
// dc_latch_log is set, and the time datagrams of every cyclic P copy while
// dc_p_forms is set, in the forms of the reference ring in normal mode
real dc_s_launches[$];
real dc_p_latches[$];
bit dc_latch_log = 1'b0;
bit dc_p_forms = 1'b0;
int unsigned dc_p_checked = 0;

task automatic dc_watch_s();
  forever begin
    bdc_model_frame frame;
    get_transmitted(0, 1, frame);
    if (frame.cyclic()) dc_s_launches.push_back(frame.sfd_time);
  end
endtask

task automatic dc_watch_p();
  forever begin
    bdc_model_frame frame;
    get_transmitted(0, 0, frame);
    if (dc_latch_log && !frame.cyclic() && frame.data.size() > DG_AREA_OFFSET
        && frame.data[DG_AREA_OFFSET] == CMD_LATCH)
      dc_p_latches.push_back(frame.sfd_time);
    if (!dc_p_forms || !frame.cyclic() || frame.data.size() < 62) continue;
    dc_p_checked++;
    dc_check_time_datagrams(0, 1'b1, frame, 1'b0);
  end
endtask

// RED_STATUS every 20 us until (value & mask) == expected
task automatic dc_wait_red(logic [31:0] mask, logic [31:0] expected, real limit_ns, string what,
                           output logic [31:0] value);
  real deadline;
  deadline = $realtime + limit_ns;
  do begin
    #20_000.0;
    reg_read(dc_address(0, 16'h084), value);
  end while ((value & mask) != expected && $realtime < deadline);
  if ((value & mask) != expected)
    end_test($sformatf("RED_STATUS %h %0.1f ms after %s", value, limit_ns / 1.0e6, what));
endtask

// a break in segment k: the nodes past it get their delays of the path from S
task automatic dc_heal_break(int unsigned k, real from_p[$]);
  logic [31:0] value;
  real deadline;
  bit rewritten;
  u_ring0.break_segment(k);
  dc_wait_red(32'h0000_0005, 32'h0000_0005, 2.0e6, "the break", value);
  check(value[24:16] == 9'(k), $sformatf("RED_STATUS %h, broken in segment %0d expected", value, k));
  deadline = $realtime + 2.0e6;
  do begin
    #20_000.0;
    rewritten = 1'b1;
    for (int unsigned j = k + 1; j <= dc_model[0].count; j++)
      if (dc_model[0].written_delay(j, $realtime) == from_p[j] || dc_model[0].held(j, $realtime)) rewritten = 1'b0;
  end while (!rewritten && $realtime < deadline);
  if (!rewritten) end_test($sformatf("nodes %0d to %0d kept their delays from P 2 ms after the break", k + 1,
                                     dc_model[0].count));
  for (int unsigned j = k + 1; j <= dc_model[0].count; j++) begin
    $display("dc heal: broken, node %0d DELAY %0.3f ns, true path from S %0.3f ns", j,
             dc_model[0].written_delay(j, $realtime), dc_model[0].path_from_s(j));
  end
endtask

// the repair of segment k and the start of the healing measurement, which
// must show PATH_CHANGE without a START
task automatic dc_heal_repair(int unsigned k, output real repaired_at);
  logic [31:0] status;
  real deadline;
  u_ring0.heal_segment(k);
  repaired_at = $realtime;
  deadline = $realtime + 10.0e6;
  do begin
    #20_000.0;
    dc_read(0, R_DC_STATUS, status);
  end while (!(status[18] && status[2:0] inside {[3'(REF_DC_LATCHING) : 3'(REF_DC_WRITING)]})
             && $realtime < deadline);
  if (!status[18]) end_test($sformatf("no healing measurement 10 ms after segment %0d was repaired (DC_STATUS %h)", k,
                                      status));
  dc_model[0].heal_start();
  checks++;
  if (status[17:16] != 2'b00) fail($sformatf("DC_STATUS %h in the healing measurement, DONE and FAILED expected clear",
                                             status));
  $display("dc heal: healing measurement seen %0.1f us after the repair", ($realtime - repaired_at) / 1.0e3);
endtask

// HOLD only in nodes k+1 to N, and set before t0, the boundary from which
// every frame goes out on P alone; a HOLD is seen up to 1 us after it is set
function automatic void dc_check_holds(int unsigned k, real repaired_at, string label);
  real last_s;
  real t0;
  last_s = -1.0;
  foreach (dc_s_launches[i]) if (dc_s_launches[i] > last_s) last_s = dc_s_launches[i];
  t0 = last_s - 64.0 + real'(DcFastCycle);
  for (int unsigned j = 1; j <= dc_model[0].count; j++) begin
    checks++;
    if (j <= k) begin
      if (dc_hold_set_at[j] >= 0.0) fail($sformatf("%s: node %0d held, its path did not change", label, j));
      continue;
    end
    if (dc_hold_set_at[j] < 0.0) begin
      fail($sformatf("%s: node %0d never held, its path changed from S to P", label, j));
      continue;
    end
    if (dc_hold_set_at[j] < repaired_at || dc_hold_set_at[j] - 1_000.0 > t0)
      fail($sformatf("%s: node %0d held at %0.1f ns, repair at %0.1f ns, t0 at %0.1f ns", label, j,
                     dc_hold_set_at[j], repaired_at, t0));
    $display("dc heal: %s: node %0d held %0.1f us before t0", label, j, (t0 - dc_hold_set_at[j]) / 1.0e3);
  end
endfunction

task automatic test_dc_heal();
  logic [31:0] status;
  logic [31:0] value;
  real from_p[$];
  longint offset[$];
  real repaired_at;
  real held_for;
  int unsigned count;
  int unsigned k;
  reset_all();
  build_ring(0, 8, 4);
  wait_ready();
  calibrate_time();
  dc_ring(0, 8, 100_000);
  dc_servo_on();
  heal_follow_servo();
  start_ring(0);
  count = dc_model[0].count;
  k = DcHealSegment;

  // the ring must heal to normal mode ("Architecture", Healing)
  if (dc_model[0].path_from_p(k) + node_of(0, k).forward_ns
      < dc_model[0].path_from_s(k + 1) + node_of(0, k + 1).return_ns)
    end_test("the drawn ring heals to reversed mode, so the case is not reached");

  dc_start(0);
  dc_follow(0, 30.0e6, status);
  dc_check_end(0, status, 1'b1);
  dc_read_segments(0);
  fork
    dc_watch_s();
    dc_watch_p();
  join_none
  dc_flush(0);
  dc_p_forms = 1'b1;
  dc_sync_cycles(40);
  from_p.push_back(0.0);
  offset.push_back(0);
  for (int unsigned j = 1; j <= count; j++) begin
    from_p.push_back(dc_model[0].written_delay(j, $realtime));
    offset.push_back(node_of(0, j).time_offset());
  end

  // healing run to its end, with DC_ROUNDS asking for a baseline of 2^30 ns
  dc_heal_break(k, from_p);
  dc_sync_cycles(10);
  heal_watch_start(0);
  dc_write(0, R_DC_ROUNDS, 32'h0000_1E04);
  dc_hold_watch = 1'b1;
  fork
    dc_watch_holds();
  join_none
  dc_p_latches.delete();
  dc_latch_log = 1'b1;
  dc_heal_repair(k, repaired_at);
  dc_follow(0, 30.0e6, status);
  dc_latch_log = 1'b0;
  dc_check_end(0, status, 1'b1);
  #20_000.0;
  dc_hold_watch = 1'b0;
  #2_000.0;
  dc_wait_red(32'h0000_000F, 32'h0, 1.0, "the healing measurement", value);
  dc_check_holds(k, repaired_at, "healed");
  for (int unsigned j = k + 1; j <= count; j++) begin
    held_for = dc_hold_clear_at[j] - dc_hold_set_at[j];
    checks++;
    if (dc_hold_clear_at[j] < dc_hold_set_at[j]) fail($sformatf("healed: node %0d still held", j));
    else $display("dc heal: healed: node %0d held for %0.3f ms", j, held_for / 1.0e6);
  end

  // baseline of 2^24 ns: the rate frame is the last latch frame on P, and
  // sim time runs within 200 ppm of the block's time
  checks++;
  if (dc_p_latches.size() < 2) begin
    fail($sformatf("%0d latch frames on P in the healing measurement", dc_p_latches.size()));
  end else begin
    real baseline;
    baseline = dc_p_latches[$] - dc_p_latches[0];
    $display("dc heal: %0d latch frames on P, the last %0.3f ms after the first", dc_p_latches.size(),
             baseline / 1.0e6);
    if (baseline < real'(DcBaselineNs) * (1.0 - 200.0e-6) || baseline >= 2.0 * real'(DcBaselineNs))
      fail($sformatf("healing measurement spans %0.3f ms of latch frames, a baseline of 2^24 ns expected",
                     baseline / 1.0e6));
  end

  // DELAY rewritten only where the path changed, and OFFSET only in the
  // nodes that were held
  dc_read_segments(0);
  for (int unsigned j = 1; j <= count; j++) begin
    logic [31:0] path;
    bdc_node_model node;
    node = node_of(0, j);
    dc_read(0, 16'(int'(R_DC_NODE_WINDOW) + 16 * (j - 1) + 4), path);
    check(path == 32'(node.peek_field(NODE_DELAY, 4)), $sformatf("healed: node %0d PATH_DELAY %h, node DELAY %h", j,
                                                                 path, node.peek_field(NODE_DELAY, 4)));
    if (j <= k) begin
      check(node.time_offset() == offset[j], $sformatf("healed: node %0d OFFSET %h, %h before the healing", j,
                                                       node.time_offset(), offset[j]));
      check(node.delay_ns() == from_p[j], $sformatf("healed: node %0d DELAY %0.3f ns, %0.3f ns before the break", j,
                                                    node.delay_ns(), from_p[j]));
      continue;
    end
    check(longint'(path) - dc_window_path(0, j) <= longint'(j) + 2 && dc_window_path(0, j) - longint'(path)
          <= longint'(j) + 2, $sformatf("healed: node %0d PATH_DELAY %0d units, segments and forward times sum to %0d",
                                        j, path, dc_window_path(0, j)));
    $display("dc heal: healed: node %0d DELAY %0.3f ns, true path from P %0.3f ns", j, node.delay_ns(),
             dc_model[0].path_from_p(j));
  end
  begin
    real error;
    error = real'(dc_window_segment[k]) / 256.0 - dc_model[0].segment_delay(k);
    check(error >= -DcDelayLimit && error <= DcDelayLimit, $sformatf(
          "healed: segment %0d delay %0.3f ns, true %0.3f ns", k, real'(dc_window_segment[k]) / 256.0,
          dc_model[0].segment_delay(k)));
  end
  heal_expect_normal(0, k, "dc heal: healed, derived");
  dc_sync_window(60, 1'b0, "healed");

  // second break and repair, the healing measurement aborted after its
  // first round; the held nodes then get the delay of their path from P out
  // of the node window, with the repaired segment at its last measured
  // delay, and the reference time is still sent
  for (int unsigned j = 1; j <= count; j++) from_p[j] = dc_model[0].written_delay(j, $realtime);
  dc_heal_break(k, from_p);
  dc_sync_cycles(10);
  heal_watch_start(0);
  dc_hold_watch = 1'b1;
  fork
    dc_watch_holds();
  join_none
  dc_heal_repair(k, repaired_at);
  do begin
    #20_000.0;
    dc_read(0, R_DC_STATUS, status);
  end while (status[8:4] < 5'd1 && status[2:0] inside {[3'(REF_DC_LATCHING) : 3'(REF_DC_WRITING)]});
  dc_write(0, R_DC_CMD, 32'h2);
  dc_read(0, R_DC_STATUS, status);

  // a failed healing measurement returns to running with DONE clear,
  // FAILED and PATH_CHANGE set
  check((status & 32'h0F07_0007) == (dc_model[0].status_ended() & 32'h0F07_0007), $sformatf(
        "aborted: DC_STATUS %h, expected %h under mask 0f070007", status, dc_model[0].status_ended()));
  reg_read(16'h0400, value);
  check(value[10] === 1'b1, $sformatf("aborted: IRQ_STATUS %h lacks RING0_DC", value));
  reg_write(16'h0400, 32'(1) << 10);
  begin
    real deadline;
    bit held;
    deadline = $realtime + 2.0e6;
    do begin
      #5_000.0;
      held = 1'b0;
      for (int unsigned j = k + 1; j <= count; j++) if (dc_model[0].held(j, $realtime)) held = 1'b1;
    end while (held && $realtime < deadline);
  end
  dc_hold_watch = 1'b0;
  #2_000.0;
  dc_check_holds(k, repaired_at, "aborted");
  for (int unsigned j = 1; j <= count; j++) begin
    bdc_node_model node;
    longint written;
    node = node_of(0, j);
    written = node.peek_field(NODE_DELAY, 4);
    check(!node.hold(), $sformatf("aborted: node %0d left with HOLD set 2 ms after the abort", j));
    if (j <= k) begin
      check(node.time_offset() == offset[j], $sformatf("aborted: node %0d OFFSET %h, %h before the healing", j,
                                                       node.time_offset(), offset[j]));
      check(node.delay_ns() == from_p[j], $sformatf("aborted: node %0d DELAY %0.3f ns, %0.3f ns before the break", j,
                                                    node.delay_ns(), from_p[j]));
      continue;
    end
    check(written - dc_window_path(0, j) <= longint'(j) + 2 && dc_window_path(0, j) - written <= longint'(j) + 2,
          $sformatf("aborted: node %0d DELAY %0d units, the window's path from P %0d", j, written,
                    dc_window_path(0, j)));
  end
  heal_expect_normal(0, k, "dc heal: aborted, derived");
  dc_sync_window(30, 1'b0, "after the aborted healing");
  $display("dc heal: time datagrams checked in %0d system frames", dc_p_checked);
  check(dc_p_checked > 100, "too few system frames checked");
  ring_write(0, R_CTRL, 32'h0);
  sync_registers();
endtask

`BDC_TB_TEST("dc_delay", test_dc_delay())
`BDC_TB_TEST("dc_sync", test_dc_sync())
`BDC_TB_TEST("dc_servo", test_dc_servo())
`BDC_TB_TEST("dc_pulse", test_dc_pulse())
`BDC_TB_TEST("dc_fail", test_dc_fail())
`BDC_TB_TEST("dc_c3", test_dc_c3())
`BDC_TB_TEST("dc_heal", test_dc_heal())
