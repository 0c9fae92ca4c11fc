module bdc_mac_stats #(
    parameter type stats_t = bdc_pkg::bdc_mac_stats_t
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         clear,
    input  logic                                         rx_fire,
    input  logic                                         rx_eof,
    input  logic                    [               2:0] rx_bytes,
    input  bdc_pkg::bdc_rx_status_t                      rx_status,
    input  logic                                         report_valid,
    input  logic                                         report_launched,
    input  logic                                         report_late,
    input  logic                                         report_aborted,
    input  logic                    [bdc_pkg::LEN_W-1:0] report_bytes,
    output stats_t                                       stats
);

  localparam int unsigned LenWidth = bdc_pkg::LEN_W;
  localparam logic [31:0] FcsBytes = bdc_pkg::FCS_BYTES;

  logic                    [LenWidth-1:0] frame_bytes_q;
  logic                    [LenWidth-1:0] frame_bytes_next;
  logic                                   rx_done_q;
  bdc_pkg::bdc_rx_status_t                rx_status_q;
  logic                    [LenWidth-1:0] rx_bytes_q;
  logic                                   report_q;
  logic                                   launched_q;
  logic                                   late_q;
  logic                                   aborted_q;
  logic                    [LenWidth-1:0] tx_bytes_q;
  logic                                   rx_good;
  logic                                   count_overflow;
  logic                                   count_rx_error;
  logic                                   count_oversize;
  logic                                   count_runt;
  logic                                   count_fcs_error;
  stats_t                                 stats_q;
  stats_t                                 base;

  assign frame_bytes_next = frame_bytes_q + LenWidth'(rx_bytes);

  // events are registered before the counters so each stage holds one add
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_bytes_q <= '0;
      rx_done_q <= 1'b0;
      rx_status_q <= '0;
      rx_bytes_q <= '0;
      report_q <= 1'b0;
      launched_q <= 1'b0;
      late_q <= 1'b0;
      aborted_q <= 1'b0;
      tx_bytes_q <= '0;
    end else begin
      rx_done_q <= rx_fire && rx_eof;
      if (rx_fire) begin
        frame_bytes_q <= rx_eof ? '0 : frame_bytes_next;
        rx_status_q <= rx_status;
        rx_bytes_q <= frame_bytes_next;
      end
      report_q <= report_valid;
      launched_q <= report_launched;
      late_q <= report_late;
      aborted_q <= report_aborted;
      tx_bytes_q <= report_bytes;
    end
  end

  assign rx_good = rx_done_q && rx_status_q == '0;

  // a frame counts under its first failing check only, and a truncated one under none
  always_comb begin
    count_overflow = 1'b0;
    count_rx_error = 1'b0;
    count_oversize = 1'b0;
    count_runt = 1'b0;
    count_fcs_error = 1'b0;
    if (rx_status_q.overflow) begin
      count_overflow = 1'b1;
    end else if (rx_status_q.rx_error) begin
      count_rx_error = 1'b1;
    end else if (!rx_status_q.truncated) begin
      if (rx_status_q.oversize) begin
        count_oversize = 1'b1;
      end else if (rx_status_q.runt) begin
        count_runt = 1'b1;
      end else if (rx_status_q.fcs_error) begin
        count_fcs_error = 1'b1;
      end
    end
  end

  // a clear keeps an increment that lands in the same cycle
  assign base = clear ? '0 : stats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_q <= '0;
    end else begin
      stats_q.frames_out <= base.frames_out + 32'(report_q && (launched_q || aborted_q));
      stats_q.bytes_out <= base.bytes_out +
          (report_q && launched_q ? 32'(tx_bytes_q) + FcsBytes : 32'd0);
      stats_q.frames_in <= base.frames_in + 32'(rx_done_q);
      stats_q.bytes_in <= base.bytes_in + (rx_good ? 32'(rx_bytes_q) + FcsBytes : 32'd0);
      stats_q.fcs_errors <= base.fcs_errors + 32'(rx_done_q && count_fcs_error);
      stats_q.runts <= base.runts + 32'(rx_done_q && count_runt);
      stats_q.oversize <= base.oversize + 32'(rx_done_q && count_oversize);
      stats_q.rx_errors <= base.rx_errors + 32'(rx_done_q && count_rx_error);
      stats_q.aborted <= base.aborted + 32'(report_q && aborted_q);
      stats_q.overflows <= base.overflows + 32'(rx_done_q && count_overflow);
      stats_q.late <= base.late + 32'(report_q && late_q);
    end
  end

  assign stats = stats_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({clear, rx_fire, report_valid}))
  else $error("bdc_mac_stats: unknown event");

  assert property (@(posedge clk) disable iff (!rst_n) report_valid |-> $onehot(
      {report_launched, report_late, report_aborted}
  ))
  else $error("bdc_mac_stats: report with no single outcome");
`endif

endmodule
