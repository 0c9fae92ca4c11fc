// The models compute in longint from narrower fields, which widens on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module bdc_sched_tb;

  import bdc_pkg::*;

  `include "bdc_common_tb_random.svh"

  localparam bdc_cfg_t Cfg = BDC_CFG_DEFAULT;
  localparam int unsigned Slots = Cfg.slots;
  localparam int unsigned Descs = Cfg.descriptors;
  localparam int unsigned Watchdog = 8_000_000;
  // cycle settings by seed, the fastest cycle on seed 1
  longint      FastNs;
  int unsigned SlowMultiple;
  localparam longint LeadNs = 10_000;
  // a build request leaves 11 to 12 cycles after its lead point
  localparam longint RequestSlackNs = 26;
  // the copy of the new active bank into the old one takes a cycle per entry
  localparam int unsigned CopyCycles = Descs;

  // clock, reset and system time

  logic          clk;
  logic          rst_n;
  longint        cycle_count;
  logic   [63:0] now_ns;
  int            seed;
  logic   [31:0] state;
  int            errors;

  bdc_tb_core_clock u_clock (
      .clk        (clk),
      .cycle_count(cycle_count),
      .now_ns     (now_ns)
  );

  function automatic int unsigned random_below(int unsigned limit);
    return (limit == 0) ? 0 : tb_random(state) % limit;
  endfunction

  task automatic fail(string message);
    errors++;
    $display("FAIL %0t cycle %0d: %s", $time, cycle_count, message);
  endtask

  // design

  bdc_ring_ctrl_t                     ctrl;
  bdc_time_map_t                      tx_map;
  logic                               table_req_valid;
  logic                               table_req_ready;
  bdc_table_req_t                     table_req;
  logic                               table_rsp_valid;
  bdc_table_rsp_t                     table_rsp;
  logic                               build_read_valid;
  logic                               build_read_ready;
  bdc_table_read_t                    build_read;
  logic                               build_data_valid;
  bdc_table_rsp_t                     build_data;
  logic                               return_read_valid;
  logic                               return_read_ready;
  bdc_table_read_t                    return_read;
  logic                               return_data_valid;
  bdc_table_rsp_t                     return_data;
  logic                               build_req_valid;
  logic                               build_req_ready;
  bdc_build_req_t                     build_req;
  logic                               build_done;
  logic                               cycle_closed_valid;
  bdc_cycle_event_t                   cycle_closed;
  logic                               cycle_swap_valid;
  bdc_cycle_event_t                   cycle_swap;
  logic               [ COPIES-1:0]   next_launch_valid;
  logic               [   NS_W-1:0]   next_launch_ns     [COPIES];
  logic                               table_error_valid;
  logic               [ SLOT_W-1:0]   table_error_slot;
  logic                               launch_unmapped;
  logic                               sched_draining;
  logic               [EPOCH_W-1:0]   epoch;
  logic                               step_keep;
  logic               [EPOCH_W-1:0]   step_epoch;
  logic               [CYCLE_W-1:0]   step_cycle;
  logic               [        1:0]   bank_idle;
  logic                               table_bank;
  logic                               table_busy;
  logic                               table_pending;
  logic                               table_rejected;
  logic               [        3:0]   table_reason;
  logic               [       31:0]   table_gap;
  logic                               table_event;

  bdc_sched #(
      .Cfg(Cfg)
  ) u_sched (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl              (ctrl),
      .now_ns            (now_ns),
      .tx_map            (tx_map),
      .launch_copies     (2'b01),
      .broken            (1'b0),
      .epoch             (epoch),
      .step_keep         (step_keep),
      .step_epoch        (step_epoch),
      .step_cycle        (step_cycle),
      .table_req_valid   (table_req_valid),
      .table_req_ready   (table_req_ready),
      .table_req         (table_req),
      .table_rsp_valid   (table_rsp_valid),
      .table_rsp         (table_rsp),
      .build_read_valid  (build_read_valid),
      .build_read_ready  (build_read_ready),
      .build_read        (build_read),
      .build_data_valid  (build_data_valid),
      .build_data        (build_data),
      .return_read_valid (return_read_valid),
      .return_read_ready (return_read_ready),
      .return_read       (return_read),
      .return_data_valid (return_data_valid),
      .return_data       (return_data),
      .build_req_valid   (build_req_valid),
      .build_req_ready   (build_req_ready),
      .build_req         (build_req),
      .build_done        (build_done),
      .cycle_closed_valid(cycle_closed_valid),
      .cycle_closed      (cycle_closed),
      .cycle_swap_valid  (cycle_swap_valid),
      .cycle_swap        (cycle_swap),
      .next_launch_valid (next_launch_valid),
      .next_launch_ns    (next_launch_ns),
      .table_error_valid (table_error_valid),
      .table_error_slot  (table_error_slot),
      .launch_unmapped   (launch_unmapped),
      .draining          (sched_draining),
      .grid_valid        (),
      .grid_ns           (),
      .grid_position     (),
      .bank_idle         (bank_idle),
      .table_bank        (table_bank),
      .table_busy        (table_busy),
      .table_pending     (table_pending),
      .table_rejected    (table_rejected),
      .table_reason      (table_reason),
      .table_gap         (table_gap),
      .table_event       (table_event)
  );

  // transmit map one count behind now, no skew
  longint map_base_ns;

  always @(posedge clk) begin
    longint count;
    count = (longint'(now_ns) - map_base_ns) >>> 3;
    tx_map.valid <= 1'b1;
    tx_map.count <= COUNT_W'(count);
    tx_map.at.ns <= 64'(map_base_ns + count * 8);
    tx_map.at.frac <= '0;
    tx_map.skew <= '0;
  end

  // table model: both banks as the testbench wrote them, and the bank
  // that the design should run from

  bdc_slot_t bank_slots[2][Slots];
  bdc_desc_t bank_descs[2][Descs];
  logic      model_active;

  // one table as the testbench builds it
  typedef struct {
    bdc_slot_t slots[Slots];
    bdc_desc_t descs[Descs];
  } table_t;

  // frame length before the FCS, 22 bytes and each datagram with its header and WKC
  function automatic longint frame_bytes(input table_t t, int s);
    longint bytes = 22;
    for (int k = 0; k < t.slots[s].desc_count; k++) begin
      int d = int'(t.slots[s].first_desc) + k;
      if (d < Descs) bytes += 12 + t.descs[d].out_len + t.descs[d].in_len;
    end
    return bytes;
  endfunction

  function automatic longint wire_ns(longint bytes);
    return 8 * (8 + (bytes < 60 ? 60 : bytes) + 4 + 12);
  endfunction

  // first reason of "Interface", Table commit, or zero
  function automatic int check_reason(input table_t t);
    longint last[2];
    bit     seen[2];
    bit     fail_bits[9];
    bit     used[Descs];
    foreach (used[d]) used[d] = 1'b0;
    foreach (fail_bits[i]) fail_bits[i] = 1'b0;
    seen = '{1'b0, 1'b0};
    if (!t.slots[0].valid || t.slots[0].cycle_class != CLASS_FAST || t.slots[0].offset_ns != 0)
      fail_bits[1] = 1'b1;
    for (int s = 0; s < Slots; s++) begin
      int c;
      if (!t.slots[s].valid) continue;
      c = int'(t.slots[s].cycle_class);
      if (seen[c] && longint'(t.slots[s].offset_ns) <= last[c]) fail_bits[2] = 1'b1;
      seen[c] = 1'b1;
      last[c] = t.slots[s].offset_ns;
      if (longint'(t.slots[s].offset_ns) >= (c == 1 ? FastNs * SlowMultiple : FastNs))
        fail_bits[3] = 1'b1;
      if (int'(t.slots[s].first_desc) + int'(t.slots[s].desc_count) > Descs) fail_bits[4] = 1'b1;
      if (frame_bytes(t, s) > 1514 || (s == 0 && frame_bytes(t, s) > 1258)) fail_bits[5] = 1'b1;
      for (int k = 0; k < t.slots[s].desc_count; k++) begin
        int d = int'(t.slots[s].first_desc) + k;
        bdc_desc_t desc;
        if (d >= Descs) break;
        desc = t.descs[d];
        if (used[d]) fail_bits[8] = 1'b1;
        used[d] = 1'b1;
        if (desc.out_offset + desc.out_len > 16384 || desc.in_offset + desc.in_len + 2 > 16384)
          fail_bits[6] = 1'b1;
        if ((desc.command inside {CMD_POS_RD, CMD_CFG_RD, CMD_BC_RD, CMD_LOG_RD} &&
             desc.out_len != 0) ||
            (desc.command inside {CMD_NOP, CMD_POS_WR, CMD_CFG_WR, CMD_BC_WR, CMD_LOG_WR} &&
             desc.in_len != 0))
          fail_bits[7] = 1'b1;
      end
    end
    for (int r = 1; r <= 8; r++) if (fail_bits[r]) return r;
    return 0;
  endfunction

  // launches of one slow cycle from its boundary, in launch order, fast
  // slots first on a tie
  typedef struct {
    int     slot;
    longint offset;
    longint cycle;
  } launch_t;

  function automatic void slow_cycle_launches(input table_t t, ref launch_t list[$]);
    list.delete();
    for (int f = 0; f < SlowMultiple; f++) begin
      for (int s = 0; s < Slots; s++) begin
        if (!t.slots[s].valid || t.slots[s].cycle_class != CLASS_FAST) continue;
        list.push_back('{s, f * FastNs + t.slots[s].offset_ns, f});
      end
    end
    for (int s = 0; s < Slots; s++) begin
      longint offset;
      if (!t.slots[s].valid || t.slots[s].cycle_class != CLASS_SLOW) continue;
      offset = t.slots[s].offset_ns;
      list.push_back('{s, offset, offset / FastNs});
    end
    // a stable sort keeps the fast slot ahead on a tie
    for (int i = 1; i < list.size(); i++) begin
      for (int j = i; j > 0 && list[j-1].offset > list[j].offset; j--) begin
        launch_t x = list[j];
        list[j] = list[j-1];
        list[j-1] = x;
      end
    end
  endfunction

  function automatic longint largest_gap(input table_t t);
    launch_t list[$];
    longint  gap = 0;
    slow_cycle_launches(t, list);
    foreach (list[i]) begin
      longint next_launch = i + 1 < list.size() ? list[i+1].offset : FastNs * SlowMultiple;
      longint room = next_launch - (list[i].offset + wire_ns(frame_bytes(t, list[i].slot)));
      if (room > gap) gap = room;
    end
    return gap;
  endfunction

  // a table that passes the check, with random fast and slow slots
  function automatic void random_table(output table_t t);
    int     next_desc = 0;
    longint fast_at = 0;
    longint slow_at = 0;
    for (int d = 0; d < Descs; d++) begin
      bdc_desc_t desc = '0;
      desc.command = bdc_cmd_e'(random_below(13));
      desc.address = tb_random(state);
      desc.out_len = 11'(random_below(64));
      desc.in_len = 11'(random_below(64));
      if (desc.command inside {CMD_POS_RD, CMD_CFG_RD, CMD_BC_RD, CMD_LOG_RD}) desc.out_len = '0;
      if (desc.command inside {CMD_NOP, CMD_POS_WR, CMD_CFG_WR, CMD_BC_WR, CMD_LOG_WR})
        desc.in_len = '0;
      desc.out_offset = 14'(random_below(16000));
      desc.in_offset = 14'(random_below(16000));
      desc.expected_wkc = 16'(random_below(8));
      t.descs[d] = desc;
    end
    for (int s = 0; s < Slots; s++) begin
      bdc_slot_t slot = '0;
      int        kind = s == 0 ? 0 : random_below(4);
      slot.first_desc = 9'(next_desc);
      slot.desc_count = 10'(random_below(4));
      if (next_desc + slot.desc_count > Descs) slot.desc_count = '0;
      next_desc += slot.desc_count;
      // an invalid slot's fields are never checked
      slot.offset_ns = tb_random(state);
      slot.cycle_class = bdc_cycle_class_e'(random_below(2));
      if (s == 0) begin
        slot.valid = 1'b1;
        slot.cycle_class = CLASS_FAST;
        slot.offset_ns = '0;
      end else if (kind == 0) begin
        fast_at += 1500 + random_below(2500);
        if (fast_at < FastNs - 2000) begin
          slot.valid = 1'b1;
          slot.cycle_class = CLASS_FAST;
          slot.offset_ns = 32'(fast_at);
        end
      end else if (kind == 1) begin
        slow_at += 2000 + random_below(12000);
        if (slow_at < FastNs * SlowMultiple - 3000) begin
          slot.valid = 1'b1;
          slot.cycle_class = CLASS_SLOW;
          slot.offset_ns = 32'(slow_at);
        end
      end
      t.slots[s] = slot;
    end
  endfunction

  // the table that write_table and commit work on
  table_t work;

  // register side, driven on the falling edge

  task automatic table_access(bdc_table_kind_e kind, logic write, logic active, int index,
                              bdc_slot_t slot, bdc_desc_t desc, output bdc_table_rsp_t data);
    @(negedge clk);
    table_req_valid = 1'b1;
    table_req = '0;
    table_req.kind = kind;
    table_req.write = write;
    table_req.active = active;
    table_req.index = 9'(index);
    table_req.slot = slot;
    table_req.desc = desc;
    #0.1;
    while (!table_req_ready) begin
      @(negedge clk);
      #0.1;
    end
    @(posedge clk);
    @(negedge clk);
    table_req_valid = 1'b0;
    data = '0;
    if (!write) begin
      int waited = 0;
      while (!table_rsp_valid && waited < 64) begin
        @(negedge clk);
        waited++;
      end
      if (!table_rsp_valid) fail("register read not answered within 64 cycles");
      data = table_rsp;
    end
  endtask

  task automatic write_table();
    bdc_table_rsp_t unused;
    for (int s = 0; s < Slots; s++) begin
      table_access(TABLE_SLOT, 1'b1, 1'b0, s, work.slots[s], '0, unused);
      bank_slots[!model_active][s] = work.slots[s];
    end
    for (int d = 0; d < Descs; d++) begin
      table_access(TABLE_DESC, 1'b1, 1'b0, d, '0, work.descs[d], unused);
      bank_descs[!model_active][d] = work.descs[d];
    end
  endtask

  // every slot and a sample of the descriptors of one bank read back
  task automatic check_bank_reads(logic active, string where);
    bdc_table_rsp_t data;
    for (int s = 0; s < Slots; s++) begin
      table_access(TABLE_SLOT, 1'b0, active, s, '0, '0, data);
      if (data.slot !== bank_slots[active ? model_active : !model_active][s])
        fail($sformatf("%s: slot %0d of the %s bank differs", where, s, active ? "active" :
                       "shadow"));
    end
    for (int i = 0; i < 64; i++) begin
      int d = random_below(Descs);
      table_access(TABLE_DESC, 1'b0, active, d, '0, '0, data);
      if (data.desc !== bank_descs[active ? model_active : !model_active][d])
        fail($sformatf("%s: descriptor %0d of the %s bank differs", where, d,
                       active ? "active" : "shadow"));
    end
  endtask

  // commit bookkeeping
  longint commit_cycle;
  int     commit_reason;
  longint commit_gap;
  bit     commit_pass_pending;
  int     table_events;
  int     order_cases;
  longint busy_cycles_max;

  always @(posedge clk) begin
    if (rst_n && table_event) table_events++;
    if (rst_n && table_error_valid) fail($sformatf("slot %0d flagged in a checked table",
                                                   table_error_slot));
    if (rst_n && launch_unmapped) fail("launch without a count");
  end

  task automatic commit(bit running);
    bdc_table_rsp_t unused;
    int             events_before = table_events;
    logic           bank_before = table_bank;
    logic    [31:0] gap_before = table_gap;
    commit_reason = check_reason(work);
    commit_gap = largest_gap(work);
    table_access(TABLE_COMMIT, 1'b1, 1'b0, 0, '0, '0, unused);
    commit_cycle = cycle_count;
    @(posedge clk);
    @(posedge clk);
    if (!table_busy || !table_pending) fail("commit did not set BUSY and PENDING");
    if (commit_reason != 0) begin
      while (table_busy) @(posedge clk);
      @(posedge clk);
      if (!table_rejected || table_reason != 4'(commit_reason))
        fail($sformatf("commit rejected %0b reason %0d, expected reason %0d", table_rejected,
                       table_reason, commit_reason));
      if (table_pending || table_bank != bank_before || table_gap != gap_before)
        fail("a rejected commit changed the banks or the gap");
      if (table_events != events_before + 1) fail("rejected commit did not raise one TABLE cause");
      return;
    end
    commit_pass_pending = 1'b1;
    if (!running) begin
      while (table_busy) @(posedge clk);
      @(posedge clk);
      if (commit_pass_pending) fail("stopped ring did not swap at once");
    end
  endtask

  // the old bank copy and the end of BUSY follow the swap
  longint last_old_live_cycle;
  longint swap_cycle;
  bit     swapped;

  always @(posedge clk) begin
    if (rst_n && commit_pass_pending && !table_busy) begin
      fail("BUSY cleared before the swap of a passed commit");
      commit_pass_pending = 1'b0;
    end
    if (rst_n && commit_pass_pending && table_bank != model_active) begin
      // swap: the model takes the shadow as active
      commit_pass_pending = 1'b0;
      model_active = table_bank;
      swap_cycle = cycle_count;
      swapped = 1'b1;
      if (table_gap != 32'(commit_gap))
        fail($sformatf("RING_GAP %0d at the swap, expected %0d", table_gap, commit_gap));
      if (table_rejected) fail("REJECTED set after a passed commit");
    end
    if (rst_n && swapped && !table_busy) begin
      swapped = 1'b0;
      if (cycle_count - last_old_live_cycle < CopyCycles)
        fail($sformatf("BUSY cleared %0d cycles after the last old frame retired",
                       cycle_count - last_old_live_cycle));
      if (cycle_count - swap_cycle > busy_cycles_max) busy_cycles_max = cycle_count - swap_cycle;
      // the copy makes the shadow equal to the active bank
      bank_slots[!model_active] = bank_slots[model_active];
      bank_descs[!model_active] = bank_descs[model_active];
    end
  end

  // builder model: takes requests under backpressure, reports each done in
  // order, and counts the frames of each bank in flight until a while after
  // their launch

  longint done_due[$];
  int     bank_live[2];
  typedef struct {
    logic   bank;
    longint retire_ns;
  } live_t;
  live_t  live[$];

  assign bank_idle = {bank_live[1] == 0, bank_live[0] == 0};

  always @(posedge clk) begin
    if (!rst_n) begin
      build_req_ready <= 1'b0;
      build_done <= 1'b0;
    end else begin
      build_req_ready <= 1'b1;
      build_done <= 1'b0;
      if (done_due.size() > 0 && done_due[0] <= cycle_count) begin
        build_done <= 1'b1;
        void'(done_due.pop_front());
      end
      if (build_req_valid && build_req_ready) begin
        done_due.push_back(cycle_count + 2 + random_below(8));
        bank_live[build_req.bank]++;
        // a request of an old epoch or without a count is dropped by the
        // builder and retires soon
        live.push_back('{build_req.bank, (build_req.epoch == epoch && !build_req.no_count ?
                                          longint'(build_req.launch_ns) : longint'(now_ns)) +
                         2000 + random_below(60000)});
      end
      for (int i = 0; i < live.size(); i++) begin
        if (live[i].retire_ns <= longint'(now_ns)) begin
          bank_live[live[i].bank]--;
          live.delete(i);
          break;
        end
      end
      if (bank_live[!model_active] != 0) last_old_live_cycle = cycle_count;
    end
  end

  // return processor model: random reads of either bank, checked against the model
  logic            return_pending;
  bdc_table_read_t return_expect;

  always @(posedge clk) begin
    if (!rst_n) begin
      return_read_valid <= 1'b0;
      return_pending <= 1'b0;
    end else begin
      return_pending <= return_read_valid;
      return_expect <= return_read;
      if (return_pending) begin
        if (!return_data_valid) fail("return processor read not answered");
        else if (return_expect.kind == TABLE_SLOT &&
                 return_data.slot !== bank_slots[return_expect.bank][return_expect.index[5:0]] &&
                 !(swapped && return_expect.bank != model_active))
          fail($sformatf("return read of slot %0d bank %0d differs", return_expect.index,
                         return_expect.bank));
        else if (return_expect.kind == TABLE_DESC &&
                 return_data.desc !== bank_descs[return_expect.bank][return_expect.index] &&
                 !(swapped && return_expect.bank != model_active))
          fail($sformatf("return read of descriptor %0d bank %0d differs", return_expect.index,
                         return_expect.bank));
      end
      return_read_valid <= checking_returns && random_below(3) == 0;
      return_read.kind <= random_below(2) == 0 ? TABLE_SLOT : TABLE_DESC;
      return_read.bank <= model_active;
      return_read.index <= 9'(random_below(Slots));
    end
  end

  assign build_read_valid = 1'b0;
  assign build_read = '0;

  // build requests against the schedule of the bank that each slow cycle runs from

  bit      checking_returns;
  bit      checking;
  table_t  tables[2];
  launch_t expected[$];
  longint  expected_base;
  longint  start_ns;
  longint  requests_checked;
  longint  slow_cycles_seen;
  int      swaps_at_boundary;
  logic    running_bank;

  // after a step: the first boundary of the grid whose lead point lies at
  // least 1,024 ns after the new time, and the number of its cycle
  bit      anchor_expected;
  bit      restart_expected;
  longint  anchor_ns;
  longint  anchor_limit_ns;
  longint  cycle_offset;
  longint  last_boundary_cycle;
  longint  stale_requests;
  longint  anchors_seen;

  // the launches still expected at a step, which the scheduler requests at
  // once with the old epoch up to the end of the step cycle
  longint  skip_launch[$];
  int      skip_slot[$];
  int      skip_index;
  longint  skips_checked;
  longint  last_boundary_ns;
  longint  new_grid_first_ns;
  longint  new_grid_checks;

  // After a disable the rest of the cycle in progress is requested at once
  // without a count, behind the requests made before it, and nothing later.
  bit      stopping;
  bit      withdrawn_started;
  // requests made before the disable are taken within a few cycles of it
  longint  disable_cycle;
  longint  withdrawn_checked;
  longint  last_closed_cycle;
  bit      last_closed_slow;
  longint  last_closed_at;
  int      closed_done_left;

  always @(posedge clk) begin
    if (rst_n && cycle_closed_valid) begin
      last_closed_cycle = longint'(cycle_closed.cycle);
      last_closed_slow = cycle_closed.slow_boundary;
      last_closed_at = cycle_count;
      closed_done_left = done_due.size();
    end
  end

  always @(posedge clk) begin
    automatic longint step_cycle_end = last_boundary_ns + FastNs;
    if (rst_n && checking && build_req_valid && build_req_ready && build_req.slot == 0) begin
      last_boundary_cycle = longint'(build_req.cycle);
      last_boundary_ns = longint'(build_req.launch_ns);
    end
    if (rst_n && checking && build_req_valid && build_req_ready && build_req.epoch != epoch) begin
      stale_requests++;
      if (skip_index >= skip_slot.size() || build_req.slot != skip_slot[skip_index] ||
          longint'(build_req.launch_ns) != skip_launch[skip_index])
        fail($sformatf("request of an old epoch for slot %0d at %0d, expected %s", build_req.slot,
                       build_req.launch_ns, skip_index >= skip_slot.size() ? "none" :
                       $sformatf("slot %0d at %0d", skip_slot[skip_index], skip_launch[skip_index])));
      else skip_index++;
    end else if (rst_n && checking && build_req_valid && build_req_ready) begin
      automatic longint lead_point = longint'(build_req.launch_ns) - LeadNs;
      automatic longint slack = longint'(now_ns) - lead_point;
      if (stopping) begin
        if (build_req.no_count) begin
          withdrawn_started = 1'b1;
          withdrawn_checked++;
          if (build_req.slot == 0) fail("boundary requested after a disable");
          if (longint'(build_req.launch_ns) >= last_boundary_ns + FastNs)
            fail($sformatf("slot %0d at %0d requested after a disable, past the cycle in progress",
                           build_req.slot, build_req.launch_ns));
          if (build_req.epoch != epoch) fail("withdrawn request with an old epoch");
          // withdrawn requests go at once
          slack = 0;
        end else if (withdrawn_started) begin
          fail("request with a count after a withdrawn one");
        end else if (cycle_count > disable_cycle + 40) begin
          fail($sformatf("slot %0d requested with a count %0d cycles after the disable",
                         build_req.slot, cycle_count - disable_cycle));
        end
      end else if (build_req.no_count) begin
        fail("request without a count while enabled");
      end
      if (anchor_expected) begin
        automatic longint k;
        automatic longint position;
        launch_t partial[$];
        automatic int left = 0;
        anchor_expected = 1'b0;
        anchors_seen++;
        new_grid_first_ns = longint'(build_req.launch_ns);
        // every slot of the step cycle has been requested before the new boundary
        foreach (skip_launch[i]) if (i >= skip_index && skip_launch[i] < step_cycle_end) left++;
        if (left != 0)
          fail($sformatf("%0d slots of the step cycle before %0d not requested after a step", left,
                         step_cycle_end));
        skips_checked += skip_index;
        skip_launch.delete();
        skip_slot.delete();
        skip_index = 0;
        // a boundary whose lead point lies within 16 ns of the limit may be taken or skipped
        if (build_req.slot != 0 ||
            !(longint'(build_req.launch_ns) == anchor_ns ||
              (longint'(build_req.launch_ns) == anchor_ns + FastNs &&
               anchor_ns - LeadNs - anchor_limit_ns < 16)))
          fail($sformatf("first request after a step slot %0d at %0d, expected slot 0 at %0d",
                         build_req.slot, build_req.launch_ns, anchor_ns));
        k = (longint'(build_req.launch_ns) - start_ns) / FastNs;
        // a run enabled after its start opens at a slow boundary, numbered by the grid
        if (restart_expected && longint'(build_req.cycle) != k)
          fail($sformatf("first cycle of a late run %0d, its grid index %0d", build_req.cycle, k));
        if (!restart_expected && longint'(build_req.cycle) != last_boundary_cycle + 1 &&
            longint'(build_req.cycle) != last_boundary_cycle)
          fail($sformatf("first cycle after a step %0d, the cycle before it %0d", build_req.cycle,
                         last_boundary_cycle));
        cycle_offset = longint'(build_req.cycle) - k;
        restart_expected = 1'b0;
        position = k % SlowMultiple;
        // the fast slots of the rest of this slow cycle, the slow ones from the next
        slow_cycle_launches(tables[running_bank], expected);
        partial.delete();
        foreach (expected[i]) begin
          if (position == 0 ||
              (tables[running_bank].slots[expected[i].slot].cycle_class == CLASS_FAST &&
               expected[i].cycle >= position))
            partial.push_back(expected[i]);
        end
        expected = partial;
        expected_base = longint'(build_req.launch_ns) - position * FastNs;
      end
      // a boundary also waits for the done of every earlier request
      if (slack < 0 || slack > RequestSlackNs + (build_req.slot == 0 ? 24 : 0))
        fail($sformatf("build request %0d ns after its lead point", slack));
      if (expected.size() == 0) begin
        // first request of a slow cycle: slot 0 at a slow boundary, from
        // the bank now in force
        automatic longint n = (longint'(build_req.launch_ns) - start_ns) / FastNs;
        if (build_req.slot != 0 || (longint'(build_req.launch_ns) - start_ns) % FastNs != 0 ||
            n % SlowMultiple != 0)
          fail($sformatf("slow cycle opened by slot %0d at %0d", build_req.slot,
                         build_req.launch_ns));
        if (build_req.bank != running_bank) begin
          swaps_at_boundary++;
          running_bank = build_req.bank;
        end
        expected_base = longint'(build_req.launch_ns);
        slow_cycle_launches(tables[running_bank], expected);
        slow_cycles_seen++;
      end
      if (build_req.bank != running_bank)
        fail($sformatf("bank %0d inside a slow cycle of bank %0d", build_req.bank, running_bank));
      if (longint'(build_req.cycle) !=
          (longint'(build_req.launch_ns) - start_ns) / FastNs + cycle_offset)
        fail($sformatf("request of slot %0d at %0d in cycle %0d", build_req.slot,
                       build_req.launch_ns, build_req.cycle));
      if (build_req.slot != expected[0].slot ||
          longint'(build_req.launch_ns) != expected_base + expected[0].offset)
        fail($sformatf("request slot %0d at %0d, expected slot %0d at %0d", build_req.slot,
                       build_req.launch_ns, expected[0].slot, expected_base + expected[0].offset));
      void'(expected.pop_front());
      requests_checked++;
    end
  end

  // sequence

  task automatic run_ns(longint duration);
    longint end_ns = longint'(now_ns) + duration;
    while (longint'(now_ns) < end_ns) @(posedge clk);
  endtask

  task automatic start_ring();
    start_ns = ((longint'(now_ns) + LeadNs + 30_000) / 8) * 8;
    ctrl.start_ns = 64'(start_ns);
    running_bank = model_active;
    expected.delete();
    anchor_expected = 1'b0;
    restart_expected = 1'b0;
    cycle_offset = 0;
    checking = 1'b1;
    ctrl.enable = 1'b1;
  endtask

  // Launches of cycles before the step cycle were requested in the old time
  // and still launch at their offsets in the new one ("Interface", Ring
  // settings and status), so the next launch given to the acyclic gate is
  // never later than the first of them still ahead.
  typedef struct {
    longint             launch_ns;
    longint             cycle;
    logic [EPOCH_W-1:0] epoch;
    bit                 on_p;
  } taken_t;
  taken_t taken_launches[$];
  longint kept_next_ns;
  longint kept_steps;
  longint kept_checks;
  // Frames are kept only when the build time of the cycle before the step
  // cycle lies less than 1,024 ns after the new time, so that the first
  // boundary after the step is not before the step cycle's own.
  longint keep_checks;
  longint keep_refused;
  longint keep_order_checks;

  // Once the first request of the new grid is made, no launch of the old
  // epoch may be given to the gate as the next one behind it.
  always @(posedge clk) begin
    if (rst_n && checking && new_grid_first_ns != 0) begin
      if (longint'(now_ns) + 16 >= new_grid_first_ns) begin
        new_grid_first_ns = 0;
      end else if (next_launch_valid[0]) begin
        new_grid_checks++;
        if (longint'(next_launch_ns[0]) > new_grid_first_ns) begin
          fail($sformatf("next launch %0d given to the gate, the first of the new grid at %0d",
                         next_launch_ns[0], new_grid_first_ns));
          new_grid_first_ns = 0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !checking) begin
      taken_launches.delete();
      kept_next_ns = 0;
    end else begin
      if (build_req_valid && build_req_ready && build_req.epoch == epoch)
        taken_launches.push_back('{longint'(build_req.launch_ns), longint'(build_req.cycle),
                                   build_req.epoch, build_req.copies[0]});
      while (taken_launches.size() > 64) void'(taken_launches.pop_front());
      if (kept_next_ns != 0 && longint'(now_ns) + 16 >= kept_next_ns) kept_next_ns = 0;
      if (kept_next_ns != 0 && next_launch_valid[0]) begin
        kept_checks++;
        if (longint'(next_launch_ns[0]) > kept_next_ns) begin
          fail($sformatf("next launch %0d given to the gate after a step, a kept launch at %0d",
                         next_launch_ns[0], kept_next_ns));
          kept_next_ns = 0;
        end
      end
    end
  end

  // A step moves the time and the transmit map's origin at one edge and
  // gives a new epoch with them.
  task automatic time_step(longint delta_ns);
    longint t_new;
    longint step_boundary_cycle;
    bit keep_expected;
    longint target;
    longint k;
    @(negedge clk);
    u_clock.step(delta_ns);
    @(posedge clk);
    epoch <= epoch + 1'b1;
    map_base_ns = map_base_ns + delta_ns;
    // frames in flight retire after their own wall time, not the stepped time
    foreach (live[i]) live[i].retire_ns += delta_ns;
    @(negedge clk);
    t_new = longint'(now_ns);
    anchor_limit_ns = t_new + 1024;
    target = anchor_limit_ns + LeadNs;
    k = target <= start_ns ? 0 : (target - start_ns + FastNs - 1) / FastNs;
    anchor_ns = start_ns + k * FastNs;

    skip_launch.delete();
    skip_slot.delete();
    skip_index = 0;
    foreach (expected[i]) begin
      skip_launch.push_back(expected_base + expected[i].offset);
      skip_slot.push_back(expected[i].slot);
    end
    expected.delete();
    anchor_expected = 1'b1;
    step_boundary_cycle = last_boundary_cycle;
    keep_expected = last_boundary_ns - FastNs - LeadNs < t_new + 1024;

    // the record of the step, then the order of every launch it keeps
    repeat (6) @(negedge clk);
    keep_checks++;
    if (step_epoch != EPOCH_W'(epoch - 1'b1))
      fail($sformatf("step epoch %0d, expected %0d", step_epoch, EPOCH_W'(epoch - 1'b1)));
    if (longint'(step_cycle) != step_boundary_cycle)
      fail($sformatf("step cycle %0d, expected %0d", step_cycle, step_boundary_cycle));
    if (step_keep != keep_expected)
      fail($sformatf("step of %0d ns %s the frames before the step cycle", delta_ns,
                     step_keep ? "keeps" : "does not keep"));
    if (!step_keep) keep_refused++;
    kept_next_ns = 0;
    foreach (taken_launches[i]) begin
      if (step_keep && taken_launches[i].epoch == epoch - 1'b1 &&
          taken_launches[i].cycle < step_boundary_cycle && taken_launches[i].launch_ns > t_new) begin
        keep_order_checks++;
        if (taken_launches[i].launch_ns >= anchor_ns)
          fail($sformatf("launch at %0d kept through a step of %0d ns, first boundary after it %0d",
                         taken_launches[i].launch_ns, delta_ns, anchor_ns));
      end
      if (step_keep && taken_launches[i].epoch == epoch - 1'b1 &&
          taken_launches[i].cycle < step_boundary_cycle &&
          taken_launches[i].on_p && taken_launches[i].launch_ns > t_new + 600 &&
          taken_launches[i].launch_ns > t_new - delta_ns &&
          (kept_next_ns == 0 || taken_launches[i].launch_ns < kept_next_ns))
        kept_next_ns = taken_launches[i].launch_ns;
    end
    if (kept_next_ns != 0) kept_steps++;
  endtask

  // Disabled a random time after a boundary request and before the last
  // lead point of its cycle, so the cycle in progress has frames left. Each of them must be requested, and
  // the cycle must close after the done of the last.
  task automatic stop_ring();
    automatic longint cycle_end;
    automatic int left = 0;
    automatic longint first_boundary = last_boundary_ns;
    automatic longint latest_lead = 0;
    while (last_boundary_ns == first_boundary) @(posedge clk);
    // before the last lead point of the cycle, so that a frame is left
    foreach (expected[i]) begin
      if (expected_base + expected[i].offset < last_boundary_ns + FastNs &&
          expected_base + expected[i].offset - LeadNs > latest_lead)
        latest_lead = expected_base + expected[i].offset - LeadNs;
    end
    if (latest_lead > longint'(now_ns) + 100)
      run_ns(random_below(32'(latest_lead - longint'(now_ns) - 100)));
    else run_ns(random_below(32'(FastNs)));
    @(negedge clk);
    stopping = 1'b1;
    withdrawn_started = 1'b0;
    ctrl.enable = 1'b0;
    disable_cycle = cycle_count;
    run_ns(LeadNs + 70_000);
    cycle_end = last_boundary_ns + FastNs;
    foreach (expected[i]) if (expected_base + expected[i].offset < cycle_end) left++;
    if (left != 0)
      fail($sformatf("%0d frames of cycle %0d before %0d not requested after the disable", left,
                     last_boundary_cycle, cycle_end));
    // a cycle whose last frame was requested before the disable may have closed before it
    if (last_closed_cycle != last_boundary_cycle ||
        (last_closed_at > disable_cycle && !last_closed_slow))
      fail($sformatf("cycle %0d closed last, slow flag %0b, after a disable in cycle %0d",
                     last_closed_cycle, last_closed_slow, last_boundary_cycle));
    if (closed_done_left != 0) fail("cycle closed at the disable before every request was done");
    if (sched_draining) fail("scheduler still draining after the disable");
    stopping = 1'b0;
    checking = 1'b0;
  endtask

  initial begin
    table_t         t;
    bdc_table_rsp_t unused;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    state = tb_seed(seed, 0);
    errors = 0;
    rst_n = 1'b0;
    u_clock.start(64'd2_000_000 + 64'(tb_random(state) % 100000));
    map_base_ns = 2_000_000 - 64'(tb_random(state) % 8);
    checking = 1'b0;
    checking_returns = 1'b0;
    table_req_valid = 1'b0;
    table_req = '0;
    model_active = 1'b0;
    commit_pass_pending = 1'b0;
    swapped = 1'b0;
    table_events = 0;
    epoch = '0;
    stale_requests = 0;
    anchors_seen = 0;
    keep_checks = 0;
    keep_refused = 0;
    new_grid_first_ns = 0;
    new_grid_checks = 0;
    keep_order_checks = 0;
    stopping = 1'b0;
    withdrawn_started = 1'b0;
    withdrawn_checked = 0;
    last_closed_cycle = -1;
    last_closed_slow = 1'b0;
    last_closed_at = 0;
    closed_done_left = 0;
    last_boundary_cycle = -1;
    order_cases = 0;
    busy_cycles_max = 0;
    requests_checked = 0;
    slow_cycles_seen = 0;
    swaps_at_boundary = 0;
    last_old_live_cycle = 0;
    bank_live = '{0, 0};
    case (seed % 3)
      1: begin
        FastNs = 31_250;
        SlowMultiple = 3;
      end
      2: begin
        FastNs = 40_000;
        SlowMultiple = 1;
      end
      default: begin
        FastNs = 47_500;
        SlowMultiple = 5;
      end
    endcase
    ctrl = '0;
    ctrl.fast_cycle_ns = 32'(FastNs);
    ctrl.slow_multiple = 16'(SlowMultiple);
    ctrl.lead_ns = 32'(LeadNs);
    ctrl.guard_ns = 32'd1000;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // the clear after reset, shadow bank first, as the register block does it
    for (int i = 0; i < 2 * Descs; i++) begin
      table_access(TABLE_CLEAR, 1'b1, i >= Descs, i % Descs, '0, '0, unused);
    end
    for (int b = 0; b < 2; b++) begin
      foreach (bank_slots[b][s]) bank_slots[b][s] = '0;
      foreach (bank_descs[b][d]) bank_descs[b][d] = '0;
    end
    if (table_gap != '1) fail("RING_GAP not all ones before the first commit");
    check_bank_reads(1'b0, "after the clear");
    check_bank_reads(1'b1, "after the clear");
    checking_returns = 1'b1;

    // every reason of the check rejected on its own, and the first of two
    for (int reason = 1; reason <= 9; reason++) begin
      random_table(t);
      case (reason)
        1: t.slots[0].offset_ns = 32'd8;
        2: begin
          t.slots[1].valid = 1'b1;
          t.slots[1].cycle_class = CLASS_FAST;
          t.slots[1].offset_ns = 32'd0;
        end
        3: begin
          t.slots[Slots-1].valid = 1'b1;
          t.slots[Slots-1].cycle_class = CLASS_SLOW;
          t.slots[Slots-1].offset_ns = 32'(FastNs * SlowMultiple);
        end
        4: begin
          t.slots[Slots-1].valid = 1'b1;
          t.slots[Slots-1].cycle_class = CLASS_SLOW;
          t.slots[Slots-1].offset_ns = 32'(FastNs * SlowMultiple - 1);
          t.slots[Slots-1].first_desc = 9'(Descs - 2);
          t.slots[Slots-1].desc_count = 10'd3;
        end
        5: begin
          t.slots[0].first_desc = 9'd0;
          t.slots[0].desc_count = 10'd20;
          for (int d = 0; d < 20; d++) begin
            t.descs[d].command = CMD_LOG_RW;
            t.descs[d].out_len = 11'd40;
            t.descs[d].in_len = 11'd20;
          end
        end
        6: begin
          t.slots[0].desc_count = 10'd1;
          t.descs[t.slots[0].first_desc].command = CMD_LOG_RW;
          t.descs[t.slots[0].first_desc].out_len = 11'd8;
          t.descs[t.slots[0].first_desc].out_offset = 14'd16380;
        end
        7: begin
          t.slots[0].desc_count = 10'd1;
          t.descs[t.slots[0].first_desc].command = CMD_POS_RD;
          t.descs[t.slots[0].first_desc].out_len = 11'd4;
        end
        8: begin
          // the last descriptor of the last valid slot shared with slot 0
          for (int s = Slots - 1; s > 0; s--) begin
            if (t.slots[s].valid && t.slots[s].desc_count != 0) begin
              t.slots[0].first_desc = 9'(t.slots[s].first_desc + t.slots[s].desc_count - 1);
              t.slots[0].desc_count = 10'd1;
              break;
            end
          end
        end
        default: begin
          // ORDER and COMMAND together report ORDER
          t.slots[1].valid = 1'b1;
          t.slots[1].cycle_class = CLASS_FAST;
          t.slots[1].offset_ns = 32'd0;
          t.slots[0].desc_count = 10'd1;
          t.descs[t.slots[0].first_desc].command = CMD_POS_RD;
          t.descs[t.slots[0].first_desc].out_len = 11'd4;
        end
      endcase
      if (check_reason(t) != (reason == 9 ? 2 : reason))
        fail($sformatf("testbench table for reason %0d gives reason %0d", reason, check_reason(t)));
      work = t;
      write_table();
      commit(1'b0);
    end

    // a table that passes, committed while the ring is stopped
    random_table(t);
    tables[!model_active] = t;
    work = t;
      write_table();
    commit(1'b0);
    if (table_bank != model_active) fail("stopped ring did not take the new bank");
    check_bank_reads(1'b0, "copy after a stopped commit");
    check_bank_reads(1'b1, "active bank after a stopped commit");

    // RING_GAP follows a change of the cycle settings while the ring is stopped
    begin
      automatic longint fast_before = FastNs;
      automatic int unsigned multiple_before = SlowMultiple;
      FastNs = FastNs + 7_000;
      SlowMultiple = SlowMultiple + 1;
      ctrl.fast_cycle_ns = 32'(FastNs);
      ctrl.slow_multiple = 16'(SlowMultiple);
      run_ns(40_000);
      if (table_gap != 32'(largest_gap(tables[model_active])))
        fail($sformatf("RING_GAP %0d after a settings change, expected %0d", table_gap,
                       largest_gap(tables[model_active])));
      if (table_busy || table_pending || table_rejected) fail("a new gap changed the table status");
      // a commit written while the gap is computed again waits for it
      FastNs = fast_before;
      SlowMultiple = multiple_before;
      ctrl.fast_cycle_ns = 32'(FastNs);
      ctrl.slow_multiple = 16'(SlowMultiple);
      repeat (40) @(posedge clk);
      tables[!model_active] = tables[model_active];
      work = tables[model_active];
      commit(1'b0);
      if (table_gap != 32'(largest_gap(tables[model_active])))
        fail($sformatf("RING_GAP %0d after a commit during a new gap, expected %0d", table_gap,
                       largest_gap(tables[model_active])));
      check_bank_reads(1'b0, "copy after a commit during a new gap");
    end

    // commits while frames of the old bank are in flight, at the fastest
    // cycle, each swapping at the next slow boundary
    start_ring();
    run_ns(2 * SlowMultiple * FastNs);
    for (int round = 0; round < 4; round++) begin
      random_table(t);
      tables[!model_active] = t;
      work = t;
      write_table();
      run_ns(random_below(SlowMultiple * FastNs));
      commit(1'b1);
      while (table_busy) @(posedge clk);
      check_bank_reads(1'b0, "copy after a running commit");
      // one slot written over the copy out of order with a copied slow slot
      if (round == 2) begin
        automatic int first_slow = -1;
        for (int s = 1; s < Slots; s++) begin
          if (t.slots[s].valid && t.slots[s].cycle_class == CLASS_SLOW && first_slow < 0)
            first_slow = s;
        end
        if (first_slow >= 0 && first_slow < Slots - 1) begin
          automatic bdc_slot_t late = t.slots[first_slow];
          late.offset_ns = t.slots[first_slow].offset_ns - 1;
          for (int s = Slots - 1; s > first_slow; s--) begin
            if (!t.slots[s].valid) begin
              table_access(TABLE_SLOT, 1'b1, 1'b0, s, late, '0, unused);
              bank_slots[!model_active][s] = late;
              work = t;
              work.slots[s] = late;
              commit(1'b1);
              if (commit_reason != 2) fail("testbench order case is not an order error");
              table_access(TABLE_SLOT, 1'b1, 1'b0, s, t.slots[s], '0, unused);
              bank_slots[!model_active][s] = t.slots[s];
              order_cases++;
              break;
            end
          end
        end
      end
      // a rejected commit while running changes nothing
      if (round == 1) begin
        t.slots[0].valid = 1'b0;
        work = t;
      write_table();
        commit(1'b1);
        t.slots[0].valid = 1'b1;
        work = t;
      write_table();
      end
      run_ns(random_below(SlowMultiple * FastNs));
    end
    run_ns(2 * SlowMultiple * FastNs);

    // steps of either sign, each at a random point of the slow cycle
    begin
      automatic longint steps[$] = '{12_345, -20_000, 3 * FastNs, -3 * FastNs, 1_000_000_007, -1_000_000_000,
                           12_345, -20_000};
      foreach (steps[i]) begin
        automatic longint swaps_before = anchors_seen;
        run_ns(random_below(SlowMultiple * FastNs));
        time_step(steps[i]);
        run_ns(SlowMultiple * FastNs + 3 * FastNs);
        if (anchors_seen != swaps_before + 1) fail("no request after a step");
      end
    end
    // backward steps taken after the next boundary's lead point while a
    // launch of the cycle before is still ahead: the short ones keep that
    // launch, the long one would put it after the first boundary of the new
    // grid and keeps nothing, and two are placed 12 ns either side of the
    // rule (1 and 2 below)
    for (int i = 0; i < 8; i++) begin
      automatic longint back_steps[8] = '{-400, -1_000, -1_020, -1_023, -1_030, 1, 2, -120_000};
      automatic bit found = 1'b0;
      automatic longint give_up = longint'(now_ns) + 20 * SlowMultiple * FastNs;
      while (!found && longint'(now_ns) < give_up) begin
        @(negedge clk);
        foreach (taken_launches[j]) begin
          if (taken_launches[j].cycle == last_boundary_cycle - 1 && taken_launches[j].on_p &&
              taken_launches[j].launch_ns > longint'(now_ns) + 1500 && !anchor_expected)
            found = 1'b1;
        end
      end
      if (!found) fail("no launch found ahead after the next boundary's lead point");
      if (back_steps[i] > 0)
        back_steps[i] = last_boundary_ns - FastNs - LeadNs - 1024 - longint'(now_ns) +
            (back_steps[i] == 1 ? 12 : -12);
      time_step(back_steps[i]);
      run_ns(SlowMultiple * FastNs + 3 * FastNs);
    end
    stop_ring();

    // enabled again long after RING_START: the first slow boundary whose
    // lead point lies after the enable, with its grid index as its number
    begin
      automatic longint slow_ns = FastNs * SlowMultiple;
      automatic longint t_enable;
      automatic longint m;
      running_bank = model_active;
      expected.delete();
      cycle_offset = 0;
      checking = 1'b1;
      @(negedge clk);
      ctrl.enable = 1'b1;
      t_enable = longint'(now_ns);
      m = (t_enable + LeadNs - start_ns + slow_ns) / slow_ns;
      anchor_ns = start_ns + m * slow_ns;
      // a boundary whose lead point lies within 10 ns of the enable may be passed over
      anchor_limit_ns = anchor_ns - LeadNs - 16;
      if (anchor_ns - LeadNs - t_enable < 10) anchor_ns += slow_ns;
      anchor_expected = 1'b1;
      restart_expected = 1'b1;
      run_ns(3 * slow_ns);
      if (anchor_expected) fail("no request after a late enable");
      stop_ring();
    end

    if (swaps_at_boundary != 4)
      fail($sformatf("%0d swaps seen at slow boundaries, expected 4", swaps_at_boundary));
    if (live.size() != 0) fail("frames still live after the stop");
    if (errors == 0 && requests_checked < 200) fail("too few build requests checked");
    $display("bdc_sched_tb: %0d requests in %0d slow cycles, %0d swaps, %0d TABLE causes",
             requests_checked, slow_cycles_seen, swaps_at_boundary, table_events);
    $display("bdc_sched_tb: %0d steps, %0d requests of an old epoch, %0d of them checked",
             anchors_seen, stale_requests, skips_checked);
    if (errors == 0 && skips_checked == 0) fail("no request of a step cycle checked");
    $display("bdc_sched_tb: %0d steps with a launch kept from before, next launch checked %0d times",
             kept_steps, kept_checks);
    if (errors == 0 && kept_checks == 0) fail("no launch kept through a step checked");
    $display("bdc_sched_tb: %0d step records checked, %0d keeping nothing, %0d kept launches ordered",
             keep_checks, keep_refused, keep_order_checks);
    $display("bdc_sched_tb: next launch checked %0d times against the first of a new grid",
             new_grid_checks);
    if (errors == 0 && (keep_refused == 0 || keep_order_checks == 0 || new_grid_checks == 0))
      fail("no step keeping nothing, or no kept launch ordered");
    $display("bdc_sched_tb: %0d requests withdrawn at a disable", withdrawn_checked);
    if (errors == 0 && withdrawn_checked == 0) fail("no request withdrawn at a disable checked");
    $display("bdc_sched_tb: BUSY at most %0d cycles after a swap, %0d order cases over a copy",
             busy_cycles_max, order_cases);
    if (errors == 0) $display("PASS bdc_sched_tb seed %0d", seed);
    else $display("FAIL bdc_sched_tb seed %0d: %0d errors", seed, errors);
    $finish;
  end

  initial begin
    wait (cycle_count == Watchdog);
    $display("FAIL bdc_sched_tb: watchdog at %0d cycles", Watchdog);
    $finish;
  end

endmodule
