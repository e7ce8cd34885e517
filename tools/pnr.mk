# Layout: gatesyn's netlist placed and routed by laypnr under the OpenROAD flow scripts

PNR_DESIGN ?= dpl_top
PNR_SYNTH ?= synth
PNR_NETLIST ?= $(SYN_OUT)/dpl_top.v
PNR_SDC ?= syn/dpl_top.sdc
PNR_OUT ?= $(BUILD)/pnr/$(PNR_DESIGN)
PNR_WORK = $(CURDIR)/$(PNR_OUT)
PNR_RESULTS = $(PNR_WORK)/results/asap7/$(PNR_DESIGN)/base
PNR_ROUTER ?= $(shell command -v laypnr)

# The netlist and constraints are copied in place of the flow's own
# synthesis, and -o keeps make from redoing that step. The hook after
# reading the netlist has the port delays' virtual clock follow the tree, and
# the one before global routing fixes its latency at the tree's soonest arrival.
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
  WORK_HOME=$(PNR_WORK) \
  DESIGN_NAME=$(PNR_DESIGN) \
  OPENROAD_EXE=$(PNR_ROUTER) \
  POST_SYNTH_TCL=$(CURDIR)/tools/pnr_ports.tcl \
  PRE_GLOBAL_ROUTE_TCL=$(CURDIR)/tools/pnr_port_latency.tcl \
  SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_NETLIST) \
  -o $(PNR_RESULTS)/1_2_yosys.v \
  -o $(PNR_RESULTS)/1_2_yosys.sdc

.PHONY: pnr pnr-flow pnr-report cpd-pnr cpd-pnr-report hdr-pnr hdr-pnr-report

# Run the steps in order, also under make -j
pnr:
	$(MAKE) --no-print-directory $(PNR_SYNTH)
	$(MAKE) --no-print-directory pnr-flow
	$(MAKE) --no-print-directory pnr-report

pnr-flow:
	@test -d "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME does not name the OpenROAD flow scripts"; exit 1; }
	@test -x "$(PNR_ROUTER)" || { echo "pnr: laypnr is not on PATH"; exit 1; }
	@test -s $(PNR_NETLIST) || { echo "pnr: no netlist at $(PNR_NETLIST)"; exit 1; }
	@echo "pnr: placing and routing $(PNR_DESIGN) in $(PNR_OUT)"
	rm -rf $(PNR_WORK)
	mkdir -p $(PNR_RESULTS)
	cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	cp $(PNR_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	$(PNR_FLOW) finish > $(PNR_WORK)/flow.log 2>&1 \
	  || { tail -40 $(PNR_WORK)/flow.log; echo "pnr: the flow failed, log in $(PNR_OUT)/flow.log"; exit 1; }

pnr-report:
	python3 scripts/pnr_report.py $(PNR_WORK) $(PNR_DESIGN)

# The color-polarization demosaic, from the netlist of make cpd-synth
CPD_PNR_DESIGN ?= dpl_cpd_top
CPD_PNR_VARS = PNR_DESIGN=$(CPD_PNR_DESIGN) PNR_SYNTH=cpd-synth \
  PNR_NETLIST=$(CPD_SYN_OUT)/dpl_cpd_top.v PNR_OUT=$(BUILD)/cpd/pnr/$(CPD_PNR_DESIGN)

cpd-pnr:
	$(MAKE) --no-print-directory pnr $(CPD_PNR_VARS)

cpd-pnr-report:
	$(MAKE) --no-print-directory pnr-report $(CPD_PNR_VARS)

# The HDR merge and temporal denoiser, from the netlist of make hdr-synth
HDR_PNR_DESIGN ?= dpl_hdr_top
HDR_PNR_VARS = PNR_DESIGN=$(HDR_PNR_DESIGN) PNR_SYNTH=hdr-synth \
  PNR_NETLIST=$(HDR_SYN_OUT)/dpl_hdr_top.v PNR_OUT=$(BUILD)/hdr/pnr/$(HDR_PNR_DESIGN)

hdr-pnr:
	$(MAKE) --no-print-directory pnr $(HDR_PNR_VARS)

hdr-pnr-report:
	$(MAKE) --no-print-directory pnr-report $(HDR_PNR_VARS)
