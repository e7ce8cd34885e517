# Netlist checks: gate-level test, reset from unknown state, equivalence
# Include after dv/dv.mk, whose harness sources and flags the gate-level build reuses.

GL_NETLIST ?= $(SYN_OUT)/dpl_top.v
GL_OUT ?= $(BUILD)/gl
GL_CELLS := dv/gl/cells.f
GL_CASE ?= --scene malus --w 64 --h 8 --planes s0,dolp16,aolp16,rgb,s1 --stats --frames 2
GL_SIM_FLAGS := -nospecify --timescale 1ns/1ps +incdir+rtl

EQ_NETLIST ?= $(SYN_OUT)/dpl_top.v
EQ_HINTS ?= $(SYN_OUT)/stages
EQ_OUT ?= $(BUILD)/eq
EQ_BUDGET ?= 3600

.PHONY: gl-test gl-harness gl-reset equiv FORCE

# Rebuild the harness whenever another netlist is named
$(GL_OUT)/netlist.txt: FORCE
	@mkdir -p $(@D)
	@echo '$(abspath $(GL_NETLIST))' | cmp -s - $@ || echo '$(abspath $(GL_NETLIST))' > $@

GL_NEED_NETLIST = @[ -s $(GL_NETLIST) ] || { echo "$@: no netlist at $(GL_NETLIST) (run make synth, or name one with GL_NETLIST)"; exit 1; }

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
	@echo "gl-test: running $(GL_CASE) on the netlist"
	{ $(GL_OUT)/harness/Vdpl_tb $(GL_CASE) --seed $(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED); \
	  echo $$? > $(GL_OUT)/test.status; } 2>&1 | tee $(GL_OUT)/test.log
	@status=$$(cat $(GL_OUT)/test.status); \
	  [ "$$status" = 0 ] && grep -q '^dpl_tb: PASS' $(GL_OUT)/test.log \
	  || { echo "gl-test: FAILED (exit $$status)"; exit 1; }
	@echo "gl-test: passed"

# Four-state simulation from unknown state with the kit's cell models
gl-reset: $(GL_OUT)/netlist.txt
	$(GL_NEED_NETLIST)
	@echo "gl-reset: simulating $(GL_NETLIST) from unknown state"
	{ $(SIM_RUN) $(GL_SIM_FLAGS) -f $(GL_CELLS) $(GL_NETLIST) dv/gl/dpl_gl_reset_tb.sv \
	  --top dpl_gl_reset_tb --seed $(SEED); echo $$? > $(GL_OUT)/reset.status; } 2>&1 | tee $(GL_OUT)/reset.log
	@status=$$(cat $(GL_OUT)/reset.status); \
	  [ "$$status" = 0 ] && grep -q '^gl-reset: passed' $(GL_OUT)/reset.log \
	  || { echo "gl-reset: FAILED (exit $$status)"; exit 1; }

# Whole-design proof of a synthesized or routed netlist against the RTL
equiv:
	sh tools/eqcheck.sh $(EQ_NETLIST) "$(EQ_HINTS)" $(EQ_OUT) $(EQ_BUDGET)
