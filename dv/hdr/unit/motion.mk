# HDR motion unit testbench

HDR_MOTION_BUILD ?= $(BUILD)/hdr/unit/motion
HDR_MOTION_SEEDS ?= 1 2 3 4
HDR_MOTION_RTL := $(shell cat rtl/dpl_common.f rtl/dpl_hdr_motion.f 2>/dev/null)
HDR_MOTION_CHECKER := dv/hdr/checkers/dpl_hdr_motion_checker.sv
HDR_MOTION_SOURCES := dv/hdr/unit/motion_tb.cpp
HDR_MOTION_VERILATE ?= $(SIM_VERILATE)
HDR_MOTION_FLAGS := --cc --exe --build -j 2 --top-module dpl_hdr_motion --assert -O2 \
  --x-initial unique --x-assign unique -Wno-fatal -Irtl \
  -CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/tb"

.PHONY: hdr-motion-unit hdr-motion-unit-build

hdr-motion-unit-build: $(HDR_MOTION_BUILD)/Vdpl_hdr_motion_tb

$(HDR_MOTION_BUILD)/Vdpl_hdr_motion_tb: rtl/dpl_hdr_motion.f $(HDR_MOTION_RTL) $(HDR_MOTION_CHECKER) \
    $(HDR_MOTION_SOURCES) dv/tb/tb_random.h rtl/dpl_hdr_defs.vh
	@test -n "$(filter %/dpl_hdr_motion.v,$(HDR_MOTION_RTL))" || { echo "hdr-motion-unit: rtl/dpl_hdr_motion.f lists no motion unit"; exit 1; }
	@test -n "$(HDR_MOTION_VERILATE)" || { echo "hdr-motion-unit: no simulator build command"; exit 1; }
	@echo "hdr-motion-unit: building the motion unit testbench"
	$(HDR_MOTION_VERILATE) $(HDR_MOTION_FLAGS) $(HDR_MOTION_RTL) $(HDR_MOTION_CHECKER) $(HDR_MOTION_SOURCES) \
	  -Mdir $(HDR_MOTION_BUILD) -o Vdpl_hdr_motion_tb

# Start from random register and buffer contents, so nothing relies on initial values
hdr-motion-unit: $(HDR_MOTION_BUILD)/Vdpl_hdr_motion_tb
	@echo "hdr-motion-unit: running seeds $(HDR_MOTION_SEEDS)"
	$(HDR_MOTION_BUILD)/Vdpl_hdr_motion_tb $(addprefix --seed ,$(HDR_MOTION_SEEDS))
