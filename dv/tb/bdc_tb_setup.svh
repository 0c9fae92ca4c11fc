// ring models, tables and ring settings

function automatic bdc_node_model node_of(int unsigned r, int unsigned j);
  return r == 0 ? u_ring0.get_node(j) : u_ring1.get_node(j);
endfunction

function automatic int unsigned node_count(int unsigned r);
  return r == 0 ? u_ring0.node_count : u_ring1.node_count;
endfunction

// node j answers logical reads and writes of span bytes at base + span * (j - 1),
// from process data filled from the seed
function automatic void build_ring(int unsigned r, int unsigned count, int unsigned span,
                                   logic [31:0] base = 32'h0001_0000);
  bdc_model_random random;
  if (r == 0) u_ring0.configure(count, run_seed);
  else u_ring1.configure(count, run_seed + 7);
  hooks[r] = new(r, run_seed);
  if (r == 0) u_ring0.return_hook = hooks[r];
  else u_ring1.return_hook = hooks[r];
  random = new(run_seed, 700 + r);
  for (int unsigned j = 1; j <= count; j++) begin
    bdc_node_model node;
    int unsigned   window;
    node   = node_of(r, j);
    window = NODE_MAPPING_WINDOW;
    node.poke_field(NODE_CONFIGURED_ADDRESS, longint'(j) + 64'h100, 2);
    node.poke_field(window, longint'(base) + longint'(span) * (longint'(j) - 1), 4);
    node.poke_field(window + 4, longint'(span), 2);
    node.poke_field(window + 6, longint'(NODE_PROCESS_DATA), 2);
    node.poke(window + 8, 8'h03);
    for (int unsigned i = 0; i < span; i++) node.poke(NODE_PROCESS_DATA + i, 8'(random.next()));
  end
endfunction

function automatic void ring_write(int unsigned r, logic [15:0] offset, logic [31:0] data);
  registers.queue_ring_write(r, offset, data);
endfunction

function automatic void ring_check(int unsigned r, logic [15:0] offset);
  registers.queue_ring_check(r, offset);
endfunction

function automatic void set_slot(int unsigned r, int unsigned s, longint offset, int unsigned first,
                                 int unsigned count, bdc_cycle_class_e cycle_class = CLASS_FAST,
                                 bit valid = 1'b1);
  registers.slot(r, s, offset, first, count, cycle_class, valid);
endfunction

function automatic void set_desc(int unsigned r, int unsigned d, bdc_cmd_e command,
                                 logic [31:0] address, int unsigned expected_wkc,
                                 int unsigned out_offset, int unsigned out_len,
                                 int unsigned in_offset, int unsigned in_len);
  registers.desc(r, d, command, address, expected_wkc, out_offset, out_len, in_offset, in_len);
endfunction

// commit, wait for the swap and copy to end, then check the status and gap
task automatic commit_table(int unsigned r, bit check_status = 1'b1, int unsigned polls = 200);
  logic [31:0] status;
  ring_write(r, R_TABLE_COMMIT, 32'h1);
  reg_read(16'(RING_WINDOW * (r + 1) + R_TABLE_STATUS), status);
  for (int unsigned i = 0; i < polls && status[0] === 1'b1; i++) begin
    repeat (50) @(posedge clk);
    reg_read(16'(RING_WINDOW * (r + 1) + R_TABLE_STATUS), status);
  end
  check(status[0] === 1'b0, $sformatf("ring %0d table still busy after its commit", r));
  model.rings[r].table_copied();
  if (check_status) begin
    ring_check(r, R_TABLE_STATUS);
    ring_check(r, R_GAP);
  end
endtask

// ring settings; the cycle start is placed far enough ahead that the first
// cycle is the one at RING_START
function automatic void set_ring(int unsigned r, int unsigned fast_ns, int unsigned slow_multiple,
                                 int unsigned lead_ns, int unsigned timeout_ns);
  registers.settings(r, node_count(r), fast_ns, slow_multiple, lead_ns, timeout_ns);
endfunction

task automatic start_ring(int unsigned r, longint ahead_ns = 60_000);
  longint start;
  start = ((system_now() + ahead_ns) / 1000) * 1000;
  ring_write(r, R_START_LO, start[31:0]);
  ring_write(r, R_START_HI, start[63:32]);
  ring_write(r, R_CTRL, 32'h1);
  sync_registers();
  model.rings[r].start(system_now());
  check(model.rings[r].first_cycle == 0, $sformatf("ring %0d start placed too late", r));
endtask

// redundancy detection off, so that errors and losses on an intact ring
// are not taken for a break
task automatic detection_off(int unsigned r);
  checks++;
  guarded_write(16'(RING_WINDOW * (r + 1) + 16'h080), 32'h0000_0004, 4'hF, RESP_OKAY);
endtask

// new outputs every cycle: a burst of random bytes over each area, then a
// commit, all between two swap points so that the swap taking them is known
task automatic output_writer(int unsigned r, int unsigned offset, int unsigned count,
                             int unsigned every = 1);
  bdc_model_random random;
  bdc_ref_ring ring;
  longint unsigned n;
  random = new(run_seed, 800 + r);
  ring = model.rings[r];
  n = ring.first_cycle;
  while (ring_active[r] && n < predict_last[r]) begin
    bytes_t data;
    wait_system(ring.swap_point(n) + 1_000);
    n++;
    if (n % longint'(every) != 0) continue;
    data = {};
    repeat (count) data.push_back(8'(random.next()));
    image_write(r, offset, data);
    ring_write(r, R_OUTPUT_COMMIT, 32'h1);
    sync_registers();
    commit_done_ns[r] = system_now() + 200;
    check(commit_done_ns[r] < ring.swap_point(n) - 2_000, $sformatf(
          "ring %0d: outputs for cycle %0d committed too close to its swap point", r, n));
  end
endtask
