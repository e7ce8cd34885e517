# HDR line, branch and cover-point coverage

HDR_COV_DIR := $(HDR_BUILD)/coverage
HDR_COV_HARNESS := $(HDR_COV_DIR)/obj/Vdpl_hdr_tb
HDR_COV_JOBS ?= 3
HDR_COV_SEED ?= 1
HDR_COV_TIMEOUT ?= 600

.PHONY: hdr-coverage hdr-harness-coverage

hdr-harness-coverage: $(HDR_COV_HARNESS)

# Take the split and -O1 settings of the mono coverage build, for the same build time reason
$(HDR_COV_HARNESS): $(HDR_INPUTS) dv/hdr/coverage.mk
	@test -n "$(COV_VERILATE_FLAGS)" || { echo "hdr-coverage: no coverage build settings (COV_VERILATE_FLAGS)" >&2; exit 1; }
	@test -n "$(HDR_MODEL_FILES)" || { echo "hdr-coverage: no reference model source in dv/hdr/model" >&2; exit 1; }
	@echo "hdr-coverage: building $@ with Verilator line and user coverage"
	@mkdir -p $(HDR_COV_DIR)/obj
	$(VERILATOR) $(HDR_VERILATE_FLAGS) --coverage-line --coverage-user $(COV_VERILATE_FLAGS) $(HDR_VERILATE_SOURCES) \
	  -Mdir $(HDR_COV_DIR)/obj -o Vdpl_hdr_tb

# Run the suite even when cases fail, because the report reads the suite's summary and fails on it
hdr-coverage: $(HDR_COV_HARNESS)
	@rm -rf $(HDR_COV_DIR)/data $(HDR_COV_DIR)/annotated $(HDR_COV_DIR)/merged.dat
	@echo "hdr-coverage: running dv/hdr/tests/suite.txt with seed $(HDR_COV_SEED) on $(HDR_COV_JOBS) jobs"
	-python3 dv/hdr/tests/run_suite.py --seed $(HDR_COV_SEED) --jobs $(HDR_COV_JOBS) --timeout $(HDR_COV_TIMEOUT) \
	  --binary $(HDR_COV_HARNESS) --logs $(HDR_COV_DIR)/logs --coverage-dir $(HDR_COV_DIR)/data \
	  dv/hdr/tests/suite.txt > $(HDR_COV_DIR)/suite.log 2>&1; cat $(HDR_COV_DIR)/suite.log
	@echo "hdr-coverage: merging $(HDR_COV_DIR)/data"
	$(VERILATOR_COVERAGE) --write $(HDR_COV_DIR)/merged.dat $(HDR_COV_DIR)/data/*.dat
	$(VERILATOR_COVERAGE) --annotate $(HDR_COV_DIR)/annotated --annotate-all $(HDR_COV_DIR)/merged.dat
# Check the unit checkers' own points even when the report fails, and fail on either
	status=0; \
	python3 dv/coverage/report.py --data $(HDR_COV_DIR)/merged.dat --suite-log $(HDR_COV_DIR)/suite.log \
	  --plan doc/hdr_test_plan.rst --exclusions dv/hdr/coverage/exclusions.txt --rtl rtl --top-list rtl/dpl_hdr.f \
	  --listed-only --cover-module dpl_hdr_cover --uncovered $(HDR_COV_DIR)/uncovered.txt \
	  --case-data $(HDR_COV_DIR)/data --case-logs $(HDR_COV_DIR)/logs \
	  --tally 'c_frame_done=^dpl_hdr_tb: (\d+) frames done' || status=1; \
	python3 dv/hdr/coverage/unit_points.py --data $(HDR_COV_DIR)/merged.dat \
	  --checkers dv/hdr/checkers dv/checkers/dpl_geom_check_checker.sv \
	  --unreached dv/hdr/coverage/unreached.txt || status=1; \
	exit $$status
