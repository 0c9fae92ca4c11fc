module bdc_mac #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type tx_t = bdc_pkg::bdc_mac_tx_t,
    parameter type report_t = bdc_pkg::bdc_mac_tx_report_t,
    parameter type rx_t = bdc_pkg::bdc_mac_rx_t,
    parameter type stats_t = bdc_pkg::bdc_mac_stats_t
) (
    // core domain
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           tx_valid,
    output logic                           tx_ready,
    input  tx_t                            tx_word,
    output logic                           report_valid,
    output report_t                        report,
    output logic                           rx_valid,
    input  logic                           rx_ready,
    output rx_t                            rx_word,
    output logic                           link_up_core,
    output logic                           rx_domain_ready,
    input  logic                           rx_enable,
    output logic                           tx_domain_ready,
    output stats_t                         stats,
    input  logic                           stats_clear,
    // transmit domain
    input  logic                           gmii_tx_clk,
    input  logic                           gmii_tx_rst_n,
    input  logic    [bdc_pkg::COUNT_W-1:0] tx_count,
    output logic    [                 7:0] gmii_txd,
    output logic                           gmii_tx_en,
    output logic                           gmii_tx_er,
    // receive domain
    input  logic                           gmii_rx_clk,
    input  logic                           gmii_rx_rst_n,
    input  logic    [bdc_pkg::COUNT_W-1:0] rx_count,
    input  logic    [                 7:0] gmii_rxd,
    input  logic                           gmii_rx_dv,
    input  logic                           gmii_rx_er,
    input  logic                           link_up
);

  localparam int unsigned FifoDepth = Cfg.mac_fifo_depth;
  localparam int unsigned FifoCountWidth = $clog2(FifoDepth) + 1;
  localparam int unsigned ReportDepth = 4;

  typedef struct packed {
    report_t                   report;
    logic [bdc_pkg::LEN_W-1:0] bytes;
  } report_entry_t;

  logic                               rx_side_rst_n;
  logic                               tx_domain_up;
  logic                               rx_domain_up;
  logic                               link_core;
  logic                               tx_fifo_valid;
  logic                               tx_fifo_ready;
  logic                               tx_head_valid;
  logic                               tx_head_ready;
  tx_t                                tx_head;
  logic                               report_push_valid;
  logic                               report_push_ready;
  report_t                            report_push;
  logic          [bdc_pkg::LEN_W-1:0] report_push_bytes;
  report_entry_t                      report_push_entry;
  logic                               report_pop_valid;
  report_entry_t                      report_pop_entry;
  logic                               report_valid_q;
  report_t                            report_q;
  logic          [bdc_pkg::LEN_W-1:0] report_bytes_q;
  logic                               rx_push_valid;
  logic                               rx_push_ready;
  rx_t                                rx_push;
  logic          [FifoCountWidth-1:0] rx_push_count;
  logic                               rx_pop_valid;
  logic                               rx_pop_ready;
  rx_t                                rx_pop;

  // resets seen across the domains
  //
  // Each side learns of a reset in another domain through a handshake on its
  // own clock, which catches a reset of any length. No register is cleared by
  // the reset of another domain.
  logic                               core_down_at_tx;
  logic                               core_down_at_rx;
  logic                               tx_down_at_core;
  logic                               rx_down_at_core;

  // only the destination view of these bridges is needed
  /* verilator lint_off PINCONNECTEMPTY */
  bdc_reset_bridge #(
      .STAGES(2)
  ) u_tx_core_bridge (
      .src_clk  (clk),
      .src_rst_n(rst_n),
      .src_hold (),
      .dst_clk  (gmii_tx_clk),
      .dst_rst_n(gmii_tx_rst_n),
      .dst_down (core_down_at_tx)
  );

  bdc_reset_bridge #(
      .STAGES(2)
  ) u_rx_core_bridge (
      .src_clk  (clk),
      .src_rst_n(rst_n),
      .src_hold (),
      .dst_clk  (gmii_rx_clk),
      .dst_rst_n(gmii_rx_rst_n),
      .dst_down (core_down_at_rx)
  );

  bdc_reset_bridge #(
      .STAGES(2)
  ) u_tx_domain_bridge (
      .src_clk  (gmii_tx_clk),
      .src_rst_n(gmii_tx_rst_n),
      .src_hold (),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_down (tx_down_at_core)
  );

  bdc_reset_bridge #(
      .STAGES(2)
  ) u_rx_domain_bridge (
      .src_clk  (gmii_rx_clk),
      .src_rst_n(rx_side_rst_n),
      .src_hold (),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_down (rx_down_at_core)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The receiver is held while the core is down, and after any reset until
  // the receive fifo takes words again, so it never pushes into a flush. The
  // core sees the receive side down for as long as the receiver is held.
  logic rx_run_q;

  always_ff @(posedge gmii_rx_clk or negedge gmii_rx_rst_n) begin
    if (!gmii_rx_rst_n) begin
      rx_run_q <= 1'b0;
    end else begin
      rx_run_q <= !core_down_at_rx && (rx_run_q || rx_push_ready);
    end
  end

  assign rx_side_rst_n = rx_run_q;

  // Every core reset holds the receiver, so after one the receive side
  // counts as up only once the core has seen it down and up again.
  logic rx_seen_down_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_seen_down_q <= 1'b0;
    end else if (rx_down_at_core) begin
      rx_seen_down_q <= 1'b1;
    end
  end

  assign tx_domain_up = !tx_down_at_core;
  assign rx_domain_up = rx_seen_down_q && !rx_down_at_core;

  bdc_sync_bit #(
      .STAGES(2)
  ) u_link_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(link_up),
      .sync_out(link_core)
  );

  // a receive reset is not a link event, so the link is reported as the phy gives it
  assign link_up_core = link_core;
  assign rx_domain_ready = rx_domain_up;
  assign tx_domain_ready = tx_domain_up;

  // the fill levels of these fifos are not needed
  /* verilator lint_off PINCONNECTEMPTY */

  // transmit path
  assign tx_fifo_valid = tx_valid && tx_domain_up;
  assign tx_ready = tx_fifo_ready && tx_domain_up;

  bdc_async_fifo #(
      .data_t(tx_t),
      .DEPTH (FifoDepth)
  ) u_tx_fifo (
      .wr_clk   (clk),
      .wr_rst_n (rst_n),
      .in_valid (tx_fifo_valid),
      .in_ready (tx_fifo_ready),
      .in_data  (tx_word),
      .wr_count (),
      .rd_clk   (gmii_tx_clk),
      .rd_rst_n (gmii_tx_rst_n),
      .out_valid(tx_head_valid),
      .out_ready(tx_head_ready),
      .out_data (tx_head),
      .rd_count ()
  );

  bdc_mac_tx #(
      .tx_t    (tx_t),
      .report_t(report_t)
  ) u_tx (
      .clk         (gmii_tx_clk),
      .rst_n       (gmii_tx_rst_n),
      .core_down   (core_down_at_tx),
      .tx_count    (tx_count),
      .head_valid  (tx_head_valid),
      .head_ready  (tx_head_ready),
      .head        (tx_head),
      .report_valid(report_push_valid),
      .report_ready(report_push_ready),
      .report      (report_push),
      .report_bytes(report_push_bytes),
      .gmii_txd    (gmii_txd),
      .gmii_tx_en  (gmii_tx_en),
      .gmii_tx_er  (gmii_tx_er)
  );

  assign report_push_entry = '{report: report_push, bytes: report_push_bytes};

  bdc_async_fifo #(
      .data_t(report_entry_t),
      .DEPTH (ReportDepth)
  ) u_report_fifo (
      .wr_clk   (gmii_tx_clk),
      .wr_rst_n (gmii_tx_rst_n),
      .in_valid (report_push_valid),
      .in_ready (report_push_ready),
      .in_data  (report_push_entry),
      .wr_count (),
      .rd_clk   (clk),
      .rd_rst_n (rst_n),
      .out_valid(report_pop_valid),
      .out_ready(1'b1),
      .out_data (report_pop_entry),
      .rd_count ()
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_valid_q <= 1'b0;
      report_q <= '0;
      report_bytes_q <= '0;
    end else begin
      report_valid_q <= report_pop_valid;
      if (report_pop_valid) begin
        report_q <= report_pop_entry.report;
        report_bytes_q <= report_pop_entry.bytes;
      end
    end
  end

  assign report_valid = report_valid_q;
  assign report = report_q;

  // receive path
  bdc_mac_rx #(
      .rx_t      (rx_t),
      .FIFO_DEPTH(FifoDepth)
  ) u_rx (
      .clk       (gmii_rx_clk),
      .rst_n     (rx_side_rst_n),
      .rx_count  (rx_count),
      .gmii_rxd  (gmii_rxd),
      .gmii_rx_dv(gmii_rx_dv),
      .gmii_rx_er(gmii_rx_er),
      .link_up   (link_up),
      .enable    (rx_enable),
      .push_valid(rx_push_valid),
      .push_ready(rx_push_ready),
      .push_count(rx_push_count),
      .push      (rx_push)
  );

  bdc_async_fifo #(
      .data_t(rx_t),
      .DEPTH (FifoDepth)
  ) u_rx_fifo (
      .wr_clk   (gmii_rx_clk),
      .wr_rst_n (gmii_rx_rst_n),
      .in_valid (rx_push_valid),
      .in_ready (rx_push_ready),
      .in_data  (rx_push),
      .wr_count (rx_push_count),
      .rd_clk   (clk),
      .rd_rst_n (rst_n),
      .out_valid(rx_pop_valid),
      .out_ready(rx_pop_ready),
      .out_data (rx_pop),
      .rd_count ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  bdc_mac_rx_out #(
      .rx_t(rx_t)
  ) u_rx_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .rx_domain_up(rx_domain_up),
      .fifo_valid  (rx_pop_valid),
      .fifo_ready  (rx_pop_ready),
      .fifo_word   (rx_pop),
      .rx_valid    (rx_valid),
      .rx_ready    (rx_ready),
      .rx_word     (rx_word)
  );

  // statistics
  bdc_mac_stats #(
      .stats_t(stats_t)
  ) u_stats (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (stats_clear),
      .rx_fire        (rx_valid && rx_ready),
      .rx_eof         (rx_word.word.eof),
      .rx_bytes       (rx_word.word.bytes),
      .rx_status      (rx_word.status),
      .report_valid   (report_valid_q),
      .report_launched(report_q.launched),
      .report_late    (report_q.late),
      .report_aborted (report_q.aborted),
      .report_bytes   (report_bytes_q),
      .stats          (stats)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {tx_ready, report_valid, rx_valid, link_up_core, rx_domain_ready, tx_domain_ready}
  ))
  else $error("bdc_mac: unknown core control output");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {tx_valid, rx_ready, rx_enable, stats_clear}
  ))
  else $error("bdc_mac: unknown core control input");

  assert property (@(posedge clk) disable iff (!rst_n) !tx_domain_up |-> !tx_ready)
  else $error("bdc_mac: transmit fifo ready while the transmit side is in reset");

  assert property (@(posedge clk) disable iff (!rst_n) report_valid |-> !$isunknown(report))
  else $error("bdc_mac: unknown report");

  assert property (@(posedge clk) disable iff (!rst_n) rx_valid |-> !$isunknown(rx_word))
  else $error("bdc_mac: unknown receive word");

  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && !rx_ready |=> rx_valid && $stable(
      rx_word
  ))
  else $error("bdc_mac: receive word changed while stalled");

  assert property (@(posedge gmii_rx_clk) disable iff (!rx_side_rst_n) rx_push_valid |-> rx_push_ready)
  else $error("bdc_mac: receive push while the fifo is not ready");

  assert property (@(posedge gmii_tx_clk) disable iff (!gmii_tx_rst_n || core_down_at_tx)
                   report_push_valid |-> report_push_ready)
  else $error("bdc_mac: report push while the fifo is not ready");
`endif

endmodule
