module bdc_dma_entries #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type tag_t = bdc_pkg::bdc_dma_tag_t,
    parameter type retire_t = bdc_pkg::bdc_tag_retire_t,
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned ENTRY_W = 3,
    parameter int unsigned SLOT_COUNT_W = 4
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // descriptor fetched, read and checked
    input  logic                               desc_fire,
    input  logic    [bdc_pkg::DMA_INDEX_W-1:0] fetch_index,
    input  logic    [                    63:0] fetch_address,
    input  logic                               desc_done_valid,
    input  logic    [             ENTRY_W-1:0] desc_done_entry,
    input  logic                               desc_done_error,
    input  logic    [                    63:0] desc_buffer,
    input  logic    [                    10:0] desc_length,
    input  logic    [                     2:0] desc_flags,
    input  logic                               desc_malformed,
    input  logic    [      bdc_pkg::WKC_W-1:0] desc_expected,
    // slot given or frame rejected, frame read into its slot
    input  logic                               assign_reject,
    input  logic                               assign_give,
    input  logic    [             ENTRY_W-1:0] assign_entry,
    input  logic                               frame_done_valid,
    input  logic    [             ENTRY_W-1:0] frame_done_entry,
    input  logic                               frame_done_error,
    // gate
    input  logic    [      bdc_pkg::RINGS-1:0] release_fire,
    input  logic    [      bdc_pkg::RINGS-1:0] expire_fire,
    input  logic    [             ENTRY_W-1:0] queue_head          [   bdc_pkg::RINGS],
    input  tag_t                               release_tag         [   bdc_pkg::RINGS],
    // copies written into their slots
    input  logic    [      bdc_pkg::RINGS-1:0] return_done_valid,
    input  logic    [ bdc_pkg::DMA_SLOT_W-1:0] return_done_slot    [   bdc_pkg::RINGS],
    input  logic    [      bdc_pkg::RINGS-1:0] return_done_port,
    input  logic    [      bdc_pkg::RINGS-1:0] return_done_merge,
    input  logic    [      bdc_pkg::RINGS-1:0] return_done_complete,
    input  logic    [      bdc_pkg::RINGS-1:0] return_done_position,
    input  logic    [     bdc_pkg::NODE_W-1:0] return_done_hop     [   bdc_pkg::RINGS],
    input  logic    [      bdc_pkg::WKC_W-1:0] return_done_sum     [   bdc_pkg::RINGS],
    input  logic    [      bdc_pkg::WKC_W-1:0] return_done_first   [   bdc_pkg::RINGS],
    input  logic    [      bdc_pkg::RINGS-1:0] return_writing,
    input  logic    [ bdc_pkg::DMA_SLOT_W-1:0] return_writing_slot [   bdc_pkg::RINGS],
    // retirements of acyclic tags
    input  logic    [      bdc_pkg::RINGS-1:0] retire_valid,
    // the tag, its generation, and the record's kind, slot, returned copies and mode are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  retire_t                            retire              [   bdc_pkg::RINGS],
    /* verilator lint_on UNUSEDSIGNAL */
    // time stamps
    input  logic    [      bdc_pkg::RINGS-1:0] egress_valid,
    input  logic    [ bdc_pkg::DMA_SLOT_W-1:0] egress_slot         [   bdc_pkg::RINGS],
    input  logic    [      bdc_pkg::RINGS-1:0] egress_copy,
    input  logic    [       bdc_pkg::NS_W-1:0] egress_ns           [   bdc_pkg::RINGS],
    input  logic    [      bdc_pkg::RINGS-1:0] ingress_valid,
    input  logic    [ bdc_pkg::DMA_SLOT_W-1:0] ingress_slot        [   bdc_pkg::RINGS],
    input  logic    [       bdc_pkg::NS_W-1:0] ingress_ns          [   bdc_pkg::RINGS],
    // completion of the head entry
    input  logic    [             ENTRY_W-1:0] head_entry,
    input  logic                               write_back_error,
    input  logic                               write_back_done,
    // entry state
    output logic    [bdc_pkg::DMA_INDEX_W-1:0] index               [          ENTRIES],
    output logic    [                    63:0] address             [          ENTRIES],
    output logic    [             ENTRIES-1:0] desc_done,
    output logic    [                    63:0] buffer              [          ENTRIES],
    output logic    [                    10:0] length              [          ENTRIES],
    output logic    [             ENTRIES-1:0] ring,
    output logic    [             ENTRIES-1:0] is_mailbox,
    output logic    [             ENTRIES-1:0] irq,
    output logic    [                     2:0] result              [          ENTRIES],
    output logic    [                     3:0] detail              [          ENTRIES],
    output logic    [ bdc_pkg::DMA_SLOT_W-1:0] slot                [          ENTRIES],
    output tag_t                               tag                 [          ENTRIES],
    output logic    [     bdc_pkg::COPIES-1:0] copies              [          ENTRIES],
    output logic    [             ENTRIES-1:0] merged,
    output logic    [             ENTRIES-1:0] position,
    output logic    [             ENTRIES-1:0] broken,
    output logic    [     bdc_pkg::NODE_W-1:0] hop                 [          ENTRIES],
    output logic    [      bdc_pkg::WKC_W-1:0] wkc_sum             [          ENTRIES],
    output logic    [      bdc_pkg::WKC_W-1:0] wkc_first           [          ENTRIES],
    output logic    [       bdc_pkg::NS_W-1:0] egress              [          ENTRIES],
    output logic    [       bdc_pkg::NS_W-1:0] ingress             [          ENTRIES],
    // slot state
    output logic    [   Cfg.acyclic_slots-1:0] slot_ring,
    output logic    [   Cfg.acyclic_slots-1:0] slot_waiting,
    output logic    [   Cfg.acyclic_slots-1:0] slot_written,
    output logic    [   Cfg.acyclic_slots-1:0] slot_whole,
    output logic    [             ENTRY_W-1:0] slot_entry          [Cfg.acyclic_slots],
    output logic    [        SLOT_COUNT_W-1:0] ring_slots          [   bdc_pkg::RINGS],
    output logic                               slot_free,
    output logic    [ bdc_pkg::DMA_SLOT_W-1:0] free_slot
);

  import bdc_pkg::*;

  localparam int unsigned Slots = Cfg.acyclic_slots;
  localparam int unsigned Entries = ENTRIES;
  localparam int unsigned EntryWidth = ENTRY_W;
  localparam int unsigned SlotCountWidth = SLOT_COUNT_W;

  localparam logic [2:0] ResultNone = 3'd0;
  localparam logic [2:0] ResultReturned = 3'd1;
  localparam logic [2:0] ResultLost = 3'd2;
  localparam logic [2:0] ResultWkcShort = 3'd3;
  localparam logic [2:0] ResultRejected = 3'd4;
  localparam logic [2:0] ResultError = 3'd5;

  localparam logic [3:0] DetailTooLong = 4'd1;
  localparam logic [3:0] DetailGateTimeout = 4'd2;
  localparam logic [3:0] DetailDescriptorRead = 4'd1;
  localparam logic [3:0] DetailMalformed = 4'd2;
  localparam logic [3:0] DetailBufferRead = 4'd3;
  localparam logic [3:0] DetailBufferWrite = 4'd4;

  // entries, one per descriptor between DMA_HEAD and DMA_FETCH, at index mod 8

  logic [DMA_INDEX_W-1:0] index_q         [Entries];
  logic [           63:0] address_q       [Entries];
  logic [    Entries-1:0] desc_done_q;
  logic [           63:0] buffer_q        [Entries];
  logic [           10:0] length_q        [Entries];
  logic [    Entries-1:0] ring_q;
  logic [    Entries-1:0] mailbox_q;
  logic [    Entries-1:0] irq_q;
  logic [      WKC_W-1:0] expected_q      [Entries];
  logic [            2:0] result_q        [Entries];
  logic [            3:0] detail_q        [Entries];
  logic [    Entries-1:0] has_slot_q;
  logic [ DMA_SLOT_W-1:0] slot_q          [Entries];
  logic [    Entries-1:0] launched_q;
  tag_t                   tag_q           [Entries];
  logic [            1:0] copies_seen_q   [Entries];
  logic [            1:0] copies_due_q    [Entries];
  logic [    Entries-1:0] retired_q;
  logic [    Entries-1:0] merged_q;
  logic [    Entries-1:0] position_q;
  logic [    Entries-1:0] broken_q;
  logic [     COPIES-1:0] copies_q        [Entries];
  logic [     NODE_W-1:0] hop_q           [Entries];
  logic [      WKC_W-1:0] wkc_sum_q       [Entries];
  logic [      WKC_W-1:0] wkc_first_q     [Entries];
  logic [       NS_W-1:0] egress_q        [Entries];
  logic [       NS_W-1:0] ingress_q       [Entries];

  // slots
  logic [      Slots-1:0] slot_busy_q;
  logic [      Slots-1:0] slot_ring_q;
  logic [      Slots-1:0] slot_waiting_q;
  logic [      Slots-1:0] slot_written_q;
  logic [      Slots-1:0] slot_drain_q;
  logic [      Slots-1:0] slot_whole_q;
  logic [ EntryWidth-1:0] slot_entry_q    [  Slots];
  logic [      Slots-1:0] slot_egress_p_q;

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      ring_slots[r] = '0;
      for (int s = 0; s < Slots; s++) begin
        ring_slots[r] += SlotCountWidth'(slot_busy_q[s] && slot_ring_q[s] == 1'(r));
      end
    end
    slot_free = 1'b0;
    free_slot = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (!slot_busy_q[s]) begin
        slot_free = 1'b1;
        free_slot = DMA_SLOT_W'(s);
      end
    end
  end

  // outputs
  assign index = index_q;
  assign address = address_q;
  assign desc_done = desc_done_q;
  assign buffer = buffer_q;
  assign length = length_q;
  assign ring = ring_q;
  assign is_mailbox = mailbox_q;
  assign irq = irq_q;
  assign result = result_q;
  assign detail = detail_q;
  assign slot = slot_q;
  assign tag = tag_q;
  assign copies = copies_q;
  assign merged = merged_q;
  assign position = position_q;
  assign broken = broken_q;
  assign hop = hop_q;
  assign wkc_sum = wkc_sum_q;
  assign wkc_first = wkc_first_q;
  assign egress = egress_q;
  assign ingress = ingress_q;
  assign slot_ring = slot_ring_q;
  assign slot_waiting = slot_waiting_q;
  assign slot_written = slot_written_q;
  assign slot_whole = slot_whole_q;
  assign slot_entry = slot_entry_q;

  // retirements of acyclic tags; one that names no frame of this DMA is dropped
  logic [RINGS-1:0] retire_match;
  logic [EntryWidth-1:0] retire_entry[RINGS];

  for (genvar r = 0; r < RINGS; r++) begin : g_retire
    logic [DMA_SLOT_W-1:0] retire_slot;
    assign retire_slot = DMA_SLOT_W'(retire[r].rec.slot);
    assign retire_entry[r] = slot_entry_q[retire_slot];
    assign retire_match[r] = retire_valid[r] && retire[r].rec.kind == KIND_ACYCLIC &&
        slot_busy_q[retire_slot] && slot_ring_q[retire_slot] == 1'(r) &&
        launched_q[retire_entry[r]] &&
        result_q[retire_entry[r]] == ResultNone && tag_q[retire_entry[r]].tag == retire[r].tag &&
        tag_q[retire_entry[r]].gen == retire[r].gen;
  end

  // entry and slot state

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < Entries; e++) begin
        index_q[e] <= '0;
        address_q[e] <= '0;
        buffer_q[e] <= '0;
        length_q[e] <= '0;
        expected_q[e] <= '0;
        result_q[e] <= ResultNone;
        detail_q[e] <= '0;
        slot_q[e] <= '0;
        tag_q[e] <= '0;
        copies_q[e] <= '0;
        copies_seen_q[e] <= '0;
        copies_due_q[e] <= '0;
        hop_q[e] <= '0;
        wkc_sum_q[e] <= '0;
        wkc_first_q[e] <= '0;
        egress_q[e] <= '0;
        ingress_q[e] <= '0;
      end
      desc_done_q <= '0;
      ring_q <= '0;
      mailbox_q <= '0;
      irq_q <= '0;
      has_slot_q <= '0;
      launched_q <= '0;
      retired_q <= '0;
      merged_q <= '0;
      position_q <= '0;
      broken_q <= '0;
      for (int s = 0; s < Slots; s++) begin
        slot_entry_q[s] <= '0;
      end
      slot_egress_p_q <= '0;
      slot_busy_q <= '0;
      slot_ring_q <= '0;
      slot_waiting_q <= '0;
      slot_written_q <= '0;
      slot_whole_q <= '0;
      slot_drain_q <= '0;
    end else begin
      // fetched
      if (desc_fire) begin
        index_q[fetch_index[EntryWidth-1:0]] <= fetch_index;
        address_q[fetch_index[EntryWidth-1:0]] <= fetch_address;
        desc_done_q[fetch_index[EntryWidth-1:0]] <= 1'b0;
        result_q[fetch_index[EntryWidth-1:0]] <= ResultNone;
        detail_q[fetch_index[EntryWidth-1:0]] <= '0;
        has_slot_q[fetch_index[EntryWidth-1:0]] <= 1'b0;
        launched_q[fetch_index[EntryWidth-1:0]] <= 1'b0;
        copies_seen_q[fetch_index[EntryWidth-1:0]] <= '0;
        copies_due_q[fetch_index[EntryWidth-1:0]] <= '0;
        copies_q[fetch_index[EntryWidth-1:0]] <= '0;
        retired_q[fetch_index[EntryWidth-1:0]] <= 1'b0;
        merged_q[fetch_index[EntryWidth-1:0]] <= 1'b0;
        position_q[fetch_index[EntryWidth-1:0]] <= 1'b0;
        ring_q[fetch_index[EntryWidth-1:0]] <= 1'b0;
        mailbox_q[fetch_index[EntryWidth-1:0]] <= 1'b0;
        irq_q[fetch_index[EntryWidth-1:0]] <= 1'b0;
      end

      if (desc_done_valid) begin
        desc_done_q[desc_done_entry] <= 1'b1;
        if (desc_done_error) begin
          result_q[desc_done_entry] <= ResultError;
          detail_q[desc_done_entry] <= DetailDescriptorRead;
        end else begin
          ring_q[desc_done_entry] <= desc_flags[0];
          mailbox_q[desc_done_entry] <= desc_flags[1];
          irq_q[desc_done_entry] <= desc_flags[2];
          buffer_q[desc_done_entry] <= desc_buffer;
          length_q[desc_done_entry] <= desc_malformed ? 11'd0 : desc_length;
          expected_q[desc_done_entry] <= desc_expected;
          if (desc_malformed) begin
            result_q[desc_done_entry] <= ResultError;
            detail_q[desc_done_entry] <= DetailMalformed;
          end
        end
      end

      // slot given or frame rejected
      if (assign_reject) begin
        result_q[assign_entry] <= ResultRejected;
        detail_q[assign_entry] <= DetailTooLong;
      end
      if (assign_give) begin
        has_slot_q[assign_entry] <= 1'b1;
        slot_q[assign_entry] <= free_slot;
        slot_busy_q[free_slot] <= 1'b1;
        slot_ring_q[free_slot] <= ring_q[assign_entry];
        slot_entry_q[free_slot] <= assign_entry;
      end

      if (frame_done_valid && frame_done_error) begin
        result_q[frame_done_entry] <= ResultError;
        detail_q[frame_done_entry] <= DetailBufferRead;
        slot_busy_q[slot_q[frame_done_entry]] <= 1'b0;
      end

      // gate
      for (int r = 0; r < RINGS; r++) begin
        if (release_fire[r]) begin
          launched_q[queue_head[r]] <= 1'b1;
          tag_q[queue_head[r]] <= release_tag[r];
          slot_waiting_q[slot_q[queue_head[r]]] <= 1'b1;
          slot_written_q[slot_q[queue_head[r]]] <= 1'b0;
          slot_whole_q[slot_q[queue_head[r]]] <= 1'b0;
        end
        if (expire_fire[r]) begin
          result_q[queue_head[r]] <= ResultRejected;
          detail_q[queue_head[r]] <= DetailGateTimeout;
          slot_busy_q[slot_q[queue_head[r]]] <= 1'b0;
        end
      end

      // returns and retirements
      for (int r = 0; r < RINGS; r++) begin
        if (return_done_valid[r] && slot_drain_q[return_done_slot[r]]) begin
          slot_drain_q[return_done_slot[r]] <= 1'b0;
          slot_busy_q[return_done_slot[r]]  <= 1'b0;
        end
        if (return_done_valid[r] && !slot_drain_q[return_done_slot[r]]) begin
          logic [EntryWidth-1:0] e;
          logic [      NODE_W:0] hop_sum;
          e = slot_entry_q[return_done_slot[r]];
          hop_sum = {1'b0, hop_q[e]} + {1'b0, return_done_hop[r]};
          copies_seen_q[e] <= copies_seen_q[e] + 2'd1;
          copies_q[e] <= copies_q[e] | (COPIES'(1) << return_done_port[r]);
          slot_written_q[return_done_slot[r]] <= 1'b1;
          slot_whole_q[return_done_slot[r]] <= return_done_complete[r];
          // a second partial copy adds to the first, any other copy replaces it
          if (return_done_merge[r]) begin
            hop_q[e] <= hop_sum[NODE_W] ? '1 : hop_sum[NODE_W-1:0];
            wkc_sum_q[e] <= wkc_sum_q[e] + return_done_sum[r];
            wkc_first_q[e] <= wkc_first_q[e] + return_done_first[r];
            merged_q[e] <= 1'b1;
            position_q[e] <= return_done_position[r];
          end else begin
            hop_q[e] <= return_done_hop[r];
            wkc_sum_q[e] <= return_done_sum[r];
            wkc_first_q[e] <= return_done_first[r];
            merged_q[e] <= 1'b0;
            position_q[e] <= 1'b0;
          end
        end
        if (retire_match[r]) begin
          retired_q[retire_entry[r]] <= 1'b1;
          broken_q[retire_entry[r]] <= retire[r].rec.broken;
          copies_due_q[retire_entry[r]] <= 2'(retire[r].rec.returned[0]) +
              2'(retire[r].rec.returned[1]);
          // A copy still being written keeps its slot until its last line is
          // in, so that no later frame of the slot is overwritten.
          if (retire[r].lost || retire[r].rec.returned == '0) begin
            result_q[retire_entry[r]] <= ResultLost;
            copies_q[retire_entry[r]] <= '0;
            slot_waiting_q[slot_q[retire_entry[r]]] <= 1'b0;
            if (return_writing[r] && return_writing_slot[r] == slot_q[retire_entry[r]]) begin
              slot_drain_q[slot_q[retire_entry[r]]] <= 1'b1;
            end else begin
              slot_busy_q[slot_q[retire_entry[r]]] <= 1'b0;
            end
          end
        end
      end

      for (int e = 0; e < Entries; e++) begin
        // the frame has retired and every copy it names has been written
        if (retired_q[e] && copies_seen_q[e] >= copies_due_q[e] && result_q[e] == ResultNone) begin
          result_q[e] <= (expected_q[e] != '0 && wkc_sum_q[e] < expected_q[e]) ?
              ResultWkcShort : ResultReturned;
          slot_waiting_q[slot_q[e]] <= 1'b0;
        end
      end

      // time stamps; the P copy's launch wins over the S copy's
      for (int r = 0; r < RINGS; r++) begin
        if (release_fire[r]) begin
          slot_egress_p_q[slot_q[queue_head[r]]] <= 1'b0;
          egress_q[queue_head[r]] <= '0;
          ingress_q[queue_head[r]] <= '0;
        end
        if (egress_valid[r] && (!egress_copy[r] || !slot_egress_p_q[egress_slot[r]])) begin
          slot_egress_p_q[egress_slot[r]] <= !egress_copy[r];
          egress_q[slot_entry_q[egress_slot[r]]] <= egress_ns[r];
        end
        if (ingress_valid[r]) begin
          ingress_q[slot_entry_q[ingress_slot[r]]] <= ingress_ns[r];
        end
      end

      // write-back over
      if (write_back_error) begin
        result_q[head_entry] <= ResultError;
        detail_q[head_entry] <= DetailBufferWrite;
      end
      if (write_back_done) begin
        slot_busy_q[slot_q[head_entry]] <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ring_slots[0]) <= DMA_SLOTS_PER_RING &&
                   32'(ring_slots[1]) <= DMA_SLOTS_PER_RING)
  else $error("bdc_dma_entries: a ring holds more than six slots");

  assert property (@(posedge clk) disable iff (!rst_n) assign_give |-> !slot_busy_q[free_slot])
  else $error("bdc_dma_entries: slot given twice");

  assert property (@(posedge clk) disable iff (!rst_n) (slot_drain_q & ~slot_busy_q) == '0)
  else $error("bdc_dma_entries: slot drained while free");

  for (genvar r = 0; r < RINGS; r++) begin : g_copy_check
    assert property (@(posedge clk) disable iff (!rst_n) return_writing[r] |->
                     slot_busy_q[return_writing_slot[r]])
    else $error("bdc_dma_entries: copy written into a free slot");

    assert property (@(posedge clk) disable iff (!rst_n) return_done_valid[r] &&
                     !slot_drain_q[return_done_slot[r]] |->
                     result_q[slot_entry_q[return_done_slot[r]]] == ResultNone)
    else $error("bdc_dma_entries: copy done for a frame with a result");

    assert property (@(posedge clk) disable iff (!rst_n) release_fire[r] |->
                     has_slot_q[queue_head[r]] && !launched_q[queue_head[r]])
    else $error("bdc_dma_entries: ring %0d released a frame without a slot", r);
  end
`endif

endmodule
