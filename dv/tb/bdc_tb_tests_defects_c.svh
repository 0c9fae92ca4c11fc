// breaks and returns at the pins: the position after a cut last frame, a
// bad FCS on an intact ring, and healing into reversed mode and back

// spare time on top of a bound for the 2 us poll of RED_STATUS and its read
localparam real DefectPollSlack = 2_500.0;

// a return hook that damages the FCS of the S return of one launch, found
// by the SFD of its launch; every other return goes to the usual hook
class defect_fcs_hook extends bdc_tb_return_hook;

  real         launch_sfd = -1.0;
  int          port_wanted = 1;
  int unsigned hits;

  function new(int unsigned ring_index, int unsigned seed_value);
    super.new(ring_index, seed_value);
  endfunction

  virtual function bit alter(bdc_model_frame frame, int port);
    if (launch_sfd > 0.0 && port == port_wanted && frame.cyclic() && frame.sfd_time > launch_sfd - 20.0
        && frame.sfd_time < launch_sfd + 20.0) begin
      frame.inject = INJECT_BAD_FCS;
      hits++;
      return 1'b1;
    end
    return super.alter(frame, port);
  endfunction

endclass

defect_fcs_hook defect_hooks[RINGS];

function automatic void defect_hooks_install();
  for (int unsigned r = 0; r < RINGS; r++) begin
    defect_hooks[r] = new(r, run_seed);
    hooks[r] = defect_hooks[r];
    if (r == 0) u_ring0.return_hook = defect_hooks[r];
    else u_ring1.return_hook = defect_hooks[r];
  end
endfunction

// the first reading at or after an instant, or -1
function automatic int defect_reading_from(int unsigned r, real since);
  foreach (red_readings[r][i]) if (red_readings[r][i].at >= since) return i;
  return -1;
endfunction

