module bdc_mac_tx #(
    parameter type tx_t = bdc_pkg::bdc_mac_tx_t,
    parameter type report_t = bdc_pkg::bdc_mac_tx_report_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // core reset seen on this clock; it cuts a frame but does not reset this side
    input  logic                           core_down,
    input  logic    [bdc_pkg::COUNT_W-1:0] tx_count,
    input  logic                           head_valid,
    output logic                           head_ready,
    input  tx_t                            head,
    output logic                           report_valid,
    input  logic                           report_ready,
    output report_t                        report,
    output logic    [  bdc_pkg::LEN_W-1:0] report_bytes,
    output logic    [                 7:0] gmii_txd,
    output logic                           gmii_tx_en,
    output logic                           gmii_tx_er
);

  localparam int unsigned CountWidth = bdc_pkg::COUNT_W;
  localparam int unsigned LenWidth = bdc_pkg::LEN_W;
  localparam logic [7:0] PreambleByte = 8'h55;
  localparam logic [7:0] SfdByte = 8'hD5;
  localparam logic [2:0] SfdIndex = 3'(bdc_pkg::PREAMBLE_BYTES - 1);
  localparam logic [1:0] LastFcsIndex = 2'(bdc_pkg::FCS_BYTES - 1);
  localparam logic [3:0] GapBytes = 4'(bdc_pkg::IFG_BYTES);
  localparam logic [CountWidth-1:0] SfdOffset = bdc_pkg::PREAMBLE_BYTES;
  localparam logic [CountWidth-1:0] LateSfdOffset = bdc_pkg::PREAMBLE_BYTES - 1;

  // the start decision is taken one cycle before the first preamble byte
  localparam logic signed [CountWidth-1:0] MinStartLatency = 1;

  typedef enum logic [2:0] {
    TX_IDLE,
    TX_PREAMBLE,
    TX_DATA,
    TX_FCS,
    TX_ABORT,
    TX_DISCARD
  } tx_state_e;

  tx_state_e                              state_q;
  tx_state_e                              state_d;
  logic        [                     2:0] index_q;
  logic        [                     2:0] index_d;
  logic        [                    31:0] data_q;
  logic        [                    31:0] data_d;
  logic        [                     2:0] bytes_q;
  logic        [                     2:0] bytes_d;
  logic                                   eof_q;
  logic                                   eof_d;
  logic        [                    31:0] crc_q;
  logic        [                    31:0] crc_d;
  logic        [                    31:0] crc_next;
  logic        [                     3:0] idle_q;
  logic        [                     3:0] idle_d;
  logic                                   timed_q;
  logic                                   timed_d;
  logic        [          CountWidth-1:0] launch_q;
  logic        [          CountWidth-1:0] launch_d;
  logic        [          CountWidth-1:0] sfd_count_q;
  logic        [          CountWidth-1:0] sfd_count_d;
  logic        [bdc_pkg::REPORT_ID_W-1:0] id_q;
  logic        [bdc_pkg::REPORT_ID_W-1:0] id_d;
  logic        [            LenWidth-1:0] frame_bytes_q;
  logic        [            LenWidth-1:0] frame_bytes_d;
  logic                                   late_q;
  logic                                   late_d;
  logic                                   report_valid_q;
  logic                                   report_valid_d;
  report_t                                report_q;
  report_t                                report_d;
  logic        [            LenWidth-1:0] report_bytes_q;
  logic        [            LenWidth-1:0] report_bytes_d;
  logic        [                     7:0] txd_q;
  logic        [                     7:0] txd_d;
  logic                                   tx_en_q;
  logic                                   tx_en_d;
  logic                                   tx_er_q;
  logic                                   tx_er_d;
  logic        [                     7:0] current_byte;
  logic                                   last_byte;
  logic                                   gap_done;
  logic signed [          CountWidth-1:0] difference;
  logic                                   late_now;
  logic                                   start_now;
  logic        [                    31:0] fcs;

  assign current_byte = data_q[8*index_q[1:0]+:8];
  assign last_byte = index_q + 3'd1 == bytes_q;
  assign gap_done = idle_q == GapBytes;
  assign difference = head.launch_count - tx_count;
  assign fcs = ~crc_q;

  // a timed head that cannot have its first preamble byte on its own count is late
  assign late_now = head.timed
      && (difference < MinStartLatency || (difference == MinStartLatency && !gap_done));
  assign start_now = head.timed ? difference == MinStartLatency && gap_done : gap_done;

  bdc_mac_crc32 u_crc (
      .crc_in (crc_q),
      .data   (current_byte),
      .crc_out(crc_next)
  );

  always_comb begin
    state_d = state_q;
    index_d = index_q;
    data_d = data_q;
    bytes_d = bytes_q;
    eof_d = eof_q;
    crc_d = crc_q;
    timed_d = timed_q;
    launch_d = launch_q;
    sfd_count_d = sfd_count_q;
    id_d = id_q;
    frame_bytes_d = frame_bytes_q;
    late_d = late_q;
    report_valid_d = 1'b0;
    report_d = report_q;
    report_bytes_d = report_bytes_q;
    head_ready = 1'b0;
    txd_d = 8'h00;
    tx_en_d = 1'b0;
    tx_er_d = 1'b0;

    case (state_q)
      TX_IDLE: begin
        if (core_down) begin
          // the fifo is flushed by the core reset, so nothing starts
        end else if (head_valid) begin
          if (!head.word.sof) begin
            // rest of a frame cut by a reset of the core side
            head_ready = 1'b1;
          end else if (late_now) begin
            state_d = TX_DISCARD;
            late_d = 1'b1;
            id_d = head.id;
            sfd_count_d = head.launch_count + LateSfdOffset;
            frame_bytes_d = '0;
          end else if (start_now) begin
            head_ready = 1'b1;
            state_d = TX_PREAMBLE;
            index_d = 3'd1;
            data_d = head.word.data;
            bytes_d = head.word.bytes;
            eof_d = head.word.eof;
            crc_d = '1;
            timed_d = head.timed;
            launch_d = head.launch_count;
            sfd_count_d = tx_count + SfdOffset;
            id_d = head.id;
            frame_bytes_d = LenWidth'(head.word.bytes);
            txd_d = PreambleByte;
            tx_en_d = 1'b1;
          end
        end
      end

      TX_PREAMBLE: begin
        tx_en_d = 1'b1;
        if (index_q == SfdIndex) begin
          txd_d   = SfdByte;
          state_d = TX_DATA;
          index_d = '0;
        end else begin
          txd_d   = PreambleByte;
          index_d = index_q + 3'd1;
        end
      end

      TX_DATA: begin
        tx_en_d = 1'b1;
        txd_d   = current_byte;
        crc_d   = crc_next;
        if (!last_byte) begin
          index_d = index_q + 3'd1;
        end else if (eof_q) begin
          state_d = TX_FCS;
          index_d = '0;
        end else if (head_valid) begin
          head_ready = 1'b1;
          index_d = '0;
          data_d = head.word.data;
          bytes_d = head.word.bytes;
          eof_d = head.word.eof;
          frame_bytes_d = frame_bytes_q + LenWidth'(head.word.bytes);
        end else begin
          state_d = TX_ABORT;
        end
      end

      TX_FCS: begin
        tx_en_d = 1'b1;
        txd_d   = fcs[8*index_q[1:0]+:8];
        index_d = index_q + 3'd1;
        if (index_q[1:0] == LastFcsIndex) begin
          state_d = TX_IDLE;
          report_valid_d = 1'b1;
          report_d.id = id_q;
          report_d.launched = 1'b1;
          report_d.late = 1'b0;
          report_d.aborted = 1'b0;
          report_d.sfd_count = sfd_count_q;
          report_bytes_d = frame_bytes_q;
        end
      end

      // underrun: mark the byte in error and drop the rest of the frame
      TX_ABORT: begin
        tx_en_d = 1'b1;
        tx_er_d = 1'b1;
        late_d  = 1'b0;
        state_d = core_down ? TX_IDLE : TX_DISCARD;
      end

      // the rest of the frame went with the fifo flush, and the core wants no report
      TX_DISCARD: begin
        head_ready = head_valid && !core_down;
        if (core_down) begin
          state_d = TX_IDLE;
        end else if (head_valid && head.word.eof) begin
          state_d = TX_IDLE;
          report_valid_d = 1'b1;
          report_d.id = id_q;
          report_d.launched = 1'b0;
          report_d.late = late_q;
          report_d.aborted = !late_q;
          report_d.sfd_count = sfd_count_q;
          report_bytes_d = frame_bytes_q;
        end
      end

      default: state_d = TX_IDLE;
    endcase

    // A core reset ends a frame on the wire with one error byte in place of
    // the next byte, and the frame is not reported.
    if (core_down && state_q inside {TX_PREAMBLE, TX_DATA, TX_FCS}) begin
      state_d = TX_IDLE;
      head_ready = 1'b0;
      report_valid_d = 1'b0;
      txd_d = 8'h00;
      tx_en_d = 1'b1;
      tx_er_d = 1'b1;
    end
  end

  assign idle_d = tx_en_d ? '0 : (gap_done ? idle_q : idle_q + 4'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= TX_IDLE;
      index_q <= '0;
      data_q <= '0;
      bytes_q <= '0;
      eof_q <= 1'b0;
      crc_q <= '1;
      idle_q <= GapBytes;
      timed_q <= 1'b0;
      launch_q <= '0;
      sfd_count_q <= '0;
      id_q <= '0;
      frame_bytes_q <= '0;
      late_q <= 1'b0;
      report_valid_q <= 1'b0;
      report_q <= '0;
      report_bytes_q <= '0;
      txd_q <= '0;
      tx_en_q <= 1'b0;
      tx_er_q <= 1'b0;
    end else begin
      state_q <= state_d;
      index_q <= index_d;
      data_q <= data_d;
      bytes_q <= bytes_d;
      eof_q <= eof_d;
      crc_q <= crc_d;
      idle_q <= idle_d;
      timed_q <= timed_d;
      launch_q <= launch_d;
      sfd_count_q <= sfd_count_d;
      id_q <= id_d;
      frame_bytes_q <= frame_bytes_d;
      late_q <= late_d;
      report_valid_q <= report_valid_d;
      report_q <= report_d;
      report_bytes_q <= report_bytes_d;
      txd_q <= txd_d;
      tx_en_q <= tx_en_d;
      tx_er_q <= tx_er_d;
    end
  end

  assign report_valid = report_valid_q;
  assign report = report_q;
  assign report_bytes = report_bytes_q;
  assign gmii_txd = txd_q;
  assign gmii_tx_en = tx_en_q;
  assign gmii_tx_er = tx_er_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({gmii_tx_en, gmii_tx_er}))
  else $error("bdc_mac_tx: unknown transmit enable or error");

  assert property (@(posedge clk) disable iff (!rst_n) gmii_tx_en |-> !$isunknown(gmii_txd))
  else $error("bdc_mac_tx: unknown transmit data");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({head_ready, report_valid}))
  else $error("bdc_mac_tx: unknown handshake");

  assert property (@(posedge clk) disable iff (!rst_n) head_ready |-> head_valid)
  else $error("bdc_mac_tx: pop from an empty fifo");

  // the report fifo is flushed by a core reset
  assert property (@(posedge clk) disable iff (!rst_n || core_down) report_valid |-> report_ready)
  else $error("bdc_mac_tx: report fifo full");

  assert property (@(posedge clk) disable iff (!rst_n)
                   core_down && state_q inside {TX_PREAMBLE, TX_DATA, TX_FCS} |=>
                   gmii_tx_en && gmii_tx_er ##1 !gmii_tx_en)
  else $error("bdc_mac_tx: frame cut by a core reset without its error byte");

  assert property (@(posedge clk) disable iff (!rst_n) core_down |-> !head_ready)
  else $error("bdc_mac_tx: word taken during a core reset");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      gmii_tx_en
  ) |-> gmii_txd == PreambleByte &&
      !gmii_tx_er ##1 (gmii_tx_en && !gmii_tx_er && gmii_txd == PreambleByte) [* 6]
      ##1 (gmii_tx_en && !gmii_tx_er && gmii_txd == SfdByte))
  else $error("bdc_mac_tx: frame does not open with preamble and sfd");

  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      gmii_tx_en
  ) |-> !gmii_tx_en [* bdc_pkg::IFG_BYTES])
  else $error("bdc_mac_tx: inter-frame gap too short");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      gmii_tx_en
  ) && timed_q |-> tx_count == launch_q)
  else $error("bdc_mac_tx: timed frame off its count");

  assert property (@(posedge clk) disable iff (!rst_n) gmii_tx_er |-> gmii_tx_en ##1 !gmii_tx_en)
  else $error("bdc_mac_tx: error byte not at the end of a frame");

  // a burst ends only after the frame check sequence or an error byte
  assert property (@(posedge clk) disable iff (!rst_n)
                   gmii_tx_en && !gmii_tx_er && state_q == TX_IDLE |=> !gmii_tx_en)
  else $error("bdc_mac_tx: burst continues past the frame check sequence");

  assert property (@(posedge clk) disable iff (!rst_n) gmii_tx_en |-> state_q != TX_IDLE || $past(
      state_q == TX_FCS
  ) || gmii_tx_er)
  else $error("bdc_mac_tx: burst broken inside a frame");
`endif

endmodule
