module bdc_ring_model #(
    parameter int unsigned RING = 0
) (
    input logic tx_clk,

    // index 0 is port P (block port 2r), index 1 is port S (2r+1)
    output logic [1:0]      rx_clk,
    output logic [1:0][7:0] rxd,
    output logic [1:0]      rx_dv,
    output logic [1:0]      rx_er,
    input  logic [1:0][7:0] txd,
    input  logic [1:0]      tx_en,
    input  logic [1:0]      tx_er,
    output logic [1:0]      link_up
);

  import bdc_pkg::*;
  import bdc_model_pkg::*;

  bdc_gmii_phy_model #(
      .PORT(2 * RING)
  ) u_phy_p (
      .rx_clk (rx_clk[0]),
      .rxd    (rxd[0]),
      .rx_dv  (rx_dv[0]),
      .rx_er  (rx_er[0]),
      .tx_clk (tx_clk),
      .txd    (txd[0]),
      .tx_en  (tx_en[0]),
      .tx_er  (tx_er[0]),
      .link_up(link_up[0])
  );

  bdc_gmii_phy_model #(
      .PORT(2 * RING + 1)
  ) u_phy_s (
      .rx_clk (rx_clk[1]),
      .rxd    (rxd[1]),
      .rx_dv  (rx_dv[1]),
      .rx_er  (rx_er[1]),
      .tx_clk (tx_clk),
      .txd    (txd[1]),
      .tx_en  (tx_en[1]),
      .tx_er  (tx_er[1]),
      .link_up(link_up[1])
  );

  // node j is nodes[j] for j from 1 to node_count; segment s joins node s
  // port 1 to node s+1 port 0, with node 0 standing for P and node N+1 for S
  bdc_node_model  nodes          [$];
  bdc_cable_model cables         [$];
  int unsigned    node_count;
  int unsigned    reference_node = 1;
  logic [15:0]    ethertype = 16'h88B5;
  bit             configured;
  bdc_model_return_hook return_hook;

  // statistics
  int unsigned    frames_carried;
  int unsigned    frames_returned;
  int unsigned    frames_lost;
  int unsigned    frames_dropped;
  int unsigned    node_visits;

  // settings applied by configure
  real            max_ppm = 100.0;
  real            wander_ppm_per_s = 0.1;
  real            jitter_ns = 2.0;
  real            min_cable_ns = 5.0;
  real            max_cable_ns = 500.0;
  real            min_forward_ns = 300.0;
  real            max_forward_ns = 700.0;
  real            min_return_ns = 80.0;
  real            max_return_ns = 160.0;
  real            min_local_start = 0.0;
  real            max_local_start = 17179869184.0;

  // builds a ring of the given length with parameters drawn from the seed
  function automatic void configure(int unsigned count, int unsigned seed);
    bdc_model_random random;
    random = new(seed, 500 + RING);
    nodes.delete();
    cables.delete();
    node_count = count;
    for (int unsigned s = 0; s <= count; s++) begin
      bdc_cable_model cable;
      cable = new(random.between(min_cable_ns, max_cable_ns), jitter_ns, seed, 1024 * RING + s);
      cables.push_back(cable);
    end
    nodes.push_back(null);
    for (int unsigned j = 1; j <= count; j++) begin
      bdc_model_random node_random;
      bdc_node_clock clock;
      bdc_node_model node;
      node_random = new(seed, 10000 * (RING + 1) + j);
      clock = new(random.between(min_local_start, max_local_start), random.between(-max_ppm, max_ppm),
                  wander_ppm_per_s, max_ppm, node_random);
      node = new(j, random.between(min_forward_ns, max_forward_ns), random.between(min_return_ns, max_return_ns),
                 ethertype, clock);
      node.cable[0] = cables[j-1];
      node.cable[1] = cables[j];
      nodes.push_back(node);
    end
    configured = 1'b1;
    u_phy_p.set_link(1'b1);
    u_phy_s.set_link(1'b1);
  endfunction

  function automatic void set_cable(int unsigned segment, real delay, real jitter);
    cables[segment].delay_ns = delay;
    cables[segment].jitter_ns = jitter;
  endfunction

  function automatic void set_node_timing(int unsigned index, real forward, real return_time);
    nodes[index].forward_ns = forward;
    nodes[index].return_ns = return_time;
  endfunction

  // local_start is the node's local time at time zero
  function automatic void set_node_clock(int unsigned index, real local_start, real ppm, real wander);
    bdc_model_random random;
    bdc_node_clock clock;
    random = new(index, 20000 + RING);
    clock = new(local_start, ppm, wander, max_ppm > ppm ? max_ppm : ppm, random);
    nodes[index].clock = clock;
  endfunction

  // breaks and healing

  function automatic void break_segment(int unsigned segment);
    cables[segment].lose($realtime);
    if (segment > 0) nodes[segment].close_port(1, $realtime);
    if (segment < node_count) nodes[segment+1].close_port(0, $realtime);
    if (segment == 0) u_phy_p.set_link(1'b0);
    if (segment == node_count) u_phy_s.set_link(1'b0);
  endfunction

  // the node ports stay closed until opened, except on an isolated node
  function automatic void heal_segment(int unsigned segment);
    cables[segment].restore($realtime);
    if (segment > 0) nodes[segment].gain_link(1, $realtime);
    if (segment < node_count) nodes[segment+1].gain_link(0, $realtime);
    if (segment == 0) u_phy_p.set_link(1'b1);
    if (segment == node_count) u_phy_s.set_link(1'b1);
  endfunction

  // timed opening through the backdoor, open_at in the node's system time
  function automatic void open_port(int unsigned index, int port, longint open_at);
    nodes[index].poke_field(NODE_OPENING_TIME, open_at, 8, $realtime);
    nodes[index].poke(NODE_PORT_CONTROL, 8'(1 << port), $realtime);
  endfunction

  // the next frames to enter a cable from the given instant are lost whole
  function automatic void drop_on_cable(int unsigned segment, int unsigned frames, real from);
    cables[segment].drop_frames = frames;
    cables[segment].drop_from = from;
  endfunction

  function automatic void set_node_fault(bdc_model_node_fault fault);
    for (int unsigned j = 1; j <= node_count; j++) nodes[j].fault = fault;
  endfunction

  function automatic bit segment_up(int unsigned segment);
    return cables[segment].is_up();
  endfunction

  // state for checks, true values at the current time

  function automatic bdc_node_model get_node(int unsigned index);
    nodes[index].settle($realtime);
    return nodes[index];
  endfunction

  function automatic real segment_delay(int unsigned segment);
    return cables[segment].delay_ns;
  endfunction

  function automatic real local_time(int unsigned index);
    nodes[index].settle($realtime);
    return nodes[index].local_time($realtime);
  endfunction

  // system time of a node less that of the reference node, in ns
  function automatic real time_error(int unsigned index);
    bdc_node_model other;
    bdc_node_model reference;
    other = get_node(index);
    reference = get_node(reference_node);
    return (other.local_time($realtime) - reference.local_time($realtime)) + real'(other.time_offset() - reference.time_offset());
  endfunction

  // system time of a node in whole ns, for comparison with the block
  function automatic longint system_time(int unsigned index);
    bdc_node_model other;
    other = get_node(index);
    return longint'($floor(other.local_time($realtime))) + other.time_offset();
  endfunction

  // carriage

  initial begin
    fork
      forever begin
        bdc_model_frame frame;
        u_phy_p.get_captured(frame);
        if (configured) start_carry(frame, 0);
      end
      forever begin
        bdc_model_frame frame;
        u_phy_s.get_captured(frame);
        if (configured) start_carry(frame, 1);
      end
    join_none
  end

  function automatic void start_carry(bdc_model_frame frame, int port);
    frames_carried++;
    fork
      carry(frame, port);
    join_none
  endfunction

  // one frame from a block port through the nodes to a block port
  task automatic carry(bdc_model_frame frame, int from_port);
    int unsigned segment;
    bit toward_s;
    real send_at;
    int visit_index;
    segment = from_port == 0 ? 0 : node_count;
    toward_s = from_port == 0;
    send_at = frame.sfd_time;
    visit_index = 0;

    forever begin
      real arrival;
      int unsigned index;
      int port;
      bdc_node_model current;
      bit processing;
      bit turned;
      real processing_at;
      real first_leg;
      bit copy;
      int out_port;
      real out_at;

      arrival = send_at + cables[segment].draw_delay();
      cables[segment].carry(frame, arrival, visit_index, $realtime);
      if (frame.cut_len == 0) begin
        frames_lost++;
        return;
      end
      if (toward_s ? segment == node_count : segment == 0) begin
        frame.arrival_visit = visit_index;
        if (return_hook != null && !return_hook.alter(frame, toward_s ? 1 : 0)) begin
          frames_lost++;
          return;
        end
        if (toward_s) u_phy_s.deliver(frame, arrival);
        else u_phy_p.deliver(frame, arrival);
        frames_returned++;
        return;
      end

      // the path through the node is fixed at its sfd; a frame is processed
      // on the leg that matches its copy bit, port 0 to 1 for a P copy
      index = toward_s ? segment + 1 : segment;
      port = toward_s ? 0 : 1;
      current = nodes[index];
      if (arrival > $realtime) #(arrival - $realtime);
      current.settle(arrival);
      current.note_frame(arrival);
      current.check_opening(arrival);
      turned = !current.port_usable(1 - port, arrival);
      out_port = turned ? port : 1 - port;
      first_leg = port == 0 ? current.forward_ns : current.return_ns;
      out_at = arrival + first_leg + (turned ? (port == 0 ? current.return_ns : current.forward_ns) : 0.0);
      copy = frame.tag_word()[14];
      processing = copy == port[0] || turned;
      processing_at = copy == port[0] ? arrival : arrival + first_leg;
      node_visits++;
      if (!current.port_usable(out_port, arrival) || !current.claim_transmitter(out_port, out_at, frame.wire_bytes())
          || !current.visit(frame, port, arrival, processing, processing_at, visit_index)) begin
        frames_dropped++;
        return;
      end
      visit_index++;
      segment = out_port == 1 ? index : index - 1;
      toward_s = out_port == 1;
      send_at = out_at;
    end
  endtask

endmodule
