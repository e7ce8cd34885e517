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
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "waiver", "proof"]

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

# The CPD pipelines carry their handshake in ctrl_reg, and its phase arrays hold pixel sums
CPD_CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|sof|eol|eof|last|enable|full|empty|pending|busy|"
    r"pointer|ptr|barrier|start|done|free|idle|select|grant|issue|tag|entry|flush|phase(?!\s*\[)|"
    r"ctrl|aresetn|emit")

# The HDR state is pixel data, so only its handshake, sequencing and bookkeeping words count as control
HDR_CONTROL_WORDS = re.compile(
    r"valid|ready|sof|eol|eof|last|enable|pending|busy|barrier|start|done|idle|issue|tag|flush|phase(?!\s*\[)|"
    r"aresetn|emit|fire|take|\bpop|push(?!_data)|credit|outstanding|restart|count|held|irq|commit|sync|"
    r"state_(reg|next|ok|take|pop)|\bstep_|(proc|tail|replay|input|any|wr|taken|start|done)_step|hold|seen|"
    r"ahead|waiting|room|space|settle|active|in_flight|\bgo\b|head_|beat_reg|wr_en|rd_en|_write\b|\bpass\b|"
    r"tails|lead|oldest|behind|freed|joins|drop|_empty\b")

# Each block's table, unit files, suite and harness, and the suite cases tried, in order, against a
# unit's mutants. A unit's files include the shared modules that it instantiates. A mono suite
# line names its harness, and a CPD suite line holds the options alone.
# With a baseline, a test counts only where it passes on an unmutated copy built beside the mutants.
BLOCKS = {
    "mono": {
        "table": "dv/mutants/table.csv",
        "list": "rtl/dpl_{unit}.f",
        "files": r"\.v$",
        "control": CONTROL_WORDS,
        "suite": "dv/tests/suite.txt",
        "harness": "harness",
        "binary": None,
        "work": "build/mutants",
        "baseline": False,
        "candidates": {
            "fe": ["geom_early", "roi_layout_04", "disable_mid", "large_roi_back_to_back", "odd_beats_68_bilinear",
                   "req_edges_defects"],
            "dms": ["random_mix_16", "roi_layout_08", "odd_beats_68_edge", "rgb_half_roi", "random_mix_03",
                    "reset_mid_edge", "make:dms-unit"],
            "cal": ["cal_grid_half", "cal_grid", "uniform_12_bilinear", "random_mix_14"],
            "pol": ["floor_black", "random_mix_07", "uniform_12_bilinear", "over_full_scale_10", "make:pol-unit"],
            "map": ["random_mix_07", "rgb_malus", "rgb_half_roi", "random_3", "reset_mid", "reset_mid_one_cycle"],
            "reg": ["commit_last_line", "geom_short", "reset_mid", "err_resp_mid", "shadow_without_commit"],
            "dma": ["err_resp_mid", "back_to_back", "reset_mid_busy", "throughput_bilinear", "random_mix_08",
                    "make:dma-unit"],
            "sts": ["stats_small", "stats_half_odd", "stats_slow_reader", "stats_large", "make:sts-unit"],
        },
    },
    "cpd": {
        "table": "dv/cpd/mutants/table.csv",
        "list": "rtl/dpl_cpd.f",
        "files": r"^rtl/dpl_cpd_{unit}(_\w+)?\.v$",
        "shared": {"fe": ["rtl/dpl_geom_check.v"], "reg": ["rtl/dpl_axil_port.v"]},
        "control": CPD_CONTROL_WORDS,
        "suite": "dv/cpd/tests/suite.txt",
        "harness": "cpd-harness",
        "binary": "build/cpd/obj/Vdpl_cpd_tb",
        "work": "build/cpd/mutants",
        "baseline": True,
        "candidates": {
            "fe": ["fault_early", "fault_short", "fault_long", "fault_noeol", "fault_extra", "fault_nosof",
                   "fault_early_line_start", "fault_noeol_mid", "fault_short_super", "fault_long_super",
                   "fault_extra_super", "fault_nosof_super", "disable_mid", "enable_mid", "saturated_patches",
                   "saturated_black", "saturated_black_super", "gain_full_scale_8", "gain_full_scale_10",
                   "size_clamped_small", "odd_beats_bilinear", "reset_mid", "reset_flush_super"],
            "reg": ["commit_last_line", "early_commit", "early_commit_super", "commit_last_line_back_to_back",
                    "disable_mid", "enable_mid", "reset_mid", "reset_mid_super", "reset_flush", "fault_short",
                    "fault_nosof", "bits_reserved", "gain_random", "map_random_bilinear", "saturated_black",
                    "size_clamped_small", "size_clamped_wide"],
            "win": ["make:cpd-win-unit", "odd_beats_bilinear", "size_w68_h9", "phase_3_3", "size_w64_h8_super",
                    "odd_beats_super", "size_w68_h11_super", "latency_bilinear_narrow", "phase_1_1", "phase_3_1",
                    "saturated_patches", "reset_flush", "reset_mid", "out_long_stalls", "pace_random_gaps",
                    "size_w5376_h8"],
            "interp": ["make:cpd-interp-unit", "order_rggb_a", "map_random_bilinear", "map_random_super", "phase_2_1",
                       "phase_1_2", "phase_3_3", "map_repeat", "saturated_patches", "gain_full_scale_12",
                       "size_w68_h9", "odd_beats_super"],
            "stokes": ["make:cpd-interp-unit", "gain_random", "gain_full_scale_12", "gain_full_scale_10",
                       "gain_full_scale_8", "order_grbg_a", "order_bggr_a", "map_random_bilinear",
                       "saturated_patches", "req_malus_5328"],
            "out": ["out_long_stalls", "out_slow_super", "out_long_stalls_super", "pace_random_gaps",
                    "odd_beats_super", "size_w68_h9", "reset_mid", "reset_flush_slow", "latency_super_narrow",
                    "commit_last_line_back_to_back", "disable_mid_super", "perf_bilinear_ready60"],
        },
    },
    "hdr": {
        "table": "dv/hdr/mutants/table.csv",
        "list": "rtl/dpl_hdr_{unit}.f",
        "files": r"\.v$",
        "shared": {"fe": ["rtl/dpl_geom_check.v"], "reg": ["rtl/dpl_axil_port.v"]},
        "control": HDR_CONTROL_WORDS,
        "skip": re.compile(r"^\s*(reg|wire)\s+signed\s*\[[^=]*;"),
        "suite": "dv/hdr/tests/suite.txt",
        "harness": "hdr-harness",
        "build_args": ["BUILD=build"],
        "binary": "build/hdr/obj/Vdpl_hdr_tb",
        "work": "build/mutants/hdr",
        "baseline": True,
        "candidates": {
            "reg": ["commit_sweep", "early_commit", "sync_commit", "restart_layout", "restart_geom", "commit_expo",
                    "commit_gain", "commit_phase", "restart_commit", "restart_write_error", "read_error_mid",
                    "write_error", "tag_bad", "fault_short", "fault_nosof", "reset_one_cycle", "reset_mid_short",
                    "disable_mid", "enable_mid", "out_toggle_mid", "bits_8", "bits_10", "bits_reserved",
                    "black_above_signal", "clip_none", "noise_table_max", "weights_max_cmax0", "ring_0_acts_as_2",
                    "ring_3", "size_clamped_small", "expo_7_acts_as_4", "early_commit_tagged", "commit_sweep_tagged",
                    "latency_narrow"],
            "fe": ["fault_early", "fault_short", "fault_long", "fault_noeol", "fault_extra", "fault_nosof",
                   "fault_early_line0", "early_commit", "early_commit_tagged", "tag_bad", "tag_bad_restart",
                   "tag_lost_frame", "expo_counted_first", "expo_4_tagged", "bits_8", "bits_10", "bits_reserved",
                   "clip_none", "clip_all", "black_above_signal", "flat_full_scale", "out_shift_max", "disable_mid",
                   "enable_mid", "restart_enable", "reset_one_cycle", "reset_mid_short", "size_clamped_small",
                   "size_w68_h9", "phase_1_1", "commit_sweep", "pace_random_gaps"],
            "rd": ["make:hdr-state-unit", "read_error_mid", "read_error_last_row", "mem_stall_ar", "mem_stall_r",
                   "mem_slow_random", "ring_3", "ring_2", "ring_0_acts_as_2", "size_w68_h9", "phase_1_1",
                   "restart_layout", "restart_geom", "reset_flush", "reset_mid", "expo_2_counted", "size_w5324_h8",
                   "size_clamped_small", "latency_narrow", "write_error_restart_frame", "restart_write_error"],
            "norm": ["expo_3_counted", "expo_4_tagged", "noise_table_max", "weights_max_cmax0", "weights_zero",
                     "clip_all", "clip_none", "flat_full_scale", "bits_8", "phase_1_1", "phase_0_1",
                     "expo_2_counted", "out_wide", "black_above_signal"],
            "motion": ["make:hdr-motion-unit", "expo_2_counted", "phase_1_1", "phase_0_1", "phase_1_0",
                       "phase_random_scene", "size_w68_h9", "size_w64_h8", "size_clamped_small", "expo_4_tagged",
                       "latency_narrow", "out_long_stalls", "mem_stall_w", "reset_flush", "pace_random_gaps"],
            "update": ["make:hdr-update-unit", "expo_3_counted", "weights_max_cmax0", "weights_zero",
                       "noise_table_max", "flat_full_scale", "clip_all", "out_wide", "out_shift_max", "bits_8",
                       "expo_4_tagged", "phase_1_1"],
            "wr": ["make:hdr-state-unit", "write_error", "write_error_last_burst", "mem_stall_aw", "mem_stall_w",
                   "mem_stall_b", "mem_slow_random", "ring_3", "size_w68_h9", "phase_1_1",
                   "write_error_restart_frame", "restart_write_error", "reset_flush", "reset_mid", "out_off",
                   "size_w5324_h8", "perf_accept_lat200"],
            "out": ["out_slow", "out_long_stalls", "out_toggle_mid", "out_off", "disable_mid", "enable_mid",
                    "out_wide", "out_shift_max", "pace_random_gaps", "latency_narrow", "reset_mid", "reset_flush",
                    "size_w68_h9", "expo_2_counted", "tag_bad"],
        },
    },
}
BLOCK = BLOCKS["mono"]

