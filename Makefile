# Dipolog-ISP build and test

SEED ?= 1
JOBS ?= $(shell nproc)
BUILD ?= build

include tools/flow.mk
include dv/dv.mk
include dv/random.mk
include dv/coverage.mk
include dv/model/model.mk
include dv/unit/dms.mk
include dv/unit/pol.mk
include dv/unit/dma.mk
include dv/unit/sts.mk
include dv/unit/sram.mk
include dv/quality/quality.mk
include formal/formal.mk
include formal/cpd_mutants.mk
include tools/gl.mk
include dv/cpd/cpd.mk
include dv/cpd/model/model.mk
include dv/cpd/unit/win.mk
include dv/cpd/unit/interp.mk
include dv/cpd/coverage.mk
include formal/cpd.mk
include formal/cpd_move.mk
include formal/hdr_mutants.mk
include formal/hdr.mk
include dv/hdr/hdr.mk
include dv/hdr/model/model.mk
include dv/hdr/unit/motion.mk
include dv/hdr/unit/update.mk
include dv/hdr/unit/state.mk
include dv/hdr/quality/quality.mk
include dv/hdr/coverage.mk

.PHONY: all lint elab test cpd-test hdr-test harness synth coverage formal mutants cpd-mutants clean

all: lint test elab

# Lint every shipped build with Verilator and slang
lint:
	sh scripts/lint.sh

# Model checks, unit testbenches, then the top-level suites of the three blocks
test: model-check sram-unit dms-unit pol-unit dma-unit sts-unit suite random-short cpd-test hdr-test

# The color-polarization demosaic alone
cpd-test: cpd-model-check cpd-win-unit cpd-interp-unit cpd-suite cpd-random-short

# The HDR merge and temporal denoiser alone
hdr-test: hdr-model-check hdr-motion-unit hdr-update-unit hdr-state-unit hdr-suite hdr-random-short

# Coverage, proofs and mutants of the three blocks
coverage: cpd-coverage hdr-coverage
formal: formal-cpd formal-hdr
mutants: cpd-mutants hdr-mutants

# Draw nothing, run every row of the mutant table
mutants:
	python3 scripts/mutants.py run --jobs $(JOBS)

# The same for the color-polarization demosaic's own table
cpd-mutants:
	python3 scripts/mutants.py run --block cpd --jobs $(JOBS)

clean:
	rm -rf $(BUILD) obj_dir
