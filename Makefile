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
LINT_UNITS ?= common:czn_fifo common:czn_lap_fifo common:czn_head_fifo common:czn_skid common:czn_ready_slice common:czn_ram_sp \
	common:czn_clock_gate common:czn_sync common:czn_reset_sync pwr:czn_pwr spm:czn_spm cmd:czn_cmd qnt:czn_qnt dma:czn_dma dpe:czn_dpe_grid opf:czn_opf vpu:czn_vpu acc:czn_acc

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

.PHONY: help ci lint test test-release model-test elab formal mutants tool-versions check-tools FORCE
FORCE:

help:
	@echo "make ci                every check of CI in one run: formal, mutants, coverage, lint, test, elab"
	@echo "make lint test elab    the checks of every change"
	@echo "make test-<bench>      one bench, every seed"
	@echo "make test-release      the cases of the dv/<bench>/cases_release lists"
	@echo "make synth             synthesis of both builds: the small one flat, the large one linked"
	@echo "make synth-<unit>      synthesis of one unit, or czn_npu_small / czn_npu_large"
	@echo "                       (SYNTH_BUILD=large: the unit with the large build's parameters)"
	@echo "make synth-czn_npu_large_linked  the large build linked from its unit netlists"
	@echo "make pnr               layout and equivalence of the units in PNR_UNITS (outside CI)"
	@echo "make pnr-<unit>        layout, checks and equivalence of one unit"
	@echo "make equiv-<unit>      equivalence of the routed netlist of one unit"
	@echo "make equiv-synth-<unit> equivalence of the synthesized netlist of one unit"
	@echo "make mutants           mutants of the units in MUTANT_UNITS"
	@echo "make perf              utilization runs on the large build (outside CI)"
	@echo "make perf-release      both utilization runs at 512 x 512 x 512"

OPEN_TOOLS := verilator verilator_coverage slang sby yosys yices-smt2 boolector btormc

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

# Each check writes a result file and never fails itself, so that one make run can
# carry on past it. The targets lint and elab then read the results.
define lint_recipe
	@mkdir -p $(BUILD_DIR)/lint
	@echo "lint $(3)"
	@if ! verilator -Wall --lint-only --timing $(LINT_CONFIG) $(addprefix -f ,$(1) $(SIM_MODEL_LIST)) \
		--top-module $(2) > $(BUILD_DIR)/lint/$(3).verilator.log 2>&1; then \
		verdict="FAIL (Verilator)\n$(BUILD_DIR)/lint/$(3).verilator.log"; \
	elif ! slang -Werror $(addprefix -f ,$(1) $(SIM_MODEL_LIST)) --top $(2) \
		> $(BUILD_DIR)/lint/$(3).slang.log 2>&1; then \
		verdict="FAIL (slang)\n$(BUILD_DIR)/lint/$(3).slang.log"; \
	else verdict=PASS; fi; \
	printf "$$verdict\n" > $@
endef

# Results of lint or elab: step name, result files. The first line of a result is its
# verdict, and the second names the log of a failed check, which is printed.
define check_summary
	failed=0; names=; \
	for result in $(2); do \
		name=$$(basename $$result .result); \
		if [ -f $$result ] && grep -q '^PASS' $$result; then names="$$names $$name"; \
		elif [ -f $$result ]; then \
			failed=1; log=$$(sed -n 2p $$result); \
			if [ -n "$$log" ]; then cat $$log; fi; \
			echo "$(1) $$name: $$(head -n 1 $$result)"; \
		else failed=1; echo "$(1) $$name: no result $$result"; fi; \
	done; \
	if [ -z "$(strip $(2))" ]; then echo "$(1): nothing to check"; failed=1; fi; \
	if [ $$failed -eq 0 ]; then echo "$(1) passed:$$names"; fi; \
	[ $$failed -eq 0 ]
endef

LINT_RESULTS := $(patsubst lint-%,$(BUILD_DIR)/lint/%.result,$(LINT_TARGETS))
ELAB_RESULTS := $(patsubst elab-%,$(BUILD_DIR)/elab/%.result,$(ELAB_TARGETS))

lint: $(LINT_RESULTS)
	@$(call check_summary,lint,$^)

$(LINT_TARGETS): lint-%: $(BUILD_DIR)/lint/%.result
	@$(call check_summary,lint,$<)

$(BUILD_DIR)/lint/build-%.result: FORCE
	$(call lint_recipe,rtl/czn_npu_$*.f,czn_npu_$*,build-$*)

$(BUILD_DIR)/lint/unit-%.result: FORCE
	$(call lint_recipe,$(call unit_lists,$(call unit_of,$*)),$(call top_of,$*),unit-$*)

# Elaboration check in synthesis
define elab_recipe
	@mkdir -p $(BUILD_DIR)/elab
	@echo "elab $(3)"
	@if $(call ELAB_RUN,$(1),$(2),$(MACRO_MODELS)) > $(BUILD_DIR)/elab/$(3).log 2>&1; then verdict=PASS; \
	else verdict="FAIL (synthesis lint)\n$(BUILD_DIR)/elab/$(3).log"; fi; \
	printf "$$verdict\n" > $@
