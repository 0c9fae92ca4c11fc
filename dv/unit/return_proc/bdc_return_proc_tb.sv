// The model counts in int from narrower fields, which widens on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module bdc_return_proc_tb;

  import bdc_pkg::*;

  `include "bdc_common_tb_random.svh"

  // Receive buffers of 4 KiB fill with a few cycles of held copies.
  localparam int unsigned BufferBytes = 4096;
  localparam int unsigned RxWords = BufferBytes / WORD_BYTES;
  localparam int unsigned RxAddressWidth = $clog2(RxWords);
  localparam int unsigned Watchdog = 3_000_000;
  localparam int unsigned Nodes = 8;
  localparam int unsigned SlotsUsed = 8;
  localparam int unsigned DescPerSlot = 4;
  localparam int unsigned ImageBytes = 16384;
  localparam int unsigned TagCount = 1024;
  localparam int unsigned AreaStride = 64;
  localparam logic RingIndex = 1'b1;
  localparam logic [15:0] Ethertype = 16'h88B5;
  localparam longint FirstCycle = 65533;

  function automatic bdc_cfg_t test_cfg();
    bdc_cfg_t cfg;
    cfg = BDC_CFG_DEFAULT;
    cfg.rx_buffer_bytes = BufferBytes;
    return cfg;
  endfunction

  localparam bdc_cfg_t Cfg = test_cfg();

  // clock, reset, random streams

  logic          clk;
  logic          rst_n;
  longint        cycle_count;
  int            seed;
  int            errors;
  logic   [31:0] model_state;
  logic   [31:0] scenario_state;
  logic   [31:0] driver_state   [COPIES];
  int            lookups;
  longint        fill;

  initial begin
    clk = 1'b0;
    forever #1.0415 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > Watchdog) begin
      $display("FAIL return_proc watchdog at cycle %0d, filling cycle %0d", cycle_count, fill);
      $fatal(1, "watchdog");
    end
  end

  function automatic int unsigned random_below(ref logic [31:0] state, input int unsigned limit);
    return (limit == 0) ? 0 : tb_random(state) % limit;
  endfunction

  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle_count, message);
  endfunction

  // receive buffers and the return processor

  logic                               mac_valid       [COPIES];
  logic                               mac_ready       [COPIES];
  bdc_mac_rx_t                        mac_word        [COPIES];
  logic          [        COPIES-1:0] main_valid;
  bdc_rx_desc_t                       main_head       [COPIES];
  logic          [        COPIES-1:0] main_pop;
  logic          [        COPIES-1:0] forward_valid;
  bdc_rx_desc_t                       forward_head    [COPIES];
  logic          [        COPIES-1:0] forward_pop;
  logic          [        COPIES-1:0] read_valid;
  logic          [        COPIES-1:0] read_ready;
  logic          [RxAddressWidth-1:0] read_address    [COPIES];
  logic          [        COPIES-1:0] read_data_valid;
  logic          [        WORD_W-1:0] read_data       [COPIES];
  logic          [        COPIES-1:0] full_valid;
  logic          [        COPIES-1:0] full_ready;
  bdc_wire_tag_t                      full_tag        [COPIES];
  // arrival reports go to the tracker, which this testbench models without them
  logic                               arrival_valid   [COPIES];
  bdc_arrival_t                       arrival         [COPIES];
  logic          [        COPIES-1:0] rx_event_valid;
  bdc_event_t                         rx_event        [COPIES];
  logic          [        COPIES-1:0] rx_error_valid;
  bdc_error_t                         rx_error        [COPIES];
  logic          [        COPIES-1:0] foreign_drop;

  for (genvar p = 0; p < COPIES; p++) begin : g_buffer
    bdc_rx_buffer #(
        .Cfg(Cfg)
    ) u_buffer (
        .clk            (clk),
        .rst_n          (rst_n),
        .port           ({RingIndex, 1'(p)}),
        .ethertype      (Ethertype),
        .port_ready     (1'b1),
        .tx_ready       (1'b1),
        .port_enable    (1'b1),
        .now_low_ns     (32'(2 * cycle_count)),
        .epoch          ('0),
        .timeout_ns     ('0),
        .reset_quiet    (),
        .mac_valid      (mac_valid[p]),
        .mac_ready      (mac_ready[p]),
        .mac_word       (mac_word[p]),
        .main_valid     (main_valid[p]),
        .main_head      (main_head[p]),
        .main_pop       (main_pop[p]),
        .forward_valid  (forward_valid[p]),
        .forward_head   (forward_head[p]),
        .forward_pop    (forward_pop[p]),
        .read_valid     (read_valid[p]),
        .read_ready     (read_ready[p]),
        .read_address   (read_address[p]),
        .read_data_valid(read_data_valid[p]),
        .read_data      (read_data[p]),
        .full_valid     (full_valid[p]),
        .full_ready     (full_ready[p]),
        .full_tag       (full_tag[p]),
        .arrival_valid  (arrival_valid[p]),
        .arrival        (arrival[p]),
        .event_valid    (rx_event_valid[p]),
        .event_record   (rx_event[p]),
        .error_valid    (rx_error_valid[p]),
        .error_record   (rx_error[p]),
        .foreign_drop   (foreign_drop[p])
    );
  end

  logic                             lookup_valid;
  logic                             lookup_ready;
  bdc_tag_lookup_req_t              lookup;
  logic                             lookup_rsp_valid;
  bdc_tag_lookup_rsp_t              lookup_rsp;
  logic                             update_valid;
  logic                             update_ready;
  bdc_tag_update_t                  update;
  logic                             retire_valid;
  logic                             retire_ready;
  bdc_tag_retire_t                  retire;
  logic                             table_read_valid;
  logic                             table_read_ready;
  bdc_table_read_t                  table_read;
  logic                             table_data_valid;
  bdc_table_rsp_t                   table_data;
  logic                             image_req_valid;
  logic                             image_req_ready;
  bdc_image_req_t                   image_req;
  logic                             image_rsp_valid;
  bdc_image_rsp_t                   image_rsp;
  logic                             status_valid;
  logic                             status_ready;
  logic                [SLOT_W-1:0] status_slot;
  bdc_frame_status_t                status;
  logic                             dc_valid;
  logic                             dc_ready;
  bdc_word_t                        dc_word;
  logic                [ TAG_W-1:0] dc_tag;
  logic                             acyclic_valid;
  logic                             acyclic_ready;
  bdc_word_t                        acyclic_word;
  logic                [ TAG_W-1:0] acyclic_tag;
  logic                             event_valid;
  bdc_event_t                       event_record;
  logic                [       2:0] error_valid;
  bdc_error_t                       error_record     [3];
  logic                             copy_dropped;
  logic                             hops_valid;
  logic                [NODE_W-1:0] hops;
  logic                             drained;

  bdc_return_proc #(
      .Cfg(Cfg)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ring            (RingIndex),
      .node_count      (NODE_W'(Nodes)),
      .fill_cycle      (CYCLE_W'(fill)),
      .main_valid      (main_valid),
      .main_head       (main_head),
      .main_pop        (main_pop),
      .forward_valid   (forward_valid),
      .forward_head    (forward_head),
      .forward_pop     (forward_pop),
      .read_valid      (read_valid),
      .read_ready      (read_ready),
      .read_address    (read_address),
      .read_data_valid (read_data_valid),
      .read_data       (read_data),
      .full_valid      (full_valid),
      .full_ready      (full_ready),
      .full_tag        (full_tag),
      .lookup_valid    (lookup_valid),
      .lookup_ready    (lookup_ready),
      .lookup          (lookup),
      .lookup_rsp_valid(lookup_rsp_valid),
      .lookup_rsp      (lookup_rsp),
      .update_valid    (update_valid),
      .update_ready    (update_ready),
      .update          (update),
      .retire_valid    (retire_valid),
      .retire_ready    (retire_ready),
      .retire          (retire),
      .forward_open    (forward_open),
      .block_record_valid(1'b0),
      .block_record    ('0),
      .acyclic_retire_valid(acyclic_retire_valid),
      .acyclic_retire_ready(1'b1),
      .acyclic_retire  (acyclic_retire),
      .dc_retire_valid (dc_retire_valid),
      .dc_retire       (dc_retire),
      .overtake_valid  (1'b0),
      .overtake_from   ('0),
      .overtake_span   ('0),
      .table_read_valid(table_read_valid),
      .table_read_ready(table_read_ready),
      .table_read      (table_read),
      .table_data_valid(table_data_valid),
      .table_data      (table_data),
      .image_req_valid (image_req_valid),
      .image_req_ready (image_req_ready),
      .image_req       (image_req),
      .image_rsp_valid (image_rsp_valid),
      .image_rsp       (image_rsp),
      .status_valid    (status_valid),
      .status_ready    (status_ready),
      .status_slot     (status_slot),
      .status          (status),
      .dc_valid        (dc_valid),
      .dc_ready        (dc_ready),
      .dc_word         (dc_word),
      .dc_tag          (dc_tag),
      .dc_info         (dc_info),
      .acyclic_valid   (acyclic_valid),
      .acyclic_ready   (acyclic_ready),
      .acyclic_word    (acyclic_word),
      .acyclic_tag     (acyclic_tag),
      .acyclic_info    (acyclic_info),
      .catch_valid     (catch_valid),
      .catch_ready     (1'b1),
      .catch_word      (catch_word),
      .catch_info      (catch_info),
      .catch_free      (catch_free),
      .event_valid     (event_valid),
      .event_record    (event_record),
      .seen_valid      (seen_valid),
      .seen            (seen),
      .sys_return_valid(sys_return_valid),
      .sys_return_word (sys_return_word),
      .sys_return_info (sys_return_info),
      .error_valid     (error_valid),
      .error_record    (error_record),
      .copy_dropped    (copy_dropped),
      .hops_valid      (hops_valid),
      .hops            (hops),
      .drained         (drained)
  );

  assign acyclic_ready = 1'b1;

  // no port takes caught frames here, so every home copy waits for its cycle
  logic              [COPIES-1:0] forward_open;
  logic                           acyclic_retire_valid;
  bdc_tag_retire_t                acyclic_retire;
  logic                           dc_retire_valid;
  bdc_tag_retire_t                dc_retire;
  bdc_dc_return_t                 dc_info;
  bdc_dc_return_t                 acyclic_info;
  logic                           catch_valid;
  bdc_word_t                      catch_word;
  bdc_catch_t                     catch_info;
  logic                           seen_valid;
  bdc_copy_seen_t                 seen;
  logic                           sys_return_valid;
  bdc_word_t                      sys_return_word;
  bdc_dc_return_t                 sys_return_info;

  // S takes caught copies only in the catch phase, and every caught copy is
  // compared word by word with the copy sent
  logic [31:0] catch_expected[$];
  int          catch_tag_expected;
  int          catch_words_seen;
  int          catches_seen;
  bit          catch_open;
  // the forwarder's store, busy in part of the catch phase
  bit          catch_free = 1'b1;
  int          seen_on_s;

  always @(posedge clk) begin
    if (rst_n && seen_valid && seen.port == 1'b1) seen_on_s++;
  end

  assign forward_open = {catch_open, 1'b0};

  always @(posedge clk) begin
    if (rst_n && (acyclic_retire_valid || dc_retire_valid)) begin
      fail("non-cyclic retirement with nothing to cause it");
    end
    // no block layout is given, so no system copy has a block area to pass on
    if (rst_n && sys_return_valid) fail("block area of a system copy with no layout given");
    if (rst_n && catch_valid) begin
      if (catch_expected.size() == 0) begin
        fail("caught copy word with no caught copy expected");
      end else begin
        if (catch_word.data != catch_expected[0] ||
            catch_info.tag.tag != TAG_W'(catch_tag_expected) || catch_info.port != 1'b0 ||
            catch_word.sof != (catch_words_seen == 0) ||
            catch_word.eof != (catch_expected.size() == 1)) begin
          fail($sformatf("caught word %h of tag %0d, expected %h of tag %0d", catch_word.data,
                         catch_info.tag.tag, catch_expected[0], catch_tag_expected));
        end
        void'(catch_expected.pop_front());
        catch_words_seen++;
        if (catch_word.eof) begin
          catches_seen++;
          catch_words_seen = 0;
        end
      end
    end
  end

  // DC engine frames come out whole, under backpressure
  int dc_retired;
  int dc_words_seen;
  logic [31:0] dc_expected[$];
  int dc_tag_expected;

  always @(posedge clk) begin
    if (rst_n && dc_valid && dc_ready) begin
      if (dc_expected.size() == 0) begin
        fail("DC engine word without a DC frame");
      end else begin
        if (dc_word.data != dc_expected[0] || dc_tag != TAG_W'(dc_tag_expected)) begin
          fail($sformatf(
               "DC engine word %h tag %0d, expected %h tag %0d",
               dc_word.data,
               dc_tag,
               dc_expected[0],
               dc_tag_expected
               ));
        end
        void'(dc_expected.pop_front());
        dc_words_seen++;
      end
    end
    dc_ready <= random_below(model_state, 3) != 0;
  end

  // frames and copies

  typedef enum int {
    SC_NORMAL,
    SC_SHORT_WKC,
    SC_MERGE,
    SC_REPLACE,
    SC_LOST,
    SC_LOST_PARTIAL,
    SC_NOT_LAUNCHED,
    SC_BAD_LENGTH,
    SC_BAD_STRUCTURE,
    SC_BAD_FCS,
    SC_POSITION,
    SC_FORWARDED,
    SC_FULL_DROPPED,
    SC_CAUGHT
  } scenario_e;

  class tb_copy;
    int                   frame;
    int                   copy_id;
    int                   port;
    int                   hop;
    bit                   forwarded;
    bit                   accept;
    int                   wkc          [DescPerSlot];
    byte unsigned         in_bytes     [DescPerSlot] [$];
    int                   structure_at;
    bit                   bad_length;
    bdc_rx_status_t       status;
    bit                   wrong_tag;
    bit                   other_ring;
    bit                   dc_frame;
    int                   tag;
    bit             [3:0] gen;
    longint               cycle;
    byte unsigned         data         [         ];
  endclass

  class tb_frame;
    int              id;
    int              slot;
    longint          cycle;
    int              tag;
    bit        [3:0] gen;
    bit        [1:0] expected;
    bit              broken;
    scenario_e       scenario;
    tb_copy          accepted [2];
    bit              retired;
    bit              lost;
    bit              flagged;
    bit              caught;
  endclass

  tb_frame frames[$];
  int frames_of_cycle[longint][$];
  int scenario_count[scenario_e];

  // expected records and events, as code and tag
  int expected_errors[$];
  int expected_drop_tags[$];
  int expected_events[$];
  int seen_errors[$];
  int seen_events[$];
  int drops_seen;
  int hops_seen;
  int hops_expected;

  function automatic int record_key(int code, int tag);
    return code * 4096 + tag;
  endfunction

  function automatic void frame_retired(int frame, bit lost);
    frames[frame].retired = 1;
    frames[frame].lost = lost;
  endfunction

  `include "bdc_return_proc_tb_models.svh"
  `include "bdc_return_proc_tb_frames.svh"
  `include "bdc_return_proc_tb_phases.svh"

  // one MAC driver per port
  for (genvar p = 0; p < COPIES; p++) begin : g_driver
    initial begin
      wait (seed != 0);
      drive_port(p);
    end
  end

endmodule
