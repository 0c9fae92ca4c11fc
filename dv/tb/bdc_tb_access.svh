// One agent process calls the bus model for every access, in the order asked,
// which keeps the compiled testbench small.
typedef enum int {
  OP_WRITE,
  OP_CHECK,
  OP_READ,
  OP_RAW_WRITE
} register_op_e;

typedef struct {
  register_op_e kind;
  logic [15:0]  address;
  logic [31:0]  data;
  logic [3:0]   strobe;
  logic [1:0]   expected;
  int unsigned  id;
} register_request_t;

`include "bdc_tb_registers.svh"

bdc_tb_registers        registers = new();
logic            [31:0] register_results     [int unsigned];
bit                     register_waiting     [int unsigned];
bit                     register_busy = 1'b0;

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

initial begin : register_agent
  forever begin
    register_request_t request;
    logic [31:0] value;
    logic [31:0] expected_data;
    bit known;
    bit done;
    bit write;
    while (registers.requests.size() == 0) @(posedge clk);
    register_busy = 1'b1;
    request = registers.requests.pop_front();
    known = 1'b0;
    expected_data = '0;
    write = request.kind inside {OP_WRITE, OP_RAW_WRITE};
    case (request.kind)
      OP_WRITE: request.expected = model.write(request.address, request.data, request.strobe);
      OP_CHECK, OP_READ: request.expected = model.read(request.address, expected_data, known);
      default: ;
    endcase
    done  = 1'b0;
    value = '0;
    fork
      begin
        if (write) u_axil.write(request.address, request.data, request.strobe, request.expected);
        else u_axil.read(request.address, value, request.expected);
        done = 1'b1;
      end
      // Ends also once the agent has taken the next request, because done is
      // shared and a loop left running would wake on every edge until its limit.
      for (int unsigned i = 0, id = request.id; i < RegisterTimeout && !done && id == request.id; i++)
        @(posedge clk);
    join_any
    if (!done) begin
      end_test($sformatf(
               "no response to a %s of %s", write ? "write" : "read", model.name_of(request.address)
               ));
    end
    if (request.kind == OP_CHECK && known && request.expected == RESP_OKAY && value !== expected_data) begin
      fail($sformatf(
           "register %s reads %h, expected %h", model.name_of(request.address), value, expected_data
           ));
    end
    register_results[request.id] = value;
    register_busy = 1'b0;
  end
end

function automatic int unsigned register_queue(register_op_e kind, logic [15:0] address,
                                               logic [31:0] data, logic [3:0] strobe,
                                               logic [1:0] expected);
  return registers.queue(kind, address, data, strobe, expected);
endfunction

task automatic register_wait(int unsigned id, output logic [31:0] value);
  register_waiting[id] = 1'b1;
  while (!register_results.exists(id)) @(posedge clk);
  value = register_results[id];
  register_results.delete(id);
  register_waiting.delete(id);
endtask

// Every queued access carried out. The results that no process waits for
// are dropped, but a result that another process is about to collect in
// register_wait stays, or that process would wait for ever.
task automatic sync_registers();
  int unsigned unclaimed[$];
  while (registers.requests.size() > 0 || register_busy) @(posedge clk);
  foreach (register_results[id]) if (!register_waiting.exists(id)) unclaimed.push_back(id);
  foreach (unclaimed[i]) register_results.delete(unclaimed[i]);
endtask

function automatic void reg_write(logic [15:0] address, logic [31:0] data,
                                  logic [3:0] strobe = 4'hF);
  registers.queue_write(address, data, strobe);
endfunction

function automatic void reg_check(logic [15:0] address);
  registers.queue_check(address);
endfunction

// a write with a response that the caller gives, outside the model
task automatic guarded_write(logic [15:0] address, logic [31:0] data, logic [3:0] strobe,
                             logic [1:0] expected);
  logic [31:0] value;
  register_wait(register_queue(OP_RAW_WRITE, address, data, strobe, expected), value);
endtask

// a read whose value the caller judges
task automatic reg_read(logic [15:0] address, output logic [31:0] data);
  register_wait(register_queue(OP_READ, address, '0, '0, RESP_OKAY), data);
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

// image port, through one agent process for the same reason as the
// register port; reads that get no answer fail and return ok clear
typedef struct {
  bit          write;
  logic [31:0] address;
  bytes_t      data;
  int unsigned count;
  logic [1:0]  expected;
  int unsigned id;
} image_request_t;

image_request_t image_requests    [$];
bytes_t         image_results     [int unsigned];
bit             image_ok          [int unsigned];
int unsigned    image_next_id = 0;

initial begin : image_agent
  forever begin
    image_request_t request;
    logic [1:0] response;
    bytes_t got;
    bit done;
    while (image_requests.size() == 0) @(posedge clk);
    request = image_requests.pop_front();
    done = 1'b0;
    response = RESP_SLVERR;
    got = {};
    fork
      begin
        if (request.write) begin
          u_image.write_bytes(4'd1, request.address, request.data, 3'd4, request.expected);
          response = request.expected;
        end else begin
          u_image.read_bytes(4'd2, request.address, request.count, 3'd4, got, response);
        end
        done = 1'b1;
      end
      for (int unsigned i = 0, id = request.id; i < 20_000 && !done && id == request.id; i++)
        @(posedge clk);
    join_any
    image_ok[request.id] = done && response == request.expected;
    image_results[request.id] = got;
  end
end

task automatic image_access(bit write, logic [31:0] address, bytes_t data, int unsigned count,
                            logic [1:0] expected, output bytes_t result, output bit ok);
  int unsigned id;
  id = image_next_id++;
  image_requests.push_back('{write, address, data, count, expected, id});
  while (!image_ok.exists(id)) @(posedge clk);
  ok = image_ok[id];
  result = image_results[id];
  image_ok.delete(id);
  image_results.delete(id);
endtask

// a burst never crosses a 4 KiB boundary, which also keeps it within 256
// beats of 16 bytes, so longer transfers are split there
task automatic image_write(int unsigned ring, int unsigned offset, bytes_t data);
  int unsigned done;
  done = 0;
  while (done < data.size()) begin
    bytes_t part;
    bytes_t result;
    bit ok;
    logic [1:0] expected;
    int unsigned length;
    length = 4096 - (offset + done) % 4096;
    if (length > data.size() - done) length = data.size() - done;
    part = data[done:done+length-1];
    expected = model.rings[ring].output_write_response();
    checks++;
    image_access(1'b1, IMG_RING_WINDOW * ring + offset + done, part, 0, expected, result, ok);
    if (!ok) fail($sformatf("image write of ring %0d at %h got no response", ring, offset + done));
    if (expected == RESP_OKAY)
      foreach (part[i]) model.rings[ring].write_output(offset + done + i, part[i]);
    done += length;
  end
endtask

task automatic image_read(int unsigned ring, int unsigned offset, int unsigned count,
                          output bytes_t data, output bit ok);
  int unsigned done;
  bytes_t none;
  data = {};
  ok   = 1'b1;
  done = 0;
  while (done < count) begin
    bytes_t part;
    bit part_ok;
    int unsigned length;
    length = 4096 - (offset + done) % 4096;
    if (length > count - done) length = count - done;
    image_access(1'b0, IMG_RING_WINDOW * ring + offset + done, none, length, RESP_OKAY, part,
                 part_ok);
    ok   = ok && part_ok;
    data = {data, part};
    done += length;
  end
endtask

// the PHY monitors are off until every domain has left reset, because a
// transmitter's outputs are undefined until its reset has reached it
int unsigned phy_violations_before = 0;

function automatic int unsigned phy_violations();
  return u_ring0.u_phy_p.violations + u_ring0.u_phy_s.violations + u_ring1.u_phy_p.violations
      + u_ring1.u_phy_s.violations;
endfunction

function automatic void phy_monitors(bit on);
  if (on) phy_violations_before = phy_violations();
  u_ring0.u_phy_p.strict = on;
  u_ring0.u_phy_s.strict = on;
  u_ring1.u_phy_p.strict = on;
  u_ring1.u_phy_s.strict = on;
  u_ring0.u_phy_p.monitor_enable = on;
  u_ring0.u_phy_s.monitor_enable = on;
  u_ring1.u_phy_p.monitor_enable = on;
  u_ring1.u_phy_s.monitor_enable = on;
endfunction

// every reset at once, with assertions held off until each domain has seen
// its reset on a clock edge
task automatic reset_all();
  phy_monitors(1'b0);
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
  repeat (20) @(posedge clk);
  phy_monitors(1'b1);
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