endef

elab: $(ELAB_RESULTS)
	@$(call check_summary,elab,$^)

$(ELAB_TARGETS): elab-%: $(BUILD_DIR)/elab/%.result
	@$(call check_summary,elab,$<)

$(BUILD_DIR)/elab/build-%.result: FORCE
	$(call elab_recipe,rtl/czn_npu_$*.f,czn_npu_$*,build-$*)

$(BUILD_DIR)/elab/unit-%.result: FORCE
	$(call elab_recipe,$(call unit_lists,$(call unit_of,$*)),$(call top_of,$*),unit-$*)

# Tests
# A bench is a folder dv/<bench>/ with tb.f and top module tb_<bench>. Its
# seeds come from dv/<bench>/seeds (default 1), and dv/<bench>/dut names the
# module that starts from random state.
# A bench with a case list dv/<bench>/cases (a case name a line, then reset_test
# where wanted) has one run per case instead, so that long lists run in parallel.
# A second list dv/<bench>/cases_release holds the cases that only make
# test-release runs. Its seeds go on from the line numbers of the first list.
BENCHES := $(sort $(patsubst dv/%/tb.f,%,$(wildcard dv/*/tb.f)))
seeds_of = $(or $(shell sed -e 's/#.*//' dv/$(1)/seeds 2>/dev/null),1)
dut_of = $(shell sed -e 's/#.*//' dv/$(1)/dut 2>/dev/null)
case_table = sed -e 's/\#.*//' -e '/^[[:space:]]*$$/d' dv/$(1)/cases $(wildcard dv/$(1)/cases_release) | \
	awk '{ name = $$1; args = "+case=dv/tests/cases/" $$1; \
	if ($$2 == "reset_test") { name = name "_reset"; args = args " +reset_test" } \
	print name, NR, args }'
case_count = $(shell sed -e 's/\#.*//' -e '/^[[:space:]]*$$/d' dv/$(1)/cases | wc -l)
all_runs_of = $(shell $(call case_table,$(1)) | awk '{ print $$1 }')
runs_of = $(wordlist 1,$(call case_count,$(1)),$(call all_runs_of,$(1)))
release_runs_of = $(filter-out $(call runs_of,$(1)),$(call all_runs_of,$(1)))
run_line = $(shell $(call case_table,$(1)) | awk -v r=$(2) '$$1 == r')
run_seed = $(word 2,$(call run_line,$(1),$(2)))
run_args = $(wordlist 3,99,$(call run_line,$(1),$(2)))
bench_results = $(if $(wildcard dv/$(1)/cases),$(foreach r,$(call runs_of,$(1)),$(BUILD_DIR)/test/$(1)/run_$(r).result),$(foreach s,$(call seeds_of,$(1)),$(BUILD_DIR)/test/$(1)/seed$(s).result))
MODEL_RESULT := $(if $(wildcard dv/model),$(BUILD_DIR)/test/model.result)
MODEL_JOBS := $(patsubst dv/model/tests/%.py,$(BUILD_DIR)/test/model/%.result,$(wildcard dv/model/tests/test_*.py))
TEST_RESULTS := $(MODEL_RESULT) $(foreach b,$(BENCHES),$(call bench_results,$(b)))
# The same runs with the longest benches first, so that make -j ends on short runs
TEST_FIRST := top_large top dma
TEST_JOBS := $(MODEL_JOBS) $(foreach b,$(TEST_FIRST),$(if $(filter $(b),$(BENCHES)),$(call bench_results,$(b)))) \
	$(filter-out $(foreach b,$(TEST_FIRST),$(BUILD_DIR)/test/$(b)/%),$(TEST_RESULTS))
RELEASE_BENCHES := $(patsubst dv/%/cases_release,%,$(wildcard dv/*/cases_release))
RELEASE_RESULTS := $(if $(RELEASE_BENCHES),$(BUILD_DIR)/test/model_release.result) \
	$(foreach b,$(RELEASE_BENCHES),$(foreach r,$(call release_runs_of,$(b)),$(BUILD_DIR)/test/$(b)/run_$(r).result))

define summarize
	passed=0; failed=0; known=0; \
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
test: $(TEST_JOBS) | $(filter lint elab,$(MAKECMDGOALS))
	@$(call summarize,$(TEST_RESULTS))

model-test: $(MODEL_RESULT)
	@$(call summarize,$(MODEL_RESULT))

# Cases too long for CI, run before a release
test-release: $(RELEASE_RESULTS)
	@$(call summarize,$(RELEASE_RESULTS))

$(foreach b,$(BENCHES),$(eval test-$(b): $(call bench_results,$(b)) ; @$$(call summarize,$(call bench_results,$(b)))))

# The model's tests run one file a job, because together they are the longest job of
# make test. pytest exits 5 when it collects nothing, which counts as a failure here.
$(BUILD_DIR)/test/model/%.result: FORCE
	@mkdir -p $(@D)
	@cd dv/model && PYTHONDONTWRITEBYTECODE=1 $(PYTHON) -m pytest -q -p no:cacheprovider tests/$*.py \
		> $(abspath $(@D))/$*.log 2>&1; \
	status=$$?; \
	if [ $$status -eq 0 ]; then verdict=PASS; else verdict="FAIL (pytest exit $$status)"; fi; \
	echo "$$verdict $*  $(@D)/$*.log" > $(abspath $@)

$(BUILD_DIR)/test/model.result: $(MODEL_JOBS)
	@cat $(patsubst %.result,%.log,$^) > $(@D)/model.log 2>&1; \
	failed=$$(grep -L '^PASS' $^ | xargs -r -n 1 basename | sed 's/\.result$$//' | tr '\n' ' '); \
	if [ -z "$^" ]; then verdict="FAIL (no test file)"; \
	elif [ -n "$$failed" ]; then verdict="FAIL ($${failed% })"; else verdict=PASS; fi; \
	echo "$$verdict model-test  $(@D)/model.log" > $@

# The release cases regenerated and compared with their committed copies
$(BUILD_DIR)/test/model_release.result: FORCE
	@mkdir -p $(@D)
	@cd dv/model && CZN_RELEASE_CASES=1 PYTHONDONTWRITEBYTECODE=1 $(PYTHON) -m pytest -q -p no:cacheprovider \
		-k release tests/test_case_files.py > $(abspath $(@D))/model_release.log 2>&1; \
	status=$$?; \
	if [ $$status -eq 0 ]; then verdict=PASS; else verdict="FAIL (pytest exit $$status)"; fi; \
	echo "$$verdict model-release  $(@D)/model_release.log" > $(abspath $@)

# One seed of one bench. The run fails on a non-zero exit, a time-out, an
# error message, or a missing PASS line with a non-zero check count. A bench
# listed in dv/known_failures (bench, tab, pattern) whose run ended with its
# own FAIL line and whose every error matches the pattern is reported as a
# known failure instead, so that one missed target does not hide the others.
# With TEST_STOP_ON_FAIL set, a failed run also fails its make job, so that a make
# without -k starts no further run (mutant rows need only the first failure).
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
	echo "$$verdict $$bench seed=$$seed  $$log" > $@; \
	if [ -n "$(TEST_STOP_ON_FAIL)" ] && [ "$$verdict" != PASS ] && [ "$${verdict%% *}" != KNOWN ]; then exit 1; fi

# Compile a bench without running it (mutant runs use this to tell a build error)
sim-check-%: FORCE
	@$(call SIM_CHECK,dv/$*/tb.f,tb_$*)

# Synthesis of one unit or build, worst setup slack in build/synth/<name>/
# The flat large build needs more than the 24 GiB of the team's machines, so
# make synth builds it linked from its units (see below).
.PHONY: synth
synth: synth-czn_npu_small synth-czn_npu_large_linked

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

# pwr has no BUILD parameter, since it is the same in both builds.
synth-pwr: SYNTH_PARAMS :=

# Endpoints watched beyond the worst path, in <synthesis folder>/endpoints.txt: the vector
# unit's program memory address and enable, and its loop registers
VPU_REPORT_TO := *u_program_memory*/addr_in* *u_program_memory*/ce_in *u_issue.u_fetch.loop_q*/D
synth-vpu: export SYNTH_REPORT_TO := $(VPU_REPORT_TO)

synth-%: FORCE
	@mkdir -p $(call synth_dir,$*)
	@printf -- '-f %s\n' $(call unit_lists,$*) > $(call synth_dir,$*)/files.f
	$(call SYNTH_RUN,$(call unit_top,$*),$(call synth_dir,$*),$(call synth_sdc,$*),$(call synth_dir,$*)/files.f,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)) \
		2>&1 | tee $(call synth_dir,$*)/synth.log; exit $${PIPESTATUS[0]}

# Layout, outside CI
# Each unit is placed and routed on its own from its synthesized netlist, with
# one layout config and one layout SDC for all of them. The flow's own
# synthesis is skipped by marking its netlist and SDC as up to date.
PNR_UNITS ?= pwr spm cmd qnt dma opf acc dpe vpu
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

# Equivalence of the synthesized netlist with the RTL, far quicker than the
# routed one and a first look when that gives no answer
equiv-synth-%: FORCE
	@test -f $(BUILD_DIR)/synth/$*/$(call unit_top,$*).v || { echo "equivalence $*: no netlist, run make synth-$*"; exit 1; }
	@echo "equivalence of the synthesized $*"
	@$(call EQUIV_RUN,$(call unit_top,$*),$(BUILD_DIR)/synth/$*/equivalence,$(BUILD_DIR)/synth/$*/files.f,$(BUILD_DIR)/synth/$*/$(call unit_top,$*).v,$(BUILD_DIR)/synth/$*/stages,$(EQUIV_BUDGET),$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)) \
		> $(BUILD_DIR)/synth/$*/equivalence.log 2>&1; \
	status=$$?; \
	if [ $$status -eq 0 ]; then verdict=PASS; else verdict="FAIL (exit $$status)"; fi; \
	echo "equivalence $$verdict" > $(BUILD_DIR)/synth/$*/equivalence.txt; \
	tail -n 3 $(BUILD_DIR)/synth/$*/equivalence.log; \
	echo "equivalence of the synthesized $*: $$verdict"; \
	[ $$status -eq 0 ]

# Mutants, each row a make job of its own that runs its bench's seeds one at a time.
# Rows of the benches with the longest seeds go first.
MUTANT_ROWS := $(shell python3 dv/mutants/run.py --list --units "$(MUTANT_UNITS)")
MUTANT_FIRST := dma cmd
mutant_result = $(BUILD_DIR)/mutants/row$(firstword $(subst :, ,$(1))).result
MUTANT_RESULTS := $(foreach r,$(MUTANT_ROWS),$(call mutant_result,$(r)))
MUTANT_JOBS := $(foreach r,$(foreach b,$(MUTANT_FIRST),$(filter %:$(b),$(MUTANT_ROWS))) \
	$(filter-out $(addprefix %:,$(MUTANT_FIRST)),$(MUTANT_ROWS)),$(call mutant_result,$(r)))

mutants: $(MUTANT_JOBS)
	@$(PYTHON) dv/mutants/run.py --report $(MUTANT_RESULTS)

$(BUILD_DIR)/mutants/row%.result: FORCE
	@mkdir -p $(@D)
	@$(PYTHON) dv/mutants/run.py --ids $* --result $@

# Formal proofs, one SymbiYosys configuration per folder under formal/, and the
# equivalence proofs of mutants under dv/mutants/proof/. Every task of every
# configuration must pass. SymbiYosys exits non-zero on a failed, undecided or
# timed-out task, so any of them fails make formal.
# Each task is a make job of its own, so that make -j shares the cores among the
# tasks of every configuration, and the longest tasks go first.
FORMAL_CONFIGS := $(sort $(wildcard formal/*/*.sby dv/mutants/proof/*.sby))
FORMAL_NAMES := $(basename $(notdir $(FORMAL_CONFIGS)))
FORMAL_RESULTS := $(addprefix $(BUILD_DIR)/formal/,$(addsuffix .result,$(FORMAL_NAMES)))
formal_config = $(firstword $(filter %/$(1).sby,$(FORMAL_CONFIGS)))
formal_tasks = $(shell awk '/^\[/ { tasks = ($$1 == "[tasks]"); next } tasks && NF { print $$1 }' $(call formal_config,$(1)))
# Job files are <name>.<task>.task, or <name>.task for a configuration without tasks.
formal_jobs = $(or $(foreach t,$(call formal_tasks,$(1)),$(BUILD_DIR)/formal/$(1).$(t).task),$(BUILD_DIR)/formal/$(1).task)
FORMAL_FIRST := dma_bursts_bmc.reads_cover dma_bursts_bmc.writes_cover dma_bursts_bmc.writes_bmc \
	dma_bursts_bmc.reads_bmc dma_load_synthetic.bmc dma_load_synthetic.reach_offer \
	dma_load_synthetic.reach_ok spm_arb.prove_large spm_arb_promoted.prove spm_arb.prove \
	spm_arb.prove_small
FORMAL_ALL_JOBS := $(foreach n,$(FORMAL_NAMES),$(call formal_jobs,$(n)))
FORMAL_FIRST_JOBS := $(filter $(FORMAL_ALL_JOBS),$(foreach j,$(FORMAL_FIRST),$(BUILD_DIR)/formal/$(j).task))
FORMAL_JOBS := $(FORMAL_FIRST_JOBS) $(filter-out $(FORMAL_FIRST_JOBS),$(FORMAL_ALL_JOBS))

define formal_summary
	passed=0; failed=0; \
	for result in $(1); do \
		cat $$result; \
		if grep -q '^PASS' $$result; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	if [ -z "$(strip $(1))" ]; then echo "FAIL no proof configuration found"; failed=1; fi; \
	echo "formal: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
endef

formal: $(FORMAL_JOBS) $(FORMAL_RESULTS)
	@$(call formal_summary,$(FORMAL_RESULTS))

$(foreach n,$(FORMAL_NAMES),$(eval formal-$(n): $(BUILD_DIR)/formal/$(n).result ; @cat $$<; grep -q '^PASS' $$<))
$(foreach n,$(FORMAL_NAMES),$(eval $(BUILD_DIR)/formal/$(n).result: $(call formal_jobs,$(n))))

# A configuration passes when every task passed. Its result names each task.
$(BUILD_DIR)/formal/%.result:
	@failed=0; seconds=0; \
	for job in $^; do \
		grep -q '^PASS' $$job || failed=1; \
		seconds=$$((seconds + $$(awk '{ print $$(NF - 2) }' $$job))); \
	done; \
	if [ $$failed -eq 0 ]; then verdict=PASS; else verdict=FAIL; fi; \
	{ echo "$$verdict formal $* $$seconds s"; sed 's/^/    /' $^; } > $@

# One task: the SymbiYosys folder is <name>_<task>, or <name> without tasks.
$(BUILD_DIR)/formal/%.task: FORCE
	@mkdir -p $(@D)
	@name=$(firstword $(subst ., ,$*)); task=$(word 2,$(subst ., ,$*)); \
	config=$(call formal_config,$(firstword $(subst ., ,$*))); \
	run=$$name$${task:+_$$task}; \
	start=$$(date +%s); \
	cd $$(dirname $$config) && sby -f --prefix $(abspath $(BUILD_DIR))/formal/$$name $$name.sby $$task \
		> $(abspath $(BUILD_DIR))/formal/$$run.log 2>&1; status=$$?; \
	cd $(CURDIR); \
	grep -E "summary: (engine|successful|reached|unreached)|DONE" $(BUILD_DIR)/formal/$$run.log \
		> $(BUILD_DIR)/formal/$$run.summary; \
	if [ $$status -eq 0 ]; then verdict=PASS; else verdict="FAIL (exit $$status)"; fi; \
	echo "$$verdict $$run $$(( $$(date +%s) - start )) s  $(BUILD_DIR)/formal/$$run.log" > $@

# Line and branch coverage
# Every bench is built in Verilator with the monitors of dv/coverage and runs its
# seeds or cases with the plusargs of make test. The C++ of every bench is
# compiled by a sub-make, so make -j shares its jobs among all the builds.
COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_TARGET := 90
COVERAGE_MONITORS := $(sort $(wildcard dv/coverage/*.sv))
# Verilator folds a submodule's input ports into its code through the gate and
# DFG passes, which makes a copy of every engine and decoder of the grid per
# instance (110 MB of C++ for the dpe bench, 28 MB without these passes).
# Loops are kept as loops: unrolled, the constant loops of the operand fetch
# bench's tasks gave one function of 560,000 lines (345 MB of C++ against 4.5 MB).
# The benches in COVERAGE_UNROLLED keep Verilator's own unrolling, because with
# the loops kept the large grid of the dpe bench computed wrong sums.
# Small files are concatenated, because each one loads a 100 MB precompiled
# header, and the generated code is compiled without optimization. The benches in
# COVERAGE_OPTIMIZED compile their per-cycle code at COVERAGE_OPT_RUN instead, because
# their runs take far longer than the compile it adds.
COVERAGE_GROUPS ?= 60
COVERAGE_OPT ?= -O0
COVERAGE_OPTIMIZED ?= dma cmd vpu spm acc
COVERAGE_OPT_RUN ?= -O1
coverage_opt_fast = $(if $(filter $(1),$(COVERAGE_OPTIMIZED)),$(COVERAGE_OPT_RUN),$(COVERAGE_OPT))
COVERAGE_FLAGS := --cc --exe --main --timing --assert --coverage-line --coverage-user \
	--x-initial unique -fno-inline -fno-gate -fno-dfg --output-groups $(COVERAGE_GROUPS) \
	-Wno-fatal -Wno-lint -Wno-style
COVERAGE_LOOPS := --unroll-count 4 --unroll-stmts 200
COVERAGE_UNROLLED ?= dpe
# Benches with the longest builds and runs go first
COVERAGE_FIRST := top_large top dma dpe opf vpu vpu_func spm qnt cmd acc
COVERAGE_BENCHES := $(foreach b,$(COVERAGE_FIRST),$(filter $(b),$(BENCHES))) $(filter-out $(COVERAGE_FIRST),$(BENCHES))
coverage_results = $(patsubst $(BUILD_DIR)/test/%,$(COVERAGE_DIR)/%,$(call bench_results,$(1)))
COVERAGE_RESULTS := $(foreach b,$(COVERAGE_BENCHES),$(call coverage_results,$(b)))

.PHONY: coverage
COVERAGE_REPORT = $(PYTHON) dv/coverage/coverage.py report --build $(COVERAGE_DIR) --target $(COVERAGE_TARGET) \
	--exclusions dv/coverage/exclusions --points dv/coverage/cover_points $(COVERAGE_RESULTS)

coverage: $(COVERAGE_RESULTS)
	@$(COVERAGE_REPORT)

$(foreach b,$(BENCHES),$(eval $(call coverage_results,$(b)): $(COVERAGE_DIR)/$(b)/build.done))

# A failed build leaves no binary, so each of its runs reports the failure.
.PRECIOUS: $(COVERAGE_DIR)/%/verilated
$(COVERAGE_DIR)/%/verilated: FORCE
	@mkdir -p $(@D)
	@rm -rf $@ $(@D)/build.done $(@D)/obj
	@echo "coverage build $*"
	@verilator $(COVERAGE_FLAGS) $(if $(filter $*,$(COVERAGE_UNROLLED)),,$(COVERAGE_LOOPS)) \
		--top-module tb_$* --Mdir $(@D)/obj \
		-f dv/$*/tb.f $(COVERAGE_MONITORS) > $(@D)/build.log 2>&1 \
		&& touch $@ || echo "coverage build $*: Verilator failed, see $(@D)/build.log"

# Verilator's run-time library is compiled with the same options for every bench, so
# the objects of the quickest bench (verilated*.o) are copied into the others before
# their sub-make, which then takes them as up to date. A bench whose copy fails
# compiles its own.
COVERAGE_RUNTIME_FROM := $(firstword $(filter fifo,$(BENCHES)) $(BENCHES))
$(foreach b,$(filter-out $(COVERAGE_RUNTIME_FROM),$(BENCHES)),$(eval \
	$(COVERAGE_DIR)/$(b)/build.done: $(COVERAGE_DIR)/$(COVERAGE_RUNTIME_FROM)/build.done))

$(COVERAGE_DIR)/%/build.done: $(COVERAGE_DIR)/%/verilated
	@$(if $(filter-out $*,$(COVERAGE_RUNTIME_FROM)),test -f $< && test -f $(COVERAGE_DIR)/$(COVERAGE_RUNTIME_FROM)/build.done \
		&& cp $(COVERAGE_DIR)/$(COVERAGE_RUNTIME_FROM)/obj/verilated*.o $(@D)/obj/; ):
	@test -f $< && $(MAKE) --no-print-directory -C $(@D)/obj -f Vtb_$*.mk \
		OPT_FAST=$(call coverage_opt_fast,$*) OPT_SLOW=$(COVERAGE_OPT) >> $(@D)/build.log 2>&1 \
		&& touch $@ || echo "coverage build $*: failed, see $(@D)/build.log"

$(COVERAGE_DIR)/%.result: FORCE
	@$(PYTHON) dv/coverage/coverage.py run --bench $(*D) \
		--seed $(if $(filter run_%,$(*F)),$(call run_seed,$(*D),$(patsubst run_%,%,$(*F))),$(patsubst seed%,%,$(*F))) \
		--binary $(COVERAGE_DIR)/$(*D)/obj/Vtb_$(*D) --build-log $(COVERAGE_DIR)/$(*D)/build.log \
		--database $(COVERAGE_DIR)/$*.dat --log $(COVERAGE_DIR)/$*.log --result $@ \
		--timeout $(TEST_TIMEOUT) --known-failures $(KNOWN_FAILURES) $(if $(call dut_of,$(*D)),--random-start) \
		-- $(if $(filter run_%,$(*F)),$(call run_args,$(*D),$(patsubst run_%,%,$(*F))))
	@cat $@

# Every check of CI in one make run, so that the jobs of all steps share the cores, with
# the longest coverage chains and proofs first and lint and elab last. Each job writes its
# verdict and succeeds, so the summaries always run. They follow in the order of the
# steps, the test count last.
CI_JOBS := $(COVERAGE_RESULTS) $(FORMAL_FIRST_JOBS) $(TEST_JOBS) $(MUTANT_JOBS) \
	$(FORMAL_JOBS) $(FORMAL_RESULTS) $(LINT_RESULTS) $(ELAB_RESULTS)

ci: $(CI_JOBS)
	@status=0; \
	echo "=== formal"; { $(call formal_summary,$(FORMAL_RESULTS)); } || status=1; \
	echo "=== mutants"; $(PYTHON) dv/mutants/run.py --report $(MUTANT_RESULTS) || status=1; \
	echo "=== coverage"; $(COVERAGE_REPORT) || status=1; \
	echo "=== lint test elab"; \
	{ $(call check_summary,lint,$(LINT_RESULTS)); } || status=1; \
	{ $(call check_summary,elab,$(ELAB_RESULTS)); } || status=1; \
	{ $(call summarize,$(TEST_RESULTS)); } || status=1; \
	exit $$status

# Utilization runs, outside CI
include dv/perf/perf.mk

# Netlist runs and energy of the small build, before a release (outside CI)
# The synthesized netlist of make synth-czn_npu_small runs in the simulator with the
# ASAP7 cell models and the macro models, without timing. netlist-test plays one
# top-level case, and netlist-reset starts from unknown values. power takes activity
# from netlist runs over windows that an RTL run of the same case finds, and reports
# power at the typical corner with OpenROAD's commands.
NETLIST_TOP := czn_npu_small
NETLIST ?= $(BUILD_DIR)/synth/$(NETLIST_TOP)/$(NETLIST_TOP).v
NETLIST_DIR := $(BUILD_DIR)/netlist
NETLIST_CASE ?= gemm_mxfp8_basic
NETLIST_SEED ?= 1
ASAP7_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_CELL_MODELS = $(wildcard $(ASAP7_CELL_DIR)/*RVT*.v) $(ASAP7_CELL_DIR)/empty.v
TOP_BENCH_FILES := $(shell sed -e 's://.*::' -e '/^-f/d' -e '/^[[:space:]]*$$/d' dv/top/tb.f)
NETLIST_TIMEOUT ?= 7200

# Whole builds also report the worst path inside each unit and across the boundaries where
# units meet (from:to), and every failing endpoint, in build/synth/<build>/paths.txt. They
# write no inner stages, since only units are checked for equivalence.
synth-czn_npu_%: export SYNTH_STAGES := no
synth-czn_npu_%: export SYNTH_REPORT_TO := $(VPU_REPORT_TO)
synth-czn_npu_%: export SYNTH_PATH_UNITS := cmd dma spm opf dpe acc qnt vpu pwr
synth-czn_npu_%: export SYNTH_PATH_PAIRS := opf:dpe dpe:acc acc:spm spm:opf spm:acc spm:dma \
	dma:spm cmd:dma cmd:opf cmd:acc cmd:qnt cmd:vpu dma:cmd opf:cmd acc:cmd

# The large build linked from its units, for machines on which the flat run does not fit.
# Each unit is synthesized on its own with the large build's parameters, the top-level logic
# with the units as black boxes, and the netlists are linked and timed whole, boundaries
# included. No logic is optimized across a unit boundary. A unit that misses the clock still
# gives its netlist, and the miss shows in the linked slack. LINK_SYNTH_UNITS names the units
# synthesized again first (all by default, none to link the netlists of the last runs).
# paths.txt also lists every failing path into each unit from the others and the top-level
# logic, since the worst path to a register often starts in its own unit.
LINK_UNITS := cmd dma spm opf dpe acc qnt vpu pwr
LINK_SYNTH_UNITS ?= $(LINK_UNITS)
LINK_DIR := $(BUILD_DIR)/synth/czn_npu_large_linked
link_netlist = $(BUILD_DIR)/synth/$(1)_large/$(call unit_top,$(1)).v

.PHONY: synth-czn_npu_large_linked
synth-czn_npu_large_linked: export SYNTH_PATH_CROSSING := yes
# The top-level run holds the units as black boxes, so the watched vpu pins are
# timed in the unit runs alone.
synth-czn_npu_large_linked: export SYNTH_REPORT_TO :=
synth-czn_npu_large_linked: FORCE
	@mkdir -p $(LINK_DIR)/top
	@for unit in $(LINK_SYNTH_UNITS); do \
		rm -f $(BUILD_DIR)/synth/$${unit}_large/summary.txt; \
		SYNTH_PATH_UNITS= SYNTH_STAGES= $(MAKE) --no-print-directory synth-$$unit SYNTH_BUILD=large \
			|| test -f $(BUILD_DIR)/synth/$${unit}_large/summary.txt || exit 1; \
	done
	@for netlist in $(foreach unit,$(LINK_UNITS),$(call link_netlist,$(unit))); do test -f $$netlist \
		|| { echo "synth-czn_npu_large_linked: no $$netlist"; exit 1; }; done
	@printf '%s\n' $(foreach unit,$(LINK_UNITS),$(call link_netlist,$(unit))) > $(LINK_DIR)/units.txt
	SYNTH_BLACKBOXES="$(foreach unit,$(LINK_UNITS),$(call unit_top,$(unit)))" SYNTH_PATH_UNITS= \
		$(call SYNTH_RUN,czn_npu_large,$(LINK_DIR)/top,syn/czn_npu.sdc,rtl/czn_npu_large.f,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)) \
		2>&1 | tee $(LINK_DIR)/top/synth.log; exit $${PIPESTATUS[0]}
	$(call SYNTH_LINK_RUN,czn_npu_large,$(LINK_DIR),syn/czn_npu.sdc,$(LINK_DIR)/top/czn_npu_large.v,$(LINK_DIR)/units.txt,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)) \
		2>&1 | tee $(LINK_DIR)/link.log; exit $${PIPESTATUS[0]}

ASAP7_TYPICAL_LIBS := $(subst _SS_,_TT_,$(ASAP7_SLOW_LIBS))
POWER_DIR := $(BUILD_DIR)/power
POWER_CASES := power_mxfp8 power_mxfp4 power_sparse_mxfp8

.PHONY: netlist netlist-test netlist-reset power
netlist: netlist-test netlist-reset

$(NETLIST_DIR)/netlist.f: FORCE
	@test -f $(NETLIST) || { echo "netlist: no $(NETLIST), run make synth-$(NETLIST_TOP)"; exit 1; }
	@mkdir -p $(@D)
	@printf '%s\n' $(abspath $(NETLIST)) $(ASAP7_CELL_MODELS) $(abspath $(MACRO_MODELS)) > $@

# One run: log, file list, tops, further options, and the line that ends a good run (by default
# the bench's PASS line with a check count). Any error message fails it.
PASS_LINE := ^PASS [a-z_]+ seed=[0-9]+ checks=[1-9]
define netlist_run
	@timeout $(NETLIST_TIMEOUT) $(call SIM_RUN_TOPS,$(2),$(3),$(NETLIST_SEED),$(4)) > $(1) 2>&1 < /dev/null; \
	status=$$?; \
	if [ $$status -eq 124 ]; then verdict="FAIL (time-out after $(NETLIST_TIMEOUT) s)"; \
	elif [ $$status -ne 0 ]; then verdict="FAIL (exit $$status)"; \
	elif grep -Eq '^(ERROR|FATAL|%Error|%Fatal)' $(1); then verdict="FAIL (error in log)"; \
	elif ! grep -Eq '$(or $(5),$(PASS_LINE))' $(1); then verdict="FAIL (no line $(or $(5),$(PASS_LINE)))"; \
	else verdict=PASS; fi; \
	echo "$$verdict $(notdir $(basename $(1)))  $(1)"; \
	[ "$$verdict" = PASS ]
endef

netlist-test: $(NETLIST_DIR)/netlist.f
	@echo "netlist $(NETLIST_TOP): case $(NETLIST_CASE)"
	$(call netlist_run,$(NETLIST_DIR)/test_$(NETLIST_CASE).log,$(NETLIST_DIR)/netlist.f $(TOP_BENCH_FILES),tb_top,$(SIM_NETLIST_OPTS) +case=dv/tests/cases/$(NETLIST_CASE))

netlist-reset: $(NETLIST_DIR)/netlist.f
	@echo "netlist $(NETLIST_TOP): start from unknown values"
	$(call netlist_run,$(NETLIST_DIR)/reset.log,$(NETLIST_DIR)/netlist.f dv/netlist/tb_netlist_reset.sv,tb_netlist_reset,$(SIM_NETLIST_OPTS))

# Busy and idle windows of each energy case, from its RTL run
$(POWER_DIR)/%.window: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	$(call netlist_run,$(POWER_DIR)/$*_rtl.log,dv/top/tb.f dv/netlist/tb_window.sv,tb_top tb_window,$(call SIM_DEFINE,CZN_WINDOW_PROBE) +case=dv/tests/cases/$* +window_file=$@)
	@cat $@

window_value = $$(awk '$$1 == "$(2)" { print $$2 }' $(1))

# Activity of the netlist over a window. The busy runs end with the window, and the idle run
# plays its case to the end, so it also checks the netlist's results.
$(POWER_DIR)/busy_%.saif: $(POWER_DIR)/power_%.window $(NETLIST_DIR)/netlist.f
	@rm -f $@
	$(call netlist_run,$(POWER_DIR)/busy_$*.log,$(NETLIST_DIR)/netlist.f $(TOP_BENCH_FILES) dv/netlist/tb_window.sv,tb_top tb_window,$(SIM_NETLIST_OPTS) +case=dv/tests/cases/power_$* +finish_ps=$(call window_value,$<,busy_to_ps) $(call SIM_ACTIVITY,$@,tb_top.dut,$(call window_value,$<,busy_from_ps)),^tb_window: run ended at)
	@test -s $@ || { echo "busy $*: no activity file"; exit 1; }

$(POWER_DIR)/idle.saif: $(POWER_DIR)/power_mxfp8.window $(NETLIST_DIR)/netlist.f
	@rm -f $@
	$(call netlist_run,$(POWER_DIR)/idle.log,$(NETLIST_DIR)/netlist.f $(TOP_BENCH_FILES) dv/netlist/tb_window.sv,tb_top tb_window,$(SIM_NETLIST_OPTS) +case=dv/tests/cases/power_mxfp8 $(call SIM_ACTIVITY,$@,tb_top.dut,$(call window_value,$<,idle_from_ps)))
	@test -s $@ || { echo "idle: no activity file"; exit 1; }

# The simulator writes net activity, and the power analysis annotates pins, so each window's activity is
# carried over to the pins of a copy of the netlist with plain instance names first.
$(POWER_DIR)/%.power: $(POWER_DIR)/%.saif
	@$(PYTHON) syn/saif_pins.py --netlist $(NETLIST) --saif $< --scope tb_top/dut \
		--netlist-out $(POWER_DIR)/$*_named.v --saif-out $(POWER_DIR)/$*_pins.saif
	@POWER_LIBS="$(ASAP7_TYPICAL_LIBS) $(ASAP7_MACRO_LIBS)" POWER_NETLIST=$(POWER_DIR)/$*_named.v \
		POWER_TOP=$(NETLIST_TOP) POWER_SDC=syn/czn_npu.sdc POWER_ACTIVITY=$(POWER_DIR)/$*_pins.saif \
		POWER_SCOPE=tb_top/dut POWER_REPORT=$@.tmp \
		$(call POWER_RUN,syn/power.tcl) > $(POWER_DIR)/$*.power.log 2>&1 \
		|| { grep -v '^Warning' $(POWER_DIR)/$*.power.log | tail -n 20; echo "power $*: power analysis failed"; exit 1; }
	@rm -f $(POWER_DIR)/$*_named.v $(POWER_DIR)/$*_pins.saif
	@grep -Eq '^unannotated +0$$' $(POWER_DIR)/$*.power.log \
		|| { echo "power $*: pins without activity, see $(POWER_DIR)/$*.power.log"; exit 1; }
	@mv $@.tmp $@

.SECONDARY: $(addprefix $(POWER_DIR)/,$(addsuffix .window,$(POWER_CASES)) busy_mxfp8.saif busy_mxfp4.saif \
	busy_sparse_mxfp8.saif idle.saif)

power: $(POWER_DIR)/busy_mxfp8.power $(POWER_DIR)/idle.power $(POWER_DIR)/busy_mxfp4.power \
		$(POWER_DIR)/busy_sparse_mxfp8.power
	@$(PYTHON) syn/power_figures.py --mxfp8 $(POWER_DIR)/busy_mxfp8.power \
		--mxfp8-window $(POWER_DIR)/power_mxfp8.window --idle $(POWER_DIR)/idle.power \
		--mxfp4 $(POWER_DIR)/busy_mxfp4.power --mxfp4-window $(POWER_DIR)/power_mxfp4.window \
		--sparse-mxfp8 $(POWER_DIR)/busy_sparse_mxfp8.power \
		--sparse-mxfp8-window $(POWER_DIR)/power_sparse_mxfp8.window --out $(POWER_DIR)/energy.txt
