// The models compute in longint from narrower fields, which widens on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module bdc_ring_tx_tb;

  import bdc_pkg::*;

  // each mux sends whatever it is given, as before copies were decided at launch
  localparam bdc_red_state_t TbRedState = '{mode: MODE_BROKEN, open: '1, default: '0};

  `include "bdc_common_tb_random.svh"

  localparam bdc_cfg_t Cfg = BDC_CFG_DEFAULT;
  localparam int unsigned FrameWords = Cfg.tx_memory_bytes / WORD_BYTES;
  localparam int unsigned FrameAddressWidth = $clog2(FrameWords);
  localparam int unsigned ImageBytes = Cfg.image_bytes;
  localparam int unsigned Watchdog = 3_000_000;
  localparam logic RingIndex = 1'b1;
  // port latencies of P and S in 1/256 ns, apart by more than a nanosecond
  // and away from a tie of the rounding, and the time source of the system frame
  localparam logic [23:0] TxLatency[COPIES] = '{24'd5000, 24'd9100};
  localparam logic [15:0] RefAddress = 16'h1001;

  // request timing, in core cycles after the lead point: two for the split
  // compare, seven for the count conversion and two for the queues
  localparam int unsigned RequestSlackCycles = 12;
  // a frame handed over later than this before its launch is not launched
  localparam longint LaunchMarginNs = 256;
  localparam int unsigned GateLatency = 5;
  localparam int unsigned GateUpdateCycles = 4;
  // a frame on an idle port is taken to start one transmit slot after the
  // request, which allows for its commit two cycles after the answer
  localparam longint GateCommitMarginNs = 8;

  // clock, reset and system time

  logic          clk;
  logic          rst_n;
  longint        cycle_count;
  logic   [63:0] now_ns;
  int            seed;
  logic   [31:0] state;
  int            errors;
  longint        timing_exempt_until;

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

  bdc_ring_ctrl_t                             ctrl;
  bdc_time_map_t                              tx_map;
  logic               [           COPIES-1:0] launch_copies;
  logic                                       broken;
  logic               [          EPOCH_W-1:0] epoch;
  bdc_red_state_t                             red_state;
  logic                                       step_keep;
  logic               [          EPOCH_W-1:0] step_epoch;
  logic               [          CYCLE_W-1:0] step_cycle;

  logic                                       table_req_valid;
  logic                                       table_req_ready;
  bdc_table_req_t                             table_req;
  logic                                       table_rsp_valid;
  bdc_table_rsp_t                             table_rsp;
  logic                                       build_read_valid;
  logic                                       build_read_ready;
  bdc_table_read_t                            build_read;
  logic                                       build_data_valid;
  bdc_table_rsp_t                             build_data;
  logic                                       return_read_valid;
  logic                                       return_read_ready;
  bdc_table_read_t                            return_read;
  logic                                       return_data_valid;
  bdc_table_rsp_t                             return_data;
  logic                                       build_req_valid;
  logic                                       build_req_ready;
  bdc_build_req_t                             build_req;
  logic                                       build_done;
  logic                                       cycle_closed_valid;
  bdc_cycle_event_t                           cycle_closed;
  logic                                       cycle_swap_valid;
  bdc_cycle_event_t                           cycle_swap;
  logic               [           COPIES-1:0] next_launch_valid;
  logic               [             NS_W-1:0] next_launch_ns       [COPIES];
  logic                                       table_error_valid;
  logic               [           SLOT_W-1:0] table_error_slot;
  logic                                       launch_unmapped;
  logic                                       sched_draining;
  logic               [                  1:0] bank_idle;
  logic                                       table_bank;
  logic                                       table_busy;
  logic                                       table_pending;
  logic                                       table_rejected;
  logic               [                  3:0] table_reason;
  logic               [                 31:0] table_gap;
  logic                                       table_event;

  logic                                       tag_req_valid;
  logic                                       tag_req_ready;
  bdc_tag_alloc_req_t                         tag_req;
  logic                                       tag_rsp_valid;
  bdc_tag_alloc_rsp_t                         tag_rsp;
  logic                                       image_req_valid;
  logic                                       image_req_ready;
  bdc_image_req_t                             image_req;
  logic                                       image_rsp_valid;
  bdc_image_rsp_t                             image_rsp;
  logic               [           COPIES-1:0] launch_valid;
  logic               [           COPIES-1:0] launch_ready;
  bdc_launch_t                                launch               [COPIES];
  logic                                       builder_report_valid;
  logic                                       builder_report_ready;
  bdc_launch_report_t                         builder_report;
  logic               [           COPIES-1:0] frame_read_valid;
  logic               [           COPIES-1:0] frame_read_ready;
  logic               [FrameAddressWidth-1:0] frame_read_address   [COPIES];
  logic               [           COPIES-1:0] frame_data_valid;
  logic               [           WORD_W-1:0] frame_data;
  logic               [           COPIES-1:0] frame_release;
  logic                                       frame_too_long;

  logic               [           COPIES-1:0] mac_valid;
  logic               [           COPIES-1:0] tx_domain_ready;
  logic               [           COPIES-1:0] mac_ready;
  bdc_mac_tx_t                                mac_tx               [COPIES];
  logic               [           COPIES-1:0] mac_report_valid;
  logic               [           COPIES-1:0] mac_report_ready;
  bdc_mac_tx_report_t                         mac_report           [COPIES];
  logic               [           COPIES-1:0] mux_report_valid;
  logic               [           COPIES-1:0] mux_report_ready;
  bdc_launch_report_t                         mux_report           [COPIES];
  logic               [           COPIES-1:0] gate_req_valid;
  logic               [            LEN_W-1:0] gate_req_bytes       [COPIES];
  logic               [           COPIES-1:0] gate_rsp_valid;
  logic               [           COPIES-1:0] gate_rsp_open;
  logic               [           COPIES-1:0] room_valid;
  logic               [                 31:0] room_ns              [COPIES];
  logic               [           COPIES-1:0] gate_commit_valid;
  logic               [           COPIES-1:0] gate_commit_ready;
  logic               [            LEN_W-1:0] gate_commit_bytes    [COPIES];

  bdc_sched #(
      .Cfg(Cfg)
  ) u_sched (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl              (ctrl),
      .now_ns            (now_ns),
      .tx_map            (tx_map),
      .launch_copies     (launch_copies),
      .broken            (broken),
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

  bdc_frame_builder #(
      .Cfg(Cfg)
  ) u_builder (
      .clk               (clk),
      .rst_n             (rst_n),
      .ring              (RingIndex),
      .ctrl              (ctrl),
      .now_ns            (now_ns),
      .epoch             (epoch),
      .step_keep         (step_keep),
      .step_epoch        (step_epoch),
      .step_cycle        (step_cycle),
      .tx_map            (tx_map),
      .tx_latency        (TxLatency),
      .time_dgs          (1'b1),
      .ref_address       (RefAddress),
      .sys_dg_valid      ('0),
      .sys_dg_ready      (),
      .sys_dg            ('{default: '0}),
      .sys_data_ready    (),
      .sys_data          ('{default: '0}),
      .block_record_valid(),
      .block_record      (),
      .build_req_valid   (build_req_valid),
      .build_req_ready   (build_req_ready),
      .build_req         (build_req),
      .build_done        (build_done),
      .tag_req_valid     (tag_req_valid),
      .tag_req_ready     (tag_req_ready),
      .tag_req           (tag_req),
      .tag_rsp_valid     (tag_rsp_valid),
      .tag_rsp           (tag_rsp),
      .table_read_valid  (build_read_valid),
      .table_read_ready  (build_read_ready),
      .table_read        (build_read),
      .table_data_valid  (build_data_valid),
      .table_data        (build_data),
      .image_req_valid   (image_req_valid),
      .image_req_ready   (image_req_ready),
      .image_req         (image_req),
      .image_rsp_valid   (image_rsp_valid),
      .image_rsp         (image_rsp),
      .launch_valid      (launch_valid),
      .launch_ready      (launch_ready),
      .launch            (launch),
      .report_valid      (builder_report_valid),
      .report_ready      (builder_report_ready),
      .report            (builder_report),
      .frame_read_valid  (frame_read_valid),
      .frame_read_ready  (frame_read_ready),
      .frame_read_address(frame_read_address),
      .frame_data_valid  (frame_data_valid),
      .frame_data        (frame_data),
      .frame_release     (frame_release),
      .frame_too_long    (frame_too_long)
  );

  for (genvar c = 0; c < COPIES; c++) begin : g_mux
    bdc_tx_mux #(
        .Cfg(Cfg)
    ) u_mux (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .copy                   (c == 1),
        .now_ns                 (now_ns),
        .epoch                  (epoch),
        .guard_ns               (ctrl.guard_ns),
        .lead_ns                (ctrl.lead_ns),
        .red_state              (red_state),
        .time_form              ('1),
        .slot_read_valid        (),
        .slot_read_ready        (1'b0),
        .slot_read_slot         (),
        .slot_read_word         (),
        .slot_data_valid        (1'b0),
        .slot_data              ('0),
        .dc_read_valid          (),
        .dc_read_ready          (1'b0),
        .dc_read_word           (),
        .dc_data_valid          (1'b0),
        .dc_data                ('0),
        .forward_valid          (1'b0),
        .forward_ready          (),
        .forward_word           ('0),
        .launch_valid           (launch_valid[c]),
        .launch_ready           (launch_ready[c]),
        .launch                 (launch[c]),
        .frame_read_valid       (frame_read_valid[c]),
        .frame_read_ready       (frame_read_ready[c]),
        .frame_read_address     (frame_read_address[c]),
        .frame_data_valid       (frame_data_valid[c]),
        .frame_data             (frame_data),
        .frame_release          (frame_release[c]),
        .tx_domain_ready        (tx_domain_ready[c]),
        .mac_valid              (mac_valid[c]),
        .mac_ready              (mac_ready[c]),
        .mac_tx                 (mac_tx[c]),
        .mac_report_valid       (mac_report_valid[c]),
        .mac_report_ready       (mac_report_ready[c]),
        .mac_report             (mac_report[c]),
        .report_valid           (mux_report_valid[c]),
        .report_ready           (mux_report_ready[c]),
        .report                 (mux_report[c]),
        .next_launch_valid      (next_launch_valid[c]),
        .next_launch_ns         (next_launch_ns[c]),
        .gate_req_valid         (gate_req_valid[c]),
        .gate_req_bytes         (gate_req_bytes[c]),
        .gate_rsp_valid         (gate_rsp_valid[c]),
        .gate_rsp_open          (gate_rsp_open[c]),
        .room_valid             (room_valid[c]),
        .room_ns                (room_ns[c]),
        .gate_commit_valid      (gate_commit_valid[c]),
        .gate_commit_ready      (gate_commit_ready[c]),
        .gate_commit_bytes      (gate_commit_bytes[c]),
        .gate_commit_start_valid(1'b0),
        .gate_commit_start      ('0),
        .gate_skip_valid        (1'b0),
        .gate_skip_ready        ()
    );

    bdc_tx_late_check u_late (
        .clk         (clk),
        .rst_n       (rst_n),
        .now_ns      (now_ns),
        .launch_valid(launch_valid[c]),
        .launch_ready(launch_ready[c]),
        .launch_ns   (launch[c].launch_ns),
        .drop_late   (u_mux.drop_late)
    );
  end

  // table and image models

  bdc_slot_t       slot_model         [      Cfg.slots];
  bdc_desc_t       desc_model         [Cfg.descriptors];
  logic      [7:0] image_model        [     ImageBytes];
  longint          fast_ns;
  longint          slow_multiple;
  longint          lead_ns;
  longint          start_ns;
  longint          map_base_ns;
  bit              slot_error_expected[      Cfg.slots];

  function automatic longint frame_length(int slot);
    longint length = DG_AREA_OFFSET;
    for (int i = 0; i < slot_model[slot].desc_count; i++) begin
      bdc_desc_t d = desc_model[(slot_model[slot].first_desc+i)%Cfg.descriptors];
      length += DG_HEADER_BYTES + d.out_len + d.in_len + WKC_BYTES;
    end
    return length;
  endfunction

  // Launch times sit on a 3 us grid, fast slots on grid points of the fast
  // cycle and slow slots on points that no fast slot uses.
  task automatic make_tables(bit with_order_error);
    localparam longint GridNs = 3000;
    int grid_points;
    int fast_points[$];
    int slow_points[$];
    int index_order[$];
    int fast_slots[$];
    int slow_slots[$];
    bit used[64];

    for (int s = 0; s < Cfg.slots; s++) begin
      slot_model[s] = '0;
      slot_error_expected[s] = 1'b0;
    end
    for (int d = 0; d < Cfg.descriptors; d++) begin
      // only tables that pass the commit check become active
      desc_model[d] = '0;
      desc_model[d].command = bdc_cmd_e'(random_below(13));
      desc_model[d].address = tb_random(state);
      desc_model[d].out_len = DG_LEN_W'(random_below(4) == 0 ? 0 : random_below(48));
      desc_model[d].in_len = DG_LEN_W'(random_below(3) == 0 ? 0 : random_below(24));
      if (desc_model[d].command inside {CMD_POS_RD, CMD_CFG_RD, CMD_BC_RD, CMD_LOG_RD})
        desc_model[d].out_len = '0;
      if (desc_model[d].command inside {CMD_NOP, CMD_POS_WR, CMD_CFG_WR, CMD_BC_WR, CMD_LOG_WR})
        desc_model[d].in_len = '0;
      desc_model[d].out_offset = IMAGE_ADDR_W'(random_below(ImageBytes - 48));
      desc_model[d].in_offset = IMAGE_ADDR_W'(random_below(ImageBytes - 26));
      desc_model[d].expected_wkc = 16'(random_below(4));
    end

    grid_points = int'((fast_ns - 2500) / GridNs) + 1;
    for (int g = 1; g < grid_points; g++) begin
      if (random_below(2) == 0) fast_points.push_back(g);
    end
    for (int m = 0; m < slow_multiple; m++) begin
      for (int g = 1; g < grid_points; g++) begin
        bit taken = 1'b0;
        foreach (fast_points[f]) if (fast_points[f] == g) taken = 1'b1;
        if (!taken && random_below(3) == 0) slow_points.push_back(m * 1000 + g);
      end
    end
    while (fast_points.size() + slow_points.size() > Cfg.slots - 8) begin
      if (slow_points.size() > 0) void'(slow_points.pop_back());
      else void'(fast_points.pop_back());
    end

    // slot indices, each class in offset order, classes mixed
    for (int s = 1; s < Cfg.slots; s++) used[s] = 1'b0;
    for (int i = 0; i < fast_points.size() + slow_points.size(); i++) begin
      int s;
      do s = 1 + random_below(Cfg.slots - 1); while (used[s]);
      used[s] = 1'b1;
      index_order.push_back(s);
    end
    index_order.sort();
    begin
      int fi = 0;
      int si = 0;
      foreach (index_order[i]) begin
        bit pick_fast;
        if (fi == fast_points.size()) pick_fast = 1'b0;
        else if (si == slow_points.size()) pick_fast = 1'b1;
        else pick_fast = random_below(2) == 0;
        if (pick_fast) begin
          fast_slots.push_back(index_order[i]);
          slot_model[index_order[i]].cycle_class = CLASS_FAST;
          slot_model[index_order[i]].offset_ns   = 32'(longint'(fast_points[fi]) * GridNs);
          fi++;
        end else begin
          int point = slow_points[si];
          slow_slots.push_back(index_order[i]);
          slot_model[index_order[i]].cycle_class = CLASS_SLOW;
          slot_model[index_order[i]].offset_ns =
              32'(longint'(point / 1000) * fast_ns + longint'(point % 1000) * GridNs);
          si++;
        end
        slot_model[index_order[i]].valid = 1'b1;
      end
    end

    // slot 0 is the system frame
    slot_model[0].valid = 1'b1;
    slot_model[0].cycle_class = CLASS_FAST;
    slot_model[0].offset_ns = 32'd0;
    for (int s = 0; s < Cfg.slots; s++) begin
      slot_model[s].first_desc = DESC_W'(random_below(Cfg.descriptors - 3));
      slot_model[s].desc_count = (DESC_W + 1)'(random_below(4));
    end

    // slot 0 reads the image, so an image stall always holds it up
    slot_model[0].desc_count = (DESC_W + 1)'(1 + random_below(3));
    desc_model[slot_model[0].first_desc].command = CMD_LOG_RW;
    desc_model[slot_model[0].first_desc].out_len = DG_LEN_W'(1 + random_below(47));

    // an invalid slot with a bad offset must be ignored, not flagged
    for (int s = 1; s < Cfg.slots; s++) begin
      if (!slot_model[s].valid) begin
        slot_model[s].offset_ns = 32'hffff_ffff;
        break;
      end
    end

    // two fast slots out of order, which the commit check rejects
    order_error_slots.delete();
    if (with_order_error && fast_slots.size() >= 2) begin
      int a = fast_slots[0];
      int b = fast_slots[1];
      logic [31:0] offset = slot_model[a].offset_ns;
      slot_model[a].offset_ns = slot_model[b].offset_ns;
      slot_model[b].offset_ns = offset;
      order_error_slots.push_back(a);
      order_error_slots.push_back(b);
    end
  endtask

  // commit the shadow and wait until the swap and copy end
  int   order_error_slots [$];
  int   commits_rejected;
  // a commit of a stopped ring swaps the banks at once, and a reset
  // starts from bank 0
  logic active_bank_model;

  task automatic commit_tables(int expected_reason);
    table_write(TABLE_COMMIT, 0, '0, '0);
    repeat (2) @(posedge clk);
    for (int i = 0; i < 20000 && table_busy; i++) @(posedge clk);
    if (table_busy) fail("table still busy after its commit");
    if (table_rejected != (expected_reason != 0) || table_reason != 4'(expected_reason))
      fail($sformatf(
           "commit ended with rejected %0b reason %0d, expected reason %0d",
           table_rejected,
           table_reason,
           expected_reason
           ));
    if (table_rejected) commits_rejected++;
    else active_bank_model = !active_bank_model;
    if (table_bank != active_bank_model) fail("active bank not swapped by the commit");
  endtask

  // the order error is rejected, then the slots are put right
  task automatic commit_made_tables();
    if (order_error_slots.size() == 2) begin
      int a = order_error_slots[0];
      int b = order_error_slots[1];
      logic [31:0] offset = slot_model[a].offset_ns;
      commit_tables(2);
      slot_model[a].offset_ns = slot_model[b].offset_ns;
      slot_model[b].offset_ns = offset;
      table_write(TABLE_SLOT, a, slot_model[a], '0);
      table_write(TABLE_SLOT, b, slot_model[b], '0);
    end
    commit_tables(0);
  endtask

  task automatic write_tables();
    for (int s = 0; s < Cfg.slots; s++) begin
      table_write(TABLE_SLOT, s, slot_model[s], '0);
    end
    for (int d = 0; d < Cfg.descriptors; d++) begin
      table_write(TABLE_DESC, d, '0, desc_model[d]);
    end
  endtask

  // the register side drives on the falling edge
  task automatic table_write(bdc_table_kind_e kind, int index, bdc_slot_t slot, bdc_desc_t desc);
    @(negedge clk);
    table_req_valid = 1'b1;
    table_req.kind  = kind;
    table_req.write = 1'b1;
    table_req.index = DESC_W'(index);
    table_req.slot  = slot;
    table_req.desc  = desc;
    #0.1;
    while (!table_req_ready) @(negedge clk);
    @(posedge clk);
    @(negedge clk);
    table_req_valid = 1'b0;
    if (random_below(3) == 0) @(negedge clk);
  endtask

  // register reads share the return processor's copy and yield to it
  task automatic table_check(int reads);
    for (int i = 0; i < reads; i++) begin
      bdc_table_kind_e kind = random_below(2) == 0 ? TABLE_SLOT : TABLE_DESC;
      int index = (kind == TABLE_SLOT) ? random_below(Cfg.slots) : random_below(Cfg.descriptors);
      @(negedge clk);
      table_req_valid = 1'b1;
      table_req.kind  = kind;
      table_req.write = 1'b0;
      table_req.index = DESC_W'(index);
      // let the ready settle after the new request
      #0.1;
      while (!table_req_ready) begin
        @(negedge clk);
        #0.1;
      end
      @(posedge clk);
      @(negedge clk);
      table_req_valid = 1'b0;
      // the read waits while the return processor reads
      for (int w = 0; w < 64 && !table_rsp_valid; w++) @(negedge clk);
      if (!table_rsp_valid) fail("no register read response within 64 cycles");
      else if (kind == TABLE_SLOT && table_rsp.slot !== slot_model[index])
        fail($sformatf("register read of slot %0d differs", index));
      else if (kind == TABLE_DESC && table_rsp.desc !== desc_model[index])
        fail($sformatf("register read of descriptor %0d differs", index));
    end
  endtask

  // return processor port, random reads under register traffic
  logic            return_expect_valid;
  bdc_table_read_t return_expect;
  int              return_reads;

  always @(posedge clk) begin
    if (!rst_n) begin
      return_read_valid   <= 1'b0;
      return_expect_valid <= 1'b0;
    end else begin
      if (return_expect_valid) begin
        if (!return_data_valid) fail("no return processor read response");
        else if (return_expect.kind == TABLE_SLOT &&
                 return_data.slot !== slot_model[return_expect.index[SLOT_W-1:0]])
          fail("return processor slot read differs");
        else if (return_expect.kind == TABLE_DESC &&
                 return_data.desc !== desc_model[return_expect.index])
          fail("return processor descriptor read differs");
        return_reads++;
      end
      return_expect_valid <= return_read_valid && return_read_ready;
      return_expect <= return_read;
      return_read_valid <= tables_written && random_below(4) == 0;
      return_read.kind <= random_below(2) == 0 ? TABLE_SLOT : TABLE_DESC;
      return_read.bank <= 1'b0;
      return_read.index <= DESC_W'(random_below(Cfg.descriptors));
      if (random_below(2) == 0) return_read.index <= DESC_W'(random_below(Cfg.slots));
    end
  end

  // expected schedule

  typedef struct {
    int     slot;
    longint cycle;
    longint launch_ns;
  } expected_request_t;

  expected_request_t expected_requests      [$];
  longint            expected_launches      [$];
  longint            expected_cycle_requests[longint];
  bit                tables_written;
  bit                checking;

  // The lists follow the table rules: a slot is taken when its offset is
  // above the last one taken in its class and inside its cycle.
  task automatic make_schedule(int cycles);
    int                fast_list[$];
    int                slow_list[$];
    longint            previous;
    expected_request_t all      [$];

    previous = 0;
    for (int s = 1; s < Cfg.slots; s++) begin
      if (slot_model[s].valid && slot_model[s].cycle_class == CLASS_FAST) begin
        if (slot_model[s].offset_ns > previous && slot_model[s].offset_ns < fast_ns) begin
          fast_list.push_back(s);
          previous = slot_model[s].offset_ns;
        end
      end
    end
    previous = 0;
    for (int s = 1; s < Cfg.slots; s++) begin
      if (slot_model[s].valid && slot_model[s].cycle_class == CLASS_SLOW) begin
        if (slot_model[s].offset_ns > previous &&
            slot_model[s].offset_ns < fast_ns * slow_multiple) begin
          slow_list.push_back(s);
          previous = slot_model[s].offset_ns;
        end
      end
    end

    for (longint k = 0; k < cycles; k++) begin
      longint boundary = start_ns + k * fast_ns;
      all.push_back('{0, k, boundary});
      foreach (fast_list[i])
      all.push_back('{fast_list[i], k, boundary + slot_model[fast_list[i]].offset_ns});
      if (k % slow_multiple == 0) begin
        foreach (slow_list[i]) begin
          longint offset = slot_model[slow_list[i]].offset_ns;
          all.push_back('{slow_list[i], k + offset / fast_ns, boundary + offset});
        end
      end
    end
    all.sort(x) with (x.launch_ns);
    expected_requests = all;
    expected_launches.delete();
    expected_cycle_requests.delete();
    foreach (all[i]) begin
      expected_launches.push_back(all[i].launch_ns);
      if (expected_cycle_requests.exists(all[i].cycle)) expected_cycle_requests[all[i].cycle]++;
      else expected_cycle_requests[all[i].cycle] = 1;
    end
  endtask

  function automatic logic [COUNT_W-1:0] expected_count(longint launch_ns);
    return COUNT_W'((launch_ns - map_base_ns + 4) >> 3);
  endfunction

  // The map moves by one whole count at map_shift_ns, as it does over 8 us
  // of a 1,000 ppm rate change, so every frame in flight then must carry the
  // count of the map at its hand-off. A whole count leaves the time of the
  // nearest count, and so the egress time, where it was.
  longint map_shift_ns = 64'h3fff_ffff_ffff_ffff;
  longint map_base_before_ns;
  longint shift_frames;

  function automatic logic [COUNT_W-1:0] count_before_shift(longint launch_ns);
    return COUNT_W'((launch_ns - map_base_before_ns + 4) >> 3);
  endfunction

  // The map goes invalid for a window, as in a transmit reset, so that no
  // launch count can be taken for a lead point inside it.
  bit     map_invalid;
  longint map_invalid_start_ns;
  longint map_invalid_end_ns;
  longint unmapped_requests;
  longint unmapped_reports;
  longint unmapped_errors;
  int     unmapped_keys        [string];
  // After a disable the rest of the cycle in progress is requested without
  // a count, behind the requests made before the disable.
  int     withdrawn_keys       [string];
  longint withdrawn_requests;
  bit     withdraw_started;

  // transmit map one count behind now, no skew
  always @(posedge clk) begin
    longint count;
    count = (longint'(now_ns) - map_base_ns) >>> 3;
    tx_map.valid <= !map_invalid;
    tx_map.count <= COUNT_W'(count);
    tx_map.at.ns <= 64'(map_base_ns + count * 8);
    tx_map.at.frac <= '0;
    tx_map.skew <= '0;
  end

  // build requests and cycle events

  longint       requests_seen;
  longint       request_lead_slack_max;
  longint       previous_request_lead;
  longint       cycle_requests_seen        [longint];
  longint       last_closed;
  longint       last_swap;
  longint       closed_events;
  int           table_errors_seen;
  int           table_errors_expected_seen;
  logic         build_req_valid_q;
  logic   [1:0] disabled_q;
  longint       closed_at_disable;
  // set from a disable until the scheduler has drained the run, for an
  // enable that comes before the drain has ended
  bit           old_run;
  longint       taken_launches             [$];

  always @(posedge clk) begin
    if (!rst_n || !checking) begin
      build_req_valid_q <= 1'b0;
    end else begin
      build_req_valid_q <= build_req_valid && !build_req_ready;
      disabled_q <= {disabled_q[0], !ctrl.enable};
      if (!disabled_q[1] && !old_run) withdraw_started = 1'b0;
      if ((disabled_q[1] || old_run) && build_req_valid && !build_req.no_count && withdraw_started)
        fail("build request with a count after a withdrawn one");
      if (build_req_valid && build_req_ready)
        taken_launches.push_back(longint'(build_req.launch_ns));
      if (build_req_valid && !build_req_valid_q) begin
        expected_request_t e;
        longint            lead_point;
        longint            slack;
        bit                withdrawn;
        withdrawn = 1'b0;
        if (expected_requests.size() == 0) begin
          fail("build request past the end of the expected schedule");
        end else begin
          e = expected_requests.pop_front();
          if (build_req.slot != SLOT_W'(e.slot) || build_req.cycle != CYCLE_W'(e.cycle) ||
              build_req.launch_ns != 64'(e.launch_ns))
            fail($sformatf(
                 "build request slot %0d cycle %0d launch %0d, expected %0d %0d %0d",
                 build_req.slot,
                 build_req.cycle,
                 build_req.launch_ns,
                 e.slot,
                 e.cycle,
                 e.launch_ns
                 ));
          lead_point = e.launch_ns - lead_ns;
          // a request without a count must have met the invalid map at its lead point
          if (build_req.no_count && (disabled_q[1] || old_run)) begin
            withdrawn = 1'b1;
            withdraw_started = 1'b1;
            if (e.cycle != last_swap || e.slot == 0)
              fail($sformatf(
                   "slot %0d of cycle %0d withdrawn, cycle %0d in progress",
                   e.slot,
                   e.cycle,
                   last_swap
                   ));
            withdrawn_keys[$sformatf("%0d.%0d", e.cycle, e.slot)] = 1;
            withdrawn_requests++;
          end else if (build_req.no_count) begin
            if (lead_point < map_invalid_start_ns - 100 || lead_point > map_invalid_end_ns + 100)
              fail($sformatf(
                   "request with its lead point %0d ns outside the invalid map has no count",
                   lead_point
                   ));
            unmapped_keys[$sformatf("%0d.%0d", e.cycle, e.slot)] = 1;
            unmapped_requests++;
          end else if (lead_point >= map_invalid_start_ns + 100 &&
                       lead_point <= map_invalid_end_ns - 100) begin
            fail("request with its lead point inside the invalid map has a count");
          end else if (build_req.launch_count != expected_count(e.launch_ns))
            fail($sformatf(
                 "launch count %0d, expected %0d",
                 build_req.launch_count,
                 expected_count(
                     e.launch_ns
                 )
                 ));
          if (build_req.bank != active_bank_model || build_req.epoch != epoch ||
              !(build_req.copies inside {2'b01, 2'b11}) || build_req.broken != build_req.copies[1])
            fail("build request bank, epoch or copies wrong");
          slack = longint'(now_ns) - lead_point;
          // a boundary waits for the build before it, which shares its lead window
          if (!withdrawn && (slack < 0 || slack > longint'(RequestSlackCycles) * 25 / 12 + 1 &&
                            !(e.slot == 0 && lead_point - previous_request_lead < 2000) &&
                            longint'(now_ns) > timing_exempt_until))
            fail($sformatf("build request %0d ns after its lead point", slack));
          if (!withdrawn) begin
            if (slack > request_lead_slack_max) request_lead_slack_max = slack;
            previous_request_lead = lead_point;
          end
          if (cycle_requests_seen.exists(e.cycle)) cycle_requests_seen[e.cycle]++;
          else cycle_requests_seen[e.cycle] = 1;
          if (e.cycle <= last_closed) fail("build request of a closed cycle");
          requests_seen++;
        end
      end

      if (cycle_closed_valid) begin
        automatic longint k = longint'(cycle_closed.cycle);
        if (k != last_closed + 1) fail($sformatf("cycle %0d closed after %0d", k, last_closed));
        // the cycle in progress at a disable closes with every frame requested
        if (disabled_q[1] || old_run) begin
          if (cycle_requests_seen.exists(k) && cycle_requests_seen[k] > expected_cycle_requests[k])
            fail($sformatf("cycle %0d closed after more requests than it has", k));
          if (!cycle_requests_seen.exists(
                  k
              ) || cycle_requests_seen[k] != expected_cycle_requests[k])
            fail($sformatf(
                 "cycle %0d closed at a disable with %0d of its %0d frames requested",
                 k,
                 cycle_requests_seen.exists(
                     k
                 ) ? cycle_requests_seen[k] : 0,
                 expected_cycle_requests[k]
                 ));
          if (k == last_swap && !cycle_closed.slow_boundary)
            fail("cycle in progress closed at a disable without the slow flag");
          if (k == last_swap) closed_at_disable++;
        end else begin
          if (!cycle_requests_seen.exists(
                  k
              ) || !expected_cycle_requests.exists(
                  k
              ) || cycle_requests_seen[k] != expected_cycle_requests[k])
            fail($sformatf("cycle %0d closed before all its requests", k));
          if (cycle_closed.slow_boundary != ((k + 1) % slow_multiple == 0))
            fail("closed event slow flag wrong");
        end
        if (last_swap != k + 1 - 1) fail("closed event not between its swaps");
        last_closed = k;
        closed_events++;
      end

      if (cycle_swap_valid) begin
        automatic longint k = longint'(cycle_swap.cycle);
        automatic longint slack = longint'(now_ns) - (start_ns + k * fast_ns - lead_ns);
        if (k != last_swap + 1) fail($sformatf("swap of cycle %0d after %0d", k, last_swap));
        if (cycle_swap.slow_boundary != (k % slow_multiple == 0)) fail("swap slow flag wrong");
        if (slack < 0 || (slack > 2000 && longint'(now_ns) > timing_exempt_until))
          fail($sformatf("swap %0d ns after its point", slack));
        last_swap = k;
      end

      if (table_error_valid) begin
        table_errors_seen++;
        if (!slot_error_expected[table_error_slot])
          fail($sformatf("table error on slot %0d", table_error_slot));
        else table_errors_expected_seen++;
      end
      if (launch_unmapped) begin
        if (!map_invalid && longint'(now_ns) > map_invalid_end_ns + 1000)
          fail("launch outside the transmit map");
        unmapped_errors++;
      end
      if (frame_too_long) fail("frame reported too long");
    end
  end

  // tag tracker model

  typedef struct {
    bit                 live;
    bit                 ok;
    logic [GEN_W-1:0]   gen;
    int                 slot;
    longint             cycle;
    longint             launch_ns;
    logic [COPIES-1:0]  expected;
    logic [COPIES-1:0]  reported;
    logic [COUNT_W-1:0] count;
    logic               bank;
    bit                 no_count;
  } tag_record_t;

  // frames of each table bank in flight, for the scheduler's busy time
  int bank_live[2];

  assign bank_idle = {bank_live[1] == 0, bank_live[0] == 0};

  tag_record_t             tag_records   [1 << TAG_W];
  logic        [GEN_W-1:0] tag_generation[1 << TAG_W];
  int                      free_tags     [         $];
  typedef struct {
    longint             due;
    bdc_tag_alloc_rsp_t rsp;
  } tag_response_t;
  tag_response_t tag_responses   [$];
  bit            exhaust_tags;
  int            tag_pool;
  longint        no_tag_expected;
  longint        no_tag_seen;
  longint        tags_retired;

  // Requests without a tag are kept by cycle and slot until their report.
  int            untagged        [string];

  task automatic reset_tracker();
    free_tags.delete();
    for (int t = 0; t < tag_pool; t++) begin
      free_tags.push_back(t);
      tag_records[t].live = 1'b0;
      // four-state start: a generation counts from zero, as the tracker's does
      if ($isunknown(tag_generation[t])) tag_generation[t] = '0;
    end
    tag_responses.delete();
    untagged.delete();
    bank_live = '{0, 0};
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_req_ready <= 1'b0;
      tag_rsp_valid <= 1'b0;
    end else begin
      tag_req_ready <= random_below(3) != 0;
      tag_rsp_valid <= 1'b0;
      if (tag_responses.size() > 0 && tag_responses[0].due <= cycle_count) begin
        tag_rsp_valid <= 1'b1;
        tag_rsp <= tag_responses[0].rsp;
        void'(tag_responses.pop_front());
      end
      if (tag_req_valid && tag_req_ready) begin
        tag_response_t r;
        r.due = cycle_count + 1 + random_below(4);
        r.rsp = '0;
        if (tag_req.kind != KIND_CYCLIC || !(tag_req.expected inside {2'b01, 2'b11}))
          fail("tag request kind or copies wrong");
        if (exhaust_tags || free_tags.size() == 0) begin
          r.rsp.ok = 1'b0;
          untagged[$sformatf("%0d.%0d", tag_req.cycle, tag_req.slot)] =
              $countones(tag_req.expected);
          no_tag_expected += $countones(tag_req.expected);
        end else begin
          automatic int t = free_tags.pop_front();
          tag_generation[t] = tag_generation[t] + 1'b1;
          r.rsp.ok = 1'b1;
          r.rsp.tag = TAG_W'(t);
          r.rsp.gen = tag_generation[t];
          tag_records[t].live = 1'b1;
          tag_records[t].gen = tag_generation[t];
          tag_records[t].slot = tag_req.slot;
          tag_records[t].cycle = tag_req.cycle;
          tag_records[t].launch_ns = tag_req.launch_ns;
          tag_records[t].expected = tag_req.expected;
          tag_records[t].reported = '0;
          tag_records[t].count = expected_count(tag_req.launch_ns);
          tag_records[t].bank = tag_req.bank;
          tag_records[t].no_count =
              unmapped_keys.exists($sformatf("%0d.%0d", tag_req.cycle, tag_req.slot));
          // a withdrawn key is taken once, as cycle numbers start again in the next run
          if (withdrawn_keys.exists($sformatf("%0d.%0d", tag_req.cycle, tag_req.slot))) begin
            tag_records[t].no_count = 1'b1;
            withdrawn_keys.delete($sformatf("%0d.%0d", tag_req.cycle, tag_req.slot));
          end
          bank_live[tag_req.bank]++;
        end
        tag_responses.push_back(r);
      end
    end
  end

  // every copy of a tag is reported once, then the tag retires
  task automatic take_report(bdc_launch_report_t r, bit from_builder);
    if (r.no_tag) begin
      string key = $sformatf("%0d.%0d", r.cycle, r.slot);
      if (!from_builder || !untagged.exists(key) || untagged[key] == 0)
        fail("report without a tag that was not refused one");
      else untagged[key]--;
      no_tag_seen++;
      return;
    end
    if (!tag_records[r.tag].live || tag_records[r.tag].gen != r.gen) begin
      fail($sformatf("report for tag %0d generation %0d not in flight", r.tag, r.gen));
      return;
    end
    if (tag_records[r.tag].reported[r.copy] || !tag_records[r.tag].expected[r.copy])
      fail($sformatf("copy %0d of tag %0d reported twice or unexpected", r.copy, r.tag));
    if (r.slot != SLOT_W'(tag_records[r.tag].slot) || r.cycle != CYCLE_W'(tag_records[r.tag].cycle))
      fail("report slot or cycle wrong");
    tag_records[r.tag].reported[r.copy] = 1'b1;
    if (tag_records[r.tag].reported == tag_records[r.tag].expected) begin
      tag_records[r.tag].live = 1'b0;
      bank_live[tag_records[r.tag].bank]--;
      free_tags.push_back(int'(r.tag));
      tags_retired++;
    end
  endtask

  longint late_reports;
  longint launched_reports;

  // Frames around a time step: each copy's outcome by cycle and slot, and
  // each copy sent after the step by launch time.
  localparam longint KeptCycle = 1;
  longint kept_offsets      [4];
  bit     stepping;
  bit     step_done;
  longint step_first_ns;
  string  step_outcome      [string];
  int     step_sent         [string];
  longint step_sent_cycle   [string];
  longint step_sent_launches[$];

  task automatic step_report(bdc_launch_report_t r, bit from_builder);
    string key = $sformatf("%0d.%0d.%0d", r.cycle, r.slot, r.copy);
    if (r.launched && from_builder) fail("builder reported a launch");
    if (step_outcome.exists(key)) fail($sformatf("copy %s reported twice around the step", key));
    if (from_builder) step_outcome[key] = r.late ? "late in the builder" : "not built";
    else if (r.aborted) step_outcome[key] = "aborted";
    else if (r.launched) step_outcome[key] = "launched";
    else if (r.late) step_outcome[key] = "late";
    else step_outcome[key] = "not sent";
    take_report(r, from_builder);
  endtask

  // port P blocked past the deadlines of the frames held for it
  bit     mac_block;
  longint block_start_ns;
  longint block_end_ns;
  longint block_check_until;
  longint block_builder_late;
  longint block_mac_late;
  longint block_drop_latency_max;

  function automatic bit in_block(int tag);
    return tag_records[tag].launch_ns >= block_start_ns &&
        tag_records[tag].launch_ns <= block_end_ns + 2000;
  endfunction

  // transmit reset state
  logic   tx_reset;
  bit     tx_reset_seen;
  bit     hold_reports;
  longint tx_reset_start_ns;
  longint tx_reset_end_ns;
  bit     flushed_tags              [int];
  longint flushed_tags_aborted;
  longint launches_in_reset_aborted;
  longint requested_before_aborted;
  longint aborted_reports;
  longint cut_frames;

  always @(posedge clk) begin
    if (!rst_n) begin
      builder_report_ready <= 1'b0;
      mux_report_ready <= '0;
    end else begin
      builder_report_ready <= random_below(4) != 0;
      mux_report_ready <= COPIES'(tb_random(state));
      if (builder_report_valid && builder_report_ready && checking) begin
        if (builder_report.launched) fail("builder reported a launch");
        if (!builder_report.no_tag && tag_records[builder_report.tag].no_count) begin
          // a frame without a count is only reported not launched
          if (builder_report.late || builder_report.aborted)
            fail("frame without a launch count reported late or aborted");
          unmapped_reports++;
        end else if (!builder_report.no_tag) begin
          if (!builder_report.late) fail("builder report neither late nor without a tag");
          // it must really have missed its deadline
          if (longint'(now_ns) < longint'(builder_report.late ? 0 : 0) +
              tag_records[builder_report.tag].launch_ns - LaunchMarginNs)
            fail("frame reported late before its deadline");
          // a frame held by the blocked port is dropped at its deadline, and
          // the frames after the block are built in time
          if (longint'(now_ns) < block_check_until) begin
            automatic longint deadline = tag_records[builder_report.tag].launch_ns - LaunchMarginNs;
            if (deadline >= block_start_ns && deadline <= block_end_ns) begin
              block_builder_late++;
              if (longint'(now_ns) - deadline > block_drop_latency_max)
                block_drop_latency_max = longint'(now_ns) - deadline;
              if (longint'(now_ns) - deadline > 2000)
                fail($sformatf(
                     "frame held for a blocked port dropped %0d ns after its deadline",
                     longint'(now_ns) - deadline
                     ));
            end else if (deadline > block_end_ns + 4000) begin
              fail($sformatf(
                   "frame with its deadline %0d ns after the block reported late",
                   deadline - block_end_ns
                   ));
            end
          end
          late_reports++;
        end
        take_report(builder_report, 1'b1);
      end else if (builder_report_valid && builder_report_ready && stepping) begin
        step_report(builder_report, 1'b1);
      end
      for (int c = 0; c < COPIES; c++) begin
        if (mux_report_valid[c] && mux_report_ready[c] && checking && mux_report[c].aborted) begin
          automatic int t = int'(mux_report[c].tag);
          automatic longint lead_point = tag_records[t].launch_ns - lead_ns;
          if (mux_report[c].launched || mux_report[c].late)
            fail("aborted report also launched or late");
          // flushed in the MAC, or requested before the reset ended
          if (!(tx_reset_seen && (flushed_tags.exists(
                  t
              ) || (lead_point < tx_reset_end_ns + 100 &&
                    tag_records[t].launch_ns >= tx_reset_start_ns))))
            fail($sformatf("tag %0d reported aborted outside a transmit reset", t));
          if (tag_records[t].launch_ns >= tx_reset_start_ns &&
              tag_records[t].launch_ns <= tx_reset_end_ns)
            launches_in_reset_aborted++;
          if (lead_point < tx_reset_start_ns && tag_records[t].launch_ns > tx_reset_end_ns + 500)
            requested_before_aborted++;
          if (flushed_tags.exists(t)) flushed_tags_aborted++;
          aborted_reports++;
          take_report(mux_report[c], 1'b0);
        end else if (mux_report_valid[c] && mux_report_ready[c] && checking &&
                     mux_report[c].late && in_block(
                int'(mux_report[c].tag)
            )) begin
          // sent after its launch count because the port was blocked
          take_report(mux_report[c], 1'b0);
        end else if (mux_report_valid[c] && mux_report_ready[c] && checking) begin
          if (!mux_report[c].launched || mux_report[c].late || mux_report[c].aborted)
            fail("transmit report not launched");
          if (tx_reset_seen && tag_records[mux_report[c].tag].launch_ns >= tx_reset_start_ns &&
              tag_records[mux_report[c].tag].launch_ns <= tx_reset_end_ns)
            fail("launch inside the transmit reset reported launched");
          if (mux_report[c].copy != 1'(c)) fail("transmit report copy wrong");
          if (tag_records[mux_report[c].tag].live &&
              mux_report[c].sfd_count != tag_records[mux_report[c].tag].count)
            fail("transmit report SFD count wrong");
          launched_reports++;
          take_report(mux_report[c], 1'b0);
        end else if (mux_report_valid[c] && mux_report_ready[c] && stepping) begin
          if (mux_report[c].copy != 1'(c)) fail("transmit report copy wrong");
          step_report(mux_report[c], 1'b0);
        end
      end
    end
  end

  // output image, in-order responses with random latency and backpressure

  typedef struct {
    longint       due;
    logic [127:0] line;
  } image_response_t;
  image_response_t image_responses[$];
  bit              image_stall;
  longint          image_reads;

  always @(posedge clk) begin
    if (!rst_n) begin
      image_req_ready <= 1'b0;
      image_rsp_valid <= 1'b0;
      image_responses.delete();
    end else begin
      image_req_ready <= !image_stall && random_below(4) != 0;
      image_rsp_valid <= 1'b0;
      if (image_responses.size() > 0 && image_responses[0].due <= cycle_count) begin
        image_rsp_valid <= 1'b1;
        image_rsp.rdata <= image_responses[0].line;
        void'(image_responses.pop_front());
      end
      if (image_req_valid && image_req_ready) begin
        image_response_t  r;
        automatic longint due = cycle_count + 1 + random_below(5);
        if (image_responses.size() > 0 && image_responses[$].due >= due)
          due = image_responses[$].due + 1;
        r.due = due;
        if (image_req.write) fail("builder wrote the image");
        for (int b = 0; b < 16; b++) r.line[8*b+:8] = image_model[32'(image_req.line)*16+b];
        image_responses.push_back(r);
        image_reads++;
      end
    end
  end

  // MAC models and the independent frame model

  longint time_frames_checked[COPIES];

  function automatic void model_frame(int tag, bit copy, ref logic [7:0] bytes[$]);
    tag_record_t        r = tag_records[tag];
    bdc_slot_t          s = slot_model[r.slot];
    logic        [15:0] tag_word = {RingIndex, copy, r.gen, TAG_W'(tag)};
    int                 area = 0;
    bytes.delete();
    for (int i = 5; i >= 0; i--) bytes.push_back(ctrl.destination_mac[8*i+:8]);
    for (int i = 5; i >= 0; i--) bytes.push_back(ctrl.source_mac[8*i+:8]);
    bytes.push_back(ctrl.ethertype[15:8]);
    bytes.push_back(ctrl.ethertype[7:0]);
    bytes.push_back(tag_word[7:0]);
    bytes.push_back(tag_word[15:8]);
    bytes.push_back(8'h00);
    bytes.push_back(8'h00);
    for (int i = 0; i < s.desc_count; i++) begin
      bdc_desc_t d = desc_model[(s.first_desc+i)%Cfg.descriptors];
      area += 12 + d.out_len + d.in_len;
    end
    if (r.slot == 0) area += 2 * TIME_DG_BYTES;
    bytes.push_back(8'(area));
    bytes.push_back({1'b1, 1'b0, 3'b000, 3'(area >> 8)});
    bytes.push_back(8'(r.cycle));
    bytes.push_back(8'(r.cycle >> 8));
    // the system frame opens with the source and main-time datagrams, both
    // REF_TIME here, holding the egress time of this copy's own port: the
    // time of the launch count on the map, 64 ns to the byte after the SFD
    // and the port latency, rounded to ns
    if (r.slot == 0) begin
      longint egress = map_base_ns + longint'(r.count) * 8 + 64 + (longint'(TxLatency[copy]) + 128) / 256;
      for (int g = 0; g < 2; g++) begin
        logic [31:0] address = (g == 0) ? 32'(RefAddress) : 32'h0000_FFFF;
        bytes.push_back(CMD_REF_TIME);
        bytes.push_back((g == 0 || s.desc_count != 0) ? 8'h80 : 8'h00);
        for (int b = 0; b < 4; b++) bytes.push_back(address[8*b+:8]);
        bytes.push_back(8'd8);
        bytes.push_back(8'd0);
        bytes.push_back(8'd0);
        bytes.push_back(8'd0);
        for (int b = 0; b < 8; b++) bytes.push_back(8'(egress >> (8 * b)));
        bytes.push_back(8'h00);
        bytes.push_back(8'h00);
      end
      time_frames_checked[copy]++;
    end
    for (int i = 0; i < s.desc_count; i++) begin
      bdc_desc_t d = desc_model[(s.first_desc+i)%Cfg.descriptors];
      bytes.push_back(d.command);
      bytes.push_back((i == s.desc_count - 1) ? 8'h00 : 8'h80);
      for (int b = 0; b < 4; b++) bytes.push_back(d.address[8*b+:8]);
      bytes.push_back(8'(d.out_len));
      bytes.push_back(8'(d.out_len >> 8));
      bytes.push_back(8'(d.in_len));
      bytes.push_back(8'(d.in_len >> 8));
      for (int b = 0; b < d.out_len; b++) bytes.push_back(image_model[(d.out_offset+b)%ImageBytes]);
      for (int b = 0; b < d.in_len + 2; b++) bytes.push_back(8'h00);
    end
    while (bytes.size() < MIN_FRAME_BYTES) bytes.push_back(8'h00);
  endfunction

  // The transmitters are reset for 1 us, 3 us after the last launch of a
  // cycle, and the time steps by step_ns 2 us after they are ready again.
  // Every frame of the first two cycles of the new grid launches on both
  // ports at its boundary plus its offset in the new time. The reset and
  // its release are instants, so the step moves them in system time.
  // four fast slots at kept_offsets, sent on both ports, with the step records cleared
  task automatic four_slot_ring(longint cycle_ns);
    fast_ns = cycle_ns;
    slow_multiple = 1;
    lead_ns = 10_000;
    ctrl.fast_cycle_ns = 32'(fast_ns);
    ctrl.slow_multiple = 16'(slow_multiple);
    ctrl.lead_ns = 32'(lead_ns);
    // the return processor's reads stop while the model runs ahead of the banks
    tables_written = 1'b0;
    repeat (4) @(posedge clk);
    for (int s = 0; s < Cfg.slots; s++) begin
      slot_model[s].valid = s < 4;
      slot_model[s].cycle_class = CLASS_FAST;
      if (s < 4) slot_model[s].offset_ns = 32'(kept_offsets[s]);
      if (s > 0 && s < 4) slot_model[s].desc_count = 1;
      table_write(TABLE_SLOT, s, slot_model[s], '0);
    end
    commit_tables(0);
    tables_written = 1'b1;
    step_outcome.delete();
    step_sent.delete();
    step_sent_cycle.delete();
    step_sent_launches.delete();
    step_done = 1'b0;
    step_first_ns = 64'h3fff_ffff_ffff_ffff;
    launch_copies = 2'b11;
    broken = 1'b1;
    start_ring(40);
  endtask

  task automatic reset_step(longint step_ns);
    longint reset_boundary;
    longint first_index;
    longint first_build;
    int     new_sent;

    kept_offsets = '{0, 3_000, 5_500, 8_000};
    four_slot_ring(31_250);
    reset_boundary = start_ns + 2 * fast_ns;

    run_until(reset_boundary + kept_offsets[3] + 3_000);
    tx_reset_start_ns = longint'(now_ns);
    tx_reset_end_ns = 64'h3fff_ffff_ffff_ffff;
    tx_reset_seen = 1'b1;
    tx_reset <= 1'b1;
    run_until(tx_reset_start_ns + 1_000);
    tx_reset <= 1'b0;
    while (tx_domain_ready != '1) @(posedge clk);
    tx_reset_end_ns = longint'(now_ns);
    run_until(tx_reset_end_ns + 2_000);

    checking = 1'b0;
    stepping = 1'b1;
    @(negedge clk);
    map_invalid = 1'b1;
    u_clock.step(step_ns);
    @(posedge clk);
    epoch <= epoch + 1'b1;
    map_base_ns = map_base_ns + step_ns;
    tx_reset_start_ns += step_ns;
    tx_reset_end_ns += step_ns;
    step_done = 1'b1;
    @(negedge clk);
    step_first_ns = longint'(now_ns);
    $display("step of %0d ns %0d ns after the transmit reset, new time %0d ns", step_ns,
             step_first_ns - tx_reset_end_ns, step_first_ns);
    run_until(step_first_ns + 300);
    map_invalid = 1'b0;

    first_index = (step_first_ns + 1024 + lead_ns - start_ns + fast_ns - 1) / fast_ns;
    first_build = start_ns + first_index * fast_ns - lead_ns;
    if (first_build < step_first_ns + 1040)
      fail("the step lands where either boundary may be taken");
    run_until(start_ns + (first_index + 2) * fast_ns + 2000);

    new_sent = 0;
    for (longint k = first_index; k < first_index + 2; k++) begin
      for (int s = 0; s < 4; s++) begin
        for (int c = 0; c < COPIES; c++) begin
          automatic longint launch_ns = start_ns + k * fast_ns + kept_offsets[s];
          automatic string  key = $sformatf("%0d.%0d", launch_ns, c);
          if (!step_sent.exists(key) || step_sent[key] != 1)
            fail($sformatf(
                 "slot %0d at %0d ns in the new time after a transmit reset sent %0d times on port %0d",
                 s,
                 launch_ns,
                 step_sent.exists(
                     key
                 ) ? step_sent[key] : 0,
                 c
                 ));
          else new_sent++;
        end
      end
    end
    $display("%0d copies of the new grid sent after the transmit reset and the step", new_sent);
    drain();
    stepping = 1'b0;
  endtask

  longint frames_checked;
  longint frames_dual;

  for (genvar c = 0; c < COPIES; c++) begin : g_mac
    logic [7:0] received[$];
    logic [COUNT_W-1:0] frame_count;
    logic [REPORT_ID_W-1:0] frame_id;
    longint first_word_ns;
    bit first_word_stepped;
    typedef struct {
      longint             due;
      int                 tag;
      bdc_mac_tx_report_t report;
    } mac_response_t;
    mac_response_t responses[$];
    logic [1:0] domain_sync;

    // The transmit reset flushes both FIFOs at once and reports nothing of
    // them, and the core sees the domain go down two cycles later.
    always @(posedge clk) begin
      if (!rst_n) begin
        domain_sync <= 2'b11;
        tx_domain_ready[c] <= 1'b1;
      end else begin
        domain_sync <= {domain_sync[0], !tx_reset};
        tx_domain_ready[c] <= domain_sync[1];
      end
    end

    always @(posedge clk) begin
      if (!rst_n) begin
        mac_ready[c] <= 1'b0;
        mac_report_valid[c] <= 1'b0;
        received.delete();
        responses.delete();
      end else if (tx_reset || !tx_domain_ready[c]) begin
        mac_ready[c] <= 1'b0;
        mac_report_valid[c] <= 1'b0;
        if (tx_reset && (received.size() != 0 || responses.size() != 0)) begin
          if (received.size() != 0) cut_frames++;
          foreach (responses[i]) flushed_tags[responses[i].tag] = 1'b1;
          received.delete();
          responses.delete();
        end
        if (mac_valid[c] && !tx_domain_ready[c])
          fail("word offered to the MAC while its transmit side is in reset");
      end else begin
        mac_ready[c] <= random_below(8) != 0 && !(mac_block && c == 0);
        if (mac_report_valid[c] && mac_report_ready[c]) begin
          mac_report_valid[c] <= 1'b0;
          void'(responses.pop_front());
        end else if (!mac_report_valid[c] && responses.size() > 0 &&
                     responses[0].due <= cycle_count && !hold_reports) begin
          mac_report_valid[c] <= 1'b1;
          mac_report[c] <= responses[0].report;
        end

        if (mac_valid[c] && mac_ready[c]) begin
          automatic bdc_word_t w = mac_tx[c].word;
          if (!w.sof && received.size() == 0) fail("frame started without its first word");
          if (w.sof) begin
            if (received.size() != 0) fail("start of frame inside a frame");
            received.delete();
            frame_count = mac_tx[c].launch_count;
            frame_id = mac_tx[c].id;
            first_word_ns = longint'(now_ns);
            first_word_stepped = step_done;
            if (!mac_tx[c].timed) fail("cyclic frame not timed");
          end else if (mac_tx[c].launch_count != frame_count || mac_tx[c].id != frame_id) begin
            fail("launch count or id changed inside a frame");
          end
          if (w.bytes == 0 || w.bytes > 4 || (!w.eof && w.bytes != 4)) fail("bad word byte count");
          for (int b = 0; b < int'(w.bytes); b++) received.push_back(w.data[8*b+:8]);
          if (w.eof) begin
            automatic logic [15:0] tag_word = {received[15], received[14]};
            automatic int tag = int'(tag_word[TAG_W-1:0]);
            logic [7:0] expected[$];
            mac_response_t response;
            if (!tag_records[tag].live || tag_records[tag].gen != tag_word[13:10]) begin
              fail($sformatf("port %0d sent tag %0d that is not in flight", c, tag));
            end else begin
              if (!tag_records[tag].expected[c]) fail("frame sent on a port not in its copies");
              if (tag_records[tag].no_count)
                fail($sformatf("tag %0d sent without a launch count", tag));
              model_frame(tag, 1'(c), expected);
              if (expected.size() != received.size()) begin
                fail(
                    $sformatf(
                    "port %0d frame of %0d bytes, expected %0d", c, received.size(), expected.size()
                    ));
              end else begin
                foreach (expected[i]) begin
                  if (expected[i] !== received[i]) begin
                    fail($sformatf(
                         "port %0d tag %0d byte %0d is %h, expected %h",
                         c,
                         tag,
                         i,
                         received[i],
                         expected[i]
                         ));
                    break;
                  end
                end
              end
              // the count of the map at the hand-off, which is converted up
              // to 100 ns before the first word reaches the MAC
              if (first_word_ns >= map_shift_ns && tag_records[tag].launch_ns - lead_ns < map_shift_ns) begin
                automatic
                logic [COUNT_W-1:0]
                moved_count = expected_count(
                    tag_records[tag].launch_ns
                );
                automatic
                logic [COUNT_W-1:0]
                kept_count = count_before_shift(
                    tag_records[tag].launch_ns
                );
                if (frame_count != moved_count && !(frame_count == kept_count && first_word_ns < map_shift_ns + 100))
                  fail($sformatf(
                       "frame requested before the map moved carries count %0d, expected %0d",
                       frame_count,
                       moved_count
                       ));
                if (frame_count == moved_count) shift_frames++;
                tag_records[tag].count = frame_count;
              end else if (frame_count != tag_records[tag].count) begin
                fail($sformatf(
                     "frame launch count %0d, expected %0d", frame_count, tag_records[tag].count));
              end
              if (first_word_ns > tag_records[tag].launch_ns && !in_block(tag))
                fail("first word reached the MAC after the launch time");
              // its count may come from the counter before the reset
              if (tx_reset_seen && tag_records[tag].launch_ns >= tx_reset_start_ns &&
                  tag_records[tag].launch_ns - lead_ns < tx_reset_end_ns - 8)
                fail($sformatf(
                     "port %0d sent tag %0d requested before the transmit reset ended", c, tag));
              if (stepping && first_word_stepped) begin
                automatic string key = $sformatf("%0d.%0d", tag_records[tag].launch_ns, c);
                step_sent[key] = step_sent.exists(key) ? step_sent[key] + 1 : 1;
                step_sent_cycle[key] = tag_records[tag].cycle;
                step_sent_launches.push_back(tag_records[tag].launch_ns);
              end
              if (c == 1) frames_dual++;
              frames_checked++;
            end
            response.due = cycle_count + 2 + random_below(30);
            response.tag = tag;
            response.report = '0;
            response.report.id = frame_id;
            response.report.launched = 1'b1;
            response.report.sfd_count = frame_count;
            // a frame that reaches the MAC after its count is not sent
            if (tag_records[tag].live && first_word_ns > tag_records[tag].launch_ns && in_block(
                    tag
                )) begin
              response.report.launched = 1'b0;
              response.report.late = 1'b1;
              block_mac_late++;
            end
            responses.push_back(response);
            received.delete();
          end
        end
      end
    end
  end

  // acyclic gate

  longint busy_model[COPIES];
  longint last_update[COPIES];
  // launches and commits taken in the cycles before this one, latest in bit 0
  logic [GateUpdateCycles-1:0] update_history[COPIES];
  longint gate_opens;
  longint gate_closes;
  longint gate_near_open;
  longint gate_near_close;
  longint export_checks;

  typedef struct {
    longint due;
    bit     open;
    longint margin;
  } gate_expect_t;

  function automatic longint wire_ns(longint bytes);
    if (bytes < MIN_FRAME_BYTES) bytes = MIN_FRAME_BYTES;
    return (bytes + FCS_BYTES + PREAMBLE_BYTES + IFG_BYTES) * GMII_PERIOD_NS;
  endfunction

  for (genvar c = 0; c < COPIES; c++) begin : g_gate
    gate_expect_t expects       [$];
    // the mux takes the transmit side's state through a flop
    logic         tx_ready_seen;

    always @(posedge clk) tx_ready_seen <= tx_domain_ready[c];

    always @(posedge clk) begin
      if (!rst_n) begin
        gate_req_valid[c] <= 1'b0;
        gate_commit_valid[c] <= 1'b0;
        expects.delete();
        busy_model[c] = 0;
        last_update[c] = -100;
        update_history[c] = '0;
      end else begin
        automatic logic updated = 1'b0;
        // busy-until model, launches at their time and commits at now
        if (launch_valid[c] && launch_ready[c]) begin
          automatic longint base = longint'(launch[c].launch_ns);
          busy_model[c] = ((busy_model[c] > base) ? busy_model[c] : base) +
              wire_ns(launch[c].bytes);
          last_update[c] = cycle_count;
          updated = 1'b1;
        end
        if (gate_commit_valid[c] && gate_commit_ready[c]) begin
          automatic longint base = longint'(now_ns);
          busy_model[c] = ((busy_model[c] > base) ? busy_model[c] : base) +
              wire_ns(gate_commit_bytes[c]);
          last_update[c] = cycle_count;
          updated = 1'b1;
          gate_commit_valid[c] <= 1'b0;
        end else if (!gate_commit_valid[c] && checking && random_below(3000) == 0) begin
          gate_commit_valid[c] <= 1'b1;
          gate_commit_bytes[c] <= LEN_W'(60 + random_below(200));
        end

        if (gate_rsp_valid[c]) begin
          if (expects.size() == 0 || expects[0].due != cycle_count) begin
            fail("gate response at the wrong time");
          end else begin
            // nor is one answered open after a launch or commit taken since
            // the request, which would leave the answer stale at the commit
            if (update_history[c] != '0) expects[0].open = 1'b0;
            if (gate_rsp_open[c] != expects[0].open)
              fail($sformatf(
                   "port %0d gate %s, expected %s (margin %0d ns)",
                   c,
                   gate_rsp_open[c] ? "open" : "closed",
                   expects[0].open ? "open" : "closed",
                   expects[0].margin
                   ));
            if (expects[0].open) gate_opens++;
            else gate_closes++;
            if (expects[0].margin >= -16 && expects[0].margin < 0) gate_near_close++;
            if (expects[0].margin >= 0 && expects[0].margin < 16) gate_near_open++;
          end
          void'(expects.pop_front());
        end else if (expects.size() > 0 && expects[0].due < cycle_count) begin
          fail("gate response missing");
          void'(expects.pop_front());
        end

        // the expectation uses what the gate samples with the request
        if (gate_req_valid[c]) begin
          gate_expect_t e;
          automatic longint now = longint'(now_ns) + GateCommitMarginNs;
          automatic longint start = (busy_model[c] > now) ? busy_model[c] : now;
          e.due = cycle_count + GateLatency;
          if (!next_launch_valid[c]) begin
            e.margin = -100000;
          end else if (next_launch_ns[c] == {1'b0, {63{1'b1}}}) begin
            e.margin = 100000;
          end else begin
            e.margin = longint'(next_launch_ns[c]) - longint'(ctrl.guard_ns) - start -
                wire_ns(gate_req_bytes[c]);
          end
          // a request while the busy time is being updated, or while the
          // mux sees the transmitter in reset, is refused
          e.open = e.margin >= 0 && tx_ready_seen &&
              (cycle_count - last_update[c] > GateUpdateCycles);
          expects.push_back(e);
        end

        update_history[c] = {update_history[c][GateUpdateCycles-2:0], updated};

        gate_req_valid[c] <= 1'b0;
        if (checking && random_below(40) == 0) begin
          longint bytes;
          automatic longint now = longint'(now_ns) + GateCommitMarginNs;
          automatic longint start = (busy_model[c] > now) ? busy_model[c] : now;
          automatic longint room = longint'(next_launch_ns[c]) - longint'(ctrl.guard_ns) - start;
          // half the requests are aimed at the edge of the guard band
          if (random_below(
                  2
              ) == 0 && next_launch_valid[c] && room > wire_ns(
                  60
              ) && room < 20000) begin
            bytes = room / 8 - 24 + longint'(random_below(2));
          end else begin
            bytes = 40 + random_below(1500);
          end
          if (bytes > MAX_FRAME_BYTES) bytes = MAX_FRAME_BYTES;
          gate_req_valid[c] <= 1'b1;
          gate_req_bytes[c] <= LEN_W'(bytes);
        end
      end
    end
  end

  // the exported next launch is never later than the true next launch on P,
  // once the enable has passed the register in front of it; the sequence
  // sets the enable in the cycle of an edge, so two cycles are allowed
  logic [1:0] enable_history;

  always @(posedge clk) enable_history <= {enable_history[0], ctrl.enable};

  always @(posedge clk) begin
    if (rst_n && checking && ctrl.enable && enable_history == 2'b11) begin
      while (expected_launches.size() > 0 && expected_launches[0] < longint'(now_ns)) begin
        void'(expected_launches.pop_front());
      end
      if (next_launch_valid[0] && expected_launches.size() > 0) begin
        if (longint'(next_launch_ns[0]) > expected_launches[0])
          fail($sformatf(
               "next launch %0d exported, true next %0d", next_launch_ns[0], expected_launches[0]));
        export_checks++;
      end
    end
  end

  // sequence

  task automatic configure();
    fast_ns = (random_below(3) == 0) ? 31250 : 40000 + 1000 * random_below(20);
    slow_multiple = 2 + random_below(3);
    lead_ns = 4000 + 500 * random_below(8);
    ctrl = '0;
    ctrl.ethertype = 16'h88a4 ^ 16'(random_below(256));
    ctrl.source_mac = {16'h0200, tb_random(state)};
    ctrl.destination_mac = {16'h0100 + 16'(random_below(256)), tb_random(state)};
    ctrl.node_count = 9'd16;
    ctrl.fast_cycle_ns = 32'(fast_ns);
    ctrl.slow_multiple = 16'(slow_multiple);
    ctrl.lead_ns = 32'(lead_ns);
    ctrl.guard_ns = 32'd400 + 32'(random_below(400));
    for (int b = 0; b < ImageBytes; b++) image_model[b] = 8'(tb_random(state));
  endtask

  task automatic start_ring(int cycles);
    longint ahead = lead_ns + 20000;
    start_ns = longint'(now_ns) + ahead;
    ctrl.start_ns = 64'(start_ns);
    make_schedule(cycles);
    cycle_requests_seen.delete();
    last_closed = -1;
    last_swap = -1;
    previous_request_lead = 0;
    checking = 1'b1;
    ctrl.enable = 1'b1;
  endtask

  task automatic run_until(longint until_ns);
    while (longint'(now_ns) < until_ns) @(posedge clk);
  endtask

  // frames already built leave at their decision point, up to a lead time on
  task automatic drain();
    ctrl.enable = 1'b0;
    run_until(longint'(now_ns) + lead_ns);
    repeat (3000) @(posedge clk);
  endtask

  task automatic check_retired();
    for (int t = 0; t < tag_pool; t++) begin
      if (tag_records[t].live) begin
        fail($sformatf("tag %0d never retired", t));
        break;
      end
    end
    foreach (untagged[k])
      if (untagged[k] != 0) fail($sformatf("refused request %s never reported", k));
  endtask

  // Cycle m (KeptCycle) has four fast slots, the last of which launches
  // after the lead point of m + 1. The time steps while that frame waits at
  // both muxes, after the lead point of m + 1, so m + 1 is the step cycle
  // and the step keeps the frame of m. The kept frame launches at its
  // boundary plus its offset in the new time, or is reported late on both
  // ports when that time lies before the new time. The step cycle launches
  // nowhere, and the cycles after it launch at their boundaries plus their
  // offsets in the new time, numbered on from m + 2. With step_cycle_head
  // set the ring is in normal mode and the step comes once the kept frame
  // has gone, while slot 0 of the step cycle waits at both muxes. That frame
  // was handed to both ports, so both report it late.
  task automatic kept_step(longint cycle_ns, longint kept_offset, longint step_phase,
                           longint step_ns, bit kept_launches, bit step_cycle_head = 1'b0);
    longint kept_boundary;
    longint kept_launch;
    longint head_launch;
    longint head_cycle;
    longint first_index;
    longint first_build;
    int     kept_tag;
    int     new_sent;
    string  expected_outcome;

    kept_offsets = '{0, 4_000, 8_000, kept_offset};
    four_slot_ring(cycle_ns);
    kept_boundary = start_ns + KeptCycle * fast_ns;
    kept_launch = kept_boundary + kept_offset;
    head_launch = step_cycle_head ? kept_boundary + fast_ns : kept_launch;
    head_cycle = step_cycle_head ? KeptCycle + 1 : KeptCycle;

    run_until(kept_boundary + step_phase);
    checking = 1'b0;
    stepping = 1'b1;
    // In normal mode only the P copy is sent, which the checks above do not
    // expect. Only the muxes see normal mode here: the scheduler and the builder
    // stay broken, so every frame is still handed to both ports.
    if (step_cycle_head) red_state = '{mode: MODE_NORMAL, open: '1, default: '0};
    while (!(launch_valid == '1 && launch[0].launch_ns == 64'(head_launch) &&
             launch[1].launch_ns == 64'(head_launch)) &&
           longint'(now_ns) < kept_boundary + step_phase + 1800)
      @(posedge clk);
    repeat (20) @(posedge clk);
    if (!(launch_valid == '1 && launch[0].launch_ns == 64'(head_launch) &&
          launch[1].launch_ns == 64'(head_launch) && launch[0].cycle == CYCLE_W'(head_cycle)))
      fail($sformatf(
           "the frame launching at %0d ns is not waiting at both muxes before the step", head_launch
           ));
    kept_tag = int'(launch[0].tag);

    @(negedge clk);
    map_invalid = 1'b1;
    u_clock.step(step_ns);
    @(posedge clk);
    epoch <= epoch + 1'b1;
    map_base_ns = map_base_ns + step_ns;
    step_done   = 1'b1;
    // a frame launched after the step carries the count of the new time
    if (!step_cycle_head) tag_records[kept_tag].count = expected_count(kept_launch);
    @(negedge clk);
    step_first_ns = longint'(now_ns);
    $display("step of %0d ns at cycle %0d, new time %0d ns, head launch %0d ns from it", step_ns,
             cycle_count, step_first_ns, head_launch - step_first_ns);
    // the transmit map is valid again within 0.31 us
    run_until(step_first_ns + 300);
    map_invalid = 1'b0;

    // the first boundary whose build time lies 1,024 ns or more after the
    // first value of the new time, away from the 16 ns where either is taken
    first_index = (step_first_ns + 1024 + lead_ns - start_ns + fast_ns - 1) / fast_ns;
    first_build = start_ns + first_index * fast_ns - lead_ns;
    if (first_build < step_first_ns + 1040)
      fail("the step lands where either boundary may be taken");
    run_until(start_ns + (first_index + 2) * fast_ns + 2000);

    // the kept frame and the step cycle
    expected_outcome = kept_launches ? "launched" : "late";
    for (int c = 0; c < COPIES; c++) begin
      automatic string key = $sformatf("%0d.3.%0d", KeptCycle, c);
      automatic string outcome = step_outcome.exists(key) ? step_outcome[key] : "never";
      automatic string sent_key = $sformatf("%0d.%0d", kept_launch, c);
      if (!step_cycle_head && outcome != expected_outcome)
        fail($sformatf(
             "kept frame of cycle %0d reported %s on port %0d, expected %s",
             KeptCycle,
             outcome,
             c,
             expected_outcome
             ));
      if (!step_cycle_head && kept_launches && (!step_sent.exists(
              sent_key
          ) || step_sent[sent_key] != 1))
        fail($sformatf("kept frame of cycle %0d not sent exactly once on port %0d", KeptCycle, c));
      key = $sformatf("%0d.0.%0d", KeptCycle + 1, c);
      outcome = step_outcome.exists(key) ? step_outcome[key] : "never";
      if (step_cycle_head && outcome != "late")
        fail($sformatf(
             "slot 0 of the step cycle %0d reported %s on port %0d, expected late",
             KeptCycle + 1,
             outcome,
             c
             ));
      for (int s = 0; s < 4; s++) begin
        key = $sformatf("%0d.%0d.%0d", KeptCycle + 1, s, c);
        outcome = step_outcome.exists(key) ? step_outcome[key] : "never";
        if (outcome != "late in the builder" && outcome != "late")
          fail($sformatf(
               "slot %0d of the step cycle %0d reported %s on port %0d, expected late",
               s,
               KeptCycle + 1,
               outcome,
               c
               ));
      end
    end

    // nothing on S in normal mode
    if (step_cycle_head)
      foreach (step_sent[key])
        if (key.substr(key.len() - 2, key.len() - 1) == ".1")
          fail($sformatf(
               "frame of launch %s sent on S after the step in normal mode",
               key.substr(
                   0, key.len() - 3
               )
               ));

    // every frame sent after the step on the grid of the new time
    foreach (step_sent_launches[i]) begin
      automatic longint from_start = step_sent_launches[i] - start_ns;
      automatic bit on_grid = 1'b0;
      foreach (kept_offsets[s]) if (from_start % fast_ns == kept_offsets[s]) on_grid = 1'b1;
      if (!(kept_launches && step_sent_launches[i] == kept_launch) &&
          (!on_grid || from_start / fast_ns < first_index))
        fail($sformatf(
             "frame of launch %0d ns sent after the step, off the grid of the new time",
             step_sent_launches[i]
             ));
    end
    new_sent = 0;
    for (longint k = first_index; k < first_index + 2; k++) begin
      for (int s = 0; s < 4; s++) begin
        for (int c = 0; c < (step_cycle_head ? 1 : COPIES); c++) begin
          automatic longint launch_ns = start_ns + k * fast_ns + kept_offsets[s];
          automatic string  key = $sformatf("%0d.%0d", launch_ns, c);
          automatic longint number = KeptCycle + 2 + k - first_index;
          if (!step_sent.exists(key) || step_sent[key] != 1)
            fail($sformatf(
                 "slot %0d at %0d ns in the new time sent %0d times on port %0d",
                 s,
                 launch_ns,
                 step_sent.exists(
                     key
                 ) ? step_sent[key] : 0,
                 c
                 ));
          else if (step_sent_cycle[key] != number)
            fail($sformatf(
                 "slot %0d at %0d ns in the new time sent as cycle %0d, expected %0d",
                 s,
                 launch_ns,
                 step_sent_cycle[key],
                 number
                 ));
          else new_sent++;
        end
      end
    end
    begin
      automatic string head_key = $sformatf("%0d.%0d", head_cycle, step_cycle_head ? 0 : 3);
      $display(
          "frame at the head across the step: %s on P, %s on S, %0d copies of the new grid sent",
          step_outcome.exists({head_key, ".0"}) ? step_outcome[{head_key, ".0"}] : "never",
          step_outcome.exists({head_key, ".1"}) ? step_outcome[{head_key, ".1"}] : "never",
          new_sent);
    end
    drain();
    stepping  = 1'b0;
    red_state = TbRedState;
    check_retired();
  endtask

  longint stall_late_before;
  longint launched_before;
  longint phase_end;
  longint stall_boundary;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    state  = tb_seed(seed, 0);
    errors = 0;
    rst_n  = 1'b0;
    u_clock.start(64'd1_000_000 + 64'(tb_random(state) % 100000));
    map_base_ns = 1_000_000 - 64'(tb_random(state) % 8);
    checking = 1'b0;
    tables_written = 1'b0;
    exhaust_tags = 1'b0;
    image_stall = 1'b0;
    tx_reset = 1'b0;
    tx_reset_seen = 1'b0;
    map_invalid = 1'b0;
    epoch = 8'd3;
    red_state = TbRedState;
    stepping = 1'b0;
    step_done = 1'b0;
    step_first_ns = 64'h3fff_ffff_ffff_ffff;
    map_invalid_start_ns = 64'h3fff_ffff_ffff_ffff;
    map_invalid_end_ns = -1;
    unmapped_requests = 0;
    withdrawn_requests = 0;
    withdraw_started = 1'b0;
    unmapped_reports = 0;
    unmapped_errors = 0;
    old_run = 1'b0;
    mac_block = 1'b0;
    block_start_ns = 64'h3fff_ffff_ffff_ffff;
    block_end_ns = 0;
    block_check_until = 0;
    block_builder_late = 0;
    block_mac_late = 0;
    block_drop_latency_max = 0;
    hold_reports = 1'b0;
    launch_copies = 2'b01;
    broken = 1'b0;
    tag_pool = 64;
    timing_exempt_until = 0;
    table_req_valid = 1'b0;
    table_req = '0;
    active_bank_model = 1'b0;
    commits_rejected = 0;
    for (int c = 0; c < COPIES; c++) begin
      gate_req_bytes[c] = '0;
      gate_commit_bytes[c] = '0;
    end
    configure();
    reset_tracker();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // a write in the first cycle after reset
    table_write(TABLE_SLOT, 63, '0, '0);
    make_tables(seed % 2 == 1);
    write_tables();
    commit_made_tables();
    tables_written = 1'b1;
    table_check(40);

    // normal traffic
    start_ring(200);
    phase_end = start_ns + 3 * slow_multiple * fast_ns;
    run_until(phase_end);
    table_check(10);

    // both ports, then back to normal
    launch_copies = 2'b11;
    broken = 1'b1;
    run_until(phase_end + 2 * fast_ns);
    launch_copies = 2'b01;
    broken = 1'b0;
    phase_end += 3 * fast_ns;
    run_until(phase_end);

    // tags run out for one fast cycle
    exhaust_tags = 1'b1;
    run_until(phase_end + fast_ns);
    exhaust_tags = 1'b0;
    phase_end += 2 * fast_ns;
    run_until(phase_end);
    if (no_tag_seen == 0) fail("no frame reported without a tag");

    // the image stalls past a lead time, so a build misses its launch
    stall_late_before = late_reports;
    launched_before = launched_reports;
    // the stall starts just before a boundary's lead point, so slot 0 is caught
    stall_boundary = start_ns + ((phase_end - start_ns) / fast_ns + 1) * fast_ns;
    run_until(stall_boundary - lead_ns - 1000);
    image_stall = 1'b1;
    run_until(stall_boundary + 5000);
    image_stall = 1'b0;
    timing_exempt_until = longint'(now_ns) + 2 * lead_ns + 10000;
    phase_end = stall_boundary + 2 * fast_ns;
    run_until(phase_end);
    if (late_reports == stall_late_before) fail("image stall made no frame late");
    if (launched_reports == launched_before) fail("no frame launched after the stall");

    // port P blocked for a lead time and more, so the frames held for it
    // pass their deadlines in the builder and are dropped there at once
    block_start_ns = longint'(now_ns);
    block_end_ns = block_start_ns + 3 * fast_ns;
    block_check_until = block_end_ns + 2 * lead_ns + 10000;
    timing_exempt_until = block_check_until;
    mac_block = 1'b1;
    run_until(block_end_ns);
    mac_block = 1'b0;
    run_until(block_check_until);
    if (block_builder_late == 0) fail("no frame dropped by the builder while the port was blocked");
    phase_end = longint'(now_ns);

    // transmit reset with frames held in the MAC and a launch inside it
    hold_reports = 1'b1;
    while (g_mac[0].responses.size() == 0) @(posedge clk);
    begin
      automatic longint inside_ns = 0;
      foreach (expected_launches[i]) begin
        if (expected_launches[i] > longint'(now_ns) + 1000) begin
          inside_ns = expected_launches[i];
          break;
        end
      end
      if (inside_ns == 0) fail("no launch left for the transmit reset");
      tx_reset_start_ns = longint'(now_ns);
      tx_reset_end_ns = 64'h3fff_ffff_ffff_ffff;
      tx_reset_seen = 1'b1;
      tx_reset <= 1'b1;
      @(posedge clk);
      hold_reports = 1'b0;
      run_until(inside_ns + 1000);
      tx_reset <= 1'b0;
      while (tx_domain_ready != '1) @(posedge clk);
      tx_reset_end_ns = longint'(now_ns);
    end
    timing_exempt_until = longint'(now_ns) + 2 * lead_ns + 10000;
    phase_end = tx_reset_end_ns + lead_ns + 2 * fast_ns;
    run_until(phase_end);
    if (flushed_tags.size() == 0) fail("no frame held in the MAC at the transmit reset");
    if (flushed_tags_aborted != flushed_tags.size())
      fail($sformatf(
           "%0d of %0d frames flushed in the MAC reported aborted",
           flushed_tags_aborted,
           flushed_tags.size()
           ));
    if (launches_in_reset_aborted == 0)
      fail("no launch inside the transmit reset reported aborted");
    launched_before = launched_reports;
    run_until(phase_end + fast_ns);
    if (launched_reports == launched_before) fail("no frame launched after the transmit reset");

    // A short transmit reset while a frame whose launch lies well after its
    // release is already requested: that frame is reported aborted and never
    // sent on the restarted count.
    begin
      automatic longint target_ns = 0;
      automatic longint search_end = longint'(now_ns) + 4 * fast_ns;
      automatic longint aborted_before = requested_before_aborted;
      while (target_ns == 0 && longint'(now_ns) < search_end) begin
        foreach (expected_launches[i]) begin
          if (expected_launches[i] > longint'(now_ns) + 1500) begin
            if (expected_launches[i] < longint'(now_ns) + lead_ns - 500) begin
              target_ns = expected_launches[i];
            end
            break;
          end
        end
        if (target_ns == 0) repeat (20) @(posedge clk);
      end
      if (target_ns == 0) fail("no requested launch found for the short transmit reset");
      tx_reset_start_ns = longint'(now_ns);
      tx_reset_end_ns   = 64'h3fff_ffff_ffff_ffff;
      tx_reset <= 1'b1;
      repeat (100) @(posedge clk);
      tx_reset <= 1'b0;
      while (tx_domain_ready != '1) @(posedge clk);
      tx_reset_end_ns = longint'(now_ns);
      timing_exempt_until = longint'(now_ns) + 2 * lead_ns + 10000;
      phase_end = target_ns + lead_ns + 2 * fast_ns;
      run_until(phase_end);
      if (target_ns != 0 && requested_before_aborted == aborted_before) begin
        fail("no frame requested before the short transmit reset was reported aborted");
      end
      launched_before = launched_reports;
      run_until(phase_end + fast_ns);
      if (launched_reports == launched_before) begin
        fail("no frame launched after the short transmit reset");
      end
      phase_end = phase_end + fast_ns;
    end

    // The map is invalid around the next lead point. That frame takes a tag,
    // is never sent and retires with every copy reported not launched, and
    // its cycle closes.
    begin
      automatic longint lead_point = 0;
      foreach (expected_launches[i]) begin
        if (expected_launches[i] - lead_ns > longint'(now_ns) + 2000) begin
          lead_point = expected_launches[i] - lead_ns;
          break;
        end
      end
      if (lead_point == 0) fail("no lead point left for the invalid map");
      map_invalid_start_ns = lead_point - 400;
      map_invalid_end_ns   = lead_point + 400;
      run_until(map_invalid_start_ns);
      map_invalid = 1'b1;
      run_until(map_invalid_end_ns);
      map_invalid = 1'b0;
      phase_end   = lead_point + lead_ns + 2 * fast_ns;
      run_until(phase_end);
      if (unmapped_requests == 0) fail("no request without a count reached the builder");
      if (unmapped_errors != unmapped_requests)
        fail($sformatf(
             "%0d requests without a count, %0d logged", unmapped_requests, unmapped_errors));
      foreach (unmapped_keys[k]) begin
        automatic longint k_cycle;
        void'($sscanf(k, "%d.", k_cycle));
        if (last_closed < k_cycle)
          fail($sformatf("cycle of request %s without a count not closed", k));
      end
      unmapped_keys.delete();
    end

    // The map moves one count between the requests of the frames in flight
    // and their hand-off. No system frame is in flight then, and no lead
    // point lies near the move.
    begin
      automatic longint shift_at = 0;
      foreach (expected_launches[i]) begin
        automatic longint candidate = expected_launches[i] - lead_ns / 2;
        automatic bit clear = candidate > longint'(now_ns) + lead_ns + 2000;
        foreach (expected_launches[j]) begin
          automatic longint launch_j = expected_launches[j];
          if (launch_j - lead_ns > candidate - 300 && launch_j - lead_ns < candidate + 300)
            clear = 1'b0;
          if ((launch_j - start_ns) % fast_ns == 0 && candidate > launch_j - lead_ns - 300 &&
              candidate < launch_j + 300)
            clear = 1'b0;
        end
        if (clear) begin
          shift_at = candidate;
          break;
        end
      end
      if (shift_at == 0) fail("no instant with frames in flight for the map to move");
      $display("map moves at %0d ns, now %0d ns", shift_at, now_ns);
      run_until(shift_at);
      map_base_before_ns = map_base_ns;
      map_base_ns = map_base_ns + 8;
      map_shift_ns = longint'(now_ns);
      phase_end = map_shift_ns + lead_ns + fast_ns;
      run_until(phase_end);
      if (shift_frames == 0) fail("no frame was in flight when the map moved");
    end

    // disable in mid-cycle, the cycle in progress still closes, unless its
    // last frame was already requested and the cycle closed before
    run_until(phase_end + fast_ns + fast_ns / 2);
    begin
      automatic longint open_cycle = last_swap;
      automatic bit closed_before = last_closed == open_cycle;
      drain();
      if (last_closed != open_cycle)
        fail($sformatf(
             "cycle %0d in progress at the disable closed up to %0d", open_cycle, last_closed));
      if (closed_at_disable != (closed_before ? 0 : 1))
        fail("cycle in progress not closed exactly once at the disable");
    end
    checking = 1'b0;
    check_retired();

    // disable and enable again after 0 to 4 us, half of the time with the
    // builder held by an image stall, and each run's first boundaries swap
    for (int step = 0; step < 8; step++) begin
      automatic longint delay_ns = step == 0 ? 0 : (step == 1 ? 3 : 1 << (step + 5));
      automatic bit stall = step % 2 == 1;
      automatic longint reenable_ns;
      checking = 1'b1;
      start_ring(200);
      phase_end = start_ns + fast_ns + longint'(random_below(32'(fast_ns)));
      run_until(phase_end);
      if (stall) begin
        image_stall = 1'b1;
        timing_exempt_until = longint'(now_ns) + delay_ns + 2 * lead_ns + 10000;
      end
      run_until(phase_end + 300);
      old_run = 1'b1;
      ctrl.enable = 1'b0;
      reenable_ns = longint'(now_ns) + delay_ns;
      while (longint'(now_ns) < reenable_ns) @(posedge clk);
      image_stall = 1'b0;
      // The gate of a disabled ring is held by built frames alone. A built
      // launch stays in the scheduler's queue until its time has passed, plus
      // a few cycles, so only launches more than 10 ns past are dropped here.
      @(posedge clk);
      while (taken_launches.size() > 0 && taken_launches[0] < longint'(now_ns) - 10)
      void'(taken_launches.pop_front());
      if (taken_launches.size() == 0 && delay_ns > 100 &&
          longint'(next_launch_ns[0]) < longint'(now_ns) + lead_ns - 100)
        fail($sformatf(
             "disabled ring reports a launch at %0d, %0d ns ahead",
             next_launch_ns[0],
             longint'(next_launch_ns[0]) - longint'(now_ns)
             ));
      // the next run's first launch lies a lead time after the enable
      ctrl.start_ns = 64'(longint'(now_ns) + lead_ns + 20000);
      if (next_launch_valid[0] && longint'(next_launch_ns[0]) > longint'(ctrl.start_ns))
        fail($sformatf(
             "disabled ring reports %0d, after the next run's first launch %0d",
             next_launch_ns[0],
             ctrl.start_ns
             ));
      ctrl.enable = 1'b1;
      begin
        automatic longint drain_limit = longint'(now_ns) + lead_ns;
        while (sched_draining && longint'(now_ns) < drain_limit) @(posedge clk);
        if (sched_draining) fail("scheduler still draining a lead time after the disable");
      end
      repeat (4) @(posedge clk);
      old_run  = 1'b0;
      start_ns = longint'(ctrl.start_ns);
      make_schedule(200);
      cycle_requests_seen.delete();
      last_closed = -1;
      last_swap = -1;
      previous_request_lead = 0;
      run_until(start_ns + 2 * fast_ns);
      if (last_swap < 1)
        fail($sformatf(
             "run enabled %0d ns after its disable swapped %0d boundaries", delay_ns, last_swap + 1
             ));
      drain();
      checking = 1'b0;
      check_retired();
    end
    timing_exempt_until = 0;

    // reset in mid-traffic, then run again on the same tables
    checking = 1'b1;
    start_ring(200);
    phase_end = start_ns + 2 * fast_ns;
    run_until(phase_end + fast_ns / 3);
    checking = 1'b0;
    rst_n <= 1'b0;
    ctrl.enable = 1'b0;
    active_bank_model = 1'b0;
    repeat (4) @(posedge clk);
    reset_tracker();
    rst_n <= 1'b1;
    table_write(TABLE_DESC, 0, '0, desc_model[0]);
    table_check(5);
    start_ring(200);
    phase_end = start_ns + 2 * slow_multiple * fast_ns;
    run_until(phase_end);
    drain();
    checking = 1'b0;
    check_retired();

    // a kept frame left 1 ms behind the new time by a forward step, one left
    // 153 us ahead of it by a backward step, and a frame of the step cycle
    // at both muxes left 1 ms behind it
    kept_step(31_250, 29_250, 22_200, 1_007_589, 1'b0);
    kept_step(200_000, 195_000, 192_000, -150_000, 1'b1);
    kept_step(31_250, 29_250, 30_000, 1_007_589, 1'b0, 1'b1);
    // a step back after a transmit reset, within a lead time of its release
    reset_step(-76_533);

    if (closed_events < 4) fail("too few cycle-closed events");
    if (gate_near_open == 0 || gate_near_close == 0)
      fail("gate never decided within 16 ns of the guard band on both sides");
    if (frames_dual == 0) fail("no frame on the S port");
    if (time_frames_checked[0] == 0 || time_frames_checked[1] == 0)
      fail("no system frame with its time datagrams checked on both ports");
    if (seed % 2 == 1 && commits_rejected == 0) fail("order error not rejected by the commit");

    $display("frames %0d (S %0d), requests %0d, closed %0d, late %0d, untagged %0d",
             frames_checked, frames_dual, requests_seen, closed_events, late_reports, no_tag_seen);
    $display("system frames with time datagrams: %0d on P, %0d on S", time_frames_checked[0],
             time_frames_checked[1]);
    $display("gate open %0d closed %0d, near edge open %0d closed %0d, export checks %0d",
             gate_opens, gate_closes, gate_near_open, gate_near_close, export_checks);
    $display("transmit reset: flushed %0d, aborted %0d, in reset %0d, cut %0d",
             flushed_tags.size(), aborted_reports, launches_in_reset_aborted, cut_frames);
    $display(
        "invalid map and disables: %0d and %0d requests without a count, %0d copies reported not launched",
        unmapped_requests, withdrawn_requests, unmapped_reports);
    if (errors == 0 && withdrawn_requests == 0) fail("no request withdrawn at a disable");
    $display("map moved one count: %0d copies in flight sent with the new count", shift_frames);
    $display(
        "blocked port: %0d dropped by the builder (at most %0d ns after the deadline), %0d late in the MAC",
        block_builder_late, block_drop_latency_max, block_mac_late);
    $display("request slack max %0d ns, return reads %0d, image reads %0d, tags retired %0d",
             request_lead_slack_max, return_reads, image_reads, tags_retired);
    if (errors == 0) $display("PASS bdc_ring_tx_tb seed %0d", seed);
    else $display("FAIL bdc_ring_tx_tb seed %0d: %0d errors", seed, errors);
    $finish;
  end

  initial begin
    wait (cycle_count == Watchdog);
    $display("FAIL bdc_ring_tx_tb: watchdog at %0d cycles", Watchdog);
    $finish;
  end

endmodule
