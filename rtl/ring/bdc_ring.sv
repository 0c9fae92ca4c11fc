module bdc_ring #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type ctrl_t = bdc_pkg::bdc_ring_ctrl_t,
    parameter type status_t = bdc_pkg::bdc_ring_status_t,
    parameter type table_req_t = bdc_pkg::bdc_table_req_t,
    parameter type table_rsp_t = bdc_pkg::bdc_table_rsp_t,
    parameter type map_t = bdc_pkg::bdc_time_map_t,
    parameter type mac_tx_t = bdc_pkg::bdc_mac_tx_t,
    parameter type mac_report_t = bdc_pkg::bdc_mac_tx_report_t,
    parameter type error_t = bdc_pkg::bdc_error_t,
    localparam int unsigned Errors = bdc_pkg::COPIES
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               ring,
    // settings and status
    input  ctrl_t                              ctrl,
    output status_t                            status,
    // time
    input  logic        [   bdc_pkg::NS_W-1:0] now_ns,
    input  logic        [bdc_pkg::EPOCH_W-1:0] epoch,
    input  map_t                               tx_map,
    // table port of the registers
    input  logic                               table_req_valid,
    output logic                               table_req_ready,
    input  table_req_t                         table_req,
    output logic                               table_rsp_valid,
    output table_rsp_t                         table_rsp,
    // MAC transmitters of P and S
    output logic        [ bdc_pkg::COPIES-1:0] mac_tx_valid,
    input  logic        [ bdc_pkg::COPIES-1:0] mac_tx_ready,
    output mac_tx_t                            mac_tx          [bdc_pkg::COPIES],
    input  logic        [ bdc_pkg::COPIES-1:0] mac_report_valid,
    output logic        [ bdc_pkg::COPIES-1:0] mac_report_ready,
    input  mac_report_t                        mac_report      [bdc_pkg::COPIES],
    // error records
    output logic        [          Errors-1:0] error_valid,
    output error_t                             error_record    [         Errors]
);

  import bdc_pkg::*;

  localparam int unsigned FrameWords = Cfg.tx_memory_bytes / WORD_BYTES;
  localparam int unsigned FrameAddressWidth = $clog2(FrameWords);

  // Without the redundancy manager the ring stays in normal mode and
  // launches on P alone.
  localparam logic [COPIES-1:0] NormalCopies = COPIES'(1);

  // scheduler to builder
  logic                            build_req_valid;
  logic                            build_req_ready;
  bdc_build_req_t                  build_req;
  logic                            build_done;
  logic                            build_read_valid;
  logic                            build_read_ready;
  bdc_table_read_t                 build_read;
  logic                            build_data_valid;
  table_rsp_t                      build_data;

  // acyclic gate
  logic               [COPIES-1:0] next_launch_valid;
  logic               [  NS_W-1:0] next_launch_ns     [COPIES];

  // The tracker, image memory, return processor and redundancy manager are
  // not part of this build, so their side of these ports is left unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            cycle_closed_valid;
  bdc_cycle_event_t                cycle_closed;
  logic                            cycle_swap_valid;
  bdc_cycle_event_t                cycle_swap;
  logic                            table_error_valid;
  logic               [SLOT_W-1:0] table_error_slot;
  logic                            launch_unmapped;
  logic                            return_read_ready;
  logic                            return_data_valid;
  table_rsp_t                      return_data;
  logic                            tag_req_valid;
  bdc_tag_alloc_req_t              tag_req;
  logic                            image_req_valid;
  bdc_image_req_t                  image_req;
  logic                            frame_too_long;
  logic                            build_report_valid;
  bdc_launch_report_t              build_report;
  /* verilator lint_on UNUSEDSIGNAL */

  bdc_sched #(
      .Cfg          (Cfg),
      .table_req_t  (table_req_t),
      .table_rsp_t  (table_rsp_t),
      .table_read_t (bdc_table_read_t),
      .build_req_t  (bdc_build_req_t),
      .cycle_event_t(bdc_cycle_event_t),
      .map_t        (map_t)
  ) u_sched (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl              (ctrl),
      .now_ns            (now_ns),
      .tx_map            (tx_map),
      .launch_copies     (NormalCopies),
      .broken            (1'b0),
      .epoch             (epoch),
      .table_req_valid   (table_req_valid),
      .table_req_ready   (table_req_ready),
      .table_req         (table_req),
      .table_rsp_valid   (table_rsp_valid),
      .table_rsp         (table_rsp),
      .build_read_valid  (build_read_valid),
      .build_read_ready  (build_read_ready),
      .build_read        (build_read),
      .build_data_valid  (build_data_valid),
      .build_data        (build_data),
      .return_read_valid (1'b0),
      .return_read_ready (return_read_ready),
      .return_read       ('0),
      .return_data_valid (return_data_valid),
      .return_data       (return_data),
      .build_req_valid   (build_req_valid),
      .build_req_ready   (build_req_ready),
      .build_req         (build_req),
      .build_done        (build_done),
      .cycle_closed_valid(cycle_closed_valid),
      .cycle_closed      (cycle_closed),
      .cycle_swap_valid  (cycle_swap_valid),
      .cycle_swap        (cycle_swap),
      .next_launch_valid (next_launch_valid),
      .next_launch_ns    (next_launch_ns),
      .table_error_valid (table_error_valid),
      .table_error_slot  (table_error_slot),
      .launch_unmapped   (launch_unmapped)
  );

  // builder to transmit muxes
  logic        [           COPIES-1:0] launch_valid;
  logic        [           COPIES-1:0] launch_ready;
  bdc_launch_t                         launch            [COPIES];
  logic        [           COPIES-1:0] frame_read_valid;
  logic        [           COPIES-1:0] frame_read_ready;
  logic        [FrameAddressWidth-1:0] frame_read_address[COPIES];
  logic        [           COPIES-1:0] frame_data_valid;
  logic        [           WORD_W-1:0] frame_data;
  logic        [           COPIES-1:0] frame_release;

  // No tag is granted and no image line is returned until the tracker and
  // the image memory join the ring, so the builder holds its first request.
  bdc_frame_builder #(
      .Cfg            (Cfg),
      .build_req_t    (bdc_build_req_t),
      .table_read_t   (bdc_table_read_t),
      .table_rsp_t    (table_rsp_t),
      .tag_alloc_req_t(bdc_tag_alloc_req_t),
      .tag_alloc_rsp_t(bdc_tag_alloc_rsp_t),
      .image_req_t    (bdc_image_req_t),
      .image_rsp_t    (bdc_image_rsp_t),
      .launch_t       (bdc_launch_t),
      .launch_report_t(bdc_launch_report_t)
  ) u_builder (
      .clk               (clk),
      .rst_n             (rst_n),
      .ring              (ring),
      .ctrl              (ctrl),
      .now_ns            (now_ns),
      .build_req_valid   (build_req_valid),
      .build_req_ready   (build_req_ready),
      .build_req         (build_req),
      .build_done        (build_done),
      .tag_req_valid     (tag_req_valid),
      .tag_req_ready     (1'b0),
      .tag_req           (tag_req),
      .tag_rsp_valid     (1'b0),
      .tag_rsp           ('0),
      .table_read_valid  (build_read_valid),
      .table_read_ready  (build_read_ready),
      .table_read        (build_read),
      .table_data_valid  (build_data_valid),
      .table_data        (build_data),
      .image_req_valid   (image_req_valid),
      .image_req_ready   (1'b0),
      .image_req         (image_req),
      .image_rsp_valid   (1'b0),
      .image_rsp         ('0),
      .launch_valid      (launch_valid),
      .launch_ready      (launch_ready),
      .launch            (launch),
      .report_valid      (build_report_valid),
      .report_ready      (1'b1),
      .report            (build_report),
      .frame_read_valid  (frame_read_valid),
      .frame_read_ready  (frame_read_ready),
      .frame_read_address(frame_read_address),
      .frame_data_valid  (frame_data_valid),
      .frame_data        (frame_data),
      .frame_release     (frame_release),
      .frame_too_long    (frame_too_long)
  );

  // one transmit mux per port, P then S
  logic [COPIES-1:0] mux_report_valid;
  bdc_launch_report_t mux_report[COPIES];

  for (genvar c = 0; c < COPIES; c++) begin : g_port
    // the acyclic sources are not built, so the gate is never asked
    /* verilator lint_off UNUSEDSIGNAL */
    logic gate_rsp_valid;
    logic gate_rsp_open;
    logic gate_commit_ready;
    /* verilator lint_on UNUSEDSIGNAL */

    bdc_tx_mux #(
        .Cfg            (Cfg),
        .launch_t       (bdc_launch_t),
        .launch_report_t(bdc_launch_report_t),
        .mac_tx_t       (mac_tx_t),
        .mac_report_t   (mac_report_t)
    ) u_tx_mux (
        .clk               (clk),
        .rst_n             (rst_n),
        .copy              (1'(c)),
        .now_ns            (now_ns),
        .guard_ns          (ctrl.guard_ns),
        .launch_valid      (launch_valid[c]),
        .launch_ready      (launch_ready[c]),
        .launch            (launch[c]),
        .frame_read_valid  (frame_read_valid[c]),
        .frame_read_ready  (frame_read_ready[c]),
        .frame_read_address(frame_read_address[c]),
        .frame_data_valid  (frame_data_valid[c]),
        .frame_data        (frame_data),
        .frame_release     (frame_release[c]),
        .mac_valid         (mac_tx_valid[c]),
        .mac_ready         (mac_tx_ready[c]),
        .mac_tx            (mac_tx[c]),
        .mac_report_valid  (mac_report_valid[c]),
        .mac_report_ready  (mac_report_ready[c]),
        .mac_report        (mac_report[c]),
        .report_valid      (mux_report_valid[c]),
        .report_ready      (1'b1),
        .report            (mux_report[c]),
        .next_launch_valid (next_launch_valid[c]),
        .next_launch_ns    (next_launch_ns[c]),
        .gate_req_valid    (1'b0),
        .gate_req_bytes    ('0),
        .gate_rsp_valid    (gate_rsp_valid),
        .gate_rsp_open     (gate_rsp_open),
        .gate_commit_valid (1'b0),
        .gate_commit_ready (gate_commit_ready),
        .gate_commit_bytes ('0)
    );

    // late and aborted copies are logged on their port
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        error_valid[c]  <= 1'b0;
        error_record[c] <= '0;
      end else begin
        error_valid[c] <= mux_report_valid[c] && (mux_report[c].late || mux_report[c].aborted);
        error_record[c] <= '0;
        error_record[c].code <= mux_report[c].late ? ERR_TX_LATE : ERR_TX_ABORTED;
        error_record[c].ring <= ring;
        error_record[c].port <= {ring, 1'(c)};
        error_record[c].tag <= mux_report[c].tag;
      end
    end
  end

  // status: build requests only until the tracker reports retirements
  logic               running_q;
  logic [CYCLE_W-1:0] cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      cycle_q   <= '0;
    end else begin
      if (!ctrl.enable) begin
        running_q <= 1'b0;
      end else if (build_req_valid && build_req_ready) begin
        running_q <= 1'b1;
      end
      if (build_req_valid && build_req_ready) begin
        cycle_q <= build_req.cycle;
      end
    end
  end

  always_comb begin
    status = '0;
    status.running = running_q;
    status.cycle = cycle_q;
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({mac_tx_valid, error_valid}))
  else $error("bdc_ring: unknown valid");

  // normal mode only until the redundancy manager joins the ring
  assert property (@(posedge clk) disable iff (!rst_n) !launch_valid[1])
  else $error("bdc_ring: S copy launched in normal mode");
`endif

endmodule
