module bdc_image_mem #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type req_t = bdc_pkg::bdc_image_req_t,
    parameter type rsp_t = bdc_pkg::bdc_image_rsp_t,
    parameter type status_t = bdc_pkg::bdc_frame_status_t,
    parameter type cycle_event_t = bdc_pkg::bdc_cycle_event_t
) (
    input  logic                                clk,
    input  logic                                rst_n,
    output logic                                ready,
    // image port: output image back bank
    input  logic                                core_out_req_valid,
    output logic                                core_out_req_ready,
    input  req_t                                core_out_req,
    output logic                                core_out_rsp_valid,
    output rsp_t                                core_out_rsp,
    input  logic                                core_out_busy,
    output logic                                core_out_swap_due,
    // image port: input image front bank, status words and counters
    input  logic                                core_in_req_valid,
    output logic                                core_in_req_ready,
    input  req_t                                core_in_req,
    input  logic                                core_in_req_status,
    output logic                                core_in_rsp_valid,
    output rsp_t                                core_in_rsp,
    input  logic                                core_in_busy,
    output logic                                core_in_swap_due,
    // frame builder: output image front bank
    input  logic                                builder_req_valid,
    output logic                                builder_req_ready,
    input  req_t                                builder_req,
    output logic                                builder_rsp_valid,
    output rsp_t                                builder_rsp,
    // return processor: input image back bank and status words
    input  logic                                return_req_valid,
    output logic                                return_req_ready,
    input  req_t                                return_req,
    output logic                                return_rsp_valid,
    output rsp_t                                return_rsp,
    input  logic                                status_valid,
    output logic                                status_ready,
    input  logic         [ bdc_pkg::SLOT_W-1:0] status_slot,
    input  status_t                             status,
    // output swap
    input  logic                                commit,
    output logic                                commit_pending,
    input  logic                                output_swap_valid,
    // the swap point carries no field that the image needs
    /* verilator lint_off UNUSEDSIGNAL */
    input  cycle_event_t                        output_swap,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                output_bank,
    output logic                                output_copy_busy,
    // input swap at cycle completion
    input  logic                                input_swap_valid,
    output logic                                input_swap_ready,
    // of the completion event only the cycle number is kept
    /* verilator lint_off UNUSEDSIGNAL */
    input  cycle_event_t                        input_swap,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                input_bank,
    output logic                                input_copy_busy,
    output logic         [bdc_pkg::CYCLE_W-1:0] input_cycle,
    output logic         [                31:0] input_swaps
);

  import bdc_pkg::*;

  // the reserved top of the status word is not stored
  localparam status_t StatusNone = '0;
  localparam int unsigned StatusBits = $bits(status_t) - $bits(StatusNone.reserved);
  localparam int unsigned StatusLines = Cfg.slots * WORD_BYTES / LINE_BYTES;
  localparam int unsigned WordsPerLine = LINE_BYTES / WORD_BYTES;
  localparam int unsigned StatusLineWidth = $clog2(StatusLines);
  localparam int unsigned WordWidth = $clog2(WordsPerLine);

  // output swap control
  logic out_commit_q;
  logic out_due_q;
  logic out_pending_q;
  logic out_swap_done;
  logic out_ready;

  // The swap becomes due in the cycle after its swap point, so no input
  // reaches a ready or the due output.
  assign core_out_swap_due = out_due_q;

  // The image port refuses output writes on this flag, so it is held in a
  // flop of its own rather than as the OR of the commit and due flags.
  assign commit_pending = out_pending_q;

  // A commit while one is pending has no further effect, so a swap point
  // never finds a commit while the previous swap is still due.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_commit_q  <= 1'b0;
      out_due_q     <= 1'b0;
      out_pending_q <= 1'b0;
    end else begin
      if (output_swap_valid && out_commit_q) begin
        out_due_q    <= 1'b1;
        out_commit_q <= 1'b0;
      end else if (out_swap_done) begin
        out_due_q     <= 1'b0;
        out_pending_q <= 1'b0;
      end else if (commit && !out_due_q) begin
        out_commit_q  <= 1'b1;
        out_pending_q <= 1'b1;
      end
    end
  end

  // input swap control
  logic               in_due_q;
  logic [CYCLE_W-1:0] in_next_cycle_q;
  logic [CYCLE_W-1:0] in_cycle_q;
  logic [       31:0] in_swaps_q;
  logic               in_swap_done;
  logic               in_ready;
  logic               in_swap_take;
  logic               in_waiting_q;
  logic               return_hold;

  assign input_swap_ready = in_ready && !in_due_q;
  assign in_swap_take = input_swap_valid && input_swap_ready;
  assign core_in_swap_due = in_due_q;
  assign input_cycle = in_cycle_q;
  assign input_swaps = in_swaps_q;

  // A completion that had to wait for the previous swap keeps the return
  // processor held in the cycle it is taken, so back-to-back swaps leave no
  // gap in which the next cycle's writes could land in the old back bank.
  assign return_hold = in_due_q || in_waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_waiting_q <= 1'b0;
    end else begin
      in_waiting_q <= input_swap_valid && !in_swap_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_due_q        <= 1'b0;
      in_next_cycle_q <= '0;
      in_cycle_q      <= '0;
      in_swaps_q      <= '0;
    end else if (in_swap_take) begin
      in_due_q        <= 1'b1;
      in_next_cycle_q <= input_swap.cycle;
    end else if (in_swap_done) begin
      in_due_q   <= 1'b0;
      in_cycle_q <= in_next_cycle_q;
      in_swaps_q <= in_swaps_q + 1'b1;
    end
  end

  // output image, whose front reads never bypass the RAM
  /* verilator lint_off PINCONNECTEMPTY */
  bdc_image_banks #(
      .Cfg  (Cfg),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_output (
      .clk             (clk),
      .rst_n           (rst_n),
      .ready           (out_ready),
      .back_req_valid  (core_out_req_valid),
      .back_req_ready  (core_out_req_ready),
      .back_req        (core_out_req),
      .back_hold       (1'b0),
      .back_rsp_valid  (core_out_rsp_valid),
      .back_rsp        (core_out_rsp),
      .front_req_valid (builder_req_valid),
      .front_req_ready (builder_req_ready),
      .front_req       (builder_req),
      .front_req_bypass(1'b0),
      .front_hold      (core_out_swap_due),
      .front_rsp_valid (builder_rsp_valid),
      .front_rsp       (builder_rsp),
      .front_rsp_bypass(),
      .front_rsp_line  (),
      .swap_due        (out_due_q),
      .swap_blocked    (core_out_busy),
      .swap_done       (out_swap_done),
      .front_bank      (output_bank),
      .copy_busy       (output_copy_busy)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // input image, with the status lines passed beside the RAM reads
  logic                    in_rsp_valid;
  rsp_t                    in_rsp;
  logic                    in_rsp_bypass;
  logic [IMAGE_LINE_W-1:0] in_rsp_line;

  bdc_image_banks #(
      .Cfg  (Cfg),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_input (
      .clk             (clk),
      .rst_n           (rst_n),
      .ready           (in_ready),
      .back_req_valid  (return_req_valid),
      .back_req_ready  (return_req_ready),
      .back_req        (return_req),
      .back_hold       (return_hold),
      .back_rsp_valid  (return_rsp_valid),
      .back_rsp        (return_rsp),
      .front_req_valid (core_in_req_valid),
      .front_req_ready (core_in_req_ready),
      .front_req       (core_in_req),
      .front_req_bypass(core_in_req_status),
      .front_hold      (1'b0),
      .front_rsp_valid (in_rsp_valid),
      .front_rsp       (in_rsp),
      .front_rsp_bypass(in_rsp_bypass),
      .front_rsp_line  (in_rsp_line),
      .swap_due        (in_due_q),
      .swap_blocked    (core_in_busy),
      .swap_done       (in_swap_done),
      .front_bank      (input_bank),
      .copy_busy       (input_copy_busy)
  );

  assign ready = out_ready && in_ready;

  // status words, written into the back set and copied whole at the swap
  logic [StatusBits-1:0] status_back_q [Cfg.slots];
  logic [StatusBits-1:0] status_front_q[Cfg.slots];

  assign status_ready = in_ready && !return_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < Cfg.slots; s++) begin
        status_back_q[s]  <= '0;
        status_front_q[s] <= '0;
      end
    end else begin
      if (status_valid && status_ready) begin
        status_back_q[status_slot] <= StatusBits'(status);
      end
      if (in_swap_done) begin
        status_front_q <= status_back_q;
      end
    end
  end

  // status line read: four words, or the counter line after them
  logic [LINE_W-1:0] status_line;
  logic [StatusLineWidth-1:0] status_index;

  assign status_index = in_rsp_line[StatusLineWidth-1:0];

  always_comb begin
    status_line = '0;
    if (32'(in_rsp_line) < StatusLines) begin
      for (int unsigned w = 0; w < WordsPerLine; w++) begin
        status_line[w*WORD_W+:WORD_W] = WORD_W'(status_front_q[{status_index, WordWidth'(w)}]);
      end
    end else if (32'(in_rsp_line) == StatusLines) begin
      status_line[WORD_W-1:0] = in_cycle_q;
      status_line[2*WORD_W-1:WORD_W] = in_swaps_q;
    end
  end

  assign core_in_rsp_valid = in_rsp_valid;
  assign core_in_rsp.rdata = in_rsp_bypass ? status_line : in_rsp.rdata;

`ifndef SYNTHESIS
  initial begin
    assert ($bits(status_t) == WORD_W && StatusBits < WORD_W)
    else $fatal(1, "bdc_image_mem: status word layout");
    assert (Cfg.slots == (1 << (StatusLineWidth + WordWidth)))
    else $fatal(1, "bdc_image_mem: slots must fill whole status lines");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   status_valid && !status_ready |=> status_valid)
  else $error("bdc_image_mem: status write withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n)
                   status_valid |-> StatusBits'(status) == status[StatusBits-1:0] &&
                   status[WORD_W-1:StatusBits] == '0)
  else $error("bdc_image_mem: status word with reserved bits set");

  assert property (@(posedge clk) disable iff (!rst_n)
                   input_swap_valid && !input_swap_ready |=> input_swap_valid)
  else $error("bdc_image_mem: input swap withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) in_swap_done |-> in_due_q)
  else $error("bdc_image_mem: input swap without a request");

  assert property (@(posedge clk) disable iff (!rst_n) out_swap_done |-> out_due_q)
  else $error("bdc_image_mem: output swap without a commit");

  assert property (@(posedge clk) disable iff (!rst_n) !(out_commit_q && out_due_q))
  else $error("bdc_image_mem: commit taken while a swap is due");

  assert property (@(posedge clk) disable iff (!rst_n) out_pending_q == (out_commit_q || out_due_q))
  else $error("bdc_image_mem: COMMIT_PENDING differs from the commit and due flags");

  assert property (@(posedge clk) disable iff (!rst_n)
                   return_hold |-> !(return_req_valid && return_req_ready) &&
                   !(status_valid && status_ready))
  else $error("bdc_image_mem: return write taken while the input image swaps");

  assert property (@(posedge clk) disable iff (!rst_n)
                   core_out_swap_due |-> !(builder_req_valid && builder_req_ready))
  else $error("bdc_image_mem: builder read taken while the output image swaps");
`endif

endmodule
