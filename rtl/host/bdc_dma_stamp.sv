module bdc_dma_stamp #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type map_t = bdc_pkg::bdc_time_map_t,
    parameter type report_t = bdc_pkg::bdc_launch_report_t,
    localparam int unsigned Slots = Cfg.acyclic_slots
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  map_t                                      tx_map,
    input  map_t                                      rx_map        [bdc_pkg::COPIES],
    input  logic            [                   23:0] tx_latency    [bdc_pkg::COPIES],
    input  logic            [                   23:0] rx_latency    [bdc_pkg::COPIES],
    // slots of this ring in flight
    input  logic            [              Slots-1:0] waiting,
    input  logic            [   bdc_pkg::TAG_W-1:0]   slot_tag      [Slots],
    // launch reports of the ring's muxes, P then S
    input  logic            [  bdc_pkg::COPIES-1:0]   launch_valid,
    // only the tag, copy, launched flag and count are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  report_t                                   launch        [bdc_pkg::COPIES],
    /* verilator lint_on UNUSEDSIGNAL */
    // first word of a returned copy that found its slot
    input  logic                                      arrival_valid,
    input  logic            [bdc_pkg::DMA_SLOT_W-1:0] arrival_slot,
    input  logic                                      arrival_port,
    input  logic            [  bdc_pkg::COUNT_W-1:0]  arrival_count,
    // system times, one a cycle
    output logic                                      egress_valid,
    output logic            [bdc_pkg::DMA_SLOT_W-1:0] egress_slot,
    output logic                                      egress_copy,
    output logic            [    bdc_pkg::NS_W-1:0]   egress_ns,
    output logic                                      ingress_valid,
    output logic            [bdc_pkg::DMA_SLOT_W-1:0] ingress_slot,
    output logic            [    bdc_pkg::NS_W-1:0]   ingress_ns
);

  import bdc_pkg::*;

  typedef struct packed {
    logic                  valid;
    logic                  arrival;
    logic                  copy;
    logic [DMA_SLOT_W-1:0] slot;
    logic [COUNT_W-1:0]    count;
  } event_t;

  // one event of each source waits here; each frame gives at most one of
  // each, far apart, so a full register is never written again

  localparam int unsigned Sources = COPIES + 1;

  event_t             held_q     [Sources];
  logic [Sources-1:0] take;
  logic [COPIES-1:0]  launch_hit;
  logic [DMA_SLOT_W-1:0] launch_slot [COPIES];

  for (genvar c = 0; c < COPIES; c++) begin : g_launch
    always_comb begin
      launch_hit[c] = 1'b0;
      launch_slot[c] = '0;
      for (int s = Slots - 1; s >= 0; s--) begin
        if (waiting[s] && slot_tag[s] == launch[c].tag) begin
          launch_hit[c] = 1'b1;
          launch_slot[c] = DMA_SLOT_W'(s);
        end
      end
    end
  end

  always_comb begin
    take = '0;
    for (int i = Sources - 1; i >= 0; i--) begin
      if (held_q[i].valid) take = Sources'(1) << i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < Sources; i++) held_q[i] <= '0;
    end else begin
      for (int i = 0; i < Sources; i++) begin
        if (take[i]) held_q[i].valid <= 1'b0;
      end
      for (int c = 0; c < COPIES; c++) begin
        if (launch_valid[c] && launch[c].launched && launch_hit[c]) begin
          held_q[c].valid <= 1'b1;
          held_q[c].arrival <= 1'b0;
          held_q[c].copy <= 1'(c);
          held_q[c].slot <= launch_slot[c];
          held_q[c].count <= launch[c].sfd_count;
        end
      end
      if (arrival_valid) begin
        held_q[COPIES].valid <= 1'b1;
        held_q[COPIES].arrival <= 1'b1;
        held_q[COPIES].copy <= arrival_port;
        held_q[COPIES].slot <= arrival_slot;
        held_q[COPIES].count <= arrival_count;
      end
    end
  end

  // conversion: the request and its map are registered, then the
  // converter's own stages, then the port latency in 1/256 ns

  event_t     picked;
  event_t     request_q;
  map_t       request_map_q;
  logic [23:0] request_latency_q;

  always_comb begin
    picked = '0;
    for (int i = 0; i < Sources; i++) begin
      if (take[i]) picked = held_q[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
      request_map_q <= '0;
      request_latency_q <= '0;
    end else begin
      // The stamps are of the first byte after the SFD. A transmitter drives
      // it at the start of the count after the SFD count, and a receiver
      // samples it at the end of that count, one count later again.
      request_q <= picked;
      request_q.count <= picked.count + (picked.arrival ? 32'd2 : 32'd1);
      request_map_q <= picked.arrival ? rx_map[picked.copy] : tx_map;
      request_latency_q <= picked.arrival ? rx_latency[picked.copy] : tx_latency[picked.copy];
    end
  end

  // the converter answers six cycles after its request
  localparam int unsigned ConvertStages = 6;

  logic                   convert_valid;
  // the ring launches only while its maps are valid, so ok is not checked
  /* verilator lint_off UNUSEDSIGNAL */
  bdc_count_to_time_rsp_t convert_rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  event_t                 pipe_q     [ConvertStages];
  logic [23:0]            latency_q  [ConvertStages];

  bdc_count_to_time #(
      .map_t(map_t),
      .req_t(bdc_count_to_time_req_t),
      .rsp_t(bdc_count_to_time_rsp_t)
  ) u_convert (
      .clk      (clk),
      .rst_n    (rst_n),
      .map      (request_map_q),
      .req_valid(request_q.valid),
      .req      (bdc_count_to_time_req_t'(request_q.count)),
      .rsp_valid(convert_valid),
      .rsp      (convert_rsp)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < ConvertStages; i++) begin
        pipe_q[i] <= '0;
        latency_q[i] <= '0;
      end
    end else begin
      pipe_q[0] <= request_q;
      latency_q[0] <= request_latency_q;
      for (int i = 1; i < ConvertStages; i++) begin
        pipe_q[i] <= pipe_q[i-1];
        latency_q[i] <= latency_q[i-1];
      end
    end
  end

  // the event that leaves the converter with its answer
  event_t      done;
  logic [23:0] done_latency;
  // the stamp is kept in whole ns, and the count has been used by now
  /* verilator lint_off UNUSEDSIGNAL */
  logic [32:0] fine_q;
  event_t      fine_event_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NS_W-25:0] coarse_q;
  logic [NS_W-1:0] stamp;

  // a carry or borrow out of the low 24 ns moves the upper part by one
  always_comb begin
    logic [NS_W-25:0] upper;
    upper = coarse_q;
    if (fine_q[32]) upper = fine_event_q.arrival ? coarse_q - 1'b1 : coarse_q + 1'b1;
    stamp = {upper, fine_q[31:8]};
  end

  assign done = pipe_q[ConvertStages-1];
  assign done_latency = latency_q[ConvertStages-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fine_q <= '0;
      coarse_q <= '0;
      fine_event_q <= '0;
      egress_valid <= 1'b0;
      egress_slot <= '0;
      egress_copy <= 1'b0;
      egress_ns <= '0;
      ingress_valid <= 1'b0;
      ingress_slot <= '0;
      ingress_ns <= '0;
    end else begin
      fine_event_q <= done;
      coarse_q <= convert_rsp.at.ns[NS_W-1:24];
      // the egress adds the port latency, the ingress takes it off
      fine_q <= done.arrival ?
          33'({convert_rsp.at.ns[23:0], convert_rsp.at.frac[31:24]}) - 33'(done_latency) :
          33'({convert_rsp.at.ns[23:0], convert_rsp.at.frac[31:24]}) + 33'(done_latency);
      egress_valid <= fine_event_q.valid && !fine_event_q.arrival;
      ingress_valid <= fine_event_q.valid && fine_event_q.arrival;
      egress_slot <= fine_event_q.slot;
      ingress_slot <= fine_event_q.slot;
      egress_copy <= fine_event_q.copy;
      egress_ns <= stamp;
      ingress_ns <= stamp;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) done.valid == convert_valid)
  else $error("bdc_dma_stamp: converter answer out of step");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(take))
  else $error("bdc_dma_stamp: two events converted at once");

  for (genvar c = 0; c < COPIES; c++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n) launch_valid[c] && launch[c].launched &&
                     launch_hit[c] |-> !held_q[c].valid || take[c])
    else $error("bdc_dma_stamp: launch time lost behind another");
  end

  assert property (@(posedge clk) disable iff (!rst_n) arrival_valid |->
                   !held_q[COPIES].valid || take[COPIES])
  else $error("bdc_dma_stamp: arrival time lost behind another");
`endif

endmodule
