module bdc_return_stream #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type table_read_t = bdc_pkg::bdc_table_read_t,
    parameter type table_rsp_t = bdc_pkg::bdc_table_rsp_t,
    parameter type chunk_t = bdc_pkg::bdc_return_chunk_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // one frame at a time
    input  logic                              start_valid,
    output logic                              start_ready,
    input  logic                              start_bank,
    input  logic        [bdc_pkg::DESC_W-1:0] start_first_desc,
    input  logic        [  bdc_pkg::DESC_W:0] start_desc_count,
    input  logic        [ bdc_pkg::LEN_W-1:0] start_frame_bytes,
    input  logic        [ bdc_pkg::LEN_W-1:0] start_area_bytes,
    // first byte of the first descriptor's datagram, past any block area
    input  logic        [ bdc_pkg::LEN_W-1:0] start_offset,
    input  logic                              start_merge,
    input  logic                              start_final,
    input  logic                              start_dry,
    // a forwarded piece: its area ends at a datagram boundary, with the last
    // descriptor only when it is the last piece
    input  logic                              start_piece,
    input  logic                              start_piece_last,
    // frame words from byte 20 on
    input  logic                              word_valid,
    output logic                              word_ready,
    input  logic        [bdc_pkg::WORD_W-1:0] word,
    // descriptor reads
    output logic                              desc_read_valid,
    input  logic                              desc_read_ready,
    output table_read_t                       desc_read,
    input  logic                              desc_data_valid,
    // a table response carries a slot beside the descriptor
    /* verilator lint_off UNUSEDSIGNAL */
    input  table_rsp_t                        desc_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // bytes for the image
    output logic                              chunk_valid,
    input  logic                              chunk_ready,
    output chunk_t                            chunk,
    // outcome, one pulse per frame
    output logic                              result_valid,
    output logic                              result_structure,
    output logic                              result_length,
    output logic                              result_position,
    output logic                              result_wkc_short,
    output logic        [bdc_pkg::PIECE_W-1:0] result_datagrams
);

  import bdc_pkg::*;

  localparam int unsigned StoreDepth = 2 * Cfg.descriptors;
  localparam int unsigned StoreAddressWidth = $clog2(StoreDepth);
  localparam int unsigned FirstWordByte = 20;
  localparam int unsigned HeaderBytes = DG_HEADER_BYTES;

  typedef logic [LEN_W-1:0] position_t;

  // one datagram as the descriptors say it was sent
  typedef struct packed {
    position_t                    start;
    position_t                    input_start;
    position_t                    wkc_start;
    position_t                    finish;
    logic [HeaderBytes*8-1:0]     header;
    logic [IMAGE_ADDR_W-1:0]      in_offset;
    logic [DG_LEN_W-1:0]          in_len;
    logic [WKC_W-1:0]             expected_wkc;
    logic [WKC_W-1:0]             first_wkc;
    logic                         position_command;
    logic                         overwrite;
    logic [StoreAddressWidth-1:0] store_address;
  } datagram_t;

  function automatic logic [7:0] header_byte(input logic [HeaderBytes*8-1:0] header,
                                             input logic [3:0] index);
    logic [7:0] value;
    value = '0;
    for (int unsigned b = 0; b < HeaderBytes; b++) begin
      if (32'(index) == b) value = header[8*b+:8];
    end
    return value;
  endfunction

  function automatic logic is_position(input bdc_cmd_e command);
    return command == CMD_POS_RD || command == CMD_POS_WR || command == CMD_POS_RW;
  endfunction

  // frame context

  logic                   active_q;
  logic                   bank_q;
  logic      [DESC_W-1:0] first_desc_q;
  logic      [  DESC_W:0] desc_count_q;
  position_t              frame_bytes_q;
  position_t              area_end_q;
  position_t              area_start_q;
  logic                   merge_q;
  logic                   final_q;
  logic                   dry_q;
  position_t              position_q;
  logic                   words_done_q;
  logic                   structure_q;
  logic                   position_q_flag;
  logic                   wkc_short_q;
  logic                   piece_q;
  logic                   piece_last_q;
  logic                   area_closed_q;

  assign start_ready = !active_q;

  // descriptor fetch, two datagrams ahead

  logic      [             DESC_W:0] fetched_q;
  logic      [             DESC_W:0] done_q;
  logic                              fetch_pending_q;
  position_t                         next_start_q;
  datagram_t                         current_q;
  logic                              current_valid_q;
  datagram_t                         following_q;
  logic                              following_valid_q;
  logic                              fetch;
  logic      [StoreAddressWidth-1:0] fetch_address;
  logic      [StoreAddressWidth-1:0] fetch_address_q;
  logic      [            WKC_W-1:0] store_rdata;
  datagram_t                         loaded;
  logic      [             DESC_W:0] held;
  logic                              advance;

  assign held = DESC_W'(current_valid_q) + DESC_W'(following_valid_q) + DESC_W'(fetch_pending_q);
  assign fetch = active_q && !words_done_q && fetched_q != desc_count_q && held < 2;
  assign fetch_address = {bank_q, first_desc_q + DESC_W'(fetched_q)};
  assign desc_read_valid = fetch;

  always_comb begin
    desc_read = '0;
    desc_read.kind = TABLE_DESC;
    desc_read.bank = bank_q;
    desc_read.index = first_desc_q + DESC_W'(fetched_q);
  end

  // the datagram as sent, from its descriptor
  // the output offset of a descriptor is the builder's business
  /* verilator lint_off UNUSEDSIGNAL */
  bdc_desc_t desc;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    position_t body;
    desc = desc_data.desc;
    body = position_t'(desc.out_len) + position_t'(desc.in_len);
    loaded = '0;
    loaded.start = next_start_q;
    loaded.input_start = next_start_q + position_t'(HeaderBytes) + position_t'(desc.out_len);
    loaded.wkc_start = loaded.input_start + position_t'(desc.in_len);
    loaded.finish = next_start_q + position_t'(HeaderBytes + WKC_BYTES) + body;
    loaded.header[7:0] = desc.command;
    loaded.header[15:8] = {fetched_q != desc_count_q, 7'd0};
    loaded.header[47:16] = desc.address;
    loaded.header[63:48] = 16'(desc.out_len);
    loaded.header[79:64] = 16'(desc.in_len);
    loaded.in_offset = desc.in_offset;
    loaded.in_len = desc.in_len;
    loaded.expected_wkc = desc.expected_wkc;
    loaded.first_wkc = store_rdata;
    loaded.position_command = is_position(desc.command);
    loaded.overwrite = !merge_q || store_rdata == '0;
    loaded.store_address = fetch_address_q;
  end

  // byte lanes of one word

  position_t                  lane_position      [WORD_BYTES];
  logic      [WORD_BYTES-1:0] lane_in_frame;
  logic      [WORD_BYTES-1:0] lane_current;
  logic      [WORD_BYTES-1:0] lane_input;
  logic      [WORD_BYTES-1:0] lane_wkc;
  logic                       header_mismatch;
  logic                       following_mismatch;
  logic                       needs_following;
  logic                       wkc_closes;
  logic      [     WKC_W-1:0] wkc_value;
  logic      [           7:0] wkc_low_q;
  logic                       current_bad_q;
  logic                       following_bad_q;
  logic                       current_bad;
  logic                       last_word;
  logic                       all_done;
  logic                       has_input;
  chunk_t                     input_chunk;
  logic      [           2:0] input_count;
  logic      [           1:0] input_first;

  assign all_done  = done_q == desc_count_q;
  assign last_word = position_q + position_t'(WORD_BYTES) >= frame_bytes_q;

  always_comb begin
    header_mismatch = 1'b0;
    following_mismatch = 1'b0;
    needs_following = 1'b0;
    wkc_closes = 1'b0;
    wkc_value = {8'd0, wkc_low_q};
    lane_current = '0;
    lane_input = '0;
    lane_wkc = '0;
    for (int unsigned i = 0; i < WORD_BYTES; i++) begin
      position_t relative;
      lane_position[i] = position_q + position_t'(i);
      lane_in_frame[i] = lane_position[i] < frame_bytes_q && lane_position[i] >= area_start_q &&
          (!piece_q || lane_position[i] < area_end_q);
      relative = lane_position[i] - current_q.start;
      if (current_valid_q && lane_in_frame[i] && lane_position[i] < current_q.finish) begin
        lane_current[i] = 1'b1;
        if (relative < position_t'(HeaderBytes)) begin
          if (word[8*i+:8] != header_byte(current_q.header, relative[3:0])) begin
            header_mismatch = 1'b1;
          end
        end else if (lane_position[i] >= current_q.input_start &&
                     lane_position[i] < current_q.wkc_start) begin
          lane_input[i] = 1'b1;
        end else if (lane_position[i] >= current_q.wkc_start) begin
          lane_wkc[i] = 1'b1;
          if (lane_position[i] == current_q.wkc_start) begin
            wkc_value[7:0] = word[8*i+:8];
          end else begin
            wkc_value[15:8] = word[8*i+:8];
            wkc_closes = 1'b1;
          end
        end
      end else if (current_valid_q && lane_in_frame[i] && done_q + 1 != desc_count_q) begin
        needs_following = 1'b1;
        if (following_valid_q) begin
          if (word[8*i+:8] != header_byte(
                  following_q.header, 4'(lane_position[i] - following_q.start)
              )) begin
            following_mismatch = 1'b1;
          end
        end
      end
    end
  end

  assign current_bad = current_bad_q || header_mismatch || structure_q;

  // input lanes are contiguous within a word
  always_comb begin
    input_count = '0;
    input_first = '0;
    for (int i = WORD_BYTES - 1; i >= 0; i--) begin
      if (lane_input[i]) input_first = 2'(i);
    end
    for (int unsigned i = 0; i < WORD_BYTES; i++) begin
      input_count = input_count + 3'(lane_input[i]);
    end
    has_input = input_count != '0 && !current_bad;
    input_chunk = '0;
    input_chunk.address = current_q.in_offset +
        IMAGE_ADDR_W'(lane_position[input_first] - current_q.input_start);
    input_chunk.data = word >> (8 * input_first);
    input_chunk.bytes = input_count;
    input_chunk.merge = !current_q.overwrite;
  end

  // word acceptance and chunk output

  // a dry pass checks the headers and the length and writes nothing
  logic               taken;
  logic               wkc_pending_q;
  chunk_t             wkc_chunk_q;
  chunk_t             wkc_chunk;
  logic   [WKC_W-1:0] wkc_written;
  logic               can_take;
  logic               word_take;
  logic               direct_wkc;
  logic               wkc_to_pending;

  assign wkc_written = merge_q ? wkc_value + current_q.first_wkc : wkc_value;

  always_comb begin
    wkc_chunk = '0;
    wkc_chunk.address = current_q.in_offset + IMAGE_ADDR_W'(current_q.in_len);
    wkc_chunk.data = 32'(wkc_written);
    wkc_chunk.bytes = 3'd2;
    wkc_chunk.last = 1'b1;
  end

  assign can_take = active_q && !words_done_q && word_valid && !wkc_pending_q &&
      (all_done || current_valid_q) && !(needs_following && !following_valid_q);
  assign direct_wkc = wkc_closes && !current_bad && !has_input;
  assign taken = chunk_ready || dry_q;
  assign word_take = can_take && (!has_input || taken);
  assign wkc_to_pending = word_take && wkc_closes && !current_bad && (has_input || !taken);
  assign word_ready = word_take;
  assign advance = word_take && wkc_closes;

  always_comb begin
    chunk_valid = 1'b0;
    chunk = input_chunk;
    if (wkc_pending_q) begin
      chunk_valid = 1'b1;
      chunk = wkc_chunk_q;
    end else if (can_take && has_input) begin
      chunk_valid = 1'b1;
    end else if (can_take && direct_wkc) begin
      chunk_valid = 1'b1;
      chunk = wkc_chunk;
    end
    if (dry_q) chunk_valid = 1'b0;
  end

  // first-copy WKC of every descriptor, for the second copy's sum

  logic store_write;

  assign store_write = advance && !current_bad && !dry_q;

  bdc_ram_1r1w #(
      .DEPTH(StoreDepth),
      .WIDTH(WKC_W)
  ) u_store (
      .clk  (clk),
      .rst_n(rst_n),
      .read (fetch && desc_read_ready),
      .raddr(fetch_address),
      .rdata(store_rdata),
      .write(store_write),
      .waddr(current_q.store_address),
      .wdata(wkc_written)
  );

  // state

  logic frame_done;

  assign frame_done = active_q && words_done_q && !wkc_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      bank_q <= 1'b0;
      first_desc_q <= '0;
      desc_count_q <= '0;
      frame_bytes_q <= '0;
      area_end_q <= '0;
      area_start_q <= '0;
      merge_q <= 1'b0;
      final_q <= 1'b0;
      dry_q <= 1'b0;
      position_q <= '0;
      words_done_q <= 1'b0;
      structure_q <= 1'b0;
      position_q_flag <= 1'b0;
      wkc_short_q <= 1'b0;
      fetched_q <= '0;
      done_q <= '0;
      fetch_pending_q <= 1'b0;
      fetch_address_q <= '0;
      next_start_q <= '0;
      current_q <= '0;
      current_valid_q <= 1'b0;
      following_q <= '0;
      following_valid_q <= 1'b0;
      wkc_low_q <= '0;
      current_bad_q <= 1'b0;
      following_bad_q <= 1'b0;
      wkc_pending_q <= 1'b0;
      wkc_chunk_q <= '0;
      result_valid <= 1'b0;
      result_structure <= 1'b0;
      result_length <= 1'b0;
      result_position <= 1'b0;
      result_wkc_short <= 1'b0;
      result_datagrams <= '0;
      piece_q <= 1'b0;
      piece_last_q <= 1'b0;
      area_closed_q <= 1'b0;
    end else begin
      result_valid <= 1'b0;

      if (start_valid && start_ready) begin
        active_q <= 1'b1;
        bank_q <= start_bank;
        first_desc_q <= start_first_desc;
        desc_count_q <= start_desc_count;
        frame_bytes_q <= start_frame_bytes;
        area_end_q <= position_t'(DG_AREA_OFFSET) + start_area_bytes;
        area_start_q <= start_offset;
        merge_q <= start_merge;
        final_q <= start_final;
        dry_q <= start_dry;
        piece_q <= start_piece;
        piece_last_q <= start_piece_last;
        area_closed_q <= 1'b0;
        position_q <= position_t'(FirstWordByte);
        words_done_q <= 1'b0;
        structure_q <= 1'b0;
        position_q_flag <= 1'b0;
        wkc_short_q <= 1'b0;
        fetched_q <= '0;
        done_q <= '0;
        next_start_q <= start_offset;
        current_valid_q <= 1'b0;
        following_valid_q <= 1'b0;
        current_bad_q <= 1'b0;
        following_bad_q <= 1'b0;
      end

      // descriptor fetch
      if (fetch && desc_read_ready) begin
        fetched_q <= fetched_q + 1'b1;
        fetch_address_q <= fetch_address;
      end
      fetch_pending_q <= fetch && desc_read_ready;

      // datagrams move up as each one closes
      if (advance) begin
        done_q <= done_q + 1'b1;
        if (current_q.finish == area_end_q) area_closed_q <= 1'b1;
        current_q <= following_q;
        current_valid_q <= following_valid_q;
        current_bad_q <= following_bad_q || following_mismatch;
        following_valid_q <= 1'b0;
        following_bad_q <= 1'b0;
        if (fetch_pending_q) begin
          if (following_valid_q) begin
            following_q <= loaded;
            following_valid_q <= 1'b1;
          end else begin
            current_q <= loaded;
            current_valid_q <= 1'b1;
          end
        end
      end else begin
        if (word_take) begin
          current_bad_q   <= current_bad;
          following_bad_q <= following_bad_q || following_mismatch;
        end
        if (fetch_pending_q) begin
          if (current_valid_q) begin
            following_q <= loaded;
            following_valid_q <= 1'b1;
          end else begin
            current_q <= loaded;
            current_valid_q <= 1'b1;
          end
        end
      end
      if (fetch_pending_q) begin
        next_start_q <= loaded.finish;
      end

      // words
      if (word_take) begin
        position_q <= position_q + position_t'(WORD_BYTES);
        if (lane_wkc != '0 && !wkc_closes) begin
          wkc_low_q <= wkc_value[7:0];
        end
        if (current_bad && (lane_current != '0)) begin
          structure_q <= 1'b1;
        end
        if (following_mismatch) begin
          structure_q <= 1'b1;
        end
        if (wkc_closes && !current_bad) begin
          if (final_q && wkc_written < current_q.expected_wkc) begin
            wkc_short_q <= 1'b1;
          end
          if (merge_q && current_q.position_command && current_q.first_wkc != '0 &&
              wkc_value != '0) begin
            position_q_flag <= 1'b1;
          end
        end
        if (last_word) begin
          words_done_q <= 1'b1;
        end
      end

      // the closing WKC of a word that also carried input leaves next
      if (wkc_pending_q && taken) begin
        wkc_pending_q <= 1'b0;
      end
      if (wkc_to_pending) begin
        wkc_pending_q <= 1'b1;
        wkc_chunk_q   <= wkc_chunk;
      end

      if (frame_done) begin
        active_q <= 1'b0;
        current_valid_q <= 1'b0;
        following_valid_q <= 1'b0;
        result_valid <= 1'b1;
        result_structure <= structure_q;
        if (piece_q) begin
          result_length <= !structure_q &&
              (!area_closed_q || (piece_last_q && done_q != desc_count_q));
        end else begin
          result_length <= !structure_q && (done_q != desc_count_q || next_start_q != area_end_q);
        end
        result_datagrams <= PIECE_W'(done_q);
        result_position <= position_q_flag;
        result_wkc_short <= wkc_short_q;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {start_valid, word_valid, desc_read_ready, chunk_ready}
  ))
  else $error("bdc_return_stream: unknown handshake input");

  assert property (@(posedge clk) disable iff (!rst_n)
                   chunk_valid && !chunk_ready |=> chunk_valid && $stable(
      chunk
  ))
  else $error("bdc_return_stream: chunk withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) desc_data_valid == fetch_pending_q)
  else $error("bdc_return_stream: descriptor data out of step with its read");

  assert property (@(posedge clk) disable iff (!rst_n) word_ready |-> active_q)
  else $error("bdc_return_stream: word taken outside a frame");

  assert property (@(posedge clk) disable iff (!rst_n)
                   fetch_pending_q |-> !(current_valid_q && following_valid_q && !advance))
  else $error("bdc_return_stream: descriptor fetched with no place for it");

  assert property (@(posedge clk) disable iff (!rst_n) dry_q |-> !chunk_valid && !store_write)
  else $error("bdc_return_stream: write in a dry pass");
`endif

endmodule
