module bdc_sched_table #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type table_req_t = bdc_pkg::bdc_table_req_t,
    parameter type table_rsp_t = bdc_pkg::bdc_table_rsp_t,
    parameter type table_read_t = bdc_pkg::bdc_table_read_t
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    // cycle settings, taken by the commit check
    input  logic               [                31:0] fast_cycle_ns,
    input  logic               [                15:0] slow_multiple,
    input  logic                                      running,
    // register access
    input  logic                                      table_req_valid,
    output logic                                      table_req_ready,
    input  table_req_t                                table_req,
    output logic                                      table_rsp_valid,
    output table_rsp_t                                table_rsp,
    // slot reads of the fast and slow lists, bank in the top address bit
    input  logic               [                 1:0] list_read,
    input  logic               [   bdc_pkg::SLOT_W:0] list_address   [2],
    output bdc_pkg::bdc_slot_t                        list_data      [2],
    // builder and return processor
    input  logic                                      build_read_valid,
    output logic                                      build_read_ready,
    input  table_read_t                               build_read,
    output logic                                      build_data_valid,
    output table_rsp_t                                build_data,
    input  logic                                      return_read_valid,
    output logic                                      return_read_ready,
    input  table_read_t                               return_read,
    output logic                                      return_data_valid,
    output table_rsp_t                                return_data,
    // bank swap with the pacer
    output logic                                      swap_ready,
    input  logic                                      swap_now,
    input  logic                                      old_requests_done,
    input  logic               [                 1:0] bank_idle,
    // RING_TABLE_STATUS, RING_GAP and the TABLE cause
    output logic                                      active_bank,
    output logic                                      busy,
    output logic                                      pending,
    output logic                                      rejected,
    output logic               [                 3:0] reason,
    output logic               [                31:0] gap_ns,
    output logic                                      table_event
);

  import bdc_pkg::*;

  localparam int unsigned SlotCount = Cfg.slots;
  localparam int unsigned DescCount = Cfg.descriptors;
  localparam int unsigned SlotWidth = $bits(bdc_slot_t);
  localparam int unsigned DescWidth = $bits(bdc_desc_t);
  localparam int unsigned WireWidth = 14;
  localparam int unsigned ListWidth = 32 + WireWidth;
  localparam int unsigned LengthWidth = 24;
  localparam logic [LengthWidth-1:0] FrameMax = LengthWidth'(MAX_FRAME_BYTES);
  localparam logic [LengthWidth-1:0] SystemFrameMax = LengthWidth'(MAX_FRAME_BYTES - 256);
  localparam logic [14:0] ImageBytes = 15'(1 << IMAGE_ADDR_W);
  localparam logic [DESC_W:0] DescLimit = (DESC_W + 1)'(DescCount);

  // rejection reasons of "Interface", Table commit
  localparam int unsigned ReasonSlot0 = 1;
  localparam int unsigned ReasonOrder = 2;
  localparam int unsigned ReasonOffset = 3;
  localparam int unsigned ReasonRange = 4;
  localparam int unsigned ReasonLength = 5;
  localparam int unsigned ReasonImage = 6;
  localparam int unsigned ReasonCommand = 7;
  localparam int unsigned ReasonOverlap = 8;
  localparam int unsigned Reasons = 8;

  // table copies

  // Each reader has its own copy of both banks, all written together, so
  // every read port has a fixed latency of one cycle and needs no arbiter.
  // The bank is the top address bit.
  localparam int unsigned SlotCopies = 4;
  localparam int unsigned SlotBuild = 2;
  localparam int unsigned SlotShared = 3;
  localparam int unsigned DescCopies = 2;
  localparam int unsigned DescBuild = 0;
  localparam int unsigned DescShared = 1;

  logic                slot_write;
  logic                desc_write;
  logic                write_bank;
  logic [DESC_W-1:0]   write_index;
  bdc_slot_t           write_slot;
  bdc_desc_t           write_desc;
  logic                slot_read      [SlotCopies];
  logic                slot_read_bank [SlotCopies];
  logic [SLOT_W-1:0]   slot_read_index[SlotCopies];
  logic [SlotWidth-1:0] slot_rdata    [SlotCopies];
  bdc_slot_t           slot_data      [SlotCopies];
  logic                desc_read      [DescCopies];
  logic                desc_read_bank [DescCopies];
  logic [DESC_W-1:0]   desc_read_index[DescCopies];
  logic [DescWidth-1:0] desc_rdata    [DescCopies];
  bdc_desc_t           desc_data      [DescCopies];

  for (genvar c = 0; c < SlotCopies; c++) begin : g_slot_copy
    bdc_ram_1r1w #(
        .DEPTH(2 * SlotCount),
        .WIDTH(SlotWidth)
    ) u_slots (
        .clk  (clk),
        .rst_n(rst_n),
        .read (slot_read[c]),
        .raddr({slot_read_bank[c], slot_read_index[c]}),
        .rdata(slot_rdata[c]),
        .write(slot_write),
        .waddr({write_bank, write_index[SLOT_W-1:0]}),
        .wdata(write_slot)
    );

    assign slot_data[c] = bdc_slot_t'(slot_rdata[c]);
  end

  for (genvar c = 0; c < DescCopies; c++) begin : g_desc_copy
    bdc_ram_1r1w #(
        .DEPTH(2 * DescCount),
        .WIDTH(DescWidth)
    ) u_descs (
        .clk  (clk),
        .rst_n(rst_n),
        .read (desc_read[c]),
        .raddr({desc_read_bank[c], desc_read_index[c]}),
        .rdata(desc_rdata[c]),
        .write(desc_write),
        .waddr({write_bank, write_index}),
        .wdata(write_desc)
    );

    assign desc_data[c] = bdc_desc_t'(desc_rdata[c]);
  end

  // pacer lists
  for (genvar l = 0; l < 2; l++) begin : g_list
    assign slot_read[l] = list_read[l];
    assign slot_read_bank[l] = list_address[l][SLOT_W];
    assign slot_read_index[l] = list_address[l][SLOT_W-1:0];
    assign list_data[l] = slot_data[l];
  end

  // builder port
  logic build_read_fire;
  logic build_slot_q;

  assign build_read_ready = 1'b1;
  assign build_read_fire = build_read_valid && build_read_ready;
  assign slot_read[SlotBuild] = build_read_fire && build_read.kind == TABLE_SLOT;
  assign slot_read_bank[SlotBuild] = build_read.bank;
  assign slot_read_index[SlotBuild] = build_read.index[SLOT_W-1:0];
  assign desc_read[DescBuild] = build_read_fire && build_read.kind == TABLE_DESC;
  assign desc_read_bank[DescBuild] = build_read.bank;
  assign desc_read_index[DescBuild] = build_read.index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_data_valid <= 1'b0;
      build_slot_q <= 1'b0;
    end else begin
      build_data_valid <= build_read_fire;
      build_slot_q <= build_read.kind == TABLE_SLOT;
    end
  end

  always_comb begin
    build_data = '0;
    if (build_slot_q) begin
      build_data.slot = slot_data[SlotBuild];
    end else begin
      build_data.desc = desc_data[DescBuild];
    end
  end

  // bank state
  logic active_q;
  logic busy_q;
  logic pending_q;
  logic ready_q;

  // shared port: return processor first, then register reads, then the
  // check and copy engine
  logic              engine_read;
  logic              engine_bank;
  logic [DESC_W-1:0] engine_index;
  logic              engine_slot;
  logic              engine_desc;
  logic              engine_fire;
  logic              return_fire;
  logic              register_fire;
  logic              register_read_fire;
  logic              shared_slot_read;
  logic              shared_desc_read;
  logic              shared_bank;
  logic [DESC_W-1:0] shared_index;
  logic              return_pending_q;
  logic              register_pending_q;
  logic              engine_pending_q;
  logic              shared_slot_q;

  assign return_read_ready = 1'b1;
  assign return_fire = return_read_valid && return_read_ready;

  // Register reads wait in a short queue while the return processor reads,
  // so the ready comes from a register and never from that port.
  typedef struct packed {
    bdc_table_kind_e   kind;
    logic              active;
    logic [DESC_W-1:0] index;
  } held_read_t;

  logic       read_in_ready;
  logic       held_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] held_count;
  /* verilator lint_on UNUSEDSIGNAL */
  held_read_t held_in;
  held_read_t held;

  assign held_in = '{kind: table_req.kind, active: table_req.active, index: table_req.index};

  bdc_fifo #(
      .data_t(held_read_t),
      .DEPTH (2)
  ) u_reads (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (register_fire && !table_req.write),
      .in_ready (read_in_ready),
      .in_data  (held_in),
      .out_valid(held_valid),
      .out_ready(!return_fire),
      .out_data (held),
      .count    (held_count)
  );

  assign table_req_ready = read_in_ready;
  assign register_fire = table_req_valid && table_req_ready;
  assign register_read_fire = held_valid && !return_fire;
  assign engine_fire = engine_read && !return_fire && !register_read_fire;

  always_comb begin
    shared_slot_read = 1'b0;
    shared_desc_read = 1'b0;
    shared_bank = engine_bank;
    shared_index = engine_index;
    if (return_fire) begin
      shared_slot_read = return_read.kind == TABLE_SLOT;
      shared_desc_read = return_read.kind == TABLE_DESC;
      shared_bank = return_read.bank;
      shared_index = return_read.index;
    end else if (register_read_fire) begin
      shared_slot_read = held.kind == TABLE_SLOT;
      shared_desc_read = held.kind == TABLE_DESC;
      shared_bank = held.active ? active_q : !active_q;
      shared_index = held.index;
    end else if (engine_fire) begin
      shared_slot_read = engine_slot;
      shared_desc_read = engine_desc;
    end
  end

  assign slot_read[SlotShared] = shared_slot_read;
  assign slot_read_bank[SlotShared] = shared_bank;
  assign slot_read_index[SlotShared] = shared_index[SLOT_W-1:0];
  assign desc_read[DescShared] = shared_desc_read;
  assign desc_read_bank[DescShared] = shared_bank;
  assign desc_read_index[DescShared] = shared_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_pending_q <= 1'b0;
      register_pending_q <= 1'b0;
      engine_pending_q <= 1'b0;
      shared_slot_q <= 1'b0;
    end else begin
      return_pending_q <= return_fire;
      register_pending_q <= register_read_fire;
      engine_pending_q <= engine_fire;
      shared_slot_q <= shared_slot_read;
    end
  end

  table_rsp_t shared_data;

  always_comb begin
    shared_data = '0;
    if (shared_slot_q) begin
      shared_data.slot = slot_data[SlotShared];
    end else begin
      shared_data.desc = desc_data[DescShared];
    end
  end

  assign return_data_valid = return_pending_q;
  assign return_data = shared_data;
  assign table_rsp_valid = register_pending_q;
  assign table_rsp = shared_data;

  // commit check, gap and copy engine

  typedef enum logic [4:0] {
    ENGINE_IDLE,
    ENGINE_SLOW,
    ENGINE_SLOW_HIGH,
    ENGINE_SLOT_READ,
    ENGINE_SLOT_WAIT,
    ENGINE_SLOT_COMPARE,
    ENGINE_SLOT_FLAGS,
    ENGINE_DESC_READ,
    ENGINE_DESC_WAIT,
    ENGINE_DESC_EVAL,
    ENGINE_DESC_SUM,
    ENGINE_SLOT_LENGTH,
    ENGINE_SLOT_STORE,
    ENGINE_DECIDE,
    ENGINE_GAP_READ,
    ENGINE_GAP_READ_SLOW,
    ENGINE_GAP_LOAD,
    ENGINE_GAP_ORDER,
    ENGINE_GAP_PICK,
    ENGINE_GAP_ROOM,
    ENGINE_GAP_BETTER,
    ENGINE_GAP_BEST,
    ENGINE_READY,
    ENGINE_WAIT_FREE,
    ENGINE_COPY
  } engine_e;

  engine_e engine_q;

  logic commit_fire;
  logic clear_fire;
  logic register_write_fire;

  assign commit_fire = register_fire && table_req.write && table_req.kind == TABLE_COMMIT;
  assign clear_fire = register_fire && table_req.write && table_req.kind == TABLE_CLEAR;
  assign register_write_fire = register_fire && table_req.write &&
      (table_req.kind == TABLE_SLOT || table_req.kind == TABLE_DESC);

  // The gap of the active table is computed again when the cycle settings
  // differ from those it was computed with. The engine then walks the active
  // bank as for a commit, but changes neither bank nor the rejection fields.
  logic        regap_q;
  logic        commit_waiting_q;
  logic        gap_known_q;
  logic [31:0] gap_fast_q;
  logic [15:0] gap_multiple_q;
  logic        settings_changed;
  logic [15:0] multiple_setting;

  assign multiple_setting = slow_multiple == '0 ? 16'd1 : slow_multiple;
  assign settings_changed = gap_known_q &&
      (fast_cycle_ns != gap_fast_q || multiple_setting != gap_multiple_q);

  // settings taken at the commit
  logic [31:0] fast_q;
  logic [15:0] multiple_q;
  logic [31:0] slow_q;
  logic        slow_over_q;
  logic [ 3:0] multiply_step_q;
  logic [31:16] addend_q;
  logic        multiply_bit;
  logic [16:0] slow_low_sum;
  logic [16:0] slow_high_sum;
  logic        low_carry_q;
  logic        shifted_bit_q;

  // each step doubles the length and adds the fast cycle, in 16-bit halves
  assign multiply_bit = multiple_q[4'(15-multiply_step_q)];
  assign slow_low_sum = {1'b0, slow_q[14:0], 1'b0} + {1'b0, multiply_bit ? fast_q[15:0] : 16'd0};
  assign slow_high_sum = {1'b0, slow_q[30:16], shifted_bit_q} + {1'b0, addend_q[31:16]} +
      17'(low_carry_q);

  // slot walk
  logic        [SLOT_W-1:0] slot_index_q;
  bdc_slot_t                slot_q;
  logic        [       1:0] seen_q;
  logic        [      31:0] last_offset_q  [2];
  logic        [       1:0] order_low_q;
  logic        [       1:0] offset_high_q;
  logic        [  DESC_W:0] range_end_q;
  logic        [ Reasons:1] fail_q;
  logic     [DescCount-1:0] desc_used_q;
  logic                     desc_taken_q;
  logic        [  DESC_W:0] desc_index_q;
  logic        [  DESC_W:0] desc_left_q;
  // the address and expected WKC need no check
  /* verilator lint_off UNUSEDSIGNAL */
  bdc_desc_t                desc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [      12:0] desc_length_q;
  logic                     desc_image_bad_q;
  logic                     desc_command_bad_q;
  logic [LengthWidth-1:0]   length_q;
  logic [    WireWidth-1:0] wire_q;
  logic                     length_bad_q;
  logic        [    SLOT_W:0] fast_count_q;
  logic        [    SLOT_W:0] slow_count_q;

  logic class_slow;

  assign class_slow = slot_q.cycle_class == CLASS_SLOW;

  // datagram data on the wire and image ranges of one descriptor
  logic        command_read;
  logic        command_write;
  logic [14:0] out_end;
  logic [14:0] in_end;

  assign command_read = desc_q.command inside {CMD_POS_RD, CMD_CFG_RD, CMD_BC_RD, CMD_LOG_RD};
  assign command_write = desc_q.command inside {CMD_NOP, CMD_POS_WR, CMD_CFG_WR, CMD_BC_WR,
                                                CMD_LOG_WR};
  assign out_end = 15'(desc_q.out_offset) + 15'(desc_q.out_len);
  assign in_end = 15'(desc_q.in_offset) + 15'(desc_q.in_len) + 15'(WKC_BYTES);

  // frame time on the wire, preamble, FCS and gap included
  localparam int unsigned WireBytes = PREAMBLE_BYTES + FCS_BYTES + IFG_BYTES;

  logic [LengthWidth-1:0] frame_bytes;
  logic [WireWidth-4:0]   wire_bytes;

  assign frame_bytes = length_q;
  assign wire_bytes = frame_bytes < LengthWidth'(MIN_FRAME_BYTES) ?
      (WireWidth - 3)'(MIN_FRAME_BYTES + WireBytes) :
      frame_bytes[WireWidth-4:0] + (WireWidth - 3)'(WireBytes);

  // launch lists of the shadow, fast slots then slow slots, each sorted by
  // the order check
  logic                 list_write;
  logic [     SLOT_W:0] list_write_address;
  logic [ListWidth-1:0] list_write_data;
  logic                 gap_read;
  logic [     SLOT_W:0] gap_read_address;
  logic [ListWidth-1:0] gap_read_data;

  assign list_write_data = {slot_q.offset_ns, wire_q};
  assign list_write = engine_q == ENGINE_SLOT_STORE && slot_q.valid;
  assign list_write_address = class_slow ? {1'b1, slow_count_q[SLOT_W-1:0]} :
      {1'b0, fast_count_q[SLOT_W-1:0]};

  bdc_ram_1r1w #(
      .DEPTH(2 * SlotCount),
      .WIDTH(ListWidth)
  ) u_lists (
      .clk  (clk),
      .rst_n(rst_n),
      .read (gap_read),
      .raddr(gap_read_address),
      .rdata(gap_read_data),
      .write(list_write),
      .waddr(list_write_address),
      .wdata(list_write_data)
  );

  // merge of the fast slots repeated in each fast cycle with the slow slots
  logic [  SLOT_W:0] fast_item_q;
  logic [      15:0] repeat_q;
  logic [  SLOT_W:0] slow_item_q;
  logic [      31:0] fast_base_q;
  logic [      31:0] fast_launch_q;
  logic [      31:0] slow_launch_q;
  logic [WireWidth-1:0] fast_wire_q;
  logic [WireWidth-1:0] slow_wire_q;
  logic              fast_left_q;
  logic              slow_left_q;
  logic              pick_fast_q;
  logic              last_item_q;
  logic [      31:0] item_launch_q;
  logic [WireWidth-1:0] item_wire_q;
  logic [      31:0] room_q;
  logic              room_negative_q;
  logic              fast_first_q;
  logic              room_better_q;
  logic [      31:0] item_end_q;
  logic [      31:0] previous_end_q;
  logic [      31:0] best_q;
  logic [      31:0] fast_base_next_q;
  logic [      31:0] fast_offset_q;

  // The sums run every cycle without an enable and are taken only in the
  // state that needs them, when their operands have settled.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fast_base_next_q <= '0;
      fast_launch_q <= '0;
      room_q <= '0;
      room_negative_q <= 1'b0;
      fast_first_q <= 1'b0;
      room_better_q <= 1'b0;
      item_end_q <= '0;
    end else begin
      fast_base_next_q <= fast_base_q + fast_q;
      fast_launch_q <= fast_base_q + fast_offset_q;
      room_q <= item_launch_q - previous_end_q;
      room_negative_q <= item_launch_q < previous_end_q;
      fast_first_q <= fast_launch_q <= slow_launch_q;
      room_better_q <= room_q > best_q;
      item_end_q <= item_launch_q + 32'(item_wire_q);
    end
  end

  assign gap_read = engine_q inside {ENGINE_GAP_READ, ENGINE_GAP_READ_SLOW};
  assign gap_read_address = engine_q == ENGINE_GAP_READ ? {1'b0, fast_item_q[SLOT_W-1:0]} :
      {1'b1, slow_item_q[SLOT_W-1:0]};

  // copy of the new active bank into the old one
  // The data of a read is written to the shadow in the cycle it arrives.
  logic [  DESC_W:0] copy_issue_q;
  logic              copy_write;
  logic [DESC_W-1:0] copy_index;
  logic              copy_done;

  assign copy_write = engine_q == ENGINE_COPY && engine_pending_q;
  assign copy_index = copy_issue_q[DESC_W-1:0] - 1'b1;
  assign copy_done = copy_issue_q == DescLimit && !engine_pending_q;

  always_comb begin
    engine_read = 1'b0;
    engine_bank = regap_q ? active_q : !active_q;
    engine_index = '0;
    engine_slot = 1'b0;
    engine_desc = 1'b0;
    case (engine_q)
      ENGINE_SLOT_READ: begin
        engine_read  = 1'b1;
        engine_index = DESC_W'(slot_index_q);
        engine_slot  = 1'b1;
      end
      ENGINE_DESC_READ: begin
        engine_read  = desc_left_q != '0;
        engine_index = desc_index_q[DESC_W-1:0];
        engine_desc  = 1'b1;
      end
      ENGINE_COPY: begin
        engine_read  = copy_issue_q != DescLimit;
        engine_bank  = active_q;
        engine_index = copy_issue_q[DESC_W-1:0];
        engine_slot  = copy_issue_q < (DESC_W + 1)'(SlotCount);
        engine_desc  = 1'b1;
      end
      default: begin
      end
    endcase
  end

  // table writes: registers and the copy into the shadow, the clear into
  // the bank its request names
  always_comb begin
    slot_write = 1'b0;
    desc_write = 1'b0;
    write_bank = !active_q;
    write_index = table_req.index;
    write_slot = table_req.slot;
    write_desc = table_req.desc;
    if (copy_write) begin
      write_index = copy_index;
      write_slot = slot_data[SlotShared];
      write_desc = desc_data[DescShared];
      slot_write = copy_index < DESC_W'(SlotCount);
      desc_write = 1'b1;
    end else if (clear_fire) begin
      write_bank = table_req.active ? active_q : !active_q;
      write_slot = '0;
      write_desc = '0;
      slot_write = table_req.index < DESC_W'(SlotCount);
      desc_write = 1'b1;
    end else if (register_write_fire) begin
      slot_write = table_req.kind == TABLE_SLOT;
      desc_write = table_req.kind == TABLE_DESC;
    end
  end

  logic check_pass;
  logic [3:0] first_reason;

  assign check_pass = fail_q == '0;

  always_comb begin
    first_reason = '0;
    for (int r = Reasons; r >= 1; r--) begin
      if (fail_q[r]) begin
        first_reason = 4'(r);
      end
    end
  end

  logic old_free;

  assign old_free = old_requests_done && bank_idle[!active_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_q <= ENGINE_IDLE;
      active_q <= 1'b0;
      busy_q <= 1'b0;
      pending_q <= 1'b0;
      ready_q <= 1'b0;
      rejected <= 1'b0;
      reason <= '0;
      gap_ns <= '1;
      table_event <= 1'b0;
      fast_q <= '0;
      multiple_q <= '0;
      slow_q <= '0;
      slow_over_q <= 1'b0;
      multiply_step_q <= '0;
      addend_q <= '0;
      low_carry_q <= 1'b0;
      shifted_bit_q <= 1'b0;
      slot_index_q <= '0;
      slot_q <= '0;
      seen_q <= '0;
      last_offset_q[0] <= '0;
      last_offset_q[1] <= '0;
      order_low_q <= '0;
      offset_high_q <= '0;
      range_end_q <= '0;
      fail_q <= '0;
      desc_used_q <= '0;
      desc_taken_q <= 1'b0;
      regap_q <= 1'b0;
      commit_waiting_q <= 1'b0;
      gap_known_q <= 1'b0;
      gap_fast_q <= '0;
      gap_multiple_q <= '0;
      desc_index_q <= '0;
      desc_left_q <= '0;
      desc_q <= '0;
      desc_length_q <= '0;
      desc_image_bad_q <= 1'b0;
      desc_command_bad_q <= 1'b0;
      length_q <= '0;
      wire_q <= '0;
      length_bad_q <= 1'b0;
      fast_count_q <= '0;
      slow_count_q <= '0;
      fast_item_q <= '0;
      repeat_q <= '0;
      slow_item_q <= '0;
      fast_base_q <= '0;
      fast_offset_q <= '0;
      slow_launch_q <= '0;
      fast_wire_q <= '0;
      slow_wire_q <= '0;
      fast_left_q <= 1'b0;
      slow_left_q <= 1'b0;
      pick_fast_q <= 1'b0;
      last_item_q <= 1'b0;
      item_launch_q <= '0;
      item_wire_q <= '0;
      previous_end_q <= '0;
      best_q <= '0;
      copy_issue_q <= '0;
    end else begin
      table_event <= 1'b0;

      // a commit during a new gap waits for its end
      if (commit_fire && regap_q) begin
        busy_q <= 1'b1;
        pending_q <= 1'b1;
        commit_waiting_q <= 1'b1;
      end

      case (engine_q)
        ENGINE_IDLE: begin
          if (commit_fire || settings_changed) begin
            busy_q <= busy_q || commit_fire;
            pending_q <= pending_q || commit_fire;
            regap_q <= !commit_fire;
            fast_q <= fast_cycle_ns;
            multiple_q <= multiple_setting;
            slow_q <= '0;
            slow_over_q <= 1'b0;
            multiply_step_q <= '0;
            engine_q <= ENGINE_SLOW;
          end
        end

        // slow cycle length by shift and add, most significant bit first
        ENGINE_SLOW: begin
          addend_q <= multiply_bit ? fast_q[31:16] : 16'd0;
          low_carry_q <= slow_low_sum[16];
          // bit 15 moves to the high half before the low half overwrites it
          shifted_bit_q <= slow_q[15];
          slow_q[15:0] <= slow_low_sum[15:0];
          engine_q <= ENGINE_SLOW_HIGH;
        end
        ENGINE_SLOW_HIGH: begin
          slow_q[31:16] <= slow_high_sum[15:0];
          slow_over_q <= slow_over_q || slow_q[31] || slow_high_sum[16];
          multiply_step_q <= multiply_step_q + 1'b1;
          engine_q <= ENGINE_SLOW;
          if (multiply_step_q == 4'd15) begin
            slot_index_q <= '0;
            seen_q <= '0;
            fail_q <= '0;
            desc_used_q <= '0;
            fast_count_q <= '0;
            slow_count_q <= '0;
            engine_q <= ENGINE_SLOT_READ;
          end
        end

        ENGINE_SLOT_READ: begin
          if (engine_fire) begin
            engine_q <= ENGINE_SLOT_WAIT;
          end
        end
        ENGINE_SLOT_WAIT: begin
          slot_q   <= shared_data.slot;
          engine_q <= ENGINE_SLOT_COMPARE;
        end
        ENGINE_SLOT_COMPARE: begin
          order_low_q[0] <= slot_q.offset_ns <= last_offset_q[0];
          order_low_q[1] <= slot_q.offset_ns <= last_offset_q[1];
          offset_high_q[0] <= slot_q.offset_ns >= fast_q;
          offset_high_q[1] <= slot_q.offset_ns >= slow_q;
          range_end_q <= (DESC_W + 1)'(slot_q.first_desc) + slot_q.desc_count;
          engine_q <= ENGINE_SLOT_FLAGS;
        end
        ENGINE_SLOT_FLAGS: begin
          if (slot_index_q == '0 && (!slot_q.valid || class_slow || slot_q.offset_ns != '0)) begin
            fail_q[ReasonSlot0] <= 1'b1;
          end
          if (slot_q.valid) begin
            seen_q[class_slow] <= 1'b1;
            last_offset_q[class_slow] <= slot_q.offset_ns;
            fail_q[ReasonOrder] <= fail_q[ReasonOrder] ||
                (seen_q[class_slow] && order_low_q[class_slow]);
            // an overflowed slow length is above every offset
            fail_q[ReasonOffset] <= fail_q[ReasonOffset] ||
                (offset_high_q[class_slow] && !(class_slow && slow_over_q));
            fail_q[ReasonRange] <= fail_q[ReasonRange] || range_end_q > DescLimit;
          end
          length_q <= LengthWidth'(DG_AREA_OFFSET);
          desc_index_q <= (DESC_W + 1)'(slot_q.first_desc);
          // descriptors past the end of the table are not read
          desc_left_q <= range_end_q > DescLimit ? DescLimit - (DESC_W + 1)'(slot_q.first_desc) :
              slot_q.desc_count;
          engine_q <= slot_q.valid && slot_q.desc_count != '0 ? ENGINE_DESC_READ :
              ENGINE_SLOT_LENGTH;
        end

        ENGINE_DESC_READ: begin
          if (desc_left_q == '0) begin
            engine_q <= ENGINE_SLOT_LENGTH;
          end else if (engine_fire) begin
            engine_q <= ENGINE_DESC_WAIT;
          end
        end
        ENGINE_DESC_WAIT: begin
          desc_q   <= shared_data.desc;
          engine_q <= ENGINE_DESC_EVAL;
        end
        ENGINE_DESC_EVAL: begin
          desc_length_q <= 13'(DG_HEADER_BYTES + WKC_BYTES) + 13'(desc_q.out_len) +
              13'(desc_q.in_len);
          desc_image_bad_q <= out_end > ImageBytes || in_end > ImageBytes;
          desc_command_bad_q <= (command_read && desc_q.out_len != '0) ||
              (command_write && desc_q.in_len != '0);
          desc_taken_q <= desc_used_q[desc_index_q[DESC_W-1:0]];
          engine_q <= ENGINE_DESC_SUM;
        end
        ENGINE_DESC_SUM: begin
          length_q <= length_q + LengthWidth'(desc_length_q);
          fail_q[ReasonImage] <= fail_q[ReasonImage] || desc_image_bad_q;
          fail_q[ReasonCommand] <= fail_q[ReasonCommand] || desc_command_bad_q;
          fail_q[ReasonOverlap] <= fail_q[ReasonOverlap] || desc_taken_q;
          desc_used_q[desc_index_q[DESC_W-1:0]] <= 1'b1;
          desc_index_q <= desc_index_q + 1'b1;
          desc_left_q <= desc_left_q - 1'b1;
          engine_q <= ENGINE_DESC_READ;
        end

        ENGINE_SLOT_LENGTH: begin
          length_bad_q <= frame_bytes > FrameMax ||
              (slot_index_q == '0 && frame_bytes > SystemFrameMax);
          wire_q <= frame_bytes > FrameMax ? '1 : {wire_bytes, 3'b000};
          engine_q <= ENGINE_SLOT_STORE;
        end
        ENGINE_SLOT_STORE: begin
          if (slot_q.valid) begin
            fail_q[ReasonLength] <= fail_q[ReasonLength] || length_bad_q;
            if (class_slow) begin
              slow_count_q <= slow_count_q + 1'b1;
            end else begin
              fast_count_q <= fast_count_q + 1'b1;
            end
          end
          slot_index_q <= slot_index_q + 1'b1;
          engine_q <= slot_index_q == SLOT_W'(SlotCount - 1) ? ENGINE_DECIDE : ENGINE_SLOT_READ;
        end

        ENGINE_DECIDE: begin
          if (!check_pass && !regap_q) begin
            rejected <= 1'b1;
            reason <= first_reason;
            busy_q <= 1'b0;
            pending_q <= 1'b0;
            table_event <= 1'b1;
            engine_q <= ENGINE_IDLE;
          end else begin
            fast_item_q <= '0;
            repeat_q <= '0;
            slow_item_q <= '0;
            fast_base_q <= '0;
            previous_end_q <= '0;
            best_q <= '0;
            engine_q <= ENGINE_GAP_READ;
          end
        end

        ENGINE_GAP_READ: begin
          engine_q <= ENGINE_GAP_READ_SLOW;
        end
        ENGINE_GAP_READ_SLOW: begin
          fast_offset_q <= gap_read_data[ListWidth-1-:32];
          fast_wire_q <= gap_read_data[WireWidth-1:0];
          engine_q <= ENGINE_GAP_LOAD;
        end
        ENGINE_GAP_LOAD: begin
          slow_launch_q <= gap_read_data[ListWidth-1-:32];
          slow_wire_q <= gap_read_data[WireWidth-1:0];
          fast_left_q <= repeat_q != multiple_q;
          slow_left_q <= slow_item_q != slow_count_q;
          engine_q <= ENGINE_GAP_ORDER;
        end
        ENGINE_GAP_ORDER: begin
          engine_q <= ENGINE_GAP_PICK;
        end
        // after the last frame comes slot 0 of the next slow cycle
        ENGINE_GAP_PICK: begin
          pick_fast_q <= fast_left_q && (!slow_left_q || fast_first_q);
          last_item_q <= !fast_left_q && !slow_left_q;
          if (!fast_left_q && !slow_left_q) begin
            item_launch_q <= slow_q;
            item_wire_q   <= '0;
          end else if (fast_left_q && (!slow_left_q || fast_first_q)) begin
            item_launch_q <= fast_launch_q;
            item_wire_q   <= fast_wire_q;
          end else begin
            item_launch_q <= slow_launch_q;
            item_wire_q   <= slow_wire_q;
          end
          engine_q <= ENGINE_GAP_ROOM;
        end
        ENGINE_GAP_ROOM: begin
          engine_q <= ENGINE_GAP_BETTER;
        end
        ENGINE_GAP_BETTER: begin
          engine_q <= ENGINE_GAP_BEST;
        end
        ENGINE_GAP_BEST: begin
          if (!room_negative_q && room_better_q) begin
            best_q <= room_q;
          end
          previous_end_q <= item_end_q;
          if (pick_fast_q) begin
            if (fast_item_q + 1'b1 == fast_count_q) begin
              fast_item_q <= '0;
              repeat_q <= repeat_q + 1'b1;
              fast_base_q <= fast_base_next_q;
            end else begin
              fast_item_q <= fast_item_q + 1'b1;
            end
          end else if (!last_item_q) begin
            slow_item_q <= slow_item_q + 1'b1;
          end
          engine_q <= last_item_q ? ENGINE_READY : ENGINE_GAP_READ;
        end

        // the banks swap at once while the pacer is stopped
        ENGINE_READY: begin
          if (regap_q) begin
            regap_q <= 1'b0;
            gap_ns <= best_q;
            gap_fast_q <= fast_q;
            gap_multiple_q <= multiple_q;
            commit_waiting_q <= 1'b0;
            if (commit_waiting_q) begin
              fast_q <= fast_cycle_ns;
              multiple_q <= multiple_setting;
              slow_q <= '0;
              slow_over_q <= 1'b0;
              multiply_step_q <= '0;
              engine_q <= ENGINE_SLOW;
            end else begin
              engine_q <= ENGINE_IDLE;
            end
          end else if (!ready_q) begin
            ready_q  <= 1'b1;
            rejected <= 1'b0;
            reason   <= '0;
          end else if (swap_now || !running) begin
            ready_q <= 1'b0;
            active_q <= !active_q;
            pending_q <= 1'b0;
            gap_ns <= best_q;
            gap_known_q <= 1'b1;
            gap_fast_q <= fast_q;
            gap_multiple_q <= multiple_q;
            engine_q <= ENGINE_WAIT_FREE;
          end
        end
        ENGINE_WAIT_FREE: begin
          if (old_free) begin
            copy_issue_q <= '0;
            engine_q <= ENGINE_COPY;
          end
        end
        ENGINE_COPY: begin
          if (engine_fire) begin
            copy_issue_q <= copy_issue_q + 1'b1;
          end
          if (copy_done) begin
            busy_q <= 1'b0;
            table_event <= 1'b1;
            engine_q <= ENGINE_IDLE;
          end
        end

        default: begin
          engine_q <= ENGINE_IDLE;
        end
      endcase
    end
  end

  assign swap_ready = ready_q;
  assign active_bank = active_q;
  assign busy = busy_q;
  assign pending = pending_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) register_write_fire |-> !busy_q)
  else $error("bdc_sched_table: table write while the shadow is busy");

  assert property (@(posedge clk) disable iff (!rst_n) commit_fire |-> !busy_q)
  else $error("bdc_sched_table: commit while the shadow is busy");

  assert property (@(posedge clk) disable iff (!rst_n)
                   register_fire && !table_req.write |-> !busy_q || table_req.active)
  else $error("bdc_sched_table: shadow read while busy");


  assert property (@(posedge clk) disable iff (!rst_n)
                   $onehot0({copy_write, clear_fire, register_write_fire}))
  else $error("bdc_sched_table: two table writes at once");

  assert property (@(posedge clk) disable iff (!rst_n) swap_now |-> ready_q)
  else $error("bdc_sched_table: swap without a checked commit");

  assert property (@(posedge clk) disable iff (!rst_n) engine_fire |-> busy_q || regap_q)
  else $error("bdc_sched_table: engine read while idle");

  assert property (@(posedge clk) disable iff (!rst_n) regap_q |-> !ready_q && !swap_now)
  else $error("bdc_sched_table: swap offered from a new gap of the active table");

  assert property (@(posedge clk) disable iff (!rst_n) regap_q |-> !$changed(active_q))
  else $error("bdc_sched_table: banks swapped during a new gap");

  assert property (@(posedge clk) disable iff (!rst_n) commit_waiting_q |-> regap_q && busy_q)
  else $error("bdc_sched_table: commit held outside a new gap");

  assert property (@(posedge clk) disable iff (!rst_n)
                   regap_q && !$past(commit_fire) |-> $stable(rejected) && $stable(reason))
  else $error("bdc_sched_table: a new gap changed the rejection fields");

  assert property (@(posedge clk) disable iff (!rst_n)
                   engine_q == ENGINE_DESC_SUM && desc_taken_q |=> fail_q[ReasonOverlap])
  else $error("bdc_sched_table: shared descriptor not flagged");

  assert property (@(posedge clk) disable iff (!rst_n) $changed(active_q) |-> busy_q && !pending_q)
  else $error("bdc_sched_table: banks swapped outside a commit");

  assert property (@(posedge clk) disable iff (!rst_n) pending_q |-> busy_q)
  else $error("bdc_sched_table: pending commit without busy");

  assert property (@(posedge clk) disable iff (!rst_n)
                   engine_q inside {ENGINE_WAIT_FREE, ENGINE_COPY} |-> !pending_q && busy_q)
  else $error("bdc_sched_table: copy outside the busy time");

  assert property (@(posedge clk) disable iff (!rst_n)
                   engine_q == ENGINE_COPY |-> bank_idle[!active_q])
  else $error("bdc_sched_table: copy into a bank with frames in flight");

  assert property (@(posedge clk) disable iff (!rst_n) return_read_valid |-> !$isunknown(return_read))
  else $error("bdc_sched_table: unknown return read");
`endif

endmodule
