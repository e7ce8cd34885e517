# Netlist checks: gate-level test, reset from unknown state, equivalence
# Include after dv/dv.mk, whose harness sources and flags the gate-level build reuses.

GL_NETLIST ?= $(SYN_OUT)/dpl_top.v
GL_OUT ?= $(BUILD)/gl
GL_CELLS := dv/gl/cells.f
GL_CASE ?= --scene malus --w 64 --h 8 --planes s0,dolp16,aolp16,rgb,s1 --stats --frames 2
GL_SIM_FLAGS := -nospecify --timescale 1ns/1ps +incdir+rtl
GL_SYNTH ?= synth
GL_RESET_TB ?= dv/gl/dpl_gl_reset_tb.sv

EQ_TOP ?= dpl_top
EQ_NETLIST ?= $(SYN_OUT)/dpl_top.v
EQ_HINTS ?= $(SYN_OUT)/stages
EQ_OUT ?= $(BUILD)/eq
EQ_BUDGET ?= 3600

# The color-polarization demosaic's netlist, unless GL_NETLIST names another
CPD_GL_OUT ?= $(BUILD)/cpd/gl
CPD_GL_NETLIST = $(if $(filter command line,$(origin GL_NETLIST)),$(GL_NETLIST),$(CPD_SYN_OUT)/dpl_cpd_top.v)
CPD_GL_CASE ?= --scene malus --w 64 --h 8 --mode bilinear --frames 2
CPD_GL_SUPER_CASE ?= --scene edges --w 68 --h 9 --map grbg --mode super --frames 2

# The HDR merge and temporal denoiser's netlist, unless GL_NETLIST names another
HDR_GL_OUT ?= $(BUILD)/hdr/gl
HDR_GL_NETLIST = $(if $(filter command line,$(origin GL_NETLIST)),$(GL_NETLIST),$(HDR_SYN_OUT)/dpl_hdr_top.v)
HDR_GL_CASE ?= --scene moving --w 68 --h 9 --phase 1,1 --expo-count 2 --hblank 0 --mem-accept 0.6 --mem-latency 1:40 --frames 4
HDR_GL_SOF := dv/hdr/gl/dpl_hdr_gl_sof.sv

.PHONY: gl-test gl-harness gl-reset equiv cpd-gl-test cpd-gl-harness cpd-gl-reset cpd-equiv \
  hdr-gl-test hdr-gl-harness hdr-gl-reset hdr-equiv FORCE

# Point the shared recipes at the color-polarization demosaic
cpd-gl-test cpd-gl-harness cpd-gl-reset: GL_NETLIST = $(CPD_GL_NETLIST)
cpd-gl-test cpd-gl-harness cpd-gl-reset: override GL_OUT = $(CPD_GL_OUT)
cpd-gl-test cpd-gl-harness cpd-gl-reset: GL_SYNTH = cpd-synth
cpd-gl-reset: GL_RESET_TB = dv/cpd/gl/dpl_cpd_gl_reset_tb.sv
cpd-equiv: EQ_TOP = dpl_cpd_top
cpd-equiv: EQ_NETLIST = $(CPD_SYN_OUT)/dpl_cpd_top.v
cpd-equiv: EQ_HINTS = $(CPD_SYN_OUT)/stages
cpd-equiv: EQ_OUT = $(BUILD)/cpd/eq

# Point them at the HDR merge and temporal denoiser
hdr-gl-test hdr-gl-harness hdr-gl-reset: GL_NETLIST = $(HDR_GL_NETLIST)
hdr-gl-test hdr-gl-harness hdr-gl-reset: override GL_OUT = $(HDR_GL_OUT)
hdr-gl-test hdr-gl-harness hdr-gl-reset: GL_SYNTH = hdr-synth
hdr-gl-reset: GL_RESET_TB = dv/hdr/gl/dpl_hdr_gl_reset_tb.sv
hdr-equiv: EQ_TOP = dpl_hdr_top
hdr-equiv: EQ_NETLIST = $(HDR_SYN_OUT)/dpl_hdr_top.v
hdr-equiv: EQ_HINTS = $(HDR_SYN_OUT)/stages
hdr-equiv: EQ_OUT = $(BUILD)/hdr/eq

