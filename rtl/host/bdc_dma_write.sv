module bdc_dma_write #(
    parameter int unsigned OUTSTANDING = 8,
    parameter int unsigned LINE_ADDR_W = 10
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // one job at a time: a write-back from a slot, or a completion
    input  logic                              start_valid,
    output logic                              start_ready,
    input  logic                              start_completion,
    input  logic [                      63:0] start_address,
    input  logic [                      10:0] start_bytes,
    input  logic [   bdc_pkg::DMA_SLOT_W-1:0] start_slot,
    input  logic [                     255:0] start_data,
    output logic                              done_valid,
    output logic                              done_error,
    // lines of the slot memory
    output logic                              line_valid,
    input  logic                              line_ready,
    output logic [           LINE_ADDR_W-1:0] line_address,
    input  logic                              line_data_valid,
    input  logic [                     127:0] line_data,
    // AXI4 write channels
    output logic [                      63:0] m_axi_awaddr,
    output logic [                       7:0] m_axi_awlen,
    output logic                              m_axi_awvalid,
    input  logic                              m_axi_awready,
    output logic [                     127:0] m_axi_wdata,
    output logic [                      15:0] m_axi_wstrb,
    output logic                              m_axi_wlast,
    output logic                              m_axi_wvalid,
    input  logic                              m_axi_wready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [                       1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              m_axi_bvalid,
    output logic                              m_axi_bready
);

  import bdc_pkg::*;

  localparam int unsigned SlotLines = LINE_ADDR_W - DMA_SLOT_W;
  localparam int unsigned CountWidth = $clog2(OUTSTANDING + 1);
  localparam int unsigned PrefetchDepth = 4;

  typedef enum logic [2:0] {
    JOB_IDLE,
    JOB_SIZE,
    JOB_SEND,
    JOB_CARRY,
    JOB_DRAIN
  } job_e;

  // burst issue

  job_e                   job_q;
  logic                   completion_q;
  logic [           63:0] address_q;
  logic                   carry_q;
  logic [            6:0] beats_left_q;
  logic [            6:0] beats_total_q;
  logic [            4:0] burst_beats_q;
  logic [            3:0] last_bytes_q;
  logic [ DMA_SLOT_W-1:0] slot_q;
  logic [          255:0] data_q;
  logic [CountWidth-1:0]  open_q;
  logic [            7:0] bursts_q;
  logic [            7:0] answered_q;
  logic                   error_q;
  logic [            8:0] to_boundary;
  logic [            6:0] beats_capped;
  logic                   aw_fire;
  logic                   w_fire;
  logic                   b_fire;
  logic                   queue_ready;

  assign to_boundary = 9'd256 - 9'(address_q[11:4]);
  assign beats_capped = (beats_left_q > 7'd16) ? 7'd16 : beats_left_q;
  assign start_ready = job_q == JOB_IDLE;

  assign m_axi_awvalid = job_q == JOB_SEND && 32'(open_q) < OUTSTANDING && queue_ready;
  assign m_axi_awaddr = address_q;
  assign m_axi_awlen = 8'(burst_beats_q - 5'd1);
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  // responses are always taken, from the first cycle after reset
  logic bready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
    end
  end

  assign m_axi_bready = bready_q;
  assign b_fire = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q <= JOB_IDLE;
      completion_q <= 1'b0;
      address_q <= '0;
      carry_q <= 1'b0;
      beats_left_q <= '0;
      beats_total_q <= '0;
      burst_beats_q <= '0;
      last_bytes_q <= '0;
      slot_q <= '0;
      data_q <= '0;
      open_q <= '0;
      bursts_q <= '0;
      answered_q <= '0;
      error_q <= 1'b0;
      done_valid <= 1'b0;
      done_error <= 1'b0;
    end else begin
      done_valid <= 1'b0;
      open_q <= open_q + CountWidth'(aw_fire) - CountWidth'(b_fire);
      if (b_fire) begin
        answered_q <= answered_q + 1'b1;
        if (m_axi_bresp[1]) error_q <= 1'b1;
      end

      case (job_q)
        JOB_IDLE: begin
          if (start_valid) begin
            completion_q <= start_completion;
            address_q <= start_address;
            slot_q <= start_slot;
            data_q <= start_data;
            if (start_completion) begin
              beats_left_q <= 7'd2;
              beats_total_q <= 7'd2;
              last_bytes_q <= 4'd0;
            end else begin
              beats_left_q <= 7'((12'(start_bytes) + 12'd15) >> 4);
              beats_total_q <= 7'((12'(start_bytes) + 12'd15) >> 4);
              last_bytes_q <= start_bytes[3:0];
            end
            bursts_q <= '0;
            answered_q <= 8'(b_fire);
            error_q <= 1'b0;
            job_q <= JOB_SIZE;
          end
        end
        JOB_SIZE: begin
          burst_beats_q <= (9'(beats_capped) > to_boundary) ? 5'(to_boundary) : 5'(beats_capped);
          job_q <= JOB_SEND;
        end
        JOB_SEND: begin
          if (aw_fire) begin
            {carry_q, address_q[31:0]} <= 33'(address_q[31:0]) + 33'({burst_beats_q, 4'b0000});
            beats_left_q <= beats_left_q - 7'(burst_beats_q);
            bursts_q <= bursts_q + 1'b1;
            job_q <= JOB_CARRY;
          end
        end
        JOB_CARRY: begin
          address_q[63:32] <= address_q[63:32] + 32'(carry_q);
          carry_q <= 1'b0;
          job_q <= (beats_left_q == '0) ? JOB_DRAIN : JOB_SIZE;
        end
        default: begin
          if (answered_q == bursts_q) begin
            done_valid <= 1'b1;
            done_error <= error_q;
            job_q <= JOB_IDLE;
          end
        end
      endcase
    end
  end

  // bursts whose address is out, for the write data

  logic [4:0] queue_in;
  logic       queue_valid;
  logic [4:0] queue_out;
  logic       queue_pop;

  assign queue_in = burst_beats_q;

  // fill level unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CountWidth-1:0] burst_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bdc_fifo #(
      .data_t(logic [4:0]),
      .DEPTH (OUTSTANDING)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (aw_fire),
      .in_ready (queue_ready),
      .in_data  (queue_in),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_out),
      .count    (burst_count)
  );

  // slot lines ahead of the data; beat b of the buffer is bytes 6 to 15 of
  // line b + 1 and bytes 0 to 5 of line b + 2

  logic [  SlotLines-1:0] read_line_q;
  logic [  SlotLines-1:0] lines_needed;
  logic [            2:0] prefetch_open_q;
  logic                   prefetch_valid;
  logic [          127:0] prefetch_data;
  logic                   prefetch_pop;
  logic [$clog2(PrefetchDepth+1)-1:0] prefetch_count;
  logic                   prefetch_in_ready;
  // bytes 0 to 5 of a line went out with the beat before
  /* verilator lint_off UNUSEDSIGNAL */
  logic [          127:0] current_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   current_valid_q;
  logic                   line_fire;

  assign lines_needed = beats_total_q + SlotLines'(2);
  assign line_valid = !completion_q && job_q != JOB_IDLE && read_line_q != lines_needed &&
      32'(prefetch_count) + 32'(prefetch_open_q) < PrefetchDepth;
  assign line_address = {slot_q, read_line_q};
  assign line_fire = line_valid && line_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_line_q <= SlotLines'(1);
      prefetch_open_q <= '0;
    end else begin
      prefetch_open_q <= prefetch_open_q + 3'(line_fire) - 3'(line_data_valid);
      if (job_q == JOB_IDLE) begin
        read_line_q <= SlotLines'(1);
      end else if (line_fire) begin
        read_line_q <= read_line_q + 1'b1;
      end
    end
  end

  bdc_fifo #(
      .data_t(logic [127:0]),
      .DEPTH (PrefetchDepth)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (line_data_valid),
      .in_ready (prefetch_in_ready),
      .in_data  (line_data),
      .out_valid(prefetch_valid),
      .out_ready(prefetch_pop),
      .out_data (prefetch_data),
      .count    (prefetch_count)
  );

  // write data

  typedef struct packed {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } beat_t;

  logic [4:0] beat_q;
  logic [6:0] job_beat_q;
  logic       data_ready;
  logic       last_job_beat;
  logic       beat_valid;
  logic       beat_ready;
  logic       beat_last;
  beat_t      beat;

  assign last_job_beat = job_beat_q == beats_total_q - 1'b1;
  assign data_ready = completion_q || (current_valid_q && prefetch_valid);
  assign beat_valid = queue_valid && data_ready && job_q != JOB_IDLE;
  assign beat_last = beat_q == queue_out - 1'b1;
  assign w_fire = beat_valid && beat_ready;
  assign queue_pop = w_fire && beat_last;
  assign prefetch_pop = (!current_valid_q && prefetch_valid && !completion_q) ||
      (w_fire && !completion_q);

  always_comb begin
    beat.last = beat_last;
    if (completion_q) begin
      beat.data = job_beat_q[0] ? data_q[255:128] : data_q[127:0];
      beat.strb = '1;
    end else begin
      beat.data = {prefetch_data[47:0], current_q[127:48]};
      beat.strb = '1;
      if (last_job_beat && last_bytes_q != '0) begin
        beat.strb = 16'((17'd1 << last_bytes_q) - 17'd1);
      end
    end
  end

  // An output register and a skid register take the write data channel from
  // flops at full rate. A beat enters only after its burst address has gone
  // out, and every response follows the last beat of its burst, so the
  // completion still waits for the whole write-back.
  beat_t beat_out_q;
  beat_t beat_skid_q;
  logic  beat_out_valid_q;
  logic  beat_skid_valid_q;

  assign beat_ready = !beat_skid_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_out_q <= '0;
      beat_skid_q <= '0;
      beat_out_valid_q <= 1'b0;
      beat_skid_valid_q <= 1'b0;
    end else if (!beat_out_valid_q || m_axi_wready) begin
      if (beat_skid_valid_q) begin
        beat_out_q <= beat_skid_q;
        beat_out_valid_q <= 1'b1;
        beat_skid_valid_q <= 1'b0;
      end else begin
        beat_out_valid_q <= beat_valid;
        if (beat_valid) begin
          beat_out_q <= beat;
        end
      end
    end else if (w_fire) begin
      beat_skid_q <= beat;
      beat_skid_valid_q <= 1'b1;
    end
  end

  assign m_axi_wvalid = beat_out_valid_q;
  assign m_axi_wdata = beat_out_q.data;
  assign m_axi_wstrb = beat_out_q.strb;
  assign m_axi_wlast = beat_out_q.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      job_beat_q <= '0;
      current_q <= '0;
      current_valid_q <= 1'b0;
    end else begin
      if (job_q == JOB_IDLE) begin
        job_beat_q <= '0;
        current_valid_q <= 1'b0;
      end
      if (prefetch_pop) begin
        current_q <= prefetch_data;
        current_valid_q <= 1'b1;
      end
      if (w_fire) begin
        beat_q <= beat_last ? '0 : beat_q + 1'b1;
        job_beat_q <= job_beat_q + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
                   m_axi_awvalid && $stable(m_axi_awaddr) && $stable(m_axi_awlen))
  else $error("bdc_dma_write: write address withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=>
                   m_axi_wvalid && $stable(m_axi_wdata) && $stable(m_axi_wstrb) &&
                   $stable(m_axi_wlast))
  else $error("bdc_dma_write: write data withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) job_q == JOB_IDLE |-> !m_axi_wvalid)
  else $error("bdc_dma_write: write data left over from a finished job");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(open_q) <= OUTSTANDING)
  else $error("bdc_dma_write: more writes outstanding than allowed");

  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> open_q != '0)
  else $error("bdc_dma_write: write response without a burst");

  assert property (@(posedge clk) disable iff (!rst_n) line_data_valid |-> prefetch_in_ready)
  else $error("bdc_dma_write: prefetch overflow");

  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |->
                   burst_beats_q != '0 && 32'(burst_beats_q) <= 16 &&
                   9'(burst_beats_q) <= to_boundary)
  else $error("bdc_dma_write: burst of a wrong size");

  assert property (@(posedge clk) disable iff (!rst_n) start_valid && !start_ready |=>
                   start_valid)
  else $error("bdc_dma_write: job withdrawn");
`endif

endmodule
