#!/usr/bin/env python3
"""Demosaic and Stokes cross-check of the reference model."""

import argparse
import itertools
import os
import subprocess
import sys
import tempfile

import numpy as np
from scipy import ndimage

KERNEL = np.array([[1, 2, 1], [2, 4, 2], [1, 2, 1]], dtype=np.int64)
FIELDS = ["pad", "sat", "i0", "i45", "i90", "i135", "s0", "s1", "s2"]


def spec_mirror(u, n):
    if 0 <= u < n:
        return u
    if n >= 3:
        return -u if u < 0 else 2 * (n - 1) - u
    if n == 2:
        return u % 2
    # A one-pixel real area has no pixel at odd offsets
    return 0 if u % 2 == 0 else -1


def scipy_mirror_matches_spec():
    """Compare the 'mirror' mode with the specification's rule for n = 2 to 8, offsets -2 to 2."""
    for n in range(2, 9):
        line = np.arange(1, n + 1, dtype=np.int64) * 10
        for offset in range(-2, 3):
            weights = np.zeros(5, dtype=np.int64)
            weights[offset + 2] = 1
            shifted = ndimage.correlate1d(line, weights, mode="mirror")
            wanted = np.array([line[spec_mirror(i + offset, n)] for i in range(n)])
            if not np.array_equal(shifted, wanted):
                return False
    return True


def pad_by_rule(plane):
    """Extend a plane by one pixel on every side with the specification's mirror rule."""
    rows = [spec_mirror(u, plane.shape[0]) for u in range(-1, plane.shape[0] + 1)]
    cols = [spec_mirror(u, plane.shape[1]) for u in range(-1, plane.shape[1] + 1)]
    extended = plane[np.ix_([max(r, 0) for r in rows], [max(c, 0) for c in cols])].copy()
    extended[[i for i, r in enumerate(rows) if r < 0], :] = 0
    extended[:, [i for i, c in enumerate(cols) if c < 0]] = 0
    return extended


def filter_3x3(plane, use_scipy_mirror):
    if use_scipy_mirror and min(plane.shape) >= 2:
        return ndimage.convolve(plane, KERNEL, mode="mirror")
    return ndimage.convolve(pad_by_rule(plane), KERNEL, mode="constant")[1:-1, 1:-1]


def any_3x3(flags, use_scipy_mirror):
    if use_scipy_mirror and min(flags.shape) >= 2:
        return ndimage.maximum_filter(flags, size=3, mode="mirror")
    return ndimage.maximum_filter(pad_by_rule(flags), size=3, mode="constant")[1:-1, 1:-1]


