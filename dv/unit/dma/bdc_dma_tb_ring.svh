// The two rings as the DMA sees them: the gate takes a frame with a reserved
// tag, a transmit mux reads it from its slot, and the frame comes back through
// the return processor or is retired lost.

bdc_dma_tb_desc posted[int unsigned];
int unsigned    post_sequence[int unsigned];
int unsigned    next_sequence;
int unsigned    last_taken_sequence[Rings];
bit             taken_any[Rings];
int unsigned    next_tag[Rings];
int unsigned    next_gen[Rings];
bit             hold[Rings];
int unsigned    mailbox_open[Rings];
int unsigned    frames_taken;
int unsigned    frames_returned;
int unsigned    frames_lost;
int unsigned    stray_returns;
int unsigned    merged_returns;
int unsigned    position_returns;
int unsigned    whole_returns;
longint unsigned present_start[Rings];
longint unsigned presented_ns[int unsigned];
longint unsigned gate_timeout_ns;
int unsigned     run;
int unsigned     present_index[Rings];
bit              present_seen[Rings];

bdc_dma_tb_desc read_queue[Rings][$];
logic [Ports-1:0] read_fire_q;
logic [Rings-1:0] return_fire_q;
logic [Rings-1:0] retire_fire_q;

// handshakes as the device saw them at the last rising edge, for the
// sequences below, which act on the falling edge
always @(posedge clk) begin
  read_fire_q <= read_valid & read_ready;
  return_fire_q <= return_valid & return_ready;
  retire_fire_q <= retire_valid & retire_ready;
end
bdc_dma_tb_desc return_queue[Rings][$];

