module bdc_tx_mux #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type launch_t = bdc_pkg::bdc_launch_t,
    parameter type launch_report_t = bdc_pkg::bdc_launch_report_t,
    parameter type mac_tx_t = bdc_pkg::bdc_mac_tx_t,
    parameter type mac_report_t = bdc_pkg::bdc_mac_tx_report_t,
    parameter type state_t = bdc_pkg::bdc_red_state_t,
    parameter type time_form_t = bdc_pkg::bdc_time_form_t,
    parameter type acyclic_start_t = bdc_pkg::bdc_acyclic_start_t,
    parameter type word_t = bdc_pkg::bdc_word_t,
    localparam int unsigned FrameWords = Cfg.tx_memory_bytes / bdc_pkg::WORD_BYTES,
    localparam int unsigned FrameAddressWidth = $clog2(FrameWords),
    localparam int unsigned SourceWordWidth = 9
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   copy,
    input  logic           [    bdc_pkg::NS_W-1:0] now_ns,
    input  logic           [ bdc_pkg::EPOCH_W-1:0] epoch,
    input  logic           [                 31:0] guard_ns,
    input  logic           [                 31:0] lead_ns,
    // mode and ports of the ring, form of the time datagrams of this copy
    // (only the mode and this port's open bit are used)
    /* verilator lint_off UNUSEDSIGNAL */
    input  state_t                                 red_state,
    /* verilator lint_on UNUSEDSIGNAL */
    input  time_form_t                             time_form,
    // cyclic frames from the builder
    input  logic                                   launch_valid,
    output logic                                   launch_ready,
    // the copies mask is the builder's, this mux decides its own copy
    /* verilator lint_off UNUSEDSIGNAL */
    input  launch_t                                launch,
    /* verilator lint_on UNUSEDSIGNAL */
    // transmit frame memory
    output logic                                   frame_read_valid,
    input  logic                                   frame_read_ready,
    output logic           [FrameAddressWidth-1:0] frame_read_address,
    input  logic                                   frame_data_valid,
    input  logic           [  bdc_pkg::WORD_W-1:0] frame_data,
    output logic                                   frame_release,
    // DMA acyclic slot memory
    output logic                                   slot_read_valid,
    input  logic                                   slot_read_ready,
    output logic           [                  2:0] slot_read_slot,
    output logic           [  SourceWordWidth-1:0] slot_read_word,
    input  logic                                   slot_data_valid,
    // the byte counts and frame marks come from the length kept here
    /* verilator lint_off UNUSEDSIGNAL */
    input  word_t                                  slot_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // DC engine frames
    output logic                                   dc_read_valid,
    input  logic                                   dc_read_ready,
    output logic           [  SourceWordWidth-1:0] dc_read_word,
    input  logic                                   dc_data_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  word_t                                  dc_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // caught copy forwarded out of this port
    input  logic                                   forward_valid,
    output logic                                   forward_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  word_t                                  forward_word,
    /* verilator lint_on UNUSEDSIGNAL */
    // MAC
    input  logic                                   tx_domain_ready,
    output logic                                   mac_valid,
    input  logic                                   mac_ready,
    output mac_tx_t                                mac_tx,
    input  logic                                   mac_report_valid,
    output logic                                   mac_report_ready,
    input  mac_report_t                            mac_report,
    // launch reports
    output logic                                   report_valid,
    input  logic                                   report_ready,
    output launch_report_t                         report,
    // acyclic gate
    input  logic                                   next_launch_valid,
    input  logic           [    bdc_pkg::NS_W-1:0] next_launch_ns,
    input  logic                                   gate_req_valid,
    input  logic           [   bdc_pkg::LEN_W-1:0] gate_req_bytes,
    output logic                                   gate_rsp_valid,
    output logic                                   gate_rsp_open,
    // room for a forwarded piece: time from the end of the port's current
    // frame to a guard band before its next cyclic launch, refreshed each cycle
    output logic                                   room_valid,
    output logic           [                 31:0] room_ns,
    input  logic                                   gate_commit_valid,
    output logic                                   gate_commit_ready,
    input  logic           [   bdc_pkg::LEN_W-1:0] gate_commit_bytes,
    // the frame to send, given with its commit; a commit without it only
    // reserves the time
    input  logic                                   gate_commit_start_valid,
    input  acyclic_start_t                         gate_commit_start,
    // a DMA frame committed on the other port only, reported here as not sent
    input  logic                                   gate_skip_valid,
    output logic                                   gate_skip_ready
);

  import bdc_pkg::*;

  localparam int unsigned PendingDepth = 8;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned FrameWordsWidth = LEN_W - 1;
  localparam int unsigned TagWordIndex = FB_HEADER_OFFSET / WORD_BYTES;
  localparam int unsigned CopyBit = 8 * (FB_HEADER_OFFSET % WORD_BYTES) + 14;
  localparam int unsigned FlagsWordIndex = (FB_HEADER_OFFSET + 4) / WORD_BYTES;
  localparam int unsigned ForwardedBit = 30;
  localparam int unsigned PieceWordIndex = 2;
  localparam int unsigned PieceLow = 24;
  localparam int unsigned SourceDgWord = SOURCE_DG_OFFSET / WORD_BYTES;
  localparam int unsigned MainDgWord = MAIN_DG_OFFSET / WORD_BYTES;
  localparam int unsigned CommandLow = 8 * (SOURCE_DG_OFFSET % WORD_BYTES);
  localparam int unsigned SourceTimeWord = (SOURCE_DG_OFFSET + DG_HEADER_BYTES) / WORD_BYTES;
  localparam int unsigned MainTimeWord = (MAIN_DG_OFFSET + DG_HEADER_BYTES) / WORD_BYTES;
  localparam int unsigned AbortSlots = 2 * PendingDepth;
  localparam int unsigned AbortIndexWidth = $clog2(AbortSlots);
  localparam logic [31:0] DecisionLead = 32'd256;

  typedef struct packed {
    bdc_tx_source_e         source;
    logic                   skipped;
    logic                   late;
    logic [TAG_W-1:0]       tag;
    logic [GEN_W-1:0]       gen;
    logic [SLOT_W-1:0]      slot;
    logic [CYCLE_W-1:0]     cycle;
    logic [REPORT_ID_W-1:0] id;
  } pending_t;

  function automatic logic [LEN_W-1:0] padded_bytes(input logic [LEN_W-1:0] bytes);
    return (bytes < LEN_W'(MIN_FRAME_BYTES)) ? LEN_W'(MIN_FRAME_BYTES) : bytes;
  endfunction

  // decision point of the cyclic frame at the head, 256 ns before its launch

  logic        due_low_valid_q;
  logic [32:0] due_low_q;
  logic [31:0] due_high_q;
  logic        due_high_valid_q;
  logic        due_high_past_q;
  logic        due_high_equal_q;
  logic        due_low_past_q;
  logic        due_valid_q;
  logic        due;
  logic        start_cyclic;
  logic        count_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_low_valid_q <= 1'b0;
      due_low_q <= '0;
      due_high_q <= '0;
      due_high_valid_q <= 1'b0;
      due_high_past_q <= 1'b0;
      due_high_equal_q <= 1'b0;
      due_low_past_q <= 1'b0;
      due_valid_q <= 1'b0;
    end else begin
      due_low_valid_q <= launch_valid && !launch_ready;
      due_low_q <= {1'b0, launch.launch_ns[31:0]} - {1'b0, DecisionLead};
      due_high_valid_q <= due_low_valid_q && launch_valid && !launch_ready;
      due_high_q <= launch.launch_ns[NS_W-1:32] - 32'(due_low_q[32]);
      due_valid_q <= due_high_valid_q && launch_valid && !launch_ready;
      due_high_past_q <= now_ns[NS_W-1:32] > due_high_q;
      due_high_equal_q <= now_ns[NS_W-1:32] == due_high_q;
      due_low_past_q <= now_ns[31:0] >= due_low_q[31:0];
    end
  end

  assign due = due_valid_q && (due_high_past_q || (due_high_equal_q && due_low_past_q));

  // launch time of the head reached
  logic passed_valid_q;
  logic passed_high_q;
  logic passed_high_equal_q;
  logic passed_low_q;
  logic passed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_valid_q <= 1'b0;
      passed_high_q <= 1'b0;
      passed_high_equal_q <= 1'b0;
      passed_low_q <= 1'b0;
    end else begin
      passed_valid_q <= launch_valid && !launch_ready;
      passed_high_q <= now_ns[NS_W-1:32] > launch.launch_ns[NS_W-1:32];
      passed_high_equal_q <= now_ns[NS_W-1:32] == launch.launch_ns[NS_W-1:32];
      passed_low_q <= now_ns[31:0] >= launch.launch_ns[31:0];
    end
  end

  assign passed = passed_valid_q && (passed_high_q || (passed_high_equal_q && passed_low_q));

  // copies at launch

  logic send;

  always_comb begin
    case (red_state.mode)
      MODE_BROKEN:   send = red_state.open[copy];
      MODE_REVERSED: send = red_state.open[copy] && copy;
      default:       send = red_state.open[copy] && !copy;
    endcase
  end

  // frame stream

  logic                                   active_q;
  bdc_tx_source_e                         source_q;
  logic           [FrameAddressWidth-1:0] base_q;
  logic           [                  2:0] slot_q;
  logic           [  FrameWordsWidth-1:0] words_q;
  logic           [                  1:0] tail_bytes_q;
  logic           [  FrameWordsWidth-1:0] read_index_q;
  logic           [  FrameWordsWidth-1:0] return_index_q;
  logic           [      OutCountWidth:0] outstanding_q;
  logic                                   timed_q;
  logic                                   time_dgs_q;
  logic           [                  7:0] piece_q;
  time_form_t                             form_q;
  logic           [          COUNT_W-1:0] launch_count_q;
  logic           [             NS_W-1:0] egress_q;
  logic           [      REPORT_ID_W-1:0] id_q;
  logic           [    OutCountWidth-1:0] out_count;
  logic                                   out_ready;
  logic                                   pending_ready;
  logic                                   updating;
  logic                                   start_acyclic;
  logic                                   start_stream;
  logic                                   skip;
  logic                                   data_valid;
  logic           [           WORD_W-1:0] data;
  logic                                   last_return;
  logic                                   read_request;
  logic                                   read_fire;
  logic                                   drop_q;
  logic                                   drop_start;
  logic                                   out_push;
  logic                                   stale_launch;
  mac_tx_t                                out_word;
  logic                                   out_valid;
  pending_t                               pending_in;
  logic                                   pending_push;
  logic                                   pending_valid;
  pending_t                               pending_out;
  logic                                   acyclic_pending_q;
  acyclic_start_t                         acyclic_q;
  logic                                   skip_pending_q;
  bdc_tx_source_e                         skip_source_q;
  logic           [            TAG_W-1:0] skip_tag_q;
  logic           [            GEN_W-1:0] skip_gen_q;
  logic                                   push_skip;
  logic                                   stale;
  logic                                   drop_stale;
  logic                                   late_arm;
  logic           [                  2:0] late_q;
  logic                                   drop_late;
  logic                                   drop_head;
  logic           [            LEN_W-1:0] stream_bytes;
  logic                                   hold_launch;
  logic                                   arm;
  logic                                   armed_q;
  logic                                   commit_fire;
  logic                                   tx_ready_q;
  logic                                   copy_q;
  logic           [                 31:0] steady_ns;
  logic           [                 31:0] shift;
  logic                                   shift_valid;

  // steady time, which steps and loads do not move

  /* verilator lint_off PINCONNECTEMPTY */
  bdc_steady_time u_steady (
      .clk           (clk),
      .rst_n         (rst_n),
      .now_ns        (now_ns[31:0]),
      .epoch         (epoch),
      .steady_ns     (steady_ns),
      .shift         (shift),
      .shift_valid   (shift_valid),
      .now_aligned_ns(),
      .epoch_aligned ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The MAC's domain state and the strap of the copy are taken into flops, so
  // that no input reaches an output within the cycle. The MAC refuses words
  // in the first cycle of its reset, before the mux sees it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_ready_q <= 1'b0;
      copy_q <= 1'b0;
    end else begin
      tx_ready_q <= tx_domain_ready;
      copy_q <= copy;
    end
  end

  // a committed acyclic frame goes ahead of the next cyclic one
  assign start_acyclic = !active_q && acyclic_pending_q && pending_ready;

  // A cyclic start is decided a cycle ahead, so that launch_ready and the
  // commit's ready come from flops. The decision waits while the gate holds
  // an open answer, which costs the launch at most three cycles of its 256 ns.
  // It also waits for the shift of a new epoch, which only a launch dropped
  // at its start can meet, because a count of the new time comes later.
  assign commit_fire = gate_commit_valid && gate_commit_ready;
  assign arm = !launch_ready && launch_valid && !stale && due && !count_wait && !active_q &&
      !acyclic_pending_q && pending_ready && !push_skip && !updating && !commit_fire &&
      !hold_launch && shift_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= arm;
    end
  end

  // a launch marked stale in the cycle of its start is dropped instead
  assign start_cyclic = armed_q && launch_valid && !stale;
  assign skip = start_cyclic && !send;
  assign start_stream = start_acyclic || (start_cyclic && send);

  // A frame built before the last step for the step cycle is taken at once,
  // released and reported as not sent. It waits for the frame in progress,
  // because the builder frees its memory in order. The mark comes from
  // across the block, so it is registered for the launch at the head. A
  // frame built before the step for an earlier cycle is kept, and its count
  // of the new time holds it until it is marked, started or found late.
  logic stale_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= 1'b0;
    end else begin
      stale_q <= launch_valid && !launch_ready && launch.stale;
    end
  end

  // a launch offered is held until it is taken, so a stale head is still there
  assign stale = stale_q;
  assign drop_stale = !active_q && !acyclic_pending_q && stale && pending_ready;

  // A head still without a count when its launch time comes is dropped as
  // late, like a stale one. A kept frame left far behind the new time by a
  // step never gets a count, because the conversion answers only near the
  // map's anchor. The decision is registered, as the start's is, so that
  // launch_ready does not follow the count mark within the cycle. It must
  // hold for three cycles, because the stale mark of a step reaches the mux
  // three cycles after the epoch changes, and a frame of the step cycle is
  // dropped as stale on every port.
  assign late_arm = launch_valid && !launch_ready && !stale && passed && count_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_q <= '0;
    end else begin
      late_q <= {late_q[1:0], 1'b1} & {3{late_arm}};
    end
  end

  assign drop_late = !active_q && !acyclic_pending_q && late_q[2] && !stale && pending_ready;
  assign drop_head = drop_stale || drop_late;

  assign launch_ready = armed_q || drop_head;
  assign push_skip = skip_pending_q && !start_acyclic && !start_cyclic && !drop_head &&
      pending_ready;
  assign pending_push = start_acyclic || start_cyclic || drop_head || push_skip;
  assign gate_skip_ready = !skip_pending_q;

  assign stream_bytes = start_acyclic ? padded_bytes(acyclic_q.bytes) : launch.bytes;

  // Each source is read at most as far ahead as the word queue has room; the
  // forwarded stream is taken a word at a time.
  assign read_request = active_q && source_q != SOURCE_FORWARD && read_index_q != words_q &&
      (32'(out_count) + 32'(outstanding_q) < OutDepth);
  assign frame_read_valid = read_request && source_q == SOURCE_CYCLIC;
  assign frame_read_address = base_q + FrameAddressWidth'(read_index_q);
  assign slot_read_valid = read_request && source_q == SOURCE_DMA;
  assign slot_read_slot = slot_q;
  assign slot_read_word = SourceWordWidth'(read_index_q);
  assign dc_read_valid = read_request && source_q == SOURCE_DC;
  assign dc_read_word = SourceWordWidth'(read_index_q);

  always_comb begin
    case (source_q)
      SOURCE_DMA: read_fire = slot_read_valid && slot_read_ready;
      SOURCE_DC:  read_fire = dc_read_valid && dc_read_ready;
      default:    read_fire = frame_read_valid && frame_read_ready;
    endcase
  end

  assign forward_ready = active_q && source_q == SOURCE_FORWARD && return_index_q != words_q &&
      32'(out_count) < OutDepth;

  always_comb begin
    case (source_q)
      SOURCE_FORWARD: begin
        data_valid = forward_valid && forward_ready;
        data = forward_word.data;
      end
      SOURCE_DMA: begin
        data_valid = slot_data_valid;
        data = slot_data.data;
      end
      SOURCE_DC: begin
        data_valid = dc_data_valid;
        data = dc_data.data;
      end
      default: begin
        data_valid = frame_data_valid;
        data = frame_data;
      end
    endcase
  end

  assign last_return = data_valid && return_index_q == words_q - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      source_q <= SOURCE_CYCLIC;
      base_q <= '0;
      slot_q <= '0;
      words_q <= '0;
      tail_bytes_q <= '0;
      read_index_q <= '0;
      return_index_q <= '0;
      outstanding_q <= '0;
      timed_q <= 1'b0;
      time_dgs_q <= 1'b0;
      piece_q <= '0;
      form_q <= '0;
      launch_count_q <= '0;
      egress_q <= '0;
      id_q <= '0;
      frame_release <= 1'b0;
      drop_q <= 1'b0;
      acyclic_pending_q <= 1'b0;
      acyclic_q <= '0;
      skip_pending_q <= 1'b0;
      skip_source_q <= SOURCE_CYCLIC;
      skip_tag_q <= '0;
      skip_gen_q <= '0;
    end else begin
      if (gate_skip_valid && gate_skip_ready) begin
        skip_pending_q <= 1'b1;
        skip_source_q <= gate_commit_start.source;
        skip_tag_q <= gate_commit_start.tag;
        skip_gen_q <= gate_commit_start.gen;
      end else if (push_skip) begin
        skip_pending_q <= 1'b0;
      end
      frame_release <= skip || drop_head;
      outstanding_q <= outstanding_q + (OutCountWidth + 1)'(read_fire) -
          (OutCountWidth + 1)'(data_valid && source_q != SOURCE_FORWARD);
      if (!tx_ready_q) begin
        drop_q <= 1'b1;
      end
      if (gate_commit_valid && gate_commit_ready && gate_commit_start_valid) begin
        acyclic_pending_q <= 1'b1;
        acyclic_q <= gate_commit_start;
      end
      if (start_stream) begin
        active_q <= 1'b1;
        drop_q <= drop_start;
        words_q <= FrameWordsWidth'((stream_bytes + LEN_W'(WORD_BYTES - 1)) >> 2);
        tail_bytes_q <= stream_bytes[1:0];
        read_index_q <= '0;
        return_index_q <= '0;
        if (start_acyclic) begin
          acyclic_pending_q <= 1'b0;
          source_q <= acyclic_q.source;
          slot_q <= acyclic_q.slot;
          timed_q <= 1'b0;
          // only the piece that starts the frame holds its time datagrams
          time_dgs_q <= acyclic_q.time_dgs && acyclic_q.source == SOURCE_FORWARD &&
              acyclic_q.first == '0;
          piece_q <= {!acyclic_q.more, acyclic_q.first};
          form_q <= '0;
        end else begin
          source_q <= SOURCE_CYCLIC;
          base_q <= launch.base[FrameAddressWidth+1:2];
          timed_q <= launch.timed;
          time_dgs_q <= launch.time_dgs;
          form_q <= time_form;
          launch_count_q <= launch.launch_count;
          egress_q <= launch.secondary_egress_ns;
        end
      end else if (active_q) begin
        if (read_fire) begin
          read_index_q <= read_index_q + 1'b1;
        end
        if (data_valid) begin
          return_index_q <= return_index_q + 1'b1;
        end
        if (last_return) begin
          active_q <= 1'b0;
          id_q <= id_q + 1'b1;
          frame_release <= source_q == SOURCE_CYCLIC;
        end
      end
    end
  end

  // A frame taken while the transmit side is in reset, or whose launch count
  // may come from the counter before the reset, is read out of its memory but
  // never reaches the MAC. The lead point of such a frame lies before the end
  // of the reset, because the scheduler converts no launch while the transmit
  // map is invalid.
  localparam logic [31:0] StaleMarginNs = 32'd8;
  localparam logic [1:0] LongPassed = 2'b10;

  logic [31:0] reset_seen_q;
  logic [31:0] lead_q;
  logic [31:0] stale_until_q;
  logic        stale_live_q;
  logic [ 1:0] stale_left;
  logic [ 1:0] stale_left_q;
  logic [31:0] stale_present_q;
  logic        stale_present_valid_q;
  logic [ 2:0] stale_stage_q;
  logic        before_cutoff;

  assign stale_left = 2'(split_difference(stale_until_q, steady_ns) >> 30);

  // The cutoff is kept in steady time, so a step or load does not move it,
  // and it is dropped once it lies 2^30 ns behind, long after the last launch
  // it marks. In the cycles after a step, when no shift is valid, the last
  // time of the reset is taken as the steady time plus one transmit slot,
  // which lies after that instant. Each cycle it is brought to the present
  // epoch, against which the launch at the head is compared.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen_q          <= '0;
      lead_q                <= '0;
      stale_until_q         <= '0;
      stale_live_q          <= 1'b0;
      stale_left_q          <= '0;
      stale_present_q       <= '0;
      stale_present_valid_q <= 1'b0;
      stale_stage_q         <= '0;
    end else begin
      lead_q <= lead_ns;
      stale_stage_q <= {stale_stage_q[1:0], !tx_domain_ready};
      if (!tx_domain_ready) begin
        reset_seen_q <= shift_valid ? now_ns[31:0] + shift : steady_ns + StaleMarginNs;
      end
      stale_left_q <= stale_left;
      if (stale_stage_q[0]) begin
        stale_until_q <= reset_seen_q + lead_q;
        stale_live_q  <= 1'b1;
      end else if (stale_stage_q == '0 && stale_left_q == LongPassed) begin
        stale_live_q <= 1'b0;
      end
      stale_present_q <= 32'(split_difference(stale_until_q, shift));
      stale_present_valid_q <= stale_live_q && shift_valid && stale_stage_q[1:0] == '0;
    end
  end

  assign before_cutoff = stale_present_valid_q &&
      launch.launch_ns[31:0] - stale_present_q >= 32'h8000_0000;
  assign stale_launch = !start_acyclic && before_cutoff;

  // A cyclic frame waits at its decision point for a count converted in the
  // present epoch, which after a step takes until the map is valid again
  // (up to 0.31 us). A frame that is dropped at its start needs none.
  logic count_bypass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_bypass_q <= 1'b0;
    end else begin
      count_bypass_q <= !tx_ready_q || stale_stage_q != '0 || before_cutoff;
    end
  end

  assign count_wait = !launch.count_valid && !count_bypass_q;
  assign drop_start = !tx_ready_q || stale_launch || stale_stage_q != '0;
  assign out_push   = data_valid && !drop_q && tx_ready_q;

  // patches: copy bit, forwarded flag and the two time datagram commands
  always_comb begin
    out_word = '0;
    out_word.word.data = data;
    if (return_index_q == FrameWordsWidth'(TagWordIndex) && source_q != SOURCE_FORWARD) begin
      out_word.word.data[CopyBit] = copy;
    end
    if (return_index_q == FrameWordsWidth'(FlagsWordIndex) && source_q == SOURCE_FORWARD) begin
      out_word.word.data[ForwardedBit] = 1'b1;
    end
    if (return_index_q == FrameWordsWidth'(PieceWordIndex) && source_q == SOURCE_FORWARD) begin
      out_word.word.data[PieceLow+:8] = piece_q;
    end
    if (time_dgs_q && return_index_q == FrameWordsWidth'(SourceDgWord) &&
        (source_q == SOURCE_FORWARD || !form_q.source)) begin
      out_word.word.data[CommandLow+:8] = CMD_NOP;
    end
    if (time_dgs_q && return_index_q == FrameWordsWidth'(MainDgWord) &&
        (source_q == SOURCE_FORWARD || !form_q.main)) begin
      out_word.word.data[CommandLow+:8] = CMD_NOP;
    end
    // the S copy carries the egress time of its own port
    if (time_dgs_q && copy && source_q == SOURCE_CYCLIC) begin
      if (return_index_q == FrameWordsWidth'(SourceTimeWord) ||
          return_index_q == FrameWordsWidth'(MainTimeWord)) begin
        out_word.word.data = egress_q[31:0];
      end
      if (return_index_q == FrameWordsWidth'(SourceTimeWord + 1) ||
          return_index_q == FrameWordsWidth'(MainTimeWord + 1)) begin
        out_word.word.data = egress_q[NS_W-1:32];
      end
    end
    out_word.word.bytes = 3'd4;
    if (return_index_q == words_q - 1'b1 && tail_bytes_q != '0) begin
      out_word.word.bytes = {1'b0, tail_bytes_q};
    end
    out_word.word.sof = return_index_q == '0;
    out_word.word.eof = return_index_q == words_q - 1'b1;
    out_word.timed = timed_q;
    out_word.launch_count = launch_count_q;
    out_word.id = id_q;
  end

  bdc_fifo #(
      .data_t(mac_tx_t),
      .DEPTH (OutDepth)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (!tx_ready_q),
      .in_valid (out_push),
      .in_ready (out_ready),
      .in_data  (out_word),
      .out_valid(out_valid),
      .out_ready(mac_ready && tx_ready_q),
      .out_data (mac_tx),
      .count    (out_count)
  );

  assign mac_valid = out_valid && tx_ready_q;

  // reports

  always_comb begin
    pending_in = '0;
    pending_in.id = id_q;
    if (push_skip) begin
      pending_in.source = skip_source_q;
      pending_in.skipped = 1'b1;
      pending_in.tag = skip_tag_q;
      pending_in.gen = skip_gen_q;
    end else if (start_acyclic) begin
      pending_in.source = acyclic_q.source;
      pending_in.tag = acyclic_q.tag;
      pending_in.gen = acyclic_q.gen;
    end else begin
      pending_in.source = SOURCE_CYCLIC;
      pending_in.skipped = !send || drop_head;
      // a late head counts only on a port that sends this copy
      pending_in.late = drop_stale || (drop_late && send);
      pending_in.tag = launch.tag;
      pending_in.gen = launch.gen;
      pending_in.slot = launch.slot;
      pending_in.cycle = launch.cycle;
    end
  end

  logic [$clog2(PendingDepth+1)-1:0] pending_count;
  logic                              report_fire;
  logic                              head_aborted;
  logic                              head_skipped;

  bdc_fifo #(
      .data_t(pending_t),
      .DEPTH (PendingDepth)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (pending_push),
      .in_ready (pending_ready),
      .in_data  (pending_in),
      .out_valid(pending_valid),
      .out_ready(report_fire),
      .out_data (pending_out),
      .count    (pending_count)
  );

  // The MAC's reports have no backpressure, so they are queued here. Every
  // report belongs to a frame still in the pending queue, so a queue as deep
  // as the pending one cannot overflow.
  logic                                     queued_valid;
  logic                                     queued_ready;
  mac_report_t                              queued;
  logic        [$clog2(PendingDepth+1)-1:0] queued_count;

  bdc_fifo #(
      .data_t(mac_report_t),
      .DEPTH (PendingDepth)
  ) u_mac_reports (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (mac_report_valid),
      .in_ready (queued_ready),
      .in_data  (mac_report),
      .out_valid(queued_valid),
      .out_ready(report_fire && !head_aborted && !head_skipped),
      .out_data (queued),
      .count    (queued_count)
  );

  // A copy not sent is reported at once, in order, and was never given an id.
  assign head_skipped = pending_valid && pending_out.skipped;
  assign mac_report_ready = 1'b1;
  assign report_valid = pending_valid && (head_skipped || head_aborted || queued_valid);
  assign report_fire = report_valid && report_ready;

  // frames the MAC will never report

  // The MAC flushes both transmit FIFOs in reset and reports none of the
  // frames they held. Every frame after the last MAC report is marked while
  // the transmit side is not ready, and so is every frame dropped at its
  // start. A marked frame is reported aborted when it reaches the head, in
  // order with the MAC's own reports. The marks are indexed by the low bits
  // of the frame id, which are unique among the frames in the mux.
  logic [     AbortSlots-1:0] aborted_q;
  logic [    REPORT_ID_W-1:0] report_id_q;
  logic [    REPORT_ID_W-1:0] mac_next_id_q;
  logic [    REPORT_ID_W-1:0] abort_first;
  logic [    REPORT_ID_W-1:0] abort_end;
  logic [    REPORT_ID_W-1:0] abort_span;
  logic [    REPORT_ID_W-1:0] mac_ahead;
  logic [AbortIndexWidth-1:0] head_slot;

  assign head_slot = pending_out.id[AbortIndexWidth-1:0];
  assign head_aborted = pending_valid && !pending_out.skipped && aborted_q[head_slot];
  assign mac_ahead = mac_next_id_q - report_id_q;
  assign abort_first = (32'(mac_ahead) <= PendingDepth) ? mac_next_id_q : report_id_q;
  assign abort_end = id_q + REPORT_ID_W'(active_q);
  assign abort_span = abort_end - abort_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted_q <= '0;
      report_id_q <= '0;
      mac_next_id_q <= '0;
    end else begin
      if (mac_report_valid) begin
        mac_next_id_q <= mac_report.id + 1'b1;
      end
      if (!tx_ready_q) begin
        for (int i = 0; i < AbortSlots; i++) begin
          if (AbortIndexWidth'(i) - abort_first[AbortIndexWidth-1:0] <
              abort_span[AbortIndexWidth-1:0]) begin
            aborted_q[i] <= 1'b1;
          end
        end
      end
      if (start_stream && drop_start) begin
        aborted_q[id_q[AbortIndexWidth-1:0]] <= 1'b1;
      end
      if (report_fire && !head_skipped) begin
        report_id_q <= report_id_q + 1'b1;
        if (head_aborted) begin
          aborted_q[head_slot] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    report = '0;
    report.tag = pending_out.tag;
    report.gen = pending_out.gen;
    report.copy = copy_q;
    report.source = pending_out.source;
    if (head_skipped) begin
      report.launched = 1'b0;
      report.late = pending_out.late;
    end else if (head_aborted) begin
      report.aborted = 1'b1;
    end else begin
      report.launched  = queued.launched;
      report.late      = queued.late;
      report.aborted   = queued.aborted;
      report.sfd_count = queued.sfd_count;
    end
    report.slot   = pending_out.slot;
    report.cycle  = pending_out.cycle;
    report.no_tag = 1'b0;
  end

  // busy-until time and acyclic gate

  bdc_tx_mux_gate u_gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .now_ns           (now_ns),
      .steady_ns        (steady_ns),
      .shift            (shift),
      .shift_valid      (shift_valid),
      .guard_ns         (guard_ns),
      .tx_domain_ready  (tx_ready_q),
      .launch_start     (start_cyclic),
      .launch_armed     (armed_q),
      .launch_ns        (launch.launch_ns[31:0]),
      .launch_bytes     (launch.bytes),
      .commit_held      (acyclic_pending_q),
      .updating         (updating),
      .hold_launch      (hold_launch),
      .next_launch_valid(next_launch_valid),
      .next_launch_ns   (next_launch_ns),
      .gate_req_valid   (gate_req_valid),
      .gate_req_bytes   (gate_req_bytes),
      .gate_rsp_valid   (gate_rsp_valid),
      .gate_rsp_open    (gate_rsp_open),
      .room_valid       (room_valid),
      .room_ns          (room_ns),
      .gate_commit_valid(gate_commit_valid),
      .gate_commit_ready(gate_commit_ready),
      .gate_commit_bytes(gate_commit_bytes)
  );

`ifndef SYNTHESIS
  // the time values of both time datagrams lie on whole words
  initial begin
    assert ((SOURCE_DG_OFFSET + DG_HEADER_BYTES) % WORD_BYTES == 0 &&
            (MAIN_DG_OFFSET + DG_HEADER_BYTES) % WORD_BYTES == 0)
    else $error("bdc_tx_mux: time values not word aligned");
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        launch_valid,
        frame_read_ready,
        frame_data_valid,
        slot_read_ready,
        slot_data_valid,
        dc_read_ready,
        dc_data_valid,
        forward_valid,
        mac_ready,
        mac_report_valid,
        report_ready,
        gate_req_valid,
        gate_commit_valid,
        gate_commit_start_valid,
        gate_skip_valid
      }
  ))
  else $error("bdc_tx_mux: unknown control input");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {red_state.mode, red_state.open}
  ))
  else $error("bdc_tx_mux: unknown mode");

  assert property (@(posedge clk) disable iff (!rst_n)
                   frame_read_valid && !frame_read_ready |=>
                   frame_read_valid && $stable(
      frame_read_address
  ))
  else $error("bdc_tx_mux: frame read withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n)
                   slot_read_valid && !slot_read_ready |=> slot_read_valid && $stable(
      slot_read_word
  ))
  else $error("bdc_tx_mux: slot read withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n)
                   dc_read_valid && !dc_read_ready |=> dc_read_valid && $stable(
      dc_read_word
  ))
  else $error("bdc_tx_mux: DC engine read withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n)
                   (frame_data_valid || slot_data_valid || dc_data_valid) |-> outstanding_q != '0)
  else $error("bdc_tx_mux: frame data without a read");

  assert property (@(posedge clk) disable iff (!rst_n)
                   !((frame_data_valid && source_q != SOURCE_CYCLIC) ||
                     (slot_data_valid && source_q != SOURCE_DMA) ||
                     (dc_data_valid && source_q != SOURCE_DC)))
  else $error("bdc_tx_mux: data from a source not being read");

  assert property (@(posedge clk) disable iff (!rst_n)
                   data_valid && source_q == SOURCE_FORWARD |->
                   forward_word.sof == (return_index_q == '0) &&
                   forward_word.eof == (return_index_q == words_q - 1'b1))
  else $error("bdc_tx_mux: forwarded frame length differs from its stream");

  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_ready)
  else $error("bdc_tx_mux: word queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) !tx_ready_q |-> !mac_valid)
  else $error("bdc_tx_mux: word sent while the transmit side is in reset");

  assert property (@(posedge clk) disable iff (!rst_n) mac_report_valid |-> tx_domain_ready)
  else $error("bdc_tx_mux: MAC report while the transmit side is in reset");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(abort_span) <= PendingDepth + 1)
  else $error("bdc_tx_mux: frames in flight past the abort marks");

  assert property (@(posedge clk) disable iff (!rst_n)
                   start_cyclic |-> launch.bytes != '0 && launch.base[1:0] == 2'b00)
  else $error("bdc_tx_mux: launch of an empty or unaligned frame");

  assert property (@(posedge clk) disable iff (!rst_n)
                   gate_commit_valid && gate_commit_ready && gate_commit_start_valid |->
                   gate_commit_start.bytes != '0 && gate_commit_start.source != SOURCE_CYCLIC)
  else $error("bdc_tx_mux: empty or cyclic frame committed at the gate");

  assert property (@(posedge clk) disable iff (!rst_n) mac_report_valid |-> pending_valid)
  else $error("bdc_tx_mux: MAC report without a frame");

  assert property (@(posedge clk) disable iff (!rst_n)
                   mac_valid && mac_tx.word.sof |-> !aborted_q[mac_tx.id[AbortIndexWidth-1:0]])
  else $error("bdc_tx_mux: aborted frame sent");

  assert property (@(posedge clk) disable iff (!rst_n) mac_report_valid |-> queued_ready)
  else $error("bdc_tx_mux: MAC report queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) queued_count <= pending_count)
  else $error("bdc_tx_mux: more MAC reports than frames");

  assert property (@(posedge clk) disable iff (!rst_n)
                   queued_valid && !head_aborted && !head_skipped |->
                   pending_valid && queued.id == pending_out.id)
  else $error("bdc_tx_mux: MAC report out of order");

  assert property (@(posedge clk) disable iff (!rst_n)
                   report_valid && !report_ready |=> report_valid && $stable(
      report
  ))
  else $error("bdc_tx_mux: report changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(pending_count) <= PendingDepth)
  else $error("bdc_tx_mux: pending count past depth");

  assert property (@(posedge clk) disable iff (!rst_n) start_cyclic |-> $past(due))
  else $error("bdc_tx_mux: cyclic frame started before its decision point");

  assert property (@(posedge clk) disable iff (!rst_n) armed_q |-> launch_valid)
  else $error("bdc_tx_mux: launch withdrawn after its start was decided");

  assert property (@(posedge clk) disable iff (!rst_n) armed_q |-> !start_acyclic && !active_q)
  else $error("bdc_tx_mux: cyclic start decided while another frame starts");

  assert property (@(posedge clk) disable iff (!rst_n) !(start_acyclic && start_cyclic))
  else $error("bdc_tx_mux: two frames started at once");

  assert property (@(posedge clk) disable iff (!rst_n) launch_valid |-> !$isunknown(
      {launch.stale, launch.count_valid}
  ))
  else $error("bdc_tx_mux: unknown stale or count mark");

  assert property (@(posedge clk) disable iff (!rst_n) stale |-> launch_valid)
  else $error("bdc_tx_mux: launch withdrawn before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
                   drop_stale |-> !start_cyclic && !start_acyclic && !push_skip)
  else $error("bdc_tx_mux: stale frame dropped with another start");

  assert property (@(posedge clk) disable iff (!rst_n)
                   drop_late |-> !start_cyclic && !start_acyclic && !push_skip && !armed_q)
  else $error("bdc_tx_mux: late frame dropped with another start");

  assert property (@(posedge clk) disable iff (!rst_n) late_q != '0 |-> launch_valid)
  else $error("bdc_tx_mux: late launch withdrawn before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
                   gate_skip_valid |-> !(gate_commit_valid && gate_commit_start_valid))
  else $error("bdc_tx_mux: frame committed and skipped on one port");
`endif

endmodule
