#!/usr/bin/env python3
"""Draw and run one-line RTL mutants."""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.csv")
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "waiver", "proof"]

# Suite cases tried, in order, against a unit's mutants
CANDIDATES = {
    "fe": ["geom_early", "roi_layout_04", "disable_mid", "large_roi_back_to_back", "odd_beats_68_bilinear", "req_edges_defects"],
    "dms": ["random_mix_16", "roi_layout_08", "odd_beats_68_edge", "rgb_half_roi", "random_mix_03",
            "reset_mid_edge", "make:dms-unit"],
    "cal": ["cal_grid_half", "cal_grid", "uniform_12_bilinear", "random_mix_14"],
    "pol": ["floor_black", "random_mix_07", "uniform_12_bilinear", "over_full_scale_10", "make:pol-unit"],
    "map": ["random_mix_07", "rgb_malus", "rgb_half_roi", "random_3", "reset_mid",
            "reset_mid_one_cycle"],
    "reg": ["commit_last_line", "geom_short", "reset_mid", "err_resp_mid", "shadow_without_commit"],
    "dma": ["err_resp_mid", "back_to_back", "reset_mid_busy", "throughput_bilinear", "random_mix_08",
            "make:dma-unit"],
    "sts": ["stats_small", "stats_half_odd", "stats_slow_reader", "stats_large", "make:sts-unit"],
}

# Operators, tried in this order on a drawn line
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("ge-to-gt", r">=", ">"),
    ("lt-to-le", r"(?<![<])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![->])>(?![>=])", ">="),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-\[])-(?![-:>])", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("not-dropped", r"!(?!=)", ""),
    ("invert-dropped", r"~", ""),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|sof|eol|eof|last|enable|full|empty|pending|busy|"
    r"pointer|ptr|barrier|start|done|free|idle|select|grant|issue|tag|entry|flush|phase")

SKIP = re.compile(r"^\s*(//|input|output|module|endmodule|parameter|localparam|`|wire\s*\[|reg\s*\[|"
                  r"integer|genvar|for\s*\(|end\b|begin\b|else\s*begin\s*$)")


def unit_files(unit):
    listing = os.path.join(ROOT, "rtl", "dpl_%s.f" % unit)
    with open(listing) as handle:
        return [line.strip() for line in handle if line.strip().endswith(".v")]


def candidate_lines(unit):
    """Every line of the unit that some operator changes, with its kind."""
    found = []
    for path in unit_files(unit):
        with open(os.path.join(ROOT, path)) as handle:
            lines = handle.read().split("\n")
        for number, text in enumerate(lines, start=1):
            if SKIP.match(text) or "assert" in text or "$" in text:
                continue
            code = text.split("//")[0]
            if not any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                continue
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            found.append((path, number, kind, text))
    return found


def mutate(text, seed_index):
    """Apply the first operator that changes the line, starting at a drawn place in the list."""
    code, sep, comment = text.partition("//")
    for step in range(len(OPERATORS)):
        name, pattern, replacement = OPERATORS[(seed_index + step) % len(OPERATORS)]
        if re.search(pattern, code):
            new_code = re.sub(pattern, replacement, code, count=1)
            if new_code != code:
                return name, new_code + sep + comment
    return None, None


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, newline="") as handle:
        return list(csv.DictReader(handle))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        writer.writerows(rows)