def reference(case, raw, use_scipy_mirror):
    width, height, bits = case["width"], case["height"], case["bits"]
    x0, y0, layout = case["x0"], case["y0"], case["layout"]
    full_scale = (1 << bits) - 1

    # Condition in sensor coordinates
    ys, xs = np.mgrid[0:height, 0:width]
    orientation = np.array(layout).reshape(2, 2)[ys % 2, xs % 2]
    saturated = (raw >= full_scale).astype(np.uint8)
    value = np.minimum(raw.astype(np.int64), full_scale)
    value = np.maximum(value - np.array(case["black"])[orientation], 0) << (12 - bits)

    # Crop to the real area
    value = value[y0:, x0:]
    saturated = saturated[y0:, x0:]
    orientation = orientation[y0:, x0:]
    real_height, real_width = value.shape

    codes = np.zeros((4, real_height, real_width), dtype=np.int64)
    if case["mode"] == "bilinear":
        for k in range(4):
            codes[k] = filter_3x3(np.where(orientation == k, value, 0), use_scipy_mirror)
        sat = any_3x3(saturated, use_scipy_mirror)
    else:
        sat = np.zeros((real_height, real_width), dtype=np.uint8)
        for y in range(real_height):
            for x in range(real_width):
                for j, i in itertools.product(range(2), range(2)):
                    r = spec_mirror((y & ~1) + j, real_height)
                    c = spec_mirror((x & ~1) + i, real_width)
                    if r < 0 or c < 0:
                        continue
                    codes[orientation[r, c], y, x] = 4 * value[r, c]
                    sat[y, x] |= saturated[r, c]

    # Place the real area in the output, pad pixels all zero
    half = case["mode"] == "half"
    wout, hout = (width // 2, (height + 1) // 2) if half else (width, height)
    out = {name: np.zeros((hout, wout), dtype=np.int64) for name in FIELDS}
    out["pad"][:, :] = 1
    for y in range(hout):
        for x in range(wout):
            cx, cy = (2 * x, 2 * y) if half else (x, y)
            if cx >= real_width or cy >= real_height:
                continue
            out["pad"][y, x] = 0
            out["sat"][y, x] = sat[cy, cx]
            for k, name in enumerate(["i0", "i45", "i90", "i135"]):
                out[name][y, x] = codes[k, cy, cx]
    out["s0"] = out["i0"] + out["i90"]
    out["s1"] = out["i0"] - out["i90"]
    out["s2"] = out["i45"] - out["i135"]
    return out


def run_model(dump, workdir, index, case, raw):
    binary = index % 2 == 0
    pixel_name = "raw%d.%s" % (index, "bin" if binary else "txt")
    if binary:
        raw.astype("<u2").tofile(os.path.join(workdir, pixel_name))
    else:
        np.savetxt(os.path.join(workdir, pixel_name), raw, fmt="%d")
    description = os.path.join(workdir, "frame%d.txt" % index)
    with open(description, "w") as f:
        f.write("width %d\nheight %d\nbits %d\n" % (case["width"], case["height"], case["bits"]))
        f.write("layout %d %d %d %d\n" % tuple(case["layout"]))
        f.write("roi %d %d\n" % (case["x0"], case["y0"]))
        f.write("black %d %d %d %d\n" % tuple(case["black"]))
        f.write("demosaic %s\n" % ("bilinear" if case["mode"] == "bilinear" else "super"))
        f.write("half %d\n" % (1 if case["mode"] == "half" else 0))
        f.write("pixels %s %s\n" % (pixel_name, "binary" if binary else "text"))
    output = os.path.join(workdir, "out%d.txt" % index)
    subprocess.run([dump, description, output], check=True)
    table = np.loadtxt(output, dtype=np.int64, ndmin=2)
    wout, hout = int(table[:, 0].max()) + 1, int(table[:, 1].max()) + 1
    return {name: table[:, 2 + n].reshape(hout, wout) for n, name in enumerate(FIELDS)}


def make_cases(rng):
    cases = []
    layouts = list(itertools.permutations(range(4)))
    for layout, (odd_x, odd_y) in itertools.product(layouts, itertools.product((0, 1), repeat=2)):
        width = int(rng.choice([64, 68]))
        height = int(rng.integers(8, 14))
        x0 = int(rng.integers(0, 6)) * 2 + odd_x
        y0 = int(rng.integers(0, 3)) * 2 + odd_y
        cases.append((layout, width, height, x0, y0))

    # Real areas one and two pixels wide or high exercise the short mirror rules
    for layout in layouts[:4]:
        for x0, y0 in ((63, 0), (62, 1), (3, 7), (2, 6), (63, 7), (62, 6)):
            cases.append((layout, 64, 8, x0, y0))

    out = []
    for layout, width, height, x0, y0 in cases:
        for mode in ("bilinear", "super", "half"):
            bits = int(rng.choice([8, 10, 12]))
            black = [int(v) for v in rng.integers(0, (1 << bits) // 8, size=4)]
            out.append(dict(layout=list(layout), width=width, height=height, x0=x0, y0=y0,
                            mode=mode, bits=bits, black=black))
    return out


def make_raw(rng, case):
    full_scale = (1 << case["bits"]) - 1
    raw = rng.integers(0, full_scale, size=(case["height"], case["width"]), dtype=np.int64)

    # Add a few saturated and out-of-range codes
    count = int(rng.integers(0, 4))
    for _ in range(count):
        y, x = rng.integers(0, case["height"]), rng.integers(0, case["width"])
        raw[y, x] = int(rng.choice([full_scale, full_scale + 1, 0xFFFF]))
    return raw


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("model_dump", help="model_dump executable")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    dump = os.path.abspath(args.model_dump)
    if not os.access(dump, os.X_OK):
        print("FAIL: %s is not an executable" % dump)
        return 1

    use_scipy_mirror = scipy_mirror_matches_spec()
    print("scipy.ndimage 'mirror' mode %s the mirror rule; %s" % (
        "matches" if use_scipy_mirror else "differs from",
        "using it" if use_scipy_mirror else "padding by the rule instead"))

    rng = np.random.default_rng(args.seed)
    cases = make_cases(rng)
    passed = failed = 0
    with tempfile.TemporaryDirectory() as workdir:
        for index, case in enumerate(cases):
            raw = make_raw(rng, case)
            expected = reference(case, raw, use_scipy_mirror)
            observed = run_model(dump, workdir, index, case, raw)
            label = "%-8s layout %s %dx%d roi %d,%d raw%d" % (
                case["mode"], "".join(map(str, case["layout"])), case["width"], case["height"],
                case["x0"], case["y0"], case["bits"])
            bad = []
            for name in FIELDS:
                if observed[name].shape != expected[name].shape:
                    bad.append("%s shape %s, expected %s" % (name, observed[name].shape, expected[name].shape))
                    continue
                where = np.argwhere(observed[name] != expected[name])
                if len(where):
                    y, x = where[0]
                    bad.append("%s at (%d,%d) %d, expected %d (%d pixels differ)" % (
                        name, x, y, observed[name][y, x], expected[name][y, x], len(where)))
            if bad:
                failed += 1
                print("case %3d FAIL %s: %s" % (index, label, "; ".join(bad)))
            else:
                passed += 1
                if index % 24 == 0:
                    print("case %3d pass %s" % (index, label))
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed or passed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
