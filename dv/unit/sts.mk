# Statistics unit testbench

STS_BUILD ?= $(BUILD)/sts_unit
STS_SEED ?= $(SEED)
STS_RTL := $(shell cat rtl/dpl_sts.f 2>/dev/null)
STS_EXTRA_RTL := $(filter-out $(STS_RTL),rtl/dpl_sram_sp.v rtl/dpl_sram_1r1w.v rtl/dpl_fifo.v)
STS_CHECKER := $(wildcard dv/checkers/dpl_sts_checker.sv)
STS_MODEL := $(shell grep -L 'int main' dv/model/*.cpp 2>/dev/null)
STS_SOURCES := dv/unit/dpl_sts_tb.cpp $(STS_MODEL)
STS_VERILATE ?= $(SIM_VERILATE)
STS_FLAGS := --cc --exe --build -j 2 --top-module dpl_sts --assert -O2 \
  --x-initial unique --x-assign unique -Wno-fatal -Irtl \
  -CFLAGS "-O2 -std=c++17 -I$(CURDIR)/sw -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb"

.PHONY: sts-unit sts-unit-build

sts-unit-build: $(STS_BUILD)/Vdpl_sts_tb

$(STS_BUILD)/Vdpl_sts_tb: rtl/dpl_sts.f $(STS_RTL) $(STS_EXTRA_RTL) $(STS_CHECKER) $(STS_SOURCES) \
    $(wildcard dv/model/*.h) dv/tb/tb_random.h sw/dpl_regs.h
	@test -s rtl/dpl_sts.f || { echo "sts-unit: rtl/dpl_sts.f is missing or empty"; exit 1; }
	@test -n "$(STS_VERILATE)" || { echo "sts-unit: no simulator build command"; exit 1; }
	@echo "sts-unit: building the statistics unit testbench"
	$(STS_VERILATE) $(STS_FLAGS) -f rtl/dpl_sts.f $(STS_EXTRA_RTL) $(STS_CHECKER) $(STS_SOURCES) \
	  -Mdir $(STS_BUILD) -o Vdpl_sts_tb

# Start from random register contents, so nothing relies on initial values
sts-unit: $(STS_BUILD)/Vdpl_sts_tb
	@echo "sts-unit: running with seed $(STS_SEED)"
	$(STS_BUILD)/Vdpl_sts_tb --seed $(STS_SEED) +verilator+rand+reset+2 +verilator+seed+$(STS_SEED)
