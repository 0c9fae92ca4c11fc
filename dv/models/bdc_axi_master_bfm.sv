module bdc_axi_master_bfm #(
    parameter int unsigned ADDR_W = 32,
    parameter int unsigned DATA_W = 128,
    parameter int unsigned ID_W = 4
) (
    input logic clk,
    input logic rst_n,

    output logic [    ID_W-1:0] awid,
    output logic [  ADDR_W-1:0] awaddr,
    output logic [         7:0] awlen,
    output logic [         2:0] awsize,
    output logic [         1:0] awburst,
    output logic                awlock,
    output logic [         3:0] awcache,
    output logic [         2:0] awprot,
    output logic                awvalid,
    input  logic                awready,
    output logic [  DATA_W-1:0] wdata,
    output logic [DATA_W/8-1:0] wstrb,
    output logic                wlast,
    output logic                wvalid,
    input  logic                wready,
    input  logic [    ID_W-1:0] bid,
    input  logic [         1:0] bresp,
    input  logic                bvalid,
    output logic                bready,
    output logic [    ID_W-1:0] arid,
    output logic [  ADDR_W-1:0] araddr,
    output logic [         7:0] arlen,
    output logic [         2:0] arsize,
    output logic [         1:0] arburst,
    output logic                arlock,
    output logic [         3:0] arcache,
    output logic [         2:0] arprot,
    output logic                arvalid,
    input  logic                arready,
    input  logic [    ID_W-1:0] rid,
    input  logic [  DATA_W-1:0] rdata,
    input  logic [         1:0] rresp,
    input  logic                rlast,
    input  logic                rvalid,
    output logic                rready
);

  import bdc_model_pkg::*;

  localparam int unsigned Lanes = DATA_W / 8;

  typedef logic [DATA_W-1:0] beat_t;
  typedef logic [Lanes-1:0] strobe_t;

  typedef struct {
    int unsigned       ticket;
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] address;
    logic [7:0]        len;
    logic [2:0]        size;
    logic [1:0]        burst;
  } request_t;

  int unsigned     ready_percent = 70;
  int unsigned     stall_percent = 30;

  // responses must come in the order the bursts were accepted, whatever
  // their ids, as the image port gives them
  bit              in_order = 1'b0;

  int unsigned     errors;
  int unsigned     reset_aborts;
  bdc_model_random random = new(1, 41);

  request_t        aw_queue[$];
  request_t        ar_queue[$];
  beat_t           w_data[$];
  strobe_t         w_strobe[$];
  bit              w_last[$];
  request_t        writes_open[$];
  request_t        reads_open[$];
  logic [1:0]      write_response[int unsigned];
  beat_t           read_data[int unsigned][$];
  logic [1:0]      read_response[int unsigned][$];
  bit              read_done[int unsigned];
  int unsigned     next_ticket;
  int unsigned     epoch;


  function automatic void set_seed(int unsigned seed);
    random = new(seed, 41);
  endfunction

  initial begin
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot} = '0;
    {wdata, wstrb, wlast} = '0;
    {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot} = '0;
  end

  function automatic void fail(string what);
    errors++;
    $display("FAIL bdc_axi_master_bfm at %0t: %s", $realtime, what);
  endfunction

  // readies and response valids low in reset, checked from the second edge
  // of the first reset because flops keep their start state until the first
  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (reset_seen && rst_n === 1'b0
        && (awready === 1'b1 || wready === 1'b1 || arready === 1'b1 || bvalid === 1'b1 || rvalid === 1'b1))
      fail("ready or response valid high in reset");
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  // a reset drops every burst in progress, and the tasks waiting on them return
  always @(negedge rst_n) begin
    epoch++;
    aw_queue.delete();
    ar_queue.delete();
    w_data.delete();
    w_strobe.delete();
    w_last.delete();
    writes_open.delete();
    reads_open.delete();
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready <= 1'b0;
      rready <= 1'b0;
    end else begin
      bready <= random.below(100) < ready_percent;
      rready <= random.below(100) < ready_percent;
    end
  end

  // write address channel
  initial begin
    forever begin
      request_t request;
      @(posedge clk);
      if (aw_queue.size() == 0 || !rst_n || random.below(100) < stall_percent) continue;
      request = aw_queue.pop_front();
      awid <= request.id;
      awaddr <= request.address;
      awlen <= request.len;
      awsize <= request.size;
      awburst <= request.burst;
      awvalid <= 1'b1;
      do @(posedge clk or negedge rst_n); while (!awready && rst_n);
      if (rst_n) writes_open.push_back(request);
      awvalid <= 1'b0;
    end
  end

  // write data channel, beats in the order of their bursts
  initial begin
    forever begin
      @(posedge clk);
      if (w_data.size() == 0 || !rst_n || random.below(100) < stall_percent) continue;
      wdata <= w_data.pop_front();
      wstrb <= w_strobe.pop_front();
      wlast <= w_last.pop_front();
      wvalid <= 1'b1;
      do @(posedge clk or negedge rst_n); while (!wready && rst_n);
      wvalid <= 1'b0;
    end
  end

  // read address channel
  initial begin
    forever begin
      request_t request;
      @(posedge clk);
      if (ar_queue.size() == 0 || !rst_n || random.below(100) < stall_percent) continue;
      request = ar_queue.pop_front();
      arid <= request.id;
      araddr <= request.address;
      arlen <= request.len;
      arsize <= request.size;
      arburst <= request.burst;
      arvalid <= 1'b1;
      do @(posedge clk or negedge rst_n); while (!arready && rst_n);
      if (rst_n) reads_open.push_back(request);
      arvalid <= 1'b0;
    end
  end

  // responses go to the oldest open burst of their id
  always @(posedge clk) begin
    if (rst_n && bvalid && bready) begin
      int found;
      found = -1;
      foreach (writes_open[i]) if (found < 0 && writes_open[i].id == bid) found = i;
      if (found < 0) begin
        fail($sformatf("write response with id %0d and no burst open", bid));
      end else begin
        if (in_order && found != 0) fail($sformatf("write response with id %0d ahead of an older burst", bid));
        write_response[writes_open[found].ticket] = bresp;
        writes_open.delete(found);
      end
    end
    if (rst_n && rvalid && rready) begin
      int found;
      found = -1;
      foreach (reads_open[i]) if (found < 0 && reads_open[i].id == rid) found = i;
      if (found < 0) begin
        fail($sformatf("read data with id %0d and no burst open", rid));
      end else begin
        int unsigned ticket;
        if (in_order && found != 0) fail($sformatf("read data with id %0d ahead of an older burst", rid));
        ticket = reads_open[found].ticket;
        read_data[ticket].push_back(rdata);
        read_response[ticket].push_back(rresp);
        if (rlast != (read_data[ticket].size() == int'(reads_open[found].len) + 1))
          fail($sformatf("rlast %0d on beat %0d of %0d", rlast, read_data[ticket].size(),
                         int'(reads_open[found].len) + 1));
        if (rlast || read_data[ticket].size() == int'(reads_open[found].len) + 1) begin
          read_done[ticket] = 1'b1;
          reads_open.delete(found);
        end
      end
    end
  end

  // one burst; blocks until its response, and may be called from several
  // processes at once to keep bursts outstanding
  task automatic write(logic [ID_W-1:0] id, logic [ADDR_W-1:0] address, logic [7:0] len, logic [2:0] size,
                       logic [1:0] burst, beat_t data[$], strobe_t strobe[$], logic [1:0] expected = AXI_OKAY);
    request_t request;
    int unsigned ticket;
    int unsigned started;
    ticket = next_ticket++;
    request.ticket = ticket;
    request.id = id;
    request.address = address;
    request.len = len;
    request.size = size;
    request.burst = burst;
    aw_queue.push_back(request);
    foreach (data[i]) begin
      w_data.push_back(data[i]);
      w_strobe.push_back(strobe[i]);
      w_last.push_back(i == int'(len));
    end
    started = epoch;
    do @(posedge clk); while (!write_response.exists(ticket) && epoch == started);
    if (!write_response.exists(ticket)) begin
      reset_aborts++;
      return;
    end
    if (write_response[ticket] != expected)
      fail($sformatf("write burst at %h id %0d response %0d, expected %0d", address, id, write_response[ticket],
                     expected));
    write_response.delete(ticket);
  endtask

  task automatic read(logic [ID_W-1:0] id, logic [ADDR_W-1:0] address, logic [7:0] len, logic [2:0] size,
                      logic [1:0] burst, output beat_t data[$], output logic [1:0] response[$]);
    request_t request;
    int unsigned ticket;
    int unsigned started;
    ticket = next_ticket++;
    request.ticket = ticket;
    request.id = id;
    request.address = address;
    request.len = len;
    request.size = size;
    request.burst = burst;
    ar_queue.push_back(request);
    started = epoch;
    do @(posedge clk); while (!read_done.exists(ticket) && epoch == started);
    if (!read_done.exists(ticket)) begin
      reset_aborts++;
      data = {};
      response = {};
      read_data.delete(ticket);
      read_response.delete(ticket);
      return;
    end
    data = read_data[ticket];
    response = read_response[ticket];
    read_data.delete(ticket);
    read_response.delete(ticket);
    read_done.delete(ticket);
  endtask

  // byte-level helpers over one INCR burst of the given beat size
  task automatic write_bytes(logic [ID_W-1:0] id, logic [ADDR_W-1:0] address, bytes_t bytes, logic [2:0] size,
                             logic [1:0] expected = AXI_OKAY);
    beat_t data[$];
    strobe_t strobe[$];
    int unsigned used;
    int unsigned beats;
    used = 0;
    beats = 0;
    while (used < bytes.size()) begin
      int unsigned first;
      int unsigned last;
      beat_t beat;
      strobe_t lanes;
      axi_beat_lanes(64'(address), 255, int'(size), AXI_BURST_INCR, beats, Lanes, first, last);
      beat = '0;
      lanes = '0;
      for (int unsigned lane = first; lane <= last && used < bytes.size(); lane++) begin
        beat[8*lane+:8] = bytes[used++];
        lanes[lane] = 1'b1;
      end
      data.push_back(beat);
      strobe.push_back(lanes);
      beats++;
    end
    write(id, address, 8'(beats - 1), size, AXI_BURST_INCR, data, strobe, expected);
  endtask

  task automatic read_bytes(logic [ID_W-1:0] id, logic [ADDR_W-1:0] address, int unsigned count, logic [2:0] size,
                            output bytes_t bytes, output logic [1:0] response);
    beat_t data[$];
    logic [1:0] responses[$];
    int unsigned beats;
    int unsigned taken;
    beats = 0;
    taken = 0;
    while (taken < count) begin
      int unsigned first;
      int unsigned last;
      axi_beat_lanes(64'(address), 255, int'(size), AXI_BURST_INCR, beats, Lanes, first, last);
      taken += last - first + 1;
      beats++;
    end
    read(id, address, 8'(beats - 1), size, AXI_BURST_INCR, data, responses);
    bytes = {};
    response = AXI_OKAY;
    foreach (data[beat]) begin
      int unsigned first;
      int unsigned last;
      axi_beat_lanes(64'(address), 255, int'(size), AXI_BURST_INCR, beat, Lanes, first, last);
      for (int unsigned lane = first; lane <= last && bytes.size() < count; lane++) bytes.push_back(data[beat][8*lane+:8]);
      if (responses[beat] != AXI_OKAY) response = responses[beat];
    end
  endtask

endmodule
