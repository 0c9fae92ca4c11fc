module bdc_async_fifo_reset_agent #(
    parameter int unsigned DEPTH = 8,
    parameter realtime WR_HALF_PERIOD = 4.0,
    parameter realtime RD_HALF_PERIOD = 1.0415,
    parameter int unsigned STREAM = 0
) (
    input  int   seed,
    input  logic stop,
    output int   transfers,
    output int   resets,
    output int   short_resets,
    output int   errors
);

  `include "bdc_common_tb_random.svh"

  localparam int unsigned Stages = 2;
  localparam int unsigned CountWidth = $clog2(DEPTH) + 1;
  // entry bound of the flush, and the time after both resets from which the fifo works normally
  localparam int unsigned EntryEdges = Stages + 2;
  localparam int unsigned NormalEdges = 4 * Stages + 12;

  typedef logic [31:0] word_t;

  logic                  wr_clk;
  logic                  wr_rst_n;
  logic                  in_valid;
  logic                  in_ready;
  word_t                 in_data;
  logic [CountWidth-1:0] wr_count;
  logic                  rd_clk;
  logic                  rd_rst_n;
  logic                  out_valid;
  logic                  out_ready;
  word_t                 out_data;
  logic [CountWidth-1:0] rd_count;

  bdc_async_fifo #(
      .data_t(word_t),
      .DEPTH (DEPTH),
      .STAGES(Stages)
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

  logic    [31:0] wr_state;
  logic    [31:0] rd_state;
  logic    [31:0] reset_state;
  word_t          next_word;
  word_t          last_read;
  logic           read_any;
  realtime        write_time          [word_t];
  realtime        last_fall;
  realtime        wr_edge_time;
  realtime        rd_edge_time;
  realtime        wr_fall_time;
  realtime        rd_fall_time;
  int unsigned    wr_edges_other_low;
  int unsigned    rd_edges_other_low;
  int unsigned    wr_edges_quiet;
  logic           wr_fall_seen;
  logic           wr_was_empty;
  logic           rd_fall_seen;
  int unsigned    rd_edges_quiet;
  int unsigned    in_rate;
  int unsigned    out_rate;

  // edge counts of entry and release, for the unit's document; the flush
  // state is read inside the fifo only to measure them
  int unsigned wr_entry_edges;
  int unsigned rd_entry_edges;
  int unsigned wr_entry_max;
  int unsigned rd_entry_max;
  int unsigned wr_release_edges;
  int unsigned rd_release_edges;
  int unsigned wr_release_max;
  int unsigned rd_release_max;
  logic        wr_entry_open;
  logic        rd_entry_open;
  logic        wr_release_open;
  logic        rd_release_open;

  initial begin
    wr_entry_max = 0;
    rd_entry_max = 0;
    wr_release_max = 0;
    rd_release_max = 0;
    wr_entry_open = 1'b0;
    rd_entry_open = 1'b0;
    wr_release_open = 1'b0;
    rd_release_open = 1'b0;
  end

  // the write side's entry after a read reset alone, and the reverse
  always @(negedge rd_rst_n) if (wr_rst_n) {wr_entry_open, wr_entry_edges} = {1'b1, 32'd0};
  always @(negedge wr_rst_n) if (rd_rst_n) {rd_entry_open, rd_entry_edges} = {1'b1, 32'd0};

  always @(posedge wr_clk) begin
    if (wr_entry_open) begin
      wr_entry_edges++;
      if (u_dut.wr_flush) begin
        wr_entry_open = 1'b0;
        if (wr_entry_edges > wr_entry_max) wr_entry_max = wr_entry_edges;
      end
    end
    if (wr_release_open) begin
      wr_release_edges++;
      if (!wr_rst_n || !rd_rst_n) wr_release_open = 1'b0;
      else if (!u_dut.wr_flush) begin
        wr_release_open = 1'b0;
        if (wr_release_edges > wr_release_max) wr_release_max = wr_release_edges;
      end
    end
  end

  always @(posedge rd_clk) begin
    if (rd_entry_open) begin
      rd_entry_edges++;
      if (u_dut.rd_flush) begin
        rd_entry_open = 1'b0;
        if (rd_entry_edges > rd_entry_max) rd_entry_max = rd_entry_edges;
      end
    end
    if (rd_release_open) begin
      rd_release_edges++;
      if (!wr_rst_n || !rd_rst_n) rd_release_open = 1'b0;
      else if (!u_dut.rd_flush) begin
        rd_release_open = 1'b0;
        if (rd_release_edges > rd_release_max) rd_release_max = rd_release_edges;
      end
    end
  end

  // release counted from the rise of the later reset
  always @(posedge wr_rst_n or posedge rd_rst_n) begin
    if (wr_rst_n && rd_rst_n && seed != 0) begin
      {wr_release_open, wr_release_edges} = {1'b1, 32'd0};
      {rd_release_open, rd_release_edges} = {1'b1, 32'd0};
    end
  end

  final
    $display(
        "async fifo reset %0d: flush entry at most %0d write and %0d read edges, release at most %0d write and %0d read edges",
        STREAM, wr_entry_max, rd_entry_max, wr_release_max, rd_release_max);

  task automatic fail(input string message);
    errors++;
    $error("async fifo reset %0d: %s", STREAM, message);
  endtask

  initial begin
    wr_clk = 1'b0;
    #(WR_HALF_PERIOD / 3);
    forever #(WR_HALF_PERIOD) wr_clk = !wr_clk;
  end

  initial begin
    rd_clk = 1'b0;
    forever #(RD_HALF_PERIOD) rd_clk = !rd_clk;
  end

  initial begin
    transfers = 0;
    resets = 0;
    short_resets = 0;
    errors = 0;
    next_word = 0;
    last_read = 0;
    read_any = 1'b0;
    last_fall = 0.0;
    wr_edge_time = -1.0;
    rd_edge_time = -1.0;
    wr_fall_time = 0.0;
    rd_fall_time = 0.0;
    wr_edges_other_low = 0;
    rd_edges_other_low = 0;
    wr_edges_quiet = 0;
    wr_fall_seen = 1'b1;
    rd_fall_seen = 1'b1;
    rd_edges_quiet = 0;
    in_rate = 60;
    out_rate = 60;
    wait (seed != 0);
    wr_state = tb_seed(seed, 60 + 3 * STREAM);
    rd_state = tb_seed(seed, 61 + 3 * STREAM);
    reset_state = tb_seed(seed, 62 + 3 * STREAM);
  end

  // resets of each side alone and of both, some far shorter than either clock period
  initial begin
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;
    #0.01;
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    wait (seed != 0);
    #(20 * WR_HALF_PERIOD);
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;
    while (!stop) begin
      int unsigned choice;
      bit          short_pulse;
      repeat (60 + tb_random(reset_state) % 400) @(posedge rd_clk);
      if (stop) break;
      choice = tb_random(reset_state) % 3;
      short_pulse = tb_random(reset_state) % 2 == 0;
      repeat (1 + tb_random(reset_state) % 40) #0.037;
      if (choice != 1) wr_rst_n = 1'b0;
      if (choice != 0) rd_rst_n = 1'b0;
      resets++;
      in_rate  = tb_random(reset_state) % 101;
      out_rate = tb_random(reset_state) % 101;
      if (short_pulse) begin
        short_resets++;
        #(0.3);
      end else begin
        repeat (1 + tb_random(reset_state) % 12) @(posedge wr_clk);
        repeat (1 + tb_random(reset_state) % 40) #0.037;
      end
      wr_rst_n = 1'b1;
      rd_rst_n = 1'b1;
    end
  end

  // a reset between two edges of a side restarts its count of quiet edges too
  always @(negedge wr_rst_n) begin
    last_fall = $realtime;
    wr_fall_time = $realtime;
    wr_fall_seen = 1'b1;
    rd_fall_seen = 1'b1;
  end

  always @(negedge rd_rst_n) begin
    last_fall = $realtime;
    rd_fall_time = $realtime;
    wr_fall_seen = 1'b1;
    rd_fall_seen = 1'b1;
  end

  // each side changes only at its own rising edge, or when its own reset falls
  always @(posedge wr_clk) wr_edge_time = $realtime;
  always @(posedge rd_clk) rd_edge_time = $realtime;

  always @(in_ready or wr_count) begin
    if ($realtime > 1.0 && $realtime != wr_edge_time && $realtime != wr_fall_time)
      fail($sformatf("write side changed at %0.3f ns, off its clock", $realtime));
    if (!wr_rst_n && (in_ready !== 1'b0 || wr_count !== '0))
      fail("write side offers space in its own reset");
  end

  always @(out_valid or rd_count or out_data) begin
    if ($realtime > 1.0 && $realtime != rd_edge_time && $realtime != rd_fall_time)
      fail($sformatf("read side changed at %0.3f ns, off its clock", $realtime));
    if (!rd_rst_n && (out_valid !== 1'b0 || rd_count !== '0))
      fail("read side offers a word in its own reset");
  end

  // write side: numbered words, so loss, order and duplicates show
  always @(negedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      in_valid <= 1'b0;
    end else if (!(in_valid && !in_ready)) begin
      in_valid <= !stop && (tb_random(wr_state) % 100) < in_rate;
    end
  end

  assign in_data = next_word;

  always @(posedge wr_clk) begin
    if (wr_fall_seen || !wr_rst_n || !rd_rst_n) wr_edges_quiet = 0;
    wr_fall_seen = 1'b0;
    wr_edges_other_low <= rd_rst_n ? 0 : wr_edges_other_low + 1;
    if (wr_rst_n && wr_edges_other_low >= EntryEdges && in_ready)
      fail("write side takes words while the read side is known to be in reset");
    // in_ready is registered, so it follows space freed one edge late
    wr_was_empty <= wr_count == '0;
    if (wr_edges_quiet >= NormalEdges && rd_edges_quiet >= NormalEdges && wr_was_empty &&
        wr_count == '0 && !in_ready) begin
      fail($sformatf("empty fifo refuses a word %0d write and %0d read edges after both resets",
                     wr_edges_quiet, rd_edges_quiet));
    end
    wr_edges_quiet++;
    if (wr_rst_n && in_valid && in_ready) begin
      write_time[next_word] = $realtime;
      next_word <= next_word + 1;
    end
  end

  // read side
  always @(negedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) out_ready <= 1'b0;
    else out_ready <= stop || (tb_random(rd_state) % 100) < out_rate;
  end

  always @(posedge rd_clk) begin
    if (rd_fall_seen || !wr_rst_n || !rd_rst_n) rd_edges_quiet = 0;
    rd_fall_seen = 1'b0;
    rd_edges_quiet++;
    rd_edges_other_low <= wr_rst_n ? 0 : rd_edges_other_low + 1;
    if (rd_rst_n && rd_edges_other_low >= EntryEdges && out_valid)
      fail("read side offers a word while the write side is known to be in reset");
    if (rd_rst_n && out_valid && out_ready) begin
      if (out_data >= next_word || !write_time.exists(out_data)) begin
        fail($sformatf("word %0d read but never written", out_data));
      end else if (read_any && out_data <= last_read) begin
        fail($sformatf("word %0d read after word %0d", out_data, last_read));
      end else begin
        // a word may be lost only if a reset fell after it was written, or
        // so shortly before that the write side had not yet seen it
        for (word_t skipped = read_any ? last_read + 1 : 0; skipped < out_data; skipped++) begin
          if (write_time.exists(skipped) &&
              write_time[skipped] > last_fall + EntryEdges * 2.0 * WR_HALF_PERIOD)
            fail($sformatf("word %0d lost with no reset near it", skipped));
        end
        last_read <= out_data;
        read_any  <= 1'b1;
        transfers++;
      end
    end
  end

endmodule
