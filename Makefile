# Chaozhou-NPU: lint, tests, elaboration check, synthesis and mutants

SHELL := /bin/bash
.DEFAULT_GOAL := help
MAKEFLAGS += --no-builtin-rules

BUILD_DIR ?= build
PYTHON ?= $(if $(wildcard build/venv/bin/python),$(abspath build/venv/bin/python),python3)
TEST_TIMEOUT ?= 900
SYNTH_THREADS ?= $(shell nproc)

include tools/tools.mk

# Units checked on their own until the top-level file lists exist, as unit:top.
# A unit's files are rtl/<unit>/<unit>.f, read after rtl/common/common.f.
LINT_UNITS ?= common:czn_fifo common:czn_skid common:czn_ram_sp common:czn_clock_gate \
	common:czn_sync common:czn_reset_sync pwr:czn_pwr spm:czn_spm cmd:czn_cmd qnt:czn_qnt dma:czn_dma dpe:czn_dpe_grid opf:czn_opf vpu:czn_vpu acc:czn_acc

# Units whose rows in dv/mutants/mutants.csv run under "make mutants"
MUTANT_UNITS ?= cmd dma spm opf dpe acc qnt vpu pwr top

# File lists
COMMON_LIST := rtl/common/common.f
SIM_MODEL_LIST := rtl/common/common_sim.f
MACRO_MODELS := $(shell sed -e 's://.*::' -e '/^[[:space:]]*$$/d' $(SIM_MODEL_LIST))
LINT_CONFIG := rtl/lint/verilator.vlt
BUILDS := $(strip $(foreach b,small large,$(if $(wildcard rtl/czn_npu_$(b).f),$(b))))

unit_of = $(word 1,$(subst ., ,$(1)))
top_of = $(word 2,$(subst ., ,$(1)))
unit_lists = $(COMMON_LIST) $(if $(filter common,$(1)),,rtl/$(1)/$(1).f)
first_top = $(word 2,$(subst :, ,$(firstword $(filter $(1):%,$(LINT_UNITS)))))

# ASAP7 slow corner, RVT cells, then the SRAM macros
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS := \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
ASAP7_MACRO_LIBS := \
	$(ASAP7_LIB_DIR)/fakeram7_256x256.lib \
	$(ASAP7_LIB_DIR)/fakeram7_64x256.lib

.PHONY: help lint test model-test elab formal mutants tool-versions check-tools FORCE
FORCE:

help:
	@echo "make lint test elab    checks run by CI"
	@echo "make test-<bench>      one bench, every seed"
	@echo "make synth             synthesis of both builds, whole"
	@echo "make synth-<unit>      synthesis of one unit, or czn_npu_small / czn_npu_large"
	@echo "                       (SYNTH_BUILD=large: the unit with the large build's parameters)"
	@echo "make pnr               layout and equivalence of the units in PNR_UNITS (outside CI)"
	@echo "make pnr-<unit>        layout, checks and equivalence of one unit"
	@echo "make equiv-<unit>      equivalence of the routed netlist of one unit"
	@echo "make mutants           mutants of the units in MUTANT_UNITS"
	@echo "make perf              utilization runs on the large build (outside CI)"

OPEN_TOOLS := verilator slang sby

tool-versions:
	@$(TOOL_VERSIONS)
	@verilator --version; slang --version; sby --version

check-tools:
	@missing=0; \
	for tool in $(TOOLS) $(OPEN_TOOLS); do \
		command -v $$tool > /dev/null || { echo "missing tool: $$tool"; missing=1; }; \
	done; \
	[ $$missing -eq 0 ]

# Lint
ifneq ($(BUILDS),)
LINT_TARGETS := $(addprefix lint-build-,$(BUILDS))
ELAB_TARGETS := $(addprefix elab-build-,$(BUILDS))
else
LINT_TARGETS := $(addprefix lint-unit-,$(subst :,.,$(LINT_UNITS)))
ELAB_TARGETS := $(addprefix elab-unit-,$(subst :,.,$(filter-out %:czn_clock_gate,$(LINT_UNITS))))
endif

