function automatic bdc_node_model node(int unsigned index);
  bdc_node_model model;
  model = u_ring.get_node(index);
  return model;
endfunction

function automatic bdc_model_header_t header(bit cyclic = 1'b0, logic [15:0] cycle = '0);
  bdc_model_header_t value;
  value = '0;
  value.destination = 48'h0200_5E10_2030;
  value.source = 48'h0200_5E10_2031;
  value.ethertype = u_ring.ethertype;
  value.tag_word = 16'h0005;
  value.cyclic = cyclic;
  value.cycle = cyclic ? cycle : '0;
  return value;
endfunction

function automatic logic [31:0] address(int unsigned offset, logic [15:0] selector);
  return {16'(offset), selector};
endfunction

function automatic bdc_model_datagram read(bdc_cmd_e command, logic [31:0] where, int unsigned bytes);
  bdc_model_datagram datagram;
  datagram = new(command, where, bytes);
  return datagram;
endfunction

function automatic bdc_model_datagram write(bdc_cmd_e command, logic [31:0] where, bytes_t data, int unsigned in_len = 0);
  bdc_model_datagram datagram;
  datagram = new(command, where, in_len);
  datagram.out_data = data;
  return datagram;
endfunction

function automatic bytes_t bytes_of(longint value, int unsigned count);
  bytes_t result;
  for (int unsigned i = 0; i < count; i++) result.push_back(8'(value >> (8 * i)));
  return result;
endfunction

function automatic longint value_of(bytes_t data);
  longint value;
  value = 0;
  for (int i = data.size() - 1; i >= 0; i--) value = (value << 8) | longint'(data[i]);
  return value;
endfunction

function automatic real ring_timeout();
  return 20000.0 + 2000.0 * u_ring.node_count;
endfunction

// sets the copy bit of the tag word, 1 for an S copy
function automatic void set_copy(bdc_model_frame frame, bit copy);
  frame.put16(TAG_OFFSET, {frame.tag_word()[15], copy, frame.tag_word()[13:0]});
endfunction

// sends on one port and waits for the frame on another; null when none came;
// a frame sent on S is an S copy unless forwarded is set
task automatic exchange(int send_port, int receive_port, bdc_model_frame frame, output bdc_model_frame returned,
                        output real sent_at, input bit forwarded = 1'b0);
  u_main.flush();
  set_copy(frame, send_port == 1 && !forwarded);
  u_main.send(send_port, frame, sent_at);
  u_main.receive(receive_port, ring_timeout(), returned);
endtask

// a frame that must come back on receive_port with hop count hops
task automatic round_trip(string what, int send_port, int receive_port, bdc_model_datagram datagrams[$], int hops,
                          output bdc_model_frame returned, input bdc_model_header_t head = header(),
                          input bit forwarded = 1'b0);
  real sent_at;
  bdc_model_frame frame;
  frame = build_frame(head, datagrams);
  exchange(send_port, receive_port, frame, returned, sent_at, forwarded);
  check(returned != null, $sformatf("%s: no frame on port %0d", what, receive_port));
  if (returned == null) return;
  check(returned.fcs_ok, $sformatf("%s: bad FCS", what));
  check(returned.hop() == 16'(hops), $sformatf("%s: hop count %0d, expected %0d", what, returned.hop(), hops));
endtask

function automatic void check_wkc(string what, bdc_model_frame frame, int unsigned k, int unsigned expected);
  if (frame == null) return;
  check(frame.wkc(k) == 16'(expected), $sformatf("%s: datagram %0d wkc %0d, expected %0d", what, k, frame.wkc(k),
                                                 expected));
endfunction

function automatic void check_input(string what, bdc_model_frame frame, int unsigned k, bytes_t expected);
  bytes_t actual;
  if (frame == null) return;
  actual = frame.input_data(k);
  check(actual == expected, $sformatf("%s: datagram %0d input %p, expected %p", what, k, actual, expected));
endfunction

// gives node j the configured address AddressBase + j by position
task automatic assign_addresses();
  for (int unsigned first = 1; first <= u_ring.node_count; first += 64) begin
    bdc_model_datagram datagrams[$];
    bdc_model_frame returned;
    for (int unsigned j = first; j <= u_ring.node_count && j < first + 64; j++)
      datagrams.push_back(write(CMD_POS_WR, address(NODE_CONFIGURED_ADDRESS, 16'(j - 1)), bytes_of(64'(AddressBase) + 64'(j), 2)));
    round_trip("assign addresses", 0, 1, datagrams, u_ring.node_count, returned);
    foreach (datagrams[k]) check_wkc("assign addresses", returned, k, 1);
  end
  for (int unsigned j = 1; j <= u_ring.node_count; j++)
    check(node(j).configured_address() == AddressBase + 16'(j), $sformatf("node %0d configured address", j));
endtask

task automatic settle_ring();
  #(ring_timeout());
  u_main.flush();
endtask
