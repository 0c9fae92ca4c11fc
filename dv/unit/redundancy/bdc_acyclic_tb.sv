// The stimulus mixes int and longint arithmetic on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

// The acyclic arbiter with the two transmit muxes of a ring: DMA, DC engine
// and forwarded frames through the gates, their ports by mode, the patches,
// the launch and skip reports and the tracker's release and start records.
module bdc_acyclic_tb;

  import bdc_pkg::*;

  `include "bdc_common_tb_random.svh"

  localparam bdc_cfg_t Cfg = BDC_CFG_DEFAULT;
  localparam int unsigned FrameAddressWidth = $clog2(Cfg.tx_memory_bytes / WORD_BYTES);

  logic        clk;
  logic        rst_n;
  longint      cycle;
  logic [63:0] now_ns;
  int          seed;
  logic [31:0] random_state;
  int          failures;
  int          frames_checked;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle  <= cycle + 1;
    now_ns <= now_ns + 2;
  end

  function automatic int unsigned random_below(int unsigned limit);
    return (limit == 0) ? 0 : tb_random(random_state) % limit;
  endfunction

  function automatic void fail(input string message);
    failures++;
    $display("FAIL %0t cycle %0d: %s", $time, cycle, message);
  endfunction

  // frame contents: word w of a source frame
  function automatic logic [31:0] pattern(int source, int id, int w);
    logic [31:0] value;
    value = 32'h9e37_79b9 * (source * 4096 + id * 64 + w + 1);
    if (w == 3) value[30] = 1'b0;
    if (w == 4) value[30] = 1'b0;
    if (w == 5 || w == 10) value[23:16] = 8'(CMD_REF_TIME);
    return value;
  endfunction

  // design

  bdc_red_state_t                      red_state;
  logic                                catch_valid;
  logic                                catch_ready;
  logic                                catch_sent;
  bdc_word_t                           catch_word;
  bdc_catch_t                          catch_info;
  logic                                dc_frame_valid;
  logic                                dc_frame_ready;
  bdc_acyclic_req_t                    dc_frame;
  logic                                dma_frame_valid;
  logic                                dma_frame_ready;
  logic               [           2:0] dma_frame_slot;
  logic               [     LEN_W-1:0] dma_frame_bytes;
  logic               [     TAG_W-1:0] dma_release_tag;
  logic               [     GEN_W-1:0] dma_release_gen;
  logic                                tag_alloc_valid;
  logic                                tag_alloc_ready;
  bdc_tag_alloc_req_t                  tag_alloc;
  logic                                tag_alloc_rsp_valid;
  bdc_tag_alloc_rsp_t                  tag_alloc_rsp;
  logic                                release_valid;
  logic                                release_ready;
  bdc_tag_release_t                    release_record;
  logic                                forward_start_valid;
  logic                                forward_start_ready;
  bdc_tag_release_t                    forward_start;
  logic               [    COPIES-1:0] gate_req_valid;
  logic               [     LEN_W-1:0] gate_req_bytes;
  logic               [    COPIES-1:0] gate_rsp_valid;
  logic               [    COPIES-1:0] gate_rsp_open;
  logic               [    COPIES-1:0] room_valid;
  logic               [          31:0] room_ns          [COPIES];
  logic               [    COPIES-1:0] gate_commit_valid;
  logic               [    COPIES-1:0] gate_commit_ready;
  logic               [     LEN_W-1:0] gate_commit_bytes;
  bdc_acyclic_start_t                  gate_commit_start;
  logic               [    COPIES-1:0] gate_skip_valid;
  logic               [    COPIES-1:0] gate_skip_ready;
  logic               [    COPIES-1:0] forward_valid;
  logic               [    COPIES-1:0] forward_ready;
  bdc_word_t                           forward_word;
  logic                                next_launch_valid;
  logic               [      NS_W-1:0] next_launch_ns;

  bdc_redundancy_gate u_gate (
      .clk                (clk),
      .rst_n              (rst_n),
      .enable             (1'b1),
      .now_low_ns         (32'd0),
      .epoch              ('0),
      .fast_cycle_ns      (32'd1000),
      .slow_multiple      (16'd1),
      .red_state          (red_state),
      .catch_valid        (catch_valid),
      .catch_ready        (catch_ready),
      .catch_sent         (catch_sent),
      .catch_word         (catch_word),
      .catch_info         (catch_info),
      .dc_frame_valid     (dc_frame_valid),
      .dc_frame_ready     (dc_frame_ready),
      .dc_frame           (dc_frame),
      .dma_frame_valid    (dma_frame_valid),
      .dma_frame_ready    (dma_frame_ready),
      .dma_frame_slot     (dma_frame_slot),
      .dma_frame_bytes    (dma_frame_bytes),
      .dma_release_tag    (dma_release_tag),
      .dma_release_gen    (dma_release_gen),
      .tag_alloc_valid    (tag_alloc_valid),
      .tag_alloc_ready    (tag_alloc_ready),
      .tag_alloc          (tag_alloc),
      .tag_alloc_rsp_valid(tag_alloc_rsp_valid),
      .tag_alloc_rsp      (tag_alloc_rsp),
      .release_valid      (release_valid),
      .release_ready      (release_ready),
      .release_record     (release_record),
      .forward_start_valid(forward_start_valid),
      .forward_start_ready(forward_start_ready),
      .forward_start      (forward_start),
      .gate_req_valid     (gate_req_valid),
      .gate_req_bytes     (gate_req_bytes),
      .gate_rsp_valid     (gate_rsp_valid),
      .gate_rsp_open      (gate_rsp_open),
      .gate_commit_valid  (gate_commit_valid),
      .gate_commit_ready  (gate_commit_ready),
      .gate_commit_bytes  (gate_commit_bytes),
      .gate_commit_start  (gate_commit_start),
      .gate_skip_valid    (gate_skip_valid),
      .gate_skip_ready    (gate_skip_ready),
      .forward_valid      (forward_valid),
      .forward_ready      (forward_ready),
      .forward_word       (forward_word)
  );

  logic        [COPIES-1:0] slot_read_valid;
  logic        [COPIES-1:0] slot_read_ready;
  logic        [       2:0] slot_read_slot     [COPIES];
  logic        [       8:0] slot_read_word     [COPIES];
  logic        [COPIES-1:0] slot_data_valid;
  bdc_word_t                slot_data          [COPIES];
  logic        [COPIES-1:0] dc_read_valid;
  logic        [COPIES-1:0] dc_read_ready;
  logic        [       8:0] dc_read_word       [COPIES];
  logic        [COPIES-1:0] dc_data_valid;
  bdc_word_t                dc_data            [COPIES];
  logic        [COPIES-1:0] mac_valid;
  logic        [COPIES-1:0] mac_ready;
  bdc_mac_tx_t              mac_tx             [COPIES];
  logic        [COPIES-1:0] mac_report_valid;
  bdc_mac_tx_report_t       mac_report         [COPIES];
  logic        [COPIES-1:0] report_valid;
  logic        [COPIES-1:0] report_ready;
  bdc_launch_report_t       report             [COPIES];

  for (genvar c = 0; c < COPIES; c++) begin : g_mux
    // no cyclic frame is offered
    /* verilator lint_off UNUSEDSIGNAL */
    logic                         launch_ready;
    logic                         frame_read_valid;
    logic [FrameAddressWidth-1:0] frame_read_address;
    logic                         frame_release;
    logic                         mac_report_ready;
    /* verilator lint_on UNUSEDSIGNAL */

    bdc_tx_mux #(
        .Cfg(Cfg)
    ) u_mux (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .copy                   (1'(c)),
        .now_ns                 (now_ns),
        .epoch                  ('0),
        .guard_ns               (32'd200),
        .lead_ns                (32'd10000),
        .red_state              (red_state),
        .time_form              ('1),
        .launch_valid           (1'b0),
        .launch_ready           (launch_ready),
        .launch                 ('0),
        .frame_read_valid       (frame_read_valid),
        .frame_read_ready       (1'b1),
        .frame_read_address     (frame_read_address),
        .frame_data_valid       (1'b0),
        .frame_data             ('0),
        .frame_release          (frame_release),
        .slot_read_valid        (slot_read_valid[c]),
        .slot_read_ready        (slot_read_ready[c]),
        .slot_read_slot         (slot_read_slot[c]),
        .slot_read_word         (slot_read_word[c]),
        .slot_data_valid        (slot_data_valid[c]),
        .slot_data              (slot_data[c]),
        .dc_read_valid          (dc_read_valid[c]),
        .dc_read_ready          (dc_read_ready[c]),
        .dc_read_word           (dc_read_word[c]),
        .dc_data_valid          (dc_data_valid[c]),
        .dc_data                (dc_data[c]),
        .forward_valid          (forward_valid[c]),
        .forward_ready          (forward_ready[c]),
        .forward_word           (forward_word),
        .tx_domain_ready        (1'b1),
        .mac_valid              (mac_valid[c]),
        .mac_ready              (mac_ready[c]),
        .mac_tx                 (mac_tx[c]),
        .mac_report_valid       (mac_report_valid[c]),
        .mac_report_ready       (mac_report_ready),
        .mac_report             (mac_report[c]),
        .report_valid           (report_valid[c]),
        .report_ready           (report_ready[c]),
        .report                 (report[c]),
        .next_launch_valid      (next_launch_valid),
        .next_launch_ns         (next_launch_ns),
        .gate_req_valid         (gate_req_valid[c]),
        .gate_req_bytes         (gate_req_bytes),
        .gate_rsp_valid         (gate_rsp_valid[c]),
        .gate_rsp_open          (gate_rsp_open[c]),
        .room_valid             (room_valid[c]),
        .room_ns                (room_ns[c]),
        .gate_commit_valid      (gate_commit_valid[c]),
        .gate_commit_ready      (gate_commit_ready[c]),
        .gate_commit_bytes      (gate_commit_bytes),
        .gate_commit_start_valid(1'b1),
        .gate_commit_start      (gate_commit_start),
        .gate_skip_valid        (gate_skip_valid[c]),
        .gate_skip_ready        (gate_skip_ready[c])
    );

    // slot memory and DC engine memory: data two cycles after the grant
    logic [1:0] slot_pipe_valid;
    logic [1:0] dc_pipe_valid;
    int         slot_pipe      [2];
    int         dc_pipe        [2];

    always @(posedge clk) begin
      slot_read_ready[c] <= random_below(3) != 0;
      dc_read_ready[c] <= random_below(3) != 0;
      slot_pipe_valid <= {slot_pipe_valid[0], slot_read_valid[c] && slot_read_ready[c]};
      dc_pipe_valid <= {dc_pipe_valid[0], dc_read_valid[c] && dc_read_ready[c]};
      slot_pipe[1] <= slot_pipe[0];
      slot_pipe[0] <= int'(slot_read_slot[c]) * 1024 + int'(slot_read_word[c]);
      dc_pipe[1] <= dc_pipe[0];
      dc_pipe[0] <= int'(dc_read_word[c]);
      slot_data_valid[c] <= slot_pipe_valid[1];
      slot_data[c] <= '0;
      slot_data[c].data <= pattern(3, dma_id_of_slot[slot_pipe[1] / 1024], slot_pipe[1] % 1024);
      dc_data_valid[c] <= dc_pipe_valid[1];
      dc_data[c] <= '0;
      dc_data[c].data <= pattern(2, dc_current_id, dc_pipe[1]);
      if (!rst_n) begin
        slot_pipe_valid <= '0;
        dc_pipe_valid <= '0;
      end
    end

    // MAC: words in, a report per frame some cycles later
    int          mac_ids     [$];
    logic [31:0] words       [$];
    int          word_count;

    always @(posedge clk) begin
      mac_ready[c] <= random_below(8) != 0;
      mac_report_valid[c] <= 1'b0;
      if (rst_n && mac_valid[c] && mac_ready[c]) begin
        if (mac_tx[c].word.sof != (words.size() == 0)) fail("MAC word with a wrong start mark");
        if (mac_tx[c].timed) fail("acyclic frame sent with a launch count");
        words.push_back(mac_tx[c].word.data);
        if (mac_tx[c].word.eof) begin
          frame_out(c, words, mac_tx[c].word.bytes);
          words.delete();
          mac_ids.push_back(int'(mac_tx[c].id));
        end
      end
      if (rst_n && mac_ids.size() > 0 && random_below(4) == 0) begin
        mac_report_valid[c] <= 1'b1;
        mac_report[c] <= '0;
        mac_report[c].id <= REPORT_ID_W'(mac_ids.pop_front());
        mac_report[c].launched <= 1'b1;
      end
      report_ready[c] <= random_below(3) != 0;
    end
  end

  // expected frames and reports

  typedef struct {
    int               source;
    int               id;
    int               words;
    logic [1:0]       tail;
    logic [COPIES-1:0] ports;
    logic [TAG_W-1:0] tag;
    logic [GEN_W-1:0] gen;
    bit               time_dgs;
    bit               copy_bit;
  } expected_t;

  expected_t   expected_frames[COPIES][$];
  int          expected_reports[COPIES][$];
  int          expected_skips[COPIES][$];
  int          dma_id_of_slot[8];
  int          dc_current_id;
  int          sent_frames;

  function automatic void frame_out(int c, logic [31:0] words[$], logic [2:0] last_bytes);
    expected_t e;
    if (expected_frames[c].size() == 0) begin
      fail($sformatf("unexpected frame on port %0d", c));
      return;
    end
    e = expected_frames[c].pop_front();
    frames_checked++;
    if (words.size() != e.words)
      fail($sformatf("port %0d frame of %0d words, expected %0d", c, words.size(), e.words));
    if (last_bytes != (e.tail == 0 ? 3'd4 : 3'(e.tail)))
      fail($sformatf("port %0d last word of %0d bytes", c, last_bytes));
    foreach (words[w]) begin
      logic [31:0] want;
      if (w >= e.words) break;
      want = pattern(e.source, e.id, w);
      if (w == 3) want[30] = e.source == 1 ? e.copy_bit : 1'(c);
      if (w == 4 && e.source == 1) want[30] = 1'b1;
      // a frame forwarded whole is its own last piece, starting at datagram 0
      if (w == 2 && e.source == 1) want[31:24] = 8'h80;
      if ((w == 5 || w == 10) && e.source == 1 && e.time_dgs) want[23:16] = 8'(CMD_NOP);
      if (words[w] !== want)
        fail($sformatf("port %0d source %0d word %0d is %h, expected %h", c, e.source, w, words[w],
                       want));
    end
  endfunction

  always @(posedge clk) begin
    for (int c = 0; c < COPIES; c++) begin
      if (rst_n && report_valid[c] && report_ready[c]) begin
        if (report[c].launched) begin
          if (expected_reports[c].size() == 0 || expected_reports[c][0] != int'(report[c].tag))
            fail($sformatf("port %0d launch report of tag %0d not expected", c, report[c].tag));
          else void'(expected_reports[c].pop_front());
        end else begin
          if (expected_skips[c].size() == 0 || expected_skips[c][0] != int'(report[c].tag))
            fail($sformatf("port %0d skip report of tag %0d not expected", c, report[c].tag));
          else void'(expected_skips[c].pop_front());
          if (report[c].source != SOURCE_DMA) fail("skip report of a frame other than DMA");
        end
        if (report[c].copy != 1'(c)) fail("report copy wrong");
      end
    end
  end

  // tracker side: reserved tags, release and start records

  int           next_tag;
  int           reserved_live[int];
  bdc_tag_alloc_rsp_t last_reserved;
  bdc_tag_release_t expected_release[$];
  bdc_tag_release_t expected_start[$];

  always @(posedge clk) begin
    tag_alloc_ready <= random_below(2) == 0;
    tag_alloc_rsp_valid <= 1'b0;
    release_ready <= random_below(4) != 0;
    forward_start_ready <= random_below(4) != 0;
    if (rst_n && tag_alloc_valid && tag_alloc_ready) begin
      if (tag_alloc.kind != KIND_ACYCLIC || tag_alloc.expected != '1)
        fail("reserved tag asked with the wrong kind or copies");
      tag_alloc_rsp_valid <= 1'b1;
      tag_alloc_rsp.ok <= 1'b1;
      tag_alloc_rsp.tag <= TAG_W'(1008 + next_tag % 16);
      tag_alloc_rsp.gen <= GEN_W'(next_tag / 16);
      last_reserved.tag = TAG_W'(1008 + next_tag % 16);
      last_reserved.gen = GEN_W'(next_tag / 16);
      if (reserved_live.exists(1008 + next_tag % 16))
        fail("reserved tag handed out while still allocated");
      reserved_live[1008 + next_tag % 16] = next_tag / 16;
      next_tag++;
    end
    if (rst_n && release_valid && release_ready) begin
      if (expected_release.size() == 0 || expected_release[0] != release_record)
        fail($sformatf("release %p not expected", release_record));
      else void'(expected_release.pop_front());
      if (release_record.tag >= 1008) begin
        if (!reserved_live.exists(int'(release_record.tag)) ||
            reserved_live[int'(release_record.tag)] != int'(release_record.gen))
          fail($sformatf("release of tag %0d that is not reserved", release_record.tag));
        else reserved_live.delete(int'(release_record.tag));
      end
    end
    if (rst_n && forward_start_valid && forward_start_ready) begin
      if (expected_start.size() == 0 || expected_start[0] != forward_start)
        fail($sformatf("forwarding start %p not expected", forward_start));
      else void'(expected_start.pop_front());
    end
  end

  // sources

  function automatic logic [COPIES-1:0] mode_ports();
    case (red_state.mode)
      MODE_BROKEN: return red_state.open;
      MODE_REVERSED: return red_state.open & 2'b10;
      default: return red_state.open & 2'b01;
    endcase
  endfunction

  function automatic int frame_words(int bytes);
    int padded;
    padded = bytes < 60 ? 60 : bytes;
    return (padded + 3) / 4;
  endfunction

  task automatic send_dma(int slot, int bytes);
    expected_t e;
    int id;
    logic [COPIES-1:0] ports;
    id = sent_frames++;
    dma_id_of_slot[slot] = id;
    @(negedge clk);
    dma_frame_valid = 1'b1;
    dma_frame_slot = 3'(slot);
    dma_frame_bytes = LEN_W'(bytes);
    do @(posedge clk); while (!(dma_frame_valid && dma_frame_ready));
    ports = mode_ports();
    @(negedge clk);
    dma_frame_valid = 1'b0;
    e = '{source: 3, id: id, words: frame_words(bytes), tail: 2'((bytes < 60 ? 60 : bytes) % 4),
          ports: ports, tag: dma_release_tag, gen: dma_release_gen, time_dgs: 0, copy_bit: 0};
    for (int c = 0; c < COPIES; c++) begin
      if (ports[c]) begin
        expected_frames[c].push_back(e);
        expected_reports[c].push_back(int'(dma_release_tag));
      end else begin
        expected_skips[c].push_back(int'(dma_release_tag));
      end
    end
    expected_release.push_back('{tag: dma_release_tag, gen: dma_release_gen, copies: ports, default: '0});
  endtask

  // a DMA frame that finds no port and is withdrawn, as at the gate-wait
  // timeout; its reserved tag must go back to the tracker with no copy
  task automatic withdraw_dma(int slot, int bytes);
    int waited;
    @(negedge clk);
    dma_frame_valid = 1'b1;
    dma_frame_slot = 3'(slot);
    dma_frame_bytes = LEN_W'(bytes);
    waited = 0;
    while (reserved_live.size() == 0 && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    if (reserved_live.size() == 0) fail("no tag reserved for a waiting DMA frame");
    repeat (20 + random_below(50)) @(posedge clk);
    if (dma_frame_ready) fail("DMA frame taken with no port for it");
    @(negedge clk);
    dma_frame_valid = 1'b0;
    expected_release.push_back('{tag: last_reserved.tag, gen: last_reserved.gen, copies: '0, default: '0});
  endtask

  task automatic send_dc(int port, int bytes);
    expected_t e;
    int id;
    id = sent_frames++;
    dc_current_id = id;
    @(negedge clk);
    dc_frame_valid = 1'b1;
    dc_frame = '0;
    dc_frame.ports = port == 0 ? 2'b01 : 2'b10;
    dc_frame.bytes = LEN_W'(bytes);
    dc_frame.tag = TAG_W'(1000 + id % 8);
    dc_frame.gen = GEN_W'(id);
    do @(posedge clk); while (!(dc_frame_valid && dc_frame_ready));
    @(negedge clk);
    dc_frame_valid = 1'b0;
    e = '{source: 2, id: id, words: frame_words(bytes), tail: 2'((bytes < 60 ? 60 : bytes) % 4),
          ports: port == 0 ? 2'b01 : 2'b10, tag: TAG_W'(1000 + id % 8), gen: GEN_W'(id),
          time_dgs: 0, copy_bit: 0};
    expected_frames[port].push_back(e);
    expected_reports[port].push_back(1000 + id % 8);
    expected_release.push_back('{tag: e.tag, gen: e.gen, copies: e.ports, default: '0});
    // the DC engine keeps its frame until it is sent
    while (expected_frames[port].size() > 0) @(posedge clk);
  endtask

  task automatic send_forward(int arrival_port, int bytes, bit time_dgs, bit copy_bit);
    expected_t e;
    int id;
    int words;
    id = sent_frames++;
    words = (bytes + 3) / 4;
    e = '{source: 1, id: id, words: words, tail: 2'(bytes % 4), ports: arrival_port == 0 ? 2'b10 : 2'b01,
          tag: TAG_W'(id % 1000), gen: GEN_W'(id), time_dgs: time_dgs, copy_bit: copy_bit};
    expected_frames[1 - arrival_port].push_back(e);
    expected_reports[1 - arrival_port].push_back(id % 1000);
    expected_start.push_back('{tag: e.tag, gen: e.gen, copies: e.ports, default: '0});
    @(negedge clk);
    catch_info = '0;
    catch_info.tag.tag = e.tag;
    catch_info.tag.gen = e.gen;
    catch_info.tag.copy = copy_bit;
    catch_info.port = 1'(arrival_port);
    catch_info.bytes = LEN_W'(bytes);
    catch_info.time_dgs = time_dgs;
    for (int w = 0; w < words; w++) begin
      logic [31:0] data;
      data = pattern(1, id, w);
      if (w == 3) data[30] = copy_bit;
      catch_valid = 1'b1;
      catch_word.data = data;
      catch_word.bytes = (w == words - 1 && bytes % 4 != 0) ? 3'(bytes % 4) : 3'd4;
      catch_word.sof = w == 0;
      catch_word.eof = w == words - 1;
      do @(posedge clk); while (!(catch_valid && catch_ready));
      // no caught frame of this testbench waits long enough to be drained
      if (!catch_sent) fail($sformatf("caught frame %0d word %0d taken as drained", id, w));
      @(negedge clk);
    end
    catch_valid = 1'b0;
  endtask

  task automatic drain(string where);
    int waited;
    waited = 0;
    while (waited < 20000 && (expected_frames[0].size() + expected_frames[1].size() +
                             expected_reports[0].size() + expected_reports[1].size() +
                             expected_skips[0].size() + expected_skips[1].size() +
                             expected_release.size() + expected_start.size() > 0)) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 20000)
      fail($sformatf("%s: %0d+%0d frames, %0d+%0d reports, %0d+%0d skips, %0d releases, %0d starts left",
                     where, expected_frames[0].size(), expected_frames[1].size(),
                     expected_reports[0].size(), expected_reports[1].size(),
                     expected_skips[0].size(), expected_skips[1].size(), expected_release.size(),
                     expected_start.size()));
  endtask

  // the next cyclic launch: far away, or close enough to close the gates for a while
  bit          gates_held;
  logic [63:0] held_launch;

  always @(posedge clk) begin
    next_launch_ns <= gates_held ? held_launch : now_ns + 64'd500000;
  end

  task automatic hold_gates(int cycles);
    held_launch = now_ns + 64'd300;
    gates_held = 1'b1;
    repeat (cycles) @(posedge clk);
    gates_held = 1'b0;
  endtask

  // A port that settles after a healing takes no acyclic commit
  // ("Interface", Redundancy). The state must have held it for a cycle, as
  // the arbiter registers the port check ahead of the commit.
  logic [COPIES-1:0] settling_before;
  int                settling_holds;

  always @(posedge clk) begin
    if (rst_n && (gate_commit_valid & red_state.settling & settling_before) != '0)
      fail($sformatf("commit on ports %b while %b settle", gate_commit_valid, red_state.settling));
    settling_before <= red_state.settling;
  end

  task automatic set_mode(bdc_ring_mode_e mode, logic [1:0] open);
    @(negedge clk);
    red_state = '0;
    red_state.mode = mode;
    red_state.open = open;
    repeat (4) @(posedge clk);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = tb_seed(seed, 7);
    cycle = 0;
    now_ns = 64'd5000;
    rst_n = 1'b0;
    gates_held = 1'b0;
    next_launch_valid = 1'b1;
    catch_valid = 1'b0;
    catch_word = '0;
    catch_info = '0;
    dc_frame_valid = 1'b0;
    dc_frame = '0;
    dma_frame_valid = 1'b0;
    dma_frame_slot = '0;
    dma_frame_bytes = '0;
    red_state = '0;
    red_state.open = 2'b11;
    next_tag = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    for (int round = 0; round < 40; round++) begin
      case (round % 5)
        0: set_mode(MODE_NORMAL, 2'b11);
        1: set_mode(MODE_BROKEN, 2'b11);
        2: set_mode(MODE_REVERSED, 2'b11);
        3: set_mode(MODE_BROKEN, 2'b01);
        default: set_mode(MODE_BROKEN, 2'b10);
      endcase
      fork
        if (random_below(3) == 0) hold_gates(200 + random_below(400));
        for (int k = 0; k < 3; k++) send_dma((round * 3 + k) % 8, 1 + random_below(1492) + 22);
        if (mode_ports() != 0 && red_state.open[round % 2])
          send_dc(round % 2, 22 + random_below(300));
        if (red_state.open[1 - round % 2])
          send_forward(round % 2, 60 + random_below(1455), random_below(2), random_below(2));
      join
      drain($sformatf("round %0d", round));
    end

    // withdrawn DMA frames: no port in the mode, as on a disabled ring
    for (int round = 0; round < 6; round++) begin
      case (round % 3)
        0: set_mode(MODE_NORMAL, 2'b10);
        1: set_mode(MODE_REVERSED, 2'b01);
        default: set_mode(MODE_BROKEN, 2'b00);
      endcase
      withdraw_dma(round % 8, 60 + random_below(1400));
      drain($sformatf("withdrawn frame %0d", round));
      set_mode(MODE_BROKEN, 2'b11);
      send_dma((round + 3) % 8, 60 + random_below(1400));
      drain($sformatf("frame after withdrawn frame %0d", round));
    end
    if (reserved_live.size() != 0)
      fail($sformatf("%0d reserved tags never released", reserved_live.size()));

    // the port left out of a healed mode settles: DC engine and forwarded
    // frames for it wait until it is released, DMA frames go by the mode
    for (int round = 0; round < 6; round++) begin
      int held;
      held = round % 2 == 0 ? 0 : 1;
      set_mode(held == 0 ? MODE_REVERSED : MODE_NORMAL, 2'b11);
      @(negedge clk);
      red_state.settling = held == 0 ? 2'b01 : 2'b10;
      repeat (2) @(posedge clk);
      fork
        if (round < 4) send_dc(held, 22 + random_below(300));
        if (round >= 2) send_forward(1 - held, 60 + random_below(1455), 1'b0, random_below(2));
        send_dma((round + 5) % 8, 60 + random_below(1400));
        begin
          repeat (300 + random_below(300)) @(posedge clk);
          if (!dc_frame_valid && expected_frames[held].size() == 0)
            fail("no frame waited for a settling port");
          @(negedge clk);
          red_state.settling = '0;
          settling_holds++;
        end
      join
      drain($sformatf("settling round %0d", round));
    end
    if (settling_holds != 6) fail($sformatf("%0d settling rounds", settling_holds));

    if (frames_checked < 100) fail($sformatf("only %0d frames checked", frames_checked));
    if (failures == 0) $display("PASS bdc_acyclic_tb seed %0d (%0d frames)", seed, frames_checked);
    else $display("FAIL bdc_acyclic_tb seed %0d: %0d errors", seed, failures);
    $finish;
  end

  always @(posedge clk) begin
    if (cycle > 5_000_000) begin
      $display("FAIL bdc_acyclic_tb: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

endmodule
