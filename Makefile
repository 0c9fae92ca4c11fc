SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := help

BUILD := build
JOBS ?= $(shell nproc)
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
RUMUR ?= rumur
MODEL_CC ?= gcc
WAIVERS := rtl/bdc_waivers.vlt

# shipped builds, each a file list rtl/<name>.f whose top module is <name>
BUILDS :=
BUILDS += bdc_timebase
BUILDS += bdc_mac
BUILDS += bdc_top
BUILDS += bdc_servo
BUILDS += bdc_sync_io
BUILDS += bdc_redundancy

# lint-only groups, each with <group>_FILES and <group>_TOP
LINT_GROUPS := COMMON
COMMON_FILES := dv/unit/common/bdc_common_lint.f
COMMON_TOP := bdc_common_lint_top

# units whose own tests pass, so their mutants run in ci
MUTANT_UNITS := common sched frame_builder tx_mux timebase mac image_mem image_port rx_buffer return_proc servo tag_tracker regs sync_io redundancy dc_engine dma

# tests register themselves: <test>_FILES, _TOP, _SEEDS, _PLUSARGS
TESTS :=
include $(wildcard dv/unit/*/tests.mk) $(wildcard dv/tb/tests.mk)
include tools/bdc_tools.mk
include tools/bdc_synth.mk syn/bdc_units.mk tools/bdc_pnr.mk tools/bdc_equiv.mk

# TEST=name runs one test, SIMS picks the simulators
TEST ?=
SIMS ?= verilator sim4
SELECTED_TESTS := $(if $(TEST),$(filter $(TEST),$(TESTS)),$(TESTS))

VERILATOR_SIM_FLAGS := --binary --timing --assert --timescale 1ns/1ps --x-assign unique \
  --x-initial unique
# C++ compile jobs of one Verilator build; a build may ask for more: <build>_VERILATOR_JOBS
VERILATOR_JOBS := 2
VERILATOR_ERROR_PATTERN := ^%(Error|Fatal)|Assertion failed
KNOWN_FAILURES := dv/known_failures.txt
# a listed run is known only where every failure line of its log matches its row
KNOWN_CHECK := dv/bdc_known_failure.py
# A run that prints more than this is cut off and fails, so that a design stuck in an
# assertion loop cannot fill the disk.
LOG_LIMIT := 20000000
# A run still going after this many seconds of wall time is stopped and fails, so that
# one slow run cannot hold up every other result.
TEST_TIME_LIMIT := 5400

LINT_NAMES := $(BUILDS) $(LINT_GROUPS) $(TB_LINT_GROUPS)
# testbench groups are linted but never given to synthesis
ELAB_NAMES := $(BUILDS) $(LINT_GROUPS)
files_of = $(if $(filter $(1),$(BUILDS)),rtl/$(1).f,$($(1)_FILES))
top_of = $(if $(filter $(1),$(BUILDS)),$(1),$($(1)_TOP))

.PHONY: help check-tools lint test elab model mutants ci synth synth-units clean FORCE
.PHONY: sim4-check lint-summary test-summary elab-summary mutants-summary formal-summary
.PHONY: formal formal-long coverage coverage-summary pnr equivalence gate-level

help:
	@echo "make check-tools  every tool that ci needs is on PATH"
	@echo "make lint      Verilator -Wall and slang on every build and lint group"
	@echo "make test      every test on every seed under Verilator and the simulator"
	@echo "               (TEST=name for one test, SIMS=verilator or SIMS=sim4)"
	@echo "make coverage  make test, then line, branch and cover point coverage of its runs,"
	@echo "               into \$$(BUILD)/coverage/summary.txt"
	@echo "make elab      synthesis lint of every build and lint group"
	@echo "make model     protocol models in dv/protocol_model"
	@echo "make model-counterexamples  each model rule switched off gives its error"
	@echo "make mutants   mutants of the units in MUTANT_UNITS"
	@echo "make formal    every proof in dv/formal"
	@echo "make formal-long  the proofs in dv/formal/long, which make ci leaves out"
	@echo "make ci        lint, test, elab, coverage, mutants and formal, with one summary line"
	@echo "make synth     synthesis of the whole block at the slow corner, into build/synth"
	@echo "make synth-units  each unit of SYNTH_UNITS synthesized alone"
	@echo "make pnr       layout of each unit of PNR_UNITS at both corners, into build/pnr"
	@echo "make equivalence  each routed netlist of make pnr against its RTL"
	@echo "make gate-level  the netlist of make synth in top_smoke, from unknown state"
	@echo "builds: $(if $(BUILDS),$(BUILDS),none yet)   lint groups: $(LINT_GROUPS)"
	@echo "tests: $(TESTS)"

# every tool the ci steps call must be on PATH
check-tools:
	@missing=0; \
	for tool in $(VERILATOR) $(SLANG) $(TOOLS_REQUIRED) $(PYTHON) shuf $(FORMAL_TOOLS); do \
	  if command -v $$tool > /dev/null; then echo "found   $$tool"; \
	  else echo "missing $$tool"; missing=$$((missing + 1)); fi; \
	done; \
	[ $$missing -eq 0 ]

# summary of result files, each holding a status and a name; a missing file fails
define summarize
	@pass=0; fail=0; known=0; \
	for file in $(2); do \
	  if [ -s $$file ]; then read status name < $$file; \
	  else status=fail; name="$$file (no result)"; fi; \
	  printf '%-6s %s\n' "$$status" "$$name"; \
	  case $$status in pass) pass=$$((pass + 1));; known) known=$$((known + 1));; \
	    *) fail=$$((fail + 1));; esac; \
	done; \
	if [ -z "$(strip $(2))" ]; then echo "$(1): nothing to check"; fail=$$((fail + 1)); fi; \
	if [ $$known -gt 0 ]; then echo "$(1): $$known known failing, listed in $(KNOWN_FAILURES)"; fi; \
	echo "$(1): $$pass passed, $$fail failed"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
endef

# lint
LINT_RESULTS := $(foreach name,$(LINT_NAMES),$(BUILD)/lint/$(name).verilator.result \
  $(BUILD)/lint/$(name).slang.result) $(BUILD)/lint/regs_header.result

lint:
	@mkdir -p $(BUILD)/lint
	@rm -f $(BUILD)/lint/*.result
	@$(MAKE) --no-print-directory -j$(JOBS) $(LINT_RESULTS)
	$(call summarize,lint,$(LINT_RESULTS))

$(BUILD)/lint/%.verilator.result: FORCE
	@log=$(BUILD)/lint/$*.verilator.log; \
	$(VERILATOR) --lint-only -Wall $(WAIVERS) -f $(call files_of,$*) \
	  --top-module $(call top_of,$*) > $$log 2>&1; rc=$$?; \
	if [ $$rc -eq 0 ] && ! grep -Eq '^%(Warning|Error)' $$log; then status=pass; \
	else status=fail; cat $$log; fi; \
	echo "$$status lint-verilator-$*" > $@

# the register header against the register map of "Interface"
$(BUILD)/lint/regs_header.result: FORCE
	@log=$(BUILD)/lint/regs_header.log; \
	$(PYTHON) sw/bdc_regs_check.py > $$log 2>&1; rc=$$?; \
	if [ $$rc -eq 0 ]; then status=pass; else status=fail; cat $$log; fi; \
	echo "$$status lint-regs-header" > $@

$(BUILD)/lint/%.slang.result: FORCE
	@log=$(BUILD)/lint/$*.slang.log; \
	$(SLANG) -Wextra -f $(call files_of,$*) --top $(call top_of,$*) > $$log 2>&1; rc=$$?; \
	if [ $$rc -eq 0 ] && grep -q 'Build succeeded: 0 errors, 0 warnings' $$log; then status=pass; \
	else status=fail; cat $$log; fi; \
	echo "$$status lint-slang-$*" > $@

# elaboration by the synthesis lint
ELAB_RESULTS := $(foreach name,$(ELAB_NAMES),$(BUILD)/elab/$(name).result)

elab:
	@mkdir -p $(BUILD)/elab
	@rm -f $(BUILD)/elab/*.result
	@$(MAKE) --no-print-directory -j$(JOBS) $(ELAB_RESULTS)
	$(call summarize,elab,$(ELAB_RESULTS))

$(BUILD)/elab/%.result: FORCE
	@log=$(BUILD)/elab/$*.log; \
	$(call ELAB_RUN,$(call files_of,$*),$(call top_of,$*)) > $$log 2>&1; rc=$$?; \
	if [ $$rc -eq 0 ] && ! grep -Eq '$(ELAB_ERROR_PATTERN)' $$log; then status=pass; \
	else status=fail; cat $$log; fi; \
	echo "$$status elab-$*" > $@

# tests, one result per test, simulator and seed: <test>.<simulator>.<seed>
# a test may run under fewer simulators: <test>_SIMS, with its reason beside it
sims_of = $(filter $(or $($(1)_SIMS),$(SIMS)),$(SIMS))
TEST_RESULTS := $(foreach test,$(SELECTED_TESTS),$(foreach sim,$(call sims_of,$(test)),\
  $(foreach seed,$($(test)_SEEDS),$(BUILD)/test/$(test).$(sim).$(seed).result)))
test_of = $(word 1,$(subst ., ,$(1)))
sim_of = $(word 2,$(subst ., ,$(1)))
seed_of = $(word 3,$(subst ., ,$(1)))
# a test may share the simulator build of another test: <test>_BUILD
build_of = $(or $($(1)_BUILD),$(1))
verilator_build = $(if $(filter verilator,$(call sim_of,$(1))),\
  $(BUILD)/test/$(call build_of,$(call test_of,$(1)))/verilator/built)

test:
	@mkdir -p $(BUILD)/test
	@rm -f $(addprefix $(BUILD)/test/,$(foreach test,$(SELECTED_TESTS),$(test).*.result))
	@$(MAKE) --no-print-directory -j$(JOBS) $(TEST_RESULTS)
	$(call summarize,test,$(TEST_RESULTS))

$(BUILD)/test/%/verilator/built: FORCE
	@mkdir -p $(@D); rm -f $@; \
	if $(VERILATOR) $(VERILATOR_SIM_FLAGS) $(TEST_COVERAGE) \
	  -j $(or $($*_VERILATOR_JOBS),$(VERILATOR_JOBS)) \
	  $($*_VERILATOR_FLAGS) $(WAIVERS) -f $($*_FILES) \
	  --top-module $($*_TOP) -Mdir $(@D) -o sim > $(BUILD)/test/$*.verilator.build.log 2>&1; \
	then find $(@D) -mindepth 1 ! -name sim -delete; touch $@; \
	else cat $(BUILD)/test/$*.verilator.build.log || true; fi

# pass needs exit status 0, a PASS line, and no error or FAIL line; a listed run counts as
# known only once it ran to an error or FAIL line and every such line is its recorded
# failure, so a build that fails, or a listed test that fails in another way, still fails
.SECONDEXPANSION:
$(BUILD)/test/%.result: $$(call verilator_build,$$*) FORCE
	@test=$(call test_of,$*); sim=$(call sim_of,$*); seed=$(call seed_of,$*); \
	log=$(BUILD)/test/$*.log; \
	if [ $$sim = verilator ]; then \
	  pattern='$(VERILATOR_ERROR_PATTERN)'; \
	  build=$(call build_of,$(call test_of,$*)); \
	  rm -f $(BUILD)/test/$*.dat; \
	  if [ -f $(BUILD)/test/$$build/verilator/built ]; then \
	    timeout $(TEST_TIME_LIMIT) $(BUILD)/test/$$build/verilator/sim +seed=$$seed +verilator+seed+$$seed \
	      +verilator+rand+reset+2 +verilator+coverage+file+$(BUILD)/test/$*.dat \
	      $($(call test_of,$*)_PLUSARGS) 2>&1 | head -c $(LOG_LIMIT) > $$log; \
	    echo $$? > $$log.rc; \
	  else echo "build failed" > $$log; echo 1 > $$log.rc; fi; \
	else \
	  pattern='$(SIM4_ERROR_PATTERN)'; \
	  timeout $(TEST_TIME_LIMIT) $(call SIM4_RUN,$($(call test_of,$*)_FILES),$($(call test_of,$*)_TOP),$$seed,\
	    +seed=$$seed $($(call test_of,$*)_PLUSARGS)) 2>&1 | head -c $(LOG_LIMIT) > $$log; \
	  echo $$? > $$log.rc; \
	fi; \
	if [ $$(stat -c %s $$log) -ge $(LOG_LIMIT) ]; then echo "FAIL log cut at $(LOG_LIMIT) bytes" >> $$log; fi; \
	if [ "$$(cat $$log.rc)" = 124 ]; then echo "FAIL stopped at the limit of $(TEST_TIME_LIMIT) s" >> $$log; fi; \
	if [ "$$(cat $$log.rc)" = 0 ] && grep -q '^PASS' $$log && ! grep -Eq "$$pattern|^FAIL" $$log; \
	then status=pass; \
	elif grep -Eq "$$pattern|^FAIL" $$log && \
	  $(PYTHON) $(KNOWN_CHECK) $(KNOWN_FAILURES) $$test $$sim $$seed $$log "$$pattern" >> $$log; \
	then status=known; \
	else status=fail; fi; \
	echo "$$status $$test $$sim seed $$seed" > $@

# Coverage comes from the runs of make test: every Verilator build has line, branch and
# cover point counters (TEST_COVERAGE), and every Verilator run writes its own data file
# beside its log. The four-state simulator counts nothing, so the runs that only it makes
# add their cover points through the COVER lines of their logs.
TEST_COVERAGE ?= --coverage-line --coverage-user
COVERAGE_TARGET := 90
COVERAGE_WAIVERS := dv/coverage/bdc_coverage_waivers.txt
# only the files of the shipped block count, not the models of the PDK's macros
COVERAGE_DESIGN := rtl/bdc_top.f
COVERAGE_POINTS := dv/tb/bdc_tb_cover.sv
COVERAGE_REPORT := dv/coverage/bdc_coverage.py
VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_RUNS := $(foreach result,$(TEST_RESULTS),$(if $(findstring .verilator.,$(result)),$(result)))
COVERAGE_LOG_RUNS := $(foreach test,$(SELECTED_TESTS),$(if $(filter verilator,$(call sims_of,$(test))),,\
  $(filter $(BUILD)/test/$(test).%,$(TEST_RESULTS))))

coverage:
	@$(MAKE) --no-print-directory -k test || true
	@$(MAKE) --no-print-directory coverage-summary

# the report of the runs already made; a pass needs both figures, every cover point hit by
# a passing run, every passing Verilator run with its data, and every waiver used
coverage-summary:
	@mkdir -p $(BUILD)/coverage
	@rm -f $(BUILD)/coverage/total.result $(BUILD)/coverage/summary.txt $(BUILD)/coverage/merged.dat
	@data=$$(for result in $(COVERAGE_RUNS); do file=$${result%.result}.dat; \
	  [ -s $$file ] && echo $$file; done); \
	if [ -z "$$data" ]; then echo "fail coverage (no data)" > $(BUILD)/coverage/total.result; \
	elif ! $(VERILATOR_COVERAGE) --write $(BUILD)/coverage/merged.dat $$data \
	  > $(BUILD)/coverage/merge.log 2>&1; then cat $(BUILD)/coverage/merge.log; \
	  echo "fail coverage (merge failed)" > $(BUILD)/coverage/total.result; \
	else rm -rf $(BUILD)/coverage/annotated; \
	  $(VERILATOR_COVERAGE) --annotate $(BUILD)/coverage/annotated --annotate-min 1 \
	    $(BUILD)/coverage/merged.dat > $(BUILD)/coverage/annotate.log 2>&1; \
	  $(PYTHON) $(COVERAGE_REPORT) --data $(BUILD)/coverage/merged.dat \
	    --design $(COVERAGE_DESIGN) --waivers $(COVERAGE_WAIVERS) --target $(COVERAGE_TARGET) \
	    --points $(COVERAGE_POINTS) --runs "$(strip $(COVERAGE_RUNS))" \
	    --log-runs "$(strip $(COVERAGE_LOG_RUNS))" \
	    --summary $(BUILD)/coverage/summary.txt --result $(BUILD)/coverage/total.result; \
	  sed '/^points never reached/q' $(BUILD)/coverage/summary.txt; fi
	$(call summarize,coverage,$(BUILD)/coverage/total.result)

# protocol models: each run has a five-minute limit, and every switched-off rule
# must give back its counterexample
include dv/protocol_model/bdc_model.mk

# formal proofs, one folder each; a failed, undecided or timed-out proof fails
SBY ?= sby
FORMAL_TOOLS := $(SBY) yosys yosys-smtbmc bitwuzla
FORMAL_LIMIT ?= 1800
FORMAL_PROOFS := $(wildcard dv/formal/*.sby)
FORMAL_RESULTS := $(patsubst dv/formal/%.sby,$(BUILD)/formal/%.result,$(FORMAL_PROOFS))

formal:
	@mkdir -p $(BUILD)/formal
	@rm -f $(BUILD)/formal/*.result
	@$(MAKE) --no-print-directory -j$(JOBS) $(FORMAL_RESULTS)
	$(call summarize,formal,$(FORMAL_RESULTS))

# proofs kept out of make ci for their run time, each also with FORMAL_LIMIT
FORMAL_LONG_PROOFS := $(wildcard dv/formal/long/*.sby)
FORMAL_LONG_RESULTS := $(patsubst dv/formal/%.sby,$(BUILD)/formal/%.result,$(FORMAL_LONG_PROOFS))

formal-long:
	@mkdir -p $(BUILD)/formal/long
	@rm -f $(BUILD)/formal/long/*.result
	@$(MAKE) --no-print-directory -j$(JOBS) $(FORMAL_LONG_RESULTS)
	$(call summarize,formal-long,$(FORMAL_LONG_RESULTS))

$(BUILD)/formal/%.result: dv/formal/%.sby FORCE
	@log=$(BUILD)/formal/$*.log; start=$$(date +%s); \
	timeout $(FORMAL_LIMIT) $(SBY) -f -d $(BUILD)/formal/$* $< > $$log 2>&1; rc=$$?; \
	end=$$(date +%s); \
	if [ $$rc -eq 0 ] && grep -q 'DONE (PASS' $$log; then status=pass; \
	else status=fail; tail -20 $$log; fi; \
	echo "formal $*: $$status after $$((end - start)) s, exit $$rc"; \
	echo "$$status formal-$*" > $@

# mutants of the units whose tests pass, one result per row
MUTANT_IDS := $(shell $(PYTHON) dv/mutants/bdc_mutants.py ids --units "$(MUTANT_UNITS)")
MUTANT_RESULTS := $(foreach id,$(MUTANT_IDS),$(BUILD)/mutants/$(id).result)

mutants:
	@mkdir -p $(BUILD)/mutants
	@rm -f $(BUILD)/mutants/*.result
	@$(MAKE) --no-print-directory -j$(JOBS) $(MUTANT_RESULTS)
	$(call summarize,mutants,$(MUTANT_RESULTS))

$(BUILD)/mutants/%.result: FORCE
	@$(PYTHON) dv/mutants/bdc_mutants.py run $* --work $(BUILD)/mutants --result $@

# compile check of each selected test's build under the four-state simulator
sim4-check: $(foreach test,$(SELECTED_TESTS),$(BUILD)/test/$(call build_of,$(test))/sim4/built)

$(BUILD)/test/%/sim4/built: FORCE
	@mkdir -p $(@D); rm -f $@; \
	if $(call SIM4_CHECK,$($*_FILES),$($*_TOP)) > $(BUILD)/test/$*.sim4.build.log 2>&1; \
	then touch $@; else cat $(BUILD)/test/$*.sim4.build.log; fi; \
	[ -f $@ ]

# Every run of every step goes into one parallel make, longest first, so that short runs
# fill the cores while the long ones finish; then each step is summed and the last line
# sums the steps.
CI_STEPS := lint test elab coverage mutants formal
LONG_RESULTS := $(filter $(foreach test,$(LONG_TOP_TESTS),$(BUILD)/test/top_$(test).%),\
  $(TEST_RESULTS))
CI_RESULTS := $(LONG_RESULTS) $(filter-out $(LONG_RESULTS),$(filter $(BUILD)/test/top_%,\
  $(TEST_RESULTS))) $(FORMAL_RESULTS) $(MUTANT_RESULTS) $(filter-out $(BUILD)/test/top_%,$(TEST_RESULTS)) \
  $(LINT_RESULTS) $(ELAB_RESULTS)

lint-summary:
	$(call summarize,lint,$(LINT_RESULTS))

test-summary:
	$(call summarize,test,$(TEST_RESULTS))

elab-summary:
	$(call summarize,elab,$(ELAB_RESULTS))

mutants-summary:
	$(call summarize,mutants,$(MUTANT_RESULTS))

formal-summary:
	$(call summarize,formal,$(FORMAL_RESULTS))

ci:
	@mkdir -p $(BUILD)/ci $(BUILD)/lint $(BUILD)/elab $(BUILD)/test $(BUILD)/mutants $(BUILD)/formal
	@rm -f $(CI_RESULTS)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(JOBS) $(CI_RESULTS); \
	echo "runs took $$(( $$(date +%s) - start )) s"
	@pass=0; fail=0; \
	for step in $(CI_STEPS); do \
	  echo "== $$step"; \
	  $(MAKE) --no-print-directory $$step-summary 2>&1 | tee $(BUILD)/ci/$$step.log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/ci/$$step.log | tail -1); \
	  if [ -z "$$line" ]; then echo "$$step: no summary"; fail=$$((fail + 1)); \
	  else set -- $$line; pass=$$((pass + $$1)); fail=$$((fail + $$3)); fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# synthesis at the slow corner; a run passes when every clock has a timed path and the
# estimate of the layout, which counts the buffers that layout adds, misses no clock. The
# per-clock slack of the netlist before any repair is reported beside it.
# $(1) name, $(2) top, $(3) file list, $(4) constraints, $(5) folder, $(6) threads, $(7) clocks
# that must be there; a core clock slower than 480 MHz or a GMII clock slower than 125 MHz fails
define synth_result
	@mkdir -p $(strip $(5)); log=$(strip $(5))/synth.log; \
	$(call SYNTH_RUN,$(2),$(3),$(4),$(strip $(5)),$(6)) > $$log 2>&1; rc=$$?; \
	{ echo "$(1): top $(2), constraints $(4)"; grep -E '$(SYNTH_ESTIMATE_PATTERN)' $$log; \
	  cat $(strip $(5))/$(2).results.txt $(strip $(5))/$(2).clocks.txt; } > $(strip $(5))/summary.txt 2>&1; \
	if [ $$rc -eq 0 ] && ! grep -Eq '$(SYNTH_ERROR_PATTERN)' $$log && \
	  grep -Eq '$(SYNTH_RESULT_PATTERN)' $$log && ! grep -Eq '$(SYNTH_MISSED_PATTERN)' $$log && [ -s $(strip $(5))/$(2).clocks.txt ] && \
	  awk -v need="$(strip $(7))" 'NR > 1 { seen = 1; found[$$1] = 1; if ($$3 == "untimed") bad = 1; \
	    if ($$1 == "clk" && $$2 > 2083.34) bad = 1; if ($$1 ~ /^gmii_/ && $$2 > 8000) bad = 1 } \
	    END { count = split(need, clocks, " "); for (i = 1; i <= count; i++) if (!(clocks[i] in found)) bad = 1; \
	    exit !(seen && !bad) }' $(strip $(5))/$(2).clocks.txt; then status=pass; \
	else status=fail; fi; \
	echo "$$status synth-$(1)" > $@
endef

SYNTH_UNIT_RESULTS := $(foreach unit,$(SYNTH_UNITS),$(BUILD)/synth/units/$(unit).result)

synth:
	@mkdir -p $(BUILD)/synth
	@rm -f $(BUILD)/synth/$(SYNTH_TOP).result
	@$(MAKE) --no-print-directory $(BUILD)/synth/$(SYNTH_TOP).result
	@cat $(BUILD)/synth/$(SYNTH_TOP)/summary.txt
	$(call summarize,synth,$(BUILD)/synth/$(SYNTH_TOP).result)

synth-units:
	@mkdir -p $(BUILD)/synth/units
	@rm -f $(SYNTH_UNIT_RESULTS)
	@$(MAKE) --no-print-directory -j$(JOBS) $(SYNTH_UNIT_RESULTS)
	@cat $(foreach unit,$(SYNTH_UNITS),$(BUILD)/synth/units/$(unit)/summary.txt)
	$(call summarize,synth-units,$(SYNTH_UNIT_RESULTS))

$(BUILD)/synth/$(SYNTH_TOP).result: FORCE
	$(call synth_result,$(SYNTH_TOP),$(SYNTH_TOP),$(SYNTH_TOP_FILES),$(SYNTH_TOP_SDC),\
	  $(BUILD)/synth/$(SYNTH_TOP),$(JOBS),$(SYNTH_TOP_CLOCKS))

$(BUILD)/synth/units/%.result: FORCE
	$(call synth_result,$*,$(or $($*_SYNTH_TOP),$*),$($*_SYNTH_FILES),$($*_SYNTH_SDC),\
	  $(BUILD)/synth/units/$*,1)

# layout of the block unit by unit under one config and one set of constraints, each unit
# synthesized anew with the inner stages kept for the equivalence check. A unit passes when
# the checks of its sign-off report all pass.
PNR_UNITS ?= bdc_mac bdc_timebase bdc_servo bdc_sync_io bdc_rx_buffer bdc_image_mem bdc_tx_mux \
  bdc_return_proc bdc_return_pieces bdc_tag_tracker bdc_frame_builder bdc_sched bdc_image_port \
  bdc_regs bdc_regs_sync bdc_regs_red bdc_regs_servo bdc_regs_dc bdc_regs_dma bdc_dma \
  bdc_redundancy bdc_redundancy_gate bdc_dc_engine bdc_dc_engine_alloc bdc_ring_status bdc_resets
PNR_SDC := syn/bdc_layout.sdc
PNR_THREADS ?= 4
# A unit still in synthesis or layout after this many seconds of wall time is stopped and
# fails, so that a step that hangs cannot hold up the units after it. The largest unit took
# about 20 minutes on two threads.
PNR_TIME_LIMIT := 10800
PNR_RESULTS := $(foreach unit,$(PNR_UNITS),$(BUILD)/pnr/$(unit).result)
pnr_results_of = $(BUILD)/pnr/$(1)/results/asap7/$(1)/base
pnr_reports_of = $(BUILD)/pnr/$(1)/reports/asap7/$(1)/base

pnr:
	@mkdir -p $(BUILD)/pnr
	@rm -f $(PNR_RESULTS)
	@$(MAKE) --no-print-directory -j1 $(PNR_RESULTS)
	@cat $(foreach unit,$(PNR_UNITS),$(BUILD)/pnr/$(unit)/summary.txt)
	$(call summarize,pnr,$(PNR_RESULTS))

# Both steps run under timeout, through env because each command starts with a variable
# setting or with env. Its exit status 124, or 137 after the kill that follows a minute
# later, marks a step that was stopped.
$(BUILD)/pnr/%.result: FORCE
	@folder=$(BUILD)/pnr/$*; results=$(call pnr_results_of,$*); \
	rm -rf $$folder; mkdir -p $$folder/synth $$results; \
	start=$$(date +%s); stopped=; \
	echo "$*: synthesis"; \
	timeout -k 60 $(PNR_TIME_LIMIT) env $(call SYNTH_RUN,$(or $($*_SYNTH_TOP),$*),$($*_SYNTH_FILES),$(PNR_SDC),$$folder/synth,\
	  $(PNR_THREADS),$$folder/synth/stages) > $$folder/synth/synth.log 2>&1; \
	rc=$$?; case $$rc in 124|137) stopped=synthesis;; esac; \
	if [ $$rc -eq 0 ] && ! grep -Eq '$(SYNTH_ERROR_PATTERN)' $$folder/synth/synth.log && \
	  cp $$folder/synth/$*.v $$results/1_2_yosys.v && cp $(PNR_SDC) $$results/1_2_yosys.sdc; then \
	  echo "$*: layout"; \
	  left=$$(( $(PNR_TIME_LIMIT) - ($$(date +%s) - start) )); [ $$left -ge 1 ] || left=1; \
	  timeout -k 60 $$left env $(call PNR_RUN,$*,$($*_SYNTH_FILES),$(BUILD)/pnr/$*,$(PNR_THREADS),$(call pnr_results_of,$*)) \
	    > $$folder/flow.log 2>&1; \
	  rc=$$?; case $$rc in 124|137) stopped=layout;; esac; \
	  [ $$rc -eq 0 ] && ! grep -Eq '$(PNR_ERROR_PATTERN)' $$folder/flow.log; rc=$$?; \
	else rc=1; fi; \
	{ if [ -n "$$stopped" ]; then \
	    echo "$*: FAIL $$stopped stopped at the wall-time limit of $(PNR_TIME_LIMIT) s"; fi; \
	  $(PYTHON) syn/bdc_layout_check.py $* $(call pnr_reports_of,$*); } > $$folder/summary.txt 2>&1 \
	  && [ $$rc -eq 0 ] && [ -z "$$stopped" ] && status=pass || status=fail; \
	echo "$$status pnr-$*" > $@

# each routed netlist against its RTL, in a folder of its own with the inputs one folder
# below; only exit status 0 of the checker passes
EQUIV_UNITS ?= $(PNR_UNITS)
EQUIV_THREADS ?= 4
EQUIV_RESULTS := $(foreach unit,$(EQUIV_UNITS),$(BUILD)/equivalence/$(unit).result)
bdc_mac_CLOCKS := clk gmii_tx_clk gmii_rx_clk
bdc_timebase_CLOCKS := clk gmii_tx_clk gmii_rx_clk[0] gmii_rx_clk[1] gmii_rx_clk[2] gmii_rx_clk[3]
bdc_resets_CLOCKS := clk gmii_tx_clk gmii_rx_clk[0] gmii_rx_clk[1] gmii_rx_clk[2] gmii_rx_clk[3]
clocks_of = $(or $($(1)_CLOCKS),clk)

equivalence:
	@mkdir -p $(BUILD)/equivalence
	@rm -f $(EQUIV_RESULTS)
	@$(MAKE) --no-print-directory -j1 $(EQUIV_RESULTS)
	$(call summarize,equivalence,$(EQUIV_RESULTS))

$(BUILD)/equivalence/%.result: FORCE
	$(shell rm -rf $(BUILD)/equivalence/$* && mkdir -p $(BUILD)/equivalence/$*/in)
	$(file >$(BUILD)/equivalence/$*/job.yaml,$(call EQUIV_JOB,$*,$(call clocks_of,$*),$(EQUIV_THREADS)))
	@folder=$(BUILD)/equivalence/$*; netlist=$(call pnr_results_of,$*)/6_final.v; \
	echo "$*: equivalence"; \
	if [ -s $$netlist ] && [ -d $(BUILD)/pnr/$*/synth/stages ] && \
	  $(call EQUIV_REF,$(or $($*_SYNTH_TOP),$*),$($*_SYNTH_FILES),$$folder/in/ref.v) \
	    > $$folder/ref.log 2>&1 && \
	  cp $$netlist $$folder/in/net.v && cp -r $(BUILD)/pnr/$*/synth/stages $$folder/in/stages && \
	  ( $(call EQUIV_RUN,$$folder) > run.log 2>&1 ); then status=pass; else status=fail; fi; \
	tail -n 1 $$folder/run.log 2>/dev/null; \
	echo "$$status equivalence-$*" > $@

