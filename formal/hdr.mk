# HDR merge and temporal denoiser proofs

HDR_FORMAL_DIR := $(abspath $(or $(BUILD),build)/formal/hdr)
HDR_FORMAL_RUNS := rd:prove rd:bmc rd:cover wr:prove wr:bmc wr:cover fe:prove fe:cover \
  barrier:prove barrier:cover

.PHONY: formal-hdr

# Prove the reader's credits, the writer's burst accounting and the frame
# barrier without a bound, check stored data, burst lengths and frame totals
# to the depths in the .sby files, and reach the covers; anything but a pass
# fails
formal-hdr:
	@echo "formal-hdr: proving read credits, write bursts and the frame barrier"
	@mkdir -p $(HDR_FORMAL_DIR)
	@command -v sby >/dev/null || { echo "formal-hdr: sby not found" >&2; exit 1; }
	@for run in $(HDR_FORMAL_RUNS); do \
	  proof=$${run%%:*}; task=$${run##*:}; \
	  echo "formal-hdr: running $$proof $$task"; \
	  log=$(HDR_FORMAL_DIR)/$${proof}_$$task.log; \
	  (cd formal && sby -f -d $(HDR_FORMAL_DIR)/$${proof}_$$task dpl_hdr_$$proof.sby $$task) \
	    > $$log 2>&1; status=$$?; \
	  grep -E 'summary: (engine|  |unreached|successful|Elapsed clock)|DONE' $$log; \
	  if [ $$status -ne 0 ]; then echo "formal-hdr: $$proof $$task FAILED, log in $$log"; exit 1; fi; \
	  grep -q 'DONE (PASS, rc=0)' $$log || { echo "formal-hdr: $$proof $$task did not pass, log in $$log"; exit 1; }; \
	done
	@echo "formal-hdr: passed"