SKIP = re.compile(r"^\s*(//|input|output|module|endmodule|parameter|localparam|`|wire\s*\[|reg\s*\[|"
                  r"integer|genvar|for\s*\(|end\b|begin\b|else\s*begin\s*$)")


def unit_files(unit):
    """The unit's own files in the block's list, then the shared modules that the unit instantiates."""
    with open(os.path.join(ROOT, BLOCK["list"].format(unit=unit))) as handle:
        own = [line.strip() for line in handle if re.search(BLOCK["files"].format(unit=unit), line.strip())]
    return own + BLOCK.get("shared", {}).get(unit, [])


def candidate_lines(unit):
    """Every line of the unit that some operator changes, with its kind."""
    found = []
    for path in unit_files(unit):
        with open(os.path.join(ROOT, path)) as handle:
            lines = handle.read().split("\n")
        for number, text in enumerate(lines, start=1):
            if SKIP.match(text) or "assert" in text or "$" in text:
                continue
            if "skip" in BLOCK and BLOCK["skip"].match(text):
                continue
            code = text.split("//")[0]
            if not any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                continue
            kind = "control" if BLOCK["control"].search(code) else "data"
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
    table = os.path.join(ROOT, BLOCK["table"])
    if not os.path.exists(table):
        return []
    with open(table, newline="") as handle:
        return list(csv.DictReader(handle))


