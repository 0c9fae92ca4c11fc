module bdc_gmii_counter (
    input  logic                        clk,
    input  logic                        rst_n,
    output logic [bdc_pkg::COUNT_W-1:0] count,
    output logic [bdc_pkg::COUNT_W-1:0] gray
);

  logic [bdc_pkg::COUNT_W-1:0] count_next;

  assign count_next = count + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
      gray  <= '0;
    end else begin
      count <= count_next;
      gray  <= count_next ^ (count_next >> 1);
    end
  end

`ifndef SYNTHESIS
  logic counting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counting <= 1'b0;
    end else begin
      counting <= 1'b1;
    end
  end

  // gray output stays the code of the binary output
  assert property (@(posedge clk) disable iff (!rst_n) gray == (count ^ (count >> 1)))
  else $error("bdc_gmii_counter: gray and binary disagree");

  assert property (@(posedge clk) disable iff (!rst_n) counting |-> count == $past(count) + 1'b1)
  else $error("bdc_gmii_counter: count skipped");
`endif

endmodule
