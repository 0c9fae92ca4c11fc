module bdc_sync_latch #(
    parameter type record_t = bdc_pkg::bdc_latch_record_t
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        latch_in,
    input  logic                        rise_enable,
    input  logic                        fall_enable,
    input  logic    [              3:0] clear,
    input  logic    [bdc_pkg::NS_W-1:0] edge_ns,
    output record_t                     record,
    output logic                        recorded
);

  localparam int unsigned Stages = 2;
  localparam logic [1:0] Settled = 2'd3;

  // status bits in LATCH_STATUS order
  localparam int unsigned ClearRiseValid = 0;
  localparam int unsigned ClearFallValid = 1;
  localparam int unsigned ClearRiseMissed = 2;
  localparam int unsigned ClearFallMissed = 3;

  logic       level;
  logic       level_q;
  logic [1:0] settle_q;

  bdc_sync_bit #(
      .STAGES     (Stages),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(latch_in),
      .sync_out(level)
  );

  // The chain leaves reset low, so a pin held high would look like a rising
  // edge. Edges count only once the chain holds what it sampled after reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q  <= 1'b0;
      settle_q <= '0;
    end else begin
      level_q <= level;
      if (settle_q != Settled) begin
        settle_q <= settle_q + 2'd1;
      end
    end
  end

  logic rise_edge;
  logic fall_edge;
  logic take_rise;
  logic take_fall;
  logic miss_rise;
  logic miss_fall;

  assign rise_edge = settle_q == Settled && level && !level_q;
  assign fall_edge = settle_q == Settled && !level && level_q;
  assign take_rise = rise_enable && rise_edge && (!record.rise_valid || clear[ClearRiseValid]);
  assign take_fall = fall_enable && fall_edge && (!record.fall_valid || clear[ClearFallValid]);
  assign miss_rise = rise_enable && rise_edge && record.rise_valid && !clear[ClearRiseValid];
  assign miss_fall = fall_enable && fall_edge && record.fall_valid && !clear[ClearFallValid];

  // a new edge wins over a clear in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record   <= '0;
      recorded <= 1'b0;
    end else begin
      recorded <= take_rise || take_fall;
      if (take_rise) begin
        record.rise_valid <= 1'b1;
        record.rise_ns    <= edge_ns;
      end else if (clear[ClearRiseValid]) begin
        record.rise_valid <= 1'b0;
      end
      if (take_fall) begin
        record.fall_valid <= 1'b1;
        record.fall_ns    <= edge_ns;
      end else if (clear[ClearFallValid]) begin
        record.fall_valid <= 1'b0;
      end
      if (miss_rise) begin
        record.rise_missed <= 1'b1;
      end else if (clear[ClearRiseMissed]) begin
        record.rise_missed <= 1'b0;
      end
      if (miss_fall) begin
        record.fall_missed <= 1'b1;
      end else if (clear[ClearFallMissed]) begin
        record.fall_missed <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(record) && !$isunknown(recorded))
  else $error("bdc_sync_latch: unknown record");

  assert property (@(posedge clk) disable iff (!rst_n) record.rise_valid && !take_rise |=> $stable(
      record.rise_ns
  ))
  else $error("bdc_sync_latch: rising edge time changed while held");

  assert property (@(posedge clk) disable iff (!rst_n) record.fall_valid && !take_fall |=> $stable(
      record.fall_ns
  ))
  else $error("bdc_sync_latch: falling edge time changed while held");

  assert property (@(posedge clk) disable iff (!rst_n) level != level_q && settle_q == Settled &&
                   (level ? !rise_enable : !fall_enable) |=> !recorded)
  else $error("bdc_sync_latch: disabled edge recorded");
`endif

endmodule
