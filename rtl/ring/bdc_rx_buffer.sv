module bdc_rx_buffer #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type rx_t = bdc_pkg::bdc_mac_rx_t,
    parameter type desc_t = bdc_pkg::bdc_rx_desc_t,
    parameter type wire_tag_t = bdc_pkg::bdc_wire_tag_t,
    parameter type event_t = bdc_pkg::bdc_event_t,
    parameter type arrival_t = bdc_pkg::bdc_arrival_t,
    parameter type error_t = bdc_pkg::bdc_error_t,
    localparam int unsigned Words = Cfg.rx_buffer_bytes / bdc_pkg::WORD_BYTES,
    localparam int unsigned AddressWidth = $clog2(Words)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic      [ bdc_pkg::PORT_W-1:0] port,
    input  logic      [                15:0] ethertype,
    // receive domain of the port ready, transmit domain of the ring's ports
    // ready, and the normal timeout
    input  logic                             port_ready,
    input  logic                             tx_ready,
    // port enabled, read at the start of each frame
    input  logic                             port_enable,
    input  logic      [                31:0] now_low_ns,
    input  logic      [bdc_pkg::EPOCH_W-1:0] epoch,
    input  logic      [                31:0] timeout_ns,
    output logic                             reset_quiet,
    // MAC receive words
    input  logic                             mac_valid,
    output logic                             mac_ready,
    input  rx_t                              mac_word,
    // queue heads
    output logic                             main_valid,
    output desc_t                            main_head,
    input  logic                             main_pop,
    output logic                             forward_valid,
    output desc_t                            forward_head,
    input  logic                             forward_pop,
    // word reads
    input  logic                             read_valid,
    output logic                             read_ready,
    input  logic      [    AddressWidth-1:0] read_address,
    output logic                             read_data_valid,
    output logic      [ bdc_pkg::WORD_W-1:0] read_data,
    // tags of copies dropped on a full buffer
    output logic                             full_valid,
    input  logic                             full_ready,
    output wire_tag_t                        full_tag,
    // a frame of the ring released to its queue, pulse
    output logic                             arrival_valid,
    output arrival_t                         arrival,
    // pulses
    output logic                             event_valid,
    output event_t                           event_record,
    output logic                             error_valid,
    output error_t                           error_record,
    output logic                             foreign_drop
);

  import bdc_pkg::*;

  // The tag report queue leaves its fill level open.
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned PointerWidth = AddressWidth + 1;
  localparam int unsigned HeaderWords = 2;
  localparam int unsigned MaxFrames = 1024;
  localparam int unsigned DoneWidth = $clog2(MaxFrames + 1);
  localparam int unsigned IndexWidth = 3;
  localparam int unsigned FullDepth = 4;

  // header and tag word positions in the frame
  localparam logic [IndexWidth-1:0] PieceWordIndex = IndexWidth'(2);
  localparam logic [IndexWidth-1:0] TagWordIndex = IndexWidth'(3);
  localparam logic [IndexWidth-1:0] AreaWordIndex = IndexWidth'(4);
  localparam logic [IndexWidth-1:0] CycleWordIndex = IndexWidth'(5);
  localparam int unsigned ForwardedBit = 30;

  typedef logic [PointerWidth-1:0] pointer_t;

  // stored header: bytes, status and forwarded flag, then the SFD count
  typedef struct packed {
    logic [8:0]       reserved;
    logic             forwarded;
    bdc_rx_status_t   status;
    logic [LEN_W-1:0] bytes;
  } header_t;

  // the fields of a stored header that a queue head keeps
  typedef struct packed {
    logic             forwarded;
    bdc_rx_status_t   status;
    logic [LEN_W-1:0] bytes;
  } head_t;

  typedef logic [AddressWidth-1:0] address_t;

  typedef struct packed {
    pointer_t           start;
    pointer_t           finish;
    header_t            header;
    logic [COUNT_W-1:0] sfd_count;
    logic               arrival;
    arrival_t           report;
  } publish_t;

  typedef enum logic [2:0] {
    OWNER_NONE,
    OWNER_MAIN,
    OWNER_FORWARD,
    OWNER_EXTERNAL
  } owner_e;

  function automatic pointer_t frame_words(input logic [LEN_W-1:0] bytes);
    logic [LEN_W:0] rounded;
    rounded = {1'b0, bytes} + (LEN_W + 1)'(WORD_BYTES - 1);
    return pointer_t'(rounded >> 2) + pointer_t'(HeaderWords);
  endfunction

  // write side

  logic                         ready_q;
  logic                         mac_fire;
  logic                         word_valid_q;
  rx_t                          word_q;
  logic                         in_frame_q;
  logic                         store_q;
  logic                         enable_q;
  logic                         blocked_q;
  logic                         frame_blocked;
  logic                         full_q;
  logic                         foreign_q;
  logic                         forwarded_q;
  logic                         tag_known_q;
  wire_tag_t                    tag_q;
  logic      [       HOP_W-1:0] hop_q;
  logic      [             7:0] piece_q;
  logic      [             7:0] frame_piece;
  logic      [WIRE_CYCLE_W-1:0] cycle_q;
  logic                         cycle_known_q;
  logic      [       HOP_W-1:0] frame_hop;
  logic      [WIRE_CYCLE_W-1:0] frame_cycle;
  logic                         frame_cycle_known;
  logic      [  IndexWidth-1:0] index_q;
  logic      [       LEN_W-1:0] bytes_q;
  pointer_t                     write_q;
  pointer_t                     start_q;
  pointer_t                     free_q;
  pointer_t                     published_q;
  pointer_t                     used;
  logic      [  IndexWidth-1:0] index;
  logic                         frame_store;
  logic                         foreign_now;
  logic                         frame_forwarded;
  logic                         frame_tag_known;
  wire_tag_t                    frame_tag;
  logic      [       LEN_W-1:0] frame_bytes;
  logic                         room;
  logic                         data_write;
  pointer_t                     data_pointer;
  logic      [            15:0] ethertype_q;
  logic                         write_pending_q;
  logic      [AddressWidth-1:0] write_address_q;
  logic      [      WORD_W-1:0] write_data_q;
  logic                         frame_end;
  logic                         frame_failed;
  logic                         frame_good;
  logic                         frame_full;

  assign mac_ready = ready_q;
  assign mac_fire = mac_valid && mac_ready;

  // the word is taken into a register first, so that no input reaches a ready
  assign used = write_q - free_q;

  // frame in progress after this word
  always_comb begin
    index = word_q.word.sof ? '0 : index_q;
    frame_blocked = word_q.word.sof ? !enable_q : blocked_q;
    frame_store = word_q.word.sof ? enable_q : store_q;
    frame_forwarded = word_q.word.sof ? 1'b0 : forwarded_q;
    frame_tag_known = word_q.word.sof ? 1'b0 : tag_known_q;
    frame_tag = tag_q;
    frame_hop = hop_q;
    frame_piece = piece_q;
    frame_cycle = cycle_q;
    frame_cycle_known = word_q.word.sof ? 1'b0 : cycle_known_q;
    frame_bytes = (word_q.word.sof ? '0 : bytes_q) + LEN_W'(word_q.word.bytes);

    foreign_now = index == TagWordIndex &&
        {word_q.word.data[7:0], word_q.word.data[15:8]} != ethertype_q;
    if (index == TagWordIndex) begin
      frame_tag = wire_tag_t'(word_q.word.data[31:16]);
      frame_tag_known = 1'b1;
    end
    if (index == PieceWordIndex) begin
      frame_piece = word_q.word.data[31:24];
    end
    if (index == AreaWordIndex) begin
      frame_forwarded = word_q.word.data[ForwardedBit];
      frame_hop = word_q.word.data[HOP_W-1:0];
    end
    if (index == CycleWordIndex) begin
      frame_cycle = word_q.word.data[WIRE_CYCLE_W-1:0];
      frame_cycle_known = 1'b1;
    end

    // the header words are reserved with the first data word
    if (word_q.word.sof) begin
      room = 32'(used) + HeaderWords + 1 <= Words;
      data_pointer = write_q + pointer_t'(HeaderWords);
    end else begin
      room = 32'(used) < Words;
      data_pointer = write_q;
    end
  end

  assign data_write = word_valid_q && (word_q.word.sof || in_frame_q) && frame_store &&
      !foreign_now && room;
  assign frame_end = word_valid_q && (word_q.word.sof || in_frame_q) && word_q.word.eof;
  assign frame_failed = word_q.status != '0;
  assign frame_full = (full_q && !word_q.word.sof) || (frame_store && !foreign_now && !room);
  assign frame_good = !frame_failed && !(foreign_q && !word_q.word.sof) && !foreign_now &&
      !frame_full && !frame_blocked;

  // header writes of finished frames
  logic     publish_push;
  logic     publish_in_ready;
  publish_t publish_in;
  logic     publish_valid;
  logic     publish_pop;
  publish_t publish_job;
  logic     header_phase_q;
  logic     header_write;

  assign publish_push = frame_end && frame_good;

  always_comb begin
    publish_in = '0;
    publish_in.start = word_q.word.sof ? write_q : start_q;
    publish_in.finish = data_pointer + pointer_t'(1);
    publish_in.header.bytes = frame_bytes;
    publish_in.header.status = word_q.status;
    publish_in.header.forwarded = frame_forwarded;
    publish_in.sfd_count = word_q.sfd_count;
    publish_in.arrival = frame_cycle_known && frame_tag.ring == port[PORT_W-1];
    publish_in.report.tag = frame_tag;
    publish_in.report.cycle = frame_cycle;
    publish_in.report.hop = frame_hop;
    publish_in.report.forwarded = frame_forwarded;
    // the piece field of a forwarded frame, whose bit 7 marks the last piece
    if (frame_forwarded) begin
      publish_in.report.first = frame_piece[PIECE_W-1:0];
      publish_in.report.more  = !frame_piece[7];
    end
  end

  bdc_fifo #(
      .data_t(publish_t),
      .DEPTH (2)
  ) u_publish (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (publish_push),
      .in_ready (publish_in_ready),
      .in_data  (publish_in),
      .out_valid(publish_valid),
      .out_ready(publish_pop),
      .out_data (publish_job),
      .count    ()
  );

  assign header_write = publish_valid && !write_pending_q;
  assign publish_pop  = header_write && header_phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_q <= 1'b0;
      word_q <= '0;
      ethertype_q <= '0;
      enable_q <= 1'b0;
      write_pending_q <= 1'b0;
      write_address_q <= '0;
      write_data_q <= '0;
    end else begin
      word_valid_q <= mac_fire;
      if (mac_fire) begin
        word_q <= mac_word;
      end
      ethertype_q <= ethertype;
      enable_q <= port_enable;

      // the memory write goes out a cycle after the decision
      write_pending_q <= data_write;
      if (data_write) begin
        write_address_q <= data_pointer[AddressWidth-1:0];
        write_data_q <= word_q.word.data;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      in_frame_q <= 1'b0;
      store_q <= 1'b0;
      blocked_q <= 1'b0;
      full_q <= 1'b0;
      foreign_q <= 1'b0;
      forwarded_q <= 1'b0;
      tag_known_q <= 1'b0;
      tag_q <= '0;
      hop_q <= '0;
      piece_q <= '0;
      cycle_q <= '0;
      cycle_known_q <= 1'b0;
      index_q <= '0;
      bytes_q <= '0;
      write_q <= '0;
      start_q <= '0;
      header_phase_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      if (header_write) begin
        header_phase_q <= !header_phase_q;
      end

      // words outside a frame are left over from a reset and are dropped
      if (word_valid_q && (word_q.word.sof || in_frame_q)) begin
        in_frame_q <= !word_q.word.eof;
        store_q <= frame_store && !foreign_now && room;
        blocked_q <= frame_blocked;
        full_q <= frame_full;
        foreign_q <= (foreign_q && !word_q.word.sof) || foreign_now;
        forwarded_q <= frame_forwarded;
        tag_known_q <= frame_tag_known;
        tag_q <= frame_tag;
        hop_q <= frame_hop;
        piece_q <= frame_piece;
        cycle_q <= frame_cycle;
        cycle_known_q <= frame_cycle_known;
        if (index != '1) begin
          index_q <= index + IndexWidth'(1);
        end
        bytes_q <= frame_bytes;
        if (word_q.word.sof) begin
          start_q <= write_q;
        end
        if (data_write) begin
          write_q <= data_pointer + pointer_t'(1);
        end
        if (frame_end && !frame_good) begin
          write_q <= word_q.word.sof ? write_q : start_q;
        end
      end
    end
  end

  // receive and transmit reset windows

  // Both windows are waits in elapsed time, so they are counted in steady
  // time and a step of the system time inside one neither ends nor holds it.
  logic [31:0] steady_ns;

  bdc_steady_time u_steady_time (
      .clk           (clk),
      .rst_n         (rst_n),
      .now_ns        (now_low_ns),
      .epoch         (epoch),
      .steady_ns     (steady_ns),
      .shift         (),
      .shift_valid   (),
      .now_aligned_ns(),
      .epoch_aligned ()
  );

  // A receive reset leaves the cable intact, so the truncated and missing
  // returns that it causes must not count as a break.
  bdc_rx_reset_window u_reset_window (
      .clk       (clk),
      .rst_n     (rst_n),
      .port_ready(port_ready),
      .steady_ns (steady_ns),
      .timeout_ns(timeout_ns),
      .quiet     (reset_quiet)
  );

  // A copy cut off by a transmit reset comes back truncated on an intact
  // ring, within one round trip of the cut. Its tag cannot be trusted, so
  // every truncated return is kept from counting as a break for the same
  // span after the transmitters are ready again.
  logic tx_quiet;

  bdc_rx_reset_window u_tx_reset_window (
      .clk       (clk),
      .rst_n     (rst_n),
      .port_ready(tx_ready),
      .steady_ns (steady_ns),
      .timeout_ns(timeout_ns),
      .quiet     (tx_quiet)
  );

  // drop reports

  logic            full_push;
  logic            full_in_ready;
  bdc_error_code_e drop_code;

  always_comb begin
    drop_code = ERR_NONE;
    if (word_q.status.overflow) begin
      drop_code = ERR_RX_OVERFLOW;
    end else if (word_q.status.rx_error) begin
      drop_code = ERR_RX_ERROR;
    end else if (word_q.status.truncated) begin
      drop_code = ERR_RX_TRUNCATED;
    end else if (word_q.status.oversize) begin
      drop_code = ERR_RX_OVERSIZE;
    end else if (word_q.status.runt) begin
      drop_code = ERR_RX_RUNT;
    end else if (word_q.status.fcs_error) begin
      drop_code = ERR_RX_FCS;
    end else if (frame_full && !foreign_now && !(foreign_q && !word_q.word.sof)) begin
      drop_code = ERR_BUFFER_FULL;
    end
  end

  // a full report that finds the queue full is lost, the error record is not
  assign full_push = frame_end && drop_code == ERR_BUFFER_FULL && frame_tag_known && full_in_ready;

  bdc_fifo #(
      .data_t(wire_tag_t),
      .DEPTH (FullDepth)
  ) u_full (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (full_push),
      .in_ready (full_in_ready),
      .in_data  (frame_tag),
      .out_valid(full_valid),
      .out_ready(full_ready),
      .out_data (full_tag),
      .count    ()
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid <= 1'b0;
      event_record <= '0;
      error_valid <= 1'b0;
      error_record <= '0;
      foreign_drop <= 1'b0;
      arrival_valid <= 1'b0;
      arrival <= '0;
    end else begin
      // the tracker learns of a copy as it becomes visible in its queue
      arrival_valid <= publish_pop && publish_job.arrival;
      arrival <= publish_job.report;
      event_valid <= frame_end && frame_failed && !reset_quiet && !tx_quiet && !frame_blocked;
      error_valid <= frame_end && drop_code != ERR_NONE;
      foreign_drop <= frame_end && !frame_failed && !frame_blocked &&
          (foreign_now || (foreign_q && !word_q.word.sof));
      if (frame_end) begin
        event_record <= '0;
        event_record.kind <= EVENT_TRUNCATED;
        event_record.copy <= port[0];
        event_record.port <= port[0];
        error_record <= '0;
        error_record.code <= drop_code;
        error_record.ring <= port[PORT_W-1];
        error_record.port <= port;
        if (drop_code == ERR_BUFFER_FULL && frame_tag_known) begin
          error_record.tag <= frame_tag.tag;
        end
      end
    end
  end

  // read side

  logic     [             1:0] main_step_q;
  logic     [             1:0] main_issued_q;
  head_t                       main_header_q;
  logic     [     COUNT_W-1:0] main_sfd_q;
  logic     [             1:0] forward_step_q;
  logic     [             1:0] forward_issued_q;
  head_t                       forward_header_q;
  logic     [     COUNT_W-1:0] forward_sfd_q;
  logic                        forward_queue_valid;
  address_t                    forward_start;
  logic                        forward_push;
  logic                        forward_in_ready;
  logic     [   DoneWidth-1:0] done_ahead_q;
  owner_e                      owner_q;
  address_t                    main_base_q;
  logic                        main_loaded;
  logic                        main_skip;
  logic                        main_read;
  logic                        forward_read;
  logic                        external_read;
  logic                        ram_request;
  logic                        ram_write;
  logic     [AddressWidth-1:0] ram_address;
  logic     [      WORD_W-1:0] ram_wdata;
  logic     [      WORD_W-1:0] ram_rdata;

  assign forward_push = publish_pop && publish_job.header.forwarded;

  bdc_fifo #(
      .data_t(address_t),
      .DEPTH (MaxFrames)
  ) u_forward (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (forward_push),
      .in_ready (forward_in_ready),
      .in_data  (publish_job.start[AddressWidth-1:0] + AddressWidth'(HeaderWords)),
      .out_valid(forward_queue_valid),
      .out_ready(forward_pop),
      .out_data (forward_start),
      .count    ()
  );

  // A forwarded frame at the main head waits until the forwarded queue has
  // served it, and is then passed over, so space is freed in arrival order.
  assign main_loaded = main_step_q == 2'd2;
  assign main_skip = main_loaded && main_header_q.forwarded && done_ahead_q != '0;
  assign main_valid = main_loaded && !main_header_q.forwarded;
  assign forward_valid = forward_queue_valid && forward_step_q == 2'd2;

  always_comb begin
    main_head = '0;
    main_head.base = 16'(main_base_q);
    main_head.bytes = main_header_q.bytes;
    main_head.status = main_header_q.status;
    main_head.sfd_count = main_sfd_q;
    forward_head = '0;
    forward_head.base = 16'(forward_start);
    forward_head.bytes = forward_header_q.bytes;
    forward_head.status = forward_header_q.status;
    forward_head.sfd_count = forward_sfd_q;
  end

  // one port: data writes, header writes, head fetches, then word reads
  assign main_read = !write_pending_q && !header_write && main_issued_q != 2'd2 && free_q != published_q;
  assign forward_read = !write_pending_q && !header_write && !main_read &&
      forward_queue_valid && forward_issued_q != 2'd2;
  assign read_ready = ready_q && !write_pending_q && !header_write && !main_read && !forward_read;
  assign external_read = read_valid && read_ready;
  assign ram_write = write_pending_q || header_write;
  assign ram_request = ram_write || main_read || forward_read || external_read;

  always_comb begin
    ram_address = read_address;
    ram_wdata   = write_data_q;
    if (write_pending_q) begin
      ram_address = write_address_q;
    end else if (header_write) begin
      ram_address = publish_job.start[AddressWidth-1:0] + AddressWidth'(header_phase_q);
      ram_wdata   = header_phase_q ? publish_job.sfd_count : WORD_W'(publish_job.header);
    end else if (main_read) begin
      ram_address = free_q[AddressWidth-1:0] + AddressWidth'(main_issued_q[0]);
    end else if (forward_read) begin
      ram_address = forward_start - AddressWidth'(HeaderWords) + AddressWidth'(forward_issued_q[0]);
    end
  end

  bdc_ram_sp #(
      .DEPTH(Words),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (ram_request),
      .write(ram_write),
      .addr (ram_address),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign read_data_valid = owner_q == OWNER_EXTERNAL;
  assign read_data = ram_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= OWNER_NONE;
      main_step_q <= '0;
      main_issued_q <= '0;
      main_header_q <= '0;
      main_sfd_q <= '0;
      forward_step_q <= '0;
      forward_issued_q <= '0;
      forward_header_q <= '0;
      forward_sfd_q <= '0;
      free_q <= '0;
      main_base_q <= AddressWidth'(HeaderWords);
      published_q <= '0;
      done_ahead_q <= '0;
    end else begin
      if (main_read) begin
        owner_q <= OWNER_MAIN;
      end else if (forward_read) begin
        owner_q <= OWNER_FORWARD;
      end else if (external_read) begin
        owner_q <= OWNER_EXTERNAL;
      end else begin
        owner_q <= OWNER_NONE;
      end

      // head fetches, header word then SFD count
      if (main_read) begin
        main_issued_q <= main_issued_q + 2'd1;
      end
      if (forward_read) begin
        forward_issued_q <= forward_issued_q + 2'd1;
      end
      if (owner_q == OWNER_MAIN) begin
        main_step_q <= main_step_q + 2'd1;
        if (main_step_q == 2'd0) begin
          main_header_q <= head_t'(ram_rdata[$bits(head_t)-1:0]);
        end else begin
          main_sfd_q <= ram_rdata;
        end
      end
      if (owner_q == OWNER_FORWARD) begin
        forward_step_q <= forward_step_q + 2'd1;
        if (forward_step_q == 2'd0) begin
          forward_header_q <= head_t'(ram_rdata[$bits(head_t)-1:0]);
        end else begin
          forward_sfd_q <= ram_rdata;
        end
      end

      if (publish_pop) begin
        published_q <= publish_job.finish;
      end

      if (main_pop || main_skip) begin
        free_q <= free_q + frame_words(main_header_q.bytes);
        main_base_q <= free_q[AddressWidth-1:0] + AddressWidth'(frame_words(
            main_header_q.bytes
        )) + AddressWidth'(HeaderWords);
        main_step_q <= '0;
        main_issued_q <= '0;
      end
      if (forward_pop) begin
        forward_step_q   <= '0;
        forward_issued_q <= '0;
      end
      done_ahead_q <= done_ahead_q + DoneWidth'(forward_pop) - DoneWidth'(main_skip);
    end
  end

  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  initial begin
    assert (Words == (1 << AddressWidth) && Words <= (1 << 16))
    else $fatal(1, "bdc_rx_buffer: buffer must be a power of two of at most 64 Ki words");
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {mac_valid, main_pop, forward_pop, read_valid, full_ready}
  ))
  else $error("bdc_rx_buffer: unknown handshake input");

  assert property (@(posedge clk) disable iff (!rst_n)
                   mac_valid && !mac_ready |=> mac_valid && $stable(
      mac_word
  ))
  else $error("bdc_rx_buffer: MAC word withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> mac_ready)
  else $error("bdc_rx_buffer: MAC side stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
                   word_valid_q && word_q.word.sof |-> !in_frame_q)
  else $error("bdc_rx_buffer: frame start inside a frame");

  assert property (@(posedge clk) disable iff (!rst_n)
                   read_valid && !read_ready |=> read_valid && $stable(
      read_address
  ))
  else $error("bdc_rx_buffer: read withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) main_pop |-> main_valid)
  else $error("bdc_rx_buffer: main pop without a head");

  assert property (@(posedge clk) disable iff (!rst_n) forward_pop |-> forward_valid)
  else $error("bdc_rx_buffer: forwarded pop without a head");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(used) <= Words)
  else $error("bdc_rx_buffer: buffer overfilled");

  assert property (@(posedge clk) disable iff (!rst_n) published_q - free_q <= write_q - free_q)
  else $error("bdc_rx_buffer: published frames beyond the write pointer");

  assert property (@(posedge clk) disable iff (!rst_n) publish_push |-> publish_in_ready)
  else $error("bdc_rx_buffer: frames end faster than their headers are written");

  assert property (@(posedge clk) disable iff (!rst_n) forward_push |-> forward_in_ready)
  else $error("bdc_rx_buffer: forwarded queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n)
                   !(main_skip && main_pop) && !(main_skip && done_ahead_q == '0))
  else $error("bdc_rx_buffer: main queue skip without a served frame");

  assert property (@(posedge clk) disable iff (!rst_n) forward_valid |-> forward_header_q.forwarded)
  else $error("bdc_rx_buffer: forwarded queue points at a frame without F");

  assert property (@(posedge clk) disable iff (!rst_n)
                   full_valid && !full_ready |=> full_valid && $stable(
      full_tag
  ))
  else $error("bdc_rx_buffer: full report withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {main_read, forward_read, external_read, ram_write}
  ))
  else $error("bdc_rx_buffer: two users of the memory port");
`endif

endmodule
