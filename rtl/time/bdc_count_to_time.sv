module bdc_count_to_time #(
    parameter type map_t = bdc_pkg::bdc_time_map_t,
    parameter type req_t = bdc_pkg::bdc_count_to_time_req_t,
    parameter type rsp_t = bdc_pkg::bdc_count_to_time_rsp_t
) (
    input  logic clk,
    input  logic rst_n,
    input  map_t map,
    input  logic req_valid,
    input  req_t req,
    output logic rsp_valid,
    output rsp_t rsp
);

  localparam int unsigned HalfW = 32;
  localparam int unsigned SkewW = bdc_pkg::SKEW_W;
  localparam int unsigned RangeShift = 14;

  // stage 1, count distance from the map
  logic                           s1_valid;
  logic                           s1_map_valid;
  logic               [HalfW-1:0] s1_distance;
  bdc_pkg::bdc_time_t             s1_at;
  logic signed        [SkewW-1:0] s1_skew;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid     <= 1'b0;
      s1_map_valid <= 1'b0;
      s1_distance  <= '0;
      s1_at        <= '0;
      s1_skew      <= '0;
    end else begin
      s1_valid <= req_valid;
      if (req_valid) begin
        s1_map_valid <= map.valid;
        s1_distance  <= HalfW'(bdc_pkg::split_difference(req.count, map.count));
        s1_at        <= map.at;
        s1_skew      <= map.skew;
      end
    end
  end

  // stage 2, skew products and whole periods
  logic signed [                15:0] s1_short;
  logic signed [                15:0] s1_skew_lo;
  logic signed [                15:0] s1_skew_hi;
  logic        [         2*HalfW-1:0] s1_periods;
  logic        [HalfW-RangeShift-1:0] s1_top;

  assign s1_short   = s1_distance[15:0];
  assign s1_skew_lo = {1'b0, s1_skew[14:0]};
  assign s1_skew_hi = 16'($signed(s1_skew[SkewW-1:15]));
  assign s1_periods = {{HalfW{s1_distance[HalfW-1]}}, s1_distance} << 3;
  assign s1_top     = s1_distance[HalfW-1:RangeShift];

  logic                    s2_valid;
  logic                    s2_ok;
  logic signed [HalfW-1:0] s2_product_lo;
  logic signed [HalfW-1:0] s2_product_hi;
  logic        [HalfW-1:0] s2_ns_lo;
  logic                    s2_carry;
  logic        [HalfW-1:0] s2_ns_hi;
  logic        [HalfW-1:0] s2_periods_hi;
  logic        [HalfW-1:0] s2_frac;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid      <= 1'b0;
      s2_ok         <= 1'b0;
      s2_product_lo <= '0;
      s2_product_hi <= '0;
      s2_ns_lo      <= '0;
      s2_carry      <= 1'b0;
      s2_ns_hi      <= '0;
      s2_periods_hi <= '0;
      s2_frac       <= '0;
    end else begin
      s2_valid <= s1_valid;
      if (s1_valid) begin
        s2_ok                <= s1_map_valid && (s1_top == '0 || s1_top == '1);
        s2_product_lo        <= s1_short * s1_skew_lo;
        s2_product_hi        <= s1_short * s1_skew_hi;
        {s2_carry, s2_ns_lo} <= {1'b0, s1_at.ns[HalfW-1:0]} + {1'b0, s1_periods[HalfW-1:0]};
        s2_ns_hi             <= s1_at.ns[2*HalfW-1:HalfW];
        s2_periods_hi        <= s1_periods[2*HalfW-1:HalfW];
        s2_frac              <= s1_at.frac;
      end
    end
  end

  // stage 3, product sum and high nanoseconds
  logic                    s3_valid;
  logic                    s3_ok;
  logic signed [HalfW-1:0] s3_product_upper;
  logic        [     14:0] s3_product_low;
  logic        [HalfW-1:0] s3_ns_lo;
  logic        [HalfW-1:0] s3_ns_hi;
  logic        [HalfW-1:0] s3_frac;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid         <= 1'b0;
      s3_ok            <= 1'b0;
      s3_product_upper <= '0;
      s3_product_low   <= '0;
      s3_ns_lo         <= '0;
      s3_ns_hi         <= '0;
      s3_frac          <= '0;
    end else begin
      s3_valid <= s2_valid;
      if (s2_valid) begin
        s3_ok            <= s2_ok;
        s3_product_upper <= s2_product_hi + (s2_product_lo >>> 15);
        s3_product_low   <= s2_product_lo[14:0];
        s3_ns_lo         <= s2_ns_lo;
        s3_ns_hi         <= s2_ns_hi + s2_periods_hi + HalfW'(s2_carry);
        s3_frac          <= s2_frac;
      end
    end
  end

  // stage 4, fraction
  logic                    s4_valid;
  logic                    s4_ok;
  logic        [HalfW-1:0] s4_frac;
  logic                    s4_carry;
  logic signed [HalfW-1:0] s4_ns_add;
  logic        [HalfW-1:0] s4_ns_lo;
  logic        [HalfW-1:0] s4_ns_hi;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid  <= 1'b0;
      s4_ok     <= 1'b0;
      s4_frac   <= '0;
      s4_carry  <= 1'b0;
      s4_ns_add <= '0;
      s4_ns_lo  <= '0;
      s4_ns_hi  <= '0;
    end else begin
      s4_valid <= s3_valid;
      if (s3_valid) begin
        s4_ok <= s3_ok;
        {s4_carry, s4_frac} <= {1'b0, s3_frac} + {1'b0, s3_product_upper[16:0], s3_product_low};
        s4_ns_add <= s3_product_upper >>> 17;
        s4_ns_lo <= s3_ns_lo;
        s4_ns_hi <= s3_ns_hi;
      end
    end
  end

  // stages 5 and 6, nanoseconds
  logic             s5_valid;
  logic             s5_ok;
  logic [HalfW-1:0] s5_frac;
  logic [HalfW-1:0] s5_ns_lo;
  logic             s5_carry;
  logic             s5_negative;
  logic [HalfW-1:0] s5_ns_hi;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid    <= 1'b0;
      s5_ok       <= 1'b0;
      s5_frac     <= '0;
      s5_ns_lo    <= '0;
      s5_carry    <= 1'b0;
      s5_negative <= 1'b0;
      s5_ns_hi    <= '0;
    end else begin
      s5_valid <= s4_valid;
      if (s4_valid) begin
        s5_ok <= s4_ok;
        s5_frac <= s4_frac;
        {s5_carry, s5_ns_lo} <= {1'b0, s4_ns_lo} + {1'b0, s4_ns_add} + (HalfW + 1)'(s4_carry);
        s5_negative <= s4_ns_add[HalfW-1];
        s5_ns_hi <= s4_ns_hi;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
      rsp       <= '0;
    end else begin
      rsp_valid <= s5_valid;
      if (s5_valid) begin
        rsp.ok      <= s5_ok;
        rsp.at.frac <= s5_frac;
        rsp.at.ns   <= {s5_ns_hi + {HalfW{s5_negative}} + HalfW'(s5_carry), s5_ns_lo};
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !$isunknown(
      req
  ) && !$isunknown(
      map
  ))
  else $error("bdc_count_to_time: unknown request or map");

  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> ##6 rsp_valid)
  else $error("bdc_count_to_time: response not six cycles after its request");

  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> $past(req_valid, 6))
  else $error("bdc_count_to_time: response without a request");
`endif

endmodule
