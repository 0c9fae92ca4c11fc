// one AXI burst with every beat worked out from the AXI rules and the image map
class bdc_image_tb_burst;
  int unsigned id;
  logic [31:0] addr;
  int          len;
  int          size;
  int          kind;
  bit          write;

  logic [31:0]  beat_addr[];
  logic [15:0]  beat_lanes[];
  logic [127:0] beat_data[];
  logic [15:0]  beat_strobe[];
  logic [1:0]   beat_resp[];
  logic [1:0]   resp;

  longint       accept_cycle;
  int           version;
  int           beats_done;
  int           ring;
  bit           output_image;
  bit           input_image;
  // taken while its ring's commit was pending, so nothing is written
  bit           refused;
  // taken in the cycle of the commit, so either outcome is allowed
  bit           either;

  function new();
    accept_cycle = -1;
    beats_done = 0;
    refused = 0;
    either = 0;
  endfunction

  // kind: 0 FIXED, 1 INCR, 2 WRAP
  function void plan(input logic [31:0] start, input int beats_minus_one, input int beat_size,
                     input int burst_kind, input bit is_write);
    int          bytes;
    logic [31:0] aligned;
    logic [31:0] wrap_bytes;
    logic [31:0] low;
    logic [31:0] current;
    addr = start;
    len = beats_minus_one;
    size = beat_size;
    kind = burst_kind;
    write = is_write;
    bytes = 1 << size;
    wrap_bytes = 32'((len + 1) * bytes);
    beat_addr = new[len + 1];
    beat_lanes = new[len + 1];
    beat_data = new[len + 1];
    beat_strobe = new[len + 1];
    beat_resp = new[len + 1];
    current = start;
    for (int n = 0; n <= len; n++) begin
      int first;
      int final_lane;
      beat_addr[n] = current;
      aligned = current & ~32'(bytes - 1);
      first = int'(current[3:0]);
      final_lane = int'(aligned[3:0]) + bytes - 1;
      for (int lane = 0; lane < 16; lane++) begin
        beat_lanes[n][lane] = lane >= first && lane <= final_lane;
      end
      beat_resp[n] = beat_response(current);
      if (kind == 1) begin
        current = aligned + 32'(bytes);
      end else if (kind == 2) begin
        low = (aligned + 32'(bytes)) % wrap_bytes;
        current = (current - (current % wrap_bytes)) + low;
      end
    end
    ring = int'(start[16]);
    output_image = start[31:17] == 0 && start[15:14] == 0 && kind != 0;
    input_image = start[31:17] == 0 && (start[15:14] == 1 || start[15:12] == 4'h8) && kind != 0;
    resp = 2'b00;
    if (write) begin
      for (int n = 0; n <= len; n++) begin
        if (beat_resp[n] == 2'b11) resp = 2'b11;
      end
      if (resp != 2'b11 && !output_image) resp = 2'b10;
    end
  endfunction

  // per-beat answer from the address map
  function logic [1:0] beat_response(input logic [31:0] at);
    logic [15:0] offset;
    offset = at[15:0];
    if (at[31:17] != 0) return 2'b11;
    if (offset >= 16'h8110) return 2'b11;
    if (kind == 0) return 2'b10;
    return 2'b00;
  endfunction
endclass
