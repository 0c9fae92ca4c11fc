module bdc_return_pieces #(
    parameter type catch_t = bdc_pkg::bdc_catch_t,
    parameter type word_t  = bdc_pkg::bdc_word_t
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          enable,
    input  logic   [                31:0] now_low_ns,
    input  logic   [bdc_pkg::EPOCH_W-1:0] epoch,
    input  logic   [                31:0] fast_cycle_ns,
    input  logic   [                15:0] slow_multiple,
    // largest gap of the schedule and the guard band
    input  logic   [                31:0] gap_ns,
    input  logic   [                31:0] guard_ns,
    // time from the end of each port's current frame to a guard band before
    // its next cyclic launch
    input  logic   [ bdc_pkg::COPIES-1:0] room_valid,
    input  logic   [                31:0] room_ns      [bdc_pkg::COPIES],
    // caught copies from the return processor, valid with their first word
    input  logic                          in_valid,
    output logic                          in_ready,
    // the byte count of the last word follows from the frame's length
    /* verilator lint_off UNUSEDSIGNAL */
    input  word_t                         in_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input  catch_t                        in_info,
    // the store holds no frame, so the next caught copy can be passed
    output logic                          store_free,
    // whole frames and pieces to the gate, valid with their first word
    output logic                          out_valid,
    input  logic                          out_ready,
    output word_t                         out_word,
    output catch_t                        out_info,
    // the word taken leaves by a port rather than being drained
    input  logic                          out_sent
);

  import bdc_pkg::*;

  localparam int unsigned StoreWords = 512;
  localparam int unsigned StoreAddressWidth = $clog2(StoreWords);
  localparam int unsigned MaxDatagrams = 1 << PIECE_W;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned WireExtraBytes = FCS_BYTES + PREAMBLE_BYTES + IFG_BYTES;
  // A piece is chosen against the room less this margin, which covers the
  // walk over its datagrams and the gate's answer, both a few hundred ns.
  localparam int unsigned MarginBytes = 40;
  localparam int unsigned AreaWordIndex = 4;
  localparam int unsigned CycleWordIndex = 5;

  typedef logic [LEN_W-1:0] position_t;

  typedef enum logic [3:0] {
    PIECES_IDLE,
    PIECES_LOAD,
    PIECES_PARSE,
    PIECES_CHECK,
    PIECES_CUT,
    PIECES_WALK,
    PIECES_SIZE,
    PIECES_PAD,
    PIECES_WORDS,
    PIECES_SEND
  } state_e;

  state_e                         state_q;
  catch_t                         info_q;
  logic   [StoreAddressWidth-1:0] load_index_q;
  logic   [         DG_LEN_W-1:0] area_q;
  logic   [                 15:0] cycle_word_q;
  logic   [                 31:0] wire_q;
  logic   [                 31:0] need_q;
  logic                           split_q;

  // store of the caught copy, one frame

  logic                           store_write;
  logic   [StoreAddressWidth-1:0] store_waddr;
  logic                           store_read;
  logic   [StoreAddressWidth-1:0] store_raddr;
  logic   [           WORD_W-1:0] store_rdata;

  bdc_ram_1r1w #(
      .DEPTH(StoreWords),
      .WIDTH(WORD_W)
  ) u_store (
      .clk  (clk),
      .rst_n(rst_n),
      .read (store_read),
      .raddr(store_raddr),
      .rdata(store_rdata),
      .write(store_write),
      .waddr(store_waddr),
      .wdata(in_word.data)
  );

  // load

  logic in_fire;

  assign in_ready = state_q == PIECES_IDLE || state_q == PIECES_LOAD;
  assign store_free = state_q == PIECES_IDLE;
  assign in_fire = in_valid && in_ready;
  assign store_write = in_fire;
  assign store_waddr = in_word.sof ? '0 : load_index_q;

  // wire time of the whole frame with its guard band, against the largest gap
  function automatic logic [31:0] wire_ns(input position_t bytes);
    position_t padded;
    padded = bytes < position_t'(MIN_FRAME_BYTES) ? position_t'(MIN_FRAME_BYTES) : bytes;
    return {13'd0, padded + position_t'(WireExtraBytes), 3'b000};
  endfunction

  // datagram ends, as byte offsets in the frame

  logic      [ PIECE_W-1:0] parse_index_q;
  logic      [ PIECE_W-1:0] count_q;
  position_t                parse_position_q;
  position_t                ends_q           [MaxDatagrams];
  logic      [         1:0] parse_step_q;
  logic      [  WORD_W-1:0] parse_low_q;
  logic      [         1:0] parse_lane_q;
  logic      [2*WORD_W-1:0] parse_pair;
  // the reserved bits above each length are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [  WORD_W-1:0] parse_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  position_t                parse_end;
  position_t                area_end;
  position_t                longest_q;
  position_t                longest_bytes;
  logic      [        31:0] longest_need_q;
  logic                     check_step_q;

  assign longest_bytes = position_t'(DG_AREA_OFFSET) + longest_q < position_t'(MIN_FRAME_BYTES) ?
      position_t'(MIN_FRAME_BYTES) : position_t'(DG_AREA_OFFSET) + longest_q;

  assign area_end = position_t'(DG_AREA_OFFSET) + position_t'(area_q);
  assign parse_pair = {store_rdata, parse_low_q};
  assign parse_shifted = WORD_W'(parse_pair >> (8 * parse_lane_q));
  assign parse_end = parse_position_q + position_t'(DG_HEADER_BYTES + WKC_BYTES) +
      position_t'(parse_shifted[DG_LEN_W-1:0]) + position_t'(parse_shifted[16+:DG_LEN_W]);

  // cut: as many whole datagrams as fit the room, at least one

  logic      [PIECE_W-1:0] next_first_q;
  position_t               piece_start_q;
  logic      [PIECE_W-1:0] walk_index_q;
  logic                    walk_found_q;
  logic      [PIECE_W-1:0] walk_best_q;
  logic      [PIECE_W-1:0] last_index_q;
  logic      [       31:0] limit_q;
  position_t               walk_area;
  position_t               walk_bytes;
  logic                    walk_fits;
  logic                    target_port;
  logic      [       31:0] room_bytes;

  assign target_port = !info_q.port;
  assign room_bytes = {3'b000, room_ns[target_port][31:3]};
  assign walk_area = ends_q[walk_index_q] - piece_start_q;
  assign walk_bytes = position_t'(DG_AREA_OFFSET) + walk_area < position_t'(MIN_FRAME_BYTES) ?
      position_t'(MIN_FRAME_BYTES) : position_t'(DG_AREA_OFFSET) + walk_area;
  assign walk_fits = 32'(walk_bytes) <= limit_q;

  position_t size_area;
  position_t size_bytes;
  position_t piece_area_q;

  assign size_area = ends_q[last_index_q] - piece_start_q;
  assign size_bytes = position_t'(DG_AREA_OFFSET) + piece_area_q < position_t'(MIN_FRAME_BYTES) ?
      position_t'(MIN_FRAME_BYTES) : position_t'(DG_AREA_OFFSET) + piece_area_q;

  // a piece that finds no room for a slow cycle is given up, with the frame

  logic piece_waiting;
  logic waited_out;
  // the frame is given up after a step as well, and no length is kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic wait_stepped;
  /* verilator lint_on UNUSEDSIGNAL */

  assign piece_waiting = state_q == PIECES_CUT || state_q == PIECES_WALK;

  bdc_fast_cycle_wait u_wait (
      .clk          (clk),
      .rst_n        (rst_n),
      .waiting      (piece_waiting),
      .now_low_ns   (now_low_ns),
      .epoch        (epoch),
      .fast_cycle_ns(fast_cycle_ns),
      .slow_multiple(slow_multiple),
      .waited_out   (waited_out),
      .stepped      (wait_stepped)
  );

  // piece being sent

  position_t                         piece_bytes_q;
  position_t                         piece_end_q;
  position_t                         shift_q;
  logic      [            LEN_W-1:0] words_q;
  logic      [            LEN_W-1:0] issue_index_q;
  logic                              issue_phase_q;
  logic                              low_due_q;
  logic                              high_due_q;
  logic      [            LEN_W-1:0] due_index_q;
  logic      [           WORD_W-1:0] low_q;
  logic                              piece_sent_q;
  logic                              issue_room;
  logic      [    OutCountWidth-1:0] out_count;
  logic                              out_push;
  logic                              out_in_ready;
  word_t                             out_in;
  logic                              out_fire;
  logic                              piece_done;
  logic                              more;
  logic      [StoreAddressWidth-1:0] low_address;

  assign more = split_q && last_index_q != count_q - 1'b1;
  assign issue_room = 32'(out_count) + 32'(low_due_q || high_due_q || issue_phase_q) < OutDepth;
  assign low_address = issue_index_q < LEN_W'(CycleWordIndex) ? StoreAddressWidth'(issue_index_q) :
      StoreAddressWidth'(issue_index_q + (shift_q >> 2));

  always_comb begin
    store_read  = 1'b0;
    store_raddr = '0;
    if (state_q == PIECES_PARSE && parse_step_q != 2'd2) begin
      store_read = 1'b1;
      store_raddr = StoreAddressWidth'((parse_position_q + position_t'(6)) >> 2) +
          StoreAddressWidth'(parse_step_q[0]);
    end else if (state_q == PIECES_SEND && issue_index_q != words_q && (issue_phase_q || issue_room)) begin
      store_read  = 1'b1;
      store_raddr = low_address + StoreAddressWidth'(issue_phase_q);
    end
  end

  // the word from the two store words around its bytes
  logic [2*WORD_W-1:0] pair;
  logic [  WORD_W-1:0] pair_shifted;
  logic [  WORD_W-1:0] assembled;

  assign pair = {store_rdata, low_q};
  assign pair_shifted = WORD_W'(pair >> (8 * shift_q[1:0]));

  always_comb begin
    out_in = '0;
    if (due_index_q < LEN_W'(CycleWordIndex)) begin
      assembled = low_q;
    end else begin
      assembled = pair_shifted;
    end
    if (due_index_q == LEN_W'(AreaWordIndex)) begin
      assembled[16+:DG_LEN_W] = DG_LEN_W'(piece_area_q);
    end
    if (due_index_q == LEN_W'(CycleWordIndex)) begin
      assembled[15:0] = cycle_word_q;
    end
    for (int unsigned b = 0; b < WORD_BYTES; b++) begin
      if (LEN_W'(WORD_BYTES) * due_index_q + LEN_W'(b) >= piece_end_q) begin
        assembled[8*b+:8] = '0;
      end
    end
    out_in.data  = assembled;
    out_in.sof   = due_index_q == '0;
    out_in.eof   = due_index_q == words_q - 1'b1;
    out_in.bytes = 3'(WORD_BYTES);
    if (out_in.eof && piece_bytes_q[1:0] != '0) out_in.bytes = {1'b0, piece_bytes_q[1:0]};
  end

  assign out_push = high_due_q;

  bdc_fifo #(
      .data_t(word_t),
      .DEPTH (OutDepth)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (out_push),
      .in_ready (out_in_ready),
      .in_data  (out_in),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_word),
      .count    (out_count)
  );

  assign out_fire   = out_valid && out_ready;
  assign piece_done = out_fire && out_word.eof;

  always_comb begin
    out_info = info_q;
    out_info.bytes = piece_bytes_q;
    out_info.first = next_first_q;
    out_info.more = more;
    out_info.time_dgs = info_q.time_dgs && next_first_q == '0;
  end

  // control

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PIECES_IDLE;
      info_q <= '0;
      load_index_q <= '0;
      area_q <= '0;
      cycle_word_q <= '0;
      wire_q <= '0;
      need_q <= '0;
      split_q <= 1'b0;
      parse_index_q <= '0;
      count_q <= '0;
      parse_position_q <= '0;
      for (int unsigned d = 0; d < MaxDatagrams; d++) ends_q[d] <= '0;
      parse_step_q <= '0;
      longest_q <= '0;
      longest_need_q <= '0;
      check_step_q <= 1'b0;
      parse_low_q <= '0;
      parse_lane_q <= '0;
      next_first_q <= '0;
      piece_start_q <= '0;
      walk_index_q <= '0;
      walk_found_q <= 1'b0;
      walk_best_q <= '0;
      limit_q <= '0;
      last_index_q <= '0;
      piece_area_q <= '0;
      piece_bytes_q <= '0;
      piece_end_q <= '0;
      shift_q <= '0;
      words_q <= '0;
      issue_index_q <= '0;
      issue_phase_q <= 1'b0;
      low_due_q <= 1'b0;
      high_due_q <= 1'b0;
      due_index_q <= '0;
      low_q <= '0;
      piece_sent_q <= 1'b0;
    end else begin
      // the frame's need is added up a word after its first, long before its end
      need_q <= wire_q + guard_ns;

      // read pipeline of the piece: low word, then high word, then the push
      low_due_q <= 1'b0;
      high_due_q <= 1'b0;
      if (store_read && state_q == PIECES_SEND) begin
        if (!issue_phase_q) begin
          low_due_q <= 1'b1;
          issue_phase_q <= 1'b1;
        end else begin
          high_due_q <= 1'b1;
          due_index_q <= issue_index_q;
          issue_phase_q <= 1'b0;
          issue_index_q <= issue_index_q + 1'b1;
        end
      end
      if (low_due_q) low_q <= store_rdata;

      case (state_q)
        PIECES_IDLE, PIECES_LOAD: begin
          if (in_fire) begin
            state_q <= PIECES_LOAD;
            load_index_q <= (in_word.sof ? '0 : load_index_q) + 1'b1;
            if (in_word.sof) begin
              info_q <= in_info;
              wire_q <= wire_ns(in_info.bytes);
            end
            if ((in_word.sof ? '0 : load_index_q) == StoreAddressWidth'(AreaWordIndex)) begin
              area_q <= in_word.data[16+:DG_LEN_W];
            end
            if ((in_word.sof ? '0 : load_index_q) == StoreAddressWidth'(CycleWordIndex)) begin
              cycle_word_q <= in_word.data[15:0];
            end
            if (in_word.eof) begin
              // DC engine, DMA and system frames, and frames that fit the
              // largest gap, go whole
              split_q <= info_q.cuttable && !info_q.time_dgs && need_q > gap_ns;
              if (info_q.cuttable && !info_q.time_dgs && need_q > gap_ns) begin
                state_q <= PIECES_PARSE;
              end else if (need_q > gap_ns && gap_ns != '0) begin
                // A frame that is never cut and fits no gap is dropped at
                // once, so the caught frames behind it need not wait.
                state_q <= PIECES_IDLE;
              end else begin
                state_q <= PIECES_SEND;
              end
              longest_q <= '0;
              parse_index_q <= '0;
              parse_position_q <= position_t'(DG_AREA_OFFSET);
              parse_step_q <= '0;
              next_first_q <= '0;
              walk_best_q <= '0;
              last_index_q <= '0;
              count_q <= '0;
              piece_start_q <= position_t'(DG_AREA_OFFSET);
              piece_area_q <= position_t'(area_q);
              piece_bytes_q <= info_q.bytes;
              piece_end_q <= info_q.bytes;
              shift_q <= '0;
              words_q <= (info_q.bytes + position_t'(WORD_BYTES - 1)) >> 2;
              issue_index_q <= '0;
              issue_phase_q <= 1'b0;
              piece_sent_q <= 1'b0;
            end
          end
        end

        PIECES_PARSE: begin
          parse_step_q <= parse_step_q + 1'b1;
          if (parse_step_q == 2'd0) begin
            parse_lane_q <= 2'(parse_position_q + position_t'(6));
          end
          if (parse_step_q == 2'd1) begin
            parse_low_q <= store_rdata;
          end
          if (parse_step_q == 2'd2) begin
            parse_step_q <= '0;
            ends_q[parse_index_q] <= parse_end;
            parse_position_q <= parse_end;
            if (parse_end - parse_position_q > longest_q) longest_q <= parse_end - parse_position_q;
            parse_index_q <= parse_index_q + 1'b1;
            if (parse_end >= area_end || parse_index_q == PIECE_W'(MaxDatagrams - 1)) begin
              count_q <= parse_index_q + 1'b1;
              state_q <= PIECES_CHECK;
              check_step_q <= 1'b0;
              // a chain that does not end with the area is sent whole
              if (parse_end != area_end) begin
                split_q <= 1'b0;
                state_q <= PIECES_SEND;
              end
            end
          end
        end

        // A frame whose longest datagram alone fits no gap can never be
        // forwarded, so it is dropped before any of its pieces leaves.
        PIECES_CHECK: begin
          check_step_q <= 1'b1;
          longest_need_q <= {13'd0, longest_bytes + position_t'(WireExtraBytes + MarginBytes),
                             3'b000} + guard_ns;
          if (check_step_q) begin
            state_q <= (longest_need_q > gap_ns && gap_ns != '0) ? PIECES_IDLE : PIECES_CUT;
          end
        end

        PIECES_CUT: begin
          walk_index_q <= next_first_q;
          walk_found_q <= 1'b0;
          if (!enable || waited_out) begin
            state_q <= PIECES_IDLE;
          end else if (room_valid[target_port] && room_bytes > WireExtraBytes + MarginBytes) begin
            limit_q <= room_bytes - (WireExtraBytes + MarginBytes);
            state_q <= PIECES_WALK;
          end
        end

        PIECES_WALK: begin
          if (walk_fits) begin
            walk_found_q <= 1'b1;
            walk_best_q  <= walk_index_q;
            walk_index_q <= walk_index_q + 1'b1;
          end
          if (!walk_fits || walk_index_q == count_q - 1'b1) begin
            last_index_q <= walk_fits ? walk_index_q : walk_best_q;
            state_q <= (walk_fits || walk_found_q) ? PIECES_SIZE : PIECES_CUT;
          end
        end

        // the piece's area, then its length and words, a stage each
        PIECES_SIZE: begin
          piece_area_q <= size_area;
          shift_q <= piece_start_q - position_t'(DG_AREA_OFFSET);
          state_q <= PIECES_PAD;
        end

        PIECES_PAD: begin
          piece_end_q <= position_t'(DG_AREA_OFFSET) + piece_area_q;
          piece_bytes_q <= size_bytes;
          state_q <= PIECES_WORDS;
        end

        PIECES_WORDS: begin
          words_q <= (piece_bytes_q + position_t'(WORD_BYTES - 1)) >> 2;
          issue_index_q <= '0;
          issue_phase_q <= 1'b0;
          piece_sent_q <= 1'b0;
          state_q <= PIECES_SEND;
        end

        default: begin
          if (out_fire && out_word.sof) begin
            piece_sent_q <= out_sent;
          end
          if (piece_done) begin
            if (!(out_word.sof ? out_sent : piece_sent_q) || !more) begin
              // the last piece has left, or the gate drained one and the
              // frame is given up
              state_q <= PIECES_IDLE;
            end else begin
              state_q <= PIECES_CUT;
              next_first_q <= last_index_q + 1'b1;
              piece_start_q <= ends_q[last_index_q];
            end
          end
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_valid, out_ready, room_valid}
  ))
  else $error("bdc_return_pieces: unknown control input");

  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_in_ready)
  else $error("bdc_return_pieces: word queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n)
                   in_fire && !in_word.eof |-> 32'(store_waddr) < StoreWords - 1)
  else $error("bdc_return_pieces: caught copy longer than the store");

  assert property (@(posedge clk) disable iff (!rst_n)
                   in_fire && state_q == PIECES_IDLE |-> in_word.sof)
  else $error("bdc_return_pieces: caught copy without its first word");

  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && !out_ready |=> out_valid && $stable(
      out_word
  ) && $stable(
      out_info
  ))
  else $error("bdc_return_pieces: offer changed while the gate holds it");

  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == PIECES_SEND && split_q |->
                   piece_area_q != '0 && 32'(last_index_q) < 32'(count_q) &&
                   32'(piece_bytes_q) <= limit_q)
  else $error("bdc_return_pieces: piece empty, past the last datagram or over its room");

  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && out_info.time_dgs |-> out_info.first == '0 && !out_info.more)
  else $error("bdc_return_pieces: time datagrams patched in a later piece");

  // pieces follow each other in datagram order
  assert property (@(posedge clk) disable iff (!rst_n)
                   piece_done && more && piece_sent_q |=> next_first_q == $past(
      last_index_q
  ) + 1'b1)
  else $error("bdc_return_pieces: next piece does not follow the last");
`endif

endmodule
