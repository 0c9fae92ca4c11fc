// one ring: settings, both table banks, the images, and the frames of each
// cycle as the specification predicts them
class bdc_ref_ring;

  int unsigned            index;

  // settings
  bit                     enable;
  logic            [15:0] ethertype;
  logic            [47:0] source_mac;
  logic            [47:0] destination_mac;
  logic            [ 8:0] nodes;
  logic            [63:0] start_ns;
  logic            [31:0] fast_ns;
  logic            [15:0] slow_multiple;
  logic            [31:0] lead_ns;
  logic            [31:0] guard_ns;
  logic            [31:0] timeout_normal_ns;
  logic            [31:0] timeout_broken_ns;

  // table banks; the windows show the shadow, 1 - active
  bdc_slot_t              slots                         [          2] [      SLOTS];
  bdc_desc_t              descs                         [          2] [DESCRIPTORS];
  int unsigned            active;
  bit                     table_busy;
  bit                     table_pending;
  bit                     table_rejected;
  int unsigned            table_reason;
  logic            [31:0] gap_ns;
  logic            [31:0] pending_gap_ns;
  bit                     table_committed;
  bit                     copy_due;

  // output image: every write, and the front bank the builder reads
  byte unsigned           output_latest                 [IMAGE_BYTES];
  byte unsigned           output_front                  [IMAGE_BYTES];
  bit                     commit_pending;

  // input image and status words as they must read after each cycle
  byte unsigned           input_work                    [IMAGE_BYTES];
  logic            [31:0] status_work                   [      SLOTS];
  byte unsigned           input_image[longint unsigned]               [         ];
  logic            [31:0] status_image[longint unsigned]              [      SLOTS];
  longint unsigned        swaps;

  // running state
  bit                     running;
  longint unsigned        first_cycle;
  bdc_ref_frame           frames[longint unsigned]                    [          $];

  // writes that cleared ENABLE, each from its address handshake to its
  // response in system time, since the instant of the write lies between
  longint                 disable_from[$];
  longint                 disable_upto[$];

  function new(int unsigned ring);
    index = ring;
    reset();
  endfunction

  function void reset();
    enable = 1'b0;
    ethertype = 16'h88B5;
    source_mac = '0;
    destination_mac = 48'hFFFF_FFFF_FFFF;
    nodes = '0;
    start_ns = '0;
    fast_ns = 32'd1_000_000;
    slow_multiple = 16'd1;
    lead_ns = 32'd10_000;
    guard_ns = 32'd1_000;
    timeout_normal_ns = 32'd500_000;
    timeout_broken_ns = 32'd1_000_000;
    foreach (slots[b, s]) slots[b][s] = '0;
    foreach (descs[b, d]) descs[b][d] = '0;
    active = 0;
    table_busy = 1'b0;
    table_pending = 1'b0;
    table_rejected = 1'b0;
    table_reason = 0;
    gap_ns = 32'hFFFF_FFFF;
    pending_gap_ns = 32'hFFFF_FFFF;
    table_committed = 1'b0;
    copy_due = 1'b0;
    foreach (output_latest[i]) output_latest[i] = 8'h00;
    foreach (output_front[i]) output_front[i] = 8'h00;
    commit_pending = 1'b0;
    foreach (input_work[i]) input_work[i] = 8'h00;
    foreach (status_work[s]) status_work[s] = '0;
    input_image.delete();
    status_image.delete();
    swaps = 0;
    running = 1'b0;
    first_cycle = 0;
    frames.delete();
    disable_from.delete();
    disable_upto.delete();
  endfunction

  function int unsigned shadow();
    return 1 - active;
  endfunction

  function longint slow_ns();
    return longint'(fast_ns) * longint'(slow_multiple);
  endfunction

  function longint boundary(longint unsigned n);
    return longint'(start_ns) + longint'(n) * longint'(fast_ns);
  endfunction

  // build time of cycle n, which is also its output swap point
  function longint swap_point(longint unsigned n);
    return boundary(n) - longint'(lead_ns);
  endfunction

  // settings checked when the ring is enabled
  function bit settings_valid();
    if (nodes < 1 || nodes > 256) return 1'b0;
    if (fast_ns < 31_250 || fast_ns > 1_000_000) return 1'b0;
    if (slow_multiple < 1 || slow_ns() > 10_000_000) return 1'b0;
    if (lead_ns >= fast_ns) return 1'b0;
    if (guard_ns < 112 || guard_ns >= fast_ns) return 1'b0;
    if (timeout_normal_ns < 1 || timeout_broken_ns < 1) return 1'b0;
    return 1'b1;
  endfunction

  function longint class_length(bdc_cycle_class_e cycle_class);
    return cycle_class == CLASS_FAST ? longint'(fast_ns) : slow_ns();
  endfunction

  function bit active_table_runnable();
    if (!slots[active][0].valid) return 1'b0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (slots[active][s].valid && longint'(slots[active][s].offset_ns) >= class_length(
              slots[active][s].cycle_class
          ))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // frame length before the fcs and padding
  function int unsigned slot_length(int unsigned bank, int unsigned s);
    int unsigned length;
    length = DG_AREA_OFFSET;
    for (int unsigned k = 0; k < slots[bank][s].desc_count; k++) begin
      bdc_desc_t desc;
      desc = descs[bank][(int'(slots[bank][s].first_desc)+k)%DESCRIPTORS];
      length += DG_HEADER_BYTES + WKC_BYTES + int'(desc.out_len) + int'(desc.in_len);
    end
    return length;
  endfunction

  // first failing reason of the commit check, or zero
  function int unsigned check_table(int unsigned bank);
    longint last_offset[2];
    bit seen[2];
    if (!slots[bank][0].valid || slots[bank][0].cycle_class != CLASS_FAST || slots[bank][0].offset_ns != 0)
      return REASON_SLOT0;
    seen = '{1'b0, 1'b0};
    for (int unsigned s = 0; s < SLOTS; s++) begin
      int unsigned c;
      if (!slots[bank][s].valid) continue;
      c = int'(slots[bank][s].cycle_class);
      if (seen[c] && longint'(slots[bank][s].offset_ns) <= last_offset[c]) return REASON_ORDER;
      seen[c] = 1'b1;
      last_offset[c] = longint'(slots[bank][s].offset_ns);
    end
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (slots[bank][s].valid && longint'(slots[bank][s].offset_ns) >= class_length(
              slots[bank][s].cycle_class
          ))
        return REASON_OFFSET;
    end
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (slots[bank][s].valid && int'(slots[bank][s].first_desc) + int'(slots[bank][s].desc_count) > DESCRIPTORS)
        return REASON_RANGE;
    end
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (!slots[bank][s].valid) continue;
      if (slot_length(bank, s) > MAX_FRAME_BYTES) return REASON_LENGTH;
      if (s == 0 && slot_length(bank, s) > MAX_FRAME_BYTES - SYSTEM_RESERVE) return REASON_LENGTH;
    end
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (!slots[bank][s].valid) continue;
      for (int unsigned k = 0; k < slots[bank][s].desc_count; k++) begin
        bdc_desc_t desc;
        desc = descs[bank][int'(slots[bank][s].first_desc)+k];
        if (int'(desc.out_offset) + int'(desc.out_len) > IMAGE_BYTES) return REASON_IMAGE;
        if (int'(desc.in_offset) + int'(desc.in_len) + WKC_BYTES > IMAGE_BYTES) return REASON_IMAGE;
      end
    end
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (!slots[bank][s].valid) continue;
      for (int unsigned k = 0; k < slots[bank][s].desc_count; k++) begin
        bdc_desc_t desc;
        desc = descs[bank][int'(slots[bank][s].first_desc)+k];
        if (desc.command inside {CMD_POS_RD, CMD_CFG_RD, CMD_BC_RD, CMD_LOG_RD} && desc.out_len != 0)
          return REASON_COMMAND;
        if (desc.command inside {CMD_NOP, CMD_POS_WR, CMD_CFG_WR, CMD_BC_WR, CMD_LOG_WR} && desc.in_len != 0)
          return REASON_COMMAND;
      end
    end
    for (int unsigned d = 0; d < DESCRIPTORS; d++) begin
      int unsigned users;
      users = 0;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (slots[bank][s].valid && d >= slots[bank][s].first_desc
            && d < int'(slots[bank][s].first_desc) + int'(slots[bank][s].desc_count))
          users++;
      end
      if (users > 1) return REASON_OVERLAP;
    end
    return 0;
  endfunction

  // launch times of one slow cycle from its boundary, in order
  function void slow_cycle_launches(int unsigned bank, ref longint launch[$],
                                    ref int unsigned length[$]);
    launch.delete();
    length.delete();
    for (longint unsigned f = 0; f < longint'(slow_multiple); f++) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        longint at;
        if (!slots[bank][s].valid) continue;
        if (slots[bank][s].cycle_class == CLASS_SLOW && f != 0) continue;
        at = longint'(f) * longint'(fast_ns) + longint'(slots[bank][s].offset_ns);
        launch.push_back(at);
        length.push_back(slot_length(bank, s));
      end
    end
    for (int i = 1; i < launch.size(); i++) begin
      for (int j = i; j > 0 && launch[j-1] > launch[j]; j--) begin
        longint t;
        int unsigned l;
        t = launch[j];
        launch[j] = launch[j-1];
        launch[j-1] = t;
        l = length[j];
        length[j] = length[j-1];
        length[j-1] = l;
      end
    end
  endfunction

  function logic [31:0] compute_gap(int unsigned bank);
    longint launch[$];
    int unsigned length[$];
    longint gap;
    slow_cycle_launches(bank, launch, length);
    gap = 0;
    foreach (launch[i]) begin
      longint next;
      longint room;
      next = i + 1 < launch.size() ? launch[i+1] : launch[0] + slow_ns();
      room = next - (launch[i] + wire_ns(length[i]));
      if (room > gap) gap = room;
    end
    return 32'(gap);
  endfunction

  // a commit; a ring that is not running swaps at once, and the shadow then
  // becomes a copy of the new active bank
  function logic [1:0] commit_table();
    int unsigned reason;
    if (table_busy) return RESP_SLVERR;
    reason = check_table(shadow());
    if (reason != 0) begin
      table_rejected = 1'b1;
      table_reason   = reason;
      return RESP_OKAY;
    end
    table_rejected = 1'b0;
    table_reason = 0;
    pending_gap_ns = compute_gap(shadow());
    table_committed = 1'b1;
    if (!running) begin
      swap_table();
    end else begin
      table_pending = 1'b1;
      table_busy = 1'b1;
    end
    return RESP_OKAY;
  endfunction

  function void swap_table();
    active = shadow();
    gap_ns = pending_gap_ns;
    table_pending = 1'b0;
    table_busy = 1'b1;
    for (int unsigned s = 0; s < SLOTS; s++) slots[shadow()][s] = slots[active][s];
    for (int unsigned d = 0; d < DESCRIPTORS; d++) descs[shadow()][d] = descs[active][d];
  endfunction

  // busy ends once the old bank is free and copied; its timing is the
  // design's, so the testbench reports it
  function void table_copied();
    if (copy_due) begin
      for (int unsigned s = 0; s < SLOTS; s++) slots[shadow()][s] = slots[active][s];
      for (int unsigned d = 0; d < DESCRIPTORS; d++) descs[shadow()][d] = descs[active][d];
    end
    copy_due   = 1'b0;
    table_busy = 1'b0;
  endfunction

  // ring window registers, slot and descriptor windows included; known is
  // clear where the value depends on timing the model does not follow
  function logic [1:0] write(logic [15:0] offset, logic [31:0] data);
    bit locked;
    locked = enable;
    if (offset >= R_SLOT_WINDOW && offset < R_SLOT_WINDOW + 16'h200) begin
      int unsigned s;
      s = (int'(offset) - int'(R_SLOT_WINDOW)) >> 3;
      if (table_busy) return RESP_SLVERR;
      if (offset[2] == 1'b0) begin
        slots[shadow()][s].offset_ns = data;
      end else begin
        slots[shadow()][s].first_desc = data[8:0];
        slots[shadow()][s].desc_count = data[25:16];
        slots[shadow()][s].cycle_class = bdc_cycle_class_e'(data[30]);
        slots[shadow()][s].valid = data[31];
      end
      return RESP_OKAY;
    end
    if (offset >= R_DESC_WINDOW) begin
      int unsigned d;
      d = (int'(offset) - int'(R_DESC_WINDOW)) >> 4;
      if (table_busy) return RESP_SLVERR;
      case (offset[3:2])
        2'd0: descs[shadow()][d].address = data;
        2'd1: begin
          if (!(data[7:0] inside {[8'h00 : 8'h0C]})) return RESP_SLVERR;
          descs[shadow()][d].command = bdc_cmd_e'(data[7:0]);
          descs[shadow()][d].expected_wkc = data[31:16];
        end
        2'd2: begin
          descs[shadow()][d].out_offset = data[13:0];
          descs[shadow()][d].out_len = data[26:16];
        end
        default: begin
          descs[shadow()][d].in_offset = data[13:0];
          descs[shadow()][d].in_len = data[26:16];
        end
      endcase
      return RESP_OKAY;
    end
    case (offset)
      R_CTRL: begin
        if (data[0] && !enable) begin
          if (!settings_valid() || !active_table_runnable()) return RESP_SLVERR;
          enable = 1'b1;
        end else if (!data[0]) begin
          enable = 1'b0;
        end
        return RESP_OKAY;
      end
      R_ETHERTYPE: begin
        if (locked) return RESP_SLVERR;
        ethertype = data[15:0];
      end
      R_SRC_LO: begin
        if (locked) return RESP_SLVERR;
        source_mac[31:0] = data;
      end
      R_SRC_HI: begin
        if (locked) return RESP_SLVERR;
        source_mac[47:32] = data[15:0];
      end
      R_DST_LO: begin
        if (locked) return RESP_SLVERR;
        destination_mac[31:0] = data;
      end
      R_DST_HI: begin
        if (locked) return RESP_SLVERR;
        destination_mac[47:32] = data[15:0];
      end
      R_NODES: begin
        if (locked) return RESP_SLVERR;
        nodes = data[8:0];
      end
      R_START_LO: begin
        if (locked) return RESP_SLVERR;
        start_ns[31:0] = data;
      end
      R_START_HI: begin
        if (locked) return RESP_SLVERR;
        start_ns[63:32] = data;
      end
      R_FAST: begin
        if (locked) return RESP_SLVERR;
        fast_ns = data;
      end
      R_SLOW: begin
        if (locked) return RESP_SLVERR;
        slow_multiple = data[15:0];
      end
      R_LEAD: begin
        if (locked) return RESP_SLVERR;
        lead_ns = data;
      end
      R_GUARD: begin
        if (data < 112) return RESP_SLVERR;
        guard_ns = data;
      end
      R_TIMEOUT_NORMAL: timeout_normal_ns = data;
      R_TIMEOUT_BROKEN: timeout_broken_ns = data;
      R_OUTPUT_COMMIT: if (data[0]) commit_pending = 1'b1;
      R_TABLE_COMMIT: if (data[0]) return commit_table();
      R_STATS_CLEAR: ;
      default: return RESP_SLVERR;
    endcase
    return RESP_OKAY;
  endfunction

  function logic [1:0] read(logic [15:0] offset, output logic [31:0] data, output bit known);
    known = 1'b1;
    data  = '0;
    if (offset >= R_SLOT_WINDOW && offset < R_SLOT_WINDOW + 16'h200) begin
      bdc_slot_t slot;
      if (table_busy) return RESP_SLVERR;
      slot = slots[shadow()][(int'(offset)-int'(R_SLOT_WINDOW))>>3];
      if (offset[2] == 1'b0) data = slot.offset_ns;
      else data = {slot.valid, slot.cycle_class, 4'h0, slot.desc_count, 7'h0, slot.first_desc};
      return RESP_OKAY;
    end
    if (offset >= R_DESC_WINDOW) begin
      bdc_desc_t desc;
      if (table_busy) return RESP_SLVERR;
      desc = descs[shadow()][(int'(offset)-int'(R_DESC_WINDOW))>>4];
      case (offset[3:2])
        2'd0: data = desc.address;
        2'd1: data = {desc.expected_wkc, 8'h00, desc.command};
        2'd2: data = {5'h0, desc.out_len, 2'h0, desc.out_offset};
        default: data = {5'h0, desc.in_len, 2'h0, desc.in_offset};
      endcase
      return RESP_OKAY;
    end
    case (offset)
      R_CTRL: data = {31'h0, enable};
      R_ETHERTYPE: data = {16'h0, ethertype};
      R_SRC_LO: data = source_mac[31:0];
      R_SRC_HI: data = {16'h0, source_mac[47:32]};
      R_DST_LO: data = destination_mac[31:0];
      R_DST_HI: data = {16'h0, destination_mac[47:32]};
      R_NODES: data = {23'h0, nodes};
      R_START_LO: data = start_ns[31:0];
      R_START_HI: data = start_ns[63:32];
      R_FAST: data = fast_ns;
      R_SLOW: data = {16'h0, slow_multiple};
      R_LEAD: data = lead_ns;
      R_GUARD: data = guard_ns;
      R_TIMEOUT_NORMAL: data = timeout_normal_ns;
      R_TIMEOUT_BROKEN: data = timeout_broken_ns;
      R_OUTPUT_COMMIT, R_TABLE_COMMIT, R_STATS_CLEAR: data = '0;
      R_TABLE_STATUS: begin
        data = {
          20'h0, 4'(table_reason), 4'h0, table_rejected, 1'(active), table_pending, table_busy
        };
        known = !running;
      end
      R_GAP: data = gap_ns;
      R_STATUS: known = 1'b0;
      R_IMAGE_STATUS, R_INPUT_SWAPS, R_INPUT_CYCLE, R_CYCLE, R_HOPS, R_FRAMES_LOST, R_NOT_LAUNCHED,
          R_DROPPED: begin
        known = !running && !table_committed && swaps == 0;
      end
      default: begin
        if ((offset >= 16'h080 && offset <= 16'h094) || (offset >= 16'h0C0 && offset <= 16'h0D4)
            || (offset >= 16'h100 && offset <= 16'h128) || (offset >= 16'h140 && offset <= 16'h168)
            || (offset >= R_DC_NODE_WINDOW && offset < R_DESC_WINDOW)) begin
          known = 1'b0;
          return RESP_OKAY;
        end
        return RESP_SLVERR;
      end
    endcase
    return RESP_OKAY;
  endfunction

  // output image through the image port; a write burst is refused while a
  // commit is pending
  function logic [1:0] output_write_response();
    return commit_pending ? RESP_SLVERR : RESP_OKAY;
  endfunction

  function void write_output(int unsigned address, byte unsigned value);
    output_latest[address] = value;
  endfunction

  // start of cyclic operation, given when the enable write was executed;
  // the first cycle is the first slow boundary whose build time is later
  function void start(longint written_ns);
    longint unsigned n;
    n = 0;
    if (written_ns >= swap_point(0)) begin
      n = longint'((written_ns - swap_point(0)) / longint'(fast_ns)) + 1;
    end
    while (n % longint'(slow_multiple) != 0) n++;
    first_cycle = n;
    running = 1'b1;
  endfunction

  // frames launched in fast cycle n, in launch order: its fast slots, and
  // the slow slots of its slow cycle whose offset falls into it; each is
  // built from the bank of its slow cycle and the front output bank in force
  // after the swap point of n. The caller passes whether an output commit
  // was executed before that swap point.
  function void predict_cycle(longint unsigned n, bit take_commit,
                              ref bdc_ref_frame cycle_frames[$]);
    longint unsigned base;
    cycle_frames.delete();
    if (n % longint'(slow_multiple) == 0 && table_pending) begin
      active = shadow();
      gap_ns = pending_gap_ns;
      table_pending = 1'b0;
      table_busy = 1'b1;
      copy_due = 1'b1;
    end
    if (take_commit && commit_pending) begin
      output_front   = output_latest;
      commit_pending = 1'b0;
    end
    base = n - n % longint'(slow_multiple);
    for (int unsigned s = 0; s < SLOTS; s++) begin
      bdc_slot_t slot;
      slot = slots[active][s];
      if (!slot.valid) continue;
      if (slot.cycle_class == CLASS_FAST) cycle_frames.push_back(build(active, s, n));
      else if (longint'(slot.offset_ns) / longint'(fast_ns) == longint'(n - base))
        cycle_frames.push_back(build(active, s, base));
    end
    for (int i = 1; i < cycle_frames.size(); i++) begin
      for (int j = i; j > 0 && cycle_frames[j-1].launch_ns > cycle_frames[j].launch_ns; j--) begin
        bdc_ref_frame t;
        t = cycle_frames[j];
        cycle_frames[j] = cycle_frames[j-1];
        cycle_frames[j-1] = t;
      end
    end
    frames[n] = cycle_frames;
  endfunction

  function void disabled(longint from_ns, longint upto_ns);
    disable_from.push_back(from_ns);
    disable_upto.push_back(upto_ns);
  endfunction

  // A disable ends the run with the cycle in progress. Its frames whose
  // build time lies before the write launch, the later ones retire
  // NOT_LAUNCHED, and within 10 ns of the write either may happen. The
  // disable that counts is the first whose write ends at or after the
  // build time of the frame's own cycle.
  function disable_outcome_e disable_outcome(bdc_ref_frame frame);
    longint cycle_build;
    longint frame_build;
    cycle_build = swap_point(frame.cycle);
    frame_build = frame.launch_ns - longint'(lead_ns);
    foreach (disable_upto[i]) begin
      if (disable_upto[i] + 10 < cycle_build) continue;
      if (frame_build < disable_from[i] - 10) return DISABLE_LAUNCHED;
      if (frame_build > disable_upto[i] + 10 && cycle_build < disable_from[i] - 10)
        return DISABLE_DROPPED;
      return DISABLE_EITHER;
    end
    return DISABLE_LAUNCHED;
  endfunction

  function bdc_ref_frame build(int unsigned bank, int unsigned s, longint unsigned n);
    bdc_ref_frame frame;
    bdc_slot_t slot;
    int unsigned area;
    longint unsigned launch_cycle;
    slot = slots[bank][s];
    frame = new();
    frame.ring = index;
    frame.slot = s;
    frame.port = 2 * index;
    frame.bank = bank;
    frame.launch_ns = boundary(n) + longint'(slot.offset_ns);
    launch_cycle = n + longint'(slot.offset_ns) / longint'(fast_ns);
    frame.cycle = launch_cycle;
    frame.wire_cycle = launch_cycle;
    for (int i = 5; i >= 0; i--) frame.data.push_back(destination_mac[8*i+:8]);
    for (int i = 5; i >= 0; i--) frame.data.push_back(source_mac[8*i+:8]);
    frame.data.push_back(ethertype[15:8]);
    frame.data.push_back(ethertype[7:0]);

    // header; the tag bits are filled with zero and masked later
    frame.data.push_back(8'h00);
    frame.data.push_back({1'(index), 1'b0, 6'h00});
    frame.data.push_back(8'h00);
    frame.data.push_back(8'h00);
    area = slot_length(bank, s) - DG_AREA_OFFSET;
    frame.data.push_back(area[7:0]);
    frame.data.push_back({1'b1, 1'b0, 3'b000, 3'(area >> 8)});
    frame.data.push_back(launch_cycle[7:0]);
    frame.data.push_back(launch_cycle[15:8]);

    for (int unsigned k = 0; k < slot.desc_count; k++) begin
      bdc_desc_t desc;
      desc = descs[bank][int'(slot.first_desc)+k];
      frame.descs.push_back(desc);
      frame.data.push_back(desc.command);
      frame.data.push_back(k + 1 < slot.desc_count ? MORE_FOLLOWS : 8'h00);
      for (int i = 0; i < 4; i++) frame.data.push_back(desc.address[8*i+:8]);
      frame.data.push_back(desc.out_len[7:0]);
      frame.data.push_back({5'h0, desc.out_len[10:8]});
      frame.data.push_back(desc.in_len[7:0]);
      frame.data.push_back({5'h0, desc.in_len[10:8]});
      for (int unsigned i = 0; i < int'(desc.out_len); i++) begin
        frame.data.push_back(output_front[int'(desc.out_offset)+i]);
      end
      repeat (int'(desc.in_len)) frame.data.push_back(8'h00);
      frame.data.push_back(8'h00);
      frame.data.push_back(8'h00);
    end
    while (frame.data.size() < MIN_FRAME_BYTES) frame.data.push_back(8'h00);
    return frame;
  endfunction

  // outcome of one frame from the copy that came back on S, or none
  function void retire(bdc_ref_frame frame, bdc_model_frame back, bit length_error);
    frame.retired = 1'b1;
    frame.status = '{default: 0};
    frame.status.length_error = length_error;
    if (back == null) begin
      frame.status.lost = frame.seen;
      frame.status.not_launched = !frame.seen;
      return;
    end
    frame.status.returned_s = 1'b1;
    frame.status.hop = int'(back.hop());
    frame.returned = back.data;
    foreach (frame.descs[k]) begin
      logic [15:0] wkc;
      wkc = back.wkc(k);
      if (wkc < frame.descs[k].expected_wkc) frame.status.wkc_short = 1'b1;
    end
  endfunction

  // a cycle whose frames have all retired: its inputs, wkcs and status
  // words enter the image that the next swap shows
  function void complete(longint unsigned n);
    bdc_ref_frame list[$];
    byte unsigned snapshot[];
    list = frames[n];
    foreach (list[i]) begin
      bdc_ref_frame   frame;
      bdc_model_frame back;
      frame = list[i];
      back = new();
      back.data = frame.returned;
      foreach (frame.descs[k]) begin
        bdc_desc_t desc;
        bytes_t inputs;
        logic [15:0] wkc;
        desc = frame.descs[k];
        if ((frame.status.returned_s || frame.status.returned_p) && !frame.status.lost) begin
          inputs = back.input_data(k);
          wkc = back.wkc(k);
        end else begin
          inputs = {};
          repeat (int'(desc.in_len)) inputs.push_back(8'h00);
          wkc = '0;
        end
        foreach (inputs[b]) input_work[(int'(desc.in_offset)+b)%IMAGE_BYTES] = inputs[b];
        input_work[(int'(desc.in_offset)+int'(desc.in_len))%IMAGE_BYTES]   = wkc[7:0];
        input_work[(int'(desc.in_offset)+int'(desc.in_len)+1)%IMAGE_BYTES] = wkc[15:8];
      end
      status_work[frame.slot] = status_word(frame.status);
    end
    snapshot = new[IMAGE_BYTES];
    foreach (snapshot[i]) snapshot[i] = input_work[i];
    input_image[n] = snapshot;
    foreach (status_work[s]) status_image[n][s] = status_work[s];
    swaps++;
  endfunction

endclass
