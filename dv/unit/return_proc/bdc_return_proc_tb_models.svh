// Behavioural tag tracker, frame table and input image, written from
// "Interface" and the contract in "Receive path".

// frame table, bank 0 only, one cycle after each accepted read

bdc_slot_t slot_table[SlotsUsed];
bdc_desc_t desc_table[SlotsUsed * DescPerSlot];

always @(posedge clk) begin
  table_data_valid <= rst_n && table_read_valid && table_read_ready;
  table_data <= '0;
  if (table_read_valid && table_read_ready) begin
    if (table_read.bank != 1'b0) fail("table read of bank 1");
    if (table_read.kind == TABLE_SLOT) begin
      if (table_read.index >= SlotsUsed) fail($sformatf("slot %0d read", table_read.index));
      else table_data.slot <= slot_table[table_read.index];
    end else begin
      if (table_read.index >= SlotsUsed * DescPerSlot) fail("descriptor out of range read");
      else table_data.desc <= desc_table[table_read.index];
    end
  end
  table_read_ready <= random_below(model_state, 4) != 0;
end

// input image back bank and status words

byte unsigned image_mem[ImageBytes];
logic [31:0] status_mem[SlotsUsed];
logic [LINE_W-1:0] read_queue[$];
int read_delay[$];
int status_writes;

always @(posedge clk) begin
  if (!rst_n) begin
    image_rsp_valid <= 1'b0;
    read_queue.delete();
    read_delay.delete();
  end else begin
    image_rsp_valid <= 1'b0;
    foreach (read_delay[i]) if (read_delay[i] > 0) read_delay[i]--;
    if (read_queue.size() > 0 && read_delay[0] == 0) begin
      image_rsp_valid <= 1'b1;
      image_rsp.rdata <= read_queue.pop_front();
      void'(read_delay.pop_front());
    end
    if (image_req_valid && image_req_ready) begin
      if (image_req.write) begin
        for (int i = 0; i < LINE_BYTES; i++) begin
          if (image_req.strobe[i]) image_mem[image_req.line*LINE_BYTES+i] = image_req.wdata[8*i+:8];
        end
      end else begin
        logic [LINE_W-1:0] line;
        for (int i = 0; i < LINE_BYTES; i++) line[8*i+:8] = image_mem[image_req.line*LINE_BYTES+i];
        read_queue.push_back(line);
        read_delay.push_back(random_below(model_state, 4));
      end
    end
    if (status_valid && status_ready) begin
      if (status_slot >= SlotsUsed) fail($sformatf("status of slot %0d", status_slot));
      else status_mem[status_slot] = status;
      status_writes++;
    end
  end
  image_req_ready <= random_below(model_state, 3) != 0;
  status_ready <= random_below(model_state, 3) != 0;
end

// a request not taken is held unchanged until it is

logic image_req_waiting;
bdc_image_req_t image_req_waited;

always @(posedge clk) begin
  if (!rst_n) begin
    image_req_waiting <= 1'b0;
  end else begin
    if (image_req_waiting && !(image_req_valid && image_req == image_req_waited)) begin
      fail($sformatf("image request of line %0d changed before it was taken",
                     image_req_waited.line));
    end
    image_req_waiting <= image_req_valid && !image_req_ready;
    image_req_waited  <= image_req;
  end
end

// tag tracker

typedef struct {
  bit           live;
  bit [3:0]     gen;
  bdc_tag_rec_t rec;
  bit           owned;
  bit           deadline_due;
  int           frame;
} tag_state_t;

tag_state_t tags[TagCount];
int free_tags[$];
int owned_order[$];
bdc_tag_lookup_rsp_t lookup_queue[$];
int lookup_delay[$];
bdc_tag_retire_t retire_queue[$];
int outstanding[longint];
bit closed[longint];
int update_order[int][$];
// updates that returned nothing, per frame
int update_empty[int];
// tags with a copy back on its launch port and partial, which is looked up whatever its cycle
bit home_tag[int];

function automatic void tracker_reset();
  foreach (tags[t]) begin
    tags[t].live = 0;
    tags[t].owned = 0;
    tags[t].deadline_due = 0;
  end
  free_tags.delete();
  for (int t = 0; t < TagCount; t++) free_tags.push_back(t);
  owned_order.delete();
  lookup_queue.delete();
  lookup_delay.delete();
  retire_queue.delete();
  outstanding.delete();
  closed.delete();
endfunction

function automatic int tracker_allocate(int slot, longint cycle, bit [1:0] expected, bit broken,
                                        int frame);
  int t;
  t = free_tags.pop_front();
  tags[t].live = 1;
  tags[t].gen = tags[t].gen + 1;
  tags[t].rec = '0;
  tags[t].rec.kind = KIND_CYCLIC;
  tags[t].rec.slot = SLOT_W'(slot);
  tags[t].rec.cycle = CYCLE_W'(cycle);
  tags[t].rec.expected = expected;
  tags[t].rec.broken = broken;
  tags[t].owned = 0;
  tags[t].deadline_due = 0;
  tags[t].frame = frame;
  if (!outstanding.exists(cycle)) outstanding[cycle] = 0;
  outstanding[cycle]++;
  update_order[frame] = {};
  if (expected == '0) tracker_retire(t, 1'b1);
  return t;
endfunction

// a DC engine frame, which no cycle counts and whose retirement stays here
function automatic int tracker_allocate_dc();
  int t;
  t = free_tags.pop_front();
  tags[t].live = 1;
  tags[t].gen = tags[t].gen + 1;
  tags[t].rec = '0;
  tags[t].rec.kind = KIND_DC;
  tags[t].rec.expected = 2'b01;
  tags[t].owned = 0;
  tags[t].deadline_due = 0;
  tags[t].frame = -1;
  return t;
endfunction

function automatic void tracker_retire(int t, bit lost);
  bdc_tag_retire_t entry;
  if (tags[t].rec.kind == KIND_DC) begin
    dc_retired++;
    tags[t].live = 0;
    free_tags.push_back(t);
    return;
  end
  entry.tag  = TAG_W'(t);
  entry.gen  = tags[t].gen;
  entry.lost = lost;
  entry.rec  = tags[t].rec;
  retire_queue.push_back(entry);
  outstanding[tags[t].rec.cycle]--;
  frame_retired(tags[t].frame, lost);
  tags[t].live = 0;
  free_tags.push_back(t);
endfunction

// a deadline never retires a tag between its lookup and its update
function automatic void tracker_deadline(int t);
  if (!tags[t].live) return;
  if (tags[t].owned) tags[t].deadline_due = 1;
  else tracker_retire(t, 1'b1);
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    lookup_rsp_valid <= 1'b0;
  end else begin
    lookup_rsp_valid <= 1'b0;
    foreach (lookup_delay[i]) if (lookup_delay[i] > 0) lookup_delay[i]--;
    if (lookup_queue.size() > 0 && lookup_delay[0] == 0) begin
      lookup_rsp_valid <= 1'b1;
      lookup_rsp <= lookup_queue.pop_front();
      void'(lookup_delay.pop_front());
    end

    if (lookup_valid && lookup_ready) begin
      bdc_tag_lookup_rsp_t response;
      int t;
      t = lookup.tag;
      foreach (owned_order[i]) begin
        if (owned_order[i] == t) fail($sformatf("lookup of tag %0d before its last update", t));
      end
      response = '0;
      response.live = tags[t].live;
      response.valid = tags[t].live && tags[t].gen == lookup.gen;
      if (tags[t].live) response.rec = tags[t].rec;
      if (tags[t].live && tags[t].rec.kind == KIND_CYCLIC && tags[t].rec.cycle != CYCLE_W'(fill) &&
        response.valid && !home_tag.exists(t)) begin
        fail($sformatf(
             "lookup of tag %0d of cycle %0d while filling %0d", t, tags[t].rec.cycle, fill));
      end
      tags[t].owned = tags[t].live;
      owned_order.push_back(t);
      lookup_queue.push_back(response);
      lookup_delay.push_back(random_below(model_state, 3));
      lookups++;
    end

    if (update_valid && update_ready) begin
      int t;
      t = update.tag;
      if (owned_order.size() == 0 || owned_order[0] != t) begin
        fail($sformatf("update of tag %0d out of lookup order", t));
      end else begin
        void'(owned_order.pop_front());
      end
      tags[t].owned = 0;
      // a caught copy is handed to forwarding, and its frame stays in flight
      if (update.forwarded) begin
        if (!tags[t].live || tags[t].gen != update.gen || tags[t].frame < 0 ||
            !frames[tags[t].frame].caught || update.returned != '0) begin
          fail($sformatf("tag %0d handed to forwarding", t));
        end else begin
          tags[t].rec.forwarded = 1'b1;
        end
      end
      if (update.returned == '0 && tags[t].live && tags[t].frame >= 0) begin
        update_empty[tags[t].frame] = update_empty.exists(tags[t].frame) ?
            update_empty[tags[t].frame] + 1 : 1;
      end
      if (update.returned != '0) begin
        if (!tags[t].live || tags[t].gen != update.gen) begin
          fail($sformatf("update accepts a copy of tag %0d that is not in flight", t));
        end else begin
          if (tags[t].frame >= 0) update_order[tags[t].frame].push_back(update.returned[1]);
          tags[t].rec.returned |= update.returned;
          if (update.complete || tags[t].rec.returned == tags[t].rec.expected) begin
            tracker_retire(t, 1'b0);
          end
        end
      end
      if (tags[t].live && tags[t].deadline_due) tracker_retire(t, 1'b1);
    end
  end
  lookup_ready <= random_below(model_state, 3) != 0;
  update_ready <= random_below(model_state, 3) != 0;
end

// retirements, one at a time in the order they happened
always @(posedge clk) begin
  if (!rst_n) begin
    retire_valid <= 1'b0;
  end else begin
    if (retire_valid && retire_ready) void'(retire_queue.pop_front());
    retire_valid <= retire_queue.size() > 0;
    retire <= retire_queue.size() > 0 ? retire_queue[0] : '0;
  end
end
