// The model counts in int and longint from narrower fields, which widens on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module bdc_tag_tracker_tb;

  import bdc_pkg::*;

  `include "bdc_common_tb_random.svh"

  localparam bdc_cfg_t Cfg = BDC_CFG_DEFAULT;
  localparam int unsigned Tags = Cfg.tags;
  localparam int unsigned Sources = 1 + COPIES;
  localparam int unsigned CountWidth = $clog2(Tags + 1);
  localparam longint Watchdog = 4_000_000;
  localparam longint OverdueNs = 20_000;
  localparam longint CompleteLagCycles = 16;
  localparam int unsigned ClearCycles = 1100;
  localparam int unsigned BuilderSource = 0;
  // the launch reports, the gate's release and the start of a forwarded frame
  localparam int unsigned Changers = Sources + 2;
  // every frame retires well within the 32 cycles that the tracker counts
  localparam longint CyclePeriodNs = 600;

  // clock, reset and system time

  logic          clk;
  logic          rst_n;
  longint        cycle_count;
  logic   [63:0] now_ns;
  int            seed;
  int            errors;
  logic   [31:0] state;
  int            cycles_completed;
  string         phase;

  bdc_tb_core_clock u_clock (
      .clk        (clk),
      .cycle_count(cycle_count),
      .now_ns     (now_ns)
  );

  // Steps of the time move now_ns and the epoch together. The testbench
  // schedules in steady time, which no step moves, and keeps the sum of the
  // steps that each epoch's times carry.
  logic   [ 7:0] epoch;
  // the scheduler's record of the last step
  logic          step_keep;
  logic   [ 7:0] step_epoch;
  logic   [31:0] step_cycle;
  longint        step_total;
  longint        epoch_steps  [int];

  function automatic longint steady_now();
    return longint'(now_ns) - step_total;
  endfunction

  function automatic longint steady_of(logic [63:0] at_ns, logic [7:0] at_epoch);
    return longint'(at_ns) - (epoch_steps.exists(int'(at_epoch)) ? epoch_steps[int'(at_epoch)] : 0);
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return (limit == 0) ? 0 : tb_random(state) % limit;
  endfunction

  function automatic bit chance(int unsigned percent);
    return random_below(100) < percent;
  endfunction

  function automatic void fail(string message);
    errors++;
    $display("FAIL %0t cycle %0d [%s]: %s", $time, cycle_count, phase, message);
  endfunction

  // design

  bdc_ring_ctrl_t                       ctrl;
  logic                                 broken;
  logic                                 ready;
  logic                                 alloc_valid;
  logic                                 alloc_ready;
  bdc_tag_alloc_req_t                   alloc;
  logic                                 alloc_rsp_valid;
  bdc_tag_alloc_rsp_t                   alloc_rsp;
  logic                                 report_valid         [Sources];
  logic                                 report_ready         [Sources];
  bdc_launch_report_t                   report               [Sources];
  logic                                 lookup_valid;
  logic                                 lookup_ready;
  bdc_tag_lookup_req_t                  lookup;
  logic                                 lookup_rsp_valid;
  bdc_tag_lookup_rsp_t                  lookup_rsp;
  logic                                 update_valid;
  logic                                 update_ready;
  bdc_tag_update_t                      update;
  logic                                 retire_valid;
  logic                                 retire_ready;
  bdc_tag_retire_t                      retire;
  logic                                 cycle_closed_valid;
  bdc_cycle_event_t                     cycle_closed;
  logic                                 cycle_complete_valid;
  logic                [   CYCLE_W-1:0] cycle_complete;
  logic                [CountWidth-1:0] tags_free;
  logic                [CountWidth-1:0] tags_live;
  logic                [CountWidth-1:0] bank_outstanding     [      2];
  logic                                 idle;
  logic                                 deadlines_full;
  logic                                 detect;
  logic                                 arrival_valid        [ COPIES];
  bdc_arrival_t                         arrival              [ COPIES];
  logic                                 start_valid;
  logic                                 start_ready;
  bdc_tag_release_t                       start;
  logic                                 release_valid;
  logic                                 release_ready;
  bdc_tag_release_t                       release_frame;
  logic                                 missing_valid;
  bdc_event_t                           missing;

  bdc_tag_tracker #(
      .Cfg(Cfg)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl                (ctrl),
      .now_ns              (now_ns),
      .epoch               (epoch),
      .step_keep           (step_keep),
      .step_epoch          (step_epoch),
      .step_cycle          (step_cycle),
      .broken              (broken),
      .detect              (detect),
      .ready               (ready),
      .alloc_valid         (alloc_valid),
      .alloc_ready         (alloc_ready),
      .alloc               (alloc),
      .alloc_rsp_valid     (alloc_rsp_valid),
      .alloc_rsp           (alloc_rsp),
      .report_valid        (report_valid),
      .report_ready        (report_ready),
      .report              (report),
      .lookup_valid        (lookup_valid),
      .lookup_ready        (lookup_ready),
      .lookup              (lookup),
      .lookup_rsp_valid    (lookup_rsp_valid),
      .lookup_rsp          (lookup_rsp),
      .update_valid        (update_valid),
      .update_ready        (update_ready),
      .update              (update),
      .retire_valid        (retire_valid),
      .retire_ready        (retire_ready),
      .retire              (retire),
      .arrival_valid       (arrival_valid),
      .arrival             (arrival),
      .start_valid         (start_valid),
      .start_ready         (start_ready),
      .start               (start),
      .release_valid       (release_valid),
      .release_ready       (release_ready),
      .release_frame       (release_frame),
      .missing_valid       (missing_valid),
      .missing             (missing),
      .cycle_closed_valid  (cycle_closed_valid),
      .cycle_closed        (cycle_closed),
      .cycle_complete_valid(cycle_complete_valid),
      .cycle_complete      (cycle_complete),
      .tags_free           (tags_free),
      .tags_live           (tags_live),
      .bank_outstanding    (bank_outstanding),
      .idle                (idle),
      .deadlines_full      (deadlines_full)
  );

  // the piece rules of the formal proof, on the tracker's stages
  bdc_tag_pieces_check u_pieces (
      .clk           (clk),
      .rst_n         (rst_n),
      .write_enable  (u_dut.write_enable),
      .write_word    (u_dut.write_word),
      .update_write  (u_dut.update_write),
      .update        (update),
      .update_old    (u_dut.u_lookup.owned_q[0].word),
      .update_new    (u_dut.update_word),
      .update_retire (u_dut.update_retire),
      .update_lost   (u_dut.update_late || u_dut.update_forward_full),
      .start_write   (u_dut.report_write && u_dut.u_change.kind_q == CHANGE_START),
      .start_more    (u_dut.u_change.more_q),
      .start_old     (u_dut.u_change.word_q),
      .start_new     (u_dut.report_new),
      .deadline_write(u_dut.deadline_write),
      .deadline_old  (u_dut.u_deadline.word_q),
      .deadline_new  (u_dut.deadline_new),
      .deadline_marks(u_dut.u_deadline.marks_q)
  );

  // the turn of the changers, as the formal proof states it
  logic offered[Changers];

  for (genvar i = 0; i < Changers; i++) begin : g_offered
    assign offered[i] = u_dut.source_valid[i];
  end

  bdc_tag_service_check u_service (
      .clk        (clk),
      .rst_n      (rst_n),
      .report_turn(u_dut.report_turn_q),
      .offered    (offered),
      .take       (u_dut.report_take),
      .pick       (u_dut.report_pick)
  );

  `include "bdc_tag_tracker_tb_model.svh"

  // scenario settings, changed by the phases

  bit          traffic;
  int unsigned frames_max;
  int unsigned acyclic_percent;
  int unsigned dual_percent;
  int unsigned fail_percent;
  int unsigned return_percent;
  int unsigned complete_percent;
  int unsigned forward_percent;
  int unsigned forward_return_percent;
  int unsigned pieces_max;
  int unsigned piece_lose_percent;
  int unsigned start_percent;
  bit          release_broken_flip;
  int unsigned late_percent;
  int unsigned stale_percent;
  int unsigned retire_percent;
  int unsigned source_percent;
  int unsigned lookup_percent;
  int unsigned hold_max;
  int unsigned return_delay_ns;
  int unsigned forward_delay_ns;
  int unsigned report_delay_min;
  int unsigned report_delay_max;
  int unsigned lead_ns;
  bit          hold_closing;
  bit          returns_paused;
  bit          close_request;
  bit          same_tag_lookups;
  bit          changers_paused;

  task automatic default_scenario();
    traffic = 1'b0;
    frames_max = 6;
    acyclic_percent = 10;
    dual_percent = 0;
    fail_percent = 10;
    return_percent = 85;
    complete_percent = 60;
    forward_percent = 0;
    forward_return_percent = 100;
    pieces_max = 1;
    piece_lose_percent = 0;
    start_percent = 0;
    release_broken_flip = 1'b0;
    late_percent = 5;
    stale_percent = 5;
    retire_percent = 80;
    source_percent = 70;
    lookup_percent = 70;
    hold_max = 8;
    return_delay_ns = 1500;
    forward_delay_ns = 200;
    report_delay_min = 0;
    report_delay_max = 40;
    lead_ns = 400;
    hold_closing = 1'b0;
    returns_paused = 1'b0;
    close_request = 1'b0;
    same_tag_lookups = 1'b0;
    changers_paused = 1'b0;
  endtask

  // stimulus queues

  typedef struct {
    bdc_tag_alloc_req_t request;
    int                 fate[COPIES];
    longint             delay[COPIES];
    bit                 complete[COPIES];
  } alloc_item_t;

  // copy fates
  localparam int unsigned FateSilent = 0;
  localparam int unsigned FateReturn = 1;
  localparam int unsigned FateBuildLate = 2;
  localparam int unsigned FateAborted = 3;
  localparam int unsigned FateTxLate = 4;

  typedef struct {
    bdc_launch_report_t report;
    longint             at;
  } report_item_t;

  typedef struct {
    int               tag;
    logic [GEN_W-1:0] gen;
    logic             copy;
    bit               complete;
    bit               stale;
    longint           at;
    bit               forwarded;
    int               first;
    int               datagrams;
    bit               more;
    // dropped by the return processor, so its mark is cleared
    bit               drop;
  } return_item_t;

  // pieces of a handed-off frame, each started in turn on the other port
  typedef struct {
    bdc_tag_release_t start;
    longint           at;
  } piece_start_t;

  piece_start_t piece_start_queue[$];
  bit           start_from_pieces;

  typedef struct {
    return_item_t    item;
    bit              answered;
    bit              valid;
    longint          hold_until;
    bdc_tag_update_t update;
  } lookup_item_t;

  alloc_item_t         alloc_script     [      $];
  alloc_item_t         alloc_current;
  report_item_t        report_queue     [Sources] [$];
  return_item_t        return_queue     [      $];
  lookup_item_t        lookup_flight    [      $];
  logic         [31:0] launch_cycle;
  int                  frames_left;
  bit                  alloc_waiting;
  bit                  lookup_expected;
  int                  lookup_index;
  longint              cycle_started_ns;

  function automatic alloc_item_t random_alloc(bdc_frame_kind_e kind);
    alloc_item_t item;
    item.request = '0;
    item.request.kind = kind;
    item.request.slot = random_below(64);
    item.request.cycle = launch_cycle;
    item.request.bank = random_below(2);
    item.request.launch_ns = now_ns + lead_ns + random_below(200);
    item.request.epoch = random_below(256);
    item.request.broken = broken;
    if (kind != KIND_CYCLIC && release_broken_flip) item.request.broken = !broken;
    if (chance(dual_percent)) item.request.expected = 2'b11;
    else item.request.expected = chance(50) ? 2'b10 : 2'b01;
    for (int c = 0; c < COPIES; c++) begin
      item.fate[c] = FateSilent;
      if (chance(fail_percent)) item.fate[c] = chance(50) ? FateBuildLate : FateAborted;
      else if (chance(return_percent)) item.fate[c] = FateReturn;
      item.complete[c] = chance(complete_percent);
      item.delay[c] = lead_ns + random_below(return_delay_ns);
      if (chance(late_percent)) begin
        item.delay[c] = (broken ? ctrl.timeout_broken_ns : ctrl.timeout_normal_ns) +
            lead_ns + random_below(2000);
      end
    end
    return item;
  endfunction

  // reports and returns follow from the fate of each copy
  function automatic void launch_frame(alloc_item_t item, bdc_tag_alloc_rsp_t response);
    for (int c = 0; c < COPIES; c++) begin
      report_item_t entry;
      if (!item.request.expected[c]) continue;
      entry.report = '0;
      entry.report.tag = response.tag;
      entry.report.gen = response.gen;
      entry.report.copy = c;
      entry.report.slot = item.request.slot;
      entry.report.cycle = item.request.cycle;
      entry.at = cycle_count + report_delay_min + random_below(report_delay_max + 1);
      if (!response.ok) begin
        entry.report.tag = '0;
        entry.report.gen = '0;
        entry.report.no_tag = 1'b1;
        report_queue[BuilderSource].push_back(entry);
        continue;
      end
      case (item.fate[c])
        FateBuildLate: begin
          entry.report.late = 1'b1;
          report_queue[BuilderSource].push_back(entry);
        end
        FateAborted: begin
          entry.report.aborted = 1'b1;
          report_queue[1+c].push_back(entry);
        end
        FateTxLate: begin
          entry.report.late = 1'b1;
          report_queue[1+c].push_back(entry);
        end
        default: begin
          entry.report.launched  = 1'b1;
          entry.report.sfd_count = random_below(1000);
          report_queue[1+c].push_back(entry);
        end
      endcase
      if (item.fate[c] == FateReturn) begin
        return_item_t back;
        back.tag = response.tag;
        back.gen = response.gen;
        back.copy = c;
        back.complete = item.complete[c];
        back.stale = 1'b0;
        back.drop = 1'b0;
        back.at = steady_now() + item.delay[c];
        return_queue.push_back(back);
      end
    end
  endfunction

  // A handed-off frame starts as one to pieces_max pieces of 1 to 40
  // datagrams, one start after another, and each piece comes back unless
  // it is lost. A lost piece leaves the frame to its forwarding deadline.
  function automatic void plan_pieces(return_item_t caught);
    int pieces;
    int first;
    longint at;
    pieces = 1 + random_below(pieces_max);
    first = 0;
    at = steady_now() + 50 + random_below(forward_delay_ns / 4 + 1);
    for (int k = 0; k < pieces; k++) begin
      piece_start_t go;
      return_item_t back;
      int datagrams;
      datagrams = 1 + random_below(pieces > 1 ? 40 : 1);
      go.start = '0;
      go.start.tag = caught.tag;
      go.start.gen = caught.gen;
      go.start.copies = caught.copy ? 2'b10 : 2'b01;
      go.start.first = PIECE_W'(first);
      go.start.more = k + 1 < pieces;
      go.at = at;
      piece_start_queue.push_back(go);
      back = caught;
      back.forwarded = 1'b1;
      back.first = first;
      back.datagrams = datagrams;
      back.more = k + 1 < pieces;
      back.complete = chance(80);
      back.at = at + longint'(forward_delay_ns) + random_below(return_delay_ns);
      if (!(pieces > 1 && chance(piece_lose_percent))) return_queue.push_back(back);
      first += datagrams;
      at += 300 + random_below(600);
    end
  endfunction

  function automatic bit tag_looked_up(int t);
    foreach (lookup_flight[i]) if (lookup_flight[i].item.tag == t) return 1'b1;
    return 1'b0;
  endfunction

  // monitor and drivers, one block so that the model sees every handshake of
  // an edge before the drivers move

  logic [CountWidth-1:0] bank_expected[2];

  // non-cyclic frames granted and waiting for their release at the gate
  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [GEN_W-1:0]  gen;
    logic [COPIES-1:0] copies;
    longint            at;
  } release_item_t;

  release_item_t release_queue[$];
  release_item_t start_queue[$];

  // takes of other changers while a report or a start is offered; a release
  // is left out, because the tracker offers it only while its deadline fits
  int            passed_over [Sources + 1];
  int            passed_over_peak;
  logic          broken_q;

  always @(posedge clk) broken_q <= broken;

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_valid <= 1'b0;
      release_valid <= 1'b0;
      release_queue.delete();
      start_valid <= 1'b0;
      start_queue.delete();
      piece_start_queue.delete();
      for (int s = 0; s < Sources; s++) report_valid[s] <= 1'b0;
      lookup_valid <= 1'b0;
      update_valid <= 1'b0;
      retire_ready <= 1'b0;
      cycle_closed_valid <= 1'b0;
      passed_over = '{default: 0};
      alloc_waiting   = 1'b0;
      lookup_expected = 1'b0;
      if (alloc_ready || lookup_ready || update_ready || retire_valid || report_ready[0] ||
          report_ready[1] || report_ready[2] || ready) begin
        fail("a port is ready or valid in reset");
      end
    end else begin
      // ports stay shut until the clear has ended
      if (!ready && (alloc_ready || lookup_ready || update_ready || report_ready[0] ||
                     report_ready[1] || report_ready[2])) begin
        fail("a port is ready before the clear has ended");
      end

      // handshakes of this edge

      model_granted_now = -1;
      if (alloc_valid && alloc_ready) begin
        model_alloc_request(alloc);
        alloc_waiting = 1'b1;
      end

      if (alloc_rsp_valid) begin
        if (!alloc_waiting) fail("allocation response without a request");
        model_alloc_response(alloc_current.request, alloc_rsp);
        launch_frame(alloc_current, alloc_rsp);
        if (alloc_rsp.ok && alloc_current.request.kind != KIND_CYCLIC) begin
          release_queue.push_back('{tag: alloc_rsp.tag, gen: alloc_rsp.gen,
                                    copies: alloc_current.request.expected,
                                    at: cycle_count + random_below(4)});
        end
        alloc_waiting = 1'b0;
        if (alloc_current.request.kind == KIND_CYCLIC) frames_left--;
      end

      for (int s = 0; s < Sources; s++) begin
        if (report_valid[s] && report_ready[s]) begin
          model_report(report[s]);
          void'(report_queue[s].pop_front());
        end
      end

      if (release_valid && release_ready) begin
        model_release(release_frame, now_ns);
        void'(release_queue.pop_front());
      end
      if (start_valid && start_ready) begin
        model_start(start, now_ns);
        if (start_from_pieces) void'(piece_start_queue.pop_front());
        else void'(start_queue.pop_front());
      end
      if (missing_valid && !detect && !broken) model_missing(missing);
      // the check wrote one cycle before the pulse, under the mode of then
      if (missing_valid && broken && broken_q)
        fail($sformatf("missing return of tag %0d reported while the ring is broken", missing.tag));
      for (int p = 0; p < COPIES; p++) begin
        if (arrival_valid[p] && ready) model_arrival(arrival[p]);
      end

      // changers in turn
      begin
        int takes;
        bit offered[Sources+1];
        bit taken[Sources+1];
        takes = int'(release_valid && release_ready) + int'(start_valid && start_ready);
        for (int s = 0; s < Sources; s++) begin
          takes += int'(report_valid[s] && report_ready[s]);
          offered[s] = report_valid[s];
          taken[s] = report_valid[s] && report_ready[s];
        end
        offered[Sources] = start_valid;
        taken[Sources] = start_valid && start_ready;
        for (int s = 0; s <= Sources; s++) begin
          if (!offered[s] || taken[s]) begin
            passed_over[s] = 0;
          end else begin
            passed_over[s] += takes;
            if (passed_over[s] > passed_over_peak) passed_over_peak = passed_over[s];
            if (passed_over[s] >= Changers) begin
              fail($sformatf("changer %0d passed over by %0d takes", s, passed_over[s]));
              passed_over[s] = 0;
            end
          end
        end
      end

      if (lookup_expected) begin
        if (!lookup_rsp_valid) fail("lookup answered late");
      end else if (lookup_rsp_valid) begin
        fail("lookup response without a lookup");
      end
      if (lookup_expected && lookup_rsp_valid) begin
        lookup_item_t entry;
        bdc_tag_lookup_req_t asked;
        entry = lookup_flight[lookup_index];
        asked.tag = entry.item.tag;
        asked.gen = entry.item.gen;
        model_lookup(asked, lookup_rsp);
        entry.answered = 1'b1;
        entry.valid = lookup_rsp.valid;
        entry.hold_until = cycle_count + random_below(hold_max + 1);
        entry.update = '0;
        entry.update.tag = entry.item.tag;
        entry.update.gen = entry.item.gen;
        if (lookup_rsp.valid && !entry.item.stale) begin
          bdc_tag_rec_t rec;
          rec = model_tags[entry.item.tag].rec;
          if (!entry.item.complete && entry.item.copy == 1'b0 && !rec.expected[1] &&
              !rec.forwarded && chance(
                  forward_percent
              )) begin
            return_item_t again;
            entry.update.forwarded = 1'b1;
            again = entry.item;
            again.complete = chance(80);
            again.at = steady_now() + forward_delay_ns + random_below(return_delay_ns);
            // in pieces, the pieces are planned when the hand-off is taken
            if (pieces_max <= 1 && chance(forward_return_percent)) return_queue.push_back(again);
            if (pieces_max <= 1 && chance(start_percent)) begin
              start_queue.push_back('{tag: entry.item.tag, gen: entry.item.gen, copies: 2'b10,
                                      at: cycle_count + hold_max + 20 + random_below(200)});
            end
          end else if (entry.item.forwarded && entry.item.more) begin
            entry.update.piece = 1'b1;
            entry.update.first = PIECE_W'(entry.item.first);
            entry.update.datagrams = PIECE_W'(entry.item.datagrams);
          end else if (entry.item.drop) begin
            entry.update.unarrive[entry.item.copy] = 1'b1;
          end else if (rec.expected[entry.item.copy] && !rec.returned[entry.item.copy]) begin
            entry.update.first = PIECE_W'(entry.item.first);
            entry.update.returned[entry.item.copy] = 1'b1;
            entry.update.complete = entry.item.complete;
          end
        end
        lookup_flight[lookup_index] = entry;
      end
      lookup_expected = 1'b0;

      if (lookup_valid && lookup_ready) begin
        lookup_expected = 1'b1;
        lookup_index = lookup_flight.size() - 1;
      end

      if (update_valid && update_ready) begin
        if (lookup_flight.size() == 0 || !lookup_flight[0].answered ||
            lookup_flight[0].update.tag != update.tag) begin
          fail("update out of lookup order in the test");
        end
        model_update(update);
        if (pieces_max > 1 && update.forwarded && model_tags[update.tag].live &&
            model_tags[update.tag].gen == update.gen && model_tags[update.tag].rec.forwarded) begin
          plan_pieces(lookup_flight[0].item);
        end
        void'(lookup_flight.pop_front());
        if (lookup_expected) lookup_index--;
      end

      if (retire_valid && retire_ready) model_retire(retire);
      if (cycle_closed_valid) model_closed(cycle_closed);
      if (cycle_complete_valid) model_complete(cycle_complete);

      // outputs registered from the last edge's handshakes
      for (int b = 0; b < 2; b++) begin
        if (bank_outstanding[b] != bank_expected[b]) begin
          fail($sformatf(
               "bank %0d outstanding %0d, expected %0d", b, bank_outstanding[b], bank_expected[b]));
        end
        bank_expected[b] = model_bank[b];
      end

      model_deadline_step();
      if (cycle_count % 32 == 0) model_overdue();
      model_idle_check();

      // drivers

      // builder: one allocation at a time, the closed event after the last
      cycle_closed_valid <= 1'b0;
      if (!alloc_valid || alloc_ready) begin
        alloc_valid <= 1'b0;
        if (!alloc_waiting && !(alloc_valid && alloc_ready)) begin
          if (alloc_script.size() > 0) begin
            alloc_current = alloc_script.pop_front();
            alloc_valid <= 1'b1;
            alloc <= alloc_current.request;
          end else if (traffic && frames_left > 0 && chance(30)) begin
            alloc_current = random_alloc(
                chance(acyclic_percent) ? (chance(50) ? KIND_ACYCLIC : KIND_DC) : KIND_CYCLIC);
            alloc_valid <= 1'b1;
            alloc <= alloc_current.request;
          end else if ((traffic && frames_left == 0 && !hold_closing && chance(
                  20
              ) && steady_now() - cycle_started_ns >= CyclePeriodNs) || close_request) begin
            cycle_started_ns = steady_now();
            close_request = 1'b0;
            cycle_closed_valid <= 1'b1;
            cycle_closed.cycle <= launch_cycle;
            cycle_closed.slow_boundary <= 1'b0;
            cycle_closed.bank <= 1'b0;
            launch_cycle = launch_cycle + 1;
            frames_left  = random_below(frames_max + 1);
          end
        end
      end

      // the gate releases non-cyclic frames in grant order
      if (!release_valid || release_ready) begin
        release_valid <= 1'b0;
        if (!changers_paused && release_queue.size() > 0 && release_queue[0].at <= cycle_count &&
            chance(source_percent)) begin
          release_valid <= 1'b1;
          release_frame <= '{
              tag: release_queue[0].tag,
              gen: release_queue[0].gen,
              copies: release_queue[0].copies,
              default: '0
          };
        end
      end

      // the gate starts handed-off frames, whole or in pieces, on the other port
      if (!start_valid || start_ready) begin
        start_valid <= 1'b0;
        if (!changers_paused && start_queue.size() > 0 && start_queue[0].at <= cycle_count &&
            chance(source_percent)) begin
          start_valid <= 1'b1;
          start <= '{
              tag: start_queue[0].tag,
              gen: start_queue[0].gen,
              copies: start_queue[0].copies,
              default: '0
          };
          start_from_pieces = 1'b0;
        end else if (!changers_paused && piece_start_queue.size() > 0 &&
                     piece_start_queue[0].at <= steady_now() && chance(source_percent)) begin
          start_valid <= 1'b1;
          start <= piece_start_queue[0].start;
          start_from_pieces = 1'b1;
        end
      end

      // launch reports, each source in its own order
      for (int s = 0; s < Sources; s++) begin
        if (!report_valid[s] || report_ready[s]) begin
          report_valid[s] <= 1'b0;
          if (!changers_paused && report_queue[s].size() > 0 &&
              report_queue[s][0].at <= cycle_count && chance(
                  source_percent
              )) begin
            report_valid[s] <= 1'b1;
            report[s] <= report_queue[s][0].report;
          end
        end
      end

      // return processor: up to two lookups before their updates
      if (!lookup_valid || lookup_ready) begin
        lookup_valid <= 1'b0;
        if (lookup_flight.size() < 2 && !(lookup_valid && lookup_ready) && chance(
                lookup_percent
            )) begin
          int pick;
          pick = -1;
          if (!returns_paused) begin
            foreach (return_queue[i]) begin
              if (return_queue[i].at <= steady_now() && (same_tag_lookups || !tag_looked_up(
                      return_queue[i].tag
                  ))) begin
                pick = i;
                break;
              end
            end
          end
          if (pick >= 0) begin
            lookup_item_t entry;
            entry = '{default: '0};
            entry.item = return_queue[pick];
            return_queue.delete(pick);
            lookup_flight.push_back(entry);
            lookup_valid <= 1'b1;
            lookup.tag   <= entry.item.tag;
            lookup.gen   <= entry.item.gen;
          end else if (traffic && chance(stale_percent)) begin
            lookup_item_t entry;
            entry = '{default: '0};
            entry.item.tag = random_below(Tags);
            entry.item.gen = random_below(16);
            entry.item.copy = random_below(2);
            entry.item.stale = 1'b1;
            if (!tag_looked_up(entry.item.tag)) begin
              lookup_flight.push_back(entry);
              lookup_valid <= 1'b1;
              lookup.tag   <= entry.item.tag;
              lookup.gen   <= entry.item.gen;
            end
          end
        end
      end

      if (!update_valid || update_ready) begin
        update_valid <= 1'b0;
        if (lookup_flight.size() > 0 && lookup_flight[0].answered &&
            lookup_flight[0].hold_until <= cycle_count) begin
          update_valid <= 1'b1;
          update <= lookup_flight[0].update;
        end
      end

      retire_ready <= chance(retire_percent);
    end
  end

  // Arrival reports at the highest rate a receive buffer gives: two in a row,
  // then one per 15 cycles. Each names a generation eight away from its
  // tag's present one, so its mark never covers a frame, and they run through
  // the clear after every reset. The directed phases send their own reports
  // with the stress off.
  typedef struct {
    int           port;
    bdc_arrival_t value;
  } arrival_item_t;

  bit            arrival_stress;
  arrival_item_t arrival_script[$];
  int            arrival_wait  [COPIES];
  int            arrival_burst [COPIES];
  int            arrivals_sent;

  always @(posedge clk) begin
    for (int p = 0; p < COPIES; p++) begin
      arrival_valid[p] <= 1'b0;
      // the receive buffers leave reset with the tracker, so nothing comes
      // in the first cycle after it
      if (!rst_n) begin
        arrival_wait[p] = 1 + p;
      end else if (arrival_script.size() > 0 && arrival_script[0].port == p) begin
        arrival_valid[p] <= 1'b1;
        arrival[p] <= arrival_script[0].value;
        void'(arrival_script.pop_front());
      end else if (arrival_stress) begin
        if (arrival_wait[p] > 0) begin
          arrival_wait[p]--;
        end else begin
          int t;
          t = random_below(Tags);
          arrival_valid[p] <= 1'b1;
          arrival[p] <= '{
              tag: '{ring: 1'b0, copy: 1'(random_below(2)), gen: model_tags[t].gen + GEN_W'(8),
                     tag: TAG_W'(t)},
              cycle: WIRE_CYCLE_W'(random_below(1 << WIRE_CYCLE_W)),
              hop: HOP_W'(random_below(4)),
              default: '0
          };
          arrivals_sent++;
          if (arrival_burst[p] == 0) begin
            arrival_burst[p] = 1;
          end else begin
            arrival_burst[p] = 0;
            arrival_wait[p]  = 14;
          end
        end
      end
    end
  end

  `include "bdc_tag_tracker_tb_phases.svh"

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    state = tb_seed(seed, 0);
    errors = 0;
    u_clock.start(64'd1_000_000 + random_below(1000));
    cycles_completed = 0;
    retired_count = '{0, 0, 0};
    pieces_taken_seen = 0;
    pieces_lost_seen = 0;
    pieces_completed_seen = 0;
    forwarded_lost_count = '{0, 0};
    default_scenario();
    ctrl = '0;
    ctrl.timeout_normal_ns = 3000;
    ctrl.timeout_broken_ns = 6000;
    broken = 1'b0;
    detect = 1'b0;
    epoch = '0;
    step_keep = 1'b0;
    step_epoch = '0;
    step_cycle = '0;
    step_total = 0;
    arrival_valid = '{default: 1'b0};
    arrival = '{default: '0};
    arrival_stress = 1'b1;
    arrival_wait = '{0, 7};
    arrival_burst = '{0, 0};
    arrivals_sent = 0;
    start_valid = 1'b0;
    start = '0;
    release_valid = 1'b0;
    release_frame = '0;
    release_queue.delete();
    model_reset();
    bank_expected = '{0, 0};
    launch_cycle = 32'hFFFF_FFF0 + random_below(8);
    frames_left = 0;
    alloc_valid = 1'b0;
    lookup_valid = 1'b0;
    update_valid = 1'b0;
    retire_ready = 1'b0;
    cycle_closed_valid = 1'b0;
    for (int s = 0; s < Sources; s++) report_valid[s] = 1'b0;
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    run_phases();
    $display("retired %0d complete, %0d lost, %0d not launched, %0d cycles completed",
             retired_count[0], retired_count[1], retired_count[2], cycles_completed);
    $display("%0d arrival reports", arrivals_sent);
    $display("pieces: %0d taken before the last, %0d frames lost and %0d completed from pieces",
             pieces_taken_seen, pieces_lost_seen, pieces_completed_seen);
    if (arrivals_sent == 0) fail("no arrival report sent");
    if (errors == 0) $display("PASS bdc_tag_tracker_tb seed %0d", seed);
    else $display("FAIL bdc_tag_tracker_tb seed %0d: %0d errors", seed, errors);
    $finish;
  end

  initial begin
    wait (cycle_count == Watchdog);
    $display("FAIL bdc_tag_tracker_tb: watchdog at %0d cycles in phase %s", Watchdog, phase);
    $finish;
  end

endmodule
