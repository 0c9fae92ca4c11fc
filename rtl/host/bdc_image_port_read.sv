module bdc_image_port_read #(
    parameter type req_t = bdc_pkg::bdc_image_req_t,
    parameter type rsp_t = bdc_pkg::bdc_image_rsp_t,
    localparam int unsigned Rings = bdc_pkg::RINGS
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // accepted bursts
    input  logic                       burst_valid,
    output logic                       burst_ready,
    input  logic [                3:0] burst_id,
    input  logic [               31:0] burst_addr,
    input  logic [                7:0] burst_len,
    input  logic [                2:0] burst_size,
    input  logic [                1:0] burst_type,
    input  logic                       burst_legal,
    input  logic                       burst_output,
    input  logic                       burst_input,
    // last beat of a burst handed on, per image
    output logic [          Rings-1:0] output_done,
    output logic [          Rings-1:0] input_done,
    // ring images
    output logic [          Rings-1:0] out_req_valid,
    input  logic [          Rings-1:0] out_req_ready,
    output req_t                       out_req,
    input  logic [          Rings-1:0] out_rsp_valid,
    input  rsp_t                       out_rsp      [Rings],
    output logic [          Rings-1:0] in_req_valid,
    input  logic [          Rings-1:0] in_req_ready,
    output req_t                       in_req,
    output logic                       in_req_status,
    input  logic [          Rings-1:0] in_rsp_valid,
    input  rsp_t                       in_rsp       [Rings],
    // read data channel
    output logic [                3:0] r_id,
    output logic [bdc_pkg::LINE_W-1:0] r_data,
    output logic [                1:0] r_resp,
    output logic                       r_last,
    output logic                       r_valid,
    input  logic                       r_ready
);

  import bdc_pkg::*;

  localparam int unsigned Sources = 2 * Rings;
  localparam int unsigned SourceDepth = 8;
  localparam int unsigned CreditWidth = $clog2(SourceDepth + 1);
  localparam int unsigned OrderDepth = 16;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlave = 2'b10;
  localparam logic [1:0] RespDecode = 2'b11;

  localparam logic [1:0] RegionOutput = 2'd0;
  localparam logic [1:0] RegionStatus = 2'd2;
  localparam logic [1:0] RegionNone = 2'd3;

  typedef struct packed {
    logic [3:0]                 id;
    logic [1:0]                 resp;
    logic                       last;
    logic                       local_beat;
    logic [$clog2(Sources)-1:0] source;
  } order_t;

  typedef struct packed {
    logic [3:0]        id;
    logic [LINE_W-1:0] data;
    logic [1:0]        resp;
    logic              last;
  } beat_t;

  // Queues whose fill level is not needed leave the count open.
  /* verilator lint_off PINCONNECTEMPTY */

  // burst in progress
  logic                    beat_active;
  logic                    beat_last;
  logic [            31:0] beat_addr;
  logic [  LINE_BYTES-1:0] beat_lanes;
  logic                    beat_ring;
  logic [             1:0] beat_region;
  logic [IMAGE_LINE_W-1:0] beat_line;
  logic                    beat_issue;
  logic                    load;
  logic [             3:0] id_q;
  logic                    legal_q;
  logic                    output_q;
  logic                    input_q;

  assign load = burst_valid && (!beat_active || (beat_issue && beat_last));
  assign burst_ready = load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_q     <= '0;
      legal_q  <= 1'b0;
      output_q <= 1'b0;
      input_q  <= 1'b0;
    end else if (load) begin
      id_q     <= burst_id;
      legal_q  <= burst_legal;
      output_q <= burst_output;
      input_q  <= burst_input;
    end
  end

  bdc_image_port_burst u_burst (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (load),
      .load_addr (burst_addr),
      .load_len  (burst_len),
      .load_size (burst_size),
      .load_burst(burst_type),
      .advance   (beat_issue),
      .active    (beat_active),
      .last      (beat_last),
      .addr      (beat_addr),
      .lanes     (beat_lanes),
      .ring      (beat_ring),
      .region    (beat_region),
      .line      (beat_line)
  );

  // beat target
  logic                       beat_local;
  logic [                1:0] beat_resp;
  logic [$clog2(Sources)-1:0] beat_source;
  logic                       order_in_ready;
  logic [    CreditWidth-1:0] credit_q       [Sources];
  logic                       target_ready;

  assign beat_local  = !legal_q || beat_region == RegionNone;
  assign beat_resp   = (beat_region == RegionNone) ? RespDecode : (!legal_q ? RespSlave : RespOkay);
  assign beat_source = {beat_ring, beat_region != RegionOutput};

  always_comb begin
    out_req_valid = '0;
    in_req_valid  = '0;
    if (beat_active && !beat_local && order_in_ready && credit_q[beat_source] != '0) begin
      if (beat_region == RegionOutput) begin
        out_req_valid[beat_ring] = 1'b1;
      end else begin
        in_req_valid[beat_ring] = 1'b1;
      end
    end
  end

  assign target_ready = (beat_region == RegionOutput) ? out_req_ready[beat_ring] :
      in_req_ready[beat_ring];
  assign beat_issue = beat_active && order_in_ready &&
      (beat_local || (credit_q[beat_source] != '0 && target_ready));

  always_comb begin
    out_req = '0;
    out_req.write = 1'b0;
    out_req.line = beat_line;
    in_req = '0;
    in_req.write = 1'b0;
    in_req.line = beat_line;
  end

  assign in_req_status = beat_region == RegionStatus;

  always_comb begin
    output_done = '0;
    input_done  = '0;
    if (beat_issue && beat_last) begin
      output_done[beat_ring] = output_q;
      input_done[beat_ring]  = input_q;
    end
  end

  // beat order
  order_t order_in;
  order_t order_head;
  logic   order_valid;
  logic   order_pop;

  assign order_in.id = id_q;
  assign order_in.resp = beat_resp;
  assign order_in.last = beat_last;
  assign order_in.local_beat = beat_local;
  assign order_in.source = beat_source;

  bdc_fifo #(
      .data_t(order_t),
      .DEPTH (OrderDepth)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (beat_issue),
      .in_ready (order_in_ready),
      .in_data  (order_in),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_head),
      .count    ()
  );

  // returned lines, one queue per ring image, sized by credits
  logic [Sources-1:0] source_valid;
  logic [Sources-1:0] source_in_ready;
  logic [Sources-1:0] source_pop;
  logic [Sources-1:0] source_push;
  rsp_t               source_in       [Sources];
  rsp_t               source_head     [Sources];

  for (genvar r = 0; r < Rings; r++) begin : g_ring
    assign source_push[2*r] = out_rsp_valid[r];
    assign source_in[2*r] = out_rsp[r];
    assign source_push[2*r+1] = in_rsp_valid[r];
    assign source_in[2*r+1] = in_rsp[r];
  end

  for (genvar s = 0; s < Sources; s++) begin : g_source
    logic taken;

    assign taken = beat_issue && !beat_local && beat_source == s[$clog2(Sources)-1:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_q[s] <= CreditWidth'(SourceDepth);
      end else begin
        credit_q[s] <= credit_q[s] - CreditWidth'(taken) + CreditWidth'(source_pop[s]);
      end
    end

    bdc_fifo #(
        .data_t(rsp_t),
        .DEPTH (SourceDepth)
    ) u_lines (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (source_push[s]),
        .in_ready (source_in_ready[s]),
        .in_data  (source_in[s]),
        .out_valid(source_valid[s]),
        .out_ready(source_pop[s]),
        .out_data (source_head[s]),
        .count    ()
    );
  end

  // read data in burst order
  logic  beat_out_ready;
  logic  head_ready;
  beat_t beat_out;

  assign head_ready = order_valid && (order_head.local_beat || source_valid[order_head.source]);
  assign order_pop  = head_ready && beat_out_ready;

  always_comb begin
    source_pop = '0;
    if (order_pop && !order_head.local_beat) begin
      source_pop[order_head.source] = 1'b1;
    end
  end

  assign beat_out.id   = order_head.id;
  assign beat_out.resp = order_head.resp;
  assign beat_out.last = order_head.last;
  assign beat_out.data = order_head.local_beat ? '0 : source_head[order_head.source].rdata;

  // The read data pins are driven by a register with no multiplexer after
  // it, and a second register takes the beat in flight when the manager
  // stalls, so the pins meet the port's output delay.
  beat_t channel_q;
  beat_t skid_q;
  logic  channel_valid_q;
  logic  skid_valid_q;
  logic  channel_load;

  assign beat_out_ready = !skid_valid_q;
  assign channel_load   = !channel_valid_q || r_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      channel_valid_q <= 1'b0;
      skid_valid_q    <= 1'b0;
    end else if (channel_load) begin
      channel_valid_q <= skid_valid_q || order_pop;
      skid_valid_q    <= 1'b0;
    end else if (order_pop) begin
      skid_valid_q <= 1'b1;
    end
  end

  // data registers are not reset
  always_ff @(posedge clk) begin
    if (channel_load && (skid_valid_q || order_pop)) begin
      channel_q <= skid_valid_q ? skid_q : beat_out;
    end else if (order_pop) begin
      skid_q <= beat_out;
    end
  end

  assign r_valid = channel_valid_q;
  assign r_id    = channel_q.id;
  assign r_data  = channel_q.data;
  assign r_resp  = channel_q.resp;
  assign r_last  = channel_q.last;

  /* verilator lint_on PINCONNECTEMPTY */

  // lanes and the upper address bits only matter to writes
  logic unused_beat;
  assign unused_beat = ^{beat_lanes, beat_addr};

`ifndef SYNTHESIS
  for (genvar s = 0; s < Sources; s++) begin : g_source_checks
    assert property (@(posedge clk) disable iff (!rst_n) source_push[s] |-> source_in_ready[s])
    else $error("bdc_image_port_read: returned line without room");

    assert property (@(posedge clk) disable iff (!rst_n) 32'(credit_q[s]) <= SourceDepth)
    else $error("bdc_image_port_read: credit overflow");
  end

  assert property (@(posedge clk) disable iff (!rst_n) r_valid && !r_ready |=> r_valid && $stable(
      {r_id, r_data, r_resp, r_last}
  ))
  else $error("bdc_image_port_read: read beat withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) burst_valid && !burst_ready |=> burst_valid)
  else $error("bdc_image_port_read: burst withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> channel_valid_q)
  else $error("bdc_image_port_read: beat held behind an empty channel register");
`endif

endmodule
