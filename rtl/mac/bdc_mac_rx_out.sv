module bdc_mac_rx_out #(
    parameter type rx_t = bdc_pkg::bdc_mac_rx_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic rx_domain_up,
    input  logic fifo_valid,
    output logic fifo_ready,
    input  rx_t  fifo_word,
    output logic rx_valid,
    input  logic rx_ready,
    output rx_t  rx_word
);

  logic valid_q;
  rx_t  word_q;
  logic open_q;
  logic in_frame;
  logic domain_down_q;
  logic load;
  logic cut;
  rx_t  cut_word;

  assign in_frame = valid_q ? !word_q.word.eof : open_q;

  // a receive reset flushes the fifo, so the open frame is closed here
  assign cut = in_frame && (!rx_domain_up || domain_down_q);
  assign load = !valid_q || rx_ready;

  // nothing is taken while the receive side is down, so the words of a cut
  // frame never follow its cut
  assign fifo_ready = load && !cut && rx_domain_up;

  always_comb begin
    cut_word = '0;
    cut_word.word.bytes = 3'd1;
    cut_word.word.eof = 1'b1;
    cut_word.status.truncated = 1'b1;
    cut_word.sfd_count = word_q.sfd_count;
  end

  // a stalled output keeps the cut due until it can be made
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      domain_down_q <= 1'b0;
    end else if (!rx_domain_up) begin
      domain_down_q <= 1'b1;
    end else if (load) begin
      domain_down_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else if (valid_q && rx_ready) begin
      open_q <= !word_q.word.eof;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      word_q  <= '0;
    end else if (load) begin
      if (cut) begin
        valid_q <= 1'b1;
        word_q  <= cut_word;
      end else begin
        valid_q <= fifo_valid && rx_domain_up;
        if (fifo_valid && rx_domain_up) begin
          word_q <= fifo_word;
        end
      end
    end
  end

  assign rx_valid = valid_q;
  assign rx_word  = word_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({rx_valid, fifo_ready}))
  else $error("bdc_mac_rx_out: unknown handshake");

  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && !rx_ready |=> rx_valid && $stable(
      rx_word
  ))
  else $error("bdc_mac_rx_out: word changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) fifo_valid && fifo_ready |-> fifo_word.word.sof == !in_frame)
  else $error("bdc_mac_rx_out: frame order broken");
`endif

endmodule
