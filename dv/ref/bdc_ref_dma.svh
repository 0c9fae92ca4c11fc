// one descriptor as software posted it, with the outcome that the
// specification gives for what the memory and the ring did to it
class bdc_ref_dma_entry;

  int unsigned     index;
  longint unsigned entry_address;
  byte unsigned    descriptor   [32];

  // decoded fields
  longint unsigned buffer;
  int unsigned     length;
  int unsigned     ring;
  bit              mailbox;
  bit              irq;
  logic     [15:0] expected_wkc;

  // what happened to it
  bit              descriptor_error;
  bit              buffer_read_error;
  bit              buffer_write_error;
  bit              completion_error;
  bit              rejected_too_long;
  bit              gate_timeout;
  bit              launched;
  bit              lost;
  bit              returned;
  byte unsigned    returned_area[$];
  logic     [15:0] hop;
  logic     [15:0] wkc_sum;
  logic     [15:0] wkc_first;
  longint          egress_ns;
  longint          ingress_ns;
  logic      [9:0] tag;
  logic      [3:0] gen;

  // copies of a frame launched in broken mode
  bit              broken;
  bit              returned_p;
  bit              returned_s;
  bit              merged;

  function void decode();
    buffer = '0;
    for (int i = 7; i >= 0; i--) buffer = {buffer[55:0], descriptor[i]};
    length = int'({descriptor[9], descriptor[8]});
    ring = int'(descriptor[10][0]);
    mailbox = descriptor[10][1];
    irq = descriptor[10][2];
    expected_wkc = {descriptor[13], descriptor[12]};
  endfunction

  function bit malformed();
    return length == 0 || length > MAX_FRAME_BYTES - DG_AREA_OFFSET || buffer[3:0] != 0
        || descriptor[10][7:3] != 0 || descriptor[11] != 0 || descriptor[14] != 0
        || descriptor[15] != 0;
  endfunction

  // time on the wire, preamble, fcs and gap included
  function longint wire_time();
    return wire_ns(DG_AREA_OFFSET + length);
  endfunction

  // result and detail of the completion, in the order the DMA meets them
  function void outcome(output int unsigned result, output int unsigned detail);
    detail = 0;
    if (descriptor_error) begin
      result = 5;
      detail = 1;
    end else if (malformed()) begin
      result = 5;
      detail = 2;
    end else if (rejected_too_long) begin
      result = 4;
      detail = 1;
    end else if (buffer_read_error) begin
      result = 5;
      detail = 3;
    end else if (gate_timeout) begin
      result = 4;
      detail = 2;
    end else if (lost || !returned) begin
      result = 2;
    end else if (buffer_write_error) begin
      result = 5;
      detail = 4;
    end else if (expected_wkc != 0 && wkc_sum < expected_wkc) begin
      result = 3;
    end else begin
      result = 1;
    end
  endfunction

  // a failure in the sense of DMA_FAILED and DMA_ERROR
  function bit failed();
    int unsigned result;
    int unsigned detail;
    outcome(result, detail);
    return result inside {2, 4, 5} || completion_error;
  endfunction

  function bit writes_back();
    int unsigned result;
    int unsigned detail;
    outcome(result, detail);
    return result inside {1, 3};
  endfunction

  // the 32 completion bytes: a returned frame has every field, a lost one
  // those of its launch, and a rejected or failed one the result alone
  function void completion(output byte unsigned bytes[32]);
    int unsigned result;
    int unsigned detail;
    logic [63:0] word;
    outcome(result, detail);
    foreach (bytes[i]) bytes[i] = 8'h00;
    word = '0;
    word[0] = 1'b1;
    word[3:1] = 3'(result);
    word[7:4] = 4'(detail);
    if (launched && result inside {1, 2, 3}) begin
      if (broken) begin
        word[8] = returned_p;
        word[9] = returned_s;
        word[10] = merged && result != 2;
        word[11] = 1'b1;
      end
      if (result != 2) begin
        if (!broken) word[9] = 1'b1;
        word[24:16] = hop > 511 ? 9'd511 : hop[8:0];
        word[47:32] = wkc_sum;
        word[63:48] = wkc_first;
        for (int i = 0; i < 8; i++) bytes[16+i] = 8'(ingress_ns >> (8 * i));
      end
      for (int i = 0; i < 8; i++) bytes[8+i] = 8'(egress_ns >> (8 * i));
      bytes[24] = tag[7:0];
      bytes[25] = {2'b00, gen, tag[9:8]};
    end
    for (int i = 0; i < 8; i++) bytes[i] = word[8*i+:8];
  endfunction

  // the frame the block must send, the tag masked by the comparison
  function bdc_ref_frame frame(bdc_ref_ring settings, const ref byte unsigned area[$]);
    bdc_ref_frame built;
    built = new();
    built.ring = ring;
    built.slot = index;
    built.port = 2 * ring;
    for (int i = 5; i >= 0; i--) built.data.push_back(settings.destination_mac[8*i+:8]);
    for (int i = 5; i >= 0; i--) built.data.push_back(settings.source_mac[8*i+:8]);
    built.data.push_back(settings.ethertype[15:8]);
    built.data.push_back(settings.ethertype[7:0]);
    built.data.push_back(8'h00);
    built.data.push_back({1'(ring), 7'h00});
    built.data.push_back(8'h00);
    built.data.push_back(8'h00);
    built.data.push_back(length[7:0]);
    built.data.push_back({5'h00, 3'(length >> 8)});
    built.data.push_back(8'h00);
    built.data.push_back(8'h00);
    foreach (area[i]) built.data.push_back(area[i]);
    while (built.data.size() < MIN_FRAME_BYTES) built.data.push_back(8'h00);
    return built;
  endfunction

endclass

// the DMA register group and the descriptor ring pointers
class bdc_ref_dma;

  bit              enable;
  bit              halt_on_error;
  logic     [63:0] base;
  int unsigned     log2_entries;
  int unsigned     tail;
  int unsigned     head;
  int unsigned     fetch;
  logic     [31:0] gate_timeout_ns;
  bit              halted;
  longint unsigned completed;
  longint unsigned failed;
  int unsigned     error_index;

  // the pointers and counters are known only while nothing is in progress;
  // a test that has seen every completion settles the model
  bit              settled;

  function new();
    reset();
  endfunction

  function void reset();
    enable = 1'b0;
    halt_on_error = 1'b1;
    base = '0;
    log2_entries = 4;
    tail = 0;
    head = 0;
    fetch = 0;
    gate_timeout_ns = 32'd1_000_000;
    halted = 1'b0;
    completed = 0;
    failed = 0;
    error_index = 0;
    settled = 1'b1;
  endfunction

  function int unsigned entries();
    return 1 << log2_entries;
  endfunction

  function bit idle();
    return head == fetch;
  endfunction

  function longint unsigned entry_address(int unsigned index);
    return base + 64'(64 * (longint'(index) % longint'(entries())));
  endfunction

  // completion of one descriptor, in index order
  function void complete(bdc_ref_dma_entry entry);
    completed++;
    if (entry.failed()) begin
      failed++;
      error_index = entry.index;
      if (halt_on_error) halted = 1'b1;
    end
    head = (head + 1) % entries();
  endfunction

  // the test tells the model where fetching stopped once the DMA is quiet
  function void settle(int unsigned fetched);
    fetch = fetched % entries();
    settled = 1'b1;
  endfunction

  function logic [31:0] status();
    return {16'h0, 4'h0, 4'h0, 4'h0, 1'b0, idle(), halted, enable && !halted};
  endfunction

  function logic [1:0] write(logic [7:0] offset, logic [31:0] data);
    case (offset)
      8'h00: begin
        enable = data[0];
        halt_on_error = data[1];
      end
      8'h04: if (data[0] && halted) halted = 1'b0;
      8'h08: begin
        if (enable || !idle() || data[5:0] != 0) return 2'b10;
        base[31:0] = data;
      end
      8'h0C: begin
        if (enable || !idle()) return 2'b10;
        base[63:32] = data;
      end
      8'h10: begin
        if (enable || !idle() || data[4:0] < 1 || data[4:0] > 16) return 2'b10;
        log2_entries = int'(data[4:0]);
        head = 0;
        fetch = 0;
        tail = 0;
      end
      8'h14: begin
        if (longint'(data[15:0]) >= longint'(entries())) return 2'b10;
        tail = int'(data[15:0]);
        if (tail != head) settled = 1'b0;
      end
      8'h20: gate_timeout_ns = data;
      default: return 2'b10;
    endcase
    return 2'b00;
  endfunction

  function logic [1:0] read(logic [7:0] offset, output logic [31:0] data, output bit known);
    known = 1'b1;
    data  = '0;
    case (offset)
      8'h00: data = {30'h0, halt_on_error, enable};
      8'h04: data = '0;
      8'h08: data = base[31:0];
      8'h0C: data = base[63:32];
      8'h10: data = 32'(log2_entries);
      8'h14: data = 32'(tail);
      8'h18: begin
        data  = 32'(head);
        known = settled;
      end
      8'h1C: begin
        data  = 32'(fetch);
        known = settled;
      end
      8'h20: data = gate_timeout_ns;
      8'h24: begin
        data  = status();
        known = settled;
      end
      8'h28: begin
        data  = 32'(completed);
        known = settled;
      end
      8'h2C: begin
        data  = 32'(failed);
        known = settled;
      end
      8'h30: begin
        data  = 32'(error_index);
        known = settled;
      end
      default: begin
        known = 1'b1;
        return 2'b10;
      end
    endcase
    return 2'b00;
  endfunction

endclass
