module bdc_dma_assign #(
    parameter type ring_ctrl_t = bdc_pkg::bdc_ring_ctrl_t,
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned ENTRY_W = 3,
    parameter int unsigned SLOT_COUNT_W = 4
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  reset_ring,
    // only the guard band of each ring is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  ring_ctrl_t                            ring_ctrl       [bdc_pkg::RINGS],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [      bdc_pkg::RINGS-1:0] ring_running,
    input  logic       [                    31:0] ring_gap_ns     [bdc_pkg::RINGS],
    // descriptor words as read; the expected WKC goes to the entries directly
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [                   127:0] desc_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [                    63:0] desc_buffer,
    output logic       [                    10:0] desc_length,
    output logic       [                     2:0] desc_flags,
    output logic                                  desc_malformed,
    // the entry next in index order and the state it needs
    input  logic       [bdc_pkg::DMA_INDEX_W-1:0] assign_index,
    input  logic       [bdc_pkg::DMA_INDEX_W-1:0] fetch_index,
    input  logic       [             ENTRIES-1:0] desc_done,
    input  logic       [                     2:0] result          [       ENTRIES],
    input  logic       [                    10:0] length          [       ENTRIES],
    input  logic       [             ENTRIES-1:0] ring,
    input  logic       [        SLOT_COUNT_W-1:0] ring_slots      [bdc_pkg::RINGS],
    input  logic                                  slot_free,
    input  logic                                  frame_read_ready,
    output logic       [             ENTRY_W-1:0] assign_entry,
    output logic                                  assign_reject,
    output logic                                  assign_give,
    output logic                                  assign_advance
);

  import bdc_pkg::*;

  localparam int unsigned MaxLength = 1492;
  localparam logic [2:0] ResultNone = 3'd0;

  // descriptor check
  logic [15:0] length_field;
  logic [ 7:0] flags_field;

  assign length_field = desc_data[79:64];
  assign flags_field = desc_data[87:80];
  assign desc_buffer = desc_data[63:0];
  assign desc_length = length_field[10:0];
  assign desc_flags = flags_field[2:0];
  assign desc_malformed = length_field == '0 || length_field > 16'(MaxLength) ||
      desc_buffer[3:0] != '0 || flags_field[7:3] != '0 || desc_data[95:88] != '0 ||
      desc_data[127:112] != '0;

  // slots in index order; a descriptor is checked against its ring's gap
  // first, then waits for a slot

  typedef enum logic [1:0] {
    ASSIGN_IDLE,
    ASSIGN_CHECK,
    ASSIGN_DECIDE
  } assign_e;

  assign_e        assign_state_q;
  logic    [32:0] need_q;
  logic    [32:0] gap_q;
  logic           running_q;
  logic    [10:0] frame_bytes;
  logic    [10:0] padded_bytes;
  logic    [13:0] wire_ns;

  assign assign_entry = assign_index[ENTRY_W-1:0];
  assign frame_bytes = 11'd22 + length[assign_entry];
  assign padded_bytes = (frame_bytes < 11'(MIN_FRAME_BYTES)) ? 11'(MIN_FRAME_BYTES) : frame_bytes;
  assign wire_ns = {padded_bytes + 11'(PREAMBLE_BYTES + FCS_BYTES + IFG_BYTES), 3'b000};

  assign assign_reject = assign_state_q == ASSIGN_DECIDE && result[assign_entry] == ResultNone &&
      running_q && need_q > gap_q;
  assign assign_give = assign_state_q == ASSIGN_DECIDE && result[assign_entry] == ResultNone &&
      !assign_reject && slot_free &&
      32'(ring_slots[ring[assign_entry]]) < DMA_SLOTS_PER_RING && frame_read_ready;
  assign assign_advance = assign_state_q == ASSIGN_DECIDE &&
      (result[assign_entry] != ResultNone || assign_reject || assign_give);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assign_state_q <= ASSIGN_IDLE;
      need_q <= '0;
      gap_q <= '0;
      running_q <= 1'b0;
    end else begin
      case (assign_state_q)
        ASSIGN_IDLE: begin
          if (assign_index != fetch_index && desc_done[assign_entry] && !reset_ring) begin
            assign_state_q <= ASSIGN_CHECK;
          end
        end
        ASSIGN_CHECK: begin
          need_q <= 33'(wire_ns) + 33'(ring_ctrl[ring[assign_entry]].guard_ns);
          gap_q <= 33'(ring_gap_ns[ring[assign_entry]]);
          running_q <= ring_running[ring[assign_entry]];
          assign_state_q <= ASSIGN_DECIDE;
        end
        default: begin
          assign_state_q <= assign_advance ? ASSIGN_IDLE : ASSIGN_CHECK;
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {assign_reject, assign_give, assign_advance}
  ))
  else $error("bdc_dma_assign: unknown decision");

  assert property (@(posedge clk) disable iff (!rst_n) assign_give |-> slot_free && !assign_reject)
  else $error("bdc_dma_assign: slot given without a free slot");

  assert property (@(posedge clk) disable iff (!rst_n) assign_give |-> frame_read_ready)
  else $error("bdc_dma_assign: frame read given while the read engine is busy");
`endif

endmodule
