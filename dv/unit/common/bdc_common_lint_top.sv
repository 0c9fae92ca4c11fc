module bdc_common_lint_top (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         other_clk,
    input  logic         other_rst_n,
    input  logic         enable,
    input  logic         write,
    input  logic [ 15:0] address,
    input  logic [127:0] data_in,
    output logic [127:0] image_data,
    output logic [ 63:0] table_data,
    output logic [ 44:0] odd_data,
    output logic [ 49:0] register_data,
    output logic [ 32:0] fifo_data,
    output logic [  9:0] crossing_data,
    output logic [  7:0] count_data,
    output logic [  6:0] status,
    output logic         gated_clk
);

  typedef logic [32:0] word_t;
  typedef logic [9:0] symbol_t;

  logic sync_rst_n;
  logic fifo_ready;
  logic fifo_valid;
  logic small_ready;
  logic small_valid;
  logic crossing_ready;
  logic crossing_valid;
  logic [7:0] small_data;
  logic [7:0] fifo_count;
  logic [3:0] small_count;
  logic [4:0] wr_count;
  logic [4:0] rd_count;

  bdc_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .sync_rst_n(sync_rst_n)
  );

  bdc_sync_bit #(
      .STAGES(3)
  ) u_sync_bit (
      .clk     (clk),
      .rst_n   (sync_rst_n),
      .async_in(enable),
      .sync_out(status[0])
  );

  bdc_sync_gray #(
      .WIDTH(8)
  ) u_sync_gray (
      .src_clk  (other_clk),
      .src_rst_n(other_rst_n),
      .src_count(address[7:0]),
      .dst_clk  (clk),
      .dst_rst_n(sync_rst_n),
      .dst_count(count_data)
  );

  bdc_clock_gate u_clock_gate (
      .clk        (clk),
      .enable     (enable),
      .test_enable(1'b0),
      .gated_clk  (gated_clk)
  );

  // macro sizes, then sizes that stay as flops
  bdc_ram_sp #(
      .DEPTH(1024),
      .WIDTH(128)
  ) u_image (
      .clk  (clk),
      .rst_n(sync_rst_n),
      .req  (enable),
      .write(write),
      .addr (address[9:0]),
      .wdata(data_in),
      .rdata(image_data)
  );

  bdc_ram_sp #(
      .DEPTH(300),
      .WIDTH(45)
  ) u_odd (
      .clk  (clk),
      .rst_n(sync_rst_n),
      .req  (enable),
      .write(write),
      .addr (address[8:0]),
      .wdata(data_in[44:0]),
      .rdata(odd_data)
  );

  bdc_ram_1r1w #(
      .DEPTH(512),
      .WIDTH(64)
  ) u_table (
      .clk  (clk),
      .rst_n(sync_rst_n),
      .read (enable),
      .raddr(address[8:0]),
      .rdata(table_data),
      .write(write),
      .waddr(address[15:7]),
      .wdata(data_in[63:0])
  );

  bdc_ram_1r1w #(
      .DEPTH(64),
      .WIDTH(50)
  ) u_register_file (
      .clk  (clk),
      .rst_n(sync_rst_n),
      .read (enable),
      .raddr(address[5:0]),
      .rdata(register_data),
      .write(write),
      .waddr(address[11:6]),
      .wdata(data_in[49:0])
  );

  bdc_fifo #(
      .data_t      (word_t),
      .DEPTH       (128),
      .FALL_THROUGH(1'b1)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (sync_rst_n),
      .flush    (address[15]),
      .in_valid (enable),
      .in_ready (fifo_ready),
      .in_data  (data_in[32:0]),
      .out_valid(fifo_valid),
      .out_ready(write),
      .out_data (fifo_data),
      .count    (fifo_count)
  );

  bdc_fifo #(
      .DEPTH(8)
  ) u_small_fifo (
      .clk      (clk),
      .rst_n    (sync_rst_n),
      .flush    (1'b0),
      .in_valid (write),
      .in_ready (small_ready),
      .in_data  (data_in[127:120]),
      .out_valid(small_valid),
      .out_ready(enable),
      .out_data (small_data),
      .count    (small_count)
  );

  bdc_async_fifo #(
      .data_t(symbol_t),
      .DEPTH (16)
  ) u_async_fifo (
      .wr_clk   (other_clk),
      .wr_rst_n (other_rst_n),
      .in_valid (enable),
      .in_ready (crossing_ready),
      .in_data  (data_in[9:0]),
      .wr_count (wr_count),
      .rd_clk   (clk),
      .rd_rst_n (sync_rst_n),
      .out_valid(crossing_valid),
      .out_ready(write),
      .out_data (crossing_data),
      .rd_count (rd_count)
  );

  assign status[6:1] = {
    fifo_ready ^ fifo_valid ^ (^fifo_count),
    small_ready ^ small_valid ^ (^small_data) ^ (^small_count),
    crossing_ready,
    crossing_valid,
    ^wr_count,
    ^rd_count
  };

endmodule
