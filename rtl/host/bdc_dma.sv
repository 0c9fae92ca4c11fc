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
    input  logic                                clk,
    input  logic                                rst_n,
    // the gate wait needs only the low half of the time
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [   bdc_pkg::NS_W-1:0] now_ns,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [bdc_pkg::EPOCH_W-1:0] epoch,
    // registers
    input  ctrl_t                               ctrl,
    output status_t                             status,
    // rings
    input  ring_ctrl_t                          ring_ctrl    [bdc_pkg::RINGS],
    input  logic         [  bdc_pkg::RINGS-1:0] ring_running,
    input  logic         [                31:0] ring_gap_ns  [bdc_pkg::RINGS],
    // time maps and port latencies, for the time stamps
    input  map_t                                tx_map,
    input  map_t                                rx_map       [bdc_pkg::PORTS],
    input  logic         [                23:0] tx_latency   [bdc_pkg::PORTS],
    input  logic         [                23:0] rx_latency   [bdc_pkg::PORTS],
    // launch reports of the muxes, port 2r + c
    input  logic         [  bdc_pkg::PORTS-1:0] launch_valid,
    input  report_t                             launch       [bdc_pkg::PORTS],
    // frame at the head of each ring's queue, taken at its release
    output logic         [  bdc_pkg::RINGS-1:0] frame_valid,
    input  logic         [  bdc_pkg::RINGS-1:0] frame_ready,
    output frame_t                              frame        [bdc_pkg::RINGS],
    input  tag_t                                release_tag  [bdc_pkg::RINGS],
    // slot words for the transmit muxes, port 2r + c
    input  logic         [  bdc_pkg::PORTS-1:0] read_valid,
    output logic         [  bdc_pkg::PORTS-1:0] read_ready,
    input  slot_read_t                          read         [bdc_pkg::PORTS],
    output logic         [  bdc_pkg::PORTS-1:0] data_valid,
    output word_t                               data         [bdc_pkg::PORTS],
    // returned copies and retirements of acyclic tags
    input  logic         [  bdc_pkg::RINGS-1:0] return_valid,
    output logic         [  bdc_pkg::RINGS-1:0] return_ready,
    input  word_t                               return_word  [bdc_pkg::RINGS],
    input  logic         [  bdc_pkg::TAG_W-1:0] return_tag   [bdc_pkg::RINGS],
    // the copy's arrival port and SFD count are the only fields used
    /* verilator lint_off UNUSEDSIGNAL */
    input  return_info_t                        return_info  [bdc_pkg::RINGS],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [  bdc_pkg::RINGS-1:0] retire_valid,
    output logic         [  bdc_pkg::RINGS-1:0] retire_ready,
    input  retire_t                             retire       [bdc_pkg::RINGS],
    // error log
    output logic                                error_valid,
    output error_t                              error_record,
    // AXI4 manager
    output logic         [                 3:0] m_axi_awid,
    output logic         [                63:0] m_axi_awaddr,
    output logic         [                 7:0] m_axi_awlen,
    output logic         [                 2:0] m_axi_awsize,
    output logic         [                 1:0] m_axi_awburst,
    output logic                                m_axi_awlock,
    output logic         [                 3:0] m_axi_awcache,
    output logic         [                 2:0] m_axi_awprot,
    output logic                                m_axi_awvalid,
    input  logic                                m_axi_awready,
    output logic         [               127:0] m_axi_wdata,
    output logic         [                15:0] m_axi_wstrb,
    output logic                                m_axi_wlast,
    output logic                                m_axi_wvalid,
    input  logic                                m_axi_wready,
    // the DMA uses ID 0 alone
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [                 3:0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [                 1:0] m_axi_bresp,
    input  logic                                m_axi_bvalid,
    output logic                                m_axi_bready,
    output logic         [                 3:0] m_axi_arid,
    output logic         [                63:0] m_axi_araddr,
    output logic         [                 7:0] m_axi_arlen,
    output logic         [                 2:0] m_axi_arsize,
    output logic         [                 1:0] m_axi_arburst,
    output logic                                m_axi_arlock,
    output logic         [                 3:0] m_axi_arcache,
    output logic         [                 2:0] m_axi_arprot,
    output logic                                m_axi_arvalid,
    input  logic                                m_axi_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [                 3:0] m_axi_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [               127:0] m_axi_rdata,
    input  logic         [                 1:0] m_axi_rresp,
    input  logic                                m_axi_rlast,
    input  logic                                m_axi_rvalid,
    output logic                                m_axi_rready
);

  import bdc_pkg::*;

  localparam int unsigned Slots = Cfg.acyclic_slots;
  localparam int unsigned SlotLines = Cfg.acyclic_slot_bytes / LINE_BYTES;
  localparam int unsigned LineAddressWidth = $clog2(Slots * SlotLines);
  localparam int unsigned Entries = 8;
  localparam int unsigned EntryWidth = 3;
  localparam int unsigned SlotCountWidth = 4;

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

  logic [   DMA_INDEX_W-1:0] index_q         [Entries];
  logic [              63:0] address_q       [Entries];
  logic [       Entries-1:0] desc_done_q;
  logic [              63:0] buffer_q        [Entries];
  logic [              10:0] length_q        [Entries];
  logic [       Entries-1:0] ring_q;
  logic [       Entries-1:0] mailbox_q;
  logic [       Entries-1:0] irq_q;
  logic [               2:0] result_q        [Entries];
  logic [               3:0] detail_q        [Entries];
  logic [    DMA_SLOT_W-1:0] slot_q          [Entries];
  tag_t                      tag_q           [Entries];
  logic [       Entries-1:0] merged_q;
  logic [       Entries-1:0] position_q;
  logic [       Entries-1:0] broken_q;
  logic [        COPIES-1:0] copies_q        [Entries];
  logic [        NODE_W-1:0] hop_q           [Entries];
  logic [         WKC_W-1:0] wkc_sum_q       [Entries];
  logic [         WKC_W-1:0] wkc_first_q     [Entries];
  logic [          NS_W-1:0] egress_q        [Entries];
  logic [          NS_W-1:0] ingress_q       [Entries];

  // slots
  logic [         Slots-1:0] slot_ring_q;
  logic [         Slots-1:0] slot_waiting_q;
  logic [         Slots-1:0] slot_written_q;
  logic [         Slots-1:0] slot_whole_q;
  logic [    EntryWidth-1:0] slot_entry_q    [  Slots];
  logic [SlotCountWidth-1:0] ring_slots      [  RINGS];
  logic                      slot_free;
  logic [    DMA_SLOT_W-1:0] free_slot;

  // ring pointers

  logic [   DMA_INDEX_W-1:0] mask_q;
  logic [   DMA_INDEX_W-1:0] head_q;
  logic [   DMA_INDEX_W-1:0] fetch_q;
  logic [   DMA_INDEX_W-1:0] assign_q;
  logic [               3:0] used_q;
  logic                      halted_q;

  // descriptor fetch

  // The entry address is recomputed from DMA_BASE and DMA_FETCH over two
  // cycles, so a fetch waits two cycles after the one before it.
  logic [              32:0] fetch_low_q;
  logic [              63:0] fetch_address_q;
  logic [               1:0] settle_q;
  logic                      desc_valid;
  logic                      desc_ready;
  logic                      desc_fire;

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

  logic                        frame_read_valid;
  logic                        frame_read_ready;
  logic [      EntryWidth-1:0] frame_read_entry;
  logic                        desc_done_valid;
  logic [      EntryWidth-1:0] desc_done_entry;
  logic                        desc_done_error;
  logic [               127:0] desc_done_data;
  logic                        frame_done_valid;
  logic [      EntryWidth-1:0] frame_done_entry;
  logic                        frame_done_error;
  logic                        fetch_line_valid;
  logic                        fetch_line_ready;
  logic [LineAddressWidth-1:0] fetch_line_address;
  logic [               127:0] fetch_line_data;
  logic [                 3:0] reads;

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

  // descriptor check and slot assignment

  logic [          63:0] desc_buffer;
  logic [          10:0] desc_length;
  logic [           2:0] desc_flags;
  logic                  desc_malformed;
  logic [EntryWidth-1:0] assign_entry;
  logic                  assign_advance;
  logic                  assign_reject;
  logic                  assign_give;

  bdc_dma_assign #(
      .ring_ctrl_t (ring_ctrl_t),
      .ENTRIES     (Entries),
      .ENTRY_W     (EntryWidth),
      .SLOT_COUNT_W(SlotCountWidth)
  ) u_assign (
      .clk             (clk),
      .rst_n           (rst_n),
      .reset_ring      (ctrl.reset_ring),
      .ring_ctrl       (ring_ctrl),
      .ring_running    (ring_running),
      .ring_gap_ns     (ring_gap_ns),
      .desc_data       (desc_done_data),
      .desc_buffer     (desc_buffer),
      .desc_length     (desc_length),
      .desc_flags      (desc_flags),
      .desc_malformed  (desc_malformed),
      .assign_index    (assign_q),
      .fetch_index     (fetch_q),
      .desc_done       (desc_done_q),
      .result          (result_q),
      .length          (length_q),
      .ring            (ring_q),
      .ring_slots      (ring_slots),
      .slot_free       (slot_free),
      .frame_read_ready(frame_read_ready),
      .assign_entry    (assign_entry),
      .assign_reject   (assign_reject),
      .assign_give     (assign_give),
      .assign_advance  (assign_advance)
  );

  assign frame_read_valid = assign_give;
  assign frame_read_entry = assign_entry;

  // The gate wait is counted in steady time, so a step or load of the
  // system time during a wait neither lengthens nor shortens it.
  // only the low byte is taken
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] steady_ns;
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off PINCONNECTEMPTY */
  bdc_steady_time u_steady (
      .clk           (clk),
      .rst_n         (rst_n),
      .now_ns        (now_ns[31:0]),
      .epoch         (epoch),
      .steady_ns     (steady_ns),
      .shift         (),
      .shift_valid   (),
      .now_aligned_ns(),
      .epoch_aligned ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // gate queue of each ring, in index order

  logic [     RINGS-1:0] release_fire;
  logic [     RINGS-1:0] expire_fire;
  logic [EntryWidth-1:0] queue_head   [RINGS];

  bdc_dma_gate #(
      .frame_t(frame_t),
      .ENTRIES(Entries),
      .ENTRY_W(EntryWidth)
  ) u_gate (
      .clk             (clk),
      .rst_n           (rst_n),
      .now_low         (steady_ns[7:0]),
      .gate_timeout_ns (ctrl.gate_timeout_ns),
      .frame_done_valid(frame_done_valid),
      .frame_done_error(frame_done_error),
      .frame_done_entry(frame_done_entry),
      .ring            (ring_q),
      .is_mailbox      (mailbox_q),
      .result          (result_q),
      .length          (length_q),
      .slot            (slot_q),
      .index           (index_q),
      .frame_valid     (frame_valid),
      .frame_ready     (frame_ready),
      .frame           (frame),
      .queue_head      (queue_head),
      .release_fire    (release_fire),
      .expire_fire     (expire_fire)
  );

  // returns

  logic [           RINGS-1:0] return_line_valid;
  logic [           RINGS-1:0] return_line_ready;
  logic [           RINGS-1:0] return_line_write;
  logic [LineAddressWidth-1:0] return_line_address  [RINGS];
  logic [               127:0] return_line_data     [RINGS];
  logic [           RINGS-1:0] return_rdata_valid;
  logic [               127:0] return_rdata;
  logic [           RINGS-1:0] return_done_valid;
  logic [      DMA_SLOT_W-1:0] return_done_slot     [RINGS];
  logic [           RINGS-1:0] return_done_port;
  logic [           RINGS-1:0] return_done_merge;
  logic [           RINGS-1:0] return_done_complete;
  logic [           RINGS-1:0] return_done_position;
  logic [           RINGS-1:0] return_writing;
  logic [      DMA_SLOT_W-1:0] return_writing_slot  [RINGS];
  logic [          NODE_W-1:0] return_done_hop      [RINGS];
  logic [           WKC_W-1:0] return_done_sum      [RINGS];
  logic [           WKC_W-1:0] return_done_first    [RINGS];
  logic [           RINGS-1:0] arrival_valid;
  logic [      DMA_SLOT_W-1:0] arrival_slot         [RINGS];
  logic [           RINGS-1:0] arrival_port;
  logic [         COUNT_W-1:0] arrival_count        [RINGS];
  logic [           RINGS-1:0] egress_valid;
  logic [      DMA_SLOT_W-1:0] egress_slot          [RINGS];
  logic [           RINGS-1:0] egress_copy;
  logic [            NS_W-1:0] egress_ns            [RINGS];
  logic [           RINGS-1:0] ingress_valid;
  logic [      DMA_SLOT_W-1:0] ingress_slot         [RINGS];
  logic [            NS_W-1:0] ingress_ns           [RINGS];
  logic [           TAG_W-1:0] slot_tag             [Slots];
  logic [                10:0] slot_end             [Slots];

  for (genvar s = 0; s < Slots; s++) begin : g_slot_view
    assign slot_tag[s] = tag_q[slot_entry_q[s]].tag;
    assign slot_end[s] = 11'd22 + length_q[slot_entry_q[s]];
  end

  for (genvar r = 0; r < RINGS; r++) begin : g_return
    logic [Slots-1:0] waiting;
    logic [Slots-1:0] taking;
    assign waiting = slot_waiting_q & (r == 0 ? ~slot_ring_q : slot_ring_q);
    // a copy that follows a complete one is dropped
    assign taking  = waiting & ~slot_whole_q;

    bdc_dma_return #(
        .Cfg   (Cfg),
        .word_t(word_t)
    ) u_return (
        .clk             (clk),
        .rst_n           (rst_n),
        .waiting         (taking),
        .written         (slot_written_q),
        .slot_tag        (slot_tag),
        .slot_end        (slot_end),
        .in_valid        (return_valid[r]),
        .in_ready        (return_ready[r]),
        .in_word         (return_word[r]),
        .in_tag          (return_tag[r]),
        .in_port         (return_info[r].port),
        .in_count        (return_info[r].sfd_count),
        .in_complete     (return_info[r].complete),
        .in_preview      (return_info[r].preview),
        .line_valid      (return_line_valid[r]),
        .line_ready      (return_line_ready[r]),
        .line_write      (return_line_write[r]),
        .line_address    (return_line_address[r]),
        .line_data       (return_line_data[r]),
        .line_rdata_valid(return_rdata_valid[r]),
        .line_rdata      (return_rdata),
        .done_valid      (return_done_valid[r]),
        .done_slot       (return_done_slot[r]),
        .done_port       (return_done_port[r]),
        .done_merge      (return_done_merge[r]),
        .done_complete   (return_done_complete[r]),
        .done_position   (return_done_position[r]),
        .writing         (return_writing[r]),
        .writing_slot    (return_writing_slot[r]),
        .done_hop        (return_done_hop[r]),
        .done_wkc_sum    (return_done_sum[r]),
        .done_wkc_first  (return_done_first[r]),
        .arrival_valid   (arrival_valid[r]),
        .arrival_slot    (arrival_slot[r]),
        .arrival_port    (arrival_port[r]),
        .arrival_count   (arrival_count[r])
    );

    // time stamps of the ring's frames
    map_t                 ring_rx_map       [COPIES];
    logic    [      23:0] ring_tx_latency   [COPIES];
    logic    [      23:0] ring_rx_latency   [COPIES];
    logic    [COPIES-1:0] ring_launch_valid;
    report_t              ring_launch       [COPIES];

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

  // retirements of acyclic tags are always taken
  assign retire_ready = '1;

  // completions and write-backs, in index order

  logic [      EntryWidth-1:0] head_entry;
  logic                        wb_line_valid;
  logic                        wb_line_ready;
  logic [LineAddressWidth-1:0] wb_line_address;
  logic                        wb_data_valid;
  logic [               127:0] wb_data;
  logic                        write_back_done;
  logic                        write_back_error;
  logic                        failed;
  logic                        finish;
  logic [                31:0] completed_q;
  logic [                31:0] failed_q;
  logic [     DMA_INDEX_W-1:0] error_index_q;

  assign head_entry = head_q[EntryWidth-1:0];

  bdc_dma_complete #(
      .tag_t      (tag_t),
      .error_t    (error_t),
      .ENTRIES    (Entries),
      .ENTRY_W    (EntryWidth),
      .OUTSTANDING(Cfg.dma_outstanding),
      .LINE_ADDR_W(LineAddressWidth)
  ) u_complete (
      .clk             (clk),
      .rst_n           (rst_n),
      .pending         (used_q != '0),
      .head_entry      (head_entry),
      .index           (index_q),
      .address         (address_q),
      .buffer          (buffer_q),
      .length          (length_q),
      .ring            (ring_q),
      .result          (result_q),
      .detail          (detail_q),
      .slot            (slot_q),
      .tag             (tag_q),
      .copies          (copies_q),
      .merged          (merged_q),
      .position        (position_q),
      .broken          (broken_q),
      .hop             (hop_q),
      .wkc_sum         (wkc_sum_q),
      .wkc_first       (wkc_first_q),
      .egress          (egress_q),
      .ingress         (ingress_q),
      .finish          (finish),
      .failed          (failed),
      .write_back_done (write_back_done),
      .write_back_error(write_back_error),
      .error_valid     (error_valid),
      .error_record    (error_record),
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
  logic [DMA_SLOT_W-1:0] tag_set_slot[RINGS];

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
      .clk               (clk),
      .rst_n             (rst_n),
      .ring_ctrl         (ring_ctrl),
      .meta_valid        (assign_give),
      .meta_slot         (free_slot),
      .meta_ring         (ring_q[assign_entry]),
      .meta_length       (length_q[assign_entry]),
      .tag_valid         (tag_set),
      .tag_slot          (tag_set_slot),
      .tag               (release_tag),
      .fetch_valid       (fetch_line_valid),
      .fetch_ready       (fetch_line_ready),
      .fetch_address     (fetch_line_address),
      .fetch_data        (fetch_line_data),
      .return_valid      (return_line_valid),
      .return_ready      (return_line_ready),
      .return_write      (return_line_write),
      .return_address    (return_line_address),
      .return_data       (return_line_data),
      .return_rdata_valid(return_rdata_valid),
      .return_rdata      (return_rdata),
      .wb_valid          (wb_line_valid),
      .wb_ready          (wb_line_ready),
      .wb_address        (wb_line_address),
      .wb_data_valid     (wb_data_valid),
      .wb_data           (wb_data),
      .read_valid        (read_valid),
      .read_ready        (read_ready),
      .read              (read),
      .data_valid        (data_valid),
      .data              (data)
  );

  // entry and slot state

  bdc_dma_entries #(
      .Cfg         (Cfg),
      .tag_t       (tag_t),
      .retire_t    (retire_t),
      .ENTRIES     (Entries),
      .ENTRY_W     (EntryWidth),
      .SLOT_COUNT_W(SlotCountWidth)
  ) u_entries (
      .clk                 (clk),
      .rst_n               (rst_n),
      .desc_fire           (desc_fire),
      .fetch_index         (fetch_q),
      .fetch_address       (fetch_address_q),
      .desc_done_valid     (desc_done_valid),
      .desc_done_entry     (desc_done_entry),
      .desc_done_error     (desc_done_error),
      .desc_buffer         (desc_buffer),
      .desc_length         (desc_length),
      .desc_flags          (desc_flags),
      .desc_malformed      (desc_malformed),
      .desc_expected       (desc_done_data[111:96]),
      .assign_reject       (assign_reject),
      .assign_give         (assign_give),
      .assign_entry        (assign_entry),
      .frame_done_valid    (frame_done_valid),
      .frame_done_entry    (frame_done_entry),
      .frame_done_error    (frame_done_error),
      .release_fire        (release_fire),
      .expire_fire         (expire_fire),
      .queue_head          (queue_head),
      .release_tag         (release_tag),
      .return_done_valid   (return_done_valid),
      .return_done_slot    (return_done_slot),
      .return_done_port    (return_done_port),
      .return_done_merge   (return_done_merge),
      .return_done_complete(return_done_complete),
      .return_done_position(return_done_position),
      .return_done_hop     (return_done_hop),
      .return_done_sum     (return_done_sum),
      .return_done_first   (return_done_first),
      .return_writing      (return_writing),
      .return_writing_slot (return_writing_slot),
      .retire_valid        (retire_valid),
      .retire              (retire),
      .egress_valid        (egress_valid),
      .egress_slot         (egress_slot),
      .egress_copy         (egress_copy),
      .egress_ns           (egress_ns),
      .ingress_valid       (ingress_valid),
      .ingress_slot        (ingress_slot),
      .ingress_ns          (ingress_ns),
      .head_entry          (head_entry),
      .write_back_error    (write_back_error),
      .write_back_done     (write_back_done),
      .index               (index_q),
      .address             (address_q),
      .desc_done           (desc_done_q),
      .buffer              (buffer_q),
      .length              (length_q),
      .ring                (ring_q),
      .is_mailbox          (mailbox_q),
      .irq                 (irq_q),
      .result              (result_q),
      .detail              (detail_q),
      .slot                (slot_q),
      .tag                 (tag_q),
      .copies              (copies_q),
      .merged              (merged_q),
      .position            (position_q),
      .broken              (broken_q),
      .hop                 (hop_q),
      .wkc_sum             (wkc_sum_q),
      .wkc_first           (wkc_first_q),
      .egress              (egress_q),
      .ingress             (ingress_q),
      .slot_ring           (slot_ring_q),
      .slot_waiting        (slot_waiting_q),
      .slot_written        (slot_written_q),
      .slot_whole          (slot_whole_q),
      .slot_entry          (slot_entry_q),
      .ring_slots          (ring_slots),
      .slot_free           (slot_free),
      .free_slot           (free_slot)
  );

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
        fetch_q  <= (fetch_q + 1'b1) & mask_q;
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
        mask_q   <= DMA_INDEX_W'((17'd1 << ctrl.log2_entries) - 17'd1);
        head_q   <= '0;
        fetch_q  <= '0;
        assign_q <= '0;
      end
    end
  end

  // status and events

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

  assert property (@(posedge clk) disable iff (!rst_n) finish |-> used_q != '0)
  else $error("bdc_dma: completion without a descriptor");

  assert property (@(posedge clk) disable iff (!rst_n) desc_fire |-> used_q != 4'(Entries))
  else $error("bdc_dma: fetch past eight descriptors");

  assert property (@(posedge clk) disable iff (!rst_n) !rst_n || !$isunknown(
      {m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, m_axi_bready, m_axi_rready}
  ))
  else $error("bdc_dma: unknown manager control");
`endif

endmodule
