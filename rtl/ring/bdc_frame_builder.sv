module bdc_frame_builder #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type build_req_t = bdc_pkg::bdc_build_req_t,
    parameter type table_read_t = bdc_pkg::bdc_table_read_t,
    parameter type table_rsp_t = bdc_pkg::bdc_table_rsp_t,
    parameter type tag_alloc_req_t = bdc_pkg::bdc_tag_alloc_req_t,
    parameter type tag_alloc_rsp_t = bdc_pkg::bdc_tag_alloc_rsp_t,
    parameter type image_req_t = bdc_pkg::bdc_image_req_t,
    parameter type image_rsp_t = bdc_pkg::bdc_image_rsp_t,
    parameter type launch_t = bdc_pkg::bdc_launch_t,
    parameter type launch_report_t = bdc_pkg::bdc_launch_report_t,
    parameter type map_t = bdc_pkg::bdc_time_map_t,
    parameter type sys_dg_t = bdc_pkg::bdc_sys_dg_t,
    parameter type block_record_t = bdc_pkg::bdc_block_record_t,
    localparam int unsigned FrameWords = Cfg.tx_memory_bytes / bdc_pkg::WORD_BYTES,
    localparam int unsigned FrameAddressWidth = $clog2(FrameWords)
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            ring,
    // the ring settings also serve the scheduler and the tracker
    /* verilator lint_off UNUSEDSIGNAL */
    input  bdc_pkg::bdc_ring_ctrl_t                         ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    [    bdc_pkg::NS_W-1:0] now_ns,
    // step epoch of the time base, against that of each request
    input  logic                    [ bdc_pkg::EPOCH_W-1:0] epoch,
    // the last step, from the scheduler
    input  logic                                            step_keep,
    input  logic                    [ bdc_pkg::EPOCH_W-1:0] step_epoch,
    input  logic                    [ bdc_pkg::CYCLE_W-1:0] step_cycle,
    // launch counts, and the egress time of the system frame with the latency
    // of each copy's port
    input  map_t                                            tx_map,
    input  logic                    [                 23:0] tx_latency        [bdc_pkg::COPIES],
    // block datagrams of the system frame
    input  logic                                            time_dgs,
    input  logic                    [                 15:0] ref_address,
    input  logic                    [bdc_pkg::SYS_SOURCES-1:0] sys_dg_valid,
    output logic                    [bdc_pkg::SYS_SOURCES-1:0] sys_dg_ready,
    input  sys_dg_t                                         sys_dg            [bdc_pkg::SYS_SOURCES],
    output logic                    [bdc_pkg::SYS_SOURCES-1:0] sys_data_ready,
    input  logic                    [  bdc_pkg::WORD_W-1:0] sys_data          [bdc_pkg::SYS_SOURCES],
    output logic                                            block_record_valid,
    output block_record_t                                   block_record,
    // build requests
    input  logic                                            build_req_valid,
    output logic                                            build_req_ready,
    input  build_req_t                                      build_req,
    output logic                                            build_done,
    // tag tracker
    output logic                                            tag_req_valid,
    input  logic                                            tag_req_ready,
    output tag_alloc_req_t                                  tag_req,
    input  logic                                            tag_rsp_valid,
    input  tag_alloc_rsp_t                                  tag_rsp,
    // table
    output logic                                            table_read_valid,
    input  logic                                            table_read_ready,
    output table_read_t                                     table_read,
    input  logic                                            table_data_valid,
    input  table_rsp_t                                      table_data,
    // output image front bank
    output logic                                            image_req_valid,
    input  logic                                            image_req_ready,
    output image_req_t                                      image_req,
    input  logic                                            image_rsp_valid,
    input  image_rsp_t                                      image_rsp,
    // launches to the transmit muxes
    output logic                    [  bdc_pkg::COPIES-1:0] launch_valid,
    input  logic                    [  bdc_pkg::COPIES-1:0] launch_ready,
    output launch_t                                         launch            [bdc_pkg::COPIES],
    // frames not launched
    output logic                                            report_valid,
    input  logic                                            report_ready,
    output launch_report_t                                  report,
    // frame memory read, one port per copy
    input  logic                    [  bdc_pkg::COPIES-1:0] frame_read_valid,
    output logic                    [  bdc_pkg::COPIES-1:0] frame_read_ready,
    input  logic                    [FrameAddressWidth-1:0] frame_read_address[bdc_pkg::COPIES],
    output logic                    [  bdc_pkg::COPIES-1:0] frame_data_valid,
    output logic                    [  bdc_pkg::WORD_W-1:0] frame_data,
    input  logic                    [  bdc_pkg::COPIES-1:0] frame_release,
    output logic                                            frame_too_long
);

  import bdc_pkg::*;

  // Queues whose fill level is not needed leave the count open.
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned MaxFrameWords = (MAX_FRAME_BYTES + WORD_BYTES - 1) / WORD_BYTES;
  localparam int unsigned MaxFrames = Cfg.tx_memory_bytes / MIN_FRAME_BYTES;
  localparam int unsigned RecordDepth = 1 << $clog2(MaxFrames);
  localparam int unsigned RecordCountWidth = $clog2(RecordDepth + 1);
  localparam int unsigned JobDepth = 2;
  localparam int unsigned DescDepth = 4;
  localparam int unsigned DescCountWidth = $clog2(DescDepth + 1);
  localparam int unsigned LineDepth = 8;
  localparam int unsigned LineCountWidth = $clog2(LineDepth + 1);
  localparam int unsigned LaunchDepth = 4;
  localparam int unsigned HeaderChunks = 6;
  localparam int unsigned WordsWidth = $clog2(MaxFrameWords + 1);
  localparam int unsigned PointerWidth = FrameAddressWidth + 1;

  // The frame must be handed over this long before its launch time, which
  // covers the transmit mux, the MAC FIFO and its clock crossing.
  localparam logic [31:0] LaunchMarginNs = 32'd256;

  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [CYCLE_W-1:0] cycle;
    logic [NS_W-1:0]    launch_ns;
    logic [COUNT_W-1:0] launch_count;
    logic [COPIES-1:0]  copies;
    logic               bank;
    logic [EPOCH_W-1:0] epoch;
    logic [TAG_W-1:0]   tag;
    logic [GEN_W-1:0]   gen;
    logic               tag_ok;
    logic               no_count;
    logic [DESC_W-1:0]  first_desc;
    logic [DESC_W:0]    desc_count;
  } job_t;

  typedef struct packed {
    logic [WordsWidth-1:0] words;
    logic [COPIES-1:0]     copies;
  } record_t;

  // tag allocation and slot read

  typedef enum logic [1:0] {
    ALLOC_IDLE,
    ALLOC_WAIT,
    ALLOC_PUSH
  } alloc_e;

  alloc_e                      alloc_state_q;
  build_req_t                  alloc_req_q;
  logic                        tag_sent_q;
  logic                        tag_got_q;
  logic                        slot_got_q;
  logic                        slot_read_sent_q;
  tag_alloc_rsp_t              tag_q;
  logic                        slot_valid_q;
  logic           [DESC_W-1:0] slot_first_q;
  logic           [  DESC_W:0] slot_count_q;
  logic                        alloc_slot_read;
  logic                        job_in_ready;
  logic                        job_in_valid;
  job_t                        job_in;

  logic                        table_owner_slot_q;
  logic                        fetch_bank_q;
  logic                        table_fire;
  logic                        desc_read;
  logic           [DESC_W-1:0] desc_read_index;

  assign build_req_ready = alloc_state_q == ALLOC_IDLE;
  assign tag_req_valid   = alloc_state_q == ALLOC_WAIT && !tag_sent_q;
  assign alloc_slot_read = alloc_state_q == ALLOC_WAIT && !slot_read_sent_q;

  always_comb begin
    tag_req = '0;
    tag_req.kind = KIND_CYCLIC;
    tag_req.slot = alloc_req_q.slot;
    tag_req.cycle = alloc_req_q.cycle;
    tag_req.bank = alloc_req_q.bank;
    tag_req.launch_ns = alloc_req_q.launch_ns;
    tag_req.epoch = alloc_req_q.epoch;
    tag_req.expected = alloc_req_q.copies;
    tag_req.broken = alloc_req_q.broken;
  end

  // the slot read takes the table port ahead of descriptor reads
  assign table_read_valid = alloc_slot_read || desc_read;
  always_comb begin
    table_read = '0;
    table_read.kind = alloc_slot_read ? TABLE_SLOT : TABLE_DESC;
    table_read.bank = alloc_slot_read ? alloc_req_q.bank : fetch_bank_q;
    table_read.index = alloc_slot_read ? DESC_W'(alloc_req_q.slot) : desc_read_index;
  end
  assign table_fire = table_read_valid && table_read_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_state_q <= ALLOC_IDLE;
      alloc_req_q <= '0;
      tag_sent_q <= 1'b0;
      tag_got_q <= 1'b0;
      slot_got_q <= 1'b0;
      slot_read_sent_q <= 1'b0;
      tag_q <= '0;
      slot_valid_q <= 1'b0;
      slot_first_q <= '0;
      slot_count_q <= '0;
      table_owner_slot_q <= 1'b0;
    end else begin
      if (table_fire) begin
        table_owner_slot_q <= alloc_slot_read;
      end
      case (alloc_state_q)
        ALLOC_IDLE: begin
          if (build_req_valid) begin
            alloc_req_q <= build_req;
            tag_sent_q <= 1'b0;
            tag_got_q <= 1'b0;
            slot_got_q <= 1'b0;
            slot_read_sent_q <= 1'b0;
            alloc_state_q <= ALLOC_WAIT;
          end
        end
        ALLOC_WAIT: begin
          if (tag_req_valid && tag_req_ready) begin
            tag_sent_q <= 1'b1;
          end
          if (tag_rsp_valid) begin
            tag_got_q <= 1'b1;
            tag_q <= tag_rsp;
          end
          if (alloc_slot_read && table_fire) begin
            slot_read_sent_q <= 1'b1;
          end
          if (table_data_valid && table_owner_slot_q) begin
            slot_got_q   <= 1'b1;
            slot_valid_q <= table_data.slot.valid;
            slot_first_q <= table_data.slot.first_desc;
            slot_count_q <= table_data.slot.desc_count;
          end
          if (tag_got_q && slot_got_q) begin
            alloc_state_q <= ALLOC_PUSH;
          end
        end
        ALLOC_PUSH: begin
          if (job_in_ready) begin
            alloc_state_q <= ALLOC_IDLE;
          end
        end
        default: begin
          alloc_state_q <= ALLOC_IDLE;
        end
      endcase
    end
  end

  always_comb begin
    job_in.slot = alloc_req_q.slot;
    job_in.cycle = alloc_req_q.cycle;
    job_in.launch_ns = alloc_req_q.launch_ns;
    job_in.launch_count = alloc_req_q.launch_count;
    job_in.copies = alloc_req_q.copies;
    job_in.bank = alloc_req_q.bank;
    job_in.epoch = alloc_req_q.epoch;
    job_in.tag = tag_q.tag;
    job_in.gen = tag_q.gen;
    job_in.tag_ok = tag_q.ok;
    job_in.no_count = alloc_req_q.no_count;
    job_in.first_desc = slot_first_q;
    job_in.desc_count = slot_valid_q ? slot_count_q : '0;
  end
  assign job_in_valid = alloc_state_q == ALLOC_PUSH;

  logic job_valid;
  logic job_pop;
  job_t job_out;

  bdc_fifo #(
      .data_t(job_t),
      .DEPTH (JobDepth)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (job_in_valid),
      .in_ready (job_in_ready),
      .in_data  (job_in),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data (job_out),
      .count    ()               // fill level unused
  );

  // descriptor fetch

  logic                           fetch_busy_q;
  logic      [        DESC_W-1:0] fetch_index_q;
  logic      [          DESC_W:0] fetch_remaining_q;
  logic                           fetch_inflight_q;
  logic                           frame_job_ready;
  logic      [DescCountWidth-1:0] desc_count;
  logic                           desc_in_ready;
  logic                           desc_valid;
  logic                           desc_pop;
  bdc_desc_t                      desc_out;
  logic                           desc_return;

  assign job_pop = job_valid && !fetch_busy_q && frame_job_ready;
  assign desc_read = fetch_busy_q && !alloc_slot_read &&
      (32'(desc_count) + 32'(fetch_inflight_q) < DescDepth);
  assign desc_read_index = fetch_index_q;
  assign desc_return = table_data_valid && !table_owner_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_busy_q <= 1'b0;
      fetch_bank_q <= 1'b0;
      fetch_index_q <= '0;
      fetch_remaining_q <= '0;
      fetch_inflight_q <= 1'b0;
    end else begin
      fetch_inflight_q <= desc_read && table_fire;
      if (job_pop) begin
        fetch_busy_q <= job_out.tag_ok && !job_out.no_count && job_out.desc_count != '0;
        fetch_index_q <= job_out.first_desc;
        fetch_bank_q <= job_out.bank;
        fetch_remaining_q <= job_out.desc_count;
      end else if (desc_read && table_fire) begin
        fetch_index_q <= fetch_index_q + 1'b1;
        fetch_remaining_q <= fetch_remaining_q - 1'b1;
        if (fetch_remaining_q == 1) begin
          fetch_busy_q <= 1'b0;
        end
      end
    end
  end

  // frame jobs wait for the generator while descriptors run ahead
  logic frame_job_valid;
  logic frame_job_pop;
  job_t frame_job;

  bdc_fifo #(
      .data_t(job_t),
      .DEPTH (JobDepth)
  ) u_frame_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (job_pop),
      .in_ready (frame_job_ready),
      .in_data  (job_out),
      .out_valid(frame_job_valid),
      .out_ready(frame_job_pop),
      .out_data (frame_job),
      .count    ()                  // fill level unused
  );

  bdc_fifo #(
      .data_t(bdc_desc_t),
      .DEPTH (DescDepth)
  ) u_descs (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (desc_return),
      .in_ready (desc_in_ready),
      .in_data  (table_data.desc),
      .out_valid(desc_valid),
      .out_ready(desc_pop),
      .out_data (desc_out),
      .count    (desc_count)
  );

  // image line requests

  logic                            request_busy_q;
  logic       [  IMAGE_LINE_W-1:0] request_line_q;
  logic       [               7:0] request_lines_q;
  logic       [LineCountWidth-1:0] line_outstanding_q;
  logic       [LineCountWidth-1:0] line_count;
  logic                            line_in_ready;
  logic                            line_valid;
  logic                            line_pop;
  image_rsp_t                      line_out;
  logic                            desc_stage_ready;
  logic       [              11:0] first_span;
  logic       [               7:0] first_lines;
  logic                            image_fire;

  assign first_span = 12'(desc_out.out_offset[3:0]) + 12'(desc_out.out_len) + 12'd15;
  assign first_lines = 8'(first_span >> 4);
  assign desc_pop = desc_valid && !request_busy_q && desc_stage_ready;
  assign image_req_valid = request_busy_q &&
      (32'(line_count) + 32'(line_outstanding_q) < LineDepth);
  assign image_fire = image_req_valid && image_req_ready;

  always_comb begin
    image_req = '0;
    image_req.write = 1'b0;
    image_req.line = request_line_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_busy_q <= 1'b0;
      request_line_q <= '0;
      request_lines_q <= '0;
      line_outstanding_q <= '0;
    end else begin
      line_outstanding_q <= line_outstanding_q + LineCountWidth'(image_fire) -
          LineCountWidth'(image_rsp_valid);
      if (desc_pop) begin
        request_busy_q  <= desc_out.out_len != '0;
        request_line_q  <= desc_out.out_offset[IMAGE_ADDR_W-1:4];
        request_lines_q <= first_lines;
      end else if (image_fire) begin
        request_line_q  <= request_line_q + 1'b1;
        request_lines_q <= request_lines_q - 1'b1;
        if (request_lines_q == 8'd1) begin
          request_busy_q <= 1'b0;
        end
      end
    end
  end

  logic      dg_valid;
  logic      dg_pop;
  bdc_desc_t dg_out;

  bdc_fifo #(
      .data_t(bdc_desc_t),
      .DEPTH (DescDepth)
  ) u_datagrams (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (desc_pop),
      .in_ready (desc_stage_ready),
      .in_data  (desc_out),
      .out_valid(dg_valid),
      .out_ready(dg_pop),
      .out_data (dg_out),
      .count    ()                   // fill level unused
  );

  bdc_fifo #(
      .data_t(image_rsp_t),
      .DEPTH (LineDepth)
  ) u_lines (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (image_rsp_valid),
      .in_ready (line_in_ready),
      .in_data  (image_rsp),
      .out_valid(line_valid),
      .out_ready(line_pop),
      .out_data (line_out),
      .count    (line_count)
  );

  // frame generator

  typedef enum logic [4:0] {
    GEN_IDLE,
    GEN_SPACE,
    GEN_HEADER,
    GEN_TIME_WAIT,
    GEN_TIME,
    GEN_SYS_LOAD,
    GEN_SYS_HEADER,
    GEN_SYS_DATA,
    GEN_BLOCK_END,
    GEN_DG_LOAD,
    GEN_DG_HEADER,
    GEN_OUTPUT,
    GEN_ZEROS,
    GEN_PAD,
    GEN_FLUSH,
    GEN_FINAL,
    GEN_DEADLINE_LOW,
    GEN_DEADLINE_HIGH,
    GEN_COMPARE,
    GEN_DECIDE,
    GEN_REPORT
  } gen_e;

  gen_e                         gen_state_q;
  // the whole job and descriptor are kept, though some fields serve others
  /* verilator lint_off UNUSEDSIGNAL */
  job_t                         frame_q;
  bdc_desc_t                    dg_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [             2:0] part_q;
  logic      [        DESC_W:0] dg_left_q;
  logic      [       LEN_W-1:0] position_q;
  logic      [    DG_LEN_W-1:0] area_q;
  logic      [    DG_LEN_W-1:0] out_left_q;
  logic      [             3:0] line_byte_q;
  logic      [      DG_LEN_W:0] zeros_left_q;
  logic                         too_long_q;
  logic      [            32:0] deadline_low_q;
  logic      [            31:0] deadline_high_q;
  logic                         late_high_q;
  logic                         equal_high_q;
  logic                         late_low_q;
  logic                         late;
  // a frame found late or of an old epoch is walked to its end unwritten
  logic                         discard_q;
  logic                         deadline_known_q;
  logic      [             1:0] deadline_age_q;
  logic                         stale_q;
  // The scheduler records a step one cycle after the epoch changes, so the
  // epoch is compared one cycle late to meet that record.
  logic      [     EPOCH_W-1:0] epoch_late_q;
  logic                         drop_now;
  logic      [             4:0] skip_bytes;
  logic      [      COPIES-1:0] report_left_q;
  logic      [PointerWidth-1:0] write_pointer_q;
  logic      [PointerWidth-1:0] free_pointer_q;
  logic      [PointerWidth-1:0] used_words;
  logic                         space_ok;

  // block datagrams of a system frame
  logic                         system_q;
  logic                         time_q;
  logic                         in_block_q;
  logic      [ SYS_SOURCES-1:0] sources_q;
  logic      [ SYS_SOURCES-1:0] sources_left;
  logic                         source_q;
  logic                         source_pick;
  sys_dg_t                      sys_dg_q;
  logic      [             3:0] time_part_q;
  logic      [             7:0] time_byte      [2*TIME_DG_BYTES];
  logic [DG_HEADER_BYTES-1:0][7:0] sys_byte;
  logic                         sys_more;
  logic                         egress_valid_q;
  logic      [        NS_W-1:0] egress_ns_q       [COPIES];

  logic                         chunk_valid;
  logic                         chunk_counted;
  logic      [      WORD_W-1:0] chunk_data;
  logic      [             2:0] chunk_bytes;
  logic                         flush_packer;
  logic                         packer_empty;
  logic      [  WordsWidth-1:0] packer_words;

  logic      [             7:0] header_byte       [ETH_HEADER_BYTES + FB_HEADER_BYTES];
  logic [DG_HEADER_BYTES-1:0][7:0] dg_byte;
  logic      [            15:0] tag_word;
  logic      [            15:0] area_word;
  logic                         more_follows;
  logic      [             2:0] output_bytes;
  logic      [             4:0] line_room;
  logic      [      WORD_W-1:0] line_shifted;
  logic      [       LEN_W-1:0] frame_bytes;
  logic      [       LEN_W-1:0] position_next;
  logic                         launch_room;
  logic                         record_in_ready;
  logic                         launch_push;
  logic      [      COPIES-1:0] launch_fifo_ready;
  logic                         report_in_ready;

  // The deadline is formed when a frame is taken and compared every cycle
  // from then on, so the frame is dropped as soon as it is late.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deadline_high_q <= '0;
      late_high_q <= 1'b0;
      equal_high_q <= 1'b0;
      late_low_q <= 1'b0;
      stale_q <= 1'b0;
      epoch_late_q <= '0;
      deadline_age_q <= '0;
      deadline_known_q <= 1'b0;
    end else begin
      deadline_high_q <= frame_q.launch_ns[NS_W-1:32] - 32'(deadline_low_q[32]);
      late_high_q <= now_ns[NS_W-1:32] > deadline_high_q;
      equal_high_q <= now_ns[NS_W-1:32] == deadline_high_q;
      late_low_q <= now_ns[31:0] >= deadline_low_q[31:0];
      epoch_late_q <= epoch;
      stale_q <= frame_q.epoch != epoch_late_q &&
          !kept_over_step(step_keep, step_epoch, step_cycle, frame_q.epoch, frame_q.cycle);
      if (gen_state_q == GEN_IDLE) begin
        deadline_age_q <= '0;
        deadline_known_q <= 1'b0;
      end else if (deadline_age_q != 2'd3) begin
        deadline_age_q <= deadline_age_q + 1'b1;
      end else begin
        deadline_known_q <= 1'b1;
      end
    end
  end

  assign drop_now = deadline_known_q && frame_q.tag_ok &&
      (late_high_q || (equal_high_q && late_low_q) || stale_q);

  always_comb begin
    skip_bytes = line_room;
    if (out_left_q < DG_LEN_W'(line_room)) begin
      skip_bytes = 5'(out_left_q);
    end
  end

  assign used_words = write_pointer_q - free_pointer_q;
  assign space_ok   = 32'(used_words) + MaxFrameWords <= FrameWords;

  // fieldbus header, copy P, hop count zero
  assign tag_word   = {ring, 1'b0, frame_q.gen, frame_q.tag};
  assign area_word  = {1'b1, 1'b0, 3'b000, area_q};

  always_comb begin
    for (int i = 0; i < 6; i++) begin
      header_byte[i]   = ctrl.destination_mac[8*(5-i)+:8];
      header_byte[6+i] = ctrl.source_mac[8*(5-i)+:8];
    end
    header_byte[12] = ctrl.ethertype[15:8];
    header_byte[13] = ctrl.ethertype[7:0];
    header_byte[14] = tag_word[7:0];
    header_byte[15] = tag_word[15:8];
    header_byte[16] = 8'h00;
    header_byte[17] = 8'h00;
    header_byte[18] = area_word[7:0];
    header_byte[19] = area_word[15:8];
    header_byte[20] = frame_q.cycle[7:0];
    header_byte[21] = frame_q.cycle[15:8];
  end

  assign more_follows = dg_left_q != 1;

  // source datagram at byte 22 and main-time datagram at byte 42
  always_comb begin
    for (int i = 0; i < 2 * TIME_DG_BYTES; i++) begin
      time_byte[i] = 8'h00;
    end
    for (int d = 0; d < 2; d++) begin
      time_byte[d*TIME_DG_BYTES] = CMD_REF_TIME;
      time_byte[d*TIME_DG_BYTES+6] = 8'd8;
      for (int b = 0; b < 8; b++) begin
        time_byte[d*TIME_DG_BYTES+10+b] = egress_ns_q[0][8*b+:8];
      end
    end
    time_byte[1] = 8'h80;
    time_byte[2] = ref_address[7:0];
    time_byte[3] = ref_address[15:8];
    time_byte[TIME_DG_BYTES+1] = {sources_q != '0 || dg_left_q != '0, 7'b0};
    time_byte[TIME_DG_BYTES+2] = 8'hFF;
    time_byte[TIME_DG_BYTES+3] = 8'hFF;
  end

  // queued datagrams, first source first
  assign source_pick = !sources_q[0];
  always_comb begin
    sources_left = sources_q;
    sources_left[source_q] = 1'b0;
  end
  assign sys_more = !sys_dg_q.last || sources_left != '0 || dg_left_q != '0;

  // datagram header bytes, for queued and table datagrams
  function automatic logic [DG_HEADER_BYTES-1:0][7:0] datagram_header(
      input bdc_cmd_e command, input logic more, input logic [31:0] address,
      input logic [DG_LEN_W-1:0] out_len, input logic [DG_LEN_W-1:0] in_len);
    logic [DG_HEADER_BYTES-1:0][7:0] header;
    header[0] = command;
    header[1] = {more, 7'b0};
    header[2] = address[7:0];
    header[3] = address[15:8];
    header[4] = address[23:16];
    header[5] = address[31:24];
    header[6] = out_len[7:0];
    header[7] = 8'(out_len[DG_LEN_W-1:8]);
    header[8] = in_len[7:0];
    header[9] = 8'(in_len[DG_LEN_W-1:8]);
    return header;
  endfunction

  assign sys_byte = datagram_header(sys_dg_q.command, sys_more, sys_dg_q.address,
                                    sys_dg_q.out_len, sys_dg_q.in_len);
  assign dg_byte = datagram_header(dg_q.command, more_follows, dg_q.address, dg_q.out_len,
                                   dg_q.in_len);

  // output bytes come from the current line at any byte alignment
  assign line_room = 5'd16 - 5'(line_byte_q);
  assign line_shifted = WORD_W'(line_out.rdata >> {line_byte_q, 3'b000});

  always_comb begin
    output_bytes = 3'd4;
    if (line_room < 5'd4) begin
      output_bytes = 3'(line_room);
    end
    if (out_left_q < DG_LEN_W'(output_bytes)) begin
      output_bytes = 3'(out_left_q);
    end
  end

  always_comb begin
    chunk_valid = 1'b0;
    chunk_data = '0;
    chunk_bytes = 3'd4;
    line_pop = 1'b0;
    dg_pop = 1'b0;
    case (gen_state_q)
      GEN_HEADER: begin
        chunk_valid = 1'b1;
        for (int b = 0; b < 4; b++) begin
          if (32'(part_q) * 4 + b < ETH_HEADER_BYTES + FB_HEADER_BYTES) begin
            chunk_data[8*b+:8] = header_byte[32'(part_q)*4+b];
          end
        end
        chunk_bytes = (part_q == 3'(HeaderChunks - 1)) ? 3'd2 : 3'd4;
      end
      GEN_TIME: begin
        chunk_valid = 1'b1;
        for (int b = 0; b < 4; b++) begin
          if (32'(time_part_q) * 4 + b < 2 * TIME_DG_BYTES) begin
            chunk_data[8*b+:8] = time_byte[32'(time_part_q)*4+b];
          end
        end
      end
      GEN_SYS_HEADER: begin
        chunk_valid = 1'b1;
        for (int b = 0; b < 4; b++) begin
          if (32'(part_q) * 4 + b < DG_HEADER_BYTES) begin
            chunk_data[8*b+:8] = sys_byte[32'(part_q)*4+b];
          end
        end
        chunk_bytes = (part_q == 3'd2) ? 3'd2 : 3'd4;
      end
      GEN_SYS_DATA: begin
        chunk_valid = 1'b1;
        chunk_data = sys_data[source_q];
        chunk_bytes = (out_left_q < 4) ? 3'(out_left_q) : 3'd4;
      end
      GEN_DG_LOAD: begin
        dg_pop = dg_valid;
      end
      GEN_DG_HEADER: begin
        chunk_valid = 1'b1;
        for (int b = 0; b < 4; b++) begin
          if (32'(part_q) * 4 + b < DG_HEADER_BYTES) begin
            chunk_data[8*b+:8] = dg_byte[32'(part_q)*4+b];
          end
        end
        chunk_bytes = (part_q == 3'd2) ? 3'd2 : 3'd4;
      end
      GEN_OUTPUT: begin
        chunk_valid = line_valid;
        chunk_data = line_shifted;
        chunk_bytes = output_bytes;
        line_pop = line_valid && (5'(line_byte_q) + 5'(output_bytes) == 5'd16 ||
                                  out_left_q == DG_LEN_W'(output_bytes));
      end
      GEN_ZEROS: begin
        chunk_valid = 1'b1;
        chunk_bytes = (zeros_left_q < 4) ? 3'(zeros_left_q) : 3'd4;
      end
      GEN_PAD: begin
        chunk_valid = position_q < LEN_W'(MIN_FRAME_BYTES);
        chunk_bytes = (LEN_W'(MIN_FRAME_BYTES) - position_q < 4) ?
            3'(LEN_W'(MIN_FRAME_BYTES) - position_q) : 3'd4;
      end
      default: begin
      end
    endcase

    // A dropped frame writes nothing and takes the rest of a line at once.
    // Its position still counts, so the block record keeps its length.
    chunk_counted = chunk_valid;
    if (discard_q) begin
      chunk_valid = 1'b0;
      if (gen_state_q == GEN_OUTPUT) begin
        line_pop = line_valid && (5'(line_byte_q) + skip_bytes == 5'd16 ||
                                  out_left_q == DG_LEN_W'(skip_bytes));
      end
    end
  end

  always_comb begin
    sys_dg_ready = '0;
    sys_data_ready = '0;
    if (gen_state_q == GEN_SYS_LOAD && sources_q != '0) begin
      sys_dg_ready[source_pick] = 1'b1;
    end
    if (gen_state_q == GEN_SYS_DATA) begin
      sys_data_ready[source_q] = 1'b1;
    end
  end

  assign position_next = position_q + LEN_W'(chunk_bytes);
  assign frame_bytes = (position_q < LEN_W'(MIN_FRAME_BYTES)) ? LEN_W'(MIN_FRAME_BYTES) : position_q;
  assign frame_job_pop = gen_state_q == GEN_IDLE && frame_job_valid;
  assign flush_packer = gen_state_q == GEN_FLUSH;

  // late unless the split compare shows time still short of the deadline
  assign late = too_long_q || late_high_q || (equal_high_q && late_low_q) || discard_q || stale_q;

  always_comb begin
    launch_room = record_in_ready;
    for (int c = 0; c < COPIES; c++) begin
      if (frame_q.copies[c] && !launch_fifo_ready[c]) begin
        launch_room = 1'b0;
      end
    end
  end
  assign launch_push = gen_state_q == GEN_DECIDE && !late && launch_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_state_q <= GEN_IDLE;
      frame_q <= '0;
      dg_q <= '0;
      part_q <= '0;
      dg_left_q <= '0;
      position_q <= '0;
      area_q <= '0;
      out_left_q <= '0;
      line_byte_q <= '0;
      zeros_left_q <= '0;
      too_long_q <= 1'b0;
      deadline_low_q <= '0;
      discard_q <= 1'b0;
      report_left_q <= '0;
      write_pointer_q <= '0;
      build_done <= 1'b0;
      frame_too_long <= 1'b0;
      system_q <= 1'b0;
      time_q <= 1'b0;
      in_block_q <= 1'b0;
      sources_q <= '0;
      source_q <= 1'b0;
      sys_dg_q <= '0;
      time_part_q <= '0;
    end else begin
      build_done <= 1'b0;
      frame_too_long <= 1'b0;

      if (chunk_counted) begin
        position_q <= position_next;
        if (position_next > LEN_W'(MAX_FRAME_BYTES)) begin
          too_long_q <= 1'b1;
        end
      end

      if (gen_state_q inside {GEN_SPACE, GEN_HEADER, GEN_TIME_WAIT, GEN_TIME, GEN_SYS_LOAD,
                              GEN_SYS_HEADER, GEN_SYS_DATA, GEN_BLOCK_END, GEN_DG_LOAD,
                              GEN_DG_HEADER, GEN_OUTPUT, GEN_ZEROS, GEN_PAD} && drop_now) begin
        discard_q <= 1'b1;
      end

      case (gen_state_q)
        GEN_IDLE: begin
          discard_q <= 1'b0;
          if (frame_job_valid) begin
            frame_q <= frame_job;
            deadline_low_q <= {1'b0, frame_job.launch_ns[31:0]} - {1'b0, LaunchMarginNs};
            dg_left_q <= frame_job.desc_count;
            part_q <= '0;
            position_q <= '0;
            too_long_q <= 1'b0;
            report_left_q <= frame_job.copies;
            system_q <= frame_job.slot == '0;
            time_q <= frame_job.slot == '0 && time_dgs;
            sources_q <= frame_job.slot == '0 ? sys_dg_valid : '0;
            gen_state_q <= frame_job.tag_ok && !frame_job.no_count ? GEN_SPACE : GEN_REPORT;
          end
        end
        GEN_SPACE: begin
          if (space_ok || discard_q) begin
            gen_state_q <= GEN_HEADER;
          end
        end
        GEN_HEADER: begin
          part_q <= part_q + 1'b1;
          if (part_q == 3'(HeaderChunks - 1)) begin
            area_q <= '0;
            in_block_q <= system_q;
            time_part_q <= '0;
            if (time_q) begin
              gen_state_q <= GEN_TIME_WAIT;
            end else if (system_q) begin
              gen_state_q <= GEN_SYS_LOAD;
            end else begin
              gen_state_q <= (dg_left_q == '0) ? GEN_PAD : GEN_DG_LOAD;
            end
          end
        end
        GEN_TIME_WAIT: begin
          if (egress_valid_q || discard_q) begin
            gen_state_q <= GEN_TIME;
          end
        end
        GEN_TIME: begin
          time_part_q <= time_part_q + 1'b1;
          if (time_part_q == 4'd9) begin
            area_q <= DG_LEN_W'(position_next - LEN_W'(DG_AREA_OFFSET));
            gen_state_q <= GEN_SYS_LOAD;
          end
        end
        GEN_SYS_LOAD: begin
          if (sources_q == '0) begin
            gen_state_q <= GEN_BLOCK_END;
          end else if (sys_dg_valid[source_pick]) begin
            sys_dg_q <= sys_dg[source_pick];
            source_q <= source_pick;
            part_q <= '0;
            if (sys_dg[source_pick].last) begin
              sources_q[source_pick] <= 1'b0;
            end
            gen_state_q <= GEN_SYS_HEADER;
          end
        end
        GEN_SYS_HEADER: begin
          part_q <= part_q + 1'b1;
          if (part_q == 3'd2) begin
            out_left_q   <= sys_dg_q.out_len;
            zeros_left_q <= (DG_LEN_W + 1)'(sys_dg_q.in_len) + (DG_LEN_W + 1)'(WKC_BYTES);
            gen_state_q  <= (sys_dg_q.out_len != '0) ? GEN_SYS_DATA : GEN_ZEROS;
          end
        end
        GEN_SYS_DATA: begin
          out_left_q <= out_left_q - DG_LEN_W'(chunk_bytes);
          if (out_left_q <= 4) begin
            gen_state_q <= GEN_ZEROS;
          end
        end
        GEN_BLOCK_END: begin
          in_block_q <= 1'b0;
          gen_state_q <= (dg_left_q == '0) ? GEN_PAD : GEN_DG_LOAD;
        end
        GEN_DG_LOAD: begin
          if (dg_valid) begin
            dg_q <= dg_out;
            part_q <= '0;
            gen_state_q <= GEN_DG_HEADER;
          end
        end
        GEN_DG_HEADER: begin
          part_q <= part_q + 1'b1;
          if (part_q == 3'd2) begin
            out_left_q   <= dg_q.out_len;
            line_byte_q  <= dg_q.out_offset[3:0];
            zeros_left_q <= (DG_LEN_W + 1)'(dg_q.in_len) + (DG_LEN_W + 1)'(WKC_BYTES);
            gen_state_q  <= (dg_q.out_len != '0) ? GEN_OUTPUT : GEN_ZEROS;
          end
        end
        GEN_OUTPUT: begin
          if (line_valid && discard_q) begin
            line_byte_q <= line_byte_q + 4'(skip_bytes);
            out_left_q  <= out_left_q - DG_LEN_W'(skip_bytes);
            if (out_left_q == DG_LEN_W'(skip_bytes)) begin
              gen_state_q <= GEN_ZEROS;
            end
          end else if (line_valid) begin
            line_byte_q <= line_byte_q + 4'(output_bytes);
            out_left_q  <= out_left_q - DG_LEN_W'(output_bytes);
            if (out_left_q == DG_LEN_W'(output_bytes)) begin
              gen_state_q <= GEN_ZEROS;
            end
          end
        end
        GEN_ZEROS: begin
          zeros_left_q <= zeros_left_q - (DG_LEN_W + 1)'(chunk_bytes);
          if (zeros_left_q <= 4 || (discard_q && !in_block_q)) begin
            area_q <= DG_LEN_W'(position_next - LEN_W'(DG_AREA_OFFSET));
            if (in_block_q) begin
              gen_state_q <= GEN_SYS_LOAD;
            end else begin
              dg_left_q <= dg_left_q - 1'b1;
              gen_state_q <= (dg_left_q == 1) ? GEN_PAD : GEN_DG_LOAD;
            end
          end
        end
        GEN_PAD: begin
          if (position_q >= LEN_W'(MIN_FRAME_BYTES) || discard_q) begin
            gen_state_q <= GEN_FLUSH;
          end
        end
        GEN_FLUSH: begin
          gen_state_q <= GEN_FINAL;
        end
        // the compare runs on, and these stages give it the time of the
        // final header word
        GEN_FINAL: begin
          gen_state_q <= GEN_DEADLINE_LOW;
        end
        GEN_DEADLINE_LOW: begin
          gen_state_q <= GEN_DEADLINE_HIGH;
        end
        GEN_DEADLINE_HIGH: begin
          gen_state_q <= GEN_COMPARE;
        end
        GEN_COMPARE: begin
          frame_too_long <= too_long_q;
          gen_state_q <= GEN_DECIDE;
        end
        GEN_DECIDE: begin
          if (late) begin
            gen_state_q <= GEN_REPORT;
          end else if (launch_room) begin
            write_pointer_q <= write_pointer_q + PointerWidth'(packer_words);
            build_done <= 1'b1;
            gen_state_q <= GEN_IDLE;
          end
        end
        GEN_REPORT: begin
          if (report_in_ready) begin
            for (int c = 0; c < COPIES; c++) begin
              if (report_left_q[c] && (report_left_q & ((COPIES'(1) << c) - 1'b1)) == '0) begin
                report_left_q[c] <= 1'b0;
              end
            end
            if ((report_left_q & (report_left_q - 1'b1)) == '0) begin
              build_done  <= 1'b1;
              gen_state_q <= GEN_IDLE;
            end
          end
        end
        default: begin
          gen_state_q <= GEN_IDLE;
        end
      endcase
    end
  end

  // layout of the block datagrams, for the check of the returns
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_record_valid <= 1'b0;
      block_record <= '0;
    end else begin
      block_record_valid <= gen_state_q == GEN_BLOCK_END;
      if (gen_state_q == GEN_BLOCK_END) begin
        block_record.cycle <= frame_q.cycle;
        block_record.time_dgs <= time_q;
        block_record.bytes <= BLOCK_BYTES_W'(position_q - LEN_W'(DG_AREA_OFFSET));
      end
    end
  end

  // egress time of a system frame: the system time of its launch count plus
  // the port's latency, rounded to ns; the latency with its rounding half is
  // registered first, since it comes from a register. The first byte after
  // the SFD goes out eight counts after the launch count, and those 64 ns are
  // added with the latency rather than to the count, which keeps the add out
  // of the converter's first stage.
  localparam logic [31:0] SfdLead = 8 * PREAMBLE_BYTES * 256;
  logic                   convert_valid;
  logic                   convert_valid_q;
  logic [    COUNT_W-1:0] convert_count_q;
  map_t                   convert_map_q;
  logic                   convert_rsp_valid;
  // the transmit map is valid while the ring launches, so ok is not checked
  /* verilator lint_off UNUSEDSIGNAL */
  bdc_count_to_time_rsp_t convert_rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   fine_valid_q;
  logic [           23:0] fine_q            [COPIES];
  logic [           31:0] latency_q         [COPIES];
  logic [      NS_W-1:0] coarse_q;

  assign convert_valid = gen_state_q == GEN_IDLE && frame_job_valid && frame_job.slot == '0;

  // The request is registered with the map of its cycle, which keeps the job
  // queue's read and the time base's wires out of the converter's first
  // subtract.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      convert_valid_q <= 1'b0;
      convert_count_q <= '0;
      convert_map_q <= '0;
    end else begin
      convert_valid_q <= convert_valid;
      if (convert_valid) begin
        convert_count_q <= frame_job.launch_count;
        convert_map_q <= tx_map;
      end
    end
  end

  bdc_count_to_time #(
      .map_t(map_t),
      .req_t(bdc_count_to_time_req_t),
      .rsp_t(bdc_count_to_time_rsp_t)
  ) u_egress (
      .clk      (clk),
      .rst_n    (rst_n),
      .map      (convert_map_q),
      .req_valid(convert_valid_q),
      .req      (bdc_count_to_time_req_t'(convert_count_q)),
      .rsp_valid(convert_rsp_valid),
      .rsp      (convert_rsp)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fine_valid_q <= 1'b0;
      coarse_q <= '0;
      egress_valid_q <= 1'b0;
      for (int c = 0; c < COPIES; c++) begin
        fine_q[c] <= '0;
        latency_q[c] <= '0;
        egress_ns_q[c] <= '0;
      end
    end else begin
      fine_valid_q <= convert_rsp_valid;
      if (convert_rsp_valid) begin
        coarse_q <= convert_rsp.at.ns;
      end
      if (convert_valid) begin
        egress_valid_q <= 1'b0;
      end else if (fine_valid_q) begin
        egress_valid_q <= 1'b1;
      end
      for (int c = 0; c < COPIES; c++) begin
        latency_q[c] <= 32'(tx_latency[c]) + SfdLead + 32'h80;
        if (convert_rsp_valid) begin
          fine_q[c] <= 24'(({convert_rsp.at.ns[23:0], convert_rsp.at.frac[31:24]} + latency_q[c]) >>
                           8);
        end
        if (!convert_valid && fine_valid_q) begin
          egress_ns_q[c] <= {coarse_q[NS_W-1:24] + (NS_W - 24)'(fine_q[c] < coarse_q[23:0]),
                             fine_q[c]};
        end
      end
    end
  end

  // word packer and frame memory

  logic [                 23:0] residue_q;
  logic [                  1:0] residue_bytes_q;
  logic [       WordsWidth-1:0] word_index_q;
  logic [                 55:0] merged;
  logic [                  3:0] merged_bytes;
  logic [           WORD_W-1:0] chunk_masked;
  logic                         pack_write;
  logic                         memory_write;
  logic [FrameAddressWidth-1:0] memory_write_address;
  logic [           WORD_W-1:0] memory_write_data;
  logic                         chunk_accepted;

  assign chunk_accepted = chunk_valid && !too_long_q && position_next <= LEN_W'(MAX_FRAME_BYTES);
  always_comb begin
    chunk_masked = '0;
    for (int b = 0; b < 4; b++) begin
      if (b < 32'(chunk_bytes)) begin
        chunk_masked[8*b+:8] = chunk_data[8*b+:8];
      end
    end
  end
  assign merged = {32'b0, residue_q} | (56'(chunk_masked) << {residue_bytes_q, 3'b000});
  assign merged_bytes = 4'(residue_bytes_q) + 4'(chunk_bytes);
  assign pack_write = chunk_accepted && merged_bytes >= 4'd4;
  assign packer_empty = residue_bytes_q == '0;
  assign packer_words = word_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      residue_q <= '0;
      residue_bytes_q <= '0;
      word_index_q <= '0;
    end else if (gen_state_q == GEN_IDLE) begin
      residue_q <= '0;
      residue_bytes_q <= '0;
      word_index_q <= '0;
    end else if (flush_packer) begin
      if (!packer_empty) begin
        word_index_q <= word_index_q + 1'b1;
      end
      residue_q <= '0;
      residue_bytes_q <= '0;
    end else if (chunk_accepted) begin
      if (pack_write) begin
        word_index_q <= word_index_q + 1'b1;
        residue_q <= merged[55:32];
        residue_bytes_q <= 2'(merged_bytes - 4'd4);
      end else begin
        residue_q <= merged[23:0];
        residue_bytes_q <= 2'(merged_bytes);
      end
    end
  end

  // The area length is known only at the end, so the header word that holds
  // it is written again once the datagrams are done.
  always_comb begin
    memory_write = 1'b0;
    memory_write_address = write_pointer_q[FrameAddressWidth-1:0] +
        FrameAddressWidth'(word_index_q);
    memory_write_data = merged[WORD_W-1:0];
    if (discard_q) begin
      memory_write = 1'b0;
    end else if (gen_state_q == GEN_FINAL) begin
      memory_write = 1'b1;
      memory_write_address = write_pointer_q[FrameAddressWidth-1:0] + FrameAddressWidth'(4);
      memory_write_data = {area_word, 16'h0000};
    end else if (flush_packer) begin
      memory_write = !packer_empty;
      memory_write_data = {8'h00, residue_q};
    end else begin
      memory_write = pack_write;
    end
  end

  // round robin read port; each port's read is registered first, so its ready
  // depends on no input
  logic [FrameAddressWidth-1:0] memory_read_address;
  logic                         memory_read;
  logic                         last_grant_q;
  logic [           COPIES-1:0] grant;
  logic [           COPIES-1:0] request_q;
  logic [FrameAddressWidth-1:0] request_address_q[COPIES];

  always_comb begin
    grant = '0;
    if (request_q[0] && request_q[1]) begin
      grant[last_grant_q?0 : 1] = 1'b1;
    end else begin
      grant = request_q;
    end
  end
  assign frame_read_ready = ~request_q | grant;
  assign memory_read = |grant;
  assign memory_read_address = grant[1] ? request_address_q[1] : request_address_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_grant_q <= 1'b0;
      frame_data_valid <= '0;
      request_q <= '0;
      for (int c = 0; c < COPIES; c++) begin
        request_address_q[c] <= '0;
      end
    end else begin
      if (memory_read) begin
        last_grant_q <= grant[1];
      end
      frame_data_valid <= grant;
      for (int c = 0; c < COPIES; c++) begin
        if (frame_read_valid[c] && frame_read_ready[c]) begin
          request_q[c] <= 1'b1;
          request_address_q[c] <= frame_read_address[c];
        end else if (grant[c]) begin
          request_q[c] <= 1'b0;
        end
      end
    end
  end

  bdc_ram_1r1w #(
      .DEPTH(FrameWords),
      .WIDTH(WORD_W)
  ) u_frames (
      .clk  (clk),
      .rst_n(rst_n),
      .read (memory_read),
      .raddr(memory_read_address),
      .rdata(frame_data),
      .write(memory_write),
      .waddr(memory_write_address),
      .wdata(memory_write_data)
  );

  // launches, reports and release

  launch_t                               launch_in;
  record_t                               record_in;
  logic                                  record_valid;
  logic                                  record_pop;
  record_t                               record_out;
  logic           [RecordCountWidth-1:0] release_count_q[COPIES];
  launch_report_t                        report_in;
  logic           [          COPIES-1:0] report_copy;

  always_comb begin
    launch_in = '0;
    launch_in.base = 16'({write_pointer_q[FrameAddressWidth-1:0], 2'b00});
    launch_in.bytes = frame_bytes;
    launch_in.tag = frame_q.tag;
    launch_in.gen = frame_q.gen;
    launch_in.copies = frame_q.copies;
    launch_in.timed = 1'b1;
    launch_in.launch_count = frame_q.launch_count;
    launch_in.slot = frame_q.slot;
    launch_in.cycle = frame_q.cycle;
    launch_in.launch_ns = frame_q.launch_ns;
    launch_in.time_dgs = time_q;
    launch_in.epoch = frame_q.epoch;
    launch_in.secondary_egress_ns = egress_ns_q[1];
  end

  for (genvar c = 0; c < COPIES; c++) begin : g_launch
    logic    queued_valid;
    logic    queued_ready;
    launch_t queued;

    bdc_fifo #(
        .data_t(launch_t),
        .DEPTH (LaunchDepth)
    ) u_launches (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (launch_push && frame_q.copies[c]),
        .in_ready (launch_fifo_ready[c]),
        .in_data  (launch_in),
        .out_valid(queued_valid),
        .out_ready(queued_ready),
        .out_data (queued),
        .count    ()                                   // fill level unused
    );

    bdc_launch_count #(
        .launch_t(launch_t),
        .map_t   (map_t)
    ) u_count (
        .clk       (clk),
        .rst_n     (rst_n),
        .tx_map    (tx_map),
        .epoch     (epoch),
        .step_keep (step_keep),
        .step_epoch(step_epoch),
        .step_cycle(step_cycle),
        .in_valid (queued_valid),
        .in_ready (queued_ready),
        .in       (queued),
        .out_valid(launch_valid[c]),
        .out_ready(launch_ready[c]),
        .out      (launch[c])
    );
  end

  assign record_in.words  = packer_words;
  assign record_in.copies = frame_q.copies;

  bdc_fifo #(
      .data_t(record_t),
      .DEPTH (RecordDepth)
  ) u_records (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (launch_push),
      .in_ready (record_in_ready),
      .in_data  (record_in),
      .out_valid(record_valid),
      .out_ready(record_pop),
      .out_data (record_out),
      .count    ()                  // fill level unused
  );

  // Each port finishes its frames in order, so a count of releases per port
  // tells when every copy of the oldest frame is done.
  always_comb begin
    record_pop = record_valid;
    for (int c = 0; c < COPIES; c++) begin
      if (record_out.copies[c] && release_count_q[c] == '0) begin
        record_pop = 1'b0;
      end
    end
  end

  for (genvar c = 0; c < COPIES; c++) begin : g_release
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        release_count_q[c] <= '0;
      end else begin
        release_count_q[c] <= release_count_q[c] + RecordCountWidth'(frame_release[c]) -
            RecordCountWidth'(record_pop && record_out.copies[c]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_pointer_q <= '0;
    end else if (record_pop) begin
      free_pointer_q <= free_pointer_q + PointerWidth'(record_out.words);
    end
  end

  // lowest copy still to report
  always_comb begin
    report_copy = report_left_q & ~(report_left_q - 1'b1);
  end

  always_comb begin
    report_in = '0;
    report_in.tag = frame_q.tag;
    report_in.gen = frame_q.gen;
    report_in.copy = report_copy == COPIES'(2);
    report_in.launched = 1'b0;
    report_in.late = frame_q.tag_ok && !frame_q.no_count && !too_long_q;
    report_in.aborted = frame_q.tag_ok && too_long_q;
    report_in.slot = frame_q.slot;
    report_in.cycle = frame_q.cycle;
    report_in.no_tag = !frame_q.tag_ok;
  end

  bdc_fifo #(
      .data_t(launch_report_t),
      .DEPTH (LaunchDepth)
  ) u_reports (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (gen_state_q == GEN_REPORT && report_left_q != '0),
      .in_ready (report_in_ready),
      .in_data  (report_in),
      .out_valid(report_valid),
      .out_ready(report_ready),
      .out_data (report),
      .count    ()                                                   // fill level unused
  );

  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        build_req_valid,
        tag_req_ready,
        tag_rsp_valid,
        table_read_ready,
        table_data_valid,
        image_req_ready,
        image_rsp_valid,
        launch_ready,
        report_ready,
        frame_read_valid,
        frame_release
      }
  ))
  else $error("bdc_frame_builder: unknown control input");

  assert property (@(posedge clk) disable iff (!rst_n)
                   tag_req_valid && !tag_req_ready |=> tag_req_valid && $stable(
      tag_req
  ))
  else $error("bdc_frame_builder: tag request withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n)
                   image_req_valid && !image_req_ready |=> image_req_valid && $stable(
      image_req
  ))
  else $error("bdc_frame_builder: image request withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n)
                   table_read_valid && !table_read_ready |=> table_read_valid)
  else $error("bdc_frame_builder: table read withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n)
                   tag_rsp_valid |-> alloc_state_q == ALLOC_WAIT && tag_sent_q && !tag_got_q)
  else $error("bdc_frame_builder: tag response without a request");

  assert property (@(posedge clk) disable iff (!rst_n) image_rsp_valid |-> line_in_ready &&
                   line_outstanding_q != '0)
  else $error("bdc_frame_builder: image response without a request");

  assert property (@(posedge clk) disable iff (!rst_n) desc_return |-> desc_in_ready)
  else $error("bdc_frame_builder: descriptor queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) build_req_valid && build_req_ready |->
                   !$isunknown(
      build_req
  ))
  else $error("bdc_frame_builder: unknown build request");

  assert property (@(posedge clk) disable iff (!rst_n) memory_write |-> !$isunknown(
      {memory_write_address, memory_write_data}
  ))
  else $error("bdc_frame_builder: unknown frame word written");

  assert property (@(posedge clk) disable iff (!rst_n) sys_dg_valid[SYS_RED] && sys_dg_ready[SYS_RED] |->
                   !$isunknown(sys_dg[SYS_RED]))
  else $error("bdc_frame_builder: unknown queued datagram");

  assert property (@(posedge clk) disable iff (!rst_n) used_words <= PointerWidth'(FrameWords))
  else $error("bdc_frame_builder: frame memory overrun");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(word_index_q) <= MaxFrameWords)
  else $error("bdc_frame_builder: frame past its reserved space");

  for (genvar c = 0; c < COPIES; c++) begin : g_release_check
    assert property (@(posedge clk) disable iff (!rst_n)
                     frame_release[c] |-> release_count_q[c] != '1)
    else $error("bdc_frame_builder: release count overflow");

    assert property (@(posedge clk) disable iff (!rst_n)
                     launch_valid[c] && !launch_ready[c] |=> launch_valid[c])
    else $error("bdc_frame_builder: launch changed while stalled");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   report_valid && !report_ready |=> report_valid && $stable(
      report
  ))
  else $error("bdc_frame_builder: report changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("bdc_frame_builder: both ports granted");

  assert property (@(posedge clk) disable iff (!rst_n)
                   gen_state_q == GEN_SYS_LOAD && sources_q != '0 |-> time_q || system_q)
  else $error("bdc_frame_builder: block datagram outside a system frame");

  assert property (@(posedge clk) disable iff (!rst_n)
                   block_record_valid |-> 32'(block_record.bytes) <= BLOCK_AREA_BYTES)
  else $error("bdc_frame_builder: block datagrams past their area");

  assert property (@(posedge clk) disable iff (!rst_n)
                   gen_state_q == GEN_SYS_DATA |-> in_block_q)
  else $error("bdc_frame_builder: queued data outside the block area");
`endif

endmodule