def write_table(rows):
    table = os.path.join(ROOT, BLOCK["table"])
    os.makedirs(os.path.dirname(table), exist_ok=True)
    with open(table, "w", newline="") as handle:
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


def share_rows(pools, total):
    """Split a total over the units in proportion to their candidate lines, largest remainders first.

    Control rows take half the total, rounded up, spread half per unit with the odd ones going to the
    units whose lines are most often control.
    """
    sizes = {unit: len(lines) for unit, lines in pools.items()}
    whole = sum(sizes.values())
    counts = {unit: total * size // whole for unit, size in sizes.items()}
    order = sorted(pools, key=lambda unit: (-(total * sizes[unit] % whole), list(pools).index(unit)))
    for unit in order[:total - sum(counts.values())]:
        counts[unit] += 1

    control_lines = {unit: sum(1 for entry in lines if entry[2] == "control") for unit, lines in pools.items()}
    control = {unit: min(counts[unit] // 2, control_lines[unit]) for unit in pools}
    wanted = (total + 1) // 2
    order = sorted(pools, key=lambda unit: -control_lines[unit] / max(sizes[unit], 1))
    while sum(control.values()) < wanted:
        spare = [unit for unit in order if control[unit] < min(counts[unit], control_lines[unit])]
        if not spare:
            break
        odd = [unit for unit in spare if counts[unit] - 2 * control[unit] > 0]
        control[(odd or spare)[0]] += 1
    return {unit: {"control": control[unit], "data": counts[unit] - control[unit]} for unit in pools}


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    for unit in args.units:
        if unit not in BLOCK["candidates"]:
            print("mutants: no unit %s in this block" % unit)
            return 1
    pools = {unit: [entry for entry in candidate_lines(unit) if (entry[0], str(entry[1])) not in taken]
             for unit in args.units}
    if args.total is not None:
        plan = share_rows(pools, args.total)
        for unit in args.units:
            print("mutants: %s has %d candidate lines, drawing %d control and %d data" %
                  (unit, len(pools[unit]), plan[unit]["control"], plan[unit]["data"]))
    for unit in args.units:
        lines = pools[unit]
        if args.total is not None:
            per_kind = plan[unit]
        else:
            control = (args.count + 1) // 2 if args.control is None else args.control
            per_kind = {"control": control, "data": args.count - control}
        for kind, count in per_kind.items():
            pool = [entry for entry in lines if entry[2] == kind]
            for path, number, line_kind, text in shuf(pool, count, args.seed + next_id):
                operator, new_text = mutate(text, next_id)
                if operator is None:
                    continue
                rows.append({"id": str(next_id), "unit": unit, "file": path, "line": str(number),
                             "kind": line_kind, "operator": operator, "old": text.strip(),
                             "new": new_text.strip(), "test": BLOCK["candidates"][unit][0], "waiver": ""})
                print("mutants: drew %d %s %s:%d %s" % (next_id, line_kind, path, number, operator))
                next_id += 1
    write_table(rows)
    return 0


def apply_mutant(row, folder):
    """Lay out a copy of the RTL in folder, beside links to the rest, and change the one line, if any."""
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(folder, "rtl"))
    for name in os.listdir(ROOT):
        if name not in ("rtl", "build", "obj_dir") and not name.startswith("."):
            os.symlink(os.path.join(ROOT, name), os.path.join(folder, name))
    if row is None:
        return True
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


def case_command(words, row_id):
    """The case as the block's suite runner starts it, from random register contents."""
    if BLOCK["binary"] is None:
        return words + ["+verilator+rand+reset+2", "+verilator+seed+%s" % row_id]
    if "--seed" not in words:
        words = words + ["--seed", "1"]
    seed = words[words.index("--seed") + 1]
    return [BLOCK["binary"]] + words + ["+verilator+rand+reset+2", "+verilator+seed+%s" % seed]


def run_test(folder, name, command):
    """Run one suite case against the mutant's harness, logged in its folder; a failing exit is a kill.

    A refused case or a bad command line checks nothing, so it is no kill.
    """
    try:
        result = subprocess.run(command, cwd=folder, capture_output=True, text=True, timeout=600)
    except subprocess.TimeoutExpired:
        return "timeout"
    with open(os.path.join(folder, name + ".log"), "w") as log:
        log.write(result.stdout + result.stderr)
    if re.search(r": (REFUSED \(|FAIL \(bad command line\))", result.stdout):
        return "not-run"
    return "killed" if result.returncode != 0 else "survived"


def run_target(folder, target):
    """Run a unit testbench's make target against the mutant's copy of the RTL."""
    try:
        result = subprocess.run(["make", "-s", target, "BUILD=build"], cwd=folder, capture_output=True,
                                text=True, timeout=1200)
    except subprocess.TimeoutExpired:
        return "timeout"
    with open(os.path.join(folder, target + ".log"), "w") as log:
        log.write(result.stdout + result.stderr)
    return "killed" if result.returncode != 0 else "survived"


def run_named(folder, name, suite, row_id):
    """Run a suite case or a make target by its table name; None if the suite has no such case."""
    if name.startswith("make:"):
        return run_target(folder, name[len("make:"):])
    if name not in suite:
        return None
    return run_test(folder, name, case_command(suite[name], row_id))


def run_baseline(names, suite, jobs):
    """Build the unmutated copy and run each test on it; only a test that passes there can kill."""
    folder = os.path.join(ROOT, BLOCK["work"], "base")
    apply_mutant(None, folder)
    build = subprocess.run(["make", "-s", BLOCK["harness"]] + BLOCK.get("build_args", []), cwd=folder,
                           capture_output=True, text=True)
    if build.returncode != 0:
        print("mutants: the unmutated copy does not build")
        return {}
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        verdicts = dict(zip(names, pool.map(lambda name: run_named(folder, name, suite, "0"), names)))
    for name in names:
        if verdicts[name] not in ("survived", None):
            print("mutants: %s fails without a mutant (%s), so it kills nothing" % (name, verdicts[name]))
    return {name: verdict == "survived" for name, verdict in verdicts.items()}


def run_one(row, suite, search, usable):
    folder = os.path.join(ROOT, BLOCK["work"], "m%s" % row["id"])
    if not apply_mutant(row, folder):
        return row, "line-gone"
    build = subprocess.run(["make", "-s", BLOCK["harness"]] + BLOCK.get("build_args", []), cwd=folder,
                           capture_output=True, text=True)
    if build.returncode != 0:
        return row, "no-build"
    tests = [row["test"]] + [name for name in BLOCK["candidates"][row["unit"]] if name != row["test"]]
    verdict = "no-test"
    for name in tests if search else tests[:1]:
        if usable is not None and not usable.get(name):
            verdict = "base-fails" if name in usable else verdict
            continue
        result = run_named(folder, name, suite, row["id"])
        if result is None:
            continue
        verdict = result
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


def listing(args):
    """Print each row with where its line now stands, changing nothing."""
    suite = read_suite()
    gone = 0
    for row in read_table():
        with open(os.path.join(ROOT, row["file"])) as handle:
            index = find_line(handle.read().split("\n"), row)
        where = "gone" if index is None else "%d" % (index + 1)
        gone += index is None
        test = row["test"]
        if not test.startswith("make:") and test not in suite:
            test += " (not in the suite)"
        print("%s %s %s %s:%s now %s %s %s" % (row["id"], row["unit"], row["kind"], row["file"], row["line"],
                                               where, row["operator"], test))
    return 1 if gone else 0


def read_suite():
    """The suite's cases as word lists, leaving out the known issues, which fail without a mutant."""
    path = os.path.join(ROOT, BLOCK["suite"])
    suite = {}
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, command = line.partition(" ")
                suite[name] = command.split()
    known = os.path.join(os.path.dirname(path), "known_issues.txt")
    if os.path.exists(known):
        with open(known) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    suite.pop(line.split()[0], None)
    return suite


def run(args):
    table = read_table()
    rows = [row for row in table if (not args.units or row["unit"] in args.units) and
            (not args.ids or row["id"] in args.ids)]
    if not rows:
        print("mutants: no rows to run")
        return 1
    suite = read_suite()
    usable = None
    if BLOCK["baseline"]:
        names = sorted({row["test"] for row in rows} |
                       {name for row in rows for name in BLOCK["candidates"][row["unit"]] if args.search})
        print("mutants: running %d tests on the unmutated copy" % len(names), flush=True)
        usable = run_baseline(names, suite, args.jobs)
    verdicts = {}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict in pool.map(lambda row: run_one(row, suite, args.search, usable), rows):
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
    global BLOCK
    parser = argparse.ArgumentParser(description=__doc__)
    block = argparse.ArgumentParser(add_help=False)
    block.add_argument("--block", choices=sorted(BLOCKS), default="mono")
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw", parents=[block])
    draw_parser.add_argument("--units", nargs="+", required=True)
    size = draw_parser.add_mutually_exclusive_group(required=True)
    size.add_argument("--count", type=int, help="rows per unit")
    size.add_argument("--total", type=int, help="rows over all the units, in proportion to their candidate lines")
    draw_parser.add_argument("--control", type=int, help="control rows per unit (default: half, rounded up)")
    draw_parser.add_argument("--seed", type=int, default=1)
    run_parser = sub.add_parser("run", parents=[block])
    run_parser.add_argument("--units", nargs="*")
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--ids", nargs="*", help="run only these rows")
    run_parser.add_argument("--search", action="store_true",
                            help="try the unit's other cases on a survivor and record the one that kills it")
    run_parser.add_argument("--work", help="folder of the mutated copies (default: the block's own)")
    sub.add_parser("list", parents=[block], help="print each row and where its line now stands")
    copy_parser = sub.add_parser("copy", parents=[block], help="write a row's original and mutated file for a proof")
    copy_parser.add_argument("--id", required=True)
    copy_parser.add_argument("--out", required=True)
    args = parser.parse_args()
    BLOCK = BLOCKS[args.block]
    if getattr(args, "work", None):
        BLOCK["work"] = args.work
    if args.command == "list":
        return listing(args)
    if args.command == "copy":
        return copy(args)
    if args.command == "draw":
        return draw(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
