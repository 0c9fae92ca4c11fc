// Frames, copies, the MAC drivers and the expected image, written from
// "Fieldbus protocol" and "Interface", sections Process images, Frame status
// word and Merging copies.

byte unsigned expected_mem[ImageBytes];
int full_drops;
int merged_orders[2];

function automatic bit is_read(bdc_cmd_e command);
  return command inside {CMD_POS_RD, CMD_CFG_RD, CMD_BC_RD, CMD_LOG_RD};
endfunction

function automatic bit is_write(bdc_cmd_e command);
  return command inside {CMD_POS_WR, CMD_CFG_WR, CMD_BC_WR, CMD_LOG_WR, CMD_NOP};
endfunction

function automatic bit is_position(bdc_cmd_e command);
  return command inside {CMD_POS_RD, CMD_POS_WR, CMD_POS_RW};
endfunction

// table: slot s owns descriptors 4s to 4s+3 and an area of 64 bytes each

function automatic void setup_table();
  bdc_cmd_e commands[9];
  commands = '{
      CMD_LOG_RW,
      CMD_LOG_RD,
      CMD_CFG_RD,
      CMD_BC_RD,
      CMD_LOG_WR,
      CMD_CFG_WR,
      CMD_POS_RD,
      CMD_BC_RW,
      CMD_CFG_RW
  };
  for (int s = 0; s < SlotsUsed; s++) begin
    slot_table[s] = '0;
    slot_table[s].valid = 1'b1;
    slot_table[s].first_desc = DESC_W'(s * DescPerSlot);
    slot_table[s].desc_count = (DESC_W + 1)'(1 + random_below(scenario_state, DescPerSlot));
    for (int d = 0; d < DescPerSlot; d++) begin
      bdc_desc_t desc;
      int index;
      index = s * DescPerSlot + d;
      desc = '0;
      desc.command = commands[random_below(scenario_state, 9)];
      desc.address = tb_random(scenario_state);
      desc.out_len = is_read(desc.command) ? 0 : random_below(scenario_state, 17);
      desc.in_len = is_write(desc.command) ? 0 : 1 + random_below(scenario_state, 24);
      desc.in_offset = AreaStride * index + random_below(scenario_state, 16);
      desc.out_offset = random_below(scenario_state, 1024);
      desc.expected_wkc = 1 + random_below(scenario_state, 6);
      desc_table[index] = desc;
    end
  end
endfunction

function automatic bdc_desc_t desc_of(int slot, int d);
  return desc_table[slot*DescPerSlot+d];
endfunction

function automatic int datagrams_of(int slot);
  return slot_table[slot].desc_count;
endfunction

// copies as the nodes return them