# Rebuild the harness whenever another netlist is named
$(GL_OUT)/netlist.txt $(CPD_GL_OUT)/netlist.txt $(HDR_GL_OUT)/netlist.txt: FORCE
	@mkdir -p $(@D)
	@echo '$(abspath $(GL_NETLIST))' | cmp -s - $@ || echo '$(abspath $(GL_NETLIST))' > $@

GL_NEED_NETLIST = @[ -s $(GL_NETLIST) ] || { echo "$@: no netlist at $(GL_NETLIST) (run make $(GL_SYNTH), or name one with GL_NETLIST)"; exit 1; }

# Run one harness case: binary, options, log stem, name of the harness's pass line
define gl_run_case
	@echo "$@: running $(2) on the netlist"
	{ $(1) $(2) --seed $(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED); \
	  echo $$? > $(3).status; } 2>&1 | tee $(3).log
	@status=$$(cat $(3).status); \
	  [ "$$status" = 0 ] && grep -q '^$(4): PASS' $(3).log \
	  || { echo "$@: FAILED (exit $$status)"; exit 1; }
endef

# Netlist harness, without the bound checkers, which look inside the RTL
gl-harness: $(GL_OUT)/harness/Vdpl_tb

$(GL_OUT)/harness/Vdpl_tb: $(GL_OUT)/netlist.txt $(wildcard $(GL_NETLIST)) $(GL_CELLS) dv/dpl_tb.sv \
    $(DV_TB_SOURCES) $(DV_MODEL_SOURCES) $(DV_HEADERS) syn/models.f $(shell cat syn/models.f)
	$(GL_NEED_NETLIST)
	@echo "gl-test: building the harness around $(GL_NETLIST)"
	$(SIM_VERILATE) $(DV_VERILATE_FLAGS) --timescale 1ns/1ps +incdir+rtl -Mdir $(GL_OUT)/harness \
	  -f $(GL_CELLS) $(GL_NETLIST) dv/dpl_tb.sv $(DV_TB_SOURCES) $(DV_MODEL_SOURCES) -o Vdpl_tb \
	  > $(GL_OUT)/harness.log 2>&1 || { tail -30 $(GL_OUT)/harness.log; exit 1; }

gl-test: $(GL_OUT)/harness/Vdpl_tb
	$(call gl_run_case,$(GL_OUT)/harness/Vdpl_tb,$(GL_CASE),$(GL_OUT)/test,dpl_tb)
	@echo "gl-test: passed"

# The color-polarization harness around its netlist, also without checkers.
# Its source lists come from dv/cpd/cpd.mk, which is read after this file, so
# the prerequisites name the folders themselves.
cpd-gl-harness: $(CPD_GL_OUT)/harness/Vdpl_cpd_tb

