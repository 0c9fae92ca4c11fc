// DC engine group of a ring window, and its states and failure reasons
localparam logic [15:0] R_DC_CTRL = 16'h0C0;
localparam logic [15:0] R_DC_CMD = 16'h0C4;
localparam logic [15:0] R_DC_ROUNDS = 16'h0C8;
localparam logic [15:0] R_DC_STATUS = 16'h0CC;
localparam logic [15:0] R_DC_REF_DELAY = 16'h0D0;
localparam logic [15:0] R_DC_LAST_SEGMENT = 16'h0D4;
localparam int unsigned REF_DC_IDLE = 0;
localparam int unsigned REF_DC_LATCHING = 1;
localparam int unsigned REF_DC_READING = 2;
localparam int unsigned REF_DC_COMPUTING = 3;
localparam int unsigned REF_DC_WRITING = 4;
localparam int unsigned REF_DC_RUNNING = 5;
localparam int unsigned REF_DC_FAILED = 6;
localparam int unsigned REF_DC_LOST = 1;
localparam int unsigned REF_DC_SHORT = 2;
localparam int unsigned REF_DC_BROKEN = 3;
localparam int unsigned REF_DC_ABORTED = 4;

// forms of the two time datagrams in one copy of a system frame
typedef struct {
  bit sent;
  bit source_ref_time;
  bit main_ref_time;
} bdc_ref_time_forms_t;

// Distributed clocks of one ring as they truly are: cable delays, path delays
// and node times come from the ring model's own objects, never from what the
// block reports, and the DC register group is kept as "Interface" states it.
class bdc_ref_dc;

  int unsigned    ring;
  int unsigned    count;
  bdc_node_model  nodes       [$];
  bdc_cable_model cables      [$];

  // DC register group
  logic    [31:0] ctrl;
  logic    [31:0] rounds;
  int unsigned    state;
  bit             done;
  bit             failed;
  bit             path_change;
  int unsigned    reason;

  function new(int unsigned ring_index);
    ring = ring_index;
    reset();
  endfunction

  function void reset();
    ctrl = 32'h0000_0001;
    rounds = 32'h0000_1804;
    state = REF_DC_IDLE;
    done = 1'b0;
    failed = 1'b0;
    path_change = 1'b0;
    reason = 0;
  endfunction

  // node j is ring_nodes[j] for j from 1, segment s is ring_cables[s]
  function void attach(bdc_node_model ring_nodes[$], bdc_cable_model ring_cables[$]);
    nodes = ring_nodes;
    cables = ring_cables;
    count = ring_nodes.size() - 1;
  endfunction

  // true delays

  function real segment_delay(int unsigned s);
    return cables[s].delay_ns;
  endfunction

  // launch SFD at P to the SFD at port 0 of node j
  function real path_from_p(int unsigned j);
    real sum;
    sum = 0.0;
    for (int unsigned s = 0; s < j; s++) sum += cables[s].delay_ns;
    for (int unsigned i = 1; i < j; i++) sum += nodes[i].forward_ns;
    return sum;
  endfunction

  // launch SFD at S to the SFD at port 1 of node j
  function real path_from_s(int unsigned j);
    real sum;
    sum = 0.0;
    for (int unsigned s = j; s <= count; s++) sum += cables[s].delay_ns;
    for (int unsigned i = j + 1; i <= count; i++) sum += nodes[i].return_ns;
    return sum;
  endfunction

  // launch SFD at P to the arrival at S, without jitter
  function real loop_time();
    return path_from_p(count) + nodes[count].forward_ns + cables[count].delay_ns;
  endfunction

  // true times

  function real system_time(int unsigned j, real at);
    nodes[j].settle(at);
    return nodes[j].system_time(at);
  endfunction

  function real time_error(int unsigned j, int unsigned reference_node, real at);
    return system_time(j, at) - system_time(reference_node, at);
  endfunction

  // DELAY as written, in ns
  function real written_delay(int unsigned j, real at);
    nodes[j].settle(at);
    return nodes[j].delay_ns();
  endfunction

  function bit held(int unsigned j, real at);
    nodes[j].settle(at);
    return nodes[j].hold();
  endfunction

  // DC register group of "Interface", DC engine

  function bit busy();
    return state inside {REF_DC_LATCHING, REF_DC_READING, REF_DC_COMPUTING, REF_DC_WRITING};
  endfunction

  function logic [1:0] write(logic [15:0] offset, logic [31:0] data, bit ring_running);
    case (offset)
      R_DC_CTRL: ctrl = data & 32'hFFFF_0001;
      R_DC_ROUNDS: begin
        if (data[2:0] > 3'd4 || data[13:8] < 6'd24 || data[13:8] > 6'd30) return RESP_SLVERR;
        rounds = data & 32'h0000_3F07;
      end
      R_DC_CMD: begin
        if (data[1:0] == 2'b11) return RESP_SLVERR;
        if (data[0]) begin
          if (!ring_running || busy()) return RESP_SLVERR;
          done = 1'b0;
          failed = 1'b0;
          path_change = 1'b0;
          reason = 0;
          state = REF_DC_LATCHING;
        end
        if (data[1] && busy() && path_change) heal_failed(REF_DC_ABORTED);
        else if (data[1] && busy()) finish(1'b0, REF_DC_ABORTED);
      end
      default: return RESP_SLVERR;
    endcase
    return RESP_OKAY;
  endfunction

  // a healing starts a measurement of its own ("Interface", DC engine)
  function void heal_start();
    done = 1'b0;
    failed = 1'b0;
    path_change = 1'b1;
    reason = 0;
    state = REF_DC_LATCHING;
  endfunction

  // a healing measurement that fails returns to running, so the reference
  // time is still sent
  function void heal_failed(int unsigned why);
    done = 1'b0;
    failed = 1'b1;
    reason = why;
    state = REF_DC_RUNNING;
  endfunction

  // outcome of a measurement as the test expects it
  function void finish(bit ok, int unsigned why = 0);
    done = ok;
    failed = !ok;
    reason = ok ? 0 : why;
    state = ok ? REF_DC_RUNNING : REF_DC_FAILED;
  endfunction

  function int unsigned round_count();
    return 1 << rounds[2:0];
  endfunction

  // the fields of DC_STATUS that the model knows once the engine has ended
  function logic [31:0] status_ended();
    logic [31:0] value;
    value = '0;
    value[2:0] = 3'(state);
    value[16] = done;
    value[17] = failed;
    value[18] = path_change;
    value[27:24] = 4'(reason);
    return value;
  endfunction

  // forms of the time datagrams once the delays are in place, from
  // "Architecture", DC engine; broken_at is the broken segment, or -1
  function bdc_ref_time_forms_t forms(bit reference_ring, bit s_copy, int broken_at, bit written);
    bdc_ref_time_forms_t value;
    value.sent = 1'b1;
    value.source_ref_time = 1'b0;
    value.main_ref_time = 1'b0;
    if (!reference_ring) begin
      value.main_ref_time = written;
      return value;
    end
    if (broken_at < 0 || broken_at == int'(count)) begin
      value.sent = !s_copy;
      value.source_ref_time = !s_copy;
      return value;
    end
    if (!s_copy) begin
      value.sent = broken_at > 0;
      value.source_ref_time = broken_at > 0;
      return value;
    end
    value.main_ref_time = written;
    value.source_ref_time = written && broken_at == 0;
    return value;
  endfunction

endclass
