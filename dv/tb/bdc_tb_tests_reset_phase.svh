// receive and transmit resets shorter than a core cycle, at phases between
// core clock edges, under cyclic traffic on both rings

typedef struct {
  int unsigned     port;
  real             asserted;
  real             released;
  bit              mid_frame;
  int unsigned     truncated;
  longint unsigned cycle;
} phase_rx_reset_t;

// a record that may carry either of several codes
typedef struct {
  logic [7:0]  codes[$];
  int unsigned port;
  logic [9:0]  tag;
  bit          any_tag;
} phase_record_t;

typedef enum int {
  PHASE_GOOD,
  PHASE_NOT_LAUNCHED,
  PHASE_EITHER
} phase_outcome_e;

phase_rx_reset_t phase_rx_resets[$];
bit phase_close = 1'b0;
int unsigned phase_cut_copies[RINGS];
real phase_tx_asserted[$];
real phase_tx_released[$];
phase_record_t phase_records[$];
int unsigned phase_cut_returns[RINGS];
longint unsigned phase_affected[RINGS][$];

function automatic bit phase_named(int unsigned r, longint unsigned n);
  foreach (phase_affected[r][i]) if (phase_affected[r][i] == n) return 1'b1;
  return 1'b0;
endfunction

function automatic void phase_name(int unsigned r, longint unsigned n);
  if (!phase_named(r, n)) phase_affected[r].push_back(n);
endfunction

localparam real PhaseSettle = 2_100.0;

