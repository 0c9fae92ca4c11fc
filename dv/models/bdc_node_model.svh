class bdc_node_model;

  int unsigned          index;
  real                  forward_ns;
  real                  return_ns;
  logic [15:0]          ethertype;
  bdc_node_clock        clock;
  bdc_cable_model       cable          [2];
  bdc_model_node_fault  fault;

  local byte unsigned   memory         [int unsigned];
  local logic [31:0]    receive_time   [2];
  local real            closed_since   [2];
  local bit             armed          [2];
  local logic [7:0]     bad_frames;
  local logic [7:0]     cut_frames;
  local logic [7:0]     busy_frames;
  local real            busy_until     [2];
  local real            transmit_until [2];
  local real            last_frame_at;
  local real            integral;
  local bit             have_sample;
  local real            last_sample_own;
  local bdc_node_update pending        [$];

  // for checks
  int unsigned          samples;
  real                  last_error;
  int unsigned          outputs_skipped;

  function new(int unsigned number, real forward, real return_time, logic [15:0] type_value, bdc_node_clock node_clock);
    index = number;
    forward_ns = forward;
    return_ns = return_time;
    ethertype = type_value;
    clock = node_clock;
    closed_since[0] = 1.0e300;
    closed_since[1] = 1.0e300;
    receive_time[0] = '0;
    receive_time[1] = '0;
    bad_frames = '0;
    cut_frames = '0;
    busy_frames = '0;
    busy_until[0] = -1.0;
    busy_until[1] = -1.0;
    transmit_until[0] = -1.0;
    transmit_until[1] = -1.0;
    last_frame_at = $realtime;
  endfunction

  // register bytes as stored

  function byte unsigned peek(int unsigned offset);
    return memory.exists(offset) ? memory[offset] : 8'h00;
  endfunction

  function longint peek_field(int unsigned offset, int unsigned bytes);
    longint value;
    value = 0;
    for (int i = int'(bytes) - 1; i >= 0; i--) value = (value << 8) | longint'(peek(offset + i));
    return value;
  endfunction

  // backdoor write of a writable register, as a frame's write would do it
  function void poke(int unsigned offset, byte unsigned value, real at = 0.0);
    if (offset == NODE_PORT_CONTROL) begin
      for (int port = 0; port < 2; port++) if (value[port]) armed[port] = cable[port].up_at(at) && !port_open(port, at);
      return;
    end
    if (!writable(offset)) return;
    memory[offset] = value;
  endfunction

  function void poke_field(int unsigned offset, longint value, int unsigned bytes, real at = 0.0);
    for (int unsigned i = 0; i < bytes; i++) poke(offset + i, 8'(value >> (8 * i)), at);
  endfunction

  local static function bit writable(int unsigned offset);
    return (offset >= NODE_CONFIGURED_ADDRESS && offset < NODE_CONFIGURED_ADDRESS + 2)
        || (offset >= NODE_OPENING_TIME && offset < NODE_OPENING_TIME + 8)
        || (offset >= NODE_OUTPUT_CYCLE && offset < NODE_OUTPUT_CYCLE + 3)
        || (offset >= NODE_OFFSET && offset < NODE_OFFSET + 8)
        || (offset >= NODE_DELAY && offset < NODE_DELAY + 4)
        || offset == NODE_DC_CONTROL
        || (offset >= NODE_MAPPING_WINDOW && offset < NODE_MAPPING_WINDOW + NODE_WINDOWS * NODE_WINDOW_BYTES
            && (offset - NODE_MAPPING_WINDOW) % NODE_WINDOW_BYTES < 9)
        || (offset >= NODE_PROCESS_DATA && offset < NODE_PROCESS_DATA + NODE_PROCESS_DATA_BYTES);
  endfunction

  function logic [15:0] configured_address();
    return 16'(peek_field(NODE_CONFIGURED_ADDRESS, 2));
  endfunction

  function longint time_offset();
    return peek_field(NODE_OFFSET, 8);
  endfunction

  // path delay in ns
  function real delay_ns();
    return real'(peek_field(NODE_DELAY, 4)) / 256.0;
  endfunction

  function bit hold();
    byte unsigned control;
    control = peek(NODE_DC_CONTROL);
    return control[0];
  endfunction

  function logic [31:0] latched(int port);
    return receive_time[port];
  endfunction

  function logic [23:0] error_counters();
    return {busy_frames, cut_frames, bad_frames};
  endfunction

  // time

  function real local_time(real at);
    return clock.local_at(at);
  endfunction

  // local time as the node's 8 ns timestamp clock sees it
  function longint local_stamp(real at);
    return 8 * longint'($floor(clock.local_at(at) / 8.0));
  endfunction

  function real system_time(real at);
    return clock.local_at(at) + real'(time_offset());
  endfunction

  // ports

  function bit port_open(int port, real at);
    return at < closed_since[port];
  endfunction

  function bit port_armed(int port);
    return armed[port];
  endfunction

  // opens an armed port for a frame whose sfd reaches the node at the given time
  function void check_opening(real at);
    for (int port = 0; port < 2; port++) begin
      if (armed[port] && !cable[port].up_at(at)) armed[port] = 1'b0;
      if (armed[port] && real'(local_stamp(at) + time_offset()) >= real'(peek_field(NODE_OPENING_TIME, 8))) begin
        armed[port] = 1'b0;
        closed_since[port] = 1.0e300;
      end
    end
  endfunction

  function bit port_usable(int port, real at);
    return cable[port].up_at(at) && port_open(port, at);
  endfunction

  function void close_port(int port, real at);
    if (closed_since[port] > at) closed_since[port] = at;
    armed[port] = 1'b0;
  endfunction

  // isolation

  function void note_frame(real at);
    if (at > last_frame_at) last_frame_at = at;
  endfunction

  function real last_frame();
    return last_frame_at;
  endfunction

  // The isolation timer runs in true time. An oscillator within 100 ppm
  // moves its end by at most 210 ns, which no test comes near.
  function bit isolated(real at);
    return at - last_frame_at >= NODE_ISOLATION_NS;
  endfunction

  // a port that gains link opens at once only on an isolated node
  function void gain_link(int port, real at);
    if (isolated(at)) closed_since[port] = 1.0e300;
  endfunction

  local function logic [7:0] port_status(real at);
    logic [7:0] status;
    for (int port = 0; port < 2; port++) begin
      status[4*port] = cable[port].up_at(at);
      status[4*port+1] = port_open(port, at);
      status[4*port+2] = !port_usable(port, at);
      status[4*port+3] = armed[port];
    end
    return status;
  endfunction

  local function byte unsigned read_register(int unsigned offset, real at, longint stamp);
    logic [63:0] value;
    int unsigned base;
    if (offset < NODE_TYPE + 2) begin
      value = 64'(NODE_TYPE_VALUE);
      base = NODE_TYPE;
    end else if (offset >= NODE_ETHERTYPE && offset < NODE_ETHERTYPE + 2) begin
      value = 64'(ethertype);
      base = NODE_ETHERTYPE;
    end else if (offset >= NODE_PORT_STATUS && offset < NODE_PORT_STATUS + 2) begin
      value = 64'(port_status(at));
      base = NODE_PORT_STATUS;
    end else if (offset >= NODE_PORT_CONTROL && offset < NODE_PORT_CONTROL + 2) begin
      value = {62'd0, armed[1], armed[0]};
      base = NODE_PORT_CONTROL;
    end else if (offset >= NODE_ERROR_COUNTERS && offset < NODE_ERROR_COUNTERS + 4) begin
      value = 64'(error_counters());
      base = NODE_ERROR_COUNTERS;
    end else if (offset >= NODE_RECEIVE_TIME_0 && offset < NODE_RECEIVE_TIME_0 + 8) begin
      value = {receive_time[1], receive_time[0]};
      base = NODE_RECEIVE_TIME_0;
    end else if (offset >= NODE_FORWARD_TIME && offset < NODE_FORWARD_TIME + 8) begin
      value = {$rtoi(return_ns * 256.0 + 0.5), $rtoi(forward_ns * 256.0 + 0.5)};
      base = NODE_FORWARD_TIME;
    end else if (offset >= NODE_SYSTEM_TIME && offset < NODE_SYSTEM_TIME + 8) begin
      value = stamp + time_offset();
      base = NODE_SYSTEM_TIME;
    end else begin
      return writable(offset) ? peek(offset) : 8'h00;
    end
    return value[8*(offset-base)+:8];
  endfunction

  // logical address to register offset, or -1
  local function int map_logical(logic [31:0] address, bit write);
    for (int unsigned w = 0; w < NODE_WINDOWS; w++) begin
      int unsigned base;
      logic [31:0] start;
      logic [31:0] length;
      logic [15:0] physical;
      byte unsigned enables;
      base = NODE_MAPPING_WINDOW + w * NODE_WINDOW_BYTES;
      start = 32'(peek_field(base, 4));
      length = 32'(peek_field(base + 4, 2));
      physical = 16'(peek_field(base + 6, 2));
      enables = peek(base + 8);
      if ((write ? enables[1] : enables[0]) && address - start < length) return int'({16'h0000, physical + (address[15:0] - start[15:0])});
    end
    return -1;
  endfunction

  // pending updates

  local function void insert(bdc_node_update update);
    int position;
    position = pending.size();
    while (position > 0 && pending[position-1].commit_time > update.commit_time) position--;
    pending.insert(position, update);
  endfunction

  // applies every update due by the given time
  function void settle(real at);
    while (pending.size() > 0 && pending[0].commit_time <= at) apply(pending.pop_front());
  endfunction

  local function void apply(bdc_node_update update);
    bdc_model_frame frame;
    frame = update.frame;
    if (frame.cut_visit >= 0 && update.visit >= frame.cut_visit) begin
      if (update.visit == frame.cut_visit) begin
        if (cut_frames != 8'hFF) cut_frames++;
      end else if (bad_frames != 8'hFF) begin
        bad_frames++;
      end
      return;
    end

    if (update.latch_valid) receive_time[update.latch_port] = update.latch_value;

    if (update.write_offset.size() > 0) begin
      logic [31:0] output_cycle;
      logic [15:0] distance;
      output_cycle = 32'(peek_field(NODE_OUTPUT_CYCLE, 4));
      distance = update.cycle - output_cycle[15:0];
      if (update.cyclic && output_cycle[16] && distance[15]) begin
        outputs_skipped++;
      end else begin
        foreach (update.write_offset[i]) poke(update.write_offset[i], update.write_value[i], update.commit_time);
        if (update.cyclic) poke_field(NODE_OUTPUT_CYCLE, {47'd0, 1'b1, update.cycle}, 3);
      end
    end

    if (update.sample_valid) take_sample(update);
  endfunction

  local function void take_sample(bdc_node_update update);
    real interval;
    real rate;
    last_error = update.sample_error;
    samples++;
    if (have_sample) begin
      interval = update.sample_own - last_sample_own;
      if (interval > 0.0 && interval < 1.0e8) begin
        integral = integral - NODE_LOOP_INTEGRAL * update.sample_error / interval;
        if (integral > NODE_RATE_LIMIT) integral = NODE_RATE_LIMIT;
        if (integral < -NODE_RATE_LIMIT) integral = -NODE_RATE_LIMIT;
        rate = integral - NODE_LOOP_PROPORTIONAL * update.sample_error / interval;
        if (rate > NODE_RATE_LIMIT) rate = NODE_RATE_LIMIT;
        if (rate < -NODE_RATE_LIMIT) rate = -NODE_RATE_LIMIT;
        clock.set_correction(rate, update.commit_time);
      end
    end
    last_sample_own = update.sample_own;
    have_sample = 1'b1;
  endfunction

  // a frame leaving through a port whose transmitter is still busy is discarded
  function bit claim_transmitter(int port, real start, int unsigned wire_bytes);
    if (start < transmit_until[port]) begin
      if (busy_frames != 8'hFF) busy_frames++;
      return 1'b0;
    end
    transmit_until[port] = start + GMII_PERIOD * wire_bytes;
    return 1'b1;
  endfunction

  // frame visit

  // a frame arrived with its sfd at port at the given time; processing is
  // set when one of its legs through the node is processed, and that leg
  // begins at processing_at; returns zero when the node discards the frame
  function bit visit(bdc_model_frame frame, int port, real arrival, bit processing, real processing_at,
                     int visit_index);
    bdc_node_update update;
    bit fieldbus;
    int path;
    longint stamp;
    int unsigned area_end;
    int unsigned offset;
    logic [15:0] hop_in;
    bdc_node_fault_e action;

    settle(arrival);
    // each direction has its own processing logic, chosen by the copy bit
    if (processing) begin
      path = int'(frame.tag_word()[14]);
      if (processing_at < busy_until[path]) begin
        if (busy_frames != 8'hFF) busy_frames++;
        return 1'b0;
      end
      busy_until[path] = processing_at + GMII_PERIOD * frame.wire_bytes();
    end
    if (frame.cut_visit >= 0 && visit_index >= frame.cut_visit) begin
      if (visit_index == frame.cut_visit) begin
        if (cut_frames != 8'hFF) cut_frames++;
      end else if (bad_frames != 8'hFF) begin
        bad_frames++;
      end
      return 1'b1;
    end
    if (frame.damaged) begin
      if (bad_frames != 8'hFF) bad_frames++;
      return 1'b1;
    end
    fieldbus = frame.data.size() > DG_AREA_OFFSET && {frame.data[12], frame.data[13]} == ethertype;
    if (!fieldbus) return 1'b1;

    update = new();
    update.frame = frame;
    update.visit = visit_index;
    update.commit_time = arrival + GMII_PERIOD * frame.wire_bytes();
    update.cyclic = frame.cyclic();
    update.cycle = frame.cycle();

    // latch at the port of physical arrival, on either path
    if (frame.data[DG_AREA_OFFSET] == CMD_LATCH) begin
      update.latch_valid = 1'b1;
      update.latch_port = port;
      update.latch_value = 32'(local_stamp(arrival));
    end

    action = NODE_FAULT_NONE;
    if (processing && fault != null) action = fault.act(frame, index, processing_at);
    if (!processing || action == NODE_FAULT_PASS) begin
      insert(update);
      return 1'b1;
    end

    stamp = local_stamp(processing_at);
    hop_in = frame.hop();
    frame.put16(HOP_OFFSET, hop_in + 16'd1);
    area_end = DG_AREA_OFFSET + frame.area_length();
    offset = DG_AREA_OFFSET;
    while (offset + DG_HEADER_BYTES + WKC_BYTES <= area_end && area_end <= frame.data.size()) begin
      int unsigned out_len;
      int unsigned in_len;
      int unsigned wkc_offset;
      logic [15:0] added;
      out_len = bdc_model_frame::field_length(frame.get16(offset + 6));
      in_len = bdc_model_frame::field_length(frame.get16(offset + 8));
      wkc_offset = offset + DG_HEADER_BYTES + out_len + in_len;
      if (wkc_offset + WKC_BYTES > area_end) break;
      added = datagram(frame, update, offset, out_len, in_len, frame.get16(wkc_offset), hop_in, processing_at, stamp);
      if (action != NODE_FAULT_NO_WKC) frame.put16(wkc_offset, frame.get16(wkc_offset) + added);
      if ((frame.data[offset+1] & MORE_FOLLOWS) == 0) break;
      offset = wkc_offset + WKC_BYTES;
    end

    insert(update);
    return 1'b1;
  endfunction

  // one datagram at offset; returns what it adds to the wkc
  local function logic [15:0] datagram(bdc_model_frame frame, bdc_node_update update, int unsigned offset,
                                       int unsigned out_len, int unsigned in_len, logic [15:0] wkc_in,
                                       logic [15:0] hop_in, real at, longint stamp);
    byte unsigned command;
    logic [31:0] address;
    int unsigned out_offset;
    int unsigned in_offset;
    int unsigned base;
    bit matched;
    bit reads;
    bit writes;
    bit logical;
    bit read_hit;
    bit write_hit;
    command = frame.data[offset];
    address = frame.get32(offset + 2);
    out_offset = offset + DG_HEADER_BYTES;
    in_offset = out_offset + out_len;
    base = int'(address[31:16]);

    case (command)
      CMD_POS_RD, CMD_POS_WR, CMD_POS_RW: matched = address[15:0] == hop_in;
      CMD_CFG_RD, CMD_CFG_WR, CMD_CFG_RW: matched = address[15:0] == configured_address();
      CMD_BC_RD, CMD_BC_WR, CMD_BC_RW, CMD_LOG_RD, CMD_LOG_WR, CMD_LOG_RW, CMD_LATCH: matched = 1'b1;
      CMD_REF_TIME: return reference_time(frame, update, address[15:0], out_offset, out_len, wkc_in, stamp);
      default: matched = 1'b0;
    endcase
    if (!matched) return 16'd0;
    if (command == CMD_LATCH) return 16'd1;

    reads = command inside {CMD_POS_RD, CMD_POS_RW, CMD_CFG_RD, CMD_CFG_RW, CMD_BC_RD, CMD_BC_RW, CMD_LOG_RD,
                            CMD_LOG_RW};
    writes = command inside {CMD_POS_WR, CMD_POS_RW, CMD_CFG_WR, CMD_CFG_RW, CMD_BC_WR, CMD_BC_RW, CMD_LOG_WR,
                             CMD_LOG_RW};
    logical = command inside {CMD_LOG_RD, CMD_LOG_WR, CMD_LOG_RW};
    read_hit = 1'b0;
    write_hit = 1'b0;

    if (reads) begin
      for (int unsigned i = 0; i < in_len; i++) begin
        int target;
        target = logical ? map_logical(address + i, 1'b0) : int'((base + i) & 'hFFFF);
        if (target >= 0) begin
          byte unsigned value;
          value = read_register(target, at, stamp);
          if (command == CMD_BC_RD || command == CMD_BC_RW) frame.data[in_offset+i] |= value;
          else frame.data[in_offset+i] = value;
          read_hit = 1'b1;
        end
      end
      if (!logical && in_len == 0 && !(command inside {CMD_POS_RW, CMD_CFG_RW, CMD_BC_RW})) read_hit = 1'b1;
    end

    if (writes) begin
      for (int unsigned i = 0; i < out_len; i++) begin
        int target;
        target = logical ? map_logical(address + i, 1'b1) : int'((base + i) & 'hFFFF);
        if (target >= 0) begin
          update.write_offset.push_back(target);
          update.write_value.push_back(frame.data[out_offset+i]);
          write_hit = 1'b1;
        end
      end
      if (!logical && out_len == 0 && !(command inside {CMD_POS_RW, CMD_CFG_RW, CMD_BC_RW})) write_hit = 1'b1;
    end

    return 16'(read_hit) + (write_hit ? (reads ? 16'd2 : 16'd1) : 16'd0);
  endfunction

  local function logic [15:0] reference_time(bdc_model_frame frame, bdc_node_update update, logic [15:0] source,
                                             int unsigned out_offset, int unsigned out_len, logic [15:0] wkc_in,
                                             longint stamp);
    longint own;
    longint source_time;
    if (out_len < 8) return 16'd0;
    own = stamp + time_offset();
    if (source != REF_TIME_MAIN && source == configured_address()) begin
      longint value;
      value = own - longint'($rtoi(delay_ns() + 0.5));
      for (int i = 0; i < 8; i++) frame.data[out_offset+i] = 8'(value >> (8 * i));
      return 16'd1;
    end
    if (source != REF_TIME_MAIN && wkc_in == 0) return 16'd0;
    if (hold()) return 16'd0;
    source_time = 0;
    for (int i = 7; i >= 0; i--) source_time = (source_time << 8) | longint'(frame.data[out_offset+i]);
    // the loop takes its sample interval in local time, so that an OFFSET
    // write between two samples does not enter it
    update.sample_valid = 1'b1;
    update.sample_own = real'(stamp);
    update.sample_error = real'(own - source_time) - delay_ns();
    return 16'd1;
  endfunction

endclass
