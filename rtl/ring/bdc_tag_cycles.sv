module bdc_tag_cycles #(
    parameter int unsigned TAGS = 1024,
    parameter int unsigned WINDOW = 32,
    localparam int unsigned CountWidth = $clog2(TAGS + 1)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        enable,
    input  logic                        request_valid,
    input  logic [bdc_pkg::CYCLE_W-1:0] request_cycle,
    input  logic                        grant_valid,
    input  logic [bdc_pkg::CYCLE_W-1:0] grant_cycle,
    input  logic                        grant_bank,
    input  logic                        release_valid,
    // a released frame needs only its window index
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [bdc_pkg::CYCLE_W-1:0] release_cycle,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        release_bank,
    input  logic                        closed_valid,
    input  logic [bdc_pkg::CYCLE_W-1:0] closed_cycle,
    output logic                        complete_valid,
    output logic [bdc_pkg::CYCLE_W-1:0] complete_cycle,
    output logic [      CountWidth-1:0] bank_outstanding[2],
    output logic                        settled
);

  import bdc_pkg::*;

  localparam int unsigned IndexWidth = $clog2(WINDOW);

  logic [CountWidth-1:0] outstanding_q [WINDOW];
  logic [CountWidth-1:0] total_q;
  logic                  seeded_q;
  logic [   CYCLE_W-1:0] head_q;
  logic [   CYCLE_W-1:0] closed_next_q;
  logic                  head_done;
  logic [IndexWidth-1:0] grant_index;
  logic [IndexWidth-1:0] release_index;
  logic [IndexWidth-1:0] head_index;

  assign grant_index = grant_cycle[IndexWidth-1:0];
  assign release_index = release_cycle[IndexWidth-1:0];
  assign head_index = head_q[IndexWidth-1:0];

  // only the oldest cycle is looked at
  assign head_done = seeded_q && head_q != closed_next_q && outstanding_q[head_index] == '0;
  assign settled = !seeded_q || head_q == closed_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < WINDOW; i++) outstanding_q[i] <= '0;
      total_q <= '0;
      bank_outstanding[0] <= '0;
      bank_outstanding[1] <= '0;
    end else begin
      for (int i = 0; i < WINDOW; i++) begin
        outstanding_q[i] <= outstanding_q[i] +
            CountWidth'(grant_valid && grant_index == IndexWidth'(i)) -
            CountWidth'(release_valid && release_index == IndexWidth'(i));
      end
      total_q <= total_q + CountWidth'(grant_valid) - CountWidth'(release_valid);
      for (int b = 0; b < 2; b++) begin
        bank_outstanding[b] <= bank_outstanding[b] +
            CountWidth'(grant_valid && grant_bank == b[0]) -
            CountWidth'(release_valid && release_bank == b[0]);
      end
    end
  end

  // The numbering follows the first cycle seen after an idle, disabled ring,
  // because a new run starts at an unrelated cycle number.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seeded_q <= 1'b0;
      head_q <= '0;
      closed_next_q <= '0;
      complete_valid <= 1'b0;
      complete_cycle <= '0;
    end else begin
      complete_valid <= 1'b0;
      if (!seeded_q) begin
        if (closed_valid) begin
          seeded_q <= 1'b1;
          head_q <= closed_cycle;
          closed_next_q <= closed_cycle + 1'b1;
        end else if (request_valid) begin
          seeded_q <= 1'b1;
          head_q <= request_cycle;
          closed_next_q <= request_cycle;
        end
      end else begin
        if (closed_valid) closed_next_q <= closed_cycle + 1'b1;
        if (head_done) begin
          complete_valid <= 1'b1;
          complete_cycle <= head_q;
          head_q <= head_q + 1'b1;
        end else if (!enable && total_q == '0 && head_q == closed_next_q && !closed_valid &&
                     !request_valid) begin
          seeded_q <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic               completed_q;
  logic [CYCLE_W-1:0] last_complete_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      completed_q <= 1'b0;
      last_complete_q <= '0;
    end else if (complete_valid) begin
      completed_q <= 1'b1;
      last_complete_q <= complete_cycle;
    end else if (!seeded_q) begin
      completed_q <= 1'b0;
    end
  end

  // cycles complete in order within a run
  assert property (@(posedge clk) disable iff (!rst_n)
                   complete_valid && completed_q |-> complete_cycle == last_complete_q + 1'b1)
  else $error("bdc_tag_cycles: cycles completed out of order");

  assert property (@(posedge clk) disable iff (!rst_n)
                   seeded_q && closed_valid |-> closed_cycle == closed_next_q)
  else $error("bdc_tag_cycles: cycle closed out of order");

  assert property (@(posedge clk) disable iff (!rst_n)
                   seeded_q && grant_valid |-> grant_cycle - head_q < WINDOW &&
                       grant_cycle - closed_next_q < WINDOW)
  else
    $error(
        "bdc_tag_cycles: frame of cycle %0d outside the window of %0d or closed before %0d",
        grant_cycle,
        head_q,
        closed_next_q
    );

  // a frame refused a tag can be counted and released in the same cycle
  assert property (@(posedge clk) disable iff (!rst_n)
                   release_valid |->
                   (outstanding_q[release_index] != '0 ||
                    grant_valid && grant_index == release_index) &&
                   (total_q != '0 || grant_valid))
  else $error("bdc_tag_cycles: count underflow");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {request_valid, grant_valid, release_valid, closed_valid}
  ))
  else $error("bdc_tag_cycles: unknown control input");
`endif

endmodule
