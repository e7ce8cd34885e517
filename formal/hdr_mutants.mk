# HDR mutant table and proofs

HDR_MUTANT_WORK = $(BUILD)/hdr-mutants
HDR_MUTANT_DIR = $(BUILD)/formal/hdr_mutants
HDR_MUTANT_RTL := $(filter %.v,$(shell cat rtl/dpl_common.f rtl/dpl_shared.f rtl/dpl_hdr.f rtl/dpl_hdr_*.f 2>/dev/null))
HDR_EQUIV_ROWS := 29
HDR_MITER_ROWS := 8 30

# Each copy builds its harness with two compile jobs, so four copies at a time fill eight cores
HDR_MUTANT_JOBS ?= 4

.PHONY: hdr-mutants formal-hdr-mutants

# Draw nothing, run every row of the HDR table against its own test
hdr-mutants:
	python3 scripts/mutants.py run --block hdr --jobs $(HDR_MUTANT_JOBS) --work $(HDR_MUTANT_WORK)

ifneq ($(strip $(HDR_EQUIV_ROWS)),)
.PHONY: $(addprefix formal-hdr-mutant-,$(HDR_EQUIV_ROWS))

# Prove a mutant that changes no state equivalent at its module's ports, both
# sides read from the same file list; anything but a pass fails
$(addprefix formal-hdr-mutant-,$(HDR_EQUIV_ROWS)): formal-hdr-mutant-%:
	@echo "formal-hdr-mutant-$*: proving mutant $* equivalent at its module's ports"
	@command -v eqy >/dev/null || { echo "formal-hdr-mutant-$*: eqy not found" >&2; exit 1; }
	@rm -rf $(HDR_MUTANT_DIR)/$* && mkdir -p $(HDR_MUTANT_DIR)/$*/src
	@python3 scripts/mutants.py copy --block hdr --id $* --out $(HDR_MUTANT_DIR)/$*/src
	@cd $(HDR_MUTANT_DIR)/$* && name=$$(basename src/*_mutant.v _mutant.v) && \
	  others=$$(for file in $(HDR_MUTANT_RTL); do \
	    case $$file in rtl/$$name.v|rtl/dpl_hdr_top.v) ;; *) printf '%s ' $(CURDIR)/$$file ;; esac; done) && \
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
	@cd $(HDR_MUTANT_DIR)/$* && eqy -f -d run mutant.eqy > eqy.log 2>&1; status=$$?; \
	  grep -E 'proved designs|Failed|DONE' eqy.log; \
	  if [ $$status -ne 0 ] || ! grep -q 'DONE (PASS' eqy.log; then \
	    echo "formal-hdr-mutant-$*: FAILED, log in $(HDR_MUTANT_DIR)/$*/eqy.log"; exit 1; fi
	@echo "formal-hdr-mutant-$*: passed"
endif

ifneq ($(strip $(HDR_MITER_ROWS)),)
.PHONY: $(addprefix formal-hdr-mutant-,$(HDR_MITER_ROWS))

# Prove a mutant that changes a register through a miter with its own
# invariants, without a bound; anything but a pass fails
$(addprefix formal-hdr-mutant-,$(HDR_MITER_ROWS)): formal-hdr-mutant-%:
	@echo "formal-hdr-mutant-$*: proving mutant $* equivalent at its module's ports"
	@command -v sby >/dev/null || { echo "formal-hdr-mutant-$*: sby not found" >&2; exit 1; }
	@rm -rf $(HDR_MUTANT_DIR)/$* && mkdir -p $(HDR_MUTANT_DIR)/$*/src
	@cp rtl/*.vh $(HDR_MUTANT_RTL) formal/hdr_mutant_$*.sby formal/hdr_mutant_$*.sv $(HDR_MUTANT_DIR)/$*/src/
	@python3 scripts/mutants.py copy --block hdr --id $* --out $(HDR_MUTANT_DIR)/$*/src
	@for task in $$(sed -n '/^\[tasks\]/,/^\[/{/^[a-z]/p}' formal/hdr_mutant_$*.sby); do \
	  echo "formal-hdr-mutant-$*: running task $$task"; \
	  log=$(CURDIR)/$(HDR_MUTANT_DIR)/$*/$$task.log; \
	  (cd $(HDR_MUTANT_DIR)/$*/src && sby -f -d $(CURDIR)/$(HDR_MUTANT_DIR)/$*/$$task hdr_mutant_$*.sby $$task) \
	    > $$log 2>&1; status=$$?; \
	  grep -E 'summary: (engine|  |unreached|successful)|DONE' $$log; \
	  if [ $$status -ne 0 ]; then echo "formal-hdr-mutant-$*: $$task FAILED, log in $$log"; exit 1; fi; \
	done
	@echo "formal-hdr-mutant-$*: passed"
endif

formal-hdr-mutants: $(addprefix formal-hdr-mutant-,$(HDR_EQUIV_ROWS) $(HDR_MITER_ROWS))
