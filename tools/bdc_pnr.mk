# Layout commands. The Makefile names no tool and calls PNR_RUN.

PNR_TOOL := laypnr
PNR_EXE := $(shell command -v $(PNR_TOOL))

# The stock flow runs its steps on the layout tool. The netlist of synthesis is already in
# the results folder as 1_2_yosys.v with 1_2_yosys.sdc, and the two -o words keep make
# from running the flow's own synthesis over them.
# The virtual clocks of the ports that meet a neighbouring unit follow the clock tree, as
# the constraints ask. The flow drops PNR_ALIGN_VIRTUAL_CLOCKS from the environment of its
# steps, so a hook after the floorplan sets it.
# The sign-off script takes the router's own checks from BDC_PNR_CHECKS.
# $(1) design, $(2) file list, $(3) work folder, $(4) threads, $(5) results folder
PNR_RUN = env -u MAKEFLAGS -u MAKEOVERRIDES -u MFLAGS $(MAKE) --no-print-directory \
  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  BDC_DESIGN=$(1) BDC_FILE_LIST=$(abspath $(2)) WORK_HOME=$(abspath $(3)) \
  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(4) \
  POST_FLOORPLAN_TCL=$(abspath tools/bdc_pnr_hooks.tcl) \
  BDC_PNR_CHECKS=$(abspath tools/bdc_pnr_checks.tcl) \
  SYNTH_NETLIST_FILES=$(abspath $(5))/1_2_yosys.v \
  -o $(abspath $(5))/1_2_yosys.v -o $(abspath $(5))/1_2_yosys.sdc

# a log line that fails a step
PNR_ERROR_PATTERN := ^\[?ERROR
