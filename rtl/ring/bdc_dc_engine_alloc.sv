module bdc_dc_engine_alloc #(
    parameter type alloc_req_t = bdc_pkg::bdc_tag_alloc_req_t,
    parameter int unsigned REQUESTERS = 3,
    localparam int unsigned OwnerW = $clog2(REQUESTERS)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    // requesters, the lowest index first
    input  logic [REQUESTERS-1:0] req_valid,
    output logic [REQUESTERS-1:0] req_ready,
    input  alloc_req_t            req       [REQUESTERS],
    // the response itself goes to every requester from the tracker
    output logic [REQUESTERS-1:0] rsp_valid,
    // tracker, one request outstanding
    output logic                  tracker_valid,
    input  logic                  tracker_ready,
    output alloc_req_t            tracker_req,
    input  logic                  tracker_rsp_valid
);

  logic              busy_q;
  logic [OwnerW-1:0] owner_q;
  logic [OwnerW-1:0] pick;
  logic              any;

  always_comb begin
    pick = '0;
    any = 1'b0;
    for (int i = REQUESTERS - 1; i >= 0; i--) begin
      if (req_valid[i]) begin
        pick = OwnerW'(i);
        any = 1'b1;
      end
    end
  end

  assign tracker_valid = !busy_q && any;
  assign tracker_req = 32'(pick) < REQUESTERS ? req[pick] : req[0];

  always_comb begin
    req_ready = '0;
    req_ready[pick] = !busy_q && any && tracker_ready;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      owner_q <= '0;
    end else begin
      if (tracker_valid && tracker_ready) begin
        busy_q <= 1'b1;
        owner_q <= pick;
      end else if (tracker_rsp_valid) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_comb begin
    rsp_valid = '0;
    rsp_valid[owner_q] = tracker_rsp_valid;
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {req_valid, tracker_ready, tracker_rsp_valid}
  ))
  else $error("bdc_dc_engine_alloc: unknown control input");

  assert property (@(posedge clk) disable iff (!rst_n) tracker_rsp_valid |-> busy_q)
  else $error("bdc_dc_engine_alloc: tag response without a request");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_ready))
  else $error("bdc_dc_engine_alloc: two requesters granted");

  for (genvar i = 0; i < REQUESTERS; i++) begin : g_hold
    assert property (@(posedge clk) disable iff (!rst_n)
                     req_valid[i] && !req_ready[i] |=> req_valid[i])
    else $error("bdc_dc_engine_alloc: request withdrawn");
  end
`endif

endmodule
