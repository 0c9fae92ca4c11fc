module bdc_image_port_burst (
    input  logic                             clk,
    input  logic                             rst_n,
    // burst to walk
    input  logic                             load,
    input  logic [                     31:0] load_addr,
    input  logic [                      7:0] load_len,
    input  logic [                      2:0] load_size,
    input  logic [                      1:0] load_burst,
    input  logic                             advance,
    // current beat
    output logic                             active,
    output logic                             last,
    output logic [                     31:0] addr,
    output logic [  bdc_pkg::LINE_BYTES-1:0] lanes,
    output logic                             ring,
    output logic [                      1:0] region,
    output logic [bdc_pkg::IMAGE_LINE_W-1:0] line
);

  import bdc_pkg::*;

  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstWrap = 2'b10;

  // beat regions
  localparam logic [1:0] RegionOutput = 2'd0;
  localparam logic [1:0] RegionInput = 2'd1;
  localparam logic [1:0] RegionStatus = 2'd2;
  localparam logic [1:0] RegionNone = 2'd3;

  localparam logic [15:0] StatusEnd = 16'h8110;

  logic        active_q;
  logic [31:0] addr_q;
  logic [ 7:0] left_q;
  logic [ 2:0] size_q;
  logic [ 1:0] burst_q;
  logic [11:0] wrap_mask_q;
  logic [11:0] bytes;
  logic [11:0] aligned;
  logic [11:0] stepped;
  logic [11:0] next_low;

  // sizes past the bus width are refused upstream, so they clip here
  assign bytes   = 12'd1 << ((size_q > 3'd4) ? 3'd4 : size_q);
  assign aligned = addr_q[11:0] & ~(bytes - 1'b1);
  assign stepped = aligned + bytes;

  always_comb begin
    case (burst_q)
      BurstFixed: next_low = addr_q[11:0];
      BurstWrap:  next_low = (addr_q[11:0] & ~wrap_mask_q) | (stepped & wrap_mask_q);
      default:    next_low = stepped;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      addr_q      <= '0;
      left_q      <= '0;
      size_q      <= '0;
      burst_q     <= '0;
      wrap_mask_q <= '0;
    end else if (load) begin
      active_q    <= 1'b1;
      addr_q      <= load_addr;
      left_q      <= load_len;
      size_q      <= load_size;
      burst_q     <= load_burst;
      wrap_mask_q <= ((12'(load_len) + 12'd1) << ((load_size > 3'd4) ? 3'd4 : load_size)) - 12'd1;
    end else if (advance) begin
      addr_q <= {addr_q[31:12], next_low};
      left_q <= left_q - 1'b1;
      if (left_q == '0) begin
        active_q <= 1'b0;
      end
    end
  end

  assign active = active_q;
  assign last   = left_q == '0;
  assign addr   = addr_q;

  // byte lanes from the address to the end of its size container
  logic [3:0] lane_first;
  logic [3:0] lane_last;

  assign lane_first = addr_q[3:0];
  assign lane_last  = aligned[3:0] + 4'(bytes - 1'b1);

  always_comb begin
    for (int unsigned i = 0; i < LINE_BYTES; i++) begin
      lanes[i] = 4'(i) >= lane_first && 4'(i) <= lane_last;
    end
  end

  // address map of one ring window
  logic [15:0] offset;

  assign offset = addr_q[15:0];
  assign ring   = addr_q[16];

  always_comb begin
    if (addr_q[31:17] != '0) begin
      region = RegionNone;
    end else if (offset[15:14] == 2'd0) begin
      region = RegionOutput;
    end else if (offset[15:14] == 2'd1) begin
      region = RegionInput;
    end else if (offset < StatusEnd) begin
      region = RegionStatus;
    end else begin
      region = RegionNone;
    end
  end

  assign line = (region == RegionStatus) ? IMAGE_LINE_W'(offset[8:4]) : offset[13:4];

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !active_q || (advance && last))
  else $error("bdc_image_port_burst: burst loaded over an active one");

  assert property (@(posedge clk) disable iff (!rst_n) advance |-> active_q)
  else $error("bdc_image_port_burst: beat taken without a burst");
`endif

endmodule
