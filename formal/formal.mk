# Formal proofs

FORMAL_DIR := $(BUILD)/formal

.PHONY: formal-dma

# Prove the write DMA's burst accounting without a bound and check its frame
# tags to a depth; anything but a pass fails
formal-dma:
	@echo "formal-dma: proving outstanding-burst accounting of dpl_dma"
	@mkdir -p $(FORMAL_DIR)
	@command -v sby >/dev/null || { echo "formal-dma: sby not found" >&2; exit 1; }
	@for task in prove bmc cover; do \
	  echo "formal-dma: running task $$task"; \
	  log=$(CURDIR)/$(FORMAL_DIR)/dma_outstanding_$$task.log; \
	  (cd formal && sby -f -d $(CURDIR)/$(FORMAL_DIR)/dma_outstanding_$$task dpl_dma_outstanding.sby $$task) \
	    > $$log 2>&1; status=$$?; \
	  grep -E 'summary: (engine|  |unreached)|DONE' $$log; \
	  if [ $$status -ne 0 ]; then echo "formal-dma: $$task FAILED, log in $$log"; exit 1; fi; \
	done
	@echo "formal-dma: passed"

.PHONY: formal-sts formal

# Prove the statistics unit's same-bin merging and forwarding at a small size;
# anything but a pass fails
formal-sts:
	@echo "formal-sts: proving same-bin merging and forwarding of dpl_sts"
	@mkdir -p $(FORMAL_DIR)
	@command -v sby >/dev/null || { echo "formal-sts: sby not found" >&2; exit 1; }
	@for task in prove cover; do \
	  echo "formal-sts: running task $$task"; \
	  log=$(CURDIR)/$(FORMAL_DIR)/sts_fwd_$$task.log; \
	  (cd formal && sby -f -d $(CURDIR)/$(FORMAL_DIR)/sts_fwd_$$task dpl_sts_fwd.sby $$task) \
	    > $$log 2>&1; status=$$?; \
	  grep -E 'summary: (engine|  |unreached|successful)|DONE' $$log; \
	  if [ $$status -ne 0 ]; then echo "formal-sts: $$task FAILED, log in $$log"; exit 1; fi; \
	done
	@echo "formal-sts: passed"

formal: formal-dma formal-sts

.PHONY: formal-mutant-25 formal-mutant-28 formal-mutants

# Prove surviving mutants equivalent to the RTL from reset; anything but a pass fails
formal-mutant-25 formal-mutant-28: formal-mutant-%:
	@echo "formal-mutant-$*: proving mutant $* equivalent at its unit's ports"
	@command -v sby >/dev/null || { echo "formal-mutant-$*: sby not found" >&2; exit 1; }
	@rm -rf $(FORMAL_DIR)/mutant_$* && mkdir -p $(FORMAL_DIR)/mutant_$*/src
	@python3 scripts/mutants.py copy --id $* --out $(FORMAL_DIR)/mutant_$*/src
	@cp rtl/dpl_defs.vh formal/mutant_$*.sv formal/mutant_$*.sby $(FORMAL_DIR)/mutant_$*/src/
	@for task in prove cover; do \
	  echo "formal-mutant-$*: running task $$task"; \
	  log=$(CURDIR)/$(FORMAL_DIR)/mutant_$*_$$task.log; \
	  (cd $(FORMAL_DIR)/mutant_$*/src && sby -f -d $(CURDIR)/$(FORMAL_DIR)/mutant_$*/$$task mutant_$*.sby $$task) > $$log 2>&1; status=$$?; \
	  grep -E 'summary: (engine|  |unreached|successful)|DONE' $$log; \
	  if [ $$status -ne 0 ]; then echo "formal-mutant-$*: $$task FAILED, log in $$log"; exit 1; fi; \
	done
	@echo "formal-mutant-$*: passed"

formal-mutants: formal-mutant-25 formal-mutant-28

.PHONY: formal-mutant-28-params

# Check that the miter of row 28 takes the statistics unit's shipped sizes, so
# that the proof is made on the unit as built
formal-mutant-28: formal-mutant-28-params
formal-mutant-28-params:
	@for name in ROW_W COL_W BANK_W VALUE_W WEIGHT_W BIN_W SUM_W LOW_W COUNT_W HIST_W; do \
	  shipped=$$(sed -n "s/^ *localparam $$name *= *\([0-9]*\);.*/\1/p" rtl/dpl_sts.v); \
	  miter=$$(sed -n "s/^ *parameter $$name *= *\([0-9]*\),.*/\1/p" formal/mutant_28.sv); \
	  if [ -z "$$shipped" ] || [ "$$shipped" != "$$miter" ]; then \
	    echo "formal-mutant-28: $$name is '$$miter' in the miter and '$$shipped' in rtl/dpl_sts.v" >&2; exit 1; \
	  fi; \
	done
	@echo "formal-mutant-28: miter sizes match rtl/dpl_sts.v"
