module bdc_dc_engine_frame #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type job_t = bdc_pkg::bdc_dc_job_t,
    parameter type tag_alloc_req_t = bdc_pkg::bdc_tag_alloc_req_t,
    parameter type tag_alloc_rsp_t = bdc_pkg::bdc_tag_alloc_rsp_t,
    parameter type acyclic_req_t = bdc_pkg::bdc_acyclic_req_t,
    parameter type launch_report_t = bdc_pkg::bdc_launch_report_t,
    localparam int unsigned Nodes = Cfg.nodes,
    localparam int unsigned NodeIndexW = $clog2(Nodes + 2)
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       ring,
    // the ring settings also serve the other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  bdc_pkg::bdc_ring_ctrl_t                    ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    [            15:0] ref_address,
    input  logic                                       table_bank,
    // frame jobs
    input  logic                                       job_valid,
    output logic                                       job_ready,
    input  job_t                                       job,
    // values of a write job, valid in the cycle after the read
    output logic                                       value_read,
    output logic                    [  NodeIndexW-1:0] value_node,
    input  logic                    [            31:0] value_delay,
    input  logic                    [            63:0] value_offset,
    input  logic                                       value_hold,
    // tag tracker
    output logic                                       tag_req_valid,
    input  logic                                       tag_req_ready,
    output tag_alloc_req_t                             tag_req,
    input  logic                                       tag_rsp_valid,
    input  tag_alloc_rsp_t                             tag_rsp,
    // acyclic gate and transmit muxes
    output logic                                       gate_valid,
    input  logic                                       gate_ready,
    output acyclic_req_t                               gate_frame,
    input  logic                    [bdc_pkg::COPIES-1:0] read_valid,
    output logic                    [bdc_pkg::COPIES-1:0] read_ready,
    input  logic                    [             8:0] read_word      [bdc_pkg::COPIES],
    output logic                    [bdc_pkg::COPIES-1:0] data_valid,
    output bdc_pkg::bdc_word_t                         data           [bdc_pkg::COPIES],
    // launch reports seen by the tracker
    input  logic                    [bdc_pkg::COPIES-1:0] report_taken,
    input  launch_report_t                             report         [bdc_pkg::COPIES],
    // the frame has left, or could not be sent
    output logic                                       sent_valid,
    output logic                                       sent_ok,
    output logic                    [bdc_pkg::TAG_W-1:0] sent_tag,
    output logic                    [bdc_pkg::GEN_W-1:0] sent_gen,
    output logic                    [bdc_pkg::COUNT_W-1:0] sent_count,
    output job_t                                       sent_job,
    input  logic                                       hold_off,
    // the ring stopped running, so an offer that is not taken is withdrawn
    input  logic                                       withdraw
);

  import bdc_pkg::*;

  localparam int unsigned FrameWords = 256;
  localparam int unsigned WordIndexW = $clog2(FrameWords);
  localparam int unsigned HalfW = 16;
  localparam int unsigned HeaderHalves = (ETH_HEADER_BYTES + FB_HEADER_BYTES) / 2;
  localparam int unsigned HalfIndexW = WordIndexW + 1;

  typedef enum logic [2:0] {
    FRAME_IDLE,
    FRAME_TAG,
    FRAME_BUILD,
    FRAME_OFFER,
    FRAME_WAIT,
    FRAME_DONE
  } frame_e;

  typedef enum logic [1:0] {
    PART_HEADER,
    PART_DATAGRAM,
    PART_PAD
  } part_e;

  frame_e                     state_q;
  part_e                      part_q;
  job_t                       job_q;
  tag_alloc_rsp_t             tag_q;
  logic                       tag_sent_q;
  logic     [HalfIndexW-1:0] half_q;
  logic     [HalfIndexW-1:0] last_half_q;
  logic     [            4:0] datagram_q;
  logic                       second_q;
  logic     [            4:0] dg_half_q;
  logic     [   DG_LEN_W-1:0] area_q;
  logic     [      HalfW-1:0] low_half_q;
  logic                       launched_q;
  logic     [    COUNT_W-1:0] count_q;
  logic     [     LEN_W-1:0] frame_bytes;

  // datagram shape of each job kind: command, register, output and input bytes
  logic     [            7:0] dg_command;
  logic     [           15:0] dg_register;
  logic     [            4:0] dg_out;
  logic     [            4:0] dg_in;
  logic     [            5:0] dg_bytes;
  logic     [             4:0] dg_halves;
  logic                       two_datagrams;

  always_comb begin
    two_datagrams = 1'b0;
    dg_command = CMD_CFG_RD;
    dg_register = 16'h0020;
    dg_out = '0;
    dg_in = '0;
    case (job_q.kind)
      DC_JOB_LATCH: begin
        dg_command = CMD_LATCH;
        dg_register = '0;
      end
      DC_JOB_READ_FIRST: dg_in = 5'd16;
      DC_JOB_READ_LATCH: dg_in = 5'd8;
      DC_JOB_READ_RATE: dg_in = 5'd4;
      DC_JOB_READ_TIME: begin
        dg_register = 16'h0030;
        dg_in = 5'd16;
      end
      DC_JOB_WRITE_PATH: begin
        dg_command = CMD_CFG_WR;
        dg_register = 16'h0040;
        dg_out = 5'd6;
      end
      DC_JOB_HOLD: begin
        dg_command = CMD_CFG_WR;
        dg_register = 16'h0044;
        dg_out = 5'd2;
      end
      default: begin
        two_datagrams = 1'b1;
        dg_command = CMD_CFG_WR;
        dg_register = second_q ? 16'h0040 : 16'h0038;
        dg_out = second_q ? 5'd6 : 5'd8;
      end
    endcase
    dg_bytes = 6'd12 + 6'(dg_out) + 6'(dg_in);
    dg_halves = 5'(dg_bytes >> 1);
  end

  // header fields
  logic [15:0] tag_word;
  logic [15:0] area_word;
  logic [15:0] header_half;

  assign tag_word  = {ring, 1'b0, tag_q.gen, tag_q.tag};
  assign area_word = {5'b0, area_q};

  always_comb begin
    header_half = '0;
    case (half_q[3:0])
      4'd0: header_half = {ctrl.destination_mac[39:32], ctrl.destination_mac[47:40]};
      4'd1: header_half = {ctrl.destination_mac[23:16], ctrl.destination_mac[31:24]};
      4'd2: header_half = {ctrl.destination_mac[7:0], ctrl.destination_mac[15:8]};
      4'd3: header_half = {ctrl.source_mac[39:32], ctrl.source_mac[47:40]};
      4'd4: header_half = {ctrl.source_mac[23:16], ctrl.source_mac[31:24]};
      4'd5: header_half = {ctrl.source_mac[7:0], ctrl.source_mac[15:8]};
      4'd6: header_half = {ctrl.ethertype[7:0], ctrl.ethertype[15:8]};
      4'd7: header_half = tag_word;
      4'd9: header_half = area_word;
      default: header_half = '0;
    endcase
  end

  // datagram halfwords
  logic [NodeIndexW-1:0] node;
  logic [          15:0] node_address;
  logic                  last_datagram;
  logic [          15:0] datagram_half;
  logic [           4:0] data_half;
  logic [          95:0] write_data;
  logic [         127:0] write_halves;

  assign node = job_q.first_node + NodeIndexW'(datagram_q);
  assign node_address = ref_address + 16'(node) - 16'd1;
  assign last_datagram = datagram_q == job_q.count - 1'b1 && (!two_datagrams || second_q);
  assign data_half = dg_half_q - 5'd5;

  // The values are kept as read, because the register window and the
  // updates read the table again while the datagram is built.
  logic        value_read_q;
  logic [31:0] value_delay_q;
  logic [63:0] value_offset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value_read_q <= 1'b0;
      value_delay_q <= '0;
      value_offset_q <= '0;
    end else begin
      value_read_q <= value_read;
      if (value_read_q) begin
        value_delay_q <= value_delay;
        value_offset_q <= value_offset;
      end
    end
  end

  always_comb begin
    write_data = {32'b0, value_offset_q};
    if (job_q.kind == DC_JOB_HOLD) begin
      write_data = 96'h1;
    end else if (second_q || job_q.kind == DC_JOB_WRITE_PATH) begin
      write_data = {48'b0, 15'b0, value_hold, value_delay_q};
    end
  end
  // padded to eight halves, so that every index of the walk is in range
  assign write_halves = {32'h0, write_data};

  always_comb begin
    datagram_half = '0;
    case (dg_half_q)
      5'd0: datagram_half = {!last_datagram, 7'b0, dg_command};
      5'd1: datagram_half = job_q.kind == DC_JOB_LATCH ? 16'h0000 : node_address;
      5'd2: datagram_half = dg_register;
      5'd3: datagram_half = 16'(dg_out);
      5'd4: datagram_half = 16'(dg_in);
      default: begin
        if (data_half < (dg_out >> 1)) begin
          datagram_half = write_halves[16*data_half[2:0]+:16];
        end
      end
    endcase
  end

  // The values of the node are read as its first datagram starts, by the
  // write jobs alone. A read frame is built while the results of the frames
  // before it update the table, which has one read port.
  assign value_read = state_q == FRAME_BUILD && part_q == PART_DATAGRAM && dg_half_q == '0 &&
      !second_q && job_q.kind inside {DC_JOB_WRITE, DC_JOB_WRITE_PATH};
  assign value_node = node;

  logic [HalfW-1:0] half_data;
  logic             half_write;

  always_comb begin
    half_data = '0;
    if (part_q == PART_HEADER) begin
      half_data = header_half;
    end else if (part_q == PART_DATAGRAM) begin
      half_data = datagram_half;
    end
  end
  assign half_write = state_q == FRAME_BUILD;

  always_comb begin
    frame_bytes = LEN_W'(ETH_HEADER_BYTES + FB_HEADER_BYTES) + LEN_W'(area_q);
  end

  // area length of the whole job, at most 16 nodes of 38 bytes
  logic [DG_LEN_W-1:0] job_area;

  assign job_area = DG_LEN_W'(node_bytes_of(job.kind)) * DG_LEN_W'(job.count);

  function automatic logic [5:0] node_bytes_of(input bdc_dc_job_kind_e kind);
    case (kind)
      DC_JOB_LATCH: return 6'd12;
      DC_JOB_READ_FIRST: return 6'd28;
      DC_JOB_READ_LATCH: return 6'd20;
      DC_JOB_READ_RATE: return 6'd16;
      DC_JOB_READ_TIME: return 6'd28;
      DC_JOB_WRITE_PATH: return 6'd18;
      DC_JOB_HOLD: return 6'd14;
      default: return 6'd38;
    endcase
  endfunction

  assign job_ready = state_q == FRAME_IDLE && !hold_off;

  // tag request for one port, with the bank active when the job was taken
  logic bank_q;

  always_comb begin
    tag_req = '0;
    tag_req.kind = KIND_DC;
    tag_req.bank = bank_q;
    tag_req.expected = job_q.port ? COPIES'(2) : COPIES'(1);
  end
  assign tag_req_valid = state_q == FRAME_TAG && !tag_sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FRAME_IDLE;
      part_q <= PART_HEADER;
      job_q <= '0;
      bank_q <= 1'b0;
      tag_q <= '0;
      tag_sent_q <= 1'b0;
      half_q <= '0;
      last_half_q <= '0;
      datagram_q <= '0;
      second_q <= 1'b0;
      dg_half_q <= '0;
      area_q <= '0;
      low_half_q <= '0;
      launched_q <= 1'b0;
      count_q <= '0;
    end else begin
      case (state_q)
        FRAME_IDLE: begin
          if (job_valid && !hold_off) begin
            job_q <= job;
            bank_q <= table_bank;
            area_q <= job_area;
            tag_sent_q <= 1'b0;
            state_q <= FRAME_TAG;
          end
        end
        FRAME_TAG: begin
          if (tag_req_valid && tag_req_ready) begin
            tag_sent_q <= 1'b1;
          end
          if (tag_rsp_valid) begin
            tag_q <= tag_rsp;
            half_q <= '0;
            part_q <= PART_HEADER;
            datagram_q <= '0;
            second_q <= 1'b0;
            dg_half_q <= '0;
            last_half_q <= HalfIndexW'(((frame_bytes < LEN_W'(MIN_FRAME_BYTES)) ?
                                        LEN_W'(MIN_FRAME_BYTES) : frame_bytes) >> 1) - 1'b1;
            state_q <= tag_rsp.ok ? FRAME_BUILD : FRAME_DONE;
            launched_q <= 1'b0;
          end
        end
        FRAME_BUILD: begin
          half_q <= half_q + 1'b1;
          if (!half_q[0]) begin
            low_half_q <= half_data;
          end
          if (part_q == PART_HEADER && half_q == HalfIndexW'(HeaderHalves - 1)) begin
            part_q <= PART_DATAGRAM;
          end
          if (part_q == PART_DATAGRAM) begin
            dg_half_q <= dg_half_q + 1'b1;
            if (dg_half_q == dg_halves - 1'b1) begin
              dg_half_q <= '0;
              if (last_datagram) begin
                part_q <= PART_PAD;
              end else if (two_datagrams && !second_q) begin
                second_q <= 1'b1;
              end else begin
                second_q <= 1'b0;
                datagram_q <= datagram_q + 1'b1;
              end
            end
          end
          if (half_q == last_half_q) begin
            state_q <= FRAME_OFFER;
          end
        end
        FRAME_OFFER: begin
          if (gate_ready) begin
            state_q <= FRAME_WAIT;
          end else if (withdraw) begin
            state_q <= FRAME_DONE;
          end
        end
        FRAME_WAIT: begin
          for (int c = 0; c < COPIES; c++) begin
            if (report_taken[c] && report[c].tag == tag_q.tag && report[c].gen == tag_q.gen) begin
              launched_q <= report[c].launched;
              count_q <= report[c].sfd_count;
              state_q <= FRAME_DONE;
            end
          end
        end
        FRAME_DONE: begin
          state_q <= FRAME_IDLE;
        end
        default: state_q <= FRAME_IDLE;
      endcase
    end
  end

  assign sent_valid = state_q == FRAME_DONE;
  assign sent_ok = launched_q && tag_q.ok;
  assign sent_tag = tag_q.tag;
  assign sent_gen = tag_q.gen;
  assign sent_count = count_q;
  assign sent_job = job_q;

  // offered to the gate on the job's port alone
  assign gate_valid = state_q == FRAME_OFFER;
  always_comb begin
    gate_frame = '0;
    gate_frame.ports = job_q.port ? COPIES'(2) : COPIES'(1);
    gate_frame.bytes = frame_bytes;
    gate_frame.tag = tag_q.tag;
    gate_frame.gen = tag_q.gen;
  end

  // A frame of an odd number of halfwords ends with a word of one halfword,
  // which is written with a zero upper half.

  // frame memory, read by the port that sends the frame; each port's read is
  // registered first, so its ready depends on no input
  logic [WordIndexW-1:0] read_address;
  logic                  memory_read;
  logic [    WORD_W-1:0] memory_data;
  logic [   COPIES-1:0] grant;
  logic [   COPIES-1:0] grant_q;
  logic [   COPIES-1:0] grant_qq;
  logic [WordIndexW-1:0] read_word_q;
  logic [WordIndexW-1:0] read_word_qq;
  logic [   COPIES-1:0] request_q;
  logic [WordIndexW-1:0] request_word_q[COPIES];

  assign grant = request_q[0] ? COPIES'(1) : request_q;
  assign read_ready = ~request_q | grant;
  assign memory_read = |grant;
  assign read_address = grant[1] ? request_word_q[1] : request_word_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
      for (int c = 0; c < COPIES; c++) begin
        request_word_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < COPIES; c++) begin
        if (read_valid[c] && read_ready[c]) begin
          request_q[c] <= 1'b1;
          request_word_q[c] <= WordIndexW'(read_word[c]);
        end else if (grant[c]) begin
          request_q[c] <= 1'b0;
        end
      end
    end
  end

  bdc_ram_1r1w #(
      .DEPTH(FrameWords),
      .WIDTH(WORD_W)
  ) u_frame (
      .clk  (clk),
      .rst_n(rst_n),
      .read (memory_read),
      .raddr(read_address),
      .rdata(memory_data),
      .write(half_write && (half_q[0] || half_q == last_half_q)),
      .waddr(WordIndexW'(half_q >> 1)),
      .wdata(half_q[0] ? {half_data, low_half_q} : {16'h0000, half_data})
  );

  logic [WORD_W-1:0] memory_data_q;
  logic [WordIndexW-1:0] last_word;

  assign last_word = WordIndexW'(last_half_q >> 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q <= '0;
      grant_qq <= '0;
      read_word_q <= '0;
      read_word_qq <= '0;
      memory_data_q <= '0;
    end else begin
      grant_q <= grant;
      grant_qq <= grant_q;
      read_word_q <= read_address;
      read_word_qq <= read_word_q;
      memory_data_q <= memory_data;
    end
  end

  for (genvar c = 0; c < COPIES; c++) begin : g_data
    assign data_valid[c] = grant_qq[c];
    always_comb begin
      data[c] = '0;
      data[c].data = memory_data_q;
      data[c].bytes = 3'd4;
      data[c].sof = read_word_qq == '0;
      data[c].eof = read_word_qq == last_word;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {job_valid, tag_req_ready, tag_rsp_valid, gate_ready, read_valid, report_taken, hold_off,
       withdraw}
  ))
  else $error("bdc_dc_engine_frame: unknown control input");

  assert property (@(posedge clk) disable iff (!rst_n)
                   tag_req_valid && !tag_req_ready |=> tag_req_valid && $stable(tag_req))
  else $error("bdc_dc_engine_frame: tag request withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n)
                   gate_valid && !gate_ready && !withdraw |=> gate_valid && $stable(gate_frame))
  else $error("bdc_dc_engine_frame: gate offer withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n)
                   gate_valid && !gate_ready && withdraw |=> sent_valid && !sent_ok)
  else $error("bdc_dc_engine_frame: withdrawn offer not reported as not sent");

  assert property (@(posedge clk) disable iff (!rst_n) tag_rsp_valid |-> state_q == FRAME_TAG)
  else $error("bdc_dc_engine_frame: tag response without a request");

  assert property (@(posedge clk) disable iff (!rst_n) half_write |-> half_q <= last_half_q)
  else $error("bdc_dc_engine_frame: frame past its end");

  assert property (@(posedge clk) disable iff (!rst_n) job_valid && job_ready |->
                   job.count != '0 && job.count <= 5'd16)
  else $error("bdc_dc_engine_frame: job without nodes or too long");

  assert property (@(posedge clk) disable iff (!rst_n)
                   read_valid != '0 |-> state_q == FRAME_WAIT || state_q == FRAME_OFFER)
  else $error("bdc_dc_engine_frame: frame read while not offered");
`endif

endmodule
