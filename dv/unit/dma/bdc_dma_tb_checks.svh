// Monitors of the manager port, the error log and the events.

int unsigned error_counts[int];
int unsigned done_events;
int unsigned error_events;
int unsigned halted_events;
int unsigned most_reads;
int unsigned slot_peak[Rings];

// completion writes must come in index order, each after every response to
// the write-back of its own buffer
longint unsigned aw_queue[$];
int unsigned     writes_open;
longint unsigned last_completion_entry;
bit              completion_seen;

always @(posedge clk) begin
  if (!rst_n && (bready !== 1'b0 || rready !== 1'b0 || awvalid !== 1'b0 || wvalid !== 1'b0 ||
                 arvalid !== 1'b0))
    fail("a valid or ready of the manager is high in reset");
  if (!rst_n) begin
    writes_open = 0;
    aw_queue.delete();
    completion_seen = 1'b0;
  end else begin
    if (error_valid) begin
      error_counts[int'(error_record.code)]++;
      // ERR_WKC_SHORT names the frame's tag, the others the descriptor index
      if (error_record.code != ERR_WKC_SHORT && !posted.exists(int'(error_record.tag)) &&
          log2_entries <= 10)
        fail($sformatf("error record %02h names index %0d, not posted", error_record.code, error_record.tag));
    end
    if (status.done_event) done_events++;
    if (status.error_event) error_events++;
    if (status.halted_event) halted_events++;
    if (status.reads > most_reads) most_reads = status.reads;
    if (status.ring_slots_0 > slot_peak[0]) slot_peak[0] = status.ring_slots_0;
    if (status.ring_slots_1 > slot_peak[1]) slot_peak[1] = status.ring_slots_1;
    if (32'(status.ring_slots_0) > SlotsPerRing || 32'(status.ring_slots_1) > SlotsPerRing)
      fail("a ring holds more than six slots");
    if (32'(status.ring_slots_0) + 32'(status.ring_slots_1) > 8) fail("more than eight slots held");
    if (awvalid && awready) begin
      if (awaddr[5:0] == 6'd32 && awlen == 8'd1 && posted_entry(awaddr - 32)) begin
        if (writes_open != 0) fail("completion write while a write-back is still open");
        aw_queue.push_back(awaddr);
      end
      writes_open++;
    end
    if (bvalid && bready) writes_open--;
    if (awvalid && (awcache != 4'b0011 || awprot != 3'b010 || awlock)) fail("write request attributes");
    if (arvalid && (arcache != 4'b0011 || arprot != 3'b010 || arlock)) fail("read request attributes");
  end
end

function automatic bit posted_entry(input longint unsigned address);
  foreach (posted[i]) if (posted[i].entry_address == address) return 1'b1;
  return 1'b0;
endfunction

// checks one completion in memory against the reference
task automatic check_completion(input bdc_dma_tb_desc d);
  byte_array_t expected;
  int result;
  int detail;
  expected = expected_completion(d);
  result = expected_result(d, detail);
  if (d.completion_error) begin
    if (u_memory.peek(d.entry_address + 32)[0] !== 1'b0)
      fail($sformatf("index %0d: completion written into an erroring range", d.index));
  end else begin
    for (int k = 0; k < 32; k++) begin
      if (u_memory.peek(d.entry_address + 32 + k) !== expected[k]) begin
        fail($sformatf("index %0d (result %0d detail %0d): completion byte %0d is %02h, expected %02h",
                       d.index, result, detail, 32 + k, u_memory.peek(d.entry_address + 32 + k),
                       expected[k]));
        break;
      end
    end
  end
  if (result == ResultRejected && detail == 2) begin
    if (d.taken) fail($sformatf("index %0d taken at the gate and also timed out", d.index));
    if (!presented_ns.exists(d.index) || presented_ns[d.index] < gate_timeout_ns)
      fail($sformatf("index %0d timed out after %0d ns at the gate, below %0d", d.index,
                     presented_ns.exists(d.index) ? presented_ns[d.index] : 0, gate_timeout_ns));
  end
  // the buffer: written back over LENGTH bytes, or unchanged
  for (int k = 0; k < int'(d.length); k++) begin
    byte unsigned want;
    if ((result == ResultReturned || result == ResultWkcShort) && !d.write_error) want = d.returned_area[k];
    else want = d.area[k];
    if (d.write_error) continue;
    if (u_memory.peek(d.buffer + k) !== want) begin
      fail($sformatf("index %0d: buffer byte %0d is %02h, expected %02h", d.index, k,
                     u_memory.peek(d.buffer + k), want));
      break;
    end
  end
  // the bytes past LENGTH in the last beat are never written
  for (int k = int'(d.length); k < ((int'(d.length) + 15) / 16) * 16; k++) begin
    if (u_memory.peek(d.buffer + k) !== 8'hA5) begin
      fail($sformatf("index %0d: byte %0d past the length written", d.index, k));
      break;
    end
  end
endtask
