module bdc_dma_return #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type word_t = bdc_pkg::bdc_word_t,
    localparam int unsigned Slots = Cfg.acyclic_slots,
    localparam int unsigned SlotLines = Cfg.acyclic_slot_bytes / bdc_pkg::LINE_BYTES,
    localparam int unsigned LineAddressWidth = $clog2(Slots * SlotLines)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // slots of this ring waiting for their return
    input  logic            [        Slots-1:0] waiting,
    input  logic            [bdc_pkg::TAG_W-1:0] slot_tag     [Slots],
    input  logic            [             10:0] slot_end     [Slots],
    // returned copies from the return processor, whole
    input  logic                                in_valid,
    output logic                                in_ready,
    input  word_t                               in_word,
    input  logic            [bdc_pkg::TAG_W-1:0] in_tag,
    // arrival port and SFD count of the copy, with its words
    input  logic                                in_port,
    input  logic            [bdc_pkg::COUNT_W-1:0] in_count,
    // lines into the slot memory
    output logic                                line_valid,
    input  logic                                line_ready,
    output logic            [LineAddressWidth-1:0] line_address,
    output logic            [            127:0] line_data,
    // copy written into its slot
    output logic                                done_valid,
    output logic            [bdc_pkg::DMA_SLOT_W-1:0] done_slot,
    output logic                                done_port,
    output logic            [bdc_pkg::NODE_W-1:0] done_hop,
    output logic            [bdc_pkg::WKC_W-1:0] done_wkc_sum,
    output logic            [bdc_pkg::WKC_W-1:0] done_wkc_first,
    // first word of a copy that found its slot
    output logic                                arrival_valid,
    output logic            [bdc_pkg::DMA_SLOT_W-1:0] arrival_slot,
    output logic                                arrival_port,
    output logic            [bdc_pkg::COUNT_W-1:0] arrival_count
);

  import bdc_pkg::*;

  typedef struct packed {
    logic [LineAddressWidth-1:0] address;
    logic [127:0]                data;
  } line_t;

  // A copy is first looked at, then taken, so that no ready depends on the
  // word it answers. A word without a start of frame is taken and dropped.
  typedef enum logic [1:0] {
    STREAM_IDLE,
    STREAM_WORDS,
    STREAM_SKIP
  } stream_e;

  typedef enum logic [1:0] {
    PARSE_HEADER,
    PARSE_SUM,
    PARSE_WKC,
    PARSE_STOP
  } parse_e;

  // slot of the copy, found at its first word

  stream_e                  stream_q;
  logic                     hit_q;
  logic [   DMA_SLOT_W-1:0] slot_q;
  logic                     match_hit;
  logic [   DMA_SLOT_W-1:0] match_slot;

  always_comb begin
    match_hit = 1'b0;
    match_slot = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (waiting[s] && slot_tag[s] == in_tag) begin
        match_hit = 1'b1;
        match_slot = DMA_SLOT_W'(s);
      end
    end
  end

  // datagram walk over a window of the last three words

  parse_e             parse_q;
  logic [        8:0] word_index_q;
  logic [       31:0] prev1_q;
  logic [       31:0] prev2_q;
  logic [       12:0] start_q;
  logic [       10:0] header_word_q;
  logic [       10:0] out_len_q;
  logic [       10:0] in_len_q;
  logic               more_q;
  logic [       12:0] wkc_at_q;
  logic [       10:0] wkc_word_q;
  logic [       12:0] next_start_q;
  logic [       10:0] next_header_word_q;
  logic [       12:0] area_end_q;
  logic [ WKC_W-1:0]  wkc_sum_q;
  logic [ WKC_W-1:0]  wkc_first_q;
  logic               have_first_q;
  logic [NODE_W-1:0]  hop_q;
  logic [127:0]       line_q;
  logic               done_pending_q;
  logic [7:0]         window     [12];
  logic               line_in_ready;
  logic               line_push;
  line_t              line_in;
  line_t              line_out;
  logic               stall;
  logic               consume;
  logic               at_header;
  logic               at_wkc;

  always_comb begin
    for (int j = 0; j < 4; j++) begin
      window[j] = prev2_q[8*j+:8];
      window[4+j] = prev1_q[8*j+:8];
      window[8+j] = in_word.data[8*j+:8];
    end
  end

  // byte k of the frame sits at window index k - 4w + 8
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [7:0] byte_at(input logic [12:0] k, input logic [8:0] w,
                                         input logic [7:0] win[12]);
    logic [3:0] offset;
    offset = k[3:0] - {w[1:0], 2'b00} + 4'd8;
    return (offset < 4'd12) ? win[offset] : 8'h00;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign at_header = parse_q == PARSE_HEADER && header_word_q == 11'(word_index_q);
  assign at_wkc = parse_q == PARSE_WKC && wkc_word_q == 11'(word_index_q);
  assign stall = at_header || parse_q == PARSE_SUM;
  assign in_ready = stream_q == STREAM_SKIP ||
      (stream_q == STREAM_WORDS && line_in_ready && !stall);
  assign consume = stream_q == STREAM_WORDS && in_valid && in_ready;

  assign line_push = consume && hit_q && (word_index_q[1:0] == 2'd3 || in_word.eof);

  always_comb begin
    line_in.address = {slot_q, word_index_q[8:2]};
    line_in.data = line_q;
    line_in.data[32*word_index_q[1:0]+:32] = in_word.data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_q <= STREAM_IDLE;
      hit_q <= 1'b0;
      slot_q <= '0;
      parse_q <= PARSE_HEADER;
      word_index_q <= '0;
      prev1_q <= '0;
      prev2_q <= '0;
      start_q <= '0;
      header_word_q <= '0;
      out_len_q <= '0;
      in_len_q <= '0;
      more_q <= 1'b0;
      wkc_at_q <= '0;
      wkc_word_q <= '0;
      next_start_q <= '0;
      next_header_word_q <= '0;
      area_end_q <= '0;
      wkc_sum_q <= '0;
      wkc_first_q <= '0;
      have_first_q <= 1'b0;
      hop_q <= '0;
      arrival_valid <= 1'b0;
      arrival_slot <= '0;
      arrival_port <= 1'b0;
      arrival_count <= '0;
      line_q <= '0;
      done_pending_q <= 1'b0;
    end else begin
      done_pending_q <= 1'b0;
      arrival_valid <= 1'b0;

      if (stream_q == STREAM_SKIP) begin
        stream_q <= STREAM_IDLE;
      end

      if (stream_q == STREAM_IDLE && in_valid && !in_word.sof && !done_pending_q) begin
        stream_q <= STREAM_SKIP;
      end

      if (stream_q == STREAM_IDLE && in_valid && in_word.sof && !done_pending_q) begin
        stream_q <= STREAM_WORDS;
        hit_q <= match_hit;
        slot_q <= match_slot;
        area_end_q <= 13'(slot_end[match_slot]);
        arrival_valid <= match_hit;
        arrival_slot <= match_slot;
        arrival_port <= in_port;
        arrival_count <= in_count;
        parse_q <= PARSE_HEADER;
        word_index_q <= '0;
        start_q <= 13'(DG_AREA_OFFSET);
        header_word_q <= 11'((DG_AREA_OFFSET + 9) / 4);
        wkc_sum_q <= '0;
        wkc_first_q <= '0;
        have_first_q <= 1'b0;
        line_q <= '0;
      end

      // header of the datagram
      if (stream_q == STREAM_WORDS && in_valid && at_header) begin
        if (start_q + 13'd10 > area_end_q) begin
          parse_q <= PARSE_STOP;
        end else begin
          more_q <= byte_at(start_q + 13'd1, word_index_q, window)[7];
          out_len_q <= {byte_at(start_q + 13'd7, word_index_q, window)[2:0],
                        byte_at(start_q + 13'd6, word_index_q, window)};
          in_len_q <= {byte_at(start_q + 13'd9, word_index_q, window)[2:0],
                       byte_at(start_q + 13'd8, word_index_q, window)};
          parse_q <= PARSE_SUM;
        end
      end

      // where its WKC and the next datagram are
      if (parse_q == PARSE_SUM) begin
        wkc_at_q <= start_q + 13'd10 + 13'(out_len_q) + 13'(in_len_q);
        wkc_word_q <= 11'((start_q + 13'd11 + 13'(out_len_q) + 13'(in_len_q)) >> 2);
        next_start_q <= start_q + 13'd12 + 13'(out_len_q) + 13'(in_len_q);
        next_header_word_q <= 11'((start_q + 13'd21 + 13'(out_len_q) + 13'(in_len_q)) >> 2);
        parse_q <= PARSE_WKC;
      end

      if (parse_q == PARSE_WKC && next_start_q > area_end_q) begin
        parse_q <= PARSE_STOP;
      end

      if (consume) begin
        word_index_q <= word_index_q + 1'b1;
        prev2_q <= prev1_q;
        prev1_q <= in_word.data;
        line_q <= line_in.data;
        if (word_index_q[1:0] == 2'd3) begin
          line_q <= '0;
        end
        if (word_index_q == 9'd4) begin
          hop_q <= NODE_W'(in_word.data[15:0]);
        end
        if (at_wkc && next_start_q <= area_end_q) begin
          logic [WKC_W-1:0] wkc;
          wkc = {byte_at(wkc_at_q + 13'd1, word_index_q, window), byte_at(wkc_at_q, word_index_q, window)};
          wkc_sum_q <= wkc_sum_q + wkc;
          if (!have_first_q) begin
            wkc_first_q <= wkc;
            have_first_q <= 1'b1;
          end
          start_q <= next_start_q;
          header_word_q <= next_header_word_q;
          parse_q <= more_q ? PARSE_HEADER : PARSE_STOP;
        end
        if (in_word.eof) begin
          stream_q <= STREAM_IDLE;
          parse_q <= PARSE_STOP;
          done_pending_q <= hit_q;
        end
      end
    end
  end

  // fill level unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] line_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bdc_fifo #(
      .data_t(line_t),
      .DEPTH (2)
  ) u_lines (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (line_push),
      .in_ready (line_in_ready),
      .in_data  (line_in),
      .out_valid(line_valid),
      .out_ready(line_ready),
      .out_data (line_out),
      .count    (line_count)
  );

  assign line_address = line_out.address;
  assign line_data = line_out.data;

  assign done_valid = done_pending_q;
  assign done_slot = slot_q;
  assign done_port = arrival_port;
  assign done_hop = hop_q;
  assign done_wkc_sum = wkc_sum_q;
  assign done_wkc_first = wkc_first_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=>
                   in_valid && $stable(in_word) && $stable(in_tag))
  else $error("bdc_dma_return: returned word withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) line_push |-> line_in_ready)
  else $error("bdc_dma_return: line queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) line_valid && !line_ready |=>
                   line_valid && $stable(line_address) && $stable(line_data))
  else $error("bdc_dma_return: line withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) parse_q == PARSE_HEADER &&
                   stream_q == STREAM_WORDS |-> header_word_q >= 11'(word_index_q))
  else $error("bdc_dma_return: datagram header passed unseen");

  assert property (@(posedge clk) disable iff (!rst_n) parse_q == PARSE_WKC &&
                   stream_q == STREAM_WORDS |-> wkc_word_q >= 11'(word_index_q))
  else $error("bdc_dma_return: WKC passed unseen");
`endif

endmodule
