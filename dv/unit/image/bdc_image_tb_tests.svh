  // cycle watchdog
  initial begin : watchdog
    longint limit;
    #1;
    limit = watchdog_cycles;
    wait (cycle >= limit);
    $display("bdc_image_tb: ERROR watchdog after %0d cycles", cycle);
    $display("FAIL bdc_image_tb %s seed %0d", test_name, seed);
    $fatal(1, "bdc_image_tb: watchdog");
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_traffic_done(input int limit);
    int waited;
    waited = 0;
    while (aw_queue.size() + w_queue.size() + b_queue.size() + ar_queue.size() +
           r_queue.size() != 0 && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= limit) fail("AXI traffic did not drain");
  endtask

  task automatic wait_ready();
    int waited;
    waited = 0;
    while (!(&image_ready) && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    wait_cycles(4);
  endtask

  // The requests are queued as reset is released and put up at the first
  // rising edge after it, the earliest point AXI allows.
  task automatic apply_reset(input int low_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(low_cycles);
    resets_done++;
    rst_n = 1'b1;
    queue_write(make_burst(1, 0, 0, 0));
    queue_read(make_burst(0, 1, 1, 0));
    first_cycle_access = 1;
  endtask

  // whole output image of one ring, one pattern per pass
  task automatic fill_output(input int r, input logic [7:0] pass);
    for (int page = 0; page < ImageBytes / 4096; page++) begin
      burst_t b;
      b = new();
      b.id = 32'(page);
      b.plan(32'(r) << 16 | 32'(page * 4096), 255, 4, 1, 1);
      for (int n = 0; n < 256; n++) begin
        b.beat_data[n] = {pass, 24'(page * 256 + n), 96'(draw_line(1))};
        b.beat_strobe[n] = 16'hffff;
      end
      queue_write(b);
    end
  endtask

  task automatic fill_input(input int r);
    fill_next[r] = 0;
    fill_lines[r] = Lines;
    while (fill_lines[r] != 0) @(negedge clk);
  endtask

  // directed cases from the specification's meeting points
  task automatic directed_sequence();
    burst_t b;
    logic   bank;

    // everything reads zero after the clear
    for (int r = 0; r < Rings; r++) begin
      b = new();
      b.plan(32'(r) << 16, 255, 4, 1, 0);
      queue_read(b);
      b = new();
      b.plan(32'(r) << 16 | 32'h4ff0, 15, 4, 1, 0);
      queue_read(b);
      b = new();
      b.plan(32'(r) << 16 | 32'h8000, 18, 4, 1, 0);
      queue_read(b);
    end
    wait_traffic_done(20000);

    // fixed, unmapped and refused writes
    b = new();
    b.plan(32'h0000_0100, 3, 4, 0, 1);
    queue_write(b);
    b = new();
    b.plan(32'h0000_0100, 3, 4, 0, 0);
    queue_read(b);
    b = new();
    b.plan(32'h0001_4100, 7, 4, 1, 1);
    queue_write(b);
    b = new();
    b.plan(32'h0000_80f0, 3, 4, 1, 1);
    queue_write(b);
    b = new();
    b.plan(32'h0003_0000, 1, 4, 1, 1);
    queue_write(b);
    b = new();
    b.plan(32'h0001_a000, 1, 4, 1, 0);
    queue_read(b);
    foreach (aw_queue[i]) begin
      for (int n = 0; n <= aw_queue[i].len; n++) begin
        aw_queue[i].beat_data[n] = draw_line(1);
        aw_queue[i].beat_strobe[n] = 16'hffff;
      end
    end
    wait_traffic_done(20000);

    // full image, commit, swap, then the last lines at once, ahead of the copy
    fill_output(0, 8'h01);
    wait_traffic_done(20000);
    force_commit[0] = 1;
    wait_cycles(2);
    force_swap_point[0] = 1;
    wait_cycles(1);
    builder_percent = 100;
    for (int line = Lines - 1; line > Lines - 9; line--) begin
      b = make_burst(1, 0, 0, 0);
      b.plan(32'(line * 16 + 4), 0, 2, 1, 1);
      b.beat_data[0] = draw_line(1);
      b.beat_strobe[0] = 16'h00f0;
      queue_write(b);
      b = new();
      b.plan(32'(line * 16), 0, 4, 1, 0);
      queue_read(b);
    end
    wait_traffic_done(20000);
    wait_cycles(3000);

    // swap point without a commit keeps the front bank
    bank = output_bank[0];
    force_swap_point[0] = 1;
    wait_cycles(200);
    if (output_bank[0] !== bank) fail("output swapped without a commit");

    // swap point while an accepted burst is stalled in its write data
    hold_w = 1;
    b = new();
    b.plan(32'h0000_2000, 63, 4, 1, 1);
    for (int n = 0; n < 64; n++) begin
      b.beat_data[n] = {8'h02, 24'(n), 96'(draw_line(1))};
      b.beat_strobe[n] = 16'hffff;
    end
    queue_write(b);
    wait_cycles(40);
    force_commit[0] = 1;
    wait_cycles(3);
    force_swap_point[0] = 1;
    wait_cycles(20);
    // a write taken while the swap is due is refused, and a read waits for it
    b = new();
    b.plan(32'h0000_2000, 3, 4, 1, 1);
    for (int n = 0; n < 4; n++) begin
      b.beat_data[n] = {8'h03, 24'(n), 96'(draw_line(1))};
      b.beat_strobe[n] = 16'hffff;
    end
    queue_write(b);
    b = new();
    b.plan(32'h0000_3000, 3, 4, 1, 0);
    queue_read(b);
    wait_cycles(280);
    if (output_bank[0] !== bank) fail("output swapped before the accepted burst ended");
    hold_w = 0;
    wait_traffic_done(20000);
    wait_cycles(20);
    if (output_bank[0] === bank) fail("output swap did not follow the burst");

    // input image: two completions back to back, each with a full copy
    return_percent = 0;
    wait_cycles(20);
    fill_input(1);
    force_input_swap[1] = 1;
    wait_cycles(2);
    fill_input(1);
    force_input_swap[1] = 1;
    for (int line = 0; line < 64; line++) begin
      b = new();
      b.plan(32'h0001_4000 | 32'(line * 256), 15, 4, 1, 0);
      queue_read(b);
    end
    b = new();
    b.plan(32'h0001_8000, 16, 4, 1, 0);
    queue_read(b);
    wait_traffic_done(40000);
    return_percent = 40;

    commit_sequence();
  endtask

  task automatic wait_copy_done(input int r);
    int waited;
    waited = 0;
    while (output_copy_busy[r] && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 5000) fail($sformatf("ring %0d output copy did not end", r));
  endtask

  task automatic wait_output_swap(input int r, input logic bank, input int limit);
    int waited;
    waited = 0;
    while (output_bank[r] === bank && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= limit) fail($sformatf("ring %0d output swap not done in %0d cycles", r, limit));
  endtask

  // every line of the front bank through the builder, against the model
  task automatic sweep_front(input int r);
    builder_sweep[r] = Lines;
    while (builder_sweep[r] != 0) @(negedge clk);
    wait_cycles(10);
  endtask

  task automatic queue_line_write(input int r, input int line, input logic [7:0] tag);
    burst_t b;
    b = new();
    b.plan(32'(r) << 16 | 32'(line * 16), 0, 4, 1, 1);
    b.beat_data[0] = {tag, 24'(line), 96'(draw_line(1))};
    b.beat_strobe[0] = 16'hffff;
    queue_write(b);
  endtask

  task automatic read_output(input int r);
    burst_t b;
    for (int page = 0; page < ImageBytes / 4096; page++) begin
      b = new();
      b.plan(32'(r) << 16 | 32'(page * 4096), 255, 4, 1, 0);
      queue_read(b);
    end
  endtask

  // Output writes from the cycle after a commit until the swap are refused
  // and leave both banks as they were. The model decides every outcome from
  // the cycle in which the burst was taken.
  task automatic commit_sequence();
    logic bank;

    builder_percent = 0;
    return_percent  = 0;
    fill_output(0, 8'h10);
    fill_output(1, 8'h11);
    wait_traffic_done(20000);
    wait_copy_done(0);

    // writes and reads while pending, and writes to the other ring
    force_commit[0] = 1;
    wait_cycles(3);
    for (int n = 0; n < 8; n++) begin
      queue_write(make_burst(1, 0, 0, n < 2));
      queue_read(make_burst(0, 0, 0, 0));
    end
    queue_write(make_burst(1, 1, 0, 0));
    wait_traffic_done(20000);
    read_output(0);
    wait_traffic_done(20000);

    // refused bursts stalled in their write data do not hold the swap
    hold_w = 1;
    for (int n = 0; n < 4; n++) queue_write(make_burst(1, 0, 0, 1));
    wait_cycles(30);
    bank = output_bank[0];
    force_swap_point[0] = 1;
    wait_output_swap(0, bank, 100);
    hold_w = 0;
    wait_traffic_done(20000);
    sweep_front(0);
    sweep_front(1);

    // a stream of writes across the swap, refused up to it and taken after it
    wait_copy_done(0);
    force_commit[0] = 1;
    wait_cycles(3);
    for (int n = 0; n < 80; n++) queue_line_write(0, 200 + n, 8'h20);
    wait_cycles(30);
    bank = output_bank[0];
    force_swap_point[0] = 1;
    wait_output_swap(0, bank, 100);
    wait_traffic_done(20000);
    sweep_front(0);
    read_output(0);
    wait_traffic_done(20000);

    // a write put up from two cycles before the commit to two cycles after
    for (int offset = -2; offset <= 2; offset++) begin
      wait_copy_done(0);
      if (offset < 0) begin
        force_commit[0] = 1;
        wait_cycles(-offset);
      end
      queue_line_write(0, 300 + offset, 8'h30);
      if (offset >= 0) begin
        wait_cycles(offset);
        force_commit[0] = 1;
      end
      wait_traffic_done(2000);
      wait_cycles(4);
      bank = output_bank[0];
      force_swap_point[0] = 1;
      wait_output_swap(0, bank, 100);
      sweep_front(0);
      read_output(0);
      wait_traffic_done(20000);
    end
    builder_percent = 30;
    return_percent  = 40;
  endtask

  initial begin : main
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    for (int s = 0; s < 16; s++) begin
      stream_state[s] = (32'h9e37_79b9 * 32'(seed + 1)) ^ (32'h85eb_ca6b * 32'(s + 1));
      if (stream_state[s] == 0) stream_state[s] = 32'h1;
    end

    run_cycles = 60000;
    watchdog_cycles = 400000;
    traffic_percent = 70;
    backpressure_percent = 20;
    builder_percent = 40;
    return_percent = 40;
    swap_min = 400;
    swap_max = 3000;
    commit_percent = 70;
    input_swap_min = 300;
    input_swap_max = 3000;
    reset_interval = 0;
    long_burst_percent = 20;
    random_traffic = 1;
    timers_enabled = 1;
    hold_w = 0;

    case (test_name)
      "random": begin
        reset_interval = 15000;
      end
      "short": begin
        // short cycles: swaps back to back while copies run
        swap_min = 20;
        swap_max = 200;
        input_swap_min = 10;
        input_swap_max = 150;
        commit_percent = 90;
        builder_percent = 90;
        return_percent = 80;
        backpressure_percent = 40;
      end
      "directed": begin
        random_traffic = 0;
        timers_enabled = 0;
        traffic_percent = 100;
        backpressure_percent = 0;
        builder_percent = 30;
      end
      default: begin
        $display("bdc_image_tb: ERROR unknown test %s", test_name);
        $fatal(1, "bdc_image_tb: unknown test");
      end
    endcase

    for (int r = 0; r < Rings; r++) begin
      force_commit[r] = 0;
      force_swap_point[r] = 0;
      force_input_swap[r] = 0;
      next_cycle_number[r] = 32'(draw(6, 1000));
      builder_line[r] = 0;
      fill_lines[r] = 0;
      commit_at[r] = -1;
    end
    // reset falls after time zero, so a random start state sees the edge
    in_reset = 0;
    rst_n = 1'b1;
    #0.01;
    rst_n = 1'b0;
    apply_reset(8);
    wait_ready();

    if (test_name == "directed") begin
      directed_sequence();
    end else begin
      longint next_reset;
      next_reset = longint'(reset_interval);
      while (cycle < run_cycles) begin
        wait_cycles(100);
        if (reset_interval != 0 && cycle >= next_reset) begin
          apply_reset(2 + int'(draw(5, 20)));
          wait_ready();
          next_reset = cycle + longint'(reset_interval) / 2 + longint'(draw(5, 32'(reset_interval)));
        end
      end
    end

    // drain and require that each check has run
    random_traffic = 0;
    timers_enabled = 0;
    wait_traffic_done(50000);
    builder_percent = 0;
    return_percent = 0;
    wait_cycles(200);
    foreach (builder_expect[r]) begin
      if (builder_expect[r].size() != 0) fail("builder response missing");
      if (return_expect[r].size() != 0) fail("return processor response missing");
    end

    $display("bdc_image_tb: %0d read beats checked, %0d skipped beside writes in flight",
             checked_beats, skipped_beats);
    $display("bdc_image_tb: %0d builder lines, %0d return lines, %0d status lines checked",
             builder_checks, return_checks, status_checks);
    $display("bdc_image_tb: %0d output and %0d input swaps, %0d points without commit",
             output_swaps, input_swaps_seen, swaps_skipped);
    $display("bdc_image_tb: %0d swaps over a burst, %0d swaps behind a copy, %0d accesses during a copy",
             swaps_mid_burst, swaps_waiting_copy, accesses_during_copy);
    $display("bdc_image_tb: builder wait at most %0d cycles outside swaps, latency at most %0d",
             builder_wait_max, builder_latency_max);
    $display("bdc_image_tb: longest copy %0d cycles, input back read latency at most %0d",
             copy_cycles_max, return_latency_max);
    $display("bdc_image_tb: %0d resets, %0d accesses in the first cycle after reset", resets_done,
             first_cycle_tries);
    $display("bdc_image_tb: %0d output writes refused, %0d output reads while a commit was pending",
             refused_writes, pending_reads);
    $display("bdc_image_tb: %0d output reads taken while their swap was due", late_reads);
    $display("bdc_image_tb: writes in a commit cycle: %0d written, %0d refused", either_written,
             either_refused);
    $display("bdc_image_tb: %0d output writes taken in the first cycle after a swap",
             writes_after_swap);

    if (checked_beats < 100) fail("too few read beats checked");
    if (builder_checks < 100) fail("too few builder lines checked");
    if (return_checks < 50 && test_name != "directed") fail("too few return lines checked");
    if (status_checks < 10) fail("too few status lines checked");
    if (output_swaps < 2) fail("too few output swaps");
    if (input_swaps_seen < 2) fail("too few input swaps");
    if (accesses_during_copy < 10) fail("too few accesses while a copy runs");
    if (test_name == "directed" && swaps_mid_burst < 1) fail("no swap over a burst");
    if (test_name == "directed" && late_reads < 2) fail("too few reads taken while the swap was due");
    if (refused_writes < 10 || pending_reads < 10) fail("too few accesses while a commit was pending");
    if (test_name == "directed" && either_written + either_refused < 1) begin
      fail("no write in the cycle of a commit");
    end
    if (test_name == "directed" && writes_after_swap < 1) fail("no write right after a swap");
    if (test_name == "short" && swaps_waiting_copy < 1) fail("no swap behind a copy");
    if (test_name == "random" && resets_done < 3) fail("too few resets");

    if (failures == 0) begin
      $display("PASS bdc_image_tb %s seed %0d", test_name, seed);
    end else begin
      $display("FAIL bdc_image_tb %s seed %0d: %0d errors", test_name, seed, failures);
    end
    $finish;
  end