$(CPD_GL_OUT)/harness/Vdpl_cpd_tb: $(CPD_GL_OUT)/netlist.txt $(wildcard $(CPD_GL_NETLIST)) $(GL_CELLS) \
    dv/cpd/dpl_cpd_tb.sv $(wildcard dv/cpd/tb/*.cpp dv/cpd/tb/*.h dv/cpd/model/*.cpp dv/cpd/model/*.h) \
    sw/dpl_cpd_regs.h syn/models.f $(shell cat syn/models.f)
	$(GL_NEED_NETLIST)
	@echo "cpd-gl-test: building the harness around $(GL_NETLIST)"
	$(SIM_VERILATE) $(CPD_VERILATE_FLAGS) --timescale 1ns/1ps +incdir+rtl -Mdir $(GL_OUT)/harness \
	  -f $(GL_CELLS) $(GL_NETLIST) dv/cpd/dpl_cpd_tb.sv $(CPD_TB_SOURCES) $(CPD_MODEL_SOURCES) -o Vdpl_cpd_tb \
	  > $(GL_OUT)/harness.log 2>&1 || { tail -30 $(GL_OUT)/harness.log; exit 1; }

cpd-gl-test: $(CPD_GL_OUT)/harness/Vdpl_cpd_tb
	$(call gl_run_case,$(GL_OUT)/harness/Vdpl_cpd_tb,$(CPD_GL_CASE),$(GL_OUT)/test_bilinear,dpl_cpd_tb)
	$(call gl_run_case,$(GL_OUT)/harness/Vdpl_cpd_tb,$(CPD_GL_SUPER_CASE),$(GL_OUT)/test_super,dpl_cpd_tb)
	@echo "cpd-gl-test: passed"

# The HDR harness around its netlist. The cover module, which tells the
# harness of each start of frame handled, stays out with the checkers, and
# a small module bound to the netlist's front end reports it instead.
hdr-gl-harness: $(HDR_GL_OUT)/harness/Vdpl_hdr_tb

$(HDR_GL_OUT)/harness/Vdpl_hdr_tb: $(HDR_GL_OUT)/netlist.txt $(wildcard $(HDR_GL_NETLIST)) $(GL_CELLS) $(HDR_GL_SOF) \
    dv/hdr/dpl_hdr_tb.sv $(wildcard dv/hdr/tb/*.cpp dv/hdr/tb/*.h dv/hdr/model/*.cpp dv/hdr/model/*.h) \
    dv/cpd/tb/cpd_source.cpp dv/cpd/tb/cpd_source.h dv/cpd/tb/cpd_options.h dv/tb/tb_random.h \
    sw/dpl_hdr_regs.h syn/models.f $(shell cat syn/models.f)
	$(GL_NEED_NETLIST)
	@echo "hdr-gl-test: building the harness around $(GL_NETLIST)"
	$(SIM_VERILATE) $(HDR_VERILATE_FLAGS) --timescale 1ns/1ps +incdir+rtl -Mdir $(GL_OUT)/harness \
	  -f $(GL_CELLS) $(GL_NETLIST) $(HDR_GL_SOF) dv/hdr/dpl_hdr_tb.sv $(HDR_TB_SOURCES) $(HDR_MODEL_FILES) \
	  -o Vdpl_hdr_tb > $(GL_OUT)/harness.log 2>&1 || { tail -30 $(GL_OUT)/harness.log; exit 1; }

hdr-gl-test: $(HDR_GL_OUT)/harness/Vdpl_hdr_tb
	$(call gl_run_case,$(GL_OUT)/harness/Vdpl_hdr_tb,$(HDR_GL_CASE),$(GL_OUT)/test,dpl_hdr_tb)
	@echo "hdr-gl-test: passed"

# Four-state simulation from unknown state with the kit's cell models
define gl_reset_run
	$(GL_NEED_NETLIST)
	@echo "$@: simulating $(GL_NETLIST) from unknown state"
	{ $(SIM_RUN) $(GL_SIM_FLAGS) -f $(GL_CELLS) $(GL_NETLIST) $(GL_RESET_TB) \
	  --top $(basename $(notdir $(GL_RESET_TB))) --seed $(SEED); echo $$? > $(GL_OUT)/reset.status; } 2>&1 | tee $(GL_OUT)/reset.log
	@status=$$(cat $(GL_OUT)/reset.status); \
	  [ "$$status" = 0 ] && grep -q '^$@: passed' $(GL_OUT)/reset.log \
	  || { echo "$@: FAILED (exit $$status)"; exit 1; }
endef

gl-reset: $(GL_OUT)/netlist.txt
	$(gl_reset_run)

cpd-gl-reset: $(CPD_GL_OUT)/netlist.txt
	$(gl_reset_run)

hdr-gl-reset: $(HDR_GL_OUT)/netlist.txt
	$(gl_reset_run)

# Whole-design proof of a synthesized or routed netlist against the RTL
equiv cpd-equiv hdr-equiv:
	sh tools/eqcheck.sh $(EQ_NETLIST) "$(EQ_HINTS)" $(EQ_OUT) $(EQ_BUDGET) $(EQ_TOP)
