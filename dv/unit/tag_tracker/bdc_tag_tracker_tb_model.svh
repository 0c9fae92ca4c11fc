// tracker model: tags, free list, deadline queue, arrival marks and cycles,
// kept from the handshakes seen at the ports

localparam int unsigned OutcomeComplete = 1;
localparam int unsigned OutcomeLost = 2;
localparam int unsigned OutcomeNotLaunched = 4;

typedef struct {
  bit               live;
  logic [GEN_W-1:0] gen;
  bdc_tag_rec_t     rec;
  bit               extended;
  int               serial;
  int               owned;
  int               allowed;
  longint           allowed_since;
  bit               lost_due;
  bit               started;
  int               pieces_sent;
  int               pieces_taken;
  int               next_first;
  bit               last_sent;
  bit               held;
} model_tag_t;

// arrival mark of one copy of a tag
typedef struct {
  bit                      valid;
  logic [GEN_W-1:0]        gen;
  logic [WIRE_CYCLE_W-1:0] cycle;
  bit                      whole;
  int                      first;
  bit                      more;
} model_mark_t;

typedef struct {
  int               tag;
  logic [GEN_W-1:0] gen;
} model_free_t;

// deadline FIFOs: launch in normal mode, launch in broken mode, extension,
// forwarding
localparam int unsigned QueueNormal = 0;
localparam int unsigned QueueBroken = 1;
localparam int unsigned QueueExtension = 2;
localparam int unsigned QueueForwarding = 3;
localparam int unsigned Queues = 4;

typedef struct {
  int     tag;
  int     serial;
  longint deadline;
} model_deadline_t;

model_tag_t model_tags[Tags];
model_mark_t model_marks[COPIES][Tags];
model_free_t model_free[$];
model_deadline_t model_deadlines[Queues][$];
int model_serial;
longint model_bank[2];
int model_cycle_count[longint];
bit model_seeded;
logic [31:0] model_head;
logic [31:0] model_closed_next;
longint model_head_ready_since;
int model_cyclic_live;
// cyclic frames refused a tag, waiting for their not-launched retirement
bdc_tag_alloc_req_t model_refused[$];
int retired_count[3];
int missing_count;
// tag granted at this edge; a lookup answered at the same edge read the
// record in the cycle of the grant's write and saw it free
int model_granted_now;
// frames forwarded in more than one piece
int pieces_taken_seen;
int pieces_lost_seen;
int pieces_completed_seen;
// lost after a hand-off, not started and started
int forwarded_lost_count[2];

function automatic void model_reset();
  model_free.delete();
  model_refused.delete();
  for (int q = 0; q < Queues; q++) model_deadlines[q].delete();
  model_cycle_count.delete();
  for (int t = 0; t < Tags; t++) begin
    model_tags[t] = '{default: '0};
    model_free.push_back('{tag: t, gen: '0});
    for (int c = 0; c < COPIES; c++) model_marks[c][t] = '{default: '0};
  end
  model_serial = 0;
  model_bank[0] = 0;
  model_bank[1] = 0;
  model_seeded = 1'b0;
  model_head = '0;
  model_closed_next = '0;
  model_head_ready_since = -1;
  model_cyclic_live = 0;
endfunction

function automatic int cycle_outstanding(logic [31:0] cycle);
  return model_cycle_count.exists(longint'(cycle)) ? model_cycle_count[longint'(cycle)] : 0;
endfunction

