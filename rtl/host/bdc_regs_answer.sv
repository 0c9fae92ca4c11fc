module bdc_regs_answer (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        access_valid,
    input  logic        access_write,
    // the group's decode of the access, valid with it
    input  logic        refused,
    input  logic [31:0] read_value,
    output logic        done,
    output logic [31:0] rdata,
    output logic        error
);

  // answer one cycle after the access, with zero data on a write or an error
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done  <= 1'b0;
      rdata <= '0;
      error <= 1'b0;
    end else begin
      done  <= access_valid;
      error <= access_valid && refused;
      rdata <= (access_valid && !access_write && !refused) ? read_value : '0;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({access_valid, done}))
  else $error("%m: unknown access");

  assert property (@(posedge clk) disable iff (!rst_n) access_valid |-> !$isunknown(
      {access_write, refused}
  ))
  else $error("%m: unknown access decode");

  assert property (@(posedge clk) disable iff (!rst_n) access_valid |=> done)
  else $error("%m: access without an answer");

  assert property (@(posedge clk) disable iff (!rst_n) done |-> $past(access_valid))
  else $error("%m: answer without an access");

  assert property (@(posedge clk) disable iff (!rst_n) error |-> rdata == '0)
  else $error("%m: data with an error");
`endif

endmodule
