module bdc_regs_error_log #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type error_t = bdc_pkg::bdc_error_t,
    parameter int unsigned SOURCES = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // register access
    input  logic                       access_valid,
    input  logic                       access_write,
    input  logic   [              5:0] access_word,
    // only the command bits of ERR_CTRL are taken
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic   [             31:0] access_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       done,
    output logic   [             31:0] rdata,
    output logic                       error,
    // records, any number in one cycle
    input  logic   [bdc_pkg::NS_W-1:0] now_ns,
    input  logic   [      SOURCES-1:0] record_valid,
    input  error_t                     record        [SOURCES],
    // interrupt causes
    output logic                       logged_cause,
    output logic                       overflow_cause
);

  import bdc_pkg::*;

  localparam int unsigned Depth = Cfg.error_log_depth;
  localparam int unsigned PointerWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned RankWidth = $clog2(SOURCES + 1);

  localparam logic [5:0] WordPop = 6'd0;
  localparam logic [5:0] WordTimeLo = 6'd1;
  localparam logic [5:0] WordTimeHi = 6'd2;
  localparam logic [5:0] WordCount = 6'd3;
  localparam logic [5:0] WordDropped = 6'd4;
  localparam logic [5:0] WordCtrl = 6'd5;

  // input stage
  logic   [SOURCES-1:0] arrive_q;
  error_t               arrive_record_q[SOURCES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_q <= '0;
      for (int s = 0; s < SOURCES; s++) begin
        arrive_record_q[s] <= '0;
      end
    end else begin
      arrive_q <= record_valid;
      for (int s = 0; s < SOURCES; s++) begin
        if (record_valid[s]) begin
          arrive_record_q[s] <= record[s];
        end
      end
    end
  end

  // Each arriving record takes the slot after those of the lower-numbered
  // sources, so every record of one cycle is written at once.
  logic [RankWidth-1:0] rank[SOURCES];
  logic [RankWidth-1:0] arrivals;

  always_comb begin
    logic [RankWidth-1:0] running;
    running = '0;
    for (int s = 0; s < SOURCES; s++) begin
      rank[s] = running;
      running = running + RankWidth'(arrive_q[s]);
    end
    arrivals = running;
  end

  // log state
  error_t                    entries_q       [Depth];
  logic   [PointerWidth-1:0] read_pointer_q;
  logic   [PointerWidth-1:0] write_pointer_q;
  logic   [  CountWidth-1:0] count_q;
  logic                      overflow_q;
  logic   [            15:0] dropped_q;
  logic   [        NS_W-1:0] popped_time_q;

  // register side
  logic                      pop;
  logic                      flush;
  logic                      clear_overflow;
  logic                      refused;

  assign refused = access_write ? access_word != WordCtrl : access_word > WordCtrl;
  assign pop = access_valid && !access_write && access_word == WordPop && count_q != '0;
  assign flush = access_valid && access_write && access_word == WordCtrl && access_wdata[1];
  assign clear_overflow = access_valid && access_write && access_word == WordCtrl &&
      access_wdata[0];

  // room for this cycle's arrivals, a pop in the same cycle included
  logic [CountWidth-1:0] held;
  logic [CountWidth-1:0] room;
  logic [RankWidth-1:0]  accepted;
  logic [RankWidth-1:0]  lost;
  logic [SOURCES-1:0]    accept;

  assign held = flush ? '0 : count_q - CountWidth'(pop);
  assign room = CountWidth'(Depth) - held;

  always_comb begin
    accept = '0;
    for (int s = 0; s < SOURCES; s++) begin
      accept[s] = arrive_q[s] && CountWidth'(rank[s]) < room;
    end
    accepted = CountWidth'(arrivals) > room ? RankWidth'(room) : arrivals;
    lost = arrivals - accepted;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < Depth; e++) begin
        entries_q[e] <= '0;
      end
      read_pointer_q <= '0;
      write_pointer_q <= '0;
      count_q <= '0;
    end else begin
      // Ranks are widened before they are cut to the pointer width, because
      // the two widths can be equal for some numbers of sources.
      for (int s = 0; s < SOURCES; s++) begin
        if (accept[s]) begin
          entries_q[write_pointer_q+PointerWidth'(32'(rank[s]))] <= arrive_record_q[s];
          entries_q[write_pointer_q+PointerWidth'(32'(rank[s]))].time_ns <= now_ns;
        end
      end
      write_pointer_q <= write_pointer_q + PointerWidth'(32'(accepted));
      if (flush) begin
        read_pointer_q <= write_pointer_q;
      end else if (pop) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
      count_q <= held + CountWidth'(accepted);
    end
  end

  // overflow and dropped count
  logic [16:0] dropped_sum;

  assign dropped_sum = {1'b0, dropped_q} + 17'(lost);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= 1'b0;
      dropped_q <= '0;
      logged_cause <= 1'b0;
      overflow_cause <= 1'b0;
    end else begin
      logged_cause   <= arrivals != '0;
      overflow_cause <= lost != '0;
      if (lost != '0) begin
        overflow_q <= 1'b1;
        dropped_q  <= dropped_sum[16] ? '1 : dropped_sum[15:0];
      end else if (clear_overflow) begin
        overflow_q <= 1'b0;
        dropped_q  <= '0;
      end
    end
  end

  // read mux
  error_t head;

  assign head = entries_q[read_pointer_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
      rdata <= '0;
      error <= 1'b0;
      popped_time_q <= '0;
    end else begin
      done  <= access_valid;
      error <= access_valid && refused;
      rdata <= '0;
      if (pop) begin
        popped_time_q <= head.time_ns;
      end
      if (access_valid && !access_write && !refused) begin
        case (access_word)
          WordPop: begin
            if (count_q != '0) begin
              rdata <= {1'b1, 5'd0, head.tag, 3'd0, head.ring, 2'd0, head.port, head.code};
            end
          end
          WordTimeLo: rdata <= popped_time_q[31:0];
          WordTimeHi: rdata <= popped_time_q[63:32];
          WordCount: rdata <= {15'd0, overflow_q, 16'd0} | 32'(count_q);
          WordDropped: rdata <= {16'd0, dropped_q};
          default: rdata <= '0;
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= CountWidth'(Depth))
  else $error("bdc_regs_error_log: count past the depth");

  assert property (@(posedge clk) disable iff (!rst_n)
                   write_pointer_q - read_pointer_q == PointerWidth'(count_q))
  else $error("bdc_regs_error_log: pointers and count disagree");

  // nothing is lost while there is room
  assert property (@(posedge clk) disable iff (!rst_n) CountWidth'(arrivals) <= room |-> lost == '0)
  else $error("bdc_regs_error_log: record dropped with room left");

  assert property (@(posedge clk) disable iff (!rst_n) accepted + lost == arrivals)
  else $error("bdc_regs_error_log: records neither kept nor counted");
`endif

endmodule
