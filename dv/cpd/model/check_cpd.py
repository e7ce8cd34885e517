#!/usr/bin/env python3
"""Color-polarization demosaic and Stokes cross-check of the reference model."""

import argparse
import os
import subprocess
import sys
import tempfile

import numpy as np
from scipy import ndimage

RESET_MAP0 = 0x47035612
RESET_MAP1 = 0xCF8BDE9A
WEIGHTS = np.array([1, 2, 3, 4, 3, 2, 1], dtype=np.int64)
KERNEL = np.outer(WEIGHTS, WEIGHTS)
COMPONENTS = ["R s0", "R s1", "R s2", "G s0", "G s1", "G s2", "B s0", "B s1", "B s2", "sat", "black"]


def border(u, n):
    return u + 4 if u < 0 else u - 4 if u > n - 1 else u


def map_codes(map0, map1):
    words = [(map0 >> (4 * n)) & 15 for n in range(8)] + [(map1 >> (4 * n)) & 15 for n in range(8)]
    return np.array(words, dtype=np.int64).reshape(4, 4)


def map_words(codes):
    flat = [int(c) for c in np.asarray(codes).reshape(16)]
    map0 = sum(c << (4 * n) for n, c in enumerate(flat[:8]))
    map1 = sum(c << (4 * n) for n, c in enumerate(flat[8:]))
    return map0, map1


def settings(case):
    bits = {0: 8, 1: 10}.get(case["format"] & 3, 12)
    black = [case["black0"] & 0xFFF, (case["black0"] >> 16) & 0xFFF,
             case["black1"] & 0xFFF, (case["black1"] >> 16) & 0xFFF]
    gain = [case["wb0"] & 0xFFFF, (case["wb0"] >> 16) & 0xFFFF, case["wb1"] & 0xFFFF]
    return bits, black, gain, bool(case["format"] & 0x10)


def condition(case, raw):
    """Clamp, subtract the quadrant's black level and shift to 12 bits."""
    bits, black, _, _ = settings(case)
    height, width = raw.shape
    full_scale = (1 << bits) - 1
    ys, xs = np.mgrid[0:height, 0:width]
    code = map_codes(case["map0"], case["map1"])[ys % 4, xs % 4]
    saturated = raw >= full_scale
    value = np.minimum(raw.astype(np.int64), full_scale) - np.array(black)[code >> 2]
    clamped = value < 0
    value = np.maximum(value, 0) << (12 - bits)
    return code, value, saturated.astype(np.int64), clamped.astype(np.int64)


def bilinear(code, value, saturated, clamped):
    """Sixteen channel planes by 7x7 correlation of each sparse sample plane."""
    height, width = value.shape
    rows = [border(u, height) for u in range(-3, height + 3)]
    cols = [border(u, width) for u in range(-3, width + 3)]
    grid = np.ix_(rows, cols)
    extended_code, extended = code[grid], value[grid]
    channels = np.zeros((16, height, width), dtype=np.int64)
    for c in range(16):
        sparse = np.where(extended_code == c, extended, 0)
        channels[c] = ndimage.correlate(sparse, KERNEL, mode="constant", cval=0)[3:-3, 3:-3]
    sat = ndimage.maximum_filter(saturated[grid], size=7, mode="constant")[3:-3, 3:-3]
    black = ndimage.maximum_filter(clamped[grid], size=7, mode="constant")[3:-3, 3:-3]
    return channels, sat, black


def superpixel(code, value, saturated, clamped):
    """Sixteen samples of each 4x4 block, rows past the frame by the border rule."""
    height, width = value.shape
    out_height, out_width = (height + 3) // 4, width // 4
    rows = [border(u, height) for u in range(4 * out_height)]

    def blocks(plane):
        return plane[rows, :4 * out_width].reshape(out_height, 4, out_width, 4)

    code_block, value_block = blocks(code), blocks(value)
    channels = np.zeros((16, out_height, out_width), dtype=np.int64)
    for cy in range(4):
        for cx in range(4):
            channels[code_block[0, cy, 0, cx]] = 16 * value_block[:, cy, :, cx]
    sat = blocks(saturated).max(axis=(1, 3))
    black = blocks(clamped).max(axis=(1, 3))
    return channels, sat, black


