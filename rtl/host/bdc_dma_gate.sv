module bdc_dma_gate #(
    parameter type frame_t = bdc_pkg::bdc_dma_frame_t,
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned ENTRY_W = 3
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic   [                     7:0] now_low,
    input  logic   [                    31:0] gate_timeout_ns,
    // frames read into their slots
    input  logic                              frame_done_valid,
    input  logic                              frame_done_error,
    input  logic   [             ENTRY_W-1:0] frame_done_entry,
    // entry state
    input  logic   [             ENTRIES-1:0] ring,
    input  logic   [             ENTRIES-1:0] is_mailbox,
    input  logic   [                     2:0] result          [       ENTRIES],
    input  logic   [                    10:0] length          [       ENTRIES],
    input  logic   [ bdc_pkg::DMA_SLOT_W-1:0] slot            [       ENTRIES],
    input  logic   [bdc_pkg::DMA_INDEX_W-1:0] index           [       ENTRIES],
    // frame at the head of each ring's queue, taken at its release
    output logic   [      bdc_pkg::RINGS-1:0] frame_valid,
    input  logic   [      bdc_pkg::RINGS-1:0] frame_ready,
    output frame_t                            frame           [bdc_pkg::RINGS],
    output logic   [             ENTRY_W-1:0] queue_head      [bdc_pkg::RINGS],
    output logic   [      bdc_pkg::RINGS-1:0] release_fire,
    output logic   [      bdc_pkg::RINGS-1:0] expire_fire
);

  import bdc_pkg::*;

  localparam logic [2:0] ResultNone = 3'd0;

  // gate queue of each ring, in index order

  logic [RINGS-1:0] queue_push;
  // fill levels unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(ENTRIES+1)-1:0] queue_count[RINGS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RINGS-1:0] queue_in_ready;
  logic [RINGS-1:0] queue_valid;
  logic [RINGS-1:0] queue_pop;
  logic [RINGS-1:0] present;
  logic [RINGS-1:0] expire_q;
  logic [RINGS-1:0] mailbox_busy_q;
  logic [ENTRY_W-1:0] mailbox_entry_q[RINGS];
  logic [31:0] elapsed_q[RINGS];
  logic [7:0] now_low_q;
  logic [7:0] now_step;

  assign now_step = now_low - now_low_q;

  for (genvar r = 0; r < RINGS; r++) begin : g_gate
    assign queue_push[r] = frame_done_valid && !frame_done_error && ring[frame_done_entry] == 1'(r);

    bdc_fifo #(
        .data_t(logic [ENTRY_W-1:0]),
        .DEPTH (ENTRIES)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (queue_push[r]),
        .in_ready (queue_in_ready[r]),
        .in_data  (frame_done_entry),
        .out_valid(queue_valid[r]),
        .out_ready(queue_pop[r]),
        .out_data (queue_head[r]),
        .count    (queue_count[r])
    );

    // A is_mailbox frame waits for the one before it of its ring. The offer is
    // registered, so it falls for a cycle after each release or timeout
    // while the next head comes up.
    logic   present_next;
    frame_t frame_next;

    assign present_next = queue_valid[r] && !expire_q[r] && !queue_pop[r] &&
        !(is_mailbox[queue_head[r]] && mailbox_busy_q[r]);
    assign present[r] = frame_valid[r];
    assign release_fire[r] = frame_valid[r] && frame_ready[r];
    assign expire_fire[r] = expire_q[r] && frame_valid[r] && !release_fire[r];
    assign queue_pop[r] = release_fire[r] || expire_fire[r];

    always_comb begin
      frame_next = '0;
      frame_next.slot = slot[queue_head[r]];
      frame_next.bytes = LEN_W'(length[queue_head[r]]) + LEN_W'(DG_AREA_OFFSET);
      frame_next.index = index[queue_head[r]];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        frame_valid[r] <= 1'b0;
        frame[r] <= '0;
      end else begin
        frame_valid[r] <= present_next;
        frame[r] <= frame_next;
      end
    end

    // wait at the gate, in ns of steady time, saturating
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        elapsed_q[r] <= '0;
        expire_q[r]  <= 1'b0;
      end else begin
        expire_q[r] <= 1'b0;
        if (!present[r] || release_fire[r]) begin
          elapsed_q[r] <= '0;
        end else begin
          if (elapsed_q[r] > 32'hFFFF_FF00) begin
            elapsed_q[r] <= '1;
          end else begin
            elapsed_q[r] <= elapsed_q[r] + 32'(now_step);
          end
          expire_q[r] <= gate_timeout_ns != '0 && elapsed_q[r] > gate_timeout_ns && !expire_q[r];
        end
      end
    end

    // a is_mailbox frame of a ring is done once its result is known
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mailbox_busy_q[r]  <= 1'b0;
        mailbox_entry_q[r] <= '0;
      end else begin
        if (release_fire[r] && is_mailbox[queue_head[r]]) begin
          mailbox_busy_q[r]  <= 1'b1;
          mailbox_entry_q[r] <= queue_head[r];
        end
        if (mailbox_busy_q[r] && result[mailbox_entry_q[r]] != ResultNone) begin
          mailbox_busy_q[r] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_low_q <= '0;
    end else begin
      now_low_q <= now_low;
    end
  end

`ifndef SYNTHESIS
  for (genvar r = 0; r < RINGS; r++) begin : g_gate_check
    assert property (@(posedge clk) disable iff (!rst_n) queue_push[r] |-> queue_in_ready[r])
    else $error("bdc_dma_gate: ring %0d gate queue overflow", r);

    assert property (@(posedge clk) disable iff (!rst_n) queue_pop[r] |-> queue_valid[r])
    else $error("bdc_dma_gate: gate queue popped while empty");

    assert property (@(posedge clk) disable iff (!rst_n) queue_pop[r] |=> !frame_valid[r])
    else $error("bdc_dma_gate: frame offered again in the cycle after it left");

    // the offer of the last cycle, held unless it left or timed out
    logic   held_q;
    frame_t held_frame_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q <= 1'b0;
        held_frame_q <= '0;
      end else begin
        held_q <= frame_valid[r] && !frame_ready[r] && !expire_fire[r];
        held_frame_q <= frame[r];
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) held_q |-> frame_valid[r] &&
                     frame[r] == held_frame_q)
    else $error("bdc_dma_gate: frame withdrawn without its timeout");
  end
`endif

endmodule
