// Status words of retired frames with the window of S launches overtaken at
// a return to P, and with full-buffer and length reports of the frame's own
// generation or of an earlier one ("Interface", Redundancy and Frame status
// word).
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module bdc_retire_tb;

  import bdc_pkg::*;

  `include "bdc_common_tb_random.svh"

  localparam logic [CYCLE_W-1:0] FillCycle = CYCLE_W'(7);
  localparam int unsigned Frames = 400;

  logic        clk;
  logic        rst_n;
  int          seed;
  logic [31:0] random_state;
  int          failures;
  int          checks;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic int unsigned random_below(int unsigned limit);
    return (limit == 0) ? 0 : tb_random(random_state) % limit;
  endfunction

  function automatic void fail(input string message);
    failures++;
    $display("FAIL %0t: %s", $time, message);
  endfunction

  // design

  logic                    retire_valid;
  logic                    retire_ready;
  bdc_tag_retire_t         retire;
  logic                    overtake_valid;
  logic             [31:0] overtake_from;
  logic             [31:0] overtake_span;
  logic                    store_read_valid;
  logic             [TAG_W-1:0] store_read_tag;
  bdc_return_flags_t       store_data;
  logic                    table_read_valid;
  bdc_table_read_t         table_read;
  logic                    table_data_valid;
  bdc_table_rsp_t          table_data;
  logic                    chunk_valid;
  bdc_return_chunk_t       chunk;
  logic                    status_valid;
  logic             [SLOT_W-1:0] status_slot;
  bdc_frame_status_t       status;
  logic                    error_valid;
  bdc_error_t              error_record;
  logic                    idle;
  logic                    flag_valid;
  logic             [TAG_W-1:0] flag_tag;
  logic             [GEN_W-1:0] flag_gen;
  logic                    reject_valid;
  logic             [TAG_W-1:0] reject_tag;
  logic             [GEN_W-1:0] reject_gen;
  int                      stale_reports;
  int                      own_reports;
  int                      paired_reports;
  int                      offer_reports;

  bdc_return_retire u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ring            (1'b0),
      .fill_cycle      (FillCycle),
      .retire_valid    (retire_valid),
      .retire_ready    (retire_ready),
      .retire          (retire),
      .overtake_valid  (overtake_valid),
      .overtake_from   (overtake_from),
      .overtake_span   (overtake_span),
      .flag_valid      (flag_valid),
      .flag_tag        (flag_tag),
      .flag_gen        (flag_gen),
      .reject_valid    (reject_valid),
      .reject_tag      (reject_tag),
      .reject_gen      (reject_gen),
      .store_read_valid(store_read_valid),
      .store_read_ready(1'b1),
      .store_read_tag  (store_read_tag),
      .store_data      (store_data),
      .table_read_valid(table_read_valid),
      .table_read_ready(1'b1),
      .table_read      (table_read),
      .table_data_valid(table_data_valid),
      .table_data      (table_data),
      .chunk_valid     (chunk_valid),
      .chunk_ready     (1'b1),
      .chunk           (chunk),
      .status_valid    (status_valid),
      .status_ready    (1'b1),
      .status_slot     (status_slot),
      .status          (status),
      .error_valid     (error_valid),
      .error_record    (error_record),
      .idle            (idle)
  );

  // per-tag flags read one cycle after the read; an empty slot in the table.
  // Every output of the design is sampled at the falling edge, so that no
  // simulator's order of events at the rising edge matters.

  bdc_return_flags_t flags_of[int];
  logic [TAG_W-1:0]  read_tag;
  logic              table_asked;

  always @(negedge clk) begin
    read_tag = store_read_tag;
    table_asked = table_read_valid;
  end

  always @(posedge clk) begin
    store_data <= flags_of.exists(int'(read_tag)) ? flags_of[int'(read_tag)] : '0;
    table_data_valid <= table_asked;
    table_data <= '0;
  end

  // expected status words, in retirement order

  bdc_frame_status_t expected_status[$];
  int                expected_slot  [$];
  int                overtaken_seen;
  int                windows_tried;

  always @(negedge clk) begin
    if (rst_n && status_valid) begin
      checks++;
      if (expected_status.size() == 0) begin
        fail($sformatf("status word %h with none expected", status));
      end else begin
        if (status !== expected_status[0] || int'(status_slot) != expected_slot[0]) begin
          fail($sformatf("slot %0d status %h, expected slot %0d status %h", status_slot, status,
                         expected_slot[0], expected_status[0]));
        end
        if (status.overtaken) overtaken_seen++;
        void'(expected_status.pop_front());
        void'(expected_slot.pop_front());
      end
    end
  end

  // one retirement of the fill cycle; the window is that of a return at t1
  // with node 1's path difference delta, or none
  // one report for a tag, a full buffer's or a length check's
  task automatic drive_report(bit full, int tag, logic [GEN_W-1:0] gen);
    if (full) begin
      flag_valid = 1'b1;
      flag_tag = TAG_W'(tag);
      flag_gen = gen;
    end else begin
      reject_valid = 1'b1;
      reject_tag = TAG_W'(tag);
      reject_gen = gen;
    end
  endtask

  task automatic report(bit full, int tag, logic [GEN_W-1:0] gen);
    @(negedge clk);
    drive_report(full, tag, gen);
    @(negedge clk);
    flag_valid = 1'b0;
    reject_valid = 1'b0;
  endtask

  // two reports for one tag in consecutive cycles
  task automatic report_pair(bit first_full, logic [GEN_W-1:0] first_gen, bit second_full,
                             logic [GEN_W-1:0] second_gen, int tag);
    @(negedge clk);
    drive_report(first_full, tag, first_gen);
    @(negedge clk);
    flag_valid = 1'b0;
    reject_valid = 1'b0;
    drive_report(second_full, tag, second_gen);
    @(negedge clk);
    flag_valid = 1'b0;
    reject_valid = 1'b0;
  endtask

  task automatic retire_one(int tag, bit window, longint t1, longint delta,
                            logic [GEN_W-1:0] gen);
    bdc_tag_retire_t entry;
    bdc_return_flags_t flags;
    bdc_frame_status_t word;
    longint launch;
    bit lost;
    bit in_window;
    bit offer_report;
    bit offer_full;

    entry = '0;
    entry.tag = TAG_W'(tag);
    entry.gen = gen;
    entry.rec.kind = KIND_CYCLIC;
    entry.rec.slot = SLOT_W'(random_below(64));
    entry.rec.cycle = FillCycle;
    unique case (random_below(4))
      0: entry.rec.expected = 2'b01;
      1: entry.rec.expected = 2'b11;
      default: entry.rec.expected = 2'b10;
    endcase
    // launches around both edges of the window, and anywhere in a cycle
    unique case (random_below(4))
      0: launch = t1 - delta + longint'(random_below(5)) - 2;
      1: launch = t1 + longint'(random_below(5)) - 2;
      default: launch = t1 - longint'(random_below(2 * delta + 2000)) + 1000;
    endcase
    entry.rec.launch_ns = 64'(launch);
    entry.rec.forwarded = random_below(6) == 0;
    lost = random_below(5) == 0;
    entry.lost = lost;
    entry.rec.returned = lost ? '0 : entry.rec.expected;

    flags = '0;
    flags.ports = entry.rec.returned;
    flags.hop = NODE_W'(random_below(256));
    flags_of[tag] = flags;

    in_window = window && entry.rec.expected == 2'b10 && launch > t1 - delta && launch < t1;
    word = '0;
    if (!lost) begin
      word.returned_p = flags.ports[0];
      word.returned_s = flags.ports[1];
      word.hop = flags.hop;
    end
    word.lost = lost;
    word.overtaken = entry.rec.forwarded || (!lost && in_window);

    // reports before the retirement: none, the frame's own, one of the
    // tag's earlier frame that came after that frame retired, or both in
    // either order, apart or in consecutive cycles; or the frame's own in
    // the cycle in which the retirement is handed over. Only the frame's own
    // flags it.
    offer_report = 1'b0;
    offer_full = 1'b0;
    unique case (random_below(10))
      0: begin
        report(random_below(2) == 0, tag, gen);
        word.length_error = 1'b1;
        own_reports++;
      end
      1: begin
        report(random_below(2) == 0, tag, gen - 1'b1);
        stale_reports++;
      end
      2: begin
        report(random_below(2) == 0, tag, gen - 1'b1);
        report(random_below(2) == 0, tag, gen);
        word.length_error = 1'b1;
        own_reports++;
        stale_reports++;
      end
      3: begin
        report(random_below(2) == 0, tag, gen);
        report(random_below(2) == 0, tag, gen - 1'b1);
        word.length_error = 1'b1;
        own_reports++;
        stale_reports++;
      end
      4: begin
        bit first_full;
        bit second_full;
        first_full = random_below(2) == 0;
        second_full = random_below(2) == 0;
        if (random_below(2) == 0) report_pair(first_full, gen, second_full, gen - 1'b1, tag);
        else report_pair(first_full, gen - 1'b1, second_full, gen, tag);
        word.length_error = 1'b1;
        own_reports++;
        stale_reports++;
        paired_reports++;
      end
      5: begin
        offer_report = 1'b1;
        offer_full = random_below(2) == 0;
        word.length_error = 1'b1;
        own_reports++;
        offer_reports++;
      end
      default: ;
    endcase
    expected_status.push_back(word);
    expected_slot.push_back(int'(entry.rec.slot));
    if (in_window) windows_tried++;

    // offered at a falling edge and taken at the first rising edge with
    // ready, which only changes at rising edges
    @(negedge clk);
    retire_valid = 1'b1;
    retire = entry;
    while (!retire_ready) @(negedge clk);
    if (offer_report) drive_report(offer_full, tag, gen);
    @(negedge clk);
    retire_valid = 1'b0;
    flag_valid = 1'b0;
    reject_valid = 1'b0;
    repeat (random_below(3)) @(negedge clk);
  endtask

  initial begin
    longint t1;
    longint delta;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = 32'(seed) * 32'h9E37_79B9 + 32'h1234_5678;
    rst_n = 1'b0;
    retire_valid = 1'b0;
    retire = '0;
    overtake_valid = 1'b0;
    overtake_from = '0;
    overtake_span = '0;
    flag_valid = 1'b0;
    flag_tag = '0;
    flag_gen = '0;
    reject_valid = 1'b0;
    reject_tag = '0;
    reject_gen = '0;
    stale_reports = 0;
    own_reports = 0;
    paired_reports = 0;
    offer_reports = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // no return yet, then returns at random boundaries; the high word of the
    // launch time must not matter
    for (int round = 0; round < 6; round++) begin
      bit window;
      window = round != 0;
      t1 = (longint'(random_below(4)) << 32) + longint'(random_below(32'hFFFF_0000)) + 40_000;
      delta = round == 5 ? 1 : 200 + longint'(random_below(30_000));
      @(negedge clk);
      overtake_valid = window;
      overtake_from = 32'(t1 - delta + 1);
      overtake_span = 32'(delta - 1);
      for (int i = 0; i < Frames; i++) retire_one(i, window, t1, delta, GEN_W'(round));
    end

    repeat (200) @(posedge clk);
    checks++;
    if (expected_status.size() != 0) fail($sformatf("%0d status words missing", expected_status.size()));
    if (windows_tried == 0 || overtaken_seen == 0) fail("no launch fell in a window");
    if (stale_reports == 0 || own_reports == 0) fail("no report of either generation");
    if (paired_reports == 0 || offer_reports == 0) fail("no reports in consecutive cycles or at a retirement");
    if (failures == 0) begin
      $display("PASS bdc_retire_tb seed %0d (%0d checks, %0d launches in a window)", seed, checks,
               windows_tried);
    end else begin
      $display("FAIL bdc_retire_tb seed %0d: %0d errors", seed, failures);
    end
    $finish;
  end

endmodule
