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
include tools/gl.mk

.PHONY: all lint elab test harness synth coverage formal mutants clean

all: lint test elab

# Lint every shipped build with Verilator and slang
lint:
	sh scripts/lint.sh

# Model checks, unit testbenches, then the top-level suite
test: model-check sram-unit dms-unit pol-unit dma-unit sts-unit suite random-short

# Draw nothing, run every row of the mutant table
mutants:
	python3 scripts/mutants.py run --jobs $(JOBS)

clean:
	rm -rf $(BUILD) obj_dir
