module bdc_image_tb;

  timeunit 1ns; timeprecision 1ps;

  import bdc_pkg::*;

  `include "bdc_image_tb_burst.svh"

  localparam int Rings = 2;
  localparam int ImageBytes = 16384;
  localparam int Lines = ImageBytes / 16;
  localparam int Slots = 64;
  localparam int History = 16;
  localparam int FirstTransferEdges = 1100;
  // an access to a line the copy has not reached waits for that line only
  localparam longint ReturnLatencyBound = 32;

  typedef bdc_image_tb_burst burst_t;

  // knobs, set per test
  int     seed;
  string  test_name;
  longint run_cycles;
  longint watchdog_cycles;
  int     traffic_percent;
  int     backpressure_percent;
  int     builder_percent;
  int     return_percent;
  int     swap_min;
  int     swap_max;
  int     commit_percent;
  int     input_swap_min;
  int     input_swap_max;
  int     reset_interval;
  int     long_burst_percent;
  bit     random_traffic;

  int     failures;
  longint cycle;

  task automatic fail(input string message);
    failures++;
    if (failures <= 20) $display("bdc_image_tb: ERROR at cycle %0d: %s", cycle, message);
  endtask

  // random streams
  logic [31:0] stream_state[16];

  function automatic int unsigned draw(input int stream, input int unsigned range);
    logic [31:0] state;
    state = stream_state[stream];
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    stream_state[stream] = state;
    return (range == 0) ? 0 : state % range;
  endfunction

  function automatic bit chance(input int stream, input int percent);
    return draw(stream, 100) < 32'(percent);
  endfunction

  function automatic logic [31:0] draw_word(input int stream);
    void'(draw(stream, 1));
    return stream_state[stream];
  endfunction

  function automatic logic [127:0] draw_line(input int stream);
    return {draw_word(stream), draw_word(stream), draw_word(stream), draw_word(stream)};
  endfunction

  // clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1.0415 clk = !clk;
  end

  // design under test
  logic              [        3:0] awid = '0;
  logic              [       31:0] awaddr = '0;
  logic              [        7:0] awlen = '0;
  logic              [        2:0] awsize = '0;
  logic              [        1:0] awburst = '0;
  logic                            awvalid = 1'b0;
  logic                            awready;
  logic              [      127:0] wdata = '0;
  logic              [       15:0] wstrb = '0;
  logic                            wlast = 1'b0;
  logic                            wvalid = 1'b0;
  logic                            wready;
  logic              [        3:0] bid;
  logic              [        1:0] bresp;
  logic                            bvalid;
  logic                            bready = 1'b0;
  logic              [        3:0] arid = '0;
  logic              [       31:0] araddr = '0;
  logic              [        7:0] arlen = '0;
  logic              [        2:0] arsize = '0;
  logic              [        1:0] arburst = '0;
  logic                            arvalid = 1'b0;
  logic                            arready;
  logic              [        3:0] rid;
  logic              [      127:0] rdata;
  logic              [        1:0] rresp;
  logic                            rlast;
  logic                            rvalid;
  logic                            rready = 1'b0;

  logic              [  Rings-1:0] image_ready;
  logic              [  Rings-1:0] out_req_valid;
  logic              [  Rings-1:0] out_req_ready;
  bdc_image_req_t                  out_req                [Rings];
  logic              [  Rings-1:0] out_rsp_valid;
  bdc_image_rsp_t                  out_rsp                [Rings];
  logic              [  Rings-1:0] out_busy;
  logic              [  Rings-1:0] out_swap_due;
  logic              [  Rings-1:0] in_req_valid;
  logic              [  Rings-1:0] in_req_ready;
  bdc_image_req_t                  in_req                 [Rings];
  logic              [  Rings-1:0] in_req_status;
  logic              [  Rings-1:0] in_rsp_valid;
  bdc_image_rsp_t                  in_rsp                 [Rings];
  logic              [  Rings-1:0] in_busy;
  logic              [  Rings-1:0] in_swap_due;

  logic              [  Rings-1:0] builder_req_valid = '0;
  logic              [  Rings-1:0] builder_req_ready;
  bdc_image_req_t                  builder_req            [Rings] = '{default: '0};
  logic              [  Rings-1:0] builder_rsp_valid;
  bdc_image_rsp_t                  builder_rsp            [Rings];
  logic              [  Rings-1:0] return_req_valid = '0;
  logic              [  Rings-1:0] return_req_ready;
  bdc_image_req_t                  return_req             [Rings] = '{default: '0};
  logic              [  Rings-1:0] return_rsp_valid;
  bdc_image_rsp_t                  return_rsp             [Rings];
  logic              [  Rings-1:0] status_valid = '0;
  logic              [  Rings-1:0] status_ready;
  logic              [ SLOT_W-1:0] status_slot            [Rings] = '{default: '0};
  bdc_frame_status_t               status_word            [Rings] = '{default: '0};
  logic              [  Rings-1:0] commit = '0;
  logic              [  Rings-1:0] commit_pending;
  logic              [  Rings-1:0] output_swap_valid = '0;
  logic              [  Rings-1:0] output_bank;
  logic              [  Rings-1:0] output_copy_busy;
  logic              [  Rings-1:0] input_swap_valid = '0;
  logic              [  Rings-1:0] input_swap_ready;
  bdc_cycle_event_t                input_swap             [Rings] = '{default: '0};
  logic              [  Rings-1:0] input_bank;
  logic              [  Rings-1:0] input_copy_busy;
  logic              [CYCLE_W-1:0] input_cycle            [Rings];
  logic              [       31:0] input_swaps            [Rings];

  bdc_image_port u_port (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axi_awid        (awid),
      .s_axi_awaddr      (awaddr),
      .s_axi_awlen       (awlen),
      .s_axi_awsize      (awsize),
      .s_axi_awburst     (awburst),
      .s_axi_awlock      (1'b0),
      .s_axi_awcache     (4'b0011),
      .s_axi_awprot      (3'b010),
      .s_axi_awvalid     (awvalid),
      .s_axi_awready     (awready),
      .s_axi_wdata       (wdata),
      .s_axi_wstrb       (wstrb),
      .s_axi_wlast       (wlast),
      .s_axi_wvalid      (wvalid),
      .s_axi_wready      (wready),
      .s_axi_bid         (bid),
      .s_axi_bresp       (bresp),
      .s_axi_bvalid      (bvalid),
      .s_axi_bready      (bready),
      .s_axi_arid        (arid),
      .s_axi_araddr      (araddr),
      .s_axi_arlen       (arlen),
      .s_axi_arsize      (arsize),
      .s_axi_arburst     (arburst),
      .s_axi_arlock      (1'b1),
      .s_axi_arcache     (4'b0011),
      .s_axi_arprot      (3'b010),
      .s_axi_arvalid     (arvalid),
      .s_axi_arready     (arready),
      .s_axi_rid         (rid),
      .s_axi_rdata       (rdata),
      .s_axi_rresp       (rresp),
      .s_axi_rlast       (rlast),
      .s_axi_rvalid      (rvalid),
      .s_axi_rready      (rready),
      .image_ready       (image_ready),
      .out_req_valid     (out_req_valid),
      .out_req_ready     (out_req_ready),
      .out_req           (out_req),
      .out_rsp_valid     (out_rsp_valid),
      .out_rsp           (out_rsp),
      .out_busy          (out_busy),
      .out_swap_due      (out_swap_due),
      .out_commit_pending(commit_pending),
      .in_req_valid      (in_req_valid),
      .in_req_ready      (in_req_ready),
      .in_req            (in_req),
      .in_req_status     (in_req_status),
      .in_rsp_valid      (in_rsp_valid),
      .in_rsp            (in_rsp),
      .in_busy           (in_busy),
      .in_swap_due       (in_swap_due)
  );

  for (genvar r = 0; r < Rings; r++) begin : g_ring
    bdc_cycle_event_t output_swap;

    assign output_swap = '0;

    bdc_image_mem u_mem (
        .clk               (clk),
        .rst_n             (rst_n),
        .ready             (image_ready[r]),
        .core_out_req_valid(out_req_valid[r]),
        .core_out_req_ready(out_req_ready[r]),
        .core_out_req      (out_req[r]),
        .core_out_rsp_valid(out_rsp_valid[r]),
        .core_out_rsp      (out_rsp[r]),
        .core_out_busy     (out_busy[r]),
        .core_out_swap_due (out_swap_due[r]),
        .core_in_req_valid (in_req_valid[r]),
        .core_in_req_ready (in_req_ready[r]),
        .core_in_req       (in_req[r]),
        .core_in_req_status(in_req_status[r]),
        .core_in_rsp_valid (in_rsp_valid[r]),
        .core_in_rsp       (in_rsp[r]),
        .core_in_busy      (in_busy[r]),
        .core_in_swap_due  (in_swap_due[r]),
        .builder_req_valid (builder_req_valid[r]),
        .builder_req_ready (builder_req_ready[r]),
        .builder_req       (builder_req[r]),
        .builder_rsp_valid (builder_rsp_valid[r]),
        .builder_rsp       (builder_rsp[r]),
        .return_req_valid  (return_req_valid[r]),
        .return_req_ready  (return_req_ready[r]),
        .return_req        (return_req[r]),
        .return_rsp_valid  (return_rsp_valid[r]),
        .return_rsp        (return_rsp[r]),
        .status_valid      (status_valid[r]),
        .status_ready      (status_ready[r]),
        .status_slot       (status_slot[r]),
        .status            (status_word[r]),
        .commit            (commit[r]),
        .commit_pending    (commit_pending[r]),
        .output_swap_valid (output_swap_valid[r]),
        .output_swap       (output_swap),
        .output_bank       (output_bank[r]),
        .output_copy_busy  (output_copy_busy[r]),
        .input_swap_valid  (input_swap_valid[r]),
        .input_swap_ready  (input_swap_ready[r]),
        .input_swap        (input_swap[r]),
        .input_bank        (input_bank[r]),
        .input_copy_busy   (input_copy_busy[r]),
        .input_cycle       (input_cycle[r]),
        .input_swaps       (input_swaps[r])
    );
  end

  // reference model of the images, from the interface specification

  byte unsigned        out_back         [Rings] [ImageBytes];
  byte unsigned        out_front        [Rings] [ImageBytes];
  byte unsigned        in_back          [Rings] [ImageBytes];
  byte unsigned        in_history       [Rings] [   History] [ImageBytes];
  logic         [15:0] status_back      [Rings] [     Slots];
  logic         [15:0] status_history   [Rings] [   History] [     Slots];
  logic         [31:0] cycle_history    [Rings] [   History];
  logic         [31:0] swaps_history    [Rings] [   History];
  int                  version          [Rings];

  bit                  model_commit     [Rings];
  // commit state before this edge, and whether a commit takes effect at it
  bit                  pending_seen     [Rings];
  bit                  pending_last     [Rings];
  bit                  commit_taken     [Rings];
  longint              pending_fall     [Rings];
  // write bursts of the commit cycle whose outcome is not yet known
  int                  either_open      [Rings];
  bit                  out_due          [Rings];
  longint              out_due_cycle    [Rings];
  bit                  in_due           [Rings];
  logic         [31:0] in_due_number    [Rings];
  // a swap becomes due in the cycle after its swap point or completion
  bit                  out_due_next     [Rings];
  bit                  in_due_next      [Rings];
  logic         [31:0] next_cycle_number[Rings];

  // lines with a write in flight, for reads whose order with it is free
  int                  flux             [Rings] [     Lines];
  longint              flux_end         [Rings] [     Lines];

  function automatic logic [127:0] model_line(ref byte unsigned image[ImageBytes], input int line);
    logic [127:0] value;
    for (int b = 0; b < 16; b++) value[b*8+:8] = image[line*16+b];
    return value;
  endfunction

  function automatic logic [127:0] status_line(input int ring, input int slot_version,
                                               input int line);
    logic [127:0] value;
    value = '0;
    if (line < Slots / 4) begin
      for (int w = 0; w < 4; w++) begin
        value[w*32+:32] = {16'h0, status_history[ring][slot_version][line*4+w]};
      end
    end else if (line == Slots / 4) begin
      value[31:0]  = cycle_history[ring][slot_version];
      value[63:32] = swaps_history[ring][slot_version];
    end
    return value;
  endfunction

  task automatic model_reset();
    for (int r = 0; r < Rings; r++) begin
      for (int a = 0; a < ImageBytes; a++) begin
        out_back[r][a]  = 0;
        out_front[r][a] = 0;
        in_back[r][a]   = 0;
        for (int v = 0; v < History; v++) in_history[r][v][a] = 0;
      end
      for (int s = 0; s < Slots; s++) begin
        status_back[r][s] = 0;
        for (int v = 0; v < History; v++) status_history[r][v][s] = 0;
      end
      for (int v = 0; v < History; v++) begin
        cycle_history[r][v] = 0;
        swaps_history[r][v] = 0;
      end
      for (int l = 0; l < Lines; l++) begin
        flux[r][l] = 0;
        flux_end[r][l] = -1;
      end
      version[r] = 0;
      model_commit[r] = 0;
      pending_seen[r] = 0;
      pending_last[r] = 0;
      commit_taken[r] = 0;
      pending_fall[r] = -1;
      either_open[r] = 0;
      out_due[r] = 0;
      in_due[r] = 0;
      out_due_next[r] = 0;
      in_due_next[r] = 0;
    end
  endtask

  // stimulus queues and counters

  burst_t         aw_queue             [    $];
  burst_t         w_queue              [    $];
  burst_t         b_queue              [    $];
  burst_t         ar_queue             [    $];
  burst_t         r_queue              [    $];
  burst_t         written              [    $];
  int             r_beat;
  int             w_beat;
  int             writes_open;
  int             reads_open;

  logic   [127:0] builder_expect       [Rings] [    $];
  logic   [127:0] return_expect        [Rings] [    $];
  int             fill_lines           [Rings];
  int             fill_next            [Rings];
  int             swap_timer           [Rings];
  int             input_timer          [Rings];
  int             builder_sweep        [Rings];

  // coverage of the cases the specification names
  longint         checked_beats;
  longint         skipped_beats;
  longint         builder_checks;
  longint         return_checks;
  longint         status_checks;
  longint         output_swaps;
  longint         input_swaps_seen;
  longint         swaps_mid_burst;
  longint         swaps_skipped;
  longint         accesses_during_copy;
  longint         swaps_waiting_copy;
  longint         resets_done;
  longint         first_cycle_tries;
  longint         builder_wait_max;
  longint         builder_latency_max;
  longint         copy_cycles_max;
  longint         builder_wait         [Rings];
  longint         builder_sent         [Rings] [    $];
  longint         return_sent          [Rings] [    $];
  longint         return_latency_max;
  longint         copy_run             [    2] [Rings];

  longint         refused_writes;
  longint         either_written;
  longint         either_refused;
  longint         writes_after_swap;
  longint         pending_reads;
  longint         late_reads;
  longint         release_edges;
  bit             first_accept_seen;

  // burst generation

  function automatic burst_t make_burst(input bit is_write, input int ring, input int region,
                                        input bit long_burst);
    burst_t        b;
    int            size;
    int            kind;
    int            len;
    int            bytes;
    logic   [31:0] base;
    logic   [31:0] start;
    int            page_room;
    int            stream;
    stream = is_write ? 1 : 2;
    b = new();
    b.id = draw(stream, 16);
    size = chance(stream, 65) ? 4 : int'(draw(stream, 5));
    bytes = 1 << size;
    kind = chance(stream, 80) ? 1 : 2;
    // region: 0 output, 1 input, 2 status page, 3 unmapped, 4 fixed on an image
    case (region)
      0: base = 32'h0000;
      1: base = 32'h4000;
      2: base = 32'h8000;
      default: base = 32'h0000;
    endcase
    if (region == 2) begin
      start = base + (draw(stream, 20) * 16) + (draw(stream, 16) & ~32'(bytes - 1));
    end else if (region == 3) begin
      start = chance(stream, 50) ? 32'h2_0000 + draw(stream, 32'h1_0000) :
          32'h9000 + draw(stream, 32'h7000);
      start = start & ~32'(bytes - 1);
      size = 4;
      bytes = 16;
      start = start & ~32'hf;
    end else begin
      start = base + draw(stream, ImageBytes);
      if (kind == 2 || chance(stream, 70)) start = start & ~32'(bytes - 1);
    end
    start = start | (32'(ring) << 16);
    if (kind == 2) begin
      start = start & ~32'(bytes - 1);
      len   = (1 << (1 + draw(stream, 4))) - 1;
    end else begin
      page_room = (4096 - int'({20'h0, start[11:0] & ~12'(bytes - 1)})) / bytes;
      if (long_burst) len = int'(draw(stream, 256));
      else len = int'(draw(stream, 16));
      if (len + 1 > page_room) len = page_room - 1;
    end
    if (region == 4) kind = 0;
    b.plan(start, len, size, kind, is_write);
    for (int n = 0; n <= len; n++) begin
      b.beat_data[n] = draw_line(stream);
      if (chance(stream, 60)) b.beat_strobe[n] = b.beat_lanes[n];
      else b.beat_strobe[n] = 16'(draw(stream, 32'h1_0000)) & b.beat_lanes[n];
    end
    return b;
  endfunction

  task automatic queue_write(input burst_t b);
    aw_queue.push_back(b);
    w_queue.push_back(b);
    written.push_back(b);
  endtask

  task automatic queue_read(input burst_t b);
    ar_queue.push_back(b);
  endtask

  function automatic int pick_region(input int stream);
    int roll;
    roll = int'(draw(stream, 100));
    if (roll < 60) return 0;
    if (roll < 78) return 1;
    if (roll < 90) return 2;
    if (roll < 95) return 3;
    return 4;
  endfunction

  // checks at a swap

  task automatic output_swapped(input int r);
    output_swaps++;
    if (!out_due[r]) fail($sformatf("ring %0d output swapped without a commit at a swap point", r));
    foreach (written[i]) begin
      burst_t b;
      b = written[i];
      if (b.output_image && !b.refused && b.ring == r && b.accept_cycle >= 0 &&
          b.accept_cycle < out_due_cycle[r] && b.beats_done <= b.len) begin
        fail($sformatf("ring %0d output swapped before a burst accepted ahead of it ended", r));
      end
    end
    if (either_open[r] != 0) begin
      fail($sformatf("ring %0d output swapped before the commit cycle's write was answered", r));
    end
    out_front[r] = out_back[r];
    out_due[r]   = 0;
  endtask

  task automatic input_swapped(input int r);
    int next;
    input_swaps_seen++;
    if (!in_due[r]) fail($sformatf("ring %0d input swapped without a completed cycle", r));
    next = (version[r] + 1) % History;
    in_history[r][next] = in_back[r];
    status_history[r][next] = status_back[r];
    cycle_history[r][next] = in_due_number[r];
    swaps_history[r][next] = swaps_history[r][version[r]%History] + 1;
    version[r]++;
    in_due[r] = 0;
  endtask

  // reset: everything idle, every ready low

  task automatic drive_idle();
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    bready  <= 1'b0;
    rready  <= 1'b0;
    for (int r = 0; r < Rings; r++) begin
      builder_req_valid[r] <= 1'b0;
      return_req_valid[r] <= 1'b0;
      status_valid[r] <= 1'b0;
      commit[r] <= 1'b0;
      output_swap_valid[r] <= 1'b0;
      input_swap_valid[r] <= 1'b0;
    end
  endtask

  task automatic clear_traffic();
    aw_queue.delete();
    w_queue.delete();
    b_queue.delete();
    ar_queue.delete();
    r_queue.delete();
    written.delete();
    r_beat = 0;
    w_beat = 0;
    writes_open = 0;
    reads_open = 0;
    for (int r = 0; r < Rings; r++) begin
      builder_expect[r].delete();
      builder_sent[r].delete();
      return_sent[r].delete();
      builder_wait[r]  = 0;
      builder_sweep[r] = 0;
      copy_run[0][r]   = 0;
      copy_run[1][r]   = 0;
      return_expect[r].delete();
      swap_timer[r]  = swap_min + int'(draw(5, swap_max - swap_min + 1));
      input_timer[r] = input_swap_min + int'(draw(6, input_swap_max - input_swap_min + 1));
    end
    model_reset();
  endtask

  // one block drives, checks and updates the model at every edge, so
  // the order of events in a cycle is fixed

  `include "bdc_image_tb_cycle.svh"

  // test sequences

  `include "bdc_image_tb_tests.svh"

endmodule
