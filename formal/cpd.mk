# Color-polarization demosaic proofs

CPD_FORMAL_DIR := $(abspath $(or $(BUILD),build)/formal/cpd)

.PHONY: formal-cpd

# Prove the output FIFO's credit accounting without a bound, check the order
# and content of its beats to depth 18 and reach its covers; anything but a
# pass fails
formal-cpd:
	@echo "formal-cpd: proving output FIFO accounting of dpl_cpd_out"
	@mkdir -p $(CPD_FORMAL_DIR)
	@command -v sby >/dev/null || { echo "formal-cpd: sby not found" >&2; exit 1; }
	@for task in prove bmc cover; do \
	  echo "formal-cpd: running task $$task"; \
	  log=$(CPD_FORMAL_DIR)/out_$$task.log; \
	  (cd formal && sby -f -d $(CPD_FORMAL_DIR)/out_$$task dpl_cpd_out.sby $$task) \
	    > $$log 2>&1; status=$$?; \
	  grep -E 'summary: (engine|  |unreached|successful)|DONE' $$log; \
	  if [ $$status -ne 0 ]; then echo "formal-cpd: $$task FAILED, log in $$log"; exit 1; fi; \
	  grep -q 'DONE (PASS, rc=0)' $$log || { echo "formal-cpd: $$task did not pass, log in $$log"; exit 1; }; \
	done
	@echo "formal-cpd: passed"
