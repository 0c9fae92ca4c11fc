module bdc_image_port #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type req_t = bdc_pkg::bdc_image_req_t,
    parameter type rsp_t = bdc_pkg::bdc_image_rsp_t,
    localparam int unsigned Rings = bdc_pkg::RINGS
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // AXI4 subordinate
    input  logic [                    3:0] s_axi_awid,
    input  logic [                   31:0] s_axi_awaddr,
    input  logic [                    7:0] s_axi_awlen,
    input  logic [                    2:0] s_axi_awsize,
    input  logic [                    1:0] s_axi_awburst,
    input  logic                           s_axi_awlock,
    input  logic [                    3:0] s_axi_awcache,
    input  logic [                    2:0] s_axi_awprot,
    input  logic                           s_axi_awvalid,
    output logic                           s_axi_awready,
    input  logic [    bdc_pkg::LINE_W-1:0] s_axi_wdata,
    input  logic [bdc_pkg::LINE_BYTES-1:0] s_axi_wstrb,
    input  logic                           s_axi_wlast,
    input  logic                           s_axi_wvalid,
    output logic                           s_axi_wready,
    output logic [                    3:0] s_axi_bid,
    output logic [                    1:0] s_axi_bresp,
    output logic                           s_axi_bvalid,
    input  logic                           s_axi_bready,
    input  logic [                    3:0] s_axi_arid,
    input  logic [                   31:0] s_axi_araddr,
    input  logic [                    7:0] s_axi_arlen,
    input  logic [                    2:0] s_axi_arsize,
    input  logic [                    1:0] s_axi_arburst,
    input  logic                           s_axi_arlock,
    input  logic [                    3:0] s_axi_arcache,
    input  logic [                    2:0] s_axi_arprot,
    input  logic                           s_axi_arvalid,
    output logic                           s_axi_arready,
    output logic [                    3:0] s_axi_rid,
    output logic [    bdc_pkg::LINE_W-1:0] s_axi_rdata,
    output logic [                    1:0] s_axi_rresp,
    output logic                           s_axi_rlast,
    output logic                           s_axi_rvalid,
    input  logic                           s_axi_rready,
    // ring images
    input  logic [              Rings-1:0] image_ready,
    output logic [              Rings-1:0] out_req_valid,
    input  logic [              Rings-1:0] out_req_ready,
    output req_t                           out_req           [Rings],
    input  logic [              Rings-1:0] out_rsp_valid,
    input  rsp_t                           out_rsp           [Rings],
    output logic [              Rings-1:0] out_busy,
    input  logic [              Rings-1:0] out_swap_due,
    input  logic [              Rings-1:0] out_commit_pending,
    output logic [              Rings-1:0] in_req_valid,
    input  logic [              Rings-1:0] in_req_ready,
    output req_t                           in_req            [Rings],
    output logic [              Rings-1:0] in_req_status,
    input  logic [              Rings-1:0] in_rsp_valid,
    input  rsp_t                           in_rsp            [Rings],
    output logic [              Rings-1:0] in_busy,
    input  logic [              Rings-1:0] in_swap_due
);

  import bdc_pkg::*;

  localparam int unsigned Outstanding = 4;
  localparam int unsigned CountWidth = $clog2(Outstanding + 1);
  localparam int unsigned BusyWidth = $clog2(2 * Outstanding + 1);

  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] BurstWrap = 2'b10;

  typedef struct packed {
    logic [3:0]  id;
    logic [31:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic        legal;
    logic        output_image;
    logic        input_image;
    logic        late;
    logic        generation;
  } burst_t;

  typedef struct packed {
    burst_t burst;
    logic   refused;
  } write_burst_t;

  // The lock, cache and protection fields are ignored.
  logic unused_axi;
  assign unused_axi = ^{s_axi_awlock, s_axi_awcache, s_axi_awprot, s_axi_arlock, s_axi_arcache,
                        s_axi_arprot};

  // Queues whose fill level is not needed leave the count open.
  /* verilator lint_off PINCONNECTEMPTY */

  // burst classification at acceptance; a burst stays within its 4 KiB page
  function automatic burst_t classify(input logic [3:0] id, input logic [31:0] addr,
                                      input logic [7:0] len, input logic [2:0] size,
                                      input logic [1:0] burst);
    burst_t result;
    logic   wrap_length;
    logic   window;
    result.id = id;
    result.addr = addr;
    result.len = len;
    result.size = size;
    result.burst = burst;
    wrap_length = len == 8'd1 || len == 8'd3 || len == 8'd7 || len == 8'd15;
    result.legal = size <= 3'd4 && (burst == BurstIncr || (burst == BurstWrap && wrap_length));
    window = addr[31:17] == '0;
    result.output_image = result.legal && window && addr[15:14] == 2'd0;
    result.input_image = result.legal && window && (addr[15:14] == 2'd1 || addr[15:12] == 4'h8);
    result.late = 1'b0;
    result.generation = 1'b0;
    return result;
  endfunction

  // every ready stays low until both images have been cleared
  logic ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= &image_ready;
    end
  end

  // swap state of each image as the port sees it
  logic [Rings-1:0] out_due_seen_q;
  logic [Rings-1:0] in_due_seen_q;
  logic [Rings-1:0] out_generation_q;
  logic [Rings-1:0] in_generation_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_due_seen_q   <= '0;
      in_due_seen_q    <= '0;
      out_generation_q <= '0;
      in_generation_q  <= '0;
    end else begin
      out_due_seen_q   <= out_swap_due;
      in_due_seen_q    <= in_swap_due;
      out_generation_q <= out_generation_q ^ (out_due_seen_q & ~out_swap_due);
      in_generation_q  <= in_generation_q ^ (in_due_seen_q & ~in_swap_due);
    end
  end

  // A burst taken while its image's swap is due belongs to the next swap. It
  // is marked late and waits at the head of its queue until that swap is done.
  function automatic burst_t mark_late(
      input burst_t burst, input logic [Rings-1:0] out_due, input logic [Rings-1:0] in_due,
      input logic [Rings-1:0] out_generation, input logic [Rings-1:0] in_generation);
    burst_t result;
    logic   ring;
    result = burst;
    ring = burst.addr[16];
    result.late = (burst.output_image && out_due[ring]) || (burst.input_image && in_due[ring]);
    result.generation = burst.output_image ? out_generation[ring] : in_generation[ring];
    return result;
  endfunction

  function automatic logic held_back(
      input logic late, input logic generation, input logic output_image, input logic ring,
      input logic [Rings-1:0] out_due, input logic [Rings-1:0] in_due,
      input logic [Rings-1:0] out_generation, input logic [Rings-1:0] in_generation);
    if (!late) begin
      return 1'b0;
    end else if (output_image) begin
      return out_due[ring] && generation == out_generation[ring];
    end else begin
      return in_due[ring] && generation == in_generation[ring];
    end
  endfunction

  // read address; ready comes from flops alone, and every taken burst finds
  // room because the queue is as deep as the outstanding limit
  burst_t                  read_in;
  burst_t                  read_head;
  logic                    read_queue_ready;
  logic                    read_queue_valid;
  logic                    read_head_valid;
  logic                    read_head_ready;
  logic                    read_take;
  logic   [CountWidth-1:0] reads_q;
  logic                    read_finish;

  assign read_in = mark_late(
      classify(
          s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst
      ),
      out_swap_due,
      in_swap_due,
      out_generation_q,
      in_generation_q
  );
  assign s_axi_arready = ready_q && 32'(reads_q) < Outstanding;
  assign read_take = s_axi_arvalid && s_axi_arready;
  assign read_finish = s_axi_rvalid && s_axi_rready && s_axi_rlast;
  assign read_head_valid = read_queue_valid && !held_back(
      read_head.late,
      read_head.generation,
      read_head.output_image,
      read_head.addr[16],
      out_swap_due,
      in_swap_due,
      out_generation_q,
      in_generation_q
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
    end else begin
      reads_q <= reads_q + CountWidth'(read_take) - CountWidth'(read_finish);
    end
  end

  bdc_fifo #(
      .data_t(burst_t),
      .DEPTH (Outstanding)
  ) u_read_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (read_take),
      .in_ready (read_queue_ready),
      .in_data  (read_in),
      .out_valid(read_queue_valid),
      .out_ready(read_head_ready),
      .out_data (read_head),
      .count    ()
  );

  // write address
  write_burst_t                  write_in;
  // writes never wait for a swap and never land in the input image, so
  // those fields are left unread
  /* verilator lint_off UNUSEDSIGNAL */
  write_burst_t                  write_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          write_queue_ready;
  logic                          write_queue_valid;
  logic                          write_head_ready;
  logic                          write_take;
  logic         [CountWidth-1:0] writes_q;
  logic                          write_finish;

  // A write burst to an output image whose commit is pending is refused
  // when it is accepted. The flag comes from a flop in the image memory and
  // only reaches the burst queue, never a ready.
  assign write_in.burst = classify(
      s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst
  );
  assign write_in.refused = write_in.burst.output_image && out_commit_pending[s_axi_awaddr[16]];

  assign s_axi_awready = ready_q && 32'(writes_q) < Outstanding;
  assign write_take = s_axi_awvalid && s_axi_awready;
  assign write_finish = s_axi_bvalid && s_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_q <= '0;
    end else begin
      writes_q <= writes_q + CountWidth'(write_take) - CountWidth'(write_finish);
    end
  end

  bdc_fifo #(
      .data_t(write_burst_t),
      .DEPTH (Outstanding)
  ) u_write_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (write_take),
      .in_ready (write_queue_ready),
      .in_data  (write_in),
      .out_valid(write_queue_valid),
      .out_ready(write_head_ready),
      .out_data (write_head),
      .count    ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // burst engines
  logic [Rings-1:0] read_out_valid;
  logic [Rings-1:0] read_out_ready;
  req_t             read_out_req;
  logic [Rings-1:0] read_output_done;
  logic [Rings-1:0] read_input_done;
  logic [Rings-1:0] write_out_valid;
  logic [Rings-1:0] write_out_ready;
  req_t             write_out_req;
  logic [Rings-1:0] write_output_done;
  logic [Rings-1:0] in_valid;
  req_t             in_request;
  logic             in_status;
  logic             write_data_ready;

  bdc_image_port_read #(
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_read (
      .clk          (clk),
      .rst_n        (rst_n),
      .burst_valid  (read_head_valid),
      .burst_ready  (read_head_ready),
      .burst_id     (read_head.id),
      .burst_addr   (read_head.addr),
      .burst_len    (read_head.len),
      .burst_size   (read_head.size),
      .burst_type   (read_head.burst),
      .burst_legal  (read_head.legal),
      .burst_output (read_head.output_image),
      .burst_input  (read_head.input_image),
      .output_done  (read_output_done),
      .input_done   (read_input_done),
      .out_req_valid(read_out_valid),
      .out_req_ready(read_out_ready),
      .out_req      (read_out_req),
      .out_rsp_valid(out_rsp_valid),
      .out_rsp      (out_rsp),
      .in_req_valid (in_valid),
      .in_req_ready (in_req_ready),
      .in_req       (in_request),
      .in_req_status(in_status),
      .in_rsp_valid (in_rsp_valid),
      .in_rsp       (in_rsp),
      .r_id         (s_axi_rid),
      .r_data       (s_axi_rdata),
      .r_resp       (s_axi_rresp),
      .r_last       (s_axi_rlast),
      .r_valid      (s_axi_rvalid),
      .r_ready      (s_axi_rready)
  );

  bdc_image_port_write #(
      .req_t(req_t)
  ) u_write (
      .clk          (clk),
      .rst_n        (rst_n),
      .burst_valid  (write_queue_valid),
      .burst_ready  (write_head_ready),
      .burst_id     (write_head.burst.id),
      .burst_addr   (write_head.burst.addr),
      .burst_len    (write_head.burst.len),
      .burst_size   (write_head.burst.size),
      .burst_type   (write_head.burst.burst),
      .burst_legal  (write_head.burst.legal),
      .burst_output (write_head.burst.output_image),
      .burst_refused(write_head.refused),
      .output_done  (write_output_done),
      .w_data       (s_axi_wdata),
      .w_strb       (s_axi_wstrb),
      .w_last       (s_axi_wlast),
      .w_valid      (s_axi_wvalid && ready_q),
      .w_ready      (write_data_ready),
      .out_req_valid(write_out_valid),
      .out_req_ready(write_out_ready),
      .out_req      (write_out_req),
      .b_id         (s_axi_bid),
      .b_resp       (s_axi_bresp),
      .b_valid      (s_axi_bvalid),
      .b_ready      (s_axi_bready)
  );

  assign s_axi_wready = write_data_ready && ready_q;

  // per ring: output image shared by reads and writes in turn, busy counts
  for (genvar r = 0; r < Rings; r++) begin : g_ring
    logic                 write_turn_q;
    logic                 write_grant;
    logic                 held_q;
    logic                 held_write_q;
    logic [BusyWidth-1:0] out_count_q;
    logic [BusyWidth-1:0] in_count_q;
    logic                 out_start;
    logic                 in_start;
    logic                 out_end;
    logic                 in_end;
    logic                 read_output;
    logic                 read_input;
    logic                 write_output;
    logic [BusyWidth-1:0] out_late_q;
    logic [BusyWidth-1:0] in_late_q;
    logic [BusyWidth-1:0] out_release;
    logic [BusyWidth-1:0] in_release;
    logic [          1:0] out_start_q;
    logic                 in_start_q;
    logic                 out_late_start_q;
    logic                 in_late_start_q;

    // a request that was not taken keeps its grant until it is
    assign write_grant = held_q ? held_write_q :
        write_out_valid[r] && (write_turn_q || !read_out_valid[r]);
    assign out_req_valid[r] = read_out_valid[r] || write_out_valid[r];
    assign out_req[r] = write_grant ? write_out_req : read_out_req;
    assign write_out_ready[r] = write_grant && out_req_ready[r];
    assign read_out_ready[r] = !write_grant && out_req_ready[r];

    assign in_req_valid[r] = in_valid[r];
    assign in_req[r] = in_request;
    assign in_req_status[r] = in_status;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_turn_q <= 1'b0;
        held_q       <= 1'b0;
        held_write_q <= 1'b0;
      end else begin
        held_q       <= out_req_valid[r] && !out_req_ready[r];
        held_write_q <= write_grant;
        if (read_out_valid[r] && write_out_valid[r] && out_req_ready[r]) begin
          write_turn_q <= !write_grant;
        end
      end
    end

    // A burst counts from its acceptance until its last beat is queued at the
    // image, so a swap that waits for zero never splits a burst. A late read
    // joins the count in the first cycle its swap is no longer due, and a
    // refused write never joins it.
    assign read_output = read_take && read_in.output_image && s_axi_araddr[16] == 1'(r);
    assign read_input = read_take && read_in.input_image && s_axi_araddr[16] == 1'(r);
    assign write_output = write_take && write_in.burst.output_image && !write_in.refused &&
        s_axi_awaddr[16] == 1'(r);
    assign out_start = (read_output && !read_in.late) || write_output;
    assign in_start = read_input && !read_in.late;
    assign out_end = read_output_done[r] || write_output_done[r];
    assign in_end = read_input_done[r];
    assign out_release = out_swap_due[r] ? '0 : out_late_q + BusyWidth'(out_late_start_q);
    assign in_release = in_swap_due[r] ? '0 : in_late_q + BusyWidth'(in_late_start_q);

    // The starts are registered before they join the counts, because the burst
    // class comes from the AXI inputs late in the cycle. A registered start
    // already counts as busy, so a swap still waits for it.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_start_q      <= '0;
        in_start_q       <= 1'b0;
        out_late_start_q <= 1'b0;
        in_late_start_q  <= 1'b0;
      end else begin
        out_start_q      <= {write_output, read_output && !read_in.late};
        in_start_q       <= in_start;
        out_late_start_q <= read_output && read_in.late;
        in_late_start_q  <= read_input && read_in.late;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_count_q <= '0;
        in_count_q  <= '0;
        out_late_q  <= '0;
        in_late_q   <= '0;
      end else begin
        out_count_q <= out_count_q + out_release + BusyWidth'(out_start_q[0]) +
            BusyWidth'(out_start_q[1]) - BusyWidth'(read_output_done[r]) -
            BusyWidth'(write_output_done[r]);
        in_count_q <= in_count_q + in_release + BusyWidth'(in_start_q) - BusyWidth'(in_end);
        out_late_q <= out_late_q + BusyWidth'(out_late_start_q) - out_release;
        in_late_q <= in_late_q + BusyWidth'(in_late_start_q) - in_release;
      end
    end

    assign out_busy[r] = out_count_q != '0 || out_start_q != '0;
    assign in_busy[r]  = in_count_q != '0 || in_start_q;

