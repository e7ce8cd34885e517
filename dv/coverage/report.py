#!/usr/bin/env python3
"""Check line, branch and cover-point coverage of the RTL against the test plan."""

import argparse
import os
import re
import sys
from collections import defaultdict

TARGET = 90.0
SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed(?:, (\d+) known)?$", re.MULTILINE)
PLAN_ROW = re.compile(r"^\s*\* - ``(c_\w+)``\s*$")
PLAN_COUNT = re.compile(r"^\s*- (\d+)\s*$")
DATA_LINE = re.compile(r"^C '(.*)' (\d+)$")


class Checks:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def record(self, ok, text):
        if ok:
            self.passed += 1
            print(f"PASS  {text}", flush=True)
        else:
            self.failed += 1
            print(f"FAIL  {text}", flush=True)


def read_points(path):
    # Split each record into its key and value fields
    points = []
    problems = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = DATA_LINE.match(text)
            if not match:
                problems.append(f"{path}:{number}: cannot parse '{text[:80]}'")
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                key, _, value = item.partition("\x02")
                fields[key] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points, problems


def point_lines(point):
    # Take the lines a point spans, or its own line
    lines = set()
    for part in point.get("S", "").split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        if first.isdigit() and (not last or last.isdigit()):
            lines.update(range(int(first), int(last or first) + 1))
    if not lines and point.get("l", "").isdigit():
        lines.add(int(point["l"]))
    return lines


def read_units(top_list):
    # Map each RTL file to the file list that builds its unit
    units = {}
    folder = os.path.dirname(top_list)
    top_name = os.path.basename(top_list)[: -len(".f")]
    # A block's own files listed in its top list take their unit from the name (dpl_cpd_fe_cond.v is fe)
    own_prefix = top_name + "_"

    built = set()
    shared = set()

    def walk(path, unit):
        with open(path, encoding="utf-8") as listing:
            for text in listing:
                text = text.strip()
                if not text or text.startswith("//") or text.startswith("#") or text.startswith("+"):
                    continue
                if text.startswith("-f"):
                    child = text.split(None, 1)[1]
                    name = os.path.basename(child)[: -len(".f")]
                    walk(child, name.replace("dpl_", "") if name != "dpl_top" else "top")
                else:
                    file_name = os.path.normpath(text)
                    base = os.path.basename(file_name)[: -len(".v")]
                    if path == top_list and base.startswith(own_prefix):
                        units[file_name] = base[len(own_prefix):].split("_")[0]
                    else:
                        units[file_name] = unit
                    if path != top_list:
                        shared.add(file_name)
                    built.add(file_name)

    walk(top_list, "top")
    for name in sorted(os.listdir(folder)):
        if name.endswith(".f") and name != os.path.basename(top_list):
            unit = name[: -len(".f")].replace("dpl_", "")
            with open(os.path.join(folder, name), encoding="utf-8") as listing:
                for text in listing:
                    text = text.strip()
                    if text.endswith(".v") and not text.startswith("-"):
                        units.setdefault(os.path.normpath(text), unit)
    return units, built, shared


def instantiated(module, files):
    # Look for an instance of the module in the other files
    pattern = re.compile(rf"^\s*{re.escape(module)}\s*(#|\w)", re.MULTILINE)
    for file_name in files:
        with open(file_name, encoding="utf-8") as source:
            if pattern.search(source.read()):
                return True
    return False


def read_exclusions(path, checks):
    # Each line names a file, a line range or a pattern, and a reason
    exclusions = []
    if not os.path.exists(path):
        checks.record(False, f"exclusion list {path} is missing")
        return exclusions
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split(None, 2)
            where = f"{path}:{number}"
            if len(words) < 3 or not words[2].strip():
                checks.record(False, f"{where}: needs a file, a line range or re:PATTERN, and a reason")
                continue
            file_name, scope, reason = words
            if scope.startswith("re:"):
                try:
                    exclusions.append((where, file_name, None, re.compile(scope[3:]), reason))
                except re.error as error:
                    checks.record(False, f"{where}: bad pattern ({error})")
                continue
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", scope)
            if not match:
                checks.record(False, f"{where}: cannot parse the line range '{scope}'")
                continue
            first = int(match.group(1))
            last = int(match.group(2) or first)
            exclusions.append((where, file_name, range(first, last + 1), None, reason))
    return exclusions


