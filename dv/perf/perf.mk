# Utilization runs on the large build, outside CI

PERF_SIZE ?= 256 256 512
PERF_SEED ?= 1
PERF_DRAM_TARGET ?= 80
PERF_DRAM_SPARSE_TARGET ?= 80
PERF_SPM_TARGET ?= 95
PERF_DMA_TARGET ?= 95
PERF_DIR := $(BUILD_DIR)/perf

perf_empty :=
perf_space := $(perf_empty) $(perf_empty)
perf_shape := $(subst $(perf_space),x,$(strip $(PERF_SIZE)))
perf_suffix := $(if $(filter 512x512x512,$(perf_shape)),512,$(perf_shape))
perf_macs := $(shell echo $$(( $(subst $(perf_space),*,$(strip $(PERF_SIZE))) )))
PERF_SPARSE_GRID_MACS := 4096

# A case under dv/tests/cases is used as it is, any other is generated here
perf_case = $(if $(wildcard dv/tests/cases/$(1)/meta.txt),dv/tests/cases/$(1),$(PERF_DIR)/cases/$(1))

PERF_DRAM_CASE := $(call perf_case,util_mxfp8_$(perf_suffix))
PERF_SPM_CASE := $(call perf_case,spm_mxfp8_$(perf_suffix))
PERF_SPM_LOAD_CASE := $(call perf_case,spm_load_mxfp8_$(perf_suffix))
PERF_SPM_IDLE_CASE := $(call perf_case,spm_idle_mxfp8_$(perf_suffix))
PERF_DRAM_SPARSE_CASE := $(call perf_case,util_sparse_mxfp8_$(perf_suffix))
PERF_SPM_SPARSE_CASE := $(call perf_case,spm_sparse_mxfp8_$(perf_suffix))
PERF_SPM_IDLE_SPARSE_CASE := $(call perf_case,spm_idle_sparse_mxfp8_$(perf_suffix))

.PHONY: perf perf-dram perf-spm perf-spm-load perf-release perf-dram-sparse perf-spm-sparse

perf:
	@status=0; \
	for run in perf-dram perf-spm perf-spm-load perf-dram-sparse perf-spm-sparse; do \
		$(MAKE) --no-print-directory $$run || status=1; \
	done; \
	exit $$status

# The release figures of the full 512 x 512 x 512 GEMM, with their cases generated under the build folder
perf-release:
	@status=0; \
	for run in perf-dram perf-spm perf-dram-sparse; do \
		$(MAKE) --no-print-directory $$run PERF_SIZE="512 512 512" || status=1; \
	done; \
	exit $$status

perf-dram: $(PERF_DRAM_CASE)/meta.txt
	$(call perf_run,dram,$(PERF_DRAM_CASE),$(PERF_DRAM_TARGET))

# The same streams with the grid idle first, whose DMA rates the GEMM run must keep
perf-spm: $(PERF_SPM_CASE)/meta.txt $(PERF_SPM_IDLE_CASE)/meta.txt
	@rm -f $(PERF_DIR)/spm-idle.rates
	$(call perf_run,spm-idle,$(PERF_SPM_IDLE_CASE),0,+perf_grid_idle=1)
	$(call perf_idle_rates,spm-idle)
	$(call perf_run,spm,$(PERF_SPM_CASE),$(PERF_SPM_TARGET),$$(cat $(PERF_DIR)/spm-idle.rates) \
		+perf_dma_target=$(PERF_DMA_TARGET),$(PERF_DMA_SHARE_FORM))

perf-spm-load: $(PERF_SPM_LOAD_CASE)/meta.txt
	$(call perf_run,spm-load,$(PERF_SPM_LOAD_CASE),$(PERF_SPM_TARGET))

# B 2:4 sparse, judged against the sparse peak of 4,096 MACs a cycle
perf-dram-sparse: $(PERF_DRAM_SPARSE_CASE)/meta.txt
	$(call perf_run,dram-sparse,$(PERF_DRAM_SPARSE_CASE),$(PERF_DRAM_SPARSE_TARGET),+perf_grid_macs=$(PERF_SPARSE_GRID_MACS))

