// the queue is an object so that each caller holds a method call, not a copy
class bdc_tb_registers;
  register_request_t requests[$];
  int unsigned       next_id;
  int unsigned       queued;

  function int unsigned queue(register_op_e kind, logic [15:0] address, logic [31:0] data,
                              logic [3:0] strobe, logic [1:0] expected);
    /* verilator no_inline_task */
    int unsigned id;
    id = next_id++;
    requests.push_back('{kind, address, data, strobe, expected, id});
    queued++;
    return id;
  endfunction

  function void queue_write(logic [15:0] address, logic [31:0] data, logic [3:0] strobe);
    /* verilator no_inline_task */
    void'(queue(OP_WRITE, address, data, strobe, RESP_OKAY));
  endfunction

  function void queue_check(logic [15:0] address);
    /* verilator no_inline_task */
    void'(queue(OP_CHECK, address, '0, '0, RESP_OKAY));
  endfunction

  function void queue_ring_write(int unsigned r, logic [15:0] offset, logic [31:0] data);
    /* verilator no_inline_task */
    queue_write(16'(RING_WINDOW * (r + 1) + offset), data, 4'hF);
  endfunction

  function void queue_ring_check(int unsigned r, logic [15:0] offset);
    /* verilator no_inline_task */
    queue_check(16'(RING_WINDOW * (r + 1) + offset));
  endfunction

  function void slot(int unsigned r, int unsigned s, longint offset, int unsigned first,
                     int unsigned desc_count, bdc_cycle_class_e cycle_class, bit valid);
    /* verilator no_inline_task */
    queue_ring_write(r, 16'(int'(R_SLOT_WINDOW) + 8 * s), 32'(offset));
    queue_ring_write(r, 16'(int'(R_SLOT_WINDOW) + 8 * s + 4), {
                     valid, cycle_class, 4'h0, 10'(desc_count), 7'h0, 9'(first)});
  endfunction

  function void desc(int unsigned r, int unsigned d, bdc_cmd_e command, logic [31:0] address,
                     int unsigned expected_wkc, int unsigned out_offset, int unsigned out_len,
                     int unsigned in_offset, int unsigned in_len);
    /* verilator no_inline_task */
    logic [15:0] base;
    base = 16'(int'(R_DESC_WINDOW) + 16 * d);
    queue_ring_write(r, base, address);
    queue_ring_write(r, base + 4, {16'(expected_wkc), 8'h00, command});
    queue_ring_write(r, base + 8, {5'h0, 11'(out_len), 2'h0, 14'(out_offset)});
    queue_ring_write(r, base + 12, {5'h0, 11'(in_len), 2'h0, 14'(in_offset)});
  endfunction

  function void settings(int unsigned r, int unsigned nodes, int unsigned fast_ns,
                         int unsigned slow_multiple, int unsigned lead_ns, int unsigned timeout_ns);
    /* verilator no_inline_task */
    queue_ring_write(r, R_ETHERTYPE, 32'h0000_88B5);
    queue_ring_write(r, R_SRC_LO, 32'h5E10_2030 + r);
    queue_ring_write(r, R_SRC_HI, 32'h0000_0200);
    queue_ring_write(r, R_DST_LO, 32'hFFFF_FFFF);
    queue_ring_write(r, R_DST_HI, 32'h0000_FFFF);
    queue_ring_write(r, R_NODES, nodes);
    queue_ring_write(r, R_FAST, fast_ns);
    queue_ring_write(r, R_SLOW, slow_multiple);
    queue_ring_write(r, R_LEAD, lead_ns);
    queue_ring_write(r, R_GUARD, 32'd1000);
    queue_ring_write(r, R_TIMEOUT_NORMAL, timeout_ns);
    queue_ring_write(r, R_TIMEOUT_BROKEN, 2 * timeout_ns < 500_000 ? 2 * timeout_ns : 500_000);
  endfunction
endclass
