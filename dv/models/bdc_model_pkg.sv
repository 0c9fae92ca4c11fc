package bdc_model_pkg;

  import bdc_pkg::*;

  // fieldbus header fields, byte offsets from the destination address
  localparam int unsigned TAG_OFFSET = FB_HEADER_OFFSET;
  localparam int unsigned HOP_OFFSET = FB_HEADER_OFFSET + 2;
  localparam int unsigned AREA_OFFSET = FB_HEADER_OFFSET + 4;
  localparam int unsigned CYCLE_OFFSET = FB_HEADER_OFFSET + 6;
  localparam int unsigned AREA_FORWARDED_BIT = 14;
  localparam int unsigned AREA_CYCLIC_BIT = 15;
  localparam logic [7:0] MORE_FOLLOWS = 8'h80;
  localparam logic [15:0] REF_TIME_MAIN = 16'hFFFF;

  // gmii symbols
  localparam byte unsigned PREAMBLE_SYMBOL = 8'h55;
  localparam byte unsigned SFD_SYMBOL = 8'hD5;
  localparam real GMII_PERIOD = 8.0;
  localparam real PREAMBLE_TIME = 64.0;

  typedef byte unsigned bytes_t[$];

  typedef enum int {
    INJECT_NONE,
    INJECT_BAD_FCS,
    INJECT_RX_ER,
    INJECT_TRUNCATE,
    INJECT_RUNT,
    INJECT_OVERSIZE
  } bdc_model_inject_e;

  typedef struct packed {
    logic [47:0] destination;
    logic [47:0] source;
    logic [15:0] ethertype;
    logic [15:0] tag_word;
    logic [15:0] hop;
    logic        cyclic;
    logic        forwarded;
    logic [15:0] cycle;
  } bdc_model_header_t;

  // Class members are set and read through handles, which the lint does not
  // follow, and the register map and field constants are complete for tests.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off UNUSEDPARAM */
  `include "bdc_model_random.svh"
  `include "bdc_model_frame.svh"
  `include "bdc_model_frame_box.svh"
  `include "bdc_model_return_hook.svh"
  `include "bdc_model_node_fault.svh"
  `include "bdc_model_datagram.svh"
  `include "bdc_model_frame_build.svh"
  `include "bdc_model_gmii_rx.svh"
  `include "bdc_cable_model.svh"
  `include "bdc_node_clock.svh"
  `include "bdc_node_registers.svh"
  `include "bdc_node_update.svh"
  `include "bdc_node_model.svh"
  `include "bdc_axi_burst.svh"
  /* verilator lint_on UNUSEDPARAM */
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
