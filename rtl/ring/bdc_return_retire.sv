module bdc_return_retire #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type retire_t = bdc_pkg::bdc_tag_retire_t,
    parameter type flags_t = bdc_pkg::bdc_return_flags_t,
    parameter type status_t = bdc_pkg::bdc_frame_status_t,
    parameter type table_read_t = bdc_pkg::bdc_table_read_t,
    parameter type table_rsp_t = bdc_pkg::bdc_table_rsp_t,
    parameter type chunk_t = bdc_pkg::bdc_return_chunk_t,
    parameter type error_t = bdc_pkg::bdc_error_t,
    parameter int unsigned WINDOW = 32
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               ring,
    input  logic        [bdc_pkg::CYCLE_W-1:0] fill_cycle,
    // retirements from the tracker
    input  logic                               retire_valid,
    output logic                               retire_ready,
    input  retire_t                            retire,
    // S launches overtaken at the last return to P, from the redundancy manager
    input  logic                               overtake_valid,
    input  logic        [                31:0] overtake_from,
    input  logic        [                31:0] overtake_span,
    // tags of copies dropped on a full buffer
    input  logic                               flag_valid,
    input  logic        [  bdc_pkg::TAG_W-1:0] flag_tag,
    input  logic        [  bdc_pkg::GEN_W-1:0] flag_gen,
    // tags of copies dropped for their length or structure
    input  logic                               reject_valid,
    input  logic        [  bdc_pkg::TAG_W-1:0] reject_tag,
    input  logic        [  bdc_pkg::GEN_W-1:0] reject_gen,
    // per-tag flags, read one cycle after the grant
    output logic                               store_read_valid,
    input  logic                               store_read_ready,
    output logic        [  bdc_pkg::TAG_W-1:0] store_read_tag,
    input  flags_t                             store_data,
    // table reads
    output logic                               table_read_valid,
    input  logic                               table_read_ready,
    output table_read_t                        table_read,
    input  logic                               table_data_valid,
    input  table_rsp_t                         table_data,
    // zero bytes for the image
    output logic                               chunk_valid,
    input  logic                               chunk_ready,
    output chunk_t                             chunk,
    // status words
    output logic                               status_valid,
    input  logic                               status_ready,
    output logic        [ bdc_pkg::SLOT_W-1:0] status_slot,
    output status_t                            status,
    // records, pulse
    output logic                               error_valid,
    output error_t                             error_record,
    // nothing of the fill cycle left to do
    output logic                               idle
);

  import bdc_pkg::*;

  // The job queue leaves its fill level open.
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned Slots = Cfg.slots;

  // every retirement waits in a register first, so no input reaches retire_ready
  logic    entry_valid;
  logic    entry_take;
  // the record names the frame, so the generation of a retirement is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  retire_t entry;
  /* verilator lint_on UNUSEDSIGNAL */

  logic ready_q;
  logic entry_overtaken;

  assign retire_ready = ready_q && !entry_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      entry_valid <= 1'b0;
      entry <= '0;
      entry_overtaken <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      if (entry_valid && entry_take) begin
        entry_valid <= 1'b0;
      end
      if (retire_valid && retire_ready) begin
        entry_valid <= 1'b1;
        entry <= retire;
        entry_overtaken <= overtake_valid && !retire.lost && retire.rec.expected == 2'b10 &&
            retire.rec.launch_ns[31:0] - overtake_from < overtake_span;
      end
    end
  end
  localparam int unsigned WindowWidth = $clog2(WINDOW);
  localparam int unsigned PendingDepth = WINDOW * Slots;
  localparam int unsigned PendingAddressWidth = $clog2(PendingDepth);
  localparam int unsigned Tags = Cfg.tags;

  typedef struct packed {
    logic not_launched;
    logic flagged;
    logic bank;
  } pending_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              bank;
    logic              zero;
    logic [TAG_W-1:0]  tag;
    status_t           status;
  } job_t;

  typedef enum logic [2:0] {
    JOB_IDLE,
    JOB_STATUS,
    JOB_SLOT,
    JOB_DESC,
    JOB_FILL
  } job_state_e;

  function automatic logic [PendingAddressWidth-1:0] pending_address(
      input logic [WindowWidth-1:0] cycle, input logic [SLOT_W-1:0] slot);
    return {cycle, slot};
  endfunction

  // tags flagged by a full buffer, until they retire

  logic     [               Tags-1:0] flagged_q;
  logic     [              GEN_W-1:0] flagged_gen_q   [Tags];
  // A full-buffer report is held a cycle before it looks up its tag, because the input
  // arrives late in the cycle. A retirement taken meanwhile matches the held report.
  logic                               flag_held_q;
  logic     [              TAG_W-1:0] flag_held_tag_q;
  logic     [              GEN_W-1:0] flag_held_gen_q;
  logic                               flag_newer;
  logic                               reject_newer;
  logic                               reject_after_flag;
  logic                               entry_flagged;

  // intake: the fill cycle now, later cycles into the pending table

  logic                               job_in_ready;
  logic                               job_push;
  job_t                               job_in;
  logic                               direct;
  logic                               later;
  logic                               needs_flags;
  logic                               flags_pending_q;
  logic     [              TAG_W-1:0] retire_tag_q;
  logic                               retire_lost_q;
  logic     [             COPIES-1:0] retire_expected_q;
  logic     [             SLOT_W-1:0] retire_slot_q;
  logic                               retire_bank_q;
  logic                               retire_flagged_q;
  logic                               retire_forwarded_q;
  logic                               pending_write;
  pending_t                           pending_wdata;
  logic     [PendingAddressWidth-1:0] pending_waddr;
  logic                               walk_active_q;
  logic     [              Slots-1:0] walk_row;
  logic     [             SLOT_W-1:0] walk_slot;
  logic     [            CYCLE_W-1:0] walked_cycle_q;
  logic                               walk_read;
  logic                               walk_read_q;
  logic     [             SLOT_W-1:0] walk_slot_q;
  pending_t                           pending_rdata;
  logic                               walk_clear;
  logic     [       PendingDepth-1:0] pending_valid_q;

  assign direct = entry.rec.cycle == fill_cycle;
  // a frame refused a tag carries tag zero, which must not take another frame's flag
  assign entry_flagged = !entry.no_tag && ((flagged_q[entry.tag] &&
      flagged_gen_q[entry.tag] == entry.gen) || (flag_held_q &&
      flag_held_tag_q == entry.tag && flag_held_gen_q == entry.gen));

  // A report that comes after its tag retired carries the old generation and
  // must not flag the next frame. Of two reports for one tag the later
  // generation, modulo the generation count, is kept.
  function automatic logic gen_not_older(input logic [GEN_W-1:0] gen,
                                         input logic [GEN_W-1:0] held);
    logic [GEN_W-1:0] ahead;
    ahead = gen - held;
    return !ahead[GEN_W-1];
  endfunction

  assign flag_newer = !flagged_q[flag_held_tag_q] ||
      gen_not_older(flag_held_gen_q, flagged_gen_q[flag_held_tag_q]);
  assign reject_newer = !flagged_q[reject_tag] ||
      gen_not_older(reject_gen, flagged_gen_q[reject_tag]);
  // a held report and a reject of one tag in one cycle keep the later generation
  assign reject_after_flag = !(flag_held_q && flag_newer && flag_held_tag_q == reject_tag) ||
      gen_not_older(reject_gen, flag_held_gen_q);
  assign later = !direct;
  assign needs_flags = direct && entry.rec.returned != '0;

  // A walk read holds off retirements for two cycles, so that its result
  // finds room in the job queue and the write port free.
  // the walk goes straight to the slots whose valid bit is set
  assign walk_row = pending_valid_q[{walked_cycle_q[WindowWidth-1:0], SLOT_W'(0)}+:Slots];

  always_comb begin
    walk_slot = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (walk_row[s]) walk_slot = SLOT_W'(s);
    end
  end

  assign walk_read = walk_active_q && walk_row != '0 && !walk_read_q &&
      job_in_ready && !flags_pending_q;
  assign walk_clear = walk_read_q;
  assign entry_take = !flags_pending_q && job_in_ready && !walk_read &&
      !walk_read_q && (!needs_flags || store_read_ready);
  assign store_read_valid = entry_valid && needs_flags && !flags_pending_q &&
      job_in_ready && !walk_read && !walk_read_q;
  assign store_read_tag = entry.tag;

  function automatic status_t retire_status(input logic lost, input logic [COPIES-1:0] expected,
                                            input flags_t flags, input logic use_flags,
                                            input logic flagged, input logic forwarded);
    status_t word;
    word = '0;
    if (use_flags) begin
      word.returned_p = flags.ports[0];
      word.returned_s = flags.ports[1];
      word.merged = flags.merged;
      word.length_error = flags.length_error;
      word.wkc_short = flags.wkc_short;
      word.hop = flags.hop;
    end
    word.lost = lost && expected != '0;
    word.not_launched = expected == '0;
    word.length_error = word.length_error || flagged;
    word.overtaken = forwarded;
    return word;
  endfunction

  always_comb begin
    job_push = 1'b0;
    job_in = '0;
    pending_write = 1'b0;
    pending_waddr = pending_address(entry.rec.cycle[WindowWidth-1:0], entry.rec.slot);
    pending_wdata = '0;
    if (walk_clear) begin
      job_push = 1'b1;
      job_in.slot = walk_slot_q;
      job_in.bank = pending_rdata.bank;
      job_in.zero = 1'b1;
      job_in.status.lost = !pending_rdata.not_launched;
      job_in.status.not_launched = pending_rdata.not_launched;
      job_in.status.length_error = pending_rdata.flagged;
      pending_write = 1'b1;
      pending_waddr = pending_address(walked_cycle_q[WindowWidth-1:0], walk_slot_q);
    end else if (flags_pending_q) begin
      job_push = 1'b1;
      job_in.slot = retire_slot_q;
      job_in.bank = retire_bank_q;
      job_in.tag = retire_tag_q;
      job_in.status = retire_status(retire_lost_q, retire_expected_q, store_data, 1'b1,
                                    retire_flagged_q, retire_forwarded_q);
      job_in.zero = retire_lost_q || retire_expected_q == '0;
    end else if (entry_valid && entry_take && direct && !needs_flags) begin
      job_push = 1'b1;
      job_in.slot = entry.rec.slot;
      job_in.bank = entry.rec.bank;
      job_in.tag = entry.tag;
      job_in.status = retire_status(entry.lost, entry.rec.expected, '0, 1'b0, entry_flagged,
                                    entry.rec.forwarded || entry_overtaken);
      job_in.zero = entry.lost || entry.rec.expected == '0;
    end else if (entry_valid && entry_take && later) begin
      pending_write = 1'b1;
      pending_wdata.not_launched = entry.rec.expected == '0;
      pending_wdata.flagged = entry_flagged ||
          (!entry.no_tag && flag_valid && flag_tag == entry.tag && flag_gen == entry.gen);
      pending_wdata.bank = entry.rec.bank;
    end
  end

  bdc_ram_1r1w #(
      .DEPTH(PendingDepth),
      .WIDTH($bits(pending_t))
  ) u_pending (
      .clk  (clk),
      .rst_n(rst_n),
      .read (walk_read),
      .raddr(pending_address(walked_cycle_q[WindowWidth-1:0], walk_slot)),
      .rdata(pending_rdata),
      .write(pending_write && !walk_clear),
      .waddr(pending_waddr),
      .wdata(pending_wdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= '0;
      flags_pending_q <= 1'b0;
      retire_tag_q <= '0;
      retire_lost_q <= 1'b0;
      retire_expected_q <= '0;
      retire_slot_q <= '0;
      retire_bank_q <= 1'b0;
      retire_flagged_q <= 1'b0;
      retire_forwarded_q <= 1'b0;
      walk_active_q <= 1'b0;
      walked_cycle_q <= '0;
      walk_read_q <= 1'b0;
      walk_slot_q <= '0;
      flagged_q <= '0;
      flagged_gen_q <= '{default: '0};
      flag_held_q <= 1'b0;
      flag_held_tag_q <= '0;
      flag_held_gen_q <= '0;
    end else begin
      // valid bits in flops, so that nothing needs clearing after reset
      if (walk_clear) begin
        pending_valid_q[pending_waddr] <= 1'b0;
      end else if (pending_write) begin
        pending_valid_q[pending_waddr] <= 1'b1;
      end

      // the flags of a direct retirement arrive a cycle after its read
      flags_pending_q <= entry_valid && entry_take && needs_flags;
      if (entry_valid && entry_take) begin
        retire_tag_q <= entry.tag;
        retire_lost_q <= entry.lost;
        retire_expected_q <= entry.rec.expected;
        retire_slot_q <= entry.rec.slot;
        retire_bank_q <= entry.rec.bank;
        retire_flagged_q <= entry_flagged;
        retire_forwarded_q <= entry.rec.forwarded || entry_overtaken;
        if (!entry.no_tag) flagged_q[entry.tag] <= 1'b0;
      end
      flag_held_q <= flag_valid;
      if (flag_valid) begin
        flag_held_tag_q <= flag_tag;
        flag_held_gen_q <= flag_gen;
      end
      if (flag_held_q && flag_newer) begin
        flagged_q[flag_held_tag_q] <= 1'b1;
        flagged_gen_q[flag_held_tag_q] <= flag_held_gen_q;
      end
      if (reject_valid && reject_newer && reject_after_flag) begin
        flagged_q[reject_tag] <= 1'b1;
        flagged_gen_q[reject_tag] <= reject_gen;
      end

      // each new fill cycle walks its slots once
      walk_read_q <= walk_read;
      walk_slot_q <= walk_slot;
      if (!walk_active_q && walked_cycle_q != fill_cycle) begin
        walk_active_q  <= 1'b1;
        walked_cycle_q <= fill_cycle;
      end else if (walk_active_q && walk_row == '0 && !walk_read_q) begin
        walk_active_q <= 1'b0;
      end
    end
  end

  // jobs: status word, then zero bytes over every input area of the slot

  logic                          job_valid;
  logic                          job_pop;
  job_t                          job;
  job_state_e                    job_state_q;
  logic       [      DESC_W-1:0] desc_index_q;
  logic       [        DESC_W:0] desc_left_q;
  logic                          table_wait_q;
  logic       [IMAGE_ADDR_W-1:0] fill_address_q;
  logic       [    DG_LEN_W+1:0] fill_left_q;

  bdc_fifo #(
      .data_t(job_t),
      .DEPTH (4)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (job_push),
      .in_ready (job_in_ready),
      .in_data  (job_in),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data (job),
      .count    ()
  );

  assign status_valid = job_valid && job_state_q == JOB_STATUS;
  assign status_slot = job.slot;
  assign status = job.status;

  always_comb begin
    table_read_valid = 1'b0;
    table_read = '0;
    table_read.bank = job.bank;
    if (job_valid && job_state_q == JOB_SLOT && !table_wait_q) begin
      table_read_valid = 1'b1;
      table_read.kind  = TABLE_SLOT;
      table_read.index = DESC_W'(job.slot);
    end else if (job_valid && job_state_q == JOB_DESC && !table_wait_q && desc_left_q != '0) begin
      table_read_valid = 1'b1;
      table_read.kind  = TABLE_DESC;
      table_read.index = desc_index_q;
    end
  end

  always_comb begin
    chunk = '0;
    chunk.address = fill_address_q;
    chunk.bytes = fill_left_q > (DG_LEN_W + 2)'(WORD_BYTES) ? 3'(WORD_BYTES) : 3'(fill_left_q);
    chunk.last = fill_left_q <= (DG_LEN_W + 2)'(WORD_BYTES);
  end

  assign chunk_valid = job_valid && job_state_q == JOB_FILL;
  assign job_pop = job_valid && ((job_state_q == JOB_STATUS && status_ready && !job.zero) ||
                                 (job_state_q == JOB_DESC && desc_left_q == '0 && !table_wait_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_state_q <= JOB_IDLE;
      desc_index_q <= '0;
      desc_left_q <= '0;
      table_wait_q <= 1'b0;
      fill_address_q <= '0;
      fill_left_q <= '0;
    end else begin
      table_wait_q <= table_read_valid && table_read_ready;
      case (job_state_q)
        JOB_IDLE: begin
          if (job_valid) job_state_q <= JOB_STATUS;
        end
        JOB_STATUS: begin
          if (status_ready) begin
            job_state_q <= job.zero ? JOB_SLOT : JOB_IDLE;
          end
        end
        JOB_SLOT: begin
          if (table_wait_q && table_data_valid) begin
            desc_index_q <= table_data.slot.first_desc;
            desc_left_q  <= table_data.slot.desc_count;
            job_state_q  <= JOB_DESC;
          end
        end
        JOB_DESC: begin
          if (table_wait_q && table_data_valid) begin
            fill_address_q <= table_data.desc.in_offset;
            fill_left_q <= (DG_LEN_W + 2)'(table_data.desc.in_len) + (DG_LEN_W + 2)'(WKC_BYTES);
            desc_index_q <= desc_index_q + 1'b1;
            desc_left_q <= desc_left_q - 1'b1;
            job_state_q <= JOB_FILL;
          end else if (desc_left_q == '0 && !table_wait_q) begin
            job_state_q <= JOB_IDLE;
          end
        end
        JOB_FILL: begin
          if (chunk_ready) begin
            fill_address_q <= fill_address_q + IMAGE_ADDR_W'(chunk.bytes);
            fill_left_q <= fill_left_q - (DG_LEN_W + 2)'(chunk.bytes);
            if (chunk.last) job_state_q <= JOB_DESC;
          end
        end
        default: job_state_q <= JOB_IDLE;
      endcase
    end
  end

  // records

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_valid  <= 1'b0;
      error_record <= '0;
    end else begin
      error_valid <= job_valid && job_state_q == JOB_STATUS && status_ready && job.status.wkc_short;
      error_record <= '0;
      error_record.code <= ERR_WKC_SHORT;
      error_record.ring <= ring;
      error_record.port <= {ring, 1'b0};
      error_record.tag <= job.tag;
    end
  end

  assign idle = !walk_active_q && walked_cycle_q == fill_cycle && !job_valid &&
      !flags_pending_q && job_state_q == JOB_IDLE && !walk_read_q &&
      !(entry_valid && direct);

  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        retire_valid,
        store_read_ready,
        table_read_ready,
        chunk_ready,
        status_ready,
        flag_valid,
        reject_valid
      }
  ))
  else $error("bdc_return_retire: unknown handshake input");

  assert property (@(posedge clk) disable iff (!rst_n)
                   retire_valid && !retire_ready |=> retire_valid && $stable(
      retire
  ))
  else $error("bdc_return_retire: retirement withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> job_in_ready)
  else $error("bdc_return_retire: job pushed into a full queue");

  // a later cycle must stay inside the pending window
  assert property (@(posedge clk) disable iff (!rst_n)
                   entry_valid && later |-> entry.rec.cycle - fill_cycle < WINDOW)
  else $error("bdc_return_retire: retirement too far ahead of the fill cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
                   entry_valid |-> entry.rec.kind == KIND_CYCLIC)
  else $error("bdc_return_retire: retirement of a frame that is not cyclic");

  assert property (@(posedge clk) disable iff (!rst_n)
                   status_valid && !status_ready |=> status_valid && $stable(
      status
  ))
  else $error("bdc_return_retire: status write withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) table_wait_q |-> table_data_valid)
  else $error("bdc_return_retire: table read without data");
`endif

endmodule
