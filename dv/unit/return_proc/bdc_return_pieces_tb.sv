// The stimulus counts in int from narrower fields, which widens on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module bdc_return_pieces_tb;

  import bdc_pkg::*;

  `include "bdc_common_tb_random.svh"

  localparam int unsigned GuardNs = 1000;
  localparam int unsigned FastCycleNs = 31_250;
  localparam int unsigned WireExtra = 24;
  localparam int unsigned Margin = 40;
  localparam longint Watchdog = 3_000_000;

  logic          clk;
  logic          rst_n;
  longint        cycle_count;
  logic   [63:0] now_ns;
  int            seed;
  logic   [31:0] state;
  int            errors;
  int            pieces_seen;
  int            frames_seen;

  bdc_tb_core_clock u_clock (
      .clk        (clk),
      .cycle_count(cycle_count),
      .now_ns     (now_ns)
  );

  function automatic int unsigned random_below(int unsigned limit);
    return (limit == 0) ? 0 : tb_random(state) % limit;
  endfunction

  function automatic void fail(string message);
    errors++;
    $display("FAIL %0t cycle %0d: %s", $time, cycle_count, message);
  endfunction

  logic                         enable;
  logic        [          31:0] gap_ns;
  logic        [    COPIES-1:0] room_valid;
  logic        [          31:0] room_ns    [COPIES];
  logic                         in_valid;
  logic                         in_ready;
  logic                         store_free;
  bdc_word_t                    in_word;
  bdc_catch_t                   in_info;
  logic                         out_valid;
  logic                         out_ready;
  bdc_word_t                    out_word;
  bdc_catch_t                   out_info;
  logic                         out_sent;

  bdc_return_pieces #(
      .catch_t(bdc_catch_t),
      .word_t (bdc_word_t)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (enable),
      .now_low_ns   (now_ns[31:0]),
      .epoch        ('0),
      .fast_cycle_ns(32'(FastCycleNs)),
      .slow_multiple(16'd1),
      .gap_ns       (gap_ns),
      .guard_ns     (32'(GuardNs)),
      .room_valid   (room_valid),
      .room_ns      (room_ns),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in_word      (in_word),
      .in_info      (in_info),
      .store_free   (store_free),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .out_word     (out_word),
      .out_info     (out_info),
      .out_sent     (out_sent)
  );

  // the caught copy: header, then datagrams with random lengths and data

  byte unsigned frame[$];
  int           ends[$];
  int           frame_bytes;

  function automatic void make_frame(int datagrams, int max_data, bit cyclic);
    int area;
    frame.delete();
    ends.delete();
    for (int i = 0; i < 22; i++) frame.push_back(8'(random_below(256)));
    frame[11] = 8'h07;
    area = 0;
    for (int d = 0; d < datagrams; d++) begin
      int out_len;
      int in_len;
      out_len = random_below(max_data + 1);
      in_len = random_below(max_data + 1);
      frame.push_back(8'(CMD_LOG_RW));
      frame.push_back(d + 1 < datagrams ? 8'h80 : 8'h00);
      for (int i = 0; i < 4; i++) frame.push_back(8'(random_below(256)));
      frame.push_back(8'(out_len));
      frame.push_back(8'(out_len >> 8));
      frame.push_back(8'(in_len));
      frame.push_back(8'(in_len >> 8));
      for (int i = 0; i < out_len + in_len + 2; i++) frame.push_back(8'(random_below(256)));
      area += 12 + out_len + in_len;
      ends.push_back(22 + area);
    end
    frame[18] = 8'(area);
    frame[19] = {cyclic, 1'b0, 3'b000, 3'(area >> 8)};
    while (frame.size() < 60) frame.push_back(8'h00);
    frame_bytes = frame.size();
  endfunction

  function automatic int wire_bytes(int bytes);
    return (bytes < 60 ? 60 : bytes) + WireExtra;
  endfunction

  // the return processor passes a caught copy only while the store is free,
  // so the store must be free between frames and never while it holds one
  always @(negedge clk) begin
    if (rst_n && store_free && !in_ready) fail("store free but not ready for a caught copy");
  end

  task automatic send_frame(bit cyclic, bit time_dgs, int port);
    int words;
    int waited;
    words = (frame_bytes + 3) / 4;
    @(negedge clk);
    waited = 0;
    while (!store_free && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    if (!store_free) fail("store not free after the last frame was finished");
    in_info = '0;
    in_info.tag.tag = 10'(random_below(1024));
    in_info.tag.gen = 4'(random_below(16));
    in_info.port = 1'(port);
    in_info.bytes = LEN_W'(frame_bytes);
    in_info.time_dgs = time_dgs;
    in_info.cuttable = cyclic;
    for (int w = 0; w < words; w++) begin
      in_valid = 1'b1;
      in_word = '0;
      for (int b = 0; b < 4; b++) begin
        if (4 * w + b < frame_bytes) in_word.data[8*b+:8] = frame[4*w+b];
      end
      in_word.sof = w == 0;
      in_word.eof = w == words - 1;
      in_word.bytes = (w == words - 1 && frame_bytes % 4 != 0) ? 3'(frame_bytes % 4) : 3'd4;
      do @(posedge clk); while (!in_ready);
      @(negedge clk);
      // a frame that can never be forwarded is dropped at its last word
      if (store_free && w < words - 1) begin
        fail($sformatf("store free with word %0d of a frame taken", w));
      end
    end
    in_valid = 1'b0;
  endtask

  // one piece off the gate's side, every word compared with the caught copy
  task automatic take_piece(input int first, input int last, input bit whole, input bit sent,
                            input int limit_cycles, output bit seen);
    byte unsigned expected[$];
    int area;
    int bytes;
    int words;
    longint started;
    seen = 1'b0;
    started = cycle_count;
    @(negedge clk);
    while (!out_valid && cycle_count - started < limit_cycles) @(negedge clk);
    if (!out_valid) return;
    seen = 1'b1;
    if (whole) begin
      expected = frame;
    end else begin
      int start;
      start = first == 0 ? 22 : ends[first-1];
      area = ends[last] - start;
      for (int i = 0; i < 22; i++) expected.push_back(frame[i]);
      expected[18] = 8'(area);
      expected[19] = {frame[19][7:3], 3'(area >> 8)};
      for (int i = 0; i < area; i++) expected.push_back(frame[start+i]);
      while (expected.size() < 60) expected.push_back(8'h00);
    end
    bytes = expected.size();
    words = (bytes + 3) / 4;
    if (int'(out_info.bytes) != bytes || int'(out_info.first) != first ||
        out_info.more != (!whole && last + 1 < ends.size())) begin
      fail($sformatf("piece %0d..%0d: bytes %0d first %0d more %0d, expected %0d %0d %0d", first, last,
                     out_info.bytes, out_info.first, out_info.more, bytes, first,
                     !whole && last + 1 < ends.size()));
    end
    if (out_info.time_dgs && out_info.first != 0) fail("time datagrams marked in a later piece");
    if (out_info.more && store_free) fail("store free with a piece still to come");
    for (int w = 0; w < words; w++) begin
      logic [31:0] want;
      while (!out_valid) @(negedge clk);
      want = '0;
      for (int b = 0; b < 4; b++) if (4 * w + b < bytes) want[8*b+:8] = expected[4*w+b];
      if (out_word.data !== want || out_word.sof != (w == 0) || out_word.eof != (w == words - 1)) begin
        fail($sformatf("piece %0d..%0d word %0d: %h sof %0d eof %0d, expected %h", first, last, w,
                       out_word.data, out_word.sof, out_word.eof, want));
      end
      out_sent = sent;
      out_ready = 1'b1;
      @(negedge clk);
      out_ready = 1'b0;
    end
    pieces_seen++;
  endtask

  // cut expected for a room: as many datagrams from first as fit, at least one
  function automatic int expected_last(int first, int room_bytes);
    int start;
    int last;
    start = first == 0 ? 22 : ends[first-1];
    last = -1;
    for (int d = first; d < ends.size(); d++) begin
      if (wire_bytes(22 + ends[d] - start) + Margin <= room_bytes) last = d;
      else break;
    end
    return last;
  endfunction

  // a frame cut at a fixed room until its last datagram has left
  task automatic run_cut(int room_bytes, int port);
    int first;
    first = 0;
    room_ns[1-port] = 32'(8 * room_bytes + random_below(8));
    room_valid[1-port] = 1'b1;
    room_ns[port] = '0;
    room_valid[port] = 1'b0;
    send_frame(1'b1, 1'b0, port);
    while (first < ends.size()) begin
      int last;
      bit seen;
      last = expected_last(first, room_bytes);
      // a later datagram longer than the window: the room grows to the rest
      if (last < first) begin
        room_bytes = wire_bytes(22 + ends[ends.size()-1] - ends[first-1]) + Margin;
        room_ns[1-port] = 32'(8 * room_bytes);
        last = ends.size() - 1;
      end
      take_piece(first, last, 1'b0, 1'b1, 4000, seen);
      if (!seen) begin
        fail($sformatf("no piece from datagram %0d at a room of %0d bytes", first, room_bytes));
        return;
      end
      first = last + 1;
    end
    frames_seen++;
  endtask

  // every window from the first datagram alone to the whole frame
  task automatic sweep_windows(int datagrams, int max_data);
    make_frame(datagrams, max_data, 1'b1);
    // just short of the whole frame, so that it is cut
    gap_ns = 32'(8 * wire_bytes(frame_bytes) + GuardNs - 1);
    for (int count = 1; count <= datagrams; count++) begin
      int need;
      need = wire_bytes(ends[count-1]) + Margin;
      run_cut(need, random_below(2));
      if (count > 1) run_cut(need - 1, random_below(2));
    end
  endtask

  // a frame that fits the largest gap, a system frame, and a frame of
  // another unit all leave whole
  task automatic whole_frames();
    bit seen;
    room_valid = '1;
    room_ns = '{32'(20_000), 32'(20_000)};
    make_frame(6, 40, 1'b1);
    gap_ns = 32'(8 * wire_bytes(frame_bytes)) + GuardNs;
    send_frame(1'b1, 1'b0, 0);
    take_piece(0, ends.size() - 1, 1'b1, 1'b1, 4000, seen);
    if (!seen) fail("frame that fits the gap not offered");
    gap_ns = 32'd20_000;
    make_frame(6, 40, 1'b1);
    send_frame(1'b1, 1'b1, 1);
    take_piece(0, ends.size() - 1, 1'b1, 1'b1, 4000, seen);
    if (!seen) fail("system frame not offered whole");
    make_frame(6, 40, 1'b0);
    send_frame(1'b0, 1'b0, 0);
    take_piece(0, ends.size() - 1, 1'b1, 1'b1, 4000, seen);
    if (!seen) fail("frame of another unit not offered whole");
  endtask

  // a frame with no room for its next datagram for a slow cycle is given up,
  // and so is one whose piece the gate drains
  task automatic given_up();
    bit seen;
    int last;
    make_frame(12, 50, 1'b1);
    gap_ns = 32'(8 * wire_bytes(frame_bytes) + GuardNs - 1);
    room_valid = '1;
    room_ns = '{32'(8 * (wire_bytes(ends[1]) + Margin)), 32'(8 * (wire_bytes(ends[1]) + Margin))};
    send_frame(1'b1, 1'b0, 0);
    last = expected_last(0, wire_bytes(ends[1]) + Margin);
    take_piece(0, last, 1'b0, 1'b1, 4000, seen);
    if (!seen) fail("first piece not offered");
    room_ns = '{32'd100, 32'd100};
    take_piece(last + 1, last + 1, 1'b0, 1'b1, 2 * FastCycleNs, seen);
    if (seen) fail("piece offered with no room");
    repeat (20) @(posedge clk);
    if (!in_ready) fail("frame not given up after a slow cycle without room");
    make_frame(12, 50, 1'b1);
    room_ns = '{32'(8 * (wire_bytes(ends[1]) + Margin)), 32'(8 * (wire_bytes(ends[1]) + Margin))};
    gap_ns = 32'(8 * wire_bytes(frame_bytes) + GuardNs - 1);
    send_frame(1'b1, 1'b0, 1);
    last = expected_last(0, wire_bytes(ends[1]) + Margin);
    take_piece(0, last, 1'b0, 1'b0, 4000, seen);
    if (!seen) fail("piece to drain not offered");
    take_piece(last + 1, last + 1, 1'b0, 1'b1, 4000, seen);
    if (seen) fail("piece offered after the gate drained the frame");
    if (!in_ready) fail("drained frame still held");

    // a frame whose longest datagram fits no gap, and a frame that is
    // never cut and fits no gap, are dropped before anything leaves
    room_ns = '{32'(20_000), 32'(20_000)};
    make_frame(4, 200, 1'b1);
    gap_ns = 32'(8 * (wire_bytes(22 + 12 + 1) + Margin) + GuardNs);
    send_frame(1'b1, 1'b0, 0);
    take_piece(0, 0, 1'b0, 1'b1, 2000, seen);
    if (seen) fail("piece of a frame whose longest datagram fits no gap");
    if (!in_ready) fail("frame whose longest datagram fits no gap still held");
    make_frame(4, 200, 1'b0);
    send_frame(1'b0, 1'b0, 1);
    take_piece(0, 3, 1'b1, 1'b1, 2000, seen);
    if (seen) fail("frame of another unit offered though it fits no gap");
    if (!in_ready) fail("frame of another unit that fits no gap still held");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    state = tb_seed(seed, 0);
    errors = 0;
    pieces_seen = 0;
    frames_seen = 0;
    u_clock.start(64'd1_000_000);
    enable = 1'b1;
    gap_ns = '0;
    room_valid = '0;
    room_ns = '{default: '0};
    in_valid = 1'b0;
    in_word = '0;
    in_info = '0;
    out_ready = 1'b0;
    out_sent = 1'b0;
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // short datagrams, pieces padded to the minimum frame
    sweep_windows(6, 8);
    // datagrams of every size, and pieces that start past datagram 7
    sweep_windows(10, 120);
    sweep_windows(24, 20);
    whole_frames();
    given_up();

    $display("%0d frames cut into %0d pieces", frames_seen, pieces_seen);
    if (frames_seen == 0) fail("no frame cut");
    if (errors == 0) $display("PASS bdc_return_pieces_tb seed %0d", seed);
    else $display("FAIL bdc_return_pieces_tb seed %0d: %0d errors", seed, errors);
    $finish;
  end

  initial begin
    wait (cycle_count == Watchdog);
    $display("FAIL bdc_return_pieces_tb: watchdog at %0d cycles", Watchdog);
    $finish;
  end

endmodule
