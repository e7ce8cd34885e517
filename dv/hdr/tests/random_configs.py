#!/usr/bin/env python3
"""Draw random configurations of the HDR harness from a seed and run them in parallel."""

import importlib.util
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
from run_suite import load_runner  # noqa: E402

SCENES = ["static", "static", "moving", "moving", "random", "flat", "ramp"]
FAULTS = ["short", "long", "noeol", "early", "extra", "nosof"]
EVENTS = ["fault", "early-commit", "commit", "disable-mid", "enable-mid", "out-toggle", "reset-mid", "reset-flush",
          "read-error", "write-error"]
COMMITS = ["gain", "geom", "layout", "restart", "expo", "sync", "phase"]
FULL_SCALE = {"8": 255, "10": 1023, "12": 4095, "reserved": 4095}

# Budgets are in cycles; the harness runs several thousand cycles a second
BUDGET = {"short": 60000, "full": 600000}
SETUP_CYCLES = 3000


def clamp_geometry(width, height):
    return min(5376, max(64, width // 4 * 4)), min(8192, max(8, height))


def draw_width(rng):
    kind = rng.random()
    if kind < 0.15:
        return rng.choice([64, 68, 5324, 5328, 5376])
    if kind < 0.2:
        return rng.choice([rng.randint(1, 70), rng.randint(5370, 8191), 4 * rng.randint(16, 64) + rng.randint(1, 3)])
    if kind < 0.8:
        return 4 * rng.randint(16, 96)
    return 4 * rng.randint(97, 1344)


def draw_height(rng):
    kind = rng.random()
    if kind < 0.05:
        return rng.randint(0, 7)
    if kind < 0.8:
        return rng.randint(8, 24)
    if kind < 0.96:
        return rng.randint(25, 128)
    return rng.randint(129, 8192)


def draw(rng, mode):
    """Return the option list of one configuration and its estimated cycles."""
    c = {}
    flags = []
    c["scene"] = scene = rng.choice(SCENES)
    c["w"] = raw_width = draw_width(rng)
    c["h"] = raw_height = draw_height(rng)
    width, height = clamp_geometry(raw_width, raw_height)
    beats = width // 4
    c["bits"] = bits = rng.choice(["8", "10", "12", "12", "reserved"])
    full = FULL_SCALE[bits]
    c["phase"] = f"{rng.randint(0, 1)},{rng.randint(0, 1)}"
    if rng.random() < 0.4:
        c["black"] = ",".join(str(rng.randint(0, full // 4)) for _ in range(4))
    clip = rng.random()
    if clip < 0.1:
        c["clip"] = 0
    elif clip < 0.2:
        c["clip"] = rng.randint(full, 4095)
    elif clip < 0.35:
        c["clip"] = rng.randint(1, full)
    if scene == "flat":
        c["value"] = rng.choice([0, full - 1, full, rng.randint(0, 65535)])
    elif scene in ("static", "moving") and rng.random() < 0.4:
        c["noise"] = rng.choice([1, 2, 4, 8])

    # Exposures, tags and the merge
    count = rng.choice([0, 1, 2, 2, 3, 3, 4, 4, 5, 7])
    c["expo-count"] = count
    tagged = rng.random() < 0.45
    if tagged:
        flags.append("--tagged")
    c["first"] = rng.randint(0, 3)
    if rng.random() < 0.3:
        flags.append("--sync")
    c["cmax"] = rng.choice([0, 1, 4, 16, 63, rng.randint(0, 63)])
    c["gain"] = ",".join(str(rng.choice([0x100, 0x100 * 2 ** rng.randint(0, 6), rng.randint(0, 0xFFFF)]))
                         for _ in range(4))
    c["weights"] = rng.choice(["ramp", "ramp", "flat", "random", "zero", "max"])
    c["noise-table"] = rng.choice(["auto", "auto", "zero", "random", "max"])

    # Output and state layout
    c["out-shift"] = rng.randint(0, 15)
    if rng.random() < 0.4:
        flags.append("--wide")
    if rng.random() < 0.08:
        flags.append("--out-off")
    c["ring"] = rng.randint(0, 3)
    c["base"] = hex(32 * rng.randint(0, (1 << 35) - 1)) if rng.random() < 0.5 else hex(0x1000000000 + 32 * rng.randint(0, 255))
    if rng.random() < 0.3:
        row = 32 * ((width + 7) // 8)
        c["stride"] = min(0xFFE0, row + 32 * rng.randint(0, 64))
    frames = rng.randint(2, 5)

    # Pacing of input, output and memory
    c["pace"] = pace = rng.choice([1.0, 1.0, 0.8, 0.5])
    c["hblank"] = rng.choice(["rand", "0", str(rng.randint(1, 300))])
    c["vblank"] = rng.choice(["rand", "0", str(rng.randint(1, 3000))])
    c["out-ready"] = ready = rng.choice([1.0, 1.0, 0.9, 0.6, 0.3])
    if rng.random() < 0.15:
        c["out-stall"] = rng.randint(50, 3000)
    c["mem-accept"] = accept = rng.choice([1.0, 0.9, 0.6, 0.3])
    low = rng.choice([1, 1, 10, 40, 200])
    c["mem-latency"] = f"{low}:{low + rng.choice([0, 0, 39, 200])}"
    stall = 0
    if rng.random() < 0.1:
        stall = rng.randint(500, 4000)
        c["mem-stall"] = f"{rng.choice(['ar', 'r', 'aw', 'w', 'b'])}:{stall}"

    # At most one fault or mid-run event
    effective = 1 if count == 0 else min(count, 4)
    event = rng.choice(EVENTS + [None] * 6)
    if tagged and rng.random() < 0.15:
        if effective < 4 and rng.random() < 0.5:
            c["bad-tag"] = rng.randint(0, frames - 1)
        else:
            c["lose-frame"] = rng.randint(1, frames - 1)
    if event == "fault":
        fault = rng.choice(FAULTS)
        c["fault"] = fault
        c["fault-frame"] = rng.randint(0, 2)
        frames = max(frames, c["fault-frame"] + (3 if fault == "nosof" else 2))
        if rng.random() < 0.3:
            c["fault-line"] = rng.randint(0, height - 1)
        if fault == "short" and rng.random() < 0.3:
            c["fault-beats"] = rng.randint(1, beats - 1)
        if fault == "early" and rng.random() < 0.3:
            c["fault-beats"] = rng.randint(0 if c.get("fault-line", 1) else 1, beats - 1)
        if fault in ("long", "noeol") and rng.random() < 0.3:
            c["fault-beats"] = rng.randint(beats + 1, beats + 8)
    elif event == "early-commit":
        flags.append("--early-commit")
        c["event-frame"] = rng.randint(1, 2)
        c["fault-line"] = rng.randint(1, height - 1)
        frames = max(frames, c["event-frame"] + 2)
        if rng.random() < 0.5:
            c["early-count"] = rng.randint(0, 7)
        if rng.random() < 0.5:
            c["early-height"] = rng.randint(8, 40)
    elif event == "commit":
        c["commit"] = rng.choice(COMMITS)
        c["event-frame"] = rng.randint(0, 2)
        frames = max(frames, c["event-frame"] + 2)
    elif event == "read-error":
        c["read-error"] = f"{rng.randint(1, frames - 1)}:{rng.choice(['last', str(rng.randint(0, 8))])}"
    elif event == "write-error":
        c["write-error"] = f"{rng.randint(0, frames - 1)}:{rng.choice(['last', str(rng.randint(0, 8))])}"
    elif event is not None:
        flags.append("--" + event)
        c["event-frame"] = rng.randint(0, 1)
        frames = max(frames, c["event-frame"] + 2)
        if event.startswith("reset") and rng.random() < 0.4:
            c["reset-cycles"] = rng.randint(1, 8)
    c["frames"] = frames
    c["seed"] = rng.randint(1, 99999)

    # Estimate the run's length from the input, the memory traffic and the output
    in_beats = beats * height
    per_frame = max(in_beats / pace, in_beats / (2 * accept), in_beats / ready)
    per_frame += height * (12 if c["hblank"] == "rand" else int(c["hblank"]))
    per_frame += beats + 16 if c["vblank"] == "rand" else int(c["vblank"])
    per_frame += 2 * beats + 500 + low
    cycles = frames * per_frame + SETUP_CYCLES
    if c.get("out-stall"):
        cycles *= 1.5
    if stall:
        cycles += frames * 4 * stall
    words = [[f"--{name}", str(value)] for name, value in c.items()]
    return [word for pair in words for word in pair] + flags, cycles


def load_mono_random(runner):
    # Reuse the team's draw-and-run loop with the draw and budget above
    spec = importlib.util.spec_from_file_location("mono_random_configs",
                                                  os.path.join(HERE, "..", "..", "tests", "random_configs.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    # The loop also hands the draw a second stream, which only the mono draw uses
    module.draw = lambda rng, mode, side: draw(rng, mode)
    module.BUDGET = BUDGET
    module.command_for = runner.command_for
    return module


if __name__ == "__main__":
    mono = load_mono_random(load_runner())
    if "--known" not in sys.argv:
        sys.argv += ["--known", os.path.join(HERE, "known_issues.txt")]
    sys.exit(mono.main())
