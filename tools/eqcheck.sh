#!/bin/sh
# Equivalence of a netlist with the current RTL
# Words: netlist, hints folder (may be empty), work folder, wall budget in
# seconds, and the top (dpl_top unless given)
set -u

netlist="$1"
hints="$2"
work="$3"
budget="$4"
top="${5:-dpl_top}"
root=$(pwd -P)

fail() {
  echo "eqcheck: FAILED: $1"
  exit 1
}

[ -s "$netlist" ] || fail "no netlist at $netlist (run make synth, or name one with EQ_NETLIST)"
if [ -n "$hints" ] && [ ! -d "$hints" ]; then
  fail "no hints folder at $hints"
fi

# Start from a clean folder, resolved past any link, since the checker refuses links
mkdir -p "$work" || fail "cannot make $work"
work=$(cd "$work" && pwd -P)
rm -rf "$work/in" "$work/job.yaml" "$work/eqcheck.log" "$work/report.json" "$work/reference.log"
mkdir "$work/in" || fail "cannot make $work/in"

# Write the reference of the current RTL
echo "eqcheck: writing the reference of the RTL"
gatesyn tools/synth.tcl "$root" "$work/in" reference "$top" > "$work/reference.log" 2>&1 \
  || { tail -20 "$work/reference.log"; fail "the reference could not be written"; }
[ -s "$work/in/ref.v" ] && [ -s "$work/in/liberty.txt" ] || fail "the reference or its library list is missing"

# Show the findings that bear on the proof
notes=$(grep -E '^(x|z|undriven|init|latch|async|full_case|parallel_case|case_equality|stop) ' \
  "$work/in/ref_findings.txt" | sort | uniq -c)
[ -z "$notes" ] || { echo "eqcheck: reference findings:"; echo "$notes"; }

# Copy the netlist without the layout's fill, tap and decap cells, which have no pins
echo "eqcheck: copying $netlist"
sed -E '/^[[:space:]]*(TAPCELL|FILLER|FILLERxp5|DECAPx[0-9]+)_ASAP7_75t_R[[:space:]]+[^[:space:]]+[[:space:]]*\([[:space:]]*\)[[:space:]]*;[[:space:]]*$/d' \
  "$netlist" > "$work/in/net.v" || fail "cannot copy the netlist"
if grep -qE '(TAPCELL|FILLER|DECAPx[0-9]+)_ASAP7_75t_R' "$work/in/net.v"; then
  fail "the netlist holds fill or tap cells in a form this script does not remove"
fi
if [ -n "$hints" ]; then
  cp -r "$hints" "$work/in/hints" || fail "cannot copy the hints"
  hint_line="hints: ['in/hints']"
else
  hint_line="hints: []"
fi

# Write the job
libraries=$(sed -e "s/.*/'&'/" "$work/in/liberty.txt" | paste -sd, -)
cat > "$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libraries]
mode: replace
golden_x: free
coarse_cells: true
clock: ['aclk']
reset: {aresetn: 0}
reset_cycles: 1
$hint_line
budget_wall_s: $budget
report_json: 'report.json'
log_file: 'eqcheck.log'
EOF

# Prove, in the work folder with the inputs one folder below
echo "eqcheck: proving $netlist against the RTL of $top, budget ${budget} s"
(cd "$work" && eqcheck --config job.yaml)
status=$?
verdict=$(grep -h 'Verdict:' "$work/eqcheck.log" | tail -1)
echo "eqcheck: ${verdict#*Verdict: }"

# Only exit 0 with an equivalent verdict passes
if [ "$status" -ne 0 ]; then
  fail "the checker ended with exit $status"
fi
case "$verdict" in
  *"EQUIVALENT (exit 0)"*) echo "eqcheck: passed" ;;
  *) fail "the log holds no equivalent verdict" ;;
esac
