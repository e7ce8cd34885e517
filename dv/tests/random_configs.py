#!/usr/bin/env python3
"""Draw random harness configurations from a seed and run them in parallel."""

import argparse
import os
import random
import shlex
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_suite import RANDOM_DRAW, command_for, read_known, read_suite, run_case  # noqa: E402

FORMATS = ["s0", "s1", "s2", "dolp8", "dolp16", "aolp8", "aolp16", "rgb"]
FORMAT_BYTES = {"dolp8": 1, "aolp8": 1, "rgb": 4}
SCENES = ["malus", "edges", "uniform", "gratings", "random"]
DEFECT_LISTS = ["random", "unsorted", "cluster", "beat", "edges", "rowstart"]
FAULTS = ["short", "long", "noeol", "early", "extra", "nosof"]
EVENTS = ["fault", "err-resp", "commit-last-line", "write-no-commit", "reset-mid", "disable-mid"]

# Simulator speed is about 8,000 cycles a second; budgets are in cycles
BUDGET = {"short": 60000, "full": 600000}
STATS_READ_CYCLES = 60000
WRITE_CYCLES = 6


def draw_width(rng):
    kind = rng.random()
    if kind < 0.1:
        return rng.choice([64, 68, 5324, 5328, 5376])
    if kind < 0.65:
        return 4 * rng.randint(16, 128)
    if kind < 0.9:
        return 4 * rng.randint(129, 512)
    return 4 * rng.randint(513, 1344)


def draw_height(rng):
    kind = rng.random()
    if kind < 0.7:
        return rng.randint(8, 40)
    if kind < 0.92:
        return rng.randint(41, 256)
    return rng.randint(257, 8192)


