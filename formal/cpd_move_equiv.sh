#!/bin/sh
# Demosaic equivalence across a revision
# Words: revision, work folder, parallel jobs
set -u

rev="$1"
work="$2"
jobs="${3:-4}"
root=$(pwd -P)
top=dpl_cpd_top

fail() {
  echo "cpd-move-equiv: FAILED: $1"
  exit 1
}

# List the Verilog files of a file list, with the lists that it includes
rev_list() {
  git show "$rev:$1" | while read -r word rest; do
    case "$word" in
      -f) rev_list "$rest" ;;
      *.v) echo "$word" ;;
    esac
  done
}

tree_list() {
  while read -r word rest; do
    case "$word" in
      -f) tree_list "$rest" ;;
      *.v) echo "$word" ;;
    esac
  done < "$1"
}

git rev-parse --verify -q "$rev^{commit}" > /dev/null || fail "no revision $rev"
command -v eqy > /dev/null || fail "eqy not found"

# Take the old design from the revision
echo "cpd-move-equiv: taking rtl/dpl_cpd.f and its files from $rev"
rm -rf "$work"
mkdir -p "$work/gold/rtl" || fail "cannot make $work"
work=$(cd "$work" && pwd -P)
gold=$(rev_list rtl/dpl_cpd.f)
[ -n "$gold" ] || fail "rtl/dpl_cpd.f at $rev lists no file"
headers=$(git ls-tree --name-only "$rev" rtl/ | grep '\.vh$')
for file in $gold $headers; do
  git show "$rev:$file" > "$work/gold/$file" || fail "cannot read $file at $rev"
done
gate=$(tree_list rtl/dpl_cpd.f)

# List the files that are the same at the revision and in the work tree. A
# header can set a module's widths, so none is the same once a header changed.
headers_same=1
for file in $headers; do
  cmp -s "$file" "$work/gold/$file" || headers_same=0
done
same=""
for file in $gold; do
  if [ "$headers_same" = 1 ] && echo "$gate" | grep -qx "$file" && cmp -s "$file" "$work/gold/$file"; then
    same="$same $file"
  fi
done

# Keep an unchanged module as a black box on both sides where every module that
# instantiates it is unchanged too. The inputs of a box are then driven by the
# same registers and ports on both sides.
boxes=""
for file in $same; do
  name=$(basename "$file" .v)
  [ "$name" = "$top" ] && continue
  parents=$(grep -lE "^[[:space:]]*$name([[:space:]]|$)" $gate)
  boxed=1
  for parent in $parents; do
    case "$same " in
      *" $parent "*) ;;
      *) boxed=0 ;;
    esac
  done
  [ "$boxed" = 1 ] && boxes="$boxes $name"
done
for ram in dpl_sram_sp dpl_sram_1r1w; do
  echo "$boxes" | grep -qw "$ram" || fail "$ram or a header changed, so the RAM arrays can't be left as black boxes"
done
echo "cpd-move-equiv: unchanged modules kept as black boxes:$boxes"
box_options=$(for name in $boxes; do printf ' --blackboxed-module %s' "$name"; done)
box_cells=""
for name in $boxes; do
  box_cells="$box_cells t:$name${box_cells:+ %u}"
done

# Write the job, both sides flattened to the top with the same instance names.
# Only the outputs of registers and black boxes and the ports keep their names,
# so only they are matched, because the moved modules build their internal
# nets differently and such a net makes a false cut point. The checker pairs
# the black-box inputs by instance.
gold_files=$(for file in $gold; do printf ' %s/gold/%s' "$work" "$file"; done)
gate_files=$(for file in $gate; do printf ' %s/%s' "$root" "$file"; done)
prepare() {
  echo "prep -top $top"
  echo "memory_map"
  echo "opt_clean"
  echo "select -set keep t:\$*dff* %x:+[Q] w:* %i$box_cells %co1 w:* %i %u x:* %u"
  echo "rename -hide w:* @keep %d"
}
{
  echo "[gold]"
  echo "read_slang -I$work/gold/rtl$gold_files --top $top$box_options"
  prepare
  echo "[gate]"
  echo "read_slang -I$root/rtl$gate_files --top $top$box_options"
  prepare
  echo "[strategy sat]"
  echo "use sat"
  echo "depth 2"
  echo "[strategy sby]"
  echo "use sby"
  echo "depth 2"
  echo "engine smtbmc yices"
} > "$work/move.eqy"

# Prove every partition, and fail on anything but a pass
echo "cpd-move-equiv: running eqy on $jobs jobs, log in $work/eqy.log"
start=$(date +%s)
(cd "$work" && eqy -f -j "$jobs" -d run move.eqy) > "$work/eqy.log" 2>&1
status=$?
seconds=$(($(date +%s) - start))
proved=$(grep -c 'Proved equivalence of partition' "$work/eqy.log")
echo "cpd-move-equiv: $proved partitions proved in $seconds s"
grep -E 'Failed to prove|DONE' "$work/eqy.log"
if [ $status -ne 0 ] || ! grep -q 'DONE (PASS' "$work/eqy.log"; then
  fail "see $work/eqy.log"
fi

# A black box is matched by its instance name, so check that both sides give
# each one the same module and parameters
python3 - "$work/run/gold.il" "$work/run/gate.il" $boxes << 'EOF' || fail "a black box differs between the two sides"
import sys


def boxed_cells(path, names):
    cells = {}
    current = None
    with open(path) as netlist:
        for text in netlist:
            words = text.split()
            if words[:1] == ["cell"]:
                kind = words[1].lstrip("\\")
                current = (kind, words[2]) if kind in names else None
                if current:
                    cells[current] = []
            elif words[:1] == ["parameter"] and current:
                cells[current].append(" ".join(words[1:]))
            elif words[:1] == ["end"]:
                current = None
    return cells


names = set(sys.argv[3:])
gold = boxed_cells(sys.argv[1], names)
gate = boxed_cells(sys.argv[2], names)
for key in sorted(set(gold) | set(gate)):
    if gold.get(key) != gate.get(key):
        print("cpd-move-equiv: black box %s %s differs" % key)
        sys.exit(1)
print("cpd-move-equiv: %d black boxes with the same module and parameters on both sides" % len(gold))
EOF

echo "cpd-move-equiv: passed"