define lint_recipe
	@mkdir -p $(BUILD_DIR)/lint
	@echo "lint $(3)"
	@verilator -Wall --lint-only --timing $(LINT_CONFIG) $(addprefix -f ,$(1) $(SIM_MODEL_LIST)) \
		--top-module $(2) > $(BUILD_DIR)/lint/$(3).verilator.log 2>&1 \
		|| { cat $(BUILD_DIR)/lint/$(3).verilator.log; echo "lint $(3): Verilator failed"; exit 1; }
	@slang -Werror $(addprefix -f ,$(1) $(SIM_MODEL_LIST)) --top $(2) \
		> $(BUILD_DIR)/lint/$(3).slang.log 2>&1 \
		|| { cat $(BUILD_DIR)/lint/$(3).slang.log; echo "lint $(3): slang failed"; exit 1; }
endef

lint: $(LINT_TARGETS)
	@echo "lint passed: $(patsubst lint-%,%,$^)"

lint-build-%: FORCE
	$(call lint_recipe,rtl/czn_npu_$*.f,czn_npu_$*,build-$*)

lint-unit-%: FORCE
	$(call lint_recipe,$(call unit_lists,$(call unit_of,$*)),$(call top_of,$*),$*)

# Elaboration check in synthesis
define elab_recipe
	@mkdir -p $(BUILD_DIR)/elab
	@echo "elab $(3)"
	@$(call ELAB_RUN,$(1),$(2),$(MACRO_MODELS)) > $(BUILD_DIR)/elab/$(3).log 2>&1 \
		|| { cat $(BUILD_DIR)/elab/$(3).log; echo "elab $(3): failed"; exit 1; }
endef

elab: $(ELAB_TARGETS)
	@echo "elab passed: $(patsubst elab-%,%,$^)"

elab-build-%: FORCE
	$(call elab_recipe,rtl/czn_npu_$*.f,czn_npu_$*,build-$*)

elab-unit-%: FORCE
	$(call elab_recipe,$(call unit_lists,$(call unit_of,$*)),$(call top_of,$*),$*)

