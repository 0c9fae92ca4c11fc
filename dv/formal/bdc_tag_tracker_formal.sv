module bdc_tag_tracker_formal #(
    // clear for the proof of the report turn alone, which is by induction
    parameter bit ExactlyOnce = 1'b1,
    // set for the longer proof that adds the piece rules and their constraints
    parameter bit Pieces = 1'b0
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input bdc_pkg::bdc_ring_ctrl_t                             ctrl,
    input logic                         [   bdc_pkg::NS_W-1:0] now_ns,
    input logic                         [bdc_pkg::EPOCH_W-1:0] epoch,
    input logic                                                broken,
    input logic                                                detect,
    input logic                                                arrival_valid     [2],
    input bdc_pkg::bdc_arrival_t                               arrival           [2],
    input logic                                                start_valid,
    input bdc_pkg::bdc_tag_release_t                           start,
    input logic                                                release_valid,
    input bdc_pkg::bdc_tag_release_t                           release_frame,
    input logic                                                alloc_valid,
    input bdc_pkg::bdc_tag_alloc_req_t                         alloc,
    input logic                                                report_valid      [3],
    input bdc_pkg::bdc_launch_report_t                         report            [3],
    input logic                                                lookup_valid,
    input bdc_pkg::bdc_tag_lookup_req_t                        lookup,
    input logic                                                update_valid,
    input bdc_pkg::bdc_tag_update_t                            update_free,
    input logic                                                retire_ready,
    input logic                                                cycle_closed_valid,
    input bdc_pkg::bdc_cycle_event_t                           cycle_closed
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
  localparam int unsigned TagWidth = $clog2(Tags);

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
      .epoch               (epoch),
      // no frame is kept through a step here
      .step_keep           (1'b0),
      .step_epoch          ('0),
      .step_cycle          ('0),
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

  // The forwarder starts the pieces of a frame in order, the first at index 0
  // and each later one past the one before, and none after the last. It holds
  // only tags of the ring. These rules bind the starts of a tag's current
  // generation, as the grants give it.
  logic [    Tags-1:0] piece_started_q;
  logic [    Tags-1:0] piece_last_q;
  logic [ PIECE_W-1:0] piece_first_q   [Tags];
  logic [   GEN_W-1:0] granted_gen_q   [Tags];
  logic [TagWidth-1:0] start_index;
  logic                start_current;

  assign start_index   = start.tag[TagWidth-1:0];
  assign start_current = start.gen == granted_gen_q[start_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piece_started_q <= '0;
      piece_last_q <= '0;
      for (int t = 0; t < Tags; t++) begin
        piece_first_q[t] <= '0;
        granted_gen_q[t] <= '0;
      end
    end else begin
      if (start_valid && start_ready && start_current) begin
        piece_started_q[start_index] <= 1'b1;
        piece_last_q[start_index] <= !start.more;
        piece_first_q[start_index] <= start.first;
      end
      if (alloc_rsp_valid && alloc_rsp.ok) begin
        piece_started_q[alloc_rsp.tag[TagWidth-1:0]] <= 1'b0;
        piece_last_q[alloc_rsp.tag[TagWidth-1:0]] <= 1'b0;
        granted_gen_q[alloc_rsp.tag[TagWidth-1:0]] <= alloc_rsp.gen;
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

    // the piece rules of the tracker, on its stages' records
    if (Pieces) begin : g_pieces
      bdc_tag_pieces_check u_pieces (
          .clk           (clk),
          .rst_n         (rst_n),
          .write_enable  (u_dut.write_enable),
          .write_word    (u_dut.write_word),
          .update_write  (u_dut.update_write),
          .update        (update),
          .update_old    (u_dut.u_lookup.owned_q[0].word),
          .update_new    (u_dut.update_word),
          .update_retire (u_dut.update_retire),
          .update_lost   (u_dut.update_late || u_dut.update_forward_full),
          .start_write   (u_dut.report_write && u_dut.u_change.kind_q == CHANGE_START),
          .start_more    (u_dut.u_change.more_q),
          .start_old     (u_dut.u_change.word_q),
          .start_new     (u_dut.report_new),
          .deadline_write(u_dut.deadline_write),
          .deadline_old  (u_dut.u_deadline.word_q),
          .deadline_new  (u_dut.deadline_new),
          .deadline_marks(u_dut.u_deadline.marks_q)
      );
    end
  end else begin : g_turn
    // The report turn stays below the five changers, so the padding entries
    // of the source arrays are never picked.
    bdc_tag_turn_check u_turn (
        .clk        (clk),
        .rst_n      (rst_n),
        .report_turn(u_dut.report_turn_q)
    );

    // a changer that stays offered is taken within five takes
    logic offered[5];

    for (genvar i = 0; i < 5; i++) begin : g_offered
      assign offered[i] = u_dut.source_valid[i];
    end

    bdc_tag_service_check u_service (
        .clk        (clk),
        .rst_n      (rst_n),
        .report_turn(u_dut.report_turn_q),
        .offered    (offered),
        .take       (u_dut.report_take),
        .pick       (u_dut.report_pick)
    );
  end

  // Every sender holds an offer that is not taken, valid and payload, as the
  // return processor, the builder, the muxes and the gate do. The tracker grants
  // a cycle ahead on that rule.
  logic                lookup_held_q = 1'b0;
  bdc_tag_lookup_req_t lookup_offer_q;
  logic                report_held_q         [3];
  bdc_launch_report_t  report_offer_q        [3];
  logic                start_held_q = 1'b0;
  bdc_tag_release_t    start_offer_q;
  logic                release_held_q = 1'b0;
  bdc_tag_release_t    release_offer_q;

  initial for (int i = 0; i < 3; i++) report_held_q[i] = 1'b0;

  always_ff @(posedge clk) begin
    lookup_held_q  <= rst_n && lookup_valid && !lookup_ready;
    lookup_offer_q <= lookup;
    for (int i = 0; i < 3; i++) begin
      report_held_q[i]  <= rst_n && report_valid[i] && !report_ready[i];
      report_offer_q[i] <= report[i];
    end
    start_held_q <= rst_n && start_valid && !start_ready;
    start_offer_q <= start;
    release_held_q <= rst_n && release_valid && !release_ready;
    release_offer_q <= release_frame;
  end

  always_comb begin
    if (lookup_held_q) assume (lookup_valid && lookup == lookup_offer_q);
    for (int i = 0; i < 3; i++) begin
      if (report_held_q[i]) assume (report_valid[i] && report[i] == report_offer_q[i]);
    end
    if (start_held_q) assume (start_valid && start == start_offer_q);
    if (release_held_q) assume (release_valid && release_frame == release_offer_q);
  end

  // one reset at the start; the clear of the free list then runs
  logic start_q = 1'b1;

  always_ff @(posedge clk) start_q <= 1'b0;

  always_comb begin
    assume (rst_n == !start_q);
    assume (!update_valid || looked_valid[0]);
    if (ExactlyOnce && Pieces) begin
      assume (!start_valid || 32'(start.tag) < Tags);
      if (start_valid && start_current) begin
        assume (!piece_last_q[start_index]);
        assume (piece_started_q[start_index] ? start.first > piece_first_q[start_index] :
                                               start.first == '0);
      end
      // a piece taken before the last returns no copy and holds a datagram
      if (update_valid && update_free.piece) begin
        assume (update_free.returned == '0 && !update_free.complete && !update_free.forwarded &&
                update_free.datagrams != '0);
      end
    end
  end

endmodule
