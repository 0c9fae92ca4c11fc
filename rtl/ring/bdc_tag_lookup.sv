module bdc_tag_lookup #(
    parameter int unsigned TAGS = 1024,
    parameter type word_t = bdc_pkg::bdc_tag_word_t,
    parameter type lookup_req_t = bdc_pkg::bdc_tag_lookup_req_t,
    parameter type lookup_rsp_t = bdc_pkg::bdc_tag_lookup_rsp_t,
    parameter type update_t = bdc_pkg::bdc_tag_update_t
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // a lookup taken by the read port, and the record it read
    input  logic                                    lookup_fire,
    input  lookup_req_t                             lookup,
    input  word_t                                   read_word,
    output logic                                    lookup_rsp_valid,
    output lookup_rsp_t                             lookup_rsp,
    // update of the oldest lookup
    input  logic                                    update_valid,
    output logic                                    update_ready,
    input  update_t                                 update,
    // write request, which the write port serves first
    input  logic                                    retire_room,
    input  logic                                    forward_room,
    input  logic        [bdc_pkg::TAG_SERIAL_W-1:0] serial,
    output logic                                    update_write,
    output word_t                                   update_word,
    output logic                                    update_retire,
    output logic                                    update_forward,
    output logic                                    update_forward_full,
    output logic                                    update_late,
    // tags owned between lookup and update
    output logic                                    owned_valid        [2],
    output logic        [       bdc_pkg::TAG_W-1:0] owned_tag          [2]
);

  import bdc_pkg::*;

  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
    logic [GEN_W-1:0] gen;
    logic             captured;
    word_t            word;
  } owned_t;

  owned_t              owned_q             [2];
  logic                update_fire;
  owned_t              owned_next          [2];
  logic                capture_lookup_q;
  logic                capture_slot_q;
  logic                lookup_slot;
  logic                update_in_order;
  logic                update_last_blocked;
  logic   [COPIES-1:0] update_returned;

  // a tag beyond the configured count is never live
  function automatic logic in_range(input logic [TAG_W-1:0] tag);
    return 32'(tag) < TAGS;
  endfunction

  for (genvar s = 0; s < 2; s++) begin : g_owned
    assign owned_valid[s] = owned_q[s].valid;
    assign owned_tag[s]   = owned_q[s].tag;
  end

  assign lookup_rsp_valid = capture_lookup_q;

  always_comb begin
    lookup_rsp = '0;
    lookup_rsp.live = read_word.live && in_range(owned_q[capture_slot_q].tag);
    lookup_rsp.valid = lookup_rsp.live && read_word.gen == owned_q[capture_slot_q].gen;
    lookup_rsp.first = read_word.next_first;
    lookup_rsp.rec = read_word.rec;
  end

  assign update_ready = owned_q[0].valid && owned_q[0].captured && retire_room;
  assign update_fire  = update_valid && update_ready;

  // The held word is the record as the lookup read it, which no one else can
  // have written since.
  always_comb begin
    update_word = owned_q[0].word;
    update_write = 1'b0;
    update_retire = 1'b0;
    update_forward = 1'b0;
    update_forward_full = 1'b0;
    update_late = 1'b0;
    update_returned = owned_q[0].word.rec.returned | (update.returned &
                                                      owned_q[0].word.rec.expected);
    // A forwarded frame takes its pieces in order, and only its last piece
    // with every earlier one taken may complete it.
    // A frame whose start has not been taken yet can only come back whole.
    update_in_order = update.first == owned_q[0].word.next_first;
    update_last_blocked = owned_q[0].word.rec.forwarded && !(update_in_order &&
        ((owned_q[0].word.last_sent &&
          owned_q[0].word.pieces_taken + 1'b1 == owned_q[0].word.pieces_sent) ||
         (owned_q[0].word.pieces_sent == '0 && update.first == '0)));
    if (update_fire && owned_q[0].word.live && owned_q[0].word.gen == update.gen) begin
      update_write = 1'b1;
      update_word.rec.returned = update_returned;
      if (update.piece) begin
        update_word.rec.returned = owned_q[0].word.rec.returned;
        if (owned_q[0].word.rec.forwarded && update_in_order &&
            owned_q[0].word.pieces_taken < owned_q[0].word.pieces_sent) begin
          update_word.pieces_taken = owned_q[0].word.pieces_taken + 1'b1;
          update_word.next_first   = owned_q[0].word.next_first + update.datagrams;
        end
      end else if ((update.returned != '0 || update.complete) && update_last_blocked) begin
        // A last piece out of order leaves the frame to its deadline, or
        // retires it lost at once when its deadline has already passed.
        update_word.rec.returned = owned_q[0].word.rec.returned;
        if (owned_q[0].word.held) begin
          update_late   = 1'b1;
          update_retire = 1'b1;
        end
      end else if (update.complete ||
          (update.returned != '0 && update_returned == owned_q[0].word.rec.expected)) begin
        update_retire = 1'b1;
      end else if (update.forwarded) begin
        update_word.held = 1'b0;
        if (forward_room) begin
          update_forward = 1'b1;
          update_word.rec.forwarded = 1'b1;
          update_word.serial = serial;
        end else begin
          update_forward_full = 1'b1;
          update_retire = 1'b1;
        end
      end else if (update.unarrive != '0 && owned_q[0].word.held) begin
        // the copy that held the passed deadline was dropped, so the frame is lost now
        update_late   = 1'b1;
        update_retire = 1'b1;
      end
      if (update_retire) update_word.live = 1'b0;
    end
  end

  // updates leave from slot 0, so slot 1 moves down
  always_comb begin
    owned_next = owned_q;
    if (capture_lookup_q) begin
      owned_next[capture_slot_q].captured = 1'b1;
      owned_next[capture_slot_q].word = read_word;
      owned_next[capture_slot_q].word.live = lookup_rsp.live;
    end
    if (update_fire) begin
      owned_next[0] = owned_next[1];
      owned_next[1] = '0;
    end
    lookup_slot = 1'b0;
    if (lookup_fire) begin
      lookup_slot = owned_next[0].valid;
      if (!owned_next[0].valid) begin
        owned_next[0] = '0;
        owned_next[0].valid = 1'b1;
        owned_next[0].tag = lookup.tag;
        owned_next[0].gen = lookup.gen;
      end else begin
        owned_next[1] = '0;
        owned_next[1].valid = 1'b1;
        owned_next[1].tag = lookup.tag;
        owned_next[1].gen = lookup.gen;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '{'0, '0};
      capture_lookup_q <= 1'b0;
      capture_slot_q <= 1'b0;
    end else begin
      owned_q <= owned_next;
      capture_lookup_q <= lookup_fire;
      capture_slot_q <= lookup_slot;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
                   update_valid |-> owned_q[0].valid && update.tag == owned_q[0].tag)
  else $error("bdc_tag_lookup: update without its lookup");

  assert property (@(posedge clk) disable iff (!rst_n)
                   update_fire && update_write |->
                       (update.returned & ~(owned_q[0].word.rec.expected &
                                            ~owned_q[0].word.rec.returned)) == '0)
  else $error("bdc_tag_lookup: update returns a copy not expected or returned before");

  assert property (@(posedge clk) disable iff (!rst_n)
                   lookup_fire |-> !(owned_q[0].valid && owned_q[1].valid))
  else $error("bdc_tag_lookup: third lookup taken");

  assert property (@(posedge clk) disable iff (!rst_n)
                   update_fire && update_write && update.piece |-> update.returned == '0 &&
                   !update.complete && update.datagrams != '0)
  else $error("bdc_tag_lookup: piece update returns a copy or holds no datagram");

  // a forwarded frame retires complete only with its last piece taken after every earlier one
  assert property (@(posedge clk) disable iff (!rst_n)
                   update_fire && update_retire && !update_late && !update_forward_full &&
                   owned_q[0].word.rec.forwarded |->
                   update.first == owned_q[0].word.next_first &&
                   ((owned_q[0].word.last_sent &&
                     owned_q[0].word.pieces_taken + 1'b1 == owned_q[0].word.pieces_sent) ||
                    (owned_q[0].word.pieces_sent == '0 && update.first == '0)))
  else $error("bdc_tag_lookup: forwarded frame completed without every piece");
`endif

endmodule
