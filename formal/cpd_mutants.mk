# Color-polarization mutant proofs

CPD_MUTANT_DIR := $(BUILD)/formal/cpd_mutants
CPD_MUTANT_RTL := $(filter %.v,$(shell cat rtl/dpl_common.f rtl/dpl_shared.f rtl/dpl_cpd.f 2>/dev/null))
CPD_EQUIV_ROWS := 9 15 28
CPD_MITER_ROWS := 4 5

.PHONY: $(addprefix formal-cpd-mutant-,$(CPD_EQUIV_ROWS) $(CPD_MITER_ROWS)) formal-cpd-mutants

# Prove a mutant that changes no state equivalent to the RTL with the equivalence
# checker, both sides built from the same file list; anything but a pass fails
$(addprefix formal-cpd-mutant-,$(CPD_EQUIV_ROWS)): formal-cpd-mutant-%:
	@echo "formal-cpd-mutant-$*: proving mutant $* equivalent at its module's ports"
	@command -v eqy >/dev/null || { echo "formal-cpd-mutant-$*: eqy not found" >&2; exit 1; }
	@rm -rf $(CPD_MUTANT_DIR)/$* && mkdir -p $(CPD_MUTANT_DIR)/$*/src
	@python3 scripts/mutants.py copy --block cpd --id $* --out $(CPD_MUTANT_DIR)/$*/src
	@cd $(CPD_MUTANT_DIR)/$* && name=$$(basename src/*_mutant.v _mutant.v) && \
	  others=$$(for file in $(CPD_MUTANT_RTL); do \
	    case $$file in rtl/$$name.v|rtl/dpl_cpd_top.v) ;; *) printf '%s ' $(CURDIR)/$$file ;; esac; done) && \
	  { echo "[gold]"; \
	    echo "read_slang -I$(CURDIR)/rtl $$others src/$$name.v --top $$name"; \
	    echo "prep -top $$name"; \
	    echo "[gate]"; \
	    echo "read_slang -I$(CURDIR)/rtl $$others src/$${name}_mutant.v --top $${name}_mutant"; \
	    echo "rename $${name}_mutant $$name"; \
	    echo "prep -top $$name"; \
	    echo "[collect *]"; \
	    echo "join *"; \
	    echo "[strategy sat]"; \
	    echo "use sat"; \
	    echo "depth 2"; \
	    echo "[strategy sby]"; \
	    echo "use sby"; \
	    echo "depth 2"; \
	    echo "engine smtbmc yices"; } > mutant.eqy
	@cd $(CPD_MUTANT_DIR)/$* && eqy -f -d run mutant.eqy > eqy.log 2>&1; status=$$?; \
	  grep -E 'proved designs|Failed|DONE' eqy.log; \
	  if [ $$status -ne 0 ] || ! grep -q 'DONE (PASS' eqy.log; then \
	    echo "formal-cpd-mutant-$*: FAILED, log in $(CPD_MUTANT_DIR)/$*/eqy.log"; exit 1; fi
	@echo "formal-cpd-mutant-$*: passed"

# Prove a mutant that changes a register through a miter with its own
# invariants, without a bound; anything but a pass fails
$(addprefix formal-cpd-mutant-,$(CPD_MITER_ROWS)): formal-cpd-mutant-%:
	@echo "formal-cpd-mutant-$*: proving mutant $* equivalent at its module's ports"
	@command -v sby >/dev/null || { echo "formal-cpd-mutant-$*: sby not found" >&2; exit 1; }
	@rm -rf $(CPD_MUTANT_DIR)/$* && mkdir -p $(CPD_MUTANT_DIR)/$*/src
	@cp rtl/*.vh $(CPD_MUTANT_RTL) formal/cpd_mutant_$*.sby formal/cpd_mutant_*.sv \
	  $(CPD_MUTANT_DIR)/$*/src/
	@python3 scripts/mutants.py copy --block cpd --id $* --out $(CPD_MUTANT_DIR)/$*/src
	@for task in $$(sed -n '/^\[tasks\]/,/^\[/{/^[a-z]/p}' formal/cpd_mutant_$*.sby); do \
	  echo "formal-cpd-mutant-$*: running task $$task"; \
	  log=$(CURDIR)/$(CPD_MUTANT_DIR)/$*/$$task.log; \
	  (cd $(CPD_MUTANT_DIR)/$*/src && sby -f -d $(CURDIR)/$(CPD_MUTANT_DIR)/$*/$$task cpd_mutant_$*.sby $$task) \
	    > $$log 2>&1; status=$$?; \
	  grep -E 'summary: (engine|  |unreached|successful)|DONE' $$log; \
	  if [ $$status -ne 0 ]; then echo "formal-cpd-mutant-$*: $$task FAILED, log in $$log"; exit 1; fi; \
	done
	@echo "formal-cpd-mutant-$*: passed"

formal-cpd-mutants: $(addprefix formal-cpd-mutant-,$(CPD_EQUIV_ROWS) $(CPD_MITER_ROWS))
