module bdc_tag_alloc #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type alloc_req_t = bdc_pkg::bdc_tag_alloc_req_t,
    parameter type alloc_rsp_t = bdc_pkg::bdc_tag_alloc_rsp_t,
    parameter type word_t = bdc_pkg::bdc_tag_word_t,
    parameter type retire_t = bdc_pkg::bdc_tag_retire_t,
    localparam int unsigned CountWidth = $clog2(Cfg.tags + 1)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   ready,
    input  logic       [                     31:0] timeout_normal_ns,
    input  logic       [                     31:0] timeout_broken_ns,
    // requests from the builder, one outstanding
    input  logic                                   alloc_valid,
    output logic                                   alloc_ready,
    input  alloc_req_t                             alloc,
    output logic                                   alloc_rsp_valid,
    output alloc_rsp_t                             alloc_rsp,
    // head of the free list, taken in the cycle of a granted response
    input  logic       [           CountWidth-1:0] free_count,
    input  logic                                   free_valid,
    input  logic       [       bdc_pkg::TAG_W-1:0] free_tag,
    input  logic       [       bdc_pkg::GEN_W-1:0] free_gen,
    output logic                                   free_pop,
    // write request, served last
    input  logic                                   queue_room         [bdc_pkg::TAG_QUEUES],
    input  logic       [bdc_pkg::TAG_SERIAL_W-1:0] serial,
    input  logic                                   retire_room,
    input  logic                                   write_wanted_before,
    input  logic                                   write_before,
    // the arrival marks of the granted tag are cleared in the cycle of the grant
    input  logic                                   marks_free,
    output logic                                   grant,
    output word_t                                  write_word,
    output logic                                   push,
    output logic       [ bdc_pkg::TAG_QUEUE_W-1:0] push_queue,
    output logic       [                     31:0] push_base,
    output logic       [     bdc_pkg::EPOCH_W-1:0] push_epoch,
    output logic       [                     31:0] push_offset,
    // a refused cyclic request retires as not launched
    output logic                                   unlaunched,
    output retire_t                                unlaunched_retire,
    output logic                                   full,
    // cyclic frames counted in their cycle and bank
    output logic                                   cyclic_request,
    output logic                                   cyclic_grant,
    output logic       [     bdc_pkg::CYCLE_W-1:0] grant_cycle,
    output logic                                   grant_bank
);

  import bdc_pkg::*;

  logic                         busy_q;
  alloc_req_t                   request_q;
  logic                         enough;
  logic       [TAG_QUEUE_W-1:0] queue;
  logic                         fits;
  logic                         refuse;
  logic                         refused_cyclic;
  logic                         decline;
  logic                         wanted;
  logic                         rsp_valid_q;
  logic                         unlaunched_q;
  alloc_rsp_t                   rsp_q;

  assign alloc_ready = ready && !busy_q && !rsp_valid_q;
  assign enough = (request_q.kind == KIND_CYCLIC) ?
      32'(free_count) > Cfg.reserved_tags : free_count != '0;
  assign queue = request_q.broken ? TAG_QUEUE_W'(TAG_QUEUE_BROKEN) : TAG_QUEUE_W'(TAG_QUEUE_NORMAL);
  // a non-cyclic frame takes its deadline at its release
  assign fits = queue_room[queue] || request_q.kind != KIND_CYCLIC;

  // a cyclic frame without a tag or a deadline is not launched, any other
  // waits for its deadline to fit
  assign refuse = busy_q && (!enough || (!fits && request_q.kind == KIND_CYCLIC));
  assign refused_cyclic = refuse && request_q.kind == KIND_CYCLIC;
  assign wanted = busy_q && enough && fits && free_valid;
  assign grant = wanted && !write_wanted_before && marks_free;

  // a refused cyclic frame retires as not launched, so it waits for the retirement queue
  assign decline = refuse && (!refused_cyclic || (retire_room && !write_before));
  assign unlaunched = decline && refused_cyclic;
  assign full = decline && enough;

  always_comb begin
    write_word = '0;
    write_word.live = 1'b1;
    write_word.gen = free_gen;
    write_word.serial = serial;
    write_word.rec.kind = request_q.kind;
    write_word.rec.slot = request_q.slot;
    write_word.rec.cycle = request_q.cycle;
    write_word.rec.bank = request_q.bank;
    write_word.rec.launch_ns = request_q.launch_ns;
    write_word.rec.epoch = request_q.epoch;
    write_word.rec.expected = request_q.expected;
    write_word.rec.broken = request_q.broken;
  end

  assign push = request_q.kind == KIND_CYCLIC;
  assign push_queue = queue;
  assign push_base = request_q.launch_ns[31:0];
  assign push_epoch = request_q.epoch;
  assign push_offset = request_q.broken ? timeout_broken_ns : timeout_normal_ns;

  always_comb begin
    unlaunched_retire = '0;
    unlaunched_retire.no_tag = 1'b1;
    unlaunched_retire.rec.kind = request_q.kind;
    unlaunched_retire.rec.slot = request_q.slot;
    unlaunched_retire.rec.cycle = request_q.cycle;
    unlaunched_retire.rec.bank = request_q.bank;
    unlaunched_retire.rec.launch_ns = request_q.launch_ns;
    unlaunched_retire.rec.epoch = request_q.epoch;
    unlaunched_retire.rec.broken = request_q.broken;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      request_q <= '0;
      rsp_valid_q <= 1'b0;
      unlaunched_q <= 1'b0;
      rsp_q <= '0;
    end else begin
      rsp_valid_q  <= 1'b0;
      unlaunched_q <= unlaunched;
      if (alloc_valid && alloc_ready) begin
        busy_q <= 1'b1;
        request_q <= alloc;
      end
      if (decline || grant) begin
        busy_q <= 1'b0;
        rsp_valid_q <= 1'b1;
        rsp_q <= '0;
        rsp_q.ok <= grant;
        rsp_q.tag <= free_tag;
        rsp_q.gen <= free_gen;
      end
    end
  end

  assign alloc_rsp_valid = rsp_valid_q;
  assign alloc_rsp = rsp_q;
  assign free_pop = rsp_valid_q && rsp_q.ok;

  // a refused cyclic frame counts in its cycle, from its response until its retirement is taken
  assign cyclic_request = alloc_valid && alloc_ready && alloc.kind == KIND_CYCLIC;
  assign cyclic_grant = (free_pop && request_q.kind == KIND_CYCLIC) || unlaunched_q;
  assign grant_cycle = request_q.cycle;
  assign grant_bank = request_q.bank;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
                   alloc_valid && !alloc_ready |=> alloc_valid && $stable(
      alloc
  ))
  else $error("bdc_tag_alloc: allocation request withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) free_pop |-> free_valid)
  else $error("bdc_tag_alloc: grant from an empty free list");

  assert property (@(posedge clk) disable iff (!rst_n) !(grant && decline))
  else $error("bdc_tag_alloc: request granted and declined at once");
`endif

endmodule
