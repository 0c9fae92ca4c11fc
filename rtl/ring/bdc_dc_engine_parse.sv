module bdc_dc_engine_parse #(
    parameter type job_t = bdc_pkg::bdc_dc_job_t,
    parameter type return_t = bdc_pkg::bdc_dc_return_t,
    localparam int unsigned Outstanding = 4,
    localparam int unsigned OutstandingW = $clog2(Outstanding + 1)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                 [bdc_pkg::NODE_W-1:0] node_count,
    input  logic                                    clear,
    // the frames in flight belong to a failed attempt
    input  logic                                    stale,
    // broken mode, whose frames return from the nodes on their own side
    input  logic                                    broken,
    // frames that left
    input  logic                                    sent_valid,
    input  logic                 [ bdc_pkg::TAG_W-1:0] sent_tag,
    input  logic                 [ bdc_pkg::GEN_W-1:0] sent_gen,
    input  logic                 [bdc_pkg::COUNT_W-1:0] sent_count,
    input  job_t                                    sent_job,
    output logic                 [  OutstandingW-1:0] outstanding,
    // returned engine frames, the info with the first word
    input  logic                                    return_valid,
    output logic                                    return_ready,
    input  bdc_pkg::bdc_word_t                      return_word,
    // only the port, tag and count of the info are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  return_t                                 return_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                    lost_valid,
    input  logic                 [ bdc_pkg::TAG_W-1:0] lost_tag,
    // one result per node datagram with input data
    output logic                                    node_valid,
    input  logic                                    node_ready,
    output job_t                                    node_job,
    output logic                 [bdc_pkg::NODE_W-1:0] node_index,
    output logic                 [             127:0] node_data,
    // one result per frame
    output logic                                    frame_valid,
    output logic                                    frame_ok,
    output job_t                                    frame_job,
    output logic                                    frame_port,
    output logic                 [bdc_pkg::COUNT_W-1:0] frame_arrival_count,
    output logic                 [bdc_pkg::COUNT_W-1:0] frame_egress_count,
    output logic                                    frame_lost
);

  import bdc_pkg::*;

  localparam int unsigned HeaderHalves = (ETH_HEADER_BYTES + FB_HEADER_BYTES) / 2;
  localparam int unsigned TagHalf = 7;
  localparam int unsigned HopHalf = 8;
  localparam int unsigned IndexW = $clog2(Outstanding);

  typedef struct packed {
    logic               valid;
    logic               stale;
    logic [TAG_W-1:0]   tag;
    logic [GEN_W-1:0]   gen;
    job_t               job;
    logic [COUNT_W-1:0] egress_count;
  } entry_t;

  entry_t entries_q[Outstanding];

  // free entry for the next frame, and the entry of a lost tag
  logic [IndexW-1:0] free_index;
  logic [IndexW-1:0] lost_index;
  logic              lost_hit;
  logic [OutstandingW-1:0] used;

  always_comb begin
    free_index = '0;
    lost_index = '0;
    lost_hit = 1'b0;
    used = '0;
    for (int i = Outstanding - 1; i >= 0; i--) begin
      if (!entries_q[i].valid) begin
        free_index = IndexW'(i);
      end
      if (entries_q[i].valid && lost_valid && entries_q[i].tag == lost_tag) begin
        lost_index = IndexW'(i);
        lost_hit = 1'b1;
      end
      used = used + OutstandingW'(entries_q[i].valid);
    end
  end
  assign outstanding = used;

  // halfword walk, two cycles for each word
  typedef enum logic [1:0] {
    WALK_HEADER,
    WALK_DATAGRAM,
    WALK_SKIP
  } walk_e;

  walk_e              walk_q;
  logic               phase_q;
  logic               in_frame_q;
  logic               matched_q;
  logic               match_stale_q;
  logic [IndexW-1:0]  match_q;
  job_t               job_q;
  logic               port_q;
  logic [COUNT_W-1:0] arrival_q;
  logic [4:0]         header_half_q;
  logic [HOP_W-1:0]   hop_q;
  logic [5:0]         dg_half_q;
  logic [5:0]         dg_end_q;
  logic [4:0]         data_start_q;
  logic [4:0]         datagram_q;
  logic               second_q;
  logic [DG_LEN_W-1:0] out_len_q;
  logic [127:0]       data_q;
  logic               good_q;
  logic               done_q;
  logic [WKC_W-1:0]   expected_wkc;
  logic               two_datagrams;
  logic [4:0]         datagrams;
  logic               emit;
  logic               stall;
  logic [15:0]        half;
  logic               step;
  logic               frame_end;
  logic               frame_lost_q;
  logic [2:0]         data_slot;

  assign data_slot = dg_half_q[2:0] - data_start_q[2:0];

  assign two_datagrams = job_q.kind == DC_JOB_WRITE;
  assign datagrams = job_q.count;
  assign expected_wkc = job_q.kind == DC_JOB_LATCH ? WKC_W'(node_count) : WKC_W'(1);
  assign half = phase_q ? return_word.data[31:16] : return_word.data[15:0];

  // a node's result waits for the table before the walk goes on
  assign emit = walk_q == WALK_DATAGRAM && dg_half_q == dg_end_q && matched_q && !match_stale_q &&
      job_q.kind inside {DC_JOB_READ_FIRST, DC_JOB_READ_LATCH, DC_JOB_READ_RATE, DC_JOB_READ_TIME};
  // Every word is taken in its second cycle, so the ready depends on no
  // input. The upper half of a last word of one or two bytes is not walked.
  assign stall = emit && !node_ready;
  assign step = return_valid && !stall && !(phase_q && return_word.eof && return_word.bytes <= 3'd2);
  assign return_ready = phase_q && !stall;
  assign frame_end = return_valid && return_ready && return_word.eof;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= WALK_HEADER;
      phase_q <= 1'b0;
      in_frame_q <= 1'b0;
      matched_q <= 1'b0;
      match_stale_q <= 1'b0;
      match_q <= '0;
      job_q <= '0;
      port_q <= 1'b0;
      arrival_q <= '0;
      header_half_q <= '0;
      hop_q <= '0;
      dg_half_q <= '0;
      dg_end_q <= '0;
      data_start_q <= '0;
      datagram_q <= '0;
      second_q <= 1'b0;
      out_len_q <= '0;
      data_q <= '0;
      good_q <= 1'b0;
      done_q <= 1'b0;
      frame_lost_q <= 1'b0;
      for (int i = 0; i < Outstanding; i++) begin
        entries_q[i] <= '0;
      end
    end else begin
      frame_lost_q <= lost_hit && !entries_q[lost_index].stale;

      if (return_valid && !stall) begin
        phase_q <= !phase_q;
      end

      if (step) begin

        // the first halfword of a frame finds its entry
        if (return_word.sof && !phase_q) begin
          in_frame_q <= 1'b1;
          port_q <= return_info.port;
          arrival_q <= return_info.sfd_count;
          header_half_q <= 5'd1;
          walk_q <= WALK_HEADER;
          matched_q <= 1'b0;
          good_q <= 1'b1;
          done_q <= 1'b0;
          datagram_q <= '0;
          second_q <= 1'b0;
          for (int i = 0; i < Outstanding; i++) begin
            if (entries_q[i].valid && entries_q[i].tag == return_info.tag) begin
              matched_q <= 1'b1;
              match_stale_q <= entries_q[i].stale;
              match_q <= IndexW'(i);
              job_q <= entries_q[i].job;
            end
          end
        end else if (in_frame_q) begin
          case (walk_q)
            WALK_HEADER: begin
              header_half_q <= header_half_q + 1'b1;
              // a frame of an earlier holder of the tag matches no entry
              if (header_half_q == 5'(TagHalf) &&
                  half[TAG_W+:GEN_W] != entries_q[match_q].gen) begin
                matched_q <= 1'b0;
              end
              if (header_half_q == 5'(HopHalf)) begin
                hop_q <= half;
              end
              if (header_half_q == 5'(HeaderHalves - 1)) begin
                walk_q <= WALK_DATAGRAM;
                dg_half_q <= '0;
                dg_end_q <= 6'd63;
              end
            end
            WALK_DATAGRAM: begin
              dg_half_q <= dg_half_q + 1'b1;
              case (dg_half_q)
                6'd3: out_len_q <= half[DG_LEN_W-1:0];
                6'd4: begin
                  data_start_q <= 5'd5 + 5'(out_len_q >> 1);
                  dg_end_q <= 6'd5 + 6'(out_len_q >> 1) + 6'(half[DG_LEN_W-1:0] >> 1);
                end
                default: begin
                end
              endcase
              if (dg_half_q >= 6'(data_start_q) && dg_half_q < 6'(data_start_q) + 6'd8 &&
                  dg_half_q > 6'd4) begin
                data_q[16*data_slot+:16] <= half;
              end
              if (dg_half_q == dg_end_q) begin
                dg_half_q <= '0;
                dg_end_q <= 6'd63;
                data_q <= '0;
                if (half != expected_wkc) begin
                  good_q <= 1'b0;
                end
                if (two_datagrams && !second_q) begin
                  second_q <= 1'b1;
                end else begin
                  second_q <= 1'b0;
                  datagram_q <= datagram_q + 1'b1;
                  if (datagram_q == datagrams - 1'b1) begin
                    walk_q <= WALK_SKIP;
                    done_q <= 1'b1;
                  end
                end
              end
            end
            default: begin
            end
          endcase
        end
        if (frame_end) begin
          in_frame_q <= 1'b0;
        end
      end

      // entries: a sent frame takes one, a returned or lost frame frees it
      if (sent_valid) begin
        entries_q[free_index].valid <= 1'b1;
        entries_q[free_index].stale <= 1'b0;
        entries_q[free_index].tag <= sent_tag;
        entries_q[free_index].gen <= sent_gen;
        entries_q[free_index].job <= sent_job;
        entries_q[free_index].egress_count <= sent_count;
      end
      if (frame_end && matched_q) begin
        entries_q[match_q].valid <= 1'b0;
      end
      if (lost_hit) begin
        entries_q[lost_index].valid <= 1'b0;
      end
      // a frame being walked belongs to the entries made stale or cleared
      if (stale) begin
        match_stale_q <= 1'b1;
        for (int i = 0; i < Outstanding; i++) begin
          entries_q[i].stale <= 1'b1;
        end
      end
      if (clear) begin
        match_stale_q <= 1'b1;
        for (int i = 0; i < Outstanding; i++) begin
          entries_q[i].valid <= 1'b0;
        end
      end
    end
  end

  // node results
  assign node_valid = emit && return_valid;
  assign node_job = job_q;
  assign node_index = job_q.first_node + NODE_W'(datagram_q);
  assign node_data = data_q;

  // frame results, in the cycle of the last word, which may hold the last WKC
  logic at_wkc;
  logic last_wkc;
  logic frame_good;

  assign at_wkc = in_frame_q && walk_q == WALK_DATAGRAM && dg_half_q == dg_end_q;
  assign last_wkc = at_wkc && (!two_datagrams || second_q) && datagram_q == datagrams - 1'b1;
  // path and HOLD writes in broken mode return on their own port from the
  // nodes on their side of the break alone
  assign frame_good = good_q && !(at_wkc && half != expected_wkc) && (done_q || last_wkc) &&
      (hop_q == HOP_W'(node_count) || broken || job_q.kind inside {DC_JOB_WRITE_PATH, DC_JOB_HOLD});
  assign frame_valid = frame_end && matched_q && !match_stale_q;
  assign frame_ok = frame_good;
  assign frame_job = job_q;
  assign frame_port = port_q;
  assign frame_arrival_count = arrival_q;
  assign frame_egress_count = entries_q[match_q].egress_count;
  assign frame_lost = frame_lost_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {sent_valid, return_valid, lost_valid, node_ready, clear, stale, broken}
  ))
  else $error("bdc_dc_engine_parse: unknown control input");

  assert property (@(posedge clk) disable iff (!rst_n) node_valid |-> matched_q && !match_stale_q)
  else $error("bdc_dc_engine_parse: node result of a frame of a failed attempt");

  assert property (@(posedge clk) disable iff (!rst_n) sent_valid |-> used < OutstandingW'(Outstanding))
  else $error("bdc_dc_engine_parse: more frames in flight than entries");

  // a result waiting for the table is withdrawn only when its frame turns stale
  assert property (@(posedge clk) disable iff (!rst_n) node_valid && !node_ready && !stale && !clear
                   |=> node_valid && $stable(node_index))
  else $error("bdc_dc_engine_parse: node result withdrawn");
`endif

endmodule
