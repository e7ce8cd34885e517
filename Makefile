# Dipolog-ISP build and test

SEED ?= 1
JOBS ?= $(shell nproc)
BUILD ?= build

include tools/flow.mk
include dv/dv.mk

.PHONY: all lint elab test harness synth coverage formal mutants pnr clean

all: lint test elab

# Lint every shipped build with Verilator and slang
lint:
	sh scripts/lint.sh

clean:
	rm -rf $(BUILD) obj_dir
