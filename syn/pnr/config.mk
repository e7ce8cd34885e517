# Layout settings for ASAP7

PNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
export DPL_PNR_DIR := $(PNR_ROOT)/syn/pnr

# Design and netlist
export PLATFORM = asap7
export DESIGN_NAME ?= dpl_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SYNTH_NETLIST_FILES ?= $(PNR_ROOT)/build/syn/dpl_top.v
export SDC_FILE = $(PNR_ROOT)/syn/dpl_top.sdc

# Memory macros of the RAM wrapper, one per simulation model
MACROS := $(basename $(notdir $(shell cat $(PNR_ROOT)/syn/models.f)))
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(MACRO_LEF_DIR)/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Copy the macro abstracts into the work folder, the register files with M4
# obstructed across the whole macro as in the other memories. Their own
# obstruction leaves a 0.1 um strip at each edge, where the router's pin
# access came within spacing of the power stripes' ends (2,748 violations at
# the DMA's register files).
MACRO_LEF_DIR := $(or $(WORK_HOME),$(CURDIR))/macro_lef
MACRO_LEF_SOURCE := $(FLOW_HOME)/platforms/$(PLATFORM)/lef
$(shell mkdir -p $(MACRO_LEF_DIR))
$(foreach macro,$(MACROS),$(shell test -s $(MACRO_LEF_DIR)/$(macro).lef \
  || sed 's/RECT 0.1 0 8.260 /RECT 0 0 8.360 /' $(MACRO_LEF_SOURCE)/$(macro).lef \
  > $(MACRO_LEF_DIR)/$(macro).lef))
ifneq ($(words $(shell grep -l 'RECT 0.1 0 ' $(MACRO_LEF_DIR)/*.lef)),0)
  $(error the register-file abstracts in $(MACRO_LEF_DIR) still have the narrow obstruction)
endif

# Slow and fast corners, both timed in every step
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export MACRO_PLACE_HALO = 2 2
export PLACE_DENSITY ?= 0.60

# Timing repair
# Hold is padded 45 ps past zero because the final extraction sees more
# than the global-route estimate that the repair works on. The routed clock
# tree at the fast corner arrives about 20 ps sooner than that estimate, and
# 25 ps left 368 of the color-polarization demosaic's output bits up to 14 ps
# short and one port of dpl_reg 10 ps short at the fast corner.
export HOLD_SLACK_MARGIN ?= 45
export SETUP_SLACK_MARGIN ?= 0
export TNS_END_PERCENT = 100

# Per-corner timing after global and detailed routing
export POST_GLOBAL_ROUTE_TCL = $(DPL_PNR_DIR)/global_route_hook.tcl
export POST_FINAL_REPORT_TCL = $(DPL_PNR_DIR)/final_report_hook.tcl

export NUM_CORES ?= 4
