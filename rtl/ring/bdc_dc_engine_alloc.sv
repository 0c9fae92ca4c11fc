module bdc_dc_engine_alloc #(
    parameter type alloc_req_t = bdc_pkg::bdc_tag_alloc_req_t,
    parameter type alloc_rsp_t = bdc_pkg::bdc_tag_alloc_rsp_t,
    parameter int unsigned REQUESTERS = 3,
    localparam int unsigned OwnerW = $clog2(REQUESTERS)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    // requesters, the lowest index first
    input  logic [REQUESTERS-1:0] req_valid,
    output logic [REQUESTERS-1:0] req_ready,
    input  alloc_req_t            req              [REQUESTERS],
    // the response goes to every requester, with the valid of its owner
    output logic [REQUESTERS-1:0] rsp_valid,
    output alloc_rsp_t            rsp,
    // tracker, one request outstanding
    output logic                  tracker_valid,
    input  logic                  tracker_ready,
    output alloc_req_t            tracker_req,
    input  logic                  tracker_rsp_valid,
    input  alloc_rsp_t            tracker_rsp
);

  // Every output comes from a register, because each port meets another unit
  // with half of the cycle. The grant is picked from the valids of one cycle
  // and offered as ready in the next, where a held request still waits.
  logic                  granted_q;
  logic                  pending_q;
  logic                  busy_q;
  logic [    OwnerW-1:0] owner_q;
  logic [    OwnerW-1:0] pick;
  logic                  any;
  logic                  idle;
  logic                  taken;
  logic [REQUESTERS-1:0] owner;
  alloc_req_t            owner_req;

  // priority pick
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

  // owner decoded without an index, so that an owner past the last requester
  // selects nothing
  always_comb begin
    owner_req = '0;
    for (int i = 0; i < REQUESTERS; i++) begin
      owner[i] = 32'(owner_q) == i;
      if (owner[i]) begin
        owner_req = req[i];
      end
    end
  end

  assign idle = !granted_q && !pending_q && !busy_q;
  assign taken = granted_q && (owner & req_valid) != '0;
  assign tracker_valid = pending_q;
  assign req_ready = granted_q ? owner : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q <= 1'b0;
      pending_q <= 1'b0;
      busy_q <= 1'b0;
      owner_q <= '0;
      tracker_req <= '0;
    end else begin
      granted_q <= idle && any;
      if (idle && any) begin
        owner_q <= pick;
      end
      if (taken) begin
        pending_q <= 1'b1;
        tracker_req <= owner_req;
      end
      if (pending_q && tracker_ready) begin
        pending_q <= 1'b0;
        busy_q <= 1'b1;
      end
      if (tracker_rsp_valid) begin
        busy_q <= 1'b0;
      end
    end
  end

  // response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= '0;
      rsp <= '0;
    end else begin
      rsp_valid <= tracker_rsp_valid ? owner : '0;
      if (tracker_rsp_valid) begin
        rsp <= tracker_rsp;
      end
    end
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
