#!/bin/sh
# Summarize a synthesis run: cells, area and the slack estimate with layout
set -eu

out="$1"
for report in results.txt cells.txt estimate.txt synth.log; do
  [ -s "$out/$report" ] || { echo "synth: report $report is missing or empty"; exit 1; }
done

echo "synth: results before repair"
cat "$out/results.txt"

estimate=$(grep -m1 "FLOW-040" "$out/synth.log" || true)
[ -n "$estimate" ] || { echo "synth: the log holds no layout estimate"; exit 1; }
echo "synth: layout estimate: ${estimate#*] }"
