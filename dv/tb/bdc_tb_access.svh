// register port, checked against the model; one access at a time, since
// background processes also use it
bit axil_lock = 1'b0;

// a register access that gets no response ends the test at once, rather
// than at the watchdog, because nothing after it can be trusted
localparam int unsigned RegisterTimeout = 4000;

task automatic end_test(string reason);
  fail(reason);
  $display("FAIL bdc_tb at %0.1f ns: %s, so the test ends here", $realtime, reason);
  report_failures();
  $display("FAIL bdc_tb test %s seed %0d: %0d failures in %0d checks", test_name, run_seed,
           failures, checks);
  $finish;
endtask

task automatic guarded_write(logic [15:0] address, logic [31:0] data, logic [3:0] strobe,
                             logic [1:0] expected);
  bit done;
  done = 1'b0;
  fork
    begin
      u_axil.write(address, data, strobe, expected);
      done = 1'b1;
    end
    for (int unsigned i = 0; i < RegisterTimeout && !done; i++) @(posedge clk);
  join_any
  if (!done) end_test($sformatf("no response to a write of %s", model.name_of(address)));
endtask

task automatic guarded_read(logic [15:0] address, output logic [31:0] data,
                            input logic [1:0] expected);
  bit done;
  logic [31:0] value;
  done = 1'b0;
  fork
    begin
      u_axil.read(address, value, expected);
      done = 1'b1;
    end
    for (int unsigned i = 0; i < RegisterTimeout && !done; i++) @(posedge clk);
  join_any
  if (!done) end_test($sformatf("no response to a read of %s", model.name_of(address)));
  data = value;
endtask

task automatic lock_axil();
  while (axil_lock) @(posedge clk);
  axil_lock = 1'b1;
endtask

task automatic reg_write(logic [15:0] address, logic [31:0] data, logic [3:0] strobe = 4'hF);
  logic [1:0] expected;
  lock_axil();
  expected = model.write(address, data, strobe);
  checks++;
  guarded_write(address, data, strobe, expected);
  axil_lock = 1'b0;
endtask

task automatic reg_check(logic [15:0] address);
  logic [31:0] expected;
  logic [31:0] data;
  logic [1:0] response;
  bit known;
  response = model.read(address, expected, known);
  checks++;
  lock_axil();
  guarded_read(address, data, response);
  axil_lock = 1'b0;
  if (known && response == RESP_OKAY && data !== expected) begin
    fail($sformatf("register %s reads %h, expected %h", model.name_of(address), data, expected));
  end
endtask

// a read whose value the caller judges
task automatic reg_read(logic [15:0] address, output logic [31:0] data);
  logic [31:0] expected;
  bit known;
  logic [1:0] response;
  response = model.read(address, expected, known);
  lock_axil();
  guarded_read(address, data, response);
  axil_lock = 1'b0;
endtask

// system time against simulation time: the snapshot is taken in one core
// cycle between the read address handshake and the read response, so the
// offset is one of a few values a core period apart
real time_read_edges       [$];
bit  time_read_open = 1'b0;
real last_core_edge;
real clock_offsets         [$];
real clock_offset;

always @(posedge clk) begin
  if (time_read_open) time_read_edges.push_back($realtime);
  if (s_axil_arvalid && s_axil_arready && s_axil_araddr == 16'h0100) begin
    time_read_edges = {last_core_edge, $realtime};
    time_read_open  = 1'b1;
  end
  if (s_axil_rvalid && time_read_open) time_read_open = 1'b0;
  last_core_edge = $realtime;
end

task automatic calibrate_time();
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] fraction;
  real snapshot;
  reg_read(16'h0100, low);
  reg_read(16'h0104, high);
  reg_read(16'h0108, fraction);
  snapshot = real'({high, low}) + real'(fraction) / 4294967296.0;
  clock_offsets.delete();
  foreach (time_read_edges[i]) clock_offsets.push_back(snapshot - time_read_edges[i]);
  clock_offset = 0.0;
  foreach (clock_offsets[i]) clock_offset += clock_offsets[i];
  clock_offset = clock_offset / real'(clock_offsets.size());
  checks++;
  if (clock_offsets.size() == 0) fail("no time snapshot window seen");
endtask

function automatic longint system_now();
  return longint'($realtime + clock_offset);
endfunction

function automatic real sim_of(longint system_ns);
  return real'(system_ns) - clock_offset;
endfunction

task automatic wait_system(longint system_ns);
  real at;
  at = sim_of(system_ns);
  if (at > $realtime) #(at - $realtime);
endtask

// image port

task automatic image_write(int unsigned ring, int unsigned offset, bytes_t data,
                           logic [1:0] expected = RESP_OKAY);
  logic [31:0] address;
  address = IMG_RING_WINDOW * ring + offset;
  checks++;
  u_image.write_bytes(4'(ring), address, data, 3'd4, expected);
  if (expected == RESP_OKAY) foreach (data[i]) model.rings[ring].write_output(offset + i, data[i]);
endtask

// bounded read; a port that does not answer fails the check
task automatic image_read(int unsigned ring, int unsigned offset, int unsigned count,
                          output bytes_t data, output bit ok);
  logic [1:0] response;
  bit done;
  bytes_t got;
  done = 1'b0;
  fork
    begin
      u_image.read_bytes(4'(8 + ring), IMG_RING_WINDOW * ring + offset, count, 3'd4, got, response);
      done = 1'b1;
    end
    begin
      repeat (20_000) begin
        @(posedge clk);
        if (done) break;
      end
    end
  join_any
  ok   = done && response == RESP_OKAY;
  data = got;
endtask

// every reset at once, with assertions held off until each domain has seen
// its reset on a clock edge
task automatic reset_all();
  $assertoff;
  #0.5;
  rst_n = 1'b0;
  gmii_tx_rst_n = 1'b0;
  gmii_rx_rst_n = '0;
  repeat (40) @(posedge clk);
  $asserton;
  gmii_tx_rst_n <= 1'b1;
  gmii_rx_rst_n <= '1;
  repeat (20) @(posedge clk);
  rst_n <= 1'b1;
  model.reset();
endtask

// first register access after the clear, then the wait for the GMII domains
task automatic wait_ready(int unsigned polls = 2000);
  logic [31:0] status;
  int unsigned waited;
  waited = 0;
  while (!s_axil_awready && waited <= FirstAccessCycles) begin
    @(posedge clk);
    waited++;
  end
  check(s_axil_awready === 1'b1, "register port not ready 1,100 cycles after reset");
  reg_read(16'h0014, status);
  waited = 0;
  while (status[8:4] !== 5'h1F && waited < polls) begin
    repeat (200) @(posedge clk);
    reg_read(16'h0014, status);
    waited++;
  end
  check(status[8:4] === 5'h1F, $sformatf("GMII domains not ready, BDC_STATUS %h", status));
endtask
