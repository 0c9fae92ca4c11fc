// The model counts in int from narrower fields, which widens on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module bdc_rx_buffer_tb;

  import bdc_pkg::*;

  `include "bdc_common_tb_random.svh"

  // A buffer of 8 KiB fills and wraps many times in a short run. The logic
  // does not depend on the size beyond the address width.
  localparam int unsigned BufferBytes = 8192;
  localparam int unsigned Words = BufferBytes / WORD_BYTES;
  localparam int unsigned AddressWidth = $clog2(Words);
  localparam int unsigned Watchdog = 2_000_000;
  localparam int unsigned HeaderWords = 2;
  localparam logic [15:0] OurEthertype = 16'h88B5;
  // receive and transmit reset windows: the timeout given to the buffer and
  // the margin that "Interface", Receive reset, adds to it
  localparam int unsigned TimeoutNs = 1000;
  localparam int unsigned WindowMarginNs = 4096;

  function automatic bdc_cfg_t test_cfg();
    bdc_cfg_t cfg;
    cfg = BDC_CFG_DEFAULT;
    cfg.rx_buffer_bytes = BufferBytes;
    return cfg;
  endfunction

  localparam bdc_cfg_t Cfg = test_cfg();

  // clock, reset, random streams

  logic          clk;
  logic          rst_n;
  longint        cycle_count;
  int            seed;
  int            errors;
  logic   [31:0] driver_state;
  logic   [31:0] main_state;
  logic   [31:0] forward_state;
  logic   [31:0] full_state;

  initial begin
    clk = 1'b0;
    forever #1.0415 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > Watchdog) begin
      $display("FAIL rx_buffer watchdog at cycle %0d", cycle_count);
      $fatal(1, "watchdog");
    end
  end

  function automatic int unsigned random_below(ref logic [31:0] state, input int unsigned limit);
    return (limit == 0) ? 0 : tb_random(state) % limit;
  endfunction

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle_count, message);
  endtask

  // device

  logic          [      PORT_W-1:0] port;
  logic                             mac_valid;
  logic                             mac_ready;
  bdc_mac_rx_t                      mac_word;
  logic                             main_valid;
  bdc_rx_desc_t                     main_head;
  logic                             main_pop;
  logic                             forward_valid;
  bdc_rx_desc_t                     forward_head;
  logic                             forward_pop;
  logic                             read_valid;
  logic                             read_ready;
  logic          [AddressWidth-1:0] read_address;
  logic                             read_data_valid;
  logic          [      WORD_W-1:0] read_data;
  logic                             full_valid;
  logic                             arrival_valid;
  bdc_arrival_t                     arrival;
  logic                             full_ready;
  bdc_wire_tag_t                    full_tag;
  logic                             event_valid;
  bdc_event_t                       event_record;
  logic                             error_valid;
  bdc_error_t                       error_record;
  logic                             foreign_drop;
  logic                             port_ready;
  logic                             tx_ready;
  logic                             port_enable;
  logic          [            31:0] now_ns;
  logic          [     EPOCH_W-1:0] epoch;
  logic                             reset_quiet;

  // The windows are judged in elapsed time, which a step of now_ns leaves
  // alone.
  logic          [            31:0] elapsed_ns;

  always @(posedge clk) begin
    now_ns <= now_ns + 32'd2;
    elapsed_ns <= elapsed_ns + 32'd2;
  end

  bdc_rx_buffer #(
      .Cfg(Cfg)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .port           (port),
      .ethertype      (OurEthertype),
      .port_ready     (port_ready),
      .tx_ready       (tx_ready),
      .port_enable    (port_enable),
      .now_low_ns     (now_ns),
      .epoch          (epoch),
      .timeout_ns     (TimeoutNs),
      .reset_quiet    (reset_quiet),
      .mac_valid      (mac_valid),
      .mac_ready      (mac_ready),
      .mac_word       (mac_word),
      .main_valid     (main_valid),
      .main_head      (main_head),
      .main_pop       (main_pop),
      .forward_valid  (forward_valid),
      .forward_head   (forward_head),
      .forward_pop    (forward_pop),
      .read_valid     (read_valid),
      .read_ready     (read_ready),
      .read_address   (read_address),
      .read_data_valid(read_data_valid),
      .read_data      (read_data),
      .full_valid     (full_valid),
      .full_ready     (full_ready),
      .full_tag       (full_tag),
      .arrival_valid  (arrival_valid),
      .arrival        (arrival),
      .event_valid    (event_valid),
      .event_record   (event_record),
      .error_valid    (error_valid),
      .error_record   (error_record),
      .foreign_drop   (foreign_drop)
  );

  // frames and the model of the buffer

  class rx_frame;
    int unsigned           id;
    byte unsigned          data           [];
    bdc_rx_status_t        status;
    logic           [31:0] sfd_count;
    bit                    forwarded;
    bit                    foreign;
    bit                    popped;
    bit                    forward_served;

    function int unsigned words();
      return (data.size() + 3) / 4;
    endfunction

    // stored size, with the two header words
    function int unsigned stored_words();
      return words() + HeaderWords;
    endfunction

    function bdc_wire_tag_t tag();
      return bdc_wire_tag_t'({data[15], data[14]});
    endfunction
  endclass

  rx_frame       expected_main    [$];
  rx_frame       expected_forward [$];
  rx_frame       stored           [$];
  // stored frames of the buffer's ring, in the order their arrival is reported
  rx_frame       expected_arrival [$];
  int unsigned   arrivals_seen;
  bdc_wire_tag_t expected_full    [$];
  int unsigned   frames_sent;
  int unsigned   frames_stored;
  int unsigned   frames_forwarded;
  int unsigned   frames_failed;
  int unsigned   frames_foreign;
  int unsigned   frames_full;
  int unsigned   frames_disabled;
  int unsigned   pulses_expected;
  int unsigned   pulses_seen;
  int unsigned   model_used;
  int unsigned   frees;
  bit            main_enable;
  bit            forward_enable;
  bit            consumers_stop;

  // space is freed in arrival order, once the main queue has passed a frame
  function automatic void free_in_order();
    while (stored.size() > 0 &&
           (stored[0].popped || (stored[0].forwarded && stored[0].forward_served))) begin
      model_used -= stored[0].stored_words();
      frees++;
      void'(stored.pop_front());
    end
  endfunction

  function automatic rx_frame make_frame(int unsigned kind, int unsigned long_frames);
    rx_frame f;
    int unsigned length;
    logic [15:0] area;
    f = new();
    f.id = frames_sent;
    if (random_below(driver_state, 100) < long_frames) begin
      length = 60 + random_below(driver_state, 1514 - 60 + 1);
    end else begin
      length = 60 + random_below(driver_state, 140);
    end
    f.data = new[length];
    foreach (f.data[i]) f.data[i] = byte'(tb_random(driver_state));
    f.foreign   = kind == 1;
    f.forwarded = random_below(driver_state, 3) == 0;
    if (f.foreign) begin
      f.data[12] = 8'h08;
      f.data[13] = 8'h00;
    end else begin
      f.data[12] = OurEthertype[15:8];
      f.data[13] = OurEthertype[7:0];
    end
    area = {f.data[19], f.data[18]};
    area[14] = f.forwarded;
    {f.data[19], f.data[18]} = area;
    f.status = '0;
    if (kind == 2) begin
      while (f.status == '0) f.status = bdc_rx_status_t'(tb_random(driver_state));
    end
    f.sfd_count = tb_random(driver_state);
    return f;
  endfunction

  function automatic bdc_error_code_e first_failure(bdc_rx_status_t status);
    if (status.overflow) return ERR_RX_OVERFLOW;
    if (status.rx_error) return ERR_RX_ERROR;
    if (status.truncated) return ERR_RX_TRUNCATED;
    if (status.oversize) return ERR_RX_OVERSIZE;
    if (status.runt) return ERR_RX_RUNT;
    return ERR_RX_FCS;
  endfunction

  // MAC side

  // drive at the falling edge, transfer at the rising edge, idle after it
  task automatic handshake_mac();
    #0.1;
    while (!mac_ready) begin
      @(negedge clk);
      #0.1;
    end
    @(negedge clk);
    mac_valid = 1'b0;
  endtask

  // a failed frame raises a truncated return event only outside a receive
  // reset window
  bit event_expected = 1'b1;

  task automatic send_frame(rx_frame f, int unsigned gap_limit);
    int unsigned     words;
    int unsigned     used_at_start;
    int unsigned     frees_at_start;
    bit              must_store;
    bit              must_drop;
    bit              stored_frame;
    bdc_error_code_e code;
    words = f.words();
    used_at_start = model_used;
    frees_at_start = frees;
    for (int unsigned w = 0; w < words; w++) begin
      repeat (random_below(driver_state, gap_limit + 1)) @(negedge clk);
      mac_valid = 1'b1;
      mac_word  = '0;
      for (int unsigned b = 0; b < 4; b++) begin
        if (4 * w + b < f.data.size()) mac_word.word.data[8*b+:8] = f.data[4*w+b];
      end
      mac_word.word.bytes = (w == words - 1) ? 3'(f.data.size() - 4 * w) : 3'd4;
      mac_word.word.sof   = w == 0;
      mac_word.word.eof   = w == words - 1;
      mac_word.sfd_count  = f.sfd_count;
      if (w == words - 1) mac_word.status = f.status;
      handshake_mac();
    end
    frames_sent++;

    // pulses of the frame come two cycles after its end word
    @(negedge clk);

    // head fetches lag the model by a few cycles per frame freed
    must_store = used_at_start + f.stored_words() + 64 <= Words;
    must_drop = frees == frees_at_start && used_at_start + f.stored_words() > Words;
    stored_frame = 1'b0;
    code = first_failure(f.status);
    if (!port_enable) begin
      // a disabled port drops every frame, and only the MAC's checks are logged
      frames_disabled++;
      if (f.status != '0) begin
        pulses_expected += 1;
        if (!error_valid || error_record.code != code || error_record.port != port ||
            error_record.ring != port[1] || error_record.tag != 0) begin
          fail($sformatf("frame %0d of a disabled port: no error record %s", f.id, code.name()));
        end
        if (event_valid || foreign_drop) begin
          fail($sformatf("frame %0d of a disabled port: event or foreign drop", f.id));
        end
      end else if (error_valid || event_valid || foreign_drop) begin
        fail($sformatf("frame %0d of a disabled port: pulse for a clean frame", f.id));
      end
    end else if (f.status != '0) begin
      frames_failed++;
      pulses_expected += event_expected ? 2 : 1;
      if (!error_valid || error_record.code != code || error_record.port != port ||
          error_record.ring != port[1] || error_record.tag != 0) begin
        fail($sformatf("frame %0d: no error record %s", f.id, code.name()));
      end
      if (event_expected && (!event_valid || event_record.kind != EVENT_TRUNCATED ||
                             event_record.copy != port[0])) begin
        fail($sformatf("frame %0d: no truncated return event", f.id));
      end
      if (!event_expected && event_valid) begin
        fail($sformatf("frame %0d: truncated return event inside a reset window", f.id));
      end
    end else if (f.foreign) begin
      frames_foreign++;
      pulses_expected += 1;
      if (!foreign_drop || error_valid || event_valid) begin
        fail($sformatf("frame %0d: foreign frame not dropped quietly", f.id));
      end
    end else if (error_valid && error_record.code == ERR_BUFFER_FULL) begin
      frames_full++;
      pulses_expected += 1;
      if (must_store) begin
        fail($sformatf(
             "frame %0d dropped with room in the buffer (%0d words used, %0d needed)",
             f.id,
             used_at_start,
             f.stored_words()
             ));
      end
      if (error_record.tag != f.tag().tag || error_record.port != port) begin
        fail($sformatf("frame %0d: buffer full record with the wrong tag", f.id));
      end
      expected_full.push_back(f.tag());
    end else begin
      stored_frame = 1'b1;
      if (must_drop) fail($sformatf("frame %0d stored in a full buffer", f.id));
      if (error_valid || event_valid || foreign_drop) begin
        fail($sformatf("frame %0d: pulse for a good frame", f.id));
      end
    end
    if (stored_frame) begin
      if (f.data.size() >= 24 && f.tag().ring == port[PORT_W-1]) expected_arrival.push_back(f);
      frames_stored++;
      model_used += f.stored_words();
      stored.push_back(f);
      if (f.forwarded) begin
        frames_forwarded++;
        expected_forward.push_back(f);
      end else begin
        expected_main.push_back(f);
      end
    end
  endtask

  // each stored frame of the ring is reported once, as it is released, with its
  // tag word, cycle number and hop count
  always @(posedge clk) begin
    if (rst_n && arrival_valid) begin
      if (expected_arrival.size() == 0) begin
        fail("arrival report with no frame of the ring stored");
      end else begin
        rx_frame f;
        f = expected_arrival.pop_front();
        arrivals_seen++;
        if (arrival.tag != f.tag() || arrival.cycle != {f.data[21], f.data[20]} ||
            arrival.hop != {f.data[17], f.data[16]} || arrival.forwarded != f.data[19][6]) begin
          fail($sformatf("frame %0d: arrival %p", f.id, arrival));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      pulses_seen <= pulses_seen + int'(error_valid) + int'(event_valid) + int'(foreign_drop);
    end
  end

  // read side

  semaphore read_lock = new(1);

  task automatic read_frame(input logic [15:0] base, input int unsigned words,
                            ref logic [31:0] state, output logic [31:0] data[$]);
    int unsigned issued;
    data = {};
    read_lock.get(1);
    issued = 0;
    fork
      begin
        while (issued < words) begin
          if (random_below(state, 4) == 0) begin
            read_valid = 1'b0;
            @(negedge clk);
          end else begin
            read_valid   = 1'b1;
            read_address = AddressWidth'(base + issued);
            #0.1;
            while (!read_ready) begin
              @(negedge clk);
              #0.1;
            end
            issued++;
            @(negedge clk);
          end
        end
        read_valid = 1'b0;
      end
      begin
        while (data.size() < words) begin
          @(negedge clk);
          if (read_data_valid) data.push_back(read_data);
        end
      end
    join
    read_lock.put(1);
  endtask

  task automatic check_frame(string queue, bdc_rx_desc_t head, rx_frame f,
                             ref logic [31:0] data[$]);
    if (head.bytes != f.data.size() || head.sfd_count != f.sfd_count || head.status != '0) begin
      fail($sformatf(
           "%s head of frame %0d: bytes %0d sfd %h, expected %0d %h",
           queue,
           f.id,
           head.bytes,
           head.sfd_count,
           f.data.size(),
           f.sfd_count
           ));
    end
    foreach (data[w]) begin
      for (int unsigned b = 0; b < 4; b++) begin
        if (4 * w + b < f.data.size() && data[w][8*b+:8] != f.data[4*w+b]) begin
          fail($sformatf(
               "%s frame %0d byte %0d: %h, expected %h",
               queue,
               f.id,
               4 * w + b,
               data[w][8*b+:8],
               f.data[4*w+b]
               ));
          break;
        end
      end
    end
  endtask

  initial begin : main_consumer
    rx_frame f;
    bdc_rx_desc_t head;
    logic [31:0] data[$];
    wait (seed != 0);
    forever begin
      @(negedge clk);
      if (!rst_n || !main_enable || !main_valid) continue;
      head = main_head;
      if (expected_main.size() == 0) begin
        fail("main head without an expected frame");
        continue;
      end
      f = expected_main[0];
      read_frame(head.base, f.words(), main_state, data);
      if (!rst_n) continue;
      check_frame("main", head, f, data);
      repeat (random_below(main_state, 3)) @(negedge clk);
      main_pop = 1'b1;
      @(negedge clk);
      main_pop = 1'b0;
      void'(expected_main.pop_front());
      f.popped = 1'b1;
      free_in_order();
    end
  end

  initial begin : forward_consumer
    rx_frame f;
    bdc_rx_desc_t head;
    logic [31:0] data[$];
    wait (seed != 0);
    forever begin
      @(negedge clk);
      if (!rst_n || !forward_enable || !forward_valid) continue;
      head = forward_head;
      if (expected_forward.size() == 0) begin
        fail("forwarded head without an expected frame");
        continue;
      end
      f = expected_forward[0];
      read_frame(head.base, f.words(), forward_state, data);
      if (!rst_n) continue;
      check_frame("forwarded", head, f, data);
      forward_pop = 1'b1;
      @(negedge clk);
      forward_pop = 1'b0;
      void'(expected_forward.pop_front());
      f.forward_served = 1'b1;
      free_in_order();
    end
  end

  // full reports under backpressure
  always @(posedge clk) begin
    if (rst_n && full_valid && full_ready) begin
      if (expected_full.size() == 0) begin
        fail($sformatf("unexpected full report of tag %0d", full_tag.tag));
      end else begin
        if (full_tag != expected_full[0]) begin
          fail($sformatf("full report tag %h, expected %h", full_tag, expected_full[0]));
        end
        void'(expected_full.pop_front());
      end
    end
    full_ready <= random_below(full_state, 3) != 0;
  end

  // the main head never shows a forwarded frame
  always @(posedge clk) begin
    if (rst_n && main_valid && !main_pop && expected_main.size() > 0 &&
        main_head.sfd_count != expected_main[0].sfd_count) begin
      fail("main head is not the oldest frame of the main queue");
    end
  end

  // phases

  task automatic random_traffic(int unsigned frames, int unsigned gap_limit,
                                int unsigned long_frames);
    int unsigned kind;
    for (int unsigned n = 0; n < frames; n++) begin
      kind = random_below(driver_state, 100);
      send_frame(make_frame(kind < 75 ? 0 : (kind < 87 ? 2 : 1), long_frames), gap_limit);
      // the wire leaves about 75 idle cycles between frames, the buffer needs two
      repeat (2 + random_below(driver_state, 6)) @(negedge clk);
    end
  endtask

  task automatic drain(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while ((expected_main.size() > 0 || expected_forward.size() > 0 || expected_full.size() > 0)
           && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= limit) begin
      fail($sformatf(
           "queues not drained: %0d main, %0d forwarded, %0d full reports",
           expected_main.size(),
           expected_forward.size(),
           expected_full.size()
           ));
    end
  endtask

  // forwarded frames are served while the main head waits
  task automatic forwarded_past_main();
    int unsigned forwarded_before;
    main_enable = 1'b0;
    forwarded_before = frames_forwarded;
    random_traffic(40, 2, 0);
    drain_forward(20000);
    if (frames_forwarded == forwarded_before) fail("no forwarded frame in the C5 phase");
    if (expected_main.size() == 0) fail("main queue empty in the C5 phase");
    main_enable = 1'b1;
    drain(200000);
  endtask

  task automatic drain_forward(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (expected_forward.size() > 0 && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (expected_forward.size() > 0) fail("forwarded queue blocked behind the main head");
  endtask

  // with no reader the buffer fills, and the model knows the exact frame
  task automatic fill_buffer();
    int unsigned full_before;
    main_enable = 1'b0;
    forward_enable = 1'b0;
    full_before = frames_full;
    while (frames_full < full_before + 6) begin
      send_frame(make_frame(0, 30), 1);
      repeat (2) @(negedge clk);
    end
    main_enable = 1'b1;
    forward_enable = 1'b1;
    drain(400000);
  endtask

  // The window must open with the port's receive reset and close the timeout
  // plus the margin after the port is ready again, within a few cycles.
  task automatic wait_window(string where, logic [31:0] ready_at);
    int unsigned waited;
    waited = 0;
    while (reset_quiet && waited < 10_000) begin
      @(negedge clk);
      waited++;
    end
    if (reset_quiet) begin
      fail($sformatf(
           "%s: receive reset window still open %0d cycles after the port is ready", where, waited
           ));
    end else if (elapsed_ns - ready_at < TimeoutNs + WindowMarginNs ||
                 elapsed_ns - ready_at > TimeoutNs + WindowMarginNs + 24) begin
      fail($sformatf(
           "%s: receive reset window closed %0d ns after the port is ready",
           where,
           elapsed_ns - ready_at
           ));
    end
  endtask

  // failed frames while the port is not ready and while the window is still
  // open raise no break event, those after it do
  task automatic receive_reset_window();
    logic [31:0] ready_at;
    @(negedge clk);
    port_ready = 1'b0;
    repeat (3) @(negedge clk);
    if (!reset_quiet) fail("receive reset window closed while the port is not ready");
    event_expected = 1'b0;
    send_frame(make_frame(2, 0), 1);
    repeat (20) @(negedge clk);
    port_ready = 1'b1;
    ready_at   = elapsed_ns;
    repeat (4) begin
      send_frame(make_frame(2, 0), 1);
      send_frame(make_frame(0, 0), 1);
      repeat (5) @(negedge clk);
    end
    if (!reset_quiet) fail("receive reset window closed before its time");
    wait_window("receive reset", ready_at);
    event_expected = 1'b1;
    repeat (2) begin
      send_frame(make_frame(2, 0), 1);
      repeat (5) @(negedge clk);
    end
    drain(100000);
  endtask

  // elapsed time at the edge that takes the end word of a frame
  logic [31:0] end_ns;
  always @(posedge clk) if (mac_valid && mac_ready && mac_word.word.eof) end_ns <= elapsed_ns;

  // Drop tx_ready at the falling edge that drives the word lead words before
  // the end word of a failed frame. The window opens two edges after the
  // drop, so the frame raises an event at lead 0 and none at lead 1.
  task automatic drop_tx_near_end(int unsigned lead);
    rx_frame     f;
    int unsigned words;
    int unsigned driven;
    f = make_frame(2, 0);
    words = f.words();
    event_expected = lead == 0;
    fork
      send_frame(f, 0);
      begin
        #0.2;
        driven = mac_valid ? 1 : 0;
        while (driven < words - lead) begin
          @(negedge clk);
          #0.2;
          if (mac_valid) driven++;
          if (!mac_ready) fail("buffer stalled a frame at the transmit window open");
        end
        tx_ready = 1'b0;
      end
    join
  endtask

  // send a failed frame whose end word is taken at an edge on one side of a
  // mark, counted in elapsed ns from start
  task automatic fail_frame_ending(logic [31:0] start, int unsigned at_ns, bit ends_before,
                                   bit expect_event);
    rx_frame     f;
    int unsigned words;
    f = make_frame(2, 0);
    words = f.words();
    while (elapsed_ns - start + 2 * (words - 1) < at_ns) @(negedge clk);
    event_expected = expect_event;
    send_frame(f, 0);
    if (ends_before ? end_ns - start >= at_ns + 2 : end_ns - start < at_ns) begin
      fail($sformatf(
           "frame ending %0d ns after the mark missed its side of %0d ns", end_ns - start, at_ns));
    end
  endtask

  // A copy cut by a transmit reset returns truncated, so failed frames from
  // two edges after tx_ready falls until the timeout plus the margin after
  // it rises raise no break event, and those outside do. The window must
  // close within 24 ns after the timeout plus the margin. The receive reset
  // window stays closed throughout.
  task automatic transmit_reset_window();
    logic [31:0] ready_at;

    // open, frame ending at the last edge before it
    @(negedge clk);
    drop_tx_near_end(0);
    event_expected = 1'b0;
    send_frame(make_frame(2, 0), 1);
    repeat (20) @(negedge clk);
    tx_ready = 1'b1;
    ready_at = elapsed_ns;
    repeat (4) begin
      send_frame(make_frame(2, 0), 1);
      send_frame(make_frame(0, 0), 1);
      repeat (5) @(negedge clk);
    end

    // close, frames ending just before and just after it
    fail_frame_ending(ready_at, TimeoutNs + WindowMarginNs - 2, 1'b1, 1'b0);
    if (reset_quiet) fail("receive reset window opened by a transmit reset");
    fail_frame_ending(ready_at, TimeoutNs + WindowMarginNs + 26, 1'b0, 1'b1);
    drain(100000);

    // open, frame ending at the first edge inside it
    @(negedge clk);
    drop_tx_near_end(1);
    event_expected = 1'b0;
    repeat (10) @(negedge clk);
    tx_ready = 1'b1;
    ready_at = elapsed_ns;
    fail_frame_ending(ready_at, TimeoutNs + WindowMarginNs - 2, 1'b1, 1'b0);
    fail_frame_ending(ready_at, TimeoutNs + WindowMarginNs + 26, 1'b0, 1'b1);
    repeat (2) begin
      send_frame(make_frame(2, 0), 1);
      repeat (5) @(negedge clk);
    end
    drain(100000);
  endtask

  // a step or load of the system time at a negative edge, as the time base
  // makes it: the time jumps and the epoch moves in the same cycle
  task automatic step_time(logic signed [31:0] step);
    @(negedge clk);
    now_ns = now_ns + step;
    epoch  = epoch + 1'b1;
  endtask

  // A step back of 76,533 ns or forward of 5 ms, 1 us into each window,
  // leaves it open for its full length in elapsed time.
  task automatic windows_across_steps();
    logic signed [31:0] steps    [2] = '{-32'sd76_533, 32'sd5_000_000};
    logic        [31:0] ready_at;
    foreach (steps[i]) begin
      // receive reset window
      @(negedge clk);
      port_ready = 1'b0;
      event_expected = 1'b0;
      repeat (20) @(negedge clk);
      port_ready = 1'b1;
      ready_at   = elapsed_ns;
      while (elapsed_ns - ready_at < 1000) @(negedge clk);
      step_time(steps[i]);
      repeat (4) begin
        send_frame(make_frame(2, 0), 1);
        repeat (5) @(negedge clk);
      end
      if (!reset_quiet)
        fail($sformatf("receive reset window closed by a step of %0d ns", steps[i]));
      wait_window($sformatf("receive reset with a step of %0d ns", steps[i]), ready_at);
      event_expected = 1'b1;
      send_frame(make_frame(2, 0), 1);
      drain(100000);

      // transmit reset window
      @(negedge clk);
      tx_ready = 1'b0;
      event_expected = 1'b0;
      repeat (20) @(negedge clk);
      tx_ready = 1'b1;
      ready_at = elapsed_ns;
      while (elapsed_ns - ready_at < 1000) @(negedge clk);
      step_time(steps[i]);
      repeat (4) begin
        send_frame(make_frame(2, 0), 1);
        repeat (5) @(negedge clk);
      end
      fail_frame_ending(ready_at, TimeoutNs + WindowMarginNs - 2, 1'b1, 1'b0);
      if (reset_quiet) fail("receive reset window opened by a transmit reset");
      fail_frame_ending(ready_at, TimeoutNs + WindowMarginNs + 26, 1'b0, 1'b1);
      drain(100000);
    end
  endtask

  // frames received while the port is disabled are dropped, and those after
  // it is enabled again are stored
  task automatic disabled_port();
    repeat (4) @(negedge clk);
    port_enable = 1'b0;
    repeat (2) @(negedge clk);
    random_traffic(80, 3, 10);
    port_enable = 1'b1;
    repeat (2) @(negedge clk);
    random_traffic(40, 3, 10);
    drain(100000);
    if (frames_disabled < 80) fail("disabled port case did not run");
  endtask

  // Reset with frames stored and one being received, then a word and a read
  // offered from the release. The readers are held so that no read is in
  // progress when the reset comes.
  task automatic reset_mid_frame();
    logic [31:0] released_at;
    rx_frame f;
    int unsigned cut;
    int unsigned edges;
    main_enable = 1'b0;
    forward_enable = 1'b0;
    random_traffic(6, 1, 0);
    f   = make_frame(0, 0);
    cut = 2 + random_below(driver_state, f.words() - 3);
    for (int unsigned w = 0; w < cut; w++) begin
      mac_valid = 1'b1;
      mac_word = '0;
      mac_word.word.data = {f.data[4*w+3], f.data[4*w+2], f.data[4*w+1], f.data[4*w]};
      mac_word.word.bytes = 3'd4;
      mac_word.word.sof = w == 0;
      handshake_mac();
    end
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (mac_ready || read_ready || main_valid || forward_valid || full_valid) begin
        fail("a port is ready during reset");
      end
    end
    expected_main.delete();
    expected_arrival.delete();
    expected_forward.delete();
    expected_full.delete();
    stored.delete();
    model_used = 0;

    // the rest of the cut frame arrives first and must be ignored
    rst_n = 1'b1;
    released_at = elapsed_ns;
    read_valid = 1'b1;
    read_address = '0;
    mac_valid = 1'b1;
    mac_word = '0;
    mac_word.word.data = 32'hdead_beef;
    mac_word.word.bytes = 3'd4;
    edges = 1;
    #0.1;
    while (!mac_ready) begin
      @(negedge clk);
      #0.1;
      edges++;
    end
    if (edges != 2 || !read_ready) begin
      fail($sformatf("first transfer after reset at edge %0d, expected 2", edges));
    end
    @(negedge clk);
    read_valid = 1'b0;
    mac_valid = 1'b0;
    main_enable = 1'b1;
    forward_enable = 1'b1;
    wait_window("core reset", released_at);
    send_frame(make_frame(0, 0), 0);
    repeat (2) @(negedge clk);
    send_frame(make_frame(0, 0), 0);
    drain(100000);
    if (main_valid || forward_valid) fail("frame from before the reset still queued");
  endtask

  initial begin
    logic [31:0] released_at;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    driver_state = tb_seed(seed, 0);
    main_state = tb_seed(seed, 1);
    forward_state = tb_seed(seed, 2);
    full_state = tb_seed(seed, 3);
    port = PORT_W'(seed);
    errors = 0;
    cycle_count = 0;
    rst_n = 1'b1;
    mac_valid = 1'b0;
    mac_word = '0;
    main_pop = 1'b0;
    forward_pop = 1'b0;
    read_valid = 1'b0;
    read_address = '0;
    full_ready = 1'b0;
    port_ready = 1'b1;
    tx_ready = 1'b1;
    port_enable = 1'b1;
    frames_disabled = 0;
    now_ns = 32'hFFFF_F000;
    elapsed_ns = '0;
    epoch = '0;
    main_enable = 1'b1;
    forward_enable = 1'b1;
    #0.5 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    released_at = elapsed_ns;
    @(negedge clk);
    wait_window("power-up", released_at);

    random_traffic(300, 3, 10);
    drain(100000);
    forwarded_past_main();
    disabled_port();
    fill_buffer();
    receive_reset_window();
    transmit_reset_window();
    windows_across_steps();
    reset_mid_frame();
    // words at up to four times the line rate, with short bursts
    random_traffic(200, 6, 20);
    drain(100000);
    fill_buffer();
    random_traffic(100, 12, 10);
    drain(100000);
    repeat (10) @(posedge clk);

    if (pulses_seen != pulses_expected) begin
      fail($sformatf("%0d pulses seen, %0d expected", pulses_seen, pulses_expected));
    end
    if (frames_full == 0 || frames_forwarded == 0 || frames_failed == 0 || frames_foreign == 0)
    begin
      fail("a frame class was never exercised");
    end
    if (expected_arrival.size() != 0 || arrivals_seen == 0) begin
      fail($sformatf(
           "%0d arrivals seen, %0d stored frames not reported",
           arrivals_seen,
           expected_arrival.size()
           ));
    end
    $display(
        "rx_buffer: %0d frames, %0d stored, %0d forwarded, %0d failed, %0d foreign, %0d full, %0d on a disabled port",
        frames_sent, frames_stored, frames_forwarded, frames_failed, frames_foreign, frames_full,
        frames_disabled);
    if (errors == 0) begin
      $display("PASS rx_buffer seed %0d", seed);
    end else begin
      $display("FAIL rx_buffer seed %0d with %0d errors", seed, errors);
    end
    $finish;
  end

endmodule
