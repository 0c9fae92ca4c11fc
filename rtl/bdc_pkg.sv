package bdc_pkg;

  // each build uses only part of the shared constants
  /* verilator lint_off UNUSEDPARAM */

  // block shape
  localparam int unsigned RINGS = 2;
  localparam int unsigned PORTS = 4;
  localparam int unsigned PORT_W = 2;
  localparam int unsigned COPIES = 2;

  // system time
  localparam int unsigned NS_W = 64;
  localparam int unsigned FRAC_W = 32;
  localparam int unsigned RATE_W = 32;
  localparam int unsigned EPOCH_W = 8;
  localparam int unsigned TICK_NS = 2;
  localparam logic [FRAC_W-1:0] TICK_FRAC = 32'd357913941;
  localparam int unsigned TICK_REMAINDER = 4;
  localparam int unsigned TICK_MODULUS = 12;

  // 500 ppm of 25/12 ns in units of 2^-32 ns, rounded down
  localparam int signed RATE_LIMIT = 4473924;

  // gmii counts
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned GMII_PERIOD_NS = 8;
  localparam int unsigned SKEW_W = 28;
  localparam int unsigned RATE_SUM_W = 48;

  // frame stream
  localparam int unsigned WORD_W = 32;
  localparam int unsigned WORD_BYTES = 4;
  localparam int unsigned LEN_W = 16;
  localparam int unsigned REPORT_ID_W = 8;

  // tags, slots and descriptors
  localparam int unsigned TAG_W = 10;
  localparam int unsigned GEN_W = 4;
  localparam int unsigned SLOT_W = 6;
  localparam int unsigned DESC_W = 9;
  localparam int unsigned CYCLE_W = 32;
  localparam int unsigned WIRE_CYCLE_W = 16;
  localparam int unsigned HOP_W = 16;
  localparam int unsigned WKC_W = 16;
  localparam int unsigned NODE_W = 9;
  localparam int unsigned DG_LEN_W = 11;
  // first datagram index of a forwarded piece
  localparam int unsigned PIECE_W = 7;

  // process images
  localparam int unsigned LINE_W = 128;
  localparam int unsigned LINE_BYTES = 16;
  localparam int unsigned IMAGE_ADDR_W = 14;
  localparam int unsigned IMAGE_LINE_W = 10;

  // wire format, byte offsets from the destination address
  localparam int unsigned ETH_HEADER_BYTES = 14;
  localparam int unsigned FB_HEADER_OFFSET = 14;
  localparam int unsigned FB_HEADER_BYTES = 8;
  localparam int unsigned DG_AREA_OFFSET = 22;
  localparam int unsigned DG_HEADER_BYTES = 10;
  localparam int unsigned WKC_BYTES = 2;
  localparam int unsigned MIN_FRAME_BYTES = 60;
  localparam int unsigned MAX_FRAME_BYTES = 1514;
  localparam int unsigned FCS_BYTES = 4;
  localparam int unsigned PREAMBLE_BYTES = 8;
  localparam int unsigned IFG_BYTES = 12;

  // build-time configuration
  typedef struct packed {
    int unsigned tags;
    int unsigned reserved_tags;
    int unsigned slots;
    int unsigned descriptors;
    int unsigned image_bytes;
    int unsigned rx_buffer_bytes;
    int unsigned tx_memory_bytes;
    int unsigned mac_fifo_depth;
    int unsigned nodes;
    int unsigned acyclic_slots;
    int unsigned acyclic_slot_bytes;
    int unsigned dma_outstanding;
    int unsigned error_log_depth;
    int unsigned map_window;
  } bdc_cfg_t;

  localparam bdc_cfg_t BDC_CFG_DEFAULT = '{
      tags: 1024,
      reserved_tags: 16,
      slots: 64,
      descriptors: 512,
      image_bytes: 16384,
      rx_buffer_bytes: 65536,
      tx_memory_bytes: 8192,
      mac_fifo_depth: 32,
      nodes: 256,
      acyclic_slots: 8,
      acyclic_slot_bytes: 2048,
      dma_outstanding: 8,
      error_log_depth: 32,
      map_window: 32
  };

  // time
  typedef struct packed {
    logic [NS_W-1:0]   ns;
    logic [FRAC_W-1:0] frac;
  } bdc_time_t;

  // system time of the start of one gmii count, with the measured period
  typedef struct packed {
    logic                     valid;
    logic [COUNT_W-1:0]       count;
    bdc_time_t                at;
    logic signed [SKEW_W-1:0] skew;
  } bdc_time_map_t;

  // step is relative and signed, load is absolute, load wins over step
  typedef struct packed {
    logic             step;
    logic [NS_W-1:0]  step_ns;
    logic             rate_valid;
    logic signed [RATE_W-1:0] rate;
    logic             load;
    logic [NS_W-1:0]  load_ns;
  } bdc_time_ctrl_t;

  // servo sample: reference time less own time, modulo 2^32 ns, in 1/256 ns
  localparam int unsigned OFFSET_FRAC_W = 8;
  localparam int unsigned SAMPLE_W = 32 + OFFSET_FRAC_W;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] offset;
    logic [EPOCH_W-1:0]         epoch;
  } bdc_servo_sample_t;

  // servo settings, held by the registers
  typedef struct packed {
    logic        enable;
    logic        ref_ring;
    logic        step_enable;
    logic [15:0] kp_mantissa;
    logic [5:0]  kp_shift;
    logic [15:0] ki_mantissa;
    logic [5:0]  ki_shift;
    logic [31:0] clamp;
    logic [31:0] step_threshold;
    logic [7:0]  hold_cycles;
  } bdc_servo_ctrl_t;

  // servo state, to the registers; the events are one-cycle pulses
  typedef struct packed {
    logic               running;
    logic               holding;
    logic               settling;
    logic               locked;
    logic               stepped;
    logic               step_event;
    logic               hold_event;
    logic signed [31:0] offset;
    logic signed [31:0] integrator;
    logic signed [RATE_W-1:0] rate;
    logic [31:0]        samples;
    logic [31:0]        discards;
    logic [31:0]        steps;
  } bdc_servo_status_t;

  // time map conversions
  typedef struct packed {
    logic [COUNT_W-1:0] count;
  } bdc_count_to_time_req_t;

  typedef struct packed {
    logic      ok;
    bdc_time_t at;
  } bdc_count_to_time_rsp_t;

  typedef struct packed {
    logic [NS_W-1:0] ns;
  } bdc_time_to_count_req_t;

  typedef struct packed {
    logic               ok;
    logic [COUNT_W-1:0] count;
  } bdc_time_to_count_rsp_t;

  // frame stream words, byte n in bits [8n+7:8n]
  typedef struct packed {
    logic [WORD_W-1:0] data;
    logic [2:0]        bytes;
    logic              sof;
    logic              eof;
  } bdc_word_t;

  typedef struct packed {
    bdc_word_t              word;
    logic                   timed;
    logic [COUNT_W-1:0]     launch_count;
    logic [REPORT_ID_W-1:0] id;
  } bdc_mac_tx_t;

  typedef struct packed {
    logic [REPORT_ID_W-1:0] id;
    logic                   launched;
    logic                   late;
    logic                   aborted;
    logic [COUNT_W-1:0]     sfd_count;
  } bdc_mac_tx_report_t;

  typedef struct packed {
    logic fcs_error;
    logic runt;
    logic oversize;
    logic rx_error;
    logic truncated;
    logic overflow;
  } bdc_rx_status_t;

  typedef struct packed {
    bdc_word_t          word;
    bdc_rx_status_t     status;
    logic [COUNT_W-1:0] sfd_count;
  } bdc_mac_rx_t;

  // stored frame at the head of a receive buffer queue, base is a word address
  typedef struct packed {
    logic [15:0]        base;
    logic [LEN_W-1:0]   bytes;
    bdc_rx_status_t     status;
    logic [COUNT_W-1:0] sfd_count;
  } bdc_rx_desc_t;

  typedef struct packed {
    logic [31:0] frames_out;
    logic [31:0] bytes_out;
    logic [31:0] frames_in;
    logic [31:0] bytes_in;
    logic [31:0] fcs_errors;
    logic [31:0] runts;
    logic [31:0] oversize;
    logic [31:0] rx_errors;
    logic [31:0] aborted;
    logic [31:0] overflows;
    logic [31:0] late;
  } bdc_mac_stats_t;

  // fieldbus header tag word
  typedef struct packed {
    logic             ring;
    logic             copy;
    logic [GEN_W-1:0] gen;
    logic [TAG_W-1:0] tag;
  } bdc_wire_tag_t;

  typedef enum logic [7:0] {
    CMD_NOP      = 8'h00,
    CMD_POS_RD   = 8'h01,
    CMD_POS_WR   = 8'h02,
    CMD_POS_RW   = 8'h03,
    CMD_CFG_RD   = 8'h04,
    CMD_CFG_WR   = 8'h05,
    CMD_CFG_RW   = 8'h06,
    CMD_BC_RD    = 8'h07,
    CMD_BC_WR    = 8'h08,
    CMD_BC_RW    = 8'h09,
    CMD_LOG_RD   = 8'h0A,
    CMD_LOG_WR   = 8'h0B,
    CMD_LOG_RW   = 8'h0C,
    CMD_REF_TIME = 8'h0D,
    CMD_LATCH    = 8'h0E
  } bdc_cmd_e;

  // frame table
  typedef enum logic {
    CLASS_FAST = 1'b0,
    CLASS_SLOW = 1'b1
  } bdc_cycle_class_e;

  typedef struct packed {
    logic             valid;
    bdc_cycle_class_e cycle_class;
    logic [31:0]      offset_ns;
    logic [DESC_W-1:0] first_desc;
    logic [DESC_W:0]  desc_count;
  } bdc_slot_t;

  typedef struct packed {
    bdc_cmd_e                command;
    logic [31:0]             address;
    logic [DG_LEN_W-1:0]     out_len;
    logic [DG_LEN_W-1:0]     in_len;
    logic [IMAGE_ADDR_W-1:0] out_offset;
    logic [IMAGE_ADDR_W-1:0] in_offset;
    logic [WKC_W-1:0]        expected_wkc;
  } bdc_desc_t;

  // A commit write starts the check of the shadow bank, and a clear write
  // zeroes slot index (below the slot count) and descriptor index of one
  // bank, the active one when active is set.
  typedef enum logic [1:0] {
    TABLE_SLOT = 2'd0,
    TABLE_DESC = 2'd1,
    TABLE_COMMIT = 2'd2,
    TABLE_CLEAR = 2'd3
  } bdc_table_kind_e;

  // register access to the table, of the shadow bank unless active is set
  typedef struct packed {
    bdc_table_kind_e   kind;
    logic              write;
    logic              active;
    logic [DESC_W-1:0] index;
    bdc_slot_t         slot;
    bdc_desc_t         desc;
  } bdc_table_req_t;

  typedef struct packed {
    bdc_slot_t slot;
    bdc_desc_t desc;
  } bdc_table_rsp_t;

  // table read by a unit, slot or descriptor of one bank
  typedef struct packed {
    bdc_table_kind_e   kind;
    logic              bank;
    logic [DESC_W-1:0] index;
  } bdc_table_read_t;

  // run-time ring settings, held by the registers
  typedef struct packed {
    logic                enable;
    logic [15:0]         ethertype;
    logic [47:0]         source_mac;
    logic [47:0]         destination_mac;
    logic [NODE_W-1:0]   node_count;
    logic [NS_W-1:0]     start_ns;
    logic [31:0]         fast_cycle_ns;
    logic [15:0]         slow_multiple;
    logic [31:0]         lead_ns;
    logic [31:0]         guard_ns;
    logic [31:0]         timeout_normal_ns;
    logic [31:0]         timeout_broken_ns;
  } bdc_ring_ctrl_t;

  // ring state and events, to the registers; the events are one-cycle pulses
  typedef struct packed {
    logic                running;
    logic                draining;
    logic                broken;
    logic [CYCLE_W-1:0]  cycle;
    logic                hops_valid;
    logic [NODE_W-1:0]   hops;
    logic                commit_pending;
    logic                output_bank;
    logic                input_bank;
    logic                table_busy;
    logic                table_pending;
    logic                table_bank;
    logic                table_rejected;
    logic [3:0]          table_reason;
    logic [31:0]         table_gap;
    logic                table_event;
    logic                input_swap;
    logic [CYCLE_W-1:0]  input_cycle;
    logic                frame_error;
    logic                break_event;
    logic                healed;
    logic                frame_lost;
    logic                not_launched;
    logic                copy_dropped;
    logic                grid_valid;
    logic [NS_W-1:0]     grid_ns;
    logic [15:0]         grid_position;
  } bdc_ring_status_t;

  // scheduler to builder
  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [CYCLE_W-1:0] cycle;
    logic               bank;
    logic [NS_W-1:0]    launch_ns;
    logic [COUNT_W-1:0] launch_count;
    logic [COPIES-1:0]  copies;
    logic               broken;
    logic [EPOCH_W-1:0] epoch;
    // no transmit count, so the frame is only retired as not launched
    logic               no_count;
  } bdc_build_req_t;

  // builder to transmit mux
  typedef struct packed {
    logic [15:0]        base;
    logic [LEN_W-1:0]   bytes;
    logic [TAG_W-1:0]   tag;
    logic [GEN_W-1:0]   gen;
    logic [COPIES-1:0]  copies;
    logic               timed;
    logic [COUNT_W-1:0] launch_count;
    // the count was converted in the present step epoch
    logic               count_valid;
    // built before a step for the step cycle or one after it
    logic               stale;
    logic [SLOT_W-1:0]  slot;
    logic [CYCLE_W-1:0] cycle;
    logic [NS_W-1:0]    launch_ns;
    logic               time_dgs;
    logic [EPOCH_W-1:0] epoch;
    // egress time of the S copy, which the S mux writes into its time datagrams
    logic [NS_W-1:0]    secondary_egress_ns;
  } bdc_launch_t;

  // where a transmit mux takes a frame from
  typedef enum logic [1:0] {
    SOURCE_CYCLIC  = 2'd0,
    SOURCE_FORWARD = 2'd1,
    SOURCE_DC      = 2'd2,
    SOURCE_DMA     = 2'd3
  } bdc_tx_source_e;

  // transmit mux to tracker, return processor and dc engine, one per copy
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [GEN_W-1:0]   gen;
    logic               copy;
    logic               launched;
    logic               late;
    logic               aborted;
    logic [COUNT_W-1:0] sfd_count;
    logic [SLOT_W-1:0]  slot;
    logic [CYCLE_W-1:0] cycle;
    logic               no_tag;
    bdc_tx_source_e     source;
  } bdc_launch_report_t;

  // scheduler cycle events
  typedef struct packed {
    logic [CYCLE_W-1:0] cycle;
    logic               slow_boundary;
    logic               bank;
  } bdc_cycle_event_t;

  typedef enum logic [1:0] {
    KIND_CYCLIC  = 2'd0,
    KIND_ACYCLIC = 2'd1,
    KIND_DC      = 2'd2
  } bdc_frame_kind_e;

  // tag record as held by the tracker
  typedef struct packed {
    bdc_frame_kind_e    kind;
    logic [SLOT_W-1:0]  slot;
    logic [CYCLE_W-1:0] cycle;
    logic               bank;
    logic [NS_W-1:0]    launch_ns;
    logic [EPOCH_W-1:0] epoch;
    logic [COPIES-1:0]  expected;
    logic [COPIES-1:0]  returned;
    logic               broken;
    logic               forwarded;
  } bdc_tag_rec_t;

  typedef struct packed {
    bdc_frame_kind_e    kind;
    logic [SLOT_W-1:0]  slot;
    logic [CYCLE_W-1:0] cycle;
    logic               bank;
    logic [NS_W-1:0]    launch_ns;
    logic [EPOCH_W-1:0] epoch;
    logic [COPIES-1:0]  expected;
    logic               broken;
  } bdc_tag_alloc_req_t;

  typedef struct packed {
    logic             ok;
    logic [TAG_W-1:0] tag;
    logic [GEN_W-1:0] gen;
  } bdc_tag_alloc_rsp_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [GEN_W-1:0] gen;
  } bdc_tag_lookup_req_t;

  // valid: in flight with the generation asked for; live: in flight at all
  // first: the first datagram index that the next piece of a forwarded frame must carry
  typedef struct packed {
    logic               valid;
    logic               live;
    logic [PIECE_W-1:0] first;
    bdc_tag_rec_t       rec;
  } bdc_tag_lookup_rsp_t;

  // unarrive clears the arrival mark of a copy dropped for its checks or handed off;
  // a returned forwarded frame names its first datagram index, and a piece
  // taken before the last one sets piece with the datagrams it held
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [GEN_W-1:0]   gen;
    logic [COPIES-1:0]  returned;
    logic               complete;
    logic               forwarded;
    logic [COPIES-1:0]  unarrive;
    logic               piece;
    logic [PIECE_W-1:0] first;
    logic [PIECE_W-1:0] datagrams;
  } bdc_tag_update_t;

  // a copy stored whole with a good FCS, from a receive buffer to the tracker
  // and the redundancy manager; first and more come from the piece field of a
  // frame with F set
  typedef struct packed {
    bdc_wire_tag_t           tag;
    logic [WIRE_CYCLE_W-1:0] cycle;
    logic [HOP_W-1:0]        hop;
    logic                    forwarded;
    logic [PIECE_W-1:0]      first;
    logic                    more;
  } bdc_arrival_t;

  // no_tag: a cyclic frame refused a tag, retired as not launched; tag and gen are zero
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [GEN_W-1:0] gen;
    logic             lost;
    logic             no_tag;
    bdc_tag_rec_t     rec;
  } bdc_tag_retire_t;

  // tracker stages and its deadline queues
  localparam int unsigned TAG_SERIAL_W = 16;
  localparam int unsigned TAG_QUEUES = 4;
  localparam int unsigned TAG_QUEUE_W = 2;
  localparam int unsigned TAG_QUEUE_NORMAL = 0;
  localparam int unsigned TAG_QUEUE_BROKEN = 1;
  localparam int unsigned TAG_QUEUE_EXTENSION = 2;
  localparam int unsigned TAG_QUEUE_FORWARDING = 3;

  // held: a due deadline was dropped because every copy it waited for had arrived;
  // started: a caught frame went out on the other port; pieces of a forwarded
  // frame: started, taken, first index of the next to take, and whether the
  // last one has started
  typedef struct packed {
    logic                    live;
    logic [GEN_W-1:0]        gen;
    logic                    extended;
    logic                    held;
    logic                    started;
    logic [TAG_SERIAL_W-1:0] serial;
    logic [PIECE_W-1:0]      pieces_sent;
    logic [PIECE_W-1:0]      pieces_taken;
    logic [PIECE_W-1:0]      next_first;
    logic                    last_sent;
    bdc_tag_rec_t            rec;
  } bdc_tag_word_t;

  // arrival mark of one copy, valid for one generation and cycle, with the
  // piece field of a forwarded frame
  typedef struct packed {
    logic                    valid;
    logic [GEN_W-1:0]        gen;
    logic [WIRE_CYCLE_W-1:0] cycle;
    logic                    whole;
    logic [PIECE_W-1:0]      first;
    logic                    more;
  } bdc_tag_mark_t;

  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    logic [GEN_W-1:0]        gen;
    logic [TAG_SERIAL_W-1:0] serial;
  } bdc_tag_entry_t;

  typedef enum logic [1:0] {
    CHANGE_REPORT,
    CHANGE_RELEASE,
    CHANGE_START
  } bdc_tag_change_e;

  // process image access, one 128-bit line
  typedef struct packed {
    logic                    write;
    logic [IMAGE_LINE_W-1:0] line;
    logic [LINE_W-1:0]       wdata;
    logic [LINE_BYTES-1:0]   strobe;
  } bdc_image_req_t;

  typedef struct packed {
    logic [LINE_W-1:0] rdata;
  } bdc_image_rsp_t;

  // bytes for the input image from the return processor, byte i at address + i
  typedef struct packed {
    logic [IMAGE_ADDR_W-1:0] address;
    logic [WORD_W-1:0]       data;
    logic [2:0]              bytes;
    logic                    merge;
    logic                    last;
  } bdc_return_chunk_t;

  // what the return processor keeps per tag between copies
  typedef struct packed {
    logic [COPIES-1:0] ports;
    logic              merged;
    logic              length_error;
    logic              wkc_short;
    logic [NODE_W-1:0] hop;
  } bdc_return_flags_t;

  // per-frame status word
  typedef struct packed {
    logic [14:0]       reserved;
    logic              overtaken;
    logic [NODE_W-1:0] hop;
    logic              wkc_short;
    logic              length_error;
    logic              merged;
    logic              not_launched;
    logic              lost;
    logic              returned_s;
    logic              returned_p;
  } bdc_frame_status_t;

  // redundancy events
  typedef enum logic [2:0] {
    EVENT_LINK_DOWN   = 3'd0,
    EVENT_LINK_UP     = 3'd1,
    EVENT_WRONG_PORT  = 3'd2,
    EVENT_SHORT_HOP   = 3'd3,
    EVENT_TRUNCATED   = 3'd4,
    EVENT_MISSING     = 3'd5,
    EVENT_WKC_SHORT   = 3'd6
  } bdc_event_kind_e;

  // copy is the copy bit of the frame, port the port it arrived on
  typedef struct packed {
    bdc_event_kind_e   kind;
    logic              copy;
    logic              port;
    logic [TAG_W-1:0]  tag;
    logic [HOP_W-1:0]  hop;
  } bdc_event_t;

  typedef enum logic [1:0] {
    MODE_NORMAL   = 2'd0,
    MODE_BROKEN   = 2'd1,
    MODE_REVERSED = 2'd2
  } bdc_ring_mode_e;

  // redundancy state of a ring; open is effective link and open, P then S;
  // settling holds acyclic frames off a port just after a healing
  typedef struct packed {
    bdc_ring_mode_e    mode;
    logic [COPIES-1:0] open;
    logic [COPIES-1:0] settling;
    logic              detect;
    logic              closed;
    logic              position_valid;
    logic [NODE_W-1:0] position;
  } bdc_red_state_t;

  // every copy the return processor accepts; dual when both copies were sent
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             copy;
    logic             port;
    logic [HOP_W-1:0] hop;
    logic             forwarded;
    logic             broken;
    logic             dual;
    logic             complete;
  } bdc_copy_seen_t;

  // a caught copy handed to forwarding, valid with its first word; bytes
  // without FCS, and it leaves by the port other than the one it came back on;
  // cuttable marks a cyclic frame other than the system frame, and a piece
  // names its first datagram index, with more set for all but the last
  typedef struct packed {
    bdc_wire_tag_t      tag;
    logic [CYCLE_W-1:0] cycle;
    logic               port;
    logic [LEN_W-1:0]   bytes;
    logic               time_dgs;
    logic               cuttable;
    logic [PIECE_W-1:0] first;
    logic               more;
  } bdc_catch_t;

  // an acyclic frame committed at the gate of a transmit mux
  // a forwarded piece names its first datagram index, and more is set for
  // every piece but the last
  typedef struct packed {
    bdc_tx_source_e     source;
    logic [LEN_W-1:0]   bytes;
    logic [TAG_W-1:0]   tag;
    logic [GEN_W-1:0]   gen;
    logic [2:0]         slot;
    logic               time_dgs;
    logic [PIECE_W-1:0] first;
    logic               more;
  } bdc_acyclic_start_t;

  // an acyclic frame released at the gate, or a caught frame started on the
  // other port, with the copies it was sent as
  // a start names the piece's first datagram index, and more is set for every
  // piece but the last
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [GEN_W-1:0]   gen;
    logic [COPIES-1:0]  copies;
    logic [PIECE_W-1:0] first;
    logic               more;
  } bdc_tag_release_t;

  // RED_CTRL, and RED_CMD.RETURN as a one-cycle pulse
  typedef struct packed {
    logic detect;
    logic force_broken;
    logic heal;
    logic return_cmd;
  } bdc_red_ctrl_t;

  // RED_STATUS.ABANDON_REASON
  typedef enum logic [1:0] {
    ABANDON_NONE = 2'd0,
    ABANDON_HOLD = 2'd1,
    ABANDON_UNANSWERED = 2'd2
  } bdc_heal_abandon_e;

  // RED_STATUS fields, counters and one-cycle event pulses, to the registers
  typedef struct packed {
    logic              broken;
    logic              healing;
    logic              position_valid;
    logic              reversed;
    logic              p_closed;
    logic              s_closed;
    logic              closed;
    logic              returning;
    logic              abandoned;
    bdc_heal_abandon_e abandon_reason;
    logic [NODE_W-1:0] position;
    logic [6:0]        events;
    logic [31:0]       breaks;
    logic [31:0]       heals;
    logic              break_event;
    logic              healed;
  } bdc_red_status_t;

  // path times around segment k from the DC node table, in ns: launch on P to
  // port 0 of node k, forward time of node k, launch on S to port 1 of node
  // k+1, return time of node k+1
  typedef struct packed {
    logic [31:0] s_p;
    logic [31:0] f_k;
    logic [31:0] s_s;
    logic [31:0] r_k1;
  } bdc_heal_times_t;

  // error log
  typedef enum logic [7:0] {
    ERR_NONE          = 8'h00,
    ERR_RX_FCS        = 8'h01,
    ERR_RX_TRUNCATED  = 8'h02,
    ERR_RX_OVERSIZE   = 8'h03,
    ERR_RX_RUNT       = 8'h04,
    ERR_RX_OVERFLOW   = 8'h05,
    ERR_BUFFER_FULL   = 8'h06,
    ERR_UNKNOWN_TAG   = 8'h07,
    ERR_STALE_GEN     = 8'h08,
    ERR_LENGTH        = 8'h09,
    ERR_STRUCTURE     = 8'h0A,
    ERR_WKC_SHORT     = 8'h0B,
    ERR_LOST          = 8'h0C,
    ERR_NOT_LAUNCHED  = 8'h0D,
    ERR_TAGS_EXHAUSTED = 8'h0E,
    ERR_BUILD_LATE    = 8'h0F,
    ERR_TX_LATE       = 8'h10,
    ERR_TX_ABORTED    = 8'h11,
    ERR_RX_ERROR      = 8'h12,
    ERR_LINK_DOWN     = 8'h13,
    ERR_DMA_AXI       = 8'h14,
    ERR_DMA_DESCRIPTOR = 8'h15,
    ERR_DMA_TOO_LONG  = 8'h16,
    ERR_DMA_GATE_TIMEOUT = 8'h17,
    ERR_DC_FAILED     = 8'h18
  } bdc_error_code_e;

  typedef struct packed {
    bdc_error_code_e  code;
    logic             ring;
    logic [PORT_W-1:0] port;
    logic [TAG_W-1:0] tag;
    logic [NS_W-1:0]  time_ns;
  } bdc_error_t;

  // block datagrams of the system frame
  localparam int unsigned TIME_DG_BYTES = 20;
  localparam int unsigned SOURCE_DG_OFFSET = 22;
  localparam int unsigned MAIN_DG_OFFSET = 42;
  localparam int unsigned BLOCK_AREA_BYTES = 256;
  localparam int unsigned QUEUED_AREA_BYTES = 216;
  localparam int unsigned DC_QUEUED_BYTES = 160;
  localparam int unsigned RED_QUEUED_BYTES = 56;
  localparam int unsigned BLOCK_BYTES_W = 9;
  // queued datagram sources of the builder, in frame order
  localparam int unsigned SYS_DC = 0;
  localparam int unsigned SYS_RED = 1;
  localparam int unsigned SYS_SOURCES = 2;

  // form of the two time datagrams in one copy, REF_TIME when set, NOP when clear
  typedef struct packed {
    logic source;
    logic main;
  } bdc_time_form_t;

  // a datagram queued for the next system frame; out_len bytes of output data
  // follow on the source's data port, and the inputs and WKC go out as zero
  typedef struct packed {
    bdc_cmd_e            command;
    logic [31:0]         address;
    logic [DG_LEN_W-1:0] out_len;
    logic [DG_LEN_W-1:0] in_len;
    logic                last;
  } bdc_sys_dg_t;

  // what the builder put ahead of slot 0's descriptors, per fast cycle
  typedef struct packed {
    logic [CYCLE_W-1:0]       cycle;
    logic                     time_dgs;
    logic [BLOCK_BYTES_W-1:0] bytes;
  } bdc_block_record_t;

  // an acyclic frame offered to the transmit muxes of a ring; its words follow
  // on the source's word port
  typedef struct packed {
    logic [COPIES-1:0] ports;
    logic [LEN_W-1:0]  bytes;
    logic [TAG_W-1:0]  tag;
    logic [GEN_W-1:0]  gen;
  } bdc_acyclic_req_t;

  // a returned DC engine frame, or the block area of a returned system frame
  typedef struct packed {
    logic               port;
    logic [TAG_W-1:0]   tag;
    logic [HOP_W-1:0]   hop;
    logic [COUNT_W-1:0] sfd_count;
    logic [EPOCH_W-1:0] epoch;
    logic [CYCLE_W-1:0] cycle;
    logic               forwarded;
    // marks of an acyclic copy
    logic               complete;
    logic               preview;
  } bdc_dc_return_t;

  // path changes from the redundancy manager to the DC engine
  typedef enum logic [2:0] {
    PATH_BREAK          = 3'd0,
    PATH_POSITION       = 3'd1,
    PATH_CLOSED         = 3'd2,
    PATH_HEAL_NORMAL    = 3'd3,
    PATH_HEAL_REVERSED  = 3'd4,
    PATH_RETURN_PREPARE = 3'd5,
    PATH_RETURN_DONE    = 3'd6
  } bdc_path_kind_e;

  // a healing or a return prepare carries the identifier of its HOLD writes,
  // and the engine answers exactly once with that identifier
  localparam int unsigned HOLD_ID_W = 2;

  typedef struct packed {
    bdc_path_kind_e       kind;
    logic [NODE_W-1:0]    position;
    logic [HOLD_ID_W-1:0] hold_id;
  } bdc_path_event_t;

  typedef struct packed {
    logic [HOLD_ID_W-1:0] id;
    logic                 ok;
  } bdc_hold_answer_t;

  // DC engine frames, each for up to 16 consecutive nodes
  localparam int unsigned DC_NODES_PER_FRAME = 16;

  // Updates of the DC engine outside a measurement: the delays of the nodes
  // whose path a break or a return changed, after a walk of the node table,
  // the HOLD writes before a healing or a return, and the release after a
  // fallback. One waits while another or a measurement runs.
  typedef enum logic [1:0] {
    UPDATE_BREAK,
    UPDATE_HOLD,
    UPDATE_RETURN,
    UPDATE_FALLBACK
  } bdc_dc_update_e;

  typedef struct packed {
    bdc_dc_update_e    kind;
    logic              walk;
    logic              forward;
    logic [NODE_W-1:0] position;
    logic [NODE_W-1:0] first;
    logic [NODE_W-1:0] last;
    logic              port;
    logic              hold_first;
  } bdc_dc_update_t;

  // conversions of the DC engine's launch and arrival counts
  typedef enum logic [2:0] {
    CONVERT_EGRESS_P,
    CONVERT_EGRESS_S,
    CONVERT_ARRIVAL_S,
    CONVERT_ARRIVAL_P,
    CONVERT_EGRESS_TIME
  } bdc_dc_convert_e;

  typedef enum logic [2:0] {
    DC_JOB_LATCH      = 3'd0,
    DC_JOB_READ_FIRST = 3'd1,
    DC_JOB_READ_LATCH = 3'd2,
    DC_JOB_READ_RATE  = 3'd3,
    DC_JOB_READ_TIME  = 3'd4,
    DC_JOB_WRITE      = 3'd5,
    DC_JOB_WRITE_PATH = 3'd6,
    DC_JOB_HOLD       = 3'd7
  } bdc_dc_job_kind_e;

  typedef struct packed {
    bdc_dc_job_kind_e  kind;
    logic              port;
    logic [NODE_W-1:0] first_node;
    logic [4:0]        count;
  } bdc_dc_job_t;

  // DC engine settings, held by the registers; start and stop (ABORT) are pulses
  typedef struct packed {
    logic        ref_time;
    logic [15:0] ref_address;
    logic [2:0]  log2_rounds;
    logic [5:0]  log2_baseline;
    logic        start;
    logic        stop;
  } bdc_dc_ctrl_t;

  // DC engine state, to the registers; done_event is the RING_DC cause pulse
  typedef struct packed {
    logic [2:0]  state;
    logic [4:0]  round;
    logic        done;
    logic        failed;
    logic        path_change;
    logic        busy;
    logic [3:0]  reason;
    logic [31:0] ref_delay;
    logic [31:0] last_segment;
    logic        done_event;
  } bdc_dc_status_t;

  // sync outputs and latch inputs, bit k = 2r + i for line i of ring r
  localparam int unsigned SYNC_PER_RING = 2;
  localparam int unsigned SYNC_LINES = RINGS * SYNC_PER_RING;

  // one sync output, SYNC_CTRL, SYNC_PHASE and SYNC_WIDTH
  typedef struct packed {
    logic        enable;
    logic        slow;
    logic [31:0] phase_ns;
    logic [31:0] width_ns;
  } bdc_sync_out_ctrl_t;

  // one latch input, LATCH_STATUS and its two times
  typedef struct packed {
    logic            rise_valid;
    logic            fall_valid;
    logic            rise_missed;
    logic            fall_missed;
    logic [NS_W-1:0] rise_ns;
    logic [NS_W-1:0] fall_ns;
  } bdc_latch_record_t;

  // sync and latch settings, held by the registers; latch_clear is the
  // one-cycle write-one-to-clear of LATCH_STATUS, in its bit order
  typedef struct packed {
    bdc_sync_out_ctrl_t [SYNC_LINES-1:0]      sync;
    logic               [SYNC_LINES-1:0]      latch_rise;
    logic               [SYNC_LINES-1:0]      latch_fall;
    logic               [SYNC_LINES-1:0][3:0] latch_clear;
  } bdc_sync_io_ctrl_t;

  // latch records, to the registers; latch_event is the LATCH cause pulse
  typedef struct packed {
    bdc_latch_record_t [SYNC_LINES-1:0] latch;
    logic                               latch_event;
  } bdc_sync_io_status_t;

  // register groups answered outside bdc_regs, one access port each
  localparam int unsigned REG_EXT_SERVO = 0;
  localparam int unsigned REG_EXT_SYNC = 1;
  localparam int unsigned REG_EXT_DMA = 2;
  localparam int unsigned REG_EXT_RED = 3;  // + ring
  localparam int unsigned REG_EXT_DC = 5;  // + ring
  localparam int unsigned REG_EXT_DC_NODE = 7;  // + ring
  localparam int unsigned REG_EXT_GROUPS = 9;
  localparam int unsigned REG_EXT_WORD_W = 10;

  // register groups of the block answered by a connected unit
  localparam logic [REG_EXT_GROUPS-1:0] REG_EXT_PRESENT =
      REG_EXT_GROUPS'(1 << REG_EXT_SYNC) |
      REG_EXT_GROUPS'(1 << REG_EXT_RED) | REG_EXT_GROUPS'(1 << (REG_EXT_RED + 1)) |
      REG_EXT_GROUPS'(1 << REG_EXT_SERVO) |
      REG_EXT_GROUPS'(1 << REG_EXT_DC) | REG_EXT_GROUPS'(1 << (REG_EXT_DC + 1)) |
      REG_EXT_GROUPS'(1 << REG_EXT_DC_NODE) | REG_EXT_GROUPS'(1 << (REG_EXT_DC_NODE + 1)) |
      REG_EXT_GROUPS'(1 << REG_EXT_DMA) |
      REG_EXT_GROUPS'(0);

  // error inputs of the registers: those of each ring, then one per unit outside the rings
  localparam int unsigned REG_RING_ERRORS = 2 * COPIES + 6;
  localparam int unsigned REG_UNIT_ERRORS = 5;
  localparam int unsigned REG_ERROR_INPUTS = RINGS * REG_RING_ERRORS + REG_UNIT_ERRORS;

  // interrupt cause bits of IRQ_STATUS
  localparam int unsigned IRQ_RING_CYCLE = 0;  // + ring
  localparam int unsigned IRQ_RING_FRAME_ERROR = 2;
  localparam int unsigned IRQ_RING_BREAK = 4;
  localparam int unsigned IRQ_RING_HEALED = 6;
  localparam int unsigned IRQ_RING_TABLE = 8;
  localparam int unsigned IRQ_RING_DC = 10;
  localparam int unsigned IRQ_LINK = 12;
  localparam int unsigned IRQ_ERROR = 13;
  localparam int unsigned IRQ_ERROR_OVERFLOW = 14;
  localparam int unsigned IRQ_DMA_DONE = 15;
  localparam int unsigned IRQ_DMA_ERROR = 16;
  localparam int unsigned IRQ_DMA_HALTED = 17;
  localparam int unsigned IRQ_SERVO_STEP = 18;
  localparam int unsigned IRQ_SERVO_HOLD = 19;
  localparam int unsigned IRQ_LATCH = 20;
  localparam int unsigned IRQ_CAUSES = 21;

  // acyclic DMA
  localparam int unsigned DMA_SLOT_W = 3;
  localparam int unsigned DMA_INDEX_W = 16;
  localparam int unsigned DMA_SLOT_WORD_W = 9;
  localparam int unsigned DMA_SLOTS_PER_RING = 6;

  // frame at the head of a ring's DMA queue; bytes is 22 + LENGTH, unpadded
  typedef struct packed {
    logic [DMA_SLOT_W-1:0]  slot;
    logic [LEN_W-1:0]       bytes;
    logic [DMA_INDEX_W-1:0] index;
  } bdc_dma_frame_t;

  // reserved tag given to a DMA frame at its release
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [GEN_W-1:0] gen;
  } bdc_dma_tag_t;

  // one 32-bit word of a slot's frame, word 0 at the destination address
  typedef struct packed {
    logic [DMA_SLOT_W-1:0]      slot;
    logic [DMA_SLOT_WORD_W-1:0] word;
  } bdc_dma_slot_read_t;

  // DMA settings, held by the registers; restart and reset_ring are pulses
  typedef struct packed {
    logic                   enable;
    logic                   halt_on_error;
    logic                   restart;
    logic                   reset_ring;
    logic [63:0]            base;
    logic [4:0]             log2_entries;
    logic [DMA_INDEX_W-1:0] tail;
    logic [31:0]            gate_timeout_ns;
  } bdc_dma_ctrl_t;

  // DMA state, to the registers; the events are one-cycle pulses
  typedef struct packed {
    logic                   running;
    logic                   halted;
    logic                   idle;
    logic [3:0]             reads;
    logic [3:0]             ring_slots_0;
    logic [3:0]             ring_slots_1;
    logic [DMA_INDEX_W-1:0] head;
    logic [DMA_INDEX_W-1:0] fetch;
    logic [31:0]            completed;
    logic [31:0]            failed;
    logic [DMA_INDEX_W-1:0] error_index;
    logic                   done_event;
    logic                   error_event;
    logic                   halted_event;
  } bdc_dma_status_t;

  /* verilator lint_on UNUSEDPARAM */

  // The high half is built for both borrows of the low half, so the carry
  // chain is half as long. Synthesis of the whole block builds a plain
  // 32-bit difference of two registers as one ripple chain, which misses the
  // core clock once the layout's wires are counted. The borrow out is bit 32.
  function automatic logic [32:0] split_difference(input logic [31:0] minuend,
                                                   input logic [31:0] subtrahend);
    logic [16:0] low;
    logic [16:0] high;
    logic [16:0] high_borrowed;
    low = {1'b0, minuend[15:0]} - {1'b0, subtrahend[15:0]};
    high = {1'b0, minuend[31:16]} - {1'b0, subtrahend[31:16]};
    high_borrowed = {1'b0, minuend[31:16]} + {1'b1, ~subtrahend[31:16]};
    return low[16] ? {high_borrowed, low[15:0]} : {high, low[15:0]};
  endfunction

  // cycle numbers wrap, so a cycle lies before another when their difference is negative
  function automatic logic before_step(input logic [CYCLE_W-1:0] cycle,
                                       input logic [CYCLE_W-1:0] step_cycle);
    logic [CYCLE_W-1:0] difference;
    difference = cycle - step_cycle;
    return difference[CYCLE_W-1];
  endfunction

  // a frame of a cycle before the step cycle, built in the epoch just before
  // the last step, is kept across it
  function automatic logic kept_over_step(input logic step_keep,
                                          input logic [EPOCH_W-1:0] step_epoch,
                                          input logic [CYCLE_W-1:0] step_cycle,
                                          input logic [EPOCH_W-1:0] epoch,
                                          input logic [CYCLE_W-1:0] cycle);
    return step_keep && epoch == step_epoch && before_step(cycle, step_cycle);
  endfunction

  // a frame of the step cycle or of an earlier cycle, built in the epoch just
  // before the last step that kept frames
  function automatic logic built_for_step(input logic step_keep,
                                          input logic [EPOCH_W-1:0] step_epoch,
                                          input logic [CYCLE_W-1:0] step_cycle,
                                          input logic [EPOCH_W-1:0] epoch,
                                          input logic [CYCLE_W-1:0] cycle);
    return step_keep && epoch == step_epoch && !before_step(step_cycle, cycle);
  endfunction

endpackage
