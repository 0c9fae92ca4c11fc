module bdc_image_port_write #(
    parameter type req_t = bdc_pkg::bdc_image_req_t,
    localparam int unsigned Rings = bdc_pkg::RINGS
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // accepted bursts
    input  logic                           burst_valid,
    output logic                           burst_ready,
    input  logic [                    3:0] burst_id,
    input  logic [                   31:0] burst_addr,
    input  logic [                    7:0] burst_len,
    input  logic [                    2:0] burst_size,
    input  logic [                    1:0] burst_type,
    input  logic                           burst_legal,
    input  logic                           burst_output,
    input  logic                           burst_refused,
    // last beat of a burst handed on, per output image
    output logic [              Rings-1:0] output_done,
    // write data channel
    input  logic [    bdc_pkg::LINE_W-1:0] w_data,
    input  logic [bdc_pkg::LINE_BYTES-1:0] w_strb,
    input  logic                           w_last,
    input  logic                           w_valid,
    output logic                           w_ready,
    // ring output images
    output logic [              Rings-1:0] out_req_valid,
    input  logic [              Rings-1:0] out_req_ready,
    output req_t                           out_req,
    // write response channel
    output logic [                    3:0] b_id,
    output logic [                    1:0] b_resp,
    output logic                           b_valid,
    input  logic                           b_ready
);

  import bdc_pkg::*;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlave = 2'b10;
  localparam logic [1:0] RespDecode = 2'b11;

  localparam logic [1:0] RegionOutput = 2'd0;
  localparam logic [1:0] RegionNone = 2'd3;

  localparam int unsigned ResponseDepth = 4;

  typedef struct packed {
    logic [LINE_W-1:0]     data;
    logic [LINE_BYTES-1:0] strobe;
    logic                  last;
  } beat_t;

  typedef struct packed {
    logic [3:0] id;
    logic [1:0] resp;
  } response_t;

  // Queues whose fill level is not needed leave the count open.
  /* verilator lint_off PINCONNECTEMPTY */

  // write data, registered at the port
  beat_t w_in;
  beat_t data;
  logic  data_valid;
  logic  data_pop;

  assign w_in.data   = w_data;
  assign w_in.strobe = w_strb;
  assign w_in.last   = w_last;

  bdc_fifo #(
      .data_t(beat_t),
      .DEPTH (2)
  ) u_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (w_valid),
      .in_ready (w_ready),
      .in_data  (w_in),
      .out_valid(data_valid),
      .out_ready(data_pop),
      .out_data (data),
      .count    ()
  );

  // burst in progress
  logic                    beat_active;
  logic                    beat_last;
  logic [            31:0] beat_addr;
  logic [  LINE_BYTES-1:0] beat_lanes;
  logic                    beat_ring;
  logic [             1:0] beat_region;
  logic [IMAGE_LINE_W-1:0] beat_line;
  logic                    load;
  logic [             3:0] id_q;
  logic                    legal_q;
  logic                    output_q;
  logic                    refused_q;
  logic                    decode_error_q;
  logic                    slave_error_q;

  assign load = burst_valid && (!beat_active || (data_pop && beat_last));
  assign burst_ready = load;

  bdc_image_port_burst u_burst (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (load),
      .load_addr (burst_addr),
      .load_len  (burst_len),
      .load_size (burst_size),
      .load_burst(burst_type),
      .advance   (data_pop),
      .active    (beat_active),
      .last      (beat_last),
      .addr      (beat_addr),
      .lanes     (beat_lanes),
      .ring      (beat_ring),
      .region    (beat_region),
      .line      (beat_line)
  );

  // beat into the ring's output image; strobes outside the beat's lanes are dropped
  logic [LINE_BYTES-1:0] strobe;
  logic                  beat_writes;
  logic                  response_room;
  logic                  beat_decode_error;
  logic                  beat_slave_error;

  assign strobe = data.strobe & beat_lanes;
  assign beat_writes = output_q && strobe != '0;
  assign beat_decode_error = beat_region == RegionNone;
  assign beat_slave_error = !legal_q || refused_q || beat_region != RegionOutput;

  always_comb begin
    out_req_valid = '0;
    if (beat_active && data_valid && beat_writes && (!beat_last || response_room)) begin
      out_req_valid[beat_ring] = 1'b1;
    end
  end

  assign data_pop = beat_active && data_valid && (!beat_last || response_room) &&
      (!beat_writes || out_req_ready[beat_ring]);

  always_comb begin
    out_req = '0;
    out_req.write = 1'b1;
    out_req.line = beat_line;
    out_req.wdata = data.data;
    out_req.strobe = strobe;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_q           <= '0;
      legal_q        <= 1'b0;
      output_q       <= 1'b0;
      refused_q      <= 1'b0;
      decode_error_q <= 1'b0;
      slave_error_q  <= 1'b0;
    end else if (load) begin
      id_q           <= burst_id;
      legal_q        <= burst_legal;
      output_q       <= burst_output && !burst_refused;
      refused_q      <= burst_refused;
      decode_error_q <= 1'b0;
      slave_error_q  <= 1'b0;
    end else if (data_pop) begin
      decode_error_q <= decode_error_q || beat_decode_error;
      slave_error_q  <= slave_error_q || beat_slave_error;
    end
  end

  always_comb begin
    output_done = '0;
    if (data_pop && beat_last) begin
      output_done[beat_ring] = output_q;
    end
  end

  // one response per burst, after its last beat has entered the image
  response_t response_in;
  response_t response;
  logic      response_valid;

  always_comb begin
    response_in.id = id_q;
    if (decode_error_q || beat_decode_error) begin
      response_in.resp = RespDecode;
    end else if (slave_error_q || beat_slave_error) begin
      response_in.resp = RespSlave;
    end else begin
      response_in.resp = RespOkay;
    end
  end

  bdc_fifo #(
      .data_t(response_t),
      .DEPTH (ResponseDepth)
  ) u_response (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (data_pop && beat_last),
      .in_ready (response_room),
      .in_data  (response_in),
      .out_valid(response_valid),
      .out_ready(b_ready),
      .out_data (response),
      .count    ()
  );

  assign b_valid = response_valid;
  assign b_id = response.id;
  assign b_resp = response.resp;

  /* verilator lint_on PINCONNECTEMPTY */

  // the burst counter decides the last beat; the upper address bits only matter to reads
  logic unused_beat;
  assign unused_beat = ^{data.last, beat_addr};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) data_pop |-> data.last == beat_last)
  else $error("bdc_image_port_write: WLAST does not match the burst length");

  assert property (@(posedge clk) disable iff (!rst_n) b_valid && !b_ready |=> b_valid && $stable(
      {b_id, b_resp}
  ))
  else $error("bdc_image_port_write: write response withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) burst_valid && !burst_ready |=> burst_valid)
  else $error("bdc_image_port_write: burst withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) refused_q |-> out_req_valid == '0)
  else $error("bdc_image_port_write: refused burst reached an image");

  assert property (@(posedge clk) disable iff (!rst_n)
                   data_pop && beat_last && refused_q |-> response_in.resp != RespOkay)
  else $error("bdc_image_port_write: refused burst answered OKAY");
`endif

endmodule
