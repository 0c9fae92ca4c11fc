// preamble, sfd, data and fcs as they go on the pins; er_index is the stream
// index that carries rx_er, or -1
function automatic void gmii_encode(bdc_model_frame frame, output bytes_t stream, output int er_index);
  bytes_t      body;
  logic [31:0] fcs;
  int          keep;
  stream.delete();
  er_index = -1;
  body = frame.data;

  case (frame.inject)
    INJECT_RUNT: while (body.size() > frame.inject_index) void'(body.pop_back());
    INJECT_OVERSIZE: while (body.size() < frame.inject_index) body.push_back(8'h00);
    default: ;
  endcase

  fcs = crc32(body, body.size());
  if (frame.inject == INJECT_BAD_FCS) fcs = fcs ^ 32'h0000_0001;
  for (int i = 0; i < 4; i++) body.push_back(fcs[8*i+:8]);

  keep = body.size();
  if (frame.inject == INJECT_TRUNCATE && frame.inject_index < keep) keep = frame.inject_index;

  repeat (PREAMBLE_BYTES - 1) stream.push_back(PREAMBLE_SYMBOL);
  stream.push_back(SFD_SYMBOL);
  for (int i = 0; i < keep; i++) stream.push_back(body[i]);
  if (frame.inject == INJECT_RX_ER) er_index = PREAMBLE_BYTES + frame.inject_index;
endfunction

// receive side of one gmii port, fed one clock edge at a time
class bdc_model_gmii_rx;

  local byte unsigned bytes[$];
  local bit           active;
  local bit           error_seen;
  local int           sfd_index;
  local realtime      sfd_time;
  local int           idle;
  local int           gap;
  int                 port;

  function new(int port_number);
    port = port_number;
    idle = -1;
  endfunction

  // returns the frame at the first idle edge after it, otherwise null
  function bdc_model_frame step(bit enable, bit error, byte unsigned value, realtime now);
    bdc_model_frame frame;
    if (enable) begin
      if (!active) begin
        active = 1'b1;
        bytes.delete();
        error_seen = 1'b0;
        sfd_index = -1;
        gap = idle;
      end
      if (error) error_seen = 1'b1;
      if (sfd_index < 0 && value == SFD_SYMBOL) begin
        sfd_index = bytes.size();
        sfd_time = now;
      end
      bytes.push_back(value);
      idle = 0;
      return null;
    end

    if (idle >= 0) idle++;
    if (!active) return null;
    active = 1'b0;

    frame = new();
    frame.port = port;
    frame.gap_bytes = gap;
    frame.rx_error = error_seen;
    frame.sfd_time = sfd_time;
    frame.preamble_length = sfd_index;
    frame.preamble_error = sfd_index != PREAMBLE_BYTES - 1;
    for (int i = 0; i < sfd_index; i++) if (bytes[i] != PREAMBLE_SYMBOL) frame.preamble_error = 1'b1;
    if (sfd_index < 0) return frame;

    for (int i = sfd_index + 1; i < bytes.size(); i++) frame.data.push_back(bytes[i]);
    if (frame.data.size() >= FCS_BYTES) begin
      logic [31:0] fcs;
      for (int i = 0; i < 4; i++) fcs[8*i+:8] = frame.data[frame.data.size()-FCS_BYTES+i];
      frame.fcs_ok = crc32(frame.data, frame.data.size() - FCS_BYTES) == fcs;
      repeat (FCS_BYTES) void'(frame.data.pop_back());
    end
    return frame;
  endfunction

endclass
