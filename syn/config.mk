# layout of the block or of one unit on ASAP7 by the OpenROAD flow scripts:
# make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=syn/config.mk [BDC_DESIGN=unit]

BDC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export BDC_DESIGN ?= bdc_top
export DESIGN_NAME = $(BDC_DESIGN)
export DESIGN_NICKNAME = $(BDC_DESIGN)

# sources from the build's file list, with one level of nested lists
BDC_FILE_LIST ?= $(BDC_ROOT)/rtl/$(BDC_DESIGN).f
bdc_list_words = $(shell sed -e 's://.*$$::' $(1))
bdc_list_files = $(foreach word,$(call bdc_list_words,$(1)),$(if $(filter %.f,$(word)),\
  $(call bdc_list_words,$(BDC_ROOT)/$(word)),$(filter-out -f,$(word))))
export VERILOG_FILES = $(addprefix $(BDC_ROOT)/,$(filter-out -f,$(call bdc_list_files,$(BDC_FILE_LIST))))
export SDC_FILE ?= $(BDC_ROOT)/syn/$(BDC_DESIGN).sdc

# the macros of the RAM wrapper
BDC_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 fakeregfile_32x46 \
  fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(BDC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BDC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
# a timing mode for each corner, built at every step after the constraints are read
export LAYER_PARASITICS_FILE = $(BDC_ROOT)/syn/bdc_corner_modes.tcl

# floorplan
export CORE_UTILIZATION ?= 40
# The 64 macros of the receive buffer fill most of a core at 40 %, and the router left
# shorts and spacing faults beside the macros and pins at one edge, so this unit gets room.
# At 25 % it left 69 spacing faults at two macro pin edges, none at 22 %.
ifeq ($(BDC_DESIGN),bdc_rx_buffer)
export CORE_UTILIZATION = 22
endif
# The router left a few faults at the pin edges of the register files of the scheduler and
# the frame builder at 40 %, none in the frame builder at 35 % and three in the scheduler.
# The frame builder then left three at 35 % and 17 at 32 %, each where a via from M5 was
# set on a write data pin of its frame store or beside it, against the macro's supply
# rails. M5 is kept clear over the pin edges of its macros, so every pin is reached along
# M4 from the channel.
ifeq ($(BDC_DESIGN),bdc_frame_builder)
export CORE_UTILIZATION = 35
export BDC_MACRO_PIN_KEEPOUT = 0.1
endif
ifeq ($(BDC_DESIGN),bdc_sched)
export CORE_UTILIZATION = 30
endif
# The macro placer set macros side by side with their pin edges a few um apart, where the
# router left most of its faults (4,182 in the return processor and 1,201 in the DC
# engine). These units place their macros in back-to-back pairs with wide channels
# between the columns.
ifneq ($(filter bdc_rx_buffer bdc_frame_builder bdc_sched bdc_return_proc bdc_dc_engine \
  bdc_tag_tracker,$(BDC_DESIGN)),)
export MACRO_PLACEMENT_TCL = $(BDC_ROOT)/syn/bdc_macro_place.tcl
export BDC_MACRO_MARGIN = 10
export BDC_MACRO_GAP = 1
endif
# In the return processor the router left a short and two spacing faults at a register file
# pin level with the macro's M4 supply rail, where it had dropped a via from M5 onto the
# pin's wire 24 nm from the rail, so no V4 may lie near the pin edges of its macros.
ifeq ($(BDC_DESIGN),bdc_return_proc)
export BDC_MACRO_VIA_KEEPOUT = 0.1
endif
# The register unit has 6,386 pins, with the error inputs of both rings and the units
# outside them. The edge of a die at 30 % holds 5,672 with a pin on every second track, and
# one at 20 % about 6,940.
ifeq ($(BDC_DESIGN),bdc_regs)
export CORE_UTILIZATION = 20
endif
export PLACE_DENSITY ?= 0.60
export HOLD_SLACK_MARGIN ?= 20
# share of the unit's cells that the second hold repair may add as buffers
export BDC_HOLD_BUFFER_PERCENT ?= 60
# The register groups, the tag allocator, the servo and the redundancy gate drive nearly
# every output from a register, and each such output needs about five hold buffers at the
# fast corner, more than 60 % of these small units, so the repair may double them.
ifneq ($(filter bdc_regs_sync bdc_regs_red bdc_regs_servo bdc_regs_dc bdc_regs_dma bdc_dc_engine_alloc \
  bdc_servo bdc_redundancy_gate,$(BDC_DESIGN)),)
export BDC_HOLD_BUFFER_PERCENT = 100
export CORE_UTILIZATION = 20
endif
# The tag allocator of the DC engine has 478 pins round 23 um2 of cells, and the pins need
# a die of 12 %.
ifeq ($(BDC_DESIGN),bdc_dc_engine_alloc)
export CORE_UTILIZATION = 12
endif
# In a die at 40 % the tag tracker's channels between the macro columns were 17.7 um wide,
# and the router left 3,419 faults in them, so the unit gets a larger die. At 25 % it
# still left 4,405 after the steady time joined its deadline check, and 2,068 at 18 %.
ifeq ($(BDC_DESIGN),bdc_tag_tracker)
export CORE_UTILIZATION = 18
# Only the macro columns whose pins held a line of the cross pattern of M4 had faults.
export BDC_MACRO_CLEAR_PINS = 1
# Hold into the write address of a deadline queue's macro lost 22 ps of its margin in
# routing, so the repairs keep 30 ps in hand.
export HOLD_SLACK_MARGIN = 30
endif
# The macro placer set the pin edge of one of the return pieces' four register files 2 nm
# off an M5 track, and at 32 % the router left all of its 182 shorts and spacing faults at
# that edge (507 at 40 % and 302 at 25 %). The paired placement puts every pin halfway
# between two M5 tracks. At 40 % it makes two columns with channels of 17.7 um, where the
# router left 3 faults at one pin, so the unit keeps 32 %.
ifeq ($(BDC_DESIGN),bdc_return_pieces)
export CORE_UTILIZATION = 32
export MACRO_PLACEMENT_TCL = $(BDC_ROOT)/syn/bdc_macro_place.tcl
export BDC_MACRO_MARGIN = 10
export BDC_MACRO_GAP = 1
endif
# The reset synchronizers are twelve registers whose outputs need several hundred ps of
# hold buffers at the fast corner. At 40 % the rows of their die were full after 32
# buffers, so the unit gets a die at 5 % and may double its cells in the second repair.
ifeq ($(BDC_DESIGN),bdc_resets)
export CORE_UTILIZATION = 5
export BDC_HOLD_BUFFER_PERCENT = 100
endif

# hold repair after the clock tree
export POST_CTS_TCL = $(BDC_ROOT)/syn/bdc_hold.tcl

# sign-off report, read by the checker of the layout
export POST_FINAL_REPORT_TCL = $(BDC_ROOT)/syn/bdc_signoff.tcl
