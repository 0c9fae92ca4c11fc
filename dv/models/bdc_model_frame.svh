class bdc_model_frame;

  // destination address through padding, without the FCS
  byte unsigned      data          [$];

  // sfd on the pins, as sampled by the receiving side
  realtime           sfd_time;
  int                port;

  // receive status
  bit                fcs_ok;
  bit                rx_error;
  bit                preamble_error;
  int                preamble_length;
  int                gap_bytes;

  // error to inject when sent
  bdc_model_inject_e inject;
  int                inject_index;

  // ring carriage: data and FCS bytes that still arrive, or -1 for all of them
  int                cut_len;
  int                cut_visit;
  int                arrival_visit;
  bit                damaged;

  function new();
    cut_len = -1;
    cut_visit = -1;
    arrival_visit = -1;
    inject = INJECT_NONE;
    gap_bytes = -1;
  endfunction

  function bdc_model_frame copy();
    bdc_model_frame other;
    other = new();
    other.data = data;
    other.sfd_time = sfd_time;
    other.port = port;
    other.fcs_ok = fcs_ok;
    other.rx_error = rx_error;
    other.preamble_error = preamble_error;
    other.gap_bytes = gap_bytes;
    other.inject = inject;
    other.inject_index = inject_index;
    other.damaged = damaged;
    return other;
  endfunction

  function int wire_bytes();
    return data.size() + FCS_BYTES;
  endfunction

  function bit is_cut();
    return cut_len >= 0 && cut_len < wire_bytes();
  endfunction

  static function int unsigned field_length(logic [15:0] value);
    return int'(value[10:0]);
  endfunction

  function logic [15:0] get16(int unsigned offset);
    if (offset + 1 >= data.size()) return '0;
    return {data[offset+1], data[offset]};
  endfunction

  function void put16(int unsigned offset, logic [15:0] value);
    if (offset + 1 >= data.size()) return;
    data[offset] = value[7:0];
    data[offset+1] = value[15:8];
  endfunction

  function logic [31:0] get32(int unsigned offset);
    return {get16(offset + 2), get16(offset)};
  endfunction

  function logic [15:0] hop();
    return get16(HOP_OFFSET);
  endfunction

  function logic [15:0] tag_word();
    return get16(TAG_OFFSET);
  endfunction

  function int unsigned area_length();
    return field_length(get16(AREA_OFFSET));
  endfunction

  function bit cyclic();
    logic [15:0] area;
    area = get16(AREA_OFFSET);
    return area[AREA_CYCLIC_BIT];
  endfunction

  function bit forwarded();
    logic [15:0] area;
    area = get16(AREA_OFFSET);
    return area[AREA_FORWARDED_BIT];
  endfunction

  function logic [15:0] cycle();
    return get16(CYCLE_OFFSET);
  endfunction

  // byte offset of the header of datagram k, or -1
  function int datagram_offset(int unsigned k);
    int unsigned offset;
    int unsigned area_end;
    offset = DG_AREA_OFFSET;
    area_end = DG_AREA_OFFSET + area_length();
    for (int unsigned index = 0; ; index++) begin
      int unsigned next;
      if (offset + DG_HEADER_BYTES > area_end || offset + DG_HEADER_BYTES > data.size()) return -1;
      next = offset + DG_HEADER_BYTES + field_length(get16(offset + 6))
          + field_length(get16(offset + 8)) + WKC_BYTES;
      if (next > area_end || next > data.size()) return -1;
      if (index == k) return int'(offset);
      if ((data[offset+1] & MORE_FOLLOWS) == 0) return -1;
      offset = next;
    end
  endfunction

  function int datagram_count();
    int count;
    count = 0;
    while (datagram_offset(count) >= 0) count++;
    return count;
  endfunction

  function logic [15:0] wkc(int unsigned k);
    int offset;
    offset = datagram_offset(k);
    if (offset < 0) return 16'hxxxx;
    return get16(offset + DG_HEADER_BYTES + field_length(get16(offset + 6))
                 + field_length(get16(offset + 8)));
  endfunction

  function bytes_t input_data(int unsigned k);
    bytes_t result;
    int offset;
    int unsigned out_len;
    int unsigned in_len;
    offset = datagram_offset(k);
    if (offset < 0) return result;
    out_len = field_length(get16(offset + 6));
    in_len = field_length(get16(offset + 8));
    for (int unsigned i = 0; i < in_len; i++) result.push_back(data[offset+DG_HEADER_BYTES+out_len+i]);
    return result;
  endfunction

  function bytes_t output_data(int unsigned k);
    bytes_t result;
    int offset;
    int unsigned out_len;
    offset = datagram_offset(k);
    if (offset < 0) return result;
    out_len = field_length(get16(offset + 6));
    for (int unsigned i = 0; i < out_len; i++) result.push_back(data[offset+DG_HEADER_BYTES+i]);
    return result;
  endfunction

endclass
