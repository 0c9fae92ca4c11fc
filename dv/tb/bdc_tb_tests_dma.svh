// acyclic DMA and table commit at top level

localparam logic [63:0] DMA_RING_BASE = 64'h0000_0001_0004_0000;
localparam logic [63:0] DMA_BUFFER_BASE = 64'h0000_0002_0000_0000;
localparam logic [15:0] DMA_CTRL = 16'h0600;
localparam logic [15:0] DMA_CMD = 16'h0604;
localparam logic [15:0] DMA_BASE_LO = 16'h0608;
localparam logic [15:0] DMA_BASE_HI = 16'h060C;
localparam logic [15:0] DMA_SIZE = 16'h0610;
localparam logic [15:0] DMA_TAIL = 16'h0614;
localparam logic [15:0] DMA_HEAD = 16'h0618;
localparam logic [15:0] DMA_FETCH = 16'h061C;
localparam logic [15:0] DMA_GATE_TIMEOUT = 16'h0620;
localparam int unsigned DMA_GATE_DEFAULT_NS = 1_000_000;
localparam logic [15:0] DMA_STATUS = 16'h0624;
localparam logic [15:0] DMA_COMPLETED = 16'h0628;
localparam logic [15:0] DMA_FAILED = 16'h062C;
localparam logic [15:0] DMA_ERROR_INDEX = 16'h0630;
localparam int unsigned IRQ_BIT_TABLE = 8;
localparam int unsigned IRQ_BIT_DMA_DONE = 15;
localparam int unsigned IRQ_BIT_DMA_ERROR = 16;
localparam int unsigned IRQ_BIT_DMA_HALTED = 17;

// drops the return of chosen acyclic frames, and leaves cyclic ones to the
// faults of the cyclic tests
class bdc_tb_dma_hook extends bdc_tb_return_hook;

  bit drop_key[int];

  function new(int unsigned ring_index, int unsigned seed_value);
    super.new(ring_index, seed_value);
  endfunction

  virtual function bit alter(bdc_model_frame frame, int port);
    int k;
    if (frame.cyclic()) return super.alter(frame, port);
    k = key(frame.tag_word());
    if (drop_key.exists(k)) return 1'b0;
    return 1'b1;
  endfunction

endclass