function automatic byte_array_t frame_bytes_of(input bdc_dma_tb_desc d, input bit returned);
  byte_array_t f;
  logic [15:0] tag_word;
  logic [15:0] area_word;
  byte_array_t area;
  area = returned ? d.returned_area : d.area;
  tag_word = {d.ring, 1'b0, 4'(d.gen), 10'(d.tag)};
  area_word = {5'b0, 11'(d.length)};
  f = {};
  for (int i = 0; i < 6; i++) f.push_back(ring_ctrl[d.ring].destination_mac[8*(5-i)+:8]);
  for (int i = 0; i < 6; i++) f.push_back(ring_ctrl[d.ring].source_mac[8*(5-i)+:8]);
  f.push_back(ring_ctrl[d.ring].ethertype[15:8]);
  f.push_back(ring_ctrl[d.ring].ethertype[7:0]);
  f.push_back(tag_word[7:0]);
  f.push_back(tag_word[15:8]);
  f.push_back(returned ? byte'(d.hop) : 8'h00);
  f.push_back(returned ? byte'(d.hop >> 8) : 8'h00);
  f.push_back(area_word[7:0]);
  f.push_back(area_word[15:8]);
  f.push_back(8'h00);
  f.push_back(8'h00);
  foreach (area[k]) f.push_back(area[k]);
  while (f.size() < 60) f.push_back(8'h00);
  return f;
endfunction

// system time of a count under a map without skew, with the port latency in
// 1/256 ns added for a launch and taken off for an arrival
function automatic longint unsigned stamp_of(input bdc_time_map_t map, input logic [31:0] count,
                                             input logic [23:0] latency, input bit arrival);
  longint unsigned at;
  // the first byte after the SFD: driven at the start of the count after the
  // SFD count, sampled at the end of that count
  at = map.at.ns + 64'(8 * longint'(int'(count + (arrival ? 2 : 1) - map.count)));
  return arrival ? at - ((64'(latency) + 255) >> 8) : at + (64'(latency) >> 8);
endfunction

task automatic ring_reset_state();
  for (int r = 0; r < Rings; r++) begin
    read_queue[r].delete();
    return_queue[r].delete();
    mailbox_open[r] = 0;
    taken_any[r] = 1'b0;
    hold[r] = 1'b0;
    present_seen[r] = 1'b0;
  end
endtask

// gate: takes the head frame of a ring now and then, with the next reserved tag
for (genvar r = 0; r < Rings; r++) begin : g_gate
  always @(negedge clk) begin
    frame_ready[r] <= rst_n && !hold[r] && chance(take_percent);
    release_tag[r].tag <= 10'(next_tag[r]);
    release_tag[r].gen <= 4'(next_gen[r]);
  end

  always @(posedge clk) begin
    if (present_seen[r] && (!rst_n || !frame_valid[r] || present_index[r] != frame[r].index) &&
        posted.exists(present_index[r]) && !posted[present_index[r]].taken) begin
      presented_ns[present_index[r]] = elapsed_ns - present_start[r];
    end
    if (rst_n && frame_valid[r]) begin
      if (!present_seen[r] || present_index[r] != frame[r].index) begin
        present_seen[r] = 1'b1;
        present_index[r] = frame[r].index;
        present_start[r] = elapsed_ns;
      end
    end else begin
      present_seen[r] = 1'b0;
    end
    if (rst_n && frame_valid[r] && frame_ready[r]) begin
      bdc_dma_tb_desc d;
      if (!posted.exists(frame[r].index)) begin
        fail($sformatf("ring %0d took index %0d, which is not posted", r, frame[r].index));
      end else begin
        d = posted[frame[r].index];
        if (d.taken) fail($sformatf("index %0d released twice", d.index));
        if (d.ring != 1'(r)) fail($sformatf("index %0d of ring %0d at the gate of ring %0d", d.index, d.ring, r));
        if (frame[r].bytes != 16'(22 + d.length))
          fail($sformatf("index %0d: frame of %0d bytes, expected %0d", d.index, frame[r].bytes, 22 + d.length));
        if (taken_any[r] && post_sequence[d.index] <= last_taken_sequence[r])
          fail($sformatf("index %0d passed the gate of ring %0d out of index order", d.index, r));
        if (d.mailbox && mailbox_open[r] != 0)
          fail($sformatf("mailbox index %0d released while another mailbox frame of ring %0d is in flight", d.index, r));
        if (d.malformed || d.desc_error || d.too_long || d.read_error)
          fail($sformatf("index %0d at the gate although it must fail first", d.index));
        taken_any[r] = 1'b1;
        last_taken_sequence[r] = post_sequence[d.index];
        d.taken = 1'b1;
        d.tag = next_tag[r];
        d.gen = next_gen[r];
        if (d.mailbox) mailbox_open[r]++;
        if (d.write_error) u_memory.add_error(d.buffer, d.buffer + d.length - 1, AXI_SLVERR);
        frames_taken++;
        read_queue[r].push_back(d);
        next_tag[r] = (next_tag[r] == 1023) ? 1008 : next_tag[r] + 1;
        next_gen[r] = (next_gen[r] + 1) % 16;
        d.slot = frame[r].slot;
        if (present_seen[r] && gate_timeout_ns != 0 && elapsed_ns - present_start[r] > gate_timeout_ns + 100)
          fail($sformatf("index %0d taken after %0d ns at the gate, past the timeout", d.index,
                         elapsed_ns - present_start[r]));
      end
    end
  end
end

// transmit mux: reads the frame word by word and checks it
task automatic mux_read(input int r, input int port, input bdc_dma_tb_desc d, input int slot);
  byte_array_t expected;
  int words;
  int asked;
  int got;
  expected = frame_bytes_of(d, 1'b0);
  words = (expected.size() + 3) / 4;
  asked = 0;
  got = 0;
  fork
    begin
      while (asked < words && rst_n) begin
        @(negedge clk);
        read_valid[port] <= 1'b1;
        read[port].slot <= DMA_SLOT_W'(slot);
        read[port].word <= DMA_SLOT_WORD_W'(asked);
        @(negedge clk);
        while (!read_fire_q[port] && rst_n) @(negedge clk);
        read_valid[port] <= 1'b0;
        if (!rst_n || d.run != run) break;
        asked++;
        repeat (random.below(3)) @(negedge clk);
      end
    end
    begin
      while (got < words && rst_n && d.run == run) begin
        @(negedge clk);
        if (data_valid[port]) begin
          int bytes;
          bytes = (got == words - 1) ? expected.size() - 4 * got : 4;
          if (data[port].sof != (got == 0) || data[port].eof != (got == words - 1) ||
              int'(data[port].bytes) != bytes)
            fail($sformatf("index %0d word %0d: sof %0b eof %0b bytes %0d", d.index, got,
                           data[port].sof, data[port].eof, data[port].bytes));
          for (int b = 0; b < bytes; b++) begin
            if (data[port].data[8*b+:8] !== expected[4*got+b]) begin
              fail($sformatf("index %0d frame byte %0d is %02h, expected %02h", d.index,
                             4 * got + b, data[port].data[8*b+:8], expected[4*got+b]));
              break;
            end
          end
          got++;
        end
      end
    end
  join
endtask

for (genvar r = 0; r < Rings; r++) begin : g_mux
  initial begin
    int port_toggle;
    port_toggle = 0;
    read_valid[2*r] = 1'b0;
    read_valid[2*r+1] = 1'b0;
    read[2*r] = '0;
    read[2*r+1] = '0;
    forever begin
      @(posedge clk);
      if (read_queue[r].size() > 0 && rst_n) begin
        bdc_dma_tb_desc d;
        int slot;
        d = read_queue[r].pop_front();
        slot = d.slot;
        if (d.run == run) begin
          mux_read(r, 2 * r + port_toggle, d, slot);
          if (d.run == run) begin
            send_launch(r, port_toggle, d, 1'b1);
            // now and then the other port sends a copy too, and P's time wins
            if (chance(30)) send_launch(r, 1 - port_toggle, d, 1'b1);
            // and a report of a cyclic frame, which names no slot
            if (chance(20)) begin
              bdc_dma_tb_desc other;
              other = new();
              other.index_valid = 1'b0;
              other.tag = 5;
              other.gen = 0;
              send_launch(r, port_toggle, other, 1'b1);
            end
            return_queue[r].push_back(d);
          end
          port_toggle = 1 - port_toggle;
        end
      end
    end
  end
end

task automatic send_launch(input int r, input int copy, input bdc_dma_tb_desc d, input bit launched);
  logic [31:0] count;
  count = tx_map.count + 32'(random.below(1 << 20));
  @(negedge clk);
  launch_valid[2*r+copy] <= 1'b1;
  launch[2*r+copy] <= '0;
  launch[2*r+copy].tag <= 10'(d.tag);
  launch[2*r+copy].gen <= 4'(d.gen);
  launch[2*r+copy].copy <= 1'(copy);
  launch[2*r+copy].launched <= launched;
  launch[2*r+copy].sfd_count <= count;
  @(negedge clk);
  launch_valid[2*r+copy] <= 1'b0;
  if (launched && d.index_valid && (copy == 0 || !d.egress_from_p)) begin
    d.egress = stamp_of(tx_map, count, tx_latency[2*r+copy], 1'b0);
    d.egress_from_p = copy == 0;
  end
endtask

// return processor and tracker: the frame returns, or retires lost
task automatic send_retire(input int r, input bdc_dma_tb_desc d, input bit lost, input bit stale);
  @(negedge clk);
  retire_valid[r] <= 1'b1;
  retire[r] <= '0;
  retire[r].tag <= 10'(d.tag);
  retire[r].gen <= stale ? 4'(d.gen + 1) : 4'(d.gen);
  retire[r].lost <= lost;
  retire[r].rec.kind <= KIND_ACYCLIC;
  retire[r].rec.slot <= SLOT_W'(d.slot);
  retire[r].rec.expected <= d.expected_copies;
  retire[r].rec.returned <= lost ? 2'b00 : d.retire_copies;
  retire[r].rec.broken <= d.broken;
  retire[r].rec.launch_ns <= d.egress;
  @(negedge clk);
  while (!retire_fire_q[r]) @(negedge clk);
  retire_valid[r] <= 1'b0;
endtask

task automatic send_return(input int r, input byte_array_t f, input int unsigned tag,
                           input bit port, input logic [31:0] count, input bit complete = 1'b0,
                           input bit preview = 1'b0);
  int words;
  words = (f.size() + 3) / 4;
  @(negedge clk);
  for (int w = 0; w < words; w++) begin
    while (chance(20)) begin
      return_valid[r] <= 1'b0;
      @(negedge clk);
    end
    return_valid[r] <= 1'b1;
    return_tag[r] <= 10'(tag);
    return_info[r] <= '0;
    return_info[r].port <= port;
    return_info[r].sfd_count <= count;
    return_info[r].complete <= complete;
    return_info[r].preview <= preview;
    return_word[r] <= '0;
    return_word[r].sof <= w == 0;
    return_word[r].eof <= w == words - 1;
    return_word[r].bytes <= (w == words - 1) ? 3'(f.size() - 4 * w) : 3'd4;
    for (int b = 0; b < 4; b++) begin
      if (4 * w + b < f.size()) return_word[r].data[8*b+:8] <= f[4*w+b];
    end
    @(negedge clk);
    while (!return_fire_q[r] && rst_n) @(negedge clk);
    if (!rst_n) break;
  end
  return_valid[r] <= 1'b0;
endtask

// broken mode: a copy returns on each port, in either order. As the return
// processor does, a second partial copy is passed twice, first as a preview,
// and a complete copy (hop count N) retires the tag at once, so that a copy
// after it never reaches the DMA. The tracker retires the tag when the later
// copy has arrived, which can be before either copy reaches the DMA.
task automatic send_halves(input int r, input bdc_dma_tb_desc d);
  byte_array_t half[2];
  byte_array_t f[2];
  int unsigned hop[2];
  logic [31:0] count[2];
  int first;
  int retire_at;
  int whole;
  bit both_position;
  both_position = chance(50);
  nodes_process_halves(d.area, both_position, half[0], half[1]);
  first = random.below(2);
  // now and then one copy is complete: the first, the second or neither
  whole = chance(80) ? -1 : (chance(50) ? first : 1 - first);
  if (whole >= 0) begin
    half[whole] = nodes_process(d.area);
    hop[whole] = NodeCount;
  end
  for (int c = 0; c < 2; c++) begin
    if (c != whole) hop[c] = 1 + random.below(NodeHops);
    count[c] = rx_map[2*r+c].count + 32'(random.below(1 << 20));
    d.returned_area = half[c];
    d.hop = hop[c];
    f[c] = frame_bytes_of(d, 1'b1);
    f[c][15][6] = 1'(c);
  end
  d.broken = 1'b1;
  d.returned = 1'b1;
  d.expected_copies = 2'b11;
  d.arrival_port = 1'(first);
  d.arrival_count = count[first];
  d.ingress = stamp_of(rx_map[2*r+first], count[first], rx_latency[2*r+first], 1'b1);
  if (whole == first) begin
    d.merged = 1'b0;
    d.position_both = 1'b0;
    d.copies = 2'b01 << first;
    d.retire_copies = d.copies;
    d.returned_area = half[first];
    d.hop = hop[first];
  end else if (whole >= 0) begin
    d.merged = 1'b0;
    d.position_both = 1'b0;
    d.copies = 2'b11;
    d.retire_copies = 2'b11;
    d.returned_area = half[whole];
    d.hop = hop[whole];
  end else begin
    d.merged = 1'b1;
    d.copies = 2'b11;
    d.retire_copies = 2'b11;
    d.returned_area = merge_copies(half[first], half[1-first]);
    d.position_both = position_both_of(half[first], half[1-first]);
    if (d.returned_area != merge_copies(half[1-first], half[first]))
      fail($sformatf("index %0d: the reference merge depends on the order of the copies", d.index));
    d.hop = hop[0] + hop[1] > 511 ? 511 : hop[0] + hop[1];
  end
  retire_at = random.below(3);
  if (retire_at == 0) send_retire(r, d, 1'b0, 1'b0);
  send_return(r, f[first], d.tag, 1'(first), count[first], whole == first);
  if (whole != first) repeat (random.below(300)) @(posedge clk);
  if (retire_at == 1) send_retire(r, d, 1'b0, 1'b0);
  if (whole != first) begin
    if (whole < 0) send_return(r, f[1-first], d.tag, 1'(1 - first), count[1-first], 1'b0, 1'b1);
    send_return(r, f[1-first], d.tag, 1'(1 - first), count[1-first], whole >= 0);
  end
  if (retire_at == 2) send_retire(r, d, 1'b0, 1'b0);
  if (d.merged) merged_returns++;
  if (d.merged && d.position_both) position_returns++;
  if (whole >= 0) whole_returns++;
endtask

for (genvar r = 0; r < Rings; r++) begin : g_return
  initial begin
    return_valid[r] = 1'b0;
    retire_valid[r] = 1'b0;
    retire[r] = '0;
    return_word[r] = '0;
    return_tag[r] = '0;
    return_info[r] = '0;
    launch_valid[2*r] = 1'b0;
    launch_valid[2*r+1] = 1'b0;
    launch[2*r] = '0;
    launch[2*r+1] = '0;
    forever begin
      @(posedge clk);
      if (return_queue[r].size() > 0 && rst_n) begin
        bdc_dma_tb_desc d;
        int slot;
        d = return_queue[r].pop_front();
        slot = d.slot;
        // a copy comes back a microsecond or more after its launch
        repeat (500 + random.below(200)) @(posedge clk);
        if (d.run != run) continue;
        d.broken = chance(20);
        d.arrival_port = random.below(2);
        d.arrival_count = rx_map[2*r+d.arrival_port].count + 32'(random.below(1 << 20));
        d.ingress = stamp_of(rx_map[2*r+d.arrival_port], d.arrival_count,
                             rx_latency[2*r+d.arrival_port], 1'b1);
        d.copies = chance(80) ? 2'b01 : 2'b11;
        d.retire_copies = d.copies;
        // a retirement of an older generation names no frame and is ignored
        if (chance(5)) send_retire(r, d, 1'b1, 1'b1);
        // a copy whose tag no slot holds is dropped
        if (chance(5)) begin
          byte_array_t junk;
          junk = {};
          repeat (60 + random.below(40)) junk.push_back(byte'(random.below(256)));
          send_return(r, junk, 1000, 0, 0);
          stray_returns++;
        end
        if (chance(lost_percent)) begin
          d.lost = 1'b1;
          d.copies = 2'b00;
          send_retire(r, d, 1'b1, 1'b0);
          frames_lost++;
        end else if (merge_percent != 0 && chance(merge_percent)) begin
          send_halves(r, d);
          frames_returned++;
        end else begin
          byte_array_t f;
          bit retire_first;
          d.returned = 1'b1;
          // RETURNED_P and RETURNED_S name the port the copy came back on, and
          // the tag retires with the one copy that reached the DMA
          d.copies = d.arrival_port ? 2'b10 : 2'b01;
          d.retire_copies = 2'b01;
          d.returned_area = nodes_process(d.area);
          d.hop = 1 + random.below(NodeHops);
          f = frame_bytes_of(d, 1'b1);
          retire_first = chance(30);
          if (retire_first) send_retire(r, d, 1'b0, 1'b0);
          send_return(r, f, d.tag, d.arrival_port, d.arrival_count);
          if (!retire_first) send_retire(r, d, 1'b0, 1'b0);
          frames_returned++;
        end
        d.retired = 1'b1;
        if (d.mailbox) mailbox_open[r]--;
      end
    end
  end
end
