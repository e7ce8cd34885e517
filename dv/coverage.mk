# Line, branch and cover-point coverage

COV_DIR := $(or $(BUILD),build)/coverage
COV_JOBS ?= 3
COV_SEED ?= 1
COV_TIMEOUT ?= 600
VERILATOR_COVERAGE ?= verilator_coverage

# Split the model into files that build in parallel, and compile them at -O1
# The instrumented model at -O2 spends over a quarter hour in one file, while the suite runs in under a minute.
COV_VERILATE_FLAGS := --output-split 20000 --output-split-cfuncs 2000 -CFLAGS -O1

.PHONY: coverage harness-coverage

harness-coverage: $(COV_DIR)/obj/Vdpl_tb

$(COV_DIR)/obj/Vdpl_tb: $(DV_INPUTS) dv/coverage.mk
	@echo "coverage: building $@ with Verilator line and user coverage"
	@mkdir -p $(COV_DIR)/obj
	$(VERILATOR) $(DV_VERILATE_FLAGS) --coverage-line --coverage-user $(COV_VERILATE_FLAGS) $(DV_VERILATE_SOURCES) \
	  -Mdir $(COV_DIR)/obj -o Vdpl_tb

# Run the suite even when cases fail, because the report reads the suite's summary and fails on it
coverage: $(COV_DIR)/obj/Vdpl_tb
	@rm -rf $(COV_DIR)/data $(COV_DIR)/annotated $(COV_DIR)/merged.dat
	@echo "coverage: running dv/tests/suite.txt with seed $(COV_SEED) on $(COV_JOBS) jobs"
	-python3 dv/tests/run_suite.py --seed $(COV_SEED) --jobs $(COV_JOBS) --timeout $(COV_TIMEOUT) \
	  --binary $(COV_DIR)/obj/Vdpl_tb --logs $(COV_DIR)/logs --coverage-dir $(COV_DIR)/data \
	  dv/tests/suite.txt > $(COV_DIR)/suite.log 2>&1; cat $(COV_DIR)/suite.log
	@echo "coverage: merging $(COV_DIR)/data"
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(COV_DIR)/data/*.dat
	$(VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotated --annotate-all $(COV_DIR)/merged.dat
	python3 dv/coverage/report.py --data $(COV_DIR)/merged.dat --suite-log $(COV_DIR)/suite.log \
	  --plan doc/test_plan.rst --exclusions dv/coverage/exclusions.txt --rtl rtl --top-list rtl/dpl_top.f \
	  --skip-list rtl/dpl_cpd.f --skip-list rtl/dpl_hdr.f
