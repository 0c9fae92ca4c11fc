module bdc_dc_engine_time #(
    parameter type return_t = bdc_pkg::bdc_dc_return_t,
    parameter type sample_t = bdc_pkg::bdc_servo_sample_t
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       ref_time,
    input  logic                                       running,
    input  logic                                       reference_ring,
    input  logic                                       broken,
    input  logic                                       reversed,
    // the engine's results in place: running, or a healing measurement
    input  logic                                       send,
    // paths held by the nodes, by the copy that reaches them
    input  logic                                       p_paths,
    input  logic                                       paths_written,
    input  logic                                       source_written,
    input  logic                                       from_reversed,
    input  logic                                       position_known,
    input  logic                    [bdc_pkg::NODE_W-1:0] position,
    // block area of each returned system copy
    input  logic                                       sys_return_valid,
    // the sample takes whole words
    /* verilator lint_off UNUSEDSIGNAL */
    input  bdc_pkg::bdc_word_t                         sys_return_word,
    /* verilator lint_on UNUSEDSIGNAL */
    // only the forwarded mark and the epoch are needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  return_t                                    sys_return_info,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                       time_dgs,
    output bdc_pkg::bdc_time_form_t                    time_form         [bdc_pkg::COPIES],
    output logic                                       sample_valid,
    output sample_t                                    sample,
    output logic                                       sample_hold
);

  import bdc_pkg::*;

  // reference time forms per copy, by the mode and the delays in place
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_dgs <= 1'b0;
      for (int c = 0; c < COPIES; c++) begin
        time_form[c] <= '0;
      end
    end else begin
      time_dgs <= ref_time && running && send;
      time_form[0].source <= reference_ring && p_paths;
      time_form[0].main <= !reference_ring && p_paths;
      if (reversed && !broken) begin
        time_form[1].source <= reference_ring && source_written;
        time_form[1].main <= 1'b1;
      end else if (from_reversed) begin
        // nodes k+1 to N keep their path from S after a break in reversed mode
        time_form[1].source <= reference_ring && source_written && position_known &&
            position == '0;
        time_form[1].main <= 1'b1;
      end else begin
        time_form[1].source <= reference_ring && paths_written && position == '0;
        time_form[1].main <= paths_written;
      end
    end
  end

  // servo samples from the returned system copies that carried the source
  // datagram as REF_TIME and were written by node 1
  logic [4:0]         sys_word_q;
  logic               sys_take_q;
  logic [7:0]         source_command_q;
  logic [31:0]        ref_low_q;
  logic [31:0]        main_low_q;
  logic [15:0]        source_wkc_q;
  logic [EPOCH_W-1:0] sys_epoch_q;
  logic               sys_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sys_word_q <= '0;
      sys_take_q <= 1'b0;
      source_command_q <= '0;
      ref_low_q <= '0;
      main_low_q <= '0;
      source_wkc_q <= '0;
      sys_epoch_q <= '0;
      sys_end_q <= 1'b0;
    end else begin
      sys_end_q <= 1'b0;
      if (sys_return_valid) begin
        sys_word_q <= sys_word_q + 1'b1;
        if (sys_return_word.sof) begin
          sys_word_q <= 5'd1;
          sys_take_q <= !sys_return_info.forwarded && time_dgs;
          sys_epoch_q <= sys_return_info.epoch;
          source_command_q <= sys_return_word.data[23:16];
        end
        if (!sys_return_word.sof) begin
          case (sys_word_q)
            5'd3: ref_low_q <= sys_return_word.data;
            5'd5: source_wkc_q <= sys_return_word.data[15:0];
            5'd8: main_low_q <= sys_return_word.data;
            default: begin
            end
          endcase
        end
        if (sys_return_word.eof) begin
          sys_end_q <= sys_word_q >= 5'd8;
        end
      end
    end
  end

  // the copy that reaches node 1 of the reference ring carries the source
  // datagram as REF_TIME
  logic source_reaches_first;

  always_comb begin
    if (reversed && !broken) begin
      source_reaches_first = source_written;
    end else if (broken && from_reversed && position_known && position == '0) begin
      source_reaches_first = source_written;
    end else if (broken && !from_reversed && (!position_known || position == '0)) begin
      // held until the break is placed, since it may lie in segment 0
      source_reaches_first = paths_written;
    end else begin
      source_reaches_first = p_paths;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid <= 1'b0;
      sample <= '0;
      sample_hold <= 1'b1;
    end else begin
      sample_valid <= sys_end_q && sys_take_q && source_command_q == CMD_REF_TIME &&
          source_wkc_q != '0 && reference_ring;
      sample.offset <= {ref_low_q - main_low_q, 8'b0};
      sample.epoch <= sys_epoch_q;
      sample_hold <= !time_dgs || (reference_ring && !source_reaches_first);
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ref_time, running, reference_ring, broken, reversed, send, sys_return_valid}
  ))
  else $error("bdc_dc_engine_time: unknown control input");

  assert property (@(posedge clk) disable iff (!rst_n)
                   sample_valid |-> reference_ring && $past(sys_take_q && sys_end_q))
  else $error("bdc_dc_engine_time: sample from a copy without time datagrams");
`endif

endmodule
