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
    parameter type image_req_t = bdc_pkg::bdc_image_req_t,
    parameter type image_rsp_t = bdc_pkg::bdc_image_rsp_t,
    parameter type mac_rx_t = bdc_pkg::bdc_mac_rx_t,
    parameter type event_t = bdc_pkg::bdc_event_t,
    localparam int unsigned Errors = 2 * bdc_pkg::COPIES,
    localparam int unsigned Events = bdc_pkg::COPIES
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
    output mac_tx_t                            mac_tx             [bdc_pkg::COPIES],
    input  logic        [ bdc_pkg::COPIES-1:0] mac_report_valid,
    output logic        [ bdc_pkg::COPIES-1:0] mac_report_ready,
    input  mac_report_t                        mac_report         [bdc_pkg::COPIES],
    // MAC receivers of P and S
    input  logic        [ bdc_pkg::COPIES-1:0] mac_rx_valid,
    output logic        [ bdc_pkg::COPIES-1:0] mac_rx_ready,
    input  mac_rx_t                            mac_rx             [bdc_pkg::COPIES],
    // image port side of the image memory
    input  logic                               output_commit,
    output logic                               image_ready,
    input  logic                               image_out_req_valid,
    output logic                               image_out_req_ready,
    input  image_req_t                         image_out_req,
    output logic                               image_out_rsp_valid,
    output image_rsp_t                         image_out_rsp,
    input  logic                               image_out_busy,
    output logic                               image_out_swap_due,
    input  logic                               image_in_req_valid,
    output logic                               image_in_req_ready,
    input  image_req_t                         image_in_req,
    input  logic                               image_in_req_status,
    output logic                               image_in_rsp_valid,
    output image_rsp_t                         image_in_rsp,
    input  logic                               image_in_busy,
    output logic                               image_in_swap_due,
    // error records and redundancy events
    output logic        [          Errors-1:0] error_valid,
    output error_t                             error_record       [         Errors],
    output logic        [          Events-1:0] event_valid,
    output event_t                             event_record       [         Events]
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

  // output swap point
  logic                            cycle_swap_valid;
  bdc_cycle_event_t                cycle_swap;

  // acyclic gate
  logic               [COPIES-1:0] next_launch_valid;
  logic               [  NS_W-1:0] next_launch_ns     [COPIES];

  // The tracker, image memory, return processor and redundancy manager are
  // not part of this build, so their side of these ports is left unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            cycle_closed_valid;
  bdc_cycle_event_t                cycle_closed;
  logic                            table_error_valid;
  logic               [SLOT_W-1:0] table_error_slot;
  logic                            launch_unmapped;
  logic                            return_read_ready;
  logic                            return_data_valid;
  table_rsp_t                      return_data;
  logic                            tag_req_valid;
  bdc_tag_alloc_req_t              tag_req;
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

  // builder reads of the output front bank
  logic                                image_req_valid;
  logic                                image_req_ready;
  image_req_t                          image_req;
  logic                                image_rsp_valid;
  image_rsp_t                          image_rsp;

  // No tag is granted until the tracker joins the ring, so the builder holds
  // its first request.
  bdc_frame_builder #(
      .Cfg            (Cfg),
      .build_req_t    (bdc_build_req_t),
      .table_read_t   (bdc_table_read_t),
      .table_rsp_t    (table_rsp_t),
      .tag_alloc_req_t(bdc_tag_alloc_req_t),
      .tag_alloc_rsp_t(bdc_tag_alloc_rsp_t),
      .image_req_t    (image_req_t),
      .image_rsp_t    (image_rsp_t),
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
      .image_req_ready   (image_req_ready),
      .image_req         (image_req),
      .image_rsp_valid   (image_rsp_valid),
      .image_rsp         (image_rsp),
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
  logic [COPIES-1:0] mux_error_valid;
  error_t mux_error[COPIES];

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
        mux_error_valid[c] <= 1'b0;
        mux_error[c] <= '0;
      end else begin
        mux_error_valid[c] <= mux_report_valid[c] && (mux_report[c].late || mux_report[c].aborted);
        mux_error[c] <= '0;
        mux_error[c].code <= mux_report[c].late ? ERR_TX_LATE : ERR_TX_ABORTED;
        mux_error[c].ring <= ring;
        mux_error[c].port <= {ring, 1'(c)};
        mux_error[c].tag <= mux_report[c].tag;
      end
    end
  end

  // receive buffers, P then S
  localparam int unsigned RxWords = Cfg.rx_buffer_bytes / WORD_BYTES;
  localparam int unsigned RxAddressWidth = $clog2(RxWords);

  // read by the return processor, which is not part of this build
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [        COPIES-1:0] rx_main_valid;
  bdc_rx_desc_t                       rx_main_head       [COPIES];
  logic          [        COPIES-1:0] rx_main_pop;
  logic          [        COPIES-1:0] rx_forward_valid;
  bdc_rx_desc_t                       rx_forward_head    [COPIES];
  logic          [        COPIES-1:0] rx_forward_pop;
  logic          [        COPIES-1:0] rx_read_valid;
  logic          [        COPIES-1:0] rx_read_ready;
  logic          [RxAddressWidth-1:0] rx_read_address    [COPIES];
  logic          [        COPIES-1:0] rx_read_data_valid;
  logic          [        WORD_W-1:0] rx_read_data       [COPIES];
  logic          [        COPIES-1:0] rx_full_valid;
  logic          [        COPIES-1:0] rx_full_ready;
  bdc_wire_tag_t                      rx_full_tag        [COPIES];
  /* verilator lint_on UNUSEDSIGNAL */
  // no register counts frames of a foreign EtherType
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [        COPIES-1:0] rx_foreign_drop;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar c = 0; c < COPIES; c++) begin : g_rx
    bdc_rx_buffer #(
        .Cfg       (Cfg),
        .rx_t      (mac_rx_t),
        .desc_t    (bdc_rx_desc_t),
        .wire_tag_t(bdc_wire_tag_t),
        .event_t   (event_t),
        .error_t   (error_t)
    ) u_rx_buffer (
        .clk            (clk),
        .rst_n          (rst_n),
        .port           ({ring, 1'(c)}),
        .ethertype      (ctrl.ethertype),
        .mac_valid      (mac_rx_valid[c]),
        .mac_ready      (mac_rx_ready[c]),
        .mac_word       (mac_rx[c]),
        .main_valid     (rx_main_valid[c]),
        .main_head      (rx_main_head[c]),
        .main_pop       (rx_main_pop[c]),
        .forward_valid  (rx_forward_valid[c]),
        .forward_head   (rx_forward_head[c]),
        .forward_pop    (rx_forward_pop[c]),
        .read_valid     (rx_read_valid[c]),
        .read_ready     (rx_read_ready[c]),
        .read_address   (rx_read_address[c]),
        .read_data_valid(rx_read_data_valid[c]),
        .read_data      (rx_read_data[c]),
        .full_valid     (rx_full_valid[c]),
        .full_ready     (rx_full_ready[c]),
        .full_tag       (rx_full_tag[c]),
        .event_valid    (event_valid[c]),
        .event_record   (event_record[c]),
        .error_valid    (error_valid[COPIES+c]),
        .error_record   (error_record[COPIES+c]),
        .foreign_drop   (rx_foreign_drop[c])
    );
  end

  // The return processor is not part of this build, so stored frames wait in
  // their buffers and the tags of dropped copies are discarded.
  assign rx_main_pop = '0;
  assign rx_forward_pop = '0;
  assign rx_read_valid = '0;
  assign rx_full_ready = '1;

  for (genvar c = 0; c < COPIES; c++) begin : g_rx_read
    assign rx_read_address[c] = '0;
  end

  // error records: transmit muxes, then receive buffers
  assign error_valid[COPIES-1:0] = mux_error_valid;

  for (genvar c = 0; c < COPIES; c++) begin : g_mux_error
    assign error_record[c] = mux_error[c];
  end

  // process images
  logic                     commit_pending;
  logic                     output_bank;
  logic                     input_bank;
  logic       [CYCLE_W-1:0] input_cycle;
  logic       [       31:0] input_swaps;
  // the copy state is shown in no register
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     output_copy_busy;
  logic                     input_copy_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  // the return processor and the tracker are not part of this build
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     return_req_ready;
  logic                     return_rsp_valid;
  image_rsp_t               return_rsp;
  logic                     status_ready;
  logic                     input_swap_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  bdc_image_mem #(
      .Cfg          (Cfg),
      .req_t        (image_req_t),
      .rsp_t        (image_rsp_t),
      .status_t     (bdc_frame_status_t),
      .cycle_event_t(bdc_cycle_event_t)
  ) u_image (
      .clk               (clk),
      .rst_n             (rst_n),
      .ready             (image_ready),
      .core_out_req_valid(image_out_req_valid),
      .core_out_req_ready(image_out_req_ready),
      .core_out_req      (image_out_req),
      .core_out_rsp_valid(image_out_rsp_valid),
      .core_out_rsp      (image_out_rsp),
      .core_out_busy     (image_out_busy),
      .core_out_swap_due (image_out_swap_due),
      .core_in_req_valid (image_in_req_valid),
      .core_in_req_ready (image_in_req_ready),
      .core_in_req       (image_in_req),
      .core_in_req_status(image_in_req_status),
      .core_in_rsp_valid (image_in_rsp_valid),
      .core_in_rsp       (image_in_rsp),
      .core_in_busy      (image_in_busy),
      .core_in_swap_due  (image_in_swap_due),
      .builder_req_valid (image_req_valid),
      .builder_req_ready (image_req_ready),
      .builder_req       (image_req),
      .builder_rsp_valid (image_rsp_valid),
      .builder_rsp       (image_rsp),
      .return_req_valid  (1'b0),
      .return_req_ready  (return_req_ready),
      .return_req        ('0),
      .return_rsp_valid  (return_rsp_valid),
      .return_rsp        (return_rsp),
      .status_valid      (1'b0),
      .status_ready      (status_ready),
      .status_slot       ('0),
      .status            ('0),
      .commit            (output_commit),
      .commit_pending    (commit_pending),
      .output_swap_valid (cycle_swap_valid),
      .output_swap       (cycle_swap),
      .output_bank       (output_bank),
      .output_copy_busy  (output_copy_busy),
      .input_swap_valid  (1'b0),
      .input_swap_ready  (input_swap_ready),
      .input_swap        ('0),
      .input_bank        (input_bank),
      .input_copy_busy   (input_copy_busy),
      .input_cycle       (input_cycle),
      .input_swaps       (input_swaps)
  );

  // the input swap is seen one cycle after it, with its cycle number
  logic [31:0] input_swaps_seen_q;
  logic        input_swapped;

  assign input_swapped = input_swaps != input_swaps_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_swaps_seen_q <= '0;
    end else begin
      input_swaps_seen_q <= input_swaps;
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
    status.commit_pending = commit_pending;
    status.output_bank = output_bank;
    status.input_bank = input_bank;
    status.input_swap = input_swapped;
    status.input_cycle = input_cycle;
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({mac_tx_valid, error_valid}))
  else $error("bdc_ring: unknown valid");

  // normal mode only until the redundancy manager joins the ring
  assert property (@(posedge clk) disable iff (!rst_n) !launch_valid[1])
  else $error("bdc_ring: S copy launched in normal mode");
`endif

endmodule
