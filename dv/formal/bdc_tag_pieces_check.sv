module bdc_tag_pieces_check #(
    parameter type word_t = bdc_pkg::bdc_tag_word_t,
    parameter type mark_t = bdc_pkg::bdc_tag_mark_t
) (
    input logic                     clk,
    input logic                     rst_n,
    // record port
    input logic                     write_enable,
    input word_t                    write_word,
    // update of the return processor, with the record as its lookup read it
    input logic                     update_write,
    input bdc_pkg::bdc_tag_update_t update,
    input word_t                    update_old,
    input word_t                    update_new,
    input logic                     update_retire,
    input logic                     update_lost,
    // start of a piece, with the record as the change read it
    input logic                     start_write,
    input logic                     start_more,
    input word_t                    start_old,
    input word_t                    start_new,
    // deadline check, with the record and marks as it read them
    input logic                     deadline_write,
    input word_t                    deadline_old,
    input word_t                    deadline_new,
    input mark_t                    deadline_marks[bdc_pkg::COPIES]
);

  import bdc_pkg::*;

  // a piece of a forwarded frame may be taken, or may complete or hold it
  function automatic logic in_order(input word_t word, input logic [PIECE_W-1:0] first);
    return first == word.next_first;
  endfunction

  function automatic logic completes(input word_t word, input logic [PIECE_W-1:0] first);
    return first == word.next_first &&
        ((word.last_sent && word.pieces_taken + 1'b1 == word.pieces_sent) ||
         (word.pieces_sent == '0 && first == '0));
  endfunction

  logic taken_bounded;
  logic piece_taken;
  logic piece_kept;
  logic piece_once;
  logic complete_last;
  logic start_counted;
  logic held_last;
  logic piece_take;
  logic [COPIES-1:0] mark_last;

  assign taken_bounded = !write_enable || !write_word.live ||
      write_word.pieces_taken <= write_word.pieces_sent;

  // a piece in order is taken and moves the expected index past its datagrams
  assign piece_take = update_old.rec.forwarded && in_order(
      update_old, update.first
  ) && update_old.pieces_taken < update_old.pieces_sent;
  assign piece_taken = !(update_write && update.piece && piece_take) ||
      (update_new.pieces_taken == update_old.pieces_taken + 1'b1 &&
       update_new.next_first == update_old.next_first + update.datagrams);

  // any other piece changes neither the pieces nor the returned copies
  assign piece_kept = !(update_write && update.piece && !piece_take) ||
      (update_new.pieces_taken == update_old.pieces_taken &&
       update_new.next_first == update_old.next_first);
  assign piece_once = !(update_write && update.piece) ||
      (update_new.rec.returned == update_old.rec.returned && !update_retire &&
       update_new.pieces_sent == update_old.pieces_sent);

  // only the last piece with every earlier one taken, or the frame whole before
  // any start, completes a forwarded frame
  assign complete_last = !(update_write && update_retire && !update_lost &&
                           update_old.rec.forwarded) || completes(
      update_old, update.first
  );

  // a start counts one more piece, marks the last one and never follows it
  assign start_counted = !start_write || !start_old.rec.forwarded ||
      (!start_old.last_sent && start_new.pieces_sent == start_old.pieces_sent + 1'b1 &&
       start_new.last_sent == !start_more &&
       start_new.pieces_taken == start_old.pieces_taken &&
       start_new.next_first == start_old.next_first);

  // the arrival of a piece holds a forwarded frame only as its last piece with
  // every earlier one taken
  always_comb begin
    for (int c = 0; c < COPIES; c++) begin
      mark_last[c] = deadline_marks[c].valid && deadline_marks[c].gen == deadline_old.gen &&
          deadline_old.rec.expected[c] && !deadline_old.rec.returned[c] &&
          !deadline_marks[c].more && completes(deadline_old, deadline_marks[c].first);
    end
  end

  assign held_last = !(deadline_write && deadline_new.held && !deadline_old.held &&
                       deadline_old.rec.forwarded) || mark_last != '0 ||
      (deadline_old.rec.expected & ~deadline_old.rec.returned) == '0;

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (taken_bounded);
      assert (piece_taken);
      assert (piece_kept);
      assert (piece_once);
      assert (complete_last);
      assert (start_counted);
      assert (held_last);
    end
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n) taken_bounded)
  else $error("bdc_tag_pieces_check: more pieces taken than started");

  assert property (@(posedge clk) disable iff (!rst_n) piece_taken)
  else $error("bdc_tag_pieces_check: piece in order not taken");

  assert property (@(posedge clk) disable iff (!rst_n) piece_kept)
  else $error("bdc_tag_pieces_check: piece out of order taken");

  assert property (@(posedge clk) disable iff (!rst_n) piece_once)
  else $error("bdc_tag_pieces_check: piece update changed the copies, the starts or the life");

  assert property (@(posedge clk) disable iff (!rst_n) complete_last)
  else $error("bdc_tag_pieces_check: forwarded frame completed without every piece");

  assert property (@(posedge clk) disable iff (!rst_n) start_counted)
  else $error("bdc_tag_pieces_check: start not counted as one more piece");

  assert property (@(posedge clk) disable iff (!rst_n) held_last)
  else $error("bdc_tag_pieces_check: forwarded frame held without its last piece");
`endif

endmodule
