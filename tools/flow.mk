# Team tool commands

# Simulator, Verilator-compatible build of C++ harnesses
SIM_VERILATE ?= poppy verilate
SIM_NAME := poppy

# Simulator, SystemVerilog testbench compiled and run at once: files, then --top T --seed N
SIM_RUN ?= poppy sim

# Synthesis elaboration check: no latch, loop, undriven or multiply driven net
ELAB_CMD = gatesyn lint --top dpl_top --rules chip --no-latches -f rtl/dpl_top.f

elab:
	@echo "elab: reading the whole design with the synthesis tool"
	$(ELAB_CMD)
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

include tools/pnr.mk