def stokes(channels, gain):
    """Per-color Stokes codes with white balance and rounding, plus the two flags."""
    n = channels.reshape(4, 4, *channels.shape[1:])
    per_angle = [2 * n[0], n[1] + n[2], 2 * n[3]]
    out = []
    for color, a in enumerate(per_angle):
        for t in (a[0] + a[2], a[0] - a[2], a[1] - a[3]):
            out.append((gain[color] * t + (1 << 17)) >> 18)
    return out


def reference(case, raw):
    bits, black, gain, super_mode = settings(case)
    code, value, saturated, clamped = condition(case, raw)
    channels, sat, blk = (superpixel if super_mode else bilinear)(code, value, saturated, clamped)
    return np.stack(stokes(channels, gain) + [sat, blk], axis=-1)


def reference_by_formula(case, raw):
    """The specification's bilinear formula, pixel by pixel, for the self-test."""
    _, _, gain, _ = settings(case)
    code, value, saturated, clamped = condition(case, raw)
    height, width = value.shape
    where = {int(code[y, x]): (x, y) for y in range(4) for x in range(4)}
    channels = np.zeros((16, height, width), dtype=np.int64)
    sat = np.zeros((height, width), dtype=np.int64)
    blk = np.zeros((height, width), dtype=np.int64)
    for y in range(height):
        for x in range(width):
            for c, (cx, cy) in where.items():
                dx, dy = (x - cx) % 4, (y - cy) % 4
                xa, ya = x - dx, y - dy
                total = 0
                for wx, px in ((4 - dx, xa), (dx, xa + 4)):
                    for wy, py in ((4 - dy, ya), (dy, ya + 4)):
                        if wx * wy:
                            total += wx * wy * value[border(py, height), border(px, width)]
                channels[c, y, x] = total
            for j in range(-3, 4):
                for i in range(-3, 4):
                    sat[y, x] |= saturated[border(y + j, height), border(x + i, width)]
                    blk[y, x] |= clamped[border(y + j, height), border(x + i, width)]
    return np.stack(stokes(channels, gain) + [sat, blk], axis=-1)


def run_model(dump, workdir, index, case, raw):
    height, width = raw.shape
    raw_path = os.path.join(workdir, "raw%d.bin" % index)
    out_path = os.path.join(workdir, "out%d.bin" % index)
    raw.astype("<u2").tofile(raw_path)
    command = [dump, "--width", str(width), "--height", str(height)]
    for name in ("geom", "format", "map0", "map1", "black0", "black1", "wb0", "wb1"):
        option = "--geom-reg" if name == "geom" else "--" + name
        command += [option, "0x%08X" % case[name]]
    command += ["--raw", raw_path, "--out", out_path]
    result = subprocess.run(command, capture_output=True, text=True, timeout=60)
    if result.returncode != 0:
        raise RuntimeError("dump exited %d: %s" % (result.returncode, result.stderr.strip()))
    return np.fromfile(out_path, dtype="<i4").astype(np.int64)