perf-spm-sparse: $(PERF_SPM_SPARSE_CASE)/meta.txt $(PERF_SPM_IDLE_SPARSE_CASE)/meta.txt
	@rm -f $(PERF_DIR)/spm-idle-sparse.rates
	$(call perf_run,spm-idle-sparse,$(PERF_SPM_IDLE_SPARSE_CASE),0,+perf_grid_idle=1)
	$(call perf_idle_rates,spm-idle-sparse)
	$(call perf_run,spm-sparse,$(PERF_SPM_SPARSE_CASE),$(PERF_SPM_TARGET),$$(cat $(PERF_DIR)/spm-idle-sparse.rates) \
		+perf_dma_target=$(PERF_DMA_TARGET) +perf_grid_macs=$(PERF_SPARSE_GRID_MACS),$(PERF_DMA_SHARE_FORM))

$(PERF_DIR)/cases/util_mxfp8_%/meta.txt: dv/model/gen_cases.py
	@mkdir -p $(PERF_DIR)/cases
	@echo "perf: generating util_mxfp8_$* from the reference model"
	$(PYTHON) dv/model/gen_cases.py --out $(PERF_DIR)/cases --only util_mxfp8_$* --perf-size $(PERF_SIZE)

$(PERF_DIR)/cases/spm_mxfp8_%/meta.txt: dv/perf/gen_perf_cases.py dv/model/gen_cases.py
	@mkdir -p $(PERF_DIR)/cases
	@echo "perf: generating spm_mxfp8_$* from the reference model"
	$(PYTHON) dv/perf/gen_perf_cases.py --out $(PERF_DIR)/cases --size $(PERF_SIZE)

$(PERF_DIR)/cases/spm_idle_mxfp8_%/meta.txt: dv/perf/gen_perf_cases.py dv/model/gen_cases.py
	@mkdir -p $(PERF_DIR)/cases
	@echo "perf: generating spm_idle_mxfp8_$* from the reference model"
	$(PYTHON) dv/perf/gen_perf_cases.py --out $(PERF_DIR)/cases --size $(PERF_SIZE) --grid-idle

$(PERF_DIR)/cases/spm_load_mxfp8_%/meta.txt: dv/perf/gen_perf_cases.py dv/model/gen_cases.py
	@mkdir -p $(PERF_DIR)/cases
	@echo "perf: generating spm_load_mxfp8_$* from the reference model"
	$(PYTHON) dv/perf/gen_perf_cases.py --out $(PERF_DIR)/cases --size $(PERF_SIZE) --loads-only

$(PERF_DIR)/cases/util_sparse_mxfp8_%/meta.txt: dv/perf/gen_perf_cases.py dv/model/czn_model/cases_sparse_perf.py
	@mkdir -p $(PERF_DIR)/cases
	@echo "perf: generating util_sparse_mxfp8_$* from the reference model"
	$(PYTHON) dv/perf/gen_perf_cases.py --out $(PERF_DIR)/cases --size $(PERF_SIZE) --dram

$(PERF_DIR)/cases/spm_sparse_mxfp8_%/meta.txt: dv/perf/gen_perf_cases.py dv/model/czn_model/cases_sparse_perf.py
	@mkdir -p $(PERF_DIR)/cases
	@echo "perf: generating spm_sparse_mxfp8_$* from the reference model"
	$(PYTHON) dv/perf/gen_perf_cases.py --out $(PERF_DIR)/cases --size $(PERF_SIZE) --sparse

$(PERF_DIR)/cases/spm_idle_sparse_mxfp8_%/meta.txt: dv/perf/gen_perf_cases.py dv/model/czn_model/cases_sparse_perf.py
	@mkdir -p $(PERF_DIR)/cases
	@echo "perf: generating spm_idle_sparse_mxfp8_$* from the reference model"
	$(PYTHON) dv/perf/gen_perf_cases.py --out $(PERF_DIR)/cases --size $(PERF_SIZE) --sparse --grid-idle

