module bdc_tag_tracker_check #(
    parameter int unsigned Tags = 8,
    // refusals whose retirement is not yet taken, at most
    parameter int unsigned RefusedLimit = 4,
    localparam int unsigned TagWidth = $clog2(Tags),
    localparam int unsigned CountWidth = $clog2(Tags + 1)
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         ready,
    input logic                                         alloc_valid,
    input logic                                         alloc_ready,
    // the kind alone is read
    /* verilator lint_off UNUSEDSIGNAL */
    input bdc_pkg::bdc_tag_alloc_req_t                  alloc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                         alloc_rsp_valid,
    input bdc_pkg::bdc_tag_alloc_rsp_t                  alloc_rsp,
    input logic                                         retire_valid,
    input logic                                         retire_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input bdc_pkg::bdc_tag_retire_t                     retire,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        [CountWidth-1:0] tags_free,
    input logic                        [CountWidth-1:0] tags_live
);

  import bdc_pkg::*;

  // shadow state: a bit per tag, set by a grant and cleared by a retirement
  logic [      Tags-1:0] shadow_live;
  logic [      Tags-1:0] shadow_used;
  logic [     GEN_W-1:0] shadow_gen   [Tags];
  logic [  TagWidth-1:0] alloc_index;
  logic [  TagWidth-1:0] retire_index;
  logic                  grant;
  logic                  retire_fire;
  logic [CountWidth-1:0] live_count;

  assign grant = alloc_rsp_valid && alloc_rsp.ok;
  assign retire_fire = retire_valid && retire_ready;
  assign alloc_index = alloc_rsp.tag[TagWidth-1:0];
  assign retire_index = retire.tag[TagWidth-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_live <= '0;
      shadow_used <= '0;
      for (int t = 0; t < Tags; t++) shadow_gen[t] <= '0;
    end else begin
      if (retire_fire && !retire.no_tag) shadow_live[retire_index] <= 1'b0;
      if (grant) begin
        shadow_live[alloc_index] <= 1'b1;
        shadow_used[alloc_index] <= 1'b1;
        shadow_gen[alloc_index]  <= alloc_rsp.gen;
      end
    end
  end

  // The proofs count the shadow bits themselves. At full size a running count
  // stands in for the sum, which would cost a thousand additions a cycle.
  if (Tags <= 64) begin : g_sum
    always_comb begin
      live_count = '0;
      for (int t = 0; t < Tags; t++) live_count += CountWidth'(shadow_live[t]);
    end
  end else begin : g_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        live_count <= '0;
      end else begin
        live_count <= live_count + CountWidth'(grant) - CountWidth'(retire_fire && !retire.no_tag);
      end
    end
  end

  // each cyclic request refused a tag gives exactly one not-launched retirement
  logic                  alloc_cyclic_q;
  logic                  refusal;
  logic                  unlaunched;
  logic [CountWidth-1:0] refused_q;

  assign refusal = alloc_rsp_valid && !alloc_rsp.ok && alloc_cyclic_q;
  assign unlaunched = retire_fire && retire.no_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_cyclic_q <= 1'b0;
      refused_q <= '0;
    end else begin
      if (alloc_valid && alloc_ready) alloc_cyclic_q <= alloc.kind == KIND_CYCLIC;
      refused_q <= refused_q + CountWidth'(refusal) - CountWidth'(unlaunched);
    end
  end

  logic granted_free;
  logic granted_generation;
  logic granted_in_range;
  logic retired_live;
  logic counted;
  logic refused_once;
  logic refused_bounded;

  assign granted_free = !grant || !shadow_live[alloc_index] ||
      (retire_fire && !retire.no_tag && retire_index == alloc_index);
  assign granted_generation = !grant ||
      alloc_rsp.gen == (shadow_used[alloc_index] ? shadow_gen[alloc_index] + 1'b1 : '0);
  assign granted_in_range = !grant || 32'(alloc_rsp.tag) < Tags;
  // a frame refused a tag retires once as not launched and names no tag
  assign retired_live = !retire_fire || (retire.no_tag ? retire.tag == '0 &&
      retire.rec.expected == '0 && retire.rec.kind == KIND_CYCLIC : 32'(retire.tag) < Tags &&
      shadow_live[retire_index] && shadow_gen[retire_index] == retire.gen);
  assign counted = !ready || (tags_free + live_count == CountWidth'(Tags) &&
      tags_live == live_count);
  assign refused_once = !unlaunched || refused_q != '0 || refusal;
  assign refused_bounded = refused_q <= CountWidth'(RefusedLimit);

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (granted_free);
      assert (granted_generation);
      assert (granted_in_range);
      assert (retired_live);
      assert (counted);
      assert (refused_once);
      assert (refused_bounded);
    end
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n) granted_free)
  else $error("bdc_tag_tracker_check: tag %0d granted again before its retirement", alloc_index);

  assert property (@(posedge clk) disable iff (!rst_n) granted_generation)
  else
    $error(
        "bdc_tag_tracker_check: tag %0d granted with generation %0d", alloc_index, alloc_rsp.gen
    );

  assert property (@(posedge clk) disable iff (!rst_n) granted_in_range)
  else $error("bdc_tag_tracker_check: tag %0d granted out of range", alloc_rsp.tag);

  assert property (@(posedge clk) disable iff (!rst_n) retired_live)
  else
    $error(
        "bdc_tag_tracker_check: retirement of tag %0d generation %0d not live",
        retire.tag,
        retire.gen
    );

  assert property (@(posedge clk) disable iff (!rst_n) counted)
  else
    $error(
        "bdc_tag_tracker_check: %0d free and %0d live against %0d granted",
        tags_free,
        tags_live,
        live_count
    );

  assert property (@(posedge clk) disable iff (!rst_n) refused_once)
  else $error("bdc_tag_tracker_check: not-launched retirement without a refusal");

  assert property (@(posedge clk) disable iff (!rst_n) refused_bounded)
  else $error("bdc_tag_tracker_check: %0d refusals waiting for their retirement", refused_q);
`endif

endmodule
