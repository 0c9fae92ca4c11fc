// plays the main device's MAC on the two ports of one ring
module bdc_models_main (
    input logic tx_clk,

    output logic [1:0][7:0] txd,
    output logic [1:0]      tx_en,
    output logic [1:0]      tx_er,
    input  logic [1:0]      rx_clk,
    input  logic [1:0][7:0] rxd,
    input  logic [1:0]      rx_dv,
    input  logic [1:0]      rx_er
);

  import bdc_pkg::*;
  import bdc_model_pkg::*;

  // The testbench reads only the bits, outputs and response fields that its
  // checks need.
  /* verilator lint_off UNUSEDSIGNAL */

  bdc_model_frame_box received [2];
  bdc_model_gmii_rx   decoder  [2];
  bit                 busy     [2];
  int                 idle     [2];

  initial begin
    for (int port = 0; port < 2; port++) begin
      received[port] = new();
      decoder[port] = new(port);
      idle[port] = IFG_BYTES;
    end
    txd = '0;
    tx_en = '0;
    tx_er = '0;
  end

  always @(posedge tx_clk) begin
    for (int port = 0; port < 2; port++) if (!tx_en[port]) idle[port]++;
  end

  // sends a frame, the first preamble byte on the first edge at or after
  // start_at and at least gap idle bytes after the last frame; sfd_at is the
  // edge that samples its sfd
  task automatic send(int port, bdc_model_frame frame, output real sfd_at, input real start_at = 0.0,
                      input int gap = IFG_BYTES);
    bytes_t stream;
    int er_index;
    while (busy[port]) @(posedge tx_clk);
    busy[port] = 1'b1;
    gmii_encode(frame, stream, er_index);
    do @(posedge tx_clk); while ($realtime < start_at || idle[port] < gap);
    foreach (stream[i]) begin
      if (i > 0) @(posedge tx_clk);
      txd[port] <= stream[i];
      tx_en[port] <= 1'b1;
      tx_er[port] <= i == er_index;
      if (i == PREAMBLE_BYTES - 1) sfd_at = $realtime + GMII_PERIOD;
    end
    @(posedge tx_clk);
    txd[port] <= '0;
    tx_en[port] <= 1'b0;
    tx_er[port] <= 1'b0;
    idle[port] = 0;
    busy[port] = 1'b0;
  endtask

  for (genvar port = 0; port < 2; port++) begin : g_receive
    always @(posedge rx_clk[port]) begin
      bdc_model_frame frame;
      frame = decoder[port].step(rx_dv[port], rx_er[port], rxd[port], $realtime);
      if (frame != null) received[port].put(frame);
    end
  end

  // waits up to timeout_ns for a frame on a port, null if none came
  task automatic receive(int port, real timeout_ns, output bdc_model_frame frame);
    real deadline;
    deadline = $realtime + timeout_ns;
    frame = null;
    while (received[port].size() == 0 && $realtime < deadline) @(posedge tx_clk);
    void'(received[port].try_get(frame));
  endtask

  function automatic void flush();
    bdc_model_frame frame;
    for (int port = 0; port < 2; port++) begin
      while (received[port].try_get(frame)) begin
      end
    end
  endfunction

endmodule
