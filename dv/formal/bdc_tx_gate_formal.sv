module bdc_tx_gate_formal #(
    // mark the count of a launch offered without one, and check that no word
    // with that mark reaches the MAC
    parameter bit Words = 1'b0
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              copy,
    input logic                        [  bdc_pkg::NS_W-1:0] now_ns,
    input logic                        [               31:0] guard_ns,
    input logic                                              launch_valid,
    input bdc_pkg::bdc_launch_t                              launch,
    input logic                                              frame_read_ready,
    input logic                                              frame_data_valid,
    input logic                        [bdc_pkg::WORD_W-1:0] frame_data,
    input logic                                              mac_ready,
    input logic                                              mac_report_valid,
    input bdc_pkg::bdc_mac_tx_report_t                       mac_report,
    input logic                                              report_ready,
    input logic                                              next_launch_valid,
    input logic                        [  bdc_pkg::NS_W-1:0] next_launch_ns,
    input logic                                              gate_req_valid,
    input logic                        [ bdc_pkg::LEN_W-1:0] gate_req_bytes,
    input logic                                              gate_commit_valid,
    input logic                        [ bdc_pkg::LEN_W-1:0] gate_commit_bytes,
    // any mode and open ports, so the proof holds in normal, broken and reversed mode
    input bdc_pkg::bdc_red_state_t                           red_state
);

  import bdc_pkg::*;

  localparam bdc_cfg_t Cfg = BDC_CFG_DEFAULT;
  localparam int unsigned FrameAddressWidth = $clog2(Cfg.tx_memory_bytes / WORD_BYTES);

  logic                                       launch_ready;
  logic                                       frame_read_valid;
  logic               [FrameAddressWidth-1:0] frame_read_address;
  logic                                       frame_release;
  logic                                       mac_valid;
  bdc_mac_tx_t                                mac_tx;
  logic                                       mac_report_ready;
  logic                                       report_valid;
  bdc_launch_report_t                         report;
  logic                                       gate_rsp_valid;
  logic                                       gate_rsp_open;
  logic                                       gate_commit_ready;
  logic                                       launch_accept;
  logic                                       commit_accept;

  // a launch dropped as late for want of a count never reaches the wire
  assign launch_accept = launch_valid && launch_ready && !u_mux.drop_late;
  assign commit_accept = gate_commit_valid && gate_commit_ready;

  bdc_tx_mux #(
      .Cfg(Cfg)
  ) u_mux (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .copy                   (copy),
      .now_ns                 (now_ns),
      .epoch                  ('0),
      .guard_ns               (guard_ns),
      .lead_ns                (32'd10000),
      .red_state              (red_state),
      .time_form              ('0),
      .slot_read_valid        (),
      .slot_read_ready        (1'b0),
      .slot_read_slot         (),
      .slot_read_word         (),
      .slot_data_valid        (1'b0),
      .slot_data              ('0),
      .dc_read_valid          (),
      .dc_read_ready          (1'b0),
      .dc_read_word           (),
      .dc_data_valid          (1'b0),
      .dc_data                ('0),
      .forward_valid          (1'b0),
      .forward_ready          (),
      .forward_word           ('0),
      .launch_valid           (launch_valid),
      .launch_ready           (launch_ready),
      .launch                 (launch),
      .frame_read_valid       (frame_read_valid),
      .frame_read_ready       (frame_read_ready),
      .frame_read_address     (frame_read_address),
      .frame_data_valid       (frame_data_valid),
      .frame_data             (frame_data),
      .frame_release          (frame_release),
      .tx_domain_ready        (1'b1),
      .mac_valid              (mac_valid),
      .mac_ready              (mac_ready),
      .mac_tx                 (mac_tx),
      .mac_report_valid       (mac_report_valid),
      .mac_report_ready       (mac_report_ready),
      .mac_report             (mac_report),
      .report_valid           (report_valid),
      .report_ready           (report_ready),
      .report                 (report),
      .next_launch_valid      (next_launch_valid),
      .next_launch_ns         (next_launch_ns),
      .gate_req_valid         (gate_req_valid),
      .gate_req_bytes         (gate_req_bytes),
      .gate_rsp_valid         (gate_rsp_valid),
      .gate_rsp_open          (gate_rsp_open),
      .gate_commit_valid      (gate_commit_valid),
      .gate_commit_ready      (gate_commit_ready),
      .gate_commit_bytes      (gate_commit_bytes),
      .gate_commit_start_valid(1'b0),
      .gate_commit_start      ('0),
      .gate_skip_valid        (1'b0),
      .gate_skip_ready        ()
  );

  bdc_tx_gate_check u_check (
      .clk              (clk),
      .rst_n            (rst_n),
      .now_ns           (now_ns),
      .epoch            ('0),
      .guard_ns         (guard_ns),
      .launch_accept    (launch_accept),
      .launch_ns        (launch.launch_ns),
      .launch_bytes     (launch.bytes),
      .commit_accept    (commit_accept),
      .commit_bytes     (gate_commit_bytes),
      .next_launch_valid(next_launch_valid),
      .next_launch_ns   (next_launch_ns),
      .gate_req_valid   (gate_req_valid),
      .gate_req_bytes   (gate_req_bytes),
      .gate_rsp_valid   (gate_rsp_valid),
      .gate_rsp_open    (gate_rsp_open)
  );

  bdc_tx_late_check u_late (
      .clk         (clk),
      .rst_n       (rst_n),
      .now_ns      (now_ns),
      .launch_valid(launch_valid),
      .launch_ready(launch_ready),
      .launch_ns   (launch.launch_ns),
      .drop_late   (u_mux.drop_late)
  );

  // The busy-until pipeline of the mux, kept in steady time, is tied to the
  // checker's own busy time in system time, so the induction does not start
  // from unreachable states. The time does not step in the proof, so the
  // shift is fixed once the steady time runs.
  localparam longint unsigned Booked = 64'd1 << 28;
  localparam longint Near = 64'sd1 << 29;
  localparam longint Behind = -(64'sd1 << 30);

  logic   [ NS_W-1:0] before_ns;
  logic               before_valid;
  logic               picked_busy;
  logic   [ NS_W-1:0] base_ns;
  logic   [ NS_W-1:0] from_ns;
  logic   [LEN_W-1:0] update_bytes;
  logic   [ NS_W-1:0] now_before_q;
  logic   [ NS_W-1:0] now_aligned_q;
  logic   [     31:0] steady_before_q;
  logic               written_q;
  logic   [     31:0] shift;
  logic               live;
  logic   [      3:0] stage;
  longint             busy_ahead;
  longint             before_ahead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      before_ns <= '0;
      before_valid <= 1'b0;
      picked_busy <= 1'b0;
      base_ns <= '0;
      from_ns <= '0;
      update_bytes <= '0;
      now_before_q <= '0;
      now_aligned_q <= '0;
      steady_before_q <= '0;
      written_q <= 1'b1;
    end else begin
      now_before_q <= now_ns;
      now_aligned_q <= now_before_q;
      steady_before_q <= u_mux.steady_ns;
      written_q <= u_mux.u_gate.update_stage_q[3];
      if (launch_accept || commit_accept) begin
        before_ns <= u_check.busy_present;
        before_valid <= u_check.busy_valid;
        picked_busy <= u_check.busy_valid && $signed(
            u_check.busy_present - u_check.update_base
        ) >= 0;
        base_ns <= u_check.update_base;
        from_ns <= u_check.update_from;
        update_bytes <= launch_accept ? launch.bytes : gate_commit_bytes;
      end
    end
  end

  assign shift = u_mux.u_steady.shift_q;
  assign live = u_mux.u_gate.busy_live_q;
  assign stage = u_mux.u_gate.update_stage_q;
  assign busy_ahead = longint'(u_check.busy_ns - now_ns);
  assign before_ahead = longint'(before_ns - now_ns);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // steady time without steps
      assert (u_mux.u_steady.primed_q inside {3'b000, 3'b001, 3'b011, 3'b111});
      assert (u_mux.u_steady.epoch_q == '0 && u_mux.u_steady.epoch_aligned_q == '0 &&
              u_mux.u_steady.shift_epoch_q == '0);
      assert (u_mux.u_steady.now_q == now_before_q[31:0]);
      assert (u_mux.u_steady.now_aligned_q == now_aligned_q[31:0]);
      assert (!u_mux.u_steady.primed_q[1] ||
              u_mux.u_steady.advance_q == 8'(now_before_q - now_aligned_q));
      assert (!u_mux.u_steady.primed_q[2] ||
              shift == u_mux.u_steady.steady_q - u_mux.u_steady.now_aligned_q);
      assert (!u_mux.u_gate.steady_started_q || u_mux.u_steady.primed_q == 3'b111);
      assert (!u_mux.u_gate.shift_before_valid_q ||
              (u_mux.u_steady.primed_q == 3'b111 && u_mux.u_gate.shift_before_q == shift));
      assert (!(live || stage != '0) || u_mux.u_gate.steady_started_q);

      // the check of a long passed busy time
      assert (u_mux.u_gate.busy_checked_q == !written_q);
      assert (!u_mux.u_gate.busy_checked_q ||
              u_mux.u_gate.busy_left_q == 2'((u_mux.u_gate.busy_q - steady_before_q) >> 30));

      // the busy time held, and the one before an update
      assert ((u_mux.u_gate.update_stage_q & (u_mux.u_gate.update_stage_q - 1'b1)) == '0);
      assert (u_check.recent_update == stage);
      assert (!live || u_check.busy_valid || stage != '0);
      assert (stage != '0 || !live || (u_mux.u_gate.busy_q == u_check.busy_ns[31:0] + shift &&
              busy_ahead >= Behind - 64 && busy_ahead < Near));
      assert (stage != '0 || live || !u_check.busy_valid ||
              (busy_ahead < Behind + 64 && busy_ahead >= -(64'sd1 <<< 40) - 64));
      assert (stage == '0 || !live || (before_valid && u_mux.u_gate.busy_q ==
              before_ns[31:0] + shift && before_ahead >= Behind - 64 && before_ahead < Near));
      assert (stage == '0 || live || !before_valid ||
              (before_ahead < Behind + 64 && before_ahead >= -(64'sd1 <<< 40) - 64));
      assert (stage == '0 || u_check.busy_valid);
      assert (stage == '0 || u_check.busy_ns == from_ns + u_check.wire_ns(update_bytes));
      assert (stage == '0 || longint'(base_ns - now_ns) >= -longint'(Booked) - 64 &&
              longint'(base_ns - now_ns) < Near);

      // the update pipeline
      assert (!stage[0] || (u_mux.u_gate.update_base_q == base_ns[31:0] &&
              u_mux.u_gate.update_shift_q == shift && !u_mux.u_gate.update_estimate_q));
      assert (stage == '0 || 19'(u_mux.u_gate.update_wire_q) == 19'(u_check.wire_ns(update_bytes)));
      assert (!(stage[1] || stage[2] || stage[3]) ||
              u_mux.u_gate.update_steady_q == base_ns[31:0] + shift);
      assert (!stage[2] || ((u_mux.u_gate.update_live_q && !u_mux.u_gate.update_behind_q) ==
              picked_busy));
      assert (!stage[3] || u_mux.u_gate.update_from_q == from_ns[31:0] + shift);
    end
  end

  // one reset at the start, since both sides clear their busy time alike
  logic start_q = 1'b1;

  always_ff @(posedge clk) start_q <= 1'b0;

  // The builder holds a launch until it is taken. Only the count, its valid bit,
  // the stale mark and the S egress time, which its launch queue fills in while
  // the launch waits, may change.
  logic        launch_waiting_q;
  bdc_launch_t launch_q;
  logic        launch_held;

  always_ff @(posedge clk) begin
    launch_waiting_q <= rst_n && launch_valid && !launch_ready;
    launch_q <= launch;
  end

  assign launch_held = launch_valid && launch.base == launch_q.base &&
      launch.bytes == launch_q.bytes && launch.tag == launch_q.tag &&
      launch.gen == launch_q.gen && launch.copies == launch_q.copies &&
      launch.timed == launch_q.timed && launch.slot == launch_q.slot &&
      launch.cycle == launch_q.cycle && launch.launch_ns == launch_q.launch_ns &&
      launch.time_dgs == launch_q.time_dgs && launch.epoch == launch_q.epoch;

  // A launch offered without a count carries NoCount, and one with a count
  // keeps it until it is taken, so a word at the MAC with NoCount belongs to
  // a launch started without a count, such as one dropped as late.
  localparam logic [COUNT_W-1:0] NoCount = '1;
  logic launch_counted_q;
  logic words_counted;

  always_ff @(posedge clk) begin
    launch_counted_q <= rst_n && launch_valid && !launch_ready && launch.count_valid;
  end

  assign words_counted = !(mac_valid && mac_tx.launch_count == NoCount);

  if (Words) begin : g_words
    always_comb begin
      assume (launch.count_valid == (launch.launch_count != NoCount));
      assume (!(rst_n && launch_waiting_q && launch_counted_q) ||
              (launch.count_valid && launch.launch_count == launch_q.launch_count));
    end

`ifdef FORMAL
    always_ff @(posedge clk) begin
      if (rst_n) begin
        words_check : assert (words_counted);
      end
    end
`else
    assert property (@(posedge clk) disable iff (!rst_n) words_counted)
    else $error("bdc_tx_gate_formal: word of a launch without a count at the MAC");
`endif
  end

  // the time advances a few ns a tick and does not step
  logic [NS_W-1:0] now_q;

  always_ff @(posedge clk) now_q <= now_ns;

  always_comb begin
    assume (rst_n == !start_q);
    assume (start_q || now_ns - now_q < NS_W'(8));
    // the port is never booked far ahead, and a launch offered lies near the time
    assume (!(launch_valid || gate_commit_valid) || !u_check.busy_valid ||
            longint'(u_check.busy_ns - now_ns) < longint'(Booked));
    assume (!launch_valid || (longint'(launch.launch_ns - now_ns) >= -longint'(Booked) &&
                              longint'(launch.launch_ns - now_ns) < longint'(Booked)));
    assume (!(rst_n && launch_waiting_q) || launch_held);
    assume (launch.bytes <= LEN_W'(MAX_FRAME_BYTES));
    // none is dropped as built before a step
    assume (!launch.stale);
    assume (gate_req_bytes <= LEN_W'(MAX_FRAME_BYTES));
    assume (gate_commit_bytes <= LEN_W'(MAX_FRAME_BYTES));
  end

endmodule
