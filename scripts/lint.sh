#!/bin/sh
# Lint the shipped builds with Verilator and slang
set -eu

cd "$(dirname "$0")/.."
lint_dir="${BUILD:-build}/lint"
mkdir -p "$lint_dir"

echo "lint: register headers in step with the software headers"
python3 scripts/gen_regs_vh.py --check

echo "lint: HDR reciprocal table in step with its generator"
python3 scripts/gen_hdr_recip.py --check

# Each block, in the simulation build and the build with memory macros that synthesis reads
for block in dpl_top:rtl/dpl_top.f dpl_cpd_top:rtl/dpl_cpd.f dpl_hdr_top:rtl/dpl_hdr.f; do
  top="${block%%:*}"
  list="${block#*:}"
  for build in behavioural macros; do
    defines=""
    models=""
    if [ "$build" = macros ]; then
      defines="-DDPL_ASAP7_MACROS"
      models="-f syn/models.f"
    fi

    echo "lint: verilator -Wall on $top, $build build"
    # shellcheck disable=SC2086
    verilator --lint-only -Wall --top-module "$top" $defines $models -f "$list" \
      -Mdir "$lint_dir/verilator-$top-$build"

    # Unused signals carry a reasoned waiver in the RTL for Verilator, which
    # checks each one, but slang reads no such waiver, so its unused-signal
    # classes are off here. Mixed widths in signed arithmetic are extended by
    # the language rules that the datapaths rely on, and Verilator's width
    # checks cover them.
    echo "lint: slang on $top, $build build"
    # shellcheck disable=SC2086
    slang --top "$top" $defines $models -f "$list" --error-limit 50 -Weverything -Werror \
      -Wno-unused-port -Wno-unused-net -Wno-unused-but-set-net -Wno-empty-output-connection \
      -Wno-unconnected-port -Wno-arith-op-mismatch
  done
done

echo "lint: passed"
