// The properties that the formal proofs of "Formal proofs" show at small
// sizes, checked here at full size in every top-level run.

bind bdc_tag_tracker bdc_tag_tracker_check #(
    .Tags(Cfg.tags)
) u_exactly_once (
    .clk            (clk),
    .rst_n          (rst_n),
    .ready          (ready),
    .alloc_valid    (alloc_valid),
    .alloc_ready    (alloc_ready),
    .alloc          (alloc),
    .alloc_rsp_valid(alloc_rsp_valid),
    .alloc_rsp      (alloc_rsp),
    .retire_valid   (retire_valid),
    .retire_ready   (retire_ready),
    .retire         (retire),
    .tags_free      (tags_free),
    .tags_live      (tags_live)
);

bind bdc_tx_mux bdc_tx_gate_check u_guard_band (
    .clk              (clk),
    .rst_n            (rst_n),
    .now_ns           (now_ns),
    .epoch            (epoch),
    .guard_ns         (guard_ns),
    .launch_accept    (launch_valid && launch_ready),
    .launch_ns        (launch.launch_ns),
    .launch_bytes     (launch.bytes),
    .commit_accept    (gate_commit_valid && gate_commit_ready),
    .commit_bytes     (gate_commit_bytes),
    .next_launch_valid(next_launch_valid),
    .next_launch_ns   (next_launch_ns),
    .gate_req_valid   (gate_req_valid),
    .gate_req_bytes   (gate_req_bytes),
    .gate_rsp_valid   (gate_rsp_valid),
    .gate_rsp_open    (gate_rsp_open)
);

bind bdc_tag_tracker bdc_tag_turn_check #(
    .Changers(Changers)
) u_turn (
    .clk        (clk),
    .rst_n      (rst_n),
    .report_turn(report_turn_q)
);
