module bdc_sched_request #(
    parameter type build_req_t = bdc_pkg::bdc_build_req_t,
    parameter type map_t = bdc_pkg::bdc_time_map_t,
    parameter int unsigned DEPTH = 4
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              running,
    input  map_t                              tx_map,
    // frame at its lead point
    input  logic                              push,
    input  logic       [ bdc_pkg::SLOT_W-1:0] push_slot,
    input  logic       [bdc_pkg::CYCLE_W-1:0] push_cycle,
    input  logic       [   bdc_pkg::NS_W-1:0] push_ns,
    input  logic       [ bdc_pkg::COPIES-1:0] push_copies,
    input  logic                              push_broken,
    input  logic       [bdc_pkg::EPOCH_W-1:0] push_epoch,
    input  logic                              push_bank,
    // a frame of the step cycle, dropped by the builder, needs no count
    input  logic                              push_skip,
    // a frame withdrawn by a disable, which the builder retires unlaunched
    input  logic                              push_withdrawn,
    output logic                              room,
    // build requests
    output logic                              build_req_valid,
    input  logic                              build_req_ready,
    output build_req_t                        build_req,
    output logic                              build_req_withdrawn,
    // a launch without a valid count, which the builder retires unlaunched
    output logic                              launch_unmapped,
    // no conversion in flight
    output logic                              idle,
    // no request held
    output logic                              empty
);

  import bdc_pkg::*;

  localparam int unsigned PendingDepth = DEPTH;
  localparam int unsigned PendingCountWidth = $clog2(PendingDepth + 1);

  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [CYCLE_W-1:0] cycle;
    logic [NS_W-1:0]    launch_ns;
    logic [COPIES-1:0]  copies;
    logic               broken;
    logic [EPOCH_W-1:0] epoch;
    logic               bank;
    logic               skip;
    logic               withdrawn;
  } pending_t;

  typedef struct packed {
    logic       withdrawn;
    build_req_t request;
  } request_t;

  logic       [                  3:0] converting_q;

  logic                               pending_in_ready;
  logic                               pending_valid;
  pending_t                           pending_in;
  pending_t                           pending_out;
  logic       [PendingCountWidth-1:0] pending_count;
  logic                               request_in_ready;
  request_t                           request_in;
  request_t                           request_out;
  logic       [PendingCountWidth-1:0] request_count;

  assign room = 32'(pending_count) + 32'(request_count) < PendingDepth;

  assign pending_in.slot = push_slot;
  assign pending_in.cycle = push_cycle;
  assign pending_in.launch_ns = push_ns;
  assign pending_in.copies = push_copies;
  assign pending_in.broken = push_broken;
  assign pending_in.epoch = push_epoch;
  assign pending_in.bank = push_bank;
  assign pending_in.skip = push_skip;
  assign pending_in.withdrawn = push_withdrawn;

  logic                                 count_req_valid;
  bdc_time_to_count_req_t               count_req;
  map_t                                 count_map;
  logic                                 count_rsp_valid;
  bdc_time_to_count_rsp_t               count_rsp;
  logic                   [COUNT_W-1:0] count_rsp_count;
  logic                                 count_rsp_ok;

  // The request is registered with the map of its cycle, which keeps the fire
  // decision and the time base's wires out of the converter's first subtract.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_req_valid <= 1'b0;
      count_req <= '0;
      count_map <= '0;
    end else begin
      count_req_valid <= push;
      if (push) begin
        count_req.ns <= push_ns;
        count_map <= tx_map;
      end
    end
  end

  // conversions in flight, which a new run waits for
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      converting_q <= '0;
    end else begin
      converting_q <= converting_q + 4'(count_req_valid) - 4'(count_rsp_valid);
    end
  end

  assign count_rsp_count = count_rsp.count;
  assign count_rsp_ok = count_rsp.ok;

  bdc_time_to_count #(
      .map_t(map_t),
      .req_t(bdc_time_to_count_req_t),
      .rsp_t(bdc_time_to_count_rsp_t)
  ) u_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .map      (count_map),
      .req_valid(count_req_valid),
      .req      (count_req),
      .rsp_valid(count_rsp_valid),
      .rsp      (count_rsp)
  );

  bdc_fifo #(
      .data_t(pending_t),
      .DEPTH (PendingDepth)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (!running),
      .in_valid (push),
      .in_ready (pending_in_ready),
      .in_data  (pending_in),
      .out_valid(pending_valid),
      .out_ready(count_rsp_valid),
      .out_data (pending_out),
      .count    (pending_count)
  );

  always_comb begin
    request_in = '0;
    request_in.withdrawn = pending_out.withdrawn;
    request_in.request.slot = pending_out.slot;
    request_in.request.cycle = pending_out.cycle;
    request_in.request.bank = pending_out.bank;
    request_in.request.launch_ns = pending_out.launch_ns;
    request_in.request.launch_count = count_rsp_count;
    request_in.request.copies = pending_out.copies;
    request_in.request.broken = pending_out.broken;
    request_in.request.epoch = pending_out.epoch;
    request_in.request.no_count = pending_out.withdrawn || (!count_rsp_ok && !pending_out.skip);
  end

  bdc_fifo #(
      .data_t(request_t),
      .DEPTH (PendingDepth)
  ) u_requests (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (!running),
      .in_valid (count_rsp_valid && pending_valid),
      .in_ready (request_in_ready),
      .in_data  (request_in),
      .out_valid(build_req_valid),
      .out_ready(build_req_ready),
      .out_data (request_out),
      .count    (request_count)
  );

  assign build_req = request_out.request;
  assign build_req_withdrawn = request_out.withdrawn;

  assign idle  = converting_q == '0;
  assign empty = idle && pending_count == '0 && request_count == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_unmapped <= 1'b0;
    end else begin
      launch_unmapped <= count_rsp_valid && pending_valid && !count_rsp_ok && !pending_out.skip &&
          !pending_out.withdrawn;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) count_rsp_valid && running |-> pending_valid)
  else $error("bdc_sched_request: count response without a request");

  assert property (@(posedge clk) disable iff (!rst_n)
                   !(count_req_valid && !count_rsp_valid && converting_q == 4'hF))
  else $error("bdc_sched_request: conversion count overflow");

  assert property (@(posedge clk) disable iff (!rst_n)
                   count_rsp_valid && pending_valid |-> request_in_ready)
  else $error("bdc_sched_request: build request queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) push |-> pending_in_ready)
  else $error("bdc_sched_request: pending queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) push |-> running)
  else $error("bdc_sched_request: request while stopped");
`endif

endmodule