def shuf(items, count, seed):
    """Draw with shuf, seeded so that a draw can be repeated."""
    source = os.path.join(ROOT, "build", "mutants", "seed-%d" % seed)
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    text = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(["shuf", "-n", str(count), "--random-source", source],
                            input=text, capture_output=True, text=True, check=True)
    return [items[int(word)] for word in result.stdout.split()]


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    for unit in args.units:
        lines = [entry for entry in candidate_lines(unit) if (entry[0], str(entry[1])) not in taken]
        per_kind = {"control": (args.count + 1) // 2, "data": args.count // 2}
        for kind, count in per_kind.items():
            pool = [entry for entry in lines if entry[2] == kind]
            for path, number, line_kind, text in shuf(pool, count, args.seed + next_id):
                operator, new_text = mutate(text, next_id)
                if operator is None:
                    continue
                rows.append({"id": str(next_id), "unit": unit, "file": path, "line": str(number),
                             "kind": line_kind, "operator": operator, "old": text.strip(),
                             "new": new_text.strip(), "test": CANDIDATES[unit][0], "waiver": ""})
                print("mutants: drew %d %s %s:%d %s" % (next_id, line_kind, path, number, operator))
                next_id += 1
    write_table(rows)


def apply_mutant(row, folder):
    """Lay out a copy of the RTL in folder, beside links to the rest, and change the one line."""
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(folder, "rtl"))
    for name in os.listdir(ROOT):
        if name not in ("rtl", "build", "obj_dir") and not name.startswith("."):
            os.symlink(os.path.join(ROOT, name), os.path.join(folder, name))
    path = os.path.join(folder, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = find_line(lines, row)
    if index is None:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def find_line(lines, row):
    """The drawn line, where edits above it have moved it: the match nearest the recorded number."""
    recorded = int(row["line"]) - 1
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None
    return min(matches, key=lambda index: abs(index - recorded))


def run_proof(target):
    """Run an equivalence proof of a row on the unmutated tree; only a pass counts."""
    try:
        result = subprocess.run(["make", "-s", target], cwd=ROOT, capture_output=True, text=True, timeout=1800)
    except subprocess.TimeoutExpired:
        return "proof-timeout"
    return "proved" if result.returncode == 0 else "proof-failed"


def run_test(folder, command, seed):
    """Run one suite case against the mutant's harness; a failing exit is a kill."""
    words = command.split() + ["+verilator+rand+reset+2", "+verilator+seed+%d" % seed]
    try:
        result = subprocess.run(words, cwd=folder, capture_output=True, text=True, timeout=600)
    except subprocess.TimeoutExpired:
        return "timeout"
    return "killed" if result.returncode != 0 else "survived"


def run_target(folder, target):
    """Run a unit testbench's make target against the mutant's copy of the RTL."""
    try:
        result = subprocess.run(["make", "-s", target, "BUILD=build"], cwd=folder, capture_output=True,
                                text=True, timeout=1200)
    except subprocess.TimeoutExpired:
        return "timeout"
    return "killed" if result.returncode != 0 else "survived"


def run_one(row, suite, search):
    folder = os.path.join(ROOT, "build", "mutants", "m%s" % row["id"])
    if not apply_mutant(row, folder):
        return row, "line-gone"
    build = subprocess.run(["make", "-s", "harness"], cwd=folder, capture_output=True, text=True)
    if build.returncode != 0:
        return row, "no-build"
    tests = [row["test"]] + [name for name in CANDIDATES[row["unit"]] if name != row["test"]]
    verdict = "no-test"
    for name in tests if search else tests[:1]:
        if name.startswith("make:"):
            verdict = run_target(folder, name[len("make:"):])
        else:
            command = suite.get(name)
            if command is None:
                continue
            verdict = run_test(folder, command, int(row["id"]))
        if verdict == "killed":
            row["test"] = name
            break
    if verdict == "survived" and row.get("proof", "").strip():
        verdict = run_proof(row["proof"].strip())
    return row, verdict


def copy(args):
    """Write a row's file as drawn and as mutated, the mutant's module renamed, for an equivalence proof."""
    rows = [row for row in read_table() if row["id"] == args.id]
    if not rows:
        print("mutants: no row %s in the table" % args.id)
        return 1
    row = rows[0]
    with open(os.path.join(ROOT, row["file"])) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() not in (row["old"], row["new"]):
        print("mutants: line %s of %s matches neither side of row %s" % (row["line"], row["file"], row["id"]))
        return 1

    # Write the original line to one copy and the mutated line to the other
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    name = os.path.splitext(os.path.basename(row["file"]))[0]
    os.makedirs(args.out, exist_ok=True)
    for suffix, text in (("", row["old"]), ("_mutant", row["new"])):
        lines[index] = indent + text
        body = "\n".join(lines)
        if suffix:
            body, count = re.subn(r"^module %s\b" % name, "module %s%s" % (name, suffix), body, flags=re.M)
            if count != 1:
                print("mutants: module %s not found in %s" % (name, row["file"]))
                return 1
        with open(os.path.join(args.out, name + suffix + ".v"), "w") as handle:
            handle.write(body)
    print("mutants: row %s written to %s as %s.v and %s_mutant.v" % (row["id"], args.out, name, name))
    return 0


def read_suite():
    suite = {}
    with open(os.path.join(ROOT, "dv", "tests", "suite.txt")) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, command = line.partition(" ")
                suite[name] = command.strip()
    return suite


def run(args):
    table = read_table()
    rows = [row for row in table if (not args.units or row["unit"] in args.units) and
            (not args.ids or row["id"] in args.ids)]
    if not rows:
        print("mutants: no rows to run")
        return 1
    suite = read_suite()
    verdicts = {}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict in pool.map(lambda row: run_one(row, suite, args.search), rows):
            verdicts[row["id"]] = verdict
            print("mutants: %s %s %s:%s %s (%s)" % (row["id"], verdict, row["file"], row["line"],
                                                     row["operator"], row["test"]), flush=True)
    if args.search:
        write_table(table)

    # A survivor passes only with a written waiver, and at most two are waived
    killed = sum(1 for verdict in verdicts.values() if verdict in ("killed", "proved"))
    waived = [row for row in rows if verdicts[row["id"]] == "survived" and row["waiver"].strip()]
    failed = len(verdicts) - killed - len(waived)
    for row in waived:
        print("mutants: %s waived: %s" % (row["id"], row["waiver"]))
    if len([row for row in table if row["waiver"].strip()]) > 2:
        print("mutants: more than two waivers in the table")
        failed += 1
    print("%d passed, %d failed" % (killed + len(waived), failed))
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--units", nargs="+", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--seed", type=int, default=1)
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--units", nargs="*")
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--ids", nargs="*", help="run only these rows")
    run_parser.add_argument("--search", action="store_true",
                            help="try the unit's other cases on a survivor and record the one that kills it")
    copy_parser = sub.add_parser("copy", help="write a row's original and mutated file for a proof")
    copy_parser.add_argument("--id", required=True)
    copy_parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if args.command == "copy":
        return copy(args)
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
