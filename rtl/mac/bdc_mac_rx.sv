module bdc_mac_rx #(
    parameter type rx_t = bdc_pkg::bdc_mac_rx_t,
    parameter int unsigned FIFO_DEPTH = 32,
    localparam int unsigned FifoCountWidth = $clog2(FIFO_DEPTH) + 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [bdc_pkg::COUNT_W-1:0] rx_count,
    input  logic [                 7:0] gmii_rxd,
    input  logic                        gmii_rx_dv,
    input  logic                        gmii_rx_er,
    input  logic                        link_up,
    input  logic                        enable,
    output logic                        push_valid,
    input  logic                        push_ready,
    input  logic [  FifoCountWidth-1:0] push_count,
    output rx_t                         push
);

  localparam int unsigned CountWidth = bdc_pkg::COUNT_W;
  localparam int unsigned LengthWidth = 11;
  localparam logic [7:0] PreambleByte = 8'h55;
  localparam logic [7:0] SfdByte = 8'hD5;
  localparam logic [2:0] MaxPreamble = 3'd7;
  localparam logic [31:0] CrcResidue = 32'hDEBB_20E3;
  localparam logic [LengthWidth-1:0] FcsBytes = LengthWidth'(bdc_pkg::FCS_BYTES);
  localparam logic [LengthWidth-1:0] MinBytes = LengthWidth'(bdc_pkg::MIN_FRAME_BYTES + bdc_pkg::FCS_BYTES);
  localparam logic [LengthWidth-1:0] MaxBytes = LengthWidth'(bdc_pkg::MAX_FRAME_BYTES + bdc_pkg::FCS_BYTES);
  localparam logic [LengthWidth-1:0] OverBytes = MaxBytes + LengthWidth'(1);

  // data lags the pins as much as the link synchronizer, so a link lost with rx_dv cuts the frame
  localparam int unsigned InputStages = 2;
  localparam logic [CountWidth-1:0] InputLatency = InputStages;

  // a data word needs a free entry behind it for the end-of-frame word
  localparam logic [FifoCountWidth-1:0] DataLimit = FifoCountWidth'(FIFO_DEPTH - 1);
  localparam int unsigned MissedWidth = 8;

  typedef enum logic [1:0] {
    RX_IDLE,
    RX_PREAMBLE,
    RX_FRAME,
    RX_SKIP
  } rx_state_e;

  typedef struct packed {
    logic [7:0] data;
    logic       dv;
    logic       er;
  } gmii_sample_t;

  gmii_sample_t                              sample_q     [InputStages];
  gmii_sample_t                              sample;
  logic                                      link_q;
  logic                                      enable_q;
  rx_state_e                                 state_q;
  logic                    [            2:0] preamble_q;
  logic                    [ CountWidth-1:0] sfd_count_q;
  logic                    [           31:0] crc_q;
  logic                    [           31:0] crc_next;
  logic                    [LengthWidth-1:0] length_q;
  logic                    [           31:0] delay_q;
  logic                    [           31:0] word_q;
  logic                    [            2:0] word_bytes_q;
  logic                                      first_q;
  logic                                      overflow_q;
  logic                                      rx_error_q;
  logic                                      sfd_seen;
  logic                                      take_byte;
  logic                                      deliver;
  logic                                      word_full;
  logic                                      data_push;
  logic                                      data_space;
  logic                                      frame_end;
  logic                                      eof_push;
  logic                                      end_missed;
  logic                    [MissedWidth-1:0] missed_q;
  logic                                      missed_push;
  bdc_pkg::bdc_rx_status_t                   status;

  // input pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < InputStages; i++) begin
        sample_q[i] <= '0;
      end
    end else begin
      sample_q[0] <= '{data: gmii_rxd, dv: gmii_rx_dv, er: gmii_rx_er};
      for (int i = 1; i < InputStages; i++) begin
        sample_q[i] <= sample_q[i-1];
      end
    end
  end

  assign sample = sample_q[InputStages-1];

  bdc_sync_bit #(
      .STAGES(2)
  ) u_link_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(link_up),
      .sync_out(link_q)
  );

  // frames may start only while the core is ready for the port
  bdc_sync_bit #(
      .STAGES(2)
  ) u_enable_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(enable),
      .sync_out(enable_q)
  );

  bdc_mac_crc32 u_crc (
      .crc_in (crc_q),
      .data   (sample.data),
      .crc_out(crc_next)
  );

  // the preamble may be absent, so an sfd also starts a frame from idle
  assign sfd_seen = ((state_q == RX_IDLE && enable_q) || state_q == RX_PREAMBLE) && link_q &&
      sample.dv && !sample.er && sample.data == SfdByte;

  // frame byte stream, fcs held back four bytes
  assign take_byte = state_q == RX_FRAME && link_q && sample.dv;
  assign deliver = take_byte && length_q >= FcsBytes && length_q < MaxBytes;
  assign word_full = word_bytes_q == 3'd4;
  assign data_space = !overflow_q && missed_q == '0 && push_ready && push_count < DataLimit;
  assign data_push = deliver && word_full && data_space;
  assign frame_end = state_q == RX_FRAME && (!link_q || !sample.dv);
  assign eof_push = frame_end && push_ready && missed_q == '0;

  // frames that found the fifo full to their end
  //
  // Each leaves a one-word overflow frame for the core to count and log, in
  // frame order. A later frame waits behind them, so it overflows too.
  assign end_missed = frame_end && !eof_push;
  assign missed_push = missed_q != '0 && push_ready && !frame_end;

  always_comb begin
    status = '0;
    status.fcs_error = length_q < FcsBytes || crc_q != CrcResidue;
    status.runt = length_q < MinBytes;
    status.oversize = length_q > MaxBytes;
    status.rx_error = rx_error_q;
    status.truncated = !link_q;
    status.overflow = overflow_q;
  end

  always_comb begin
    push_valid = data_push || eof_push || missed_push;
    push = '0;
    push.word.data = word_q;
    push.word.bytes = word_full || !frame_end ? 3'd4 : (word_bytes_q == '0 ? 3'd1 : word_bytes_q);
    push.word.sof = first_q;
    push.word.eof = frame_end;
    push.sfd_count = sfd_count_q;
    if (frame_end) begin
      push.status = status;
    end else if (missed_push) begin
      push.word.data = '0;
      push.word.bytes = 3'd1;
      push.word.sof = 1'b1;
      push.word.eof = 1'b1;
      push.sfd_count = '0;
      push.status.overflow = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      missed_q <= '0;
    end else if (end_missed && missed_q != '1) begin
      missed_q <= missed_q + MissedWidth'(1);
    end else if (missed_push) begin
      missed_q <= missed_q - MissedWidth'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RX_IDLE;
      preamble_q <= '0;
      sfd_count_q <= '0;
      crc_q <= '1;
      length_q <= '0;
      delay_q <= '0;
      word_q <= '0;
      word_bytes_q <= '0;
      first_q <= 1'b1;
      overflow_q <= 1'b0;
      rx_error_q <= 1'b0;
    end else begin
      case (state_q)
        RX_IDLE: begin
          if (link_q && sample.dv) begin
            if (sample.data == PreambleByte && !sample.er && enable_q) begin
              state_q <= RX_PREAMBLE;
              preamble_q <= 3'd1;
            end else if (!sfd_seen) begin
              state_q <= RX_SKIP;
            end
          end
        end

        RX_PREAMBLE: begin
          if (!link_q) begin
            state_q <= RX_SKIP;
          end else if (!sample.dv) begin
            state_q <= RX_IDLE;
          end else if (sample.er) begin
            state_q <= RX_SKIP;
          end else if (sample.data == PreambleByte && preamble_q != MaxPreamble) begin
            preamble_q <= preamble_q + 3'd1;
          end else if (!sfd_seen) begin
            state_q <= RX_SKIP;
          end
        end

        RX_FRAME: begin
          if (frame_end) begin
            state_q <= link_q ? RX_IDLE : RX_SKIP;
          end else begin
            crc_q   <= crc_next;
            delay_q <= {sample.data, delay_q[31:8]};
            if (length_q != OverBytes) begin
              length_q <= length_q + LengthWidth'(1);
            end
            if (sample.er) begin
              rx_error_q <= 1'b1;
            end
          end
          if (deliver) begin
            if (word_full) begin
              word_q <= {24'd0, delay_q[7:0]};
              word_bytes_q <= 3'd1;
              if (data_space) begin
                first_q <= 1'b0;
              end else begin
                overflow_q <= 1'b1;
              end
            end else begin
              word_q[8*word_bytes_q[1:0]+:8] <= delay_q[7:0];
              word_bytes_q <= word_bytes_q + 3'd1;
            end
          end
        end

        RX_SKIP: begin
          if (link_q && !sample.dv) begin
            state_q <= RX_IDLE;
          end
        end

        default: state_q <= RX_SKIP;
      endcase

      if (sfd_seen) begin
        state_q <= RX_FRAME;
        sfd_count_q <= rx_count - InputLatency;
        crc_q <= '1;
        length_q <= '0;
        word_q <= '0;
        word_bytes_q <= '0;
        first_q <= 1'b1;
        overflow_q <= 1'b0;
        rx_error_q <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push_valid, state_q}))
  else $error("bdc_mac_rx: unknown control");

  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> push_ready)
  else $error("bdc_mac_rx: push while the fifo is not ready");

  // once a word of the frame is in, its end word always has a place
  assert property (@(posedge clk) disable iff (!rst_n) frame_end && !first_q |-> push_ready)
  else $error("bdc_mac_rx: no room for the end of a frame");

  assert property (@(posedge clk) disable iff (!rst_n) data_push |-> !frame_end)
  else $error("bdc_mac_rx: two pushes in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) missed_push |-> !data_push && !eof_push)
  else $error("bdc_mac_rx: overflow frame pushed beside another word");

  assert property (@(posedge clk) disable iff (!rst_n) end_missed |-> first_q)
  else $error("bdc_mac_rx: end of a started frame missed");

  assert property (@(posedge clk) disable iff (!rst_n) end_missed |-> missed_q != '1)
  else $error("bdc_mac_rx: missed frame count saturated");
`endif

endmodule
