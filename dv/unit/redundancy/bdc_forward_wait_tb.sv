// The stimulus mixes int and longint arithmetic on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

// The acyclic arbiter's wait for a gap of a caught copy, with steps and loads
// of the time during the wait: when a copy is forwarded or drained, in elapsed
// time, and the drain at once of a later copy at least as long.
module bdc_forward_wait_tb;

  import bdc_pkg::*;

  `include "bdc_common_tb_random.svh"

  localparam longint FastNs = 31_250;
  // a step back, and a load of the time about 3 s back
  localparam longint StepBackNs = -73_860;
  localparam longint LoadBackNs = -3_000_000_017;
  localparam longint StepForwardNs = 1_000_000;
  // latest drain after the wait, and latest start after the gate opens
  localparam longint DrainSlackNs = 100;
  localparam longint OpenSlackNs = 60;
  localparam longint AtOnceNs = 60;
  localparam longint Never = longint'(1) << 60;

  logic                 clk;
  logic                 rst_n;
  longint               cycle;
  logic   [       63:0] now_ns;
  logic   [EPOCH_W-1:0] epoch;
  // time as it has passed, which no step moves
  longint               elapsed_ns;
  longint               step_next;
  int                   seed;
  logic   [       31:0] random_state;
  int                   failures;
  int                   copies_checked;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // a step lands on one edge with its new epoch
  always @(posedge clk) begin
    cycle <= cycle + 1;
    elapsed_ns <= elapsed_ns + 2;
    now_ns <= now_ns + 64'(2 + step_next);
    if (step_next != 0) epoch <= epoch + 1'b1;
    step_next = 0;
  end

  function automatic int unsigned random_below(int unsigned limit);
    return (limit == 0) ? 0 : tb_random(random_state) % limit;
  endfunction

  function automatic void fail(input string message);
    failures++;
    $display("FAIL %0t cycle %0d: %s", $time, cycle, message);
  endfunction

  // design

  logic                            enable;
  logic               [      15:0] slow_multiple;
  bdc_red_state_t                  red_state;
  logic                            catch_valid;
  logic                            catch_ready;
  logic                            catch_sent;
  bdc_word_t                       catch_word;
  bdc_catch_t                      catch_info;
  logic                            dc_frame_ready;
  logic                            dma_frame_ready;
  logic                            tag_alloc_valid;
  logic                            release_valid;
  logic                            forward_start_valid;
  logic               [COPIES-1:0] gate_req_valid;
  logic               [COPIES-1:0] gate_rsp_valid;
  logic               [COPIES-1:0] gate_rsp_open;
  logic               [COPIES-1:0] gate_commit_valid;
  logic               [COPIES-1:0] gate_skip_valid;
  logic               [COPIES-1:0] forward_valid;
  // outputs the testbench does not look at
  /* verilator lint_off UNUSEDSIGNAL */
  logic               [ LEN_W-1:0] gate_req_bytes;
  logic               [ LEN_W-1:0] gate_commit_bytes;
  bdc_acyclic_start_t              gate_commit_start;
  bdc_word_t                       forward_word;
  logic               [ TAG_W-1:0] dma_release_tag;
  logic               [ GEN_W-1:0] dma_release_gen;
  bdc_tag_alloc_req_t              tag_alloc;
  bdc_tag_release_t                release_record;
  bdc_tag_release_t                forward_start;
  /* verilator lint_on UNUSEDSIGNAL */

  bdc_redundancy_gate u_gate (
      .clk                (clk),
      .rst_n              (rst_n),
      .enable             (enable),
      .now_low_ns         (now_ns[31:0]),
      .epoch              (epoch),
      .fast_cycle_ns      (32'(FastNs)),
      .slow_multiple      (slow_multiple),
      .red_state          (red_state),
      .catch_valid        (catch_valid),
      .catch_ready        (catch_ready),
      .catch_sent         (catch_sent),
      .catch_word         (catch_word),
      .catch_info         (catch_info),
      .dc_frame_valid     (1'b0),
      .dc_frame_ready     (dc_frame_ready),
      .dc_frame           ('0),
      .dma_frame_valid    (1'b0),
      .dma_frame_ready    (dma_frame_ready),
      .dma_frame_slot     ('0),
      .dma_frame_bytes    ('0),
      .dma_release_tag    (dma_release_tag),
      .dma_release_gen    (dma_release_gen),
      .tag_alloc_valid    (tag_alloc_valid),
      .tag_alloc_ready    (1'b0),
      .tag_alloc          (tag_alloc),
      .tag_alloc_rsp_valid(1'b0),
      .tag_alloc_rsp      ('0),
      .release_valid      (release_valid),
      .release_ready      (1'b1),
      .release_record     (release_record),
      .forward_start_valid(forward_start_valid),
      .forward_start_ready(1'b1),
      .forward_start      (forward_start),
      .gate_req_valid     (gate_req_valid),
      .gate_req_bytes     (gate_req_bytes),
      .gate_rsp_valid     (gate_rsp_valid),
      .gate_rsp_open      (gate_rsp_open),
      .gate_commit_valid  (gate_commit_valid),
      .gate_commit_ready  ({COPIES{1'b1}}),
      .gate_commit_bytes  (gate_commit_bytes),
      .gate_commit_start  (gate_commit_start),
      .gate_skip_valid    (gate_skip_valid),
      .gate_skip_ready    ({COPIES{1'b1}}),
      .forward_valid      (forward_valid),
      .forward_ready      ({COPIES{1'b1}}),
      .forward_word       (forward_word)
  );

  // gates of P and S: each answers two cycles after the request, open once
  // the elapsed time has reached the instant its gap fits the copy

  longint              open_at;
  logic   [COPIES-1:0] request_d1;
  logic   [COPIES-1:0] request_d2;

  always @(posedge clk) begin
    request_d1 <= gate_req_valid;
    request_d2 <= request_d1;
  end

  assign gate_rsp_valid = request_d2;
  assign gate_rsp_open  = elapsed_ns >= open_at ? request_d2 : '0;

  // caught copies

  longint head_at;
  longint taken_at;
  bit     taken_sent;
  bit     taken;

  task automatic offer(input int bytes, input logic port, input longint open_from);
    int words;
    words = (bytes + 3) / 4;
    @(negedge clk);
    catch_info = '0;
    catch_info.port = port;
    catch_info.bytes = LEN_W'(bytes);
    catch_info.tag.tag = TAG_W'(copies_checked + 1);
    taken = 1'b0;
    for (int w = 0; w < words; w++) begin
      catch_word = '0;
      catch_word.data = 32'h5a00_0000 + w;
      catch_word.bytes = 3'(WORD_BYTES);
      catch_word.sof = w == 0;
      catch_word.eof = w == words - 1;
      catch_valid = 1'b1;
      if (w == 0) begin
        head_at = elapsed_ns;
        open_at = open_from >= Never ? Never : head_at + open_from;
      end
      @(posedge clk);
      while (!catch_ready) @(posedge clk);
      if (w == 0) begin
        taken = 1'b1;
        taken_at = elapsed_ns;
        taken_sent = catch_sent;
      end
      @(negedge clk);
    end
    catch_valid = 1'b0;
  endtask

  // reference model: the wait of one slow cycle of elapsed time from the
  // copy's arrival at the head, and the length kept after a wait without a step

  longint no_fit;
  longint slow_ns;

  task automatic check_copy(input string name, input int bytes, input longint open_from,
                            input longint step_after, input longint step_ns);
    bit     expect_sent;
    bit     at_once;
    longint wait_end;
    logic   port;
    port = 1'(random_below(2));
    fork
      offer(bytes, port, open_from);
      begin
        if (step_ns != 0) begin
          while (!catch_valid) @(posedge clk);
          repeat (step_after / 2) @(posedge clk);
          @(negedge clk);
          step_next = step_ns;
        end
      end
    join
    copies_checked++;
    at_once = bytes >= no_fit;
    wait_end = head_at + slow_ns;
    expect_sent = !at_once && head_at + open_from < wait_end;
    if (!taken) begin
      fail($sformatf("%s: copy never taken", name));
    end else if (at_once) begin
      if (taken_sent || taken_at > head_at + AtOnceNs)
        fail($sformatf(
             "%s: copy of %0d bytes %s %0d ns after its arrival, expected drained at once",
             name,
             bytes,
             taken_sent ? "sent" : "drained",
             taken_at - head_at
             ));
    end else if (expect_sent) begin
      if (!taken_sent || taken_at < head_at + open_from ||
          taken_at > head_at + open_from + OpenSlackNs)
        fail($sformatf(
             "%s: copy %s %0d ns after its arrival, expected sent once the gate opens at %0d",
             name,
             taken_sent ? "sent" : "drained",
             taken_at - head_at,
             open_from
             ));
    end else begin
      if (taken_sent || taken_at < wait_end || taken_at > wait_end + DrainSlackNs)
        fail($sformatf(
             "%s: copy %s %0d ns after its arrival, expected drained at %0d",
             name,
             taken_sent ? "sent" : "drained",
             taken_at - head_at,
             slow_ns
             ));
      if (step_ns == 0 && bytes < no_fit) no_fit = bytes;
    end
    open_at = Never;
    repeat (20) @(posedge clk);
  endtask

  // a fresh ring: the kept length goes with a disable
  task automatic restart(input int multiple);
    @(negedge clk);
    enable = 1'b0;
    slow_multiple = 16'(multiple);
    slow_ns = FastNs * multiple;
    no_fit = longint'(1) << 40;
    repeat (4) @(posedge clk);
    @(negedge clk);
    enable = 1'b1;
    repeat (random_below(8000) + 10) @(posedge clk);
  endtask

  task automatic run_steps(input string name, input longint step_ns, input int multiple);
    int bytes;
    longint slow;
    restart(multiple);
    slow  = FastNs * multiple;
    bytes = 400 + random_below(400);
    // the gate opens late in the wait, after the step
    check_copy({name, ", gap late in the wait"}, bytes, slow * 8 / 10, slow * 3 / 10, step_ns);
    check_copy({name, ", same length later"}, bytes, 200, 0, 0);
    // no gap in the whole wait: drained after it in elapsed time, length not kept
    restart(multiple);
    check_copy({name, ", no gap"}, bytes, Never, slow / 2, step_ns);
    check_copy({name, ", same length after a drain across a step"}, bytes, 300, 0, 0);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = 32'(seed) * 32'h9e37_79b9 + 32'h1234_5678;
    failures = 0;
    copies_checked = 0;
    cycle = 0;
    elapsed_ns = 0;
    step_next = 0;
    now_ns = 64'd3_500_000_000 + 64'(random_below(1_000_000));
    epoch = '0;
    enable = 1'b0;
    slow_multiple = 16'd1;
    red_state = '0;
    red_state.mode = MODE_BROKEN;
    red_state.open = '1;
    catch_valid = 1'b0;
    catch_word = '0;
    catch_info = '0;
    open_at = Never;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // without a step: a copy with no gap is drained after a slow cycle, a
    // later one as long at once, a shorter one is sent
    for (int multiple = 1; multiple <= 2; multiple++) begin
      restart(multiple);
      check_copy("no step, no gap", 600, Never, 0, 0);
      check_copy("no step, as long again", 600, 200, 0, 0);
      check_copy("no step, longer", 700, 200, 0, 0);
      check_copy("no step, shorter", 500, 200, 0, 0);
      check_copy("no step, gap late", 300, FastNs * multiple * 9 / 10, 0, 0);
    end

    run_steps("step back", StepBackNs, 1);
    run_steps("step back, slow multiple 2", StepBackNs, 2);
    run_steps("load back", LoadBackNs, 1);
    run_steps("step forward over a slow cycle", StepForwardNs, 2);
    run_steps("load forward", 64'sd5_000_000_000, 1);

    if (failures == 0 && copies_checked > 0) begin
      $display("PASS bdc_forward_wait_tb seed %0d: %0d caught copies checked", seed,
               copies_checked);
    end else begin
      $display("FAIL bdc_forward_wait_tb seed %0d: %0d failures, %0d copies checked", seed,
               failures, copies_checked);
    end
    $finish;
  end

  // watchdog
  initial begin
    #20_000_000;
    $display("FAIL bdc_forward_wait_tb: watchdog");
    $finish;
  end

endmodule