# Forms of the PERF lines that tb_perf prints
perf_real = [0-9]+\.[0-9]+
PERF_LINE_FORMS = \
	-e '^PERF span cycle [0-9]+ \(counter clear\) to cycle [0-9]+ \(PERF_CYCLES_LO read\)$$' \
	-e '^PERF cycles=[0-9]+ busy=[0-9]+ macs=[0-9]+ utilization=$(perf_real)% target=$(perf_real)%$$' \
	-e '^PERF job data beats in the span: [0-9]+ read \($(perf_real) a cycle\), [0-9]+ written \($(perf_real) a cycle\)$$' \
	-e '^PERF DMA with the grid (idle|busy): read $(perf_real) write $(perf_real) beats a cycle$$' \
	-e '^PERF DMA grid-idle rates: read $(perf_real) write $(perf_real) beats a cycle$$' \
	-e '^PERF DMA share of its grid-idle rate: read $(perf_real)% write $(perf_real)% target $(perf_real)%$$' \
	-e '^PERF (PASS|FAIL) '
PERF_DMA_SHARE_FORM = '^PERF DMA share of its grid-idle rate: read $(perf_real)% write $(perf_real)% target $(perf_real)%$$'

# One run: name, case folder, target in percent, other plusargs, and a form of PERF line that must
# be there. It fails on a failed case (the bench's own checks against the model), a missing
# counter line, a PERF line of no known form, a missing line of the given form or a figure below
# its target.
define perf_run
	@mkdir -p $(PERF_DIR)
	@echo "perf-$(1): $(2), target $(3)%"
	@start=$$(date +%s); \
	$(call SIM_RUN,dv/perf/perf.f,tb_perf,$(PERF_SEED),) +case=$(2) \
		+perf_target=$(3) +perf_macs=$(perf_macs) $(4) > $(PERF_DIR)/$(1).log 2>&1 < /dev/null; \
	status=$$?; \
	echo "perf-$(1): simulation took $$(( $$(date +%s) - start )) s, log $(PERF_DIR)/$(1).log"; \
	grep -E '^(PERF|PASS|FAIL)' $(PERF_DIR)/$(1).log; \
	if [ $$status -ne 0 ]; then echo "perf-$(1): FAIL (simulator exit $$status)"; exit 1; fi; \
	grep -Eq '^PASS top_large seed=$(PERF_SEED) checks=[1-9]' $(PERF_DIR)/$(1).log \
		|| { echo "perf-$(1): FAIL (case did not pass)"; exit 1; }; \
	if grep -E '^PERF' $(PERF_DIR)/$(1).log | grep -Evq $(PERF_LINE_FORMS); then \
		echo "perf-$(1): FAIL (PERF line of no known form)"; exit 1; \
	fi; \
	$(if $(5),grep -Eq $(5) $(PERF_DIR)/$(1).log || { echo "perf-$(1): FAIL (figure missing)"; exit 1; };) \
	grep -q '^PERF PASS' $(PERF_DIR)/$(1).log || { echo "perf-$(1): FAIL"; exit 1; }
endef

# The grid-idle DMA rates of a run, as plusargs of the next. Exactly one line must give them.
define perf_idle_rates
	@rates=$$(sed -n 's/^PERF DMA with the grid idle: read \([0-9]*\.[0-9]*\) write \([0-9]*\.[0-9]*\) beats a cycle$$/+perf_idle_read=\1 +perf_idle_write=\2/p' \
		$(PERF_DIR)/$(1).log); \
	if [ -z "$$rates" ] || [ $$(echo "$$rates" | wc -l) -ne 1 ]; then \
		echo "perf-$(1): FAIL (grid-idle DMA rates not found in $(PERF_DIR)/$(1).log)"; exit 1; \
	fi; \
	echo "$$rates" > $(PERF_DIR)/$(1).rates
endef