def min_bursts(width, height, planes, half):
    # A burst holds at most 512 bytes of one line
    wout, hout = (width // 2, height // 2) if half else (width, height)
    per_line = sum((wout * FORMAT_BYTES.get(plane, 2) + 511) // 512 for plane in planes)
    return per_line * hout


def draw(rng, mode, side):
    """Return the option list of one configuration and its estimated cycles."""
    c = {}
    c["scene"] = rng.choice(SCENES)
    c["w"] = width = draw_width(rng)
    c["h"] = height = draw_height(rng)
    c["bits"] = rng.choice([8, 10, 12])
    mosaic = [0, 45, 90, 135]
    rng.shuffle(mosaic)
    c["mosaic"] = ",".join(map(str, mosaic))
    dms = rng.choice(["bilinear", "edge", "super"])
    c["dms"] = dms
    half = dms == "super" and rng.random() < 0.5
    # Set HALF in the other modes too, where it must be ignored; the side stream keeps each seed's
    # earlier draws as they were
    ignored_half = dms != "super" and side.random() < 0.3
    planes = [] if rng.random() < 0.04 else [rng.choice(FORMATS) for _ in range(rng.randint(1, 5))]
    if planes:
        c["planes"] = ",".join(planes)
    c["mem-accept"] = rng.choice([0.1, 0.3, 0.6, 0.9, 1.0])
    low = rng.choice([1, 10, 50, 150])
    c["resp-lat"] = f"{low},{low + rng.choice([0, 20, 200])}"
    if rng.random() < 0.5:
        c["roi"] = f"{rng.choice([rng.randint(0, 7), rng.randint(0, width - 1)])}," \
                   f"{rng.choice([rng.randint(0, 3), rng.randint(0, height - 1)])}"
    if rng.random() < 0.3:
        c["defects"] = rng.randint(1, min(4096, width * height // 16))
        c["defect-list"] = rng.choice(DEFECT_LISTS)
        if rng.random() < 0.3:
            c["dpc"] = rng.choice(["static", "dynamic", "both"])
        if rng.random() < 0.4:
            c["dpc-thresh"] = f"{rng.randint(0, 400)},{rng.randint(0, 400)}"
        if rng.random() < 0.1:
            c["defect-count"] = rng.randint(c["defects"], 8191)
    if rng.random() < 0.2:
        c["cal"] = f"{rng.randint(2, 33)},{rng.randint(2, 33)},{rng.randint(32, 256)}"
    stats = rng.random() < 0.2
    if rng.random() < 0.25:
        c["noise"] = rng.choice([1, 2, 4])
    if rng.random() < 0.2:
        c["black"] = ",".join(str(rng.randint(0, 100)) for _ in range(4))
    if rng.random() < 0.15:
        c["floor"] = rng.choice([400, 800, 2000])
    if rng.random() < 0.1:
        c["over"] = rng.randint(1, 60)
    c["pace"] = rng.choice([1.0, 1.0, 0.75, 0.5])
    if rng.random() < 0.3:
        c["hblank"] = rng.choice([0, 8, 40])
    if rng.random() < 0.3:
        c["vblank"] = rng.choice([0, 5, 400])
    if "rgb" in planes:
        c["tone"] = rng.choice(["ramp", "falling", "random"])
        c["gain"] = rng.randint(0, 255)
        c["map-shift"] = rng.randint(0, 15)
    if dms == "edge" and rng.random() < 0.3:
        c["dms-ratio"] = rng.randint(0, 255)
    if rng.random() < 0.1:
        c["burst-age"] = rng.randint(16, 255)
    frames = rng.randint(1, 3 if mode == "short" else 4)

    # At most one mid-run event, drawn only where it can be checked
    flags = []
    event = rng.choice(EVENTS + [None] * 4)
    if event == "fault":
        fault = rng.choice(FAULTS)
        c["fault"] = fault
        frames = max(frames, 3 if fault == "nosof" else 2)
        if rng.random() < 0.3:
            c["fault-line"] = rng.randint(0, height - 1)
        beats = width // 4
        if fault in ("short", "early") and beats > 1 and rng.random() < 0.3:
            c["fault-beats"] = rng.randint(1, beats - 1)
        if fault in ("long", "noeol") and rng.random() < 0.3:
            c["fault-beats"] = rng.randint(beats + 1, beats + 8)
    elif event == "err-resp" and planes:
        frames = max(frames, 2)
        bursts = min_bursts(width, height, planes, half)
        c["err-resp"] = f"{rng.randint(1, min(frames, 3))}:{rng.randint(0, min(bursts - 1, 20))}"
    elif event == "commit-last-line":
        frames = max(frames, 2)
        flags.append("--commit-last-line")
        if rng.random() < 0.3:
            c["roi-change"] = f"{rng.randint(0, width - 1)},{rng.randint(0, height - 1)}"
    elif event in ("write-no-commit", "disable-mid"):
        frames = max(frames, 2)
        flags.append("--" + event)
    elif event == "reset-mid":
        frames = max(frames, 2)
        if rng.random() < 0.3:
            # Reset a set time after frame 0's last beat, inside the vertical blanking
            c["reset-drain"] = rng.randint(0, 300)
            c["vblank"] = c["reset-drain"] + 100
        else:
            flags.append("--reset-mid")
        if rng.random() < 0.3:
            c["reset-cycles"] = rng.randint(1, 8)
    c["frames"] = frames
    if half or ignored_half:
        flags.append("--half")
    if stats:
        flags.append("--stats")
    if not planes:
        flags.append("--no-planes")
    c["seed"] = rng.randint(1, 99999)

    # Estimate the run's length from the input and the memory it writes
    beats = width // 4 * height * frames
    out_bytes = 4 * sum(FORMAT_BYTES.get(plane, 2) for plane in planes) / (4 if half else 1)
    cycles = max(beats / c["pace"], beats * out_bytes / (32 * c["mem-accept"]))
    cycles += frames * (3 * width // 4 + 400 + c.get("vblank", width // 8) + height * c.get("hblank", 6))
    cycles += frames * STATS_READ_CYCLES * stats
    cycles += WRITE_CYCLES * (c.get("defects", 0) + 12 * 33 * 33 * ("cal" in c) + 256 * ("rgb" in planes))
    words = [f"--{name}={value}".split("=", 1) for name, value in c.items()]
    return [word for pair in words for word in pair] + flags, cycles


def draw_all(count, seed, mode):
    rng = random.Random(seed)
    side = random.Random(seed + 0x5EED)
    configs = []
    while len(configs) < count:
        words, cycles = draw(rng, mode, side)
        if cycles <= BUDGET[mode]:
            configs.append(words)
    return configs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", "-n", type=int, default=200)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", "-j", type=int, default=2)
    parser.add_argument("--mode", choices=sorted(BUDGET), default="full")
    parser.add_argument("--timeout", type=float, default=None)
    parser.add_argument("--binary", default="obj_dir/Vdpl_tb")
    parser.add_argument("--logs", default="build/random")
    parser.add_argument("--known", default=os.path.join(os.path.dirname(os.path.abspath(__file__)), "known_issues.txt"))
    parser.add_argument("--list", action="store_true", help="print the drawn command lines and run nothing")
    args = parser.parse_args()

    configs = draw_all(args.count, args.seed, args.mode)
    names = [f"random_{args.seed}_{k:03d}" for k in range(len(configs))]
    lines = {name: " ".join([args.binary] + [shlex.quote(word) for word in words])
             for name, words in zip(names, configs)}
    suite, _ = read_suite(os.path.join(os.path.dirname(args.known), "suite.txt"))
    known, problems = read_known(args.known, {name for name, _ in suite})
    known = {name: why for name, why in known.items() if RANDOM_DRAW.match(name)}
    for problem in problems:
        print(f"random: {problem}", flush=True)
    if args.list:
        for name in names:
            print(f"{name} {lines[name]}")
        return 0
    if not os.access(args.binary, os.X_OK):
        print(f"random: harness {args.binary} is missing", flush=True)
        return 1
    os.makedirs(args.logs, exist_ok=True)
    timeout = args.timeout or (120.0 if args.mode == "short" else 900.0)

    print(f"random: {len(configs)} {args.mode} configurations from seed {args.seed} on {args.jobs} jobs", flush=True)
    results = {"pass": [], "fail": [], "refused": [], "known": []}
    start = time.time()
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_case, name, command_for([args.binary] + words, args.binary, 1), timeout, args.logs)
                   for name, words in zip(names, configs)]
        for done, future in enumerate(as_completed(futures), 1):
            name, result, why, elapsed, log_path = future.result()
            if result == "fail" and name in known:
                result, why = "known", f"{why}; {known[name]}"
            results[result].append(name)
            detail = f": {why}, log {log_path}" if result != "pass" else ""
            print(f"[{done}/{len(configs)}] {result.upper():7s} {name} ({elapsed:.1f} s){detail}", flush=True)

    for result in ("fail", "refused"):
        for name in sorted(results[result]):
            print(f"{result.upper()}: {lines[name]}", flush=True)
    print(f"random: {len(results['pass'])} passed, {len(results['fail'])} failed, {len(results['refused'])} refused, "
          f"{len(results['known'])} known in {time.time() - start:.0f} s", flush=True)
    return 0 if not results["fail"] and not results["refused"] and not problems else 1


if __name__ == "__main__":
    sys.exit(main())
