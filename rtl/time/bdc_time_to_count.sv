module bdc_time_to_count #(
    parameter type map_t = bdc_pkg::bdc_time_map_t,
    parameter type req_t = bdc_pkg::bdc_time_to_count_req_t,
    parameter type rsp_t = bdc_pkg::bdc_time_to_count_rsp_t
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
  localparam int unsigned CountW = bdc_pkg::COUNT_W;
  localparam int unsigned SkewW = bdc_pkg::SKEW_W;
  localparam int unsigned RangeShift = 17;

  // The count offset is D(1 - x + x^2) with D the distance in nominal
  // periods and x the skew over 8 ns. The third-order term stays below
  // 1e-5 of a count inside the range, so it is left out.

  // stage 1, low nanoseconds of the distance
  logic                     s1_valid;
  logic                     s1_map_valid;
  logic        [ HalfW-1:0] s1_ns_lo;
  logic                     s1_borrow;
  logic        [ HalfW-1:0] s1_time_hi;
  logic        [ HalfW-1:0] s1_at_hi;
  logic        [      16:0] s1_frac_round;
  logic        [CountW-1:0] s1_count;
  logic signed [ SkewW-1:0] s1_skew;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid      <= 1'b0;
      s1_map_valid  <= 1'b0;
      s1_ns_lo      <= '0;
      s1_borrow     <= 1'b0;
      s1_time_hi    <= '0;
      s1_at_hi      <= '0;
      s1_frac_round <= '0;
      s1_count      <= '0;
      s1_skew       <= '0;
    end else begin
      s1_valid <= req_valid;
      if (req_valid) begin
        s1_map_valid <= map.valid;
        {s1_borrow, s1_ns_lo} <= {1'b0, req.ns[HalfW-1:0]} - {1'b0, map.at.ns[HalfW-1:0]};
        s1_time_hi <= req.ns[2*HalfW-1:HalfW];
        s1_at_hi <= map.at.ns[2*HalfW-1:HalfW];
        // half a count for rounding, less the map fraction
        s1_frac_round <= 17'h8000 - {4'h0, map.at.frac[HalfW-1:19]};
        s1_count <= map.count;
        s1_skew <= map.skew;
      end
    end
  end

  // stage 2, distance in 2^-16 counts and high nanoseconds
  logic [HalfW-RangeShift-1:0] s1_top;

  assign s1_top = s1_ns_lo[HalfW-1:RangeShift];

  logic                     s2_valid;
  logic                     s2_map_valid;
  logic                     s2_lo_fits;
  logic                     s2_lo_negative;
  logic        [ HalfW-1:0] s2_ns_hi;
  logic signed [ HalfW-1:0] s2_distance;
  logic        [CountW-1:0] s2_count;
  logic signed [ SkewW-1:0] s2_skew;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid       <= 1'b0;
      s2_map_valid   <= 1'b0;
      s2_lo_fits     <= 1'b0;
      s2_lo_negative <= 1'b0;
      s2_ns_hi       <= '0;
      s2_distance    <= '0;
      s2_count       <= '0;
      s2_skew        <= '0;
    end else begin
      s2_valid <= s1_valid;
      if (s1_valid) begin
        s2_map_valid   <= s1_map_valid;
        s2_lo_fits     <= (s1_top == '0) || (s1_top == '1);
        s2_lo_negative <= s1_ns_lo[HalfW-1];
        s2_ns_hi       <= s1_time_hi - s1_at_hi - HalfW'(s1_borrow);
        s2_distance    <= {s1_ns_lo[18:0], 13'h0} + {15'h0, s1_frac_round};
        s2_count       <= s1_count;
        s2_skew        <= s1_skew;
      end
    end
  end

  // stage 3, range and first-order products
  logic signed [15:0] s2_whole;
  logic signed [15:0] s2_skew_lo;
  logic signed [15:0] s2_skew_hi;
  logic [SkewW-1:25] s2_skew_top;

  assign s2_whole    = s2_distance[HalfW-1:16];
  assign s2_skew_lo  = {1'b0, s2_skew[14:0]};
  assign s2_skew_hi  = 16'($signed(s2_skew[SkewW-1:15]));
  assign s2_skew_top = s2_skew[SkewW-1:25];

  logic                     s3_valid;
  logic                     s3_ok;
  logic signed [ HalfW-1:0] s3_distance;
  logic signed [ HalfW-1:0] s3_product_lo;
  logic signed [ HalfW-1:0] s3_product_hi;
  logic        [CountW-1:0] s3_count;
  logic signed [      15:0] s3_skew_top;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid      <= 1'b0;
      s3_ok         <= 1'b0;
      s3_distance   <= '0;
      s3_product_lo <= '0;
      s3_product_hi <= '0;
      s3_count      <= '0;
      s3_skew_top   <= '0;
    end else begin
      s3_valid <= s2_valid;
      if (s2_valid) begin
        s3_ok <= s2_map_valid && s2_lo_fits && (s2_ns_hi == {HalfW{s2_lo_negative}})
                 && (s2_skew_top == '0 || s2_skew_top == '1);
        s3_distance <= s2_distance;
        s3_product_lo <= s2_whole * s2_skew_lo;
        s3_product_hi <= s2_whole * s2_skew_hi;
        s3_count <= s2_count;
        s3_skew_top <= s2_skew[SkewW-1:12];
      end
    end
  end

  // stage 4, first-order term in 2^-35 counts
  logic                     s4_valid;
  logic                     s4_ok;
  logic signed [ HalfW-1:0] s4_distance;
  logic signed [ HalfW-1:0] s4_first_order;
  logic        [CountW-1:0] s4_count;
  logic signed [      15:0] s4_skew_top;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid       <= 1'b0;
      s4_ok          <= 1'b0;
      s4_distance    <= '0;
      s4_first_order <= '0;
      s4_count       <= '0;
      s4_skew_top    <= '0;
    end else begin
      s4_valid <= s3_valid;
      if (s3_valid) begin
        s4_ok          <= s3_ok;
        s4_distance    <= s3_distance;
        s4_first_order <= s3_product_hi + (s3_product_lo >>> 15);
        s4_count       <= s3_count;
        s4_skew_top    <= s3_skew_top;
      end
    end
  end

  // stage 5, second-order product and first-order correction
  logic signed [15:0] s4_first_order_short;

  assign s4_first_order_short = s4_first_order[25:10];

  logic                     s5_valid;
  logic                     s5_ok;
  logic signed [ HalfW-1:0] s5_offset;
  logic signed [ HalfW-1:0] s5_second_order;
  logic        [CountW-1:0] s5_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid        <= 1'b0;
      s5_ok           <= 1'b0;
      s5_offset       <= '0;
      s5_second_order <= '0;
      s5_count        <= '0;
    end else begin
      s5_valid <= s4_valid;
      if (s4_valid) begin
        s5_ok           <= s4_ok;
        s5_offset       <= s4_distance - (s4_first_order >>> 4);
        s5_second_order <= s4_first_order_short * s4_skew_top;
        s5_count        <= s4_count;
      end
    end
  end

  // stages 6 and 7, round and add the map count
  logic                     s6_valid;
  logic                     s6_ok;
  logic signed [      15:0] s6_offset;
  logic        [CountW-1:0] s6_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6_valid  <= 1'b0;
      s6_ok     <= 1'b0;
      s6_offset <= '0;
      s6_count  <= '0;
    end else begin
      s6_valid <= s5_valid;
      if (s5_valid) begin
        s6_ok     <= s5_ok;
        s6_offset <= 16'((s5_offset + (s5_second_order >>> 17)) >>> 16);
        s6_count  <= s5_count;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
      rsp       <= '0;
    end else begin
      rsp_valid <= s6_valid;
      if (s6_valid) begin
        rsp.ok    <= s6_ok;
        rsp.count <= s6_count + CountW'(s6_offset);
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !$isunknown(
      req
  ) && !$isunknown(
      map
  ))
  else $error("bdc_time_to_count: unknown request or map");

  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> ##7 rsp_valid)
  else $error("bdc_time_to_count: response not seven cycles after its request");

  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> $past(req_valid, 7))
  else $error("bdc_time_to_count: response without a request");
`endif

endmodule
