#!/bin/sh
# Lint the shipped builds with Verilator and slang
set -eu

cd "$(dirname "$0")/.."
mkdir -p build/lint

echo "lint: register header in step with the software header"
python3 scripts/gen_regs_vh.py --check

# Simulation build, then the build with memory macros that synthesis reads
for build in behavioural macros; do
  defines=""
  models=""
  if [ "$build" = macros ]; then
    defines="-DDPL_ASAP7_MACROS"
    models="-f syn/models.f"
  fi

  echo "lint: verilator -Wall on dpl_top, $build build"
  # shellcheck disable=SC2086
  verilator --lint-only -Wall --top-module dpl_top $defines $models -f rtl/dpl_top.f \
    -Mdir build/lint/verilator-$build

  # Unused signals carry a reasoned waiver in the RTL for Verilator, which
  # checks each one, but slang reads no such waiver, so its unused-signal
  # classes are off here. Mixed widths in signed arithmetic are extended by
  # the language rules that the datapaths rely on, and Verilator's width
  # checks cover them.
  echo "lint: slang on dpl_top, $build build"
  # shellcheck disable=SC2086
  slang --top dpl_top $defines $models -f rtl/dpl_top.f --error-limit 50 -Weverything -Werror \
    -Wno-unused-port -Wno-unused-net -Wno-unused-but-set-net -Wno-empty-output-connection \
    -Wno-unconnected-port -Wno-arith-op-mismatch
done

echo "lint: passed"