// returns on S, with the copies cut by a receive reset taken out: a copy in
// progress at the assertion is truncated, so it never reaches the tracker
// ("Interface", Receive reset). No copy may start between the assertion
// and 2.1 us after the release, where the outcome would be either.
task automatic phase_returns(int unsigned r);
  forever begin
    bdc_model_frame frame;
    real start;
    real finish;
    int hit;
    get_returned(r, 1, frame);
    start = frame.sfd_time - PREAMBLE_TIME;
    finish = frame.sfd_time + real'(frame.wire_bytes()) * GMII_PERIOD;
    hit = -1;
    foreach (phase_rx_resets[i]) begin
      if (phase_rx_resets[i].port != 2 * r + 1) continue;
      if (phase_rx_resets[i].asserted >= start && phase_rx_resets[i].asserted <= finish) hit = i;
      checks++;
      if (start > phase_rx_resets[i].asserted && start < phase_rx_resets[i].released + PhaseSettle)
        fail($sformatf(
             "port %0d: a copy started at %0.1f ns, within 2.1 us after the receive reset at %0.1f ns, which the test must avoid",
             2 * r + 1,
             start,
             phase_rx_resets[i].asserted
             ));
      if (grid_abs(
              phase_rx_resets[i].asserted - start
          ) < 50.0 || grid_abs(
              phase_rx_resets[i].asserted - finish
          ) < 50.0)
        fail($sformatf(
             "port %0d: the receive reset at %0.1f ns lies within 50 ns of an end of the copy from %0.1f to %0.1f ns",
             2 * r + 1,
             phase_rx_resets[i].asserted,
             start,
             finish
             ));
    end

    if (hit >= 0) begin
      logic [9:0] tag;
      logic [3:0] gen;
      phase_rx_resets[hit].truncated++;
      get_tag(frame.data, tag, gen);
      if (in_flight[r].exists(int'(tag)))
        phase_rx_resets[hit].cycle = in_flight[r][int'(tag)].cycle;
      expect_error(8'h02, 2 * r + 1, '0);
      continue;
    end

    // the return of a copy that a transmit reset cut: a runt or a bad FCS
    if (frame.damaged) begin
      phase_record_t record;
      record.codes = {8'h01, 8'h04};
      record.port = 2 * r + 1;
      record.tag = '0;
      record.any_tag = 1'b0;
      phase_records.push_back(record);
      phase_cut_returns[r]++;
      continue;
    end
    on_return(r, frame);
  end
endtask

task automatic phase_scoreboard(int unsigned r, int unsigned image_span);
  ring_active[r]   = 1'b1;
  predict_next[r]  = model.rings[r].first_cycle;
  predict_last[r]  = 64'hFFFF_FFFF;
  complete_next[r] = model.rings[r].first_cycle;
  fork
    predictor(r);
    retirer(r);
    forever begin
      bdc_model_frame frame;
      get_transmitted(r, 0, frame);
      on_wire(r, 0, frame);
    end
    forever begin
      bdc_model_frame frame;
      get_transmitted(r, 1, frame);
      on_wire(r, 1, frame);
    end
    phase_returns(r);
    image_checker(r, image_span);
  join_none
endtask

// a pulse on a reset at a fraction of the core period after a rising edge
// of clk, for width ns, shorter than one core period
task automatic phase_pulse(bit transmit, int unsigned port, real fraction, real width,
                           output real asserted, output real released);
  @(posedge clk);
  #(fraction * CorePeriod);
  asserted = $realtime;
  if (transmit) begin
    u_ring0.u_phy_p.note_tx_reset($realtime);
    u_ring0.u_phy_s.note_tx_reset($realtime);
    u_ring1.u_phy_p.note_tx_reset($realtime);
    u_ring1.u_phy_s.note_tx_reset($realtime);
    gmii_tx_rst_n = 1'b0;
  end else begin
    gmii_rx_rst_n[port] = 1'b0;
  end
  #(width);
  if (transmit) gmii_tx_rst_n = 1'b1;
  else gmii_rx_rst_n[port] = 1'b1;
  released = $realtime;
endtask

// a register access in the first core cycle after a reset ends, and the
// domain ready 2.1 us later; a GMII reset leaves the effective link alone
task automatic phase_after(bit transmit, int unsigned port, string what);
  logic [31:0] value;
  @(posedge clk);
  reg_read(16'h0014, value);
  checks++;
  if (value[3:0] !== 4'hF)
    fail($sformatf("BDC_STATUS %h in the first cycle after %s, every LINK set expected", value, what
         ));
  $display("reset phase: BDC_STATUS %h in the first cycle after %s", value, what);
  #(PhaseSettle);
  reg_read(16'h0014, value);
  if (transmit) check(value[8] === 1'b1, $sformatf("TX_READY clear 2.1 us after %s", what));
  else
    check(value[4+port] === 1'b1, $sformatf("RX_READY of port %0d clear 2.1 us after %s", port, what
          ));
endtask

// A receive reset mid-frame, 200 ns into the next return on port p that
// starts at least start_ns into the cycle of its ring, or between frames,
// 300 ns after that return ends. On P it falls at start_ns.
task automatic phase_rx(int unsigned p, bit mid_frame, longint start_ns, real fraction, real width);
  phase_rx_reset_t entry;
  int unsigned r;
  bit framed;
  r = p / 2;
  wait_system(grid_next_boundary(r, 20_000) + start_ns);
  entry = '{
      port: p,
      asserted: 0.0,
      released: 0.0,
      mid_frame: mid_frame,
      truncated: 0,
      cycle: 0
  };
  if (p % 2 == 1) begin
    framed = 1'b0;
    for (int unsigned k = 0; k < 5_000 && !framed; k++) begin
      @(posedge gmii_rx_clk[p]);
      framed = gmii_rx_dv[p] === 1'b1;
    end
    check(framed, $sformatf("no return on port %0d to place a receive reset by", p));
    if (mid_frame) #200.0;
    else begin
      while (gmii_rx_dv[p] === 1'b1) @(posedge gmii_rx_clk[p]);
      #300.0;
    end
  end
  checks++;
  if (gmii_rx_dv[p] !== mid_frame)
    fail($sformatf(
         "port %0d: gmii_rx_dv is %b where the receive reset was to be placed", p, gmii_rx_dv[p]));
  phase_pulse(1'b0, p, fraction, width, entry.asserted, entry.released);
  phase_rx_resets.push_back(entry);
  red_progress($sformatf(
               "receive reset of %0.2f ns on port %0d %s, %0.2f of a core period after an edge",
               width,
               p,
               mid_frame ? "mid-frame" : "between frames",
               fraction
               ));
  phase_after(1'b0, p, $sformatf("the receive reset of port %0d", p));
endtask

// A transmit reset mid-frame, 300 ns into the launch on P of ring 0 that
// follows start_ns into its cycle, or between frames at start_ns with no
// port sending.
task automatic phase_tx(bit mid_frame, longint start_ns, real fraction, real width);
  real asserted;
  real released;
  wait_system(grid_next_boundary(0, 20_000) + start_ns);
  if (mid_frame) begin
    bit framed;
    framed = 1'b0;
    for (int unsigned k = 0; k < 5_000 && !framed; k++) begin
      @(posedge gmii_tx_clk);
      framed = gmii_tx_en[0] === 1'b1;
    end
    check(framed, "no launch on port 0 to place a transmit reset in");
    #300.0;
  end else begin
    for (int unsigned k = 0; k < 2_000 && gmii_tx_en !== '0; k++) @(posedge gmii_tx_clk);
  end
  checks++;
  if ((mid_frame && gmii_tx_en[0] !== 1'b1) || (!mid_frame && gmii_tx_en !== '0))
    fail($sformatf("gmii_tx_en is %b where the transmit reset was to be placed", gmii_tx_en));
  phase_pulse(1'b1, 0, fraction, width, asserted, released);
  phase_tx_asserted.push_back(asserted);
  phase_tx_released.push_back(released);
  red_progress($sformatf(
               "transmit reset of %0.2f ns %s, %0.2f of a core period after an edge",
               width,
               mid_frame ? "mid-frame" : "between frames",
               fraction
               ));
  phase_after(1'b1, 0, "the transmit reset");
endtask

// outcome of a frame under the transmit resets ("Interface", Transmit
// reset), with the record it logs when it is not launched: a copy on the
// wire at the assertion is cut, a frame requested before the assertion and
// launching after it is not launched and logs ERR_TX_ABORTED, a frame
// whose lead point lies in the reset is not launched and logs
// ERR_NOT_LAUNCHED, and one whose lead point lies in the 2.048 us after
// the release may go either way
function automatic phase_outcome_e phase_tx_outcome(bdc_ref_frame frame, output logic [7:0] code);
  real launch;
  real lead_point;
  real finish;
  phase_outcome_e outcome;
  outcome = PHASE_GOOD;
  code = 8'h00;
  launch = sim_of(frame.launch_ns);
  lead_point = launch - real'(model.rings[frame.ring].lead_ns);
  finish = launch + GMII_PERIOD * real'(PREAMBLE_BYTES + frame.length() + FCS_BYTES);
  foreach (phase_tx_asserted[i]) begin
    real asserted;
    real released;
    asserted = phase_tx_asserted[i];
    released = phase_tx_released[i];
    if (grid_abs(launch - asserted) < 20.0 || grid_abs(lead_point - asserted) < 20.0)
      phase_close = 1'b1;
    if (launch < asserted && finish > asserted) begin
      code = 8'h11;
      phase_cut_copies[frame.ring]++;
      return PHASE_NOT_LAUNCHED;
    end
    if (lead_point < asserted && launch >= asserted) begin
      code = 8'h11;
      return PHASE_NOT_LAUNCHED;
    end
    if (lead_point >= asserted && lead_point <= released) begin
      code = 8'h0D;
      return PHASE_NOT_LAUNCHED;
    end
    if (lead_point > released && lead_point < released + 2_048.0) begin
      code = 8'h0D;
      outcome = PHASE_EITHER;
    end
  end
  return outcome;
endfunction

// every frame against its outcome: not launched where a transmit reset
// names it, launched otherwise, and each record it logs
task automatic phase_judge_frames();
  for (int unsigned r = 0; r < RINGS; r++) begin
    bdc_ref_ring ring;
    ring = model.rings[r];
    foreach (ring.frames[n]) begin
      foreach (ring.frames[n][i]) begin
        bdc_ref_frame frame;
        phase_outcome_e outcome;
        logic [7:0] code;
        bit launched;
        frame = ring.frames[n][i];
        if (!frame.retired) continue;
        outcome  = phase_tx_outcome(frame, code);
        launched = frame.seen;
        checks++;
        if ((outcome == PHASE_GOOD && !launched) || (outcome == PHASE_NOT_LAUNCHED && launched))
          fail($sformatf(
               "%s: %s, %s expected under the transmit resets",
               frame.describe(),
               launched ? "launched" : "not launched",
               outcome == PHASE_GOOD ? "a launch" : "no launch"
               ));
        if (!launched) begin
          phase_record_t record;
          record.codes = {code};
          record.port = 2 * r;
          record.tag = '0;
          // the tag of a copy that never left whole is the design's own
          record.any_tag = code == 8'h11;
          phase_records.push_back(record);
          phase_name(r, n);
        end
      end
    end
  end
endtask

// the log against every record expected, each matched once
function automatic void phase_compare_errors();
  error_record_t remaining[$];
  phase_record_t wanted[$];
  remaining = logged_errors;
  foreach (expected_errors[e]) begin
    phase_record_t record;
    record.codes = {expected_errors[e].code};
    record.port = expected_errors[e].port;
    record.tag = expected_errors[e].tag;
    record.any_tag = expected_errors[e].any_tag;
    wanted.push_back(record);
  end
  foreach (phase_records[e]) wanted.push_back(phase_records[e]);
  $display("error log: %0d records read, %0d expected", logged_errors.size(), wanted.size());
  foreach (wanted[e]) begin
    int found;
    found = -1;
    foreach (remaining[i]) begin
      bit code_fits;
      code_fits = 1'b0;
      foreach (wanted[e].codes[c]) if (remaining[i].code == wanted[e].codes[c]) code_fits = 1'b1;
      if (found < 0 && code_fits && remaining[i].port == wanted[e].port
          && (wanted[e].any_tag || remaining[i].tag == wanted[e].tag))
        found = i;
    end
    checks++;
    if (found < 0)
      fail($sformatf(
           "error code %p port %0d tag %0d was not logged",
           wanted[e].codes,
           wanted[e].port,
           wanted[e].tag
           ));
    else remaining.delete(found);
  end
  foreach (remaining[i])
  fail($sformatf(
       "unexpected error code %02h port %0d tag %0d logged",
       remaining[i].code,
       remaining[i].port,
       remaining[i].tag
       ));
endfunction

// a status word the model holds as good
function automatic bit phase_word_good(logic [31:0] word);
  return (word[0] || word[1]) && !word[2] && !word[3] && !word[5] && !word[6];
endfunction

// Receive resets of 0.25 to 2.0 ns, each below a core period, at four
// phases between core clock edges: in the middle of a return on S of each
// ring, between two returns on S, and on P, which receives nothing in
// normal mode. Then transmit resets likewise, in the middle of a launch on
// P of ring 0 and between launches. "Interface" (Receive reset, Transmit
// reset) gives the outcome of a reset of any length: a return in progress
// is truncated, logs ERR_RX_TRUNCATED and its frame is lost at its deadline,
// with no break event; a launch cut or requested before the reset is not
// launched. The scoreboard holds every other frame to its good outcome and
// compares every image and status word with the model.
task automatic test_rx_reset_phase();
  real fractions[4] = '{0.08, 0.33, 0.58, 0.83};
  real widths[4] = '{0.25, 0.8, 1.4, 2.0};
  longint unsigned last[RINGS];
  int unsigned order[RINGS];
  reset_all();
  build_ring(0, 8, 16);
  build_ring(1, 8, 16);
  wait_ready();
  calibrate_time();
  for (int unsigned r = 0; r < RINGS; r++) begin
    small_ring(r, 8, 40_000 + 10_000 * r, 25_000);
    allow_missing[r] = 1'b1;
    phase_cut_returns[r] = 0;
    phase_cut_copies[r] = 0;
    start_ring(r);
  end
  for (int unsigned r = 0; r < RINGS; r++) phase_scoreboard(r, 560);
  wait_system(model.rings[1].boundary(3));

  // receive resets, mid-frame in the return of slot 2, after it, and on P
  foreach (fractions[i]) begin
    phase_rx(i % 2 == 0 ? 1 : 3, 1'b1, 9_000, fractions[i], widths[i]);
    #(3.0 * 50_000.0);
    drain_errors();
  end
  foreach (fractions[i]) begin
    phase_rx(i % 2 == 0 ? 3 : 1, 1'b0, 9_000, fractions[3-i], widths[i]);
    #(3.0 * 50_000.0);
    drain_errors();
  end
  phase_rx(0, 1'b0, 20_000, fractions[1], widths[3]);
  phase_rx(2, 1'b0, 20_000, fractions[2], widths[0]);
  #(3.0 * 50_000.0);
  drain_errors();

  // transmit resets, mid-frame in the launch of slot 1 of ring 0 and
  // between launches
  foreach (fractions[i]) begin
    phase_tx(1'b1, 2_500, fractions[i], widths[3-i]);
    #(3.0 * 50_000.0);
    drain_errors();
  end
  foreach (fractions[i]) begin
    phase_tx(1'b0, 20_000, fractions[i], widths[i]);
    #(3.0 * 50_000.0);
    drain_errors();
  end

  // the rings stop after three more cycles, whose frames then retire
  for (int unsigned r = 0; r < RINGS; r++) begin
    last[r] = longint'((system_now() - longint'(model.rings[r].start_ns)) /
                       longint'(model.rings[r].fast_ns)) + 3;
    predict_last[r] = last[r];
  end
  order = '{0, 1};
  if (model.rings[1].swap_point(last[1] + 1) < model.rings[0].swap_point(last[0] + 1))
    order = '{1, 0};
  foreach (order[i]) begin
    wait_system(model.rings[order[i]].swap_point(last[order[i]] + 1) - 1_500);
    ring_write(order[i], R_CTRL, 32'h0);
    sync_registers();
  end
  for (
      int unsigned k = 0;
      k < 200 && (complete_next[0] <= last[0] || complete_next[1] <= last[1]);
      k++
  )
    #2000.0;
  #20000.0;
  for (int unsigned r = 0; r < RINGS; r++) ring_active[r] = 1'b0;
  summary();
  for (int unsigned r = 0; r < RINGS; r++)
    check(complete_next[r] > last[r], $sformatf(
          "ring %0d: cycle %0d never completed in the model", r, complete_next[r]));

  // each receive reset truncated exactly the copy it met, and only mid-frame
  foreach (phase_rx_resets[i]) begin
    int unsigned r;
    r = phase_rx_resets[i].port / 2;
    checks++;
    if (phase_rx_resets[i].truncated != int'(phase_rx_resets[i].mid_frame))
      fail($sformatf(
           "receive reset %0d on port %0d at %0.1f ns met %0d copies, %0d expected",
           i,
           phase_rx_resets[i].port,
           phase_rx_resets[i].asserted,
           phase_rx_resets[i].truncated,
           phase_rx_resets[i].mid_frame
           ));
    if (phase_rx_resets[i].truncated > 0) phase_name(r, phase_rx_resets[i].cycle);
  end

  // every frame against the transmit resets, with the records of those not
  // launched
  phase_judge_frames();
  check(!phase_close,
        "a launch or lead point lies within 20 ns of a transmit reset, which the test must avoid");
  for (int unsigned r = 0; r < RINGS; r++)
    check(phase_cut_returns[r] == phase_cut_copies[r], $sformatf(
          "ring %0d: %0d returns of copies cut by a transmit reset, %0d copies cut",
          r,
          phase_cut_returns[r],
          phase_cut_copies[r]
          ));

  // Only the cycles named above are flagged, each was compared with the
  // model, and the two cycles after each are good.
  for (int unsigned r = 0; r < RINGS; r++) begin
    bdc_ref_ring ring;
    int unsigned flagged;
    ring = model.rings[r];
    flagged = 0;
    foreach (ring.status_image[n]) begin
      bit good;
      good = 1'b1;
      for (int unsigned s = 0; s < GridSlots; s++) good &= phase_word_good(ring.status_image[n][s]);
      if (!good) flagged++;
      checks++;
      if (good == phase_named(r, n))
        fail($sformatf(
             "ring %0d cycle %0d is %s in the model, %s by the resets",
             r,
             n,
             good ? "good" : "flagged",
             good ? "flagged" : "not named"
             ));
    end
    foreach (phase_affected[r][i]) begin
      longint unsigned n;
      n = phase_affected[r][i];
      checks++;
      if (!image_compared[r].exists(n))
        fail($sformatf("ring %0d: flagged cycle %0d was never read through the image port", r, n));
      for (longint unsigned k = n + 1; k <= n + 2; k++) begin
        if (phase_named(r, k)) continue;
        checks++;
        if (!image_compared[r].exists(k))
          fail($sformatf(
               "ring %0d: cycle %0d after the flagged cycle %0d was never read through the image port",
               r,
               k,
               n
               ));
      end
    end
    $display(
        "reset phase: ring %0d, cycles %p flagged by the resets, %0d flagged in the model, %0d images compared",
        r, phase_affected[r], flagged, cycles_checked[r]);
    check(cycles_checked[r] >= 20, $sformatf(
          "ring %0d: only %0d images compared", r, cycles_checked[r]));
    check_ring_counter(r, R_FRAMES_LOST, frames_lost[r], "RING_FRAMES_LOST");
  end
  check(phase_affected[0].size() > 0 && phase_affected[1].size() > 0,
        "a ring had no cycle flagged by a reset");

  // no break event: both rings still in normal mode
  for (int unsigned r = 0; r < RINGS; r++) begin
    logic [31:0] value;
    reg_read(16'(RING_WINDOW * (r + 1) + R_STATUS), value);
    check(value[2] === 1'b0, $sformatf("ring %0d broken after the resets, RING_STATUS %h", r, value
          ));
  end
  drain_errors();
  begin
    logic [31:0] dropped;
    reg_read(16'h0510, dropped);
    check(dropped == 0, $sformatf("the error log dropped %0d records", dropped));
  end
  phase_compare_errors();
endtask

`BDC_TB_TEST("rx_reset_phase", test_rx_reset_phase())
