// running crc starts at all ones; the fcs is its complement
function automatic logic [31:0] crc32_step(logic [31:0] crc, byte unsigned value);
  crc = crc ^ 32'(value);
  for (int bit_index = 0; bit_index < 8; bit_index++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
  return crc;
endfunction

function automatic logic [31:0] crc32(const ref byte unsigned data[$], input int unsigned length);
  logic [31:0] crc;
  crc = 32'hFFFF_FFFF;
  for (int unsigned i = 0; i < length; i++) crc = crc32_step(crc, data[i]);
  return ~crc;
endfunction

function automatic bdc_model_frame build_frame(bdc_model_header_t header, bdc_model_datagram datagrams[$]);
  bdc_model_frame frame;
  int unsigned area;
  frame = new();
  for (int i = 5; i >= 0; i--) frame.data.push_back(header.destination[8*i+:8]);
  for (int i = 5; i >= 0; i--) frame.data.push_back(header.source[8*i+:8]);
  frame.data.push_back(header.ethertype[15:8]);
  frame.data.push_back(header.ethertype[7:0]);
  repeat (FB_HEADER_BYTES) frame.data.push_back(8'h00);
  area = 0;
  foreach (datagrams[k]) begin
    bdc_model_datagram datagram;
    int unsigned out_len;
    datagram = datagrams[k];
    out_len = datagram.out_data.size();
    frame.data.push_back(datagram.command);
    frame.data.push_back(k + 1 < datagrams.size() ? MORE_FOLLOWS : 8'h00);
    for (int i = 0; i < 4; i++) frame.data.push_back(datagram.address[8*i+:8]);
    frame.data.push_back(out_len[7:0]);
    frame.data.push_back(8'(out_len >> 8));
    frame.data.push_back(datagram.in_len[7:0]);
    frame.data.push_back(8'(datagram.in_len >> 8));
    foreach (datagram.out_data[i]) frame.data.push_back(datagram.out_data[i]);
    repeat (datagram.in_len) frame.data.push_back(8'h00);
    frame.data.push_back(datagram.wkc[7:0]);
    frame.data.push_back(datagram.wkc[15:8]);
    area += DG_HEADER_BYTES + out_len + datagram.in_len + WKC_BYTES;
  end
  while (frame.data.size() < MIN_FRAME_BYTES) frame.data.push_back(8'h00);
  frame.put16(TAG_OFFSET, header.tag_word);
  frame.put16(HOP_OFFSET, header.hop);
  frame.put16(AREA_OFFSET, {header.cyclic, header.forwarded, 3'b000, 11'(area)});
  frame.put16(CYCLE_OFFSET, header.cycle);
  return frame;
endfunction
