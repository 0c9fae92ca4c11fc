# Synthesis commands. The Makefile names no tool and calls SYNTH_RUN.

SYNTH_TOOL := gatesyn
SYNTH_SCRIPT := tools/bdc_synth.tcl

# slow corner of the ASAP7 platform of the layout flow, standard cells first, since the first
# library sets the time unit, and the macros of the RAM wrapper last
SYNTH_PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR := $(SYNTH_PLATFORM_DIR)/lib/NLDM
SYNTH_CELL_LIBS := \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACROS := fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 fakeregfile_32x46 \
  fakeregfile_64x64 fakeregfile_128x64
SYNTH_LIBS := $(SYNTH_CELL_LIBS) $(foreach macro,$(SYNTH_MACROS),$(SYNTH_LIB_DIR)/$(macro).lib)

# fractional drive strengths and scan flops, as the platform bars them; its clock gate stays
# usable because the clock gate wrapper instantiates it
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF*

# $(1) top, $(2) file list, $(3) constraints, $(4) output folder, $(5) threads, $(6) folder of
# the inner stages for the equivalence checker, if wanted
SYNTH_RUN = TMPDIR=/tmp $(if $(filter $(SYNTH_TOP),$(1)),BDC_SYNTH_AIM=$(SYNTH_TOP_AIM)) \
  $(SYNTH_TOOL) $(SYNTH_SCRIPT) $(1) $(2) $(3) $(4) $(5) \
  "$(SYNTH_DONT_USE)" "$(SYNTH_LIBS)" $(if $(6),$(6))

# The whole block is built for this share of the core period (set_layout_estimate's aim),
# which leaves about 62 ps for the wires that the estimate cannot foresee. The estimate is
# still judged against the whole period. The units, alone and in make pnr, keep the
# default of the whole period.
SYNTH_TOP_AIM := 0.97

# a log line that fails the run
SYNTH_ERROR_PATTERN := ^ERROR

# the estimate of the layout at the end of a run, its words for a clock that is met, which
# must be there, and its words for a clock that is missed
SYNTH_ESTIMATE_PATTERN := FLOW-04[012]
SYNTH_RESULT_PATTERN := FLOW-040.* is met with [0-9.]+ ps to spare
SYNTH_MISSED_PATTERN := FLOW-04[02].*(miss|out of reach)
