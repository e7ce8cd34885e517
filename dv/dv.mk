# Testbench build and test suite

DV_TB_SOURCES := $(wildcard dv/tb/*.cpp)
DV_MODEL_SOURCES := $(shell grep -L 'int main' dv/model/*.cpp 2>/dev/null)
DV_HEADERS := $(wildcard dv/tb/*.h dv/model/*.h) sw/dpl_regs.h
DV_RTL_LIST := rtl/dpl_top.f
DV_CHECKER_LIST := dv/checkers.f
DV_INPUTS := $(DV_TB_SOURCES) $(DV_MODEL_SOURCES) $(DV_HEADERS) dv/dpl_tb.sv $(DV_CHECKER_LIST) \
  $(shell cat $(DV_CHECKER_LIST) 2>/dev/null) $(wildcard rtl/*.v rtl/*.vh rtl/*.f)
DV_VERILATE_FLAGS := --cc --exe --build -j 2 --top-module dpl_tb --assert -O2 \
  --x-initial unique --x-assign unique -Wno-fatal \
  -CFLAGS "-O2 -std=c++17 -I$(CURDIR)/sw -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb" \
  -Isw -Idv/model
DV_VERILATE_SOURCES = -f $(DV_RTL_LIST) dv/dpl_tb.sv -f $(DV_CHECKER_LIST) $(DV_TB_SOURCES) $(DV_MODEL_SOURCES)
VERILATOR ?= verilator
SEED ?= 1
JOBS ?= 2
SUITE_TIMEOUT ?= 300

.PHONY: harness harness-verilator suite

harness: obj_dir/Vdpl_tb

obj_dir/Vdpl_tb: $(DV_INPUTS)
	@if [ -z "$(SIM_VERILATE)" ]; then \
	  echo "harness: SIM_VERILATE is empty; tools/flow.mk must name the simulator's Verilator-compatible build command" >&2; \
	  exit 1; fi
	@if [ -z "$(DV_MODEL_SOURCES)" ]; then echo "harness: no reference model source in dv/model" >&2; exit 1; fi
	@echo "harness: building obj_dir/Vdpl_tb with the simulator"
	$(SIM_VERILATE) $(DV_VERILATE_FLAGS) $(DV_VERILATE_SOURCES) -o Vdpl_tb

# Build the same harness with Verilator, which also measures coverage
# Keep it out of obj_dir, because make finds the simulator's objects there through VPATH.
DV_VERILATOR_DIR := $(or $(BUILD),build)/verilator

harness-verilator: $(DV_VERILATOR_DIR)/Vdpl_tb

$(DV_VERILATOR_DIR)/Vdpl_tb: $(DV_INPUTS)
	@echo "harness: building $@ with Verilator"
	$(VERILATOR) $(DV_VERILATE_FLAGS) $(DV_VERILATE_SOURCES) -Mdir $(DV_VERILATOR_DIR) -o Vdpl_tb

suite: harness
	@echo "test: running dv/tests/suite.txt with seed $(SEED) on $(JOBS) jobs"
	python3 dv/tests/run_suite.py --seed $(SEED) --jobs $(JOBS) --timeout $(SUITE_TIMEOUT) \
	  --binary obj_dir/Vdpl_tb dv/tests/suite.txt
