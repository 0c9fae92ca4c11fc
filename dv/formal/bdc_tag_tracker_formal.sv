module bdc_tag_tracker_formal #(
    // clear for the proof of the report turn alone, which is by induction
    parameter bit ExactlyOnce = 1'b1
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input bdc_pkg::bdc_ring_ctrl_t                          ctrl,
    input logic                         [bdc_pkg::NS_W-1:0] now_ns,
    input logic                                             broken,
    input logic                                             detect,
    input logic                                             arrival_valid     [2],
    input bdc_pkg::bdc_arrival_t                            arrival           [2],
    input logic                                             start_valid,
    input bdc_pkg::bdc_tag_release_t                        start,
    input logic                                             release_valid,
    input bdc_pkg::bdc_tag_release_t                        release_frame,
    input logic                                             alloc_valid,
    input bdc_pkg::bdc_tag_alloc_req_t                      alloc,
    input logic                                             report_valid      [3],
    input bdc_pkg::bdc_launch_report_t                      report            [3],
    input logic                                             lookup_valid,
    input bdc_pkg::bdc_tag_lookup_req_t                     lookup,
    input logic                                             update_valid,
    input bdc_pkg::bdc_tag_update_t                         update_free,
    input logic                                             retire_ready,
    input logic                                             cycle_closed_valid,
    input bdc_pkg::bdc_cycle_event_t                        cycle_closed
);

  import bdc_pkg::*;

  function automatic bdc_cfg_t small_cfg();
    bdc_cfg_t cfg;
    cfg = BDC_CFG_DEFAULT;
    cfg.tags = 8;
    cfg.reserved_tags = 2;
    return cfg;
  endfunction

  localparam bdc_cfg_t Cfg = small_cfg();
  localparam int unsigned Tags = Cfg.tags;
  localparam int unsigned CountWidth = $clog2(Tags + 1);

  logic                                 ready;
  logic                                 alloc_ready;
  logic                                 alloc_rsp_valid;
  bdc_tag_alloc_rsp_t                   alloc_rsp;
  logic                                 report_ready         [3];
  logic                                 lookup_ready;
  logic                                 lookup_rsp_valid;
  bdc_tag_lookup_rsp_t                  lookup_rsp;
  logic                                 update_ready;
  bdc_tag_update_t                      update;
  logic                                 retire_valid;
  bdc_tag_retire_t                      retire;
  logic                                 cycle_complete_valid;
  logic                [   CYCLE_W-1:0] cycle_complete;
  logic                [CountWidth-1:0] tags_free;
  logic                [CountWidth-1:0] tags_live;
  logic                [CountWidth-1:0] bank_outstanding     [2];
  logic                                 idle;
  logic                                 deadlines_full;
  logic                                 start_ready;
  logic                                 release_ready;
  logic                                 missing_valid;
  bdc_event_t                           missing;

  bdc_tag_tracker #(
      .Cfg(Cfg)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl                (ctrl),
      .now_ns              (now_ns),
      .broken              (broken),
      .detect              (detect),
      .ready               (ready),
      .alloc_valid         (alloc_valid),
      .alloc_ready         (alloc_ready),
      .alloc               (alloc),
      .alloc_rsp_valid     (alloc_rsp_valid),
      .alloc_rsp           (alloc_rsp),
      .report_valid        (report_valid),
      .report_ready        (report_ready),
      .report              (report),
      .lookup_valid        (lookup_valid),
      .lookup_ready        (lookup_ready),
      .lookup              (lookup),
      .lookup_rsp_valid    (lookup_rsp_valid),
      .lookup_rsp          (lookup_rsp),
      .update_valid        (update_valid),
      .update_ready        (update_ready),
      .update              (update),
      .retire_valid        (retire_valid),
      .retire_ready        (retire_ready),
      .retire              (retire),
      .arrival_valid       (arrival_valid),
      .arrival             (arrival),
      .start_valid         (start_valid),
      .start_ready         (start_ready),
      .start               (start),
      .release_valid       (release_valid),
      .release_ready       (release_ready),
      .release_frame       (release_frame),
      .missing_valid       (missing_valid),
      .missing             (missing),
      .cycle_closed_valid  (cycle_closed_valid),
      .cycle_closed        (cycle_closed),
      .cycle_complete_valid(cycle_complete_valid),
      .cycle_complete      (cycle_complete),
      .tags_free           (tags_free),
      .tags_live           (tags_live),
      .bank_outstanding    (bank_outstanding),
      .idle                (idle),
      .deadlines_full      (deadlines_full)
  );

  // Updates follow their lookups in order, as the return processor keeps
  // them. The contents of an update are free.
  logic             looked_valid[2];
  logic [TAG_W-1:0] looked_tag  [2];
  logic [GEN_W-1:0] looked_gen  [2];
  logic             lookup_fire;
  logic             update_fire;

  assign lookup_fire = lookup_valid && lookup_ready;
  assign update_fire = update_valid && update_ready;

  always_comb begin
    update = update_free;
    update.tag = looked_tag[0];
    update.gen = looked_gen[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      looked_valid <= '{1'b0, 1'b0};
      looked_tag   <= '{'0, '0};
      looked_gen   <= '{'0, '0};
    end else begin
      if (update_fire) begin
        looked_valid[0] <= looked_valid[1];
        looked_tag[0]   <= looked_tag[1];
        looked_gen[0]   <= looked_gen[1];
        looked_valid[1] <= 1'b0;
      end
      if (lookup_fire) begin
        if (update_fire ? !looked_valid[1] : !looked_valid[0]) begin
          looked_valid[0] <= 1'b1;
          looked_tag[0]   <= lookup.tag;
          looked_gen[0]   <= lookup.gen;
        end else begin
          looked_valid[1] <= 1'b1;
          looked_tag[1]   <= lookup.tag;
          looked_gen[1]   <= lookup.gen;
        end
      end
    end
  end

  if (ExactlyOnce) begin : g_exactly_once
    bdc_tag_tracker_check #(
        .Tags(Tags)
    ) u_check (
        .clk            (clk),
        .rst_n          (rst_n),
        .ready          (ready),
        .alloc_valid    (alloc_valid),
        .alloc_ready    (alloc_ready),
        .alloc          (alloc),
        .alloc_rsp_valid(alloc_rsp_valid),
        .alloc_rsp      (alloc_rsp),
        .retire_valid   (retire_valid),
        .retire_ready   (retire_ready),
        .retire         (retire),
        .tags_free      (tags_free),
        .tags_live      (tags_live)
    );
  end else begin : g_turn
    // The report turn stays below the five changers, so the padding entries
    // of the source arrays are never picked.
    bdc_tag_turn_check u_turn (
        .clk        (clk),
        .rst_n      (rst_n),
        .report_turn(u_dut.report_turn_q)
    );
  end

  // one reset at the start; the clear of the free list then runs
  logic start_q = 1'b1;

  always_ff @(posedge clk) start_q <= 1'b0;

  always_comb begin
    assume (rst_n == !start_q);
    assume (!update_valid || looked_valid[0]);
  end

endmodule
