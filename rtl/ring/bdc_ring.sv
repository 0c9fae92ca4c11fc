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
    localparam int unsigned ReturnErrors = 3,
    localparam int unsigned Errors = 2 * bdc_pkg::COPIES + ReturnErrors + 3,
    localparam int unsigned Events = bdc_pkg::COPIES + 1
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
    input  logic        [ bdc_pkg::COPIES-1:0] mac_tx_domain_ready,
    // MAC receivers of P and S
    input  logic        [ bdc_pkg::COPIES-1:0] mac_rx_valid,
    output logic        [ bdc_pkg::COPIES-1:0] mac_rx_ready,
    input  mac_rx_t                            mac_rx             [bdc_pkg::COPIES],
    input  logic        [ bdc_pkg::COPIES-1:0] rx_port_ready,
    input  logic        [ bdc_pkg::COPIES-1:0] rx_port_enable,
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
    output event_t                             event_record       [         Events],
    // redundancy: RED_CTRL, RED_STATUS and the effective link of P and S
    input  bdc_pkg::bdc_red_ctrl_t             red_ctrl,
    output bdc_pkg::bdc_red_status_t           red_status,
    input  logic        [ bdc_pkg::COPIES-1:0] port_link,
    // distributed clocks: receive maps and port latencies of P and S, the DC
    // engine's registers and node window, and the servo's samples
    input  map_t                               rx_map             [bdc_pkg::COPIES],
    input  logic        [                23:0] tx_latency         [bdc_pkg::COPIES],
    input  logic        [                23:0] rx_latency         [bdc_pkg::COPIES],
    input  bdc_pkg::bdc_dc_ctrl_t              dc_ctrl,
    output bdc_pkg::bdc_dc_status_t            dc_status,
    input  logic                               reference_ring,
    input  logic                               dc_window_valid,
    input  logic        [                 7:0] dc_window_index,
    output logic                               dc_window_rsp_valid,
    output logic        [               255:0] dc_window_data,
    output logic                               servo_sample_valid,
    output bdc_pkg::bdc_servo_sample_t         servo_sample,
    output logic                               servo_hold,
    output logic                               dc_error_valid,
    output error_t                             dc_error,
    // acyclic DMA: its frame at the gate, slot words, returns and retirements
    input  logic                               dma_offer_valid,
    output logic                               dma_offer_ready,
    // the descriptor index stays with the DMA
    /* verilator lint_off UNUSEDSIGNAL */
    input  bdc_pkg::bdc_dma_frame_t            dma_offer,
    /* verilator lint_on UNUSEDSIGNAL */
    output bdc_pkg::bdc_dma_tag_t              dma_release,
    output logic        [ bdc_pkg::COPIES-1:0] dma_read_valid,
    input  logic        [ bdc_pkg::COPIES-1:0] dma_read_ready,
    output bdc_pkg::bdc_dma_slot_read_t        dma_read           [bdc_pkg::COPIES],
    input  logic        [ bdc_pkg::COPIES-1:0] dma_data_valid,
    input  bdc_pkg::bdc_word_t                 dma_data           [bdc_pkg::COPIES],
    output logic        [ bdc_pkg::COPIES-1:0] dma_launch_valid,
    output bdc_pkg::bdc_launch_report_t        dma_launch         [bdc_pkg::COPIES],
    output logic                               dma_return_valid,
    input  logic                               dma_return_ready,
    output bdc_pkg::bdc_word_t                 dma_return_word,
    output logic        [  bdc_pkg::TAG_W-1:0] dma_return_tag,
    output bdc_pkg::bdc_dc_return_t            dma_return_info,
    output logic                               dma_retire_valid,
    input  logic                               dma_retire_ready,
    output bdc_pkg::bdc_tag_retire_t           dma_retire
);

  import bdc_pkg::*;

  localparam int unsigned FrameWords = Cfg.tx_memory_bytes / WORD_BYTES;
  localparam int unsigned FrameAddressWidth = $clog2(FrameWords);
  localparam int unsigned RxWords = Cfg.rx_buffer_bytes / WORD_BYTES;
  localparam int unsigned RxAddressWidth = $clog2(RxWords);
  localparam int unsigned TagCountWidth = $clog2(Cfg.tags + 1);

  // launch reports: the builder, then the mux of each port
  localparam int unsigned Reporters = 1 + COPIES;
  localparam int unsigned ReportBuilder = 0;

  // error inputs of the ring, in this order
  localparam int unsigned ErrorReport = 0;
  localparam int unsigned ErrorBuffer = Reporters;
  localparam int unsigned ErrorReturn = Reporters + COPIES;
  localparam int unsigned ErrorSched = ErrorReturn + ReturnErrors;
  localparam int unsigned ErrorLost = ErrorSched + 1;

  // Every frame is built for both ports, and each transmit mux decides at
  // launch whether its copy is sent.
  localparam logic [COPIES-1:0] BothCopies = '1;

  // mode of the ring, from the redundancy manager
  bdc_red_state_t red_state;
  logic           red_broken;

  assign red_broken = red_state.mode == MODE_BROKEN;

  // scheduler

  logic                          build_req_valid;
  logic                          build_req_ready;
  bdc_build_req_t                build_req;
  logic                          build_done;
  logic                          build_read_valid;
  logic                          build_read_ready;
  bdc_table_read_t               build_read;
  logic                          build_data_valid;
  table_rsp_t                    build_data;
  logic                          return_read_valid;
  logic                          return_read_ready;
  bdc_table_read_t               return_read;
  logic                          return_data_valid;
  table_rsp_t                    return_data;
  logic                          cycle_swap_valid;
  bdc_cycle_event_t              cycle_swap;
  logic                          cycle_closed_valid;
  bdc_cycle_event_t              cycle_closed;
  logic             [COPIES-1:0] next_launch_valid;
  logic             [  NS_W-1:0] next_launch_ns     [COPIES];
  logic                          launch_unmapped;
  // the scheduler's table faults have no error code and no register
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          table_error_valid;
  logic             [SLOT_W-1:0] table_error_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  // table banks; the tracker's counts tell when the old bank is free
  logic [       1:0] bank_idle;
  logic              table_bank;
  logic              table_busy;
  logic              sched_draining;
  logic              grid_valid;
  logic [  NS_W-1:0] grid_ns;
  logic [      15:0] grid_position;
  logic              table_pending;
  logic              table_rejected;
  logic [       3:0] table_reason;
  logic [      31:0] table_gap;
  logic              table_event;

  logic                 step_keep;
  logic [  EPOCH_W-1:0] step_epoch;
  logic [  CYCLE_W-1:0] step_cycle;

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
      .launch_copies     (BothCopies),
      .broken            (red_broken),
      .epoch             (epoch),
      .step_keep         (step_keep),
      .step_epoch        (step_epoch),
      .step_cycle        (step_cycle),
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
      .return_read_valid (return_read_valid),
      .return_read_ready (return_read_ready),
      .return_read       (return_read),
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
      .launch_unmapped   (launch_unmapped),
      .draining          (sched_draining),
      .grid_valid        (grid_valid),
      .grid_ns           (grid_ns),
      .grid_position     (grid_position),
      .bank_idle         (bank_idle),
      .table_bank        (table_bank),
      .table_busy        (table_busy),
      .table_pending     (table_pending),
      .table_rejected    (table_rejected),
      .table_reason      (table_reason),
      .table_gap         (table_gap),
      .table_event       (table_event)
  );

  // frame builder

  logic                                       tag_req_valid;
  logic                                       tag_req_ready;
  bdc_tag_alloc_req_t                         tag_req;
  logic                                       tag_rsp_valid;
  bdc_tag_alloc_rsp_t                         tag_rsp;
  bdc_tag_alloc_rsp_t                         alloc_rsp;
  logic                                       builder_tag_valid;
  logic                                       builder_tag_ready;
  bdc_tag_alloc_req_t                         builder_tag;
  logic                                       builder_tag_rsp_valid;
  logic                                       time_dgs;
  logic               [      SYS_SOURCES-1:0] sys_dg_valid;
  logic               [      SYS_SOURCES-1:0] sys_dg_ready;
  bdc_sys_dg_t                                sys_dg            [SYS_SOURCES];
  logic               [      SYS_SOURCES-1:0] sys_data_ready;
  logic               [           WORD_W-1:0] sys_data          [SYS_SOURCES];
  // the block layout goes to the check of the returns once it is joined
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                       block_record_valid;
  bdc_block_record_t                          block_record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       image_req_valid;
  logic                                       image_req_ready;
  image_req_t                                 image_req;
  logic                                       image_rsp_valid;
  image_rsp_t                                 image_rsp;
  logic               [           COPIES-1:0] launch_valid;
  logic               [           COPIES-1:0] launch_ready;
  bdc_launch_t                                launch            [   COPIES];
  logic               [           COPIES-1:0] frame_read_valid;
  logic               [           COPIES-1:0] frame_read_ready;
  logic               [FrameAddressWidth-1:0] frame_read_address[   COPIES];
  logic               [           COPIES-1:0] frame_data_valid;
  logic               [           WORD_W-1:0] frame_data;
  logic               [           COPIES-1:0] frame_release;
  logic               [        Reporters-1:0] report_valid;
  logic               [        Reporters-1:0] report_ready;
  bdc_launch_report_t                         report            [Reporters];

  // a frame past 1,514 bytes is also reported aborted, which the tracker sees
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                       frame_too_long;
  /* verilator lint_on UNUSEDSIGNAL */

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
      .epoch             (epoch),
      .step_keep         (step_keep),
      .step_epoch        (step_epoch),
      .step_cycle        (step_cycle),
      .tx_map            (tx_map),
      .tx_latency        (tx_latency),
      .time_dgs          (time_dgs),
      .ref_address       (dc_ctrl.ref_address),
      .sys_dg_valid      (sys_dg_valid),
      .sys_dg_ready      (sys_dg_ready),
      .sys_dg            (sys_dg),
      .sys_data_ready    (sys_data_ready),
      .sys_data          (sys_data),
      .block_record_valid(block_record_valid),
      .block_record      (block_record),
      .build_req_valid   (build_req_valid),
      .build_req_ready   (build_req_ready),
      .build_req         (build_req),
      .build_done        (build_done),
      .tag_req_valid     (builder_tag_valid),
      .tag_req_ready     (builder_tag_ready),
      .tag_req           (builder_tag),
      .tag_rsp_valid     (builder_tag_rsp_valid),
      .tag_rsp           (alloc_rsp),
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
      .report_valid      (report_valid[ReportBuilder]),
      .report_ready      (report_ready[ReportBuilder]),
      .report            (report[ReportBuilder]),
      .frame_read_valid  (frame_read_valid),
      .frame_read_ready  (frame_read_ready),
      .frame_read_address(frame_read_address),
      .frame_data_valid  (frame_data_valid),
      .frame_data        (frame_data),
      .frame_release     (frame_release),
      .frame_too_long    (frame_too_long)
  );

  // one transmit mux per port, P then S

  // acyclic gates and sources of the muxes, P then S; the DMA and DC engine
  // read ports are tied off until those units are connected
  /* verilator lint_off UNUSEDSIGNAL */
  logic               [COPIES-1:0] gate_req_valid;
  logic               [ LEN_W-1:0] gate_req_bytes;
  logic               [COPIES-1:0] gate_rsp_valid;
  logic               [COPIES-1:0] gate_rsp_open;
  logic               [COPIES-1:0] room_valid;
  logic               [      31:0] room_ns           [COPIES];
  logic               [COPIES-1:0] gate_commit_valid;
  logic               [COPIES-1:0] gate_commit_ready;
  logic               [ LEN_W-1:0] gate_commit_bytes;
  bdc_acyclic_start_t              gate_commit_start;
  logic               [COPIES-1:0] gate_skip_valid;
  logic               [COPIES-1:0] gate_skip_ready;
  logic               [COPIES-1:0] forward_valid;
  logic               [COPIES-1:0] forward_ready;
  bdc_word_t                       forward_word;
  logic                            catch_sent;
  bdc_time_form_t                  time_form          [COPIES];
  logic               [COPIES-1:0] slot_read_valid;
  logic               [COPIES-1:0] slot_read_ready;
  logic               [       2:0] slot_read_slot     [COPIES];
  logic               [       8:0] slot_read_word     [COPIES];
  logic               [COPIES-1:0] slot_data_valid;
  bdc_word_t                       slot_data          [COPIES];
  logic               [COPIES-1:0] dc_read_valid;
  logic               [COPIES-1:0] dc_read_ready;
  logic               [       8:0] dc_read_word       [COPIES];
  logic               [COPIES-1:0] dc_data_valid;
  bdc_word_t                       dc_data            [COPIES];
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar c = 0; c < COPIES; c++) begin : g_port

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
        .epoch             (epoch),
        .guard_ns          (ctrl.guard_ns),
        .lead_ns           (ctrl.lead_ns),
        .red_state         (red_state),
        .time_form         (time_form[c]),
        .launch_valid      (launch_valid[c]),
        .launch_ready      (launch_ready[c]),
        .launch            (launch[c]),
        .frame_read_valid  (frame_read_valid[c]),
        .frame_read_ready  (frame_read_ready[c]),
        .frame_read_address(frame_read_address[c]),
        .frame_data_valid  (frame_data_valid[c]),
        .frame_data        (frame_data),
        .frame_release     (frame_release[c]),
        .slot_read_valid   (slot_read_valid[c]),
        .slot_read_ready   (slot_read_ready[c]),
        .slot_read_slot    (slot_read_slot[c]),
        .slot_read_word    (slot_read_word[c]),
        .slot_data_valid   (slot_data_valid[c]),
        .slot_data         (slot_data[c]),
        .dc_read_valid     (dc_read_valid[c]),
        .dc_read_ready     (dc_read_ready[c]),
        .dc_read_word      (dc_read_word[c]),
        .dc_data_valid     (dc_data_valid[c]),
        .dc_data           (dc_data[c]),
        .forward_valid     (forward_valid[c]),
        .forward_ready     (forward_ready[c]),
        .forward_word      (forward_word),
        .tx_domain_ready   (mac_tx_domain_ready[c]),
        .mac_valid         (mac_tx_valid[c]),
        .mac_ready         (mac_tx_ready[c]),
        .mac_tx            (mac_tx[c]),
        .mac_report_valid  (mac_report_valid[c]),
        .mac_report_ready  (mac_report_ready[c]),
        .mac_report        (mac_report[c]),
        .report_valid      (report_valid[1+c]),
        .report_ready      (report_ready[1+c]),
        .report            (report[1+c]),
        .next_launch_valid (next_launch_valid[c]),
        .next_launch_ns    (next_launch_ns[c]),
        .gate_req_valid    (gate_req_valid[c]),
        .gate_req_bytes    (gate_req_bytes),
        .gate_rsp_valid    (gate_rsp_valid[c]),
        .gate_rsp_open     (gate_rsp_open[c]),
        .room_valid        (room_valid[c]),
        .room_ns           (room_ns[c]),
        .gate_commit_valid (gate_commit_valid[c]),
        .gate_commit_ready (gate_commit_ready[c]),
        .gate_commit_bytes (gate_commit_bytes),
        .gate_commit_start_valid(1'b1),
        .gate_commit_start (gate_commit_start),
        .gate_skip_valid   (gate_skip_valid[c]),
        .gate_skip_ready   (gate_skip_ready[c])
    );
  end

  // launch reports to the error log, recorded by u_status
  logic   [Reporters-1:0] report_error_valid;
  error_t                 report_error       [Reporters];

  // tag tracker

  logic                                    lookup_valid;
  logic                                    lookup_ready;
  bdc_tag_lookup_req_t                     lookup;
  logic                                    lookup_rsp_valid;
  bdc_tag_lookup_rsp_t                     lookup_rsp;
  logic                                    update_valid;
  logic                                    update_ready;
  bdc_tag_update_t                         update;
  logic                                    retire_valid;
  logic                                    retire_ready;
  bdc_tag_retire_t                         retire;
  logic                                    cycle_complete_valid;
  logic                [      CYCLE_W-1:0] cycle_complete;
  logic                                    tracker_idle;
  // the free list counts have no register
  /* verilator lint_off UNUSEDSIGNAL */logic                                    tracker_ready;
  logic                                    deadlines_full;
  logic                [TagCountWidth-1:0] tags_free;
  logic                [TagCountWidth-1:0] tags_live;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                [TagCountWidth-1:0] bank_outstanding     [        2];

  assign bank_idle = {bank_outstanding[1] == '0, bank_outstanding[0] == '0};

  // stored copies and missing returns
  logic                                    rx_arrival_valid     [   COPIES];
  bdc_arrival_t                            rx_arrival           [   COPIES];
  logic                                    missing_valid;
  event_t                                  missing;
  // the gate's release of non-cyclic frames and start of forwarded ones, and
  // the return processor's copies seen and caught
  logic                                    release_valid;
  logic                                    release_ready;
  bdc_tag_release_t                        release_record;
  logic                                    forward_start_valid;
  logic                                    forward_start_ready;
  bdc_tag_release_t                        forward_start;
  logic                                    seen_valid;
  bdc_copy_seen_t                          seen;
  logic                                    catch_valid;
  logic                                    catch_ready;
  bdc_word_t                               catch_word;
  bdc_catch_t                              catch_info;
  logic                                    catch_free;
  logic                                    piece_valid;
  logic                                    piece_ready;
  bdc_word_t                               piece_word;
  bdc_catch_t                              piece_info;
  logic                                    sys_return_valid;
  bdc_word_t                               sys_return_word;
  bdc_dc_return_t                          sys_return_info;

  // the tracker takes its report ports as unpacked arrays
  logic                                    tracker_report_valid [Reporters];
  logic                                    tracker_report_ready [Reporters];

  for (genvar i = 0; i < Reporters; i++) begin : g_tracker_report
    assign tracker_report_valid[i] = report_valid[i];
    assign report_ready[i] = tracker_report_ready[i];
  end
  bdc_tag_tracker #(
      .Cfg            (Cfg),
      .ctrl_t         (ctrl_t),
      .rec_t          (bdc_tag_rec_t),
      .alloc_req_t    (bdc_tag_alloc_req_t),
      .alloc_rsp_t    (bdc_tag_alloc_rsp_t),
      .launch_report_t(bdc_launch_report_t),
      .lookup_req_t   (bdc_tag_lookup_req_t),
      .lookup_rsp_t   (bdc_tag_lookup_rsp_t),
      .update_t       (bdc_tag_update_t),
      .retire_t       (bdc_tag_retire_t),
      .cycle_event_t  (bdc_cycle_event_t),
      .arrival_t      (bdc_arrival_t),
      .start_t        (bdc_tag_release_t),
      .event_t        (event_t)
  ) u_tracker (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl                (ctrl),
      .now_ns              (now_ns),
      .epoch               (epoch),
      .step_keep           (step_keep),
      .step_epoch          (step_epoch),
      .step_cycle          (step_cycle),
      .broken              (red_broken),
      .detect              (red_state.detect),
      .ready               (tracker_ready),
      .alloc_valid         (tag_req_valid),
      .alloc_ready         (tag_req_ready),
      .alloc               (tag_req),
      .alloc_rsp_valid     (tag_rsp_valid),
      .alloc_rsp           (tag_rsp),
      .report_valid        (tracker_report_valid),
      .report_ready        (tracker_report_ready),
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
      .arrival_valid       (rx_arrival_valid),
      .arrival             (rx_arrival),
      .start_valid         (forward_start_valid),
      .start_ready         (forward_start_ready),
      .start               (forward_start),
      .release_valid       (release_valid),
      .release_ready       (release_ready),
      .release_frame       (release_record),
      .missing_valid       (missing_valid),
      .missing             (missing),
      .cycle_closed_valid  (cycle_closed_valid),
      .cycle_closed        (cycle_closed),
      .cycle_complete_valid(cycle_complete_valid),
      .cycle_complete      (cycle_complete),
      .tags_free           (tags_free),
      .tags_live           (tags_live),
      .bank_outstanding    (bank_outstanding),
      .idle                (tracker_idle),
      .deadlines_full      (deadlines_full)
  );

  // receive buffers, P then S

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
  // no register counts frames of a foreign EtherType
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [        COPIES-1:0] rx_foreign_drop;
  /* verilator lint_on UNUSEDSIGNAL */

  logic          [        COPIES-1:0] buffer_error_valid;
  error_t                             buffer_error       [COPIES];

  logic [COPIES-1:0] rx_reset_quiet;

  for (genvar c = 0; c < COPIES; c++) begin : g_rx
    bdc_rx_buffer #(
        .Cfg       (Cfg),
        .rx_t      (mac_rx_t),
        .desc_t    (bdc_rx_desc_t),
        .wire_tag_t(bdc_wire_tag_t),
        .event_t   (event_t),
        .arrival_t (bdc_arrival_t),
        .error_t   (error_t)
    ) u_rx_buffer (
        .clk            (clk),
        .rst_n          (rst_n),
        .port           ({ring, 1'(c)}),
        .ethertype      (ctrl.ethertype),
        .port_ready     (rx_port_ready[c]),
        .tx_ready       (&mac_tx_domain_ready),
        .port_enable    (rx_port_enable[c]),
        .now_low_ns     (now_ns[31:0]),
        .epoch          (epoch),
        .timeout_ns     (ctrl.timeout_normal_ns),
        .reset_quiet    (rx_reset_quiet[c]),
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
        .arrival_valid  (rx_arrival_valid[c]),
        .arrival        (rx_arrival[c]),
        .event_valid    (event_valid[c]),
        .event_record   (event_record[c]),
        .error_valid    (buffer_error_valid[c]),
        .error_record   (buffer_error[c]),
        .foreign_drop   (rx_foreign_drop[c])
    );
  end

  // return processor

  // the DMA and the DC engine take their returns and retirements from here
  /* verilator lint_off UNUSEDSIGNAL */
  bdc_dc_return_t                       return_dc_info;
  bdc_dc_return_t                       return_acyclic_info;
  logic                                 acyclic_retire_valid;
  logic                                 acyclic_retire_ready;
  bdc_tag_retire_t                      acyclic_retire;
  logic                                 dc_retire_valid;
  bdc_tag_retire_t                      dc_retire;
  /* verilator lint_on UNUSEDSIGNAL */

  assign acyclic_retire_ready = dma_retire_ready;
  assign dma_retire_valid = acyclic_retire_valid;
  assign dma_retire = acyclic_retire;

  logic                                 return_req_valid;
  logic                                 return_req_ready;
  image_req_t                           return_req;
  logic                                 return_rsp_valid;
  image_rsp_t                           return_rsp;
  logic                                 status_valid;
  logic                                 status_ready;
  logic              [      SLOT_W-1:0] status_slot;
  bdc_frame_status_t                    frame_status;
  logic                                 copy_dropped;
  logic                                 hops_valid;
  logic              [      NODE_W-1:0] hops;
  logic                                 drained;
  logic              [ReturnErrors-1:0] return_error_valid;
  error_t                               return_error       [ReturnErrors];
  logic              [     CYCLE_W-1:0] fill_q;

  // acyclic returns are taken and dropped until the DMA takes them
  logic                                 dc_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                 dc_valid;
  bdc_word_t                            dc_word;
  logic              [       TAG_W-1:0] dc_tag;
  logic                                 acyclic_valid;
  bdc_word_t                            acyclic_word;
  logic              [       TAG_W-1:0] acyclic_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // S launches overtaken at the last return to P
  logic                                 overtake_valid;
  logic              [            31:0] overtake_from;
  logic              [            31:0] overtake_span;

  bdc_return_proc #(
      .Cfg         (Cfg),
      .rx_desc_t   (bdc_rx_desc_t),
      .wire_tag_t  (bdc_wire_tag_t),
      .lookup_req_t(bdc_tag_lookup_req_t),
      .lookup_rsp_t(bdc_tag_lookup_rsp_t),
      .update_t    (bdc_tag_update_t),
      .retire_t    (bdc_tag_retire_t),
      .table_read_t(bdc_table_read_t),
      .table_rsp_t (table_rsp_t),
      .image_req_t (image_req_t),
      .image_rsp_t (image_rsp_t),
      .status_t    (bdc_frame_status_t),
      .word_t      (bdc_word_t),
      .event_t     (event_t),
      .error_t     (error_t),
      .seen_t      (bdc_copy_seen_t),
      .catch_t     (bdc_catch_t),
      .return_info_t(bdc_dc_return_t)
  ) u_return (
      .clk             (clk),
      .rst_n           (rst_n),
      .ring            (ring),
      .node_count      (ctrl.node_count),
      .fill_cycle      (fill_q),
      .forward_open    (red_state.open),
      .block_record_valid(block_record_valid),
      .block_record    (block_record),
      .main_valid      (rx_main_valid),
      .main_head       (rx_main_head),
      .main_pop        (rx_main_pop),
      .forward_valid   (rx_forward_valid),
      .forward_head    (rx_forward_head),
      .forward_pop     (rx_forward_pop),
      .read_valid      (rx_read_valid),
      .read_ready      (rx_read_ready),
      .read_address    (rx_read_address),
      .read_data_valid (rx_read_data_valid),
      .read_data       (rx_read_data),
      .full_valid      (rx_full_valid),
      .full_ready      (rx_full_ready),
      .full_tag        (rx_full_tag),
      .lookup_valid    (lookup_valid),
      .lookup_ready    (lookup_ready),
      .lookup          (lookup),
      .lookup_rsp_valid(lookup_rsp_valid),
      .lookup_rsp      (lookup_rsp),
      .update_valid    (update_valid),
      .update_ready    (update_ready),
      .update          (update),
      .retire_valid    (retire_valid),
      .retire_ready    (retire_ready),
      .retire          (retire),
      .acyclic_retire_valid(acyclic_retire_valid),
      .acyclic_retire_ready(acyclic_retire_ready),
      .acyclic_retire  (acyclic_retire),
      .dc_retire_valid (dc_retire_valid),
      .dc_retire       (dc_retire),
      .overtake_valid  (overtake_valid),
      .overtake_from   (overtake_from),
      .overtake_span   (overtake_span),
      .table_read_valid(return_read_valid),
      .table_read_ready(return_read_ready),
      .table_read      (return_read),
      .table_data_valid(return_data_valid),
      .table_data      (return_data),
      .image_req_valid (return_req_valid),
      .image_req_ready (return_req_ready),
      .image_req       (return_req),
      .image_rsp_valid (return_rsp_valid),
      .image_rsp       (return_rsp),
      .status_valid    (status_valid),
      .status_ready    (status_ready),
      .status_slot     (status_slot),
      .status          (frame_status),
      .dc_valid        (dc_valid),
      .dc_ready        (dc_ready),
      .dc_word         (dc_word),
      .dc_tag          (dc_tag),
      .dc_info         (return_dc_info),
      .acyclic_valid   (acyclic_valid),
      .acyclic_ready   (dma_return_ready),
      .acyclic_word    (acyclic_word),
      .acyclic_tag     (acyclic_tag),
      .acyclic_info    (return_acyclic_info),
      .catch_valid     (catch_valid),
      .catch_ready     (catch_ready),
      .catch_word      (catch_word),
      .catch_info      (catch_info),
      .catch_free      (catch_free),
      .event_valid     (event_valid[COPIES]),
      .event_record    (event_record[COPIES]),
      .seen_valid      (seen_valid),
      .seen            (seen),
      .sys_return_valid(sys_return_valid),
      .sys_return_word (sys_return_word),
      .sys_return_info (sys_return_info),
      .error_valid     (return_error_valid),
      .error_record    (return_error),
      .copy_dropped    (copy_dropped),
      .hops_valid      (hops_valid),
      .hops            (hops),
      .drained         (drained)
  );

  // redundancy manager

  // Sources that other units fill in are tied off here until they are
  // connected: copies seen, caught copies, DC engine and DMA frames, the
  // reserved tag for the DMA, the tracker's deadline ports, the system frame
  // datagrams and the DC engine's answers.
  localparam int unsigned RedEvents = Events + 1;

  // the tracker's missing returns join the events of the buffers and the return processor
  logic   [RedEvents-1:0] red_event_valid;
  event_t                 red_event        [RedEvents];

  // a copy missing on a port that was in receive reset is no break
  assign red_event_valid = {missing_valid && !rx_reset_quiet[missing.port], event_valid};

  for (genvar e = 0; e < Events; e++) begin : g_red_events
    assign red_event[e] = event_record[e];
  end
  assign red_event[Events] = missing;

  /* verilator lint_off UNUSEDSIGNAL */
  logic               dc_frame_valid;
  logic               dc_frame_ready;
  bdc_acyclic_req_t   dc_frame;
  logic               dma_frame_valid;
  logic               dma_frame_ready;
  logic [        2:0] dma_frame_slot;
  logic [  LEN_W-1:0] dma_frame_bytes;
  logic [  TAG_W-1:0] dma_release_tag;
  logic [  GEN_W-1:0] dma_release_gen;
  logic               red_alloc_valid;
  logic               red_alloc_ready;
  bdc_tag_alloc_req_t red_alloc;
  logic               red_alloc_rsp_valid;
  bdc_tag_alloc_rsp_t red_alloc_rsp;
  logic               path_valid;
  bdc_path_event_t    path_event;
  logic               dc_hold_answer_valid;
  bdc_hold_answer_t   dc_hold_answer;
  logic               heal_query_valid;
  logic [ NODE_W-1:0] heal_query_position;
  logic               heal_answer_valid;
  bdc_heal_times_t    heal_answer;
  logic               red_dg_valid;
  logic               red_dg_ready;
  bdc_sys_dg_t        red_dg;
  logic               red_data_ready;
  logic [ WORD_W-1:0] red_data;
  /* verilator lint_on UNUSEDSIGNAL */

  assign dma_frame_valid = dma_offer_valid;
  assign dma_frame_slot = dma_offer.slot;
  assign dma_frame_bytes = dma_offer.bytes;
  assign dma_offer_ready = dma_frame_ready;
  assign dma_release.tag = dma_release_tag;
  assign dma_release.gen = dma_release_gen;
  assign dma_return_valid = acyclic_valid;
  assign dma_return_word = acyclic_word;
  assign dma_return_tag = acyclic_tag;
  assign dma_return_info = return_acyclic_info;

  for (genvar c = 0; c < COPIES; c++) begin : g_dma_port
    assign dma_read_valid[c] = slot_read_valid[c];
    assign dma_read[c].slot = slot_read_slot[c];
    assign dma_read[c].word = slot_read_word[c];
    assign slot_read_ready[c] = dma_read_ready[c];
    assign slot_data_valid[c] = dma_data_valid[c];
    assign slot_data[c] = dma_data[c];
    assign dma_launch_valid[c] = report_valid[1+c] && report_ready[1+c];
    assign dma_launch[c] = report[1+c];
  end

  // DC engine

  logic                        engine_tag_valid;
  logic                        engine_tag_ready;
  bdc_tag_alloc_req_t          engine_tag;
  logic                        engine_tag_rsp_valid;
  logic           [COPIES-1:0] mux_report_taken;
  bdc_launch_report_t          mux_report       [COPIES];
  logic           [       2:0] alloc_valid;
  logic           [       2:0] alloc_ready;
  bdc_tag_alloc_req_t          alloc_req        [3];
  logic           [       2:0] alloc_rsp_valid;

  for (genvar c = 0; c < COPIES; c++) begin : g_mux_report
    assign mux_report_taken[c] = report_valid[1+c] && report_ready[1+c];
    assign mux_report[c] = report[1+c];
  end

  bdc_dc_engine #(
      .Cfg            (Cfg),
      .map_t          (map_t),
      .tag_alloc_req_t(bdc_tag_alloc_req_t),
      .tag_alloc_rsp_t(bdc_tag_alloc_rsp_t),
      .acyclic_req_t  (bdc_acyclic_req_t),
      .launch_report_t(bdc_launch_report_t),
      .return_t       (bdc_dc_return_t),
      .sys_dg_t       (bdc_sys_dg_t),
      .path_event_t   (bdc_path_event_t),
      .hold_answer_t  (bdc_hold_answer_t),
      .sample_t       (bdc_servo_sample_t),
      .error_t        (error_t)
  ) u_dc_engine (
      .clk             (clk),
      .rst_n           (rst_n),
      .ring            (ring),
      .ctrl            (ctrl),
      .running         (status.running),
      .table_bank      (table_bank),
      .reference_ring  (reference_ring),
      .now_ns          (now_ns),
      .epoch           (epoch),
      .tx_map          (tx_map),
      .rx_map          (rx_map),
      .tx_latency      (tx_latency),
      .rx_latency      (rx_latency),
      .settings        (dc_ctrl),
      .status          (dc_status),
      .window_valid    (dc_window_valid),
      .window_index    (dc_window_index),
      .window_rsp_valid(dc_window_rsp_valid),
      .window_data     (dc_window_data),
      .tag_req_valid   (engine_tag_valid),
      .tag_req_ready   (engine_tag_ready),
      .tag_req         (engine_tag),
      .tag_rsp_valid   (engine_tag_rsp_valid),
      .tag_rsp         (alloc_rsp),
      .gate_valid      (dc_frame_valid),
      .gate_ready      (dc_frame_ready),
      .gate_frame      (dc_frame),
      .read_valid      (dc_read_valid),
      .read_ready      (dc_read_ready),
      .read_word       (dc_read_word),
      .data_valid      (dc_data_valid),
      .data            (dc_data),
      .report_taken    (mux_report_taken),
      .report          (mux_report),
      .return_valid    (dc_valid),
      .return_ready    (dc_ready),
      .return_word     (dc_word),
      .return_info     (return_dc_info),
      .lost_valid      (dc_retire_valid && dc_retire.lost),
      .lost_tag        (dc_retire.tag),
      .time_dgs        (time_dgs),
      .time_form       (time_form),
      .sys_dg_valid    (sys_dg_valid[SYS_DC]),
      .sys_dg_ready    (sys_dg_ready[SYS_DC]),
      .sys_dg          (sys_dg[SYS_DC]),
      .sys_data_ready  (sys_data_ready[SYS_DC]),
      .sys_data        (sys_data[SYS_DC]),
      .sys_return_valid(sys_return_valid),
      .sys_return_word (sys_return_word),
      .sys_return_info (sys_return_info),
      .broken          (red_broken),
      .reversed        (red_state.mode == MODE_REVERSED),
      .path_valid      (path_valid),
      .path_event      (path_event),
      .heal_query_valid   (heal_query_valid),
      .heal_query_position(heal_query_position),
      .heal_answer_valid  (heal_answer_valid),
      .heal_answer        (heal_answer),
      .hold_answer_valid  (dc_hold_answer_valid),
      .hold_answer        (dc_hold_answer),
      .sample_valid    (servo_sample_valid),
      .sample          (servo_sample),
      .sample_hold     (servo_hold),
      .error_valid     (dc_error_valid),
      .error_record    (dc_error)
  );

  assign sys_dg_valid[SYS_RED] = red_dg_valid;
  assign red_dg_ready = sys_dg_ready[SYS_RED];
  assign sys_dg[SYS_RED] = red_dg;
  assign red_data_ready = sys_data_ready[SYS_RED];
  assign sys_data[SYS_RED] = red_data;

  // tag allocation: the builder, then the DC engine, then the reserved tag
  // that the acyclic gate holds for the DMA
  assign alloc_valid = {red_alloc_valid, engine_tag_valid, builder_tag_valid};
  assign alloc_req[0] = builder_tag;
  assign alloc_req[1] = engine_tag;
  assign alloc_req[2] = red_alloc;
  assign builder_tag_ready = alloc_ready[0];
  assign engine_tag_ready = alloc_ready[1];
  assign red_alloc_ready = alloc_ready[2];
  assign builder_tag_rsp_valid = alloc_rsp_valid[0];
  assign engine_tag_rsp_valid = alloc_rsp_valid[1];
  assign red_alloc_rsp_valid = alloc_rsp_valid[2];
  assign red_alloc_rsp = alloc_rsp;

  bdc_dc_engine_alloc #(
      .alloc_req_t(bdc_tag_alloc_req_t),
      .alloc_rsp_t(bdc_tag_alloc_rsp_t),
      .REQUESTERS (3)
  ) u_alloc (
      .clk              (clk),
      .rst_n            (rst_n),
      .req_valid        (alloc_valid),
      .req_ready        (alloc_ready),
      .req              (alloc_req),
      .rsp_valid        (alloc_rsp_valid),
      .rsp              (alloc_rsp),
      .tracker_valid    (tag_req_valid),
      .tracker_ready    (tag_req_ready),
      .tracker_req      (tag_req),
      .tracker_rsp_valid(tag_rsp_valid),
      .tracker_rsp      (tag_rsp)
  );

  // the launch of each slot 0 frame is its fast-cycle boundary
  logic boundary_valid;

  assign boundary_valid = build_req_valid && build_req_ready && build_req.slot == '0;

  bdc_redundancy #(
      .ctrl_t      (bdc_red_ctrl_t),
      .status_t    (bdc_red_status_t),
      .state_t     (bdc_red_state_t),
      .event_t     (event_t),
      .seen_t      (bdc_copy_seen_t),
      .path_event_t(bdc_path_event_t),
      .heal_times_t(bdc_heal_times_t),
      .sys_dg_t    (bdc_sys_dg_t),
      .word_t      (bdc_word_t),
      .dc_return_t (bdc_dc_return_t),
      .hold_answer_t(bdc_hold_answer_t),
      .EVENT_INPUTS(RedEvents)
  ) u_redundancy (
      .clk                (clk),
      .rst_n              (rst_n),
      .enable             (ctrl.enable),
      .node_count         (ctrl.node_count),
      .now_ns             (now_ns),
      .epoch              (epoch),
      .fast_cycle_ns      (ctrl.fast_cycle_ns),
      .slow_multiple      (ctrl.slow_multiple),
      .ref_address        (dc_ctrl.ref_address),
      .ctrl               (red_ctrl),
      .status             (red_status),
      .state              (red_state),
      .link               (port_link),
      .event_valid        (red_event_valid),
      .event_record       (red_event),
      .seen_valid         (seen_valid),
      .seen               (seen),
      .arrival_valid      (rx_arrival_valid),
      .arrival            (rx_arrival),
      .boundary_valid     (boundary_valid),
      .boundary_ns        (build_req.launch_ns),
      .request_valid      (build_req_valid && build_req_ready),
      .request_ns         (build_req.launch_ns),
      .request_epoch      (build_req.epoch),
      .path_valid         (path_valid),
      .path_event         (path_event),
      .dc_hold_answer_valid(dc_hold_answer_valid),
      .dc_hold_answer     (dc_hold_answer),
      .dc_done            (dc_status.done),
      .heal_query_valid   (heal_query_valid),
      .heal_query_position(heal_query_position),
      .heal_answer_valid  (heal_answer_valid),
      .heal_answer        (heal_answer),
      .overtake_valid     (overtake_valid),
      .overtake_from      (overtake_from),
      .overtake_span      (overtake_span),
      .sys_dg_valid       (red_dg_valid),
      .sys_dg_ready       (red_dg_ready),
      .sys_dg             (red_dg),
      .sys_data_ready     (red_data_ready),
      .sys_data           (red_data),
      .sys_return_valid   (sys_return_valid),
      .sys_return_word    (sys_return_word),
      .sys_return_info    (sys_return_info)
  );

  // caught copies are stored and cut into pieces on their way to the gate
  bdc_return_pieces #(
      .catch_t(bdc_catch_t),
      .word_t (bdc_word_t)
  ) u_pieces (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (ctrl.enable),
      .now_low_ns   (now_ns[31:0]),
      .epoch        (epoch),
      .fast_cycle_ns(ctrl.fast_cycle_ns),
      .slow_multiple(ctrl.slow_multiple),
      .gap_ns       (table_gap),
      .guard_ns     (ctrl.guard_ns),
      .room_valid   (room_valid),
      .room_ns      (room_ns),
      .in_valid     (catch_valid),
      .in_ready     (catch_ready),
      .in_word      (catch_word),
      .in_info      (catch_info),
      .store_free   (catch_free),
      .out_valid    (piece_valid),
      .out_ready    (piece_ready),
      .out_word     (piece_word),
      .out_info     (piece_info),
      .out_sent     (catch_sent)
  );

  bdc_redundancy_gate #(
      .state_t      (bdc_red_state_t),
      .acyclic_req_t(bdc_acyclic_req_t),
      .catch_t      (bdc_catch_t),
      .start_t      (bdc_acyclic_start_t),
      .word_t       (bdc_word_t),
      .alloc_req_t  (bdc_tag_alloc_req_t),
      .alloc_rsp_t  (bdc_tag_alloc_rsp_t),
      .release_t    (bdc_tag_release_t)
  ) u_acyclic (
      .clk                (clk),
      .rst_n              (rst_n),
      .enable             (ctrl.enable),
      .now_low_ns         (now_ns[31:0]),
      .epoch              (epoch),
      .fast_cycle_ns      (ctrl.fast_cycle_ns),
      .slow_multiple      (ctrl.slow_multiple),
      .red_state          (red_state),
      .catch_valid        (piece_valid),
      .catch_ready        (piece_ready),
      .catch_sent         (catch_sent),
      .catch_word         (piece_word),
      .catch_info         (piece_info),
      .dc_frame_valid     (dc_frame_valid),
      .dc_frame_ready     (dc_frame_ready),
      .dc_frame           (dc_frame),
      .dma_frame_valid    (dma_frame_valid),
      .dma_frame_ready    (dma_frame_ready),
      .dma_frame_slot     (dma_frame_slot),
      .dma_frame_bytes    (dma_frame_bytes),
      .dma_release_tag    (dma_release_tag),
      .dma_release_gen    (dma_release_gen),
      .tag_alloc_valid    (red_alloc_valid),
      .tag_alloc_ready    (red_alloc_ready),
      .tag_alloc          (red_alloc),
      .tag_alloc_rsp_valid(red_alloc_rsp_valid),
      .tag_alloc_rsp      (red_alloc_rsp),
      .release_valid      (release_valid),
      .release_ready      (release_ready),
      .release_record     (release_record),
      .forward_start_valid(forward_start_valid),
      .forward_start_ready(forward_start_ready),
      .forward_start      (forward_start),
      .gate_req_valid     (gate_req_valid),
      .gate_req_bytes     (gate_req_bytes),
      .gate_rsp_valid     (gate_rsp_valid),
      .gate_rsp_open      (gate_rsp_open),
      .gate_commit_valid  (gate_commit_valid),
      .gate_commit_ready  (gate_commit_ready),
      .gate_commit_bytes  (gate_commit_bytes),
      .gate_commit_start  (gate_commit_start),
      .gate_skip_valid    (gate_skip_valid),
      .gate_skip_ready    (gate_skip_ready),
      .forward_valid      (forward_valid),
      .forward_ready      (forward_ready),
      .forward_word       (forward_word)
  );

  // records of a launch with no transmit count and of a frame lost at its
  // deadline, from u_status
  logic   sched_error_valid;
  error_t sched_error;
  logic   lost_error_valid;
  error_t lost_error;

  // error records in input order
  assign error_valid = {
    lost_error_valid, sched_error_valid, return_error_valid, buffer_error_valid, report_error_valid
  };
  assign error_record[ErrorSched] = sched_error;
  assign error_record[ErrorLost] = lost_error;

  for (genvar i = 0; i < Reporters; i++) begin : g_report_error
    assign error_record[ErrorReport+i] = report_error[i];
  end

  for (genvar c = 0; c < COPIES; c++) begin : g_buffer_error
    assign error_record[ErrorBuffer+c] = buffer_error[c];
  end

  for (genvar i = 0; i < ReturnErrors; i++) begin : g_return_error
    assign error_record[ErrorReturn+i] = return_error[i];
  end

  // process images

  logic                           input_swap_valid;
  logic                           input_swap_ready;
  bdc_cycle_event_t               input_swap;
  logic                           commit_pending;
  logic                           output_bank;
  logic                           input_bank;
  logic             [CYCLE_W-1:0] input_cycle;
  logic             [       31:0] input_swaps;
  // the copy state is shown in no register
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           output_copy_busy;
  logic                           input_copy_busy;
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
      .return_req_valid  (return_req_valid),
      .return_req_ready  (return_req_ready),
      .return_req        (return_req),
      .return_rsp_valid  (return_rsp_valid),
      .return_rsp        (return_rsp),
      .status_valid      (status_valid),
      .status_ready      (status_ready),
      .status_slot       (status_slot),
      .status            (frame_status),
      .commit            (output_commit),
      .commit_pending    (commit_pending),
      .output_swap_valid (cycle_swap_valid),
      .output_swap       (cycle_swap),
      .output_bank       (output_bank),
      .output_copy_busy  (output_copy_busy),
      .input_swap_valid  (input_swap_valid),
      .input_swap_ready  (input_swap_ready),
      .input_swap        (input_swap),
      .input_bank        (input_bank),
      .input_copy_busy   (input_copy_busy),
      .input_cycle       (input_cycle),
      .input_swaps       (input_swaps)
  );

  // cycle completion, fill cycle, error records and status flags

  logic               completed_valid;
  logic [CYCLE_W-1:0] completed_cycle;
  logic               input_swap_take;
  logic               ring_quiet;
  logic [       31:0] input_swaps_seen;
  logic               swap_fault;
  logic               ring_running;
  logic [CYCLE_W-1:0] ring_cycle;
  logic               hops_seen_valid;
  logic [ NODE_W-1:0] hops_seen;

  bdc_ring_status #(
      .report_t      (bdc_launch_report_t),
      .retire_t      (bdc_tag_retire_t),
      .frame_status_t(bdc_frame_status_t),
      .cycle_event_t (bdc_cycle_event_t),
      .build_req_t   (bdc_build_req_t),
      .error_t       (error_t)
  ) u_status (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ring                (ring),
      .enable              (ctrl.enable),
      .report_valid        (report_valid),
      .report_ready        (report_ready),
      .report              (report),
      .launch_unmapped     (launch_unmapped),
      .retire_valid        (retire_valid),
      .retire_ready        (retire_ready),
      .retire              (retire),
      .report_error_valid  (report_error_valid),
      .report_error        (report_error),
      .sched_error_valid   (sched_error_valid),
      .sched_error         (sched_error),
      .lost_error_valid    (lost_error_valid),
      .lost_error          (lost_error),
      .cycle_complete_valid(cycle_complete_valid),
      .cycle_complete      (cycle_complete),
      .completed_valid     (completed_valid),
      .completed_cycle     (completed_cycle),
      .input_swap_take     (input_swap_take),
      .ring_quiet          (ring_quiet),
      .cycle_swap_valid    (cycle_swap_valid),
      .cycle_swap          (cycle_swap),
      .fill_cycle          (fill_q),
      .input_swaps         (input_swaps),
      .input_swaps_seen    (input_swaps_seen),
      .status_valid        (status_valid),
      .status_ready        (status_ready),
      .frame_status        (frame_status),
      .swap_fault          (swap_fault),
      .build_req_valid     (build_req_valid),
      .build_req_ready     (build_req_ready),
      .build_req           (build_req),
      .hops_valid          (hops_valid),
      .hops                (hops),
      .running             (ring_running),
      .cycle               (ring_cycle),
      .hops_seen_valid     (hops_seen_valid),
      .hops_seen           (hops_seen)
  );

  // The gates below join inputs of u_status to its outputs without a
  // register, so they stay here and are timed with the whole block.
  assign input_swap_valid = completed_valid && drained;
  assign input_swap_take  = input_swap_valid && input_swap_ready;

  always_comb begin
    input_swap = '0;
    input_swap.cycle = completed_cycle;
  end

  assign ring_quiet = tracker_idle && !cycle_complete_valid && !completed_valid &&
      !image_in_swap_due;

  // status

  // the input swap is seen one cycle after it, with its cycle number
  logic input_swapped;

  assign input_swapped = input_swaps != input_swaps_seen;

  always_comb begin
    status = '0;
    status.running = ring_running;
    status.draining = !ctrl.enable && (!ring_quiet || sched_draining);
    status.cycle = ring_cycle;
    status.hops_valid = hops_seen_valid;
    status.hops = hops_seen;
    status.commit_pending = commit_pending;
    status.output_bank = output_bank;
    status.input_bank = input_bank;
    status.table_busy = table_busy;
    status.table_pending = table_pending;
    status.table_bank = table_bank;
    status.table_rejected = table_rejected;
    status.table_reason = table_reason;
    status.table_gap = table_gap;
    status.table_event = table_event;
    status.input_swap = input_swapped;
    status.input_cycle = input_cycle;
    status.frame_error = input_swapped && swap_fault;
    // counted at retirement, since the status word waits for its cycle to be filled
    status.frame_lost = retire_valid && retire_ready && retire.rec.kind == KIND_CYCLIC &&
        retire.lost && retire.rec.expected != '0;
    status.not_launched = retire_valid && retire_ready && retire.rec.kind == KIND_CYCLIC &&
        retire.rec.expected == '0;
    status.copy_dropped = copy_dropped;
    status.grid_valid = grid_valid;
    status.grid_ns = grid_ns;
    status.grid_position = grid_position;
    status.broken = red_status.broken;
    status.break_event = red_status.break_event;
    status.healed = red_status.healed;
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {mac_tx_valid, mac_rx_ready, error_valid, event_valid}
  ))
  else $error("bdc_ring: unknown valid");
`endif

endmodule
