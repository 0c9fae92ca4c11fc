module bdc_ram_agent #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 16,
    parameter bit TWO_PORT = 1'b0,
    parameter int unsigned STREAM = 0
) (
    input  logic clk,
    input  logic rst_n,
    input  int   seed,
    output int   reads,
    output int   collisions,
    output int   errors
);

  `include "bdc_common_tb_random.svh"

  typedef logic [WIDTH-1:0] word_t;
  localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic                  read;
  logic                  write;
  logic  [AddrWidth-1:0] raddr;
  logic  [AddrWidth-1:0] waddr;
  word_t                 wdata;
  word_t                 rdata;
  word_t                 model        [DEPTH];
  logic                  model_written[DEPTH];
  logic                  check_next;
  word_t                 want_next;
  logic  [         31:0] state;

  if (TWO_PORT) begin : g_two_port
    bdc_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk  (clk),
        .rst_n(rst_n),
        .read (read),
        .raddr(raddr),
        .rdata(rdata),
        .write(write),
        .waddr(waddr),
        .wdata(wdata)
    );
  end else begin : g_single_port
    bdc_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk  (clk),
        .rst_n(rst_n),
        .req  (read || write),
        .write(write),
        .addr (write ? waddr : raddr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end

  initial begin
    reads = 0;
    check_next = 1'b0;
    collisions = 0;
    errors = 0;
    for (int i = 0; i < DEPTH; i++) model_written[i] = 1'b0;
    wait (seed != 0);
    state = tb_seed(seed, 20 + STREAM);
  end

  // stimulus on the falling edge, addresses kept inside DEPTH
  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read  <= 1'b0;
      write <= 1'b0;
      raddr <= '0;
      waddr <= '0;
      wdata <= '0;
    end else begin
      logic do_write;
      logic do_read;
      logic [AddrWidth-1:0] address;
      do_write = tb_random(state) % 3 == 0;
      do_read  = tb_random(state) % 2 == 0;
      if (!TWO_PORT && do_write) do_read = 1'b0;
      address = AddrWidth'(tb_random(state) % DEPTH);
      write <= do_write;
      read <= do_read;
      waddr <= address;
      // the two-port RAM often sees a read of the word being written
      raddr <= (TWO_PORT && tb_random(
          state
      ) % 4 == 0) ? address : AddrWidth'(tb_random(
          state
      ) % DEPTH);
      wdata <= word_t'({
        tb_random(state), tb_random(state), tb_random(state), tb_random(state), tb_random(state)
      });
    end
  end

  always @(posedge clk) begin
    if (check_next) begin
      if (rdata !== want_next) begin
        $error("ram %0d: read %h, expected %h", STREAM, rdata, want_next);
        errors++;
      end
      reads++;
    end
    check_next <= 1'b0;
    if (rst_n) begin
      // read data come from before the write of the same edge
      if (read && model_written[raddr]) begin
        check_next <= 1'b1;
        want_next  <= model[raddr];
        if (write && raddr == waddr) collisions++;
      end
      if (write) begin
        model[waddr] <= wdata;
        model_written[waddr] <= 1'b1;
      end
    end
  end

endmodule
