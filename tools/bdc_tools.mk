# Commands of the installed commercial-style tools. The Makefile names none of
# them and calls the variables below.

# four-state simulator: compiles and runs in one call
SIM4_TOOL := poppy
SIM4_ERROR_PATTERN := ^(ERROR|FATAL)
# a design stuck in a failing assertion ends its run here instead of filling the log
SIM4_ERROR_LIMIT := 50
# $(1) file list, $(2) top, $(3) seed, $(4) plusargs
SIM4_RUN = poppy sim -f $(1) --top $(2) --seed $(3) --timescale 1ns/1ps --threads 1 \
  --stop-after-errors $(SIM4_ERROR_LIMIT) \
  --build-threads 1 $(4)

# compile and elaborate only, to tell a build error from a failing run
SIM4_CHECK = poppy sim -f $(1) --top $(2) --timescale 1ns/1ps --lint-only --build-threads 1

# synthesis lint: no latches, loops, undriven or multiply driven nets
ELAB_TOOL := gatesyn
ELAB_MODELS := rtl/common/models/bdc_macro_models.f
ELAB_CLOCK_GATE := bdc_clock_gate
ELAB_ERROR_PATTERN := ^(ERROR|Error|Warning)
# $(1) file list, $(2) top
ELAB_RUN = gatesyn lint --top $(2) --rules chip --no-latches --blackbox $(ELAB_CLOCK_GATE) \
  $(addprefix --ours ,$(shell cat $(ELAB_MODELS))) -f $(1)

# installed tools that the flow needs
TOOLS_REQUIRED := $(SIM4_TOOL) $(ELAB_TOOL)

# a netlist with the cell models of the platform, whose timing checks stay off
SIM4_GATE_FLAGS := -nospecify
