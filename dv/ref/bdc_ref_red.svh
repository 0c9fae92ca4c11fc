// the copies of one frame in broken, reversed and normal mode, and the
// outcome that "Interface" (Merging copies, Frame status word) gives them
class bdc_ref_copies;

  bdc_ref_frame    frame;
  int unsigned     nodes;

  // copies on the wire, indexed by side (0 for P, 1 for S)
  bit              sent           [2];
  real             sent_at        [2];
  real             sfd_at         [2];
  logic [3:0]      gen;
  logic [9:0]      tag;

  // returns taken by the block, in their software view, by the port of
  // arrival; taken marks the launched copy that each one answers, because a
  // partial copy on an intact ring returns on the other port
  bdc_model_frame  accepted       [2];
  bit              taken          [2];
  bdc_model_frame  whole;
  int              whole_side;
  bdc_model_frame  caught;
  int              caught_side;
  real             caught_at;
  bit              forwardable;
  bdc_model_frame  forwarded;
  real             forwarded_at;
  real             forward_done_at;
  real             retired_at;
  bdc_model_frame  forward_return;
  bit              damaged        [2];

  // the caught copy as it returned, and its pieces ("Architecture",
  // Forwarding in pieces)
  bdc_model_frame  caught_raw;
  int unsigned     piece_sent_next;
  int unsigned     pieces_sent;
  int unsigned     piece_taken_next;
  bdc_model_frame  assembled;

  localparam int unsigned PIECE_OFFSET = 11;

  function new(bdc_ref_frame predicted, int unsigned node_count);
    frame = predicted;
    nodes = node_count;
    sent = '{1'b0, 1'b0};
    sent_at = '{0.0, 0.0};
    sfd_at = '{0.0, 0.0};
    damaged = '{1'b0, 1'b0};
    taken = '{1'b0, 1'b0};
    whole_side = -1;
    caught_side = -1;
    forward_done_at = -1.0;
    retired_at = -1.0;
  endfunction

  function int unsigned copy_count();
    return int'(sent[0]) + int'(sent[1]);
  endfunction

  // the launch side of a copy bit; a copy is launched on the side it names
  static function int side_of_copy(bdc_model_frame copy);
    logic [15:0] word;
    word = copy.tag_word();
    return int'(word[14]);
  endfunction

  // a return from the ring on a side; true once the frame is complete
  function bit take_return(int side, bdc_model_frame copy);
    int launch_side;
    if (complete()) return 1'b0;
    if (copy.forwarded()) begin
      if (forwarded != null && forward_return == null) take_piece(copy);
      return complete();
    end
    if (int'(copy.hop()) == int'(nodes)) begin
      whole = copy;
      whole_side = side;
      return 1'b1;
    end
    launch_side = side_of_copy(copy);
    if (launch_side == side && !sent[1-side] && forwardable && caught == null) begin
      caught = copy;
      caught_side = side;
      caught_at = $realtime;
      return 1'b0;
    end
    if (accepted[side] == null) begin
      accepted[side] = copy;
      taken[launch_side] = 1'b1;
    end
    return complete();
  endfunction

  static function int unsigned piece_first(bdc_model_frame copy);
    return int'(copy.data[PIECE_OFFSET][6:0]);
  endfunction

  static function bit piece_last(bdc_model_frame copy);
    return copy.data[PIECE_OFFSET][7];
  endfunction

  // a caught frame goes out in pieces when it fits no gap whole; the
  // system frame never does
  function bit cut_expected(logic [31:0] gap_ns, logic [31:0] guard_ns);
    if (caught_raw == null || system_frame()) return 1'b0;
    return wire_ns(caught_raw.data.size()) + longint'(guard_ns) > longint'(gap_ns);
  endfunction

  function bit system_frame();
    return frame.slot == 0;
  endfunction

  // the two time datagrams that lead the system frame while the DC engine
  // runs, each REF_TIME or NOP with O = 8 and I = 0
  function bit time_datagrams();
    if (caught_raw == null || !system_frame()) return 1'b0;
    if (caught_raw.datagram_count() < int'(frame.descs.size()) + 2) return 1'b0;
    if (caught_raw.datagram_offset(1) != int'(DG_AREA_OFFSET) + 20) return 1'b0;
    if (!(caught_raw.data[DG_AREA_OFFSET] inside {CMD_REF_TIME, CMD_NOP})) return 1'b0;
    if (!(caught_raw.data[DG_AREA_OFFSET+20] inside {CMD_REF_TIME, CMD_NOP})) return 1'b0;
    return caught_raw.get16(DG_AREA_OFFSET + 6) == 16'd8 && caught_raw.get16(DG_AREA_OFFSET + 8) == 16'd0
        && caught_raw.get32(DG_AREA_OFFSET + 22) == 32'h0000_FFFF && caught_raw.get16(DG_AREA_OFFSET + 26) == 16'd8
        && caught_raw.get16(DG_AREA_OFFSET + 28) == 16'd0;
  endfunction

  // the forwarded frame or piece that the specification gives for a run of
  // datagrams of the caught copy
  function bdc_model_frame expected_piece(int unsigned first, int unsigned count, int unsigned total);
    bdc_model_frame piece;
    int start;
    int stop;
    logic [15:0] area;
    piece = caught_raw.copy();
    if (first == 0 && first + count == total) begin
      piece.data[PIECE_OFFSET] = 8'h80;
    end else begin
      start = caught_raw.datagram_offset(first);
      stop = caught_raw.datagram_offset(first + count - 1);
      stop += DG_HEADER_BYTES + bdc_model_frame::field_length(caught_raw.get16(stop + 6))
          + bdc_model_frame::field_length(caught_raw.get16(stop + 8)) + WKC_BYTES;
      piece.data = {};
      for (int unsigned i = 0; i < DG_AREA_OFFSET; i++) piece.data.push_back(caught_raw.data[i]);
      for (int i = start; i < stop; i++) piece.data.push_back(caught_raw.data[i]);
      while (piece.data.size() < MIN_FRAME_BYTES) piece.data.push_back(8'h00);
      area = caught_raw.get16(AREA_OFFSET);
      area[10:0] = 11'(stop - start);
      piece.put16(AREA_OFFSET, area);
      piece.data[PIECE_OFFSET] = {first + count == total, 7'(first)};
    end
    piece.data[AREA_OFFSET+1][6] = 1'b1;

    // time datagrams become NOP in the piece with first index 0 only
    if (first == 0 && time_datagrams()) begin
      piece.data[DG_AREA_OFFSET] = CMD_NOP;
      piece.data[DG_AREA_OFFSET+20] = CMD_NOP;
    end
    return piece;
  endfunction

  // a returned piece is taken when its first index is the one expected; the
  // last piece with every earlier one taken completes the frame as a whole
  // forwarded copy would
  function void take_piece(bdc_model_frame copy);
    int unsigned first;
    int count;
    first = piece_first(copy);
    if (first != piece_taken_next) return;
    if (first == 0 && piece_last(copy)) begin
      forward_return = copy;
      return;
    end
    count = copy.datagram_count();
    if (first == 0) begin
      assembled = caught.copy();
      assembled.data[AREA_OFFSET+1][6] = 1'b1;
      assembled.data[PIECE_OFFSET] = 8'h80;
    end
    for (int i = 0; i < count; i++) begin
      int from;
      int to;
      int unsigned bytes;
      from = copy.datagram_offset(i);
      to = assembled.datagram_offset(first + i);
      if (to < 0) return;
      bytes = DG_HEADER_BYTES + bdc_model_frame::field_length(copy.get16(from + 6))
          + bdc_model_frame::field_length(copy.get16(from + 8)) + WKC_BYTES;
      for (int unsigned b = 0; b < bytes; b++) assembled.data[to+b] = copy.data[from+b];
    end
    assembled.put16(HOP_OFFSET, copy.hop());
    piece_taken_next = first + count;
    if (piece_last(copy) && piece_taken_next == caught.datagram_count()) forward_return = assembled;
  endfunction

  function bit complete();
    if (whole != null || forward_return != null) return 1'b1;
    if (caught != null) return 1'b0;
    if (copy_count() == 0) return 1'b0;
    for (int side = 0; side < 2; side++) if (sent[side] && !taken[side]) return 1'b0;
    return 1'b1;
  endfunction

  // outcome once complete, or at the last deadline with a copy missing
  function void finish();
    bdc_model_frame result;
    bit position_fault;
    frame.retired = 1'b1;
    frame.status  = '{default: 0};
    frame.seen    = copy_count() > 0;
    if (copy_count() == 0) begin
      frame.status.not_launched = 1'b1;
      return;
    end
    position_fault = 1'b0;
    if (whole != null) begin
      result = whole;
      frame.status.returned_p = whole_side == 0;
      frame.status.returned_s = whole_side == 1;
    end else if (forward_return != null) begin
      result = forward_return;
      frame.status.returned_p = caught_side == 1;
      frame.status.returned_s = caught_side == 0;
      frame.status.overtaken = 1'b1;
    end else begin
      frame.status.returned_p = accepted[0] != null;
      frame.status.returned_s = accepted[1] != null;
      if (!complete()) begin
        frame.status.lost = 1'b1;
        frame.status.overtaken = forwarded != null;
        frame.status.hop  = accepted[0] != null ? int'(accepted[0].hop()) :
                            accepted[1] != null ? int'(accepted[1].hop()) : 0;
        return;
      end
      if (accepted[0] != null && accepted[1] != null) begin
        result = merge(accepted[0], accepted[1], position_fault);
        frame.status.merged = 1'b1;
      end else begin
        result = accepted[0] != null ? accepted[0] : accepted[1];
      end
    end
    frame.status.hop = int'(result.hop());
    frame.status.length_error = position_fault;
    frame.returned = result.data;
    foreach (frame.descs[k]) begin
      if (result.wkc(k) < frame.descs[k].expected_wkc) frame.status.wkc_short = 1'b1;
    end
  endfunction

  // two partial copies by datagram: a zero WKC takes nothing, a first WKC
  // of zero takes the second copy, both nonzero OR the inputs; the WKCs and
  // hop counts are summed
  function bdc_model_frame merge(bdc_model_frame first, bdc_model_frame second, ref bit position_fault);
    bdc_model_frame result;
    result = first.copy();
    foreach (frame.descs[k]) begin
      int offset;
      int other;
      int unsigned out_len;
      int unsigned in_len;
      logic [15:0] wkc_first;
      logic [15:0] wkc_second;
      offset = result.datagram_offset(k);
      other = second.datagram_offset(k);
      if (offset < 0 || other < 0) continue;
      out_len = bdc_model_frame::field_length(result.get16(offset + 6));
      in_len = bdc_model_frame::field_length(result.get16(offset + 8));
      wkc_first = first.wkc(k);
      wkc_second = second.wkc(k);
      for (int unsigned i = 0; i < in_len; i++) begin
        int unsigned at;
        at = offset + DG_HEADER_BYTES + out_len + i;
        if (wkc_second == 0) continue;
        if (wkc_first == 0) result.data[at] = second.data[other+DG_HEADER_BYTES+out_len+i];
        else result.data[at] |= second.data[other+DG_HEADER_BYTES+out_len+i];
      end
      result.put16(offset + DG_HEADER_BYTES + out_len + in_len, wkc_first + wkc_second);
      if (wkc_first != 0 && wkc_second != 0
          && frame.descs[k].command inside {CMD_POS_RD, CMD_POS_WR, CMD_POS_RW})
        position_fault = 1'b1;
    end
    result.put16(HOP_OFFSET, first.hop() + second.hop());
    return result;
  endfunction

endclass

// a frame without the datagrams that the block placed ahead of the
// software's in the system frame; their layout is the block's own
function automatic bdc_model_frame software_view(bdc_model_frame copy, int unsigned datagrams);
  bdc_model_frame view;
  int count;
  int first;
  int unsigned area_end;
  logic [15:0] area;
  count = copy.datagram_count();
  if (count <= int'(datagrams)) return copy;
  first = copy.datagram_offset(count - datagrams);
  area_end = DG_AREA_OFFSET + copy.area_length();
  view = copy.copy();
  view.data = {};
  for (int unsigned i = 0; i < DG_AREA_OFFSET; i++) view.data.push_back(copy.data[i]);
  for (int unsigned i = first; i < area_end; i++) view.data.push_back(copy.data[i]);
  while (view.data.size() < MIN_FRAME_BYTES) view.data.push_back(8'h00);
  area = copy.get16(AREA_OFFSET);
  area[10:0] = 11'(area_end - first);
  view.put16(AREA_OFFSET, area);
  return view;
endfunction
