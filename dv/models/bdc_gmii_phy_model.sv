module bdc_gmii_phy_model #(
    parameter int unsigned PORT = 0
) (
    // towards the block's receiver
    output logic       rx_clk,
    output logic [7:0] rxd,
    output logic       rx_dv,
    output logic       rx_er,

    // from the block's transmitter
    input logic       tx_clk,
    input logic [7:0] txd,
    input logic       tx_en,
    input logic       tx_er,

    output logic link_up
);

  import bdc_pkg::*;
  import bdc_model_pkg::*;

  // receive clock
  real                ppm = 0.0;
  real                wander_ppm_per_s = 0.0;
  real                ppm_limit = 100.0;
  real                phase_ns = 0.0;

  // receive stream shape: preamble bytes before the SFD (0 to 7) and the
  // least idle bytes between frames
  int unsigned        preamble_bytes = PREAMBLE_BYTES - 1;
  int unsigned        gap_bytes = IFG_BYTES;

  // checks on the block's transmit stream raise $error unless cleared
  bit                 strict = 1'b1;
  bit                 monitor_enable = 1'b1;

  // block frames for the ring, copies of them and of returns for tests
  bdc_model_frame_box captured = new();
  bdc_model_frame_box monitor = new();
  bdc_model_frame_box returned = new();
  event               captured_put;
  event               monitor_put;
  event               returned_put;

  // statistics
  int unsigned        frames_sent;
  int unsigned        frames_cut;
  int unsigned        late_starts;
  real                latest_lateness;
  int unsigned        frames_captured;
  int unsigned        violations;

  typedef struct {
    bdc_model_frame frame;
    real            sfd_at;
    int             header_bytes;
  } local_delivery_t;

  local_delivery_t    queue[$];
  bit                 link = 1'b1;
  int unsigned        seed = PORT;

  assign link_up = link;

  // settings

  function automatic void set_clock(real ppm_value, real wander, int unsigned seed_value);
    ppm = ppm_value;
    wander_ppm_per_s = wander;
    seed = seed_value;
  endfunction

  function automatic void set_link(bit up);
    link = up;
  endfunction

  // frame towards the block, sfd sampled on the first receive clock edge at
  // or after sfd_at; zero sends at once
  function automatic void deliver(bdc_model_frame frame, real sfd_at);
    local_delivery_t entry;
    int position;
    entry.frame = frame;
    entry.sfd_at = sfd_at;
    entry.header_bytes = preamble_bytes + 1;
    position = queue.size();
    while (position > 0 && queue[position-1].sfd_at > sfd_at) position--;
    queue.insert(position, entry);
  endfunction

  task automatic send(bdc_model_frame frame);
    deliver(frame, 0.0);
  endtask

  // the next frame of each box, in the order put
  task automatic get_captured(output bdc_model_frame frame);
    while (captured.size() == 0) @(captured_put);
    void'(captured.try_get(frame));
  endtask

  task automatic get_monitor(output bdc_model_frame frame);
    while (monitor.size() == 0) @(monitor_put);
    void'(monitor.try_get(frame));
  endtask

  task automatic get_returned(output bdc_model_frame frame);
    while (returned.size() == 0) @(returned_put);
    void'(returned.try_get(frame));
  endtask

  task automatic wait_idle();
    while (queue.size() > 0 || rx_dv) @(posedge rx_clk);
  endtask

  // receive clock with slow frequency wander, edges placed on the ideal
  // time so that rounding to the time precision never accumulates
  initial begin
    bdc_model_random random;
    real next_edge;
    real slope;
    real step_end;
    rx_clk = 1'b0;
    #0;
    random = new(seed, 77);
    next_edge = phase_ns;
    slope = 0.0;
    step_end = 0.0;
    forever begin
      real half;
      if (next_edge >= step_end) begin
        slope = random.between(-wander_ppm_per_s, wander_ppm_per_s) * 1.0e-9;
        if (ppm > ppm_limit && slope > 0.0) slope = -slope;
        if (ppm < -ppm_limit && slope < 0.0) slope = -slope;
        step_end = step_end + 1.0e6;
      end
      half = 0.5 * GMII_PERIOD / (1.0 + 1.0e-6 * ppm);
      ppm = ppm + slope * half;
      next_edge = next_edge + half;
      if (next_edge > $realtime) #(next_edge - $realtime);
      rx_clk = !rx_clk;
    end
  end

  // receive stream
  initial begin
    int idle;
    rxd = '0;
    rx_dv = 1'b0;
    rx_er = 1'b0;
    idle = IFG_BYTES;
    forever begin
      real period;
      @(posedge rx_clk);
      period = GMII_PERIOD / (1.0 + 1.0e-6 * ppm);
      if (queue.size() > 0 && idle >= gap_bytes && $realtime + queue[0].header_bytes * period >= queue[0].sfd_at - 0.001)
      begin
        // a frame due while the link is down is lost, not kept for later
        if (link) begin
          send_stream(queue.pop_front(), period);
          idle = 1;
        end else begin
          void'(queue.pop_front());
          frames_cut++;
          idle++;
        end
      end else begin
        idle++;
      end
    end
  end

  // drives one frame from the current edge on and idles on the edge after
  // it; a frame cut before the last segment ends with the complement of
  // the fcs of what was sent, as the node after the cut appends it
  task automatic send_stream(local_delivery_t entry, real period);
    bdc_model_frame frame;
    bytes_t stream;
    int er_index;
    real sfd_sample;
    logic [31:0] crc;
    int index;
    int header_bytes;
    bit cut;
    bit appended;
    frame = entry.frame;
    header_bytes = entry.header_bytes;
    sfd_sample = $realtime + header_bytes * period;
    if (entry.sfd_at > 0.0 && sfd_sample > entry.sfd_at + period) begin
      late_starts++;
      if (sfd_sample - entry.sfd_at > latest_lateness) latest_lateness = sfd_sample - entry.sfd_at;
    end

    gmii_encode(frame, stream, er_index);
    repeat (PREAMBLE_BYTES - header_bytes) void'(stream.pop_front());
    if (er_index >= 0) er_index -= PREAMBLE_BYTES - header_bytes;
    if (frame.damaged) begin
      logic [31:0] fcs;
      fcs = crc32(frame.data, frame.data.size());
      for (int i = 0; i < 4; i++) stream[stream.size()-4+i] = ~fcs[8*i+:8];
    end

    crc = 32'hFFFF_FFFF;
    cut = 1'b0;
    appended = 1'b0;
    index = 0;
    while (index < stream.size()) begin
      byte unsigned value;
      int body_index;
      if (index > 0) @(posedge rx_clk);
      body_index = index - header_bytes;
      if (!link) begin
        cut = 1'b1;
        break;
      end
      if (!appended && body_index >= 0 && frame.cut_len >= 0 && body_index >= frame.cut_len) begin
        cut = 1'b1;
        if (frame.cut_visit >= frame.arrival_visit) break;
        crc = ~crc;
        stream.delete();
        for (int i = 0; i < body_index + header_bytes; i++) stream.push_back(8'h00);
        for (int i = 0; i < 4; i++) stream.push_back(~crc[8*i+:8]);
        appended = 1'b1;
      end
      value = stream[index];
      if (body_index >= 0 && !appended) crc = crc32_step(crc, value);
      rxd <= value;
      rx_dv <= 1'b1;
      rx_er <= index == er_index;
      index++;
    end
    @(posedge rx_clk);
    rxd <= '0;
    rx_dv <= 1'b0;
    rx_er <= 1'b0;

    frames_sent++;
    if (cut) frames_cut++;
    if (monitor_enable) begin
      bdc_model_frame record;
      record = frame.copy();
      record.sfd_time = sfd_sample;
      record.port = PORT;
      // a frame that the link cut here, and no cable before, keeps what was sent
      record.cut_len = !cut ? -1 : frame.cut_len >= 0 ? frame.cut_len :
          index > header_bytes ? index - header_bytes : 0;
      returned.put(record);
      ->returned_put;
    end
  endtask

  // transmit stream of the block
  bdc_model_gmii_rx decoder = new(PORT);

  // transmit resets applied by the test, and the frames they cut
  realtime     tx_resets[$];
  int unsigned frames_cut_by_reset;
  bit          tx_active;
  realtime     tx_start;
  realtime     tx_last;

  function automatic void note_tx_reset(realtime at);
    tx_resets.push_back(at);
  endfunction

  // started and sent its last byte before a noted reset, and ended on the
  // first edge after it
  function automatic bit cut_by_reset(realtime finish);
    foreach (tx_resets[i])
      if (tx_start < tx_resets[i] && tx_last < tx_resets[i] && finish >= tx_resets[i]
          && finish - tx_resets[i] <= GMII_PERIOD)
        return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge tx_clk) begin
    bdc_model_frame frame;
    frame = decoder.step(tx_en, tx_er, txd, $realtime);
    if (frame != null) check_captured(frame, cut_by_reset($realtime));
    if (tx_en === 1'b1) begin
      if (!tx_active) tx_start <= $realtime;
      tx_last <= $realtime;
    end
    tx_active <= tx_en === 1'b1;
  end

  function automatic void check_captured(bdc_model_frame frame, bit cut);
    string problem;
    bit short_gap;
    short_gap = frame.gap_bytes >= 0 && frame.gap_bytes < IFG_BYTES;
    problem = "";
    if (frame.preamble_error) problem = "preamble or SFD";
    else if (short_gap) problem = $sformatf("gap of %0d bytes", frame.gap_bytes);
    else if (!frame.rx_error && !frame.fcs_ok) problem = "FCS";
    else if (!frame.rx_error && frame.wire_bytes() < MIN_FRAME_BYTES + FCS_BYTES) problem = "runt";
    else if (!frame.rx_error && frame.wire_bytes() > MAX_FRAME_BYTES + FCS_BYTES) problem = "oversize";

    // a cut can spoil the preamble, the FCS or the length, never the gap
    if (cut && problem != "" && !short_gap && problem != "oversize") begin
      frames_cut_by_reset++;
      problem = "";
    end

    if (problem != "") begin
      violations++;
      if (strict) $error("bdc_gmii_phy_model %0d: transmit frame at %0t fails %s", PORT, frame.sfd_time, problem);
    end
    frame.damaged = frame.preamble_error || frame.rx_error || !frame.fcs_ok;
    frames_captured++;
    if (monitor_enable) begin
      monitor.put(frame.copy());
      ->monitor_put;
    end
    captured.put(frame);
    ->captured_put;
  endfunction

endmodule
