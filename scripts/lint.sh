#!/bin/sh
# Lint the shipped build with Verilator and slang
set -eu

cd "$(dirname "$0")/.."
mkdir -p build/lint

echo "lint: register header in step with the software header"
python3 scripts/gen_regs_vh.py --check

echo "lint: verilator -Wall on dpl_top"
verilator --lint-only -Wall --top-module dpl_top -f rtl/dpl_top.f \
  -Mdir build/lint/verilator

echo "lint: slang on dpl_top"
slang --top dpl_top -f rtl/dpl_top.f --error-limit 50 -Weverything \
  -Wno-unused-but-set-net -Wno-unconnected-port

echo "lint: passed"
