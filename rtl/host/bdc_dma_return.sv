module bdc_dma_return #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type word_t = bdc_pkg::bdc_word_t,
    localparam int unsigned Slots = Cfg.acyclic_slots,
    localparam int unsigned SlotLines = Cfg.acyclic_slot_bytes / bdc_pkg::LINE_BYTES,
    localparam int unsigned LineAddressWidth = $clog2(Slots * SlotLines)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    // slots of this ring that take copies, and those already holding one
    input  logic            [          Slots-1:0] waiting,
    input  logic            [          Slots-1:0] written,
    input  logic            [ bdc_pkg::TAG_W-1:0] slot_tag      [Slots],
    input  logic            [               10:0] slot_end      [Slots],
    // returned copies from the return processor, whole
    input  logic                                  in_valid,
    output logic                                  in_ready,
    input  word_t                                 in_word,
    input  logic            [ bdc_pkg::TAG_W-1:0] in_tag,
    // arrival port, SFD count and marks of the copy, with its words
    input  logic                                  in_port,
    input  logic            [bdc_pkg::COUNT_W-1:0] in_count,
    input  logic                                  in_complete,
    input  logic                                  in_preview,
    // line reads and writes of the slot memory
    output logic                                  line_valid,
    input  logic                                  line_ready,
    output logic                                  line_write,
    output logic            [LineAddressWidth-1:0] line_address,
    output logic            [              127:0] line_data,
    input  logic                                  line_rdata_valid,
    input  logic            [              127:0] line_rdata,
    // copy written into its slot
    output logic                                  done_valid,
    output logic            [bdc_pkg::DMA_SLOT_W-1:0] done_slot,
    output logic                                  done_port,
    output logic                                  done_merge,
    output logic                                  done_complete,
    output logic                                  done_position,
    output logic            [ bdc_pkg::NODE_W-1:0] done_hop,
    output logic            [  bdc_pkg::WKC_W-1:0] done_wkc_sum,
    output logic            [  bdc_pkg::WKC_W-1:0] done_wkc_first,
    // a copy is being written into this slot
    output logic                                  writing,
    output logic            [bdc_pkg::DMA_SLOT_W-1:0] writing_slot,
    // first word of a first copy that found its slot
    output logic                                  arrival_valid,
    output logic            [bdc_pkg::DMA_SLOT_W-1:0] arrival_slot,
    output logic                                  arrival_port,
    output logic            [bdc_pkg::COUNT_W-1:0] arrival_count
);

  import bdc_pkg::*;

  localparam int unsigned MaxDatagrams = 128;
  localparam int unsigned FlagLine = SlotLines - 1;

  // what a merged line takes from each byte of the second copy
  typedef enum logic [2:0] {
    OP_KEEP,
    OP_WRITE,
    OP_OR,
    OP_SUM_LOW,
    OP_SUM_HIGH
  } op_e;

  typedef enum logic [1:0] {
    ITEM_WRITE,
    ITEM_MERGE,
    ITEM_FLAGS
  } item_e;

  typedef struct packed {
    item_e                       kind;
    logic                        last;
    logic [LineAddressWidth-1:0] address;
    logic [127:0]                data;
    op_e [15:0]                  ops;
  } item_t;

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

  // A first copy is written whole, and so is a complete copy that follows a
  // partial one. A second partial copy comes twice: the preview gives its
  // WKC flags, and the merge reads each line back before writing it.
  typedef enum logic [1:0] {
    MODE_FIRST,
    MODE_REPLACE,
    MODE_MERGE,
    MODE_PREVIEW
  } mode_e;

  typedef enum logic [2:0] {
    RMW_IDLE,
    RMW_DATA,
    RMW_MERGE,
    RMW_WRITE
  } rmw_e;

  // slot of the copy, found at its first word

  stream_e               stream_q;
  logic                  hit_q;
  mode_e                 mode_q;
  mode_e                 match_mode;
  logic [DMA_SLOT_W-1:0] slot_q;
  logic                  match_hit;
  logic [DMA_SLOT_W-1:0] match_slot;
  logic                  busy_q;
  logic                  start;

  always_comb begin
    match_hit = 1'b0;
    match_slot = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (waiting[s] && slot_tag[s] == in_tag) begin
        match_hit = 1'b1;
        match_slot = DMA_SLOT_W'(s);
      end
    end
    if (!written[match_slot]) begin
      match_mode = MODE_FIRST;
    end else if (in_preview) begin
      match_mode = MODE_PREVIEW;
    end else if (in_complete) begin
      match_mode = MODE_REPLACE;
    end else begin
      match_mode = MODE_MERGE;
    end
    // a preview of a frame with no first copy has nothing to merge into
    if (in_preview && !written[match_slot]) begin
      match_hit = 1'b0;
    end
  end

  // datagram walk over a window of the last four words

  parse_e                    parse_q;
  logic [               8:0] word_index_q;
  logic [              31:0] prev1_q;
  logic [              31:0] prev2_q;
  logic [              31:0] prev3_q;
  logic [              12:0] start_q;
  logic [              10:0] header_word_q;
  logic [              10:0] out_len_q;
  logic [              10:0] in_len_q;
  logic                      more_q;
  logic                      command_position_q;
  logic [              12:0] input_at_q;
  logic [              12:0] wkc_at_q;
  logic [              12:0] wkc_high_q;
  logic [              10:0] wkc_word_q;
  logic [              12:0] next_start_q;
  logic [              10:0] next_header_word_q;
  logic [              12:0] area_end_q;
  logic [$clog2(MaxDatagrams)-1:0] datagram_q;
  op_e                       input_op_q;
  logic                      both_position_q;
  logic [MaxDatagrams-1:0]   walk_flags_q;
  logic [MaxDatagrams-1:0]   first_flags_q;
  logic                      flags_wait_q;
  logic                      flag_push_q;
  logic [        WKC_W-1:0]  wkc_sum_q;
  logic [        WKC_W-1:0]  wkc_first_q;
  logic                      have_first_q;
  logic                      position_q;
  logic                      complete_q;
  logic [       NODE_W-1:0]  hop_q;
  logic [              127:0] line_q;
  op_e [15:0]                ops_q;
  op_e [15:0]                ops_in;
  logic [7:0]                window      [16];
  logic                      item_in_ready;
  logic                      item_push;
  item_t                     item_in;
  logic                      item_valid;
  logic                      item_pop;
  item_t                     item;
  logic                      stall;
  logic                      consume;
  logic                      at_header;
  logic                      at_wkc;
  logic                      datagram_live;
  logic                      writes;
  logic                      line_end;

  always_comb begin
    for (int j = 0; j < 4; j++) begin
      window[j] = prev3_q[8*j+:8];
      window[4+j] = prev2_q[8*j+:8];
      window[8+j] = prev1_q[8*j+:8];
      window[12+j] = in_word.data[8*j+:8];
    end
  end

  // byte k of the frame sits at window index k - 4w + 12
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [7:0] byte_at(input logic [12:0] k, input logic [8:0] w,
                                         input logic [7:0] win[16]);
    logic [3:0] offset;
    offset = k[3:0] - {w[1:0], 2'b00} + 4'd12;
    return win[offset];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign at_header = parse_q == PARSE_HEADER && header_word_q == 11'(word_index_q);
  assign at_wkc = parse_q == PARSE_WKC && wkc_word_q == 11'(word_index_q);
  assign datagram_live = parse_q == PARSE_WKC && next_start_q <= area_end_q;
  assign stall = at_header || parse_q == PARSE_SUM || flags_wait_q;
  assign in_ready = stream_q == STREAM_SKIP ||
      (stream_q == STREAM_WORDS && item_in_ready && !stall);
  assign consume = stream_q == STREAM_WORDS && in_valid && in_ready;
  assign writes = hit_q && mode_q != MODE_PREVIEW;
  assign line_end = word_index_q[1:0] == 2'd3 || in_word.eof;
  assign start = stream_q == STREAM_IDLE && in_valid && in_word.sof && !busy_q && item_in_ready;

  // what the merge does with each byte of the word
  always_comb begin
    logic [12:0] k;
    ops_in = ops_q;
    for (int b = 0; b < 4; b++) begin
      k = 13'({word_index_q, 2'(b)});
      ops_in[4*word_index_q[1:0]+b] = OP_KEEP;
      if (datagram_live && k >= input_at_q && k < wkc_at_q) begin
        ops_in[4*word_index_q[1:0]+b] = input_op_q;
      end
      if (datagram_live && k == wkc_at_q) begin
        ops_in[4*word_index_q[1:0]+b] = OP_SUM_LOW;
      end
      if (datagram_live && k == wkc_high_q) begin
        ops_in[4*word_index_q[1:0]+b] = OP_SUM_HIGH;
      end
    end
  end

  // lines of the copy, the read of the first copy's flags and the flags of a first copy
  always_comb begin
    item_push = 1'b0;
    item_in = '0;
    item_in.address = {slot_q, word_index_q[8:2]};
    item_in.data = line_q;
    item_in.data[32*word_index_q[1:0]+:32] = in_word.data;
    item_in.ops = ops_in;
    item_in.kind = mode_q == MODE_MERGE ? ITEM_MERGE : ITEM_WRITE;
    item_in.last = in_word.eof && mode_q != MODE_FIRST;
    if (consume && writes && line_end) begin
      item_push = 1'b1;
    end
    if (start && match_hit && match_mode == MODE_MERGE) begin
      item_push = 1'b1;
      item_in.kind = ITEM_FLAGS;
      item_in.last = 1'b0;
      item_in.address = {match_slot, 7'(FlagLine)};
    end
    if (flag_push_q && item_in_ready) begin
      item_push = 1'b1;
      item_in.kind = ITEM_WRITE;
      item_in.last = 1'b1;
      item_in.address = {slot_q, 7'(FlagLine)};
      item_in.data = walk_flags_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_q <= STREAM_IDLE;
      hit_q <= 1'b0;
      mode_q <= MODE_FIRST;
      slot_q <= '0;
      busy_q <= 1'b0;
      parse_q <= PARSE_HEADER;
      word_index_q <= '0;
      prev1_q <= '0;
      prev2_q <= '0;
      prev3_q <= '0;
      start_q <= '0;
      header_word_q <= '0;
      out_len_q <= '0;
      in_len_q <= '0;
      more_q <= 1'b0;
      command_position_q <= 1'b0;
      input_at_q <= '0;
      wkc_at_q <= '0;
      wkc_high_q <= '0;
      wkc_word_q <= '0;
      next_start_q <= '0;
      next_header_word_q <= '0;
      area_end_q <= '0;
      datagram_q <= '0;
      input_op_q <= OP_KEEP;
      both_position_q <= 1'b0;
      walk_flags_q <= '0;
      flag_push_q <= 1'b0;
      wkc_sum_q <= '0;
      wkc_first_q <= '0;
      have_first_q <= 1'b0;
      position_q <= 1'b0;
      complete_q <= 1'b0;
      hop_q <= '0;
      arrival_valid <= 1'b0;
      arrival_slot <= '0;
      arrival_port <= 1'b0;
      arrival_count <= '0;
      line_q <= '0;
      ops_q <= '0;
    end else begin
      arrival_valid <= 1'b0;

      if (stream_q == STREAM_SKIP) begin
        stream_q <= STREAM_IDLE;
      end

      if (stream_q == STREAM_IDLE && in_valid && !in_word.sof && !busy_q) begin
        stream_q <= STREAM_SKIP;
      end

      if (start) begin
        stream_q <= STREAM_WORDS;
        hit_q <= match_hit;
        mode_q <= match_mode;
        slot_q <= match_slot;
        busy_q <= match_hit && match_mode != MODE_PREVIEW;
        area_end_q <= 13'(slot_end[match_slot]);
        arrival_valid <= match_hit && match_mode == MODE_FIRST;
        arrival_slot <= match_slot;
        arrival_port <= in_port;
        arrival_count <= in_count;
        complete_q <= in_complete;
        parse_q <= PARSE_HEADER;
        word_index_q <= '0;
        start_q <= 13'(DG_AREA_OFFSET);
        header_word_q <= 11'((DG_AREA_OFFSET + 9) / 4);
        datagram_q <= '0;
        wkc_sum_q <= '0;
        wkc_first_q <= '0;
        have_first_q <= 1'b0;
        position_q <= 1'b0;
        line_q <= '0;
        ops_q <= '0;
        if (match_mode inside {MODE_FIRST, MODE_PREVIEW}) begin
          walk_flags_q <= '0;
        end
      end

      // header of the datagram
      if (stream_q == STREAM_WORDS && in_valid && at_header) begin
        if (start_q + 13'd10 > area_end_q) begin
          parse_q <= PARSE_STOP;
        end else begin
          more_q <= byte_at(start_q + 13'd1, word_index_q, window)[7];
          command_position_q <= byte_at(start_q, word_index_q, window) inside {
              CMD_POS_RD, CMD_POS_WR, CMD_POS_RW};
          out_len_q <= {byte_at(start_q + 13'd7, word_index_q, window)[2:0],
                        byte_at(start_q + 13'd6, word_index_q, window)};
          in_len_q <= {byte_at(start_q + 13'd9, word_index_q, window)[2:0],
                       byte_at(start_q + 13'd8, word_index_q, window)};
          parse_q <= PARSE_SUM;
        end
      end

      // where its inputs, its WKC and the next datagram are
      if (parse_q == PARSE_SUM) begin
        input_at_q <= start_q + 13'd10 + 13'(out_len_q);
        wkc_at_q <= start_q + 13'd10 + 13'(out_len_q) + 13'(in_len_q);
        wkc_high_q <= start_q + 13'd11 + 13'(out_len_q) + 13'(in_len_q);
        wkc_word_q <= 11'((start_q + 13'd11 + 13'(out_len_q) + 13'(in_len_q)) >> 2);
        next_start_q <= start_q + 13'd12 + 13'(out_len_q) + 13'(in_len_q);
        next_header_word_q <= 11'((start_q + 13'd21 + 13'(out_len_q) + 13'(in_len_q)) >> 2);
        if (!walk_flags_q[datagram_q]) begin
          input_op_q <= OP_KEEP;
        end else if (!first_flags_q[datagram_q]) begin
          input_op_q <= OP_WRITE;
        end else begin
          input_op_q <= OP_OR;
        end
        both_position_q <= command_position_q && walk_flags_q[datagram_q] &&
            first_flags_q[datagram_q];
        parse_q <= PARSE_WKC;
      end

      if (parse_q == PARSE_WKC && next_start_q > area_end_q) begin
        parse_q <= PARSE_STOP;
      end

      if (consume) begin
        word_index_q <= word_index_q + 1'b1;
        prev3_q <= prev2_q;
        prev2_q <= prev1_q;
        prev1_q <= in_word.data;
        line_q <= item_in.data;
        ops_q <= ops_in;
        if (word_index_q[1:0] == 2'd3) begin
          line_q <= '0;
          ops_q <= '0;
        end
        if (word_index_q == 9'd4) begin
          hop_q <= in_word.data[15:NODE_W] != '0 ? '1 : in_word.data[NODE_W-1:0];
        end
        if (at_wkc && next_start_q <= area_end_q) begin
          logic [WKC_W-1:0] wkc;
          wkc = {byte_at(wkc_at_q + 13'd1, word_index_q, window),
                 byte_at(wkc_at_q, word_index_q, window)};
          wkc_sum_q <= wkc_sum_q + wkc;
          if (!have_first_q) begin
            wkc_first_q <= wkc;
            have_first_q <= 1'b1;
          end
          if (mode_q != MODE_MERGE) begin
            walk_flags_q[datagram_q] <= wkc != '0;
          end
          if (mode_q == MODE_MERGE && both_position_q) begin
            position_q <= 1'b1;
          end
          datagram_q <= datagram_q + 1'b1;
          start_q <= next_start_q;
          header_word_q <= next_header_word_q;
          parse_q <= more_q ? PARSE_HEADER : PARSE_STOP;
        end
        if (in_word.eof) begin
          stream_q <= STREAM_IDLE;
          parse_q <= PARSE_STOP;
          flag_push_q <= hit_q && mode_q == MODE_FIRST;
        end
      end

      if (flag_push_q && item_in_ready) begin
        flag_push_q <= 1'b0;
      end

      if (done_valid) begin
        busy_q <= 1'b0;
      end
    end
  end

  // fill level unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] item_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bdc_fifo #(
      .data_t(item_t),
      .DEPTH (2)
  ) u_items (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (item_push),
      .in_ready (item_in_ready),
      .in_data  (item_in),
      .out_valid(item_valid),
      .out_ready(item_pop),
      .out_data (item),
      .count    (item_count)
  );

  // read-modify-write of the slot lines, one item at a time and in order

  rmw_e         rmw_q;
  logic [127:0] old_q;
  logic [127:0] merged_q;
  logic         carry_q;
  logic         done_q;
  logic         grant;

  assign grant = line_valid && line_ready;

  always_comb begin
    line_valid = 1'b0;
    line_write = 1'b0;
    line_data = item.data;
    if (rmw_q == RMW_IDLE && item_valid) begin
      line_valid = 1'b1;
      line_write = item.kind == ITEM_WRITE;
    end
    if (rmw_q == RMW_WRITE) begin
      line_valid = 1'b1;
      line_write = 1'b1;
      line_data = merged_q;
    end
  end

  assign line_address = item.address;
  assign item_pop = (grant && line_write) || (rmw_q == RMW_DATA && line_rdata_valid &&
                                               item.kind == ITEM_FLAGS);

  // The WKC sums add byte by byte, and the carry of a low byte at the end of
  // a line is kept for the high byte at the start of the next.
  logic [127:0] merged;
  logic [ 16:0] carry;
  logic [  8:0] low [16];

  always_comb begin
    logic [7:0] sum;
    carry[0] = carry_q;
    for (int b = 0; b < 16; b++) begin
      low[b] = 9'(old_q[8*b+:8]) + 9'(item.data[8*b+:8]);
      carry[b+1] = item.ops[b] == OP_SUM_LOW && low[b][8];
    end
    for (int b = 0; b < 16; b++) begin
      sum = low[b][7:0] + 8'(item.ops[b] == OP_SUM_HIGH && carry[b]);
      case (item.ops[b])
        OP_WRITE: merged[8*b+:8] = item.data[8*b+:8];
        OP_OR: merged[8*b+:8] = old_q[8*b+:8] | item.data[8*b+:8];
        OP_SUM_LOW, OP_SUM_HIGH: merged[8*b+:8] = sum;
        default: merged[8*b+:8] = old_q[8*b+:8];
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_q <= RMW_IDLE;
      old_q <= '0;
      merged_q <= '0;
      carry_q <= 1'b0;
      first_flags_q <= '0;
      flags_wait_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start && match_hit && match_mode == MODE_MERGE) begin
        flags_wait_q <= 1'b1;
        carry_q <= 1'b0;
      end
      case (rmw_q)
        RMW_IDLE: begin
          if (grant && !line_write) begin
            rmw_q <= RMW_DATA;
          end
          if (grant && line_write && item.last) begin
            done_q <= 1'b1;
          end
        end
        RMW_DATA: begin
          if (line_rdata_valid) begin
            old_q <= line_rdata;
            if (item.kind == ITEM_FLAGS) begin
              first_flags_q <= line_rdata;
              flags_wait_q <= 1'b0;
              rmw_q <= RMW_IDLE;
            end else begin
              rmw_q <= RMW_MERGE;
            end
          end
        end
        RMW_MERGE: begin
          merged_q <= merged;
          carry_q <= carry[16];
          rmw_q <= RMW_WRITE;
        end
        default: begin
          if (grant) begin
            done_q <= item.last;
            rmw_q <= RMW_IDLE;
          end
        end
      endcase
    end
  end

  assign done_valid = done_q;
  assign writing = busy_q;
  assign writing_slot = slot_q;
  assign done_slot = slot_q;
  assign done_port = arrival_port;
  assign done_merge = mode_q == MODE_MERGE;
  assign done_complete = complete_q;
  assign done_position = position_q;
  assign done_hop = hop_q;
  assign done_wkc_sum = wkc_sum_q;
  assign done_wkc_first = wkc_first_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=>
                   in_valid && $stable(in_word) && $stable(in_tag))
  else $error("bdc_dma_return: returned word withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) item_push |-> item_in_ready)
  else $error("bdc_dma_return: line queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) line_valid && !line_ready |=>
                   line_valid && $stable(line_address) && $stable(line_data) &&
                   $stable(line_write))
  else $error("bdc_dma_return: line withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) line_rdata_valid |-> rmw_q == RMW_DATA)
  else $error("bdc_dma_return: line data without a read");

  assert property (@(posedge clk) disable iff (!rst_n) rmw_q == RMW_DATA |-> line_rdata_valid)
  else $error("bdc_dma_return: line data late");

  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> busy_q)
  else $error("bdc_dma_return: copy done while none was written");

  assert property (@(posedge clk) disable iff (!rst_n) item_valid && item.kind == ITEM_FLAGS |->
                   flags_wait_q)
  else $error("bdc_dma_return: flag read without a merge waiting for it");

  assert property (@(posedge clk) disable iff (!rst_n) consume && at_wkc |->
                   32'(datagram_q) < MaxDatagrams - 1)
  else $error("bdc_dma_return: more datagrams than flags");

  assert property (@(posedge clk) disable iff (!rst_n) parse_q == PARSE_HEADER &&
                   stream_q == STREAM_WORDS |-> header_word_q >= 11'(word_index_q))
  else $error("bdc_dma_return: datagram header passed unseen");

  assert property (@(posedge clk) disable iff (!rst_n) parse_q == PARSE_WKC &&
                   stream_q == STREAM_WORDS |-> wkc_word_q >= 11'(word_index_q))
  else $error("bdc_dma_return: WKC passed unseen");
`endif

endmodule