function automatic void build_bytes(tb_copy c, tb_frame f);
  byte unsigned bytes[$];
  int area;
  int n;
  n = datagrams_of(f.slot);
  area = 0;
  for (int d = 0; d < n; d++) begin
    bdc_desc_t desc;
    desc = desc_of(f.slot, d);
    area += 12 + desc.out_len + desc.in_len;
  end
  if (c.bad_length) area += 64;
  for (int i = 0; i < 6; i++) bytes.push_back(8'hff);
  // a forwarded frame carries its piece field in byte 11, here a whole frame
  for (int i = 0; i < 6; i++) bytes.push_back(c.forwarded && i == 5 ? 8'h80 : 8'h02 + 8'(i));
  bytes.push_back(Ethertype[15:8]);
  bytes.push_back(Ethertype[7:0]);
  begin
    logic [15:0] word;
    word = {RingIndex ^ c.other_ring, 1'(c.copy_id), c.gen, 10'(c.tag)};
    bytes.push_back(word[7:0]);
    bytes.push_back(word[15:8]);
    word = 16'(c.hop);
    bytes.push_back(word[7:0]);
    bytes.push_back(word[15:8]);
    word = {!c.dc_frame, c.forwarded, 3'd0, 11'(area)};
    bytes.push_back(word[7:0]);
    bytes.push_back(word[15:8]);
    word = 16'(c.cycle);
    bytes.push_back(word[7:0]);
    bytes.push_back(word[15:8]);
  end
  for (int d = 0; d < n; d++) begin
    bdc_desc_t desc;
    int start;
    desc  = desc_of(f.slot, d);
    start = bytes.size();
    bytes.push_back(desc.command);
    bytes.push_back(d == n - 1 ? 8'h00 : 8'h80);
    for (int i = 0; i < 4; i++) bytes.push_back(desc.address[8*i+:8]);
    bytes.push_back(8'(desc.out_len));
    bytes.push_back(8'(desc.out_len >> 8));
    bytes.push_back(8'(desc.in_len));
    bytes.push_back(8'(desc.in_len >> 8));
    if (c.structure_at == d) bytes[start+2] ^= 8'h5a;
    for (int i = 0; i < desc.out_len; i++) bytes.push_back(8'(tb_random(scenario_state)));
    for (int i = 0; i < desc.in_len; i++) bytes.push_back(c.in_bytes[d][i]);
    bytes.push_back(8'(c.wkc[d]));
    bytes.push_back(8'(c.wkc[d] >> 8));
  end
  while (bytes.size() < MIN_FRAME_BYTES) bytes.push_back(8'h00);
  c.data = new[bytes.size()];
  foreach (bytes[i]) c.data[i] = bytes[i];
endfunction

function automatic tb_copy new_copy(tb_frame f, int copy_id, int port, int hop);
  tb_copy c;
  c = new();
  if (copy_id == port && hop < Nodes) home_tag[f.tag] = 1;
  c.frame = f.id;
  c.copy_id = copy_id;
  c.port = port;
  c.hop = hop;
  c.tag = f.tag;
  c.gen = f.gen;
  c.cycle = f.cycle;
  c.structure_at = -1;
  c.accept = 1;
  c.status = '0;
  for (int d = 0; d < DescPerSlot; d++) begin
    c.wkc[d] = 0;
    c.in_bytes[d] = {};
  end
  return c;
endfunction

// the events an accepted copy raises
function automatic void expect_copy_events(tb_copy c, bit final_copy, bit short);
  if (c.port == c.copy_id && !c.forwarded)
    expected_events.push_back(record_key(EVENT_WRONG_PORT, c.tag));
  if (c.hop < Nodes) expected_events.push_back(record_key(EVENT_SHORT_HOP, c.tag));
  if (final_copy && short && c.hop < Nodes) begin
    expected_events.push_back(record_key(EVENT_WKC_SHORT, c.tag));
  end
endfunction

// MAC drivers, one per port, each with its own queue of copies

tb_copy send_queue[COPIES][$];
bit sending[COPIES];
int copies_sent[COPIES];
int send_hold_until_update[COPIES][$];

task automatic drive_port(int port);
  forever begin
    tb_copy c;
    int words;
    @(negedge clk);
    if (!rst_n || send_queue[port].size() == 0) continue;
    c = send_queue[port].pop_front();
    sending[port] = 1;
    words = (c.data.size() + 3) / 4;
    for (int w = 0; w < words; w++) begin
      // a reset ends the copy; its words are gone with the receive buffer
      if (!rst_n) break;
      repeat (random_below(driver_state[port], 4)) @(negedge clk);
      mac_valid[port] = 1'b1;
      mac_word[port]  = '0;
      for (int b = 0; b < 4; b++) begin
        if (4 * w + b < c.data.size()) mac_word[port].word.data[8*b+:8] = c.data[4*w+b];
      end
      mac_word[port].word.bytes = (w == words - 1) ? 3'(c.data.size() - 4 * w) : 3'd4;
      mac_word[port].word.sof   = w == 0;
      mac_word[port].word.eof   = w == words - 1;
      mac_word[port].sfd_count  = 32'(c.frame);
      if (w == words - 1) mac_word[port].status = c.status;
      #0.1;
      while (!mac_ready[port] && rst_n) begin
        @(negedge clk);
        #0.1;
      end
      if (!rst_n) break;
      @(negedge clk);
      mac_valid[port] = 1'b0;
    end
    mac_valid[port] = 1'b0;
    sending[port]   = 0;
    copies_sent[port]++;
    repeat (2 + random_below(driver_state[port], 8)) @(negedge clk);
  end
endtask

initial begin
  for (int p = 0; p < COPIES; p++) begin
    mac_valid[p] = 1'b0;
    mac_word[p]  = '0;
  end
end


// records and events seen

always @(posedge clk) begin
  if (rst_n) begin
    for (int i = 0; i < 3; i++) begin
      if (error_valid[i])
        seen_errors.push_back(record_key(error_record[i].code, error_record[i].tag));
    end
    for (int p = 0; p < COPIES; p++) begin
      if (rx_error_valid[p]) begin
        seen_errors.push_back(record_key(rx_error[p].code, rx_error[p].tag));
        if (rx_error[p].code == ERR_BUFFER_FULL) buffer_full_seen(rx_error[p].tag);
      end
    end
    if (event_valid) seen_events.push_back(record_key(event_record.kind, event_record.tag));
    if (copy_dropped) drops_seen++;
    if (hops_valid) begin
      hops_seen++;
      if (hops != NODE_W'(Nodes))
        fail($sformatf("hop count %0d reported, expected %0d", hops, Nodes));
    end
  end
end

// a copy of a frame that the buffer dropped never comes, so its deadline passes
function automatic void buffer_full_seen(int tag);
  foreach (frames[i]) begin
    if (frames[i].tag == tag && !frames[i].retired && frames[i].scenario == SC_FULL_DROPPED &&
        !frames[i].flagged) begin
      frames[i].flagged = 1;
      full_drops++;
      expected_errors.push_back(record_key(ERR_BUFFER_FULL, tag));
      tracker_deadline(tag);
      return;
    end
  end
  fail($sformatf("buffer full record for tag %0d, which no frame expected", tag));
endfunction

// expected image and status at the completion of a cycle

function automatic void expect_frame(tb_frame f);
  bdc_frame_status_t word;
  int n;
  int sum[DescPerSlot];
  bit written[DescPerSlot];
  bit have_first;
  bit short;
  n = datagrams_of(f.slot);
  word = '0;
  have_first = 0;
  short = 0;
  foreach (written[d]) begin
    written[d] = 0;
    sum[d] = 0;
  end
  for (int i = 0; i < update_order[f.id].size(); i++) begin
    tb_copy c;
    c = f.accepted[update_order[f.id][i]];
    if (c == null) begin
      fail($sformatf("frame %0d accepted copy %0d that was not sent", f.id, update_order[f.id][i]));
      return;
    end
    if (c.port == 0) word.returned_p = 1;
    else word.returned_s = 1;
    if (!have_first || c.hop == Nodes) word.hop = NODE_W'(c.hop);
    else begin
      word.merged = 1;
      word.hop = (word.hop + c.hop > 511) ? NODE_W'(511) : NODE_W'(word.hop + c.hop);
    end
    if (c.bad_length || c.structure_at >= 0) word.length_error = 1;
    if (!c.bad_length) begin
      for (int d = 0; d < n; d++) begin
        bdc_desc_t desc;
        desc = desc_of(f.slot, d);
        if (d == c.structure_at) break;
        written[d] = 1;
        if (!have_first || c.hop == Nodes) begin
          for (int i = 0; i < desc.in_len; i++) expected_mem[desc.in_offset+i] = c.in_bytes[d][i];
          sum[d] = c.wkc[d];
        end else if (c.wkc[d] != 0) begin
          if (is_position(desc.command) && sum[d] != 0) word.length_error = 1;
          for (int i = 0; i < desc.in_len; i++) begin
            if (sum[d] == 0) expected_mem[desc.in_offset+i] = c.in_bytes[d][i];
            else expected_mem[desc.in_offset+i] |= c.in_bytes[d][i];
          end
          sum[d] = (sum[d] + c.wkc[d]) & 16'hffff;
        end
        expected_mem[desc.in_offset+desc.in_len]   = 8'(sum[d]);
        expected_mem[desc.in_offset+desc.in_len+1] = 8'(sum[d] >> 8);
      end
    end
    have_first = 1;
  end
  if (word.merged) merged_orders[update_order[f.id][0]]++;
  for (int d = 0; d < n; d++) begin
    if (written[d] && sum[d] < desc_of(f.slot, d).expected_wkc) short = 1;
  end
  word.wkc_short = short && !f.lost;
  if (f.lost || f.expected == '0) begin
    for (int d = 0; d < n; d++) begin
      bdc_desc_t desc;
      desc = desc_of(f.slot, d);
      for (int i = 0; i < desc.in_len + 2; i++) expected_mem[desc.in_offset+i] = 8'h00;
    end
    word.lost = f.expected != '0;
    word.not_launched = f.expected == '0;
  end
  if (f.flagged) word.length_error = 1;
  if (f.caught) word.overtaken = 1;
  if (status_mem[f.slot] != 32'(word)) begin
    fail($sformatf(
         "status of slot %0d (frame %0d, %s, cycle %0d): %h, expected %h",
         f.slot,
         f.id,
         f.scenario.name(),
         f.cycle,
         status_mem[f.slot],
         32'(word)
         ));
  end
endfunction

function automatic void check_image(longint cycle);
  int mismatches;
  mismatches = 0;
  for (int i = 0; i < ImageBytes; i++) begin
    if (image_mem[i] != expected_mem[i]) begin
      if (mismatches < 8) begin
        fail($sformatf(
             "cycle %0d: image byte %0d is %h, expected %h", cycle, i, image_mem[i], expected_mem[i]
             ));
      end
      mismatches++;
    end
  end
endfunction

// cycles complete in order once closed, retired, handed over and drained
bit completion_running;
int cycles_completed;

function automatic bit retire_pending_for(longint cycle);
  foreach (retire_queue[i]) if (retire_queue[i].rec.cycle == CYCLE_W'(cycle)) return 1;
  return 0;
endfunction

initial begin
  int drained_cycles;
  wait (seed != 0);
  drained_cycles = 0;
  forever begin
    @(negedge clk);
    if (!rst_n || !completion_running) begin
      drained_cycles = 0;
      continue;
    end
    // the tracker reports a completion two cycles after the last retirement is
    // taken, and the ring swaps in a cycle with drained high, which is low in
    // every other cycle
    if (closed.exists(
            fill
        ) && closed[fill] && outstanding[fill] == 0 && !retire_pending_for(
            fill
        )) begin
      drained_cycles++;
    end else begin
      drained_cycles = 0;
    end
    if (drained_cycles >= 3 && drained) begin
      for (int i = 0; i < frames_of_cycle[fill].size(); i++) begin
        expect_frame(frames[frames_of_cycle[fill][i]]);
      end
      check_image(fill);
      cycles_completed++;
      fill++;
      drained_cycles = 0;
    end
  end
end