function automatic void defect_readings(int unsigned r);
  foreach (red_readings[r][i])
    $display("ring %0d: RED_STATUS %h from %0d ns", r, red_readings[r][i].value,
             longint'(red_readings[r][i].at + clock_offset));
endfunction

task automatic defect_counter(int unsigned r, logic [15:0] offset, output logic [31:0] value);
  reg_read(16'(RING_WINDOW * (r + 1) + offset), value);
endtask

// item 9: segment 2 of a four-node ring breaks while the last frame of a
// cycle crosses it, with a broken-mode timeout of 300 us; the position must
// be read within two cycles of the break
task automatic test_d09_position_late();
  bdc_ref_ring ring;
  longint unsigned cycle;
  longint last_offset;
  real reach;
  real delay;
  red_start(4, 31_250, 31_250, 1'b0);
  for (int unsigned r = 0; r < RINGS; r++) ring_write(r, R_TIMEOUT_BROKEN, 300_000);
  sync_registers();
  ring = model.rings[0];
  cycle = ring.first_cycle + 3;

  // slot 3 is the last launch of every cycle
  last_offset = 0;
  for (int unsigned s = 0; s < SLOTS; s++) begin
    if (ring.slots[ring.active][s].valid && longint'(ring.slots[ring.active][s].offset_ns) > last_offset)
      last_offset = longint'(ring.slots[ring.active][s].offset_ns);
  end
  wait_system(ring.boundary(cycle) + last_offset - 500);
  do @(posedge gmii_tx_clk); while (gmii_tx_en[0] !== 1'b1);
  reach = $realtime + PREAMBLE_TIME;
  for (int unsigned s = 0; s < 2; s++) reach += cable_ns(0, s) + node_of(0, s + 1).forward_ns;
  #(reach - $realtime + 200.0);
  red_break(0, 2);

  wait_system(ring.boundary(cycle + 12));
  delay = red_position_delay(0, red_breaks[0][$], 2) * real'(ring.fast_ns);
  red_progress($sformatf("ring 0: position read %0.1f us after the break", delay / 1000.0));
  check(delay <= 2.0 * real'(ring.fast_ns) + DefectPollSlack, $sformatf(
        "ring 0: position of the break read %0.1f us after it, within two cycles (%0.1f us) expected",
        delay / 1000.0, 2.0 * real'(ring.fast_ns) / 1000.0));
  if (delay > 2.0 * real'(ring.fast_ns) + DefectPollSlack) defect_readings(0);

  red_stop();
  red_summary();
  check(frames_lost[0] > 0, "ring 0: the break cut no frame");
  red_final(0, 1, 0);
  red_final(1, 0, 0);
endtask

// item 10: one S return with a bad FCS on an intact ring. The ring enters
// broken mode and reads CLOSED. The frame's normal deadline falls due
// while the ring is broken and closed, so it is extended once and is no
// second break, and the ring is normal from the boundary after CLOSED.
task automatic d10_table(int unsigned r, int unsigned fast_ns);
  int unsigned n;
  n = node_count(r);
  set_desc(r, 0, CMD_BC_RD, 32'h0008_0000, n, 0, 0, 0, 2);
  set_desc(r, 1, CMD_LOG_RW, 32'h0001_0000, 3 * n, 0, 16 * n, 16, 16 * n);
  set_desc(r, 2, CMD_CFG_RD, 32'h0000_0101, 1, 0, 0, 1320, 8);
  set_desc(r, 3, CMD_BC_RD, 32'h0018_0000, n, 0, 0, 1350, 4);
  set_slot(r, 0, 0, 0, 1);
  set_slot(r, 1, 2_000, 1, 1);
  set_slot(r, 2, 11_000, 2, 1);
  set_slot(r, 3, longint'(fast_ns) - 9_000, 3, 1);
  commit_table(r);
  red_slots[r] = 4;
endtask

task automatic d10_case(int unsigned r);
  bdc_ref_ring ring;
  longint unsigned cycle;
  real launch;
  real fault_at;
  real normal_due;
  real broken_due;
  real broken_at;
  real closed_at;
  real normal_at;
  real boundary_after;
  logic [31:0] value;
  int first;
  ring = model.rings[r];
  cycle = cycle_at(r, $realtime) + 2;
  launch = red_launch_at(r, cycle, 1);
  normal_due = launch + real'(ring.timeout_normal_ns);
  broken_due = launch + real'(ring.timeout_broken_ns);
  fault_at = launch - 300.0;
  defect_hooks[r].launch_sfd = launch + PREAMBLE_TIME;
  red_fault_window(r, fault_at, fault_at + red_detect_bound[r]);

  red_wait_status(r, fault_at, 32'h0000_0001, 32'h0000_0001, red_detect_bound[r], broken_at);
  check(defect_hooks[r].hits == 1, $sformatf("ring %0d: %0d returns damaged, 1 expected", r, defect_hooks[r].hits));
  check(broken_at >= 0.0, $sformatf("ring %0d: no broken mode after a bad FCS", r));
  if (broken_at < 0.0) return;
  red_wait_status(r, broken_at, 32'h0000_0041, 32'h0000_0041, 4.0 * real'(ring.fast_ns), closed_at);
  check(closed_at >= 0.0, $sformatf("ring %0d: the intact ring never read CLOSED", r));
  if (closed_at < 0.0) return;
  boundary_after = sim_of(ring.boundary(cycle_at(r, closed_at - 2_000.0) + 1));
  if (!(closed_at < normal_due && normal_due < boundary_after)) begin
    fail($sformatf("ring %0d: CLOSED read at %0.1f us, normal deadline %0.1f us, next boundary %0.1f us, so the case is not reached",
                   r, closed_at / 1000.0, normal_due / 1000.0, boundary_after / 1000.0));
    return;
  end

  // no loss at the normal deadline, one at the extended one
  wait_system(longint'(normal_due + clock_offset) + 3_000);
  defect_counter(r, R_FRAMES_LOST, value);
  check(value == 0, $sformatf("ring %0d: RING_FRAMES_LOST reads %0d 3 us after the normal deadline, 0 expected", r,
                              value));
  defect_counter(r, R_RED_BREAKS, value);
  check(value == 1, $sformatf("ring %0d: RED_BREAKS reads %0d after the normal deadline of the damaged frame, 1 expected",
                              r, value));

  red_wait_status(r, broken_at, 32'h0000_0001, 32'h0000_0000, 6.0 * real'(ring.fast_ns), normal_at);
  check(normal_at >= 0.0 && normal_at <= boundary_after + DefectPollSlack, $sformatf(
        "ring %0d: normal mode read at %0.1f us, from the boundary at %0.1f us after CLOSED expected", r,
        normal_at / 1000.0, boundary_after / 1000.0));
  first = defect_reading_from(r, closed_at);
  for (int i = first; i >= 0 && i < red_readings[r].size() && red_readings[r][i].at < normal_at; i++) begin
    check(red_readings[r][i].value[6] === 1'b1, $sformatf(
          "ring %0d: RED_STATUS %h at %0.1f us, between CLOSED and normal mode", r, red_readings[r][i].value,
          red_readings[r][i].at / 1000.0));
  end

  wait_system(longint'(broken_due + clock_offset) + 3_000);
  defect_counter(r, R_FRAMES_LOST, value);
  check(value == 1, $sformatf("ring %0d: RING_FRAMES_LOST reads %0d 3 us after the extended deadline, 1 expected", r,
                              value));
  red_progress($sformatf("ring %0d: broken after %0.1f us, closed after %0.1f us, normal after %0.1f us", r,
                         (broken_at - fault_at) / 1000.0, (closed_at - fault_at) / 1000.0,
                         normal_at < 0.0 ? -1.0 : (normal_at - fault_at) / 1000.0));
endtask

task automatic test_d10_fcs_extend();
  reset_all();
  red_done = '{1'b0, 1'b0};
  build_ring(0, 4, 16);
  build_ring(1, 5, 16);
  defect_hooks_install();
  wait_ready();
  calibrate_time();
  for (int unsigned r = 0; r < RINGS; r++) begin
    set_ring(r, 31_250, 1, 12_000, ring_forward_ns(r) + 20_000);
    ring_write(r, R_TIMEOUT_BROKEN, 60_000);
    d10_table(r, 31_250);
    red_detect_bound[r] = 31_250.0 + real'(ring_loop_ns(r)) + 20_000.0;
    start_ring(r);
    start_red_scoreboard(r, 100_000, 1360);
  end
  for (int unsigned r = 0; r < RINGS; r++) begin
    automatic int unsigned ring_index = r;
    fork
      begin
        wait_system(model.rings[ring_index].boundary(model.rings[ring_index].first_cycle + 2));
        d10_case(ring_index);
        red_done[ring_index] = 1'b1;
      end
    join_none
  end
  wait (red_done[0] && red_done[1]);
  wait_system(model.rings[0].boundary(cycle_at(0, $realtime) + 3));
  red_stop();
  red_summary();
  for (int unsigned r = 0; r < RINGS; r++) red_final(r, 1, 1);
endtask

`BDC_TB_TEST("d09_position_late", test_d09_position_late())
`BDC_TB_TEST("d10_fcs_extend", test_d10_fcs_extend())
