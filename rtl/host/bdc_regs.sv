module bdc_regs #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type ring_ctrl_t = bdc_pkg::bdc_ring_ctrl_t,
    parameter type ring_status_t = bdc_pkg::bdc_ring_status_t,
    parameter type stats_t = bdc_pkg::bdc_mac_stats_t,
    parameter type table_req_t = bdc_pkg::bdc_table_req_t,
    parameter type table_rsp_t = bdc_pkg::bdc_table_rsp_t,
    parameter type time_ctrl_t = bdc_pkg::bdc_time_ctrl_t,
    parameter type error_t = bdc_pkg::bdc_error_t,
    parameter int unsigned ERROR_INPUTS = bdc_pkg::REG_ERROR_INPUTS,
    // groups of bdc_pkg::REG_EXT_* whose unit is connected
    parameter logic [bdc_pkg::REG_EXT_GROUPS-1:0] EXT_PRESENT = bdc_pkg::REG_EXT_PRESENT
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    // AXI4-Lite subordinate
    // address bits [1:0] are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               [                15:0] s_axil_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    // protection is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               [                 2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      s_axil_awvalid,
    output logic                                      s_axil_awready,
    input  logic               [                31:0] s_axil_wdata,
    input  logic               [                 3:0] s_axil_wstrb,
    input  logic                                      s_axil_wvalid,
    output logic                                      s_axil_wready,
    output logic               [                 1:0] s_axil_bresp,
    output logic                                      s_axil_bvalid,
    input  logic                                      s_axil_bready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               [                15:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               [                 2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      s_axil_arvalid,
    output logic                                      s_axil_arready,
    output logic               [                31:0] s_axil_rdata,
    output logic               [                 1:0] s_axil_rresp,
    output logic                                      s_axil_rvalid,
    input  logic                                      s_axil_rready,
    // end of the clear after reset, also for the image port
    output logic                                      init_done,
    // time base
    input  bdc_pkg::bdc_time_t                        system_time,
    input  logic               [bdc_pkg::EPOCH_W-1:0] epoch,
    output time_ctrl_t                                time_ctrl,
    input  logic                                      servo_enable,
    input  logic               [ bdc_pkg::RATE_W-1:0] time_rate,
    // ports
    input  logic               [  bdc_pkg::PORTS-1:0] link_up,
    input  logic               [  bdc_pkg::PORTS-1:0] rx_ready,
    input  logic                                      tx_ready,
    output logic               [  bdc_pkg::PORTS-1:0] port_enable,
    output logic               [  bdc_pkg::PORTS-1:0] link,
    output logic               [                23:0] tx_latency     [bdc_pkg::PORTS],
    output logic               [                23:0] rx_latency     [bdc_pkg::PORTS],
    input  stats_t                                    stats          [bdc_pkg::PORTS],
    output logic               [  bdc_pkg::PORTS-1:0] stats_clear,
    // rings
    output ring_ctrl_t                                ring_ctrl      [bdc_pkg::RINGS],
    input  ring_status_t                              ring_status    [bdc_pkg::RINGS],
    output logic               [  bdc_pkg::RINGS-1:0] output_commit,
    output logic               [  bdc_pkg::RINGS-1:0] table_req_valid,
    input  logic               [  bdc_pkg::RINGS-1:0] table_req_ready,
    output table_req_t                                table_req      [bdc_pkg::RINGS],
    input  logic               [  bdc_pkg::RINGS-1:0] table_rsp_valid,
    input  table_rsp_t                                table_rsp      [bdc_pkg::RINGS],
    // error records of the units
    input  logic               [    ERROR_INPUTS-1:0] error_valid,
    input  error_t                                    error_record   [  ERROR_INPUTS],
    // register groups of the other units
    output logic [bdc_pkg::REG_EXT_GROUPS-1:0]        ext_access_valid,
    output logic                                      ext_access_write,
    output logic [bdc_pkg::REG_EXT_WORD_W-1:0]        ext_access_word,
    output logic [                31:0]               ext_access_wdata,
    input  logic [bdc_pkg::REG_EXT_GROUPS-1:0]        ext_done,
    input  logic [                31:0]               ext_rdata      [bdc_pkg::REG_EXT_GROUPS],
    input  logic [bdc_pkg::REG_EXT_GROUPS-1:0]        ext_error,
    // interrupt causes of the other units, by bdc_pkg::IRQ_*
    input  logic [bdc_pkg::IRQ_CAUSES-1:0]            unit_cause,
    output logic                                      irq
);

  import bdc_pkg::*;

  localparam int unsigned ErrorSources = ERROR_INPUTS + PORTS;
  localparam int unsigned Causes = IRQ_CAUSES;
  localparam int unsigned InitCycles = 1024;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // register groups
  localparam int unsigned Groups = 4 + RINGS + REG_EXT_GROUPS;
  localparam int unsigned GroupGlobal = 0;
  localparam int unsigned GroupTime = 1;
  localparam int unsigned GroupIrq = 2;
  localparam int unsigned GroupErrorLog = 3;
  localparam int unsigned GroupRing = 4;
  localparam int unsigned GroupExt = 4 + RINGS;

  // clear after reset
  logic [$clog2(InitCycles+1)-1:0] init_count_q;
  logic [               RINGS-1:0] ring_clear_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count_q <= '0;
      init_done <= 1'b0;
    end else begin
      if (init_count_q != ($clog2(InitCycles + 1))'(InitCycles)) begin
        init_count_q <= init_count_q + 1'b1;
      end
      init_done <= init_count_q == ($clog2(InitCycles + 1))'(InitCycles) && &ring_clear_done;
    end
  end

  // AXI4-Lite channels, one write and one read at a time

  logic        aw_taken_q;
  logic        w_taken_q;
  logic        ar_taken_q;
  logic        write_issued_q;
  logic        read_issued_q;
  logic [15:2] aw_addr_q;
  logic [31:0] w_data_q;
  logic        w_strobes_q;
  logic [15:2] ar_addr_q;

  assign s_axil_awready = init_done && !aw_taken_q;
  assign s_axil_wready  = init_done && !w_taken_q;
  assign s_axil_arready = init_done && !ar_taken_q;

  logic write_done;
  logic read_done;

  assign write_done = s_axil_bvalid && s_axil_bready;
  assign read_done  = s_axil_rvalid && s_axil_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_taken_q <= 1'b0;
      w_taken_q <= 1'b0;
      ar_taken_q <= 1'b0;
      aw_addr_q <= '0;
      w_data_q <= '0;
      w_strobes_q <= 1'b0;
      ar_addr_q <= '0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_taken_q <= 1'b1;
        aw_addr_q  <= s_axil_awaddr[15:2];
      end else if (write_done) begin
        aw_taken_q <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_taken_q <= 1'b1;
        w_data_q <= s_axil_wdata;
        w_strobes_q <= &s_axil_wstrb;
      end else if (write_done) begin
        w_taken_q <= 1'b0;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        ar_taken_q <= 1'b1;
        ar_addr_q  <= s_axil_araddr[15:2];
      end else if (read_done) begin
        ar_taken_q <= 1'b0;
      end
    end
  end

  // access engine: pick, decode, execute in one group, respond

  typedef enum logic [1:0] {
    ENGINE_IDLE,
    ENGINE_DECODE,
    ENGINE_WAIT
  } engine_e;

  engine_e              engine_q;
  logic                 prefer_read_q;
  logic                 op_write_q;
  logic    [      15:2] op_addr_q;
  logic    [      31:0] op_data_q;
  logic                 op_strobes_q;
  logic    [Groups-1:0] op_group_q;
  logic    [Groups-1:0] access_valid_q;
  logic                 access_write_q;
  logic    [      11:0] access_word_q;
  logic    [      31:0] access_wdata_q;
  logic    [REG_EXT_WORD_W-1:0] access_ext_word_q;
  logic                 write_pending;
  logic                 read_pending;
  logic                 take_write;
  logic                 take_read;

  assign write_pending = aw_taken_q && w_taken_q && !write_issued_q;
  assign read_pending = ar_taken_q && !read_issued_q;
  assign take_write = engine_q == ENGINE_IDLE && write_pending && (!read_pending || !prefer_read_q);
  assign take_read = engine_q == ENGINE_IDLE && read_pending && !take_write;

  // group decode of the byte address
  logic [        Groups-1:0] group;
  logic [REG_EXT_GROUPS-1:0] ext_group;
  logic [REG_EXT_WORD_W-1:0] ext_word;
  logic [          RINGS-1:0] ring_window;
  logic                       ring_red;
  logic                       ring_dc;
  logic                       ring_node;

  assign ring_window[0] = op_addr_q[15:14] == 2'd1;
  assign ring_window[1] = op_addr_q[15:14] == 2'd2;
  assign ring_red = op_addr_q[13:6] == 8'h02;
  assign ring_dc = op_addr_q[13:6] == 8'h03;
  assign ring_node = op_addr_q[13:12] == 2'b01;

  always_comb begin
    ext_group = '0;
    ext_word = REG_EXT_WORD_W'(op_addr_q[7:2]);
    if (op_addr_q[15:14] == 2'd0) begin
      case (op_addr_q[13:8])
        6'h02:   ext_group[REG_EXT_SERVO] = 1'b1;
        6'h03:   ext_group[REG_EXT_SYNC] = 1'b1;
        6'h06:   ext_group[REG_EXT_DMA] = 1'b1;
        default: ext_group = '0;
      endcase
    end
    for (int r = 0; r < RINGS; r++) begin
      if (ring_window[r]) begin
        ext_group[REG_EXT_RED+r] = ring_red;
        ext_group[REG_EXT_DC+r] = ring_dc;
        ext_group[REG_EXT_DC_NODE+r] = ring_node;
      end
    end
    if (ring_red || ring_dc) begin
      ext_word = REG_EXT_WORD_W'(op_addr_q[5:2]);
    end
    if (ring_node) begin
      ext_word = op_addr_q[11:2];
    end
  end

  // a group whose unit is absent is unmapped
  always_comb begin
    group = '0;
    case (op_addr_q[15:14])
      2'd0: begin
        case (op_addr_q[13:8])
          6'h00:   group[GroupGlobal] = 1'b1;
          6'h01:   group[GroupTime] = 1'b1;
          6'h04:   group[GroupIrq] = 1'b1;
          6'h05:   group[GroupErrorLog] = 1'b1;
          default: group = '0;
        endcase
      end
      2'd1: group[GroupRing] = !(ring_red || ring_dc || ring_node);
      2'd2: group[GroupRing+1] = !(ring_red || ring_dc || ring_node);
      default: group = '0;
    endcase
    group[GroupExt+:REG_EXT_GROUPS] = ext_group & EXT_PRESENT;
  end

  // group responses
  logic [Groups-1:0] group_done;
  logic [      31:0] group_rdata    [Groups];
  logic [Groups-1:0] group_error;
  logic [      31:0] selected_rdata;
  logic              selected_error;

  always_comb begin
    selected_rdata = '0;
    selected_error = 1'b0;
    for (int g = 0; g < Groups; g++) begin
      if (op_group_q[g]) begin
        selected_rdata = selected_rdata | group_rdata[g];
        selected_error = selected_error | group_error[g];
      end
    end
  end

  logic respond;
  logic respond_error;

  assign respond = (engine_q == ENGINE_DECODE && (group == '0 || (op_write_q && !op_strobes_q))) ||
      (engine_q == ENGINE_WAIT && (group_done & op_group_q) != '0);
  assign respond_error = engine_q == ENGINE_DECODE || selected_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_q <= ENGINE_IDLE;
      prefer_read_q <= 1'b0;
      op_write_q <= 1'b0;
      op_addr_q <= '0;
      op_data_q <= '0;
      op_strobes_q <= 1'b0;
      op_group_q <= '0;
      access_valid_q <= '0;
      access_write_q <= 1'b0;
      access_word_q <= '0;
      access_wdata_q <= '0;
      access_ext_word_q <= '0;
      write_issued_q <= 1'b0;
      read_issued_q <= 1'b0;
      s_axil_bvalid <= 1'b0;
      s_axil_bresp <= RespOkay;
      s_axil_rvalid <= 1'b0;
      s_axil_rresp <= RespOkay;
      s_axil_rdata <= '0;
    end else begin
      access_valid_q <= '0;

      if (write_done) begin
        s_axil_bvalid  <= 1'b0;
        write_issued_q <= 1'b0;
      end
      if (read_done) begin
        s_axil_rvalid <= 1'b0;
        read_issued_q <= 1'b0;
      end

      case (engine_q)
        ENGINE_IDLE: begin
          if (take_write || take_read) begin
            op_write_q <= take_write;
            op_addr_q <= take_write ? aw_addr_q : ar_addr_q;
            op_data_q <= w_data_q;
            op_strobes_q <= w_strobes_q;
            prefer_read_q <= take_write;
            if (take_write) begin
              write_issued_q <= 1'b1;
            end
            if (take_read) begin
              read_issued_q <= 1'b1;
            end
            engine_q <= ENGINE_DECODE;
          end
        end
        ENGINE_DECODE: begin
          op_group_q <= group;
          if (!respond) begin
            access_valid_q <= group;
            access_write_q <= op_write_q;
            access_word_q <= op_addr_q[13:2];
            access_wdata_q <= op_data_q;
            access_ext_word_q <= ext_word;
            engine_q <= ENGINE_WAIT;
          end
        end
        default: begin
        end
      endcase

      if (respond) begin
        engine_q <= ENGINE_IDLE;
        if (op_write_q) begin
          s_axil_bvalid <= 1'b1;
          s_axil_bresp  <= respond_error ? RespSlverr : RespOkay;
        end else begin
          s_axil_rvalid <= 1'b1;
          s_axil_rresp  <= respond_error ? RespSlverr : RespOkay;
          s_axil_rdata  <= respond_error ? '0 : selected_rdata;
        end
      end
    end
  end

  // groups of the other units
  assign ext_access_valid = access_valid_q[GroupExt+:REG_EXT_GROUPS];
  assign ext_access_write = access_write_q;
  assign ext_access_word  = access_ext_word_q;
  assign ext_access_wdata = access_wdata_q;

  for (genvar g = 0; g < REG_EXT_GROUPS; g++) begin : g_ext
    assign group_done[GroupExt+g]  = ext_done[g] && EXT_PRESENT[g];
    assign group_rdata[GroupExt+g] = EXT_PRESENT[g] ? ext_rdata[g] : '0;
    assign group_error[GroupExt+g] = ext_error[g] && EXT_PRESENT[g];
  end

  // groups

  logic [PORTS-1:0] link_down;
  logic             link_cause;

  bdc_regs_global #(
      .Cfg(Cfg)
  ) u_global (
      .clk         (clk),
      .rst_n       (rst_n),
      .access_valid(access_valid_q[GroupGlobal]),
      .access_write(access_write_q),
      .access_word (access_word_q[5:0]),
      .access_wdata(access_wdata_q),
      .done        (group_done[GroupGlobal]),
      .rdata       (group_rdata[GroupGlobal]),
      .error       (group_error[GroupGlobal]),
      .link_up     (link_up),
      .rx_ready    (rx_ready),
      .tx_ready    (tx_ready),
      .port_enable (port_enable),
      .link        (link),
      .link_down   (link_down),
      .link_cause  (link_cause),
      .tx_latency  (tx_latency),
      .rx_latency  (rx_latency)
  );

  bdc_regs_time #(
      .time_ctrl_t(time_ctrl_t)
  ) u_time (
      .clk         (clk),
      .rst_n       (rst_n),
      .access_valid(access_valid_q[GroupTime]),
      .access_write(access_write_q),
      .access_word (access_word_q[5:0]),
      .access_wdata(access_wdata_q),
      .done        (group_done[GroupTime]),
      .rdata       (group_rdata[GroupTime]),
      .error       (group_error[GroupTime]),
      .system_time (system_time),
      .epoch       (epoch),
      .time_ctrl   (time_ctrl),
      .servo_enable(servo_enable),
      .applied_rate(time_rate)
  );

  // error records: the units first, then link falls
  logic   [ErrorSources-1:0] record_valid;
  error_t                    record         [ErrorSources];
  logic                      logged_cause;
  logic                      overflow_cause;

  always_comb begin
    for (int s = 0; s < ERROR_INPUTS; s++) begin
      record_valid[s] = error_valid[s];
      record[s] = error_record[s];
    end
    for (int p = 0; p < PORTS; p++) begin
      record_valid[ERROR_INPUTS+p] = link_down[p];
      record[ERROR_INPUTS+p] = '0;
      record[ERROR_INPUTS+p].code = ERR_LINK_DOWN;
      record[ERROR_INPUTS+p].port = PORT_W'(p);
      record[ERROR_INPUTS+p].ring = 1'(p / 2);
    end
  end

  bdc_regs_error_log #(
      .Cfg    (Cfg),
      .error_t(error_t),
      .SOURCES(ErrorSources)
  ) u_error_log (
      .clk           (clk),
      .rst_n         (rst_n),
      .access_valid  (access_valid_q[GroupErrorLog]),
      .access_write  (access_write_q),
      .access_word   (access_word_q[5:0]),
      .access_wdata  (access_wdata_q),
      .done          (group_done[GroupErrorLog]),
      .rdata         (group_rdata[GroupErrorLog]),
      .error         (group_error[GroupErrorLog]),
      .now_ns        (system_time.ns),
      .record_valid  (record_valid),
      .record        (record),
      .logged_cause  (logged_cause),
      .overflow_cause(overflow_cause)
  );

  logic [RINGS-1:0] table_cause;

  for (genvar r = 0; r < RINGS; r++) begin : g_ring
    stats_t              ring_stats       [COPIES];
    logic   [COPIES-1:0] ring_stats_clear;

    assign ring_stats[0] = stats[2*r];
    assign ring_stats[1] = stats[2*r+1];
    assign stats_clear[2*r+1:2*r] = ring_stats_clear;

    bdc_regs_ring #(
        .Cfg        (Cfg),
        .ctrl_t     (ring_ctrl_t),
        .status_t   (ring_status_t),
        .stats_t    (stats_t),
        .table_req_t(table_req_t),
        .table_rsp_t(table_rsp_t)
    ) u_ring (
        .clk            (clk),
        .rst_n          (rst_n),
        .access_valid   (access_valid_q[GroupRing+r]),
        .access_write   (access_write_q),
        .access_word    (access_word_q),
        .access_wdata   (access_wdata_q),
        .done           (group_done[GroupRing+r]),
        .rdata          (group_rdata[GroupRing+r]),
        .error          (group_error[GroupRing+r]),
        .clear_done     (ring_clear_done[r]),
        .ctrl           (ring_ctrl[r]),
        .status         (ring_status[r]),
        .link           (link[2*r+1:2*r]),
        .output_commit  (output_commit[r]),
        .table_cause    (table_cause[r]),
        .stats          (ring_stats),
        .stats_clear    (ring_stats_clear),
        .table_req_valid(table_req_valid[r]),
        .table_req_ready(table_req_ready[r]),
        .table_req      (table_req[r]),
        .table_rsp_valid(table_rsp_valid[r]),
        .table_rsp      (table_rsp[r])
    );
  end

  // interrupt causes
  logic [Causes-1:0] cause;

  always_comb begin
    cause = unit_cause;
    for (int r = 0; r < RINGS; r++) begin
      cause[IRQ_RING_CYCLE+r] = ring_status[r].input_swap;
      cause[IRQ_RING_FRAME_ERROR+r] = ring_status[r].frame_error;
      cause[IRQ_RING_BREAK+r] = ring_status[r].break_event || unit_cause[IRQ_RING_BREAK+r];
      cause[IRQ_RING_HEALED+r] = ring_status[r].healed || unit_cause[IRQ_RING_HEALED+r];
      cause[IRQ_RING_TABLE+r] = table_cause[r];
    end
    cause[IRQ_LINK] = link_cause;
    cause[IRQ_ERROR] = logged_cause;
    cause[IRQ_ERROR_OVERFLOW] = overflow_cause;
  end

  bdc_regs_irq #(
      .CAUSES(Causes)
  ) u_irq (
      .clk         (clk),
      .rst_n       (rst_n),
      .access_valid(access_valid_q[GroupIrq]),
      .access_write(access_write_q),
      .access_word (access_word_q[5:0]),
      .access_wdata(access_wdata_q),
      .done        (group_done[GroupIrq]),
      .rdata       (group_rdata[GroupIrq]),
      .error       (group_error[GroupIrq]),
      .cause       (cause),
      .irq         (irq)
  );

`ifndef SYNTHESIS
  // AXI4-Lite handshakes
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("bdc_regs: write response dropped before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && !s_axil_rready
                   |=> s_axil_rvalid && $stable(
      {s_axil_rresp, s_axil_rdata}
  ))
  else $error("bdc_regs: read response dropped before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
                   !init_done |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("bdc_regs: ready during the clear after reset");

  // an issued access is in the engine or waiting for its response handshake
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_issued_q == (s_axil_bvalid || (engine_q != ENGINE_IDLE && op_write_q)))
  else $error("bdc_regs: write issued but neither executing nor answered");

  assert property (@(posedge clk) disable iff (!rst_n)
                   read_issued_q == (s_axil_rvalid || (engine_q != ENGINE_IDLE && !op_write_q)))
  else $error("bdc_regs: read issued but neither executing nor answered");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(access_valid_q))
  else $error("bdc_regs: two groups addressed at once");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(group_done & op_group_q))
  else $error("bdc_regs: group answered twice");

  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && s_axil_rresp != RespOkay |-> s_axil_rdata == '0)
  else $error("bdc_regs: refused read returned data");

  // every accepted access is answered within the time the port promises
  logic [7:0] busy_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_cycles_q <= '0;
    end else if (engine_q == ENGINE_IDLE) begin
      busy_cycles_q <= '0;
    end else if (busy_cycles_q != '1) begin
      busy_cycles_q <= busy_cycles_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) busy_cycles_q < 8'd120)
  else $error("bdc_regs: access took more than 120 cycles");
`endif

endmodule
