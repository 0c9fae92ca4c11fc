module bdc_dma_slots #(
    parameter bdc_pkg::bdc_cfg_t Cfg = bdc_pkg::BDC_CFG_DEFAULT,
    parameter type ctrl_t = bdc_pkg::bdc_ring_ctrl_t,
    parameter type tag_t = bdc_pkg::bdc_dma_tag_t,
    parameter type slot_read_t = bdc_pkg::bdc_dma_slot_read_t,
    parameter type word_t = bdc_pkg::bdc_word_t,
    localparam int unsigned Slots = Cfg.acyclic_slots,
    localparam int unsigned SlotLines = Cfg.acyclic_slot_bytes / bdc_pkg::LINE_BYTES,
    localparam int unsigned LineAddressWidth = $clog2(Slots * SlotLines)
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    // addresses and ethertype of each ring; the rest is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctrl_t                                          ring_ctrl       [bdc_pkg::RINGS],
    /* verilator lint_on UNUSEDSIGNAL */
    // frame of a slot, set when the slot is given
    input  logic                                           meta_valid,
    input  logic            [   bdc_pkg::DMA_SLOT_W-1:0]   meta_slot,
    input  logic                                           meta_ring,
    input  logic            [                      10:0]   meta_length,
    // tag of a slot, set at its release by either ring
    input  logic            [         bdc_pkg::RINGS-1:0]  tag_valid,
    input  logic            [   bdc_pkg::DMA_SLOT_W-1:0]   tag_slot        [bdc_pkg::RINGS],
    input  tag_t                                           tag             [bdc_pkg::RINGS],
    // buffer lines from the read engine
    input  logic                                           fetch_valid,
    output logic                                           fetch_ready,
    input  logic            [      LineAddressWidth-1:0]   fetch_address,
    input  logic            [                     127:0]   fetch_data,
    // returned frames, one stream of line reads and writes per ring
    input  logic            [         bdc_pkg::RINGS-1:0]  return_valid,
    output logic            [         bdc_pkg::RINGS-1:0]  return_ready,
    input  logic            [         bdc_pkg::RINGS-1:0]  return_write,
    input  logic            [      LineAddressWidth-1:0]   return_address  [bdc_pkg::RINGS],
    input  logic            [                     127:0]   return_data     [bdc_pkg::RINGS],
    output logic            [         bdc_pkg::RINGS-1:0]  return_rdata_valid,
    output logic            [                     127:0]   return_rdata,
    // lines for the write-back
    input  logic                                           wb_valid,
    output logic                                           wb_ready,
    input  logic            [      LineAddressWidth-1:0]   wb_address,
    output logic                                           wb_data_valid,
    output logic            [                     127:0]   wb_data,
    // frame words for the transmit muxes, port 2r + c
    input  logic            [         bdc_pkg::PORTS-1:0]  read_valid,
    output logic            [         bdc_pkg::PORTS-1:0]  read_ready,
    input  slot_read_t                                     read            [bdc_pkg::PORTS],
    output logic            [         bdc_pkg::PORTS-1:0]  data_valid,
    output word_t                                          data            [bdc_pkg::PORTS]
);

  import bdc_pkg::*;

  localparam int unsigned PortWidth = $clog2(PORTS);

  // slot frames

  logic [      10:0] end_q      [Slots];
  logic [       8:0] last_word_q[Slots];
  logic [       2:0] last_bytes_q[Slots];
  logic              ring_q     [Slots];
  logic [      10:0] length_q   [Slots];
  tag_t              tag_q      [Slots];
  logic [      10:0] meta_end;
  logic [      10:0] meta_total;

  assign meta_end = 11'd22 + meta_length;
  assign meta_total = (meta_end < 11'(MIN_FRAME_BYTES)) ? 11'(MIN_FRAME_BYTES) : meta_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < Slots; s++) begin
        end_q[s] <= '0;
        last_word_q[s] <= '0;
        last_bytes_q[s] <= '0;
        ring_q[s] <= 1'b0;
        length_q[s] <= '0;
        tag_q[s] <= '0;
      end
    end else begin
      if (meta_valid) begin
        end_q[meta_slot] <= meta_end;
        last_word_q[meta_slot] <= 9'((meta_total - 11'd1) >> 2);
        last_bytes_q[meta_slot] <= (meta_total[1:0] == 2'd0) ? 3'd4 : {1'b0, meta_total[1:0]};
        ring_q[meta_slot] <= meta_ring;
        length_q[meta_slot] <= meta_length;
      end
      for (int r = 0; r < RINGS; r++) begin
        if (tag_valid[r]) begin
          tag_q[tag_slot[r]] <= tag[r];
        end
      end
    end
  end

  // one port, the muxes first, then returns, buffer lines and write-back

  logic                        ram_req;
  logic                        ram_write;
  logic [LineAddressWidth-1:0] ram_address;
  logic [             127:0]   ram_wdata;
  logic [             127:0]   ram_rdata;
  logic                        port_grant_valid;
  logic [       PortWidth-1:0] port_grant;

  // A mux request is registered before it meets the arbiter, because the
  // memory address fans out to every macro of the slot memory.
  logic       [PORTS-1:0] request_q;
  slot_read_t             request_word_q[PORTS];

  assign read_ready = ~request_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
      for (int p = 0; p < PORTS; p++) begin
        request_word_q[p] <= '0;
      end
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        if (read_valid[p] && read_ready[p]) begin
          request_q[p] <= 1'b1;
          request_word_q[p] <= read[p];
        end else if (port_grant_valid && port_grant == PortWidth'(p)) begin
          request_q[p] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    port_grant_valid = 1'b0;
    port_grant = '0;
    for (int p = PORTS - 1; p >= 0; p--) begin
      if (request_q[p]) begin
        port_grant_valid = 1'b1;
        port_grant = PortWidth'(p);
      end
    end
  end

  always_comb begin
    return_ready = '0;
    fetch_ready = 1'b0;
    wb_ready = 1'b0;
    ram_req = 1'b0;
    ram_write = 1'b0;
    ram_address = '0;
    ram_wdata = '0;
    if (port_grant_valid) begin
      ram_req = 1'b1;
      ram_address = {request_word_q[port_grant].slot,
                     request_word_q[port_grant].word[DMA_SLOT_WORD_W-1:2]};
    end else if (return_valid[0]) begin
      return_ready[0] = 1'b1;
      ram_req = 1'b1;
      ram_write = return_write[0];
      ram_address = return_address[0];
      ram_wdata = return_data[0];
    end else if (return_valid[1]) begin
      return_ready[1] = 1'b1;
      ram_req = 1'b1;
      ram_write = return_write[1];
      ram_address = return_address[1];
      ram_wdata = return_data[1];
    end else if (fetch_valid) begin
      fetch_ready = 1'b1;
      ram_req = 1'b1;
      ram_write = 1'b1;
      ram_address = fetch_address;
      ram_wdata = fetch_data;
    end else if (wb_valid) begin
      wb_ready = 1'b1;
      ram_req = 1'b1;
      ram_address = wb_address;
    end
  end

  bdc_ram_sp #(
      .DEPTH(Slots * SlotLines),
      .WIDTH(128)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (ram_req),
      .write(ram_write),
      .addr (ram_address),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // read data

  logic                           port_read_q;
  logic [          PortWidth-1:0] port_q;
  slot_read_t                     port_word_q;
  logic                           wb_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_read_q <= 1'b0;
      port_q <= '0;
      port_word_q <= '0;
      wb_read_q <= 1'b0;
      return_rdata_valid <= '0;
    end else begin
      port_read_q <= port_grant_valid;
      port_q <= port_grant;
      port_word_q <= request_word_q[port_grant];
      wb_read_q <= wb_ready && wb_valid;
      return_rdata_valid <= return_ready & return_valid & ~return_write;
    end
  end

  assign wb_data_valid = wb_read_q;
  assign wb_data = ram_rdata;
  assign return_rdata = ram_rdata;

  // frame word: header bytes made here, the datagram area from the line,
  // zero padding past the area
  logic [ 7:0] header_byte [24];
  logic [15:0] tag_word;
  logic [15:0] area_word;
  logic [DMA_SLOT_W-1:0] word_slot;
  logic        word_ring;
  word_t       word_out;

  assign word_slot = port_word_q.slot;
  assign word_ring = ring_q[word_slot];
  assign tag_word = {word_ring, 1'b0, tag_q[word_slot].gen, tag_q[word_slot].tag};
  assign area_word = {5'b00000, length_q[word_slot]};

  always_comb begin
    for (int i = 0; i < 6; i++) begin
      header_byte[i] = ring_ctrl[word_ring].destination_mac[8*(5-i)+:8];
      header_byte[6+i] = ring_ctrl[word_ring].source_mac[8*(5-i)+:8];
    end
    header_byte[12] = ring_ctrl[word_ring].ethertype[15:8];
    header_byte[13] = ring_ctrl[word_ring].ethertype[7:0];
    header_byte[14] = tag_word[7:0];
    header_byte[15] = tag_word[15:8];
    header_byte[16] = 8'h00;
    header_byte[17] = 8'h00;
    header_byte[18] = area_word[7:0];
    header_byte[19] = area_word[15:8];
    header_byte[20] = 8'h00;
    header_byte[21] = 8'h00;
    header_byte[22] = 8'h00;
    header_byte[23] = 8'h00;
  end

  always_comb begin
    logic [31:0] line_word;
    logic [10:0] byte_index;
    line_word = ram_rdata[32*port_word_q.word[1:0]+:32];
    word_out = '0;
    for (int i = 0; i < 4; i++) begin
      byte_index = {port_word_q.word, 2'(i)};
      if (byte_index < 11'd22) begin
        word_out.data[8*i+:8] = header_byte[byte_index[4:0]];
      end else if (byte_index < end_q[word_slot]) begin
        word_out.data[8*i+:8] = line_word[8*i+:8];
      end
    end
    word_out.sof = port_word_q.word == '0;
    word_out.eof = port_word_q.word == last_word_q[word_slot];
    word_out.bytes = word_out.eof ? last_bytes_q[word_slot] : 3'd4;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid <= '0;
      for (int p = 0; p < PORTS; p++) begin
        data[p] <= '0;
      end
    end else begin
      data_valid <= '0;
      if (port_read_q) begin
        data_valid[port_q] <= 1'b1;
        data[port_q] <= word_out;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({
    port_grant_valid, return_ready[0], return_ready[1], fetch_ready, wb_ready
  }))
  else $error("bdc_dma_slots: two grants of the memory port");

  for (genvar p = 0; p < PORTS; p++) begin : g_port_check
    // the request is kept in flops here, since the simulator's $past of an
    // element of an unpacked port array can go stale
    slot_read_t seen_q;
    logic       held_q;

    always_ff @(posedge clk) begin
      seen_q <= read[p];
      held_q <= read_valid[p] && !read_ready[p];
    end

    assert property (@(posedge clk) disable iff (!rst_n) held_q |->
                     read_valid[p] && seen_q == read[p])
    else $error("bdc_dma_slots: read request withdrawn");

    assert property (@(posedge clk) disable iff (!rst_n) read_valid[p] |->
                     32'(read[p].word) <= 32'(last_word_q[read[p].slot]))
    else $error("bdc_dma_slots: read past the end of the frame");
  end

  assert property (@(posedge clk) disable iff (!rst_n) return_ready[0] |-> return_valid[0])
  else $error("bdc_dma_slots: return granted without a request");

  assert property (@(posedge clk) disable iff (!rst_n) return_ready[1] |-> return_valid[1])
  else $error("bdc_dma_slots: return granted without a request");

  assert property (@(posedge clk) disable iff (!rst_n) fetch_ready |-> fetch_valid)
  else $error("bdc_dma_slots: buffer line granted without a request");

  assert property (@(posedge clk) disable iff (!rst_n) wb_ready |-> wb_valid)
  else $error("bdc_dma_slots: write-back line granted without a request");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({
    port_read_q, wb_read_q, return_rdata_valid
  }))
  else $error("bdc_dma_slots: two reads of the memory port in one cycle");
`endif

endmodule
