# Polarization unit testbench, bit for bit against the fixed-point study

POL_BUILD ?= $(BUILD)/pol_unit
POL_SEED ?= $(SEED)
POL_VECTORS ?= 200000
POL_RTL := $(shell cat rtl/dpl_pol.f 2>/dev/null)

.PHONY: pol-unit

$(POL_BUILD)/Vdpl_pol: rtl/dpl_pol.f $(POL_RTL) dv/checkers/dpl_pol_checker.sv dv/unit/dpl_pol_tb.cpp
	@test -n "$(SIM_VERILATE)" || { echo "pol-unit: no simulator build command"; exit 1; }
	@echo "pol-unit: building the polarization unit testbench"
	$(SIM_VERILATE) --cc --exe --build -j 2 --top-module dpl_pol --assert -O2 \
	  --x-initial unique --x-assign unique -Wno-fatal -Irtl \
	  -f rtl/dpl_pol.f dv/checkers/dpl_pol_checker.sv dv/unit/dpl_pol_tb.cpp \
	  -Mdir $(POL_BUILD) -o Vdpl_pol

pol-unit: $(POL_BUILD)/Vdpl_pol
	@echo "pol-unit: writing $(POL_VECTORS) vectors from the study's model"
	python3 scripts/pol_study.py --vectors $(POL_BUILD)/vectors.txt --count $(POL_VECTORS) --seed $(POL_SEED)
	$(POL_BUILD)/Vdpl_pol $(POL_BUILD)/vectors.txt $(POL_SEED) +verilator+rand+reset+2 +verilator+seed+$(POL_SEED)

.PHONY: pol-study

# Sweep the fixed-point model of the polarization lane against double precision
pol-study:
	@echo "pol-study: worst DoLP and AoLP errors of the fixed-point datapath"
	python3 scripts/pol_study.py --seed $(SEED)
