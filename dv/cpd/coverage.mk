# Color-polarization line, branch and cover-point coverage

CPD_COV_DIR := $(CPD_BUILD)/coverage
CPD_COV_HARNESS := $(CPD_COV_DIR)/obj/Vdpl_cpd_tb
CPD_COV_JOBS ?= 2
CPD_COV_SEED ?= 1
CPD_COV_TIMEOUT ?= 600

.PHONY: cpd-coverage cpd-harness-coverage

cpd-harness-coverage: $(CPD_COV_HARNESS)

# Take the split and -O1 settings of the mono coverage build, for the same build time reason
$(CPD_COV_HARNESS): $(CPD_INPUTS) dv/cpd/coverage.mk
	@test -n "$(COV_VERILATE_FLAGS)" || { echo "cpd-coverage: no coverage build settings (COV_VERILATE_FLAGS)" >&2; exit 1; }
	@test -n "$(CPD_MODEL_SOURCES)" || { echo "cpd-coverage: no reference model source in dv/cpd/model" >&2; exit 1; }
	@echo "cpd-coverage: building $@ with Verilator line and user coverage"
	@mkdir -p $(CPD_COV_DIR)/obj
	$(VERILATOR) $(CPD_VERILATE_FLAGS) --coverage-line --coverage-user $(COV_VERILATE_FLAGS) $(CPD_VERILATE_SOURCES) \
	  -Mdir $(CPD_COV_DIR)/obj -o Vdpl_cpd_tb

# Run the suite even when cases fail, because the report reads the suite's summary and fails on it
cpd-coverage: $(CPD_COV_HARNESS)
	@rm -rf $(CPD_COV_DIR)/data $(CPD_COV_DIR)/annotated $(CPD_COV_DIR)/merged.dat
	@echo "cpd-coverage: running dv/cpd/tests/suite.txt with seed $(CPD_COV_SEED) on $(CPD_COV_JOBS) jobs"
	-python3 dv/cpd/tests/run_suite.py --seed $(CPD_COV_SEED) --jobs $(CPD_COV_JOBS) --timeout $(CPD_COV_TIMEOUT) \
	  --binary $(CPD_COV_HARNESS) --logs $(CPD_COV_DIR)/logs --coverage-dir $(CPD_COV_DIR)/data \
	  dv/cpd/tests/suite.txt > $(CPD_COV_DIR)/suite.log 2>&1; cat $(CPD_COV_DIR)/suite.log
	@echo "cpd-coverage: merging $(CPD_COV_DIR)/data"
	$(VERILATOR_COVERAGE) --write $(CPD_COV_DIR)/merged.dat $(CPD_COV_DIR)/data/*.dat
	$(VERILATOR_COVERAGE) --annotate $(CPD_COV_DIR)/annotated --annotate-all $(CPD_COV_DIR)/merged.dat
	python3 dv/coverage/report.py --data $(CPD_COV_DIR)/merged.dat --suite-log $(CPD_COV_DIR)/suite.log \
	  --plan doc/cpd_test_plan.rst --exclusions dv/cpd/coverage/exclusions.txt --rtl rtl --top-list rtl/dpl_cpd.f \
	  --listed-only --cover-module dpl_cpd_cover --uncovered $(CPD_COV_DIR)/uncovered.txt \
	  --case-data $(CPD_COV_DIR)/data --case-logs $(CPD_COV_DIR)/logs --tally 'c_frame_done=^dpl_cpd_tb: (\d+) frames done'
