#!/usr/bin/env python3
"""HDR merge and motion decision cross-check of the reference model."""

import argparse
import os
import subprocess
import sys
import tempfile

import numpy as np

FIELDS = ["state", "pixel", "moved", "row"]
RECIPROCAL = np.array([0] + [(65536 + n // 2) // n for n in range(1, 79)], dtype=np.int64)


def registers(case):
    """Shadow register offsets and values of a case, as the register table lays them out."""
    regs = {
        0x40: case["width_field"] | case["height_field"] << 16,
        0x44: case["bits_code"] | case["px"] << 4 | case["py"] << 5,
        0x48: case["clip"],
        0x4C: case["black"][0] | case["black"][1] << 16,
        0x50: case["black"][2] | case["black"][3] << 16,
        0x54: (case["count"] | case["counted"] << 4 | case["first"] << 8 | case["sync"] << 12
               | case["cmax"] << 16),
        0xA8: case["base_lo"],
        0xAC: case["base_hi"],
        0xB0: case["pitch"],
        0xB4: case["stride"],
        0xB8: case["ring"],
        0xBC: case["shift"] | case["wide"] << 8,
    }
    for e in range(4):
        regs[0x58 + 4 * e] = case["gain"][e]
        for half in range(2):
            regs[0x68 + 8 * e + 4 * half] = sum(case["weight"][e][8 * half + j] << (4 * j) for j in range(8))
    for j in range(8):
        regs[0x88 + 4 * j] = case["noise"][2 * j] | case["noise"][2 * j + 1] << 16
    return regs


def exposures(case, tags):
    """Index and bad-tag flag of each frame; the first frame takes the commit."""
    count = min(max(case["count"], 1), 4)
    previous, out = 3, []
    for frame, tag in enumerate(tags):
        if case["counted"]:
            index = case["first"] if frame == 0 and case["sync"] else (previous + 1) % 4
            index, bad = (0 if index >= count else index), False
        else:
            index, bad = tag, tag >= count
        out.append((index, bad))
        previous = index
    return out


def block_sum(values, px, py):
    """Sum over each 2x2 block of the grid, spread back onto its pixels."""
    height, width = values.shape
    rows, cols = 2 * ((height + py + 1) // 2), 2 * ((width + px + 1) // 2)
    grid = np.zeros((rows, cols), dtype=np.int64)
    grid[py:py + height, px:px + width] = values
    sums = grid.reshape(rows // 2, 2, cols // 2, 2).sum(axis=(1, 3))
    return np.repeat(np.repeat(sums, 2, axis=0), 2, axis=1)[py:py + height, px:px + width]


def reference(case, raws, tags, lines):
    """State, output code, decision and merge row of every frame, in exact integer arithmetic."""
    frames, height, width = raws.shape
    bits = {0: 8, 1: 10}.get(case["bits_code"], 12)
    full_scale, shift = (1 << bits) - 1, 12 - bits
    c_max = max(case["cmax"], 1)
    out_shift = min(case["shift"], 12)
    largest = 65535 if case["wide"] else 4095
    ys, xs = np.mgrid[0:height, 0:width]
    black = np.array(case["black"], dtype=np.int64)[(ys % 2) * 2 + xs % 2]
    noise = np.array(case["noise"], dtype=np.int64)

    value = np.zeros((height, width), dtype=np.int64)
    conf = np.zeros((height, width), dtype=np.int64)
    bound = np.zeros((height, width), dtype=bool)
    results = []
    for frame, (index, bad) in enumerate(exposures(case, tags)):
        real = (xs // 4) < lines[frame][:, None]
        moved = np.zeros((height, width), dtype=bool)
        row = np.zeros((height, width), dtype=np.int64)
        if not bad:
            gain = case["gain"][index]
            weights = np.array(case["weight"][index], dtype=np.int64)

            # Condition the samples
            p = np.minimum(raws[frame].astype(np.int64), full_scale)
            clipped = p >= case["clip"]
            level = ((p << shift) >> 8) & 15
            y = ((np.maximum(p - black, 0) << shift) * gain + 8) >> 4
            t = (noise[level] * gain + 8) >> 4

            # Decide each block
            estimate = real & (conf > 0)
            d = np.where(clipped, np.maximum(y - value, 0), np.abs(y - value))
            sum_d = block_sum(np.where(estimate, d, 0), case["px"], case["py"])
            sum_t = block_sum(np.where(estimate, t, 0), case["px"], case["py"])
            moved = sum_d > sum_t

            # Apply the merge table
            w = weights[level]
            q = w * RECIPROCAL[np.minimum(conf + w, 78)]
            delta = ((y - value) * q + 32768) // 65536
            has = conf > 0
            cases = [
                ~real,
                ~clipped & ~has,
                ~clipped & has & moved,
                ~clipped & has & ~moved,
                clipped & ~has & ~bound,
                clipped & ~has & bound,
                clipped & has & moved,
                clipped & has & ~moved,
            ]
            row = np.select(cases, list(range(8)))
            new_value = np.select(cases, [value, y, y, value + delta, y, np.maximum(value, y), y, value])
            new_conf = np.select(cases, [conf, np.minimum(w, c_max), np.minimum(w, c_max),
                                         np.minimum(conf + w, c_max), 0, 0, 0, conf])
            new_bound = np.select(cases, [bound, False, False, False, True, True, True, False])
            value, conf, bound = new_value, new_conf, new_bound.astype(bool)

        # Form the output code and the state word
        rounded = (value + (1 << (out_shift + 3))) >> (out_shift + 4)
        pixel = np.where((conf == 0) & bound, largest, np.minimum(rounded, largest))
        state = value | conf << 24 | bound.astype(np.int64) << 30
        results.append((np.stack([state, pixel, moved.astype(np.int64), row]), index, bad))
    return results


def run_model(dump, workdir, index, case, raws, tags, lines):
    raw_path = os.path.join(workdir, "raw%d.bin" % index)
    lines_path = os.path.join(workdir, "lines%d.bin" % index)
    out_path = os.path.join(workdir, "out%d.bin" % index)
    raws.astype("<u2").tofile(raw_path)
    lines.astype(np.uint8).tofile(lines_path)
    pairs = " ".join("0x%02X 0x%08X" % item for item in sorted(registers(case).items()))
    command = [dump, "--registers", pairs, "--frames", str(len(tags)), "--raw", raw_path,
               "--tags", ",".join(map(str, tags)), "--lines", lines_path, "--out", out_path]
    result = subprocess.run(command, capture_output=True, text=True, timeout=60)
    if result.returncode != 0:
        raise RuntimeError("dump exited %d: %s" % (result.returncode, result.stderr.strip()))
    return np.fromfile(out_path, dtype="<u4").astype(np.int64)


def compare(expected, observed, height, width):
    """First mismatch as text, or None."""
    per_frame = 4 * height * width + 1
    if observed.size != per_frame * len(expected):
        return "%d words, expected %d" % (observed.size, per_frame * len(expected))
    for frame, (planes, index, bad) in enumerate(expected):
        block = observed[frame * per_frame:(frame + 1) * per_frame]
        if block[-1] != index:
            return "frame %d exposure %d, expected %d" % (frame, block[-1], index)
        got = block[:-1].reshape(4, height, width)
        for plane, name in enumerate(FIELDS):
            if bad and name == "moved":
                continue
            wrong = np.argwhere(got[plane] != planes[plane])
            if len(wrong):
                y, x = wrong[0]
                return "frame %d (%d,%d) %s got 0x%X, expected 0x%X (%d pixels differ)" % (
                    frame, x, y, name, got[plane][y, x], planes[plane][y, x], len(wrong))
    return None


def make_case(rng, index):
    bits_code = int(rng.choice([0, 1, 2, 3], p=[0.25, 0.25, 0.4, 0.1]))
    full_scale = (255, 1023, 4095, 4095)[bits_code]
    width = int(rng.integers(16, 25)) * 4
    height = int(rng.integers(8, 14))
    count = int(rng.integers(0, 8))
    n = min(max(count, 1), 4)

    # Gains of a cycle from the longest exposure down, with full-range values on some cases
    gain = [0x100 * (1 << min(2 * e, 7)) for e in range(4)]
    if index % 4 == 1:
        gain = [int(g) for g in rng.integers(0, 0x10000, size=4)]
    elif index % 4 == 2:
        gain = [0x100, 0x800, 0x1000, 0xFFFF]

    # Weights: mostly small, some zero; noise thresholds around the scene's own noise
    weight = [[int(w) for w in rng.choice(16, size=16, p=[0.1] + [0.06] * 15)] for _ in range(4)]
    noise = [int(v) for v in rng.integers(0, 48, size=16)]
    if index % 7 == 3:
        noise = [int(v) for v in rng.integers(0, 4096, size=16)]

    # Clip level mostly a few codes below full scale, sometimes 0 or above it
    clip = int(full_scale - rng.integers(0, 8))
    if index % 9 == 5:
        clip = int(rng.choice([0, min(full_scale + 1, 4095), 4095, int(rng.integers(0, 4096))]))

    # State layout anywhere in the 40-bit space, rows apart, some near 4 KB and 2^40 boundaries
    words = (width + 7) // 8
    stride = 32 * (words + int(rng.integers(0, 40)))
    pitch = stride * height + 32 * int(rng.integers(0, 400))
    base = 32 * int(rng.integers(0, 1 << 35))
    if index % 5 == 0:
        base = (1 << 40) - 32 * int(rng.integers(1, 200))
    return dict(
        width=width, height=height, width_field=width, height_field=height, bits_code=bits_code,
        full_scale=full_scale, px=int(rng.integers(0, 2)), py=int(rng.integers(0, 2)), clip=clip,
        black=[int(v) for v in rng.integers(0, full_scale // 8 + 1, size=4)],
        count=count, counted=int(rng.random() < 0.5), first=int(rng.integers(0, 4)),
        sync=int(rng.random() < 0.5), cmax=int(rng.integers(0, 64)), gain=gain, weight=weight, noise=noise,
        base_lo=base & 0xFFFFFFE0, base_hi=(base >> 32) & 0xFF, pitch=pitch & 0xFFFFFFE0, stride=stride & 0xFFE0,
        ring=int(rng.integers(0, 4)), shift=int(rng.integers(0, 16)), wide=int(rng.random() < 0.5), n=n)


def make_sequence(rng, case, frames):
    """Radiance with a moving square, seen through each frame's exposure, with noise and odd codes."""
    width, height, full_scale = case["width"], case["height"], case["full_scale"]
    ys, xs = np.mgrid[0:height, 0:width]
    scene = full_scale * (0.05 + 0.9 * rng.random()) * (1 + 0.5 * np.sin(xs / 5.0 + ys / 3.0)) * 8
    tags = []
    for frame in range(frames):
        if case["counted"]:
            tags.append(int(rng.integers(0, 4)))
        else:
            tags.append(frame % case["n"] if rng.random() < 0.85 else int(rng.integers(0, 4)))
    raws, lines = [], []
    for frame, (index, _) in enumerate(exposures(case, tags)):
        gain = max(case["gain"][index], 1) / 256.0
        light = scene.copy()
        left = (3 * frame) % width
        light[(xs >= left) & (xs < left + 6) & (ys >= 2) & (ys < 6)] *= 3.0
        pedestal = np.array(case["black"])[(ys % 2) * 2 + xs % 2]
        raw = np.rint(pedestal + light / gain + rng.normal(0, 1.5, size=light.shape)).clip(0, 0xFFFF)
        share = rng.choice([0.0, 0.01, 0.05])
        pick = rng.random(raw.shape) / max(share, 1e-9)
        for kind, special in enumerate([0xFFFF, full_scale, full_scale + 1, 0]):
            raw = np.where((pick >= 0.25 * kind) & (pick < 0.25 * (kind + 1)), special, raw)
        raws.append(raw.astype(np.int64))

        # Send a few lines short, so their tails are pads
        count = np.full(height, width // 4, dtype=np.int64)
        if rng.random() < 0.4:
            short = rng.random(height) < 0.3
            count = np.where(short, rng.integers(1, width // 4 + 1, size=height), count)
        lines.append(count)
    return np.stack(raws), tags, np.stack(lines)


def self_test():
    """Check the recomputation on hand cases, without the model."""
    failures = []
    rng = np.random.default_rng(5)
    case = make_case(rng, 2)
    case.update(width=64, height=8, width_field=64, height_field=8, bits_code=2, full_scale=4095, px=0, py=0,
                clip=4000, black=[0] * 4, count=1, counted=1, first=0, sync=0, cmax=10, gain=[0x100] * 4,
                weight=[[3] * 16] * 4, noise=[50] * 16, shift=0, wide=0)

    # Frame 0 starts every pixel at y with C = w; frame 1 averages 1001 in with q = 3 R[6]
    raws = np.full((2, 8, 64), 1000, dtype=np.int64)
    raws[1] = 1001
    raws[1, 0, 0] = 4050
    lines = np.full((2, 8), 16, dtype=np.int64)
    out = reference(case, raws, [0, 0], lines)
    state0, state1 = out[0][0][0], out[1][0][0]
    if not (np.all(state0 == 16000 | 3 << 24) and np.all(out[0][0][1] == 1000)):
        failures.append("first frame starts at y")
    expected = 16000 + (16 * 3 * RECIPROCAL[6] + 32768) // 65536
    if state1[0, 2] != expected | 6 << 24:
        failures.append("second frame averages")
    # A clipped sample far above the estimate moves its block, and the block's neighbour starts again
    if state1[0, 0] != 64800 | 1 << 30 or out[1][0][3][0, 0] != 6 or out[1][0][1][0, 0] != 4095:
        failures.append("clipped sample above the estimate")
    if state1[1, 1] != 16016 | 3 << 24 or out[1][0][3][1, 1] != 2:
        failures.append("moved block restarts its unclipped pixels")

    # A block sum on grid phase (1, 1) keeps the first row and column apart
    values = np.arange(6 * 8).reshape(6, 8)
    sums = block_sum(values, 1, 1)
    if sums[0, 0] != 0 or sums[0, 1] != 1 + 2 or sums[1, 1] != 9 + 10 + 17 + 18 or sums[5, 7] != 47:
        failures.append("block sums on phase (1, 1)")

    # Counted exposures with sync, and a bad tag
    case.update(count=3, counted=1, first=2, sync=1)
    if [e for e, _ in exposures(case, [0] * 5)] != [2, 0, 1, 2, 0]:
        failures.append("counted with sync")
    case.update(count=2, counted=0)
    if exposures(case, [0, 1, 3]) != [(0, False), (1, False), (3, True)]:
        failures.append("tagged with a bad tag")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dump", required=True, help="model dump executable")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cases", type=int, default=60, help="configurations, each a frame sequence")
    parser.add_argument("--frames", type=int, default=10, help="frames a sequence")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    # Check the recomputation itself first
    failures = self_test()
    for name in failures:
        print("self-test FAIL %s" % name)
    print("self-test: %d hand cases failed" % len(failures))

    dump = os.path.abspath(args.dump)
    if not os.path.isfile(dump) or not os.access(dump, os.X_OK):
        print("FAIL: %s is not an executable" % dump)
        print("0 passed, 1 failed")
        return 1

    # Compare the model with the recomputation
    passed = failed = 0
    rows_seen = np.zeros(8, dtype=np.int64)
    with tempfile.TemporaryDirectory(prefix="check_hdr_") as workdir:
        for index in range(args.cases):
            case = make_case(rng, index)
            raws, tags, lines = make_sequence(rng, case, args.frames)
            label = "%dx%d raw%d phase %d,%d n %d %s C_MAX %d gains %s" % (
                case["width"], case["height"], {0: 8, 1: 10}.get(case["bits_code"], 12), case["px"], case["py"],
                case["n"], "counted" if case["counted"] else "tagged", max(case["cmax"], 1),
                ",".join("%04X" % g for g in case["gain"]))
            try:
                expected = reference(case, raws, tags, lines)
                for planes, _, _ in expected:
                    rows_seen += np.bincount(planes[3].reshape(-1), minlength=8)
                problem = compare(expected, run_model(dump, workdir, index, case, raws, tags, lines),
                                  case["height"], case["width"])
            except (RuntimeError, OSError, subprocess.TimeoutExpired) as error:
                problem = str(error)
            if problem:
                failed += 1
                print("case %3d FAIL %s: %s" % (index, label, problem))
            else:
                passed += 1
                if index % 6 == 0:
                    print("case %3d pass %s" % (index, label))

    # Every row of the merge table must have been exercised
    print("merge rows seen: %s" % " ".join(str(int(n)) for n in rows_seen))
    missing = [n for n in range(8) if rows_seen[n] == 0]
    if missing:
        print("FAIL: merge rows %s never seen" % missing)
        failed += 1
    failed += len(failures)
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed or passed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
