module bdc_dma_read #(
    parameter int unsigned OUTSTANDING = 8,
    parameter int unsigned ENTRY_W = 3,
    parameter int unsigned LINE_ADDR_W = 10,
    localparam int unsigned CountWidth = $clog2(OUTSTANDING + 1)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    // descriptor read request
    input  logic                                  desc_valid,
    output logic                                  desc_ready,
    input  logic [                          63:0] desc_address,
    input  logic [                   ENTRY_W-1:0] desc_entry,
    // buffer read request, one frame at a time
    input  logic                                  frame_valid,
    output logic                                  frame_ready,
    input  logic [                          63:0] frame_address,
    input  logic [                          10:0] frame_bytes,
    input  logic [                   ENTRY_W-1:0] frame_entry,
    input  logic [       bdc_pkg::DMA_SLOT_W-1:0] frame_slot,
    // descriptor fetched; beat 0 as read, error on either beat
    output logic                                  desc_done_valid,
    output logic [                   ENTRY_W-1:0] desc_done_entry,
    output logic                                  desc_done_error,
    output logic [                         127:0] desc_done_data,
    // frame read in
    output logic                                  frame_done_valid,
    output logic [                   ENTRY_W-1:0] frame_done_entry,
    output logic                                  frame_done_error,
    // lines of the slot memory
    output logic                                  line_valid,
    input  logic                                  line_ready,
    output logic [               LINE_ADDR_W-1:0] line_address,
    output logic [                         127:0] line_data,
    // reads outstanding
    output logic [                CountWidth-1:0] reads,
    // AXI4 read channels
    output logic [                          63:0] m_axi_araddr,
    output logic [                           7:0] m_axi_arlen,
    output logic                                  m_axi_arvalid,
    input  logic                                  m_axi_arready,
    input  logic [                         127:0] m_axi_rdata,
    // SLVERR and DECERR both have bit 1 set
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [                           1:0] m_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                  m_axi_rlast,
    input  logic                                  m_axi_rvalid,
    output logic                                  m_axi_rready
);

  import bdc_pkg::*;

  localparam int unsigned SlotLines = LINE_ADDR_W - DMA_SLOT_W;
  localparam int unsigned LineFifoDepth = 4;

  typedef struct packed {
    logic               frame;
    logic               last;
    logic [ENTRY_W-1:0] entry;
    logic [DMA_SLOT_W-1:0] slot;
  } burst_t;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] address;
    logic [127:0]           data;
  } line_t;

  // burst issue

  typedef enum logic [1:0] {
    ISSUE_IDLE,
    ISSUE_SIZE,
    ISSUE_SEND,
    ISSUE_CARRY
  } issue_e;

  issue_e                     issue_q;
  logic   [             63:0] address_q;
  logic   [              6:0] beats_left_q;
  logic   [              4:0] burst_beats_q;
  logic                       carry_q;
  logic   [      ENTRY_W-1:0] frame_entry_q;
  logic   [   DMA_SLOT_W-1:0] frame_slot_q;
  logic   [              8:0] to_boundary;
  logic   [              6:0] beats_capped;
  logic                       track_ready;
  logic   [CountWidth-1:0]    track_count;
  logic                       send_frame;
  logic                       send_desc;
  logic                       ar_fire;
  burst_t                     track_in;
  burst_t                     track_out;
  logic                       track_valid;
  logic                       track_pop;

  assign to_boundary = 9'd256 - 9'(address_q[11:4]);
  assign beats_capped = (beats_left_q > 7'd16) ? 7'd16 : beats_left_q;
  assign frame_ready = issue_q == ISSUE_IDLE;

  // A descriptor read waits in its own register, and a request once shown
  // keeps the channel until it is taken.
  logic                   desc_pending_q;
  logic [           63:0] desc_address_q;
  logic [    ENTRY_W-1:0] desc_entry_q;
  logic                   lock_q;
  logic                   lock_frame_q;
  logic                   room;

  assign room = track_ready && 32'(track_count) < OUTSTANDING;
  assign desc_ready = !desc_pending_q;
  assign send_frame = lock_q ? lock_frame_q : (issue_q == ISSUE_SEND && room);
  assign send_desc = lock_q ? !lock_frame_q : (!send_frame && desc_pending_q && room);
  assign m_axi_arvalid = send_frame || send_desc;
  assign m_axi_araddr = send_frame ? address_q : desc_address_q;
  assign m_axi_arlen = send_frame ? 8'(burst_beats_q - 5'd1) : 8'd1;
  assign ar_fire = m_axi_arvalid && m_axi_arready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_pending_q <= 1'b0;
      desc_address_q <= '0;
      desc_entry_q <= '0;
      lock_q <= 1'b0;
      lock_frame_q <= 1'b0;
    end else begin
      lock_q <= m_axi_arvalid && !m_axi_arready;
      lock_frame_q <= send_frame;
      if (desc_valid && desc_ready) begin
        desc_pending_q <= 1'b1;
        desc_address_q <= desc_address;
        desc_entry_q <= desc_entry;
      end else if (send_desc && m_axi_arready) begin
        desc_pending_q <= 1'b0;
      end
    end
  end

  always_comb begin
    track_in = '0;
    track_in.frame = send_frame;
    track_in.last = send_frame && 7'(burst_beats_q) == beats_left_q;
    track_in.entry = send_frame ? frame_entry_q : desc_entry_q;
    track_in.slot = frame_slot_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= ISSUE_IDLE;
      address_q <= '0;
      beats_left_q <= '0;
      burst_beats_q <= '0;
      carry_q <= 1'b0;
      frame_entry_q <= '0;
      frame_slot_q <= '0;
    end else begin
      case (issue_q)
        ISSUE_IDLE: begin
          if (frame_valid) begin
            address_q <= frame_address;
            beats_left_q <= 7'((12'(frame_bytes) + 12'd15) >> 4);
            frame_entry_q <= frame_entry;
            frame_slot_q <= frame_slot;
            issue_q <= ISSUE_SIZE;
          end
        end
        ISSUE_SIZE: begin
          burst_beats_q <= (9'(beats_capped) > to_boundary) ? 5'(to_boundary) : 5'(beats_capped);
          issue_q <= ISSUE_SEND;
        end
        ISSUE_SEND: begin
          if (ar_fire && send_frame) begin
            {carry_q, address_q[31:0]} <= 33'(address_q[31:0]) + 33'({burst_beats_q, 4'b0000});
            beats_left_q <= beats_left_q - 7'(burst_beats_q);
            issue_q <= ISSUE_CARRY;
          end
        end
        default: begin
          address_q[63:32] <= address_q[63:32] + 32'(carry_q);
          carry_q <= 1'b0;
          issue_q <= (beats_left_q == '0) ? ISSUE_IDLE : ISSUE_SIZE;
        end
      endcase
    end
  end

  // bursts in flight, answered in order

  bdc_fifo #(
      .data_t(burst_t),
      .DEPTH (OUTSTANDING)
  ) u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (ar_fire),
      .in_ready (track_ready),
      .in_data  (track_in),
      .out_valid(track_valid),
      .out_ready(track_pop),
      .out_data (track_out),
      .count    (track_count)
  );

  assign reads = track_count;

  // read data

  // The buffer lands in its slot at the same byte offset as in the frame, at
  // byte 22, so each beat is split over two lines. The last line is flushed
  // after the last beat.
  line_t                             line_in;
  line_t                             line_out_data;
  logic                              line_push;
  logic                              line_room;
  logic   [$clog2(LineFifoDepth+1)-1:0] line_count;
  logic                              line_in_ready;
  logic                              r_fire;
  logic                              flush_q;
  logic   [              SlotLines-1:0] line_index_q;
  logic   [                      47:0] carry_data_q;
  logic                              desc_beat_q;
  logic                              error_q;
  logic   [              DMA_SLOT_W-1:0] write_slot_q;
  logic   [                ENTRY_W-1:0] done_entry_q;

  assign line_room = 32'(line_count) + 2 <= LineFifoDepth;
  assign m_axi_rready = track_valid && !flush_q && line_room;
  assign r_fire = m_axi_rvalid && m_axi_rready;
  assign track_pop = r_fire && m_axi_rlast;

  always_comb begin
    line_push = 1'b0;
    line_in = '0;
    if (flush_q) begin
      line_push = 1'b1;
      line_in.address = {write_slot_q, line_index_q};
      line_in.data = {80'h0, carry_data_q};
    end else if (r_fire && track_out.frame) begin
      line_push = 1'b1;
      line_in.address = {track_out.slot, line_index_q};
      line_in.data = {m_axi_rdata[79:0], carry_data_q};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
      line_index_q <= SlotLines'(1);
      carry_data_q <= '0;
      desc_beat_q <= 1'b0;
      error_q <= 1'b0;
      write_slot_q <= '0;
      done_entry_q <= '0;
      desc_done_valid <= 1'b0;
      desc_done_entry <= '0;
      desc_done_error <= 1'b0;
      desc_done_data <= '0;
      frame_done_valid <= 1'b0;
      frame_done_entry <= '0;
      frame_done_error <= 1'b0;
    end else begin
      desc_done_valid <= 1'b0;
      frame_done_valid <= 1'b0;

      if (flush_q) begin
        flush_q <= 1'b0;
        line_index_q <= SlotLines'(1);
        error_q <= 1'b0;
        frame_done_valid <= 1'b1;
        frame_done_entry <= done_entry_q;
        frame_done_error <= error_q;
      end

      if (r_fire) begin
        if (track_out.frame) begin
          line_index_q <= line_index_q + 1'b1;
          carry_data_q <= m_axi_rdata[127:80];
          if (m_axi_rresp[1]) error_q <= 1'b1;
          if (m_axi_rlast && track_out.last) begin
            flush_q <= 1'b1;
            done_entry_q <= track_out.entry;
            write_slot_q <= track_out.slot;
          end
        end else begin
          desc_beat_q <= !m_axi_rlast;
          if (!desc_beat_q) begin
            desc_done_data <= m_axi_rdata;
            desc_done_error <= m_axi_rresp[1];
          end else if (m_axi_rresp[1]) begin
            desc_done_error <= 1'b1;
          end
          if (m_axi_rlast) begin
            desc_done_valid <= 1'b1;
            desc_done_entry <= track_out.entry;
            desc_beat_q <= 1'b0;
          end
        end
      end
    end
  end

  bdc_fifo #(
      .data_t(line_t),
      .DEPTH (LineFifoDepth)
  ) u_lines (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (line_push),
      .in_ready (line_in_ready),
      .in_data  (line_in),
      .out_valid(line_valid),
      .out_ready(line_ready),
      .out_data (line_out_data),
      .count    (line_count)
  );

  assign line_address = line_out_data.address;
  assign line_data = line_out_data.data;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=>
                   m_axi_arvalid && $stable(m_axi_araddr) && $stable(m_axi_arlen))
  else $error("bdc_dma_read: read address withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> track_ready)
  else $error("bdc_dma_read: burst tracker overflow");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(track_count) <= OUTSTANDING)
  else $error("bdc_dma_read: more reads outstanding than allowed");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && m_axi_rready |-> track_valid)
  else $error("bdc_dma_read: read data without a burst");

  assert property (@(posedge clk) disable iff (!rst_n) line_push |-> line_in_ready)
  else $error("bdc_dma_read: line queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) ar_fire && send_frame |->
                   burst_beats_q != '0 && 32'(burst_beats_q) <= 16 &&
                   9'(burst_beats_q) <= to_boundary)
  else $error("bdc_dma_read: frame burst of a wrong size");

  assert property (@(posedge clk) disable iff (!rst_n) line_valid && !line_ready |=>
                   line_valid && $stable(line_address))
  else $error("bdc_dma_read: line withdrawn");
`endif

endmodule
