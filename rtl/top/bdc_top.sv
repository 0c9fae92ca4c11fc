module bdc_top #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT
) (
    // clocks and resets
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           gmii_tx_clk,
    input  logic                           gmii_tx_rst_n,
    input  logic [bdc_pkg::PORTS-1:0]      gmii_rx_clk,
    input  logic [bdc_pkg::PORTS-1:0]      gmii_rx_rst_n,
    // GMII
    output logic [bdc_pkg::PORTS-1:0][7:0] gmii_txd,
    output logic [bdc_pkg::PORTS-1:0]      gmii_tx_en,
    output logic [bdc_pkg::PORTS-1:0]      gmii_tx_er,
    input  logic [bdc_pkg::PORTS-1:0][7:0] gmii_rxd,
    input  logic [bdc_pkg::PORTS-1:0]      gmii_rx_dv,
    input  logic [bdc_pkg::PORTS-1:0]      gmii_rx_er,
    input  logic [bdc_pkg::PORTS-1:0]      link_up,
    // AXI4-Lite register port
    input  logic [              15:0]      s_axil_awaddr,
    input  logic [               2:0]      s_axil_awprot,
    input  logic                           s_axil_awvalid,
    output logic                           s_axil_awready,
    input  logic [              31:0]      s_axil_wdata,
    input  logic [               3:0]      s_axil_wstrb,
    input  logic                           s_axil_wvalid,
    output logic                           s_axil_wready,
    output logic [               1:0]      s_axil_bresp,
    output logic                           s_axil_bvalid,
    input  logic                           s_axil_bready,
    input  logic [              15:0]      s_axil_araddr,
    input  logic [               2:0]      s_axil_arprot,
    input  logic                           s_axil_arvalid,
    output logic                           s_axil_arready,
    output logic [              31:0]      s_axil_rdata,
    output logic [               1:0]      s_axil_rresp,
    output logic                           s_axil_rvalid,
    input  logic                           s_axil_rready,
    // AXI4 image port
    input  logic [               3:0]      s_axi_awid,
    input  logic [              31:0]      s_axi_awaddr,
    input  logic [               7:0]      s_axi_awlen,
    input  logic [               2:0]      s_axi_awsize,
    input  logic [               1:0]      s_axi_awburst,
    input  logic                           s_axi_awlock,
    input  logic [               3:0]      s_axi_awcache,
    input  logic [               2:0]      s_axi_awprot,
    input  logic                           s_axi_awvalid,
    output logic                           s_axi_awready,
    input  logic [             127:0]      s_axi_wdata,
    input  logic [              15:0]      s_axi_wstrb,
    input  logic                           s_axi_wlast,
    input  logic                           s_axi_wvalid,
    output logic                           s_axi_wready,
    output logic [               3:0]      s_axi_bid,
    output logic [               1:0]      s_axi_bresp,
    output logic                           s_axi_bvalid,
    input  logic                           s_axi_bready,
    input  logic [               3:0]      s_axi_arid,
    input  logic [              31:0]      s_axi_araddr,
    input  logic [               7:0]      s_axi_arlen,
    input  logic [               2:0]      s_axi_arsize,
    input  logic [               1:0]      s_axi_arburst,
    input  logic                           s_axi_arlock,
    input  logic [               3:0]      s_axi_arcache,
    input  logic [               2:0]      s_axi_arprot,
    input  logic                           s_axi_arvalid,
    output logic                           s_axi_arready,
    output logic [               3:0]      s_axi_rid,
    output logic [             127:0]      s_axi_rdata,
    output logic [               1:0]      s_axi_rresp,
    output logic                           s_axi_rlast,
    output logic                           s_axi_rvalid,
    input  logic                           s_axi_rready,
    // AXI4 DMA port
    /* verilator lint_off UNUSEDSIGNAL */
    output logic [               3:0]      m_axi_awid,
    output logic [              63:0]      m_axi_awaddr,
    output logic [               7:0]      m_axi_awlen,
    output logic [               2:0]      m_axi_awsize,
    output logic [               1:0]      m_axi_awburst,
    output logic                           m_axi_awlock,
    output logic [               3:0]      m_axi_awcache,
    output logic [               2:0]      m_axi_awprot,
    output logic                           m_axi_awvalid,
    input  logic                           m_axi_awready,
    output logic [             127:0]      m_axi_wdata,
    output logic [              15:0]      m_axi_wstrb,
    output logic                           m_axi_wlast,
    output logic                           m_axi_wvalid,
    input  logic                           m_axi_wready,
    input  logic [               3:0]      m_axi_bid,
    input  logic [               1:0]      m_axi_bresp,
    input  logic                           m_axi_bvalid,
    output logic                           m_axi_bready,
    output logic [               3:0]      m_axi_arid,
    output logic [              63:0]      m_axi_araddr,
    output logic [               7:0]      m_axi_arlen,
    output logic [               2:0]      m_axi_arsize,
    output logic [               1:0]      m_axi_arburst,
    output logic                           m_axi_arlock,
    output logic [               3:0]      m_axi_arcache,
    output logic [               2:0]      m_axi_arprot,
    output logic                           m_axi_arvalid,
    input  logic                           m_axi_arready,
    input  logic [               3:0]      m_axi_rid,
    input  logic [             127:0]      m_axi_rdata,
    input  logic [               1:0]      m_axi_rresp,
    input  logic                           m_axi_rlast,
    input  logic                           m_axi_rvalid,
    output logic                           m_axi_rready,
    // sync, latch and interrupt
    output logic [bdc_pkg::PORTS-1:0]      sync_out,
    input  logic [bdc_pkg::PORTS-1:0]      latch_in,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           irq
);

  import bdc_pkg::*;
  localparam int unsigned RingEvents = COPIES + 1;
  // error records of the units outside the rings, one input each
  localparam int unsigned UnitErrorDma = 0;
  localparam int unsigned UnitErrorDc = 1;  // + ring
  localparam int unsigned UnitErrorRed = 3;  // + ring

  // resets, released in their own domains
  logic             core_rst_n;
  logic             tx_rst_n;
  logic [PORTS-1:0] rx_rst_n;

  bdc_resets u_resets (
      .clk          (clk),
      .rst_n        (rst_n),
      .gmii_tx_clk  (gmii_tx_clk),
      .gmii_tx_rst_n(gmii_tx_rst_n),
      .gmii_rx_clk  (gmii_rx_clk),
      .gmii_rx_rst_n(gmii_rx_rst_n),
      .core_rst_n   (core_rst_n),
      .tx_rst_n     (tx_rst_n),
      .rx_rst_n     (rx_rst_n)
  );

  // time base with the gmii counters and their maps
  bdc_time_t                    system_time;
  logic           [EPOCH_W-1:0] epoch;
  bdc_time_ctrl_t               time_ctrl;
  bdc_time_ctrl_t               regs_time_ctrl;
  // the servo never loads the time
  /* verilator lint_off UNUSEDSIGNAL */
  bdc_time_ctrl_t               servo_time_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [COUNT_W-1:0] tx_count;
  bdc_time_map_t                tx_map;
  logic           [COUNT_W-1:0] rx_count    [PORTS];
  bdc_time_map_t                rx_map      [PORTS];
  logic signed    [ RATE_W-1:0] rate;

  bdc_timebase #(
      .Cfg   (Cfg),
      .ctrl_t(bdc_time_ctrl_t),
      .map_t (bdc_time_map_t)
  ) u_timebase (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .ctrl         (time_ctrl),
      .system_time  (system_time),
      .epoch        (epoch),
      .rate         (rate),
      .gmii_tx_clk  (gmii_tx_clk),
      .gmii_tx_rst_n(tx_rst_n),
      .gmii_tx_count(tx_count),
      .tx_map       (tx_map),
      .gmii_rx_clk  (gmii_rx_clk),
      .gmii_rx_rst_n(rx_rst_n),
      .gmii_rx_count(rx_count),
      .rx_map       (rx_map)
  );

  // port MACs
  logic               [PORTS-1:0] mac_tx_valid;
  logic               [PORTS-1:0] mac_tx_ready;
  bdc_mac_tx_t                    mac_tx              [PORTS];
  logic               [PORTS-1:0] mac_report_valid;
  // the MAC's report has no ready, so the transmit mux's ready is not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic               [PORTS-1:0] mac_report_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  bdc_mac_tx_report_t             mac_report          [PORTS];
  logic               [PORTS-1:0] mac_link;
  logic               [PORTS-1:0] mac_tx_domain_ready;
  logic               [PORTS-1:0] mac_rx_domain_ready;
  bdc_mac_stats_t                 mac_stats           [PORTS];
  logic               [PORTS-1:0] stats_clear;
  logic               [PORTS-1:0] mac_rx_valid;
  bdc_mac_rx_t                    mac_rx              [PORTS];
  logic               [PORTS-1:0] mac_rx_ready;
  logic               [PORTS-1:0] rx_ready;

  for (genvar p = 0; p < PORTS; p++) begin : g_mac
    bdc_mac #(
        .Cfg     (Cfg),
        .tx_t    (bdc_mac_tx_t),
        .report_t(bdc_mac_tx_report_t),
        .rx_t    (bdc_mac_rx_t),
        .stats_t (bdc_mac_stats_t)
    ) u_mac (
        .clk            (clk),
        .rst_n          (core_rst_n),
        .tx_valid       (mac_tx_valid[p]),
        .tx_ready       (mac_tx_ready[p]),
        .tx_word        (mac_tx[p]),
        .report_valid   (mac_report_valid[p]),
        .report         (mac_report[p]),
        .rx_valid       (mac_rx_valid[p]),
        .rx_ready       (mac_rx_ready[p]),
        .rx_word        (mac_rx[p]),
        .link_up_core   (mac_link[p]),
        .rx_domain_ready(mac_rx_domain_ready[p]),
        .rx_enable      (rx_ready[p]),
        .tx_domain_ready(mac_tx_domain_ready[p]),
        .stats          (mac_stats[p]),
        .stats_clear    (stats_clear[p]),
        .gmii_tx_clk    (gmii_tx_clk),
        .gmii_tx_rst_n  (tx_rst_n),
        .tx_count       (tx_count),
        .gmii_txd       (gmii_txd[p]),
        .gmii_tx_en     (gmii_tx_en[p]),
        .gmii_tx_er     (gmii_tx_er[p]),
        .gmii_rx_clk    (gmii_rx_clk[p]),
        .gmii_rx_rst_n  (rx_rst_n[p]),
        .rx_count       (rx_count[p]),
        .gmii_rxd       (gmii_rxd[p]),
        .gmii_rx_dv     (gmii_rx_dv[p]),
        .gmii_rx_er     (gmii_rx_er[p]),
        .link_up        (link_up[p])
    );
  end

  // domain readiness as software sees it, which also lets a port's receiver start frames
  logic tx_ready;

  assign tx_ready = tx_map.valid && &mac_tx_domain_ready;

  for (genvar p = 0; p < PORTS; p++) begin : g_rx_ready
    assign rx_ready[p] = rx_map[p].valid && mac_rx_domain_ready[p];
  end

  // rings
  bdc_ring_ctrl_t                          ring_ctrl        [           RINGS];
  bdc_ring_status_t                        ring_status      [           RINGS];
  logic             [           RINGS-1:0] table_req_valid;
  logic             [           RINGS-1:0] table_req_ready;
  bdc_table_req_t                          table_req        [           RINGS];
  logic             [           RINGS-1:0] table_rsp_valid;
  bdc_table_rsp_t                          table_rsp        [           RINGS];
  logic             [REG_ERROR_INPUTS-1:0] error_valid;
  bdc_error_t                              error_record     [REG_ERROR_INPUTS];
  logic             [           RINGS-1:0] output_commit;
  logic             [ REG_UNIT_ERRORS-1:0] unit_error_valid;
  bdc_error_t                              unit_error       [ REG_UNIT_ERRORS];
  logic             [      IRQ_CAUSES-1:0] unit_cause;

  // register group port of the units, read by those connected
  /* verilator lint_off UNUSEDSIGNAL */
  logic [REG_EXT_GROUPS-1:0] reg_ext_valid;
  logic                      reg_ext_write;
  logic [REG_EXT_WORD_W-1:0] reg_ext_word;
  logic [              31:0] reg_ext_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [REG_EXT_GROUPS-1:0] reg_ext_done;
  logic [              31:0] reg_ext_rdata       [REG_EXT_GROUPS];
  logic [REG_EXT_GROUPS-1:0] reg_ext_error;

  for (genvar g = 0; g < REG_EXT_GROUPS; g++) begin : g_reg_ext_absent
    if (!REG_EXT_PRESENT[g]) begin : g_absent
      assign reg_ext_done[g]  = 1'b0;
      assign reg_ext_rdata[g] = '0;
      assign reg_ext_error[g] = 1'b0;
    end
  end

  assign error_valid[RINGS*REG_RING_ERRORS+:REG_UNIT_ERRORS] = unit_error_valid;
  for (genvar e = 0; e < REG_UNIT_ERRORS; e++) begin : g_unit_error
    assign error_record[RINGS*REG_RING_ERRORS+e] = unit_error[e];
  end

  // error inputs and causes of units not connected
  for (genvar r = 0; r < RINGS; r++) begin : g_unit_error_absent
    assign unit_error_valid[UnitErrorRed+r] = 1'b0;
    assign unit_error[UnitErrorRed+r] = '0;
  end
  assign unit_cause[IRQ_RING_CYCLE+:IRQ_RING_DC] = '0;
  assign unit_cause[IRQ_LINK+:3] = '0;

  // image port to the image memories
  logic             [      RINGS-1:0] image_ready;
  logic             [      RINGS-1:0] image_out_req_valid;
  logic             [      RINGS-1:0] image_out_req_ready;
  bdc_image_req_t                     image_out_req       [      RINGS];
  logic             [      RINGS-1:0] image_out_rsp_valid;
  bdc_image_rsp_t                     image_out_rsp       [      RINGS];
  logic             [      RINGS-1:0] image_out_busy;
  logic             [      RINGS-1:0] image_out_swap_due;
  logic             [      RINGS-1:0] image_in_req_valid;
  logic             [      RINGS-1:0] image_in_req_ready;
  bdc_image_req_t                     image_in_req        [      RINGS];
  logic             [      RINGS-1:0] image_in_req_status;
  logic             [      RINGS-1:0] image_in_rsp_valid;
  bdc_image_rsp_t                     image_in_rsp        [      RINGS];
  logic             [      RINGS-1:0] image_in_busy;
  logic             [      RINGS-1:0] image_in_swap_due;

  // distributed clocks of each ring
  bdc_dc_ctrl_t                       dc_ctrl             [      RINGS];
  bdc_dc_status_t                     dc_status           [      RINGS];
  logic             [      RINGS-1:0] dc_entry_valid;
  logic             [            7:0] dc_entry_index      [      RINGS];
  logic             [      RINGS-1:0] dc_entry_rsp_valid;
  logic             [          255:0] dc_entry_data       [      RINGS];
  logic             [      RINGS-1:0] servo_sample_valid;
  bdc_servo_sample_t                  servo_sample        [      RINGS];
  logic             [      RINGS-1:0] servo_hold;
  logic             [      RINGS-1:0] servo_cycle_end;
  bdc_servo_ctrl_t                    servo_settings;
  bdc_servo_status_t                  servo_status;
  logic             [           23:0] ring_tx_latency     [      PORTS];
  logic             [           23:0] ring_rx_latency     [      PORTS];

  // DMA at each ring's gate, its slot words and the returns of its frames
  logic               [RINGS-1:0] dma_offer_valid;
  logic               [RINGS-1:0] dma_offer_ready;
  bdc_dma_frame_t                 dma_offer           [RINGS];
  bdc_dma_tag_t                   dma_release         [RINGS];
  logic               [PORTS-1:0] dma_read_valid;
  logic               [PORTS-1:0] dma_read_ready;
  bdc_dma_slot_read_t             dma_read            [PORTS];
  logic               [PORTS-1:0] dma_data_valid;
  bdc_word_t                      dma_data            [PORTS];
  logic               [PORTS-1:0] dma_launch_valid;
  bdc_launch_report_t             dma_launch          [PORTS];
  logic               [RINGS-1:0] dma_return_valid;
  logic               [RINGS-1:0] dma_return_ready;
  bdc_word_t                      dma_return_word     [RINGS];
  logic               [TAG_W-1:0] dma_return_tag      [RINGS];
  bdc_dc_return_t                 dma_return_info     [RINGS];
  logic               [RINGS-1:0] dma_retire_valid;
  logic               [RINGS-1:0] dma_retire_ready;
  bdc_tag_retire_t                dma_retire          [RINGS];

  // redundancy settings and state of each ring, and the effective link
  bdc_red_ctrl_t                      red_ctrl            [      RINGS];
  bdc_red_status_t                    red_status          [      RINGS];
  logic             [      PORTS-1:0] ring_link;
  logic             [      PORTS-1:0] port_enable;

  for (genvar r = 0; r < RINGS; r++) begin : g_ring
    logic               [         COPIES-1:0] ring_tx_valid;
    bdc_mac_tx_t                              ring_tx           [         COPIES];
    logic               [         COPIES-1:0] ring_report_ready;
    bdc_mac_tx_report_t                       ring_report       [         COPIES];
    logic               [REG_RING_ERRORS-1:0] ring_error_valid;
    bdc_error_t                               ring_error        [REG_RING_ERRORS];
    bdc_mac_rx_t                              ring_rx           [         COPIES];
    bdc_time_map_t                            ring_rx_map       [         COPIES];
    logic               [               23:0] ring_tx_lat       [         COPIES];
    logic               [               23:0] ring_rx_lat       [         COPIES];
    bdc_dma_slot_read_t                       ring_dma_read     [         COPIES];
    bdc_word_t                                ring_dma_data     [         COPIES];
    bdc_launch_report_t                       ring_dma_launch   [         COPIES];
    // the ring's break events are read by its own redundancy manager
    /* verilator lint_off UNUSEDSIGNAL */
    logic               [     RingEvents-1:0] ring_event_valid;
    bdc_event_t                               ring_event        [     RingEvents];
    /* verilator lint_on UNUSEDSIGNAL */

    assign mac_tx_valid[2*r+1:2*r] = ring_tx_valid;
    assign mac_tx[2*r] = ring_tx[0];
    assign mac_tx[2*r+1] = ring_tx[1];
    assign mac_report_ready[2*r+1:2*r] = ring_report_ready;
    assign ring_report[0] = mac_report[2*r];
    assign ring_report[1] = mac_report[2*r+1];
    assign ring_rx[0] = mac_rx[2*r];
    assign ring_rx[1] = mac_rx[2*r+1];
    assign ring_rx_map[0] = rx_map[2*r];
    assign ring_rx_map[1] = rx_map[2*r+1];
    assign ring_tx_lat[0] = ring_tx_latency[2*r];
    assign ring_tx_lat[1] = ring_tx_latency[2*r+1];
    assign ring_rx_lat[0] = ring_rx_latency[2*r];
    assign ring_rx_lat[1] = ring_rx_latency[2*r+1];
    assign dma_read[2*r] = ring_dma_read[0];
    assign dma_read[2*r+1] = ring_dma_read[1];
    assign ring_dma_data[0] = dma_data[2*r];
    assign ring_dma_data[1] = dma_data[2*r+1];
    assign dma_launch[2*r] = ring_dma_launch[0];
    assign dma_launch[2*r+1] = ring_dma_launch[1];
    assign servo_cycle_end[r] = ring_status[r].input_swap;
    assign error_valid[REG_RING_ERRORS*r+:REG_RING_ERRORS] = ring_error_valid;

    for (genvar e = 0; e < REG_RING_ERRORS; e++) begin : g_error
      assign error_record[REG_RING_ERRORS*r+e] = ring_error[e];
    end

    bdc_ring #(
        .Cfg         (Cfg),
        .ctrl_t      (bdc_ring_ctrl_t),
        .status_t    (bdc_ring_status_t),
        .table_req_t (bdc_table_req_t),
        .table_rsp_t (bdc_table_rsp_t),
        .map_t       (bdc_time_map_t),
        .mac_tx_t    (bdc_mac_tx_t),
        .mac_report_t(bdc_mac_tx_report_t),
        .error_t     (bdc_error_t),
        .image_req_t (bdc_image_req_t),
        .image_rsp_t (bdc_image_rsp_t),
        .mac_rx_t    (bdc_mac_rx_t),
        .event_t     (bdc_event_t)
    ) u_ring (
        .clk                (clk),
        .rst_n              (core_rst_n),
        .ring               (1'(r)),
        .ctrl               (ring_ctrl[r]),
        .status             (ring_status[r]),
        .now_ns             (system_time.ns),
        .epoch              (epoch),
        .tx_map             (tx_map),
        .table_req_valid    (table_req_valid[r]),
        .table_req_ready    (table_req_ready[r]),
        .table_req          (table_req[r]),
        .table_rsp_valid    (table_rsp_valid[r]),
        .table_rsp          (table_rsp[r]),
        .mac_tx_valid       (ring_tx_valid),
        .mac_tx_ready       (mac_tx_ready[2*r+1:2*r]),
        .mac_tx             (ring_tx),
        .mac_report_valid   (mac_report_valid[2*r+1:2*r]),
        .mac_report_ready   (ring_report_ready),
        .mac_report         (ring_report),
        .mac_tx_domain_ready(mac_tx_domain_ready[2*r+1:2*r]),
        .mac_rx_valid       (mac_rx_valid[2*r+1:2*r]),
        .mac_rx_ready       (mac_rx_ready[2*r+1:2*r]),
        .mac_rx             (ring_rx),
        .rx_port_ready      (rx_ready[2*r+1:2*r]),
        .rx_port_enable     (port_enable[2*r+1:2*r]),
        .output_commit      (output_commit[r]),
        .image_ready        (image_ready[r]),
        .image_out_req_valid(image_out_req_valid[r]),
        .image_out_req_ready(image_out_req_ready[r]),
        .image_out_req      (image_out_req[r]),
        .image_out_rsp_valid(image_out_rsp_valid[r]),
        .image_out_rsp      (image_out_rsp[r]),
        .image_out_busy     (image_out_busy[r]),
        .image_out_swap_due (image_out_swap_due[r]),
        .image_in_req_valid (image_in_req_valid[r]),
        .image_in_req_ready (image_in_req_ready[r]),
        .image_in_req       (image_in_req[r]),
        .image_in_req_status(image_in_req_status[r]),
        .image_in_rsp_valid (image_in_rsp_valid[r]),
        .image_in_rsp       (image_in_rsp[r]),
        .image_in_busy      (image_in_busy[r]),
        .image_in_swap_due  (image_in_swap_due[r]),
        .error_valid        (ring_error_valid),
        .error_record       (ring_error),
        .event_valid        (ring_event_valid),
        .event_record       (ring_event),
        .red_ctrl           (red_ctrl[r]),
        .red_status         (red_status[r]),
        .port_link          (ring_link[2*r+1:2*r]),
        .rx_map             (ring_rx_map),
        .tx_latency         (ring_tx_lat),
        .rx_latency         (ring_rx_lat),
        .dc_ctrl            (dc_ctrl[r]),
        .dc_status          (dc_status[r]),
        .reference_ring     (servo_settings.ref_ring == 1'(r)),
        .dc_window_valid    (dc_entry_valid[r]),
        .dc_window_index    (dc_entry_index[r]),
        .dc_window_rsp_valid(dc_entry_rsp_valid[r]),
        .dc_window_data     (dc_entry_data[r]),
        .servo_sample_valid (servo_sample_valid[r]),
        .servo_sample       (servo_sample[r]),
        .servo_hold         (servo_hold[r]),
        .dc_error_valid     (unit_error_valid[UnitErrorDc+r]),
        .dc_error           (unit_error[UnitErrorDc+r]),
        .dma_offer_valid    (dma_offer_valid[r]),
        .dma_offer_ready    (dma_offer_ready[r]),
        .dma_offer          (dma_offer[r]),
        .dma_release        (dma_release[r]),
        .dma_read_valid     (dma_read_valid[2*r+1:2*r]),
        .dma_read_ready     (dma_read_ready[2*r+1:2*r]),
        .dma_read           (ring_dma_read),
        .dma_data_valid     (dma_data_valid[2*r+1:2*r]),
        .dma_data           (ring_dma_data),
        .dma_launch_valid   (dma_launch_valid[2*r+1:2*r]),
        .dma_launch         (ring_dma_launch),
        .dma_return_valid   (dma_return_valid[r]),
        .dma_return_ready   (dma_return_ready[r]),
        .dma_return_word    (dma_return_word[r]),
        .dma_return_tag     (dma_return_tag[r]),
        .dma_return_info    (dma_return_info[r]),
        .dma_retire_valid   (dma_retire_valid[r]),
        .dma_retire_ready   (dma_retire_ready[r]),
        .dma_retire         (dma_retire[r])
    );
  end

  // registers
  // the end of the clear after reset has no consumer at this level
  /* verilator lint_off UNUSEDSIGNAL */
  logic             init_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PORTS-1:0] link;
  logic [     23:0] tx_latency[PORTS];
  logic [     23:0] rx_latency[PORTS];

  bdc_regs #(
      .Cfg          (Cfg),
      .ring_ctrl_t  (bdc_ring_ctrl_t),
      .ring_status_t(bdc_ring_status_t),
      .stats_t      (bdc_mac_stats_t),
      .table_req_t  (bdc_table_req_t),
      .table_rsp_t  (bdc_table_rsp_t),
      .time_ctrl_t  (bdc_time_ctrl_t),
      .error_t      (bdc_error_t),
      .ERROR_INPUTS (REG_ERROR_INPUTS),
      .EXT_PRESENT  (REG_EXT_PRESENT)
  ) u_regs (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awprot  (s_axil_awprot),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arprot  (s_axil_arprot),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .init_done      (init_done),
      .system_time    (system_time),
      .epoch          (epoch),
      .time_ctrl      (regs_time_ctrl),
      .servo_enable   (servo_settings.enable),
      .time_rate      (rate),
      .link_up        (mac_link),
      .rx_ready       (rx_ready),
      .tx_ready       (tx_ready),
      .port_enable    (port_enable),
      .link           (link),
      .tx_latency     (tx_latency),
      .rx_latency     (rx_latency),
      .stats          (mac_stats),
      .stats_clear    (stats_clear),
      .ring_ctrl      (ring_ctrl),
      .ring_status    (ring_status),
      .output_commit  (output_commit),
      .table_req_valid(table_req_valid),
      .table_req_ready(table_req_ready),
      .table_req      (table_req),
      .table_rsp_valid(table_rsp_valid),
      .table_rsp      (table_rsp),
      .error_valid    (error_valid),
      .error_record   (error_record),
      .ext_access_valid(reg_ext_valid),
      .ext_access_write(reg_ext_write),
      .ext_access_word (reg_ext_word),
      .ext_access_wdata(reg_ext_wdata),
      .ext_done        (reg_ext_done),
      .ext_rdata       (reg_ext_rdata),
      .ext_error       (reg_ext_error),
      .unit_cause      (unit_cause),
      .irq            (irq)
  );

  // image port onto both rings' images
  bdc_image_port #(
      .Cfg  (Cfg),
      .req_t(bdc_image_req_t),
      .rsp_t(bdc_image_rsp_t)
  ) u_image_port (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .s_axi_awid        (s_axi_awid),
      .s_axi_awaddr      (s_axi_awaddr),
      .s_axi_awlen       (s_axi_awlen),
      .s_axi_awsize      (s_axi_awsize),
      .s_axi_awburst     (s_axi_awburst),
      .s_axi_awlock      (s_axi_awlock),
      .s_axi_awcache     (s_axi_awcache),
      .s_axi_awprot      (s_axi_awprot),
      .s_axi_awvalid     (s_axi_awvalid),
      .s_axi_awready     (s_axi_awready),
      .s_axi_wdata       (s_axi_wdata),
      .s_axi_wstrb       (s_axi_wstrb),
      .s_axi_wlast       (s_axi_wlast),
      .s_axi_wvalid      (s_axi_wvalid),
      .s_axi_wready      (s_axi_wready),
      .s_axi_bid         (s_axi_bid),
      .s_axi_bresp       (s_axi_bresp),
      .s_axi_bvalid      (s_axi_bvalid),
      .s_axi_bready      (s_axi_bready),
      .s_axi_arid        (s_axi_arid),
      .s_axi_araddr      (s_axi_araddr),
      .s_axi_arlen       (s_axi_arlen),
      .s_axi_arsize      (s_axi_arsize),
      .s_axi_arburst     (s_axi_arburst),
      .s_axi_arlock      (s_axi_arlock),
      .s_axi_arcache     (s_axi_arcache),
      .s_axi_arprot      (s_axi_arprot),
      .s_axi_arvalid     (s_axi_arvalid),
      .s_axi_arready     (s_axi_arready),
      .s_axi_rid         (s_axi_rid),
      .s_axi_rdata       (s_axi_rdata),
      .s_axi_rresp       (s_axi_rresp),
      .s_axi_rlast       (s_axi_rlast),
      .s_axi_rvalid      (s_axi_rvalid),
      .s_axi_rready      (s_axi_rready),
      .image_ready       (image_ready),
      .out_req_valid     (image_out_req_valid),
      .out_req_ready     (image_out_req_ready),
      .out_req           (image_out_req),
      .out_rsp_valid     (image_out_rsp_valid),
      .out_rsp           (image_out_rsp),
      .out_busy          (image_out_busy),
      .out_swap_due      (image_out_swap_due),
      .out_commit_pending({ring_status[1].commit_pending, ring_status[0].commit_pending}),
      .in_req_valid      (image_in_req_valid),
      .in_req_ready      (image_in_req_ready),
      .in_req            (image_in_req),
      .in_req_status     (image_in_req_status),
      .in_rsp_valid      (image_in_rsp_valid),
      .in_rsp            (image_in_rsp),
      .in_busy           (image_in_busy),
      .in_swap_due       (image_in_swap_due)
  );

  // acyclic DMA and its register group
  bdc_dma_ctrl_t              dma_ctrl;
  bdc_dma_status_t            dma_status;
  logic          [RINGS-1:0]  dma_ring_running;
  logic          [     31:0]  dma_ring_gap     [RINGS];

  for (genvar r = 0; r < RINGS; r++) begin : g_dma_ring
    assign dma_ring_running[r] = ring_status[r].running;
    assign dma_ring_gap[r] = ring_status[r].table_gap;
  end

  bdc_regs_dma #(
      .ctrl_t  (bdc_dma_ctrl_t),
      .status_t(bdc_dma_status_t)
  ) u_regs_dma (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .access_valid(reg_ext_valid[REG_EXT_DMA]),
      .access_write(reg_ext_write),
      .access_word (reg_ext_word),
      .access_wdata(reg_ext_wdata),
      .done        (reg_ext_done[REG_EXT_DMA]),
      .rdata       (reg_ext_rdata[REG_EXT_DMA]),
      .error       (reg_ext_error[REG_EXT_DMA]),
      .ctrl        (dma_ctrl),
      .status      (dma_status)
  );

  assign unit_cause[IRQ_DMA_DONE] = dma_status.done_event;
  assign unit_cause[IRQ_DMA_ERROR] = dma_status.error_event;
  assign unit_cause[IRQ_DMA_HALTED] = dma_status.halted_event;

  bdc_dma #(
      .Cfg(Cfg)
  ) u_dma (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .now_ns       (system_time.ns),
      .epoch        (epoch),
      .ctrl         (dma_ctrl),
      .status       (dma_status),
      .ring_ctrl    (ring_ctrl),
      .ring_running (dma_ring_running),
      .ring_gap_ns  (dma_ring_gap),
      .tx_map       (tx_map),
      .rx_map       (rx_map),
      .tx_latency   (tx_latency),
      .rx_latency   (rx_latency),
      .launch_valid (dma_launch_valid),
      .launch       (dma_launch),
      .frame_valid  (dma_offer_valid),
      .frame_ready  (dma_offer_ready),
      .frame        (dma_offer),
      .release_tag  (dma_release),
      .read_valid   (dma_read_valid),
      .read_ready   (dma_read_ready),
      .read         (dma_read),
      .data_valid   (dma_data_valid),
      .data         (dma_data),
      .return_valid (dma_return_valid),
      .return_ready (dma_return_ready),
      .return_word  (dma_return_word),
      .return_tag   (dma_return_tag),
      .return_info  (dma_return_info),
      .retire_valid (dma_retire_valid),
      .retire_ready (dma_retire_ready),
      .retire       (dma_retire),
      .error_valid  (unit_error_valid[UnitErrorDma]),
      .error_record (unit_error[UnitErrorDma]),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  // servo and the DC engine registers

  assign ring_tx_latency = tx_latency;
  assign ring_rx_latency = rx_latency;

  bdc_regs_servo #(
      .settings_t(bdc_servo_ctrl_t),
      .status_t  (bdc_servo_status_t)
  ) u_regs_servo (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .access_valid(reg_ext_valid[REG_EXT_SERVO]),
      .access_write(reg_ext_write),
      .access_word (reg_ext_word),
      .access_wdata(reg_ext_wdata),
      .done        (reg_ext_done[REG_EXT_SERVO]),
      .rdata       (reg_ext_rdata[REG_EXT_SERVO]),
      .error       (reg_ext_error[REG_EXT_SERVO]),
      .settings    (servo_settings),
      .status      (servo_status)
  );

  bdc_servo #(
      .sample_t  (bdc_servo_sample_t),
      .settings_t(bdc_servo_ctrl_t),
      .status_t  (bdc_servo_status_t),
      .ctrl_t    (bdc_time_ctrl_t)
  ) u_servo (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .settings    (servo_settings),
      .sample_valid(servo_sample_valid),
      .sample      (servo_sample),
      .cycle_end   (servo_cycle_end),
      .hold        (servo_hold),
      .epoch       (epoch),
      .time_ctrl   (servo_time_ctrl),
      .status      (servo_status)
  );

  // A software load or step wins over a servo step on the same tick, and the
  // servo's rate replaces the register's while the servo is enabled.
  always_comb begin
    time_ctrl = regs_time_ctrl;
    if (servo_settings.enable) begin
      time_ctrl.rate_valid = servo_time_ctrl.rate_valid;
      time_ctrl.rate = servo_time_ctrl.rate;
    end
    if (servo_time_ctrl.step && !regs_time_ctrl.step && !regs_time_ctrl.load) begin
      time_ctrl.step = 1'b1;
      time_ctrl.step_ns = servo_time_ctrl.step_ns;
    end
  end

  assign unit_cause[IRQ_SERVO_STEP] = servo_status.step_event;
  assign unit_cause[IRQ_SERVO_HOLD] = servo_status.hold_event;

  for (genvar r = 0; r < RINGS; r++) begin : g_regs_dc
    bdc_regs_dc #(
        .settings_t(bdc_dc_ctrl_t),
        .status_t  (bdc_dc_status_t)
    ) u_regs_dc (
        .clk            (clk),
        .rst_n          (core_rst_n),
        .engine_valid   (reg_ext_valid[REG_EXT_DC+r]),
        .window_valid   (reg_ext_valid[REG_EXT_DC_NODE+r]),
        .access_word    (reg_ext_word),
        .access_write   (reg_ext_write),
        .access_wdata   (reg_ext_wdata),
        .engine_done    (reg_ext_done[REG_EXT_DC+r]),
        .engine_rdata   (reg_ext_rdata[REG_EXT_DC+r]),
        .engine_error   (reg_ext_error[REG_EXT_DC+r]),
        .window_done    (reg_ext_done[REG_EXT_DC_NODE+r]),
        .window_rdata   (reg_ext_rdata[REG_EXT_DC_NODE+r]),
        .window_error   (reg_ext_error[REG_EXT_DC_NODE+r]),
        .running        (ring_status[r].running),
        .node_count     (ring_ctrl[r].node_count),
        .settings       (dc_ctrl[r]),
        .status         (dc_status[r]),
        .entry_valid    (dc_entry_valid[r]),
        .entry_index    (dc_entry_index[r]),
        .entry_rsp_valid(dc_entry_rsp_valid[r]),
        .entry_data     (dc_entry_data[r])
    );

    assign unit_cause[IRQ_RING_DC+r] = dc_status[r].done_event;
  end

  // sync outputs and latch inputs
  bdc_sync_io_ctrl_t   sync_ctrl;
  bdc_sync_io_status_t sync_status;
  logic [RINGS-1:0]    ring_running;
  logic [RINGS-1:0]    ring_grid_valid;
  logic [ NS_W-1:0]    ring_grid_ns        [RINGS];
  logic [     15:0]    ring_grid_position  [RINGS];

  for (genvar r = 0; r < RINGS; r++) begin : g_ring_running
    assign ring_running[r] = ring_status[r].running;
    assign ring_grid_valid[r] = ring_status[r].grid_valid;
    assign ring_grid_ns[r] = ring_status[r].grid_ns;
    assign ring_grid_position[r] = ring_status[r].grid_position;
  end

  bdc_regs_sync #(
      .ctrl_t  (bdc_sync_io_ctrl_t),
      .status_t(bdc_sync_io_status_t)
  ) u_regs_sync (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .access_valid(reg_ext_valid[REG_EXT_SYNC]),
      .access_write(reg_ext_write),
      .access_word (reg_ext_word),
      .access_wdata(reg_ext_wdata),
      .done        (reg_ext_done[REG_EXT_SYNC]),
      .rdata       (reg_ext_rdata[REG_EXT_SYNC]),
      .error       (reg_ext_error[REG_EXT_SYNC]),
      .ctrl        (sync_ctrl),
      .status      (sync_status)
  );

  bdc_sync_io #(
      .ctrl_t     (bdc_sync_io_ctrl_t),
      .status_t   (bdc_sync_io_status_t),
      .ring_ctrl_t(bdc_ring_ctrl_t)
  ) u_sync_io (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .ctrl         (sync_ctrl),
      .status       (sync_status),
      .ring_ctrl    (ring_ctrl),
      .ring_running (ring_running),
      .grid_valid   (ring_grid_valid),
      .grid_ns      (ring_grid_ns),
      .grid_position(ring_grid_position),
      .system_time  (system_time),
      .epoch        (epoch),
      .sync_out     (sync_out),
      .latch_in     (latch_in)
  );

  assign unit_cause[IRQ_LATCH] = sync_status.latch_event;

  // redundancy register groups
  assign ring_link = link;

  for (genvar r = 0; r < RINGS; r++) begin : g_regs_red
    bdc_regs_red #(
        .ctrl_t  (bdc_red_ctrl_t),
        .status_t(bdc_red_status_t)
    ) u_regs_red (
        .clk         (clk),
        .rst_n       (core_rst_n),
        .access_valid(reg_ext_valid[REG_EXT_RED+r]),
        .access_write(reg_ext_write),
        .access_word (reg_ext_word),
        .access_wdata(reg_ext_wdata),
        .done        (reg_ext_done[REG_EXT_RED+r]),
        .rdata       (reg_ext_rdata[REG_EXT_RED+r]),
        .error       (reg_ext_error[REG_EXT_RED+r]),
        .ctrl        (red_ctrl[r]),
        .status      (red_status[r])
    );
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) !core_rst_n |-> !m_axi_awvalid && !m_axi_wvalid &&
                   !m_axi_arvalid && !m_axi_bready && !m_axi_rready)
  else $error("bdc_top: DMA manager active in core reset");

  assert property (@(posedge clk) disable iff (!core_rst_n) !$isunknown(
      {irq, s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid}
  ))
  else $error("bdc_top: unknown register port control");

  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready &&
                   !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid && !irq)
  else $error("bdc_top: register port active in core reset");

  assert property (@(posedge clk) disable iff (!core_rst_n) !$isunknown(
      {s_axi_awready, s_axi_wready, s_axi_arready, s_axi_bvalid, s_axi_rvalid}
  ))
  else $error("bdc_top: unknown image port control");

  assert property (@(posedge clk) !rst_n |-> !s_axi_awready && !s_axi_wready &&
                   !s_axi_arready && !s_axi_bvalid && !s_axi_rvalid)
  else $error("bdc_top: image port active in core reset");
`endif

endmodule
