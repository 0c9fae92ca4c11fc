module bdc_dc_engine #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type settings_t = bdc_pkg::bdc_dc_ctrl_t,
    parameter type status_t = bdc_pkg::bdc_dc_status_t,
    parameter type map_t = bdc_pkg::bdc_time_map_t,
    parameter type tag_alloc_req_t = bdc_pkg::bdc_tag_alloc_req_t,
    parameter type tag_alloc_rsp_t = bdc_pkg::bdc_tag_alloc_rsp_t,
    parameter type acyclic_req_t = bdc_pkg::bdc_acyclic_req_t,
    parameter type launch_report_t = bdc_pkg::bdc_launch_report_t,
    parameter type return_t = bdc_pkg::bdc_dc_return_t,
    parameter type sys_dg_t = bdc_pkg::bdc_sys_dg_t,
    parameter type path_event_t = bdc_pkg::bdc_path_event_t,
    parameter type heal_times_t = bdc_pkg::bdc_heal_times_t,
    parameter type hold_answer_t = bdc_pkg::bdc_hold_answer_t,
    parameter type sample_t = bdc_pkg::bdc_servo_sample_t,
    parameter type error_t = bdc_pkg::bdc_error_t,
    localparam int unsigned EntryW = 256,
    localparam int unsigned IndexW = $clog2(Cfg.nodes)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         ring,
    input  bdc_pkg::bdc_ring_ctrl_t                      ctrl,
    input  logic                                         running,
    input  logic                                         table_bank,
    input  logic                                         reference_ring,
    // time
    // rounds and baselines span less than 2^32 ns, so the low word serves
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                    [ bdc_pkg::NS_W-1:0] now_ns,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    [bdc_pkg::EPOCH_W-1:0] epoch,
    input  map_t                                         tx_map,
    input  map_t                                         rx_map            [bdc_pkg::COPIES],
    input  logic                    [              23:0] tx_latency        [bdc_pkg::COPIES],
    input  logic                    [              23:0] rx_latency        [bdc_pkg::COPIES],
    // registers
    input  settings_t                                    settings,
    output status_t                                      status,
    input  logic                                         window_valid,
    input  logic                    [        IndexW-1:0] window_index,
    output logic                                         window_rsp_valid,
    output logic                    [        EntryW-1:0] window_data,
    // tag tracker
    output logic                                         tag_req_valid,
    input  logic                                         tag_req_ready,
    output tag_alloc_req_t                               tag_req,
    input  logic                                         tag_rsp_valid,
    input  tag_alloc_rsp_t                               tag_rsp,
    // acyclic gate and transmit muxes
    output logic                                         gate_valid,
    input  logic                                         gate_ready,
    output acyclic_req_t                                 gate_frame,
    input  logic                    [bdc_pkg::COPIES-1:0] read_valid,
    output logic                    [bdc_pkg::COPIES-1:0] read_ready,
    input  logic                    [               8:0] read_word         [bdc_pkg::COPIES],
    output logic                    [bdc_pkg::COPIES-1:0] data_valid,
    output bdc_pkg::bdc_word_t                           data              [bdc_pkg::COPIES],
    input  logic                    [bdc_pkg::COPIES-1:0] report_taken,
    input  launch_report_t                               report            [bdc_pkg::COPIES],
    // returned engine frames
    input  logic                                         return_valid,
    output logic                                         return_ready,
    input  bdc_pkg::bdc_word_t                           return_word,
    input  return_t                                      return_info,
    input  logic                                         lost_valid,
    input  logic                    [bdc_pkg::TAG_W-1:0] lost_tag,
    // block datagrams of the system frame
    output logic                                         time_dgs,
    output bdc_pkg::bdc_time_form_t                      time_form         [bdc_pkg::COPIES],
    output logic                                         sys_dg_valid,
    input  logic                                         sys_dg_ready,
    output sys_dg_t                                      sys_dg,
    input  logic                                         sys_data_ready,
    output logic                    [              31:0] sys_data,
    input  logic                                         sys_return_valid,
    input  bdc_pkg::bdc_word_t                           sys_return_word,
    input  return_t                                      sys_return_info,
    // redundancy manager
    input  logic                                         broken,
    input  logic                                         reversed,
    input  logic                                         path_valid,
    input  path_event_t                                  path_event,
    input  logic                                         heal_query_valid,
    input  logic                    [bdc_pkg::NODE_W-1:0] heal_query_position,
    output logic                                         heal_answer_valid,
    output heal_times_t                                  heal_answer,
    output logic                                         hold_answer_valid,
    output hold_answer_t                                 hold_answer,
    // servo
    output logic                                         sample_valid,
    output sample_t                                      sample,
    output logic                                         sample_hold,
    // error log
    output logic                                         error_valid,
    output error_t                                       error_record
);

  import bdc_pkg::*;

  localparam int unsigned Outstanding = 4;
  localparam int unsigned OutstandingW = $clog2(Outstanding + 1);

  typedef enum logic [2:0] {
    DC_IDLE      = 3'd0,
    DC_LATCHING  = 3'd1,
    DC_READING   = 3'd2,
    DC_COMPUTING = 3'd3,
    DC_WRITING   = 3'd4,
    DC_RUNNING   = 3'd5,
    DC_FAILED    = 3'd6
  } dc_state_e;

  typedef enum logic [3:0] {
    STEP_NONE,
    STEP_WAIT_ROUND,
    STEP_LATCH_P,
    STEP_LATCH_P_BACK,
    STEP_LATCH_S,
    STEP_LATCH_S_BACK,
    STEP_READ,
    STEP_READ_DRAIN,
    STEP_COMPUTE,
    STEP_TIME_READ,
    STEP_TIME_BACK,
    STEP_WRITE,
    STEP_WRITE_DRAIN,
    STEP_WALK,
    STEP_WALK_WAIT
  } step_e;

  localparam logic [3:0] ReasonLost = 4'd1;
  localparam logic [3:0] ReasonShort = 4'd2;
  localparam logic [3:0] ReasonBroken = 4'd3;
  localparam logic [3:0] ReasonAbort = 4'd4;
  localparam logic [3:0] ReasonStep = 4'd5;

  dc_state_e              state_q;
  step_e                  step_q;
  logic [4:0]             round_q;
  logic                   rate_round_q;
  logic                   done_q;
  logic                   failed_q;
  logic [3:0]             reason_q;
  logic                   event_q;
  logic [NODE_W-1:0]      next_node_q;
  logic [NODE_W-1:0]      node_count_q;
  logic [2:0]             log2_rounds_q;
  logic [5:0]             log2_baseline_q;
  logic                   expect_sent_q;
  logic [31:0]            sum_first_q;
  logic [31:0]            sum_last_q;
  logic [31:0]            egress_p_q;
  logic [31:0]            arrival_s_q;
  logic [31:0]            first_diff_q;
  logic [31:0]            last_diff_q;
  logic                   sum_due_q;
  logic [31:0]            first_ns_q;
  logic [31:0]            baseline_ns_q;
  logic [63:0]            time_egress_ns_q;
  logic [31:0]            now_low_q;
  logic [31:0]            elapsed_q;
  logic [31:0]            round_start_q;
  logic [EPOCH_W-1:0]     epoch_q;
  logic                   step_seen_q;
  logic                   stepped;

  // frame jobs, frames and returns
  logic                   job_valid;
  logic                   job_ready;
  bdc_dc_job_t            job;
  logic                   value_read;
  logic [NODE_W-1:0]      value_node;
  logic                   sent_valid;
  logic                   sent_ok;
  logic [TAG_W-1:0]       sent_tag;
  logic [GEN_W-1:0]       sent_gen;
  logic [COUNT_W-1:0]     sent_count;
  bdc_dc_job_t            sent_job;
  logic [OutstandingW-1:0] outstanding;
  logic                   node_valid;
  logic                   node_ready;
  bdc_dc_job_t            node_job;
  logic [NODE_W-1:0]      node_index;
  logic [127:0]           node_data;
  logic                   frame_valid;
  logic                   frame_ok;
  /* verilator lint_off UNUSEDSIGNAL */
  bdc_dc_job_t            frame_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   frame_port;
  logic [COUNT_W-1:0]     frame_arrival_count;
  // the parser's egress copy is kept for the latch frames by the sequence
  /* verilator lint_off UNUSEDSIGNAL */
  logic [COUNT_W-1:0]     frame_egress_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   frame_lost;
  logic                   measuring;
  logic                   fail;
  logic [3:0]             fail_reason;
  logic                   table_idle;

  assign measuring = state_q inside {DC_LATCHING, DC_READING, DC_COMPUTING, DC_WRITING};

  logic              rewrite_q;
  logic              rewrite_jobs_q;
  logic              rewrite_hold;
  logic              pending_q;
  // the kind of a waiting update stays with the update unit
  /* verilator lint_off UNUSEDSIGNAL */
  bdc_dc_update_t    pending_update_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              update_begin;
  logic              paths_written_q;
  logic              p_paths_q;
  logic              source_written_q;
  logic              from_reversed_q;
  logic              position_known_q;
  logic [NODE_W-1:0] position_q;
  logic              rewrite_fail;
  logic              active;
  logic              walk_start;
  logic              walk_forward;
  logic [NODE_W-1:0] walk_position;
  logic [NODE_W-1:0] walk_first;
  logic [NODE_W-1:0] walk_last;
  logic              break_read;
  logic [IndexW-1:0] break_index;
  logic              break_write;
  logic [IndexW-1:0] break_write_index;
  logic [EntryW-1:0] break_write_data;
  logic              break_done;

  // the node range, port and HOLD of node 1 of the path writes
  logic [NODE_W-1:0] write_first_q;
  logic [NODE_W-1:0] write_last_q;
  logic              write_port_q;
  logic              write_hold_first_q;
  logic              path_jobs;
  logic              ranged;

  // healing
  logic              heal_armed_q;
  logic              heal_reversed_q;
  logic [NODE_W-1:0] heal_position_q;
  logic [1:0]        attempt_q;
  logic              path_change_q;
  logic              heal_start;
  logic              retry;
  logic              retry_q;
  logic              heal_fail;
  logic              fallback_q;
  logic              fallback_fail;
  logic              fallback_end;
  logic [1:0]        fallback_tries_q;
  logic              fallback_release;

  // START, held until no update, fallback or frame of one is left
  logic              start_request_q;
  logic              busy;
  logic              measure_reversed_q;

  // a frame of a failed measurement still in the frame unit
  logic              orphan_q;

  // held nodes on the near side of a break that ended a healing
  logic              near_start;
  logic [NODE_W-1:0] near_first;
  logic [NODE_W-1:0] near_last;
  logic [NODE_W-1:0] near_position;
  logic              near_from_s;

  // the time reads and writes of a healing, and its fallback, serve only the
  // held nodes
  assign active = measuring || rewrite_q || fallback_q;
  assign ranged = path_change_q && step_q inside {STEP_TIME_READ, STEP_TIME_BACK, STEP_WRITE};
  assign path_jobs = rewrite_q || ranged;

  // values for the write frames, from the node table
  logic [EntryW-1:0]      access_data;
  logic                   calc_read;
  logic [IndexW-1:0]      calc_index;
  logic                   calc_write;
  logic [IndexW-1:0]      calc_write_index;
  logic [EntryW-1:0]      calc_write_data;

  bdc_dc_engine_frame #(
      .Cfg            (Cfg),
      .job_t          (bdc_dc_job_t),
      .tag_alloc_req_t(tag_alloc_req_t),
      .tag_alloc_rsp_t(tag_alloc_rsp_t),
      .acyclic_req_t  (acyclic_req_t),
      .launch_report_t(launch_report_t)
  ) u_frame (
      .clk          (clk),
      .rst_n        (rst_n),
      .ring         (ring),
      .ctrl         (ctrl),
      .ref_address  (settings.ref_address),
      .table_bank   (table_bank),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job          (job),
      .value_read   (value_read),
      .value_node   (value_node),
      .value_delay  (access_data[191:160]),
      .value_offset (access_data[255:192]),
      .value_hold   (value_node == NODE_W'(1) && (path_jobs ? write_hold_first_q :
                                                  reversed && reference_ring)),
      .tag_req_valid(tag_req_valid),
      .tag_req_ready(tag_req_ready),
      .tag_req      (tag_req),
      .tag_rsp_valid(tag_rsp_valid),
      .tag_rsp      (tag_rsp),
      .gate_valid   (gate_valid),
      .gate_ready   (gate_ready),
      .gate_frame   (gate_frame),
      .read_valid   (read_valid),
      .read_ready   (read_ready),
      .read_word    (read_word),
      .data_valid   (data_valid),
      .data         (data),
      .report_taken (report_taken),
      .report       (report),
      .sent_valid   (sent_valid),
      .sent_ok      (sent_ok),
      .sent_tag     (sent_tag),
      .sent_gen     (sent_gen),
      .sent_count   (sent_count),
      .sent_job     (sent_job),
      .hold_off     (outstanding == OutstandingW'(Outstanding)),
      .withdraw     (!running)
  );

  bdc_dc_engine_parse #(
      .job_t   (bdc_dc_job_t),
      .return_t(return_t)
  ) u_parse (
      .clk                (clk),
      .rst_n              (rst_n),
      .node_count         (node_count_q),
      .clear              (!active),
      .stale              (retry_q || fail || orphan_q),
      .broken             (broken),
      .sent_valid         (sent_valid && sent_ok && active),
      .sent_tag           (sent_tag),
      .sent_gen           (sent_gen),
      .sent_count         (sent_count),
      .sent_job           (sent_job),
      .outstanding        (outstanding),
      .return_valid       (return_valid),
      .return_ready       (return_ready),
      .return_word        (return_word),
      .return_info        (return_info),
      .lost_valid         (lost_valid),
      .lost_tag           (lost_tag),
      .node_valid         (node_valid),
      .node_ready         (node_ready),
      .node_job           (node_job),
      .node_index         (node_index),
      .node_data          (node_data),
      .frame_valid        (frame_valid),
      .frame_ok           (frame_ok),
      .frame_job          (frame_job),
      .frame_port         (frame_port),
      .frame_arrival_count(frame_arrival_count),
      .frame_egress_count (frame_egress_count),
      .frame_lost         (frame_lost)
  );

  // node table, used by the updates, the computation, the write frames and
  // the register window
  logic table_read;
  logic [IndexW-1:0] table_read_index;
  logic node_taken;

  logic table_write;
  logic [IndexW-1:0] table_write_index;
  logic [EntryW-1:0] table_write_data;

  assign table_read = calc_read || value_read || break_read;
  always_comb begin
    table_read_index = calc_index;
    if (value_read) begin
      table_read_index = IndexW'(value_node - 1'b1);
    end else if (break_read) begin
      table_read_index = break_index;
    end
  end
  assign table_write = calc_write || break_write;
  assign table_write_index = break_write ? break_write_index : calc_write_index;
  assign table_write_data = break_write ? break_write_data : calc_write_data;

  bdc_dc_engine_table #(
      .Cfg  (Cfg),
      .job_t(bdc_dc_job_t)
  ) u_table (
      .clk               (clk),
      .rst_n             (rst_n),
      .node_valid        (node_valid),
      .node_ready        (node_ready),
      .node_job          (node_job),
      .node_index        (node_index),
      .node_data         (node_data),
      .baseline_ns       (baseline_ns_q),
      .egress_ns         (time_egress_ns_q),
      .access_read       (table_read),
      .access_index      (table_read_index),
      .access_data       (access_data),
      .access_write      (table_write),
      .access_write_index(table_write_index),
      .access_write_data (table_write_data),
      .window_valid      (window_valid),
      .window_index      (window_index),
      .window_rsp_valid  (window_rsp_valid),
      .window_data       (window_data)
  );

  assign node_taken = node_valid && node_ready;
  assign table_idle = node_ready && !node_valid;

  logic        calc_start;
  logic        calc_done;
  logic [31:0] ref_delay;
  logic [31:0] last_segment;

  bdc_dc_engine_calc #(
      .Cfg(Cfg)
  ) u_calc (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (calc_start),
      .node_count        (node_count_q),
      .log2_rounds       (log2_rounds_q),
      .log2_baseline     (log2_baseline_q),
      .baseline_ns       (baseline_ns_q),
      .sum_first         (sum_first_q),
      .sum_last          (sum_last_q),
      .keep_paths        (path_change_q),
      .access_read       (calc_read),
      .access_index      (calc_index),
      .access_data       (access_data),
      .access_write      (calc_write),
      .access_write_index(calc_write_index),
      .access_write_data (calc_write_data),
      .done              (calc_done),
      .ref_delay         (ref_delay),
      .last_segment      (last_segment)
  );

  // a healing query waits while the nodes past a break are rewritten
  logic              query_pending_q;
  logic              query_issued_q;
  logic [NODE_W-1:0] query_position_q;
  logic              query_issue;

  assign query_issue = query_pending_q && !query_issued_q && !rewrite_q && !update_begin &&
      step_q != STEP_WALK && step_q != STEP_WALK_WAIT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_pending_q <= 1'b0;
      query_issued_q <= 1'b0;
      query_position_q <= '0;
    end else begin
      if (query_issue) begin
        query_issued_q <= 1'b1;
      end
      if (heal_answer_valid) begin
        query_pending_q <= 1'b0;
        query_issued_q <= 1'b0;
      end
      if (heal_query_valid) begin
        query_pending_q <= 1'b1;
        query_issued_q <= 1'b0;
        query_position_q <= heal_query_position;
      end
    end
  end

  bdc_dc_engine_break #(
      .Cfg         (Cfg),
      .heal_times_t(heal_times_t)
  ) u_break (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (walk_start),
      .forward           (walk_forward),
      .position          (walk_position),
      .node_count        (node_count_q),
      .last_segment      (last_segment),
      .write_first       (walk_first),
      .write_last        (walk_last),
      .access_read       (break_read),
      .access_index      (break_index),
      .access_data       (access_data),
      .access_write      (break_write),
      .access_write_index(break_write_index),
      .access_write_data (break_write_data),
      .done              (break_done),
      .query_valid       (query_issue),
      .query_position    (query_position_q),
      .answer_valid      (heal_answer_valid),
      .answer            (heal_answer)
  );

  // count to time conversion of launch and arrival counts
  logic               convert_valid;
  bdc_dc_convert_e    convert_kind;
  logic [COUNT_W-1:0] convert_count;
  logic               convert_busy_q;
  logic               fine_valid_q;
  bdc_dc_convert_e    fine_kind_q;
  logic [31:0]        fine_q;
  logic [63:0]        coarse_ns_q;
  logic [23:0]        fine_round;

  bdc_dc_engine_convert #(
      .map_t(map_t),
      .req_t(bdc_count_to_time_req_t),
      .rsp_t(bdc_count_to_time_rsp_t)
  ) u_convert (
      .clk          (clk),
      .rst_n        (rst_n),
      .tx_map       (tx_map),
      .rx_map       (rx_map),
      .tx_latency   (tx_latency),
      .rx_latency   (rx_latency),
      .convert_valid(convert_valid),
      .convert_kind (convert_kind),
      .convert_count(convert_count),
      .convert_port (sent_job.port),
      .busy         (convert_busy_q),
      .fine_valid   (fine_valid_q),
      .fine_kind    (fine_kind_q),
      .fine         (fine_q),
      .coarse_ns    (coarse_ns_q),
      .fine_round   (fine_round)
  );

  // round r starts r times the baseline over the rounds after round 0
  logic [31:0] round_spacing;
  logic        round_due;

  assign round_spacing = 32'(round_q + 1'b1) << (log2_baseline_q - 6'(log2_rounds_q));
  assign round_due = rate_round_q ? elapsed_q >= (32'd1 << log2_baseline_q) :
      elapsed_q >= round_start_q;

  // sequence
  logic [NODE_W-1:0] last_node;
  logic [NODE_W-1:0] nodes_left;
  logic [4:0]        job_nodes;
  logic              all_jobs_issued;

  assign last_node = path_jobs ? write_last_q : node_count_q;
  assign nodes_left = last_node - next_node_q + 1'b1;
  assign job_nodes = (nodes_left > NODE_W'(DC_NODES_PER_FRAME)) ? 5'(DC_NODES_PER_FRAME) :
      5'(nodes_left);
  assign all_jobs_issued = next_node_q > last_node;

  always_comb begin
    job_valid = 1'b0;
    job = '0;
    job.first_node = next_node_q;
    job.count = job_nodes;
    job.port = 1'b0;
    case (step_q)
      STEP_LATCH_P: begin
        job_valid = !expect_sent_q;
        job.kind = DC_JOB_LATCH;
        job.count = 5'd1;
      end
      STEP_LATCH_S: begin
        job_valid = !expect_sent_q;
        job.kind = DC_JOB_LATCH;
        job.count = 5'd1;
        job.port = 1'b1;
      end
      STEP_READ: begin
        job_valid = !all_jobs_issued;
        job.kind = rate_round_q ? DC_JOB_READ_RATE :
            (round_q == '0 ? DC_JOB_READ_FIRST : DC_JOB_READ_LATCH);
        job.port = measure_reversed_q;
      end
      STEP_TIME_READ: begin
        job_valid = !expect_sent_q && !all_jobs_issued;
        job.kind = DC_JOB_READ_TIME;
        job.port = ranged ? write_port_q : measure_reversed_q;
      end
      STEP_WRITE: begin
        // the last node update of the time reads ends before the writes read the table
        job_valid = !all_jobs_issued && table_idle;
        job.kind = DC_JOB_WRITE;
        job.port = ranged ? write_port_q : measure_reversed_q;
      end
      default: begin
        job_valid = rewrite_jobs_q && !all_jobs_issued && !expect_sent_q;
        job.kind = rewrite_hold ? DC_JOB_HOLD : DC_JOB_WRITE_PATH;
        job.port = write_port_q;
      end
    endcase
    if (!active) begin
      job_valid = 1'b0;
    end
  end

  logic job_taken;
  logic start_ok;

  assign job_taken = job_valid && job_ready;

  // The frames of a failed measurement are stale, and so is one that the
  // frame unit still holds when it fails, which leaves after the failure.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      orphan_q <= 1'b0;
    end else begin
      if (sent_valid) begin
        orphan_q <= 1'b0;
      end
      if (fail && (expect_sent_q && !sent_valid || job_taken)) begin
        orphan_q <= 1'b1;
      end
    end
  end
  assign start_ok = start_request_q && running && !measuring && !rewrite_q && !fallback_q &&
      job_ready && outstanding == '0;
  // the registers refuse a START while the engine writes nodes outside a measurement
  assign busy = !measuring && (rewrite_q || pending_q || fallback_q || start_request_q ||
                               !job_ready || outstanding != '0);
  // A healing measurement starts once the ports are open, and again after a
  // lost or short frame. A retry goes ahead of a pending update, which waits
  // for the end of the measurement and would otherwise never start.
  assign heal_start = heal_armed_q && !broken && running && (!measuring || retry_q) &&
      !rewrite_q && !fallback_q && (!pending_q || retry_q) && job_ready && outstanding == '0 &&
      !start_ok;

  // step or load of the system time since the measurement or attempt began
  assign stepped = step_seen_q || epoch != epoch_q;

  // a frame that could not be sent, a lost frame, a bad return, a step, a
  // break, an abort
  always_comb begin
    fail = 1'b0;
    fail_reason = ReasonLost;
    if (measuring) begin
      if ((sent_valid && !sent_ok && !retry_q) || frame_lost) begin
        fail = 1'b1;
      end else if (frame_valid && !frame_ok) begin
        fail = 1'b1;
        fail_reason = ReasonShort;
      end
    end
    // A step during the computation fails the measurement once the
    // computation has ended, because it cannot be stopped and its results
    // come from times taken before the step.
    if (measuring && stepped && !retry_q && step_q != STEP_COMPUTE) begin
      fail = 1'b1;
      fail_reason = ReasonStep;
    end
    if (measuring) begin
      if (broken) begin
        fail = 1'b1;
        fail_reason = ReasonBroken;
      end
      if (settings.stop) begin
        fail = 1'b1;
        fail_reason = ReasonAbort;
      end
    end
  end

  assign calc_start = step_q == STEP_COMPUTE && state_q == DC_READING;

  // a lost or short frame of the fallback's reads and writes ends it
  assign fallback_fail = fallback_q &&
      step_q inside {STEP_TIME_READ, STEP_TIME_BACK, STEP_WRITE, STEP_WRITE_DRAIN} &&
      ((sent_valid && !sent_ok) || frame_lost || (frame_valid && !frame_ok));
  assign fallback_end = fallback_q && step_q == STEP_WRITE_DRAIN && outstanding == '0 &&
      !fallback_fail;
  // after the fourth failed try the nodes left are written their path with HOLD clear
  assign fallback_release = fallback_fail && fallback_tries_q == 2'd3;

  // nodes whose path the healing changed
  logic [NODE_W-1:0] heal_first;
  logic [NODE_W-1:0] heal_last;

  assign heal_first = heal_reversed_q ? NODE_W'(1) : heal_position_q + 1'b1;
  assign heal_last = heal_reversed_q ? heal_position_q : node_count_q;

  // A healing attempt that fails on a lost or short frame or on a step is
  // repeated, up to four in all. A last failure or an abort writes the held
  // nodes their present path from the table, and a new break leaves that to
  // the break's own writes.
  assign heal_fail = fail && path_change_q;
  assign retry = heal_fail && fail_reason inside {ReasonLost, ReasonShort, ReasonStep} &&
      attempt_q != 2'd3;

  // walks of the node table inside a measurement, and at the start of an update
  logic              walk_forward_q;
  logic [NODE_W-1:0] walk_position_q;
  logic              walk_to_path_q;
  logic              measure_walk;

  // a frame of a failed attempt may still be at the gate when its fallback starts
  assign measure_walk = step_q == STEP_WALK && outstanding == '0 && table_idle && !query_issued_q &&
      job_ready && !expect_sent_q;
  assign walk_start = measure_walk || (update_begin && pending_update_q.walk);
  assign walk_forward = measure_walk ? walk_forward_q : pending_update_q.forward;
  assign walk_position = measure_walk ? walk_position_q : pending_update_q.position;
  assign walk_first = !measure_walk ? pending_update_q.first : walk_to_path_q ? write_first_q :
      NODE_W'(1);
  assign walk_last = !measure_walk ? pending_update_q.last : walk_to_path_q ? write_last_q :
      node_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= DC_IDLE;
      step_q <= STEP_NONE;
      round_q <= '0;
      rate_round_q <= 1'b0;
      done_q <= 1'b0;
      failed_q <= 1'b0;
      reason_q <= '0;
      event_q <= 1'b0;
      next_node_q <= '0;
      node_count_q <= '0;
      log2_rounds_q <= '0;
      log2_baseline_q <= 6'd24;
      expect_sent_q <= 1'b0;
      sum_first_q <= '0;
      sum_last_q <= '0;
      egress_p_q <= '0;
      arrival_s_q <= '0;
      first_diff_q <= '0;
      last_diff_q <= '0;
      sum_due_q <= 1'b0;
      first_ns_q <= '0;
      baseline_ns_q <= '0;
      time_egress_ns_q <= '0;
      now_low_q <= '0;
      elapsed_q <= '0;
      round_start_q <= '0;
      epoch_q <= '0;
      step_seen_q <= 1'b0;
      path_change_q <= 1'b0;
      retry_q <= 1'b0;
      walk_forward_q <= 1'b0;
      walk_position_q <= '0;
      walk_to_path_q <= 1'b0;
      write_first_q <= '0;
      write_last_q <= '0;
      write_port_q <= 1'b0;
      write_hold_first_q <= 1'b0;
      fallback_q <= 1'b0;
      fallback_tries_q <= '0;
      start_request_q <= 1'b0;
      measure_reversed_q <= 1'b0;
    end else begin
      event_q <= 1'b0;
      if (settings.start) begin
        start_request_q <= 1'b1;
      end
      if (start_ok || settings.stop || !running) begin
        start_request_q <= 1'b0;
      end
      // the time base's own add ends in now_ns, so it is registered first
      now_low_q <= now_ns[31:0];
      elapsed_q <= 32'(split_difference(now_low_q, first_ns_q));
      epoch_q <= epoch;
      if (epoch != epoch_q) begin
        step_seen_q <= 1'b1;
      end

      if (job_taken) begin
        expect_sent_q <= 1'b1;
        next_node_q <= next_node_q + NODE_W'(job.count);
      end
      if (break_done) begin
        next_node_q <= walk_to_path_q ? write_first_q : NODE_W'(1);
      end
      if (update_begin) begin
        write_first_q <= pending_update_q.first;
        write_last_q <= pending_update_q.last;
        write_port_q <= pending_update_q.port;
        write_hold_first_q <= pending_update_q.hold_first;
        walk_to_path_q <= 1'b1;
        if (!pending_update_q.walk) begin
          next_node_q <= pending_update_q.first;
        end
      end
      if (sent_valid) begin
        expect_sent_q <= 1'b0;
      end

      // main device times of the latch frames
      if (fine_valid_q) begin
        case (fine_kind_q)
          CONVERT_EGRESS_P: begin
            egress_p_q <= fine_q;
            if (round_q == '0 && !rate_round_q) begin
              first_ns_q <= coarse_ns_q[31:0];
            end
            if (rate_round_q) begin
              baseline_ns_q <= coarse_ns_q[31:0] - first_ns_q;
            end
          end
          CONVERT_EGRESS_S: last_diff_q <= fine_q - arrival_s_q;
          CONVERT_ARRIVAL_S: arrival_s_q <= fine_q;
          CONVERT_ARRIVAL_P: first_diff_q <= fine_q - egress_p_q;
          default: begin
            time_egress_ns_q <= {coarse_ns_q[63:24], fine_round};
            if (fine_round < coarse_ns_q[23:0]) begin
              time_egress_ns_q[63:24] <= coarse_ns_q[63:24] + 1'b1;
            end
          end
        endcase
      end

      // round sums a cycle after the round's last arrival, one add each
      sum_due_q <= fine_valid_q && fine_kind_q == CONVERT_ARRIVAL_P;
      if (sum_due_q) begin
        sum_first_q <= sum_first_q + first_diff_q;
        sum_last_q <= sum_last_q + last_diff_q;
      end

      case (step_q)
        STEP_WAIT_ROUND: begin
          if (round_q == '0 && !rate_round_q || round_due) begin
            step_q <= STEP_LATCH_P;
            state_q <= DC_LATCHING;
          end
        end
        STEP_LATCH_P: begin
          if (sent_valid && sent_ok) begin
            step_q <= STEP_LATCH_P_BACK;
          end
        end
        STEP_LATCH_P_BACK: begin
          if (frame_valid && frame_ok && !convert_busy_q && !fine_valid_q) begin
            step_q <= rate_round_q ? STEP_READ : STEP_LATCH_S;
            state_q <= rate_round_q ? DC_READING : DC_LATCHING;
            next_node_q <= NODE_W'(1);
          end
        end
        STEP_LATCH_S: begin
          if (sent_valid && sent_ok) begin
            step_q <= STEP_LATCH_S_BACK;
          end
        end
        STEP_LATCH_S_BACK: begin
          if (frame_valid && frame_ok) begin
            step_q <= STEP_READ;
            state_q <= DC_READING;
            next_node_q <= NODE_W'(1);
          end
        end
        STEP_READ: begin
          if (all_jobs_issued && !expect_sent_q) begin
            step_q <= STEP_READ_DRAIN;
          end
        end
        STEP_READ_DRAIN: begin
          if (outstanding == '0 && table_idle && !convert_busy_q && !fine_valid_q) begin
            if (rate_round_q) begin
              step_q <= STEP_COMPUTE;
            end else begin
              round_q <= round_q + 1'b1;
              round_start_q <= round_spacing;
              rate_round_q <= round_q + 1'b1 == (5'd1 << log2_rounds_q);
              step_q <= STEP_WAIT_ROUND;
            end
          end
        end
        STEP_COMPUTE: begin
          state_q <= DC_COMPUTING;
          if (calc_done) begin
            state_q <= DC_WRITING;
            step_q <= path_change_q || measure_reversed_q ? STEP_WALK : STEP_TIME_READ;
            next_node_q <= NODE_W'(1);
            walk_forward_q <= !heal_reversed_q;
            walk_position_q <= heal_reversed_q ? NODE_W'(0) : node_count_q;
            walk_to_path_q <= 1'b1;
            write_first_q <= heal_first;
            write_last_q <= heal_last;
            write_port_q <= heal_reversed_q;
            write_hold_first_q <= heal_reversed_q && reference_ring;
            // In reversed mode every node takes its path from S before the
            // time reads, which go out on S.
            if (!path_change_q) begin
              walk_forward_q <= 1'b0;
              walk_position_q <= '0;
              write_first_q <= NODE_W'(1);
              write_last_q <= node_count_q;
            end
          end
        end
        STEP_TIME_READ: begin
          if (sent_valid && sent_ok) begin
            step_q <= STEP_TIME_BACK;
          end
          // a healing at either end of the ring may leave no node to read
          if (all_jobs_issued && !expect_sent_q) begin
            step_q <= STEP_WRITE;
            next_node_q <= ranged ? write_first_q : NODE_W'(1);
          end
        end
        STEP_TIME_BACK: begin
          if (frame_valid && frame_ok) begin
            step_q <= all_jobs_issued ? STEP_WRITE : STEP_TIME_READ;
          end
          if (frame_valid && frame_ok && all_jobs_issued) begin
            next_node_q <= ranged ? write_first_q : NODE_W'(1);
          end
        end
        STEP_WALK: begin
          if (measure_walk) begin
            step_q <= STEP_WALK_WAIT;
          end
        end
        STEP_WALK_WAIT: begin
          if (break_done) begin
            step_q <= walk_to_path_q ? STEP_TIME_READ : STEP_WRITE;
          end
        end
        STEP_WRITE: begin
          if (all_jobs_issued && !expect_sent_q && table_idle) begin
            step_q <= STEP_WRITE_DRAIN;
          end
        end
        STEP_WRITE_DRAIN: begin
          if (outstanding == '0) begin
            step_q <= STEP_NONE;
            state_q <= DC_RUNNING;
            done_q <= !fallback_q;
            event_q <= !fallback_q;
            fallback_q <= 1'b0;
          end
        end
        default: begin
        end
      endcase

      // a failure in the cycle the writes end leaves DONE clear
      if (fail) begin
        done_q <= 1'b0;
      end
      if (fail && retry) begin
        state_q <= DC_LATCHING;
        step_q <= STEP_NONE;
        retry_q <= 1'b1;
      end else if (fail && path_change_q) begin
        // The held nodes get their present path and a new offset at once,
        // unless a new break leaves them to its own writes.
        state_q <= DC_RUNNING;
        step_q <= fail_reason == ReasonBroken ? STEP_NONE : STEP_WALK;
        fallback_q <= fail_reason != ReasonBroken;
        fallback_tries_q <= '0;
        walk_forward_q <= !heal_reversed_q;
        walk_position_q <= heal_reversed_q ? NODE_W'(0) : node_count_q;
        walk_to_path_q <= 1'b1;
        write_first_q <= heal_first;
        write_last_q <= heal_last;
        write_port_q <= heal_reversed_q;
        write_hold_first_q <= heal_reversed_q && reference_ring;
        failed_q <= 1'b1;
        reason_q <= fail_reason;
        event_q <= 1'b1;
      end else if (fail) begin
        state_q <= DC_FAILED;
        step_q <= STEP_NONE;
        failed_q <= 1'b1;
        reason_q <= fail_reason;
        event_q <= 1'b1;
      end

      // a failed try of the fallback walks and reads again, up to four in all
      if (fallback_fail && !fallback_release) begin
        fallback_tries_q <= fallback_tries_q + 1'b1;
        step_q <= STEP_WALK;
      end
      if (fallback_release || (fallback_q && path_valid &&
                               path_event.kind inside {PATH_BREAK, PATH_POSITION})) begin
        step_q <= STEP_NONE;
        fallback_q <= 1'b0;
      end

      // the near side of a break that ended a healing is read and written as
      // a fallback on the port of that side
      if (near_start) begin
        state_q <= DC_RUNNING;
        step_q <= STEP_WALK;
        fallback_q <= 1'b1;
        fallback_tries_q <= '0;
        walk_forward_q <= !near_from_s;
        walk_position_q <= near_position;
        walk_to_path_q <= 1'b1;
        write_first_q <= near_first;
        write_last_q <= near_last;
        write_port_q <= near_from_s;
        write_hold_first_q <= near_from_s && reference_ring && near_position == '0;
      end

      if (heal_start) begin
        retry_q <= 1'b0;
      end
      if (start_ok || heal_start) begin
        step_seen_q <= 1'b0;
        fallback_q <= 1'b0;
        state_q <= DC_LATCHING;
        step_q <= STEP_WAIT_ROUND;
        round_q <= '0;
        rate_round_q <= 1'b0;
        done_q <= 1'b0;
        failed_q <= 1'b0;
        reason_q <= '0;
        expect_sent_q <= 1'b0;
        path_change_q <= heal_start;
        measure_reversed_q <= reversed && !broken;
        node_count_q <= ctrl.node_count;
        log2_rounds_q <= settings.log2_rounds;
        log2_baseline_q <= heal_start ? 6'd24 : settings.log2_baseline;
        sum_first_q <= '0;
        sum_last_q <= '0;
        sum_due_q <= 1'b0;
      end
    end
  end

  // path events, updates and HOLD answers
  bdc_dc_update_t release_update;

  always_comb begin
    release_update = '0;
    release_update.kind = UPDATE_FALLBACK;
    release_update.walk = 1'b1;
    release_update.forward = walk_forward_q;
    release_update.position = walk_position_q;
    release_update.first = write_first_q;
    release_update.last = write_last_q;
    release_update.port = write_port_q;
    release_update.hold_first = write_hold_first_q;
  end

  bdc_dc_engine_update #(
      .path_event_t (path_event_t),
      .hold_answer_t(hold_answer_t),
      .update_t     (bdc_dc_update_t)
  ) u_update (
      .clk              (clk),
      .rst_n            (rst_n),
      .broken           (broken),
      .reversed         (reversed),
      .reference_ring   (reference_ring),
      .node_count       (node_count_q),
      .path_valid       (path_valid),
      .path_event       (path_event),
      .hold_answer_valid(hold_answer_valid),
      .hold_answer      (hold_answer),
      .engine_running   (state_q == DC_RUNNING),
      .measuring        (measuring),
      .fallback         (fallback_q),
      .table_idle       (table_idle),
      .query_issued     (query_issued_q),
      .start_request    (start_request_q),
      .start_ok         (start_ok),
      .frames_idle      (outstanding == '0 && job_ready),
      .jobs_done        (all_jobs_issued && !expect_sent_q),
      .frame_failed     ((sent_valid && !sent_ok) || frame_lost || (frame_valid && !frame_ok)),
      .break_done       (break_done),
      .done_event       (event_q),
      .failed           (failed_q),
      .done             (done_q),
      .path_change      (path_change_q),
      .heal_retry       (fail && retry),
      .heal_broken      (heal_fail && !retry && fail_reason == ReasonBroken),
      .heal_start       (heal_start),
      .fallback_end     (fallback_end),
      .fallback_release (fallback_release),
      .release_update   (release_update),
      .update_begin     (update_begin),
      .rewrite_fail     (rewrite_fail),
      .rewrite_q        (rewrite_q),
      .rewrite_jobs_q   (rewrite_jobs_q),
      .rewrite_hold     (rewrite_hold),
      .pending_q        (pending_q),
      .pending_update_q (pending_update_q),
      .near_start       (near_start),
      .near_first       (near_first),
      .near_last        (near_last),
      .near_position    (near_position),
      .near_from_s      (near_from_s),
      .heal_armed_q     (heal_armed_q),
      .heal_reversed_q  (heal_reversed_q),
      .heal_position_q  (heal_position_q),
      .attempt_q        (attempt_q),
      .p_paths_q        (p_paths_q),
      .paths_written_q  (paths_written_q),
      .source_written_q (source_written_q),
      .from_reversed_q  (from_reversed_q),
      .position_known_q (position_known_q),
      .position_q       (position_q)
  );


  // conversions: launches of the latch frames and of the time reads, arrivals
  // of the latch frames. Both stamps are of the first byte after the SFD. The
  // transmitter drives it in the count after the SFD count, and the receiver
  // samples it at the end of that count, so an arrival is taken two counts on.
  always_comb begin
    convert_valid = 1'b0;
    convert_kind = CONVERT_EGRESS_P;
    convert_count = sent_count + 32'd1;
    if (sent_valid && sent_ok && measuring) begin
      if (sent_job.kind == DC_JOB_LATCH) begin
        convert_valid = 1'b1;
        convert_kind = sent_job.port ? CONVERT_EGRESS_S : CONVERT_EGRESS_P;
      end else if (sent_job.kind == DC_JOB_READ_TIME) begin
        convert_valid = 1'b1;
        convert_kind = CONVERT_EGRESS_TIME;
      end
    end else if (sent_valid && sent_ok && fallback_q && sent_job.kind == DC_JOB_READ_TIME) begin
      convert_valid = 1'b1;
      convert_kind = CONVERT_EGRESS_TIME;
    end else if (frame_valid && frame_ok && measuring && frame_job.kind == DC_JOB_LATCH &&
                 !rate_round_q) begin
      convert_valid = 1'b1;
      convert_kind = frame_port ? CONVERT_ARRIVAL_S : CONVERT_ARRIVAL_P;
      convert_count = frame_arrival_count + 32'd2;
    end
  end

  // status
  always_comb begin
    status = '0;
    status.state = state_q;
    status.round = round_q;
    status.done = done_q;
    status.failed = failed_q;
    status.reason = reason_q;
    status.path_change = path_change_q;
    status.busy = busy;
    status.ref_delay = ref_delay;
    status.last_segment = last_segment;
    status.done_event = event_q;
  end

  // failed writes outside a measurement, lost or short
  logic       rewrite_fail_q;
  logic [3:0] rewrite_reason_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rewrite_fail_q   <= 1'b0;
      rewrite_reason_q <= '0;
    end else begin
      rewrite_fail_q   <= rewrite_fail || fallback_fail;
      rewrite_reason_q <= (sent_valid && !sent_ok) || frame_lost ? ReasonLost : ReasonShort;
    end
  end

  assign error_valid = (event_q && failed_q) || rewrite_fail_q;

  // The ring number of the record comes from a register, because a unit input taken
  // straight to an output has no time on either side. The block ties the input to a
  // constant, and no record is valid before the first clock edge after reset.
  logic record_ring_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_ring_q <= 1'b0;
    end else begin
      record_ring_q <= ring;
    end
  end

  always_comb begin
    error_record = '0;
    error_record.code = ERR_DC_FAILED;
    error_record.ring = record_ring_q;
    error_record.port = {record_ring_q, 1'b0};
    error_record.tag = TAG_W'(event_q && failed_q ? reason_q : rewrite_reason_q);
  end

  bdc_dc_engine_time #(
      .return_t(return_t),
      .sample_t(sample_t)
  ) u_time (
      .clk             (clk),
      .rst_n           (rst_n),
      .ref_time        (settings.ref_time),
      .running         (running),
      .reference_ring  (reference_ring),
      .broken          (broken),
      .reversed        (reversed),
      .send            (state_q == DC_RUNNING || (path_change_q && measuring)),
      .p_paths         (p_paths_q),
      .paths_written   (paths_written_q),
      .source_written  (source_written_q),
      .from_reversed   (from_reversed_q),
      .position_known  (position_known_q),
      .position        (position_q),
      .sys_return_valid(sys_return_valid),
      .sys_return_word (sys_return_word),
      .sys_return_info (sys_return_info),
      .time_dgs        (time_dgs),
      .time_form       (time_form),
      .sample_valid    (sample_valid),
      .sample          (sample),
      .sample_hold     (sample_hold)
  );

  // nothing is queued while the broken-mode writes are not built
  assign sys_dg_valid = 1'b0;
  assign sys_dg = '0;
  assign sys_data = '0;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {running, reference_ring, broken, path_valid, return_valid, lost_valid, sys_return_valid,
       settings.start, settings.stop}
  ))
  else $error("bdc_dc_engine: unknown control input");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(epoch))
  else $error("bdc_dc_engine: unknown epoch");

  assert property (@(posedge clk) disable iff (!rst_n) error_valid |-> record_ring_q == ring)
  else $error("bdc_dc_engine: error record of a ring number that has changed");

  assert property (@(posedge clk) disable iff (!rst_n) calc_write |-> state_q == DC_COMPUTING)
  else $error("bdc_dc_engine: table written outside the computation");

  assert property (@(posedge clk) disable iff (!rst_n) node_taken |-> measuring || fallback_q)
  else $error("bdc_dc_engine: node result outside a measurement");

  // a healing that failed leaves the engine running with the fallback delays
  assert property (@(posedge clk) disable iff (!rst_n) state_q == DC_RUNNING |-> done_q || failed_q)
  else $error("bdc_dc_engine: running without results");

  assert property (@(posedge clk) disable iff (!rst_n) start_ok |-> !fallback_q && !rewrite_q)
  else $error("bdc_dc_engine: START run during the writes of an update");

  assert property (@(posedge clk) disable iff (!rst_n) fallback_q |-> path_change_q)
  else $error("bdc_dc_engine: fallback outside a healing");

  assert property (@(posedge clk) disable iff (!rst_n) sys_dg_ready |-> sys_dg_valid)
  else $error("bdc_dc_engine: block datagram taken that was not offered");

  // epoch at the start of each measurement or attempt, and any change since
  logic [EPOCH_W-1:0] start_epoch_q;
  logic               epoch_moved_q;
  logic               epoch_kept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_epoch_q <= '0;
      epoch_moved_q <= 1'b0;
    end else if (start_ok || heal_start) begin
      start_epoch_q <= epoch;
      epoch_moved_q <= 1'b0;
    end else if (epoch != start_epoch_q) begin
      epoch_moved_q <= 1'b1;
    end
  end

  assign epoch_kept = !epoch_moved_q && epoch == start_epoch_q;

  assert property (@(posedge clk) disable iff (!rst_n) $rose(done_q) |-> $past(epoch_kept))
  else $error("bdc_dc_engine: measurement done across a step or load of the system time");
`endif

  // nothing is queued into the system frame
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = sys_data_ready;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