// one posted descriptor as the testbench follows it on the bus and the wire
class bdc_tb_dma_post extends bdc_ref_dma_entry;

  longint unsigned serial;
  byte unsigned    area              [$];
  byte unsigned    memory_before     [longint unsigned];
  bdc_ref_frame    expected;
  bit              expect_launch;
  bit              drop_return;
  realtime         posted_at;
  realtime         launch_at;
  realtime         return_at;
  realtime         completion_at;
  bit              fetched;
  int unsigned     read_beats;
  int unsigned     writeback_open;
  int unsigned     writeback_beats;
  bit              completion_written;
  bit              completion_responded;

  function longint unsigned beats();
    return (longint'(length) + 15) / 16;
  endfunction

endclass

bdc_tb_dma_hook  dma_hooks        [RINGS];
bdc_tb_dma_post  dma_posts        [$];
longint unsigned dma_sequence = 0;
longint unsigned dma_fetch_sequence = 0;
longint unsigned dma_completion_sequence = 0;
longint unsigned dma_head_sequence = 0;
longint unsigned dma_responses = 0;
int unsigned     dma_launched     [RINGS];
int unsigned     dma_returned     [RINGS];
int unsigned     dma_most_slots = 0;
bit              dma_monitor_on = 1'b0;
bit              dma_watching = 1'b0;
real             dma_gate_slack   [$];

// acyclic frames seen on the wire, by ring, with their start in system time
longint          dma_starts       [RINGS][$];

// when each ring was disabled, from the model's view of the register writes
realtime         dma_disabled_at  [RINGS] = '{0.0, 0.0};
bit              dma_ring_was_enabled[RINGS] = '{1'b0, 1'b0};
int unsigned     dma_settled_by_disable = 0;

function automatic void dma_hooks_install();
  for (int unsigned r = 0; r < RINGS; r++) begin
    dma_hooks[r] = new(r, run_seed);
    hooks[r] = dma_hooks[r];
  end
  u_ring0.return_hook = dma_hooks[0];
  u_ring1.return_hook = dma_hooks[1];
endfunction

function automatic bdc_tb_dma_post dma_post_of(longint unsigned serial);
  foreach (dma_posts[i]) if (dma_posts[i].serial == serial) return dma_posts[i];
  return null;
endfunction

// the descriptor that a bus address belongs to: an entry of the ring, which
// later posts reuse, or a buffer, which is its own
function automatic bdc_tb_dma_post dma_post_at(longint unsigned address, bit write,
                                              output bit completion);
  completion = 1'b0;
  foreach (dma_posts[i]) begin
    bdc_tb_dma_post post;
    post = dma_posts[i];
    if (address >= post.entry_address && address < post.entry_address + 64) begin
      completion = address >= post.entry_address + 32;
      if (write ? !post.completion_written : !post.fetched) return post;
    end
  end
  foreach (dma_posts[i]) begin
    bdc_tb_dma_post post;
    post = dma_posts[i];
    if (address >= post.buffer && address < post.buffer + 16 * post.beats() && !post.completion_responded)
      return post;
  end
  return null;
endfunction

// datagram areas: a broadcast read first, so that WKC_FIRST is the node
// count, then reads and writes of the nodes' windows and NOP filler
function automatic void dma_datagram(ref bytes_t area, input bdc_cmd_e command,
                                     input logic [31:0] address, input bytes_t outputs,
                                     input int unsigned in_len);
  if (area.size() > 0) begin
    int unsigned offset;
    offset = 0;
    while (1) begin
      int unsigned next;
      next = offset + 12 + int'({area[offset+7], area[offset+6]}) + int'({area[offset+9], area[offset+8]});
      if (next >= area.size()) break;
      offset = next;
    end
    area[offset+1] = MORE_FOLLOWS;
  end
  area.push_back(command);
  area.push_back(8'h00);
  for (int i = 0; i < 4; i++) area.push_back(address[8*i+:8]);
  area.push_back(8'(outputs.size()));
  area.push_back(8'(outputs.size() >> 8));
  area.push_back(8'(in_len));
  area.push_back(8'(in_len >> 8));
  foreach (outputs[i]) area.push_back(outputs[i]);
  repeat (in_len) area.push_back(8'h00);
  area.push_back(8'h00);
  area.push_back(8'h00);
endfunction

function automatic bytes_t dma_area(bdc_model_random random, int unsigned length);
  bytes_t area;
  bytes_t none;
  area = {};
  dma_datagram(area, CMD_BC_RD, 32'h0008_0000, none, 2);
  while (area.size() < length) begin
    bytes_t data;
    int unsigned room;
    int unsigned size;
    room = length - area.size() - 12;
    size = random.below((room > 64 ? 64 : room) + 1);
    if (room - size < 12) size = room;
    data = {};
    case (size == 0 ? 2 : random.below(3))
      0: dma_datagram(area, CMD_LOG_RD, 32'h0001_0000, none, size);
      1: begin
        repeat (size) data.push_back(8'(random.next()));
        dma_datagram(area, CMD_LOG_WR, 32'h0001_0000, data, 0);
      end
      default: begin
        repeat (size) data.push_back(8'(random.next()));
        dma_datagram(area, CMD_NOP, 32'h0, data, 0);
      end
    endcase
  end
  return area;
endfunction

// one datagram area of exactly length bytes, length at least 26
function automatic bytes_t dma_area_exact(bdc_model_random random, int unsigned length);
  bytes_t area;
  bytes_t none;
  bytes_t data;
  area = {};
  dma_datagram(area, CMD_BC_RD, 32'h0008_0000, none, 2);
  data = {};
  repeat (length - 26) data.push_back(8'(random.next()));
  dma_datagram(area, CMD_NOP, 32'h0, data, 0);
  return area;
endfunction

// DMA set up on an empty descriptor ring of 2^log2 entries
task automatic dma_setup(int unsigned log2, bit halt_on_error, logic [31:0] gate_ns = DMA_GATE_DEFAULT_NS);
  reg_write(DMA_CTRL, 32'h0);
  reg_write(DMA_BASE_LO, DMA_RING_BASE[31:0]);
  reg_write(DMA_BASE_HI, DMA_RING_BASE[63:32]);
  reg_write(DMA_SIZE, 32'(log2));
  reg_write(DMA_GATE_TIMEOUT, gate_ns);
  reg_write(DMA_CTRL, {30'h0, halt_on_error, 1'b1});
  dma_sequence = 0;
  dma_fetch_sequence = 0;
  dma_completion_sequence = 0;
  dma_head_sequence = 0;
  dma_responses = 0;
  dma_posts.delete();
  sync_registers();
endtask

// a descriptor and its buffer written into memory, with the bytes around
// the buffer and the completion cleared or filled with a known pattern; the
// caller passes the fields, and raw bytes to override for malformed ones
function automatic bdc_tb_dma_post dma_make(bdc_model_random random, int unsigned r, bytes_t area,
                                           bit mailbox = 1'b0, bit irq = 1'b0,
                                           logic [15:0] expected_wkc = '0);
  bdc_tb_dma_post post;
  longint unsigned buffer;
  post = new();
  post.serial = dma_sequence;
  post.index = int'(dma_sequence % longint'(model.dma.entries()));
  post.entry_address = model.dma.entry_address(post.index);
  buffer = DMA_BUFFER_BASE + 64'h800 * (dma_sequence % 4096);
  post.area = area;
  foreach (post.descriptor[i]) post.descriptor[i] = 8'h00;
  for (int i = 0; i < 8; i++) post.descriptor[i] = buffer[8*i+:8];
  post.descriptor[8] = 8'(area.size());
  post.descriptor[9] = 8'(area.size() >> 8);
  post.descriptor[10] = {5'h00, irq, mailbox, 1'(r)};
  post.descriptor[12] = expected_wkc[7:0];
  post.descriptor[13] = expected_wkc[15:8];
  for (int i = 16; i < 32; i++) post.descriptor[i] = 8'(random.next());
  post.decode();
  post.expect_launch = 1'b1;
  dma_sequence++;
  return post;
endfunction

function automatic void dma_post(bdc_tb_dma_post post, bit write_tail = 1'b1);
  post.decode();
  for (int i = 0; i < 32; i++) u_memory.poke(post.entry_address + 64'(i), post.descriptor[i]);
  for (int i = 32; i < 64; i++) u_memory.poke(post.entry_address + 64'(i), 8'h00);
  for (longint unsigned i = 0; i < 16 * post.beats() + 16; i++) begin
    byte unsigned value;
    value = i < longint'(post.area.size()) ? post.area[i] : 8'(8'hA5 ^ i[7:0]);
    u_memory.poke(post.buffer + i, value);
  end
  for (longint unsigned i = 0; i < 16 * post.beats() + 16; i++) post.memory_before[post.buffer + i] = u_memory.peek(post.buffer + i);
  if (post.malformed() || post.descriptor_error) post.expect_launch = 1'b0;
  if (post.rejected_too_long || post.buffer_read_error || post.gate_timeout) post.expect_launch = 1'b0;
  post.posted_at = $realtime;
  dma_posts.push_back(post);
  if (write_tail) reg_write(DMA_TAIL, 32'((post.serial + 1) % longint'(model.dma.entries())));
endfunction

function automatic int unsigned dma_open();
  int unsigned count;
  count = 0;
  foreach (dma_posts[i]) if (!dma_posts[i].completion_responded) count++;
  return count;
endfunction

// next cyclic launch of ring r at or after system time t, from the active table
function automatic longint next_cyclic_launch(int unsigned r, longint t);
  bdc_ref_ring ring;
  longint best;
  longint unsigned n;
  ring = model.rings[r];
  best = longint'(64'h7FFF_FFFF_FFFF_FFFF);
  n = t > ring.boundary(0) ? longint'((t - ring.boundary(0)) / longint'(ring.fast_ns)) : 0;
  if (n > 0) n--;
  for (longint unsigned m = n; m < n + 3 + longint'(ring.slow_multiple); m++) begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      bdc_slot_t slot;
      longint at;
      slot = ring.slots[ring.active][s];
      if (!slot.valid) continue;
      if (slot.cycle_class == CLASS_SLOW && m % longint'(ring.slow_multiple) != 0) continue;
      if (m < ring.first_cycle) continue;
      at = ring.boundary(m) + longint'(slot.offset_ns);
      if (at >= t && at < best) best = at;
    end
  end
  return best;
endfunction

// an acyclic frame on the wire: the oldest frame of its ring that is still
// to be launched, in index order, sent through the gate with its guard band
function automatic void dma_on_wire(int unsigned r, int unsigned side, bdc_model_frame frame);
  bdc_tb_dma_post post;
  string difference;
  longint start;
  checks++;
  start = longint'(frame.sfd_time - PREAMBLE_TIME + clock_offset);
  if (side == 1) begin
    fail($sformatf("ring %0d sent an acyclic frame on S at %0d ns in normal mode", r, start));
    return;
  end
  // in index order, except that frames may time out at the gate once
  // their ring has been disabled
  post = null;
  difference = "";
  foreach (dma_posts[i]) begin
    if (dma_posts[i].ring == r && dma_posts[i].expect_launch && !dma_posts[i].launched) begin
      dma_posts[i].expected = dma_posts[i].frame(model.rings[r], dma_posts[i].area);
      difference = dma_posts[i].expected.compare(frame.data);
      if (difference != "" && dma_disabled_at[r] != 0.0) continue;
      post = dma_posts[i];
      break;
    end
  end
  if (post == null) begin
    fail($sformatf("ring %0d: acyclic frame of %0d bytes at %0d ns matches no posted descriptor", r,
                   frame.data.size(), start));
    return;
  end
  if (difference != "")
    fail($sformatf("descriptor %0d (ring %0d): acyclic frame %s", post.index, r, difference));
  post.launched = 1'b1;
  post.launch_at = frame.sfd_time - PREAMBLE_TIME;
  get_tag(frame.data, post.tag, post.gen);
  post.egress_ns = longint'(frame.sfd_time + clock_offset) + 64'(model.value[16'(32'h040 + 16 * r)][23:8]);
  dma_launched[r]++;
  dma_starts[r].push_back(start);
  if (post.drop_return) dma_hooks[r].drop_key[bdc_tb_return_hook::key(frame.tag_word())] = 1'b1;

  // mailbox frames of a ring one at a time
  if (post.mailbox) begin
    foreach (dma_posts[i]) begin
      bdc_tb_dma_post other;
      other = dma_posts[i];
      if (other.serial >= post.serial || other.ring != r || !other.mailbox || !other.launched) continue;
      if (!other.returned && !other.drop_return)
        fail($sformatf("mailbox descriptor %0d launched while mailbox descriptor %0d is in flight",
                       post.index, other.index));
    end
  end

  // the frame and its guard band end at or before the next cyclic launch
  if (model.rings[r].enable && model.rings[r].running && ring_active[r]) begin
    longint next;
    longint slack;
    next = next_cyclic_launch(r, start - 8);
    slack = next - (start + post.wire_time() + longint'(model.rings[r].guard_ns));
    dma_gate_slack.push_back(real'(slack));
    if (slack < -8)
      fail($sformatf("descriptor %0d (ring %0d) starts at %0d ns and ends %0d ns inside the guard band before the cyclic launch at %0d ns",
                     post.index, r, start, -slack, next));
  end
endfunction

// a returned acyclic frame, matched by its tag and generation
function automatic void dma_on_return(int unsigned r, bdc_model_frame frame);
  logic [9:0] tag;
  logic [3:0] gen;
  bdc_tb_dma_post post;
  get_tag(frame.data, tag, gen);
  post = null;
  foreach (dma_posts[i]) begin
    if (dma_posts[i].ring == r && dma_posts[i].launched && !dma_posts[i].returned
        && dma_posts[i].tag == tag && dma_posts[i].gen == gen) begin
      post = dma_posts[i];
      break;
    end
  end
  if (post == null) begin
    fail($sformatf("ring %0d: acyclic return with tag %0d generation %0d matches no frame in flight",
                   r, tag, gen));
    return;
  end
  checks++;
  post.returned = 1'b1;
  post.return_at = frame.sfd_time;
  post.returned_area = {};
  for (int unsigned i = 0; i < post.length; i++) post.returned_area.push_back(frame.data[DG_AREA_OFFSET+i]);
  post.hop = frame.hop();
  post.wkc_sum = '0;
  for (int k = 0; k < frame.datagram_count(); k++) post.wkc_sum += frame.wkc(k);
  post.wkc_first = frame.datagram_count() > 0 ? frame.wkc(0) : '0;
  post.ingress_ns = longint'(frame.sfd_time + GMII_PERIOD + clock_offset)
      - 64'(model.value[16'(32'h044 + 16 * r + 8)][23:8]);
  dma_returned[r]++;
endfunction

// A ring disabled under DMA frames leaves their outcome to the design: a
// frame still waiting is released or times out at the gate, and one in
// flight may retire lost. The completion in memory decides which, and it
// must agree with what the wire showed.

always @(posedge clk) begin
  for (int r = 0; r < RINGS; r++) begin
    if (model.rings[r].enable) dma_ring_was_enabled[r] = 1'b1;
    else if (dma_ring_was_enabled[r] && dma_disabled_at[r] == 0.0) dma_disabled_at[r] = $realtime;
  end
end

function automatic void dma_settle_disabled(bdc_tb_dma_post post);
  byte unsigned word;
  int unsigned result;
  if (dma_disabled_at[post.ring] == 0.0 || !post.expect_launch) return;
  if (post.returned && post.return_at < dma_disabled_at[post.ring]) return;
  if (post.launched && post.launch_at + real'(model.rings[post.ring].timeout_normal_ns) < dma_disabled_at[post.ring])
    return;
  word = u_memory.peek(post.entry_address + 32);
  result = int'(word[3:1]);
  checks++;
  if (post.launched) begin
    if (!(result inside {1, 2, 3}))
      fail($sformatf("descriptor %0d launched before its ring was disabled completes with result %0d",
                     post.index, result));
    post.lost = result == 2;
  end else begin
    if (!(result == 4 && word[7:4] == 4'd2))
      fail($sformatf("descriptor %0d waiting when its ring was disabled completes with %02h, gate timeout expected",
                     post.index, word));
    post.gate_timeout = 1'b1;
  end
  dma_settled_by_disable++;
endfunction

// frames of a ring that no cyclic scoreboard runs for
task automatic dma_consumer(int unsigned r);
  fork
    forever begin
      bdc_model_frame frame;
      get_transmitted(r, 0, frame);
      if (frame.cyclic()) fail($sformatf("ring %0d sent a cyclic frame while not enabled", r));
      else dma_on_wire(r, 0, frame);
    end
    forever begin
      bdc_model_frame frame;
      get_transmitted(r, 1, frame);
      dma_on_wire(r, 1, frame);
    end
    forever begin
      bdc_model_frame frame;
      get_returned(r, 1, frame);
      if (!frame.cyclic()) dma_on_return(r, frame);
    end
  join_none
endtask

// the manager port, every handshake: fixed request fields, the order of the
// transfers of each descriptor, write strobes and the fetch window
typedef struct {
  bdc_tb_dma_post post;
  bit             completion;
  longint unsigned address;
  int unsigned    beats;
  int unsigned    beat;
} dma_write_t;

dma_write_t dma_writes_data[$];
dma_write_t dma_writes_response[$];

function automatic void dma_monitor_reset();
  dma_writes_data.delete();
  dma_writes_response.delete();
endfunction

always @(posedge clk) begin
  if (dma_monitor_on && rst_n) begin
    if (m_axi_arvalid && m_axi_arready) begin
      bdc_tb_dma_post post;
      bit completion;
      checks++;
      if (m_axi_arcache !== 4'b0011 || m_axi_arprot !== 3'b010 || m_axi_arlock !== 1'b0)
        fail($sformatf("DMA read with cache %b, protection %b, lock %b", m_axi_arcache, m_axi_arprot,
                       m_axi_arlock));
      post = dma_post_at(m_axi_araddr, 1'b0, completion);
      if (post == null) begin
        fail($sformatf("DMA read at %h, outside every posted descriptor and buffer", m_axi_araddr));
      end else if (m_axi_araddr == post.entry_address && !post.fetched) begin
        if (m_axi_arlen != 8'd1) fail($sformatf("descriptor %0d read with %0d beats", post.index, m_axi_arlen + 1));
        if (post.serial != dma_fetch_sequence)
          fail($sformatf("descriptor %0d fetched out of order, %0d expected", post.index,
                         dma_fetch_sequence % longint'(model.dma.entries())));
        post.fetched = 1'b1;
        dma_fetch_sequence = post.serial + 1;
        if (dma_fetch_sequence - dma_head_sequence > 8)
          fail($sformatf("descriptor %0d fetched with %0d earlier descriptors not completed",
                         post.index, dma_fetch_sequence - dma_head_sequence - 1));
      end else if (m_axi_araddr >= post.buffer) begin
        longint unsigned first;
        first = (64'(m_axi_araddr) - post.buffer) / 16;
        if (!post.fetched || post.malformed() || post.rejected_too_long)
          fail($sformatf("buffer of descriptor %0d read at %h before or without its fetch", post.index,
                         m_axi_araddr));
        if (m_axi_araddr[3:0] != 0 || first + 64'(m_axi_arlen) + 1 > post.beats())
          fail($sformatf("buffer of descriptor %0d read at %h with %0d beats, beyond its %0d bytes",
                         post.index, m_axi_araddr, m_axi_arlen + 1, post.length));
        post.read_beats += int'(m_axi_arlen) + 1;
      end else begin
        fail($sformatf("DMA read at %h inside descriptor entry %0d", m_axi_araddr, post.index));
      end
    end

    if (m_axi_awvalid && m_axi_awready) begin
      bdc_tb_dma_post post;
      bit completion;
      dma_write_t write;
      checks++;
      if (m_axi_awcache !== 4'b0011 || m_axi_awprot !== 3'b010 || m_axi_awlock !== 1'b0)
        fail($sformatf("DMA write with cache %b, protection %b, lock %b", m_axi_awcache, m_axi_awprot,
                       m_axi_awlock));
      post = dma_post_at(m_axi_awaddr, 1'b1, completion);
      write.post = post;
      write.completion = completion;
      write.address = m_axi_awaddr;
      write.beats = int'(m_axi_awlen) + 1;
      write.beat = 0;
      if (post == null) begin
        fail($sformatf("DMA write at %h, outside every posted descriptor and buffer", m_axi_awaddr));
      end else if (completion) begin
        if (m_axi_awaddr != post.entry_address + 32 || m_axi_awlen != 8'd1)
          fail($sformatf("completion of descriptor %0d written at %h with %0d beats", post.index,
                         m_axi_awaddr, m_axi_awlen + 1));
        if (post.serial != dma_completion_sequence)
          fail($sformatf("completion of descriptor %0d written out of order", post.index));
        if (post.writeback_open != 0)
          fail($sformatf("completion of descriptor %0d written before its write-back responses",
                         post.index));
        post.completion_written = 1'b1;
        dma_completion_sequence = post.serial + 1;
      end else if (m_axi_awaddr >= post.buffer) begin
        if (!post.returned)
          fail($sformatf("buffer of descriptor %0d written before its frame returned", post.index));
        if (m_axi_awaddr[3:0] != 0 || (64'(m_axi_awaddr) - post.buffer) / 16 + 64'(m_axi_awlen) + 1 > post.beats())
          fail($sformatf("write-back of descriptor %0d at %h with %0d beats", post.index, m_axi_awaddr,
                         m_axi_awlen + 1));
        post.writeback_open++;
      end else begin
        fail($sformatf("DMA write at %h inside the descriptor of entry %0d", m_axi_awaddr, post.index));
      end
      dma_writes_data.push_back(write);
      dma_writes_response.push_back(write);
    end

    if (m_axi_wvalid && m_axi_wready) begin
      if (dma_writes_data.size() == 0) begin
        fail("DMA write data with no write address before it");
      end else if (dma_writes_data[0].post != null) begin
        logic [15:0] expected;
        longint unsigned address;
        bdc_tb_dma_post post;
        post = dma_writes_data[0].post;
        address = dma_writes_data[0].address + 16 * dma_writes_data[0].beat;
        expected = '1;
        if (!dma_writes_data[0].completion) begin
          for (int lane = 0; lane < 16; lane++)
            expected[lane] = address + 64'(lane) < post.buffer + 64'(post.length);
          post.writeback_beats++;
        end
        checks++;
        if (m_axi_wstrb !== expected)
          fail($sformatf("descriptor %0d: write beat at %h with strobes %h, expected %h", post.index,
                         address, m_axi_wstrb, expected));
        if (m_axi_wlast !== (dma_writes_data[0].beat + 1 == dma_writes_data[0].beats))
          fail($sformatf("descriptor %0d: wlast wrong at %h", post.index, address));
      end
      if (dma_writes_data.size() > 0) begin
        dma_writes_data[0].beat++;
        if (dma_writes_data[0].beat == dma_writes_data[0].beats) void'(dma_writes_data.pop_front());
      end
    end

    if (m_axi_bvalid && m_axi_bready) begin
      if (dma_writes_response.size() == 0) begin
        fail("DMA write response with no write open");
      end else begin
        dma_write_t write;
        write = dma_writes_response.pop_front();
        if (write.post != null) begin
          if (write.completion) begin
            write.post.completion_responded = 1'b1;
            write.post.completion_at = $realtime;
            dma_settle_disabled(write.post);
            dma_check_memory(write.post);
            dma_head_sequence = write.post.serial + 1;
            dma_responses++;
          end else begin
            write.post.writeback_open--;
          end
        end
      end
    end
  end
end

// every open descriptor completed, or a failure after the limit
task automatic dma_wait_all(longint limit_ns);
  realtime deadline;
  deadline = $realtime + real'(limit_ns);
  while (dma_open() > 0 && $realtime < deadline) #500.0;
  checks++;
  if (dma_open() > 0) begin
    foreach (dma_posts[i]) begin
      if (!dma_posts[i].completion_responded)
        fail($sformatf("descriptor %0d (ring %0d, %0d bytes) has no completion after %0d ns",
                       dma_posts[i].index, dma_posts[i].ring, dma_posts[i].length, limit_ns));
    end
  end
endtask

// completions, buffers and descriptors in memory against the model, and
// the error records and interrupt causes they must have raised
function automatic void dma_check_memory(bdc_tb_dma_post post);
  byte unsigned expected[32];
  int unsigned result;
  int unsigned detail;
  string what;
  post.outcome(result, detail);
  post.completion(expected);
  what = $sformatf("descriptor %0d (ring %0d, %0d bytes)", post.index, post.ring, post.length);
  checks++;
  for (int i = 0; i < 32; i++) begin
    byte unsigned value;
    value = u_memory.peek(post.entry_address + 64'(i));
    if (value != post.descriptor[i]) begin
      fail($sformatf("%s: descriptor byte %0d changed to %02h", what, i, value));
      break;
    end
  end
  if (!post.completion_responded) return;
  for (int i = 0; i < 32; i++) begin
    byte unsigned value;
    byte unsigned want;
    value = u_memory.peek(post.entry_address + 64'(32 + i));
    want = post.completion_error ? 8'h00 : expected[i];
    if (!post.completion_error && (i inside {[8 : 23]})) continue;
    if (value != want) begin
      fail($sformatf("%s: completion byte %0d is %02h, expected %02h (result %0d, detail %0d)", what,
                     i, value, want, result, detail));
      break;
    end
  end

  // timestamps within the clock offset window and a transmit period
  if (!post.completion_error) begin
    longint egress;
    longint ingress;
    longint egress_want;
    longint ingress_want;
    egress = 0;
    ingress = 0;
    egress_want = 0;
    ingress_want = 0;
    for (int i = 7; i >= 0; i--) begin
      egress = (egress << 8) | longint'(u_memory.peek(post.entry_address + 64'(40 + i)));
      ingress = (ingress << 8) | longint'(u_memory.peek(post.entry_address + 64'(48 + i)));
      egress_want = (egress_want << 8) | longint'(expected[8+i]);
      ingress_want = (ingress_want << 8) | longint'(expected[16+i]);
    end
    // the clock offset is known to a few core periods, which is common to
    // both stamps, so the ingress stamp is held to the egress stamp's error
    if (egress - egress_want > 12 || egress_want - egress > 12)
      fail($sformatf("%s: EGRESS_NS %0d, expected %0d within 12 ns", what, egress, egress_want));
    if (ingress_want != 0 && egress_want != 0) begin
      longint skew;
      skew = (ingress - ingress_want) - (egress - egress_want);
      if (skew > 2 || skew < -2)
        fail($sformatf("%s: INGRESS_NS %0d is %0d ns off its expected %0d beside EGRESS_NS %0d (%0d expected)",
                       what, ingress, ingress - ingress_want, ingress_want, egress, egress_want));
    end else if (ingress != ingress_want) begin
      fail($sformatf("%s: INGRESS_NS %0d, expected %0d", what, ingress, ingress_want));
    end
  end

  // the buffer: written back over exactly LENGTH bytes, or unchanged
  foreach (post.memory_before[address]) begin
    byte unsigned value;
    byte unsigned want;
    longint unsigned offset;
    value = u_memory.peek(address);
    offset = address - post.buffer;
    want = post.memory_before[address];
    if (post.writes_back() && !post.buffer_write_error && offset < 64'(post.length))
      want = post.returned_area[offset];
    if (value != want) begin
      fail($sformatf("%s: buffer byte %0d is %02h, expected %02h", what, offset, value, want));
      break;
    end
  end
  if (post.writes_back() && longint'(post.writeback_beats) != post.beats())
    fail($sformatf("%s: %0d write-back beats, expected %0d", what, post.writeback_beats, post.beats()));
  if (post.expect_launch && !post.buffer_read_error && longint'(post.read_beats) != post.beats())
    fail($sformatf("%s: %0d buffer beats read, expected %0d", what, post.read_beats, post.beats()));
endfunction

// the model follows the completions in index order; the log records and
// interrupt causes that they raise are expected
function automatic void dma_account(ref bit done_cause, ref bit error_cause);
  foreach (dma_posts[i]) begin
    bdc_tb_dma_post post;
    int unsigned result;
    int unsigned detail;
    post = dma_posts[i];
    if (!post.completion_responded) continue;
    post.outcome(result, detail);
    model.dma.complete(post);
    if (post.irq && !post.descriptor_error) done_cause = 1'b1;
    if (post.failed()) error_cause = 1'b1;
    case (result)
      2: expect_error(8'h0C, 2 * post.ring, post.tag);
      3: expect_error(8'h0B, 2 * post.ring, post.tag);
      4: expect_error(detail == 1 ? 8'h16 : 8'h17, 0, 10'(post.index));
      5: expect_error(detail == 2 ? 8'h15 : 8'h14, 0, 10'(post.index));
      default: ;
    endcase
    if (post.completion_error) expect_error(8'h14, 0, 10'(post.index));
  end
  dma_posts = dma_posts.find(item) with (!item.completion_responded);
endfunction

// DMA group registers once the DMA is quiet, against the model
task automatic dma_check_registers();
  sync_registers();
  model.dma.settle(int'(dma_fetch_sequence % longint'(model.dma.entries())));
  for (logic [15:0] address = DMA_CTRL; address <= DMA_ERROR_INDEX; address += 4) reg_check(address);
  sync_registers();
endtask

// interrupt causes that the DMA must have raised, then cleared
task automatic dma_check_causes(bit done_cause, bit error_cause, bit halted_cause);
  logic [31:0] causes;
  reg_read(16'h0400, causes);
  check(causes[IRQ_BIT_DMA_DONE] === done_cause, $sformatf("IRQ_STATUS %h, DMA_DONE expected %0d", causes,
                                                          done_cause));
  check(causes[IRQ_BIT_DMA_ERROR] === error_cause, $sformatf(
        "IRQ_STATUS %h, DMA_ERROR expected %0d", causes, error_cause));
  check(causes[IRQ_BIT_DMA_HALTED] === halted_cause, $sformatf(
        "IRQ_STATUS %h, DMA_HALTED expected %0d", causes, halted_cause));
  reg_write(16'h0400, 32'h0003_8000);
  sync_registers();
endtask

// slots held by each ring, sampled from DMA_STATUS while the DMA runs
task automatic dma_slot_watcher();
  while (dma_watching) begin
    logic [31:0] status;
    int unsigned held;
    #3000.0;
    reg_read(DMA_STATUS, status);
    held = int'(status[11:8]) + int'(status[15:12]);
    check(status[11:8] <= 6 && status[15:12] <= 6 && held <= 8, $sformatf(
          "DMA_STATUS %h holds more acyclic slots than allowed", status));
    check(status[7:4] <= 8, $sformatf("DMA_STATUS %h shows more than eight reads outstanding", status));
    if (held > dma_most_slots) dma_most_slots = held;
  end
endtask

function automatic void dma_memory_setup(int unsigned ready, int unsigned valid, int unsigned read_low,
                                         int unsigned read_high, int unsigned write_low,
                                         int unsigned write_high);
  u_memory.ready_percent = ready;
  u_memory.valid_percent = valid;
  u_memory.read_latency = read_low;
  u_memory.read_latency_max = read_high;
  u_memory.write_latency = write_low;
  u_memory.write_latency_max = write_high;
  u_memory.reorder = 1'b1;
  u_memory.check_dma_rules = 1'b1;
  u_memory.clear_errors();
endfunction

// a ring with the cyclic table of small_ring, for DMA traffic beside it
task automatic dma_ring(int unsigned r, int unsigned nodes, int unsigned fast_ns,
                        int unsigned timeout_ns);
  small_ring(r, nodes, fast_ns, timeout_ns, 0, 1'b1);
endtask

// acyclic and mailbox frames on both rings beside cyclic traffic: a full
// descriptor ring, eight reads outstanding under long read latency with
// responses free to overtake across IDs, WKC checks and round trips
task automatic test_dma();
  longint unsigned last[RINGS];
  int unsigned span[RINGS];
  bdc_model_random random;
  bit done_cause;
  bit error_cause;
  int unsigned total;
  reset_all();
  random = new(run_seed, 1100);
  build_ring(0, 4, 16);
  build_ring(1, 8, 16);
  dma_hooks_install();
  wait_ready();
  calibrate_time();
  dma_memory_setup(60, 70, 120, 320, 4, 60);
  dma_monitor_on = 1'b1;
  dma_ring(0, 4, 40_000, 200_000);
  dma_ring(1, 8, 50_000, 200_000);
  dma_setup(4, 1'b0, 32'd100_000);
  start_ring(0);
  start_ring(1);
  last = '{16, 13};
  span = '{560, 560};
  total = 40;
  fork
    begin
      // the ring full at once, then kept topped up as completions arrive
      while (dma_sequence < longint'(total)) begin
        while (dma_open() >= model.dma.entries() - 1) #1000.0;
        begin
          bdc_tb_dma_post post;
          int unsigned r;
          int unsigned length;
          logic [15:0] wkc;
          r = random.below(2);
          length = 26 + random.below(700);
          case (random.below(3))
            0: wkc = 16'h0;
            1: wkc = 16'(node_count(r));
            default: wkc = 16'hFFFF;
          endcase
          post = dma_make(random, r, dma_area(random, length), random.below(3) == 0,
                          random.below(2) == 0, wkc);
          dma_post(post);
        end
        if (dma_sequence < 15) continue;
        #(real'(200 + random.below(3000)));
      end
    end
  join_none
  run_rings(last, span);
  dma_wait_all(400_000);
  summary();
  $display("dma: %0d posted, %0d and %0d frames launched, %0d and %0d returned, most reads open %0d, responses overtaken %0d",
           total, dma_launched[0], dma_launched[1], dma_returned[0], dma_returned[1],
           u_memory.most_reads_open, u_memory.reordered);
  check(dma_sequence == longint'(total), $sformatf("only %0d of %0d descriptors posted", dma_sequence, total));
  check(u_memory.most_reads_open == 8, $sformatf(
        "at most %0d DMA reads were outstanding, expected eight", u_memory.most_reads_open));
  done_cause = 1'b0;
  error_cause = 1'b0;
  dma_account(done_cause, error_cause);
  dma_check_registers();
  drain_errors();
  compare_errors();
  dma_check_causes(done_cause, error_cause, 1'b0);
  check(u_memory.errors == 0, $sformatf("%0d protocol errors at the DMA port", u_memory.errors));
  for (int unsigned r = 0; r < RINGS; r++) check(cycles_checked[r] >= 3, $sformatf(
        "ring %0d: only %0d cycles checked", r, cycles_checked[r]));
  report_launch(4.1);
endtask

// cyclic launch accuracy on both rings while the DMA keeps every acyclic
// slot busy; the figure goes into the README in this fixed form
task automatic test_dma_launch();
  longint unsigned last[RINGS];
  int unsigned span[RINGS];
  bdc_model_random random;
  real best;
  bit done_cause;
  bit error_cause;
  reset_all();
  random = new(run_seed, 1200);
  build_ring(0, 4, 16);
  build_ring(1, 4, 16);
  dma_hooks_install();
  wait_ready();
  calibrate_time();
  check_images = 1'b0;
  dma_memory_setup(80, 90, 4, 40, 2, 20);
  dma_monitor_on = 1'b1;
  for (int unsigned r = 0; r < RINGS; r++) begin
    set_ring(r, 40_000 + 1_000 * r, 1, 12_000, 200_000);
    ring_write(r, R_GUARD, 32'd200);
    for (int unsigned d = 0; d < 33; d++) set_desc(r, d, CMD_NOP, 32'h0, 0, 0, 0, 0, 0);
    set_slot(r, 0, 0, 0, 1);
    for (int unsigned s = 1; s < 33; s++) begin
      set_slot(r, s, longint'(1_000 * s) + longint'(s) % 8 + longint'(3 * r), s, 1);
    end
    commit_table(r, 1'b0);
    start_ring(r);
  end
  dma_setup(6, 1'b0, 32'd100_000);
  last = '{8, 8};
  span = '{0, 0};
  dma_watching = 1'b1;
  fork
    dma_slot_watcher();
    while (dma_watching) begin
      // posts run ahead of the gate, so that every slot stays taken
      while (dma_watching && dma_open() >= 20) #500.0;
      if (!dma_watching) break;
      begin
        bdc_tb_dma_post post;
        int unsigned r;
        r = random.below(2);
        post = dma_make(random, r, dma_area(random, 40 + random.below(560)));
        dma_post(post);
        sync_registers();
      end
    end
  join_none
  run_rings(last, span);
  dma_watching = 1'b0;
  dma_wait_all(400_000);
  summary();
  best = 1.0e9;
  foreach (clock_offsets[c]) begin
    real worst;
    worst = 0.0;
    foreach (launch_offsets[i]) begin
      real error;
      error = launch_offsets[i] + clock_offsets[c];
      if (error < 0.0) error = -error;
      if (error > worst) worst = error;
    end
    if (worst < best) best = worst;
  end
  $display("launch with the acyclic queue full: worst error %0.3f ns over %0d cyclic frames on both rings, %0d acyclic frames sent, %0d of 8 acyclic slots held at most",
           best, launch_offsets.size(), dma_launched[0] + dma_launched[1], dma_most_slots);
  check(dma_most_slots == 8, $sformatf("the DMA held at most %0d of the eight acyclic slots",
                                       dma_most_slots));
  check(dma_launched[0] > 0 && dma_launched[1] > 0, "no acyclic frame was sent on a ring");
  done_cause = 1'b0;
  error_cause = 1'b0;
  dma_account(done_cause, error_cause);
  dma_check_registers();
  drain_errors();
  compare_errors();
  check(u_memory.errors == 0, $sformatf("%0d protocol errors at the DMA port", u_memory.errors));
  report_launch(4.1);
endtask

// earliest start at or after t at which a frame of the given wire time fits
// before the next cyclic launch of ring r with its guard band
function automatic longint dma_earliest_fit(int unsigned r, longint t, longint wire_time);
  bdc_ref_ring ring;
  longint at;
  ring = model.rings[r];
  at = t;
  for (int unsigned step = 0; step < 400; step++) begin
    longint next;
    longint busy_until;
    busy_until = at;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      bdc_slot_t slot;
      if (!ring.slots[ring.active][s].valid) continue;
      slot = ring.slots[ring.active][s];
      for (longint unsigned m = 0; m < 64; m++) begin
        longint launch;
        launch = ring.boundary(m) + longint'(slot.offset_ns);
        if (launch <= at && launch + wire_ns(ring.slot_length(ring.active, s)) > busy_until)
          busy_until = launch + wire_ns(ring.slot_length(ring.active, s));
      end
    end
    at = busy_until;
    next = next_cyclic_launch(r, at);
    if (at + wire_time + longint'(ring.guard_ns) <= next) return at;
    at = next;
  end
  return -1;
endfunction

// the gate and its guard band: a frame held while it would end inside the
// guard band is sent in the next gap that fits, one that fits a gap exactly
// starts at the gap's first byte time, and one longer than the largest gap
// is rejected as soon as it is fetched (design review R9)
task automatic test_dma_guard();
  longint unsigned last[RINGS];
  int unsigned span[RINGS];
  bdc_model_random random;
  bit done_cause;
  bit error_cause;
  bdc_tb_dma_post planned[$];
  int unsigned lengths[5];
  longint gap_large;
  reset_all();
  random = new(run_seed, 1300);
  build_ring(0, 2, 16);
  dma_hooks_install();
  wait_ready();
  calibrate_time();
  dma_memory_setup(100, 100, 2, 6, 2, 6);
  dma_monitor_on = 1'b1;
  dma_consumer(1);

  // three gaps of 9,328, 10,328 and 18,328 ns; the largest is RING_GAP
  set_ring(0, 40_000, 1, 12_000, 200_000);
  ring_write(0, R_GUARD, 32'd8_000);
  set_desc(0, 0, CMD_BC_RD, 32'h0008_0000, 2, 0, 0, 0, 2);
  set_desc(0, 1, CMD_BC_RD, 32'h0008_0000, 2, 0, 0, 4, 2);
  set_desc(0, 2, CMD_BC_RD, 32'h0008_0000, 2, 0, 0, 8, 2);
  set_slot(0, 0, 0, 0, 1);
  set_slot(0, 1, 10_000, 1, 1);
  set_slot(0, 2, 21_000, 2, 1);
  commit_table(0);
  detection_off(0);
  gap_large = 19_000 - wire_ns(60);
  check(model.rings[0].gap_ns == 32'(gap_large), $sformatf("model gap %0d, expected %0d",
                                                          model.rings[0].gap_ns, gap_large));

  // lengths whose wire time plus guard fills the middle gap exactly, is one
  // byte over it, fills the largest gap exactly, is one byte over that, and
  // fits every gap
  lengths = '{245, 246, 1245, 1246, 40};
  dma_setup(5, 1'b0);
  start_ring(0);
  ring_used = '{1'b1, 1'b0};
  last = '{9, 0};
  span = '{12, 0};
  fork
    begin
      // posted early in the first gap of cycle 2, ready long before its end
      wait_system(model.rings[0].boundary(2) + 900);
      for (int k = 0; k < 5; k++) begin
        bdc_tb_dma_post post;
        post = dma_make(random, 0, dma_area_exact(random, lengths[k]), 1'b0, k == 4);
        post.rejected_too_long = k == 3;
        dma_post(post);
        planned.push_back(post);
      end
      sync_registers();
    end
  join_none
  run_rings(last, span);
  dma_wait_all(200_000);
  summary();

  // each start against the earliest fit after the one before it
  check(planned.size() == 5, "guard test posts were not all made");
  if (planned.size() == 5) begin
    longint lower;
    longint posted;
    posted = longint'(planned[0].posted_at + clock_offset);
    lower = posted + 2_000;
    foreach (planned[k]) begin
      longint start;
      longint expected;
      if (k == 3) begin
        check(!planned[k].launched, "frame longer than the largest gap was sent");
        continue;
      end
      checks++;
      if (!planned[k].launched) begin
        fail($sformatf("guard test frame %0d of %0d bytes was not sent", k, lengths[k]));
        continue;
      end
      start = longint'(planned[k].launch_at + clock_offset);
      expected = dma_earliest_fit(0, lower, planned[k].wire_time());
      $display("guard: frame %0d of %0d bytes starts at %0d ns in its cycle, earliest fit %0d ns",
               k, lengths[k], start - model.rings[0].boundary(2), expected - model.rings[0].boundary(2));
      if (start > expected + 8 || start < posted)
        fail($sformatf("guard test frame %0d of %0d bytes starts at %0d ns, expected by %0d ns", k,
                       lengths[k], start, expected));
      lower = start + planned[k].wire_time();
    end
    // the exact fits start on the first byte time of their gap
    foreach (planned[k]) begin
      longint start;
      longint cycle_start;
      longint into;
      if (!(k inside {0, 2}) || !planned[k].launched) continue;
      start = longint'(planned[k].launch_at + clock_offset);
      cycle_start = model.rings[0].boundary(0);
      into = (start - cycle_start) % 40_000;
      checks++;
      if (k == 0 && (into < 10_000 + wire_ns(60) - 8 || into > 10_000 + wire_ns(60) + 8))
        fail($sformatf("exact fit of the middle gap starts %0d ns into its cycle", into));
      if (k == 2 && (into < 21_000 + wire_ns(60) - 8 || into > 21_000 + wire_ns(60) + 8))
        fail($sformatf("exact fit of the largest gap starts %0d ns into its cycle", into));
    end
  end
  done_cause = 1'b0;
  error_cause = 1'b0;
  dma_account(done_cause, error_cause);
  dma_check_registers();
  drain_errors();
  compare_errors();
  dma_check_causes(done_cause, error_cause, 1'b0);
  check(u_memory.errors == 0, $sformatf("%0d protocol errors at the DMA port", u_memory.errors));
  report_launch(4.1);
endtask

// every error case of the DMA: error responses on a descriptor read, a
// frame read, a write-back and a completion write, malformed descriptors, a
// frame too long for the largest gap, a lost return, WKC short, a ring
// disabled under waiting frames, a halt and restart, and a gate-wait timeout
task automatic test_dma_errors();
  longint unsigned last[RINGS];
  int unsigned span[RINGS];
  bdc_model_random random;
  bit done_cause;
  bit error_cause;
  bdc_tb_dma_post halt_posts[$];
  bdc_tb_dma_post late_posts[$];
  realtime disabled_at;
  int unsigned waiting;
  logic [31:0] value;
  reset_all();
  random = new(run_seed, 1400);
  build_ring(0, 4, 16);
  build_ring(1, 4, 16);
  dma_hooks_install();
  wait_ready();
  calibrate_time();
  dma_memory_setup(70, 80, 10, 80, 4, 40);
  dma_monitor_on = 1'b1;
  dma_consumer(1);

  // ring 0 with four gaps below the 8 us guard band and one of 19,328 ns,
  // so every acyclic frame waits for the largest gap and the longest
  // frames cannot fit it
  set_ring(0, 40_000, 1, 12_000, 100_000);
  ring_write(0, R_GUARD, 32'd8_000);
  for (int unsigned s = 0; s < 5; s++) begin
    set_desc(0, s, CMD_BC_RD, 32'h0008_0000, 4, 0, 0, 0, 2);
    set_slot(0, s, 5_000 * longint'(s), s, 1);
  end
  commit_table(0);
  detection_off(0);
  dma_setup(5, 1'b0);
  start_ring(0);
  ring_used = '{1'b1, 1'b0};
  last = '{14, 0};
  span = '{4, 0};
  disabled_at = 0.0;
  fork
    begin
      bdc_tb_dma_post post;
      wait_system(model.rings[0].boundary(1));
      for (int k = 0; k < 15; k++) begin
        int unsigned r;
        r = 0;
        post = dma_make(random, r, dma_area(random, k == 9 ? 1492 : 60 + random.below(400)), k == 14,
                        k % 2 == 0);
        case (k)
          1: begin
            post.descriptor_error = 1'b1;
            u_memory.add_error(post.entry_address, post.entry_address + 31, AXI_SLVERR, 1'b1, 1'b0);
          end
          2: begin
            post.descriptor[8] = 8'h00;
            post.descriptor[9] = 8'h00;
          end
          3: begin
            post.descriptor[8] = 8'(1493);
            post.descriptor[9] = 8'(1493 >> 8);
          end
          4: post.descriptor[0] = post.descriptor[0] | 8'h08;
          5: post.descriptor[11] = 8'h01;
          6: post.descriptor[10] = post.descriptor[10] | 8'h08;
          7: post.descriptor[15] = 8'h40;
          8: begin
            post.buffer_read_error = 1'b1;
            u_memory.add_error(post.buffer, post.buffer + 16 * post.beats() - 1, AXI_DECERR, 1'b1,
                               1'b0);
          end
          9: post.rejected_too_long = 1'b1;
          10: begin
            post.drop_return = 1'b1;
            post.lost = 1'b1;
          end
          11: begin
            post.buffer_write_error = 1'b1;
            u_memory.add_error(post.buffer, post.buffer + 16 * post.beats() - 1, AXI_SLVERR, 1'b0,
                               1'b1);
          end
          12: begin
            post.completion_error = 1'b1;
            u_memory.add_error(post.entry_address + 32, post.entry_address + 63, AXI_DECERR, 1'b0,
                               1'b1);
          end
          13: begin
            post.descriptor[12] = 8'hFF;
            post.descriptor[13] = 8'hFF;
          end
          default: ;
        endcase
        dma_post(post);
      end
      sync_registers();

      // frames that take the largest gap alone, one a cycle, some still
      // waiting at the gate when the ring is disabled
      wait_system(model.rings[0].boundary(11));
      for (int k = 0; k < 6; k++) begin
        post = dma_make(random, 0, dma_area_exact(random, 900));
        dma_post(post);
        late_posts.push_back(post);
      end
      sync_registers();
    end
    begin
      wait (model.rings[0].enable == 1'b1);
      wait (model.rings[0].enable == 1'b0);
      disabled_at = $realtime;
    end
  join_none
  run_rings(last, span);

  // a 900-byte frame plus the guard band outlasts RING_LEAD, so a frame left
  // at ring 0's gate by the disable can only time out. each head frame starts
  // its own timer, so the waits add up, and 1 us a frame covers the rejection
  // and the completion write behind it.
  waiting = 0;
  foreach (late_posts[i]) if (!late_posts[i].launched) waiting++;
  dma_wait_all(300_000 + longint'(waiting) * (longint'(DMA_GATE_DEFAULT_NS) + 1_000));
  summary();
  done_cause = 1'b0;
  error_cause = 1'b0;
  dma_account(done_cause, error_cause);
  $display("dma errors: %0d frames were waiting at the gate when their ring was disabled, %0d completions settled by the disable",
           waiting, dma_settled_by_disable);
  check(disabled_at > 0.0 && waiting > 0, "no frame was waiting at the gate when its ring was disabled");

  // every waiting frame times out at the gate, in turn
  waiting = 0;
  foreach (late_posts[i]) begin
    bdc_tb_dma_post post;
    byte unsigned word;
    post = late_posts[i];
    if (post.launched && post.launch_at < disabled_at) continue;
    checks++;
    if (post.launched) begin
      fail($sformatf("descriptor %0d was released at %0t on ring 0 while disabled", post.index,
                     post.launch_at));
      continue;
    end
    if (!post.completion_responded) continue;
    word = u_memory.peek(post.entry_address + 32);
    $display("dma errors: descriptor %0d posted at %0t, completed at %0t with %02h", post.index,
             post.posted_at, post.completion_at, word);
    check(word[3:1] == 3'd4 && word[7:4] == 4'd2, $sformatf(
          "descriptor %0d waiting at the disabled gate completes with %02h, gate timeout expected",
          post.index, word));
    check(post.completion_at > post.posted_at + real'(waiting + 1) * real'(DMA_GATE_DEFAULT_NS),
          $sformatf("descriptor %0d timed out at %0t, before %0d gate timeouts from its post at %0t",
                    post.index, post.completion_at, waiting + 1, post.posted_at));
    waiting++;
  end
  dma_check_registers();
  dma_check_causes(done_cause, error_cause, 1'b0);

  // halt on a malformed descriptor: nothing posted after it is fetched
  // deadline the restart, and the failed descriptor is not fetched again
  reg_write(DMA_CTRL, 32'h3);
  begin
    bdc_tb_dma_post post;
    post = dma_make(random, 0, dma_area(random, 80));
    post.descriptor[8] = 8'h00;
    post.descriptor[9] = 8'h00;
    dma_post(post);
    halt_posts.push_back(post);
    sync_registers();
    #10000.0;
    post = dma_make(random, 0, dma_area(random, 120), 1'b0, 1'b1);
    post.descriptor[14] = 8'h01;
    dma_post(post);
    halt_posts.push_back(post);
  end
  sync_registers();
  #10000.0;
  checks++;
  if (!halt_posts[0].completion_responded) fail("the malformed descriptor before the halt was not completed");
  if (halt_posts[1].fetched) fail("a descriptor posted after the halt was fetched");
  reg_read(DMA_STATUS, value);
  check(value[1:0] == 2'b10, $sformatf("DMA_STATUS %h after a failure with HALT_ON_ERROR", value));
  reg_read(DMA_FETCH, value);
  check(value == 32'(halt_posts[1].index), $sformatf("DMA_FETCH %0d while halted, expected %0d", value,
                                                     halt_posts[1].index));
  reg_read(16'h0400, value);
  check(value[IRQ_BIT_DMA_HALTED] === 1'b1 && value[IRQ_BIT_DMA_ERROR] === 1'b1, $sformatf(
        "IRQ_STATUS %h after the halt", value));
  reg_write(16'h0400, 32'h0003_8000);
  done_cause = 1'b0;
  error_cause = 1'b0;
  dma_account(done_cause, error_cause);
  reg_write(DMA_CMD, 32'h1);
  sync_registers();
  dma_wait_all(100_000);
  dma_account(done_cause, error_cause);
  dma_check_registers();
  dma_check_causes(1'b1, 1'b1, 1'b1);
  reg_write(DMA_CMD, 32'h1);

  // gate-wait timeout: the frame waits while the transmitters are in reset
  reg_write(DMA_CTRL, 32'h0);
  reg_write(DMA_GATE_TIMEOUT, 32'd5_000);
  reg_write(DMA_CTRL, 32'h1);
  sync_registers();
  u_ring0.u_phy_p.note_tx_reset($realtime);
  u_ring0.u_phy_s.note_tx_reset($realtime);
  u_ring1.u_phy_p.note_tx_reset($realtime);
  u_ring1.u_phy_s.note_tx_reset($realtime);
  gmii_tx_rst_n = 1'b0;
  begin
    bdc_tb_dma_post post;
    post = dma_make(random, 0, dma_area(random, 100));
    post.gate_timeout = 1'b1;
    dma_post(post);
  end
  sync_registers();
  #30000.0;
  gmii_tx_rst_n = 1'b1;
  #3000.0;
  dma_wait_all(50_000);
  done_cause = 1'b0;
  error_cause = 1'b0;
  dma_account(done_cause, error_cause);
  dma_check_registers();
  dma_check_causes(done_cause, error_cause, 1'b0);

  drain_errors();
  compare_errors();
  check(u_memory.errors == 0, $sformatf("%0d protocol errors at the DMA port", u_memory.errors));
endtask

// a core reset while DMA reads and frames are in progress: the manager
// drops every valid at once, keeps nothing open across the reset, answers
// an access in the first cycle after it with reset values, and runs a new
// descriptor ring from scratch
task automatic test_dma_reset();
  longint unsigned last[RINGS];
  int unsigned span[RINGS];
  bdc_model_random random;
  bit done_cause;
  bit error_cause;
  bit cut;
  reset_all();
  random = new(run_seed, 1500);
  build_ring(0, 4, 16);
  build_ring(1, 4, 16);
  dma_hooks_install();
  wait_ready();
  calibrate_time();
  dma_memory_setup(60, 70, 150, 400, 20, 200);
  dma_monitor_on = 1'b1;
  dma_consumer(1);
  dma_setup(4, 1'b0);
  for (int k = 0; k < 12; k++) begin
    bdc_tb_dma_post post;
    post = dma_make(random, 1, dma_area(random, 200 + random.below(900)));
    dma_post(post);
  end
  sync_registers();

  // reset with reads open and no transmitter busy
  cut = 1'b0;
  for (int unsigned i = 0; i < 200_000 && !cut; i++) begin
    @(posedge clk);
    cut = u_memory.ar_open.size() >= 2 && gmii_tx_en === '0;
  end
  check(cut, "no moment with DMA reads open and the transmitters idle");
  #0.3;
  phy_monitors(1'b0);
  rst_n = 1'b0;
  repeat (2) @(posedge clk);
  check(m_axi_arvalid === 1'b0 && m_axi_awvalid === 1'b0 && m_axi_wvalid === 1'b0
        && m_axi_rready === 1'b0 && m_axi_bready === 1'b0, "a DMA valid or ready is high in core reset");
  check(irq === 1'b0, "irq high in core reset");
  #20000.0;
  check(u_memory.reset_cuts > 0, "the core reset cut no DMA transfer");
  rst_n = 1'b1;
  model.reset();
  dma_posts.delete();
  dma_monitor_reset();

  // an access in the first cycle after the reset, then every DMA register
  reg_check(DMA_CTRL);
  for (logic [15:0] address = DMA_CMD; address <= DMA_ERROR_INDEX; address += 4) reg_check(address);
  reg_check(16'h0400);
  sync_registers();
  phy_monitors(1'b1);
  check(m_axi_arvalid === 1'b0 && m_axi_awvalid === 1'b0, "the DMA issues a transfer after reset while disabled");

  // the DMA starts again from an empty ring beside cyclic traffic
  wait_ready();
  calibrate_time();
  dma_memory_setup(60, 70, 20, 120, 4, 40);
  dma_ring(0, 4, 40_000, 200_000);
  dma_setup(3, 1'b0, 32'd100_000);
  start_ring(0);
  ring_used = '{1'b1, 1'b0};
  last = '{10, 0};
  span = '{560, 0};
  fork
    begin
      wait_system(model.rings[0].boundary(1));
      for (int k = 0; k < 7; k++) begin
        bdc_tb_dma_post post;
        post = dma_make(random, 0, dma_area(random, 60 + random.below(600)), k == 3, 1'b1);
        dma_post(post);
      end
      sync_registers();
    end
  join_none
  run_rings(last, span);
  dma_wait_all(200_000);
  summary();
  done_cause = 1'b0;
  error_cause = 1'b0;
  dma_account(done_cause, error_cause);
  dma_check_registers();
  drain_errors();
  compare_errors();
  dma_check_causes(done_cause, error_cause, 1'b0);
  check(dma_launched[0] >= 7, $sformatf("%0d frames sent after the reset, 7 expected", dma_launched[0]));
  check(u_memory.errors == 0, $sformatf("%0d protocol errors at the DMA port", u_memory.errors));
endtask

// table commit at the fastest cycle with fast and slow slots: frames of
// the old bank still in flight and returning after the swap, each checked
// against the bank it was built from, the windows locked while busy, a
// rejected commit that changes nothing, and a commit back
task automatic test_table();
  longint unsigned last[RINGS];
  int unsigned span[RINGS];
  bdc_ref_ring ring;
  logic [31:0] value;
  realtime swap_at;
  int unsigned old_bank;
  int unsigned after_swap;
  reset_all();
  build_ring(0, 32, 8);
  wait_ready();
  calibrate_time();
  ring = model.rings[0];
  set_ring(0, 31_250, 2, 12_000, 300_000);
  ring_write(0, R_TIMEOUT_BROKEN, 32'd450_000);

  // table A
  set_desc(0, 0, CMD_BC_RD, 32'h0008_0000, 32, 0, 0, 0, 2);
  set_desc(0, 1, CMD_LOG_RW, 32'h0001_0000, 96, 0, 256, 16, 256);
  set_desc(0, 2, CMD_LOG_RD, 32'h0001_0000, 32, 0, 0, 300, 256);
  set_desc(0, 3, CMD_LOG_RD, 32'h0001_0040, 8, 0, 0, 600, 64);
  set_slot(0, 0, 0, 0, 1);
  set_slot(0, 1, 8_000, 1, 1);
  set_slot(0, 2, 50_000, 2, 1, CLASS_SLOW);
  set_slot(0, 3, 25_000, 3, 1);
  commit_table(0);
  detection_off(0);
  start_ring(0);
  ring_used = '{1'b1, 1'b0};
  last = '{17, 0};
  span = '{1200, 0};
  fork
    begin
      longint unsigned n0;
      n0 = ring.first_cycle + 4;

      // table B into the shadow, committed early in a slow cycle
      wait_system(ring.swap_point(n0) + 2_000);
      set_desc(0, 0, CMD_BC_RD, 32'h0008_0000, 32, 0, 0, 700, 2);
      set_desc(0, 1, CMD_LOG_RD, 32'h0001_0020, 16, 0, 0, 720, 128);
      set_desc(0, 2, CMD_LOG_RW, 32'h0001_0000, 24, 512, 64, 900, 64);
      set_desc(0, 3, CMD_LOG_WR, 32'h0001_0080, 4, 1024, 32, 1000, 0);
      set_desc(0, 4, CMD_BC_RD, 32'h0008_0000, 32, 0, 0, 1010, 2);
      set_slot(0, 1, 12_000, 1, 1);
      set_slot(0, 2, 20_000, 2, 1, CLASS_SLOW);
      set_slot(0, 3, 27_000, 3, 2);
      ring_write(0, R_TABLE_COMMIT, 32'h1);
      ring_check(0, R_GAP);
      sync_registers();
      reg_read(16'(RING_WINDOW + R_TABLE_STATUS), value);
      check(value[1:0] == 2'b11 && value[3] == 1'b0, $sformatf(
            "RING_TABLE_STATUS %h after a commit while running, BUSY and PENDING expected", value));
      check(value[2] == 1'(ring.active), $sformatf("RING_TABLE_STATUS %h, bank swapped before its slow cycle", value));
      old_bank = ring.active;

      // windows and a second commit refused while busy
      ring_write(0, 16'(int'(R_SLOT_WINDOW) + 8 * 5), 32'd1234);
      ring_check(0, 16'(int'(R_DESC_WINDOW) + 4));
      ring_write(0, R_TABLE_COMMIT, 32'h1);
      sync_registers();

      // the swap at the first build request of the next slow cycle
      wait_system(ring.swap_point(n0 + 1) + 1_000);
      reg_read(16'(RING_WINDOW + R_TABLE_STATUS), value);
      check(value[1] == 1'b1 && value[2] == 1'(old_bank), $sformatf(
            "RING_TABLE_STATUS %h one fast cycle after the commit, PENDING and the old bank expected", value));
      wait_system(ring.swap_point(n0 + 2) + 1_000);
      swap_at = $realtime;
      reg_read(16'(RING_WINDOW + R_TABLE_STATUS), value);
      check(value[2:0] == {1'(1 - old_bank), 2'b01}, $sformatf(
            "RING_TABLE_STATUS %h after the swap, new bank and BUSY expected", value));
      ring_check(0, R_GAP);
      reg_write(16'h0400, 32'h0000_0100);
      sync_registers();

      // busy deadline the old bank's last frame has retired
      value = 32'h1;
      for (int i = 0; i < 400 && value[0]; i++) begin
        #1000.0;
        reg_read(16'(RING_WINDOW + R_TABLE_STATUS), value);
      end
      check(value[0] == 1'b0, "table still busy 400 us after the swap");
      ring.table_copied();
      for (int unsigned s = 0; s < 5; s++) ring_check(0, 16'(int'(R_SLOT_WINDOW) + 8 * s + 4));
      for (int unsigned d = 0; d < 5; d++) ring_check(0, 16'(int'(R_DESC_WINDOW) + 16 * d + 12));
      ring_check(0, R_TABLE_STATUS);
      sync_registers();
      reg_read(16'h0400, value);
      check(value[IRQ_BIT_TABLE] === 1'b1, $sformatf("IRQ_STATUS %h, no TABLE cause when BUSY cleared", value));
      reg_write(16'h0400, 32'h0000_0100);

      // a rejected commit while running: slow offsets out of order
      set_slot(0, 5, 10_000, 4, 1, CLASS_SLOW);
      ring_write(0, R_TABLE_COMMIT, 32'h1);
      ring_check(0, R_GAP);
      sync_registers();
      value = 32'h1;
      for (int i = 0; i < 200 && value[0]; i++) begin
        #500.0;
        reg_read(16'(RING_WINDOW + R_TABLE_STATUS), value);
      end
      check(value[11:0] == {4'(REASON_ORDER), 4'h0, 1'b1, 1'(ring.active), 2'b00}, $sformatf(
            "RING_TABLE_STATUS %h after a commit with slow offsets out of order, REJECTED with ORDER expected",
            value));
      reg_read(16'h0400, value);
      check(value[IRQ_BIT_TABLE] === 1'b1, $sformatf("IRQ_STATUS %h, no TABLE cause for a rejection", value));

      // back to table A, committed late in a slow cycle
      set_slot(0, 5, 0, 0, 0, CLASS_FAST, 1'b0);
      set_desc(0, 0, CMD_BC_RD, 32'h0008_0000, 32, 0, 0, 0, 2);
      set_desc(0, 1, CMD_LOG_RW, 32'h0001_0000, 96, 0, 256, 16, 256);
      set_desc(0, 2, CMD_LOG_RD, 32'h0001_0000, 32, 0, 0, 300, 256);
      set_desc(0, 3, CMD_LOG_RD, 32'h0001_0040, 8, 0, 0, 600, 64);
      set_slot(0, 1, 8_000, 1, 1);
      set_slot(0, 2, 50_000, 2, 1, CLASS_SLOW);
      set_slot(0, 3, 25_000, 3, 1);
      begin
        longint unsigned n;
        n = ring.first_cycle;
        while (ring.swap_point(n) < system_now() + 8_000 || n % 2 == 0) n++;
        wait_system(ring.swap_point(n) + 3_000);
      end
      ring_write(0, R_TABLE_COMMIT, 32'h1);
      sync_registers();
    end
  join_none
  run_rings(last, span);
  summary();

  // old-bank frames launched after the swap, and so returned after it
  after_swap = 0;
  foreach (ring.frames[n]) begin
    foreach (ring.frames[n][i]) begin
      if (ring.frames[n][i].bank == old_bank && ring.frames[n][i].seen && ring.frames[n][i].sfd_at > swap_at)
        after_swap++;
    end
  end
  check(after_swap > 0, "no frame of the old bank was launched after the swap");
  $display("table: %0d frames of the old bank launched after the swap", after_swap);
  drain_errors();
  compare_errors();
  check(cycles_checked[0] >= 6, $sformatf("only %0d cycles checked", cycles_checked[0]));
  report_launch(4.1);
endtask

`BDC_TB_TEST("dma", test_dma())
`BDC_TB_TEST("dma_launch", test_dma_launch())
`BDC_TB_TEST("dma_guard", test_dma_guard())
`BDC_TB_TEST("dma_errors", test_dma_errors())
`BDC_TB_TEST("dma_reset", test_dma_reset())
`BDC_TB_TEST("table", test_table())