def read_plan(path, checks):
    # Take cover point names and their point counts from the plan's table
    plan = {}
    if not os.path.exists(path):
        checks.record(False, f"test plan {path} is missing")
        return plan
    with open(path, encoding="utf-8") as document:
        rows = document.read().splitlines()
    for index, text in enumerate(rows):
        match = PLAN_ROW.match(text)
        if not match:
            continue
        count = PLAN_COUNT.match(rows[index + 1]) if index + 1 < len(rows) else None
        if not count:
            checks.record(False, f"{path}:{index + 2}: cover point {match.group(1)} needs a point count")
            continue
        plan[match.group(1)] = int(count.group(1))
    if not plan:
        checks.record(False, f"{path}: no cover point found")
    return plan


def check_tallies(tallies, data_dir, log_dir, cover_page, checks):
    # Compare a cover point's count in each case with the count that the case's log prints
    # A harness that writes its coverage file after freeing the model writes stale counters, and this
    # catches it, since no other check can tell a stale count from a real one.
    data_files = sorted(name for name in os.listdir(data_dir) if name.endswith(".dat")) \
        if os.path.isdir(data_dir) else []
    checks.record(bool(data_files), f"{len(data_files)} case coverage files in {data_dir}")
    for tally in tallies:
        name, _, pattern = tally.partition("=")
        try:
            expression = re.compile(pattern, re.MULTILINE)
        except re.error as error:
            checks.record(False, f"--tally {tally}: bad pattern ({error})")
            continue
        mismatched = []
        for data_name in data_files:
            case = data_name[: -len(".dat")]
            points, problems = read_points(os.path.join(data_dir, data_name))
            counted = sum(point["count"] for point in points
                          if point.get("page") == cover_page and point.get("o") == name)
            try:
                with open(os.path.join(log_dir, case + ".log"), encoding="utf-8", errors="replace") as log:
                    match = expression.search(log.read())
            except OSError:
                match = None
            if problems or not match or int(match.group(1)) != counted:
                mismatched.append(f"{case} ({counted} against {match.group(1) if match else 'no count in its log'})")
        checks.record(bool(data_files) and not mismatched,
                      f"{name} agrees with the case logs in {len(data_files) - len(mismatched)} of {len(data_files)} cases"
                      + (f", not in {', '.join(mismatched[:4])}" if mismatched else ""))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True)
    parser.add_argument("--suite-log", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--top-list", default="rtl/dpl_top.f")
    parser.add_argument("--uncovered", default=None, help="write the uncovered lines and branches here")
    parser.add_argument("--cover-module", default="dpl_cover", help="module that holds the plan's cover points")
    parser.add_argument("--listed-only", action="store_true",
                        help="measure only the files of the top list, and the shared ones that the block instantiates")
    parser.add_argument("--skip-list", action="append", default=[],
                        help="leave out the files named directly in this list (another block's)")
    parser.add_argument("--tally", action="append", default=[],
                        help="POINT=PATTERN: the point's count in each case file equals the number PATTERN takes from its log")
    parser.add_argument("--case-data", default=None, help="folder of the per-case coverage files, for --tally")
    parser.add_argument("--case-logs", default=None, help="folder of the per-case logs, for --tally")
    args = parser.parse_args()
    checks = Checks()
    cover_page = f"v_user/{args.cover_module}"

    # Read the suite's own result
    print(f"coverage: reading {args.suite_log}", flush=True)
    try:
        with open(args.suite_log, encoding="utf-8", errors="replace") as log:
            summaries = SUMMARY.findall(log.read())
        if summaries:
            passed, failed, known = summaries[-1]
            checks.record(int(failed) == 0, f"suite ran: {passed} passed, {failed} failed, {known or 0} known")
        else:
            checks.record(False, f"{args.suite_log} has no suite summary")
    except OSError as error:
        checks.record(False, f"cannot read the suite log ({error})")

    # Read the merged coverage data
    print(f"coverage: reading {args.data}", flush=True)
    try:
        points, problems = read_points(args.data)
    except OSError as error:
        checks.record(False, f"cannot read coverage data ({error})")
        points, problems = [], []
    for problem in problems:
        checks.record(False, problem)
    checks.record(bool(points), f"{len(points)} coverage points read")

    # Sum code points over instances, keeping RTL files only
    rtl_root = os.path.normpath(args.rtl)
    code = defaultdict(int)
    measured = set()
    spans = {}
    covers = defaultdict(int)
    for point in points:
        kind = point.get("t", "")
        page = point.get("page", "")
        if page == cover_page:
            covers[(point.get("h", ""), point.get("o", ""))] += point["count"]
            continue
        if kind not in ("line", "branch") and not page.startswith(("v_line", "v_branch")):
            continue
        file_name = os.path.normpath(point.get("f", ""))
        if os.path.dirname(file_name) != rtl_root:
            continue
        kind = "branch" if page.startswith("v_branch") or kind == "branch" else "line"
        measured.add(file_name)
        key = (file_name, kind, point.get("l", ""), point.get("n", ""), point.get("o", ""))
        code[key] += point["count"]
        spans.setdefault(key, set()).update(point_lines(point))

    # Read the source text for pattern exclusions
    sources = {}
    for file_name in {key[0] for key in code}:
        try:
            with open(file_name, encoding="utf-8") as source:
                sources[file_name] = source.read().splitlines()
        except OSError as error:
            checks.record(False, f"cannot read {file_name} ({error})")
            sources[file_name] = []

    exclusions = read_exclusions(args.exclusions, checks)
    print(f"coverage: {len(exclusions)} exclusions in {args.exclusions}", flush=True)
    for where, file_name, lines, pattern, reason in exclusions:
        scope = f"re:{pattern.pattern}" if pattern is not None else f"{lines.start}-{lines.stop - 1}"
        print(f"  {file_name} {scope}: {reason}", flush=True)
    used = set()

    def excluded(file_name, line):
        for where, name, lines, pattern, _ in exclusions:
            if os.path.normpath(name) != file_name:
                continue
            if lines is not None and line in lines:
                used.add(where)
                return True
            text = sources[file_name][line - 1] if 0 < line <= len(sources[file_name]) else ""
            if pattern is not None and pattern.search(text):
                used.add(where)
                return True
        return False

    # Count lines: a line is covered when every point on it was reached
    # Count branches: every arm of an if or case is one branch, covered when reached
    line_state = defaultdict(dict)
    branch_state = defaultdict(list)
    for key, count in code.items():
        file_name, kind, line, _, comment = key
        if kind == "line":
            for number in spans[key]:
                if excluded(file_name, number):
                    continue
                line_state[file_name][number] = line_state[file_name].get(number, True) and count > 0
        else:
            number = int(line) if line.isdigit() else 0
            if not excluded(file_name, number):
                branch_state[file_name].append((number, comment, count > 0))
    for where, *_ in exclusions:
        checks.record(where in used, f"{where}: exclusion matches a measured line")

    # Gather figures per file and per unit
    units, built, shared = read_units(args.top_list)
    rtl_files = sorted(os.path.join(rtl_root, name) for name in os.listdir(rtl_root) if name.endswith(".v"))
    skipped = set()

    # Skip every file of another block's list, with the lists that it includes
    def skip(listing):
        try:
            with open(listing, encoding="utf-8") as names:
                for text in names:
                    text = text.strip()
                    if text.startswith("-f"):
                        skip(text.split(None, 1)[1])
                    elif text.endswith(".v") and not text.startswith("-"):
                        skipped.add(os.path.normpath(text))
        except OSError as error:
            checks.record(False, f"cannot read {listing} ({error})")

    for listing in args.skip_list:
        skip(listing)
    rtl_files = [file_name for file_name in rtl_files if file_name not in skipped or file_name in built]
    if args.listed_only:
        rtl_files = [file_name for file_name in rtl_files if file_name in built]
        own = [file_name for file_name in rtl_files if file_name not in shared]
        for file_name in [name for name in rtl_files if name in shared and name not in measured]:
            module = os.path.basename(file_name)[: -len(".v")]
            if not instantiated(module, [name for name in rtl_files if name != file_name]):
                print(f"coverage: {file_name} is in the list but no file of the block instantiates it", flush=True)
                rtl_files.remove(file_name)
        checks.record(bool(own), f"{len(own)} files of the block's own list in {args.top_list}")
    unit_figures = defaultdict(lambda: [0, 0, 0, 0])
    rows = []
    uncovered = []
    for file_name in rtl_files:
        unit = units.get(file_name, "unlisted")
        lines = line_state.get(file_name, {})
        branches = branch_state.get(file_name, [])
        if file_name not in built:
            rows.append((unit, file_name, None))
            continue
        line_hit = sum(1 for state in lines.values() if state)
        branch_hit = sum(1 for _, _, state in branches if state)
        figures = unit_figures[unit]
        figures[0] += line_hit
        figures[1] += len(lines)
        figures[2] += branch_hit
        figures[3] += len(branches)
        rows.append((unit, file_name, (line_hit, len(lines), branch_hit, len(branches))))
        uncovered += [f"{file_name}:{number} line" for number, state in sorted(lines.items()) if not state]
        uncovered += [f"{file_name}:{number} branch {comment}" for number, comment, state in sorted(branches)
                      if not state]

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"\n{'unit':<8} {'file':<28} {'lines':>16} {'branches':>16}")
    for unit, file_name, figures in sorted(rows):
        if figures is None:
            print(f"{unit:<8} {os.path.basename(file_name):<28} {'not in the top':>16} {'not in the top':>16}")
            continue
        line_hit, line_total, branch_hit, branch_total = figures
        print(f"{unit:<8} {os.path.basename(file_name):<28} {line_hit:>5}/{line_total:<5} {percent(line_hit, line_total):5.1f}%"
              f" {branch_hit:>5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")
    print(f"\n{'unit':<8} {'lines':>18} {'branches':>18}")
    totals = [0, 0, 0, 0]
    for unit in sorted(unit_figures):
        figures = unit_figures[unit]
        totals = [a + b for a, b in zip(totals, figures)]
        print(f"{unit:<8} {figures[0]:>6}/{figures[1]:<6} {percent(figures[0], figures[1]):5.1f}%"
              f" {figures[2]:>6}/{figures[3]:<6} {percent(figures[2], figures[3]):5.1f}%")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    print(f"{'total':<8} {totals[0]:>6}/{totals[1]:<6} {line_total:5.1f}% {totals[2]:>6}/{totals[3]:<6} {branch_total:5.1f}%\n")

    if args.uncovered:
        with open(args.uncovered, "w", encoding="utf-8") as listing:
            listing.write("\n".join(uncovered) + "\n")

    # Every RTL file must be in the measured build
    # A file of wiring alone (continuous assignments and instances) has no line or branch point.
    for unit, file_name, figures in sorted(rows):
        if figures is None:
            checks.record(False, f"{file_name} ({unit}) is not in the top's build, so it is not measured")
        elif file_name not in measured:
            with open(file_name, encoding="utf-8") as source:
                procedural = re.search(r"^\s*(always|function|initial)\b", source.read(), re.MULTILINE)
            checks.record(not procedural, f"{file_name} ({unit}) has no line or branch point"
                          + (" but holds procedural code" if procedural else " (wiring only)"))
    checks.record(all(figures is not None for _, _, figures in rows), "every RTL file is in the measured build")
    checks.record(totals[1] > 0 and line_total >= TARGET, f"line coverage {line_total:.1f}% (target {TARGET:.0f}%)")
    checks.record(totals[3] > 0 and branch_total >= TARGET,
                  f"branch coverage {branch_total:.1f}% (target {TARGET:.0f}%)")

    # Every cover point of the plan must be hit
    plan = read_plan(args.plan, checks)
    # A plan row of several points matches the names that add a number to it
    labels = defaultdict(list)
    for (hierarchy, name), count in covers.items():
        labels[re.sub(r"_\d+$", "", name) if re.sub(r"_\d+$", "", name) in plan else name].append(
            (hierarchy, name, count))
    checks.record(bool(covers), f"{len(covers)} cover points of {cover_page} read")
    for name, expected in sorted(plan.items()):
        found = labels.get(name, [])
        missed = [label for _, label, count in found if count == 0]
        hits = sum(count for _, _, count in found)
        ok = len(found) == expected and not missed
        detail = f"{len(found)} of {expected} points, {hits} hits"
        if missed:
            detail += f", missed {', '.join(sorted(missed)[:6])}"
        checks.record(ok, f"cover {name}: {detail}")
    for name in sorted(set(labels) - set(plan)):
        checks.record(False, f"cover {name} is measured but not in the test plan")

    if args.tally:
        print(f"coverage: comparing counts with the case logs in {args.case_logs}", flush=True)
        check_tallies(args.tally, args.case_data or "", args.case_logs or "", cover_page, checks)

    print(f"{checks.passed} passed, {checks.failed} failed", flush=True)
    return 1 if checks.failed else 0


if __name__ == "__main__":
    sys.exit(main())
