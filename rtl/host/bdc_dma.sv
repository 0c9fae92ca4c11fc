module bdc_dma #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type ring_ctrl_t = bdc_pkg::bdc_ring_ctrl_t,
    parameter type ctrl_t = bdc_pkg::bdc_dma_ctrl_t,
    parameter type status_t = bdc_pkg::bdc_dma_status_t,
    parameter type frame_t = bdc_pkg::bdc_dma_frame_t,
    parameter type tag_t = bdc_pkg::bdc_dma_tag_t,
    parameter type slot_read_t = bdc_pkg::bdc_dma_slot_read_t,
    parameter type word_t = bdc_pkg::bdc_word_t,
    parameter type retire_t = bdc_pkg::bdc_tag_retire_t,
    parameter type error_t = bdc_pkg::bdc_error_t,
    parameter type map_t = bdc_pkg::bdc_time_map_t,
    parameter type report_t = bdc_pkg::bdc_launch_report_t,
    parameter type return_info_t = bdc_pkg::bdc_dc_return_t
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    // the gate wait needs only the low bits of the time
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [    bdc_pkg::NS_W-1:0] now_ns,
    /* verilator lint_on UNUSEDSIGNAL */
    // registers
    input  ctrl_t                                  ctrl,
    output status_t                                status,
    // rings
    input  ring_ctrl_t                             ring_ctrl         [bdc_pkg::RINGS],
    input  logic           [   bdc_pkg::RINGS-1:0] ring_running,
    input  logic           [                 31:0] ring_gap_ns       [bdc_pkg::RINGS],
    // time maps and port latencies, for the time stamps
    input  map_t                                   tx_map,
    input  map_t                                   rx_map            [bdc_pkg::PORTS],
    input  logic           [                 23:0] tx_latency        [bdc_pkg::PORTS],
    input  logic           [                 23:0] rx_latency        [bdc_pkg::PORTS],
    // launch reports of the muxes, port 2r + c
    input  logic           [   bdc_pkg::PORTS-1:0] launch_valid,
    input  report_t                                launch            [bdc_pkg::PORTS],
    // frame at the head of each ring's queue, taken at its release
    output logic           [   bdc_pkg::RINGS-1:0] frame_valid,
    input  logic           [   bdc_pkg::RINGS-1:0] frame_ready,
    output frame_t                                 frame             [bdc_pkg::RINGS],
    input  tag_t                                   release_tag       [bdc_pkg::RINGS],
    // slot words for the transmit muxes, port 2r + c
    input  logic           [   bdc_pkg::PORTS-1:0] read_valid,
    output logic           [   bdc_pkg::PORTS-1:0] read_ready,
    input  slot_read_t                             read              [bdc_pkg::PORTS],
    output logic           [   bdc_pkg::PORTS-1:0] data_valid,
    output word_t                                  data              [bdc_pkg::PORTS],
    // returned copies and retirements of acyclic tags
    input  logic           [   bdc_pkg::RINGS-1:0] return_valid,
    output logic           [   bdc_pkg::RINGS-1:0] return_ready,
    input  word_t                                  return_word       [bdc_pkg::RINGS],
    input  logic           [  bdc_pkg::TAG_W-1:0]  return_tag        [bdc_pkg::RINGS],
    // the copy's arrival port and SFD count are the only fields used
    /* verilator lint_off UNUSEDSIGNAL */
    input  return_info_t                           return_info       [bdc_pkg::RINGS],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [   bdc_pkg::RINGS-1:0] retire_valid,
    output logic           [   bdc_pkg::RINGS-1:0] retire_ready,
    input  retire_t                                retire            [bdc_pkg::RINGS],
    // error log
    output logic                                   error_valid,
    output error_t                                 error_record,
    // AXI4 manager
    output logic           [                  3:0] m_axi_awid,
    output logic           [                 63:0] m_axi_awaddr,
    output logic           [                  7:0] m_axi_awlen,
    output logic           [                  2:0] m_axi_awsize,
    output logic           [                  1:0] m_axi_awburst,
    output logic                                   m_axi_awlock,
    output logic           [                  3:0] m_axi_awcache,
    output logic           [                  2:0] m_axi_awprot,
    output logic                                   m_axi_awvalid,
    input  logic                                   m_axi_awready,
    output logic           [                127:0] m_axi_wdata,
    output logic           [                 15:0] m_axi_wstrb,
    output logic                                   m_axi_wlast,
    output logic                                   m_axi_wvalid,
    input  logic                                   m_axi_wready,
    // the DMA uses ID 0 alone
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [                  3:0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [                  1:0] m_axi_bresp,
    input  logic                                   m_axi_bvalid,
    output logic                                   m_axi_bready,
    output logic           [                  3:0] m_axi_arid,
    output logic           [                 63:0] m_axi_araddr,
    output logic           [                  7:0] m_axi_arlen,
    output logic           [                  2:0] m_axi_arsize,
    output logic           [                  1:0] m_axi_arburst,
    output logic                                   m_axi_arlock,
    output logic           [                  3:0] m_axi_arcache,
    output logic           [                  2:0] m_axi_arprot,
    output logic                                   m_axi_arvalid,
    input  logic                                   m_axi_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [                  3:0] m_axi_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [                127:0] m_axi_rdata,
    input  logic           [                  1:0] m_axi_rresp,
    input  logic                                   m_axi_rlast,
    input  logic                                   m_axi_rvalid,
    output logic                                   m_axi_rready
);

  import bdc_pkg::*;

  localparam int unsigned Slots = Cfg.acyclic_slots;
  localparam int unsigned SlotLines = Cfg.acyclic_slot_bytes / LINE_BYTES;
  localparam int unsigned LineAddressWidth = $clog2(Slots * SlotLines);
  localparam int unsigned Entries = 8;
  localparam int unsigned EntryWidth = 3;
  localparam int unsigned SlotCountWidth = 4;
  localparam int unsigned MaxLength = 1492;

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

  // fixed request fields of the manager
  assign m_axi_awid = '0;
  assign m_axi_awsize = 3'd4;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b010;
  assign m_axi_arid = '0;
  assign m_axi_arsize = 3'd4;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'b010;

  // entries, one per descriptor between DMA_HEAD and DMA_FETCH, at index mod 8

  logic [     DMA_INDEX_W-1:0] index_q         [Entries];
  logic [                63:0] address_q       [Entries];
  logic [        Entries-1:0]  desc_done_q;
  logic [                63:0] buffer_q        [Entries];
  logic [                10:0] length_q        [Entries];
  logic [        Entries-1:0]  ring_q;
  logic [        Entries-1:0]  mailbox_q;
  logic [        Entries-1:0]  irq_q;
  logic [         WKC_W-1:0]   expected_q      [Entries];
  logic [                 2:0] result_q        [Entries];
  logic [                 3:0] detail_q        [Entries];
  logic [        Entries-1:0]  has_slot_q;
  logic [      DMA_SLOT_W-1:0] slot_q          [Entries];
  logic [        Entries-1:0]  launched_q;
  tag_t                        tag_q           [Entries];
  logic [                 1:0] copies_seen_q   [Entries];
  logic [                 1:0] copies_due_q    [Entries];
  logic [        Entries-1:0]  retired_q;
  logic [        Entries-1:0]  merged_q;
  logic [        Entries-1:0]  position_q;
  logic [        Entries-1:0]  broken_q;
  logic [        COPIES-1:0]   copies_q        [Entries];
  logic [        NODE_W-1:0]   hop_q           [Entries];
  logic [         WKC_W-1:0]   wkc_sum_q       [Entries];
  logic [         WKC_W-1:0]   wkc_first_q     [Entries];
  logic [          NS_W-1:0]   egress_q        [Entries];
  logic [          NS_W-1:0]   ingress_q       [Entries];

  // slots
  logic [          Slots-1:0]  slot_busy_q;
  logic [          Slots-1:0]  slot_ring_q;
  logic [          Slots-1:0]  slot_waiting_q;
  logic [          Slots-1:0]  slot_written_q;
  logic [          Slots-1:0]  slot_drain_q;
  logic [          Slots-1:0]  slot_whole_q;
  logic [     EntryWidth-1:0]  slot_entry_q    [Slots];
  logic [          Slots-1:0]  slot_egress_p_q;
  logic [ SlotCountWidth-1:0]  ring_slots      [RINGS];
  logic                        slot_free;
  logic [      DMA_SLOT_W-1:0] free_slot;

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

  // ring pointers

  logic [DMA_INDEX_W-1:0] mask_q;
  logic [DMA_INDEX_W-1:0] head_q;
  logic [DMA_INDEX_W-1:0] fetch_q;
  logic [DMA_INDEX_W-1:0] assign_q;
  logic [            3:0] used_q;
  logic                   halted_q;

  // descriptor fetch

  // The entry address is recomputed from DMA_BASE and DMA_FETCH over two
  // cycles, so a fetch waits two cycles after the one before it.
  logic [32:0] fetch_low_q;
  logic [63:0] fetch_address_q;
  logic [ 1:0] settle_q;
  logic        desc_valid;
  logic        desc_ready;
  logic        desc_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_low_q <= '0;
      fetch_address_q <= '0;
    end else begin
      fetch_low_q <= 33'(ctrl.base[31:0]) + 33'({fetch_q, 6'b000000});
      fetch_address_q <= {ctrl.base[63:32] + 32'(fetch_low_q[32]), fetch_low_q[31:0]};
    end
  end

  assign desc_valid = ctrl.enable && !halted_q && fetch_q != ctrl.tail && used_q != 4'(Entries) &&
      settle_q == '0 && !ctrl.reset_ring;
  assign desc_fire = desc_valid && desc_ready;

  // read engine

  logic                     frame_read_valid;
  logic                     frame_read_ready;
  logic [   EntryWidth-1:0] frame_read_entry;
  logic                     desc_done_valid;
  logic [   EntryWidth-1:0] desc_done_entry;
  logic                     desc_done_error;
  logic [            127:0] desc_done_data;
  logic                     frame_done_valid;
  logic [   EntryWidth-1:0] frame_done_entry;
  logic                     frame_done_error;
  logic                     fetch_line_valid;
  logic                     fetch_line_ready;
  logic [LineAddressWidth-1:0] fetch_line_address;
  logic [            127:0] fetch_line_data;
  logic [              3:0] reads;

  bdc_dma_read #(
      .OUTSTANDING(Cfg.dma_outstanding),
      .ENTRY_W    (EntryWidth),
      .LINE_ADDR_W(LineAddressWidth)
  ) u_read (
      .clk             (clk),
      .rst_n           (rst_n),
      .desc_valid      (desc_valid),
      .desc_ready      (desc_ready),
      .desc_address    (fetch_address_q),
      .desc_entry      (fetch_q[EntryWidth-1:0]),
      .frame_valid     (frame_read_valid),
      .frame_ready     (frame_read_ready),
      .frame_address   (buffer_q[frame_read_entry]),
      .frame_bytes     (length_q[frame_read_entry]),
      .frame_entry     (frame_read_entry),
      .frame_slot      (free_slot),
      .desc_done_valid (desc_done_valid),
      .desc_done_entry (desc_done_entry),
      .desc_done_error (desc_done_error),
      .desc_done_data  (desc_done_data),
      .frame_done_valid(frame_done_valid),
      .frame_done_entry(frame_done_entry),
      .frame_done_error(frame_done_error),
      .line_valid      (fetch_line_valid),
      .line_ready      (fetch_line_ready),
      .line_address    (fetch_line_address),
      .line_data       (fetch_line_data),
      .reads           (reads),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready)
  );

  // descriptor check
  logic [63:0] desc_buffer;
  logic [15:0] desc_length;
  logic [ 7:0] desc_flags;
  logic        desc_malformed;

  assign desc_buffer = desc_done_data[63:0];
  assign desc_length = desc_done_data[79:64];
  assign desc_flags = desc_done_data[87:80];
  assign desc_malformed = desc_length == '0 || desc_length > 16'(MaxLength) ||
      desc_buffer[3:0] != '0 || desc_flags[7:3] != '0 || desc_done_data[95:88] != '0 ||
      desc_done_data[127:112] != '0;

  // slots in index order; a descriptor is checked against its ring's gap
  // first, then waits for a slot

  typedef enum logic [1:0] {
    ASSIGN_IDLE,
    ASSIGN_CHECK,
    ASSIGN_DECIDE
  } assign_e;

  assign_e                assign_state_q;
  logic [           32:0] need_q;
  logic [           32:0] gap_q;
  logic                   running_q;
  logic [ EntryWidth-1:0] assign_entry;
  logic [           10:0] frame_bytes;
  logic [           10:0] padded_bytes;
  logic [           13:0] wire_ns;
  logic                   assign_advance;
  logic                   assign_reject;
  logic                   assign_give;

  assign assign_entry = assign_q[EntryWidth-1:0];
  assign frame_bytes = 11'd22 + length_q[assign_entry];
  assign padded_bytes = (frame_bytes < 11'(MIN_FRAME_BYTES)) ? 11'(MIN_FRAME_BYTES) : frame_bytes;
  assign wire_ns = {padded_bytes + 11'(PREAMBLE_BYTES + FCS_BYTES + IFG_BYTES), 3'b000};

  assign assign_reject = assign_state_q == ASSIGN_DECIDE && result_q[assign_entry] == ResultNone &&
      running_q && need_q > gap_q;
  assign assign_give = assign_state_q == ASSIGN_DECIDE && result_q[assign_entry] == ResultNone &&
      !assign_reject && slot_free &&
      32'(ring_slots[ring_q[assign_entry]]) < DMA_SLOTS_PER_RING && frame_read_ready;
  assign assign_advance = assign_state_q == ASSIGN_DECIDE &&
      (result_q[assign_entry] != ResultNone || assign_reject || assign_give);
  assign frame_read_valid = assign_give;
  assign frame_read_entry = assign_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assign_state_q <= ASSIGN_IDLE;
      need_q <= '0;
      gap_q <= '0;
      running_q <= 1'b0;
    end else begin
      case (assign_state_q)
        ASSIGN_IDLE: begin
          if (assign_q != fetch_q && desc_done_q[assign_entry] && !ctrl.reset_ring) begin
            assign_state_q <= ASSIGN_CHECK;
          end
        end
        ASSIGN_CHECK: begin
          need_q <= 33'(wire_ns) + 33'(ring_ctrl[ring_q[assign_entry]].guard_ns);
          gap_q <= 33'(ring_gap_ns[ring_q[assign_entry]]);
          running_q <= ring_running[ring_q[assign_entry]];
          assign_state_q <= ASSIGN_DECIDE;
        end
        default: begin
          assign_state_q <= assign_advance ? ASSIGN_IDLE : ASSIGN_CHECK;
        end
      endcase
    end
  end

  // gate queue of each ring, in index order

  logic [RINGS-1:0] queue_push;
  // fill levels unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(Entries+1)-1:0] queue_count [RINGS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RINGS-1:0] queue_in_ready;
  logic [RINGS-1:0] queue_valid;
  logic [RINGS-1:0] queue_pop;
  logic [EntryWidth-1:0] queue_head [RINGS];
  logic [RINGS-1:0] present;
  logic [RINGS-1:0] release_fire;
  logic [RINGS-1:0] expire_q;
  logic [RINGS-1:0] expire_fire;
  logic [RINGS-1:0] mailbox_busy_q;
  logic [EntryWidth-1:0] mailbox_entry_q [RINGS];
  logic [31:0] elapsed_q [RINGS];
  logic [ 7:0] now_low_q;
  logic [ 7:0] now_step;

  assign now_step = now_ns[7:0] - now_low_q;

  for (genvar r = 0; r < RINGS; r++) begin : g_gate
    assign queue_push[r] = frame_done_valid && !frame_done_error &&
        ring_q[frame_done_entry] == 1'(r);

    bdc_fifo #(
        .data_t(logic [EntryWidth-1:0]),
        .DEPTH (Entries)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (queue_push[r]),
        .in_ready (queue_in_ready[r]),
        .in_data  (frame_done_entry),
        .out_valid(queue_valid[r]),
        .out_ready(queue_pop[r]),
        .out_data (queue_head[r]),
        .count    (queue_count[r])
    );

    // A mailbox frame waits for the one before it of its ring. The offer is
    // registered, so it falls for a cycle after each release or timeout
    // while the next head comes up.
    logic   present_next;
    frame_t frame_next;

    assign present_next = queue_valid[r] && !expire_q[r] && !queue_pop[r] &&
        !(mailbox_q[queue_head[r]] && mailbox_busy_q[r]);
    assign present[r] = frame_valid[r];
    assign release_fire[r] = frame_valid[r] && frame_ready[r];
    assign expire_fire[r] = expire_q[r] && frame_valid[r] && !release_fire[r];
    assign queue_pop[r] = release_fire[r] || expire_fire[r];

    always_comb begin
      frame_next = '0;
      frame_next.slot = slot_q[queue_head[r]];
      frame_next.bytes = LEN_W'(length_q[queue_head[r]]) + LEN_W'(DG_AREA_OFFSET);
      frame_next.index = index_q[queue_head[r]];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        frame_valid[r] <= 1'b0;
        frame[r] <= '0;
      end else begin
        frame_valid[r] <= present_next;
        frame[r] <= frame_next;
      end
    end

    // wait at the gate, in ns of system time, saturating
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        elapsed_q[r] <= '0;
        expire_q[r] <= 1'b0;
      end else begin
        expire_q[r] <= 1'b0;
        if (!present[r] || release_fire[r]) begin
          elapsed_q[r] <= '0;
        end else begin
          if (elapsed_q[r] > 32'hFFFF_FF00) begin
            elapsed_q[r] <= '1;
          end else begin
            elapsed_q[r] <= elapsed_q[r] + 32'(now_step);
          end
          expire_q[r] <= ctrl.gate_timeout_ns != '0 && elapsed_q[r] > ctrl.gate_timeout_ns &&
              !expire_q[r];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_low_q <= '0;
    end else begin
      now_low_q <= now_ns[7:0];
    end
  end

  // returns

  logic [       RINGS-1:0] return_line_valid;
  logic [       RINGS-1:0] return_line_ready;
  logic [       RINGS-1:0] return_line_write;
  logic [LineAddressWidth-1:0] return_line_address[RINGS];
  logic [             127:0] return_line_data   [RINGS];
  logic [       RINGS-1:0] return_rdata_valid;
  logic [             127:0] return_rdata;
  logic [       RINGS-1:0] return_done_valid;
  logic [  DMA_SLOT_W-1:0] return_done_slot     [RINGS];
  logic [       RINGS-1:0] return_done_port;
  logic [       RINGS-1:0] return_done_merge;
  logic [       RINGS-1:0] return_done_complete;
  logic [       RINGS-1:0] return_done_position;
  logic [       RINGS-1:0] return_writing;
  logic [  DMA_SLOT_W-1:0] return_writing_slot  [RINGS];
  logic [      NODE_W-1:0] return_done_hop      [RINGS];
  logic [       WKC_W-1:0] return_done_sum      [RINGS];
  logic [       WKC_W-1:0] return_done_first    [RINGS];
  logic [       RINGS-1:0] arrival_valid;
  logic [  DMA_SLOT_W-1:0] arrival_slot         [RINGS];
  logic [       RINGS-1:0] arrival_port;
  logic [     COUNT_W-1:0] arrival_count        [RINGS];
  logic [       RINGS-1:0] egress_valid;
  logic [  DMA_SLOT_W-1:0] egress_slot          [RINGS];
  logic [       RINGS-1:0] egress_copy;
  logic [        NS_W-1:0] egress_ns            [RINGS];
  logic [       RINGS-1:0] ingress_valid;
  logic [  DMA_SLOT_W-1:0] ingress_slot         [RINGS];
  logic [        NS_W-1:0] ingress_ns           [RINGS];
  logic [         TAG_W-1:0] slot_tag           [Slots];
  logic [                10:0] slot_end         [Slots];

  for (genvar s = 0; s < Slots; s++) begin : g_slot_view
    assign slot_tag[s] = tag_q[slot_entry_q[s]].tag;
    assign slot_end[s] = 11'd22 + length_q[slot_entry_q[s]];
  end

  for (genvar r = 0; r < RINGS; r++) begin : g_return
    logic [Slots-1:0] waiting;
    logic [Slots-1:0] taking;
    assign waiting = slot_waiting_q & (r == 0 ? ~slot_ring_q : slot_ring_q);
    // a copy that follows a complete one is dropped
    assign taking = waiting & ~slot_whole_q;

    bdc_dma_return #(
        .Cfg   (Cfg),
        .word_t(word_t)
    ) u_return (
        .clk            (clk),
        .rst_n          (rst_n),
        .waiting        (taking),
        .written        (slot_written_q),
        .slot_tag       (slot_tag),
        .slot_end       (slot_end),
        .in_valid       (return_valid[r]),
        .in_ready       (return_ready[r]),
        .in_word        (return_word[r]),
        .in_tag         (return_tag[r]),
        .in_port        (return_info[r].port),
        .in_count       (return_info[r].sfd_count),
        .in_complete    (return_info[r].complete),
        .in_preview     (return_info[r].preview),
        .line_valid     (return_line_valid[r]),
        .line_ready     (return_line_ready[r]),
        .line_write     (return_line_write[r]),
        .line_address   (return_line_address[r]),
        .line_data      (return_line_data[r]),
        .line_rdata_valid(return_rdata_valid[r]),
        .line_rdata     (return_rdata),
        .done_valid     (return_done_valid[r]),
        .done_slot      (return_done_slot[r]),
        .done_port      (return_done_port[r]),
        .done_merge     (return_done_merge[r]),
        .done_complete  (return_done_complete[r]),
        .done_position  (return_done_position[r]),
        .writing        (return_writing[r]),
        .writing_slot   (return_writing_slot[r]),
        .done_hop       (return_done_hop[r]),
        .done_wkc_sum   (return_done_sum[r]),
        .done_wkc_first (return_done_first[r]),
        .arrival_valid  (arrival_valid[r]),
        .arrival_slot   (arrival_slot[r]),
        .arrival_port   (arrival_port[r]),
        .arrival_count  (arrival_count[r])
    );

    // time stamps of the ring's frames
    map_t                ring_rx_map    [COPIES];
    logic [        23:0] ring_tx_latency[COPIES];
    logic [        23:0] ring_rx_latency[COPIES];
    logic [COPIES-1:0]   ring_launch_valid;
    report_t             ring_launch    [COPIES];

    for (genvar c = 0; c < COPIES; c++) begin : g_port
      assign ring_rx_map[c] = rx_map[2*r+c];
      assign ring_tx_latency[c] = tx_latency[2*r+c];
      assign ring_rx_latency[c] = rx_latency[2*r+c];
      assign ring_launch_valid[c] = launch_valid[2*r+c];
      assign ring_launch[c] = launch[2*r+c];
    end

    bdc_dma_stamp #(
        .Cfg     (Cfg),
        .map_t   (map_t),
        .report_t(report_t)
    ) u_stamp (
        .clk          (clk),
        .rst_n        (rst_n),
        .tx_map       (tx_map),
        .rx_map       (ring_rx_map),
        .tx_latency   (ring_tx_latency),
        .rx_latency   (ring_rx_latency),
        .waiting      (waiting),
        .slot_tag     (slot_tag),
        .launch_valid (ring_launch_valid),
        .launch       (ring_launch),
        .arrival_valid(arrival_valid[r]),
        .arrival_slot (arrival_slot[r]),
        .arrival_port (arrival_port[r]),
        .arrival_count(arrival_count[r]),
        .egress_valid (egress_valid[r]),
        .egress_slot  (egress_slot[r]),
        .egress_copy  (egress_copy[r]),
        .egress_ns    (egress_ns[r]),
        .ingress_valid(ingress_valid[r]),
        .ingress_slot (ingress_slot[r]),
        .ingress_ns   (ingress_ns[r])
    );
  end

  // retirements of acyclic tags; one that names no frame of this DMA is dropped
  logic [RINGS-1:0] retire_match;
  logic [EntryWidth-1:0] retire_entry [RINGS];

  assign retire_ready = '1;

  for (genvar r = 0; r < RINGS; r++) begin : g_retire
    logic [DMA_SLOT_W-1:0] slot;
    assign slot = DMA_SLOT_W'(retire[r].rec.slot);
    assign retire_entry[r] = slot_entry_q[slot];
    assign retire_match[r] = retire_valid[r] && retire[r].rec.kind == KIND_ACYCLIC &&
        slot_busy_q[slot] && slot_ring_q[slot] == 1'(r) && launched_q[retire_entry[r]] &&
        result_q[retire_entry[r]] == ResultNone && tag_q[retire_entry[r]].tag == retire[r].tag &&
        tag_q[retire_entry[r]].gen == retire[r].gen;
  end

  // completions and write-backs, in index order

  typedef enum logic [2:0] {
    COMPLETE_IDLE,
    COMPLETE_WRITE_BACK,
    COMPLETE_BUILD,
    COMPLETE_WRITE,
    COMPLETE_FINISH
  } complete_e;

  complete_e              complete_q;
  logic [EntryWidth-1:0]  head_entry;
  logic                   job_valid;
  logic                   job_ready;
  logic                   job_completion;
  logic [           63:0] job_address;
  logic [          255:0] job_data;
  logic [          255:0] completion_data;
  logic                   job_done_valid;
  logic                   job_done_error;
  logic                   wb_line_valid;
  logic                   wb_line_ready;
  logic [LineAddressWidth-1:0] wb_line_address;
  logic                   wb_data_valid;
  logic [          127:0] wb_data;
  logic                   job_sent_q;
  logic                   write_back_error;
  logic                   completion_error_q;
  logic                   failed;
  logic                   finish;
  logic [           31:0] completed_q;
  logic [           31:0] failed_q;
  logic [DMA_INDEX_W-1:0] error_index_q;

  assign head_entry = head_q[EntryWidth-1:0];
  assign job_completion = complete_q == COMPLETE_WRITE;
  assign job_valid = (complete_q == COMPLETE_WRITE_BACK || complete_q == COMPLETE_WRITE) &&
      !job_sent_q;
  assign job_address = job_completion ? {address_q[head_entry][63:6], 6'b100000} :
      buffer_q[head_entry];
  assign job_data = completion_data;
  assign write_back_error = complete_q == COMPLETE_WRITE_BACK && job_done_valid && job_done_error;
  assign failed = result_q[head_entry] inside {ResultLost, ResultRejected, ResultError} ||
      completion_error_q;
  assign finish = complete_q == COMPLETE_FINISH;

  // completion words; fields that do not apply stay zero
  always_comb begin
    logic       with_frame;
    logic       with_return;
    with_return = result_q[head_entry] inside {ResultReturned, ResultWkcShort};
    with_frame = with_return || result_q[head_entry] == ResultLost;
    completion_data = '0;
    completion_data[0] = 1'b1;
    completion_data[3:1] = result_q[head_entry];
    completion_data[7:4] = detail_q[head_entry];
    if (with_frame) begin
      completion_data[9:8] = copies_q[head_entry];
      completion_data[10] = merged_q[head_entry] && with_return;
      completion_data[12] = position_q[head_entry] && with_return;
      completion_data[11] = broken_q[head_entry];
      completion_data[127:64] = egress_q[head_entry];
      completion_data[201:192] = tag_q[head_entry].tag;
      completion_data[205:202] = tag_q[head_entry].gen;
    end
    if (with_return) begin
      completion_data[24:16] = hop_q[head_entry];
      completion_data[47:32] = wkc_sum_q[head_entry];
      completion_data[63:48] = wkc_first_q[head_entry];
      completion_data[191:128] = ingress_q[head_entry];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_q <= COMPLETE_IDLE;
      job_sent_q <= 1'b0;
      completion_error_q <= 1'b0;
    end else begin
      if (job_valid && job_ready) begin
        job_sent_q <= 1'b1;
      end
      case (complete_q)
        COMPLETE_IDLE: begin
          completion_error_q <= 1'b0;
          if (used_q != '0 && result_q[head_entry] != ResultNone) begin
            complete_q <= (result_q[head_entry] inside {ResultReturned, ResultWkcShort}) ?
                COMPLETE_WRITE_BACK : COMPLETE_BUILD;
          end
        end
        COMPLETE_WRITE_BACK: begin
          if (job_done_valid) begin
            job_sent_q <= 1'b0;
            complete_q <= COMPLETE_BUILD;
          end
        end
        COMPLETE_BUILD: begin
          complete_q <= COMPLETE_WRITE;
        end
        COMPLETE_WRITE: begin
          if (job_done_valid) begin
            job_sent_q <= 1'b0;
            completion_error_q <= job_done_error;
            complete_q <= COMPLETE_FINISH;
          end
        end
        default: begin
          complete_q <= COMPLETE_IDLE;
        end
      endcase
    end
  end

  bdc_dma_write #(
      .OUTSTANDING(Cfg.dma_outstanding),
      .LINE_ADDR_W(LineAddressWidth)
  ) u_write (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_valid     (job_valid),
      .start_ready     (job_ready),
      .start_completion(job_completion),
      .start_address   (job_address),
      .start_bytes     (length_q[head_entry]),
      .start_slot      (slot_q[head_entry]),
      .start_data      (job_data),
      .done_valid      (job_done_valid),
      .done_error      (job_done_error),
      .line_valid      (wb_line_valid),
      .line_ready      (wb_line_ready),
      .line_address    (wb_line_address),
      .line_data_valid (wb_data_valid),
      .line_data       (wb_data),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready)
  );

  // slot memory

  logic [RINGS-1:0] tag_set;
  logic [DMA_SLOT_W-1:0] tag_set_slot [RINGS];

  for (genvar r = 0; r < RINGS; r++) begin : g_tag_set
    assign tag_set[r] = release_fire[r];
    assign tag_set_slot[r] = slot_q[queue_head[r]];
  end

  bdc_dma_slots #(
      .Cfg        (Cfg),
      .ctrl_t     (ring_ctrl_t),
      .tag_t      (tag_t),
      .slot_read_t(slot_read_t),
      .word_t     (word_t)
  ) u_slots (
      .clk           (clk),
      .rst_n         (rst_n),
      .ring_ctrl     (ring_ctrl),
      .meta_valid    (assign_give),
      .meta_slot     (free_slot),
      .meta_ring     (ring_q[assign_entry]),
      .meta_length   (length_q[assign_entry]),
      .tag_valid     (tag_set),
      .tag_slot      (tag_set_slot),
      .tag           (release_tag),
      .fetch_valid   (fetch_line_valid),
      .fetch_ready   (fetch_line_ready),
      .fetch_address (fetch_line_address),
      .fetch_data    (fetch_line_data),
      .return_valid  (return_line_valid),
      .return_ready  (return_line_ready),
      .return_write  (return_line_write),
      .return_address(return_line_address),
      .return_data   (return_line_data),
      .return_rdata_valid(return_rdata_valid),
      .return_rdata  (return_rdata),
      .wb_valid      (wb_line_valid),
      .wb_ready      (wb_line_ready),
      .wb_address    (wb_line_address),
      .wb_data_valid (wb_data_valid),
      .wb_data       (wb_data),
      .read_valid    (read_valid),
      .read_ready    (read_ready),
      .read          (read),
      .data_valid    (data_valid),
      .data          (data)
  );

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
      mailbox_busy_q <= '0;
      for (int r = 0; r < RINGS; r++) begin
        mailbox_entry_q[r] <= '0;
      end
    end else begin
      // fetched
      if (desc_fire) begin
        index_q[fetch_q[EntryWidth-1:0]] <= fetch_q;
        address_q[fetch_q[EntryWidth-1:0]] <= fetch_address_q;
        desc_done_q[fetch_q[EntryWidth-1:0]] <= 1'b0;
        result_q[fetch_q[EntryWidth-1:0]] <= ResultNone;
        detail_q[fetch_q[EntryWidth-1:0]] <= '0;
        has_slot_q[fetch_q[EntryWidth-1:0]] <= 1'b0;
        launched_q[fetch_q[EntryWidth-1:0]] <= 1'b0;
        copies_seen_q[fetch_q[EntryWidth-1:0]] <= '0;
        copies_due_q[fetch_q[EntryWidth-1:0]] <= '0;
        copies_q[fetch_q[EntryWidth-1:0]] <= '0;
        retired_q[fetch_q[EntryWidth-1:0]] <= 1'b0;
        merged_q[fetch_q[EntryWidth-1:0]] <= 1'b0;
        position_q[fetch_q[EntryWidth-1:0]] <= 1'b0;
        ring_q[fetch_q[EntryWidth-1:0]] <= 1'b0;
        mailbox_q[fetch_q[EntryWidth-1:0]] <= 1'b0;
        irq_q[fetch_q[EntryWidth-1:0]] <= 1'b0;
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
          length_q[desc_done_entry] <= desc_malformed ? 11'd0 : desc_length[10:0];
          expected_q[desc_done_entry] <= desc_done_data[111:96];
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
          if (mailbox_q[queue_head[r]]) begin
            mailbox_busy_q[r] <= 1'b1;
            mailbox_entry_q[r] <= queue_head[r];
          end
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
          slot_busy_q[return_done_slot[r]] <= 1'b0;
        end
        if (return_done_valid[r] && !slot_drain_q[return_done_slot[r]]) begin
          logic [EntryWidth-1:0] e;
          logic [NODE_W:0]       hop_sum;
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

      // a mailbox frame of a ring is done once its result is known
      for (int r = 0; r < RINGS; r++) begin
        if (mailbox_busy_q[r] && result_q[mailbox_entry_q[r]] != ResultNone) begin
          mailbox_busy_q[r] <= 1'b0;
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
      if (complete_q == COMPLETE_WRITE_BACK && job_done_valid) begin
        slot_busy_q[slot_q[head_entry]] <= 1'b0;
      end
    end
  end

  // pointers, counters and the halt

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= 16'h000F;
      head_q <= '0;
      fetch_q <= '0;
      assign_q <= '0;
      used_q <= '0;
      settle_q <= '0;
      halted_q <= 1'b0;
      completed_q <= '0;
      failed_q <= '0;
      error_index_q <= '0;
    end else begin
      if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
      if (desc_fire) begin
        fetch_q <= (fetch_q + 1'b1) & mask_q;
        settle_q <= 2'd3;
      end
      if (assign_advance) begin
        assign_q <= (assign_q + 1'b1) & mask_q;
      end
      used_q <= used_q + 4'(desc_fire) - 4'(finish);
      if (finish) begin
        head_q <= (head_q + 1'b1) & mask_q;
        completed_q <= completed_q + 1'b1;
        if (failed) begin
          failed_q <= failed_q + 1'b1;
          error_index_q <= index_q[head_entry];
          if (ctrl.halt_on_error) begin
            halted_q <= 1'b1;
          end
        end
      end
      if (ctrl.restart && halted_q) begin
        halted_q <= 1'b0;
      end
      if (ctrl.reset_ring) begin
        mask_q <= DMA_INDEX_W'((17'd1 << ctrl.log2_entries) - 17'd1);
        head_q <= '0;
        fetch_q <= '0;
        assign_q <= '0;
      end
    end
  end

  // error records and events

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_valid <= 1'b0;
      error_record <= '0;
    end else begin
      error_valid <= 1'b0;
      error_record <= '0;
      error_record.ring <= ring_q[head_entry];
      error_record.port <= {ring_q[head_entry], 1'b0};
      error_record.tag <= TAG_W'(index_q[head_entry]);
      if (complete_q == COMPLETE_BUILD) begin
        error_valid <= 1'b1;
        case (result_q[head_entry])
          ResultWkcShort: begin
            error_record.code <= ERR_WKC_SHORT;
            error_record.tag <= tag_q[head_entry].tag;
          end
          ResultRejected: begin
            error_record.code <= detail_q[head_entry] == DetailTooLong ? ERR_DMA_TOO_LONG :
                ERR_DMA_GATE_TIMEOUT;
          end
          ResultError: begin
            error_record.code <= detail_q[head_entry] == DetailMalformed ? ERR_DMA_DESCRIPTOR :
                ERR_DMA_AXI;
          end
          // the ring logs ERR_LOST for the retired tag
          default: error_valid <= 1'b0;
        endcase
      end
      if (complete_q == COMPLETE_WRITE && job_done_valid && job_done_error) begin
        error_valid <= 1'b1;
        error_record.code <= ERR_DMA_AXI;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status <= '0;
      status.idle <= 1'b1;
    end else begin
      status.running <= ctrl.enable && !halted_q;
      status.halted <= halted_q;
      status.idle <= used_q == '0;
      status.reads <= reads;
      status.ring_slots_0 <= ring_slots[0];
      status.ring_slots_1 <= ring_slots[1];
      status.head <= head_q;
      status.fetch <= fetch_q;
      status.completed <= completed_q;
      status.failed <= failed_q;
      status.error_index <= error_index_q;
      status.done_event <= finish && irq_q[head_entry];
      status.error_event <= finish && failed;
      status.halted_event <= finish && failed && ctrl.halt_on_error && !halted_q;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) 32'(used_q) <= Entries)
  else $error("bdc_dma: more than eight descriptors between head and fetch");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(ring_slots[0]) <= DMA_SLOTS_PER_RING &&
                   32'(ring_slots[1]) <= DMA_SLOTS_PER_RING)
  else $error("bdc_dma: a ring holds more than six slots");

  assert property (@(posedge clk) disable iff (!rst_n) assign_give |-> !slot_busy_q[free_slot])
  else $error("bdc_dma: slot given twice");

  assert property (@(posedge clk) disable iff (!rst_n) (slot_drain_q & ~slot_busy_q) == '0)
  else $error("bdc_dma: slot drained while free");

  for (genvar r = 0; r < RINGS; r++) begin : g_copy_check
    assert property (@(posedge clk) disable iff (!rst_n) return_writing[r] |->
                     slot_busy_q[return_writing_slot[r]])
    else $error("bdc_dma: copy written into a free slot");

    assert property (@(posedge clk) disable iff (!rst_n) return_done_valid[r] &&
                     !slot_drain_q[return_done_slot[r]] |->
                     result_q[slot_entry_q[return_done_slot[r]]] == ResultNone)
    else $error("bdc_dma: copy done for a frame with a result");
  end

  assert property (@(posedge clk) disable iff (!rst_n) queue_push[0] |-> queue_in_ready[0])
  else $error("bdc_dma: ring 0 gate queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) queue_push[1] |-> queue_in_ready[1])
  else $error("bdc_dma: ring 1 gate queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) frame_valid[0] && frame_ready[0] |->
                   has_slot_q[queue_head[0]] && !launched_q[queue_head[0]])
  else $error("bdc_dma: ring 0 released a frame without a slot");

  assert property (@(posedge clk) disable iff (!rst_n) frame_valid[1] && frame_ready[1] |->
                   has_slot_q[queue_head[1]] && !launched_q[queue_head[1]])
  else $error("bdc_dma: ring 1 released a frame without a slot");

  for (genvar r = 0; r < RINGS; r++) begin : g_gate_check
    assert property (@(posedge clk) disable iff (!rst_n) queue_pop[r] |-> queue_valid[r])
    else $error("bdc_dma: gate queue popped while empty");

    assert property (@(posedge clk) disable iff (!rst_n) queue_pop[r] |=> !frame_valid[r])
    else $error("bdc_dma: frame offered again in the cycle after it left");
  end

  assert property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready |=> job_valid)
  else $error("bdc_dma: write job withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) finish |-> used_q != '0)
  else $error("bdc_dma: completion without a descriptor");

  assert property (@(posedge clk) disable iff (!rst_n) desc_fire |-> used_q != 4'(Entries))
  else $error("bdc_dma: fetch past eight descriptors");

  assert property (@(posedge clk) disable iff (!rst_n) !rst_n || !$isunknown(
      {m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, m_axi_bready, m_axi_rready}))
  else $error("bdc_dma: unknown manager control");
`endif

endmodule
