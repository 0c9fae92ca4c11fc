package bdc_ref_pkg;

  import bdc_pkg::*;
  import bdc_model_pkg::*;

  /* verilator lint_off UNUSEDPARAM */

  // bus responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // block shape of the default configuration
  localparam int unsigned SLOTS = 64;
  localparam int unsigned DESCRIPTORS = 512;
  localparam int unsigned IMAGE_BYTES = 16384;
  localparam int unsigned SYSTEM_RESERVE = 256;
  localparam int unsigned CYCLIC_TAGS = 1024 - 16;

  // register groups and ring window offsets
  localparam logic [15:0] RING_WINDOW = 16'h4000;
  localparam logic [15:0] R_CTRL = 16'h000;
  localparam logic [15:0] R_ETHERTYPE = 16'h004;
  localparam logic [15:0] R_SRC_LO = 16'h008;
  localparam logic [15:0] R_SRC_HI = 16'h00C;
  localparam logic [15:0] R_DST_LO = 16'h010;
  localparam logic [15:0] R_DST_HI = 16'h014;
  localparam logic [15:0] R_NODES = 16'h018;
  localparam logic [15:0] R_START_LO = 16'h020;
  localparam logic [15:0] R_START_HI = 16'h024;
  localparam logic [15:0] R_FAST = 16'h028;
  localparam logic [15:0] R_SLOW = 16'h02C;
  localparam logic [15:0] R_LEAD = 16'h030;
  localparam logic [15:0] R_GUARD = 16'h034;
  localparam logic [15:0] R_TIMEOUT_NORMAL = 16'h038;
  localparam logic [15:0] R_TIMEOUT_BROKEN = 16'h03C;
  localparam logic [15:0] R_OUTPUT_COMMIT = 16'h040;
  localparam logic [15:0] R_IMAGE_STATUS = 16'h044;
  localparam logic [15:0] R_INPUT_SWAPS = 16'h048;
  localparam logic [15:0] R_INPUT_CYCLE = 16'h04C;
  localparam logic [15:0] R_TABLE_COMMIT = 16'h050;
  localparam logic [15:0] R_TABLE_STATUS = 16'h054;
  localparam logic [15:0] R_GAP = 16'h058;
  localparam logic [15:0] R_STATUS = 16'h060;
  localparam logic [15:0] R_CYCLE = 16'h064;
  localparam logic [15:0] R_HOPS = 16'h068;
  localparam logic [15:0] R_FRAMES_LOST = 16'h06C;
  localparam logic [15:0] R_NOT_LAUNCHED = 16'h070;
  localparam logic [15:0] R_DROPPED = 16'h074;
  localparam logic [15:0] R_STATS_CLEAR = 16'h078;
  localparam logic [15:0] R_SLOT_WINDOW = 16'h400;
  localparam logic [15:0] R_DC_NODE_WINDOW = 16'h1000;
  localparam logic [15:0] R_DESC_WINDOW = 16'h2000;

  // image port layout of one ring
  localparam logic [31:0] IMG_RING_WINDOW = 32'h0001_0000;
  localparam logic [31:0] IMG_OUTPUT = 32'h0000;
  localparam logic [31:0] IMG_INPUT = 32'h4000;
  localparam logic [31:0] IMG_STATUS = 32'h8000;
  localparam logic [31:0] IMG_STATUS_CYCLE = 32'h8100;
  localparam logic [31:0] IMG_INPUT_SWAPS = 32'h8104;

  // table rejection reasons
  localparam int unsigned REASON_SLOT0 = 1;
  localparam int unsigned REASON_ORDER = 2;
  localparam int unsigned REASON_OFFSET = 3;
  localparam int unsigned REASON_RANGE = 4;
  localparam int unsigned REASON_LENGTH = 5;
  localparam int unsigned REASON_IMAGE = 6;
  localparam int unsigned REASON_COMMAND = 7;
  localparam int unsigned REASON_OVERLAP = 8;

  /* verilator lint_on UNUSEDPARAM */

  // register access kinds
  typedef enum int {
    ACCESS_RW,
    ACCESS_RO,
    ACCESS_WO,
    ACCESS_W1C
  } bdc_ref_access_e;

  // a register outside the ring windows: reset value, writable bits, and
  // whether a read after reset gives a value that the model knows
  typedef struct {
    logic [15:0]             address;
    string                   name;
    bdc_ref_access_e access;
    logic [31:0]             reset;
    logic [31:0]             mask;
    bit                      known;
  } bdc_ref_reg_t;

  // one outcome of a frame in its cycle
  typedef struct {
    bit          returned_p;
    bit          returned_s;
    bit          lost;
    bit          not_launched;
    bit          merged;
    bit          length_error;
    bit          wkc_short;
    int unsigned hop;
    bit          overtaken;
  } bdc_ref_status_t;

  function automatic logic [31:0] status_word(bdc_ref_status_t status);
    logic [8:0] hop;
    hop = status.hop > 511 ? 9'd511 : 9'(status.hop);
    return {
      15'h0,
      status.overtaken,
      hop,
      status.wkc_short,
      status.length_error,
      status.merged,
      status.not_launched,
      status.lost,
      status.returned_s,
      status.returned_p
    };
  endfunction

  // what clearing ENABLE leaves a frame of the cycle in progress
  typedef enum int {
    DISABLE_LAUNCHED,
    DISABLE_EITHER,
    DISABLE_DROPPED
  } disable_outcome_e;

  // time a frame of the given length before the fcs takes on the wire,
  // preamble and gap included
  function automatic longint wire_ns(int unsigned frame_bytes);
    int unsigned body;
    body = frame_bytes < MIN_FRAME_BYTES ? MIN_FRAME_BYTES : frame_bytes;
    return longint'(GMII_PERIOD_NS) * (longint'(PREAMBLE_BYTES) + longint'(body) + longint'(FCS_BYTES) + longint'(IFG_BYTES));
  endfunction

  // Class members are set and read through handles, which the lint does not
  // follow, and the layout constants are complete for tests.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off UNUSEDPARAM */
  `include "bdc_ref_frame.svh"
  `include "bdc_ref_ring.svh"
  `include "bdc_ref_red.svh"
  `include "bdc_ref_dma.svh"
  `include "bdc_ref_dc.svh"
  `include "bdc_ref_model.svh"
  /* verilator lint_on UNUSEDPARAM */
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