# the netlist of the whole block in top_smoke under the four-state simulator, with every
# register unknown at the start; the test checks that every control output is known once
# reset is released
GATE_TEST := top_smoke
GATE_SEED := 1
# The cover points of the top testbench read signals inside the RTL hierarchy, which the
# flat netlist does not have, so they are left out. They hold no check.
GATE_LEAVE_OUT := $(COVERAGE_POINTS)
GATE_NETLIST := $(BUILD)/synth/$(SYNTH_TOP)/$(SYNTH_TOP).v
GATE_CELL_MODELS := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gate-level:
	@mkdir -p $(BUILD)/gate
	@rm -f $(BUILD)/gate/$(GATE_TEST).result
	@folder=$(BUILD)/gate; log=$$folder/$(GATE_TEST).log; \
	{ echo rtl/bdc_pkg.sv; printf '%s\n' $(GATE_CELL_MODELS); \
	  echo "-f $(ELAB_MODELS)"; echo $(GATE_NETLIST); \
	  grep -v -e '^-f rtl/' $(addprefix -e ,$(GATE_LEAVE_OUT)) $($(GATE_TEST)_FILES); } \
	  > $$folder/$(GATE_TEST).f; \
	if [ -s $(GATE_NETLIST) ]; then \
	  $(call SIM4_RUN,$$folder/$(GATE_TEST).f,$($(GATE_TEST)_TOP),$(GATE_SEED),$($(GATE_TEST)_PLUSARGS) $(SIM4_GATE_FLAGS)) \
	    > $$log 2>&1; rc=$$?; else echo "no netlist: run make synth first" > $$log; rc=1; fi; \
	if [ $$rc -eq 0 ] && grep -q '^PASS' $$log && ! grep -Eq '$(SIM4_ERROR_PATTERN)|^FAIL' $$log; \
	then status=pass; else status=fail; fi; \
	echo "$$status gate-level-$(GATE_TEST)" > $$folder/$(GATE_TEST).result
	$(call summarize,gate-level,$(BUILD)/gate/$(GATE_TEST).result)

clean:
	rm -rf $(BUILD)

FORCE:
