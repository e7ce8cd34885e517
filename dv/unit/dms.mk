# Demosaic unit testbench

DMS_BUILD ?= $(BUILD)/dms_unit
DMS_SEED ?= $(SEED)
DMS_RTL := $(shell cat rtl/dpl_dms.f 2>/dev/null)
DMS_EXTRA_RTL := $(filter-out $(DMS_RTL),rtl/dpl_sram_sp.v rtl/dpl_sram_1r1w.v)
DMS_CHECKER := dv/checkers/dpl_dms_checker.sv
DMS_MODEL := $(shell grep -L 'int main' dv/model/*.cpp 2>/dev/null)
DMS_SOURCES := dv/unit/dpl_dms_tb.cpp $(DMS_MODEL)
DMS_VERILATE ?= $(SIM_VERILATE)
DMS_FLAGS := --cc --exe --build -j 2 --top-module dpl_dms --assert -O2 \
  --x-initial unique --x-assign unique -Wno-fatal -Irtl \
  -CFLAGS "-O2 -std=c++17 -I$(CURDIR)/sw -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/quality"

.PHONY: dms-unit dms-unit-build

dms-unit-build: $(DMS_BUILD)/Vdpl_dms_tb

$(DMS_BUILD)/Vdpl_dms_tb: rtl/dpl_dms.f $(DMS_RTL) $(DMS_EXTRA_RTL) $(DMS_CHECKER) $(DMS_SOURCES) \
    $(wildcard dv/model/*.h) dv/tb/tb_random.h dv/quality/dms_symmetry.h dv/quality/dms_frame.h sw/dpl_regs.h
	@test -s rtl/dpl_dms.f || { echo "dms-unit: rtl/dpl_dms.f is missing or empty"; exit 1; }
	@test -f $(DMS_CHECKER) || { echo "dms-unit: $(DMS_CHECKER) is missing"; exit 1; }
	@test -n "$(DMS_VERILATE)" || { echo "dms-unit: no simulator build command"; exit 1; }
	@echo "dms-unit: building the demosaic unit testbench"
	$(DMS_VERILATE) $(DMS_FLAGS) -f rtl/dpl_dms.f $(DMS_EXTRA_RTL) $(DMS_CHECKER) $(DMS_SOURCES) \
	  -Mdir $(DMS_BUILD) -o Vdpl_dms_tb

# Start from random register contents, so nothing relies on initial values
dms-unit: $(DMS_BUILD)/Vdpl_dms_tb
	@echo "dms-unit: running with seed $(DMS_SEED)"
	$(DMS_BUILD)/Vdpl_dms_tb --seed $(DMS_SEED) +verilator+rand+reset+2 +verilator+seed+$(DMS_SEED)
