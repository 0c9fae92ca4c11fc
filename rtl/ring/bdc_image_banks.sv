module bdc_image_banks #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type req_t = bdc_pkg::bdc_image_req_t,
    parameter type rsp_t = bdc_pkg::bdc_image_rsp_t,
    localparam int unsigned Lines = Cfg.image_bytes / bdc_pkg::LINE_BYTES,
    localparam int unsigned LineWidth = bdc_pkg::IMAGE_LINE_W
) (
    input  logic                 clk,
    input  logic                 rst_n,
    output logic                 ready,
    // back bank, reads and writes with byte strobes
    input  logic                 back_req_valid,
    output logic                 back_req_ready,
    input  req_t                 back_req,
    input  logic                 back_hold,
    output logic                 back_rsp_valid,
    output rsp_t                 back_rsp,
    // front bank, reads; a bypass request takes a slot but leaves the RAM alone
    input  logic                 front_req_valid,
    output logic                 front_req_ready,
    input  req_t                 front_req,
    input  logic                 front_req_bypass,
    input  logic                 front_hold,
    output logic                 front_rsp_valid,
    output rsp_t                 front_rsp,
    output logic                 front_rsp_bypass,
    output logic [LineWidth-1:0] front_rsp_line,
    // swap
    input  logic                 swap_due,
    input  logic                 swap_blocked,
    output logic                 swap_done,
    output logic                 front_bank,
    output logic                 copy_busy
);

  import bdc_pkg::*;

  localparam int unsigned WordBits = 32;
  localparam int unsigned Words = Lines / WordBits;
  localparam int unsigned WordWidth = $clog2(Words);
  localparam int unsigned BitWidth = $clog2(WordBits);
  localparam int unsigned QueueDepth = 2;

  typedef struct packed {
    req_t request;
    logic bypass;
  } front_entry_t;

  // The request queues are left open on their fill level.
  /* verilator lint_off PINCONNECTEMPTY */

  function automatic logic [WordBits-1:0] lowest_bit(input logic [WordBits-1:0] value);
    return value & (~value + 1'b1);
  endfunction

  function automatic logic [BitWidth-1:0] bit_index(input logic [WordBits-1:0] onehot);
    logic [BitWidth-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < WordBits; i++) begin
      if (onehot[i]) index |= BitWidth'(i);
    end
    return index;
  endfunction

  function automatic logic [Words-1:0] lowest_word(input logic [Words-1:0] value);
    return value & (~value + 1'b1);
  endfunction

  function automatic logic [WordWidth-1:0] word_index(input logic [Words-1:0] onehot);
    logic [WordWidth-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < Words; i++) begin
      if (onehot[i]) index |= WordWidth'(i);
    end
    return index;
  endfunction

  function automatic logic [LINE_W-1:0] byte_mask(input logic [LINE_BYTES-1:0] strobe);
    logic [LINE_W-1:0] mask;
    for (int unsigned i = 0; i < LINE_BYTES; i++) begin
      mask[i*8+:8] = {8{strobe[i]}};
    end
    return mask;
  endfunction

  // clear after reset
  logic                 clearing_q;
  logic [LineWidth-1:0] clear_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing_q   <= 1'b1;
      clear_line_q <= '0;
    end else if (clearing_q) begin
      clear_line_q <= clear_line_q + 1'b1;
      if (32'(clear_line_q) == Lines - 1) begin
        clearing_q <= 1'b0;
      end
    end
  end

  logic ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= !clearing_q;
    end
  end

  assign ready = ready_q;

  // request queues
  logic back_in_ready;
  logic back_valid;
  logic back_pop;
  req_t op;

  assign back_req_ready = back_in_ready && ready_q && !back_hold;

  bdc_fifo #(
      .data_t(req_t),
      .DEPTH (QueueDepth)
  ) u_back_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (back_req_valid && back_req_ready),
      .in_ready (back_in_ready),
      .in_data  (back_req),
      .out_valid(back_valid),
      .out_ready(back_pop),
      .out_data (op),
      .count    ()
  );

  logic         front_in_ready;
  logic         front_valid;
  logic         front_pop;
  front_entry_t front_in;
  front_entry_t front_head;

  assign front_req_ready  = front_in_ready && ready_q && !front_hold;
  assign front_in.request = front_req;
  assign front_in.bypass  = front_req_bypass;

  bdc_fifo #(
      .data_t(front_entry_t),
      .DEPTH (QueueDepth)
  ) u_front_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (front_req_valid && front_req_ready),
      .in_ready (front_in_ready),
      .in_data  (front_in),
      .out_valid(front_valid),
      .out_ready(front_pop),
      .out_data (front_head),
      .count    ()
  );

  // line maps: written since the swap, and still to be copied
  logic [    Lines-1:0] written_q;
  logic [    Words-1:0] written_words_q;
  logic [    Lines-1:0] pending_q;
  logic [    Words-1:0] pending_words_q;
  logic                 front_q;

  // copy walk: word, then claimed line
  logic [WordWidth-1:0] walk_word_q;
  logic [ WordBits-1:0] walk_bits;
  logic [ WordBits-1:0] walk_first;
  logic                 walk_last;
  logic [    Words-1:0] words_first;
  logic [    Words-1:0] words_second;
  logic [    Words-1:0] written_first;
  logic                 claim_valid_q;
  logic [LineWidth-1:0] claim_line_q;
  logic                 claim_load;
  logic [LineWidth-1:0] claim_line;
  logic                 walk_clear;

  assign walk_bits = pending_q[32'(walk_word_q)*WordBits+:WordBits];
  assign walk_first = lowest_bit(walk_bits);
  assign walk_last = (walk_bits & ~walk_first) == '0;
  assign words_first = lowest_word(pending_words_q);
  assign words_second = lowest_word(pending_words_q & ~words_first);
  assign written_first = lowest_word(written_words_q);
  assign claim_line = {walk_word_q, bit_index(walk_first)};

  // back operation in progress
  typedef enum logic [1:0] {
    RMW_IDLE,
    RMW_MERGE,
    RMW_WRITE
  } rmw_state_e;

  rmw_state_e                 rmw_q;
  logic       [   LINE_W-1:0] merged_q;
  logic                       op_waiting;
  logic                       op_line_pending;
  logic                       op_line_hazard;
  logic                       op_ready;
  logic                       op_partial;
  logic                       op_issue;
  logic                       back_slot_busy;

  // copy pipeline: front read, data capture, back write
  logic                       copy_turn_q;
  logic                       copy_read_q;
  logic       [LineWidth-1:0] copy_read_line_q;
  logic                       copy_write_q;
  logic       [LineWidth-1:0] copy_write_line_q;
  logic       [   LINE_W-1:0] copy_data_q;
  logic                       copy_first;
  logic                       copy_want;
  logic                       copy_go;
  logic       [LineWidth-1:0] copy_line;
  logic                       front_want;
  logic                       front_grant;

  assign op_waiting = back_valid && rmw_q == RMW_IDLE;
  assign op_line_pending = pending_q[op.line];
  assign op_line_hazard = (claim_valid_q && claim_line_q == op.line) ||
      (copy_read_q && copy_read_line_q == op.line) ||
      (copy_write_q && copy_write_line_q == op.line);
  assign op_ready = op_waiting && !op_line_pending && !op_line_hazard;
  assign op_partial = op.write && op.strobe != '1;
  assign back_slot_busy = copy_write_q || rmw_q == RMW_WRITE;

  // A line the copy has not reached is copied ahead of the walk, so the
  // client never reads or overwrites the bank before its copy lands.
  assign copy_first = op_waiting && op_line_pending;
  assign copy_want = ready_q && (copy_first || claim_valid_q);
  assign copy_line = copy_first ? op.line : claim_line_q;
  assign front_want = ready_q && front_valid;

  // The copy and the clients take turns when both want a port, so neither
  // waits more than one turn.
  assign copy_go = copy_want && (copy_turn_q || (!front_want && !op_ready));
  assign front_grant = front_want && !copy_go;
  assign front_pop = front_grant;
  assign op_issue = ready_q && op_ready && !back_slot_busy && !(op_partial && copy_go);
  assign back_pop = (op_issue && !op_partial) || rmw_q == RMW_WRITE;

  // walk claims the next line once the previous claim has gone
  assign claim_load = ready_q && (!claim_valid_q || (copy_go && !copy_first)) && !copy_first &&
      pending_words_q[walk_word_q] && walk_bits != '0;
  assign walk_clear = ready_q && !copy_first && pending_words_q[walk_word_q] &&
      (walk_bits == '0 || (claim_load && walk_last));

  // swap when both banks are quiet and the last copy has landed
  logic back_read_q;
  logic front_read_q;
  logic idle;
  logic swap_go;

  assign idle = ready_q && !back_valid && !front_valid && rmw_q == RMW_IDLE &&
      !back_read_q && !front_read_q && !claim_valid_q && !copy_read_q && !copy_write_q &&
      pending_words_q == '0;
  assign swap_go = swap_due && !swap_blocked && idle;
  assign swap_done = swap_go;
  assign front_bank = front_q;
  assign copy_busy = pending_words_q != '0 || claim_valid_q || copy_read_q || copy_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_q         <= 1'b0;
      written_q       <= '0;
      written_words_q <= '0;
      pending_q       <= '0;
      pending_words_q <= '0;
      walk_word_q     <= '0;
      claim_valid_q   <= 1'b0;
      claim_line_q    <= '0;
      copy_turn_q     <= 1'b0;
    end else if (swap_go) begin
      front_q         <= !front_q;
      pending_q       <= written_q;
      pending_words_q <= written_words_q;
      walk_word_q     <= word_index(written_first);
      written_q       <= '0;
      written_words_q <= '0;
    end else begin
      // client writes mark the line for the next copy
      if ((op_issue && op.write && !op_partial) || rmw_q == RMW_WRITE) begin
        written_q[op.line] <= 1'b1;
        written_words_q[WordWidth'(op.line>>BitWidth)] <= 1'b1;
      end

      if (copy_go && copy_first) begin
        pending_q[op.line] <= 1'b0;
      end
      if (claim_load) begin
        pending_q[claim_line] <= 1'b0;
      end
      if (walk_clear) begin
        pending_words_q[walk_word_q] <= 1'b0;
        walk_word_q <= word_index(words_second);
      end else if (!copy_first) begin
        walk_word_q <= word_index(words_first);
      end

      if (claim_load) begin
        claim_valid_q <= 1'b1;
        claim_line_q  <= claim_line;
      end else if (copy_go && !copy_first) begin
        claim_valid_q <= 1'b0;
      end

      if (copy_go) begin
        copy_turn_q <= 1'b0;
      end else if (copy_want) begin
        copy_turn_q <= 1'b1;
      end
    end
  end

  // RAM ports by role
  logic                 front_ram_req;
  logic [LineWidth-1:0] front_ram_line;
  logic                 back_ram_req;
  logic                 back_ram_write;
  logic [LineWidth-1:0] back_ram_line;
  logic [   LINE_W-1:0] back_ram_wdata;
  logic [   LINE_W-1:0] ram_rdata      [2];
  logic [   LINE_W-1:0] front_rdata;
  logic [   LINE_W-1:0] back_rdata;

  assign front_ram_req  = copy_go || (front_grant && !front_head.bypass);
  assign front_ram_line = copy_go ? copy_line : front_head.request.line;

  always_comb begin
    back_ram_req   = 1'b0;
    back_ram_write = 1'b0;
    back_ram_line  = op.line;
    back_ram_wdata = op.wdata;
    if (copy_write_q) begin
      back_ram_req   = 1'b1;
      back_ram_write = 1'b1;
      back_ram_line  = copy_write_line_q;
      back_ram_wdata = copy_data_q;
    end else if (rmw_q == RMW_WRITE) begin
      back_ram_req   = 1'b1;
      back_ram_write = 1'b1;
      back_ram_wdata = merged_q;
    end else if (op_issue) begin
      back_ram_req   = 1'b1;
      back_ram_write = op.write && !op_partial;
    end
  end

  assign front_rdata = ram_rdata[front_q];
  assign back_rdata  = ram_rdata[!front_q];

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic                 req;
    logic                 write;
    logic [LineWidth-1:0] line;
    logic [   LINE_W-1:0] wdata;

    always_comb begin
      if (clearing_q) begin
        req   = 1'b1;
        write = 1'b1;
        line  = clear_line_q;
        wdata = '0;
      end else if (front_q == 1'(b)) begin
        req   = front_ram_req;
        write = 1'b0;
        line  = front_ram_line;
        wdata = '0;
      end else begin
        req   = back_ram_req;
        write = back_ram_write;
        line  = back_ram_line;
        wdata = back_ram_wdata;
      end
    end

    bdc_ram_sp #(
        .DEPTH(Lines),
        .WIDTH(LINE_W)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .req  (req),
        .write(write),
        .addr (line),
        .wdata(wdata),
        .rdata(ram_rdata[b])
    );
  end

  // read-modify-write and copy data
  logic front_bypass_q;
  logic [LineWidth-1:0] front_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_q             <= RMW_IDLE;
      copy_read_q       <= 1'b0;
      copy_read_line_q  <= '0;
      copy_write_q      <= 1'b0;
      copy_write_line_q <= '0;
      back_read_q       <= 1'b0;
      front_read_q      <= 1'b0;
      front_bypass_q    <= 1'b0;
      front_line_q      <= '0;
      back_rsp_valid    <= 1'b0;
      front_rsp_valid   <= 1'b0;
      front_rsp_bypass  <= 1'b0;
      front_rsp_line    <= '0;
    end else begin
      copy_read_q <= copy_go;
      if (copy_go) begin
        copy_read_line_q <= copy_line;
      end
      copy_write_q <= copy_read_q;
      copy_write_line_q <= copy_read_line_q;

      case (rmw_q)
        RMW_IDLE:  if (op_issue && op_partial) rmw_q <= RMW_MERGE;
        RMW_MERGE: rmw_q <= RMW_WRITE;
        default:   rmw_q <= RMW_IDLE;
      endcase

      back_read_q <= op_issue && !op.write;
      back_rsp_valid <= back_read_q;
      front_read_q <= front_grant;
      front_bypass_q <= front_head.bypass;
      front_line_q <= front_head.request.line;
      front_rsp_valid <= front_read_q;
      front_rsp_bypass <= front_bypass_q;
      front_rsp_line <= front_line_q;
    end
  end

  // data registers are not reset
  always_ff @(posedge clk) begin
    if (copy_read_q) begin
      copy_data_q <= front_rdata;
    end
    if (rmw_q == RMW_MERGE) begin
      merged_q <= (back_rdata & ~byte_mask(op.strobe)) | (op.wdata & byte_mask(op.strobe));
    end
    if (back_read_q) begin
      back_rsp.rdata <= back_rdata;
    end
    if (front_read_q) begin
      front_rsp.rdata <= front_bypass_q ? '0 : front_rdata;
    end
  end

  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  // copy progress: one line per two cycles under full contention
  localparam int unsigned CopyBound = 2 * Lines + 2 * Words + 16;

  int unsigned copy_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_cycles_q <= 0;
    end else if (!copy_busy) begin
      copy_cycles_q <= 0;
    end else begin
      copy_cycles_q <= copy_cycles_q + 1;
    end
  end

  initial begin
    assert (Lines % WordBits == 0 && Lines <= (1 << LineWidth))
    else $fatal(1, "bdc_image_banks: lines must fill whole words of the copy map");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   back_req_valid && !back_req_ready |=> back_req_valid && $stable(
      back_req
  ))
  else $error("bdc_image_banks: back request withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n)
                   front_req_valid && !front_req_ready |=>
                   front_req_valid && $stable(
      front_req
  ) && $stable(
      front_req_bypass
  ))
  else $error("bdc_image_banks: front request withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) front_req_valid |-> !front_req.write)
  else $error("bdc_image_banks: write on the front bank");

  assert property (@(posedge clk) disable iff (!rst_n)
                   swap_go |-> !front_ram_req && !back_ram_req && !back_read_q && !front_read_q)
  else $error("bdc_image_banks: bank accessed while it swaps");

  assert property (@(posedge clk) disable iff (!rst_n) op_issue |-> !pending_q[op.line])
  else $error("bdc_image_banks: client reached a line before its copy");

  assert property (@(posedge clk) disable iff (!rst_n) !(copy_write_q && rmw_q == RMW_WRITE))
  else $error("bdc_image_banks: copy and merge write collide");

  assert property (@(posedge clk) disable iff (!rst_n)
                   copy_go && copy_first |-> !(claim_load && claim_line_q == copy_line))
  else $error("bdc_image_banks: line copied twice");

  assert property (@(posedge clk) disable iff (!rst_n) copy_cycles_q <= CopyBound)
  else $error("bdc_image_banks: copy did not finish within %0d cycles", CopyBound);

  assert property (@(posedge clk) disable iff (!rst_n) clearing_q |-> !back_req_ready &&
                   !front_req_ready)
  else $error("bdc_image_banks: request taken during the clear");
`endif

endmodule
