module bdc_regs_ring #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type ctrl_t = bdc_pkg::bdc_ring_ctrl_t,
    parameter type status_t = bdc_pkg::bdc_ring_status_t,
    parameter type stats_t = bdc_pkg::bdc_mac_stats_t,
    parameter type table_req_t = bdc_pkg::bdc_table_req_t,
    parameter type table_rsp_t = bdc_pkg::bdc_table_rsp_t
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // register access, word offset inside the ring window
    input  logic                             access_valid,
    input  logic                             access_write,
    input  logic       [               11:0] access_word,
    input  logic       [               31:0] access_wdata,
    output logic                             done,
    output logic       [               31:0] rdata,
    output logic                             error,
    // clear of the table after reset
    output logic                             clear_done,
    // ring
    output ctrl_t                            ctrl,
    // the interrupt events of the status are taken by the interrupt group
    /* verilator lint_off UNUSEDSIGNAL */
    input  status_t                          status,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [bdc_pkg::COPIES-1:0] link,
    output logic                             output_commit,
    output logic                             table_cause,
    // statistics of P and S
    input  stats_t                           stats          [bdc_pkg::COPIES],
    output logic       [bdc_pkg::COPIES-1:0] stats_clear,
    // table port of the scheduler
    output logic                             table_req_valid,
    input  logic                             table_req_ready,
    output table_req_t                       table_req,
    input  logic                             table_rsp_valid,
    input  table_rsp_t                       table_rsp
);

  import bdc_pkg::*;

  localparam int unsigned StatsWords = 11;
  localparam int unsigned SlotCount = Cfg.slots;
  localparam int unsigned DescCount = Cfg.descriptors;
  localparam logic [31:0] FastMin = 32'd31_250;
  localparam logic [31:0] FastMax = 32'd1_000_000;
  localparam logic [31:0] SlowMax = 32'd10_000_000;
  localparam logic [31:0] GuardMin = 32'd112;
  localparam logic [NODE_W-1:0] NodesMax = NODE_W'(Cfg.nodes);

  // settings words
  localparam logic [4:0] WordCtrl = 5'd0;
  localparam logic [4:0] WordEthertype = 5'd1;
  localparam logic [4:0] WordSrcLo = 5'd2;
  localparam logic [4:0] WordSrcHi = 5'd3;
  localparam logic [4:0] WordDstLo = 5'd4;
  localparam logic [4:0] WordDstHi = 5'd5;
  localparam logic [4:0] WordNodes = 5'd6;
  localparam logic [4:0] WordStartLo = 5'd8;
  localparam logic [4:0] WordStartHi = 5'd9;
  localparam logic [4:0] WordFast = 5'd10;
  localparam logic [4:0] WordSlow = 5'd11;
  localparam logic [4:0] WordLead = 5'd12;
  localparam logic [4:0] WordGuard = 5'd13;
  localparam logic [4:0] WordTimeoutNormal = 5'd14;
  localparam logic [4:0] WordTimeoutBroken = 5'd15;
  localparam logic [4:0] WordOutputCommit = 5'd16;
  localparam logic [4:0] WordImageStatus = 5'd17;
  localparam logic [4:0] WordInputSwaps = 5'd18;
  localparam logic [4:0] WordInputCycle = 5'd19;
  localparam logic [4:0] WordTableCommit = 5'd20;
  localparam logic [4:0] WordTableStatus = 5'd21;
  localparam logic [4:0] WordGap = 5'd22;
  localparam logic [4:0] WordStatus = 5'd24;
  localparam logic [4:0] WordCycle = 5'd25;
  localparam logic [4:0] WordHops = 5'd26;
  localparam logic [4:0] WordFramesLost = 5'd27;
  localparam logic [4:0] WordNotLaunched = 5'd28;
  localparam logic [4:0] WordDropped = 5'd29;
  localparam logic [4:0] WordStatsClear = 5'd30;

  typedef enum logic [3:0] {
    STATE_IDLE,
    STATE_TABLE_READ,
    STATE_TABLE_WAIT,
    STATE_TABLE_WRITE,
    STATE_MULTIPLY,
    STATE_SLOT_SCAN,
    STATE_CHECK,
    STATE_CLEAR,
    STATE_COMMIT,
    STATE_RESPOND
  } state_e;

  state_e              state_q;

  // window decode
  logic                area_settings;
  logic                area_stats;
  logic                area_slot;
  logic                area_desc;
  logic   [       4:0] settings_word;
  logic                stats_port;
  logic   [       3:0] stats_word;
  logic   [       1:0] entry_word;
  logic   [DESC_W-1:0] entry_index;

  assign area_settings = access_word[11:5] == '0;
  assign area_stats = access_word[11:5] == 7'h02 && access_word[3:0] < 4'(StatsWords);
  assign area_slot = access_word[11:7] == 5'h02;
  assign area_desc = access_word[11];
  assign settings_word = access_word[4:0];
  assign stats_port = access_word[4];
  assign stats_word = access_word[3:0];
  assign entry_word = area_desc ? access_word[1:0] : {1'b0, access_word[0]};
  assign entry_index = area_desc ? access_word[10:2] : DESC_W'(access_word[6:1]);

  // settings
  logic              enable_q;
  logic [      15:0] ethertype_q;
  logic [      47:0] source_mac_q;
  logic [      47:0] destination_mac_q;
  logic [NODE_W-1:0] nodes_q;
  logic [  NS_W-1:0] start_q;
  logic [      31:0] fast_q;
  logic [      15:0] slow_multiple_q;
  logic [      31:0] lead_q;
  logic [      31:0] guard_q;
  logic [      31:0] timeout_normal_q;
  logic [      31:0] timeout_broken_q;

  always_comb begin
    ctrl = '0;
    ctrl.enable = enable_q;
    ctrl.ethertype = ethertype_q;
    ctrl.source_mac = source_mac_q;
    ctrl.destination_mac = destination_mac_q;
    ctrl.node_count = nodes_q;
    ctrl.start_ns = start_q;
    ctrl.fast_cycle_ns = fast_q;
    ctrl.slow_multiple = slow_multiple_q;
    ctrl.lead_ns = lead_q;
    ctrl.guard_ns = guard_q;
    ctrl.timeout_normal_ns = timeout_normal_q;
    ctrl.timeout_broken_ns = timeout_broken_q;
  end

  // ranges, registered so the enable check sees settled flags
  logic range_ok_q;
  logic fast_ok_q;
  logic lead_ok_q;
  logic guard_ok_q;
  logic rest_ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fast_ok_q  <= 1'b0;
      lead_ok_q  <= 1'b0;
      guard_ok_q <= 1'b0;
      rest_ok_q  <= 1'b0;
      range_ok_q <= 1'b0;
    end else begin
      fast_ok_q <= fast_q >= FastMin && fast_q <= FastMax;
      lead_ok_q <= lead_q < fast_q;
      guard_ok_q <= guard_q >= GuardMin && guard_q < fast_q;
      rest_ok_q <= slow_multiple_q != '0 && timeout_normal_q != '0 && timeout_broken_q != '0 &&
          nodes_q != '0 && nodes_q <= NodesMax;
      range_ok_q <= fast_ok_q && lead_ok_q && guard_ok_q && rest_ok_q;
    end
  end

  // locked settings
  logic locked;
  logic settings_writable;
  logic settings_locked_word;

  assign locked = enable_q || status.draining;
  assign settings_locked_word = settings_word inside {WordEthertype, WordSrcLo, WordSrcHi,
      WordDstLo, WordDstHi, WordNodes, WordStartLo, WordStartHi, WordFast, WordSlow, WordLead};
  assign settings_writable = settings_word inside {WordCtrl, WordEthertype, WordSrcLo, WordSrcHi,
      WordDstLo, WordDstHi, WordNodes, WordStartLo, WordStartHi, WordFast, WordSlow, WordLead,
      WordGuard, WordTimeoutNormal, WordTimeoutBroken, WordOutputCommit, WordTableCommit,
      WordStatsClear};

  // counters kept here from the ring's events
  logic [       31:0] input_swaps_q;
  logic [CYCLE_W-1:0] input_cycle_q;
  logic [       31:0] frames_lost_q;
  logic [       31:0] not_launched_q;
  logic [       31:0] dropped_q;
  logic               counters_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_swaps_q <= '0;
      input_cycle_q <= '0;
      frames_lost_q <= '0;
      not_launched_q <= '0;
      dropped_q <= '0;
    end else begin
      if (status.input_swap) begin
        input_swaps_q <= input_swaps_q + 1'b1;
        input_cycle_q <= status.input_cycle;
      end

      // a clear in the cycle of an event keeps that event
      if (counters_clear) begin
        frames_lost_q <= 32'(status.frame_lost);
        not_launched_q <= 32'(status.not_launched);
        dropped_q <= 32'(status.copy_dropped);
      end else begin
        frames_lost_q <= frames_lost_q + 32'(status.frame_lost);
        not_launched_q <= not_launched_q + 32'(status.not_launched);
        dropped_q <= dropped_q + 32'(status.copy_dropped);
      end
    end
  end

  // read values of the settings area
  logic [31:0] settings_value;

  always_comb begin
    settings_value = '0;
    case (settings_word)
      WordCtrl: settings_value = {31'd0, enable_q};
      WordEthertype: settings_value = {16'd0, ethertype_q};
      WordSrcLo: settings_value = source_mac_q[31:0];
      WordSrcHi: settings_value = {16'd0, source_mac_q[47:32]};
      WordDstLo: settings_value = destination_mac_q[31:0];
      WordDstHi: settings_value = {16'd0, destination_mac_q[47:32]};
      WordNodes: settings_value = 32'(nodes_q);
      WordStartLo: settings_value = start_q[31:0];
      WordStartHi: settings_value = start_q[63:32];
      WordFast: settings_value = fast_q;
      WordSlow: settings_value = {16'd0, slow_multiple_q};
      WordLead: settings_value = lead_q;
      WordGuard: settings_value = guard_q;
      WordTimeoutNormal: settings_value = timeout_normal_q;
      WordTimeoutBroken: settings_value = timeout_broken_q;
      WordImageStatus:
      settings_value = {29'd0, status.input_bank, status.output_bank, status.commit_pending};
      WordInputSwaps: settings_value = input_swaps_q;
      WordInputCycle: settings_value = input_cycle_q;
      WordTableStatus:
      settings_value = {
        20'd0,
        status.table_reason,
        4'd0,
        status.table_rejected,
        status.table_bank,
        status.table_pending,
        status.table_busy
      };
      WordGap: settings_value = status.table_gap;
      WordStatus: settings_value = {27'd0, link, status.broken, status.draining, status.running};
      WordCycle: settings_value = status.cycle;
      WordHops: settings_value = {status.hops_valid, 22'd0, status.hops};
      WordFramesLost: settings_value = frames_lost_q;
      WordNotLaunched: settings_value = not_launched_q;
      WordDropped: settings_value = dropped_q;
      default: settings_value = '0;
    endcase
  end

  logic settings_readable;

  assign settings_readable = !(settings_word inside {5'd7, 5'd23, 5'd31});

  // statistics words in the order of the counters
  logic [31:0] stats_value;

  always_comb begin
    stats_t port_stats;
    port_stats = stats[stats_port];
    case (stats_word)
      4'd0: stats_value = port_stats.frames_out;
      4'd1: stats_value = port_stats.bytes_out;
      4'd2: stats_value = port_stats.frames_in;
      4'd3: stats_value = port_stats.bytes_in;
      4'd4: stats_value = port_stats.fcs_errors;
      4'd5: stats_value = port_stats.runts;
      4'd6: stats_value = port_stats.oversize;
      4'd7: stats_value = port_stats.rx_errors;
      4'd8: stats_value = port_stats.aborted;
      4'd9: stats_value = port_stats.overflows;
      4'd10: stats_value = port_stats.late;
      default: stats_value = '0;
    endcase
  end

  // table entries as register words
  function automatic logic [31:0] slot_word(input bdc_slot_t slot, input logic word);
    if (!word) begin
      return slot.offset_ns;
    end
    return {slot.valid, slot.cycle_class, 4'd0, slot.desc_count, 7'd0, slot.first_desc};
  endfunction

  function automatic bdc_slot_t slot_merge(input bdc_slot_t slot, input logic word,
                                           input logic [31:0] value);
    bdc_slot_t merged;
    merged = slot;
    if (!word) begin
      merged.offset_ns = value;
    end else begin
      merged.first_desc = value[DESC_W-1:0];
      merged.desc_count = value[16+:DESC_W+1];
      merged.cycle_class = bdc_cycle_class_e'(value[30]);
      merged.valid = value[31];
    end
    return merged;
  endfunction

  function automatic logic [31:0] desc_word(input bdc_desc_t desc, input logic [1:0] word);
    case (word)
      2'd0: return desc.address;
      2'd1: return {desc.expected_wkc, 8'd0, desc.command};
      2'd2: return {5'd0, desc.out_len, 2'd0, desc.out_offset};
      default: return {5'd0, desc.in_len, 2'd0, desc.in_offset};
    endcase
  endfunction

  function automatic bdc_desc_t desc_merge(input bdc_desc_t desc, input logic [1:0] word,
                                           input logic [31:0] value);
    bdc_desc_t merged;
    merged = desc;
    case (word)
      2'd0: merged.address = value;
      2'd1: begin
        merged.command = bdc_cmd_e'(value[7:0]);
        merged.expected_wkc = value[31:16];
      end
      2'd2: begin
        merged.out_offset = value[IMAGE_ADDR_W-1:0];
        merged.out_len = value[16+:DG_LEN_W];
      end
      default: begin
        merged.in_offset = value[IMAGE_ADDR_W-1:0];
        merged.in_len = value[16+:DG_LEN_W];
      end
    endcase
    return merged;
  endfunction

  // Software may put every command of the protocol into a descriptor except
  // the two that the block keeps for its own datagrams.
  logic command_allowed;

  assign command_allowed = access_wdata[7:0] <= 8'(CMD_LOG_RW);

  // access held for the table walk
  logic                    write_q;
  logic                    desc_q;
  logic       [       1:0] word_q;
  logic       [DESC_W-1:0] index_q;
  logic       [      31:0] wdata_q;
  table_rsp_t              entry_q;

  // enable check: slow length by shift and add, then every slot
  logic       [      31:0] slow_q;
  logic                    slow_over_q;
  logic       [       4:0] multiply_step_q;
  logic       [  SLOT_W:0] scan_issue_q;
  logic       [  SLOT_W:0] scan_return_q;
  logic                    scan_fail_q;
  logic       [      31:0] slow_shifted;
  logic       [      32:0] slow_sum;
  logic                    multiply_bit;

  assign multiply_bit = slow_multiple_q[4'(15-multiply_step_q[3:0])];
  assign slow_shifted = {slow_q[30:0], 1'b0};
  assign slow_sum = {1'b0, slow_shifted} + {1'b0, multiply_bit ? fast_q : 32'd0};

  // clear walk after reset
  logic [DESC_W:0] clear_index_q;

  // access dispatch
  logic access_settings_write;
  logic access_refused;

  always_comb begin
    access_refused = 1'b0;
    if (access_write) begin
      if (!settings_writable) begin
        access_refused = 1'b1;
      end else if (settings_locked_word && locked) begin
        access_refused = 1'b1;
      end else if (settings_word == WordGuard && access_wdata < GuardMin) begin
        access_refused = 1'b1;
      end else if (settings_word == WordCtrl && access_wdata[0] && !enable_q &&
                   status.draining) begin
        access_refused = 1'b1;
      end else if (settings_word == WordTableCommit && access_wdata[0] && status.table_busy) begin
        access_refused = 1'b1;
      end
    end else if (!settings_readable) begin
      access_refused = 1'b1;
    end
  end

  assign access_settings_write = access_valid && area_settings && access_write && !access_refused;
  assign counters_clear = access_settings_write && settings_word == WordStatsClear &&
      access_wdata[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      ethertype_q <= 16'h88B5;
      source_mac_q <= '0;
      destination_mac_q <= 48'hFFFF_FFFF_FFFF;
      nodes_q <= '0;
      start_q <= '0;
      fast_q <= 32'd1_000_000;
      slow_multiple_q <= 16'd1;
      lead_q <= 32'd10_000;
      guard_q <= 32'd1_000;
      timeout_normal_q <= 32'd500_000;
      timeout_broken_q <= 32'd1_000_000;
      output_commit <= 1'b0;
      table_cause <= 1'b0;
      stats_clear <= '0;
    end else begin
      output_commit <= 1'b0;
      table_cause   <= status.table_event;
      stats_clear   <= '0;

      if (access_settings_write) begin
        case (settings_word)
          // setting ENABLE runs the check first
          WordCtrl: begin
            if (!access_wdata[0]) begin
              enable_q <= 1'b0;
            end
          end
          WordEthertype: ethertype_q <= access_wdata[15:0];
          WordSrcLo: source_mac_q[31:0] <= access_wdata;
          WordSrcHi: source_mac_q[47:32] <= access_wdata[15:0];
          WordDstLo: destination_mac_q[31:0] <= access_wdata;
          WordDstHi: destination_mac_q[47:32] <= access_wdata[15:0];
          WordNodes: nodes_q <= access_wdata[NODE_W-1:0];
          WordStartLo: start_q[31:0] <= access_wdata;
          WordStartHi: start_q[63:32] <= access_wdata;
          WordFast: fast_q <= access_wdata;
          WordSlow: slow_multiple_q <= access_wdata[15:0];
          WordLead: lead_q <= access_wdata;
          WordGuard: guard_q <= access_wdata;
          WordTimeoutNormal: timeout_normal_q <= access_wdata;
          WordTimeoutBroken: timeout_broken_q <= access_wdata;
          WordOutputCommit: output_commit <= access_wdata[0];
          WordStatsClear: stats_clear <= access_wdata[1:0];
          default: begin
          end
        endcase
      end

      if (state_q == STATE_CHECK && range_ok_q && !slow_over_q && slow_q <= SlowMax &&
          !scan_fail_q) begin
        enable_q <= 1'b1;
      end
    end
  end

  // table port requests
  always_comb begin
    table_req_valid = 1'b0;
    table_req = '0;
    case (state_q)
      STATE_TABLE_READ: begin
        table_req_valid = 1'b1;
        table_req.kind  = desc_q ? TABLE_DESC : TABLE_SLOT;
        table_req.index = index_q;
      end
      STATE_TABLE_WRITE: begin
        table_req_valid = 1'b1;
        table_req.kind  = desc_q ? TABLE_DESC : TABLE_SLOT;
        table_req.write = 1'b1;
        table_req.index = index_q;
        table_req.slot  = slot_merge(entry_q.slot, word_q[0], wdata_q);
        table_req.desc  = desc_merge(entry_q.desc, word_q, wdata_q);
      end
      // the enable check reads the active bank
      STATE_SLOT_SCAN: begin
        table_req_valid  = scan_issue_q < (SLOT_W + 1)'(SlotCount);
        table_req.kind   = TABLE_SLOT;
        table_req.active = 1'b1;
        table_req.index  = DESC_W'(scan_issue_q);
      end
      // each clear zeroes a slot and a descriptor, of the shadow bank first
      STATE_CLEAR: begin
        table_req_valid  = 1'b1;
        table_req.write  = 1'b1;
        table_req.kind   = TABLE_CLEAR;
        table_req.active = clear_index_q[DESC_W];
        table_req.index  = clear_index_q[DESC_W-1:0];
      end
      STATE_COMMIT: begin
        table_req_valid = 1'b1;
        table_req.write = 1'b1;
        table_req.kind  = TABLE_COMMIT;
      end
      default: begin
      end
    endcase
  end

  // slot check of one returned entry
  logic [31:0] class_length;
  logic        slot_bad;

  assign class_length = table_rsp.slot.cycle_class == CLASS_SLOW ? slow_q : fast_q;
  assign slot_bad = (scan_return_q == '0 && !table_rsp.slot.valid) ||
      (table_rsp.slot.valid && table_rsp.slot.offset_ns >= class_length);

  // sequencer
  logic table_fire;

  assign table_fire = table_req_valid && table_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STATE_CLEAR;
      done <= 1'b0;
      rdata <= '0;
      error <= 1'b0;
      write_q <= 1'b0;
      desc_q <= 1'b0;
      word_q <= '0;
      index_q <= '0;
      wdata_q <= '0;
      entry_q <= '0;
      slow_q <= '0;
      slow_over_q <= 1'b0;
      multiply_step_q <= '0;
      scan_issue_q <= '0;
      scan_return_q <= '0;
      scan_fail_q <= 1'b0;
      clear_index_q <= '0;
      clear_done <= 1'b0;
    end else begin
      done  <= 1'b0;
      rdata <= '0;
      error <= 1'b0;
      case (state_q)
        STATE_IDLE: begin
          if (access_valid) begin
            write_q <= access_write;
            desc_q  <= area_desc;
            word_q  <= entry_word;
            index_q <= entry_index;
            wdata_q <= access_wdata;
            if (area_settings) begin
              if (access_write && settings_word == WordCtrl && access_wdata[0] && !enable_q &&
                  !access_refused) begin
                slow_q <= '0;
                slow_over_q <= 1'b0;
                multiply_step_q <= '0;
                state_q <= STATE_MULTIPLY;
              end else if (access_write && settings_word == WordTableCommit && access_wdata[0] &&
                           !access_refused) begin
                state_q <= STATE_COMMIT;
              end else begin
                done  <= 1'b1;
                error <= access_refused;
                rdata <= (access_write || access_refused) ? '0 : settings_value;
              end
            end else if (area_stats) begin
              done  <= 1'b1;
              error <= access_write;
              rdata <= access_write ? '0 : stats_value;
            end else if (area_slot || area_desc) begin
              if (status.table_busy ||
                  (access_write && area_desc && entry_word == 2'd1 && !command_allowed)) begin
                done  <= 1'b1;
                error <= 1'b1;
              end else begin
                state_q <= STATE_TABLE_READ;
              end
            end else begin
              done  <= 1'b1;
              error <= 1'b1;
            end
          end
        end

        // descriptor and slot words are written by read, merge and write
        STATE_TABLE_READ: begin
          if (table_fire) begin
            state_q <= STATE_TABLE_WAIT;
          end
        end
        STATE_TABLE_WAIT: begin
          if (table_rsp_valid) begin
            entry_q <= table_rsp;
            if (write_q) begin
              state_q <= STATE_TABLE_WRITE;
            end else begin
              done <= 1'b1;
              rdata <= desc_q ? desc_word(
                  table_rsp.desc, word_q
              ) : slot_word(
                  table_rsp.slot, word_q[0]
              );
              state_q <= STATE_IDLE;
            end
          end
        end
        STATE_TABLE_WRITE, STATE_COMMIT: begin
          if (table_fire) begin
            done <= 1'b1;
            state_q <= STATE_IDLE;
          end
        end

        STATE_MULTIPLY: begin
          slow_q <= slow_sum[31:0];
          slow_over_q <= slow_over_q || slow_q[31] || slow_sum[32];
          multiply_step_q <= multiply_step_q + 1'b1;
          if (multiply_step_q == 5'd15) begin
            scan_issue_q <= '0;
            scan_return_q <= '0;
            scan_fail_q <= 1'b0;
            state_q <= STATE_SLOT_SCAN;
          end
        end
        STATE_SLOT_SCAN: begin
          if (table_fire) begin
            scan_issue_q <= scan_issue_q + 1'b1;
          end
          if (table_rsp_valid) begin
            scan_return_q <= scan_return_q + 1'b1;
            scan_fail_q   <= scan_fail_q || slot_bad;
            if (scan_return_q == (SLOT_W + 1)'(SlotCount - 1)) begin
              state_q <= STATE_CHECK;
            end
          end
        end
        STATE_CHECK: begin
          done <= 1'b1;
          error <= !(range_ok_q && !slow_over_q && slow_q <= SlowMax && !scan_fail_q);
          state_q <= STATE_IDLE;
        end

        STATE_CLEAR: begin
          if (table_fire) begin
            clear_index_q <= clear_index_q + 1'b1;
            if (clear_index_q == (DESC_W + 1)'(2 * DescCount - 1)) begin
              clear_done <= 1'b1;
              state_q <= STATE_IDLE;
            end
          end
        end

        default: begin
          state_q <= STATE_IDLE;
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
                   access_valid |-> state_q == STATE_IDLE && clear_done)
  else $error("bdc_regs_ring: access while busy");

  assert property (@(posedge clk) disable iff (!rst_n)
                   table_req_valid && !table_req_ready |=> table_req_valid && $stable(
      table_req
  ))
  else $error("bdc_regs_ring: table request changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n) done |-> !error || rdata == '0)
  else $error("bdc_regs_ring: refused access returned data");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      enable_q
  ) |-> $past(
      state_q
  ) == STATE_CHECK)
  else $error("bdc_regs_ring: ring enabled without its check");

`endif

endmodule
