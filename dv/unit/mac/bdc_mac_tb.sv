module bdc_mac_tb;

  import bdc_pkg::*;
  import bdc_mac_tb_pkg::*;

  `include "bdc_common_tb_random.svh"

  localparam realtime CoreHalf = 2.0833 / 2.0;
  localparam realtime TxHalf = 4.0;
  localparam longint WatchdogCycles = 64'd40_000_000;
  localparam longint StallLimit = 64'd400_000;

  // core edges in 2.048 us, within which "Interface" has a port ready again
  // after the release of its reset
  localparam int ReadyLimitEdges = 984;

  // core edges from a release to readiness, as "Port MAC", Latencies gives them
  localparam int TxReadyFirst = 37;
  localparam int TxReadyLast = 38;
  localparam int TxWordFirst = 38;
  localparam int TxWordLast = 39;
  localparam int RxReadyFirst = 79;
  localparam int RxReadyLast = 80;
  localparam int CoreWordEdge = 11;
  localparam int CoreRxReadyFirst = 58;
  localparam int CoreRxReadyLast = 61;

  // clocks and resets
  logic                      clk;
  logic                      rst_n;
  logic                      gmii_tx_clk;
  logic                      gmii_tx_rst_n;
  logic                      gmii_rx_clk;
  logic                      gmii_rx_rst_n;
  logic                      rx_pulse_n;
  logic                      tx_pulse_n;
  realtime                   rx_half;
  int                        rx_ppm;

  // dut ports
  logic                      tx_valid;
  logic                      tx_ready;
  bdc_mac_tx_t               tx_word;
  logic                      report_valid;
  bdc_mac_tx_report_t        report;
  logic                      rx_valid;
  logic                      rx_ready;
  bdc_mac_rx_t               rx_word;
  logic                      link_up_core;
  logic                      rx_domain_ready;
  logic                      rx_enable;
  logic                      rx_enable_set;
  logic                      tx_domain_ready;
  bdc_mac_stats_t            stats;
  logic                      stats_clear;
  logic               [31:0] tx_count;
  logic               [ 7:0] gmii_txd;
  logic                      gmii_tx_en;
  logic                      gmii_tx_er;
  logic               [31:0] rx_count;
  logic               [ 7:0] gmii_rxd;
  logic                      gmii_rx_dv;
  logic                      gmii_rx_er;
  logic                      link_up;

  // run state
  int unsigned               seed;
  logic               [31:0] random_state;
  longint                    core_cycle;
  longint                    last_progress;
  int                        errors;
  bdc_mac_stats_t            counted;

  bdc_mac u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .tx_valid       (tx_valid),
      .tx_ready       (tx_ready),
      .tx_word        (tx_word),
      .report_valid   (report_valid),
      .report         (report),
      .rx_valid       (rx_valid),
      .rx_ready       (rx_ready),
      .rx_word        (rx_word),
      .link_up_core   (link_up_core),
      .rx_domain_ready(rx_domain_ready),
      .rx_enable      (rx_enable),
      .tx_domain_ready(tx_domain_ready),
      .stats          (stats),
      .stats_clear    (stats_clear),
      .gmii_tx_clk    (gmii_tx_clk),
      .gmii_tx_rst_n  (gmii_tx_rst_n && tx_pulse_n),
      .tx_count       (tx_count),
      .gmii_txd       (gmii_txd),
      .gmii_tx_en     (gmii_tx_en),
      .gmii_tx_er     (gmii_tx_er),
      .gmii_rx_clk    (gmii_rx_clk),
      .gmii_rx_rst_n  (gmii_rx_rst_n && rx_pulse_n),
      .rx_count       (rx_count),
      .gmii_rxd       (gmii_rxd),
      .gmii_rx_dv     (gmii_rx_dv),
      .gmii_rx_er     (gmii_rx_er),
      .link_up        (link_up)
  );

  // the receiver may start frames only while the port is ready, as at the top level
  assign rx_enable = rx_enable_set && rx_domain_ready;

  function automatic int unsigned pick(input int unsigned low, input int unsigned high);
    return low + tb_random(random_state) % (high - low + 1);
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("bdc_mac_tb: %s", message);
  endtask

  // clocks, each edge placed on an absolute time so rounding does not build up
  // the delays are computed at run time and are never zero
  /* verilator lint_off ZERODLY */
  initial begin
    realtime edge_time;
    clk = 1'b0;
    edge_time = 0.0;
    forever begin
      edge_time += CoreHalf;
      #(edge_time - $realtime);
      clk = ~clk;
    end
  end

  initial begin
    realtime edge_time;
    gmii_tx_clk = 1'b0;
    edge_time   = 0.37;
    forever begin
      edge_time += TxHalf;
      #(edge_time - $realtime);
      gmii_tx_clk = ~gmii_tx_clk;
    end
  end

  initial begin
    realtime edge_time;
    gmii_rx_clk = 1'b0;
    #0.2;
    edge_time = 1.0 + 0.001 * real'(tb_seed(seed, 9) % 7000);
    forever begin
      edge_time += rx_half;
      #(edge_time - $realtime);
      gmii_rx_clk = ~gmii_rx_clk;
    end
  end

  /* verilator lint_on ZERODLY */

  // watchdog on core cycles
  always @(posedge clk) begin
    core_cycle <= core_cycle + 1;
    if (core_cycle > WatchdogCycles)
      $fatal(1, "bdc_mac_tb: watchdog after %0d core cycles", core_cycle);
    if (core_cycle - last_progress > StallLimit)
      $fatal(1, "bdc_mac_tb: no progress for %0d core cycles", StallLimit);
  end

  // shared transmit count, started near the wrap
  always @(posedge gmii_tx_clk) tx_count <= tx_count + 32'd1;

  // receive stream: one symbol per receive cycle, with the domain reset and link status
  typedef struct {
    logic       rst_n;
    logic       link;
    logic       dv;
    logic       er;
    logic [7:0] data;
    int         sfd_frame;
  } rx_symbol_t;

  rx_symbol_t rx_stream      [$];
  rx_expect   rx_frames      [int];
  rx_expect   rx_expected    [$];
  int         rx_frame_index;

  always @(posedge gmii_rx_clk) begin
    rx_symbol_t symbol;
    if (rx_stream.size() != 0) begin
      symbol = rx_stream.pop_front();
    end else begin
      symbol = '{rst_n: 1'b1, link: 1'b1, dv: 1'b0, er: 1'b0, data: 8'h00, sfd_frame: -1};
    end
    rx_count <= rx_count + 32'd1;
    gmii_rx_rst_n <= symbol.rst_n;
    link_up <= symbol.link;
    gmii_rx_dv <= symbol.dv;
    gmii_rx_er <= symbol.er;
    gmii_rxd <= symbol.dv ? symbol.data : 8'h00;
    if (symbol.sfd_frame >= 0) begin
      rx_frames[symbol.sfd_frame].sfd_count = rx_count + 32'd1;
      rx_frames[symbol.sfd_frame].sfd_seen  = 1'b1;
    end
  end

  function automatic rx_symbol_t symbol(input logic dv, input logic [7:0] data,
                                        input logic er = 1'b0);
    return '{rst_n: 1'b1, link: 1'b1, dv: dv, er: er, data: data, sfd_frame: -1};
  endfunction

  task automatic stream_idle(input int cycles);
    repeat (cycles) rx_stream.push_back(symbol(1'b0, 8'h00));
  endtask

  typedef enum int {
    RX_GOOD,
    RX_BAD_FCS,
    RX_ERROR,
    RX_CUT,
    RX_LONG_PREAMBLE,
    RX_NO_PREAMBLE,
    RX_JUNK_PREAMBLE,
    RX_PREAMBLE_ERROR,
    RX_NO_SFD
  } rx_kind_e;

  // queue one frame on the stream; returns the expected delivery or null when it must be ignored
  function automatic rx_expect stream_frame(input rx_kind_e kind, input int length,
                                            input int preamble,
                                            input bit avoid_preamble_byte = 1'b0);
    bytes_t     sent;
    rx_expect   expect_frame;
    int         error_at;
    int         cut_at;
    rx_symbol_t sfd;

    for (int i = 0; i < length - 4; i++) begin
      logic [7:0] value;
      value = 8'(tb_random(random_state));
      if (avoid_preamble_byte && (value == 8'h55 || value == 8'hD5)) value = 8'h5A;
      sent.push_back(value);
    end
    if (length >= 4) append_fcs(sent);
    else for (int i = 0; i < length; i++) sent.push_back(8'(tb_random(random_state)));
    if (kind == RX_BAD_FCS) sent[pick(0, length-1)] ^= 8'(1 << pick(0, 7));

    // preamble
    case (kind)
      RX_LONG_PREAMBLE: preamble = 8;
      RX_NO_PREAMBLE: preamble = 0;
      default: ;
    endcase
    for (int i = 0; i < preamble; i++) begin
      if (kind == RX_JUNK_PREAMBLE && i == preamble - 1) rx_stream.push_back(symbol(1'b1, 8'h57));
      else if (kind == RX_PREAMBLE_ERROR && i == preamble - 1)
        rx_stream.push_back(symbol(1'b1, 8'h55, 1'b1));
      else rx_stream.push_back(symbol(1'b1, 8'h55));
    end
    if (kind == RX_NO_SFD) begin
      rx_stream.push_back(symbol(1'b0, 8'h00));
      return null;
    end

    sfd = symbol(1'b1, 8'hD5);
    expect_frame = null;
    if (kind inside {RX_GOOD, RX_BAD_FCS, RX_ERROR, RX_CUT, RX_NO_PREAMBLE}) begin
      sfd.sfd_frame = rx_frame_index;
    end
    rx_stream.push_back(sfd);

    error_at = kind == RX_ERROR ? pick(0, length - 1) : -1;
    cut_at   = kind == RX_CUT ? pick(1, length - 1) : length;
    for (int i = 0; i < cut_at; i++) rx_stream.push_back(symbol(1'b1, sent[i], 1'(i == error_at)));
    if (kind == RX_CUT) begin
      rx_symbol_t down;
      down = symbol(1'b0, 8'h00);
      down.link = 1'b0;
      repeat (pick(3, 40)) rx_stream.push_back(down);
      sent = sent[0:cut_at-1];
    end

    if (sfd.sfd_frame >= 0) begin
      expect_frame = model_rx(sent, kind == RX_ERROR, kind == RX_CUT);
      expect_frame.index = rx_frame_index;
      rx_frames[rx_frame_index] = expect_frame;
      rx_frame_index++;
    end
    return expect_frame;
  endfunction

  task automatic send_rx(input rx_kind_e kind, input int length, input int preamble, input int gap);
    rx_expect expect_frame;
    expect_frame = stream_frame(kind, length, preamble);
    if (expect_frame != null) rx_expected.push_back(expect_frame);
    stream_idle(gap);
  endtask

  task automatic wait_rx_stream(input int limit);
    while (rx_stream.size() > limit) @(posedge gmii_rx_clk);
  endtask

  // receive consumer in the core domain
  typedef enum int {
    READY_RANDOM,
    READY_ALWAYS,
    READY_STALLED
  } ready_mode_e;

  ready_mode_e        rx_ready_mode;
  bytes_t             rx_assembly;
  logic        [31:0] rx_assembly_sfd;
  int                 rx_delivered;
  int                 rx_overflowed;
  int                 rx_stubs;
  int                 rx_vanished;
  int                 rx_truncated_cut;
  int                 ready_hold;
  int                 clear_countdown;

  function automatic bit prefix_of(input bytes_t part, input bytes_t whole);
    if (part.size() > whole.size()) return 1'b0;
    foreach (part[i]) if (part[i] != whole[i]) return 1'b0;
    return 1'b1;
  endfunction

  // every frame counts once, failing ones under their first failing check in
  // the order of the error log, good ones with their bytes through the fcs
  task automatic count_rx(input bdc_rx_status_t status, input int bytes);
    counted.frames_in++;
    if (status.overflow) counted.overflows++;
    else if (status.rx_error) counted.rx_errors++;
    else if (!status.truncated) begin
      if (status.oversize) counted.oversize++;
      else if (status.runt) counted.runts++;
      else if (status.fcs_error) counted.fcs_errors++;
      else counted.bytes_in += bytes + 4;
    end
  endtask

  task automatic check_rx_frame(input bdc_rx_status_t status, input logic [31:0] sfd_count,
                                input int eof_bytes);
    rx_expect expect_frame;
    bytes_t   body;
    bit       done;
    bit       stub;
    // a frame that found the fifo full to its end arrives as one byte, without its sfd count
    stub = status == bdc_rx_status_t'(1) && rx_assembly.size() == 1;
    done = 1'b0;
    while (!done) begin
      if (rx_expected.size() == 0) begin
        fail($sformatf(
             "unexpected receive frame of %0d bytes, sfd count %0d", rx_assembly.size(), sfd_count
             ));
        return;
      end
      expect_frame = rx_expected[0];
      if (expect_frame.may_vanish && !stub &&
          (!expect_frame.sfd_seen || expect_frame.sfd_count != sfd_count)) begin
        void'(rx_expected.pop_front());
        rx_vanished++;
        continue;
      end
      done = 1'b1;
    end
    void'(rx_expected.pop_front());
    last_progress = core_cycle;
    rx_delivered++;

    if (stub) begin
      rx_stubs++;
      if (!expect_frame.may_overflow || !expect_frame.sfd_seen || sfd_count != '0)
        fail($sformatf("frame %0d arrived as an overflow stub", expect_frame.index));
    end else if (!expect_frame.sfd_seen || sfd_count != expect_frame.sfd_count)
      fail($sformatf(
           "frame %0d sfd count %0d, expected %0d",
           expect_frame.index,
           sfd_count,
           expect_frame.sfd_count
           ));

    if (status.overflow && expect_frame.may_overflow) begin
      rx_overflowed++;
      body.delete();
      if (rx_assembly.size() > eof_bytes) body = rx_assembly[0:rx_assembly.size()-1-eof_bytes];
      if (!prefix_of(body, expect_frame.payload))
        fail($sformatf("frame %0d overflow words are not a prefix", expect_frame.index));
      if ((status & ~6'b000001) != (expect_frame.status & ~6'b000001))
        fail($sformatf(
             "frame %0d status %b, expected %b with overflow",
             expect_frame.index,
             status,
             expect_frame.status
             ));
    end else if (expect_frame.prefix_only && status.truncated) begin
      rx_truncated_cut++;
      body = rx_assembly[0:rx_assembly.size()-1-eof_bytes];
      if (!prefix_of(body, expect_frame.payload))
        fail($sformatf("frame %0d cut by reset is not a prefix", expect_frame.index));
    end else begin
      if (status != expect_frame.status)
        fail($sformatf(
             "frame %0d status %b, expected %b (length %0d)",
             expect_frame.index,
             status,
             expect_frame.status,
             expect_frame.payload.size()
             ));
      if (rx_assembly != expect_frame.payload)
        fail($sformatf(
             "frame %0d data differs: %0d bytes, expected %0d",
             expect_frame.index,
             rx_assembly.size(),
             expect_frame.payload.size()
             ));
    end
    count_rx(status, rx_assembly.size());
    if (expect_frame.clear_at_end) begin
      if (expect_frame.clear_delay == 0) stats_clear <= 1'b1;
      else clear_countdown = expect_frame.clear_delay;
    end
  endtask

  always @(posedge clk) begin
    stats_clear <= 1'b0;
    if (clear_countdown > 0) begin
      clear_countdown--;
      if (clear_countdown == 0) stats_clear <= 1'b1;
    end
    if (!rst_n) begin
      rx_ready <= 1'b0;
      rx_assembly.delete();
      ready_hold = 0;
    end else begin
      if (rx_valid && rx_ready) begin
        if (rx_word.word.sof != (rx_assembly.size() == 0)) fail("start of frame out of place");
        if (rx_word.word.bytes == 3'd0 || rx_word.word.bytes > 3'd4)
          fail("bad byte count in receive word");
        if (!rx_word.word.eof && rx_word.word.bytes != 3'd4) fail("short word inside a frame");
        for (int i = 0; i < int'(rx_word.word.bytes); i++)
        rx_assembly.push_back(rx_word.word.data[8*i+:8]);
        if (rx_word.word.eof) begin
          check_rx_frame(rx_word.status, rx_word.sfd_count, int'(rx_word.word.bytes));
          rx_assembly.delete();
        end
      end
      case (rx_ready_mode)
        READY_ALWAYS:  rx_ready <= 1'b1;
        READY_STALLED: rx_ready <= 1'b0;
        default: begin
          if (ready_hold > 0) begin
            ready_hold--;
          end else begin
            rx_ready <= pick(0, 3) != 0;
            if (pick(0, 63) == 0) begin
              rx_ready <= 1'b0;
              ready_hold = pick(1, 40);
            end
          end
        end
      endcase
    end
  end

  // transmit side: core driver, pin monitor and report checker
  tx_expect       tx_pins                 [$];
  tx_expect       tx_reports              [$];
  logic           tx_abandon;
  logic     [7:0] tx_next_id;
  int             tx_launched;
  int             tx_late;
  int             tx_aborted;
  int             report_latency_min;
  int             report_latency_max;
  longint         tx_release_cycle;
  int             tx_accept_after_release;

  function automatic tx_expect make_tx(input int length, input bit timed, input logic [31:0] launch,
                                       input tx_outcome_e outcome);
    tx_expect frame;
    frame = new();
    for (int i = 0; i < length; i++) frame.data.push_back(8'(tb_random(random_state)));
    frame.timed = timed;
    frame.launch = launch;
    frame.id = tx_next_id;
    tx_next_id++;
    frame.outcome = outcome;
    return frame;
  endfunction

  function automatic bdc_mac_tx_t tx_frame_word(input tx_expect frame, input int w);
    bdc_mac_tx_t value;
    int          words;
    int          bytes;
    words = (frame.data.size() + 3) / 4;
    bytes = frame.data.size() - 4 * w;
    if (bytes > 4) bytes = 4;
    value = '0;
    for (int i = 0; i < bytes; i++) value.word.data[8*i+:8] = frame.data[4*w+i];
    value.word.bytes = 3'(bytes);
    value.word.sof = w == 0;
    value.word.eof = w == words - 1;
    value.timed = frame.timed;
    value.launch_count = frame.launch;
    value.id = frame.id;
    return value;
  endfunction

  // push one frame, at most seven idle cycles between words unless a stall is asked for
  task automatic push_tx(input tx_expect frame, input int stall_word = -1,
                         input int stall_cycles = 0, input int max_gap = 6);
    int words;
    int gap;
    bit accepted;
    words = (frame.data.size() + 3) / 4;
    @(posedge clk);
    for (int w = 0; w < words; w++) begin
      bdc_mac_tx_t value;
      value = tx_frame_word(frame, w);

      // one assignment of valid per cycle, and it drops only for a gap
      gap = w == 0 ? 0 : (w == stall_word ? stall_cycles : pick(0, max_gap));
      if (gap > 0) begin
        tx_valid <= 1'b0;
        repeat (gap) @(posedge clk);
      end
      tx_valid <= 1'b1;
      tx_word  <= value;

      // ready is sampled mid-cycle, where no edge of the design can move it
      do begin
        @(negedge clk);
        accepted = tx_ready;
        @(posedge clk);
        if (tx_abandon) begin
          tx_valid <= 1'b0;
          return;
        end
      end while (!accepted);
      if (w == 0) begin
        frame.push_cycle = core_cycle;
        frame.alone = tx_reports.size() == 0;
        tx_reports.push_back(frame);
        if (frame.outcome != OUTCOME_LATE) tx_pins.push_back(frame);
        // core_cycle still reads the count before this edge
        if (tx_release_cycle >= 0) begin
          tx_accept_after_release = int'(core_cycle - tx_release_cycle) + 1;
          tx_release_cycle = -1;
        end
      end
    end
    tx_valid <= 1'b0;
  endtask

  task automatic wait_tx_idle();
    while (tx_reports.size() != 0) @(posedge clk);
    repeat (40) @(posedge clk);
  endtask

  // pin monitor
  bytes_t        tx_burst;
  logic          tx_in_burst;
  logic          tx_burst_error;
  logic   [31:0] tx_burst_start;
  int            tx_idle_run;
  logic          tx_cut_allowed;
  // reset that may cut the frame on the pins: 0 none, 1 core, 2 transmit
  int            tx_cut_kind;
  int            tx_error_bytes;
  logic          tx_last_error;
  logic   [31:0] tx_burst_end;
  logic   [31:0] core_reset_count;
  int            tx_core_cuts;
  int            tx_reset_cuts;

  // A frame cut by a core reset ends with exactly one byte with gmii_tx_er,
  // within a few transmit cycles of the reset, and a transmit reset drops
  // the outputs at once with no error byte ("Interface", GMII transmit).
  task automatic check_cut(input tx_expect frame);
    bytes_t sent;
    int     kept;
    sent = {};
    for (int i = 0; i < 7; i++) sent.push_back(8'h55);
    sent.push_back(8'hD5);
    foreach (frame.data[i]) sent.push_back(frame.data[i]);
    append_fcs(sent);
    kept = tx_cut_kind == 1 ? tx_burst.size() - 1 : tx_burst.size();
    for (int i = 0; i < kept; i++)
      if (i >= sent.size() || tx_burst[i] != sent[i])
        fail($sformatf("frame id %0d cut at byte %0d: byte %0d differs", frame.id, kept, i));
    if (tx_cut_kind == 1) begin
      if (tx_error_bytes != 1 || !tx_last_error)
        fail($sformatf("frame id %0d cut by the core reset with %0d error bytes, last %0b",
                       frame.id, tx_error_bytes, tx_last_error));
      if (tx_burst_end - core_reset_count > 32'd5)
        fail($sformatf("frame id %0d ended %0d transmit cycles after the core reset", frame.id,
                       tx_burst_end - core_reset_count));
      tx_core_cuts++;
    end else begin
      if (tx_error_bytes != 0)
        fail($sformatf("frame id %0d cut by the transmit reset has an error byte", frame.id));
      tx_reset_cuts++;
    end
  endtask
  logic          tx_gap_known;

  task automatic check_burst();
    tx_expect frame;
    bytes_t   body;
    bytes_t   expected;
    if (tx_pins.size() == 0) begin
      if (!tx_cut_allowed)
        fail($sformatf("unexpected transmit burst of %0d bytes", tx_burst.size()));
      return;
    end
    frame = tx_pins[0];
    if (tx_cut_allowed && (tx_burst_error || tx_burst.size() < frame.data.size() + 12)) begin
      void'(tx_pins.pop_front());
      tx_gap_known <= 1'b0;
      check_cut(frame);
      return;
    end
    void'(tx_pins.pop_front());
    last_progress = core_cycle;
    for (int i = 0; i < 7; i++)
      if (tx_burst.size() <= i || tx_burst[i] != 8'h55)
        fail($sformatf("frame id %0d bad preamble", frame.id));
    if (tx_burst.size() < 8 || tx_burst[7] != 8'hD5)
      fail($sformatf("frame id %0d bad sfd", frame.id));
    if (frame.timed && tx_burst_start != frame.launch)
      fail($sformatf(
           "frame id %0d started at count %0d, launch count %0d",
           frame.id,
           tx_burst_start,
           frame.launch
           ));
    if (tx_burst.size() > 8) body = tx_burst[8:$];
    if (frame.outcome == OUTCOME_ABORTED) begin
      if (!tx_burst_error) fail($sformatf("frame id %0d not ended with an error byte", frame.id));
      if (body.size() > 0) body = body[0:body.size()-2];
      if (!prefix_of(body, frame.data))
        fail($sformatf("frame id %0d aborted data is not a prefix", frame.id));
      return;
    end
    if (tx_burst_error) fail($sformatf("frame id %0d has an error byte", frame.id));
    expected = frame.data;
    append_fcs(expected);
    if (body != expected)
      fail($sformatf(
           "frame id %0d sent bytes differ: %0d bytes, expected %0d",
           frame.id,
           body.size(),
           expected.size()
           ));
  endtask

  always @(posedge gmii_tx_clk) begin
    if (gmii_tx_en) begin
      if (!tx_in_burst) begin
        tx_in_burst <= 1'b1;
        tx_burst.delete();
        tx_burst_error <= 1'b0;
        tx_error_bytes <= 0;
        tx_burst_start <= tx_count;
        if (tx_gap_known && tx_idle_run < 12) fail($sformatf("gap of %0d bytes", tx_idle_run));
      end
      tx_burst.push_back(gmii_txd);
      if (tx_burst.size() == 8 && tx_pins.size() != 0 && !tx_pins[0].seen) begin
        tx_pins[0].sfd_seen = tx_count;
        tx_pins[0].seen = 1'b1;
      end
      if (gmii_tx_er) tx_burst_error <= 1'b1;
      tx_error_bytes <= (tx_in_burst ? tx_error_bytes : 0) + int'(gmii_tx_er);
      tx_last_error <= gmii_tx_er;
      tx_burst_end <= tx_count;
      tx_idle_run <= 0;
    end else begin
      if (tx_in_burst) begin
        tx_in_burst  <= 1'b0;
        tx_gap_known <= 1'b1;
        check_burst();
      end
      tx_idle_run <= tx_idle_run + 1;
    end
  end

  always @(negedge gmii_tx_rst_n) begin
    #0.01;
    if (gmii_tx_en !== 1'b0 || gmii_tx_er !== 1'b0)
      fail("transmit outputs not low at once in a transmit reset");
  end

  always @(negedge rst_n) core_reset_count = tx_count;

  // reports
  always @(posedge clk) begin
    if (rst_n && report_valid) begin
      tx_expect frame;
      if (tx_reports.size() == 0) begin
        fail("report with no frame outstanding");
      end else begin
        frame = tx_reports.pop_front();
        last_progress = core_cycle;
        if (report.id != frame.id)
          fail($sformatf("report id %0d, expected %0d", report.id, frame.id));
        case (frame.outcome)
          OUTCOME_LAUNCHED: begin
            if (!report.launched || report.late || report.aborted)
              fail($sformatf("frame id %0d not reported launched", frame.id));
            if (!frame.seen || report.sfd_count != frame.sfd_seen)
              fail($sformatf(
                   "frame id %0d report count %0d, sfd seen at %0d",
                   frame.id,
                   report.sfd_count,
                   frame.sfd_seen
                   ));
            if (frame.timed && report.sfd_count != frame.launch + 32'd7)
              fail($sformatf(
                   "frame id %0d sfd count %0d for launch count %0d",
                   frame.id,
                   report.sfd_count,
                   frame.launch
                   ));
            tx_launched++;
            counted.frames_out++;
            counted.bytes_out += frame.data.size() + 4;
            if (frame.data.size() == 60 && !frame.timed && frame.alone) begin
              int latency;
              latency = int'(core_cycle - frame.push_cycle);
              if (latency < report_latency_min) report_latency_min = latency;
              if (latency > report_latency_max) report_latency_max = latency;
            end
          end
          OUTCOME_LATE: begin
            if (report.launched || !report.late || report.aborted)
              fail($sformatf("frame id %0d not reported late", frame.id));
            if (report.sfd_count != frame.launch + 32'd7)
              fail($sformatf("late frame id %0d report count %0d", frame.id, report.sfd_count));
            tx_late++;
            counted.late++;
          end
          default: begin
            if (report.launched || report.late || !report.aborted)
              fail($sformatf("frame id %0d not reported aborted", frame.id));
            if (!frame.seen || report.sfd_count != frame.sfd_seen)
              fail($sformatf("aborted frame id %0d report count %0d", frame.id, report.sfd_count));
            tx_aborted++;
            counted.frames_out++;
            counted.aborted++;
          end
        endcase
      end
    end
  end

  // link status as the core sees it
  int link_low_cycles;
  int rx_down_cycles;
  int tx_down_cycles;
  longint rx_release_cycle;
  always @(posedge gmii_rx_rst_n) rx_release_cycle = core_cycle;
  always @(posedge clk) begin
    if (!link_up_core) link_low_cycles++;
    if (!rx_domain_ready) rx_down_cycles++;
    if (!tx_domain_ready) tx_down_cycles++;
  end

  // core side timing
  //
  // Outside its own reset the core side changes only at rising core edges,
  // whatever the other domains do ("Port MAC", Resets). This covers the ports
  // and what the core registers of the block take from the receive and report
  // fifos.
  realtime core_edge_time;
  logic    edge_monitor_on;

  always @(posedge clk) core_edge_time = $realtime;

  task automatic check_core_edge(input string name);
    if (edge_monitor_on && rst_n === 1'b1 && $realtime != core_edge_time)
      fail($sformatf("%s changed at %0.3f ns, between core edges", name, $realtime));
  endtask

  always @(tx_ready) check_core_edge("tx_ready");
  always @(tx_domain_ready) check_core_edge("tx_domain_ready");
  always @(rx_domain_ready) check_core_edge("rx_domain_ready");
  always @(link_up_core) check_core_edge("link_up_core");
  always @(rx_valid or rx_word) check_core_edge("receive word");
  always @(report_valid or report) check_core_edge("report");
  always @(stats) check_core_edge("statistics");
  always @(u_dut.rx_pop_valid) check_core_edge("receive fifo valid");
  always @(u_dut.rx_pop) if (u_dut.rx_pop_valid === 1'b1) check_core_edge("receive fifo word");
  always @(u_dut.report_pop_valid) check_core_edge("report fifo valid");
  always @(u_dut.report_pop_entry)
    if (u_dut.report_pop_valid === 1'b1) check_core_edge("report fifo entry");

  // readiness after a reset
  //
  // Each wait counts rising core edges from the reset edge, read in the
  // middle of a core cycle, where no output of the core side moves.
  //
  // A core edge in the same simulation step as a release counts before it,
  // as the registers of the core take it, whichever of the two the simulator
  // runs first. The count is therefore read at the next falling core edge.
  task automatic edges_before(input realtime release_time, output longint cycle);
    @(negedge clk);
    cycle = core_edge_time > release_time ? core_cycle - 1 : core_cycle;
  endtask

  task automatic wait_domain_ready(input bit transmit, input longint release_cycle,
                                   output int edges);
    logic ready;
    do begin
      @(negedge clk);
      edges = int'(core_cycle - release_cycle);
      ready = transmit ? tx_domain_ready : rx_domain_ready;
    end while (ready !== 1'b1 && edges < ReadyLimitEdges);
    if (ready !== 1'b1)
      fail($sformatf("%s not ready 2.048 us after the release", transmit ? "transmit" : "receive"));
  endtask

  // readiness falls at the second or third core edge after a reset falls
  task automatic wait_domain_down(input bit transmit, input longint fall_cycle);
    logic ready;
    int   edges;
    do begin
      @(negedge clk);
      edges = int'(core_cycle - fall_cycle);
      ready = transmit ? tx_domain_ready : rx_domain_ready;
    end while (ready !== 1'b0 && edges < 3);
    if (ready !== 1'b0 || edges < 2)
      fail($sformatf("%s readiness fell at core edge %0d after the reset",
                     transmit ? "transmit" : "receive", edges));
  endtask

  task automatic check_edges(input string path, input int edges, input int first, input int last);
    $display("bdc_mac_tb: %s at core edge %0d", path, edges);
    if (edges < first || edges > last)
      fail($sformatf("%s at core edge %0d, expected %0d to %0d", path, edges, first, last));
  endtask

  task automatic check_stats(input string where);
    repeat (8) @(posedge clk);
    if (stats != counted) begin
      fail($sformatf("%s: statistics differ", where));
      $display(
          "  dut    out %0d/%0d in %0d/%0d fcs %0d runt %0d over %0d err %0d abort %0d ovf %0d late %0d",
          stats.frames_out, stats.bytes_out, stats.frames_in, stats.bytes_in, stats.fcs_errors,
          stats.runts, stats.oversize, stats.rx_errors, stats.aborted, stats.overflows, stats.late);
      $display(
          "  model  out %0d/%0d in %0d/%0d fcs %0d runt %0d over %0d err %0d abort %0d ovf %0d late %0d",
          counted.frames_out, counted.bytes_out, counted.frames_in, counted.bytes_in,
          counted.fcs_errors, counted.runts, counted.oversize, counted.rx_errors, counted.aborted,
          counted.overflows, counted.late);
    end
  endtask

  task automatic wait_rx_done();
    wait_rx_stream(0);
    while (rx_expected.size() != 0) begin
      @(posedge clk);
      if (rx_expected.size() != 0 && rx_expected[0].may_vanish && rx_stream.size() == 0
          && core_cycle - last_progress > 20000) begin
        void'(rx_expected.pop_front());
        rx_vanished++;
      end
    end
  endtask

  // random receive traffic: every length from 60 to 1514 bytes, and the error kinds among them
  task automatic rx_every_length();
    int order[$];
    for (int length = 60; length <= 1514; length++) order.push_back(length);
    for (int i = order.size() - 1; i > 0; i--) begin
      int j;
      int swap;
      j = pick(0, i);
      swap = order[i];
      order[i] = order[j];
      order[j] = swap;
    end
    foreach (order[i]) begin
      int choice;
      wait_rx_stream(4000);
      send_rx(RX_GOOD, order[i] + 4, pick(1, 7), pick(1, 24));
      choice = pick(0, 15);
      case (choice)
        0: send_rx(RX_BAD_FCS, pick(64, 1518), pick(1, 7), pick(1, 24));
        1: send_rx(RX_ERROR, pick(64, 1518), pick(1, 7), pick(1, 24));
        2: send_rx(RX_GOOD, pick(0, 63), pick(1, 7), pick(1, 24));
        3: send_rx(RX_GOOD, pick(1519, 1700), pick(1, 7), pick(1, 24));
        4: send_rx(RX_CUT, pick(64, 600), pick(1, 7), pick(1, 24));
        5:
        send_rx(rx_kind_e'(pick(RX_LONG_PREAMBLE, RX_NO_SFD)), pick(64, 300), pick(1, 7), pick(1, 24
                ));
        default: ;
      endcase
    end
  endtask

  task automatic rx_random(input int frames);
    for (int n = 0; n < frames; n++) begin
      wait_rx_stream(4000);
      case (pick(
          0, 7
      ))
        0: send_rx(RX_BAD_FCS, pick(64, 1518), pick(1, 7), pick(1, 24));
        1: send_rx(RX_ERROR, pick(64, 1518), pick(1, 7), pick(1, 24));
        2: send_rx(RX_GOOD, pick(0, 63), pick(1, 7), pick(1, 24));
        3: send_rx(RX_CUT, pick(64, 600), pick(1, 7), pick(1, 24));
        default: send_rx(RX_GOOD, pick(64, 1518), pick(1, 7), pick(1, 24));
      endcase
    end
  endtask

  // random transmit traffic, mostly untimed, with timed frames launched from an idle port
  task automatic tx_random(input int frames);
    int lengths[$] = '{60, 61, 62, 63, 64, 65, 1511, 1512, 1513, 1514};
    for (int n = 0; n < frames; n++) begin
      int       length;
      tx_expect frame;
      length = n < lengths.size() ? lengths[n] : pick(60, 1514);
      if (pick(0, 7) == 0) begin
        wait_tx_idle();
        frame = make_tx(length, 1'b1, tx_count + pick(20, 400), OUTCOME_LAUNCHED);
      end else begin
        frame = make_tx(length, 1'b0, 32'd0, OUTCOME_LAUNCHED);
      end
      push_tx(frame);
      if (pick(0, 9) == 0) repeat (pick(1, 3000)) @(posedge clk);
    end
  endtask

  task automatic timed_cases();
    tx_expect        frame;
    logic     [31:0] launch;
    int              length;

    // back to back on the exact gap, then one byte of gap short
    wait_tx_idle();
    launch = tx_count + 200;
    length = 60;
    for (int i = 0; i < 4; i++) begin
      frame = make_tx(length, 1'b1, launch, OUTCOME_LAUNCHED);
      push_tx(frame, -1, 0, 1);
      launch += 32'(8 + length + 4 + 12);
      length = pick(60, 70);
    end
    frame = make_tx(length, 1'b1, launch - 1, OUTCOME_LATE);
    push_tx(frame, -1, 0, 1);
    frame = make_tx(64, 1'b1, launch + 100, OUTCOME_LAUNCHED);
    push_tx(frame, -1, 0, 1);
    wait_tx_idle();

    // count already passed, and a count half the counter away
    frame = make_tx(100, 1'b1, tx_count - pick(1, 1000), OUTCOME_LATE);
    push_tx(frame);
    frame = make_tx(100, 1'b1, tx_count + 32'h8000_0000 + 1000, OUTCOME_LATE);
    push_tx(frame);
    frame = make_tx(80, 1'b0, 32'd0, OUTCOME_LAUNCHED);
    push_tx(frame);
    wait_tx_idle();

    // a timed frame behind a long one that it would overlap
    frame = make_tx(1500, 1'b0, 32'd0, OUTCOME_LAUNCHED);
    fork
      push_tx(frame);
      begin
        repeat (200) @(posedge clk);
        frame = make_tx(60, 1'b1, tx_count + 200, OUTCOME_LATE);
      end
    join
    push_tx(frame);
    wait_tx_idle();

    // underrun after three words, then a clean frame
    frame = make_tx(400, 1'b0, 32'd0, OUTCOME_ABORTED);
    push_tx(frame, 3, 400);
    frame = make_tx(120, 1'b0, 32'd0, OUTCOME_LAUNCHED);
    push_tx(frame);
    wait_tx_idle();
  endtask

  // Every frame is delivered whole, as an overflowed prefix, or as a stub when
  // the fifo was full from its start to its end, and none vanishes.
  task automatic overflow_case();
    int overflow_before;
    int stubs_before;
    int delivered_before;
    rx_ready_mode = READY_STALLED;
    delivered_before = rx_delivered;
    for (int i = 0; i < 6; i++) begin
      rx_expect expect_frame;
      expect_frame = stream_frame(RX_GOOD, pick(200, 1000), 7);
      expect_frame.may_overflow = 1'b1;
      rx_expected.push_back(expect_frame);
      stream_idle(pick(12, 30));
    end
    wait_rx_stream(0);
    repeat (200) @(posedge clk);
    overflow_before = rx_overflowed;
    stubs_before = rx_stubs;
    rx_ready_mode = READY_RANDOM;
    wait_rx_done();
    if (rx_overflowed == overflow_before) fail("no overflow seen with the receive side stalled");
    if (rx_stubs - stubs_before < 3) fail("fewer than three frames met a full fifo to their end");
    if (rx_delivered - delivered_before != 6) begin
      fail($sformatf("%0d of 6 frames delivered after a full fifo", rx_delivered - delivered_before));
    end
    // a good frame after the overflow
    send_rx(RX_GOOD, 300, 7, 20);
    wait_rx_done();
  endtask

  task automatic clear_cases();
    rx_expect expect_frame;
    rx_ready_mode = READY_ALWAYS;

    // clear on the cycle the increment lands keeps it
    check_stats("before clear");
    expect_frame = stream_frame(RX_GOOD, 100, 7);
    expect_frame.clear_at_end = 1'b1;
    expect_frame.clear_delay = 0;
    rx_expected.push_back(expect_frame);
    stream_idle(20);
    wait_rx_done();
    counted = '0;
    counted.frames_in = 1;
    counted.bytes_in = 100;
    check_stats("clear with increment");

    // clear one cycle after the increment drops it
    expect_frame = stream_frame(RX_GOOD, 100, 7);
    expect_frame.clear_at_end = 1'b1;
    expect_frame.clear_delay = 1;
    rx_expected.push_back(expect_frame);
    stream_idle(20);
    wait_rx_done();
    counted = '0;
    check_stats("clear after increment");
    rx_ready_mode = READY_RANDOM;
  endtask

  task automatic rx_reset_case();
    rx_expect cut;
    rx_expect first;
    rx_symbol_t reset_symbol;
    int low_before;
    int down_before;
    int edges;
    longint release_cycle;

    wait_rx_done();
    cut = stream_frame(RX_GOOD, 1200, 7, 1'b1);
    cut.prefix_only = 1'b1;
    cut.may_vanish = 1'b1;
    rx_expected.push_back(cut);
    wait_rx_stream(600);
    low_before = link_low_cycles;
    down_before = rx_down_cycles;

    // Reset mid-frame, then a frame whose gmii_rx_dv rises in the first
    // receive cycle after the release. It starts before the port is ready,
    // so it must not reach the core or the counters ("Interface", Receive
    // reset), and it is expected nowhere.
    rx_stream.delete();
    reset_symbol = symbol(1'b1, 8'h33);
    reset_symbol.rst_n = 1'b0;
    repeat (pick(1, 5)) rx_stream.push_back(reset_symbol);
    reset_symbol = symbol(1'b0, 8'h00);
    reset_symbol.rst_n = 1'b0;
    rx_stream.push_back(reset_symbol);
    void'(stream_frame(RX_GOOD, pick(64, 200), pick(1, 7)));
    stream_idle(20);
    @(posedge gmii_rx_rst_n);
    edges_before($realtime, release_cycle);
    wait_domain_ready(1'b0, release_cycle, edges);
    check_edges("receive reset release to rx_domain_ready", edges, RxReadyFirst, RxReadyLast);
    wait_rx_done();

    // again between frames, and a frame with the shortest preamble in the
    // first receive cycle after the port is ready
    repeat (pick(2, 6)) rx_stream.push_back(reset_symbol);
    @(posedge gmii_rx_rst_n);
    edges_before($realtime, release_cycle);
    wait_domain_ready(1'b0, release_cycle, edges);
    check_edges("receive reset release to rx_domain_ready", edges, RxReadyFirst, RxReadyLast);
    first = stream_frame(RX_GOOD, 200, 1);
    rx_expected.push_back(first);
    stream_idle(20);
    wait_rx_done();
    if (rx_down_cycles == down_before)
      fail("receive side reported ready while it was in reset");
    if (link_low_cycles != low_before)
      fail("a receive reset changed the link seen by the core");
  endtask

  // a receive reset of 1 ns between two core edges, in mid-frame
  task automatic short_rx_reset_case();
    rx_expect cut;
    int down_before;

    wait_rx_done();
    cut = stream_frame(RX_GOOD, 1200, 7, 1'b1);
    cut.prefix_only = 1'b1;
    cut.may_vanish = 1'b1;
    rx_expected.push_back(cut);
    stream_idle(pick(12, 30));
    wait_rx_stream(700);
    down_before = rx_down_cycles;
    @(posedge clk);
    #0.4;
    rx_pulse_n = 1'b0;
    #1.0;
    rx_pulse_n = 1'b1;
    repeat (3) send_rx(RX_GOOD, pick(64, 300), pick(1, 7), pick(12, 30));
    wait_rx_done();
    if (rx_down_cycles == down_before) fail("a receive reset of 1 ns was not seen by the core");
  endtask

  // a transmit reset of 1 ns between two core edges, with frames before and after it
  task automatic short_tx_reset_case();
    int     down_before;
    int     edges;
    longint fall_cycle;
    longint release_cycle;

    wait_tx_idle();
    down_before = tx_down_cycles;
    @(posedge clk);
    #0.4;
    fall_cycle = core_cycle;
    fork
      begin
        tx_pulse_n = 1'b0;
        #1.0;
        tx_pulse_n = 1'b1;
        release_cycle = core_cycle;
      end
      wait_domain_down(1'b1, fall_cycle);
    join
    wait_domain_ready(1'b1, release_cycle, edges);
    tx_random(4);
    wait_tx_idle();
    if (tx_down_cycles - down_before < 2)
      fail($sformatf("a transmit reset of 1 ns held tx_domain_ready low for %0d core cycles",
                     tx_down_cycles - down_before));
  endtask

  // The core side takes words until it sees a transmit reset, at the second
  // or third core edge after the fall. A frame begun in that window is
  // flushed: no byte of it reaches the pins and it gets no report, which the
  // pin monitor and report checker would flag, since it is expected nowhere.
  task automatic tx_window_case();
    tx_expect frame;
    tx_expect after;
    longint   release_cycle;
    int       taken;
    int       edges;
    logic     accepted;

    wait_tx_idle();
    frame = make_tx(200, 1'b0, 32'd0, OUTCOME_LAUNCHED);
    @(posedge clk);
    tx_valid <= 1'b1;
    tx_word  <= tx_frame_word(frame, 0);
    #0.4;
    gmii_tx_rst_n = 1'b0;
    taken = 0;
    do begin
      @(negedge clk);
      accepted = tx_ready;
      @(posedge clk);
      if (accepted) begin
        taken++;
        tx_word <= tx_frame_word(frame, taken);
      end
    end while (accepted && taken < 4);
    tx_valid <= 1'b0;
    if (taken < 2 || taken > 3)
      fail($sformatf("%0d words taken after the transmit reset fell, expected 2 or 3", taken));

    repeat (pick(2, 5)) @(posedge gmii_tx_clk);
    gmii_tx_rst_n <= 1'b1;
    edges_before($realtime, release_cycle);
    wait_domain_ready(1'b1, release_cycle, edges);
    check_edges("transmit reset release to tx_domain_ready", edges, TxReadyFirst, TxReadyLast);
    after = make_tx(80, 1'b0, 32'd0, OUTCOME_LAUNCHED);
    push_tx(after);
    wait_tx_idle();
  endtask

  // frames whose first byte is the sfd, one idle byte apart at the end
  task automatic no_preamble_case();
    wait_rx_done();
    for (int i = 0; i < 3; i++) send_rx(RX_NO_PREAMBLE, pick(64, 400), 0, pick(1, 24));
    send_rx(RX_GOOD, 96, 1, 1);
    send_rx(RX_NO_PREAMBLE, 96, 0, 1);
    send_rx(RX_NO_PREAMBLE, 96, 0, 20);
    wait_rx_done();
  endtask

  // frames that start while the receiver is not enabled are ignored and not
  // counted, one in progress when it is enabled included
  task automatic rx_enable_case();
    wait_rx_done();
    rx_enable_set <= 1'b0;
    repeat (4) @(posedge gmii_rx_clk);
    void'(stream_frame(RX_GOOD, 200, 7));
    stream_idle(pick(1, 24));
    void'(stream_frame(RX_BAD_FCS, 300, 3));
    stream_idle(pick(1, 24));
    void'(stream_frame(RX_NO_PREAMBLE, 100, 0));
    stream_idle(pick(1, 24));
    void'(stream_frame(RX_GOOD, 40, 2));
    stream_idle(pick(1, 24));
    void'(stream_frame(RX_GOOD, 1200, 7, 1'b1));
    wait_rx_stream(600);
    rx_enable_set <= 1'b1;
    stream_idle(pick(1, 24));
    for (int i = 0; i < 4; i++) send_rx(RX_GOOD, pick(64, 400), pick(0, 7), pick(1, 24));
    wait_rx_done();
  endtask

  task automatic tx_reset_case();
    tx_expect frame;
    tx_expect first;
    int wait_cycles;

    wait_tx_idle();
    frame = make_tx(1400, 1'b0, 32'd0, OUTCOME_LAUNCHED);
    fork
      push_tx(frame);
      begin
        while (!tx_in_burst) @(posedge gmii_tx_clk);
        repeat (pick(20, 300)) @(posedge gmii_tx_clk);
        tx_cut_allowed <= 1'b1;
        tx_cut_kind = 2;
        tx_abandon <= 1'b1;
        gmii_tx_rst_n <= 1'b0;
        repeat (pick(2, 5)) @(posedge gmii_tx_clk);
      end
    join
    // let the cut burst end and be checked against its frame
    repeat (8) @(posedge gmii_tx_clk);
    tx_reports.delete();
    tx_pins.delete();
    tx_abandon <= 1'b0;
    first = make_tx(90, 1'b0, 32'd0, OUTCOME_LAUNCHED);
    fork
      begin
        @(posedge clk);
        push_tx(first);
      end
      begin
        repeat (4) @(posedge gmii_tx_clk);
        gmii_tx_rst_n <= 1'b1;
        edges_before($realtime, tx_release_cycle);
      end
    join
    wait_cycles = tx_accept_after_release;
    wait_tx_idle();
    tx_cut_allowed <= 1'b0;
    check_edges("transmit reset release to first word taken", wait_cycles, TxWordFirst, TxWordLast);
  endtask

  task automatic core_reset_case();
    tx_expect frame;
    tx_expect first;
    rx_expect cut;
    rx_expect rx_first;
    longint   release_cycle;
    realtime  release_time;
    int       ready_wait;
    int       ready_edges;

    wait_tx_idle();
    wait_rx_done();
    cut = stream_frame(RX_GOOD, 1400, 7, 1'b1);
    cut.may_vanish = 1'b1;
    cut.prefix_only = 1'b1;
    frame = make_tx(1400, 1'b0, 32'd0, OUTCOME_LAUNCHED);
    fork
      push_tx(frame);
      begin
        while (!tx_in_burst) @(posedge clk);
        wait_rx_stream(700);
        repeat (pick(1, 100)) @(posedge clk);
        tx_cut_allowed <= 1'b1;
        tx_cut_kind = 1;
        tx_abandon <= 1'b1;
        rst_n <= 1'b0;
        rx_stream.delete();
        counted = '0;
        repeat (pick(3, 12)) @(posedge clk);
      end
    join
    // let the cut burst end and be checked against its frame
    repeat (8) @(posedge gmii_tx_clk);
    tx_reports.delete();
    tx_pins.delete();
    rx_expected.delete();
    tx_abandon <= 1'b0;

    // Release, then a frame on each side at once. The received one has its
    // gmii_rx_dv rise in the first receive cycle after the release, before
    // the port is ready, so it must not reach the core or the counters and is
    // expected nowhere. The next follows it once the port is ready.
    rst_n <= 1'b1;
    release_time = $realtime;
    void'(stream_frame(RX_GOOD, pick(64, 200), pick(1, 7)));
    stream_idle(20);
    edges_before(release_time, release_cycle);
    tx_release_cycle = release_cycle;
    first = make_tx(70, 1'b0, 32'd0, OUTCOME_LAUNCHED);
    fork
      push_tx(first);
      begin
        wait_domain_ready(1'b0, release_cycle, ready_edges);
        check_edges("core reset release to rx_domain_ready", ready_edges, CoreRxReadyFirst,
                    CoreRxReadyLast);
        rx_first = stream_frame(RX_GOOD, 150, 1);
        rx_expected.push_back(rx_first);
        stream_idle(20);
      end
    join
    ready_wait = tx_accept_after_release;
    wait_tx_idle();
    wait_rx_done();
    tx_cut_allowed <= 1'b0;
    check_edges("core reset release to first word taken", ready_wait, CoreWordEdge, CoreWordEdge);
  endtask

  initial begin
    int     value;
    int     start_edges;
    longint start_release;

    // a falling edge on every reset, whatever the start state
    rst_n = 1'b1;
    gmii_tx_rst_n = 1'b1;
    gmii_rx_rst_n = 1'b1;
    rx_pulse_n = 1'b1;
    tx_pulse_n = 1'b1;
    rx_enable_set = 1'b1;
    edge_monitor_on = 1'b0;
    #0.1;
    rst_n = 1'b0;
    gmii_tx_rst_n = 1'b0;
    gmii_rx_rst_n = 1'b0;

    if (!$value$plusargs("seed=%d", value)) value = 1;
    seed = value;
    random_state = tb_seed(seed, 3);
    rx_ppm = int'(tb_seed(seed, 5) % 201) - 100;
    rx_half = 4.0 * (1.0 + real'(rx_ppm) * 1.0e-6);

    if (crc32('{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39}, 9) != 32'hCBF4_3926)
      $fatal(1, "bdc_mac_tb: testbench crc self-check failed");

    core_cycle = 0;
    last_progress = 0;
    errors = 0;
    counted = '0;
    tx_count = 32'hFFFF_F000 + (tb_seed(seed, 7) % 32'h800);
    rx_count = tb_seed(seed, 8);
    tx_valid = 1'b0;
    tx_word = '0;
    stats_clear = 1'b0;
    clear_countdown = 0;
    rx_ready_mode = READY_RANDOM;
    tx_abandon = 1'b0;
    tx_next_id = 8'd0;
    tx_in_burst = 1'b0;
    tx_burst_error = 1'b0;
    tx_idle_run = 0;
    tx_cut_allowed = 1'b0;
    tx_cut_kind = 0;
    tx_error_bytes = 0;
    tx_last_error = 1'b0;
    tx_burst_end = '0;
    core_reset_count = '0;
    tx_core_cuts = 0;
    tx_reset_cuts = 0;
    tx_gap_known = 1'b0;
    report_latency_min = 1 << 30;
    report_latency_max = 0;
    tx_release_cycle = -1;
    rx_frame_index = 0;
    rx_stubs = 0;
    link_low_cycles = 0;
    rx_down_cycles = 0;
    tx_down_cycles = 0;
    begin
      rx_symbol_t held;
      held = symbol(1'b0, 8'h00);
      held.rst_n = 1'b0;
      repeat (10) rx_stream.push_back(held);
    end
    $display("bdc_mac_tb: seed %0d, receive clock %0d ppm", seed, rx_ppm);

    // start-up: each side ready within 2.048 us of its last release
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge gmii_tx_clk);
    gmii_tx_rst_n <= 1'b1;
    start_release = core_cycle;
    wait_domain_ready(1'b1, start_release, start_edges);
    while (gmii_rx_rst_n !== 1'b1) @(posedge gmii_rx_clk);
    wait_domain_ready(1'b0, rx_release_cycle > start_release ? rx_release_cycle : start_release,
                      start_edges);
    repeat (10) @(posedge clk);
    edge_monitor_on = 1'b1;

    no_preamble_case();
    check_stats("no preamble");

    rx_enable_case();
    check_stats("receiver not enabled");

    // mixed traffic both ways
    fork
      rx_every_length();
      tx_random(300);
    join
    wait_rx_done();
    wait_tx_idle();
    check_stats("random traffic");
    $display("bdc_mac_tb: random traffic done, %0d received, %0d launched", rx_delivered,
             tx_launched);

    timed_cases();
    check_stats("timed launches");

    overflow_case();
    check_stats("overflow");

    clear_cases();

    // resets of one domain with traffic on the other
    fork
      rx_reset_case();
      tx_random(6);
    join
    short_rx_reset_case();
    short_tx_reset_case();
    tx_window_case();
    wait_tx_idle();
    fork
      tx_reset_case();
      for (int i = 0; i < 20; i++) send_rx(RX_GOOD, pick(64, 800), pick(1, 7), pick(1, 20));
    join
    wait_rx_done();
    check_stats("domain resets");

    core_reset_case();
    fork
      rx_random(200);
      tx_random(20);
    join
    wait_rx_done();
    wait_tx_idle();
    check_stats("after core reset");

    $display(
        "bdc_mac_tb: received %0d (overflowed %0d, vanished %0d, cut %0d), launched %0d, late %0d, aborted %0d",
        rx_delivered, rx_overflowed, rx_vanished, rx_truncated_cut, tx_launched, tx_late,
        tx_aborted);
    $display("bdc_mac_tb: 60-byte push to an idle port to report %0d..%0d core cycles",
             report_latency_min, report_latency_max);
    $display("bdc_mac_tb: frames cut by a core reset %0d, by a transmit reset %0d", tx_core_cuts,
             tx_reset_cuts);
    if (tx_late < 4 || tx_aborted < 1 || rx_overflowed < 1 || tx_core_cuts < 1 ||
        tx_reset_cuts < 1)
      fail("a directed case did not happen");
    if (errors == 0) $display("PASS bdc_mac_tb seed %0d", seed);
    else $display("FAIL bdc_mac_tb seed %0d errors %0d", seed, errors);
    $finish;
  end

endmodule
