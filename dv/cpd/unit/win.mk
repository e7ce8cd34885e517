# Color-polarization window unit testbench

CPD_WIN_BUILD ?= $(BUILD)/cpd/unit-win
CPD_WIN_SEEDS ?= 1 2 3 4 5 6
CPD_WIN_RTL := $(shell cat rtl/dpl_common.f 2>/dev/null) \
  $(filter rtl/dpl_cpd_win%,$(shell cat rtl/dpl_cpd.f 2>/dev/null))
CPD_WIN_CHECKER := dv/cpd/checkers/dpl_cpd_win_checker.sv
CPD_WIN_SOURCES := dv/cpd/unit/dpl_cpd_win_tb.cpp
CPD_WIN_VERILATE ?= $(SIM_VERILATE)
CPD_WIN_FLAGS := --cc --exe --build -j 2 --top-module dpl_cpd_win --assert -O2 \
  --x-initial unique --x-assign unique -Wno-fatal -Irtl \
  -CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/tb"

.PHONY: cpd-win-unit cpd-win-unit-build

cpd-win-unit-build: $(CPD_WIN_BUILD)/Vdpl_cpd_win_tb

$(CPD_WIN_BUILD)/Vdpl_cpd_win_tb: rtl/dpl_cpd.f $(CPD_WIN_RTL) $(CPD_WIN_CHECKER) $(CPD_WIN_SOURCES) \
    dv/tb/tb_random.h rtl/dpl_cpd_defs.vh
	@test -n "$(filter %/dpl_cpd_win.v,$(CPD_WIN_RTL))" || { echo "cpd-win-unit: rtl/dpl_cpd.f lists no window"; exit 1; }
	@test -n "$(CPD_WIN_VERILATE)" || { echo "cpd-win-unit: no simulator build command"; exit 1; }
	@echo "cpd-win-unit: building the window unit testbench"
	$(CPD_WIN_VERILATE) $(CPD_WIN_FLAGS) $(CPD_WIN_RTL) $(CPD_WIN_CHECKER) $(CPD_WIN_SOURCES) \
	  -Mdir $(CPD_WIN_BUILD) -o Vdpl_cpd_win_tb

# Start from random register contents, so nothing relies on initial values
cpd-win-unit: $(CPD_WIN_BUILD)/Vdpl_cpd_win_tb
	@echo "cpd-win-unit: running seeds $(CPD_WIN_SEEDS)"
	$(CPD_WIN_BUILD)/Vdpl_cpd_win_tb $(addprefix --seed ,$(CPD_WIN_SEEDS))
