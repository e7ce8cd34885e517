# Color-polarization harness, suite and random configurations

CPD_BUILD ?= $(or $(BUILD),build)/cpd
CPD_OBJ := $(CPD_BUILD)/obj
CPD_HARNESS := $(CPD_OBJ)/Vdpl_cpd_tb
CPD_TB_SOURCES := $(wildcard dv/cpd/tb/*.cpp)
CPD_MODEL_SOURCES := $(shell grep -L 'int main' dv/cpd/model/*.cpp 2>/dev/null)
CPD_HEADERS := $(wildcard dv/cpd/tb/*.h dv/cpd/model/*.h) dv/tb/tb_random.h sw/dpl_cpd_regs.h
CPD_CHECKER_LIST := $(wildcard dv/cpd/checkers.f)
CPD_INPUTS := $(CPD_TB_SOURCES) $(CPD_MODEL_SOURCES) $(CPD_HEADERS) dv/cpd/dpl_cpd_tb.sv rtl/dpl_cpd.f \
  $(shell cat rtl/dpl_cpd.f rtl/dpl_common.f rtl/dpl_shared.f 2>/dev/null | grep -v '^[-+]') $(wildcard rtl/*.vh) \
  $(CPD_CHECKER_LIST) $(if $(CPD_CHECKER_LIST),$(shell cat $(CPD_CHECKER_LIST)))
CPD_VERILATE_FLAGS := --cc --exe --build -j 2 --top-module dpl_cpd_tb --assert -O2 \
  --x-initial unique --x-assign unique -Wno-fatal -Irtl \
  -CFLAGS "-O2 -std=c++17 -I$(CURDIR)/sw -I$(CURDIR)/dv/cpd/model -I$(CURDIR)/dv/cpd/tb -I$(CURDIR)/dv/tb"
CPD_VERILATE_SOURCES = -f rtl/dpl_cpd.f dv/cpd/dpl_cpd_tb.sv $(if $(CPD_CHECKER_LIST),-f $(CPD_CHECKER_LIST)) \
  $(CPD_TB_SOURCES) $(CPD_MODEL_SOURCES)

CPD_SEED ?= $(or $(SEED),1)
CPD_JOBS ?= 2
CPD_SUITE_TIMEOUT ?= 300
CPD_RANDOM_SHORT_COUNT ?= 48
CPD_RANDOM_SHORT_SEED ?= 5
N ?= 200
RSEED ?= 1

.PHONY: cpd-harness cpd-suite cpd-random-short cpd-random

cpd-harness: $(CPD_HARNESS)

$(CPD_HARNESS): $(CPD_INPUTS)
	@test -n "$(SIM_VERILATE)" || { echo "cpd-harness: no simulator build command (SIM_VERILATE)" >&2; exit 1; }
	@test -n "$(CPD_MODEL_SOURCES)" || { echo "cpd-harness: no reference model source in dv/cpd/model" >&2; exit 1; }
	@echo "cpd-harness: building $@ with the simulator"
	$(SIM_VERILATE) $(CPD_VERILATE_FLAGS) $(CPD_VERILATE_SOURCES) -Mdir $(CPD_OBJ) -o Vdpl_cpd_tb

cpd-suite: cpd-harness
	@echo "cpd-suite: running dv/cpd/tests/suite.txt with seed $(CPD_SEED) on $(CPD_JOBS) jobs"
	python3 dv/cpd/tests/run_suite.py --seed $(CPD_SEED) --jobs $(CPD_JOBS) --timeout $(CPD_SUITE_TIMEOUT) \
	  --binary $(CPD_HARNESS) --logs $(CPD_BUILD)/suite dv/cpd/tests/suite.txt

# A fixed draw of short configurations for make test
cpd-random-short: cpd-harness
	python3 dv/cpd/tests/random_configs.py --count $(CPD_RANDOM_SHORT_COUNT) --seed $(CPD_RANDOM_SHORT_SEED) \
	  --mode short --jobs $(CPD_JOBS) --binary $(CPD_HARNESS) --logs $(CPD_BUILD)/random-short

# Draw N configurations over the harness's whole option space
cpd-random: cpd-harness
	python3 dv/cpd/tests/random_configs.py --count $(N) --seed $(RSEED) --jobs $(CPD_JOBS) \
	  --binary $(CPD_HARNESS) --logs $(CPD_BUILD)/random