function automatic void model_push_deadline(int queue, int t, longint deadline);
  model_serial++;
  model_tags[t].serial = model_serial;
  model_deadlines[queue].push_back('{tag: t, serial: model_serial, deadline: deadline});
endfunction

function automatic void model_allow(int t, int outcome);
  if (model_tags[t].allowed == 0) model_tags[t].allowed_since = steady_now();
  model_tags[t].allowed |= outcome;
endfunction

// a retirement the design has certainly made, as opposed to a deadline that
// it may not have reached yet
function automatic bit model_settled(int t);
  return (model_tags[t].allowed & (OutcomeComplete | OutcomeNotLaunched)) != 0;
endfunction

function automatic bit model_current(model_deadline_t entry);
  return model_tags[entry.tag].live && model_tags[entry.tag].serial == entry.serial &&
      !model_settled(entry.tag) && (model_tags[entry.tag].allowed & OutcomeLost) == 0;
endfunction

// cycle bookkeeping follows the first cycle event after an idle, disabled ring
function automatic void model_seed(logic [31:0] cycle);
  if (!model_seeded) begin
    model_seeded = 1'b1;
    model_head = cycle;
    model_closed_next = cycle;
  end
endfunction

function automatic void model_alloc_request(bdc_tag_alloc_req_t request);
  if (request.kind == KIND_CYCLIC) model_seed(request.cycle);
endfunction

function automatic void model_alloc_response(bdc_tag_alloc_req_t request,
                                             bdc_tag_alloc_rsp_t response);
  int     free_needed;
  bit     ok;
  int     t;
  int     owned;
  longint timeout;
  free_needed = (request.kind == KIND_CYCLIC) ? Cfg.reserved_tags + 1 : 1;
  ok = model_free.size() >= free_needed;
  if (response.ok != ok) begin
    fail($sformatf(
         "allocation ok %0d with %0d tags free, expected %0d", response.ok, model_free.size(), ok));
    return;
  end
  if (!ok) begin
    if (request.kind == KIND_CYCLIC) begin
      model_refused.push_back(request);
      model_cycle_count[longint'(request.cycle)] = cycle_outstanding(request.cycle) + 1;
      model_bank[request.bank]++;
    end
    return;
  end
  if (response.tag != model_free[0].tag[TAG_W-1:0] || response.gen != model_free[0].gen) begin
    fail($sformatf(
         "allocated tag %0d gen %0d, expected tag %0d gen %0d",
         response.tag,
         response.gen,
         model_free[0].tag,
         model_free[0].gen
         ));
  end
  t = response.tag;
  model_granted_now = t;
  if (model_tags[t].live) fail($sformatf("tag %0d allocated while in flight", t));
  void'(model_free.pop_front());
  // a lookup of the tag's last use may still be on its way to its update
  owned = model_tags[t].owned;
  model_tags[t] = '{default: '0};
  model_tags[t].owned = owned;
  model_tags[t].live = 1'b1;
  model_tags[t].gen = response.gen;
  model_tags[t].rec.kind = request.kind;
  model_tags[t].rec.slot = request.slot;
  model_tags[t].rec.cycle = request.cycle;
  model_tags[t].rec.bank = request.bank;
  model_tags[t].rec.launch_ns = request.launch_ns;
  model_tags[t].rec.epoch = request.epoch;
  model_tags[t].rec.expected = request.expected;
  model_tags[t].rec.broken = request.broken;
  // marks left by earlier holders of the tag are cleared
  for (int c = 0; c < COPIES; c++) model_marks[c][t] = '{default: '0};
  // a non-cyclic frame takes its deadline when the gate releases it
  timeout = request.broken ? ctrl.timeout_broken_ns : ctrl.timeout_normal_ns;
  if (request.kind == KIND_CYCLIC) begin
    model_push_deadline(request.broken ? QueueBroken : QueueNormal, t,
                        steady_of(request.launch_ns, request.epoch) + timeout);
  end
  if (request.kind == KIND_CYCLIC) begin
    model_cycle_count[longint'(request.cycle)] = cycle_outstanding(request.cycle) + 1;
    model_bank[request.bank]++;
    model_cyclic_live++;
  end
endfunction

function automatic void model_release(bdc_tag_release_t frame, logic [63:0] at_ns);
  int t;
  longint timeout;
  t = frame.tag;
  // the testbench returns copies without waiting for the release, so a frame
  // can have completed, and the design then ignores the release
  if (!model_tags[t].live || model_tags[t].gen != frame.gen || model_settled(t)) return;
  if (model_tags[t].rec.kind == KIND_CYCLIC) fail($sformatf("release of cyclic tag %0d", t));
  timeout = broken ? ctrl.timeout_broken_ns : ctrl.timeout_normal_ns;
  model_tags[t].rec.launch_ns = at_ns;
  model_tags[t].rec.epoch = epoch;
  // the gate's copies replace the expected ones, which launch reports may have narrowed
  model_tags[t].rec.expected = frame.copies;
  model_tags[t].rec.broken = broken;
  model_push_deadline(broken ? QueueBroken : QueueNormal, t, steady_of(at_ns, epoch) + timeout);
endfunction

// a handed-off frame sent on the other port takes a new forwarding deadline
function automatic void model_start(bdc_tag_release_t frame, logic [63:0] at_ns);
  int t;
  t = frame.tag;
  if (!model_tags[t].live || model_tags[t].gen != frame.gen || model_settled(t) ||
      !model_tags[t].rec.forwarded) begin
    return;
  end
  if ((model_tags[t].allowed & OutcomeLost) != 0) begin
    fail($sformatf("tag %0d started after its hand-off deadline, which the test avoids", t));
  end
  // no piece starts after the last one
  if (model_tags[t].last_sent) return;
  model_tags[t].started = 1'b1;
  model_tags[t].pieces_sent++;
  model_tags[t].last_sent = !frame.more;
  model_push_deadline(QueueForwarding, t, steady_of(at_ns, epoch) + longint'(ctrl.timeout_broken_ns));
  model_tags[t].lost_due = 1'b0;
endfunction

// with detection off and the ring normal, a missing return is only reported
function automatic void model_missing(bdc_event_t event_record);
  int t;
  t = event_record.tag;
  missing_count++;
  if (event_record.kind != EVENT_MISSING || !model_tags[t].live) begin
    fail($sformatf("missing return of tag %0d reported, kind %0d", t, event_record.kind));
  end
endfunction

// a copy released by a receive buffer marks its tag and copy
function automatic void model_arrival(bdc_arrival_t value);
  int t;
  t = value.tag.tag;
  if (t >= Tags) return;
  model_marks[value.tag.copy][t] = '{
      valid: 1'b1,
      gen: value.tag.gen,
      cycle: value.cycle,
      whole: value.hop == HOP_W'(ctrl.node_count),
      first: int'(value.first),
      more: value.more
  };
endfunction

// every copy still awaited is marked for this holder, or one is marked whole
function automatic bit model_covered(int t);
  bit whole;
  bit absent;
  whole  = 1'b0;
  absent = 1'b0;
  for (int c = 0; c < COPIES; c++) begin
    model_mark_t mark;
    bit awaited;
    bit arrived;
    mark = model_marks[c][t];
    awaited = model_tags[t].rec.expected[c] && !model_tags[t].rec.returned[c];
    arrived = awaited && mark.valid && mark.gen == model_tags[t].gen &&
        (model_tags[t].rec.kind != KIND_CYCLIC ||
         mark.cycle == model_tags[t].rec.cycle[WIRE_CYCLE_W-1:0]);
    // a forwarded frame counts only its last piece with every earlier one taken
    if (model_tags[t].rec.forwarded) begin
      arrived = arrived && !mark.more && mark.first == model_tags[t].next_first &&
          ((model_tags[t].last_sent && model_tags[t].pieces_taken + 1 == model_tags[t].pieces_sent) ||
           (model_tags[t].pieces_sent == 0 && mark.first == 0));
    end
    if (arrived && mark.whole) whole = 1'b1;
    if (awaited && !arrived) absent = 1'b1;
  end
  return whole || !absent;
endfunction

// a passed deadline holds a frame whose copies are stored, and loses any other
function automatic void model_due(int t);
  if (model_covered(t)) model_tags[t].held = 1'b1;
  else model_allow(t, OutcomeLost);
endfunction

function automatic void model_report(bdc_launch_report_t report);
  int t;
  if (report.no_tag || report.launched) return;
  t = report.tag;
  if (!model_tags[t].live || model_tags[t].gen != report.gen || model_settled(t)) return;
  if (model_tags[t].owned > 0) fail($sformatf("report of tag %0d taken while it is looked up", t));
  model_tags[t].rec.expected[report.copy] = 1'b0;
  if (model_tags[t].rec.expected == '0) begin
    model_allow(t, OutcomeNotLaunched);
  end else if (model_tags[t].rec.returned == model_tags[t].rec.expected) begin
    model_allow(t, OutcomeComplete);
  end
endfunction

// a copy answered valid may meet a deadline that the model already passed
function automatic void model_lookup(bdc_tag_lookup_req_t request, bdc_tag_lookup_rsp_t response);
  int t;
  bit may_be_valid;
  bit may_be_invalid;
  bit before_grant;
  t = request.tag;
  before_grant = t == model_granted_now;
  may_be_valid = model_tags[t].live && model_tags[t].gen == request.gen && !model_settled(t) &&
      !before_grant;
  may_be_invalid = !model_tags[t].live || model_tags[t].gen != request.gen ||
      model_tags[t].allowed != 0 || before_grant;
  if (response.valid && !may_be_valid) begin
    fail($sformatf("lookup of tag %0d gen %0d answered valid", t, request.gen));
  end
  if (!response.valid && !may_be_invalid) begin
    fail($sformatf("lookup of tag %0d gen %0d answered not valid", t, request.gen));
  end
  if (response.valid && may_be_valid) begin
    if (response.rec !== model_tags[t].rec) begin
      fail($sformatf("lookup of tag %0d: record %p, expected %p", t, response.rec, model_tags[t].rec
           ));
    end
    if ((model_tags[t].allowed & OutcomeLost) != 0) begin
      model_tags[t].allowed  = 0;
      model_tags[t].lost_due = 1'b1;
    end
  end
  if (response.valid && may_be_valid && model_tags[t].rec.forwarded &&
      int'(response.first) != model_tags[t].next_first) begin
    fail($sformatf("lookup of tag %0d: next piece index %0d, expected %0d", t, response.first,
                   model_tags[t].next_first));
  end
  if (response.valid && !response.live) fail($sformatf("lookup of tag %0d valid but not live", t));
  if (before_grant) begin
    if (response.live) fail($sformatf("lookup of tag %0d in the cycle of its grant answered live", t));
  end else if (response.live != model_tags[t].live &&
               !(model_tags[t].live && model_tags[t].allowed != 0)) begin
    fail($sformatf("lookup of tag %0d: live %0d, expected %0d", t, response.live, model_tags[t].live
         ));
  end
  model_tags[t].owned++;
endfunction

function automatic void model_update(bdc_tag_update_t update);
  int t;
  t = update.tag;
  if (model_tags[t].owned == 0) fail($sformatf("update of tag %0d without a lookup", t));
  else model_tags[t].owned--;
  if (!model_tags[t].live || model_tags[t].gen != update.gen || model_settled(t)) begin
    // a lookup of another generation held the check of a passed deadline
    if (model_tags[t].live && !model_settled(t) && model_tags[t].lost_due &&
        model_tags[t].owned == 0) begin
      model_due(t);
    end
    return;
  end
  for (int c = 0; c < COPIES; c++) begin
    if (update.unarrive[c]) model_marks[c][t] = '{default: '0};
  end
  if (update.forwarded) begin
    model_tags[t].held = 1'b0;
    model_tags[t].rec.forwarded = 1'b1;
    model_push_deadline(QueueForwarding, t, steady_now() + longint'(ctrl.timeout_broken_ns));
    model_tags[t].lost_due = 1'b0;
  end
  // pieces of a forwarded frame are taken in order, and only the last one
  // after every earlier one, or a frame not yet started, completes it
  if (model_tags[t].rec.forwarded && update.piece) begin
    if (int'(update.first) == model_tags[t].next_first &&
        model_tags[t].pieces_taken < model_tags[t].pieces_sent) begin
      model_tags[t].pieces_taken++;
      model_tags[t].next_first += int'(update.datagrams);
      pieces_taken_seen++;
    end
    if (model_tags[t].lost_due && model_tags[t].owned == 0) model_due(t);
    return;
  end
  if (model_tags[t].rec.forwarded && !update.forwarded &&
      (update.returned != '0 || update.complete) &&
      !(int'(update.first) == model_tags[t].next_first &&
        ((model_tags[t].last_sent && model_tags[t].pieces_taken + 1 == model_tags[t].pieces_sent) ||
         (model_tags[t].pieces_sent == 0 && update.first == '0)))) begin
    // a held frame has no deadline left, so it is lost at once
    if (model_tags[t].held) model_allow(t, OutcomeLost);
    else if (model_tags[t].lost_due && model_tags[t].owned == 0) model_due(t);
    return;
  end
  model_tags[t].rec.returned |= update.returned & model_tags[t].rec.expected;
  if (update.complete || (update.returned != '0 &&
                          model_tags[t].rec.returned == model_tags[t].rec.expected)) begin
    model_tags[t].allowed = 0;
    model_allow(t, OutcomeComplete);
  end else if (update.unarrive != '0 && model_tags[t].held && !update.forwarded) begin
    // the copy that held the frame was dropped
    model_allow(t, OutcomeLost);
  end else if (model_tags[t].lost_due && model_tags[t].owned == 0) begin
    model_due(t);
  end
endfunction

function automatic void model_retire(bdc_tag_retire_t retire);
  int t;
  int outcome;
  if (retire.no_tag) begin
    bdc_tag_alloc_req_t request;
    if (model_refused.size() == 0) begin
      fail("not-launched retirement of a frame that was granted a tag or never asked");
      return;
    end
    request = model_refused.pop_front();
    if (retire.lost || retire.tag != '0 || retire.rec.expected != '0 ||
        retire.rec.kind != request.kind || retire.rec.slot != request.slot ||
        retire.rec.cycle != request.cycle || retire.rec.bank != request.bank) begin
      fail($sformatf("not-launched retirement %p, expected the refused request %p", retire, request));
    end
    retired_count[2]++;
    model_cycle_count[longint'(request.cycle)] = cycle_outstanding(request.cycle) - 1;
    model_bank[request.bank]--;
    return;
  end
  t = retire.tag;
  if (!model_tags[t].live || model_tags[t].gen != retire.gen) begin
    fail($sformatf("retirement of tag %0d gen %0d that is not in flight", t, retire.gen));
    return;
  end
  outcome = retire.lost ? OutcomeLost :
      (retire.rec.expected == '0 ? OutcomeNotLaunched : OutcomeComplete);
  if ((model_tags[t].allowed & outcome) == 0) begin
    fail($sformatf(
         "tag %0d retired with outcome %0d, allowed %0d", t, outcome, model_tags[t].allowed));
  end
  if (outcome == OutcomeLost) begin
    // a report may have cleared a copy after the design retired the tag
    if ((retire.rec.expected & ~model_tags[t].rec.expected) != '0 &&
        (model_tags[t].allowed & ~OutcomeLost) == 0) begin
      fail($sformatf(
           "tag %0d retired lost with expected %b, expected %b",
           t,
           retire.rec.expected,
           model_tags[t].rec.expected
           ));
    end
    // a lost frame counts as overtaken only once it went out on the other port
    if (retire.rec.returned !== model_tags[t].rec.returned ||
        retire.rec.forwarded !== (model_tags[t].rec.forwarded && model_tags[t].started) ||
        retire.rec.launch_ns !== model_tags[t].rec.launch_ns ||
        retire.rec.cycle !== model_tags[t].rec.cycle) begin
      fail($sformatf(
           "tag %0d retired lost with record %p, expected %p", t, retire.rec, model_tags[t].rec));
    end
  end else if (retire.rec !== model_tags[t].rec) begin
    fail($sformatf("tag %0d retired with record %p, expected %p", t, retire.rec, model_tags[t].rec
         ));
  end
  if (model_tags[t].pieces_sent > 1 && outcome == OutcomeLost) pieces_lost_seen++;
  if (model_tags[t].pieces_sent > 1 && outcome == OutcomeComplete) pieces_completed_seen++;
  if (outcome == OutcomeLost && model_tags[t].rec.forwarded) begin
    forwarded_lost_count[model_tags[t].started]++;
  end
  if (outcome == OutcomeComplete) retired_count[0]++;
  else if (outcome == OutcomeLost) retired_count[1]++;
  else retired_count[2]++;
  model_tags[t].live = 1'b0;
  model_tags[t].allowed = 0;
  model_free.push_back('{tag: t, gen: retire.gen + 1'b1});
  if (model_tags[t].rec.kind == KIND_CYCLIC) begin
    model_cycle_count[longint'(model_tags[t].rec.cycle)] =
        cycle_outstanding(model_tags[t].rec.cycle) - 1;
    model_bank[model_tags[t].rec.bank]--;
    model_cyclic_live--;
  end
endfunction

// a cyclic frame built before the last step for its step cycle or an
// earlier one
function automatic bit model_kept(int t);
  logic [31:0] difference;
  difference = model_tags[t].rec.cycle - step_cycle;
  return model_tags[t].rec.kind == KIND_CYCLIC && step_keep &&
      model_tags[t].rec.epoch == step_epoch && model_tags[t].rec.epoch != epoch &&
      (difference[31] || difference == '0);
endfunction

// Only the heads are looked at. A head whose tag has retired or has a later
// deadline is dropped, and a due one holds a frame whose copies are stored,
// moves it to the extension queue or retires it.
function automatic void model_deadline_step();
  for (int q = 0; q < Queues; q++) begin
    while (model_deadlines[q].size() > 0) begin
      model_deadline_t head;
      int t;
      head = model_deadlines[q][0];
      t = head.tag;
      if (!model_current(head)) begin
        void'(model_deadlines[q].pop_front());
        continue;
      end
      if (steady_now() < head.deadline) break;
      void'(model_deadlines[q].pop_front());
      if (model_tags[t].owned == 0 && model_covered(t)) begin
        model_tags[t].held = 1'b1;
      end else if ((q == QueueNormal || q == QueueBroken) && model_kept(t)) begin
        // launched in the time of the last step, so its deadline counts from there
        model_tags[t].rec.epoch = epoch;
        model_push_deadline(
            q, t,
            steady_of(model_tags[t].rec.launch_ns, epoch) +
            longint'(model_tags[t].rec.broken ? ctrl.timeout_broken_ns : ctrl.timeout_normal_ns));
      end else if (q == QueueNormal && broken && !model_tags[t].extended) begin
        model_tags[t].extended = 1'b1;
        model_push_deadline(
            QueueExtension, t,
            steady_of(model_tags[t].rec.launch_ns, model_tags[t].rec.epoch) +
            longint'(ctrl.timeout_broken_ns));
      end else if (model_tags[t].owned > 0) begin
        model_tags[t].lost_due = 1'b1;
      end else begin
        model_allow(t, OutcomeLost);
      end
    end
  end
endfunction

function automatic void model_closed(bdc_cycle_event_t event_value);
  model_seed(event_value.cycle);
  if (event_value.cycle != model_closed_next) begin
    fail($sformatf(
         "test closed cycle %0d out of order, expected %0d", event_value.cycle, model_closed_next));
  end
  model_closed_next = event_value.cycle + 1;
endfunction

function automatic void model_complete(logic [31:0] cycle);
  if (!model_seeded || cycle != model_head) begin
    fail($sformatf("cycle %0d completed, expected cycle %0d", cycle, model_head));
    return;
  end
  if (model_head == model_closed_next) fail($sformatf("cycle %0d completed before closed", cycle));
  if (cycle_outstanding(cycle) != 0) begin
    fail($sformatf(
         "cycle %0d completed with %0d frames outstanding", cycle, cycle_outstanding(cycle)));
  end
  model_cycle_count.delete(longint'(cycle));
  model_head = model_head + 1;
  model_head_ready_since = -1;
  cycles_completed++;
endfunction

// every retirement the model allows must come out within the bound
function automatic void model_overdue();
  for (int t = 0; t < Tags; t++) begin
    if (model_tags[t].live && model_tags[t].allowed != 0 &&
        steady_now() - model_tags[t].allowed_since > OverdueNs) begin
      fail($sformatf(
           "tag %0d not retired %0d ns after its outcome %0d was due",
           t,
           OverdueNs,
           model_tags[t].allowed
           ));
      model_tags[t].allowed_since = steady_now();
    end
  end
  if (model_seeded && model_head != model_closed_next && cycle_outstanding(model_head) == 0) begin
    if (model_head_ready_since < 0) model_head_ready_since = cycle_count;
    else if (cycle_count - model_head_ready_since > CompleteLagCycles) begin
      fail($sformatf(
           "cycle %0d not completed %0d cycles after its last retirement",
           model_head,
           CompleteLagCycles
           ));
      model_head_ready_since = cycle_count;
    end
  end
endfunction

function automatic void model_idle_check();
  if (!ctrl.enable && model_cyclic_live == 0 && model_seeded && model_head == model_closed_next) begin
    model_seeded = 1'b0;
  end
endfunction
