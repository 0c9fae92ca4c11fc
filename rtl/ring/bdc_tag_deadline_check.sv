module bdc_tag_deadline_check #(
    parameter int unsigned TAGS = 1024,
    parameter type word_t = bdc_pkg::bdc_tag_word_t,
    parameter type mark_t = bdc_pkg::bdc_tag_mark_t,
    parameter type entry_t = bdc_pkg::bdc_tag_entry_t,
    parameter type event_t = bdc_pkg::bdc_event_t,
    localparam int unsigned TagWidth = $clog2(TAGS)
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              ready,
    input  logic                                              broken,
    input  logic                                              detect,
    // the present time and epoch, and the last step, from the scheduler
    input  logic                  [        bdc_pkg::NS_W-1:0] now_ns,
    input  logic                  [     bdc_pkg::EPOCH_W-1:0] epoch,
    input  logic                  [                     31:0] timeout_normal,
    input  logic                  [                     31:0] timeout_broken,
    input  logic                                              step_keep,
    input  logic                  [     bdc_pkg::EPOCH_W-1:0] step_epoch,
    input  logic                  [     bdc_pkg::CYCLE_W-1:0] step_cycle,
    // queue heads
    input  logic                                              head_valid    [bdc_pkg::TAG_QUEUES],
    input  entry_t                                            head_entry    [bdc_pkg::TAG_QUEUES],
    input  logic                                              head_due      [bdc_pkg::TAG_QUEUES],
    output logic                                              head_pop      [bdc_pkg::TAG_QUEUES],
    // tags owned by the return processor and by a change
    input  logic                                              owned_valid   [                  2],
    input  logic                  [       bdc_pkg::TAG_W-1:0] owned_tag     [                  2],
    input  logic                                              change_busy,
    input  logic                  [       bdc_pkg::TAG_W-1:0] change_tag,
    // read port, which a lookup takes first
    input  logic                                              lookup_fire,
    input  logic                                              arrivals_quiet,
    output logic                                              start,
    output logic                  [       bdc_pkg::TAG_W-1:0] start_tag,
    input  word_t                                             read_word,
    input  mark_t                                             marks         [    bdc_pkg::COPIES],
    output logic                                              busy,
    output logic                  [       bdc_pkg::TAG_W-1:0] busy_tag,
    // write request, served after an update
    input  logic                                              extension_room,
    input  logic                  [bdc_pkg::TAG_SERIAL_W-1:0] serial,
    output logic                                              write_wanted,
    input  logic                                              write,
    output word_t                                             write_word,
    output logic                  [       bdc_pkg::GEN_W-1:0] entry_gen,
    output logic                                              covered,
    output logic                                              retire,
    output logic                                              extend_full,
    // the deadline written is read in the present epoch and has passed
    output logic                                              passed,
    // a launch deadline taken again in the present epoch, into its own queue
    output logic                                              refresh,
    output logic                  [ bdc_pkg::TAG_QUEUE_W-1:0] refresh_queue,
    input  logic                                              refresh_room,
    output logic                  [                     31:0] launch_ns,
    output bdc_pkg::bdc_tag_rec_t                             retire_rec,
    // any write of a record, which makes a checked head worth reading again
    input  logic                                              record_write,
    input  logic                  [             TagWidth-1:0] record_index,
    // a normal-mode deadline passed with a copy missing, pulse
    output logic                                              missing_valid,
    output event_t                                            missing
);

  import bdc_pkg::*;

  logic                     found;
  logic   [TAG_QUEUE_W-1:0] pick;
  logic   [TAG_QUEUE_W-1:0] turn_q;
  logic                     checked_q    [TAG_QUEUES];
  logic                     capture_q;
  logic   [TAG_QUEUE_W-1:0] queue_q;
  entry_t                   entry_q;
  word_t                    word_q;
  mark_t                    marks_q      [    COPIES];
  logic                     ready_q;
  logic                     stale;
  logic                     due;
  logic                     extend;
  logic                     missing_copy;
  logic                     done;
  logic   [     COPIES-1:0] arrived;
  logic                     whole;
  logic   [     COPIES-1:0] absent;

  function automatic logic holds(input logic valid, input logic [TAG_W-1:0] owner,
                                 input logic [TAG_W-1:0] tag);
    return valid && owner == tag;
  endfunction

  // the heads are served in turn, each while unchecked or due
  always_comb begin
    found = 1'b0;
    pick  = '0;
    for (int i = 0; i < TAG_QUEUES; i++) begin
      logic [TAG_QUEUE_W-1:0] q;
      logic                   head_held;
      q = turn_q + TAG_QUEUE_W'(i);
      head_held = holds(owned_valid[0], owned_tag[0], head_entry[q].tag) ||
          holds(owned_valid[1], owned_tag[1], head_entry[q].tag) ||
          holds(change_busy, change_tag, head_entry[q].tag);
      if (!found && head_valid[q] && (head_due[q] || !checked_q[q]) && !head_held) begin
        found = 1'b1;
        pick  = q;
      end
    end
  end

  assign start = ready && !lookup_fire && !busy && found && arrivals_quiet;
  assign start_tag = head_entry[pick].tag;

  // every copy still awaited has arrived, or one arrived whole
  always_comb begin
    whole = 1'b0;
    for (int c = 0; c < COPIES; c++) begin
      arrived[c] = marks_q[c].valid && marks_q[c].gen == word_q.gen &&
          (word_q.rec.kind != KIND_CYCLIC ||
           marks_q[c].cycle == word_q.rec.cycle[WIRE_CYCLE_W-1:0]) &&
          word_q.rec.expected[c] && !word_q.rec.returned[c] &&
          (!word_q.rec.forwarded ||
           (!marks_q[c].more && marks_q[c].first == word_q.next_first &&
            ((word_q.last_sent && word_q.pieces_taken + 1'b1 == word_q.pieces_sent) ||
             (word_q.pieces_sent == '0 && marks_q[c].first == '0))));
      if (arrived[c] && marks_q[c].whole) whole = 1'b1;
    end
    absent  = word_q.rec.expected & ~word_q.rec.returned & ~arrived;
    covered = absent == '0 || whole;
  end

  // A cyclic frame built before the last step for the step cycle or an
  // earlier one takes its launch deadline again once, from its launch time
  // in the present epoch. A kept frame launches in the new time, and a frame
  // of the step cycle can wait behind one in its launch queue until it is
  // dropped there. After a forward step the new deadline has passed already,
  // so the frame is handled late, never early.
  logic launch_queue;
  logic stepped;
  logic step_behind;
  logic present;
  logic compared;
  logic hold;

  assign launch_queue = queue_q == TAG_QUEUE_W'(TAG_QUEUE_NORMAL) ||
      queue_q == TAG_QUEUE_W'(TAG_QUEUE_BROKEN);
  assign stepped = word_q.rec.kind == KIND_CYCLIC && word_q.rec.epoch != epoch && launch_queue &&
      built_for_step(
      step_keep, step_epoch, step_cycle, word_q.rec.epoch, word_q.rec.cycle
  );
  assign refresh_queue = queue_q;


  // The launch time of a refresh, or of an extension in the present epoch,
  // is read in the present epoch and compared with the present time in full
  // width. After a forward step of 2^31 ns or more the 32-bit distance in
  // the queue would read such a deadline as ahead, so a passed one is queued
  // at the present time instead. The compare runs in two stages on word_q
  // and holds the write of a due head until it has settled in this epoch.
  logic [       32:0] elapsed_low_q;
  logic [       31:0] now_high_q;
  logic [       31:0] elapsed_high_q;
  logic               past_normal_q;
  logic               past_broken_q;
  logic [EPOCH_W-1:0] compare_epoch_q[2];
  logic [        1:0] compare_age_q;
  logic               passed_normal;
  logic               passed_broken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elapsed_low_q <= '0;
      now_high_q <= '0;
      elapsed_high_q <= '0;
      past_normal_q <= 1'b0;
      past_broken_q <= 1'b0;
      compare_epoch_q <= '{default: '0};
      compare_age_q <= '0;
    end else begin
      elapsed_low_q <= {1'b0, now_ns[31:0]} - {1'b0, word_q.rec.launch_ns[31:0]};
      now_high_q <= now_ns[63:32];
      compare_epoch_q[0] <= epoch;

      elapsed_high_q <= now_high_q - word_q.rec.launch_ns[63:32] - 32'(elapsed_low_q[32]);
      past_normal_q <= elapsed_low_q[31:0] >= timeout_normal;
      past_broken_q <= elapsed_low_q[31:0] >= timeout_broken;
      compare_epoch_q[1] <= compare_epoch_q[0];

      if (capture_q) compare_age_q <= '0;
      else if (compare_age_q != 2'd2) compare_age_q <= compare_age_q + 1'b1;
    end
  end

  // The step record reaches the check a cycle after the epoch does, so a
  // cyclic frame of another epoch waits two cycles after the epoch changes
  // before it is judged.
  assign step_behind = word_q.rec.kind == KIND_CYCLIC && word_q.rec.epoch != epoch &&
      launch_queue && (compare_epoch_q[0] != epoch || compare_epoch_q[1] != epoch);

  assign passed_normal = !elapsed_high_q[31] && (elapsed_high_q != '0 || past_normal_q);
  assign passed_broken = !elapsed_high_q[31] && (elapsed_high_q != '0 || past_broken_q);
  assign present = stepped || word_q.rec.epoch == epoch;
  assign compared = compare_age_q == 2'd2 && compare_epoch_q[1] == epoch;

  always_comb begin
    stale = !word_q.live || word_q.gen != entry_q.gen || word_q.serial != entry_q.serial;
    due = head_due[queue_q];
    hold = ready_q && (step_behind || (launch_queue && present && !compared)) && !stale && due &&
        !covered;
    refresh = stepped && !covered && refresh_room;
    missing_copy = queue_q == TAG_QUEUE_W'(TAG_QUEUE_NORMAL) && !word_q.extended && !covered &&
        !refresh;
    extend = missing_copy && (broken || detect);
    extend_full = extend && !extension_room;
    write_wanted = ready_q && !hold && !stale && due;
    retire = write_wanted && !covered && !refresh && !(extend && !extend_full);
    passed = present && (refresh ? (word_q.rec.broken ? passed_broken : passed_normal) :
                                   passed_broken);
    write_word = word_q;
    if (covered) begin
      write_word.held = 1'b1;
    end else if (refresh) begin
      write_word.rec.epoch = epoch;
      write_word.serial = serial;
    end else if (extend && !extend_full) begin
      write_word.extended = 1'b1;
      write_word.serial   = serial;
    end else begin
      write_word.live = 1'b0;
    end
  end

  assign done = ready_q && !hold && (!write_wanted || write);

  assign busy_tag = entry_q.tag;
  assign entry_gen = entry_q.gen;
  assign launch_ns = word_q.rec.launch_ns[31:0];

  // a caught frame lost before it went out on the other port was not overtaken
  always_comb begin
    retire_rec = word_q.rec;
    retire_rec.forwarded = word_q.rec.forwarded && word_q.started;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      turn_q <= '0;
      capture_q <= 1'b0;
      queue_q <= '0;
      entry_q <= '0;
      word_q <= '0;
      marks_q <= '{default: '0};
      ready_q <= 1'b0;
      for (int q = 0; q < TAG_QUEUES; q++) checked_q[q] <= 1'b0;
    end else begin
      capture_q <= start;
      if (start) begin
        turn_q <= pick + 1'b1;
        busy <= 1'b1;
        queue_q <= pick;
        entry_q <= head_entry[pick];
        ready_q <= 1'b0;
      end
      if (capture_q) begin
        word_q  <= read_word;
        marks_q <= marks;
        ready_q <= 1'b1;
      end
      if (done) begin
        busy <= 1'b0;
        ready_q <= 1'b0;
      end

      // a head found current but not due is read again once due, or once
      // its record is written
      for (int q = 0; q < TAG_QUEUES; q++) begin
        if (head_pop[q] || !head_valid[q] ||
            (record_write && record_index == head_entry[q].tag[TagWidth-1:0])) begin
          checked_q[q] <= 1'b0;
        end else if (done && queue_q == TAG_QUEUE_W'(q) && !stale && !due) begin
          checked_q[q] <= 1'b1;
        end
      end
    end
  end

  for (genvar q = 0; q < TAG_QUEUES; q++) begin : g_pop
    assign head_pop[q] = done && queue_q == TAG_QUEUE_W'(q) && (stale || due);
  end

  // A missing return is a break event only on a ring that is not broken, so
  // a normal deadline that falls due in broken mode is extended silently.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      missing_valid <= 1'b0;
      missing <= '0;
    end else begin
      missing_valid <= write && missing_copy && !broken;
      missing <= '0;
      missing.kind <= EVENT_MISSING;
      missing.tag <= entry_q.tag;
      missing.copy <= !absent[0];
      missing.port <= absent[0];
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) start |-> arrivals_quiet)
  else $error("bdc_tag_deadline_check: deadline read with an arrival on its way");

  assert property (@(posedge clk) disable iff (!rst_n) write |-> write_wanted)
  else $error("bdc_tag_deadline_check: write granted without a request");

  // the time of the compare, in full width
  logic [NS_W-1:0] now_sampled_q[2];
  logic [NS_W-1:0] deadline_ns;

  always_ff @(posedge clk) now_sampled_q <= '{now_ns, now_sampled_q[0]};

  assign deadline_ns = word_q.rec.launch_ns + NS_W'(refresh && !word_q.rec.broken ?
      timeout_normal : timeout_broken);

  assert property (@(posedge clk) disable iff (!rst_n)
                   write && present && (refresh || extend && !extend_full) |->
                   passed == (deadline_ns <= now_sampled_q[1]))
  else $error("bdc_tag_deadline_check: tag %0d compared wrongly with the time", entry_q.tag);

  // A refresh follows only a step that keeps frames, a forward one or one
  // back by less than a fast cycle and 1,024 ns, so its new deadline lies
  // less than 2^31 ns ahead and the 32-bit queue orders it.
  assert property (@(posedge clk) disable iff (!rst_n)
                   write && present && (refresh || extend && !extend_full) && !passed |->
                   deadline_ns - now_sampled_q[1] < 64'h8000_0000)
  else $error("bdc_tag_deadline_check: tag %0d deadline 2^31 ns or more ahead", entry_q.tag);
`endif

endmodule
