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
ifeq ($(BDC_DESIGN),bdc_frame_builder)
export CORE_UTILIZATION = 35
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
# The register unit has more pins than the edge of a die at 40 % holds with a pin on every
# second track, so it gets a larger die.
ifeq ($(BDC_DESIGN),bdc_regs)
export CORE_UTILIZATION = 30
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
# With the steady time of the forwarder's wait the return pieces left 507 shorts and
# spacing faults at 40 %, 182 at 32 % and 302 at 25 %.
ifeq ($(BDC_DESIGN),bdc_return_pieces)
export CORE_UTILIZATION = 32
endif

# hold repair after the clock tree
export POST_CTS_TCL = $(BDC_ROOT)/syn/bdc_hold.tcl

# sign-off report, read by the checker of the layout
export POST_FINAL_REPORT_TCL = $(BDC_ROOT)/syn/bdc_signoff.tcl