`ifndef SYNTHESIS
    assert property (@(posedge clk) disable iff (!rst_n) out_end |-> out_busy[r])
    else $error("bdc_image_port: output burst ended that never started");

    assert property (@(posedge clk) disable iff (!rst_n) in_end |-> in_busy[r])
    else $error("bdc_image_port: input burst ended that never started");

    assert property (@(posedge clk) disable iff (!rst_n)
                     32'(out_count_q) + 32'(out_late_q) <= 2 * Outstanding &&
                     32'(in_count_q) + 32'(in_late_q) <= Outstanding)
    else $error("bdc_image_port: busy count overflow");

    assert property (@(posedge clk) disable iff (!rst_n) out_swap_due[r] |-> !out_start)
    else $error("bdc_image_port: output burst accepted while its swap is due");

    assert property (@(posedge clk) disable iff (!rst_n) out_swap_due[r] |-> out_commit_pending[r])
    else $error("bdc_image_port: output swap due without a pending commit");

    assert property (@(posedge clk) disable iff (!rst_n) out_commit_pending[r] |-> !write_output)
    else $error("bdc_image_port: output write counted while its commit is pending");

    assert property (@(posedge clk) disable iff (!rst_n) in_swap_due[r] |-> !in_start)
    else $error("bdc_image_port: input burst accepted while its swap is due");

    assert property (@(posedge clk) disable iff (!rst_n)
                     out_req_valid[r] && !out_req_ready[r] |=> out_req_valid[r])
    else $error("bdc_image_port: output image request withdrawn");
`endif
  end

`ifndef SYNTHESIS
  initial begin
    assert (Cfg.image_bytes == 16384)
    else $fatal(1, "bdc_image_port: the address map holds 16 KiB images");
  end

  // no transfer while the images are in reset or being cleared
  assert property (@(posedge clk) disable iff (!rst_n)
                   !ready_q |-> !s_axi_awready && !s_axi_arready && !s_axi_wready)
  else $error("bdc_image_port: ready before the images were cleared");

  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(reads_q) <= Outstanding && 32'(writes_q) <= Outstanding)
  else $error("bdc_image_port: too many bursts outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) read_take |-> read_queue_ready)
  else $error("bdc_image_port: read burst taken without room in its queue");

  assert property (@(posedge clk) disable iff (!rst_n) write_take |-> write_queue_ready)
  else $error("bdc_image_port: write burst taken without room in its queue");

  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> reads_q != '0)
  else $error("bdc_image_port: read data without a burst");

  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> writes_q != '0)
  else $error("bdc_image_port: write response without a burst");
`endif

endmodule
