#!/usr/bin/env python3
"""Draw random configurations of the color-polarization harness from a seed and run them in parallel."""

import importlib.util
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
from run_suite import load_runner  # noqa: E402

ORDERS = ["rggb", "grbg", "gbrg", "bggr"]
SCENES = ["malus", "uniform", "edges", "random", "ramp", "flat"]
FAULTS = ["short", "long", "noeol", "early", "extra", "nosof"]
EVENTS = ["fault", "commit-last-line", "early-commit", "disable-mid", "enable-mid", "reset-mid", "reset-flush"]
FULL_SCALE = {"8": 255, "10": 1023, "12": 4095, "reserved": 4095}

# The harness runs about 10,000 cycles a second; budgets are in cycles
BUDGET = {"short": 40000, "full": 400000}


def clamp_geometry(width, height):
    return min(5376, max(64, width // 4 * 4)), min(8192, max(8, height))


def draw_width(rng):
    kind = rng.random()
    if kind < 0.15:
        return rng.choice([64, 68, 5324, 5328, 5376])
    if kind < 0.2:
        return rng.choice([rng.randint(1, 70), rng.randint(5370, 8191), 4 * rng.randint(16, 64) + rng.randint(1, 3)])
    if kind < 0.75:
        return 4 * rng.randint(16, 96)
    return 4 * rng.randint(97, 1344)


def draw_height(rng):
    kind = rng.random()
    if kind < 0.05:
        return rng.randint(0, 7)
    if kind < 0.75:
        return rng.randint(8, 24)
    if kind < 0.95:
        return rng.randint(25, 128)
    return rng.randint(129, 8192)


def draw(rng, mode):
    """Return the option list of one configuration and its estimated cycles."""
    c = {}
    c["scene"] = scene = rng.choice(SCENES)
    c["w"] = raw_width = draw_width(rng)
    c["h"] = raw_height = draw_height(rng)
    width, height = clamp_geometry(raw_width, raw_height)
    c["bits"] = bits = rng.choice(["8", "10", "12", "12", "reserved"])
    c["mode"] = rng.choice(["bilinear", "super"])
    full = FULL_SCALE[bits]

    # Bayer order, polarizer layout and readout phase, or a random map
    kind = rng.random()
    if kind < 0.8:
        angles = [0, 45, 90, 135]
        rng.shuffle(angles)
        c["map"] = rng.choice(ORDERS)
        c["layout"] = ",".join(map(str, angles))
        c["phase"] = f"{rng.randint(0, 3)},{rng.randint(0, 3)}"
    else:
        c["map"] = "random" if kind < 0.97 else "repeat"

    if rng.random() < 0.35:
        c["black"] = ",".join(str(rng.randint(0, min(full, 400))) for _ in range(4))
    if rng.random() < 0.5:
        c["gain"] = ",".join(str(rng.choice([rng.randint(0, 65535), 65535, 32768])) for _ in range(3))
    if scene == "flat":
        c["value"] = rng.choice([0, full - 1, full, rng.randint(0, 65535)])
    elif rng.random() < 0.25:
        c["saturate"] = rng.randint(1, 4)
    if scene in ("malus", "uniform", "edges") and rng.random() < 0.3:
        c["noise"] = rng.choice([1, 2, 4])

    c["pace"] = pace = rng.choice([1.0, 1.0, 0.8, 0.5])
    c["hblank"] = rng.choice(["rand", "0", str(rng.randint(1, 400))])
    c["vblank"] = rng.choice(["rand", "0", str(rng.randint(1, 2000))])
    c["out-ready"] = ready = rng.choice([1.0, 1.0, 0.9, 0.6, 0.3])
    if rng.random() < 0.15:
        c["out-stall"] = rng.randint(50, 800)
    frames = rng.randint(1, 3)

    # At most one mid-run event
    flags = []
    event = rng.choice(EVENTS + [None] * 5)
    if event == "fault":
        fault = rng.choice(FAULTS)
        c["fault"] = fault
        frames = max(frames, 3 if fault == "nosof" else 2)
        if rng.random() < 0.3:
            c["fault-line"] = rng.randint(0, height - 1)
        beats = width // 4
        if fault == "short" and rng.random() < 0.3:
            c["fault-beats"] = rng.randint(1, beats - 1)
        if fault == "early" and rng.random() < 0.3:
            # A cut at the start of line 0 would leave no frame to cut
            c["fault-beats"] = rng.randint(0 if c.get("fault-line", 1) else 1, beats - 1)
        if fault in ("long", "noeol") and rng.random() < 0.3:
            c["fault-beats"] = rng.randint(beats + 1, beats + 8)
    elif event == "early-commit":
        frames = max(frames, 2)
        flags.append("--early-commit")
        c["fault-line"] = rng.randint(1, height - 1)
        if rng.random() < 0.5:
            c["early-height"] = rng.randint(8, 40)
    elif event is not None:
        frames = max(frames, 2)
        flags.append("--" + event)
        if event.startswith("reset") and rng.random() < 0.4:
            c["reset-cycles"] = rng.randint(1, 8)
    c["frames"] = frames
    c["seed"] = rng.randint(1, 99999)

    # Estimate the run's length from the input and the output it makes
    out_height = (height + 3) // 4 if c["mode"] == "super" else height
    in_beats = width // 4 * height
    out_beats = (width // 16 + 3) // 4 * out_height if c["mode"] == "super" else in_beats
    per_frame = max(in_beats / pace, out_beats / ready) + height * (0 if c["hblank"] == "rand" else int(c["hblank"]))
    cycles = frames * (per_frame + 2 * width + 400) + 4000
    if c.get("out-stall"):
        cycles *= 1.5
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
