module bdc_tx_gate_check #(
    parameter int unsigned Latency = 5,
    parameter int unsigned UpdateWindow = 5
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [   bdc_pkg::NS_W-1:0] now_ns,
    input logic [bdc_pkg::EPOCH_W-1:0] epoch,
    input logic [                31:0] guard_ns,
    input logic                        launch_accept,
    input logic [   bdc_pkg::NS_W-1:0] launch_ns,
    input logic [  bdc_pkg::LEN_W-1:0] launch_bytes,
    input logic                        commit_accept,
    input logic [  bdc_pkg::LEN_W-1:0] commit_bytes,
    input logic                        next_launch_valid,
    input logic [   bdc_pkg::NS_W-1:0] next_launch_ns,
    input logic                        gate_req_valid,
    input logic [  bdc_pkg::LEN_W-1:0] gate_req_bytes,
    input logic                        gate_rsp_valid,
    input logic                        gate_rsp_open
);

  import bdc_pkg::*;

  localparam int unsigned WideWidth = NS_W + 2;
  localparam logic [NS_W-1:0] OverheadBytes = NS_W'(FCS_BYTES) + NS_W'(PREAMBLE_BYTES) +
      NS_W'(IFG_BYTES);

  typedef struct packed {
    logic                 valid;
    logic                 allowed;
    logic [WideWidth-1:0] end_ns;
    logic [WideWidth-1:0] next_ns;
  } sample_t;

  function automatic logic [NS_W-1:0] wire_ns(input logic [LEN_W-1:0] bytes);
    logic [NS_W-1:0] padded;
    padded = (bytes < LEN_W'(MIN_FRAME_BYTES)) ? NS_W'(MIN_FRAME_BYTES) : NS_W'(bytes);
    return (padded + OverheadBytes) * NS_W'(GMII_PERIOD_NS);
  endfunction

  // The end of the port's frame is an instant, so a step or load of the time
  // moves the busy-until time with it. The tick of the step is taken as 2 ns,
  // the shortest, which leaves the busy time no earlier than the frame's end.
  // A launch accepted in the cycle of a step was decided on the old time.
  localparam logic [NS_W-1:0] StepTickNs = NS_W'(2);
  // a busy time this far behind is forgotten, before the differences wrap
  localparam longint ForgetNs = 64'sd1 <<< 40;

  logic [        NS_W-1:0] busy_ns;
  logic                    busy_valid;
  logic [        NS_W-1:0] now_q;
  logic [     EPOCH_W-1:0] epoch_q;
  logic [        NS_W-1:0] step_ns;
  logic [        NS_W-1:0] busy_present;
  logic [        NS_W-1:0] update_base;
  logic [        NS_W-1:0] update_from;
  logic [UpdateWindow-2:0] recent_update;

  assign step_ns = (epoch != epoch_q) ? now_ns - now_q - StepTickNs : '0;
  assign busy_present = busy_ns + step_ns;
  assign update_base = launch_accept ? launch_ns + step_ns : now_ns;
  assign update_from = (busy_valid && $signed(
      busy_present - update_base
  ) >= 0) ? busy_present : update_base;

  // busy-until time, updated in the cycle a launch or commit is accepted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_ns <= '0;
      busy_valid <= 1'b0;
      now_q <= '0;
      epoch_q <= '0;
      recent_update <= '0;
    end else begin
      now_q   <= now_ns;
      epoch_q <= epoch;
      busy_ns <= busy_present;
      if (launch_accept || commit_accept) begin
        busy_ns <= update_from + wire_ns(launch_accept ? launch_bytes : commit_bytes);
        busy_valid <= 1'b1;
      end else if (busy_valid && $signed(busy_present - now_ns) < -ForgetNs) begin
        busy_valid <= 1'b0;
      end
      recent_update <= {recent_update[UpdateWindow-3:0], launch_accept || commit_accept};
    end
  end

  // Times are compared as signed differences from now, so the check holds
  // across the wrap of system time. The port is idle until its first frame.
  logic [NS_W-1:0] busy_ahead;
  logic [NS_W-1:0] next_ahead;
  sample_t request;
  sample_t pipe[Latency];

  assign busy_ahead = busy_valid ? busy_present - now_ns : '1;
  assign next_ahead = next_launch_ns - now_ns;

  always_comb begin
    request.valid = gate_req_valid;
    request.allowed = next_launch_valid && !next_ahead[NS_W-1] &&
        !(launch_accept || commit_accept) && recent_update == '0;
    request.end_ns = WideWidth'(busy_ahead[NS_W-1] ? '0 : busy_ahead) +
        WideWidth'(wire_ns(gate_req_bytes)) + WideWidth'(guard_ns);
    request.next_ns = WideWidth'(next_ahead);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < Latency; i++) pipe[i] <= '0;
    end else begin
      pipe[0] <= request;
      for (int i = 1; i < Latency; i++) pipe[i] <= pipe[i-1];
    end
  end

  logic answer_matches;
  logic open_safe;

  assign answer_matches = gate_rsp_valid == pipe[Latency-1].valid;
  assign open_safe = !gate_rsp_open ||
      (pipe[Latency-1].valid && pipe[Latency-1].allowed &&
       pipe[Latency-1].end_ns <= pipe[Latency-1].next_ns);

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (answer_matches);
      assert (open_safe);
    end
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n) answer_matches)
  else $error("bdc_tx_gate_check: answer not %0d cycles after its request", Latency);

  assert property (@(posedge clk) disable iff (!rst_n) open_safe)
  else $error("bdc_tx_gate_check: gate open inside the guard band");
`endif

endmodule
