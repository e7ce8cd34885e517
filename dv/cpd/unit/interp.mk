# Interpolation and Stokes unit testbench

CPD_INTERP_BUILD ?= $(BUILD)/cpd/unit-interp
CPD_INTERP_SEEDS ?= 1 2 3 4
CPD_INTERP_RTL := $(shell grep -E 'dpl_cpd_(interp|stokes)' rtl/dpl_cpd.f 2>/dev/null)
CPD_INTERP_CHECKERS := dv/cpd/checkers/dpl_cpd_interp_checker.sv dv/cpd/checkers/dpl_cpd_stokes_checker.sv
CPD_INTERP_SOURCES := dv/cpd/unit/dpl_cpd_datapath_tb.sv dv/cpd/unit/dpl_cpd_interp_tb.cpp
CPD_INTERP_FLAGS := --cc --exe --build -j 2 --top-module dpl_cpd_datapath_tb --assert -O2 \
  --x-initial unique --x-assign unique -Wno-fatal -Irtl \
  -CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/tb"

.PHONY: cpd-interp-unit

$(CPD_INTERP_BUILD)/Vdpl_cpd_datapath_tb: rtl/dpl_cpd.f rtl/dpl_cpd_defs.vh $(CPD_INTERP_RTL) \
    $(CPD_INTERP_CHECKERS) $(CPD_INTERP_SOURCES) dv/tb/tb_random.h
	@test -n "$(CPD_INTERP_RTL)" || { echo "cpd-interp-unit: no interpolation or Stokes files in rtl/dpl_cpd.f"; exit 1; }
	@test -n "$(SIM_VERILATE)" || { echo "cpd-interp-unit: no simulator build command"; exit 1; }
	@echo "cpd-interp-unit: building the interpolation and Stokes testbench"
	$(SIM_VERILATE) $(CPD_INTERP_FLAGS) $(CPD_INTERP_RTL) $(CPD_INTERP_CHECKERS) $(CPD_INTERP_SOURCES) \
	  -Mdir $(CPD_INTERP_BUILD) -o Vdpl_cpd_datapath_tb

# Start from random register contents, so nothing relies on initial values
cpd-interp-unit: $(CPD_INTERP_BUILD)/Vdpl_cpd_datapath_tb
	@echo "cpd-interp-unit: running seeds $(CPD_INTERP_SEEDS)"
	$(CPD_INTERP_BUILD)/Vdpl_cpd_datapath_tb $(addprefix --seed ,$(CPD_INTERP_SEEDS)) \
	  +verilator+rand+reset+2 +verilator+seed+$(firstword $(CPD_INTERP_SEEDS))
