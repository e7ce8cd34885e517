# HDR harness, suite and random configurations

HDR_BUILD ?= $(or $(BUILD),build)/hdr
HDR_OBJ := $(HDR_BUILD)/obj
HDR_HARNESS := $(HDR_OBJ)/Vdpl_hdr_tb
HDR_TB_SOURCES := $(wildcard dv/hdr/tb/*.cpp) dv/cpd/tb/cpd_source.cpp
HDR_MODEL_FILES := $(shell grep -L 'int main' dv/hdr/model/*.cpp 2>/dev/null)
HDR_HEADERS := $(wildcard dv/hdr/tb/*.h dv/hdr/model/*.h) dv/cpd/tb/cpd_source.h dv/cpd/tb/cpd_options.h \
  dv/tb/tb_random.h sw/dpl_hdr_regs.h
HDR_CHECKER_LIST := $(wildcard dv/hdr/checkers.f)
HDR_INPUTS := $(HDR_TB_SOURCES) $(HDR_MODEL_FILES) $(HDR_HEADERS) dv/hdr/dpl_hdr_tb.sv rtl/dpl_hdr.f \
  $(shell cat rtl/dpl_hdr.f rtl/dpl_common.f rtl/dpl_shared.f 2>/dev/null | grep -v '^[-+]') $(wildcard rtl/*.vh) \
  $(HDR_CHECKER_LIST) $(if $(HDR_CHECKER_LIST),$(shell cat $(HDR_CHECKER_LIST)))
HDR_VERILATE_FLAGS := --cc --exe --build -j 2 --top-module dpl_hdr_tb --assert -O2 \
  --x-initial unique --x-assign unique -Wno-fatal -Irtl \
  -CFLAGS "-O2 -std=c++17 -I$(CURDIR)/sw -I$(CURDIR)/dv/hdr/model -I$(CURDIR)/dv/hdr/tb -I$(CURDIR)/dv/cpd/tb -I$(CURDIR)/dv/tb"
HDR_VERILATE_SOURCES = -f rtl/dpl_hdr.f dv/hdr/dpl_hdr_tb.sv $(if $(HDR_CHECKER_LIST),-f $(HDR_CHECKER_LIST)) \
  $(HDR_TB_SOURCES) $(HDR_MODEL_FILES)

HDR_SEED ?= $(or $(SEED),1)
HDR_JOBS ?= 2
HDR_SUITE_TIMEOUT ?= 600
HDR_RANDOM_SHORT_COUNT ?= 36
HDR_RANDOM_SHORT_SEED ?= 3
N ?= 200
RSEED ?= 1

.PHONY: hdr-harness hdr-suite hdr-random-short hdr-random

hdr-harness: $(HDR_HARNESS)

# The cover module reports each start of frame handled, which the harness needs
$(HDR_HARNESS): $(HDR_INPUTS)
	@test -n "$(SIM_VERILATE)" || { echo "hdr-harness: no simulator build command (SIM_VERILATE)" >&2; exit 1; }
	@test -n "$(HDR_MODEL_FILES)" || { echo "hdr-harness: no reference model source in dv/hdr/model" >&2; exit 1; }
	@grep -q dpl_hdr_cover.sv dv/hdr/checkers.f || { echo "hdr-harness: dv/hdr/checkers.f lacks the cover module" >&2; exit 1; }
	@echo "hdr-harness: building $@ with the simulator"
	$(SIM_VERILATE) $(HDR_VERILATE_FLAGS) $(HDR_VERILATE_SOURCES) -Mdir $(HDR_OBJ) -o Vdpl_hdr_tb

hdr-suite: hdr-harness
	@echo "hdr-suite: running dv/hdr/tests/suite.txt with seed $(HDR_SEED) on $(HDR_JOBS) jobs"
	python3 dv/hdr/tests/run_suite.py --seed $(HDR_SEED) --jobs $(HDR_JOBS) --timeout $(HDR_SUITE_TIMEOUT) \
	  --binary $(HDR_HARNESS) --logs $(HDR_BUILD)/suite dv/hdr/tests/suite.txt

# A fixed draw of short configurations for make test
hdr-random-short: hdr-harness
	python3 dv/hdr/tests/random_configs.py --count $(HDR_RANDOM_SHORT_COUNT) --seed $(HDR_RANDOM_SHORT_SEED) \
	  --mode short --jobs $(HDR_JOBS) --binary $(HDR_HARNESS) --logs $(HDR_BUILD)/random-short

# Draw N configurations over the harness's whole option space
hdr-random: hdr-harness
	python3 dv/hdr/tests/random_configs.py --count $(N) --seed $(RSEED) --jobs $(HDR_JOBS) \
	  --binary $(HDR_HARNESS) --logs $(HDR_BUILD)/random