# Tests
# A bench is a folder dv/<bench>/ with tb.f and top module tb_<bench>. Its
# seeds come from dv/<bench>/seeds (default 1), and dv/<bench>/dut names the
# module that starts from random state.
# A bench with a case list dv/<bench>/cases (a case name a line, then reset_test
# where wanted) has one run per case instead, so that long lists run in parallel.
BENCHES := $(sort $(patsubst dv/%/tb.f,%,$(wildcard dv/*/tb.f)))
seeds_of = $(or $(shell sed -e 's/#.*//' dv/$(1)/seeds 2>/dev/null),1)
dut_of = $(shell sed -e 's/#.*//' dv/$(1)/dut 2>/dev/null)
case_table = sed -e 's/\#.*//' -e '/^[[:space:]]*$$/d' dv/$(1)/cases | \
	awk '{ name = $$1; args = "+case=dv/tests/cases/" $$1; \
	if ($$2 == "reset_test") { name = name "_reset"; args = args " +reset_test" } \
	print name, NR, args }'
runs_of = $(shell $(call case_table,$(1)) | awk '{ print $$1 }')
run_line = $(shell $(call case_table,$(1)) | awk -v r=$(2) '$$1 == r')
run_seed = $(word 2,$(call run_line,$(1),$(2)))
run_args = $(wordlist 3,99,$(call run_line,$(1),$(2)))
bench_results = $(if $(wildcard dv/$(1)/cases),$(foreach r,$(call runs_of,$(1)),$(BUILD_DIR)/test/$(1)/run_$(r).result),$(foreach s,$(call seeds_of,$(1)),$(BUILD_DIR)/test/$(1)/seed$(s).result))
MODEL_RESULT := $(if $(wildcard dv/model),$(BUILD_DIR)/test/model.result)
TEST_RESULTS := $(MODEL_RESULT) $(foreach b,$(BENCHES),$(call bench_results,$(b)))

define summarize
	@passed=0; failed=0; known=0; \
	for result in $(1); do \
		if [ -f $$result ] && grep -q '^PASS' $$result; then \
			passed=$$((passed + 1)); cat $$result; \
		elif [ -f $$result ] && grep -q '^KNOWN' $$result; then \
			known=$$((known + 1)); cat $$result; \
		else \
			failed=$$((failed + 1)); \
			if [ -f $$result ]; then cat $$result; else echo "FAIL $$result (no result)"; fi; \
		fi; \
	done; \
	if [ -z "$(strip $(1))" ]; then echo "FAIL no test found"; failed=1; fi; \
	if [ $$known -gt 0 ]; then echo "$$known known failures, listed in doc/known_issues.rst"; fi; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
endef

# The summary waits for lint and elab when they are goals too, so that its
# count is the last line printed.
test: $(TEST_RESULTS) | $(filter lint elab,$(MAKECMDGOALS))
	$(call summarize,$(TEST_RESULTS))

model-test: $(MODEL_RESULT)
	$(call summarize,$(MODEL_RESULT))

$(foreach b,$(BENCHES),$(eval test-$(b): $(call bench_results,$(b)) ; $$(call summarize,$(call bench_results,$(b)))))

# pytest exits 5 when it collects nothing, which counts as a failure here.
$(BUILD_DIR)/test/model.result: FORCE
	@mkdir -p $(@D)
	@cd dv/model && PYTHONDONTWRITEBYTECODE=1 $(PYTHON) -m pytest -q -p no:cacheprovider > $(abspath $(@D))/model.log 2>&1; \
	status=$$?; \
	if [ $$status -eq 0 ]; then verdict=PASS; else verdict="FAIL (pytest exit $$status)"; fi; \
	echo "$$verdict model-test  $(@D)/model.log" > $(abspath $@)

# One seed of one bench. The run fails on a non-zero exit, a time-out, an
# error message, or a missing PASS line with a non-zero check count. A bench
# listed in dv/known_failures (bench, tab, pattern) whose run ended with its
# own FAIL line and whose every error matches the pattern is reported as a
# known failure instead, so that one missed target does not hide the others.
KNOWN_FAILURES := dv/known_failures
$(BUILD_DIR)/test/%.result: FORCE
	@mkdir -p $(@D)
	@bench=$(*D); seed=$(if $(filter run_%,$(*F)),$(call run_seed,$(*D),$(patsubst run_%,%,$(*F))),$(patsubst seed%,%,$(*F))); \
	log=$(BUILD_DIR)/test/$*.log; \
	timeout $(TEST_TIMEOUT) $(call SIM_RUN,dv/$(*D)/tb.f,tb_$(*D),$$seed,$(call dut_of,$(*D))) \
		$(if $(filter run_%,$(*F)),$(call run_args,$(*D),$(patsubst run_%,%,$(*F)))) \
		> $$log 2>&1 < /dev/null; \
	status=$$?; \
	if [ $$status -eq 124 ]; then verdict="FAIL (time-out after $(TEST_TIMEOUT) s)"; \
	elif [ $$status -ne 0 ]; then verdict="FAIL (exit $$status)"; \
	elif grep -Eq '^(ERROR|FATAL|%Error|%Fatal)' $$log; then verdict="FAIL (error in log)"; \
	elif ! grep -Eq "^PASS $$bench seed=$$seed checks=[1-9][0-9]*( |$$)" $$log; then \
		verdict="FAIL (no PASS line with checks)"; \
	else verdict=PASS; fi; \
	known=$$(awk -F'\t' -v b=$$bench '$$1 == b { print $$2 }' $(KNOWN_FAILURES) 2>/dev/null); \
	if [ "$$verdict" != PASS ] && [ -n "$$known" ] && [ $$status -ne 124 ] \
		&& grep -Eq "^FAIL $$bench seed=$$seed checks=[1-9]" $$log \
		&& grep -E '^(ERROR|FATAL|%Error|%Fatal)' $$log | grep -Evq "$$known"; then :; \
	elif [ "$$verdict" != PASS ] && [ -n "$$known" ] && [ $$status -ne 124 ] \
		&& grep -Eq "^FAIL $$bench seed=$$seed checks=[1-9]" $$log \
		&& grep -Eq '^(ERROR|%Error)' $$log; then verdict="KNOWN (doc/known_issues.rst)"; fi; \
	echo "$$verdict $$bench seed=$$seed  $$log" > $@

# Compile a bench without running it (mutant runs use this to tell a build error)
sim-check-%: FORCE
	@$(call SIM_CHECK,dv/$*/tb.f,tb_$*)

# Synthesis of one unit or build, worst setup slack in build/synth/<name>/
.PHONY: synth
synth: synth-czn_npu_small synth-czn_npu_large

synth_sdc = $(firstword $(wildcard syn/$(1).sdc) syn/czn_npu.sdc)

synth-czn_npu_%: FORCE
	@mkdir -p $(BUILD_DIR)/synth/czn_npu_$*
	$(call SYNTH_RUN,czn_npu_$*,$(BUILD_DIR)/synth/czn_npu_$*,$(call synth_sdc,czn_npu_$*),rtl/czn_npu_$*.f,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)) \
		2>&1 | tee $(BUILD_DIR)/synth/czn_npu_$*/synth.log; exit $${PIPESTATUS[0]}

# A unit's top is czn_<unit> unless LINT_UNITS or SYNTH_UNIT_TOPS names another.
SYNTH_UNIT_TOPS ?= dpe:czn_dpe_grid
unit_top = $(or $(SYNTH_TOP),$(call first_top,$(1)),$(word 2,$(subst :, ,$(filter $(1):%,$(SYNTH_UNIT_TOPS)))),czn_$(1))

# SYNTH_BUILD=large builds a unit with the parameters of the large build, into
# $(BUILD_DIR)/synth/<unit>_large. SYNTH_PARAMS holds name=value overrides of the
# top's parameters.
SYNTH_BUILD ?= small
SYNTH_PARAMS ?= $(if $(filter large,$(SYNTH_BUILD)),BUILD=czn_pkg::CZN_BUILD_LARGE)
synth_dir = $(BUILD_DIR)/synth/$(1)$(if $(filter large,$(SYNTH_BUILD)),_large)

synth-%: FORCE
	@mkdir -p $(call synth_dir,$*)
	@printf -- '-f %s\n' $(call unit_lists,$*) > $(call synth_dir,$*)/files.f
	$(call SYNTH_RUN,$(call unit_top,$*),$(call synth_dir,$*),$(call synth_sdc,$*),$(call synth_dir,$*)/files.f,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)) \
		2>&1 | tee $(call synth_dir,$*)/synth.log; exit $${PIPESTATUS[0]}

# Layout, outside CI
# Each unit is placed and routed on its own from its synthesized netlist, with
# one layout config and one layout SDC for all of them. The flow's own
# synthesis is skipped by marking its netlist and SDC as up to date.
PNR_UNITS ?= pwr spm cmd qnt dma
PNR_CONFIG := syn/pnr/config.mk
PNR_SDC ?= syn/pnr/layout.sdc
PNR_CHECKS := syn/pnr/signoff.tcl
EQUIV_BUDGET ?= 1800

pnr_dir = $(abspath $(BUILD_DIR)/pnr/$(1))
pnr_results = $(call pnr_dir,$(1))/results/asap7/$(call unit_top,$(1))/base
pnr_args = WORK_HOME=$(call pnr_dir,$(1)) PNR_TOP=$(call unit_top,$(1)) \
	PNR_NETLIST=$(call pnr_results,$(1))/1_2_yosys.v PNR_SDC=$(abspath $(PNR_SDC))

.PHONY: pnr
pnr:
	@failed=0; \
	for unit in $(PNR_UNITS); do \
		$(MAKE) --no-print-directory pnr-$$unit || failed=1; \
	done; \
	for unit in $(PNR_UNITS); do \
		for result in $(BUILD_DIR)/pnr/$$unit/layout.txt $(BUILD_DIR)/pnr/$$unit/equivalence.txt; do \
			if [ -f $$result ]; then echo "$$unit: $$(tr '\n' ' ' < $$result)"; \
			else echo "$$unit: no result $$result"; failed=1; fi; \
		done; \
	done; \
	[ $$failed -eq 0 ]

pnr-%: FORCE
	@status=0; \
	$(MAKE) --no-print-directory layout-$* || status=1; \
	$(MAKE) --no-print-directory equiv-$* || status=1; \
	exit $$status

# Layout of one unit, then open nets, router DRC and slack at each corner.
# PNR_RESYNTH=no lays out the netlist of the last synthesis run.
PNR_RESYNTH ?= yes
layout-%: $(if $(filter no,$(PNR_RESYNTH)),,synth-%) FORCE
	@test -f $(BUILD_DIR)/synth/$*/$(call unit_top,$*).v || { echo "layout $*: no netlist, run make synth-$*"; exit 1; }
	@rm -rf $(call pnr_dir,$*)
	@mkdir -p $(call pnr_results,$*)
	@cp $(BUILD_DIR)/synth/$*/$(call unit_top,$*).v $(call pnr_results,$*)/1_2_yosys.v
	@cp $(PNR_SDC) $(call pnr_results,$*)/1_2_yosys.sdc
	@echo "layout $* in $(BUILD_DIR)/pnr/$*"
	@$(call LAYOUT_RUN,$(call pnr_dir,$*),$(abspath $(PNR_CONFIG)),$(call pnr_args,$*) \
		-o $(call pnr_results,$*)/1_2_yosys.v -o $(call pnr_results,$*)/1_2_yosys.sdc) \
		> $(BUILD_DIR)/pnr/$*/flow.log 2>&1 \
		|| { tail -n 30 $(BUILD_DIR)/pnr/$*/flow.log; echo "layout $*: flow failed"; exit 1; }
	@$(call LAYOUT_RUN,$(call pnr_dir,$*),$(abspath $(PNR_CONFIG)),$(call pnr_args,$*) \
		run RUN_SCRIPT=$(abspath $(PNR_CHECKS)) PNR_RESULT=$(call pnr_dir,$*)/layout.txt) \
		> $(BUILD_DIR)/pnr/$*/checks.log 2>&1
	@if [ ! -f $(BUILD_DIR)/pnr/$*/layout.txt ]; then \
		tail -n 30 $(BUILD_DIR)/pnr/$*/checks.log; echo "layout $*: checks did not run"; exit 1; fi
	@cat $(BUILD_DIR)/pnr/$*/layout.txt
	@grep -qx 'verdict PASS' $(BUILD_DIR)/pnr/$*/layout.txt

# Equivalence of the routed netlist with the RTL
equiv-%: FORCE
	@rm -f $(BUILD_DIR)/pnr/$*/equivalence.txt
	@test -f $(call pnr_results,$*)/6_final.v || { echo "equivalence $*: no routed netlist, run make layout-$*"; exit 1; }
	@echo "equivalence $*"
	@$(call EQUIV_RUN,$(call unit_top,$*),$(BUILD_DIR)/pnr/$*/equivalence,$(BUILD_DIR)/synth/$*/files.f,$(call pnr_results,$*)/6_final.v,$(BUILD_DIR)/synth/$*/stages,$(EQUIV_BUDGET),$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)) \
		> $(BUILD_DIR)/pnr/$*/equivalence.log 2>&1; \
	status=$$?; \
	if [ $$status -eq 0 ]; then verdict=PASS; else verdict="FAIL (exit $$status)"; fi; \
	echo "equivalence $$verdict" > $(BUILD_DIR)/pnr/$*/equivalence.txt; \
	tail -n 3 $(BUILD_DIR)/pnr/$*/equivalence.log; \
	echo "equivalence $*: $$verdict"; \
	[ $$status -eq 0 ]

