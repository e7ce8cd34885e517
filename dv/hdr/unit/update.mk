# HDR update unit testbench

HDR_UPDATE_BUILD ?= $(BUILD)/hdr/unit/update
HDR_UPDATE_SEEDS ?= 1 2 3 4
HDR_UPDATE_RTL := $(shell cat rtl/dpl_hdr_update.f 2>/dev/null)
HDR_UPDATE_CHECKER := dv/hdr/checkers/dpl_hdr_update_checker.sv
HDR_UPDATE_SOURCES := dv/hdr/unit/update_tb.cpp
HDR_UPDATE_FLAGS := --cc --exe --build -j 2 --top-module dpl_hdr_update --assert -O2 \
  --x-initial unique --x-assign unique -Wno-fatal -Irtl \
  -CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/hdr/unit"

.PHONY: hdr-update-unit

$(HDR_UPDATE_BUILD)/Vdpl_hdr_update_tb: rtl/dpl_hdr_update.f rtl/dpl_hdr_defs.vh $(HDR_UPDATE_RTL) \
    $(HDR_UPDATE_CHECKER) $(HDR_UPDATE_SOURCES) dv/hdr/unit/update_ref.h dv/tb/tb_random.h
	@test -n "$(filter %/dpl_hdr_update.v,$(HDR_UPDATE_RTL))" || { echo "hdr-update-unit: rtl/dpl_hdr_update.f lists no update unit"; exit 1; }
	@test -n "$(SIM_VERILATE)" || { echo "hdr-update-unit: no simulator build command"; exit 1; }
	@echo "hdr-update-unit: building the update unit testbench"
	$(SIM_VERILATE) $(HDR_UPDATE_FLAGS) $(HDR_UPDATE_RTL) $(HDR_UPDATE_CHECKER) $(HDR_UPDATE_SOURCES) \
	  -Mdir $(HDR_UPDATE_BUILD) -o Vdpl_hdr_update_tb

# Start from random register contents, so nothing relies on initial values
hdr-update-unit: $(HDR_UPDATE_BUILD)/Vdpl_hdr_update_tb
	@echo "hdr-update-unit: running seeds $(HDR_UPDATE_SEEDS)"
	$(HDR_UPDATE_BUILD)/Vdpl_hdr_update_tb $(addprefix --seed ,$(HDR_UPDATE_SEEDS)) \
	  +verilator+rand+reset+2 +verilator+seed+$(firstword $(HDR_UPDATE_SEEDS))
