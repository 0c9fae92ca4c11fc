module bdc_axi_memory_model #(
    parameter int unsigned ADDR_W = 64,
    parameter int unsigned DATA_W = 128,
    parameter int unsigned ID_W = 4
) (
    input logic clk,
    input logic rst_n,

    input  logic [    ID_W-1:0] awid,
    input  logic [  ADDR_W-1:0] awaddr,
    input  logic [         7:0] awlen,
    input  logic [         2:0] awsize,
    input  logic [         1:0] awburst,
    input  logic                awvalid,
    output logic                awready,
    input  logic [  DATA_W-1:0] wdata,
    input  logic [DATA_W/8-1:0] wstrb,
    input  logic                wlast,
    input  logic                wvalid,
    output logic                wready,
    output logic [    ID_W-1:0] bid,
    output logic [         1:0] bresp,
    output logic                bvalid,
    input  logic                bready,
    input  logic [    ID_W-1:0] arid,
    input  logic [  ADDR_W-1:0] araddr,
    input  logic [         7:0] arlen,
    input  logic [         2:0] arsize,
    input  logic [         1:0] arburst,
    input  logic                arvalid,
    output logic                arready,
    output logic [    ID_W-1:0] rid,
    output logic [  DATA_W-1:0] rdata,
    output logic [         1:0] rresp,
    output logic                rlast,
    output logic                rvalid,
    input  logic                rready
);

  import bdc_model_pkg::*;

  localparam int unsigned Lanes = DATA_W / 8;

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] address;
    logic [7:0]        len;
    logic [2:0]        size;
    logic [1:0]        burst;
    longint unsigned   due;
  } burst_t;

  // settings; each burst draws its latency between the two bounds
  int unsigned     ready_percent = 70;
  int unsigned     valid_percent = 80;
  int unsigned     read_latency = 8;
  int unsigned     read_latency_max = 8;
  int unsigned     write_latency = 4;
  int unsigned     write_latency_max = 4;
  int unsigned     max_reads = 8;
  int unsigned     max_writes = 64;
  bit              check_4k = 1'b1;

  // responses of different IDs may overtake each other; within one ID they
  // stay in order, and the beats of two read bursts never interleave
  bit              reorder = 1'b0;

  // the DMA port's own rules: id 0, full 16-byte INCR beats, at most 16
  // beats and eight bursts each way, no write data ahead of its address, no
  // valid in reset
  bit              check_dma_rules = 1'b0;

  // statistics and protocol errors
  int unsigned     errors;
  int unsigned     writes;
  int unsigned     reads;
  int unsigned     most_reads_open;
  int unsigned     most_writes_open;
  int unsigned     reordered;
  int unsigned     reset_cuts;
  int unsigned     error_responses;

  byte unsigned    memory      [longint unsigned];
  longint unsigned error_low   [$];
  longint unsigned error_high  [$];
  logic [1:0]      error_code  [$];
  bit              error_read  [$];
  bit              error_write [$];
  bdc_model_random random = new(1, 42);

  burst_t          aw_open     [$];
  logic [DATA_W-1:0] w_data    [$];
  logic [Lanes-1:0]  w_strobe  [$];
  bit                w_last    [$];
  burst_t          b_queue     [$];
  logic [1:0]      b_code      [$];
  burst_t          ar_open     [$];
  longint unsigned cycle;
  int unsigned     read_beat;
  int              read_current;

  function automatic void set_seed(int unsigned seed);
    random = new(seed, 42);
  endfunction

  // bytes in [low, high] answer with code, and writes to them are dropped;
  // reads and writes can be chosen apart
  function automatic void add_error(longint unsigned low, longint unsigned high, logic [1:0] code,
                                    bit on_read = 1'b1, bit on_write = 1'b1);
    error_low.push_back(low);
    error_high.push_back(high);
    error_code.push_back(code);
    error_read.push_back(on_read);
    error_write.push_back(on_write);
  endfunction

  function automatic void clear_errors();
    error_low.delete();
    error_high.delete();
    error_code.delete();
    error_read.delete();
    error_write.delete();
  endfunction

  function automatic logic [1:0] code_at(longint unsigned address, bit write);
    foreach (error_low[i]) begin
      if (address >= error_low[i] && address <= error_high[i] && (write ? error_write[i] : error_read[i]))
        return error_code[i];
    end
    return AXI_OKAY;
  endfunction

  function automatic byte unsigned peek(longint unsigned address);
    return memory.exists(address) ? memory[address] : 8'h00;
  endfunction

  function automatic void poke(longint unsigned address, byte unsigned value);
    memory[address] = value;
  endfunction

  function automatic int unsigned draw(int unsigned low, int unsigned high);
    return high > low ? low + random.below(high - low + 1) : low;
  endfunction

  // a test that provokes errors on purpose clears report and reads errors
  bit              report = 1'b1;

  function automatic void protocol_error(string what);
    errors++;
    if (report) $display("FAIL bdc_axi_memory_model at %0t: %s", $realtime, what);
  endfunction

  // write beats whose address has been accepted and that are not yet in
  function automatic int unsigned beats_announced();
    int unsigned beats;
    beats = 0;
    foreach (aw_open[i]) beats += int'(aw_open[i].len) + 1;
    return beats;
  endfunction

  function automatic void check_dma(string kind, logic [ID_W-1:0] id, logic [2:0] size, logic [7:0] len,
                                    logic [1:0] burst);
    if (id != '0) protocol_error($sformatf("DMA %s with id %0d", kind, id));
    if (size != 3'd4 || burst != AXI_BURST_INCR || len > 8'd15)
      protocol_error($sformatf("DMA %s of size %0d, burst %0d, %0d beats", kind, size, burst, len + 1));
  endfunction

  // No transfer may stay open across a reset of the manager. The model
  // forgets what was open when the reset came and counts it; a write beat,
  // a response handshake or a valid in reset afterwards is an error.
  always @(posedge clk) begin
    if (check_dma_rules && rst_n === 1'b0 && (awvalid === 1'b1 || wvalid === 1'b1 || arvalid === 1'b1))
      protocol_error("DMA valid high in reset");
  end

  /* verilator lint_off BLKSEQ */
  always @(negedge rst_n) begin
    if (aw_open.size() > 0 || w_data.size() > 0 || b_queue.size() > 0 || ar_open.size() > 0 || bvalid || rvalid)
      reset_cuts++;
  end
  /* verilator lint_on BLKSEQ */

  function automatic void check_burst(burst_t burst, string kind);
    longint unsigned first;
    longint unsigned last;
    if (burst.burst == AXI_BURST_WRAP && !(burst.len inside {8'd1, 8'd3, 8'd7, 8'd15}))
      protocol_error($sformatf("%s wrapping burst of %0d beats", kind, burst.len + 1));
    if (burst.burst == 2'b11) protocol_error($sformatf("%s reserved burst type", kind));
    if (longint'(1) << burst.size > 64'(Lanes)) protocol_error($sformatf("%s size %0d wider than the bus", kind, burst.size));
    first = axi_beat_address(64'(burst.address), int'(burst.len), int'(burst.size), burst.burst, 0);
    last = axi_beat_address(64'(burst.address), int'(burst.len), int'(burst.size), burst.burst, int'(burst.len));
    if (check_4k && burst.burst == AXI_BURST_INCR && first >> 12 != last >> 12)
      protocol_error($sformatf("%s burst at %h crosses 4 KiB", kind, burst.address));
  endfunction

  // next response to give from a queue: the oldest due one, or with reorder
  // set the due head of a randomly chosen ID
  function automatic int pick(const ref burst_t queue[$]);
    int heads[$];
    bit seen[logic [ID_W-1:0]];
    foreach (queue[i]) begin
      if (seen.exists(queue[i].id)) continue;
      seen[queue[i].id] = 1'b1;
      if (queue[i].due <= cycle) heads.push_back(i);
    end
    if (heads.size() == 0) return -1;
    if (!reorder) return heads[0] == 0 ? 0 : -1;
    return heads[random.below(heads.size())];
  endfunction

  // The queues and counters of the model change in blocking assignments,
  // while the outputs it drives change in nonblocking ones.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      bvalid <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
      aw_open.delete();
      w_data.delete();
      w_strobe.delete();
      w_last.delete();
      b_queue.delete();
      b_code.delete();
      ar_open.delete();
      read_beat = 0;
      read_current = -1;
    end else begin
      cycle++;

      // accepted requests
      if (awvalid && awready) begin
        burst_t burst;
        burst.id = awid;
        burst.address = awaddr;
        burst.len = awlen;
        burst.size = awsize;
        burst.burst = awburst;
        burst.due = 0;
        check_burst(burst, "write");
        if (check_dma_rules) check_dma("write", awid, awsize, awlen, awburst);
        aw_open.push_back(burst);
        if (aw_open.size() + b_queue.size() > most_writes_open) most_writes_open = aw_open.size() + b_queue.size();
        if (check_dma_rules && aw_open.size() + b_queue.size() > 8) protocol_error("more than eight DMA writes outstanding");
      end
      if (wvalid && wready) begin
        if (check_dma_rules && w_data.size() >= beats_announced()) protocol_error("DMA write data ahead of its address");
        w_data.push_back(wdata);
        w_strobe.push_back(wstrb);
        w_last.push_back(wlast);
      end
      if (arvalid && arready) begin
        burst_t burst;
        burst.id = arid;
        burst.address = araddr;
        burst.len = arlen;
        burst.size = arsize;
        burst.burst = arburst;
        burst.due = cycle + 64'(draw(read_latency, read_latency_max));
        check_burst(burst, "read");
        if (check_dma_rules) check_dma("read", arid, arsize, arlen, arburst);
        ar_open.push_back(burst);
        if (ar_open.size() > most_reads_open) most_reads_open = ar_open.size();
        if (check_dma_rules && ar_open.size() > 8) protocol_error("more than eight DMA reads outstanding");
      end

      // a write burst completes once all its beats are in
      if (aw_open.size() > 0 && w_data.size() > aw_open[0].len) begin
        burst_t burst;
        logic [1:0] code;
        burst = aw_open.pop_front();
        code = AXI_OKAY;
        for (int unsigned beat = 0; beat <= burst.len; beat++) begin
          logic [DATA_W-1:0] data;
          logic [Lanes-1:0] strobe;
          int unsigned first;
          int unsigned last;
          longint unsigned address;
          data = w_data.pop_front();
          strobe = w_strobe.pop_front();
          if (w_last.pop_front() != (beat == int'(burst.len))) protocol_error($sformatf("wlast wrong on beat %0d", beat));
          axi_beat_lanes(64'(burst.address), int'(burst.len), int'(burst.size), burst.burst, beat, Lanes, first, last);
          address = axi_beat_address(64'(burst.address), int'(burst.len), int'(burst.size), burst.burst, beat);
          address = address - address % 64'(Lanes);
          for (int unsigned lane = 0; lane < Lanes; lane++) begin
            if (!strobe[lane]) continue;
            if (lane < first || lane > last) protocol_error($sformatf("strobe on lane %0d outside the beat", lane));
            if (code_at(address + 64'(lane), 1'b1) != AXI_OKAY) code = code_at(address + 64'(lane), 1'b1);
            else memory[address+64'(lane)] = data[8*lane+:8];
          end
        end
        burst.due = cycle + 64'(draw(write_latency, write_latency_max));
        b_queue.push_back(burst);
        b_code.push_back(code);
        if (code != AXI_OKAY) error_responses++;
        writes++;
      end

      // write responses
      if (bvalid && bready) bvalid <= 1'b0;
      if ((!bvalid || bready) && random.below(100) < valid_percent) begin
        int chosen;
        chosen = pick(b_queue);
        if (chosen >= 0) begin
          if (chosen != 0) reordered++;
          bid <= b_queue[chosen].id;
          bresp <= b_code[chosen];
          bvalid <= 1'b1;
          b_queue.delete(chosen);
          b_code.delete(chosen);
        end
      end

      // read data, one burst at a time
      if (rvalid && rready) begin
        rvalid <= 1'b0;
        if (rlast) begin
          ar_open.delete(read_current);
          read_current = -1;
          reads++;
          read_beat = 0;
        end else begin
          read_beat++;
        end
      end
      if ((!rvalid || rready) && (read_current < 0 || read_current >= ar_open.size()) && ar_open.size() > 0) begin
        read_current = pick(ar_open);
        if (read_current > 0) reordered++;
      end
      if ((!rvalid || rready) && read_current >= 0 && read_current < ar_open.size()
          && random.below(100) < valid_percent) begin
        burst_t burst;
        longint unsigned address;
        int unsigned first;
        int unsigned last;
        logic [DATA_W-1:0] data;
        logic [1:0] code;
        burst = ar_open[read_current];
        axi_beat_lanes(64'(burst.address), int'(burst.len), int'(burst.size), burst.burst, read_beat, Lanes, first, last);
        address = axi_beat_address(64'(burst.address), int'(burst.len), int'(burst.size), burst.burst, read_beat);
        address = address - address % 64'(Lanes);
        data = '0;
        code = AXI_OKAY;
        for (int unsigned lane = first; lane <= last; lane++) begin
          if (code_at(address + 64'(lane), 1'b0) != AXI_OKAY) code = code_at(address + 64'(lane), 1'b0);
          else data[8*lane+:8] = peek(address + 64'(lane));
        end
        if (code != AXI_OKAY) error_responses++;
        rid <= burst.id;
        rdata <= data;
        rresp <= code;
        rlast <= read_beat == int'(burst.len);
        rvalid <= 1'b1;
      end

      awready <= aw_open.size() + b_queue.size() < max_writes && random.below(100) < ready_percent;
      wready <= random.below(100) < ready_percent;
      arready <= ar_open.size() < max_reads && random.below(100) < ready_percent;
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
