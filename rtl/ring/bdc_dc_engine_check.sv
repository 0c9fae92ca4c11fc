module bdc_dc_engine_check #(
    parameter type record_t = bdc_pkg::bdc_block_record_t,
    parameter type word_t = bdc_pkg::bdc_word_t,
    localparam int unsigned Records = 32,
    localparam int unsigned RecordIndexW = $clog2(Records),
    localparam int unsigned PositionW = 12
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // layout of each system frame as the builder wrote it
    input  logic                                record_valid,
    input  record_t                             record,
    // the return processor starts a returned system copy of a cycle
    input  logic                                query_valid,
    input  logic      [  bdc_pkg::CYCLE_W-1:0] query_cycle,
    output logic                                query_known,
    output logic      [bdc_pkg::BLOCK_BYTES_W-1:0] query_bytes,
    // its words from frame word 5 (bytes 20 to 23) on
    input  logic                                word_valid,
    // the byte count of the last word is not needed, the record gives the end
    /* verilator lint_off UNUSEDSIGNAL */
    input  word_t                               word,
    /* verilator lint_on UNUSEDSIGNAL */
    // structure of the block area as sent
    output logic                                result_valid,
    output logic                                result_ok
);

  import bdc_pkg::*;

  localparam int unsigned FirstWordByte = 20;

  // the last 32 system frames, by cycle
  logic                     known_q    [Records];
  logic [CYCLE_W-1:0]       cycle_q    [Records];
  logic                     time_q     [Records];
  logic [BLOCK_BYTES_W-1:0] bytes_q    [Records];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < Records; i++) begin
        known_q[i] <= 1'b0;
        cycle_q[i] <= '0;
        time_q[i] <= 1'b0;
        bytes_q[i] <= '0;
      end
    end else if (record_valid) begin
      known_q[record.cycle[RecordIndexW-1:0]] <= 1'b1;
      cycle_q[record.cycle[RecordIndexW-1:0]] <= record.cycle;
      time_q[record.cycle[RecordIndexW-1:0]] <= record.time_dgs;
      bytes_q[record.cycle[RecordIndexW-1:0]] <= record.bytes;
    end
  end

  // walk of one copy
  logic [RecordIndexW-1:0] index;
  logic                    active_q;
  logic                    time_dgs_q;
  logic [PositionW-1:0]    end_q;
  logic [PositionW-1:0]    position_q;
  logic [PositionW-1:0]    next_q;
  logic [DG_LEN_W-1:0]     out_len_q;
  logic [7:0]              in_low_q;
  logic                    good_q;

  assign index = query_cycle[RecordIndexW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_known <= 1'b0;
      query_bytes <= '0;
    end else if (query_valid) begin
      query_known <= known_q[index] && cycle_q[index] == query_cycle;
      query_bytes <= bytes_q[index];
    end
  end

  // fixed bytes of the two time datagrams, and the datagram chain after them
  logic [PositionW-1:0] byte_position [4];
  logic [7:0]           byte_value    [4];
  logic                 byte_bad;
  logic [DG_LEN_W-1:0]  out_len;
  logic [7:0]           in_low;
  logic                 chain_step;
  logic                 passed_end;

  always_comb begin
    byte_bad = 1'b0;
    out_len = out_len_q;
    in_low = in_low_q;
    chain_step = 1'b0;
    for (int b = 0; b < 4; b++) begin
      byte_position[b] = position_q + PositionW'(b);
      byte_value[b] = word.data[8*b+:8];
      if (byte_position[b] < end_q && byte_position[b] >= PositionW'(SOURCE_DG_OFFSET)) begin
        if (time_dgs_q && byte_position[b] < PositionW'(SOURCE_DG_OFFSET + 2 * TIME_DG_BYTES)) begin
          case (byte_position[b])
            12'd22, 12'd42: byte_bad |= byte_value[b] != CMD_REF_TIME && byte_value[b] != CMD_NOP;
            12'd23: byte_bad |= byte_value[b] != 8'h80;
            12'd26, 12'd27, 12'd46, 12'd47, 12'd29, 12'd30, 12'd31, 12'd49, 12'd50, 12'd51: begin
              byte_bad |= byte_value[b] != 8'h00;
            end
            12'd28, 12'd48: byte_bad |= byte_value[b] != 8'd8;
            12'd44, 12'd45: byte_bad |= byte_value[b] != 8'hFF;
            default: begin
            end
          endcase
        end else begin
          if (byte_position[b] == next_q + 12'd6) out_len[7:0] = byte_value[b];
          if (byte_position[b] == next_q + 12'd7) out_len[DG_LEN_W-1:8] = byte_value[b][2:0];
          if (byte_position[b] == next_q + 12'd8) in_low = byte_value[b];
          if (byte_position[b] == next_q + 12'd9) begin
            chain_step = 1'b1;
          end
        end
      end
    end
  end

  // the high byte of I is taken from the byte of the word that holds it
  logic [2:0] in_high;

  always_comb begin
    in_high = '0;
    for (int b = 0; b < 4; b++) begin
      if (byte_position[b] == next_q + 12'd9) begin
        in_high = byte_value[b][2:0];
      end
    end
  end

  logic [PositionW-1:0] step_next;

  assign step_next = next_q + 12'd12 + PositionW'(out_len) + PositionW'({in_high, in_low});
  assign passed_end = position_q + 12'd4 >= end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      time_dgs_q <= 1'b0;
      end_q <= '0;
      position_q <= '0;
      next_q <= '0;
      out_len_q <= '0;
      in_low_q <= '0;
      good_q <= 1'b0;
      result_valid <= 1'b0;
      result_ok <= 1'b0;
    end else begin
      result_valid <= 1'b0;
      if (query_valid) begin
        active_q <= 1'b1;
        time_dgs_q <= time_q[index];
        end_q <= PositionW'(SOURCE_DG_OFFSET) + PositionW'(bytes_q[index]);
        next_q <= PositionW'(SOURCE_DG_OFFSET) +
            (time_q[index] ? PositionW'(2 * TIME_DG_BYTES) : '0);
        position_q <= PositionW'(FirstWordByte);
        good_q <= known_q[index] && cycle_q[index] == query_cycle;
      end else if (active_q && word_valid) begin
        position_q <= position_q + 12'd4;
        out_len_q <= out_len;
        in_low_q <= in_low;
        if (chain_step) begin
          next_q <= step_next;
        end
        if (byte_bad) begin
          good_q <= 1'b0;
        end
        if (passed_end || word.eof) begin
          active_q <= 1'b0;
          result_valid <= 1'b1;
          result_ok <= good_q && !byte_bad && passed_end &&
              (chain_step ? step_next : next_q) == end_q;
        end
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {record_valid, query_valid, word_valid}
  ))
  else $error("bdc_dc_engine_check: unknown control input");

  assert property (@(posedge clk) disable iff (!rst_n)
                   record_valid |-> 32'(record.bytes) <= BLOCK_AREA_BYTES)
  else $error("bdc_dc_engine_check: block record past its area");

  assert property (@(posedge clk) disable iff (!rst_n) query_valid |-> !active_q)
  else $error("bdc_dc_engine_check: copy started before the last one ended");
`endif

endmodule
