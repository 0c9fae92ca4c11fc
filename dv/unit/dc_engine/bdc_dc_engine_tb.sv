module bdc_dc_engine_tb;

  timeunit 1ns; timeprecision 1ps;

  import bdc_pkg::*;

  localparam real TickNs = 25.0 / 12.0;
  localparam int MaxNodes = 256;
  localparam longint Wrap = 64'd4294967296;
  localparam logic [15:0] RefAddress = 16'h1000;
  // arrival counts are taken at the next count edge, which the port's receive
  // latency of half a period removes on average
  localparam logic [23:0] RxLatency = 24'd1024;
  // a transmit latency on S alone, larger than the offset tolerance, so that
  // a time read on S that took the latency of P fails
  localparam logic [23:0] TxLatencyS = 24'd6144;
  localparam longint WatchdogCycles = 64'd40_000_000;

  // targets
  localparam real DelayTargetNs = 3.0;
  localparam real ModelToleranceNs = 1.0 / 16.0;
  localparam real OffsetToleranceNs = 16.0;

  logic clk;
  logic rst_n;
  int seed;
  string test_name;
  int failures;
  longint cycles;

  initial clk = 1'b0;
  always #(TickNs / 2.0) clk = !clk;

  task automatic fail(input string message);
    failures++;
    $error("bdc_dc_engine_tb: %s", message);
  endtask

  // seeded stream, the same under every simulator
  logic [31:0] random_state;

  function automatic logic [31:0] next_random();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 17);
    random_state = random_state ^ (random_state << 5);
    return random_state;
  endfunction

  function automatic real uniform(input real low, input real high);
    return low + (high - low) * real'(next_random()) / 4294967296.0;
  endfunction

  // design under test
  bdc_ring_ctrl_t     ctrl;
  logic               running;
  logic               broken;
  logic               reversed;
  logic               reference_ring;
  logic [NS_W-1:0]    now_ns;
  logic [EPOCH_W-1:0] epoch;
  bdc_time_map_t      tx_map;
  bdc_time_map_t      rx_map          [COPIES];
  logic [23:0]        tx_latency      [COPIES];
  logic [23:0]        rx_latency      [COPIES];
  bdc_dc_ctrl_t       settings;
  bdc_dc_status_t     status;
  logic               window_valid;
  logic [7:0]         window_index;
  logic               window_rsp_valid;
  logic [255:0]       window_data;
  logic               tag_req_valid;
  logic               tag_req_ready;
  bdc_tag_alloc_req_t tag_req;
  logic               tag_rsp_valid;
  bdc_tag_alloc_rsp_t tag_rsp;
  logic               gate_valid;
  logic               gate_ready;
  bdc_acyclic_req_t   gate_frame;
  logic [COPIES-1:0]  read_valid;
  logic [COPIES-1:0]  read_ready;
  logic [8:0]         read_word       [COPIES];
  logic [COPIES-1:0]  data_valid;
  bdc_word_t          data            [COPIES];
  logic [COPIES-1:0]  report_taken;
  bdc_launch_report_t report          [COPIES];
  logic               return_valid;
  logic               return_ready;
  bdc_word_t          return_word;
  bdc_dc_return_t     return_info;
  logic               lost_valid;
  logic [TAG_W-1:0]   lost_tag;
  logic               time_dgs;
  bdc_time_form_t     time_form       [COPIES];
  logic               sys_dg_valid;
  bdc_sys_dg_t        sys_dg;
  logic [31:0]        sys_data;
  logic               sys_return_valid;
  bdc_word_t          sys_return_word;
  bdc_dc_return_t     sys_return_info;
  logic               sample_valid;
  bdc_servo_sample_t  sample;
  logic               sample_hold;
  logic               error_valid;
  bdc_error_t         error_record;
  logic               path_valid;
  bdc_path_event_t    path_event;
  logic               heal_query_valid;
  logic [NODE_W-1:0]  heal_query_position;
  logic               heal_answer_valid;
  bdc_heal_times_t    heal_answer;
  logic               hold_answer_valid;
  bdc_hold_answer_t   hold_answer;

  bdc_dc_engine u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ring            (1'b0),
      .ctrl            (ctrl),
      .running         (running),
      .table_bank      (1'b0),
      .reference_ring  (reference_ring),
      .now_ns          (now_ns),
      .epoch           (epoch),
      .tx_map          (tx_map),
      .rx_map          (rx_map),
      .tx_latency      (tx_latency),
      .rx_latency      (rx_latency),
      .settings        (settings),
      .status          (status),
      .window_valid    (window_valid),
      .window_index    (window_index),
      .window_rsp_valid(window_rsp_valid),
      .window_data     (window_data),
      .tag_req_valid   (tag_req_valid),
      .tag_req_ready   (tag_req_ready),
      .tag_req         (tag_req),
      .tag_rsp_valid   (tag_rsp_valid),
      .tag_rsp         (tag_rsp),
      .gate_valid      (gate_valid),
      .gate_ready      (gate_ready),
      .gate_frame      (gate_frame),
      .read_valid      (read_valid),
      .read_ready      (read_ready),
      .read_word       (read_word),
      .data_valid      (data_valid),
      .data            (data),
      .report_taken    (report_taken),
      .report          (report),
      .return_valid    (return_valid),
      .return_ready    (return_ready),
      .return_word     (return_word),
      .return_info     (return_info),
      .lost_valid      (lost_valid),
      .lost_tag        (lost_tag),
      .time_dgs        (time_dgs),
      .time_form       (time_form),
      .sys_dg_valid    (sys_dg_valid),
      .sys_dg_ready    (1'b0),
      .sys_dg          (sys_dg),
      .sys_data_ready  (1'b0),
      .sys_data        (sys_data),
      .sys_return_valid(sys_return_valid),
      .sys_return_word (sys_return_word),
      .sys_return_info (sys_return_info),
      .broken          (broken),
      .reversed        (reversed),
      .path_valid      (path_valid),
      .path_event      (path_event),
      .heal_query_valid(heal_query_valid),
      .heal_query_position(heal_query_position),
      .heal_answer_valid(heal_answer_valid),
      .heal_answer     (heal_answer),
      .hold_answer_valid(hold_answer_valid),
      .hold_answer     (hold_answer),
      .sample_valid    (sample_valid),
      .sample          (sample),
      .sample_hold     (sample_hold),
      .error_valid     (error_valid),
      .error_record    (error_record)
  );

  // check of the block datagrams of returned system frames
  logic              record_valid;
  bdc_block_record_t record;
  logic              query_valid;
  logic [CYCLE_W-1:0] query_cycle;
  logic              query_known;
  logic [BLOCK_BYTES_W-1:0] query_bytes;
  logic              check_word_valid;
  bdc_word_t         check_word;
  logic              result_valid;
  logic              result_ok;

  bdc_dc_engine_check u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .record_valid(record_valid),
      .record      (record),
      .query_valid (query_valid),
      .query_cycle (query_cycle),
      .query_known (query_known),
      .query_bytes (query_bytes),
      .word_valid  (check_word_valid),
      .word        (check_word),
      .result_valid(result_valid),
      .result_ok   (result_ok)
  );

  // Main device time is simulation time plus the sum of the steps so far. A
  // step takes a new epoch, and the maps are invalid for a while after it,
  // as long as the time base takes to publish maps of the new time.
  localparam int MapBlankCycles = 150;
  longint main_shift;
  int     map_blank;

  task automatic step_time(input longint step_ns);
    @(negedge clk);
    main_shift = main_shift + step_ns;
    epoch = epoch + 1'b1;
    map_blank = MapBlankCycles;
    $display("dc_engine %s: time stepped by %0d ns in state %0d round %0d", test_name, step_ns,
             status.state, status.round);
  endtask

  always @(posedge clk) begin
    cycles <= cycles + 1;
    now_ns <= NS_W'(longint'($realtime) + main_shift);
    if (cycles > WatchdogCycles) begin
      $display("FAIL dc_engine %s seed %0d: watchdog after %0d cycles, state %0d round %0d BUSY %0d",
               test_name, seed, cycles, status.state, status.round, status.busy);
      $display("engine step %0d, %0d frames in flight, sent expected %0d, next node %0d", u_dut.step_q,
               u_dut.outstanding, u_dut.expect_sent_q, u_dut.next_node_q);
      $fatal(1, "bdc_dc_engine_tb: watchdog");
    end
  end

  // gmii counts of 8 ns from time zero, maps kept close to the present count
  always @(posedge clk) begin
    bdc_time_map_t map;
    map = '0;
    map.valid = map_blank == 0;
    map.count = COUNT_W'(longint'($realtime) / 8 - 100);
    map.at.ns = NS_W'(longint'(map.count) * 8 + main_shift);
    if (map_blank > 0) map_blank--;
    tx_map <= map;
    rx_map[0] <= map;
    rx_map[1] <= map;
  end

  // tags, two cycles after the request
  logic [TAG_W-1:0] next_tag;
  logic [1:0]       tag_pipe;

  assign tag_req_ready = 1'b1;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_pipe <= '0;
      tag_rsp_valid <= 1'b0;
      tag_rsp <= '0;
      next_tag <= 10'd1000;
    end else begin
      tag_pipe <= {tag_pipe[0], tag_req_valid && tag_req_ready};
      tag_rsp_valid <= tag_pipe[1];
      if (tag_pipe[1]) begin
        tag_rsp.ok <= 1'b1;
        tag_rsp.tag <= next_tag;
        tag_rsp.gen <= tag_rsp.gen + 1'b1;
        next_tag <= next_tag == 10'd1015 ? 10'd1000 : next_tag + 1'b1;
      end
      if (tag_req_valid && tag_req_ready && (tag_req.kind != KIND_DC ||
                                             tag_req.expected == '0 || &tag_req.expected)) begin
        fail("tag request of the wrong kind or copies");
      end
    end
  end

  // node models
  int     nodes;
  longint local_base [MaxNodes+1];
  real    ppm        [MaxNodes+1];
  int     forward    [MaxNodes+1];
  int     back       [MaxNodes+1];
  real    segment    [MaxNodes+1];
  logic [31:0] receive0 [MaxNodes+1];
  logic [31:0] receive1 [MaxNodes+1];
  longint node_offset [MaxNodes+1];
  logic [31:0] node_delay [MaxNodes+1];
  logic [15:0] node_control [MaxNodes+1];
  bit     silent     [MaxNodes+1];
  real    read_at    [MaxNodes+1];
  longint read_shift [MaxNodes+1];
  bit     quantize;
  real    jitter_ns;
  int     wraps_seen;

  function automatic longint local_time(input int j, input real t);
    real value;
    longint whole;
    value = real'(local_base[j]) + t * (1.0 + ppm[j] * 1.0e-6);
    whole = longint'($floor(value));
    if (quantize) whole = whole - (whole % 8);
    return whole;
  endfunction

  // node j's system time less the main device's, at the node's last time read
  function automatic real read_error(input int j);
    return real'(local_time(j, read_at[j]) + node_offset[j] - read_shift[j]) - read_at[j];
  endfunction

  function automatic real cable(input int j);
    return segment[j] + (jitter_ns > 0.0 ? uniform(-jitter_ns, jitter_ns) : 0.0);
  endfunction

  // register image of node j at its SFD t, offset 0x20 upward
  function automatic logic [7:0] register_byte(input int j, input int offset, input real t);
    logic [63:0] system_time;
    system_time = 64'(local_time(j, t) + node_offset[j]);
    case (offset / 4)
      8: return receive0[j][8*(offset%4)+:8];
      9: return receive1[j][8*(offset%4)+:8];
      10: return 8'(forward[j] >> (8 * (offset % 4)));
      11: return 8'(back[j] >> (8 * (offset % 4)));
      12, 13: return system_time[8*(offset-48)+:8];
      14, 15: return 8'(node_offset[j] >> (8 * (offset - 56)));
      default: return 8'h00;
    endcase
  endfunction

  // main device records of every round, for the model
  real    egress_p  [32];
  real    arrival_s [32];
  real    egress_s  [32];
  real    arrival_p [32];
  logic [31:0] latch0 [32][MaxNodes+1];
  logic [31:0] latch1 [32][MaxNodes+1];
  logic [31:0] rate0  [MaxNodes+1];
  real    rate_egress;
  // latch frames launched before this time belong to an earlier attempt
  real    records_from;
  // a step of the time while the latch frame of this number is on the ring
  int     step_latch;
  longint step_latch_ns;
  int     p_latches;
  int     s_latches;

  // frames
  typedef struct {
    logic [7:0] bytes[$];
    logic       port;
    logic [TAG_W-1:0] tag;
    logic [GEN_W-1:0] gen;
    real        egress;
  } frame_t;

  typedef struct {
    logic [7:0] bytes[$];
    logic       port;
    logic [TAG_W-1:0] tag;
    int         hop;
    longint     count;
  } return_frame_t;

  return_frame_t returns[$];
  int lose_latch;
  int lose_count;
  int break_at;
  int latch_frames;
  int offset_writes;
  int lose_hold;
  int hold_frames;
  int lose_time_read;
  bit lose_time_reads_all;
  bit lose_hold_all;
  int lose_path_write;
  int path_write_frames;
  bit gate_stall;
  int read_frames;
  int reads_on_p;
  int time_read_frames;
  bit return_on_loss;
  bit hold_errors;
  // returns held back to arrive in pairs, the second 0 to 13 cycles late in
  // turn, so that the results of a frame meet the build of a later one at
  // every phase
  bit return_gap_sweep;
  int returns_started;
  // register window reads of random entries while the engine writes nodes
  bit window_hammer;
  int hammer_reads;
  // the gate holds the frame it is offered across a break in a healing
  bit stall_break;

  // with a break in segment k a frame on P reaches nodes 1 to k and one on S
  // nodes k+1 to N, each turned back to its own port
  function automatic bit reached(input int node, input logic port);
    if (break_at < 0) return 1'b1;
    return port ? node > break_at : node <= break_at;
  endfunction

  // walk a frame through the ring and answer it
  task automatic carry(input frame_t frame);
    return_frame_t back_frame;
    real arrive[MaxNodes+2];
    real end_time;
    int position;
    int wkc;
    logic [7:0] command;
    int out_len;
    int in_len;
    int address;
    int register;
    int node;
    bit lost;
    bit has_hold;
    bit dropped;
    bit has_time_read;

    // arrival of the frame at every node's processing port
    arrive[0] = frame.egress;
    if (!frame.port) begin
      real t;
      t = frame.egress;
      for (int j = 1; j <= nodes; j++) begin
        t = t + cable(j - 1);
        arrive[j] = t;
        t = t + real'(forward[j]) / 256.0;
      end
      end_time = t + cable(nodes);
    end else begin
      real t;
      t = frame.egress;
      for (int j = nodes; j >= 1; j--) begin
        t = t + cable(j);
        arrive[j] = t;
        t = t + real'(back[j]) / 256.0;
      end
      end_time = t + cable(0);
    end

    lost = 1'b0;
    dropped = 1'b0;
    has_hold = 1'b0;
    has_time_read = 1'b0;
    position = 22;
    while (position + 12 <= frame.bytes.size()) begin
      command = frame.bytes[position];
      address = int'({frame.bytes[position+3], frame.bytes[position+2]});
      register = int'({frame.bytes[position+5], frame.bytes[position+4]});
      out_len = int'({frame.bytes[position+7], frame.bytes[position+6]});
      in_len = int'({frame.bytes[position+9], frame.bytes[position+8]});
      wkc = 0;
      node = address - int'(RefAddress) + 1;
      // the main device sends every input byte and every WKC as zero
      for (int i = 0; i < in_len + 2; i++) begin
        if (frame.bytes[position+10+out_len+i] !== 8'h00) begin
          fail($sformatf("input or WKC byte %0d of a datagram at byte %0d sent as %h", i, position,
                         frame.bytes[position+10+out_len+i]));
          break;
        end
      end
      case (command)
        CMD_LATCH: begin
          latch_frames++;
          if (latch_frames >= lose_latch && latch_frames < lose_latch + lose_count) lost = 1'b1;
          if (latch_frames == step_latch) begin
            fork
              begin
                repeat (20) @(posedge clk);
                step_time(step_latch_ns);
              end
            join_none
          end
          for (int j = 1; j <= nodes; j++) begin
            if (!frame.port) receive0[j] = 32'(local_time(j, arrive[j]));
            else receive1[j] = 32'(local_time(j, arrive[j]));
            wkc++;
          end
        end
        CMD_CFG_RD: begin
          if (position == 22) begin
            if (register == 'h20) read_frames++;
            if (!frame.port) reads_on_p++;
          end
          if (node >= 1 && node <= nodes && register == 'h30) begin
            read_at[node] = arrive[node];
            read_shift[node] = main_shift;
          end
          if (register == 'h30) has_time_read = 1'b1;
          if (node >= 1 && node <= nodes && !silent[node] && reached(node, frame.port)) begin
            for (int i = 0; i < in_len; i++) begin
              frame.bytes[position+10+out_len+i] = register_byte(node, register + i, arrive[node]);
            end
            wkc = 1;
          end
        end
        CMD_CFG_WR: begin
          // a frame of DELAY writes alone, lost before it reaches a node
          if (position == 22 && register == 'h40) begin
            path_write_frames++;
            if (path_write_frames == lose_path_write) begin
              dropped = 1'b1;
              lost = 1'b1;
            end
          end
          if (node >= 1 && node <= nodes && !silent[node] && !dropped && reached(node, frame.port)) begin
            if (register == 'h38 && out_len == 8) begin
              longint value;
              value = 0;
              for (int i = 0; i < 8; i++) value = value | (longint'(frame.bytes[position+10+i]) << (8 * i));
              node_offset[node] = value;
              offset_writes++;
            end else if (register == 'h44 && out_len == 2) begin
              node_control[node] = {frame.bytes[position+11], frame.bytes[position+10]};
              has_hold = 1'b1;
            end else if (register == 'h40 && out_len == 6) begin
              node_delay[node] = {frame.bytes[position+13], frame.bytes[position+12],
                                  frame.bytes[position+11], frame.bytes[position+10]};
              node_control[node] = {frame.bytes[position+15], frame.bytes[position+14]};
            end else begin
              fail($sformatf("write of %0d bytes to register 0x%0h", out_len, register));
            end
            wkc = 1;
          end
        end
        default: fail($sformatf("unexpected command 0x%0h", command));
      endcase
      frame.bytes[position+10+out_len+in_len] = 8'(wkc);
      frame.bytes[position+11+out_len+in_len] = 8'(wkc >> 8);
      if (!frame.bytes[position+1][7]) break;
      position = position + 12 + out_len + in_len;
    end

    // a HOLD frame lost on its way back, after its nodes took the write
    if (has_hold) begin
      hold_frames++;
      if (hold_frames == lose_hold || lose_hold_all) lost = 1'b1;
    end
    if (has_time_read) begin
      time_read_frames++;
      if (time_read_frames == lose_time_read || lose_time_reads_all) lost = 1'b1;
    end

    // a frame sent after a break is turned back by the node next to it
    frame.bytes[16] = 8'(break_at < 0 ? nodes : frame.port ? nodes - break_at : break_at);
    frame.bytes[17] = 8'((break_at < 0 ? nodes : frame.port ? nodes - break_at : break_at) >> 8);

    // main device's own records of the latch frames that return
    if (command == CMD_LATCH && !lost && frame.egress >= records_from) begin
      if (!frame.port) begin
        if (p_latches < 32) begin
          egress_p[p_latches] = frame.egress;
          arrival_s[p_latches] = real'(longint'($ceil(end_time / 8.0)) * 8) - 4.0;
          for (int j = 1; j <= nodes; j++) latch0[p_latches][j] = receive0[j];
        end
        for (int j = 1; j <= nodes; j++) rate0[j] = receive0[j];
        rate_egress = frame.egress;
        p_latches++;
      end else begin
        if (s_latches < 32) begin
          egress_s[s_latches] = frame.egress;
          arrival_p[s_latches] = real'(longint'($ceil(end_time / 8.0)) * 8) - 4.0;
          for (int j = 1; j <= nodes; j++) begin
            latch1[s_latches][j] = receive1[j];
            if (receive1[j] < latch0[s_latches][j]) wraps_seen++;
          end
        end
        s_latches++;
      end
    end

    back_frame.bytes = frame.bytes;
    back_frame.port = break_at >= 0 ? frame.port : !frame.port;
    back_frame.tag = frame.tag;
    back_frame.hop = break_at < 0 ? nodes : frame.port ? nodes - break_at : break_at;
    back_frame.count = longint'($ceil(end_time / 8.0));
    while ($realtime < end_time + 100.0) @(posedge clk);
    if (lost) begin
      repeat (2000) @(posedge clk);
      @(negedge clk);
      lost_valid = 1'b1;
      lost_tag = frame.tag;
      // a return asked for in the cycle of the loss
      if (return_on_loss) begin
        return_on_loss = 1'b0;
        path_valid = 1'b1;
        path_event.kind = PATH_RETURN_PREPARE;
        path_event.position = '0;
        path_event.hold_id = next_hold_id();
        @(negedge clk);
        path_valid = 1'b0;
      end else begin
        @(negedge clk);
      end
      lost_valid = 1'b0;
    end else begin
      returns.push_back(back_frame);
    end
  endtask

  // gate, frame reads and launch
  always @(posedge clk) begin
    if (rst_n && gate_valid && !gate_ready && !gate_stall) begin
      fork
        serve_gate();
      join_none
    end
  end

  bit gate_busy;

  task automatic serve_gate();
    frame_t frame;
    int words;
    int got;
    real launch;
    if (gate_busy) return;
    gate_busy = 1'b1;
    @(negedge clk);
    gate_ready = 1'b1;
    frame.port = gate_frame.ports[1];
    frame.tag = gate_frame.tag;
    frame.gen = gate_frame.gen;
    if ($countones(gate_frame.ports) != 1) fail("engine frame not for exactly one port");
    @(negedge clk);
    gate_ready = 1'b0;

    // read every word through the port of the frame
    words = 0;
    got = 0;
    while (1) begin
      read_valid[frame.port] = 1'b1;
      read_word[frame.port] = 9'(words);
      @(posedge clk);
      #0.1;
      if (read_ready[frame.port]) words++;
      if (data_valid[frame.port]) begin
        for (int b = 0; b < 4; b++) frame.bytes.push_back(data[frame.port].data[8*b+:8]);
        got++;
        if (data[frame.port].eof) break;
      end
      if (words > 400) begin
        fail("engine frame without an end");
        break;
      end
    end
    read_valid[frame.port] = 1'b0;
    repeat (4) @(posedge clk);

    launch = real'((longint'($realtime) / 8 + 40) * 8);
    frame.egress = launch + (frame.port ? real'(TxLatencyS) / 256.0 : 0.0);
    while ($realtime < launch) @(posedge clk);
    @(negedge clk);
    report_taken[frame.port] = 1'b1;
    report[frame.port] = '0;
    report[frame.port].tag = frame.tag;
    report[frame.port].gen = frame.gen;
    report[frame.port].copy = frame.port;
    report[frame.port].launched = 1'b1;
    // the first byte after the SFD is driven one count after the SFD count
    report[frame.port].sfd_count = COUNT_W'(longint'(launch) / 8 - 1);
    @(negedge clk);
    report_taken[frame.port] = 1'b0;
    gate_busy = 1'b0;
    fork
      carry(frame);
    join_none
  endtask

  // returns, one word a cycle with the engine's ready
  initial begin
    return_valid = 1'b0;
    return_word = '0;
    return_info = '0;
    forever begin
      @(negedge clk);
      if (returns.size() != 0 && rst_n) begin
        return_frame_t frame;
        int words;
        if (return_gap_sweep) begin
          // returns held back to come in pairs, as from a busy receive buffer
          if (returns_started % 2 == 0) begin
            for (int w = 0; w < 3000 && returns.size() < 2; w++) @(negedge clk);
          end else begin
            repeat ((returns_started / 2) % 14) @(negedge clk);
          end
        end
        returns_started++;
        frame = returns.pop_front();
        words = (frame.bytes.size() + 3) / 4;
        for (int w = 0; w < words; w++) begin
          return_valid = 1'b1;
          return_word = '0;
          for (int b = 0; b < 4; b++) begin
            if (4 * w + b < frame.bytes.size()) return_word.data[8*b+:8] = frame.bytes[4*w+b];
          end
          return_word.bytes = 3'(frame.bytes.size() - 4 * w > 4 ? 4 : frame.bytes.size() - 4 * w);
          return_word.sof = w == 0;
          return_word.eof = w == words - 1;
          return_info = '0;
          return_info.port = frame.port;
          return_info.tag = frame.tag;
          return_info.hop = HOP_W'(frame.hop);
          // sampled at the end of the count after the SFD count
          return_info.sfd_count = COUNT_W'(frame.count - 2);
          do @(posedge clk); while (!return_ready);
          @(negedge clk);
        end
        return_valid = 1'b0;
      end
    end
  end

  // window reads while the engine writes nodes, one every other cycle
  bit hammer_driving;

  always @(negedge clk) begin
    if (rst_n && window_hammer && (status.state == 3'd4 || u_dut.fallback_q || u_dut.rewrite_q)) begin
      hammer_driving = 1'b1;
      window_valid = !window_valid;
      window_index = 8'(next_random() % 32'(nodes));
      if (window_valid) hammer_reads++;
    end else if (hammer_driving) begin
      hammer_driving = 1'b0;
      window_valid = 1'b0;
    end
  end

  // independent model of the measurement, in double precision
  real model_segment[MaxNodes+1];
  real model_path[MaxNodes+1];

  task automatic run_model(input int rounds);
    real sums[MaxNodes+2];
    real ratio;
    real baseline;
    real path;
    baseline = rate_egress - egress_p[0];
    for (int j = 0; j <= nodes + 1; j++) sums[j] = 0.0;
    for (int r = 0; r < rounds; r++) begin
      sums[0] += arrival_p[r] - egress_p[r];
      sums[nodes+1] += egress_s[r] - arrival_s[r];
      for (int j = 1; j <= nodes; j++) begin
        sums[j] += real'(32'(latch1[r][j] - latch0[r][j]));
      end
    end
    for (int j = 1; j <= nodes; j++) begin
      ratio = baseline / real'(32'(rate0[j] - latch0[0][j]));
      sums[j] = sums[j] * ratio;
    end
    for (int j = 0; j <= nodes; j++) begin
      real f;
      real r;
      f = j == 0 ? 0.0 : real'(forward[j]) / 256.0;
      r = j == nodes ? 0.0 : real'(back[j+1]) / 256.0;
      model_segment[j] = (sums[j] - sums[j+1] - real'(rounds) * (f + r)) / (2.0 * real'(rounds));
    end

    // the path to node j is the segments before it and the forward times of
    // the nodes before it
    path = 0.0;
    for (int j = 1; j <= nodes; j++) begin
      path = path + model_segment[j-1] + (j > 1 ? real'(forward[j-1]) / 256.0 : 0.0);
      model_path[j] = path;
    end
  endtask

  // register window
  task automatic read_entry(input int j, output logic [255:0] entry);
    @(negedge clk);
    window_valid = 1'b1;
    window_index = 8'(j - 1);
    do @(posedge clk); while (!window_rsp_valid);
    #0.1;
    entry = window_data;
    @(negedge clk);
    window_valid = 1'b0;
  endtask

  function automatic real magnitude(input real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic real signed_fine(input logic [31:0] value);
    return real'($signed(value)) / 256.0;
  endfunction

  // checks after a measurement that finished
  task automatic check_results(input int rounds, input bit exact);
    logic [255:0] entry;
    real got;
    real worst_true;
    real worst_model;
    real worst_offset;
    run_model(rounds);
    worst_true = 0.0;
    worst_model = 0.0;
    worst_offset = 0.0;
    for (int j = 1; j <= nodes + 1; j++) begin
      if (j <= nodes) begin
        read_entry(j, entry);
        got = signed_fine(entry[159:128]);
        if (signed_fine(entry[191:160]) != signed_fine(node_delay[j])) begin
          fail($sformatf("node %0d: PATH_DELAY %f but node holds %f", j,
                         signed_fine(entry[191:160]), signed_fine(node_delay[j])));
        end
        if (magnitude(signed_fine(entry[191:160]) - model_path[j]) > ModelToleranceNs * j) begin
          fail($sformatf("node %0d: path delay %f, model %f", j, signed_fine(entry[191:160]),
                         model_path[j]));
        end
        if (entry[255:192] != 64'(node_offset[j])) begin
          fail($sformatf("node %0d: OFFSET in the window differs from the node's", j));
        end
        if (node_control[j] != 16'h0000) fail($sformatf("node %0d: HOLD left set", j));
      end else begin
        got = signed_fine(status.last_segment);
      end
      if (magnitude(got - model_segment[j-1]) > worst_model) worst_model = magnitude(got - model_segment[j-1]);
      if (magnitude(got - segment[j-1]) > worst_true) worst_true = magnitude(got - segment[j-1]);
      if (magnitude(got - model_segment[j-1]) > ModelToleranceNs) begin
        fail($sformatf("segment %0d: %f ns, model %f ns", j - 1, got, model_segment[j-1]));
      end
      // Node latches are whole ns, and the main device's own arrival counts
      // keep their quantization when the loop time does not change between
      // rounds.
      if (magnitude(got - segment[j-1]) > (!exact ? DelayTargetNs :
                                            (j == 1 || j == nodes + 1) ? 2.5 :
                                            rounds < 16 ? 1.05 : 0.5)) begin
        fail($sformatf("segment %0d: %f ns, true %f ns", j - 1, got, segment[j-1]));
      end
    end
    if (magnitude(signed_fine(status.ref_delay) - model_path[1]) > ModelToleranceNs) begin
      fail("DC_REF_DELAY differs from the model");
    end

    // Every node's system time against the main device's, at the instant the
    // engine read it. The nodes of the model do not steer their rate, so
    // they drift apart after that.
    for (int j = 1; j <= nodes; j++) begin
      real error;
      error = read_error(j);
      if (magnitude(error) > worst_offset) worst_offset = magnitude(error);
      if (magnitude(error) > OffsetToleranceNs) begin
        fail($sformatf("node %0d: system time %f ns off after the offset write", j, error));
      end
    end
    $display("dc_engine %s: %0d nodes, %0d rounds, segment error %f ns against the true delay, %f ns against the model, node time within %f ns",
             test_name, nodes, rounds, worst_true, worst_model, worst_offset);
  endtask

  // ring set-up: rates over +-100 ppm, and local times that wrap at several
  // nodes in the middle of round 3
  task automatic build_ring(input int count, input int log2_rounds, input int log2_baseline);
    real round_start;
    real loop_time;
    real to_node[MaxNodes+1];
    real from_s[MaxNodes+2];
    nodes = count;
    for (int j = 0; j <= nodes; j++) begin
      segment[j] = uniform(5.0, 400.0);
    end
    for (int j = 1; j <= nodes; j++) begin
      forward[j] = int'(uniform(500.0, 700.0) * 256.0);
      back[j] = int'(uniform(250.0, 350.0) * 256.0);
    end

    // the P frame of round 3 and the S frame after it, as the engine will
    // send them, give each wrapping node a crossing between its two latches
    round_start = $realtime + 1000.0 + 3.0 * real'(64'd1 << (log2_baseline - log2_rounds));
    to_node[0] = 0.0;
    for (int j = 1; j <= nodes; j++) begin
      to_node[j] = to_node[j-1] + segment[j-1] + (j > 1 ? real'(forward[j-1]) / 256.0 : 0.0);
    end
    loop_time = to_node[nodes] + real'(forward[nodes]) / 256.0 + segment[nodes];
    from_s[nodes+1] = 0.0;
    for (int j = nodes; j >= 1; j--) begin
      from_s[j] = from_s[j+1] + segment[j] + (j < nodes ? real'(back[j+1]) / 256.0 : 0.0);
    end

    for (int j = 1; j <= nodes; j++) begin
      ppm[j] = uniform(-100.0, 100.0);
      local_base[j] = longint'({32'h0, next_random()}) * 4096 + longint'({20'h0, next_random() % 32'd4096});
      if (j % 4 == 2 && j < nodes - 1) begin
        real wrap_at;
        wrap_at = round_start + (to_node[j] + loop_time + 1500.0 + from_s[j]) / 2.0;
        local_base[j] = 64'd7 * Wrap - longint'(wrap_at * (1.0 + ppm[j] * 1.0e-6));
      end
      node_offset[j] = 0;
      node_delay[j] = '0;
      node_control[j] = 16'h0001;
      silent[j] = 1'b0;
      receive0[j] = '0;
      receive1[j] = '0;
    end
    p_latches = 0;
    s_latches = 0;
    latch_frames = 0;
    wraps_seen = 0;
    ctrl.node_count = NODE_W'(nodes);
    settings.log2_rounds = 3'(log2_rounds);
    settings.log2_baseline = 6'(log2_baseline);
  endtask

  // a break in segment k after a measurement: the nodes past it get the delay
  // of their path from S, and the S copy carries the time once it is written
  task automatic run_break(input int k);
    real from_s;
    logic [255:0] entry;
    int waited;
    bit answered;
    bdc_heal_times_t answer;
    run_model(1 << settings.log2_rounds);
    @(negedge clk);
    broken = 1'b1;
    break_at = k;
    repeat (50) @(posedge clk);
    #0.1;
    if (time_form[1].source || time_form[1].main) fail("S copy carries the time before the new delays");
    if (k == 0 && !sample_hold) fail("servo not held with the reference node past the break");
    @(negedge clk);
    path_valid = 1'b1;
    path_event.kind = PATH_POSITION;
    path_event.position = NODE_W'(k);
    @(negedge clk);
    path_valid = 1'b0;
    waited = 0;
    while (!time_form[1].main && waited < 2_000_000) begin
      @(posedge clk);
      waited++;
      if (error_valid) fail("path writes after the break failed");
    end
    #0.1;
    if (!time_form[1].main) fail("S copy never carries the main time after the break");
    if (time_form[1].source != (k == 0)) fail("source datagram form of the S copy");
    if (!time_form[0].source) fail("P copy lost the source datagram");
    repeat (4) @(posedge clk);
    #0.1;
    if (sample_hold) fail("servo still held after the new delays");
    from_s = 0.0;
    for (int j = nodes; j >= 1; j--) begin
      from_s = from_s + model_segment[j] + (j < nodes ? real'(back[j+1]) / 256.0 : 0.0);
      read_entry(j, entry);
      if (j > k) begin
        if (magnitude(signed_fine(node_delay[j]) - from_s) > ModelToleranceNs * real'(nodes - j + 1)) begin
          fail($sformatf("node %0d: delay %f after the break, path from S %f", j,
                         signed_fine(node_delay[j]), from_s));
        end
        if (entry[191:160] != node_delay[j]) fail($sformatf("node %0d: PATH_DELAY differs from the node's", j));
      end else if (magnitude(signed_fine(node_delay[j]) - model_path[j]) > ModelToleranceNs * j) begin
        fail($sformatf("node %0d before the break changed its delay", j));
      end
      if (node_control[j] != ((j == 1 && k == 0) ? 16'h0001 : 16'h0000)) begin
        fail($sformatf("node %0d: HOLD %0d after the break", j, node_control[j]));
      end
    end
    // path times around the break for a healing, in ns
    @(negedge clk);
    heal_query_valid = 1'b1;
    heal_query_position = NODE_W'(k);
    @(negedge clk);
    heal_query_valid = 1'b0;
    waited = 0;
    answered = 1'b0;
    while (!answered && waited < 1000) begin
      @(posedge clk);
      waited++;
      if (heal_answer_valid) begin
        answered = 1'b1;
        answer = heal_answer;
      end
    end
    if (!answered) begin
      fail("no answer to the healing query");
    end else begin
      real expect_s_p;
      real expect_f_k;
      real expect_s_s;
      real expect_r_k1;
      expect_s_p = k == 0 ? 0.0 : model_path[k];
      expect_f_k = k == 0 ? 0.0 : real'(forward[k]) / 256.0;
      expect_r_k1 = k == nodes ? 0.0 : real'(back[k+1]) / 256.0;
      expect_s_s = 0.0;
      for (int j = nodes; j > k; j--) begin
        expect_s_s = expect_s_s + model_segment[j] + (j < nodes ? real'(back[j+1]) / 256.0 : 0.0);
      end
      if (magnitude(real'(answer.s_p) - expect_s_p) > 1.0 ||
          magnitude(real'(answer.f_k) - expect_f_k) > 1.0 ||
          magnitude(real'(answer.s_s) - expect_s_s) > 1.0 ||
          magnitude(real'(answer.r_k1) - expect_r_k1) > 1.0) begin
        fail($sformatf("healing times %0d %0d %0d %0d, expected %f %f %f %f", answer.s_p,
                       answer.f_k, answer.s_s, answer.r_k1, expect_s_p, expect_f_k,
                       expect_s_s, expect_r_k1));
      end
    end
    $display("dc_engine %s: break in segment %0d, %0d nodes rewritten", test_name, k, nodes - k);
  endtask

  task automatic send_path(input bdc_path_kind_e kind, input int position);
    @(negedge clk);
    path_valid = 1'b1;
    path_event.kind = kind;
    path_event.position = NODE_W'(position);
    if (kind inside {PATH_HEAL_NORMAL, PATH_HEAL_REVERSED, PATH_RETURN_PREPARE}) begin
      path_event.hold_id = next_hold_id();
    end
    @(negedge clk);
    path_valid = 1'b0;
  endtask

  // path from S of node j by the model's segments
  function automatic real path_from_s(input int j);
    real path;
    path = 0.0;
    for (int i = nodes; i >= j; i--) begin
      path = path + model_segment[i] + (i < nodes ? real'(back[i+1]) / 256.0 : 0.0);
    end
    return path;
  endfunction

  // HOLD requests and answers: each request is answered exactly once, with
  // its own identifier, and nothing else is answered
  logic [HOLD_ID_W-1:0] hold_id_counter;
  bit                   hold_asked         [1 << HOLD_ID_W];
  bit                   hold_answered      [1 << HOLD_ID_W];
  bit                   hold_result        [1 << HOLD_ID_W];
  logic [HOLD_ID_W-1:0] hold_last_id;

  function automatic logic [HOLD_ID_W-1:0] next_hold_id();
    hold_id_counter++;
    hold_last_id = hold_id_counter;
    if (hold_asked[hold_last_id]) begin
      failures++;
      $error("bdc_dc_engine_tb: HOLD request %0d reused while unanswered", hold_last_id);
    end
    hold_asked[hold_last_id] = 1'b1;
    hold_answered[hold_last_id] = 1'b0;
    return hold_last_id;
  endfunction

  always @(posedge clk) begin
    if (rst_n && hold_answer_valid) begin
      if (!hold_asked[hold_answer.id]) begin
        fail($sformatf("HOLD answer %0d for a request not made or answered already", hold_answer.id));
      end
      hold_asked[hold_answer.id] = 1'b0;
      hold_answered[hold_answer.id] = 1'b1;
      hold_result[hold_answer.id] = hold_answer.ok;
    end
  end

  // the answer to the last request, with its outcome
  task automatic wait_hold_answer(input bit expect_ok);
    int waited;
    waited = 0;
    while (!hold_answered[hold_last_id] && waited < 2_000_000) begin
      @(posedge clk);
      waited++;
      if (error_valid && !hold_errors && expect_ok) fail("HOLD writes failed");
    end
    #0.1;
    if (!hold_answered[hold_last_id]) fail($sformatf("HOLD request %0d never answered", hold_last_id));
    else if (hold_result[hold_last_id] != expect_ok) begin
      fail($sformatf("HOLD request %0d answered with OK %0d", hold_last_id, hold_result[hold_last_id]));
    end
  endtask

  task automatic wait_hold_done();
    wait_hold_answer(1'b1);
  endtask

  // A healing of a break in segment k after run_break: HOLD in the nodes whose
  // path changes, the ports open, a measurement with PATH_CHANGE, then DELAY
  // with HOLD clear in those nodes alone. Latch frames lost from the first of
  // the healing on make attempts fail, and an abort ends it at once.
  real first_segment[MaxNodes+1];
  real first_path[MaxNodes+1];

  // a step of the time while this latch frame of a healing is on the ring
  int     heal_step_latch;
  longint heal_step_ns;

  task automatic run_heal(input int k, input bit to_reversed, input int lose, input bit abort_heal);
    logic [31:0] delay_before[MaxNodes+1];
    logic [15:0] control_before[MaxNodes+1];
    longint offset_before[MaxNodes+1];
    int first;
    int last;
    int offsets;
    int waited;
    int rounds;
    bit failing;
    real expected;
    logic [255:0] entry;

    first = to_reversed ? 1 : k + 1;
    last = to_reversed ? k : nodes;
    failing = lose >= 4 || abort_heal;
    rounds = 1 << settings.log2_rounds;
    for (int j = 0; j <= nodes; j++) begin
      first_segment[j] = model_segment[j];
      if (j > 0) first_path[j] = model_path[j];
    end
    for (int j = 1; j <= nodes; j++) begin
      delay_before[j] = node_delay[j];
      control_before[j] = node_control[j];
      offset_before[j] = node_offset[j];
    end
    offsets = offset_writes;
    settings.log2_baseline = 6'd26;

    send_path(to_reversed ? PATH_HEAL_REVERSED : PATH_HEAL_NORMAL, k);
    wait_hold_done();
    for (int j = 1; j <= nodes; j++) begin
      if (node_delay[j] != delay_before[j]) fail($sformatf("node %0d: DELAY written with its HOLD", j));
      if (j >= first && j <= last && node_control[j] != 16'h0001) begin
        fail($sformatf("node %0d: not held before the ports open", j));
      end
      if ((j < first || j > last) && node_control[j] != control_before[j]) begin
        fail($sformatf("node %0d: DC_CONTROL changed though its path does not", j));
      end
    end

    // the ports open
    @(negedge clk);
    p_latches = 0;
    s_latches = 0;
    latch_frames = 0;
    lose_latch = lose > 0 ? 1 : 0;
    lose_count = lose;
    step_latch = heal_step_latch;
    step_latch_ns = heal_step_ns;
    broken = 1'b0;
    break_at = -1;
    reversed = to_reversed;
    waited = 0;
    while (!(status.path_change && status.state inside {3'd1, 3'd2}) && waited < 100_000) begin
      @(posedge clk);
      waited++;
    end
    #0.1;
    if (!status.path_change || status.done || status.failed) begin
      fail($sformatf("no healing measurement: state %0d PATH_CHANGE %0d", status.state, status.path_change));
    end
    if (!time_dgs) fail("no time datagrams during the healing measurement");
    if (to_reversed) begin
      repeat (4) @(posedge clk);
      #0.1;
      if (!time_form[1].main) fail("S copy without the main time in reversed mode");
      if (k > 0 && time_form[1].source) fail("source datagram before node 1 has its path from S");
      if (k > 0 && !sample_hold) fail("servo not held while node 1 changes its path");
    end
    if (abort_heal) begin
      while (!(status.state == 3'd2 && status.round == 5'd1)) @(posedge clk);
      @(negedge clk);
      settings.stop = 1'b1;
      @(negedge clk);
      settings.stop = 1'b0;
    end
    // the attempt with the step fails and the healing starts again from round 0
    if (heal_step_latch > 0) begin
      logic [EPOCH_W-1:0] epoch_before;
      epoch_before = epoch;
      while (epoch == epoch_before && status.state inside {3'd1, 3'd2, 3'd3, 3'd4}) @(posedge clk);
      while (status.round != 5'd0 && status.state inside {3'd1, 3'd2, 3'd3, 3'd4}) @(posedge clk);
      #0.1;
      if (epoch == epoch_before) fail("no step during the healing measurement");
      if (status.state != 3'd1 || status.round != 5'd0) begin
        fail($sformatf(
             "healing not repeated after the step: state %0d round %0d DONE %0d",
             status.state,
             status.round,
             status.done
             ));
      end
      p_latches = 0;
      s_latches = 0;
      records_from = $realtime;
    end
    while (!(status.state == 3'd5 && (status.done || status.failed)) && status.state != 3'd6) begin
      @(posedge clk);
    end
    #0.1;
    if (failing) begin
      if (status.state != 3'd5 || !status.failed || status.done ||
          status.reason != (abort_heal ? 4'd4 : 4'd1) || !status.path_change) begin
        fail($sformatf("healing ended in state %0d DONE %0d FAILED %0d reason %0d", status.state,
                       status.done, status.failed, status.reason));
      end
    end else begin
      if (status.state != 3'd5 || !status.done || status.failed || !status.path_change) begin
        fail($sformatf("healing ended in state %0d DONE %0d FAILED %0d reason %0d", status.state,
                       status.done, status.failed, status.reason));
      end
      if (p_latches != rounds + 1 || s_latches != rounds) begin
        fail($sformatf("%0d P and %0d S latch frames in the last healing attempt", p_latches, s_latches));
      end
      if (rate_egress - egress_p[0] < real'(64'd1 << 24) || rate_egress - egress_p[0] > real'(64'd1 << 25)) begin
        fail($sformatf("healing baseline of %f ns, not 2^24", rate_egress - egress_p[0]));
      end
      run_model(rounds);
    end
    // the fallback writes follow the end of a failed healing
    if (failing) begin
      bit held;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
        if (error_valid && waited > 1) fail("fallback writes failed");
        held = 1'b0;
        for (int j = first; j <= last; j++) begin
          if (node_control[j] != ((to_reversed && j == 1) ? 16'h0001 : 16'h0000)) held = 1'b1;
        end
      end while (held && waited < 2_000_000);
      // the last write frame returns some microseconds after its nodes
      repeat (10_000) @(posedge clk);
      #0.1;
    end
    if (offset_writes - offsets != last - first + 1) begin
      fail($sformatf("%0d OFFSET writes by the healing, %0d held nodes", offset_writes - offsets,
                     last - first + 1));
    end
    if (!time_dgs) fail("no time datagrams after the healing");

    // A failed healing writes the present path from the first measurement's
    // segments; a good one that of its own.
    for (int j = 1; j <= nodes; j++) begin
      if (j >= first && j <= last) begin
        if (to_reversed) begin
          expected = 0.0;
          for (int i = nodes; i >= j; i--) begin
            expected = expected + (failing ? first_segment[i] : model_segment[i]) +
                (i < nodes ? real'(back[i+1]) / 256.0 : 0.0);
          end
        end else begin
          expected = failing ? first_path[j] : model_path[j];
        end
        if (magnitude(signed_fine(node_delay[j]) - expected) > ModelToleranceNs * real'(nodes)) begin
          fail($sformatf("node %0d: delay %f after the healing, expected %f", j,
                         signed_fine(node_delay[j]), expected));
        end
        if (node_control[j] != ((to_reversed && j == 1) ? 16'h0001 : 16'h0000)) begin
          fail($sformatf("node %0d: HOLD %0d after the healing", j, node_control[j]));
        end
        // the held node's time against the main device's at its time read
        begin
          real error;
          error = read_error(j);
          if (magnitude(error) > OffsetToleranceNs) begin
            fail($sformatf("node %0d: system time %f ns off after the healing's offset write", j, error));
          end
        end
      end else begin
        if (node_delay[j] != delay_before[j]) fail($sformatf("node %0d: DELAY changed by the healing", j));
        if (node_control[j] != control_before[j]) fail($sformatf("node %0d: HOLD changed by the healing", j));
        if (node_offset[j] != offset_before[j]) fail($sformatf("node %0d: OFFSET changed by the healing", j));
      end
      read_entry(j, entry);
      if (entry[191:160] != node_delay[j]) fail($sformatf("node %0d: PATH_DELAY differs from the node's", j));
    end
    repeat (4) @(posedge clk);
    #0.1;
    if (to_reversed) begin
      if (!time_form[1].source || !time_form[1].main) fail("S copy forms after a healing to reversed mode");
    end else if (!time_form[0].source || time_form[0].main) begin
      fail("P copy forms after a healing to normal mode");
    end
    if (sample_hold) fail("servo still held after the healing");
    lose_latch = 0;
    $display("dc_engine %s: healing of segment %0d to %s mode, nodes %0d to %0d written, %s",
             test_name, k, to_reversed ? "reversed" : "normal", first, last,
             failing ? "fallback" : "measured");
  endtask

  // A new break in segment b during a healing of segment k to normal mode:
  // reason 3, the nodes past b get their path from S, and for b > k the held
  // nodes k+1 to b their present path from P, so that no HOLD is left. With
  // moved_from set, the position is first given as moved_from and then moves
  // to b moved_wait cycles later, or with moved_wait of zero at the first
  // time read after it.
  int moved_from;
  int moved_wait;

  task automatic run_heal_break(input int k, input int b);
    int waited;
    bit cleared;
    int offsets;
    real heal_began;
    for (int j = 0; j <= nodes; j++) begin
      first_segment[j] = model_segment[j];
      if (j > 0) first_path[j] = model_path[j];
    end
    send_path(PATH_HEAL_NORMAL, k);
    wait_hold_done();
    offsets = offset_writes;
    heal_began = $realtime;
    @(negedge clk);
    broken = 1'b0;
    break_at = -1;
    while (!(status.state == 3'd2 && status.round == 5'd1)) @(posedge clk);
    if (stall_break) begin
      // the reads after the latch frames of round 1
      while (status.state == 3'd2) @(posedge clk);
      while (status.state != 3'd2) @(posedge clk);
      gate_stall = 1'b1;
      while (!gate_valid) @(posedge clk);
      repeat (20) @(posedge clk);
    end
    @(negedge clk);
    broken = 1'b1;
    break_at = b;
    send_path(PATH_BREAK, 0);
    while (!(status.state == 3'd5 && status.failed)) @(posedge clk);
    #0.1;
    if (status.reason != 4'd3 || status.done || !status.path_change) begin
      fail($sformatf("healing broken again: state %0d reason %0d DONE %0d", status.state,
                     status.reason, status.done));
    end
    repeat (100) @(posedge clk);
    if (moved_from >= 0) begin
      int reads_before;
      reads_before = time_read_frames;
      send_path(PATH_POSITION, moved_from);
      if (moved_wait > 0) repeat (moved_wait) @(posedge clk);
      else while (time_read_frames == reads_before) @(posedge clk);
    end
    send_path(PATH_POSITION, b);
    // the read frame held at the gate leaves once the break is known
    if (stall_break) begin
      repeat (3000) @(posedge clk);
      @(negedge clk);
      gate_stall = 1'b0;
    end
    waited = 0;
    cleared = 1'b0;
    while (!cleared && waited < 4_000_000) begin
      @(posedge clk);
      waited++;
      if (error_valid) fail("writes after the new break failed");
      cleared = 1'b1;
      for (int j = 1; j <= nodes; j++) if (node_control[j] != 16'h0000) cleared = 1'b0;
    end
    repeat (20000) @(posedge clk);
    for (int j = 1; j <= nodes; j++) begin
      real expected;
      if (node_control[j] != 16'h0000) fail($sformatf("node %0d: HOLD left after the healing broke", j));
      if (j <= k && j > b &&
          magnitude(signed_fine(node_delay[j]) - path_from_s(j)) > ModelToleranceNs * real'(nodes)) begin
        fail($sformatf("node %0d: delay %f after the healing broke, path from S %f", j,
                       signed_fine(node_delay[j]), path_from_s(j)));
      end
      if (j <= k) continue;
      expected = j > b ? path_from_s(j) : first_path[j];
      if (magnitude(signed_fine(node_delay[j]) - expected) > ModelToleranceNs * real'(nodes)) begin
        fail($sformatf("node %0d: delay %f after the healing broke, expected %f", j,
                       signed_fine(node_delay[j]), expected));
      end
      // the near side is read again and takes a new offset
      if (j <= b) begin
        real error;
        if (read_at[j] < heal_began) fail($sformatf("node %0d: near side not read after the new break", j));
        error = read_error(j);
        if (magnitude(error) > OffsetToleranceNs) begin
          fail($sformatf("node %0d: system time %f ns off after the near-side offset write", j, error));
        end
      end
    end
    if (offset_writes - offsets != (b > k ? b - k : 0)) begin
      fail($sformatf("%0d OFFSET writes after the healing broke, %0d near-side nodes", offset_writes - offsets,
                     b > k ? b - k : 0));
    end
    if (!time_form[1].main) fail("S copy without the main time after the new break");
    $display("dc_engine %s: healing of segment %0d broken in segment %0d, no HOLD left", test_name, k, b);
  endtask

  // A break during a healing of segment k that is found closed before its
  // position: reason 3, then every held node is read and written its path
  // from P with a new OFFSET and HOLD clear.
  task automatic run_heal_break_closed(input int k);
    int offsets;
    int waited;
    bit held;
    real heal_began;
    for (int j = 0; j <= nodes; j++) begin
      first_segment[j] = model_segment[j];
      if (j > 0) first_path[j] = model_path[j];
    end
    send_path(PATH_HEAL_NORMAL, k);
    wait_hold_done();
    offsets = offset_writes;
    heal_began = $realtime;
    @(negedge clk);
    broken = 1'b0;
    break_at = -1;
    while (!(status.state == 3'd2 && status.round == 5'd1)) @(posedge clk);
    @(negedge clk);
    broken = 1'b1;
    send_path(PATH_BREAK, 0);
    while (!(status.state == 3'd5 && status.failed)) @(posedge clk);
    #0.1;
    if (status.reason != 4'd3) fail($sformatf("healing broken again ended with reason %0d", status.reason));
    repeat (100) @(posedge clk);
    send_path(PATH_CLOSED, 0);
    @(negedge clk);
    broken = 1'b0;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (error_valid) fail("fallback after the closed break failed");
      held = 1'b0;
      for (int j = k + 1; j <= nodes; j++) if (node_control[j] != 16'h0000) held = 1'b1;
    end while (held && waited < 4_000_000);
    repeat (20_000) @(posedge clk);
    #0.1;
    if (held) fail("held nodes left held after the break was found closed");
    if (offset_writes - offsets != nodes - k) begin
      fail($sformatf("%0d OFFSET writes after the closed break, %0d held nodes", offset_writes - offsets,
                     nodes - k));
    end
    for (int j = 1; j <= nodes; j++) begin
      real error;
      if (node_control[j] != 16'h0000) fail($sformatf("node %0d: HOLD left after the closed break", j));
      if (j <= k) continue;
      if (magnitude(signed_fine(node_delay[j]) - first_path[j]) > ModelToleranceNs * real'(nodes)) begin
        fail($sformatf("node %0d: delay %f after the closed break, path from P %f", j,
                       signed_fine(node_delay[j]), first_path[j]));
      end
      if (read_at[j] < heal_began) fail($sformatf("node %0d: not read after the closed break", j));
      error = read_error(j);
      if (magnitude(error) > OffsetToleranceNs) begin
        fail($sformatf("node %0d: system time %f ns off after the closed break", j, error));
      end
    end
    $display("dc_engine %s: healing of segment %0d broken and found closed, held nodes released", test_name, k);
  endtask

  // a return from reversed mode: HOLD in every node from S, then every node
  // its path from P with HOLD clear, and the P copy carries the source again
  task automatic run_return();
    int waited;
    send_path(PATH_RETURN_PREPARE, 0);
    wait_hold_done();
    for (int j = 1; j <= nodes; j++) begin
      if (node_control[j] != 16'h0001) fail($sformatf("node %0d: not held before the return", j));
    end
    @(negedge clk);
    reversed = 1'b0;
    send_path(PATH_RETURN_DONE, 0);
    repeat (4) @(posedge clk);
    #0.1;
    if (time_form[0].source || time_form[0].main) fail("P copy carries the time before the paths from P");
    if (!sample_hold) fail("servo not held during the return");
    waited = 0;
    while (!time_form[0].source && waited < 2_000_000) begin
      @(posedge clk);
      waited++;
      if (error_valid) fail("path writes after the return failed");
    end
    for (int j = 1; j <= nodes; j++) begin
      if (magnitude(signed_fine(node_delay[j]) - model_path[j]) > ModelToleranceNs * real'(j)) begin
        fail($sformatf("node %0d: delay %f after the return, path from P %f", j,
                       signed_fine(node_delay[j]), model_path[j]));
      end
      if (node_control[j] != 16'h0000) fail($sformatf("node %0d: HOLD left after the return", j));
    end
    repeat (4) @(posedge clk);
    #0.1;
    if (sample_hold) fail("servo still held after the return");
    $display("dc_engine %s: return to P, %0d nodes written", test_name, nodes);
  endtask

  // a break in segment k of a reversed ring: nodes 1 to k get their path from
  // P with HOLD clear, the P copy carries the time once they have it, and the
  // S copy keeps the main time for nodes k+1 to N
  task automatic run_reversed_break(input int k);
    logic [31:0] delay_before[MaxNodes+1];
    int waited;
    for (int j = 1; j <= nodes; j++) delay_before[j] = node_delay[j];
    @(negedge clk);
    broken = 1'b1;
    reversed = 1'b0;
    break_at = k;
    send_path(PATH_BREAK, 0);
    repeat (4) @(posedge clk);
    #0.1;
    if (time_form[0].source || time_form[0].main) fail("P copy carries the time before nodes 1 to k have their path from P");
    if (!time_form[1].main) fail("S copy lost the main time at a break in reversed mode");
    send_path(PATH_POSITION, k);
    waited = 0;
    while (!time_form[0].source && waited < 2_000_000) begin
      @(posedge clk);
      waited++;
      if (error_valid) fail("path writes after the break failed");
    end
    #0.1;
    if (!time_form[0].source) fail("P copy never carries the source after the break");
    for (int j = 1; j <= nodes; j++) begin
      if (j <= k) begin
        if (magnitude(signed_fine(node_delay[j]) - model_path[j]) > ModelToleranceNs * real'(j)) begin
          fail($sformatf("node %0d: delay %f after the break, path from P %f", j,
                         signed_fine(node_delay[j]), model_path[j]));
        end
        if (node_control[j] != 16'h0000) fail($sformatf("node %0d: HOLD after the break", j));
      end else if (node_delay[j] != delay_before[j]) begin
        fail($sformatf("node %0d past the break changed its delay", j));
      end
    end
    $display("dc_engine %s: break in segment %0d of the reversed ring, %0d nodes rewritten", test_name, k, k);
  endtask

  // Every attempt of a healing of segment k loses its first latch frame, and
  // then time reads of the fallback are lost too. With one lost read the
  // fallback is tried again and gives the held nodes their offset and HOLD
  // clear. With every read lost it is tried four times, and the held nodes
  // are then written their present path with HOLD clear and keep their
  // OFFSET. A START then measures the ring.
  task automatic run_heal_fallback_lost(input int k, input bit lose_all);
    int offsets;
    int errors;
    int waited;
    bit held;
    real heal_began;
    for (int j = 0; j <= nodes; j++) begin
      first_segment[j] = model_segment[j];
      if (j > 0) first_path[j] = model_path[j];
    end
    send_path(PATH_HEAL_NORMAL, k);
    wait_hold_done();
    offsets = offset_writes;
    heal_began = $realtime;
    @(negedge clk);
    latch_frames = 0;
    lose_latch = 1;
    lose_count = 4;
    time_read_frames = 0;
    lose_time_read = 1;
    lose_time_reads_all = lose_all;
    broken = 1'b0;
    break_at = -1;
    while (!(status.state == 3'd5 && status.failed)) @(posedge clk);
    #0.1;
    if (status.reason != 4'd1 || status.done || !status.path_change) begin
      fail($sformatf("healing ended with reason %0d DONE %0d", status.reason, status.done));
    end
    errors = 0;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (error_valid) errors++;
      held = 1'b0;
      for (int j = k + 1; j <= nodes; j++) if (node_control[j] != 16'h0000) held = 1'b1;
    end while (held && waited < 4_000_000);
    repeat (20_000) @(posedge clk);
    #0.1;
    if (held) fail("held nodes never released after the lost fallback reads");
    if (errors < (lose_all ? 4 : 1)) fail($sformatf("%0d errors logged for the lost fallback reads", errors));
    if (lose_all) begin
      if (time_read_frames != 4) fail($sformatf("%0d fallback time reads, expected 4 tries", time_read_frames));
      if (offset_writes != offsets) fail("OFFSET written though every fallback time read was lost");
    end else begin
      if (time_read_frames < 2) fail("lost fallback time read not tried again");
      if (offset_writes - offsets != nodes - k) begin
        fail($sformatf("%0d OFFSET writes by the fallback, %0d held nodes", offset_writes - offsets, nodes - k));
      end
    end
    if (status.state != 3'd5 || !status.failed || status.reason != 4'd1) begin
      fail($sformatf("state %0d FAILED %0d reason %0d after the lost fallback", status.state,
                     status.failed, status.reason));
    end
    if (!time_dgs) fail("no time datagrams after the lost fallback");
    for (int j = k + 1; j <= nodes; j++) begin
      if (magnitude(signed_fine(node_delay[j]) - first_path[j]) > ModelToleranceNs * real'(nodes)) begin
        fail($sformatf("node %0d: delay %f after the fallback, present path %f", j,
                       signed_fine(node_delay[j]), first_path[j]));
      end
      if (!lose_all) begin
        real error;
        if (read_at[j] < heal_began) fail($sformatf("node %0d: not read by the fallback", j));
        error = read_error(j);
        if (magnitude(error) > OffsetToleranceNs) begin
          fail($sformatf("node %0d: system time %f ns off after the fallback's offset write", j, error));
        end
      end
    end

    // a new measurement
    lose_latch = 0;
    lose_time_read = 0;
    lose_time_reads_all = 1'b0;
    start_measurement();
    waited = 0;
    while (status.state == 3'd5 && waited < 100_000) begin
      @(posedge clk);
      waited++;
    end
    while (!(status.state == 3'd5 && status.done) && status.state != 3'd6) @(posedge clk);
    #0.1;
    if (status.state != 3'd5 || status.failed || status.path_change) begin
      fail($sformatf("measurement after the lost fallback ended in state %0d reason %0d", status.state,
                     status.reason));
    end
    for (int j = 1; j <= nodes; j++) begin
      if (node_control[j] != 16'h0000) fail($sformatf("node %0d: HOLD left after a new measurement", j));
    end
    $display("dc_engine %s: fallback of a healing of segment %0d with %s time reads lost", test_name, k,
             lose_all ? "every" : "one");
  endtask

  // Every HOLD frame of a healing is lost: after the fourth sending the
  // request is answered with OK clear, and no healing measurement starts.
  task automatic run_hold_failed(input int k);
    int errors;
    lose_hold_all = 1'b1;
    hold_errors = 1'b1;
    hold_frames = 0;
    errors = 0;
    fork
      begin
        send_path(PATH_HEAL_NORMAL, k);
        wait_hold_answer(1'b0);
      end
      begin
        forever begin
          @(posedge clk);
          if (error_valid) begin
            errors++;
            check_record(1);
          end
        end
      end
    join_any
    disable fork;
    if (hold_frames != 4) fail($sformatf("%0d HOLD frames sent, expected 4", hold_frames));
    if (errors < 4) fail($sformatf("%0d errors logged for 4 lost HOLD frames", errors));
    lose_hold_all = 1'b0;
    @(negedge clk);
    broken = 1'b0;
    break_at = -1;
    repeat (200_000) @(posedge clk);
    #0.1;
    if (status.path_change || status.state != 3'd5) fail("healing measurement after failed HOLD writes");
    $display("dc_engine %s: HOLD writes failed four times, answered with OK clear", test_name);
  endtask

  // A healing of segment k whose first read pass has a short datagram in
  // every one of its four frames in flight: one retry, not four.
  task automatic run_heal_stale(input int k, input int silent_nodes[4]);
    send_path(PATH_HEAL_NORMAL, k);
    wait_hold_done();
    @(negedge clk);
    foreach (silent_nodes[i]) silent[silent_nodes[i]] = 1'b1;
    read_frames = 0;
    latch_frames = 0;
    broken = 1'b0;
    break_at = -1;
    fork
      begin
        while (read_frames < 4) @(posedge clk);
        foreach (silent_nodes[i]) silent[silent_nodes[i]] = 1'b0;
      end
    join_none
    while (!(status.path_change && status.state inside {3'd1, 3'd2})) @(posedge clk);
    while (!(status.state == 3'd5 && (status.done || status.failed))) @(posedge clk);
    #0.1;
    if (!status.done || status.failed) begin
      fail($sformatf("healing with one failed read pass ended with DONE %0d FAILED %0d reason %0d",
                     status.done, status.failed, status.reason));
    end
    if (latch_frames != 2 + 2 * (1 << settings.log2_rounds) + 1) begin
      fail($sformatf("%0d latch frames, expected two attempts", latch_frames));
    end
    $display("dc_engine %s: healing retried once after four short frames in flight", test_name);
  endtask

  // A healing of segment k to reversed mode whose first latch frame is lost,
  // with the return's HOLD asked for in the cycle of the loss: the retry
  // measures, the return's HOLD follows it, and the return then completes.
  task automatic run_heal_then_return(input int k);
    real deadline;
    send_path(PATH_HEAL_REVERSED, k);
    wait_hold_done();
    @(negedge clk);
    p_latches = 0;
    s_latches = 0;
    latch_frames = 0;
    lose_latch = 1;
    lose_count = 1;
    return_on_loss = 1'b1;
    broken = 1'b0;
    break_at = -1;
    reversed = 1'b1;
    deadline = $realtime + 60.0e6;
    while (return_on_loss && $realtime < deadline) @(posedge clk);
    while (!hold_answered[hold_last_id] && $realtime < deadline) @(posedge clk);
    #0.1;
    if (!hold_answered[hold_last_id] || !hold_result[hold_last_id]) begin
      fail($sformatf("return HOLD not confirmed 60 ms after the healing began, state %0d step round %0d",
                     status.state, status.round));
      return;
    end
    if (status.state != 3'd5 || !status.done || status.failed || !status.path_change) begin
      fail($sformatf("healing before the return ended in state %0d DONE %0d FAILED %0d reason %0d",
                     status.state, status.done, status.failed, status.reason));
    end
    for (int j = 1; j <= nodes; j++) begin
      if (node_control[j] != 16'h0001) fail($sformatf("node %0d: not held for the return", j));
    end
    run_model(1 << settings.log2_rounds);
    run_return();
  endtask

  // RING_DC events of the engine
  int dc_events;

  always @(posedge clk) begin
    if (rst_n && status.done_event) dc_events++;
  end

  // A step or load of the time during a measurement fails it with reason 5
  // and leaves every node as it was. A rate_step_ns other than zero steps the
  // time during the wait for the rate frame, and step_latch steps it while
  // that latch frame is on the ring. The next START then measures the ring.
  task automatic run_step_failure(input longint rate_step_ns);
    logic [31:0] delay_before[MaxNodes+1];
    logic [15:0] control_before[MaxNodes+1];
    longint offset_before[MaxNodes+1];
    logic [EPOCH_W-1:0] epoch_before;
    int events_before;
    int rounds;

    rounds = 1 << settings.log2_rounds;
    for (int j = 1; j <= nodes; j++) begin
      delay_before[j]   = node_delay[j];
      control_before[j] = node_control[j];
      offset_before[j]  = node_offset[j];
    end
    epoch_before  = epoch;
    events_before = dc_events;
    if (rate_step_ns != 0) begin
      fork
        begin
          while (!(status.state == 3'd1 && status.round == 5'(rounds))) @(posedge clk);
          repeat (1000) @(posedge clk);
          step_time(rate_step_ns);
        end
      join_none
    end
    start_measurement();
    expect_failure(5);
    if (epoch == epoch_before) fail("no step during the measurement");
    if (dc_events != events_before + 1) begin
      fail($sformatf("%0d RING_DC events for the failure", dc_events - events_before));
    end
    for (int j = 1; j <= nodes; j++) begin
      if (node_delay[j] != delay_before[j] || node_control[j] != control_before[j] ||
          node_offset[j] != offset_before[j]) begin
        fail($sformatf("node %0d written by the measurement that failed", j));
      end
    end

    // the frames in flight return unmatched, then a START measures the ring
    step_latch = 0;
    repeat (2000) @(posedge clk);
    while (returns.size() != 0) @(posedge clk);
    repeat (20000) @(posedge clk);
    while (status.busy) @(posedge clk);
    for (int j = 1; j <= nodes; j++) begin
      if (node_delay[j] != delay_before[j] || node_control[j] != control_before[j] ||
          node_offset[j] != offset_before[j]) begin
        fail($sformatf("node %0d written after the measurement failed", j));
      end
    end
    p_latches = 0;
    s_latches = 0;
    start_measurement();
    wait_end(5);
    if (status.state != 3'd5 || !status.done || status.failed) begin
      fail($sformatf(
           "START after the step ended in state %0d reason %0d", status.state, status.reason));
      return;
    end
    if (p_latches != rounds + 1 || s_latches != rounds) begin
      fail($sformatf("%0d P and %0d S latch frames after the step", p_latches, s_latches));
    end
    check_results(rounds, 1'b1);
  endtask

  // the engine takes a START two cycles after the register pulse
  task automatic start_measurement();
    @(negedge clk);
    settings.start = 1'b1;
    @(negedge clk);
    settings.start = 1'b0;
    repeat (2) @(posedge clk);
    #0.1;
  endtask

  task automatic wait_end(input int state);
    while (status.state != 3'(state) && status.state != 3'd6) @(posedge clk);
    #0.1;
  endtask

  // the record carries the failure reason in TAG
  task automatic check_record(input int reason);
    if (error_record.code != ERR_DC_FAILED || error_record.tag != TAG_W'(reason)) begin
      fail($sformatf("record %s TAG %0d, expected ERR_DC_FAILED TAG %0d", error_record.code.name(),
                     error_record.tag, reason));
    end
  endtask

  task automatic expect_failure(input int reason);
    bit logged;
    logged = 1'b0;
    while (status.state != 3'd6 && status.state != 3'd5) begin
      @(posedge clk);
      if (error_valid) begin
        logged = 1'b1;
        check_record(reason);
      end
    end
    @(posedge clk);
    if (error_valid) begin
      logged = 1'b1;
      check_record(reason);
    end
    if (status.state != 3'd6 || !status.failed || status.reason != 4'(reason)) begin
      fail($sformatf("expected failure with reason %0d, state %0d reason %0d", reason,
                     status.state, status.reason));
    end
    if (status.done) fail("DONE set after a failure");
    if (!logged) fail("failure not logged");
  endtask

  task automatic measure(input int count, input int log2_rounds, input bit exact);
    build_ring(count, log2_rounds, 24);
    start_measurement();
    wait_end(5);
    if (status.state != 3'd5 || !status.done || status.failed) begin
      fail($sformatf("measurement ended in state %0d reason %0d", status.state, status.reason));
      return;
    end
    if (status.round != 5'(1 << log2_rounds)) fail("ROUND differs from the rounds asked for");
    if (p_latches != (1 << log2_rounds) + 1 || s_latches != (1 << log2_rounds)) begin
      fail($sformatf("%0d P and %0d S latch frames", p_latches, s_latches));
    end
    if (rate_egress - egress_p[0] < real'(64'd1 << 24)) fail("rate baseline below 2^24 ns");
    check_results(1 << log2_rounds, exact);
  endtask

  // servo samples and time datagram forms once running
  task automatic check_reference_time();
    logic [7:0] area[$];
    longint ref_time;
    longint main_time;
    if (!time_dgs) fail("no time datagrams while running with REF_TIME");
    if (!time_form[0].source || time_form[0].main || time_form[1].source || time_form[1].main) begin
      fail("time datagram forms of the reference ring in normal mode");
    end
    ref_time = 64'h0000_0012_3456_7000;
    main_time = ref_time - 1234;
    area.delete();
    for (int b = 20; b < 64; b++) area.push_back(8'h00);
    area[2] = CMD_REF_TIME;
    for (int b = 0; b < 8; b++) area[12+b] = 8'(ref_time >> (8 * b));
    area[20] = 8'd1;
    area[22] = CMD_REF_TIME;
    for (int b = 0; b < 8; b++) area[32+b] = 8'(main_time >> (8 * b));
    fork
      begin
        for (int w = 0; w < area.size() / 4; w++) begin
          @(negedge clk);
          sys_return_valid = 1'b1;
          sys_return_word = '0;
          for (int b = 0; b < 4; b++) sys_return_word.data[8*b+:8] = area[4*w+b];
          sys_return_word.bytes = 3'd4;
          sys_return_word.sof = w == 0;
          sys_return_word.eof = w == area.size() / 4 - 1;
          sys_return_info = '0;
          sys_return_info.epoch = 8'd7;
        end
        @(negedge clk);
        sys_return_valid = 1'b0;
      end
      begin
        bit seen;
        seen = 1'b0;
        repeat (area.size() / 4 + 8) begin
          @(posedge clk);
          if (sample_valid) begin
            seen = 1'b1;
            if (sample.offset != 40'sd1234 * 256 || sample.epoch != 8'd7) begin
              fail($sformatf("servo sample %0d epoch %0d", sample.offset, sample.epoch));
            end
          end
        end
        if (!seen) fail("no servo sample from a system copy written by node 1");
      end
    join
  endtask

  // one returned block area from byte 20, against its record
  task automatic check_block(input int cycle, input logic [7:0] area[$], input bit expect_ok);
    bit seen;
    @(negedge clk);
    query_valid = 1'b1;
    query_cycle = CYCLE_W'(cycle);
    @(negedge clk);
    query_valid = 1'b0;
    if (!query_known) fail($sformatf("cycle %0d not known to the check", cycle));
    seen = 1'b0;
    for (int w = 0; w < (area.size() + 3) / 4; w++) begin
      check_word_valid = 1'b1;
      check_word = '0;
      for (int b = 0; b < 4; b++) begin
        if (4 * w + b < area.size()) check_word.data[8*b+:8] = area[4*w+b];
      end
      check_word.bytes = 3'd4;
      check_word.sof = w == 0;
      check_word.eof = w == (area.size() + 3) / 4 - 1;
      @(negedge clk);
      if (result_valid) begin
        seen = 1'b1;
        if (result_ok != expect_ok) fail($sformatf("block check of cycle %0d gave %0d", cycle, result_ok));
      end
    end
    check_word_valid = 1'b0;
    repeat (2) begin
      @(negedge clk);
      if (result_valid) begin
        seen = 1'b1;
        if (result_ok != expect_ok) fail($sformatf("block check of cycle %0d gave %0d", cycle, result_ok));
      end
    end
    if (!seen) fail("block check gave no result");
  endtask

  task automatic run_check();
    logic [7:0] area[$];
    // time datagrams, then a CFG_RD of two bytes and a CFG_WR of 14 bytes
    area.delete();
    for (int b = 20; b < 22 + 40 + 14 + 26 + 8; b++) area.push_back(8'h00);
    area[2] = CMD_REF_TIME;
    area[3] = 8'h80;
    area[4] = 8'h01;
    area[8] = 8'd8;
    area[22] = CMD_NOP;
    area[23] = 8'h80;
    area[24] = 8'hFF;
    area[25] = 8'hFF;
    area[28] = 8'd8;
    area[42] = CMD_CFG_RD;
    area[50] = 8'd2;
    area[56] = CMD_CFG_WR;
    area[62] = 8'd14;
    @(negedge clk);
    record_valid = 1'b1;
    record = '0;
    record.cycle = 32'd37;
    record.time_dgs = 1'b1;
    record.bytes = 9'(40 + 14 + 26);
    @(negedge clk);
    record.cycle = 32'd38;
    record.time_dgs = 1'b0;
    record.bytes = 9'd14;
    @(negedge clk);
    record_valid = 1'b0;
    check_block(37, area, 1'b1);
    if (query_bytes != 9'd80) fail("block bytes of the record");
    area[50] = 8'd3;
    check_block(37, area, 1'b0);
    area[50] = 8'd2;
    area[28] = 8'd0;
    check_block(37, area, 1'b0);
    area[28] = 8'd8;
    area[2] = CMD_CFG_RD;
    check_block(37, area, 1'b0);

    // no time datagrams: one CFG_RD of two bytes from byte 22
    area.delete();
    for (int b = 20; b < 44; b++) area.push_back(8'h00);
    area[2] = CMD_CFG_RD;
    area[10] = 8'd2;
    check_block(38, area, 1'b1);
    area[10] = 8'd0;
    check_block(38, area, 1'b0);

    @(negedge clk);
    query_valid = 1'b1;
    query_cycle = 32'd69;
    @(negedge clk);
    query_valid = 1'b0;
    if (query_known) fail("a cycle 32 after a record taken as known");
  endtask

  initial begin
    record_valid = 1'b0;
    record = '0;
    query_valid = 1'b0;
    query_cycle = '0;
    check_word_valid = 1'b0;
    check_word = '0;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "exact";
    random_state = 32'h1234_5678 ^ (32'(seed) * 32'h9E37_79B9);
    if (random_state == '0) random_state = 32'h1;
    failures = 0;
    cycles = 0;
    rst_n = 1'b0;
    ctrl = '0;
    ctrl.enable = 1'b1;
    ctrl.ethertype = 16'h88A4;
    ctrl.source_mac = 48'h02_00_00_00_00_01;
    ctrl.destination_mac = 48'hFF_FF_FF_FF_FF_FF;
    running = 1'b1;
    broken = 1'b0;
    reversed = 1'b0;
    reference_ring = 1'b1;
    settings = '0;
    settings.ref_time = 1'b1;
    settings.ref_address = RefAddress;
    tx_latency = '{24'd0, TxLatencyS};
    rx_latency = '{RxLatency, RxLatency};
    window_valid = 1'b0;
    window_index = '0;
    gate_ready = 1'b0;
    read_valid = '0;
    read_word = '{9'd0, 9'd0};
    report_taken = '0;
    report = '{default: '0};
    lost_valid = 1'b0;
    lost_tag = '0;
    sys_return_valid = 1'b0;
    sys_return_word = '0;
    sys_return_info = '0;
    quantize = 1'b0;
    jitter_ns = 0.0;
    lose_latch = 0;
    lose_count = 1;
    offset_writes = 0;
    lose_hold = 0;
    hold_frames = 0;
    lose_time_read = 0;
    time_read_frames = 0;
    return_on_loss = 1'b0;
    hold_errors = 1'b0;
    hold_id_counter = '0;
    lose_time_reads_all = 1'b0;
    lose_hold_all = 1'b0;
    lose_path_write = 0;
    path_write_frames = 0;
    moved_from = -1;
    moved_wait = 0;
    gate_stall = 1'b0;
    return_gap_sweep = 1'b0;
    returns_started = 0;
    window_hammer = 1'b0;
    hammer_reads = 0;
    hammer_driving = 1'b0;
    stall_break = 1'b0;
    read_frames = 0;
    reads_on_p = 0;
    break_at = -1;
    gate_busy = 1'b0;
    epoch = '0;
    main_shift = 0;
    map_blank = 0;
    records_from = 0.0;
    step_latch = 0;
    step_latch_ns = 0;
    heal_step_latch = 0;
    heal_step_ns = 0;
    dc_events = 0;
    path_valid = 1'b0;
    path_event = '0;
    heal_query_valid = 1'b0;
    heal_query_position = '0;
    repeat (20) @(posedge clk);
    rst_n = 1'b1;
    repeat (20) @(posedge clk);

    case (test_name)
      "exact": begin
        measure(12, 4, 1'b1);
        if (wraps_seen < 3) fail($sformatf("only %0d latch pairs wrapped mid-round", wraps_seen));
        check_reference_time();
      end
      "precise": begin
        quantize = 1'b1;
        jitter_ns = 2.0;
        measure(20, 4, 1'b0);
        if (wraps_seen < 3) fail($sformatf("only %0d latch pairs wrapped mid-round", wraps_seen));
      end
      "long": begin
        measure(256, 0, 1'b1);
      end
      "short": begin
        quantize = 1'b1;
        measure(2, 4, 1'b0);
      end
      "lost": begin
        build_ring(6, 2, 24);
        lose_latch = 4;
        start_measurement();
        expect_failure(1);
      end
      "silent": begin
        build_ring(6, 1, 24);
        silent[4] = 1'b1;
        start_measurement();
        expect_failure(2);
      end
      "abort": begin
        build_ring(5, 2, 24);
        start_measurement();
        while (!(status.state == 3'd2 && status.round == 5'd1)) @(posedge clk);
        @(negedge clk);
        settings.stop = 1'b1;
        @(negedge clk);
        settings.stop = 1'b0;
        expect_failure(4);
        // a second start measures the whole ring again
        repeat (2000) @(posedge clk);
        while (returns.size() != 0) @(posedge clk);
        repeat (20000) @(posedge clk);
        measure(5, 2, 1'b1);
      end
      "broken": begin
        build_ring(5, 1, 24);
        start_measurement();
        while (status.state != 3'd2) @(posedge clk);
        broken = 1'b1;
        expect_failure(3);
        if (time_dgs) fail("time datagrams after a failed measurement");
      end
      "check": begin
        run_check();
      end
      "break": begin
        measure(10, 4, 1'b1);
        run_break(4);
      end
      "break_first": begin
        measure(6, 4, 1'b1);
        run_break(0);
      end
      "heal": begin
        measure(10, 2, 1'b1);
        run_break(4);
        run_heal(4, 1'b0, 0, 1'b0);
      end
      "heal_reversed": begin
        measure(10, 2, 1'b1);
        run_break(6);
        run_heal(6, 1'b1, 0, 1'b0);
        run_reversed_break(3);
      end
      "heal_return": begin
        measure(8, 2, 1'b1);
        run_break(5);
        run_heal(5, 1'b1, 0, 1'b0);
        run_return();
      end
      "heal_retry": begin
        measure(8, 2, 1'b1);
        run_break(3);
        run_heal(3, 1'b0, 2, 1'b0);
      end
      "heal_fallback": begin
        measure(8, 2, 1'b1);
        run_break(3);
        run_heal(3, 1'b0, 4, 1'b0);
      end
      "heal_hold_lost": begin
        // the first HOLD frame is lost and sent again
        measure(8, 2, 1'b1);
        run_break(2);
        lose_hold = 1;
        hold_errors = 1'b1;
        run_heal(2, 1'b0, 0, 1'b0);
        if (hold_frames < 2) fail("the lost HOLD frame was not sent again");
      end
      "heal_break": begin
        measure(8, 2, 1'b1);
        run_break(3);
        run_heal_break(3, 6);
      end
      "heal_break_closed": begin
        measure(8, 2, 1'b1);
        run_break(3);
        run_heal_break_closed(3);
      end
      "heal_return_retry": begin
        measure(8, 2, 1'b1);
        run_break(5);
        run_heal_then_return(5);
      end
      "heal_fallback_lost": begin
        measure(8, 2, 1'b1);
        run_break(3);
        run_heal_fallback_lost(3, 1'b0);
      end
      "heal_fallback_release": begin
        measure(8, 2, 1'b1);
        run_break(3);
        run_heal_fallback_lost(3, 1'b1);
      end
      "hold_failed": begin
        measure(8, 2, 1'b1);
        run_break(3);
        run_hold_failed(3);
      end
      "heal_stale": begin
        measure(50, 2, 1'b1);
        run_break(2);
        run_heal_stale(2, '{5, 20, 36, 50});
      end
      "withdraw": begin
        // the ring stops while a frame waits at the gate
        build_ring(6, 1, 24);
        gate_stall = 1'b1;
        start_measurement();
        while (!gate_valid) @(posedge clk);
        repeat (100) @(posedge clk);
        @(negedge clk);
        running = 1'b0;
        expect_failure(1);
        if (gate_valid) fail("frame still offered after the ring stopped");
        repeat (100) @(posedge clk);
        @(negedge clk);
        gate_stall = 1'b0;
        running = 1'b1;
        repeat (100) @(posedge clk);
        measure(6, 1, 1'b1);
      end
      "start_busy": begin
        // a START during the writes of a return runs after them
        measure(8, 2, 1'b1);
        run_break(5);
        run_heal(5, 1'b1, 0, 1'b0);
        send_path(PATH_RETURN_PREPARE, 0);
        wait_hold_done();
        @(negedge clk);
        reversed = 1'b0;
        send_path(PATH_RETURN_DONE, 0);
        while (!status.busy) @(posedge clk);
        settings.log2_baseline = 6'd24;
        p_latches = 0;
        s_latches = 0;
        start_measurement();
        repeat (4) @(posedge clk);
        #0.1;
        if (!status.busy || status.state != 3'd5) fail("START taken during the return's writes");
        while (status.state == 3'd5) @(posedge clk);
        #0.1;
        if (!time_form[0].source) fail("measurement began before the return's writes had returned");
        wait_end(5);
        if (status.state != 3'd5 || !status.done || status.failed || status.path_change) begin
          fail($sformatf("START after the return ended in state %0d reason %0d", status.state,
                         status.reason));
        end
        check_results(4, 1'b1);
      end
      "reversed_start": begin
        // a START in reversed mode reads on S and writes the paths from S
        measure(8, 2, 1'b1);
        run_break(5);
        run_heal(5, 1'b1, 0, 1'b0);
        repeat (1000) @(posedge clk);
        settings.log2_baseline = 6'd24;
        p_latches = 0;
        s_latches = 0;
        reads_on_p = 0;
        read_frames = 0;
        start_measurement();
        while (status.state == 3'd5) @(posedge clk);
        wait_end(5);
        if (status.state != 3'd5 || !status.done || status.failed) begin
          fail($sformatf("START in reversed mode ended in state %0d reason %0d", status.state,
                         status.reason));
        end
        if (read_frames == 0) fail("no reads after the latch rounds");
        if (reads_on_p != 0) fail($sformatf("%0d read frames on P in reversed mode", reads_on_p));
        run_model(4);
        for (int j = 1; j <= nodes; j++) begin
          real error;
          if (magnitude(signed_fine(node_delay[j]) - path_from_s(j)) > ModelToleranceNs * real'(nodes)) begin
            fail($sformatf("node %0d: delay %f in reversed mode, path from S %f", j,
                           signed_fine(node_delay[j]), path_from_s(j)));
          end
          error = read_error(j);
          if (magnitude(error) > OffsetToleranceNs) begin
            fail($sformatf("node %0d: system time %f ns off after a START in reversed mode", j, error));
          end
          if (node_control[j] != ((j == 1 && reference_ring) ? 16'h0001 : 16'h0000)) begin
            fail($sformatf("node %0d: DC_CONTROL %0h after a START in reversed mode", j, node_control[j]));
          end
        end
        $display("dc_engine %s: START in reversed mode on %0d nodes", test_name, nodes);
      end
      "heal_release_lost": begin
        // the first frame of the release after the fourth fallback try is lost
        measure(8, 2, 1'b1);
        run_break(3);
        path_write_frames = 0;
        lose_path_write = 1;
        run_heal_fallback_lost(3, 1'b1);
        if (path_write_frames < 2) fail("the lost release frame was not sent again");
      end
      "heal_break_moved": begin
        // the position of the new break is given as 5 and moves to 2 while
        // the writes of nodes 6 to 8 run
        measure(8, 2, 1'b1);
        run_break(3);
        moved_from = 5;
        moved_wait = 300;
        run_heal_break(3, 2);
      end
      "heal_break_moved_far": begin
        // the position is given as 7 and moves to 5 during the near side's
        // fallback of nodes 4 to 7
        measure(8, 2, 1'b1);
        run_break(3);
        moved_from = 7;
        moved_wait = 0;
        run_heal_break(3, 5);
      end
      "read_overlap": begin
        // read frames built while the results of earlier ones update the table
        return_gap_sweep = 1'b1;
        measure(256, 2, 1'b1);
        if (returns_started < 40) fail($sformatf("only %0d returns", returns_started));
      end
      "window_writes": begin
        // the register window read while the write frames are built
        window_hammer = 1'b1;
        measure(40, 1, 1'b1);
        run_break(25);
        window_hammer = 1'b0;
        if (hammer_reads < 100) fail($sformatf("only %0d window reads during the writes", hammer_reads));
      end
      "heal_break_near_again": begin
        // a break in segment 2 during a healing of segment 3, then the
        // healing of segment 2: nodes 1 and 2 are neither held nor written
        measure(8, 2, 1'b1);
        run_break(3);
        run_heal_break(3, 2);
        run_heal(2, 1'b0, 0, 1'b0);
      end
      "heal_break_gate": begin
        // a read frame of the healing waits at the gate when the new break
        // comes, and leaves during the break's writes
        measure(8, 2, 1'b1);
        run_break(3);
        stall_break = 1'b1;
        run_heal_break(3, 6);
      end
      "heal_first": begin
        // a healing of segment 0 into reversed mode holds and reads no node
        measure(6, 2, 1'b1);
        run_break(0);
        run_heal(0, 1'b1, 0, 1'b0);
        run_return();
      end
      "step_rounds": begin
        // a step back while the P latch frame of round 1 is on the ring
        build_ring(8, 2, 24);
        step_latch = 3;
        step_latch_ns = -64'sd73_860;
        run_step_failure(0);
      end
      "step_rate": begin
        // a step forward of more than 2^31 ns while the rate frame waits
        build_ring(8, 2, 24);
        run_step_failure(64'sd2_505_382_454);
      end
      "heal_step": begin
        // a step forward while the P latch frame of round 1 of a healing is
        // on the ring: the attempt fails and the healing is repeated
        measure(8, 2, 1'b1);
        run_break(3);
        heal_step_latch = 3;
        heal_step_ns = 64'sd150_000;
        run_heal(3, 1'b0, 0, 1'b0);
      end
      "heal_abort": begin
        measure(8, 2, 1'b1);
        run_break(5);
        run_heal(5, 1'b1, 0, 1'b1);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (100) @(posedge clk);
    if (failures == 0) begin
      $display("PASS dc_engine %s seed %0d", test_name, seed);
    end else begin
      $display("FAIL dc_engine %s seed %0d: %0d failures", test_name, seed, failures);
    end
    $finish;
  end

endmodule
