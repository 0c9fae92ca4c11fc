# Equivalence commands. The Makefile names no tool and calls EQUIV_REF and EQUIV_RUN.

EQUIV_TOOL := eqcheck
# wall budget of one proof, in seconds; a proof that runs out gives no answer and fails
EQUIV_WALL := 1500

# reference of the RTL as synthesis reads it, with the macros and the clock gate cell as
# boxes
# $(1) top, $(2) file list, $(3) reference file
EQUIV_REF = TMPDIR=/tmp $(SYNTH_TOOL) ref --top $(1) $(addprefix --lib ,$(SYNTH_LIBS)) \
  -o $(3) --findings $(3).findings -f $(2)

# The job file names the inputs in the folder "in" below the one where the checker runs,
# because it refuses inputs in its own folder and paths through symbolic links. Registers
# are compared by name, one netlist stage after the other along the stages of synthesis.
# $(1) top, $(2) clocks, $(3) threads
define EQUIV_JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$(1)'
verilog_design2_top: '$(1)'
liberty_files: [$(call equiv_list,$(SYNTH_LIBS))]
mode: replace
golden_x: free
coarse_cells: true
clock: [$(call equiv_list,$(2))]
control_rule: off
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eqcheck.log'
threads: $(3)
budget_wall_s: $(EQUIV_WALL)
endef
comma := ,
empty :=
space := $(empty) $(empty)
equiv_list = $(subst $(space),$(comma)$(space),$(strip $(foreach word,$(1),'$(word)')))

# $(1) folder where the job runs
EQUIV_RUN = cd $(1) && $(EQUIV_TOOL) --config job.yaml

