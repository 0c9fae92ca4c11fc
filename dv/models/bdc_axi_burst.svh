localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
localparam logic [1:0] AXI_BURST_INCR = 2'b01;
localparam logic [1:0] AXI_BURST_WRAP = 2'b10;
localparam logic [1:0] AXI_OKAY = 2'b00;
localparam logic [1:0] AXI_EXOKAY = 2'b01;
localparam logic [1:0] AXI_SLVERR = 2'b10;
localparam logic [1:0] AXI_DECERR = 2'b11;

// byte address of beat n of a burst; a wrapping burst starts aligned
function automatic longint unsigned axi_beat_address(longint unsigned start, int unsigned len, int unsigned size,
                                                     logic [1:0] burst, int unsigned beat);
  longint unsigned bytes;
  longint unsigned span;
  longint unsigned lower;
  bytes = longint'(1) << size;
  case (burst)
    AXI_BURST_FIXED: return start;
    AXI_BURST_WRAP: begin
      span = bytes * (64'(len) + 1);
      lower = start - start % span;
      return lower + (start - lower + bytes * beat) % span;
    end
    default: return beat == 0 ? start : start - start % bytes + bytes * beat;
  endcase
endfunction

// byte lanes that beat n carries on a bus of lanes bytes
function automatic void axi_beat_lanes(longint unsigned start, int unsigned len, int unsigned size, logic [1:0] burst,
                                       int unsigned beat, int unsigned lanes, output int unsigned first,
                                       output int unsigned last);
  longint unsigned address;
  longint unsigned bytes;
  address = axi_beat_address(start, len, size, burst, beat);
  bytes = longint'(1) << size;
  first = int'(address % 64'(lanes));
  last = int'((address - address % bytes) % 64'(lanes) + bytes - 1);
endfunction
