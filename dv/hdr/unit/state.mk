# HDR state reader and writer unit testbench

HDR_STATE_BUILD ?= $(BUILD)/hdr/unit/state
HDR_STATE_SEEDS ?= 1 2 3 4
HDR_STATE_RTL := $(shell cat rtl/dpl_common.f rtl/dpl_hdr_rd.f rtl/dpl_hdr_wr.f 2>/dev/null)
HDR_STATE_CHECKERS := dv/hdr/checkers/dpl_hdr_axi_checker.sv dv/hdr/checkers/dpl_hdr_rd_checker.sv \
  dv/hdr/checkers/dpl_hdr_wr_checker.sv
HDR_STATE_SOURCES := dv/hdr/unit/dpl_hdr_state_tb.sv dv/hdr/unit/dpl_hdr_state_tb.cpp
HDR_STATE_VERILATE ?= $(SIM_VERILATE)
HDR_STATE_FLAGS := --cc --exe --build -j 2 --top-module dpl_hdr_state_tb --assert -O2 \
  --x-initial unique --x-assign unique -Wno-fatal -Irtl \
  -CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/tb"

.PHONY: hdr-state-unit hdr-state-unit-build

hdr-state-unit-build: $(HDR_STATE_BUILD)/Vdpl_hdr_state_tb

$(HDR_STATE_BUILD)/Vdpl_hdr_state_tb: rtl/dpl_hdr_rd.f rtl/dpl_hdr_wr.f $(HDR_STATE_RTL) $(HDR_STATE_CHECKERS) \
    $(HDR_STATE_SOURCES) dv/tb/tb_random.h rtl/dpl_hdr_defs.vh
	@test -n "$(filter %/dpl_hdr_rd.v,$(HDR_STATE_RTL))" || { echo "hdr-state-unit: rtl/dpl_hdr_rd.f lists no reader"; exit 1; }
	@test -n "$(filter %/dpl_hdr_wr.v,$(HDR_STATE_RTL))" || { echo "hdr-state-unit: rtl/dpl_hdr_wr.f lists no writer"; exit 1; }
	@test -n "$(HDR_STATE_VERILATE)" || { echo "hdr-state-unit: no simulator build command"; exit 1; }
	@echo "hdr-state-unit: building the state reader and writer testbench"
	mkdir -p $(HDR_STATE_BUILD)
	$(HDR_STATE_VERILATE) $(HDR_STATE_FLAGS) $(HDR_STATE_RTL) $(HDR_STATE_CHECKERS) $(HDR_STATE_SOURCES) \
	  -Mdir $(HDR_STATE_BUILD) -o Vdpl_hdr_state_tb

# Start from random register contents, so nothing relies on initial values
hdr-state-unit: $(HDR_STATE_BUILD)/Vdpl_hdr_state_tb
	@echo "hdr-state-unit: running seeds $(HDR_STATE_SEEDS)"
	$(HDR_STATE_BUILD)/Vdpl_hdr_state_tb $(addprefix --seed ,$(HDR_STATE_SEEDS)) +verilator+rand+reset+2