# Mutants
mutants:
	$(PYTHON) dv/mutants/run.py --units "$(MUTANT_UNITS)"

# Formal proofs, one SymbiYosys configuration per folder under formal/
FORMAL_CONFIGS := $(wildcard formal/*/*.sby)

formal: $(addprefix formal-,$(basename $(notdir $(FORMAL_CONFIGS))))

formal-%: FORCE
	@mkdir -p $(BUILD_DIR)/formal
	@config=$(firstword $(wildcard formal/*/$*.sby)); \
	cd $$(dirname $$config) && sby -f --prefix $(abspath $(BUILD_DIR))/formal/$* $*.sby \
		> $(abspath $(BUILD_DIR))/formal/$*.log 2>&1; status=$$?; \
	grep -E "DONE|PASS|FAIL|ERROR|UNKNOWN" $(abspath $(BUILD_DIR))/formal/$*.log | tail -n 5; \
	exit $$status

# Line and branch coverage
# Every bench is built in Verilator with the monitors of dv/coverage and runs its
# seeds or cases with the plusargs of make test. Use make -j to build in parallel.
COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_TARGET := 90
COVERAGE_CXX_JOBS ?= 2
COVERAGE_MONITORS := $(sort $(wildcard dv/coverage/*.sv))
COVERAGE_FLAGS := --binary --timing --assert --coverage-line --coverage-user --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style
coverage_results = $(patsubst $(BUILD_DIR)/test/%,$(COVERAGE_DIR)/%,$(call bench_results,$(1)))
COVERAGE_RESULTS := $(foreach b,$(BENCHES),$(call coverage_results,$(b)))

.PHONY: coverage
coverage: $(COVERAGE_RESULTS)
	@$(PYTHON) dv/coverage/coverage.py report --build $(COVERAGE_DIR) --target $(COVERAGE_TARGET) \
		--exclusions dv/coverage/exclusions --points dv/coverage/cover_points $(COVERAGE_RESULTS)

$(foreach b,$(BENCHES),$(eval $(call coverage_results,$(b)): $(COVERAGE_DIR)/$(b)/build.done))

# A failed build leaves no binary, so each of its runs reports the failure.
$(COVERAGE_DIR)/%/build.done: FORCE
	@mkdir -p $(@D)
	@rm -f $@ $(@D)/obj/Vtb_$*
	@echo "coverage build $*"
	@verilator $(COVERAGE_FLAGS) -j $(COVERAGE_CXX_JOBS) --top-module tb_$* --Mdir $(@D)/obj \
		-f dv/$*/tb.f $(COVERAGE_MONITORS) > $(@D)/build.log 2>&1 \
		&& touch $@ || echo "coverage build $*: failed, see $(@D)/build.log"

$(COVERAGE_DIR)/%.result: FORCE
	@$(PYTHON) dv/coverage/coverage.py run --bench $(*D) \
		--seed $(if $(filter run_%,$(*F)),$(call run_seed,$(*D),$(patsubst run_%,%,$(*F))),$(patsubst seed%,%,$(*F))) \
		--binary $(COVERAGE_DIR)/$(*D)/obj/Vtb_$(*D) --build-log $(COVERAGE_DIR)/$(*D)/build.log \
		--database $(COVERAGE_DIR)/$*.dat --log $(COVERAGE_DIR)/$*.log --result $@ \
		--timeout $(TEST_TIMEOUT) --known-failures $(KNOWN_FAILURES) \
		-- $(if $(filter run_%,$(*F)),$(call run_args,$(*D),$(patsubst run_%,%,$(*F))))
	@cat $@

# Utilization runs, outside CI
include dv/perf/perf.mk
