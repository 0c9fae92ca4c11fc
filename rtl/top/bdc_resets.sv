module bdc_resets (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      gmii_tx_clk,
    input  logic                      gmii_tx_rst_n,
    input  logic [bdc_pkg::PORTS-1:0] gmii_rx_clk,
    input  logic [bdc_pkg::PORTS-1:0] gmii_rx_rst_n,
    output logic                      core_rst_n,
    output logic                      tx_rst_n,
    output logic [bdc_pkg::PORTS-1:0] rx_rst_n
);

  bdc_reset_sync #(
      .STAGES(2)
  ) u_core_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .sync_rst_n(core_rst_n)
  );

  bdc_reset_sync #(
      .STAGES(2)
  ) u_tx_reset (
      .clk       (gmii_tx_clk),
      .rst_n     (gmii_tx_rst_n),
      .sync_rst_n(tx_rst_n)
  );

  for (genvar p = 0; p < bdc_pkg::PORTS; p++) begin : g_rx_reset
    bdc_reset_sync #(
        .STAGES(2)
    ) u_rx_reset (
        .clk       (gmii_rx_clk[p]),
        .rst_n     (gmii_rx_rst_n[p]),
        .sync_rst_n(rx_rst_n[p])
    );
  end

`ifndef SYNTHESIS
  // a reset input asserts its output at once, without a clock
  assert property (@(posedge clk) core_rst_n |-> rst_n)
  else $error("bdc_resets: core reset released while its input is asserted");

  assert property (@(posedge gmii_tx_clk) tx_rst_n |-> gmii_tx_rst_n)
  else $error("bdc_resets: transmit reset released while its input is asserted");

  for (genvar p = 0; p < bdc_pkg::PORTS; p++) begin : g_rx_check
    assert property (@(posedge gmii_rx_clk[p]) rx_rst_n[p] |-> gmii_rx_rst_n[p])
    else $error("bdc_resets: receive reset %0d released while its input is asserted", p);
  end
`endif

endmodule
