module bdc_async_fifo_agent #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned STAGES = 2,
    // zero draws the half period from the seed
    parameter realtime WR_HALF_PERIOD = 4.0,
    parameter realtime RD_HALF_PERIOD = 1.0415,
    parameter int unsigned STREAM = 0
) (
    input  int   seed,
    input  logic stop,
    output int   transfers,
    output int   side_resets,
    output int   short_resets,
    output int   first_cycle_writes,
    output int   flush_checks,
    output int   normal_checks,
    output int   lost_words,
    output int   errors,
    output logic drained
);

  `include "bdc_common_tb_random.svh"

  typedef logic [WIDTH-1:0] word_t;
  localparam int unsigned CountWidth = $clog2(DEPTH) + 1;

  // bounds of the reset contract, in rising edges of a side's own clock
  localparam longint FlushEdges = longint'(STAGES) + 2;
  localparam int unsigned ReleaseEdges = 4 * STAGES + 12;

  // Short gaps between resets stay within 2 x STAGES + 8 periods of the
  // slower clock, so that a second reset often falls while the other side
  // still answers the first.
  localparam int unsigned ShortGapPeriods = 2 * STAGES + 8;

  // reset edges are kept this far from every clock edge, because an edge
  // that meets a clock edge in one simulation step is a race
  localparam realtime EdgeMargin = 0.010;
  localparam int unsigned PrintLimit = 8;

  logic                   wr_clk;
  logic                   wr_rst_n;
  logic                   in_valid;
  logic                   in_ready;
  word_t                  in_data;
  logic  [CountWidth-1:0] wr_count;
  logic                   rd_clk;
  logic                   rd_rst_n;
  logic                   out_valid;
  logic                   out_ready;
  word_t                  out_data;
  logic  [CountWidth-1:0] rd_count;

  bdc_async_fifo #(
      .data_t(word_t),
      .DEPTH (DEPTH),
      .STAGES(STAGES)
  ) u_dut (
      .wr_clk   (wr_clk),
      .wr_rst_n (wr_rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .wr_count (wr_count),
      .rd_clk   (rd_clk),
      .rd_rst_n (rd_rst_n),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .rd_count (rd_count)
  );

  // a word written and not yet taken; may_lose marks a word that a reset
  // allows to be lost
  typedef struct {
    longint  index;
    word_t   data;
    bit      may_lose;
    bit      normal;
    realtime offer_by;
  } record_t;

  record_t            stored      [$];
  longint             next_write;
  realtime            taken_at    [$];
  logic        [63:0] key;

  logic        [31:0] wr_state;
  logic        [31:0] rd_state;
  logic        [31:0] reset_state;
  logic        [31:0] clock_state;
  int unsigned        in_rate;
  int unsigned        out_rate;
  int unsigned        printed     [string];
  bit                 armed;

  // clocks
  realtime            wr_half;
  realtime            rd_half;
  realtime            wr_phase;
  realtime            rd_phase;
  bit                 clocks_set;

  // the first few failures of each check are printed, all are counted
  function automatic void fault(string kind, string message);
    errors++;
    if (!printed.exists(kind)) printed[kind] = 0;
    if (printed[kind] < PrintLimit) begin
      printed[kind]++;
      $error("async fifo %0d at %0.3f ns: %s", STREAM, $realtime, message);
    end
  endfunction

  // each index has its own word, so a torn or repeated word matches no
  // index that may come next
  function automatic word_t encode(longint index);
    logic [63:0] value;
    value = (64'(index) * 64'h9e37_79b9_7f4a_7c15) ^ key;
    return word_t'(value);
  endfunction

  function automatic real fraction(ref logic [31:0] state);
    return real'(tb_random(state) % 1000) / 1000.0;
  endfunction

  initial begin
    wr_clk = 1'b0;
    rd_clk = 1'b0;
    clocks_set = 1'b0;
    wait (seed != 0);
    clock_state = tb_seed(seed, 2 * STREAM + 60);
    wr_half = WR_HALF_PERIOD > 0.0 ? WR_HALF_PERIOD :
        0.6 + real'(tb_random(clock_state) % 5001) / 1000.0;
    rd_half = RD_HALF_PERIOD > 0.0 ? RD_HALF_PERIOD :
        0.6 + real'(tb_random(clock_state) % 5001) / 1000.0;
    wr_phase = 0.1 + wr_half * fraction(clock_state);
    rd_phase = 0.1 + rd_half * fraction(clock_state);
    clocks_set = 1'b1;
  end

  // Every delay below is computed at run time, never zero.
  /* verilator lint_off ZERODLY */

  // edges on their ideal times, so that rounding never accumulates
  initial begin
    longint k;
    wait (clocks_set);
    k = 0;
    forever begin
      #(wr_phase + real'(k) * wr_half - $realtime);
      wr_clk = !wr_clk;
      k++;
    end
  end

  initial begin
    longint k;
    wait (clocks_set);
    k = 0;
    forever begin
      #(rd_phase + real'(k) * rd_half - $realtime);
      rd_clk = !rd_clk;
      k++;
    end
  end

  function automatic bit near_clock(realtime at, realtime phase, realtime half);
    real position;
    real part;
    position = (at - phase) / half;
    part = position - $floor(position);
    return part * half < EdgeMargin || (1.0 - part) * half < EdgeMargin;
  endfunction

  function automatic realtime safe_time(realtime at);
    realtime moved;
    moved = $floor(at * 1000.0 + 0.5) / 1000.0;
    while (near_clock(
        moved, wr_phase, wr_half
    ) || near_clock(
        moved, rd_phase, rd_half
    ))
    moved += 0.007;
    return moved;
  endfunction

  initial begin
    transfers = 0;
    side_resets = 0;
    short_resets = 0;
    first_cycle_writes = 0;
    flush_checks = 0;
    normal_checks = 0;
    lost_words = 0;
    errors = 0;
    next_write = 0;
    in_rate = 50;
    out_rate = 50;
    wait (seed != 0);
    wr_state = tb_seed(seed, 2 * STREAM);
    rd_state = tb_seed(seed, 2 * STREAM + 1);
    reset_state = tb_seed(seed, 2 * STREAM + 40);
    key = {tb_random(reset_state), tb_random(reset_state)};
  end

  // resets

  task automatic pulse(bit read_side, realtime fall_at, realtime rise_at);
    #(fall_at - $realtime);
    if (read_side) rd_rst_n = 1'b0;
    else wr_rst_n = 1'b0;
    #(rise_at - $realtime);
    if (read_side) rd_rst_n = 1'b1;
    else wr_rst_n = 1'b1;
  endtask

  // length of one reset: shorter than one period of either clock, a few
  // periods of the slower one, or many
  function automatic realtime reset_length(int unsigned kind);
    realtime shortest;
    realtime longest;
    shortest = 2.0 * (wr_half < rd_half ? wr_half : rd_half);
    longest  = 2.0 * (wr_half > rd_half ? wr_half : rd_half);
    case (kind)
      0: return 0.05 + (shortest - 0.12) * fraction(reset_state);
      1: return longest * (1.0 + 3.0 * fraction(reset_state));
      default: return longest * real'(5 + tb_random(reset_state) % 36);
    endcase
  endfunction

  // resets of each side alone and of both, falling and rising at random
  // phases between clock edges
  initial begin
    realtime slowest;
    realtime shortest;
    realtime first_fall;
    realtime falls[2];
    realtime rises[2];
    // Resets fall after time zero, so a random start state sees the edge.
    // A reset net inside the FIFO may start low and then see no edge, so
    // the first reset is judged only once clock edges have passed.
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;
    armed = 1'b0;
    #0.01;
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    wait (clocks_set && seed != 0);
    slowest  = 2.0 * (wr_half > rd_half ? wr_half : rd_half);
    shortest = 2.0 * (wr_half < rd_half ? wr_half : rd_half);
    #(10.0 * slowest);
    if (in_ready !== 1'b0 || wr_count !== '0 || out_valid !== 1'b0 || rd_count !== '0)
      fault("start", $sformatf(
            "in_ready %b wr_count %0d out_valid %b rd_count %0d at the end of the first reset",
            in_ready,
            wr_count,
            out_valid,
            rd_count
            ));
    armed = 1'b1;
    first_fall = $realtime;
    rises[0] = safe_time(first_fall + slowest * fraction(reset_state));
    rises[1] = safe_time(first_fall + slowest * fraction(reset_state));
    fork
      begin
        #(rises[0] - $realtime);
        wr_rst_n = 1'b1;
      end
      begin
        #(rises[1] - $realtime);
        rd_rst_n = 1'b1;
      end
    join

    while (!stop) begin
      int unsigned choice;
      int unsigned first_side;
      realtime start;
      realtime gap;
      if (tb_random(reset_state) % 5 == 0)
        gap = slowest * real'(1 + tb_random(reset_state) % ShortGapPeriods);
      else gap = slowest * real'(60 + tb_random(reset_state) % 540);
      #(gap);
      if (stop) break;

      choice = tb_random(reset_state) % 3;
      first_side = tb_random(reset_state) % 2;
      start = $realtime + slowest * fraction(reset_state);
      for (int side = 0; side < 2; side++) begin
        realtime length;
        length = reset_length(tb_random(reset_state) % 3);
        falls[side] = safe_time(start);
        rises[side] = safe_time(falls[side] + length);
        if ((side == 0 || choice == 2) && rises[side] - falls[side] < shortest) short_resets++;
        start = falls[side] + length * fraction(reset_state);
      end
      in_rate  = tb_random(reset_state) % 4 == 0 ? 100 : tb_random(reset_state) % 101;
      out_rate = tb_random(reset_state) % 4 == 0 ? 100 : tb_random(reset_state) % 101;
      side_resets++;
      case (choice)
        0: pulse(1'b0, falls[0], rises[0]);
        1: pulse(1'b1, falls[0], rises[0]);
        default:
        fork
          pulse(first_side[0], falls[0], rises[0]);
          pulse(!first_side[0], falls[1], rises[1]);
        join
      endcase
    end
  end

  // Words stored when a reset falls may be lost, and so may words taken
  // by the write side before it can know of a read side reset.
  longint wr_edges_after_rd_fall;
  longint rd_edges_after_wr_fall;
  bit     rd_low_at_wr_edge;
  bit     wr_low_at_rd_edge;
  bit     wait_first_write;

  function automatic void reset_fell(bit read_side);
    foreach (stored[i]) stored[i].may_lose = 1'b1;
    if (read_side) wr_edges_after_rd_fall = 0;
    else rd_edges_after_wr_fall = 0;
    wait_first_write = 1'b1;
  endfunction

  initial begin
    wr_edges_after_rd_fall = 1_000_000;
    rd_edges_after_wr_fall = 1_000_000;
    rd_low_at_wr_edge = 1'b0;
    wr_low_at_rd_edge = 1'b0;
    wait_first_write = 1'b0;
  end

  always @(negedge wr_rst_n) reset_fell(1'b0);
  always @(negedge rd_rst_n) reset_fell(1'b1);

  // normal operation: both resets high for the release bound on each clock
  bit      releasing;
  int      wr_high_edges;
  int      rd_high_edges;
  bit      normal;
  realtime normal_since;
  realtime wr_edge_at;
  realtime rd_edge_at;
  realtime wr_fall_at;
  realtime rd_fall_at;

  initial begin
    releasing = 1'b0;
    wr_high_edges = 0;
    rd_high_edges = 0;
    normal = 1'b0;
    normal_since = 0.0;
    wr_edge_at = -1.0;
    rd_edge_at = -1.0;
    wr_fall_at = 0.0;
    rd_fall_at = 0.0;
  end

  always @(negedge wr_rst_n or negedge rd_rst_n) begin
    releasing = 1'b0;
    normal = 1'b0;
  end

  always @(posedge wr_rst_n or posedge rd_rst_n) begin
    if (wr_rst_n && rd_rst_n) begin
      releasing = 1'b1;
      wr_high_edges = 0;
      rd_high_edges = 0;
    end
  end

  function automatic void update_normal();
    if (releasing && !normal && wr_high_edges >= int'(ReleaseEdges)
        && rd_high_edges >= int'(ReleaseEdges)) begin
      normal = 1'b1;
      normal_since = $realtime;
    end
  endfunction

  // words the write side may still count as stored: those not taken or
  // lost, and those taken too recently for the freed space to have crossed
  function automatic int unsigned occupancy();
    realtime lag;
    lag = 2.0 * rd_half + 2.0 * wr_half * real'(STAGES + 2) + 0.05;
    while (taken_at.size() > 0 && taken_at[0] < $realtime - lag) void'(taken_at.pop_front());
    return taken_at.size() + stored.size();
  endfunction

  // write side stimulus on the falling edge; an offered word is held until
  // it is taken
  bit accepted_last;

  always @(negedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      in_valid <= 1'b0;
      in_data  <= '0;
    end else if (!(in_valid && !accepted_last)) begin
      in_valid <= !stop && ((tb_random(wr_state) % 100) < in_rate);
      in_data  <= encode(next_write);
    end
  end

  // write side checks, on the values before the edge
  always @(posedge wr_clk) begin
    wr_edge_at = $realtime;
    accepted_last = 1'b0;
    if (wr_edges_after_rd_fall < 1_000_000) wr_edges_after_rd_fall++;

    // flush: low from FlushEdges edges after rd_rst_n fell until it rises
    if (rd_low_at_wr_edge && wr_edges_after_rd_fall - 1 >= FlushEdges && wr_rst_n) begin
      flush_checks++;
      if (in_ready !== 1'b0)
        fault("flush", $sformatf(
              "in_ready %b after %0d wr_clk edges with rd_rst_n low (fell at %0.3f ns)",
              in_ready,
              wr_edges_after_rd_fall - 1,
              rd_fall_at
              ));
    end

    // normal operation: a word offered is taken when not full
    update_normal();
    if (normal && wr_rst_n && in_valid) begin
      if (occupancy() < DEPTH) begin
        normal_checks++;
        if (in_ready !== 1'b1)
          fault("normal", $sformatf(
                "in_ready %b with %0d words stored of %0d, %0d wr_clk edges after both resets rose",
                in_ready,
                occupancy(),
                DEPTH,
                wr_high_edges
                ));
      end
    end
    if (wr_rst_n && !$isunknown(wr_count) && int'(wr_count) > int'(DEPTH))
      fault("count", $sformatf("wr_count %0d above the depth", wr_count));

    // a word taken
    if (wr_rst_n && in_valid && in_ready === 1'b1) begin
      record_t entry;
      if (in_data !== encode(next_write))
        fault("stimulus", "stimulus offered a word out of sequence");
      entry.index = next_write;
      entry.data = in_data;
      entry.may_lose = 1'b0;
      entry.normal = normal;
      entry.offer_by = $realtime + 2.0 * wr_half + 2.0 * rd_half * real'(STAGES + 2) + 0.01;
      if (!rd_rst_n || wr_edges_after_rd_fall <= FlushEdges) entry.may_lose = 1'b1;
      if (wait_first_write && rd_rst_n) first_cycle_writes++;
      stored.push_back(entry);
      next_write++;
      accepted_last = 1'b1;
    end
    if (wr_rst_n && rd_rst_n && in_ready === 1'b1) wait_first_write = 1'b0;

    rd_low_at_wr_edge = !rd_rst_n;
    if (releasing && wr_high_edges < 1_000_000) wr_high_edges++;
  end

  // read side stimulus
  always @(negedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) out_ready <= 1'b0;
    else out_ready <= stop || ((tb_random(rd_state) % 100) < out_rate);
  end

  // a word taken must be the next word, or come after words that a reset
  // allows to be lost
  function automatic void take(word_t data);
    int found;
    found = -1;
    if ($isunknown(data)) begin
      fault("data", $sformatf("out_data %h unknown while taken", data));
      return;
    end
    for (int j = 0; j < stored.size(); j++) begin
      if (j > 0 && !stored[j-1].may_lose) break;
      if (stored[j].data === data) begin
        found = j;
        break;
      end
    end
    if (found < 0) begin
      if (stored.size() == 0) fault("data", $sformatf("word %h taken with nothing written", data));
      else
        fault("data", $sformatf(
              "word %h taken, expected %h (word %0d)%s",
              data,
              stored[0].data,
              stored[0].index,
              stored[0].may_lose ? " or a later one after words lost to a reset" : ""
              ));
      if (stored.size() > 0) void'(stored.pop_front());
      return;
    end
    for (int k = 0; k < found; k++) begin
      void'(stored.pop_front());
      lost_words++;
    end
    void'(stored.pop_front());
    taken_at.push_back($realtime);
    transfers++;
  endfunction

  // read side checks, on the values before the edge
  always @(posedge rd_clk) begin
    rd_edge_at = $realtime;
    if (rd_edges_after_wr_fall < 1_000_000) rd_edges_after_wr_fall++;

    // flush: nothing offered from FlushEdges edges after wr_rst_n fell until it rises
    if (wr_low_at_rd_edge && rd_edges_after_wr_fall - 1 >= FlushEdges && rd_rst_n) begin
      flush_checks++;
      if (out_valid !== 1'b0)
        fault("flush", $sformatf(
              "out_valid %b after %0d rd_clk edges with wr_rst_n low (fell at %0.3f ns)",
              out_valid,
              rd_edges_after_wr_fall - 1,
              wr_fall_at
              ));
    end

    // normal operation: a stored word is offered within the crossing latency
    update_normal();
    if (normal && rd_rst_n && out_valid !== 1'b1) begin
      int first;
      first = -1;
      foreach (stored[i]) if (first < 0 && !stored[i].may_lose) first = i;
      if (first >= 0 && stored[first].normal) begin
        normal_checks++;
        if ($realtime > stored[first].offer_by)
          fault("normal", $sformatf(
                "word %0d written %0.3f ns ago not offered (out_valid %b)",
                stored[first].index,
                $realtime - stored[first].offer_by + 2.0 * wr_half + 2.0 * rd_half * real'(STAGES + 2),
                out_valid
                ));
      end
    end
    if (rd_rst_n && !$isunknown(rd_count) && int'(rd_count) > int'(DEPTH))
      fault("count", $sformatf("rd_count %0d above the depth", rd_count));

    if (rd_rst_n && out_valid === 1'b1 && out_ready) take(out_data);
    else if (rd_rst_n && armed && $isunknown(out_valid))
      fault("valid", "out_valid unknown out of reset");

    wr_low_at_rd_edge = !wr_rst_n;
    if (releasing && rd_high_edges < 1_000_000) rd_high_edges++;
  end

  // Outside its own reset a side changes its outputs only at a rising edge
  // of its own clock. The read side's word counts only while offered.
  always @(in_ready or wr_count) begin
    if (armed && wr_rst_n === 1'b1 && $realtime != wr_edge_at)
      fault("edge", $sformatf(
            "in_ready %b wr_count %0d changed between rising edges of wr_clk (wr_rst_n high, rd_rst_n %b)",
            in_ready,
            wr_count,
            rd_rst_n
            ));
  end

  // A reset edge and the outputs it clears share one simulation step in
  // either order, so a value under reset is judged a picosecond later.
  always @(in_ready or wr_count) begin
    if (armed && wr_rst_n === 1'b0) begin
      #0.001;
      if (wr_rst_n === 1'b0 && (in_ready !== 1'b0 || wr_count !== '0))
        fault("own reset", $sformatf(
              "in_ready %b wr_count %0d while wr_rst_n is low", in_ready, wr_count));
    end
  end

  always @(out_valid or rd_count) begin
    if (armed && rd_rst_n === 1'b1 && $realtime != rd_edge_at)
      fault("edge", $sformatf(
            "out_valid %b rd_count %0d changed between rising edges of rd_clk (rd_rst_n high, wr_rst_n %b)",
            out_valid,
            rd_count,
            wr_rst_n
            ));
  end

  always @(out_valid or rd_count) begin
    if (armed && rd_rst_n === 1'b0) begin
      #0.001;
      if (rd_rst_n === 1'b0 && (out_valid !== 1'b0 || rd_count !== '0))
        fault("own reset", $sformatf(
              "out_valid %b rd_count %0d while rd_rst_n is low", out_valid, rd_count));
    end
  end

  always @(out_data) begin
    if (armed && rd_rst_n === 1'b1 && $realtime != rd_edge_at && out_valid !== 1'b0)
      fault("edge", $sformatf(
            "out_data changed to %h between rising edges of rd_clk while offered (wr_rst_n %b)",
            out_data,
            wr_rst_n
            ));
  end

  // own reset: outputs cleared from the instant it falls
  always @(negedge wr_rst_n) begin
    wr_fall_at = $realtime;
    #0.001;
    if (armed && !wr_rst_n && (in_ready !== 1'b0 || wr_count !== '0))
      fault("own reset", $sformatf(
            "in_ready %b wr_count %0d just after wr_rst_n fell", in_ready, wr_count));
  end

  always @(negedge rd_rst_n) begin
    rd_fall_at = $realtime;
    #0.001;
    if (armed && !rd_rst_n && (out_valid !== 1'b0 || rd_count !== '0))
      fault("own reset", $sformatf(
            "out_valid %b rd_count %0d just after rd_rst_n fell", out_valid, rd_count));
  end

  // drained: every word that must arrive has arrived
  always @(posedge rd_clk) begin
    bit waiting;
    waiting = 1'b0;
    foreach (stored[i]) if (!stored[i].may_lose) waiting = 1'b1;
    drained <= !waiting && out_valid === 1'b0 && wr_rst_n && rd_rst_n;
  end

  /* verilator lint_on ZERODLY */

endmodule
