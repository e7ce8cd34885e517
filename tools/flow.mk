# Team tool commands

# Simulator, Verilator-compatible build of C++ harnesses
SIM_VERILATE ?= poppy verilate
SIM_NAME := poppy

# Simulator, SystemVerilog testbench compiled and run at once: files, then --top T --seed N
SIM_RUN ?= poppy sim

# Synthesis elaboration check: no latch, loop, undriven or multiply driven net
ELAB_CMD = gatesyn lint --top dpl_top --rules chip --no-latches -f rtl/dpl_top.f
ELAB_CPD_CMD = gatesyn lint --top dpl_cpd_top --rules chip --no-latches -f rtl/dpl_cpd.f
ELAB_HDR_CMD = gatesyn lint --top dpl_hdr_top --rules chip --no-latches -f rtl/dpl_hdr.f

elab:
	@echo "elab: reading the whole mono block with the synthesis tool"
	$(ELAB_CMD)
	@echo "elab: reading the whole color-polarization demosaic with the synthesis tool"
	$(ELAB_CPD_CMD)
	@echo "elab: reading the whole HDR merge and temporal denoiser with the synthesis tool"
	$(ELAB_HDR_CMD)
	@echo "elab: passed"

# Synthesis of the full-size design
SYN_OUT ?= $(BUILD)/syn
synth:
	@echo "synth: synthesizing dpl_top for ASAP7 at the slow corner"
	mkdir -p $(SYN_OUT)
	gatesyn tools/synth.tcl $(CURDIR) $(CURDIR)/$(SYN_OUT) > $(SYN_OUT)/synth.log 2>&1 \
	  || { tail -30 $(SYN_OUT)/synth.log; exit 1; }
	@echo "synth: reports in $(SYN_OUT)"
	sh tools/synth_summary.sh $(SYN_OUT)

# Synthesis of the color-polarization demosaic
CPD_SYN_OUT ?= $(BUILD)/cpd/syn
cpd-synth:
	@echo "cpd-synth: synthesizing dpl_cpd_top for ASAP7 at the slow corner"
	mkdir -p $(CPD_SYN_OUT)
	gatesyn tools/synth.tcl $(CURDIR) $(CURDIR)/$(CPD_SYN_OUT) netlist dpl_cpd_top > $(CPD_SYN_OUT)/synth.log 2>&1 \
	  || { tail -30 $(CPD_SYN_OUT)/synth.log; exit 1; }
	@echo "cpd-synth: reports in $(CPD_SYN_OUT)"
	sh tools/synth_summary.sh $(CPD_SYN_OUT)

# Synthesis of the HDR merge and temporal denoiser
HDR_SYN_OUT ?= $(BUILD)/hdr/syn
hdr-synth:
	@echo "hdr-synth: synthesizing dpl_hdr_top for ASAP7 at the slow corner"
	mkdir -p $(HDR_SYN_OUT)
	gatesyn tools/synth.tcl $(CURDIR) $(CURDIR)/$(HDR_SYN_OUT) netlist dpl_hdr_top > $(HDR_SYN_OUT)/synth.log 2>&1 \
	  || { tail -30 $(HDR_SYN_OUT)/synth.log; exit 1; }
	@echo "hdr-synth: reports in $(HDR_SYN_OUT)"
	sh tools/synth_summary.sh $(HDR_SYN_OUT)

include tools/pnr.mk
