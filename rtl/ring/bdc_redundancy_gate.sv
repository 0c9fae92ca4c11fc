module bdc_redundancy_gate #(
    parameter type state_t = bdc_pkg::bdc_red_state_t,
    parameter type acyclic_req_t = bdc_pkg::bdc_acyclic_req_t,
    parameter type catch_t = bdc_pkg::bdc_catch_t,
    parameter type start_t = bdc_pkg::bdc_acyclic_start_t,
    parameter type word_t = bdc_pkg::bdc_word_t,
    parameter type alloc_req_t = bdc_pkg::bdc_tag_alloc_req_t,
    parameter type alloc_rsp_t = bdc_pkg::bdc_tag_alloc_rsp_t,
    parameter type release_t = bdc_pkg::bdc_tag_release_t
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // ring enable, time and cycle lengths
    input  logic                                enable,
    input  logic         [                31:0] now_low_ns,
    input  logic         [bdc_pkg::EPOCH_W-1:0] epoch,
    input  logic         [                31:0] fast_cycle_ns,
    input  logic         [                15:0] slow_multiple,
    // mode and open ports; the position is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  state_t                              red_state,
    /* verilator lint_on UNUSEDSIGNAL */
    // caught copies from the return processor, valid with their first word
    input  logic                                catch_valid,
    output logic                                catch_ready,
    // the caught frame is being forwarded, not drained
    output logic                                catch_sent,
    input  word_t                               catch_word,
    // only the port, length, tag and time datagram mark are needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  catch_t                              catch_info,
    /* verilator lint_on UNUSEDSIGNAL */
    // DC engine frames
    input  logic                                dc_frame_valid,
    output logic                                dc_frame_ready,
    input  acyclic_req_t                        dc_frame,
    // DMA frames; valid may fall while ready is low
    input  logic                                dma_frame_valid,
    output logic                                dma_frame_ready,
    input  logic         [                 2:0] dma_frame_slot,
    input  logic         [  bdc_pkg::LEN_W-1:0] dma_frame_bytes,
    output logic         [  bdc_pkg::TAG_W-1:0] dma_release_tag,
    output logic         [  bdc_pkg::GEN_W-1:0] dma_release_gen,
    // reserved tag for the next DMA frame
    output logic                                tag_alloc_valid,
    input  logic                                tag_alloc_ready,
    output alloc_req_t                          tag_alloc,
    input  logic                                tag_alloc_rsp_valid,
    input  alloc_rsp_t                          tag_alloc_rsp,
    // deadlines in the tracker: release of DMA and DC engine frames, start of
    // forwarded ones
    output logic                                release_valid,
    input  logic                                release_ready,
    output release_t                            release_record,
    output logic                                forward_start_valid,
    input  logic                                forward_start_ready,
    output release_t                            forward_start,
    // gates of P and S
    output logic         [ bdc_pkg::COPIES-1:0] gate_req_valid,
    output logic         [  bdc_pkg::LEN_W-1:0] gate_req_bytes,
    input  logic         [ bdc_pkg::COPIES-1:0] gate_rsp_valid,
    input  logic         [ bdc_pkg::COPIES-1:0] gate_rsp_open,
    output logic         [ bdc_pkg::COPIES-1:0] gate_commit_valid,
    // an open answer promises the commit two cycles later, so ready is only checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [ bdc_pkg::COPIES-1:0] gate_commit_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [  bdc_pkg::LEN_W-1:0] gate_commit_bytes,
    output start_t                              gate_commit_start,
    // ports a DMA frame is not sent on, which report its copy there as not sent
    output logic         [ bdc_pkg::COPIES-1:0] gate_skip_valid,
    input  logic         [ bdc_pkg::COPIES-1:0] gate_skip_ready,
    // words of the forwarded frame, to the mux of the port it leaves by
    output logic         [ bdc_pkg::COPIES-1:0] forward_valid,
    input  logic         [ bdc_pkg::COPIES-1:0] forward_ready,
    output word_t                               forward_word
);

  import bdc_pkg::*;

  localparam int unsigned EventDepth = 4;
  localparam int unsigned EventCountWidth = $clog2(EventDepth + 1);
  localparam int unsigned GateLatency = 5;

  typedef enum logic [2:0] {
    GATE_IDLE,
    GATE_ASK,
    GATE_WAIT,
    GATE_TAKE,
    GATE_COMMIT
  } gate_state_e;

  typedef struct packed {
    logic  port;
    word_t word;
  } forward_entry_t;

  // A port left out of the mode just after a healing carries no acyclic
  // frame until the copies of broken mode have cleared the repaired segment.
  logic [COPIES-1:0] free_ports;

  assign free_ports = red_state.open & ~red_state.settling;

  // ports a DMA frame is sent on in each mode
  logic [COPIES-1:0] mode_ports;

  always_comb begin
    case (red_state.mode)
      MODE_BROKEN:   mode_ports = free_ports;
      MODE_REVERSED: mode_ports = free_ports & COPIES'(2);
      default:       mode_ports = free_ports & COPIES'(1);
    endcase
  end

  // reserved tag in hand

  logic             tag_held_q;
  logic             tag_asked_q;
  logic [TAG_W-1:0] tag_q;
  logic [GEN_W-1:0] gen_q;
  logic             dma_take;
  logic             dma_take_q;
  logic             tag_return;
  logic             dma_offered_q;
  logic [      2:0] dma_offered_slot_q;

  // The request follows the DMA's offer of the cycle before. The offer falls
  // for a cycle after each take, so the cycle after a take asks for nothing.
  assign tag_alloc_valid = dma_offered_q && !dma_take_q && !tag_held_q && !tag_asked_q;

  always_comb begin
    tag_alloc = '0;
    tag_alloc.kind = KIND_ACYCLIC;
    tag_alloc.slot = SLOT_W'(dma_offered_slot_q);
    tag_alloc.expected = '1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_offered_q <= 1'b0;
      dma_offered_slot_q <= '0;
      dma_take_q <= 1'b0;
    end else begin
      dma_offered_q <= dma_frame_valid;
      dma_offered_slot_q <= dma_frame_slot;
      dma_take_q <= dma_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_held_q <= 1'b0;
      tag_asked_q <= 1'b0;
      tag_q <= '0;
      gen_q <= '0;
    end else begin
      if (tag_alloc_valid && tag_alloc_ready) begin
        tag_asked_q <= 1'b1;
      end
      if (tag_alloc_rsp_valid) begin
        tag_asked_q <= 1'b0;
        tag_held_q <= tag_alloc_rsp.ok;
        tag_q <= tag_alloc_rsp.tag;
        gen_q <= tag_alloc_rsp.gen;
      end
      if (dma_take || tag_return) begin
        tag_held_q <= 1'b0;
      end
    end
  end

  assign dma_release_tag = tag_q;
  assign dma_release_gen = gen_q;

  // candidate: forwarded frames, then DC engine frames, then DMA frames

  logic                forward_active_q;
  logic                discard_q;
  logic                give_up;
  logic                forward_port_q;
  logic                other_port;
  logic                pick_forward;
  logic                pick_dc;
  logic                pick_dma;
  logic   [COPIES-1:0] pick_ports;
  start_t              pick_start;
  logic                events_room;

  assign other_port = !catch_info.port;
  assign pick_forward = catch_valid && !forward_active_q && !discard_q && !give_up &&
      free_ports[other_port];
  assign pick_dc = !pick_forward && dc_frame_valid && dc_frame.ports != '0 &&
      (dc_frame.ports & ~free_ports) == '0;
  assign pick_dma = !pick_forward && !pick_dc && dma_frame_valid && tag_held_q && mode_ports != '0;

  always_comb begin
    pick_start = '0;
    pick_ports = '0;
    if (pick_forward) begin
      pick_start.source = SOURCE_FORWARD;
      pick_start.bytes = catch_info.bytes;
      pick_start.tag = catch_info.tag.tag;
      pick_start.gen = catch_info.tag.gen;
      pick_start.time_dgs = catch_info.time_dgs;
      pick_start.first = catch_info.first;
      pick_start.more = catch_info.more;
      pick_ports = other_port ? COPIES'(2) : COPIES'(1);
    end else if (pick_dc) begin
      pick_start.source = SOURCE_DC;
      pick_start.bytes = dc_frame.bytes;
      pick_start.tag = dc_frame.tag;
      pick_start.gen = dc_frame.gen;
      pick_ports = dc_frame.ports;
    end else if (pick_dma) begin
      pick_start.source = SOURCE_DMA;
      pick_start.bytes = dma_frame_bytes;
      pick_start.tag = tag_q;
      pick_start.gen = gen_q;
      pick_start.slot = dma_frame_slot;
      pick_ports = mode_ports;
    end
  end

  // pick, ask, take from the source, then commit

  // Every output of the handshake comes from a flop. A mux that answers open
  // takes a commit two cycles later, and the source is taken in the cycle
  // between, so that a DMA frame withdrawn at its timeout is never committed.
  // The candidate is registered before it is asked for, and whether its
  // source still offers it is compared a cycle ahead.
  gate_state_e              state_q;
  start_t                   asked_q;
  logic        [COPIES-1:0] asked_ports_q;
  logic        [       2:0] wait_q;
  logic                     answered;
  logic                     answers_open;
  logic                     same_offer;
  logic                     same_offer_q;
  logic                     ports_open_q;
  logic                     still_offered;
  logic                     taken;
  logic                     commit;

  logic        [COPIES-1:0] pick_skip_ports;
  logic                     pick_skip_room;
  logic        [COPIES-1:0] skip_ports;

  // A DMA tag is allocated for both copies, so the port it is not sent on
  // reports its copy as not sent. Only this arbiter fills a mux's skip slot,
  // so a slot free when the frame is picked is still free at the commit.
  assign pick_skip_ports = pick_dma ? ~pick_ports : '0;
  assign pick_skip_room = (gate_skip_ready & pick_skip_ports) == pick_skip_ports;
  assign skip_ports = asked_q.source == SOURCE_DMA ? ~asked_ports_q : '0;

  assign gate_req_valid = state_q == GATE_ASK ? asked_ports_q : '0;
  assign gate_req_bytes = asked_q.bytes;

  assign answered = (gate_rsp_valid & asked_ports_q) != '0;
  assign answers_open = (gate_rsp_valid & asked_ports_q) == asked_ports_q &&
      (gate_rsp_open & asked_ports_q) == asked_ports_q;

  always_comb begin
    case (asked_q.source)
      SOURCE_FORWARD: same_offer = catch_word.sof && !forward_active_q && !discard_q;
      SOURCE_DC: same_offer = dc_frame.tag == asked_q.tag && dc_frame.gen == asked_q.gen;
      default:
      same_offer = tag_held_q && dma_frame_slot == asked_q.slot && dma_frame_bytes == asked_q.bytes;
    endcase
    case (asked_q.source)
      SOURCE_FORWARD: still_offered = catch_valid && same_offer_q;
      SOURCE_DC: still_offered = dc_frame_valid && same_offer_q;
      default: still_offered = dma_frame_valid && same_offer_q;
    endcase
  end

  // the source is told ready only from flops, and is taken if it still offers
  assign dc_frame_ready = state_q == GATE_TAKE && asked_q.source == SOURCE_DC && same_offer_q &&
      ports_open_q;
  assign dma_frame_ready = state_q == GATE_TAKE && asked_q.source == SOURCE_DMA &&
      same_offer_q && ports_open_q;
  assign dma_take = dma_frame_valid && dma_frame_ready;
  assign taken = state_q == GATE_TAKE && still_offered && ports_open_q;

  assign commit = state_q == GATE_COMMIT;
  assign gate_commit_valid = commit ? asked_ports_q : '0;
  assign gate_skip_valid = commit ? skip_ports : '0;
  assign gate_commit_bytes = asked_q.bytes;
  assign gate_commit_start = asked_q;

  // A source that stops offering in the cycle before the take is not taken,
  // so the comparison needs its valid in both cycles.
  logic source_valid;

  always_comb begin
    case (asked_q.source)
      SOURCE_FORWARD: source_valid = catch_valid;
      SOURCE_DC: source_valid = dc_frame_valid;
      default: source_valid = dma_frame_valid;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= GATE_IDLE;
      asked_q <= '0;
      asked_ports_q <= '0;
      wait_q <= '0;
      same_offer_q <= 1'b0;
      ports_open_q <= 1'b0;
    end else begin
      same_offer_q <= same_offer && source_valid && state_q != GATE_IDLE;
      ports_open_q <= (asked_ports_q & ~free_ports) == '0 && state_q != GATE_IDLE;
      case (state_q)
        GATE_IDLE: begin
          if (pick_ports != '0 && events_room && pick_skip_room) begin
            state_q <= GATE_ASK;
            asked_q <= pick_start;
            asked_ports_q <= pick_ports;
          end
        end
        GATE_ASK: begin
          state_q <= GATE_WAIT;
          wait_q  <= '0;
        end
        GATE_WAIT: begin
          wait_q <= wait_q + 1'b1;
          if (answered || 32'(wait_q) >= GateLatency) begin
            state_q <= (answers_open && still_offered && ports_open_q) ? GATE_TAKE : GATE_IDLE;
          end
        end
        GATE_TAKE: begin
          state_q <= taken ? GATE_COMMIT : GATE_IDLE;
        end
        default: begin
          state_q <= GATE_IDLE;
        end
      endcase
    end
  end

  // caught frames that find no gap

  // The schedule repeats every slow cycle, so a caught frame that has found
  // no gap on the other port for a whole slow cycle never will. It is drained
  // unsent so that the frames behind it in the receive buffer can move, and
  // the tracker retires it lost at its hand-off deadline. A later caught frame
  // at least as long is drained at once, until a frame that long is sent or
  // the ring is enabled again. A wait that met a step saw part of two grids,
  // so its frame is drained without marking its length.
  logic           waited_out;
  logic           wait_stepped;
  logic [LEN_W:0] no_fit_q;
  logic           head_waits;

  assign head_waits = catch_valid && catch_word.sof && !forward_active_q && !discard_q;
  assign give_up = head_waits && state_q == GATE_IDLE &&
      (waited_out || {1'b0, catch_info.bytes} >= no_fit_q);

  bdc_fast_cycle_wait u_wait (
      .clk          (clk),
      .rst_n        (rst_n),
      .waiting      (head_waits),
      .now_low_ns   (now_low_ns),
      .epoch        (epoch),
      .fast_cycle_ns(fast_cycle_ns),
      .slow_multiple(slow_multiple),
      .waited_out   (waited_out),
      .stepped      (wait_stepped)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      no_fit_q <= '1;
    end else begin
      if (give_up && waited_out && !wait_stepped && {1'b0, catch_info.bytes} < no_fit_q) begin
        no_fit_q <= {1'b0, catch_info.bytes};
      end
      if (commit && asked_q.source == SOURCE_FORWARD && {1'b0, asked_q.bytes} >= no_fit_q) begin
        no_fit_q <= '1;
      end
      if (!enable) begin
        no_fit_q <= '1;
      end
    end
  end

  // forwarded words

  // The words pass a two-entry queue with their port, so that the mux's ready
  // does not reach the return side within the cycle.
  logic                 forward_word_taken;
  logic                 forward_in_ready;
  forward_entry_t       forward_in;
  logic                 forward_out_valid;
  forward_entry_t       forward_out;
  // the fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [1:0] forward_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign forward_in.port = forward_port_q;
  assign forward_in.word = catch_word;

  bdc_fifo #(
      .data_t(forward_entry_t),
      .DEPTH (2)
  ) u_forward (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (catch_valid && forward_active_q),
      .in_ready (forward_in_ready),
      .in_data  (forward_in),
      .out_valid(forward_out_valid),
      .out_ready(forward_out_valid && forward_ready[forward_out.port]),
      .out_data (forward_out),
      .count    (forward_count)
  );

  assign forward_word = forward_out.word;
  assign forward_valid[0] = forward_out_valid && !forward_out.port;
  assign forward_valid[1] = forward_out_valid && forward_out.port;
  assign catch_ready = forward_active_q ? forward_in_ready : discard_q;
  assign catch_sent = forward_active_q;
  assign forward_word_taken = catch_valid && catch_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_q <= 1'b0;
    end else if (give_up) begin
      discard_q <= 1'b1;
    end else if (forward_word_taken && catch_word.eof) begin
      discard_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_active_q <= 1'b0;
      forward_port_q   <= 1'b0;
    end else begin
      if (commit && asked_q.source == SOURCE_FORWARD) begin
        forward_active_q <= 1'b1;
        forward_port_q   <= asked_ports_q[1];
      end else if (forward_word_taken && catch_word.eof && !discard_q) begin
        forward_active_q <= 1'b0;
      end
    end
  end

  // deadline events for the tracker

  logic                           release_in_ready;
  logic                           start_in_ready;
  logic     [EventCountWidth-1:0] release_count;
  logic     [EventCountWidth-1:0] start_count;
  release_t                       event_in;

  assign events_room = 32'(release_count) < EventDepth - 1 && 32'(start_count) < EventDepth - 1;

  // A reserved tag whose DMA frame was withdrawn (gate-wait timeout) goes back
  // to the tracker as a release with no copy, which retires it not launched.
  // It is given back only while idle, so it never meets a commit, and a pick
  // made in the same cycle still leaves room for its own release.
  assign tag_return  = tag_held_q && !dma_frame_valid && state_q == GATE_IDLE && release_in_ready;

  always_comb begin
    event_in = '0;
    event_in.tag = asked_q.tag;
    event_in.gen = asked_q.gen;
    event_in.copies = asked_ports_q;
    event_in.first = asked_q.first;
    event_in.more = asked_q.more;
    if (tag_return) begin
      event_in.tag = tag_q;
      event_in.gen = gen_q;
      event_in.copies = '0;
    end
  end

  bdc_fifo #(
      .data_t(release_t),
      .DEPTH (EventDepth)
  ) u_release (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (commit && asked_q.source != SOURCE_FORWARD || tag_return),
      .in_ready (release_in_ready),
      .in_data  (event_in),
      .out_valid(release_valid),
      .out_ready(release_ready),
      .out_data (release_record),
      .count    (release_count)
  );

  bdc_fifo #(
      .data_t(release_t),
      .DEPTH (EventDepth)
  ) u_start (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (commit && asked_q.source == SOURCE_FORWARD),
      .in_ready (start_in_ready),
      .in_data  (event_in),
      .out_valid(forward_start_valid),
      .out_ready(forward_start_ready),
      .out_data (forward_start),
      .count    (start_count)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        catch_valid,
        dc_frame_valid,
        dma_frame_valid,
        tag_alloc_ready,
        tag_alloc_rsp_valid,
        release_ready,
        forward_start_ready,
        gate_rsp_valid,
        gate_commit_ready,
        gate_skip_ready,
        forward_ready
      }
  ))
  else $error("bdc_redundancy_gate: unknown control input");

  assert property (@(posedge clk) disable iff (!rst_n) gate_commit_valid != '0 |-> $past(
      (gate_rsp_valid & gate_commit_valid) == gate_commit_valid &&
          (gate_rsp_open & gate_commit_valid) == gate_commit_valid,
      2
  ))
  else $error("bdc_redundancy_gate: commit without an open answer two cycles before");

  assert property (@(posedge clk) disable iff (!rst_n)
                   gate_commit_valid != '0 |-> (gate_commit_ready & gate_commit_valid) ==
                   gate_commit_valid)
  else $error("bdc_redundancy_gate: commit refused by a port");

  assert property (@(posedge clk) disable iff (!rst_n)
                   commit |-> (commit && asked_q.source == SOURCE_FORWARD ? start_in_ready :
                               release_in_ready))
  else $error("bdc_redundancy_gate: deadline event queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) (gate_rsp_valid & asked_ports_q) != '0 |->
                   state_q == GATE_WAIT)
  else $error("bdc_redundancy_gate: answer without a request");

  assert property (@(posedge clk) disable iff (!rst_n) gate_req_valid != '0 |->
                   (gate_skip_ready & skip_ports) == skip_ports)
  else $error("bdc_redundancy_gate: request without a free skip slot");

  assert property (@(posedge clk) disable iff (!rst_n) state_q == GATE_TAKE |=>
                   state_q == GATE_COMMIT || state_q == GATE_IDLE)
  else $error("bdc_redundancy_gate: take not followed by its commit");

  assert property (@(posedge clk) disable iff (!rst_n) dma_take |=> commit)
  else $error("bdc_redundancy_gate: DMA frame taken without a commit");

  assert property (@(posedge clk) disable iff (!rst_n) dc_frame_valid && dc_frame_ready |=> commit)
  else $error("bdc_redundancy_gate: DC engine frame taken without a commit");

  assert property (@(posedge clk) disable iff (!rst_n)
                   gate_req_valid != '0 |=> state_q == GATE_WAIT)
  else $error("bdc_redundancy_gate: request not followed by its wait");

  assert property (@(posedge clk) disable iff (!rst_n)
                   gate_skip_valid != '0 |-> (gate_skip_ready & gate_skip_valid) == gate_skip_valid)
  else $error("bdc_redundancy_gate: skip report refused by a port");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      gate_commit_valid
  ) || asked_q.source == SOURCE_DMA)
  else $error("bdc_redundancy_gate: frame other than DMA sent on two ports");

  assert property (@(posedge clk) disable iff (!rst_n) tag_alloc_rsp_valid |-> tag_asked_q)
  else $error("bdc_redundancy_gate: tag answer without a request");

  assert property (@(posedge clk) disable iff (!rst_n) tag_return |-> !commit && !dma_take)
  else $error("bdc_redundancy_gate: reserved tag given back at a commit");

  assert property (@(posedge clk) disable iff (!rst_n) tag_return |=> !tag_held_q)
  else $error("bdc_redundancy_gate: reserved tag given back twice");

  assert property (@(posedge clk) disable iff (!rst_n)
                   commit && asked_q.source == SOURCE_FORWARD |-> catch_word.sof)
  else $error("bdc_redundancy_gate: forwarded frame committed past its first word");

  assert property (@(posedge clk) disable iff (!rst_n) forward_valid != '0 |-> $onehot(
      forward_valid
  ))
  else $error("bdc_redundancy_gate: forwarded words to both ports");

  assert property (@(posedge clk) disable iff (!rst_n) !(discard_q && forward_active_q))
  else $error("bdc_redundancy_gate: caught frame drained while it is forwarded");

  assert property (@(posedge clk) disable iff (!rst_n) give_up |-> !pick_forward)
  else $error("bdc_redundancy_gate: caught frame picked while it is given up");
`endif

endmodule
