#!/usr/bin/env python3
"""Run the top-level test suite in parallel."""

import argparse
import os
import re
import shlex
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed

PASS_LINE = re.compile(r"^dpl_tb: PASS\b", re.MULTILINE)
REFUSED_LINE = re.compile(r"^dpl_tb: REFUSED \((.*)\)$", re.MULTILINE)
REFUSED_EXIT = 3
NAME = re.compile(r"^[A-Za-z0-9_.-]+$")
# Known issues may also name draws of the random configurations, random_SEED_INDEX
RANDOM_DRAW = re.compile(r"^random_\d+_\d{3}$")


def read_suite(path):
    cases = []
    problems = []
    names = set()
    with open(path, encoding="utf-8") as suite:
        for number, text in enumerate(suite, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            words = shlex.split(text)
            if len(words) < 2 or not NAME.match(words[0]) or words[0] in names:
                problems.append(f"{path}:{number}: cannot parse '{text}'")
                continue
            names.add(words[0])
            cases.append((words[0], words[1:]))
    return cases, problems


def read_known(path, names):
    known = {}
    problems = []
    if not os.path.exists(path):
        return known, problems
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 1)
            if len(parts) < 2 or (parts[0] not in names and not RANDOM_DRAW.match(parts[0])):
                problems.append(f"{path}:{number}: needs a case of the suite and a reason: '{text}'")
                continue
            known[parts[0]] = parts[1]
    return known, problems


def command_for(words, binary, seed, coverage_dir=None, name=None):
    # Offset the case's seed by the run's seed
    words = list(words)
    if words[0].endswith("Vdpl_tb"):
        words[0] = binary
    if "--seed" in words:
        position = words.index("--seed") + 1
        words[position] = str(int(words[position]) + seed - 1)
    else:
        words += ["--seed", str(seed)]
    case_seed = words[words.index("--seed") + 1]
    words += ["+verilator+rand+reset+2", f"+verilator+seed+{case_seed}"]
    if coverage_dir:
        words.append(f"+verilator+coverage+file+{os.path.join(coverage_dir, name + '.dat')}")
    return words


def run_case(name, command, timeout, log_dir):
    """Run one case; the result is pass, fail or refused, with the reason."""
    start = time.time()
    log_path = os.path.join(log_dir, f"{name}.log")
    with open(log_path, "w", encoding="utf-8") as log:
        log.write(" ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                       start_new_session=True, text=True, errors="replace")
        except OSError as error:
            log.write(f"cannot start: {error}\n")
            return name, "fail", f"cannot start ({error})", time.time() - start, log_path
        try:
            output, _ = process.communicate(timeout=timeout)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            output, _ = process.communicate()
            timed_out = True
        log.write(output)

    elapsed = time.time() - start
    refused = REFUSED_LINE.search(output)
    if timed_out:
        return name, "fail", f"timed out after {timeout} s", elapsed, log_path
    if process.returncode == REFUSED_EXIT and refused:
        return name, "refused", f"refused: {refused.group(1)}", elapsed, log_path
    if process.returncode != 0:
        return name, "fail", f"exit {process.returncode}", elapsed, log_path
    if not PASS_LINE.search(output):
        return name, "fail", "no PASS summary", elapsed, log_path
    return name, "pass", "", elapsed, log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("suite")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", "-j", type=int, default=2)
    parser.add_argument("--timeout", type=float, default=300.0)
    parser.add_argument("--binary", default="obj_dir/Vdpl_tb")
    parser.add_argument("--known", default=None)
    parser.add_argument("--logs", default="build/tests")
    parser.add_argument("--only", default=None, help="run the cases whose name matches this pattern")
    parser.add_argument("--coverage-dir", default=None, help="write each case's coverage file here")
    args = parser.parse_args()

    cases, problems = read_suite(args.suite)
    known_path = args.known or os.path.join(os.path.dirname(args.suite), "known_issues.txt")
    known, known_problems = read_known(known_path, {name for name, _ in cases})
    problems += known_problems
    if args.only:
        cases = [case for case in cases if re.search(args.only, case[0])]
    if not cases:
        problems.append(f"{args.suite}: no case to run")
    if not os.access(args.binary, os.X_OK):
        problems.append(f"harness {args.binary} is missing")
    os.makedirs(args.logs, exist_ok=True)
    if args.coverage_dir:
        os.makedirs(args.coverage_dir, exist_ok=True)

    print(f"suite: {len(cases)} cases, seed {args.seed}, {args.jobs} jobs, {args.timeout:.0f} s each", flush=True)
    passed = failed = known_failed = 0
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_case, name, command_for(words, args.binary, args.seed, args.coverage_dir, name),
                               args.timeout, args.logs)
                   for name, words in cases]
        for future in as_completed(futures):
            name, result, why, elapsed, log_path = future.result()
            if result == "pass":
                passed += 1
                note = " (listed as a known issue, remove it from the list)" if name in known else ""
                print(f"PASS  {name} ({elapsed:.1f} s){note}", flush=True)
            elif name in known:
                known_failed += 1
                print(f"KNOWN {name} ({elapsed:.1f} s): {why}; {known[name]}", flush=True)
            else:
                failed += 1
                label = "REFUSED" if result == "refused" else "FAIL "
                print(f"{label} {name} ({elapsed:.1f} s): {why}, log {log_path}", flush=True)

    for problem in problems:
        failed += 1
        print(f"FAIL  {problem}", flush=True)
    summary = f"{passed} passed, {failed} failed"
    if known_failed:
        summary += f", {known_failed} known"
    print(summary, flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
