module bdc_sched_cursor #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             run,
    input  logic                                             start,
    // a start may resume a cycle after its boundary slot, for a bank swap
    input  logic                      [bdc_pkg::CYCLE_W-1:0] start_cycle,
    input  logic                                             start_after_boundary,
    input  bdc_pkg::bdc_cycle_class_e                        cycle_class,
    input  logic                                             bank,
    input  logic                      [   bdc_pkg::NS_W-1:0] start_ns,
    input  logic                      [                31:0] period_ns,
    input  logic                      [                31:0] lead_ns,
    output logic                                             slot_read,
    output logic                      [   bdc_pkg::SLOT_W:0] slot_address,
    // the descriptor range is the builder's
    /* verilator lint_off UNUSEDSIGNAL */
    input  bdc_pkg::bdc_slot_t                               slot_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                             item_valid,
    input  logic                                             item_ready,
    output logic                                             item_boundary,
    output logic                                             item_build,
    output logic                      [ bdc_pkg::SLOT_W-1:0] item_slot,
    output logic                      [bdc_pkg::CYCLE_W-1:0] item_cycle,
    output logic                      [   bdc_pkg::NS_W-1:0] item_launch_ns,
    output logic                      [   bdc_pkg::NS_W-1:0] item_lead_ns,
    output logic                                             error_valid,
    output logic                      [ bdc_pkg::SLOT_W-1:0] error_slot
);

  import bdc_pkg::*;

  localparam int unsigned ItemDepth = 8;
  localparam int unsigned StageCount = 4;
  localparam int unsigned CountWidth = $clog2(ItemDepth + 1);
  localparam logic [SLOT_W-1:0] LastSlot = SLOT_W'(Cfg.slots - 1);

  typedef struct packed {
    logic               boundary;
    logic               build;
    logic [SLOT_W-1:0]  slot;
    logic [CYCLE_W-1:0] cycle;
    logic [NS_W-1:0]    launch_ns;
    logic [NS_W-1:0]    lead_ns;
  } item_t;

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_WALK,
    STATE_DRAIN,
    STATE_ADVANCE_LOW,
    STATE_ADVANCE_MID,
    STATE_ADVANCE_HIGH
  } state_e;

  state_e                  state_q;
  logic   [    SLOT_W-1:0] index_q;
  logic   [      NS_W-1:0] base_q;
  logic                    base_carry_q;
  logic   [   CYCLE_W-1:0] cycle_q;
  logic   [          31:0] previous_offset_q;

  logic                    issue;
  logic                    pipeline_busy;
  logic   [CountWidth-1:0] item_count;
  logic                    item_in_ready;
  item_t                   item_in;
  item_t                   item_out;

  // read stage
  logic                    read_valid_q;
  logic   [    SLOT_W-1:0] read_index_q;

  // check stage
  logic                    is_boundary;
  logic                    class_match;
  logic                    in_range;
  logic                    in_order;
  logic                    accept;
  logic                    check_valid_q;
  logic                    check_boundary_q;
  logic                    check_build_q;
  logic   [    SLOT_W-1:0] check_slot_q;
  logic   [         31:16] check_offset_q;
  logic   [          16:0] check_launch_low_q;
  logic   [          16:0] check_relative_low_q;
  logic   [          31:0] check_offset;

  // add stages
  logic                    low_valid_q;
  logic                    low_boundary_q;
  logic                    low_build_q;
  logic   [    SLOT_W-1:0] low_slot_q;
  logic   [          32:0] low_launch_q;
  logic   [          32:0] low_relative_q;
  logic                    high_valid_q;
  logic                    high_boundary_q;
  logic                    high_build_q;
  logic   [    SLOT_W-1:0] high_slot_q;
  logic   [      NS_W-1:0] high_launch_q;
  logic   [          32:0] high_lead_low_q;
  logic                    high_negative_q;

  // lead and base terms, registered ahead of the items that use them
  logic   [          32:0] lead_negated_q;
  logic   [          31:0] base_high_less_q;

  // a start drops the items of the walk before it
  logic active;

  assign active = run && !start;
  assign pipeline_busy = read_valid_q || check_valid_q || low_valid_q || high_valid_q;

  // The item queue is checked with room for every stage in flight, so the
  // pipeline never stalls.
  assign issue = run && (state_q == STATE_WALK) && (32'(item_count) + StageCount < ItemDepth);
  assign slot_read = issue;
  assign slot_address = {bank, index_q};

  // walk and advance
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STATE_IDLE;
      index_q <= '0;
      base_q <= '0;
      base_carry_q <= 1'b0;
      cycle_q <= '0;
    end else if (!run) begin
      state_q <= STATE_IDLE;
      index_q <= '0;
    end else if (start) begin
      state_q <= STATE_WALK;
      index_q <= start_after_boundary ? SLOT_W'(1) : '0;
      base_q  <= start_ns;
      cycle_q <= start_cycle;
    end else begin
      case (state_q)
        STATE_WALK: begin
          if (issue) begin
            index_q <= index_q + 1'b1;
            if (index_q == LastSlot) begin
              state_q <= STATE_DRAIN;
            end
          end
        end
        STATE_DRAIN: begin
          if (!pipeline_busy) begin
            state_q <= STATE_ADVANCE_LOW;
          end
        end
        // the next base in 16-bit steps
        STATE_ADVANCE_LOW: begin
          {base_carry_q, base_q[15:0]} <= {1'b0, base_q[15:0]} + {1'b0, period_ns[15:0]};
          state_q <= STATE_ADVANCE_MID;
        end
        STATE_ADVANCE_MID: begin
          {base_carry_q, base_q[31:16]} <= {1'b0, base_q[31:16]} + {1'b0, period_ns[31:16]} +
              17'(base_carry_q);
          state_q <= STATE_ADVANCE_HIGH;
        end
        STATE_ADVANCE_HIGH: begin
          base_q[NS_W-1:32] <= base_q[NS_W-1:32] + 32'(base_carry_q);
          cycle_q <= cycle_q + 1'b1;
          index_q <= '0;
          state_q <= STATE_WALK;
        end
        default: begin
          state_q <= STATE_IDLE;
        end
      endcase
    end
  end

  // slot checks
  assign is_boundary = read_index_q == '0;
  assign check_offset = is_boundary ? '0 : slot_data.offset_ns;
  assign class_match = slot_data.valid && (slot_data.cycle_class == cycle_class);
  assign in_range = slot_data.offset_ns < period_ns;
  assign in_order = slot_data.offset_ns > previous_offset_q;
  assign accept = !is_boundary && class_match && in_range && in_order;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_index_q <= '0;
      check_valid_q <= 1'b0;
      check_boundary_q <= 1'b0;
      check_build_q <= 1'b0;
      check_slot_q <= '0;
      check_offset_q <= '0;
      check_launch_low_q <= '0;
      check_relative_low_q <= '0;
      previous_offset_q <= '0;
      error_valid <= 1'b0;
      error_slot <= '0;
    end else begin
      read_valid_q <= issue && !start;
      read_index_q <= index_q;
      check_valid_q <= read_valid_q && active && (is_boundary || accept);
      check_boundary_q <= is_boundary;
      check_slot_q <= read_index_q;
      check_offset_q <= check_offset[31:16];
      check_launch_low_q <= {1'b0, base_q[15:0]} + {1'b0, check_offset[15:0]};
      check_relative_low_q <= {1'b0, check_offset[15:0]} + {1'b0, lead_negated_q[15:0]};
      // slot 0 is the system frame, at offset zero of every fast cycle
      check_build_q <= !is_boundary || (cycle_class == CLASS_FAST && slot_data.valid);
      error_valid <= read_valid_q && active && !is_boundary && class_match &&
          !(in_range && in_order);
      error_slot <= read_index_q;
      if (start) begin
        previous_offset_q <= '0;
      end else if (read_valid_q) begin
        if (is_boundary) begin
          previous_offset_q <= '0;
        end else if (accept) begin
          previous_offset_q <= slot_data.offset_ns;
        end
      end
    end
  end

  // The lead is fixed while the ring runs and the base moves only while no
  // item is in flight, so both terms can be prepared a cycle ahead and keep
  // the 33-bit adds below free of an inversion and a third operand.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_negated_q   <= '0;
      base_high_less_q <= '0;
    end else begin
      lead_negated_q   <= 33'd0 - {1'b0, lead_ns};
      base_high_less_q <= base_q[NS_W-1:32] - 32'd1;
    end
  end

  // launch and lead point, low then high half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_valid_q <= 1'b0;
      low_boundary_q <= 1'b0;
      low_build_q <= 1'b0;
      low_slot_q <= '0;
      low_launch_q <= '0;
      low_relative_q <= '0;
      high_valid_q <= 1'b0;
      high_boundary_q <= 1'b0;
      high_build_q <= 1'b0;
      high_slot_q <= '0;
      high_launch_q <= '0;
      high_lead_low_q <= '0;
      high_negative_q <= 1'b0;
    end else begin
      low_valid_q <= check_valid_q && active;
      low_boundary_q <= check_boundary_q;
      low_build_q <= check_build_q;
      low_slot_q <= check_slot_q;
      // each sum in two 16-bit halves, the low half one stage earlier
      low_launch_q[32:16] <= {1'b0, base_q[31:16]} + {1'b0, check_offset_q[31:16]} +
          17'(check_launch_low_q[16]);
      low_launch_q[15:0] <= check_launch_low_q[15:0];
      low_relative_q[32:16] <= {1'b0, check_offset_q[31:16]} + lead_negated_q[32:16] +
          17'(check_relative_low_q[16]);
      low_relative_q[15:0] <= check_relative_low_q[15:0];

      high_valid_q <= low_valid_q && active;
      high_boundary_q <= low_boundary_q;
      high_build_q <= low_build_q;
      high_slot_q <= low_slot_q;
      high_launch_q <= {base_q[NS_W-1:32] + 32'(low_launch_q[32]), low_launch_q[31:0]};
      high_lead_low_q <= {1'b0, base_q[31:0]} + {1'b0, low_relative_q[31:0]};
      high_negative_q <= low_relative_q[32];
    end
  end

  // the negative offset minus lead borrows from the high half
  always_comb begin
    item_in.boundary = high_boundary_q;
    item_in.build = high_build_q;
    item_in.slot = high_slot_q;
    item_in.cycle = cycle_q;
    item_in.launch_ns = high_launch_q;
    item_in.lead_ns = {
      (high_negative_q ? base_high_less_q : base_q[NS_W-1:32]) + 32'(high_lead_low_q[32]),
      high_lead_low_q[31:0]
    };
  end

  bdc_fifo #(
      .data_t(item_t),
      .DEPTH (ItemDepth)
  ) u_items (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (!active),
      .in_valid (high_valid_q && active),
      .in_ready (item_in_ready),
      .in_data  (item_in),
      .out_valid(item_valid),
      .out_ready(item_ready),
      .out_data (item_out),
      .count    (item_count)
  );

  assign item_boundary = item_out.boundary;
  assign item_build = item_out.build;
  assign item_slot = item_out.slot;
  assign item_cycle = item_out.cycle;
  assign item_launch_ns = item_out.launch_ns;
  assign item_lead_ns = item_out.lead_ns;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) high_valid_q && active |-> item_in_ready)
  else $error("bdc_sched_cursor: item pushed into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n)
                   item_valid && !item_ready && active ##1 active |-> item_valid && $stable(
      item_out
  ))
  else $error("bdc_sched_cursor: item changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q inside {STATE_ADVANCE_LOW, STATE_ADVANCE_MID, STATE_ADVANCE_HIGH} |->
                   !pipeline_busy)
  else $error("bdc_sched_cursor: base moved under an item in flight");

  assert property (@(posedge clk) disable iff (!rst_n)
                   check_valid_q |-> lead_negated_q == 33'd0 - {1'b0, lead_ns})
  else $error("bdc_sched_cursor: lead changed under an item in flight");

  assert property (@(posedge clk) disable iff (!rst_n)
                   high_valid_q |-> base_high_less_q == base_q[NS_W-1:32] - 32'd1)
  else $error("bdc_sched_cursor: base changed under an item in flight");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({slot_read, item_valid}))
  else $error("bdc_sched_cursor: unknown control output");
`endif

endmodule
