// exact time against a rational model

longint               post_edges;
bit                   model_enable;
units_t               model_base;
longint               model_ticks;
units_t               model_adjust;
longint               model_rate;
longint               model_rate_port;
logic   [EPOCH_W-1:0] model_epoch;
longint               model_checks;
longint               model_wraps;
units_t               model_last;
longint               pending_rate     [longint];
longint               pending_rate_port[longint];
logic   [   NS_W-1:0] pending_load     [longint];
logic   [   NS_W-1:0] pending_step     [longint];

always @(posedge clk) post_edges = rst_n ? post_edges + 1 : 0;

function automatic longint clamp_rate(input longint value);
  if (value > RateLimit) return RateLimit;
  if (value < -RateLimit) return -RateLimit;
  return value;
endfunction

task automatic model_reset();
  model_base = '0;
  model_ticks = 0;
  model_adjust = '0;
  model_rate = 0;
  model_rate_port = 0;
  model_epoch = '0;
  model_last = '0;
  pending_rate.delete();
  pending_rate_port.delete();
  pending_load.delete();
  pending_step.delete();
endtask

always @(negedge clk) begin
  units_t expected;
  units_t seen;
  longint j;
  bit jumped;
  if (model_enable) begin
    seen = {system_time.ns, system_time.frac};
    if (!rst_n) begin
      model_reset();
      if (seen != '0 || epoch != '0 || rate != '0)
        fail($sformatf("time %h epoch %0d rate %0d in reset", seen, epoch, rate));
    end else begin
      j = post_edges;
      if (pending_rate.exists(j)) begin
        model_rate = pending_rate[j];
        pending_rate.delete(j);
      end
      if (pending_rate_port.exists(j)) begin
        model_rate_port = pending_rate_port[j];
        pending_rate_port.delete(j);
      end
      model_ticks++;
      jumped = pending_load.exists(j) || pending_step.exists(j);
      if (pending_load.exists(j)) begin
        model_base   = {pending_load[j], 32'h0};
        model_ticks  = 0;
        model_adjust = '0;
        model_epoch++;
        pending_load.delete(j);
      end else begin
        model_adjust = model_adjust + units_t'(model_rate);
        if (pending_step.exists(j)) begin
          model_adjust = model_adjust + {pending_step[j], 32'h0};
          model_epoch++;
          pending_step.delete(j);
        end
      end
      expected = model_base + units_t'((128'(model_ticks) * 128'(TickTwelfths)) / 128'd12)
                 + model_adjust;
      model_checks++;
      if (seen != expected) fail($sformatf("edge %0d time %h expected %h", j, seen, expected));
      if (epoch != model_epoch)
        fail($sformatf("edge %0d epoch %0d expected %0d", j, epoch, model_epoch));
      if (longint'(rate) != model_rate_port)
        fail($sformatf("edge %0d rate %0d expected %0d", j, rate, model_rate_port));
      if (seen[NS_W+FRAC_W-1] == 1'b0 && model_last[NS_W+FRAC_W-1] == 1'b1 && !jumped)
        model_wraps++;
      model_last = seen;
    end
  end
end

// controls are driven at a falling edge and taken at the next rising edge
task automatic drive_rate(input longint value);
  longint q;
  @(negedge clk);
  q = post_edges;
  ctrl.rate_valid = 1'b1;
  ctrl.rate = RATE_W'(value);
  ctrl.step = 1'b0;
  ctrl.load = 1'b0;
  pending_rate[q+1+ControlLatency] = clamp_rate(value);
  pending_rate_port[q+2] = clamp_rate(value);
endtask

task automatic drive_time(input bit load, input bit step, input logic [NS_W-1:0] load_ns,
                          input logic [NS_W-1:0] step_ns);
  longint q;
  @(negedge clk);
  q = post_edges;
  ctrl.rate_valid = 1'b0;
  ctrl.load = load;
  ctrl.load_ns = load_ns;
  ctrl.step = step;
  ctrl.step_ns = step_ns;
  if (load) pending_load[q+1+ControlLatency] = load_ns;
  else if (step) pending_step[q+1+ControlLatency] = step_ns;
endtask

task automatic end_control();
  @(negedge clk);
  ctrl = '0;
endtask

task automatic wait_cycles(input longint cycles);
  longint remaining;
  remaining = cycles;
  while (remaining > 0) begin
    @(posedge clk);
    remaining--;
  end
endtask

// reset released just after a falling edge so the next rising edge is the first
task automatic core_reset(input longint cycles, input real assert_offset_ns);
  #(assert_offset_ns);
  rst_n = 1'b0;
  ctrl  = '0;
  core_generation++;
  for (longint i = 0; i < cycles; i++) @(negedge clk);
  #(0.2);
  rst_n = 1'b1;
endtask

function automatic longint random_rate(ref logic [31:0] state);
  logic [31:0] pick;
  pick = xorshift(state);
  case (pick % 10)
    0: return RateLimit;
    1: return -RateLimit;
    8: return RateLimit + 1;
    9: return -RateLimit - 1;
    2: return RateLimit + 1 + (draw(state, 1000));
    3: return -RateLimit - 1 - (draw(state, 1000));
    4: return 64'sh7fff_ffff;
    5: return -64'sh8000_0000;
    default: return longint'(draw(state, (2 * RateLimit + 1))) - RateLimit;
  endcase
endfunction

task automatic run_exact();
  logic [31:0] state;
  logic [NS_W-1:0] value;
  longint start_checks;
  state = seed_stream(1);
  watchdog_limit = 1_400_000;
  for (int d = 0; d < Domains; d++) domain_ppm[d] = real'(int'(draw(state, 201)) - 100);
  model_enable = 1'b1;
  model_checks = 0;
  model_wraps  = 0;
  core_reset(4, 0.3);
  for (int d = 0; d < Domains; d++) domain_release(d);

  // nominal ticks
  wait_cycles(200_000);

  // rates inside, at and beyond the limit, some back to back
  repeat (150) begin
    drive_rate(random_rate(state));
    if (draw(state, 4) == 0) drive_rate(random_rate(state));
    end_control();
    wait_cycles(1 + draw(state, 2000));
  end
  drive_rate(0);
  end_control();
  wait_cycles(20);

  // steps and loads, with the rate running
  drive_rate(random_rate(state));
  end_control();
  repeat (120) begin
    case (draw(
        state, 6
    ))
      0: drive_time(0, 1, '0, NS_W'(draw(state, 1000)));
      1: drive_time(0, 1, '0, -NS_W'(draw(state, 1000)));
      2: drive_time(0, 1, '0, {xorshift(state), xorshift(state)});
      3: drive_time(1, 0, {xorshift(state), xorshift(state)}, '0);
      4: drive_time(1, 1, {xorshift(state), xorshift(state)}, NS_W'(xorshift(state)));
      default: begin
        drive_time(0, 1, '0, -NS_W'(draw(state, 100_000)));
        drive_time(1, 0, {xorshift(state), xorshift(state)}, '0);
        drive_time(0, 1, '0, NS_W'(draw(state, 100_000)));
      end
    endcase
    if (draw(state, 3) == 0) drive_rate(random_rate(state));
    end_control();
    wait_cycles(1 + draw(state, 1500));
  end

  // wrap of the nanosecond count, at both rate limits
  start_checks = model_wraps;
  drive_rate(RateLimit);
  drive_time(1, 0, -NS_W'(3000), '0);
  end_control();
  wait_cycles(3000);
  drive_rate(-RateLimit);
  drive_time(1, 0, -NS_W'(2000), '0);
  end_control();
  wait_cycles(3000);
  drive_rate(0);
  drive_time(0, 1, '0, -NS_W'(8000));
  end_control();
  wait_cycles(3000);
  if (model_wraps - start_checks < 3)
    fail($sformatf("expected three wraps of the 64-bit count, saw %0d", model_wraps - start_checks
         ));

  // reset in mid-run, then a load in the first cycle after it
  drive_rate(random_rate(state));
  end_control();
  wait_cycles(50_000);
  @(posedge clk);
  core_reset(3 + draw(state, 5), 0.37 + real'(draw(state, 1000)) / 1000.0);
  value = {xorshift(state), xorshift(state)};
  ctrl.load = 1'b1;
  ctrl.load_ns = value;
  pending_load[1+ControlLatency] = value;
  @(negedge clk);
  ctrl = '0;
  wait_cycles(100_000);

  // reset again, with a read and a rate change in the first cycle after it
  @(posedge clk);
  #(0.9);
  core_reset(2, 0.0);
  ctrl.rate_valid = 1'b1;
  ctrl.rate = RATE_W'(-RateLimit / 3);
  pending_rate[1+ControlLatency] = -RateLimit / 3;
  pending_rate_port[2] = -RateLimit / 3;
  @(negedge clk);
  ctrl = '0;

  // run out the rest of the long run
  while (model_checks < 1_000_000) begin
    wait_cycles(1000);
    if (draw(state, 50) == 0) begin
      drive_rate(random_rate(state));
      end_control();
    end
  end
  wait_cycles(10);
  model_enable = 1'b0;
  $display("bdc_timebase_tb: exact checks %0d ticks, %0d wraps", model_checks, model_wraps);
  if (model_checks < 1_000_000) fail("long run ended early");
endtask
