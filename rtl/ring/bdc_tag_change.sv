module bdc_tag_change #(
    parameter int unsigned TAGS = 1024,
    parameter type word_t = bdc_pkg::bdc_tag_word_t
) (
    input logic clk,
    input logic rst_n,
    input logic [bdc_pkg::NS_W-1:0] now_ns,
    input logic [bdc_pkg::EPOCH_W-1:0] epoch,
    input logic [31:0] steady_ns,
    input logic [31:0] timeout_normal_ns,
    input logic [31:0] timeout_broken_ns,
    input logic broken,
    // changer taken with a read of its record
    input logic start,
    input bdc_pkg::bdc_tag_change_e kind,
    input logic [bdc_pkg::TAG_W-1:0] tag,
    input logic [bdc_pkg::GEN_W-1:0] gen,
    input logic copy,
    input logic [bdc_pkg::COPIES-1:0] copies,
    input logic [bdc_pkg::PIECE_W-1:0] first,
    input logic more,
    input word_t read_word,
    // owner of the record from its read until its write
    output logic busy,
    output logic [bdc_pkg::TAG_W-1:0] busy_tag,
    // write request, served after an update and a deadline check
    input logic retire_room,
    input logic queue_room[bdc_pkg::TAG_QUEUES],
    input logic [bdc_pkg::TAG_SERIAL_W-1:0] serial,
    output logic write_wanted,
    output logic write_request,
    input logic write,
    output word_t write_word,
    output logic [bdc_pkg::GEN_W-1:0] write_gen,
    output logic retire,
    output logic lost,
    output logic push,
    output logic [bdc_pkg::TAG_QUEUE_W-1:0] push_queue,
    output logic [31:0] push_base,
    output logic [31:0] push_offset
);

  import bdc_pkg::*;

  logic                              capture_q;
  logic                              ready_q;
  logic            [      TAG_W-1:0] tag_q;
  logic            [      GEN_W-1:0] gen_q;
  logic                              copy_q;
  bdc_tag_change_e                   kind_q;
  logic            [       NS_W-1:0] time_q;
  logic            [    EPOCH_W-1:0] epoch_q;
  logic            [           31:0] steady_q;
  logic            [           31:0] offset_q;
  logic            [     COPIES-1:0] copies_q;
  logic            [    PIECE_W-1:0] first_q;
  logic                              more_q;
  logic            [TAG_QUEUE_W-1:0] queue_q;
  word_t                             word_q;
  word_t                             read_live;
  logic            [TAG_QUEUE_W-1:0] release_queue;

  // a tag beyond the configured count is never live
  function automatic logic in_range(input logic [TAG_W-1:0] value);
    return 32'(value) < TAGS;
  endfunction

  assign release_queue = broken ? TAG_QUEUE_W'(TAG_QUEUE_BROKEN) : TAG_QUEUE_W'(TAG_QUEUE_NORMAL);

  always_comb begin
    read_live = read_word;
    read_live.live = read_word.live && in_range(tag_q);
  end

  always_comb begin
    write_word = word_q;
    write_wanted = ready_q && word_q.live && word_q.gen == gen_q;
    retire = 1'b0;
    lost = 1'b0;
    push = 1'b0;
    case (kind_q)
      CHANGE_RELEASE: begin
        // the gate says which copies it sends; with none the frame is not launched
        write_word.serial = serial;
        write_word.rec.launch_ns = time_q;
        write_word.rec.epoch = epoch_q;
        write_word.rec.expected = copies_q;
        write_word.rec.broken = queue_q == TAG_QUEUE_W'(TAG_QUEUE_BROKEN);
        retire = copies_q == '0;
        push = !retire;
      end
      CHANGE_START: begin
        // only a frame handed to forwarding starts on the other port
        write_wanted = write_wanted && word_q.rec.forwarded && !word_q.last_sent;
        write_word.serial = serial;
        write_word.started = 1'b1;
        write_word.pieces_sent = word_q.pieces_sent + 1'b1;
        write_word.last_sent = !more_q;
        push = queue_room[TAG_QUEUE_FORWARDING];
        lost = !queue_room[TAG_QUEUE_FORWARDING];
        retire = lost;
      end
      default: begin
        write_word.rec.expected[copy_q] = 1'b0;
        retire = write_word.rec.expected == '0 ||
            (write_word.rec.returned != '0 && write_word.rec.returned == write_word.rec.expected);
      end
    endcase
    if (retire) write_word.live = 1'b0;
  end

  assign write_request = write_wanted && (!retire || retire_room) &&
      (kind_q != CHANGE_RELEASE || queue_room[queue_q]);
  assign busy_tag = tag_q;
  assign write_gen = gen_q;
  assign push_queue = queue_q;
  assign push_base = steady_q;
  assign push_offset = offset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      tag_q <= '0;
      gen_q <= '0;
      copy_q <= 1'b0;
      kind_q <= CHANGE_REPORT;
      time_q <= '0;
      epoch_q <= '0;
      steady_q <= '0;
      offset_q <= '0;
      copies_q <= '0;
      first_q <= '0;
      more_q <= 1'b0;
      queue_q <= '0;
      capture_q <= 1'b0;
      ready_q <= 1'b0;
      word_q <= '0;
    end else begin
      capture_q <= start;
      if (start) begin
        busy <= 1'b1;
        tag_q <= tag;
        gen_q <= gen;
        copy_q <= copy;
        kind_q <= kind;
        // the time and the timeout as the gate gave them
        time_q <= now_ns;
        epoch_q <= epoch;
        steady_q <= steady_ns;
        copies_q <= copies;
        first_q <= first;
        more_q <= more;
        offset_q <= kind == CHANGE_RELEASE && release_queue == TAG_QUEUE_W'(TAG_QUEUE_NORMAL) ?
            timeout_normal_ns : timeout_broken_ns;
        queue_q <= kind == CHANGE_START ? TAG_QUEUE_W'(TAG_QUEUE_FORWARDING) : release_queue;
        ready_q <= 1'b0;
      end
      if (capture_q) begin
        word_q  <= read_live;
        ready_q <= 1'b1;
      end
      if (ready_q && (!write_wanted || write)) begin
        busy <= 1'b0;
        ready_q <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy)
  else $error("bdc_tag_change: change taken while one is applied");

  assert property (@(posedge clk) disable iff (!rst_n) write |-> write_request)
  else $error("bdc_tag_change: write granted without a request");

  // pieces: none after the last, and the first at index 0
  assert property (@(posedge clk) disable iff (!rst_n)
                   ready_q && kind_q == CHANGE_START && word_q.live &&
                   word_q.gen == gen_q && word_q.rec.forwarded |->
                   !word_q.last_sent && (word_q.pieces_sent != '0 || first_q == '0))
  else $error("bdc_tag_change: piece started after the last, or first piece past index 0");
`endif

endmodule
