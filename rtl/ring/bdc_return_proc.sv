module bdc_return_proc #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type rx_desc_t = bdc_pkg::bdc_rx_desc_t,
    parameter type wire_tag_t = bdc_pkg::bdc_wire_tag_t,
    parameter type lookup_req_t = bdc_pkg::bdc_tag_lookup_req_t,
    parameter type lookup_rsp_t = bdc_pkg::bdc_tag_lookup_rsp_t,
    parameter type update_t = bdc_pkg::bdc_tag_update_t,
    parameter type retire_t = bdc_pkg::bdc_tag_retire_t,
    parameter type table_read_t = bdc_pkg::bdc_table_read_t,
    parameter type table_rsp_t = bdc_pkg::bdc_table_rsp_t,
    parameter type image_req_t = bdc_pkg::bdc_image_req_t,
    parameter type image_rsp_t = bdc_pkg::bdc_image_rsp_t,
    parameter type status_t = bdc_pkg::bdc_frame_status_t,
    parameter type word_t = bdc_pkg::bdc_word_t,
    parameter type event_t = bdc_pkg::bdc_event_t,
    parameter type error_t = bdc_pkg::bdc_error_t,
    parameter type seen_t = bdc_pkg::bdc_copy_seen_t,
    parameter type catch_t = bdc_pkg::bdc_catch_t,
    parameter type return_info_t = bdc_pkg::bdc_dc_return_t,
    parameter type block_record_t = bdc_pkg::bdc_block_record_t,
    localparam int unsigned RxWords = Cfg.rx_buffer_bytes / bdc_pkg::WORD_BYTES,
    localparam int unsigned RxAddressWidth = $clog2(RxWords),
    localparam int unsigned Errors = 3
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               ring,
    input  logic        [ bdc_pkg::NODE_W-1:0] node_count,
    input  logic        [bdc_pkg::CYCLE_W-1:0] fill_cycle,
    // ports that can take a caught frame, P then S
    input  logic        [ bdc_pkg::COPIES-1:0] forward_open,
    // layout of the block datagrams of each system frame, from the builder
    input  logic                               block_record_valid,
    input  block_record_t                      block_record,
    // receive buffers, P then S
    input  logic        [ bdc_pkg::COPIES-1:0] main_valid,
    input  rx_desc_t                           main_head       [bdc_pkg::COPIES],
    output logic        [ bdc_pkg::COPIES-1:0] main_pop,
    input  logic        [ bdc_pkg::COPIES-1:0] forward_valid,
    input  rx_desc_t                           forward_head    [bdc_pkg::COPIES],
    output logic        [ bdc_pkg::COPIES-1:0] forward_pop,
    output logic        [ bdc_pkg::COPIES-1:0] read_valid,
    input  logic        [ bdc_pkg::COPIES-1:0] read_ready,
    output logic        [  RxAddressWidth-1:0] read_address    [bdc_pkg::COPIES],
    input  logic        [ bdc_pkg::COPIES-1:0] read_data_valid,
    input  logic        [ bdc_pkg::WORD_W-1:0] read_data       [bdc_pkg::COPIES],
    input  logic        [ bdc_pkg::COPIES-1:0] full_valid,
    output logic        [ bdc_pkg::COPIES-1:0] full_ready,
    input  wire_tag_t                          full_tag        [bdc_pkg::COPIES],
    // tag tracker
    output logic                               lookup_valid,
    input  logic                               lookup_ready,
    output lookup_req_t                        lookup,
    input  logic                               lookup_rsp_valid,
    input  lookup_rsp_t                        lookup_rsp,
    output logic                               update_valid,
    input  logic                               update_ready,
    output update_t                            update,
    input  logic                               retire_valid,
    output logic                               retire_ready,
    input  retire_t                            retire,
    // retirements of acyclic frames to the DMA, of DC engine frames as a pulse
    output logic                               acyclic_retire_valid,
    input  logic                               acyclic_retire_ready,
    output retire_t                            acyclic_retire,
    output logic                               dc_retire_valid,
    output retire_t                            dc_retire,
    // S launches overtaken at the last return to P
    input  logic                               overtake_valid,
    input  logic        [                31:0] overtake_from,
    input  logic        [                31:0] overtake_span,
    // table of the ring
    output logic                               table_read_valid,
    input  logic                               table_read_ready,
    output table_read_t                        table_read,
    input  logic                               table_data_valid,
    input  table_rsp_t                         table_data,
    // input image back bank and status words
    output logic                               image_req_valid,
    input  logic                               image_req_ready,
    output image_req_t                         image_req,
    input  logic                               image_rsp_valid,
    input  image_rsp_t                         image_rsp,
    output logic                               status_valid,
    input  logic                               status_ready,
    output logic        [ bdc_pkg::SLOT_W-1:0] status_slot,
    output status_t                            status,
    // frames of the DC engine and of the acyclic slots, whole
    output logic                               dc_valid,
    input  logic                               dc_ready,
    output word_t                              dc_word,
    output logic        [  bdc_pkg::TAG_W-1:0] dc_tag,
    output return_info_t                       dc_info,
    output logic                               acyclic_valid,
    input  logic                               acyclic_ready,
    output word_t                              acyclic_word,
    output logic        [  bdc_pkg::TAG_W-1:0] acyclic_tag,
    output return_info_t                       acyclic_info,
    // caught copies, whole, to forwarding
    output logic                               catch_valid,
    input  logic                               catch_ready,
    output word_t                              catch_word,
    output catch_t                             catch_info,
    // the forwarder holds no caught copy
    input  logic                               catch_free,
    // reports
    output logic                               event_valid,
    output event_t                             event_record,
    output logic                               seen_valid,
    output seen_t                              seen,
    // block area of every accepted system copy, from frame word 5, no ready
    output logic                               sys_return_valid,
    output word_t                              sys_return_word,
    output return_info_t                       sys_return_info,
    output logic        [          Errors-1:0] error_valid,
    output error_t                             error_record    [         Errors],
    output logic                               copy_dropped,
    output logic                               hops_valid,
    output logic        [ bdc_pkg::NODE_W-1:0] hops,
    output logic                               drained
);

  import bdc_pkg::*;

  // Queues whose fill level is not needed leave the count open.
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned Queues = 2 * COPIES;
  localparam int unsigned QueueWidth = $clog2(Queues);
  localparam int unsigned HeaderWords = 6;
  localparam int unsigned FirstStreamWord = 5;
  localparam int unsigned FeedDepth = 4;
  localparam int unsigned FeedCountWidth = $clog2(FeedDepth + 1);
  localparam int unsigned HopMax = (1 << NODE_W) - 1;
  localparam int unsigned WireCycleHalf = 1 << (WIRE_CYCLE_W - 1);

  typedef logic [RxAddressWidth-1:0] address_t;
  typedef logic [QueueWidth-1:0] queue_t;

  // the fieldbus header of a copy, as far as the checks need it
  typedef struct packed {
    queue_t                  source;
    rx_desc_t                head;
    wire_tag_t               tag;
    logic [HOP_W-1:0]        hop;
    logic [DG_LEN_W-1:0]     area_bytes;
    logic                    forwarded;
    logic                    cyclic;
    logic [WIRE_CYCLE_W-1:0] cycle;
    logic                    home;
    logic                    time_dgs;
    logic [PIECE_W-1:0]      piece_first;
    logic                    piece_more;
  } copy_t;

  // what the lookup decided for a copy
  // a held copy goes back to wait at its head, a caught one to forwarding
  typedef enum logic [2:0] {
    ACT_DROP_UNKNOWN,
    ACT_DROP_STALE,
    ACT_DROP_LATE,
    ACT_CYCLIC,
    ACT_DC,
    ACT_ACYCLIC,
    ACT_HOLD,
    ACT_CATCH
  } action_e;

  typedef struct packed {
    copy_t             copy;
    action_e           action;
    logic              first;
    logic              complete;
    logic              last_copy;
    logic              broken;
    logic              dual;
    logic              catch_wait;
    logic              bank;
    logic [SLOT_W-1:0] slot;
    logic [CYCLE_W-1:0] rec_cycle;
    logic [EPOCH_W-1:0] epoch;
    bdc_return_flags_t flags;
  } frame_t;

  // a queue number is the port and the kind of queue, and each helper takes one
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic port_of(input queue_t number);
    return number[1];
  endfunction

  function automatic logic forward_of(input queue_t number);
    return number[0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // the fill cycle is taken through a register, which keeps it off the output paths

  logic [CYCLE_W-1:0] fill_q;
  logic               ring_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
      ring_q <= 1'b0;
    end else begin
      fill_q <= fill_cycle;
      ring_q <= ring;
    end
  end

  // queue heads and holds

  logic     [      Queues-1:0] head_valid;
  rx_desc_t                    head         [Queues];
  logic     [      Queues-1:0] held_q;
  logic     [WIRE_CYCLE_W-1:0] held_cycle_q [Queues];
  logic     [      Queues-1:0] held_catch_q;
  logic     [      Queues-1:0] in_use;
  logic     [      Queues-1:0] eligible;
  logic     [      Queues-1:0] release_hold;
  queue_t                      last_pick_q;
  logic                        pick_valid;
  queue_t                      pick;

  always_comb begin
    for (int unsigned p = 0; p < COPIES; p++) begin
      head_valid[2*p] = main_valid[p];
      head[2*p] = main_head[p];
      head_valid[2*p+1] = forward_valid[p];
      head[2*p+1] = forward_head[p];
    end
  end

  // a copy of a later cycle waits at its head until that cycle is filled
  function automatic logic is_later(input logic [WIRE_CYCLE_W-1:0] cycle,
                                    input logic [WIRE_CYCLE_W-1:0] fill);
    logic [WIRE_CYCLE_W-1:0] distance;
    distance = cycle - fill;
    return distance != '0 && 32'(distance) < WireCycleHalf;
  endfunction

  always_comb begin
    for (int unsigned q = 0; q < Queues; q++) begin
      release_hold[q] = held_q[q] && (held_catch_q[q] ? catch_free :
          !is_later(held_cycle_q[q], fill_q[WIRE_CYCLE_W-1:0]));
      eligible[q] = head_valid[q] && !held_q[q] && !in_use[q];
    end
  end

  // round robin from the queue after the last one picked
  always_comb begin
    pick_valid = 1'b0;
    pick = last_pick_q;
    for (int unsigned step = 1; step <= Queues; step++) begin
      queue_t candidate;
      candidate = last_pick_q + QueueWidth'(step);
      if (!pick_valid && eligible[candidate]) begin
        pick_valid = 1'b1;
        pick = candidate;
      end
    end
  end

  // header stage: the first six words of the picked head

  logic                  header_busy_q;
  queue_t                header_queue_q;
  rx_desc_t              header_head_q;
  logic     [       2:0] header_issued_q;
  logic     [       2:0] header_got_q;
  logic     [WORD_W-1:0] header_word_q       [HeaderWords];
  logic                  header_done;
  logic                  header_read;
  copy_t                 header_copy;
  logic                  header_hold;
  logic                  header_foreign_ring;
  logic                  header_to_lookup;

  // signals that later stages drive
  logic                  update_valid_q;
  logic                  accepted;
  logic                  update_drop;
  logic                  slot_read_grant;
  logic                  hold_set;
  logic                  reject_valid;
  logic      [TAG_W-1:0] reject_tag;
  logic      [GEN_W-1:0] reject_gen;
  queue_t                hold_queue;
  logic [WIRE_CYCLE_W-1:0] hold_cycle;
  logic                  hold_catch;

  assign header_done = header_busy_q && header_got_q == 3'(HeaderWords);
  assign header_read = header_busy_q && header_issued_q != 3'(HeaderWords);

  always_comb begin
    header_copy = '0;
    header_copy.source = header_queue_q;
    header_copy.head = header_head_q;
    header_copy.tag = wire_tag_t'(header_word_q[3][31:16]);
    header_copy.hop = header_word_q[4][15:0];
    header_copy.area_bytes = header_word_q[4][16+:DG_LEN_W];
    header_copy.forwarded = header_word_q[4][30];
    header_copy.cyclic = header_word_q[4][31];
    header_copy.cycle = header_word_q[5][15:0];
    // the piece field in byte 11 of a forwarded frame, whose bit 7 marks the last piece
    if (header_copy.forwarded) begin
      header_copy.piece_first = header_word_q[2][24+:PIECE_W];
      header_copy.piece_more = !header_word_q[2][31];
    end
    // a copy back on its own launch port, partial and not forwarded, may be caught
    header_copy.home = !forward_of(header_queue_q) && !header_copy.forwarded &&
        port_of(header_queue_q) == header_copy.tag.copy && header_copy.hop < HOP_W'(node_count);
    header_copy.time_dgs = header_word_q[5][23:16] == CMD_REF_TIME ||
        header_word_q[5][23:16] == CMD_NOP;
  end

  assign header_foreign_ring = header_copy.tag.ring != ring_q;
  assign header_hold = !header_foreign_ring && header_copy.cyclic && !header_copy.home &&
      is_later(
      header_copy.cycle, fill_q[WIRE_CYCLE_W-1:0]
  );

  // read ports: the stream feed first, then the header stage

  logic                          feed_active_q;
  queue_t                        feed_queue_q;
  address_t                      feed_address_q;
  address_t                      header_address_q;
  logic     [         LEN_W-1:0] feed_issued_q;
  logic     [         LEN_W-1:0] feed_words_q;
  logic     [               1:0] feed_bytes_q;
  logic     [        COPIES-1:0] feed_owner_q;
  logic     [        COPIES-1:0] header_owner_q;
  logic                          feed_read;
  logic                          feed_room;
  logic     [FeedCountWidth-1:0] feed_count;
  logic     [               1:0] feed_inflight_q;
  logic                          feed_push;
  word_t                         feed_in;
  logic                          feed_out_valid;
  logic                          feed_out_ready;
  word_t                         feed_out;
  logic                          feed_last_q;

  assign feed_room = 32'(feed_count) + 32'(feed_inflight_q) < FeedDepth;
  assign feed_read = feed_active_q && feed_issued_q != feed_words_q && feed_room;

  // a read that waits for its port keeps it, so the feed cannot take it over
  logic [COPIES-1:0] feed_wants;
  logic [COPIES-1:0] header_wants;
  logic [COPIES-1:0] header_owns;
  logic [COPIES-1:0] header_held_q;

  always_comb begin
    for (int unsigned p = 0; p < COPIES; p++) begin
      feed_wants[p]   = feed_read && port_of(feed_queue_q) == p[0];
      header_wants[p] = header_read && port_of(header_queue_q) == p[0];
      header_owns[p]  = header_wants[p] && (header_held_q[p] || !feed_wants[p]);
      read_valid[p]   = feed_wants[p] || header_wants[p];
      read_address[p] = header_owns[p] ? header_address_q : feed_address_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_held_q <= '0;
    end else begin
      header_held_q <= header_owns & ~read_ready;
    end
  end

  // read data back to the stage that asked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_owner_q   <= '0;
      header_owner_q <= '0;
    end else begin
      for (int unsigned p = 0; p < COPIES; p++) begin
        feed_owner_q[p]   <= read_ready[p] && feed_wants[p] && !header_owns[p];
        header_owner_q[p] <= read_ready[p] && header_owns[p];
      end
    end
  end

  logic              header_data_valid;
  logic [WORD_W-1:0] header_data;
  logic              feed_data_valid;
  logic [WORD_W-1:0] feed_data;

  always_comb begin
    header_data_valid = 1'b0;
    header_data = read_data[0];
    feed_data_valid = 1'b0;
    feed_data = read_data[0];
    for (int unsigned p = 0; p < COPIES; p++) begin
      if (read_data_valid[p] && header_owner_q[p]) begin
        header_data_valid = 1'b1;
        header_data = read_data[p];
      end
      if (read_data_valid[p] && feed_owner_q[p]) begin
        feed_data_valid = 1'b1;
        feed_data = read_data[p];
      end
    end
  end

  logic header_grant;

  assign header_grant = |(header_owns & read_ready);

  logic feed_grant;

  assign feed_grant = |(feed_wants & ~header_owns & read_ready);

  // header stage control

  logic header_drop;

  assign header_drop = header_done && header_foreign_ring && !(update_valid_q && !accepted);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_busy_q <= 1'b0;
      header_queue_q <= '0;
      header_head_q <= '0;
      header_address_q <= '0;
      header_issued_q <= '0;
      header_got_q <= '0;
      for (int unsigned w = 0; w < HeaderWords; w++) header_word_q[w] <= '0;
      held_q <= '0;
      held_catch_q <= '0;
      for (int unsigned q = 0; q < Queues; q++) held_cycle_q[q] <= '0;
      last_pick_q <= '0;
    end else begin
      held_q <= held_q & ~release_hold;
      if (!header_busy_q && pick_valid) begin
        header_busy_q <= 1'b1;
        header_queue_q <= pick;
        header_head_q <= head[pick];
        header_address_q <= address_t'(head[pick].base);
        header_issued_q <= '0;
        header_got_q <= '0;
        last_pick_q <= pick;
      end
      if (header_grant) begin
        header_issued_q  <= header_issued_q + 3'd1;
        header_address_q <= header_address_q + address_t'(1);
      end
      if (header_data_valid) begin
        header_word_q[header_got_q] <= header_data;
        header_got_q <= header_got_q + 3'd1;
      end
      if (header_drop || (header_done && (header_hold || header_to_lookup))) begin
        header_busy_q <= 1'b0;
      end
      if (header_done && header_hold) begin
        held_q[header_queue_q] <= 1'b1;
        held_catch_q[header_queue_q] <= 1'b0;
        held_cycle_q[header_queue_q] <= header_copy.cycle;
      end
      if (hold_set) begin
        held_q[hold_queue] <= 1'b1;
        held_catch_q[hold_queue] <= hold_catch;
        held_cycle_q[hold_queue] <= hold_cycle;
      end
    end
  end

  // per-tag flags kept between the copies of a frame

  localparam int unsigned Tags = Cfg.tags;
  localparam int unsigned FlagsWidth = $bits(bdc_return_flags_t);

  logic                          store_read;
  logic              [TAG_W-1:0] store_raddr;
  bdc_return_flags_t             store_rdata;
  logic                          store_write;
  logic              [TAG_W-1:0] store_waddr;
  bdc_return_flags_t             store_wdata;
  logic                          lookup_store_read;
  logic                          retire_store_valid;
  logic              [TAG_W-1:0] retire_store_tag;

  assign store_read  = lookup_store_read || retire_store_valid;
  assign store_raddr = lookup_store_read ? lookup.tag : retire_store_tag;

  bdc_ram_1r1w #(
      .DEPTH(Tags),
      .WIDTH(FlagsWidth)
  ) u_flags (
      .clk  (clk),
      .rst_n(rst_n),
      .read (store_read),
      .raddr(store_raddr),
      .rdata(store_rdata),
      .write(store_write),
      .waddr(store_waddr),
      .wdata(store_wdata)
  );

  // check stage: stream the copy into the image, or pass it whole

  logic                frame_valid_q;
  frame_t              frame_q;
  logic                check_load;
  frame_t              check_frame;
  logic                slot_wait_q;
  logic                slot_sent_q;
  logic                stream_started_q;
  logic                popped_q;
  logic                streaming_done_q;
  logic                length_ok;
  logic                check_done;
  logic                stream_start;
  logic                slot_read_valid;
  logic   [DESC_W-1:0] slot_first_q;
  logic   [  DESC_W:0] slot_count_q;
  logic                check_to_update;
  logic                slot_got_q;
  logic                wet_q;
  logic                reject_q;
  logic                dry_done_q;
  logic                dry_bad_q;
  logic                block_feed_q;
  logic                block_pending_q;
  logic                block_known_q;
  logic                block_bad_q;
  logic [BLOCK_BYTES_W-1:0] block_bytes_q;
  logic                pass_whole;
  logic                feed_cyclic;
  // a second partial acyclic copy goes out twice, so the DMA has its WKCs first
  logic                acyclic_twice;
  logic                preview_q;
  logic                second_pass_q;

  assign length_ok = frame_q.copy.head.bytes == LEN_W'(DG_AREA_OFFSET) +
      LEN_W'(frame_q.copy.area_bytes) ||
      (frame_q.copy.head.bytes == LEN_W'(MIN_FRAME_BYTES) &&
       LEN_W'(DG_AREA_OFFSET) + LEN_W'(frame_q.copy.area_bytes) <= LEN_W'(MIN_FRAME_BYTES));
  assign pass_whole = frame_q.action inside {ACT_DC, ACT_ACYCLIC, ACT_CATCH};
  assign feed_cyclic = frame_q.action == ACT_CYCLIC;
  assign acyclic_twice = frame_q.action == ACT_ACYCLIC && !frame_q.first && !frame_q.complete;
  assign slot_read_valid = frame_valid_q && feed_cyclic && length_ok && !slot_sent_q;

  // stream engine
  logic              stream_start_ready;
  logic              stream_word_ready;
  logic              stream_desc_valid;
  logic              stream_desc_ready;
  bdc_table_read_t   stream_desc;
  logic              stream_desc_data_valid;
  logic              stream_chunk_valid;
  logic              stream_chunk_ready;
  bdc_return_chunk_t stream_chunk;
  logic              result_valid;
  logic              result_structure;
  logic              result_length;
  logic              result_position;
  logic              result_wkc_short;
  logic [PIECE_W-1:0] result_datagrams;
  logic              piece;
  logic [DESC_W-1:0] piece_first_desc;
  logic [  DESC_W:0] piece_desc_count;

  // A forwarded piece is checked against the slot's descriptors from its
  // first index on; a whole forwarded frame is a piece from 0 to the last.
  assign piece = frame_q.copy.forwarded &&
      (frame_q.copy.piece_first != '0 || frame_q.copy.piece_more);
  assign piece_first_desc = slot_first_q + DESC_W'(frame_q.copy.piece_first);
  assign piece_desc_count = (DESC_W + 1)'(frame_q.copy.piece_first) < slot_count_q ?
      slot_count_q - (DESC_W + 1)'(frame_q.copy.piece_first) : '0;

  assign stream_start = frame_valid_q && feed_cyclic && slot_got_q && !stream_started_q &&
      !block_pending_q && !dry_done_q;

  bdc_return_stream #(
      .Cfg         (Cfg),
      .table_read_t(table_read_t),
      .table_rsp_t (table_rsp_t),
      .chunk_t     (bdc_return_chunk_t)
  ) u_stream (
      .clk              (clk),
      .rst_n            (rst_n),
      .start_valid      (stream_start),
      .start_ready      (stream_start_ready),
      .start_bank       (frame_q.bank),
      .start_first_desc (piece ? piece_first_desc : slot_first_q),
      .start_desc_count (piece ? piece_desc_count : slot_count_q),
      .start_frame_bytes(frame_q.copy.head.bytes),
      .start_area_bytes (LEN_W'(frame_q.copy.area_bytes)),
      .start_offset     (LEN_W'(DG_AREA_OFFSET) + LEN_W'(block_bytes_q)),
      .start_merge      (!frame_q.first && !frame_q.complete),
      .start_final      (frame_q.last_copy),
      .start_dry        (!wet_q),
      .start_piece      (piece),
      .start_piece_last (!frame_q.copy.piece_more),
      .word_valid       (feed_out_valid && feed_cyclic),
      .word_ready       (stream_word_ready),
      .word             (feed_out.data),
      .desc_read_valid  (stream_desc_valid),
      .desc_read_ready  (stream_desc_ready),
      .desc_read        (stream_desc),
      .desc_data_valid  (stream_desc_data_valid),
      .desc_data        (table_data),
      .chunk_valid      (stream_chunk_valid),
      .chunk_ready      (stream_chunk_ready),
      .chunk            (stream_chunk),
      .result_valid     (result_valid),
      .result_structure (result_structure),
      .result_length    (result_length),
      .result_position  (result_position),
      .result_wkc_short (result_wkc_short),
      .result_datagrams (result_datagrams)
  );

  // words of the frame: from byte 20 for the image, whole for the other users
  logic [LEN_W-1:0] feed_index_q;

  always_comb begin
    feed_in = '0;
    feed_in.data = feed_data;
    feed_in.sof = feed_index_q == '0;
    feed_in.eof = feed_index_q + LEN_W'(1) == feed_words_q;
    feed_in.bytes = 3'(WORD_BYTES);
    if (feed_in.eof && feed_bytes_q[1:0] != '0) begin
      feed_in.bytes = {1'b0, feed_bytes_q[1:0]};
    end
  end

  assign feed_push = feed_data_valid;

  bdc_fifo #(
      .data_t(word_t),
      .DEPTH (FeedDepth)
  ) u_feed (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (feed_push),
      .in_ready (),
      .in_data  (feed_in),
      .out_valid(feed_out_valid),
      .out_ready(feed_out_ready),
      .out_data (feed_out),
      .count    (feed_count)
  );

  assign dc_valid = feed_out_valid && frame_q.action == ACT_DC;
  assign dc_word = feed_out;
  assign dc_tag = frame_q.copy.tag.tag;
  assign acyclic_valid = feed_out_valid && frame_q.action == ACT_ACYCLIC;
  assign acyclic_word = feed_out;
  assign acyclic_tag = frame_q.copy.tag.tag;
  assign catch_valid = feed_out_valid && frame_q.action == ACT_CATCH;
  assign catch_word = feed_out;

  always_comb begin
    feed_out_ready = acyclic_ready;
    case (frame_q.action)
      ACT_CYCLIC: feed_out_ready = stream_word_ready;
      ACT_DC: feed_out_ready = dc_ready;
      ACT_CATCH: feed_out_ready = catch_ready;
      default: feed_out_ready = acyclic_ready;
    endcase
  end

  // what the users of a whole frame learn with it, stable for the frame
  always_comb begin
    dc_info = '0;
    dc_info.port = port_of(frame_q.copy.source);
    dc_info.tag = frame_q.copy.tag.tag;
    dc_info.hop = frame_q.copy.hop;
    dc_info.sfd_count = frame_q.copy.head.sfd_count;
    dc_info.epoch = frame_q.epoch;
    dc_info.cycle = frame_q.rec_cycle;
    dc_info.forwarded = frame_q.copy.forwarded;
    acyclic_info = dc_info;
    acyclic_info.complete = frame_q.complete;
    acyclic_info.preview = acyclic_twice && !second_pass_q;
    catch_info = '0;
    catch_info.tag = frame_q.copy.tag;
    catch_info.cycle = frame_q.rec_cycle;
    catch_info.port = port_of(frame_q.copy.source);
    catch_info.bytes = frame_q.copy.head.bytes;
    catch_info.time_dgs = frame_q.copy.time_dgs && frame_q.copy.cyclic && frame_q.slot == '0;
    catch_info.cuttable = frame_q.copy.cyclic && frame_q.slot != '0;
  end

  // the feed of the frame in check
  logic feed_start;
  logic feed_pop;

  assign feed_start = frame_valid_q && !feed_active_q && !popped_q &&
      ((feed_cyclic && stream_start && stream_start_ready) || (pass_whole && !preview_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_active_q <= 1'b0;
      feed_queue_q <= '0;
      feed_address_q <= '0;
      feed_issued_q <= '0;
      feed_words_q <= '0;
      feed_bytes_q <= '0;
      feed_inflight_q <= '0;
      feed_index_q <= '0;
      feed_last_q <= 1'b0;
    end else begin
      feed_inflight_q <= 2'(feed_grant);
      if (feed_push) begin
        feed_index_q <= feed_index_q + LEN_W'(1);
      end
      if (feed_out_valid && feed_out_ready && feed_out.eof) begin
        feed_last_q <= 1'b1;
      end
      if (feed_start) begin
        feed_active_q <= 1'b1;
        feed_queue_q  <= frame_q.copy.source;
        feed_bytes_q  <= frame_q.copy.head.bytes[1:0];
        feed_index_q  <= '0;
        feed_last_q   <= 1'b0;
        feed_issued_q <= '0;
        if (pass_whole) begin
          feed_address_q <= address_t'(frame_q.copy.head.base);
          feed_words_q   <= (frame_q.copy.head.bytes + LEN_W'(WORD_BYTES - 1)) >> 2;
        end else begin
          feed_address_q <= address_t'(frame_q.copy.head.base) + address_t'(FirstStreamWord);
          feed_words_q <= ((frame_q.copy.head.bytes + LEN_W'(WORD_BYTES - 1)) >> 2) -
              LEN_W'(FirstStreamWord);
        end
      end else if (feed_grant) begin
        feed_issued_q  <= feed_issued_q + LEN_W'(1);
        feed_address_q <= feed_address_q + address_t'(1);
      end
      if (feed_pop) begin
        feed_active_q <= 1'b0;
      end
    end
  end

  // the second pass starts once the first has left the feed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preview_q <= 1'b0;
      second_pass_q <= 1'b0;
    end else begin
      if (feed_start && acyclic_twice && !second_pass_q) begin
        preview_q <= 1'b1;
      end
      if (preview_q && feed_out_valid && feed_out_ready && feed_out.eof) begin
        preview_q <= 1'b0;
        second_pass_q <= 1'b1;
      end
      if (check_load) begin
        preview_q <= 1'b0;
        second_pass_q <= 1'b0;
      end
    end
  end

  // the head is popped once its last read has gone out, or at once when dropped
  logic pop_now;

  assign feed_pop = feed_active_q && feed_issued_q == feed_words_q && !feed_read;
  // a cyclic copy is read twice, first to check its headers and length, then to write
  assign pop_now = frame_valid_q && !popped_q &&
      (feed_pop && (!(feed_cyclic || acyclic_twice) || wet_q || second_pass_q) ||
       frame_q.action inside {ACT_DROP_UNKNOWN, ACT_DROP_STALE, ACT_DROP_LATE} ||
       (feed_cyclic && !length_ok) || reject_q);

  always_comb begin
    main_pop = '0;
    forward_pop = '0;
    if (pop_now) begin
      if (forward_of(frame_q.copy.source)) forward_pop[port_of(frame_q.copy.source)] = 1'b1;
      else main_pop[port_of(frame_q.copy.source)] = 1'b1;
    end
    if (header_drop) begin
      if (forward_of(header_queue_q)) forward_pop[port_of(header_queue_q)] = 1'b1;
      else main_pop[port_of(header_queue_q)] = 1'b1;
    end
  end

  // check ends when the image has every byte, or the whole frame has left
  assign check_done = frame_valid_q && (frame_q.action == ACT_HOLD || (popped_q || pop_now) &&
      (feed_cyclic ? (!length_ok || streaming_done_q) :
       (pass_whole ? feed_last_q && feed_count == '0 && !feed_active_q : 1'b1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_valid_q <= 1'b0;
      frame_q <= '0;
      slot_sent_q <= 1'b0;
      slot_wait_q <= 1'b0;
      slot_got_q <= 1'b0;
      slot_first_q <= '0;
      slot_count_q <= '0;
      stream_started_q <= 1'b0;
      popped_q <= 1'b0;
      streaming_done_q <= 1'b0;
      wet_q <= 1'b0;
      reject_q <= 1'b0;
      dry_done_q <= 1'b0;
      dry_bad_q <= 1'b0;
    end else begin
      if (pop_now) popped_q <= 1'b1;
      if (slot_wait_q && table_data_valid) begin
        slot_first_q <= table_data.slot.first_desc;
        slot_count_q <= table_data.slot.desc_count;
        slot_got_q   <= 1'b1;
      end
      if (stream_start && stream_start_ready) stream_started_q <= 1'b1;
      // the first pass and the check of a system copy's block area decide together
      if (result_valid && !wet_q) begin
        dry_done_q <= 1'b1;
        dry_bad_q  <= result_structure || result_length;
      end
      if (dry_done_q && !block_feed_q) begin
        dry_done_q <= 1'b0;
        if (dry_bad_q || block_bad_q) begin
          reject_q <= 1'b1;
          streaming_done_q <= 1'b1;
        end else begin
          wet_q <= 1'b1;
          stream_started_q <= 1'b0;
        end
      end
      if (result_valid && wet_q) begin
        streaming_done_q <= 1'b1;
        frame_q.flags.length_error <= frame_q.flags.length_error || result_position;
        frame_q.flags.wkc_short <= result_wkc_short;
      end
      if (feed_cyclic && !length_ok && frame_valid_q && !popped_q) begin
        frame_q.flags.length_error <= 1'b1;
      end
      if (check_done && check_to_update) begin
        frame_valid_q <= 1'b0;
      end
      if (check_load) begin
        frame_valid_q <= 1'b1;
        frame_q <= check_frame;
        slot_sent_q <= 1'b0;
        slot_got_q <= 1'b0;
        stream_started_q <= 1'b0;
        popped_q <= 1'b0;
        streaming_done_q <= 1'b0;
        wet_q <= 1'b0;
        reject_q <= 1'b0;
        dry_done_q <= 1'b0;
        dry_bad_q <= 1'b0;
      end
      if (slot_read_grant) slot_sent_q <= 1'b1;
      slot_wait_q <= slot_read_grant;
    end
  end

  // block datagrams of a system copy
  //
  // The checker learns the block area of the copy's cycle when the slot is
  // read, walks the first pass, and a bad block drops the copy like a bad
  // datagram header. A copy whose cycle it does not know is checked as one
  // without a block area.
  logic                     system_copy;
  logic                     block_query;
  logic                     block_known;
  logic [BLOCK_BYTES_W-1:0] block_bytes;
  logic                     block_word_valid;
  logic                     block_result_valid;
  logic                     block_result_ok;

  assign system_copy = frame_q.action == ACT_CYCLIC && frame_q.slot == '0;
  assign block_query = slot_read_grant && system_copy;
  assign block_word_valid = block_feed_q && !wet_q && feed_out_valid && feed_out_ready;

  bdc_dc_engine_check #(
      .record_t(block_record_t),
      .word_t  (word_t)
  ) u_block (
      .clk         (clk),
      .rst_n       (rst_n),
      .record_valid(block_record_valid),
      .record      (block_record),
      .query_valid (block_query),
      .query_cycle (frame_q.rec_cycle),
      .query_known (block_known),
      .query_bytes (block_bytes),
      .word_valid  (block_word_valid),
      .word        (feed_out),
      .result_valid(block_result_valid),
      .result_ok   (block_result_ok)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_feed_q <= 1'b0;
      block_pending_q <= 1'b0;
      block_known_q <= 1'b0;
      block_bad_q <= 1'b0;
      block_bytes_q <= '0;
    end else begin
      block_pending_q <= block_query;
      if (check_load) begin
        block_known_q <= 1'b0;
        block_bad_q <= 1'b0;
        block_bytes_q <= '0;
      end
      if (block_query) block_feed_q <= 1'b1;
      if (block_pending_q) begin
        block_known_q <= block_known;
        block_bytes_q <= block_known ? block_bytes : '0;
      end
      if (block_result_valid) begin
        block_feed_q <= 1'b0;
        block_bad_q  <= block_known_q && !block_result_ok;
      end
    end
  end

  // the block area of an accepted system copy, taken from its second pass
  logic                   sys_active_q;
  logic [BLOCK_BYTES_W:0] sys_position_q;
  logic                   sys_take;
  logic                   sys_last;

  assign sys_take = sys_active_q && wet_q && feed_out_valid && feed_out_ready;
  assign sys_last = 32'(sys_position_q) + WORD_BYTES >= DG_AREA_OFFSET + 32'(block_bytes_q);

  // registered, so that no ready of the image path reaches these outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sys_return_valid <= 1'b0;
      sys_return_word <= '0;
      sys_return_info <= '0;
    end else begin
      sys_return_valid <= sys_take;
      if (sys_take) begin
        sys_return_word <= feed_out;
        sys_return_word.sof <=
            sys_position_q == (BLOCK_BYTES_W + 1)'(FirstStreamWord * WORD_BYTES);
        sys_return_word.eof <= sys_last;
        sys_return_info <= dc_info;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sys_active_q <= 1'b0;
      sys_position_q <= '0;
    end else begin
      if (stream_start && stream_start_ready && wet_q && system_copy && block_known_q &&
          block_bytes_q != '0) begin
        sys_active_q <= 1'b1;
        sys_position_q <= (BLOCK_BYTES_W + 1)'(FirstStreamWord * WORD_BYTES);
      end else if (sys_take) begin
        sys_position_q <= sys_position_q + (BLOCK_BYTES_W + 1)'(WORD_BYTES);
        if (sys_last) sys_active_q <= 1'b0;
      end
    end
  end

  // a home copy of a later cycle that is not caught goes back to wait at its head
  assign hold_set = check_done && check_to_update && frame_q.action == ACT_HOLD;
  assign hold_queue = frame_q.copy.source;
  assign hold_cycle = frame_q.copy.cycle;
  assign hold_catch = frame_q.catch_wait;

  // table port: descriptors of the stream, the slot of the check, retirements

  logic                  retire_table_valid;
  logic                  retire_table_ready;
  bdc_table_read_t       retire_table;
  logic                  retire_table_grant;
  logic            [1:0] table_owner_q;

  // the stream first, then the slot, then retirements; a read that waits keeps the port
  typedef enum logic [1:0] {
    TABLE_NONE,
    TABLE_STREAM,
    TABLE_CHECK,
    TABLE_RETIRE
  } table_user_e;

  table_user_e table_user;
  table_user_e table_held_q;

  always_comb begin
    if (table_held_q != TABLE_NONE) table_user = table_held_q;
    else if (stream_desc_valid) table_user = TABLE_STREAM;
    else if (slot_read_valid) table_user = TABLE_CHECK;
    else if (retire_table_valid) table_user = TABLE_RETIRE;
    else table_user = TABLE_NONE;
  end

  always_comb begin
    table_read_valid = table_user != TABLE_NONE;
    table_read = retire_table;
    if (table_user == TABLE_STREAM) begin
      table_read = stream_desc;
    end else if (table_user == TABLE_CHECK) begin
      table_read = '0;
      table_read.kind = TABLE_SLOT;
      table_read.bank = frame_q.bank;
      table_read.index = DESC_W'(frame_q.slot);
    end
  end

  assign stream_desc_ready = table_read_ready && table_user == TABLE_STREAM;
  assign slot_read_grant = table_read_ready && table_user == TABLE_CHECK;
  assign retire_table_ready = table_read_ready && table_user == TABLE_RETIRE;
  assign retire_table_grant = retire_table_valid && retire_table_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_held_q <= TABLE_NONE;
    end else begin
      table_held_q <= table_read_valid && !table_read_ready ? table_user : TABLE_NONE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_owner_q <= '0;
    end else begin
      table_owner_q <= {retire_table_grant, stream_desc_valid && stream_desc_ready};
    end
  end

  assign stream_desc_data_valid = table_data_valid && table_owner_q[0];

  // retirements: cyclic ones to status words and zero bytes, the others to their users

  // Every retirement is taken into a register first and sorted by kind from
  // there, so that neither its kind nor the DMA's ready reaches retire_ready.
  logic    sort_ready_q;
  logic    sort_valid_q;
  retire_t sort_q;
  logic    sort_take;
  logic    cyclic_retire_ready;

  assign retire_ready = sort_ready_q && !sort_valid_q;
  assign acyclic_retire_valid = sort_valid_q && sort_q.rec.kind == KIND_ACYCLIC;
  assign acyclic_retire = sort_q;
  assign dc_retire_valid = sort_valid_q && sort_q.rec.kind == KIND_DC;
  assign dc_retire = sort_q;

  always_comb begin
    case (sort_q.rec.kind)
      KIND_CYCLIC: sort_take = cyclic_retire_ready;
      KIND_ACYCLIC: sort_take = acyclic_retire_ready;
      default: sort_take = 1'b1;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sort_ready_q <= 1'b0;
      sort_valid_q <= 1'b0;
      sort_q <= '0;
    end else begin
      sort_ready_q <= 1'b1;
      if (sort_valid_q && sort_take) sort_valid_q <= 1'b0;
      if (retire_valid && retire_ready) begin
        sort_valid_q <= 1'b1;
        sort_q <= retire;
      end
    end
  end

  logic                          retire_chunk_valid;
  logic                          retire_chunk_ready;
  bdc_return_chunk_t             retire_chunk;
  logic                          retire_idle;
  logic                          retire_error_valid;
  error_t                        retire_error;
  logic                          flag_valid;
  logic              [TAG_W-1:0] flag_tag;
  logic                          flag_port;

  // a tag dropped on a full buffer is flagged until it retires
  // the ports take turns a cycle each, so no valid reaches a ready
  logic                          flag_turn_q;

  assign flag_port  = flag_turn_q;
  assign flag_valid = full_valid[flag_port];
  assign flag_tag   = full_tag[flag_port].tag;
  logic flag_ready_q;

  assign full_ready = !flag_ready_q ? 2'b00 : (flag_turn_q ? 2'b10 : 2'b01);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_turn_q  <= 1'b0;
      flag_ready_q <= 1'b0;
    end else begin
      flag_turn_q  <= !flag_turn_q;
      flag_ready_q <= 1'b1;
    end
  end

  bdc_return_retire #(
      .Cfg         (Cfg),
      .retire_t    (retire_t),
      .flags_t     (bdc_return_flags_t),
      .status_t    (status_t),
      .table_read_t(table_read_t),
      .table_rsp_t (table_rsp_t),
      .chunk_t     (bdc_return_chunk_t),
      .error_t     (error_t)
  ) u_retire (
      .clk             (clk),
      .rst_n           (rst_n),
      .ring            (ring),
      .fill_cycle      (fill_q),
      .retire_valid    (sort_valid_q && sort_q.rec.kind == KIND_CYCLIC),
      .retire_ready    (cyclic_retire_ready),
      .retire          (sort_q),
      .overtake_valid  (overtake_valid),
      .overtake_from   (overtake_from),
      .overtake_span   (overtake_span),
      .flag_valid      (flag_valid && flag_ready_q && full_tag[flag_port].ring == ring_q),
      .flag_tag        (flag_tag),
      .flag_gen        (full_tag[flag_port].gen),
      .reject_valid    (reject_valid),
      .reject_tag      (reject_tag),
      .reject_gen      (reject_gen),
      .store_read_valid(retire_store_valid),
      .store_read_ready(!lookup_store_read),
      .store_read_tag  (retire_store_tag),
      .store_data      (store_rdata),
      .table_read_valid(retire_table_valid),
      .table_read_ready(retire_table_ready),
      .table_read      (retire_table),
      .table_data_valid(table_data_valid && table_owner_q[1]),
      .table_data      (table_data),
      .chunk_valid     (retire_chunk_valid),
      .chunk_ready     (retire_chunk_ready),
      .chunk           (retire_chunk),
      .status_valid    (status_valid),
      .status_ready    (status_ready),
      .status_slot     (status_slot),
      .status          (status),
      .error_valid     (retire_error_valid),
      .error_record    (retire_error),
      .idle            (retire_idle)
  );

  // image writes: the stream first, zero bytes in its gaps

  logic              image_chunk_valid;
  logic              image_chunk_ready;
  bdc_return_chunk_t image_chunk;
  logic              image_idle;
  logic              image_writer_idle;
  logic              queued_chunk_valid;
  logic              queued_chunk_ready;
  bdc_return_chunk_t queued_chunk;

  logic              retire_held_q;
  logic              pick_retire;

  // a chunk offered and not taken keeps the port until it is taken
  assign pick_retire = retire_held_q || (retire_chunk_valid && !stream_chunk_valid);
  assign image_chunk_valid = stream_chunk_valid || retire_chunk_valid;
  assign image_chunk = pick_retire ? retire_chunk : stream_chunk;
  assign stream_chunk_ready = image_chunk_ready && !pick_retire;
  assign retire_chunk_ready = image_chunk_ready && pick_retire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_held_q <= 1'b0;
    end else begin
      retire_held_q <= pick_retire && retire_chunk_valid && !image_chunk_ready;
    end
  end

  // Chunks are queued ahead of the image writer, which keeps the feed queue
  // and the stream out of the writer's line assembly in one cycle.
  bdc_fifo #(
      .data_t(bdc_return_chunk_t),
      .DEPTH (2)
  ) u_chunks (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (image_chunk_valid),
      .in_ready (image_chunk_ready),
      .in_data  (image_chunk),
      .out_valid(queued_chunk_valid),
      .out_ready(queued_chunk_ready),
      .out_data (queued_chunk),
      .count    ()
  );

  assign image_idle = image_writer_idle && !queued_chunk_valid;

  bdc_return_image #(
      .chunk_t(bdc_return_chunk_t),
      .req_t  (image_req_t),
      .rsp_t  (image_rsp_t)
  ) u_image (
      .clk            (clk),
      .rst_n          (rst_n),
      .chunk_valid    (queued_chunk_valid),
      .chunk_ready    (queued_chunk_ready),
      .chunk          (queued_chunk),
      .image_req_valid(image_req_valid),
      .image_req_ready(image_req_ready),
      .image_req      (image_req),
      .image_rsp_valid(image_rsp_valid),
      .image_rsp      (image_rsp),
      .idle           (image_writer_idle)
  );

  // lookup stage
  //
  // A lookup goes out only when the check stage is empty or hands its copy
  // on in that cycle, and never while the check or update stage holds a copy
  // of the same tag, as "Tag protocol", section Record pipeline, requires.
  // The tracker keeps the other interlock, against its deadline check.

  logic              lookup_busy_q;
  copy_t             lookup_copy_q;
  logic              lookup_sent_q;
  logic              flags_due_q;
  bdc_return_flags_t lookup_flags_q;
  // the update stage keeps the checked frame whole, though not its slot and bank
  /* verilator lint_off UNUSEDSIGNAL */
  frame_t            update_frame_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              check_free;
  logic              tag_held;
  logic              lookup_fire;
  bdc_return_flags_t flags_now;

  assign header_to_lookup = header_done && !header_foreign_ring && !header_hold && !lookup_busy_q;
  // only an empty update stage takes the copy, which keeps update_ready off this path
  assign check_free = !frame_valid_q || (check_done && !update_valid_q);
  assign tag_held = (frame_valid_q && frame_q.copy.tag.tag == lookup_copy_q.tag.tag) ||
      (update_valid_q && update_frame_q.copy.tag.tag == lookup_copy_q.tag.tag);
  assign lookup_valid = lookup_busy_q && !lookup_sent_q && check_free && !tag_held;
  assign lookup_fire = lookup_valid && lookup_ready;
  assign lookup_store_read = lookup_fire;

  always_comb begin
    lookup = '0;
    lookup.tag = lookup_copy_q.tag.tag;
    lookup.gen = lookup_copy_q.tag.gen;
  end

  assign flags_now = flags_due_q ? store_rdata : lookup_flags_q;

  // the decision on the record as the lookup read it
  function automatic logic is_older(input logic [WIRE_CYCLE_W-1:0] cycle,
                                    input logic [WIRE_CYCLE_W-1:0] fill);
    logic [WIRE_CYCLE_W-1:0] distance;
    distance = cycle - fill;
    return 32'(distance) >= WireCycleHalf;
  endfunction

  always_comb begin
    logic [COPIES-1:0] copy_bit;
    logic              cycle_wrong;
    copy_bit = COPIES'(1) << lookup_copy_q.tag.copy;
    cycle_wrong = lookup_copy_q.cyclic != (lookup_rsp.rec.kind == KIND_CYCLIC) ||
        (lookup_copy_q.cyclic && (is_older(lookup_copy_q.cycle, fill_q[WIRE_CYCLE_W-1:0]) ||
        lookup_copy_q.cycle != lookup_rsp.rec.cycle[WIRE_CYCLE_W-1:0]));
    check_frame = '0;
    check_frame.copy = lookup_copy_q;
    check_frame.first = lookup_rsp.rec.returned == '0;
    check_frame.complete = lookup_copy_q.hop == HOP_W'(node_count);
    check_frame.last_copy = check_frame.complete ||
        (lookup_rsp.rec.returned | copy_bit) == lookup_rsp.rec.expected;
    check_frame.broken = lookup_rsp.rec.broken;
    check_frame.dual = lookup_rsp.rec.expected == '1;
    check_frame.bank = lookup_rsp.rec.bank;
    check_frame.slot = lookup_rsp.rec.slot;
    check_frame.rec_cycle = lookup_rsp.rec.cycle;
    check_frame.epoch = lookup_rsp.rec.epoch;
    // the pieces of a forwarded frame after the first one add to its flags
    check_frame.flags = check_frame.first && lookup_copy_q.piece_first == '0 ? '0 : flags_now;
    if (!lookup_rsp.live) begin
      check_frame.action = ACT_DROP_UNKNOWN;
    end else if (!lookup_rsp.valid || cycle_wrong ||
                 (lookup_rsp.rec.forwarded && lookup_copy_q.forwarded &&
                  lookup_copy_q.piece_first != lookup_rsp.first)) begin
      // a piece whose first index is not the next one follows a lost piece
      check_frame.action = ACT_DROP_STALE;
    end else if (!lookup_rsp.rec.expected[lookup_copy_q.tag.copy] ||
                 lookup_rsp.rec.returned[lookup_copy_q.tag.copy]) begin
      check_frame.action = ACT_DROP_LATE;
    end else if (lookup_copy_q.home && lookup_rsp.rec.expected == copy_bit &&
                 forward_open[!port_of(lookup_copy_q.source)]) begin
      // Launched on this port alone and cut by a break: forwarded out of the
      // other. While the forwarder holds an earlier copy this one goes back to
      // its head, so that only its own queue waits.
      check_frame.action = catch_free ? ACT_CATCH : ACT_HOLD;
      check_frame.catch_wait = !catch_free;
    end else if (lookup_copy_q.home && lookup_copy_q.cyclic &&
                 is_later(lookup_copy_q.cycle, fill_q[WIRE_CYCLE_W-1:0])) begin
      check_frame.action = ACT_HOLD;
    end else if (lookup_rsp.rec.kind == KIND_DC) begin
      check_frame.action = ACT_DC;
    end else if (lookup_rsp.rec.kind == KIND_ACYCLIC) begin
      check_frame.action = ACT_ACYCLIC;
    end else begin
      check_frame.action = ACT_CYCLIC;
    end
  end

  assign check_load = lookup_busy_q && lookup_sent_q && lookup_rsp_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_busy_q <= 1'b0;
      lookup_copy_q <= '0;
      lookup_sent_q <= 1'b0;
      flags_due_q <= 1'b0;
      lookup_flags_q <= '0;
    end else begin
      flags_due_q <= lookup_fire;
      if (flags_due_q) begin
        lookup_flags_q <= store_rdata;
      end
      if (header_to_lookup) begin
        lookup_busy_q <= 1'b1;
        lookup_copy_q <= header_copy;
        lookup_sent_q <= 1'b0;
      end
      if (lookup_fire) begin
        lookup_sent_q <= 1'b1;
      end
      if (check_load) begin
        lookup_busy_q <= 1'b0;
        lookup_sent_q <= 1'b0;
      end
    end
  end

  // outcome of the copy in check

  logic fault_structure_q;
  logic fault_length_q;
  logic [PIECE_W-1:0] datagrams_q;
  logic fault_position_q;
  logic fault_wkc_short_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_structure_q <= 1'b0;
      fault_length_q <= 1'b0;
      fault_position_q <= 1'b0;
      fault_wkc_short_q <= 1'b0;
      datagrams_q <= '0;
    end else begin
      if (check_load) begin
        fault_structure_q <= 1'b0;
        fault_length_q <= 1'b0;
        fault_position_q <= 1'b0;
        fault_wkc_short_q <= 1'b0;
      end
      if (result_valid && !wet_q) begin
        fault_structure_q <= result_structure;
        fault_length_q <= result_length;
        datagrams_q <= result_datagrams;
      end
      if (block_result_valid && block_known_q && !block_result_ok) begin
        fault_structure_q <= 1'b1;
      end
      if (result_valid && wet_q) begin
        fault_position_q  <= result_position;
        fault_wkc_short_q <= result_wkc_short;
      end
    end
  end

  // update stage: one update per lookup, in lookup order

  // structure and length drop the copy, a position fault is merged and flagged
  typedef struct packed {
    logic structure;
    logic length;
    logic position;
    logic wkc_short;
  } fault_t;

  fault_t              update_fault_q;
  logic   [PIECE_W-1:0] update_datagrams_q;
  logic   [       2:0] event_mask_q;
  event_t              event_base_q;
  logic                update_fire;
  logic   [COPIES-1:0] update_copy_bit;
  logic                arrival_port;
  logic                rejected;
  logic                caught;

  assign check_to_update = !update_valid_q || update_fire;
  assign update_valid = update_valid_q && event_mask_q == '0;
  assign update_fire = update_valid && update_ready;
  assign rejected = update_frame_q.action == ACT_CYCLIC &&
      (update_fault_q.structure || update_fault_q.length);
  assign caught = update_frame_q.action == ACT_CATCH;
  assign accepted = update_frame_q.action inside {ACT_CYCLIC, ACT_DC, ACT_ACYCLIC} && !rejected;
  assign update_copy_bit = COPIES'(1) << update_frame_q.copy.tag.copy;
  assign arrival_port = port_of(update_frame_q.copy.source);
  assign reject_valid = update_fire && rejected;
  assign reject_tag = update_frame_q.copy.tag.tag;
  assign reject_gen = update_frame_q.copy.tag.gen;
  assign update_drop = update_fire &&
      update_frame_q.action inside {ACT_DROP_UNKNOWN, ACT_DROP_STALE, ACT_DROP_LATE};

  always_comb begin
    update = '0;
    update.tag = update_frame_q.copy.tag.tag;
    update.gen = update_frame_q.copy.tag.gen;
    // a piece before the last one is taken without returning its copy
    update.returned = accepted && !update_frame_q.copy.piece_more ? update_copy_bit : '0;
    update.complete = accepted && !update_frame_q.copy.piece_more && update_frame_q.complete;
    update.forwarded = caught;
    update.first = update_frame_q.copy.piece_first;
    update.piece = accepted && update_frame_q.copy.piece_more;
    update.datagrams = update_datagrams_q;
    // a dropped or handed-off copy no longer holds its frame's deadline
    update.unarrive = rejected || caught ? update_copy_bit : '0;
  end

  // the flags the frame keeps after this copy
  function automatic logic [NODE_W-1:0] saturate_hop(input logic [HOP_W:0] hop);
    return hop > (HOP_W + 1)'(HopMax) ? NODE_W'(HopMax) : NODE_W'(hop);
  endfunction

  always_comb begin
    bdc_return_flags_t previous;
    previous = update_frame_q.flags;
    store_wdata = previous;
    store_wdata.ports = previous.ports | (COPIES'(1) << arrival_port);
    store_wdata.merged = previous.merged || (!update_frame_q.first && !update_frame_q.complete);
    store_wdata.length_error = previous.length_error || update_fault_q.position;
    store_wdata.wkc_short = update_frame_q.last_copy && update_fault_q.wkc_short ||
        (update_frame_q.copy.piece_first != '0 && previous.wkc_short);
    if (update_frame_q.first || update_frame_q.complete) begin
      store_wdata.hop = saturate_hop((HOP_W + 1)'(update_frame_q.copy.hop));
    end else begin
      store_wdata.hop =
          saturate_hop((HOP_W + 1)'(previous.hop) + (HOP_W + 1)'(update_frame_q.copy.hop));
    end
  end

  // A caught copy is reported to the redundancy manager when it is caught,
  // because it gives the break position and may wait long for a gap on the
  // other port. An accepted copy's report goes first when both fall together.
  logic           catch_seen_q;
  seen_t          catch_seen_record_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      catch_seen_q <= 1'b0;
      catch_seen_record_q <= '0;
    end else begin
      if (!(update_fire && accepted)) begin
        catch_seen_q <= 1'b0;
      end
      if (check_load && check_frame.action == ACT_CATCH) begin
        catch_seen_q <= 1'b1;
        catch_seen_record_q <= '0;
        catch_seen_record_q.tag <= check_frame.copy.tag.tag;
        catch_seen_record_q.copy <= check_frame.copy.tag.copy;
        catch_seen_record_q.port <= port_of(check_frame.copy.source);
        catch_seen_record_q.hop <= check_frame.copy.hop;
        catch_seen_record_q.broken <= check_frame.broken;
      end
    end
  end

  assign store_write = update_fire && accepted && update_frame_q.action == ACT_CYCLIC;
  assign store_waddr = update_frame_q.copy.tag.tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_q <= 1'b0;
      update_frame_q <= '0;
      update_fault_q <= '0;
      update_datagrams_q <= '0;
    end else begin
      if (update_fire) begin
        update_valid_q <= 1'b0;
      end
      if (check_done && check_to_update) begin
        update_valid_q <= 1'b1;
        update_frame_q <= frame_q;
        update_fault_q.structure <= fault_structure_q;
        update_fault_q.length <= fault_length_q || (feed_cyclic && !length_ok);
        update_fault_q.position <= fault_position_q;
        update_fault_q.wkc_short <= fault_wkc_short_q;
        update_datagrams_q <= datagrams_q;
      end
    end
  end

  // reports: events one a cycle, records, drops and hop counts

  localparam int unsigned EventWrongPort = 0;
  localparam int unsigned EventShortHop = 1;
  localparam int unsigned EventWkcShort = 2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_mask_q <= '0;
      event_base_q <= '0;
      event_valid  <= 1'b0;
      event_record <= '0;
    end else begin
      event_valid <= 1'b0;
      if (event_mask_q != '0) begin
        event_valid  <= 1'b1;
        event_record <= event_base_q;
        if (event_mask_q[EventWrongPort]) begin
          event_record.kind <= EVENT_WRONG_PORT;
          event_mask_q[EventWrongPort] <= 1'b0;
        end else if (event_mask_q[EventShortHop]) begin
          event_record.kind <= EVENT_SHORT_HOP;
          event_mask_q[EventShortHop] <= 1'b0;
        end else begin
          event_record.kind <= EVENT_WKC_SHORT;
          event_mask_q[EventWkcShort] <= 1'b0;
        end
      end
      if (update_fire && (accepted || caught)) begin
        event_mask_q[EventWrongPort] <= !update_frame_q.copy.forwarded &&
            arrival_port == update_frame_q.copy.tag.copy;
        event_mask_q[EventShortHop] <= update_frame_q.copy.hop < HOP_W'(node_count);
        event_mask_q[EventWkcShort] <= update_frame_q.last_copy && update_fault_q.wkc_short &&
            !update_frame_q.complete;
        event_base_q <= '0;
        event_base_q.copy <= update_frame_q.copy.tag.copy;
        event_base_q.port <= arrival_port;
        event_base_q.tag <= update_frame_q.copy.tag.tag;
        event_base_q.hop <= update_frame_q.copy.hop;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_valid[0] <= 1'b0;
      error_record[0] <= '0;
      error_valid[2] <= 1'b0;
      error_record[2] <= '0;
      copy_dropped <= 1'b0;
      hops_valid <= 1'b0;
      hops <= '0;
      seen_valid <= 1'b0;
      seen <= '0;
    end else begin
      seen_valid <= update_fire && accepted || catch_seen_q && !(update_fire && accepted);
      seen <= catch_seen_record_q;
      if (update_fire && accepted) begin
        seen <= '0;
        seen.tag <= update_frame_q.copy.tag.tag;
        seen.copy <= update_frame_q.copy.tag.copy;
        seen.port <= arrival_port;
        seen.hop <= update_frame_q.copy.hop;
        seen.forwarded <= update_frame_q.copy.forwarded;
        seen.broken <= update_frame_q.broken;
        seen.dual <= update_frame_q.dual;
        seen.complete <= update_frame_q.complete;
      end
      error_valid[0] <= update_fire &&
          (update_frame_q.action inside {ACT_DROP_UNKNOWN, ACT_DROP_STALE} || rejected ||
           accepted && update_fault_q.position);
      error_record[0] <= '0;
      error_record[0].ring <= ring;
      error_record[0].port <= {ring, arrival_port};
      error_record[0].tag <= update_frame_q.copy.tag.tag;
      case (update_frame_q.action)
        ACT_DROP_UNKNOWN: error_record[0].code <= ERR_UNKNOWN_TAG;
        ACT_DROP_STALE: error_record[0].code <= ERR_STALE_GEN;
        default:
        error_record[0].code <= update_fault_q.structure || update_fault_q.position && !rejected ?
            ERR_STRUCTURE : ERR_LENGTH;
      endcase

      // the other ring's copy is dropped at the header stage
      error_valid[2] <= header_drop;
      error_record[2] <= '0;
      error_record[2].code <= ERR_UNKNOWN_TAG;
      error_record[2].ring <= ring;
      error_record[2].port <= {ring, port_of(header_queue_q)};
      error_record[2].tag <= header_copy.tag.tag;

      copy_dropped <= update_drop || header_drop;
      hops_valid <= update_fire && accepted && arrival_port && !update_frame_q.broken;
      hops <= NODE_W'(update_frame_q.copy.hop);
    end
  end

  assign error_valid[1]  = retire_error_valid;
  assign error_record[1] = retire_error;

  // in use, and nothing of the fill cycle left

  always_comb begin
    for (int unsigned q = 0; q < Queues; q++) begin
      in_use[q] = (header_busy_q && header_queue_q == QueueWidth'(q)) ||
          (lookup_busy_q && lookup_copy_q.source == QueueWidth'(q)) ||
          (frame_valid_q && !popped_q && frame_q.copy.source == QueueWidth'(q));
    end
  end

  // A head that has just arrived counts one cycle late, which keeps the queue
  // inputs off this output. Such a copy is older than the fill cycle once the
  // cycle completes, and is dropped.
  logic [Queues-1:0] eligible_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eligible_q <= '0;
    end else begin
      eligible_q <= eligible;
    end
  end

  // A held head of the new fill cycle is released one cycle after the fill
  // cycle moves, so it counts as work until then. The fill cycle steps by one,
  // so its lowest bit shows a move; a jump at the start of a ring holds nothing.
  //
  // drained leaves a flop and drops for a cycle after each high cycle. A swap
  // taken on a high cycle moves fill_cycle one cycle later, and the low cycle
  // covers that step until the move is seen here.
  logic drained_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_q <= 1'b0;
    end else begin
      drained_q <= !drained_q && fill_q[0] == fill_cycle[0] && release_hold == '0 &&
          !header_busy_q && !lookup_busy_q && !frame_valid_q && !update_valid_q &&
          event_mask_q == '0 && !feed_active_q && !feed_out_valid && image_idle && retire_idle &&
          eligible_q == '0 && !sort_valid_q;
    end
  end

  assign drained = drained_q;

  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        lookup_ready,
        lookup_rsp_valid,
        update_ready,
        retire_valid,
        table_read_ready,
        image_req_ready,
        status_ready,
        dc_ready,
        acyclic_ready,
        main_valid,
        forward_valid,
        read_ready
      }
  ))
  else $error("bdc_return_proc: unknown handshake input");

  assert property (@(posedge clk) disable iff (!rst_n)
                   lookup_valid && !lookup_ready |=> lookup_valid && $stable(
      lookup
  ))
  else $error("bdc_return_proc: lookup withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n)
                   update_valid && !update_ready |=> update_valid && $stable(
      update
  ))
  else $error("bdc_return_proc: update withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) lookup_rsp_valid |-> lookup_sent_q)
  else $error("bdc_return_proc: lookup response without a lookup");

  assert property (@(posedge clk) disable iff (!rst_n) check_load |-> !frame_valid_q)
  else $error("bdc_return_proc: lookup answered with the check stage full");

  // the interlock of the record pipeline
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> !tag_held)
  else $error("bdc_return_proc: lookup of a tag held in check or update");

  assert property (@(posedge clk) disable iff (!rst_n)
                   check_load && check_frame.action == ACT_CYCLIC |->
                   lookup_rsp.rec.cycle == fill_q)
  else $error("bdc_return_proc: copy accepted outside the fill cycle");

  for (genvar p = 0; p < COPIES; p++) begin : g_port_checks
    address_t address;
    address_t address_q;
    logic     waiting_q;

    // The address is compared with a flop copy, because Verilator 5.052 reports
    // $stable of this net as failing while the value holds.
    assign address = read_address[p];

    always_ff @(posedge clk) begin
      address_q <= address;
      waiting_q <= read_valid[p] && !read_ready[p];
    end

    assert property (@(posedge clk) disable iff (!rst_n)
                     waiting_q |-> read_valid[p] && address == address_q)
    else $error("bdc_return_proc: buffer read withdrawn");

    assert property (@(posedge clk) disable iff (!rst_n) main_pop[p] |-> main_valid[p])
    else $error("bdc_return_proc: pop of an empty main queue");

    assert property (@(posedge clk) disable iff (!rst_n) forward_pop[p] |-> forward_valid[p])
    else $error("bdc_return_proc: pop of an empty forwarded queue");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   dc_valid && !dc_ready |=> dc_valid && $stable(
      dc_word
  ))
  else $error("bdc_return_proc: DC engine word withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n)
                   acyclic_valid && !acyclic_ready |=> acyclic_valid && $stable(
      acyclic_word
  ))
  else $error("bdc_return_proc: acyclic word withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n)
                   table_read_valid && !table_read_ready |=> table_read_valid &&
                   $stable(
      table_read
  ))
  else $error("bdc_return_proc: table read withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) feed_push |-> feed_count != FeedCountWidth'(FeedDepth))
  else $error("bdc_return_proc: word feed overflow");

  assert property (@(posedge clk) disable iff (!rst_n)
                   catch_valid && catch_ready && catch_word.sof |-> catch_free)
  else $error("bdc_return_proc: caught copy passed while the forwarder holds one");

  assert property (@(posedge clk) disable iff (!rst_n) drained |=> !drained)
  else $error("bdc_return_proc: drained high in two cycles in a row");

  // a rejected copy has written nothing and takes no copy bit
  assert property (@(posedge clk) disable iff (!rst_n) update_fire && rejected |->
                   update.returned == '0 && !store_write)
  else $error("bdc_return_proc: copy that failed its checks accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
                   frame_valid_q && !wet_q && feed_cyclic |-> !stream_chunk_valid)
  else $error("bdc_return_proc: image written before the copy passed its checks");

  assert property (@(posedge clk) disable iff (!rst_n) pop_now && acyclic_twice |-> second_pass_q)
  else $error("bdc_return_proc: acyclic copy popped before its second pass");

  assert property (@(posedge clk) disable iff (!rst_n) preview_q |-> acyclic_twice && !second_pass_q)
  else $error("bdc_return_proc: first pass open for a copy passed once");

`endif

endmodule