def compare(expected, observed):
    """First mismatch as text, or None."""
    flat = expected.reshape(-1)
    if observed.size != flat.size:
        return "%d words, expected %d" % (observed.size, flat.size)
    wrong = np.flatnonzero(observed != flat)
    if not len(wrong):
        return None
    out_height, out_width, _ = expected.shape
    pixel, component = divmod(int(wrong[0]), len(COMPONENTS))
    return "(%d,%d) %s got %d, expected %d (%d words differ)" % (
        pixel % out_width, pixel // out_width, COMPONENTS[component], observed[wrong[0]], flat[wrong[0]], len(wrong))


def make_case(width, height, codes, bits_code, mode, black, gain):
    map0, map1 = map_words(codes)
    return dict(geom=width | height << 16, format=bits_code | (0x10 if mode else 0), map0=map0, map1=map1,
                black0=black[0] | black[1] << 16, black1=black[2] | black[3] << 16,
                wb0=gain[0] | gain[1] << 16, wb1=gain[2])


def make_cases(rng, count):
    reset = map_codes(RESET_MAP0, RESET_MAP1)
    gbrg = np.roll(reset, 2, axis=0)
    shifted = np.roll(np.roll(reset, 1, axis=1), 3, axis=0)
    fixed_maps = [reset, gbrg, shifted, reset.T.copy()]
    cases = []
    for index in range(count):
        width = int(rng.integers(16, 25)) * 4
        height = int(rng.integers(8, 14))
        codes = fixed_maps[index] if index < len(fixed_maps) else rng.permutation(16).reshape(4, 4)
        bits_code = int(rng.choice([0, 1, 2, 3], p=[0.3, 0.3, 0.3, 0.1]))
        full_scale = (255, 1023, 4095, 4095)[bits_code]

        # Black levels mostly small, sometimes at or past full scale
        black = [int(v) for v in rng.integers(0, full_scale // 4 + 1, size=4)]
        if index % 9 == 4:
            black[int(rng.integers(0, 4))] = int(rng.choice([full_scale, 4095]))

        # Gains across the range, with the ends on some cases
        gain = [int(v) for v in rng.integers(0, 0x10000, size=3)]
        if index % 5 == 0:
            gain = [0xFFFF, 0xFFFF, 0xFFFF]
        elif index % 5 == 1:
            gain = [0x8000, 0, 0xFFFF]
        for mode in (0, 1):
            case = make_case(width, height, codes, bits_code, mode, black, gain)
            case.update(width=width, height=height, full_scale=full_scale)
            cases.append(case)
    return cases


def make_raw(rng, case):
    """Smooth polarized light on the black level with noise, plus saturated, above-full-scale and dark codes."""
    width, height, full_scale = case["width"], case["height"], case["full_scale"]
    ys, xs = np.mgrid[0:height, 0:width]
    code = map_codes(case["map0"], case["map1"])[ys % 4, xs % 4]
    angle = np.radians(45.0 * (code & 3))
    intensity = full_scale * (0.3 + 0.6 * rng.random()) * (1 + 0.3 * np.sin(xs / 7.0 + ys / 3.0))
    aolp = np.radians(180.0 * rng.random())
    light = 0.5 * intensity * (1 + 0.8 * rng.random() * np.cos(2 * (angle - aolp)))
    pedestal = np.array(settings(case)[1])[code >> 2]
    raw = np.rint(pedestal + light + rng.normal(0, 2, size=light.shape)).clip(0, 0xFFFF).astype(np.int64)

    # Replace a share of pixels with codes from the whole lane and the ends of the range, at a
    # density low enough on some frames to leave flag-free windows
    share = rng.choice([0.002, 0.01, 0.04])
    pick = rng.random(raw.shape) / share
    specials = [rng.integers(0, 0x10000, size=raw.shape), full_scale, full_scale + 1, 0xFFFF, 0]
    for kind, special in enumerate(specials):
        raw = np.where((pick >= 0.2 * kind) & (pick < 0.2 * (kind + 1)), special, raw)
    return raw


def self_test(rng):
    """Check the recomputation on hand cases and against the formula, without the model."""
    failures = []
    reset = map_codes(RESET_MAP0, RESET_MAP1)

    # A uniform 12-bit frame at unit gain gives s0 = 8 v and zero s1, s2
    case = make_case(64, 8, reset, 2, 0, [0] * 4, [0x8000] * 3)
    out = reference(case, np.full((8, 64), 1000, dtype=np.int64))
    if not (np.all(out[..., [0, 3, 6]] == 8000) and np.all(out[..., [1, 2, 4, 5, 7, 8, 9, 10]] == 0)):
        failures.append("uniform 12-bit frame")

    # Full polarization at 0 deg in RAW8 with black 16: v0 = 100, v90 = 0 after black, times 16
    case = make_case(64, 9, reset, 0, 1, [16] * 4, [0x8000] * 3)
    ys, xs = np.mgrid[0:9, 0:64]
    angle = reset[ys % 4, xs % 4] & 3
    raw = np.select([angle == 0, angle == 2], [116, 16], 66)
    out = reference(case, raw)
    if out.shape != (3, 16, 11) or not (np.all(out[..., [0, 1, 3, 4, 6, 7]] == 6400)
                                         and np.all(out[..., [2, 5, 8, 9, 10]] == 0)):
        failures.append("superpixel 8-bit polarized frame")

    # Gain 0xFFFF at full scale minus one stays below 65,520, and a code at full scale flags
    case = make_case(64, 8, reset, 2, 0, [0] * 4, [0xFFFF] * 3)
    raw = np.full((8, 64), 4094, dtype=np.int64)
    raw[4, 40] = 4095
    out = reference(case, raw)
    if out[0, 0, 0] != (0xFFFF * 64 * 4094 + (1 << 17)) >> 18 or out[4, 37:44, 9].min() != 1 \
            or out[..., 9].sum() != 49:
        failures.append("full-scale gain and saturated flag")

    # An impulse spreads with the weights (4 - |dx|)(4 - |dy|) over its own channel
    case = make_case(64, 13, reset, 2, 0, [0] * 4, [0x8000] * 3)
    raw = np.zeros((13, 64), dtype=np.int64)
    raw[6, 21] = 100
    code, value, saturated, clamped = condition(case, raw)
    channels, _, _ = bilinear(code, value, saturated, clamped)
    spread = channels[code[6, 21], 3:10, 18:25]
    if not np.array_equal(spread, 100 * KERNEL):
        failures.append("impulse spread")

    # The correlation agrees with the pixel-by-pixel formula on random frames and maps
    for trial in range(6):
        width, height = 64, int(rng.integers(8, 14))
        codes = rng.permutation(16).reshape(4, 4)
        case = make_case(width, height, codes, trial % 3, 0,
                         [int(v) for v in rng.integers(0, 64, size=4)],
                         [int(v) for v in rng.integers(0, 0x10000, size=3)])
        case.update(width=width, height=height, full_scale=(255, 1023, 4095)[trial % 3])
        raw = make_raw(rng, case)
        if not np.array_equal(reference(case, raw), reference_by_formula(case, raw)):
            failures.append("formula trial %d" % trial)
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dump", required=True, help="model dump executable")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cases", type=int, default=100, help="configurations, each run in both modes")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    # Check the recomputation itself first
    failures = self_test(rng)
    for name in failures:
        print("self-test FAIL %s" % name)
    print("self-test: %d hand and formula cases failed" % len(failures))

    dump = os.path.abspath(args.dump)
    if not os.path.isfile(dump) or not os.access(dump, os.X_OK):
        print("FAIL: %s is not an executable" % dump)
        print("0 passed, 1 failed")
        return 1

    # Compare the model with the recomputation
    passed = failed = 0
    cases = make_cases(rng, args.cases)
    with tempfile.TemporaryDirectory(prefix="check_cpd_") as workdir:
        for index, case in enumerate(cases):
            raw = make_raw(rng, case)
            bits, black, gain, super_mode = settings(case)
            label = "%-10s %dx%d raw%d map %08X %08X black %s gain %s" % (
                "superpixel" if super_mode else "bilinear", case["width"], case["height"], bits,
                case["map0"], case["map1"], ",".join(map(str, black)), ",".join("%04X" % g for g in gain))
            try:
                problem = compare(reference(case, raw), run_model(dump, workdir, index, case, raw))
            except (RuntimeError, OSError, subprocess.TimeoutExpired) as error:
                problem = str(error)
            if problem:
                failed += 1
                print("case %3d FAIL %s: %s" % (index, label, problem))
            else:
                passed += 1
                if index % 7 == 0:
                    print("case %3d pass %s" % (index, label))
    failed += len(failures)
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed or passed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
