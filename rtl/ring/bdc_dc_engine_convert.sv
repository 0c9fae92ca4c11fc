module bdc_dc_engine_convert #(
    parameter type map_t = bdc_pkg::bdc_time_map_t,
    parameter type req_t = bdc_pkg::bdc_count_to_time_req_t,
    parameter type rsp_t = bdc_pkg::bdc_count_to_time_rsp_t
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  map_t                                         tx_map,
    input  map_t                                         rx_map      [bdc_pkg::COPIES],
    input  logic                    [              23:0] tx_latency  [bdc_pkg::COPIES],
    input  logic                    [              23:0] rx_latency  [bdc_pkg::COPIES],
    // one launch or arrival count at a time; the port picks the latency of a
    // time read's egress
    input  logic                                         convert_valid,
    input  bdc_pkg::bdc_dc_convert_e                     convert_kind,
    input  logic                    [bdc_pkg::COUNT_W-1:0] convert_count,
    input  logic                                         convert_port,
    output logic                                         busy,
    // main device time in 1/256 ns modulo 2^32 with the port latency, the
    // whole time, and whole ns of the low 24 bits rounded
    output logic                                         fine_valid,
    output bdc_pkg::bdc_dc_convert_e                     fine_kind,
    output logic                    [              31:0] fine,
    output logic                    [              63:0] coarse_ns,
    output logic                    [              23:0] fine_round
);

  import bdc_pkg::*;

  bdc_dc_convert_e kind_q;
  map_t            convert_map;
  logic            rsp_valid;
  // the ring runs only while its maps are valid, so ok is not checked
  /* verilator lint_off UNUSEDSIGNAL */
  rsp_t            rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0]     convert_fine;
  logic [23:0]     convert_latency;
  logic            convert_add;

  // the request and its map are registered first, so that the map's
  // selection and the converter's first subtract fall in separate cycles
  logic               request_valid_q;
  logic [COUNT_W-1:0] request_count_q;
  map_t               request_map_q;
  logic [23:0]        latency_q;

  always_comb begin
    convert_map = tx_map;
    convert_latency = tx_latency[convert_kind == CONVERT_EGRESS_S ||
                                 (convert_kind == CONVERT_EGRESS_TIME && convert_port)];
    if (convert_kind == CONVERT_ARRIVAL_S) begin
      convert_map = rx_map[1];
      convert_latency = rx_latency[1];
    end else if (convert_kind == CONVERT_ARRIVAL_P) begin
      convert_map = rx_map[0];
      convert_latency = rx_latency[0];
    end
  end
  assign convert_add = kind_q != CONVERT_ARRIVAL_S && kind_q != CONVERT_ARRIVAL_P;

  bdc_count_to_time #(
      .map_t(map_t),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_convert (
      .clk      (clk),
      .rst_n    (rst_n),
      .map      (request_map_q),
      .req_valid(request_valid_q),
      .req      (req_t'(request_count_q)),
      .rsp_valid(rsp_valid),
      .rsp      (rsp)
  );

  assign convert_fine = convert_add ?
      {rsp.at.ns[23:0], rsp.at.frac[31:24]} + 32'(latency_q) :
      {rsp.at.ns[23:0], rsp.at.frac[31:24]} - 32'(latency_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q <= CONVERT_EGRESS_P;
      busy <= 1'b0;
      request_valid_q <= 1'b0;
      request_count_q <= '0;
      request_map_q <= '0;
      latency_q <= '0;
      fine_valid <= 1'b0;
      fine_kind <= CONVERT_EGRESS_P;
      fine <= '0;
      coarse_ns <= '0;
    end else begin
      request_valid_q <= convert_valid;
      if (convert_valid) begin
        request_count_q <= convert_count;
        request_map_q <= convert_map;
        latency_q <= convert_latency;
      end
      if (convert_valid) begin
        kind_q <= convert_kind;
        busy <= 1'b1;
      end else if (rsp_valid) begin
        busy <= 1'b0;
      end
      fine_valid <= rsp_valid;
      if (rsp_valid) begin
        fine_kind <= kind_q;
        fine <= convert_fine;
        coarse_ns <= rsp.at.ns;
      end
    end
  end

  // a carry out of the low 24 bits of ns is taken from the wrap of the fine
  // value by the user
  assign fine_round = 24'((fine + 32'h80) >> 8);

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({convert_valid, convert_port}))
  else $error("bdc_dc_engine_convert: unknown control input");

  assert property (@(posedge clk) disable iff (!rst_n) convert_valid |-> !busy)
  else $error("bdc_dc_engine_convert: conversion while one is in progress");

  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> busy)
  else $error("bdc_dc_engine_convert: time without a request");
`endif

endmodule
