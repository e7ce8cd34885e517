#!/usr/bin/env python3
"""Calibration grid cross-check of the reference model."""

import argparse
import os
import subprocess
import sys
import tempfile

import numpy as np

FIELDS = ["pad", "sat", "i0", "i45", "i90", "i135", "s0", "s1", "s2"]
IDEAL = np.array([16384, 0, 16384, 0,
                  16384, 0, -16384, 0,
                  0, 16384, 0, -16384], dtype=np.int64)


def cal_setup(case):
    """CAL fields after the range rule."""
    knots_x = int(np.clip(case["knots_x"], 2, 33))
    knots_y = int(np.clip(case["knots_y"], 2, 33))
    spacing = int(np.clip(case["spacing"], 32, 256))
    return knots_x, knots_y, spacing


def grid_matrices(grid, knots_x, knots_y, spacing, sx, sy):
    """Per-pixel matrices from one bank's knots (ky, kx, c), built row table first, then columns."""
    r = ((1 << 22) + spacing) // (2 * spacing)

    # Vertical step for every distinct row, at every used knot column
    rows, row_of_pixel = np.unique(sy, return_inverse=True)
    cy = np.minimum(rows // spacing, knots_y - 1)
    cy_next = np.minimum(cy + 1, knots_y - 1)
    t = np.where(cy < knots_y - 1, rows - cy * spacing, 0)
    fy = (t * r + 32) // 64
    top = grid[cy, :knots_x, :]
    bottom = grid[cy_next, :knots_x, :]
    v = ((bottom - top) * fy[:, None, None] + top * (1 << 15) + (1 << 14) + (1 << 12)) // (1 << 13)

    # Slope of every cell; the last knot column has none
    d = np.zeros_like(v)
    d[:, :-1, :] = ((v[:, 1:, :] - v[:, :-1, :]) * r) // (1 << 13)

    cx = np.minimum(sx // spacing, knots_x - 1)
    j = np.where(cx < knots_x - 1, sx - cx * spacing, 0)
    return (v[row_of_pixel, cx, :] * (1 << 8) + j[:, None] * d[row_of_pixel, cx, :]) // (1 << 10)


def exact_matrices(grid, knots_x, knots_y, spacing, sx, sy):
    """Exact bilinear interpolation of the knots, and the span of each cell's four knots."""
    gx = np.minimum(sx / spacing, knots_x - 1)
    gy = np.minimum(sy / spacing, knots_y - 1)
    x_left = np.minimum(np.floor(gx).astype(np.int64), knots_x - 2)
    y_top = np.minimum(np.floor(gy).astype(np.int64), knots_y - 2)
    a = (gx - x_left)[:, None]
    b = (gy - y_top)[:, None]
    k00 = grid[y_top, x_left]
    k10 = grid[y_top, x_left + 1]
    k01 = grid[y_top + 1, x_left]
    k11 = grid[y_top + 1, x_left + 1]
    exact = (1 - a) * (1 - b) * k00 + a * (1 - b) * k10 + (1 - a) * b * k01 + a * b * k11
    corners = np.stack([k00, k10, k01, k11])
    return exact, corners.max(axis=0) - corners.min(axis=0)


def sensor_positions(case, wout, hout):
    ys, xs = np.mgrid[0:hout, 0:wout]
    step = 2 if case["mode"] == "half" else 1
    return (step * xs + case["x0"]).ravel(), (step * ys + case["y0"]).ravel()


def expected(case, knots, observed):
    knots_x, knots_y, spacing = cal_setup(case)
    hout, wout = observed["pad"].shape
    sx, sy = sensor_positions(case, wout, hout)

    # Bypass reads every knot as the ideal matrix
    grid = knots[case["bank"]]
    if case["bypass"]:
        grid = np.broadcast_to(IDEAL, grid.shape)
    matrices = grid_matrices(grid, knots_x, knots_y, spacing, sx, sy)

    # Stokes codes from the model's own intensities, which the bilinear check covers
    codes = np.stack([observed[name].ravel() for name in ("i0", "i45", "i90", "i135")], axis=1)
    sums = np.einsum("nri,ni->nr", matrices.reshape(-1, 3, 4), codes)
    stokes = (sums + (1 << 13)) // (1 << 14)
    stokes[observed["pad"].ravel() != 0] = 0
    return matrices, stokes, grid, (knots_x, knots_y, spacing, sx, sy)


def bound_faults(matrices, grid, geometry):
    """Range and accuracy stated for the grid steps."""
    knots_x, knots_y, spacing, sx, sy = geometry
    faults = []
    if matrices.min() < -32768 or matrices.max() > 32767:
        faults.append("M outside -32768..32767 (%d..%d)" % (matrices.min(), matrices.max()))
    exact, span = exact_matrices(grid.astype(np.float64), knots_x, knots_y, spacing, sx, sy)
    error = np.abs(matrices - exact)
    near = span < 4096
    if near.any() and error[near].max() > 2:
        faults.append("M %.2f codes from exact bilinear where knots differ by under 4096" % error[near].max())
    if error.max() > 10:
        faults.append("M %.2f codes from exact bilinear" % error.max())
    return faults


def make_knots(rng, kind):
    """Both banks in full; the knots that the frame does not use are garbage."""
    knots = rng.integers(-32768, 32768, size=(2, 33, 33, 12), dtype=np.int64)
    if kind == "near":
        knots[:] = IDEAL + rng.integers(-800, 801, size=knots.shape)
    elif kind == "smooth":
        ky, kx = np.mgrid[0:33, 0:33]
        slope = rng.integers(-1500, 1501, size=(2, 2, 12))
        knots[:] = IDEAL + slope[:, 0, None, None, :] * kx[None, :, :, None] + \
            slope[:, 1, None, None, :] * ky[None, :, :, None]
        knots[:] = np.clip(knots, -32768, 32767)
    elif kind == "extreme":
        knots[:] = rng.choice([-32768, 32767, 0, -1], size=knots.shape)
    return knots


def make_cases(rng, count):
    cases = []
    for index in range(count):
        shape = ("wide", "tall", "block")[index % 3]
        mode = ("bilinear", "super", "half")[(index // 3) % 3]
        if shape == "wide":
            width, height = 4 * int(rng.integers(16, 1345)), int(rng.integers(8, 13))
        elif shape == "tall":
            width, height = 4 * int(rng.integers(16, 33)), int(rng.integers(200, 601))
        else:
            width, height = 4 * int(rng.integers(32, 129)), int(rng.integers(32, 129))
        x0 = int(rng.integers(0, 10)) if rng.random() < 0.8 else int(rng.integers(0, width))
        y0 = int(rng.integers(0, 6)) if rng.random() < 0.8 else int(rng.integers(0, height))

        # Half the grids end inside the frame, so positions past the last knot occur
        spacing = int(rng.integers(32, 257))
        span_x = max(2, (width + x0) // spacing + 1)
        span_y = max(2, (height + y0) // spacing + 1)
        knots_x = int(rng.integers(2, min(span_x, 33) + 1)) if rng.random() < 0.5 else int(rng.integers(2, 34))
        knots_y = int(rng.integers(2, min(span_y, 33) + 1)) if rng.random() < 0.5 else int(rng.integers(2, 34))

        # Some fields lie outside their range and act as its ends
        if rng.random() < 0.15:
            knots_x = int(rng.choice([0, 1, 34, 63]))
        if rng.random() < 0.15:
            knots_y = int(rng.choice([0, 1, 34, 63]))
        if rng.random() < 0.15:
            spacing = int(rng.choice([0, 31, 257, 511]))
        cases.append(dict(width=width, height=height, x0=x0, y0=y0, mode=mode,
                          knots_x=knots_x, knots_y=knots_y, spacing=spacing,
                          bank=int(rng.integers(0, 2)), bypass=bool(rng.random() < 0.1),
                          knots=("near", "smooth", "wide", "extreme")[int(rng.integers(0, 4))]))
    return cases


def run_model(dump, workdir, index, case, knots, raw):
    pixel_name = "raw%d.bin" % index
    raw.astype("<u2").tofile(os.path.join(workdir, pixel_name))
    knot_name = "knots%d.txt" % index
    with open(os.path.join(workdir, knot_name), "w") as f:
        for bank in range(2):
            for ky in range(33):
                for kx in range(33):
                    f.write("%d %d %d %s\n" % (bank, kx, ky, " ".join(str(v) for v in knots[bank, ky, kx])))
    description = os.path.join(workdir, "frame%d.txt" % index)
    with open(description, "w") as f:
        f.write("width %d\nheight %d\nbits 12\n" % (case["width"], case["height"]))
        f.write("roi %d %d\n" % (case["x0"], case["y0"]))
        f.write("demosaic %s\n" % ("bilinear" if case["mode"] == "bilinear" else "super"))
        f.write("half %d\n" % (1 if case["mode"] == "half" else 0))
        f.write("cal %d %d %d %d %d\n" % (case["knots_x"], case["knots_y"], case["spacing"], case["bank"],
                                          1 if case["bypass"] else 0))
        f.write("knots %s\nmatrices 1\n" % knot_name)
        f.write("pixels %s binary\n" % pixel_name)
    output = os.path.join(workdir, "out%d.txt" % index)
    subprocess.run([dump, description, output], check=True)
    table = np.loadtxt(output, dtype=np.int64, ndmin=2)
    if table.shape[1] != 2 + len(FIELDS) + 12:
        raise RuntimeError("model_dump wrote %d columns, expected %d" % (table.shape[1], 2 + len(FIELDS) + 12))
    wout, hout = int(table[:, 0].max()) + 1, int(table[:, 1].max()) + 1
    observed = {name: table[:, 2 + n].reshape(hout, wout) for n, name in enumerate(FIELDS)}
    return observed, table[:, 2 + len(FIELDS):]


def first_mismatch(name, observed, wanted, wout):
    where = np.argwhere(np.any(observed != wanted, axis=1) if observed.ndim == 2 else observed != wanted)
    if not len(where):
        return None
    n = int(where[0][0])
    return "%s at (%d,%d) %s, expected %s (%d pixels differ)" % (
        name, n % wout, n // wout, observed[n].tolist(), wanted[n].tolist(), len(where))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("model_dump", help="model_dump executable")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cases", type=int, default=48)
    args = parser.parse_args()
    dump = os.path.abspath(args.model_dump)
    if not os.access(dump, os.X_OK):
        print("FAIL: %s is not an executable" % dump)
        return 1

    rng = np.random.default_rng(args.seed)
    passed = failed = 0
    with tempfile.TemporaryDirectory() as workdir:
        for index, case in enumerate(make_cases(rng, args.cases)):
            knots = make_knots(rng, case["knots"])
            raw = rng.integers(0, 4096, size=(case["height"], case["width"]), dtype=np.int64)
            observed, model_matrices = run_model(dump, workdir, index, case, knots, raw)
            matrices, stokes, grid, geometry = expected(case, knots, observed)
            wout = observed["pad"].shape[1]
            label = "%-8s %dx%d roi %d,%d cal %d,%d,%d bank %d%s %s knots" % (
                case["mode"], case["width"], case["height"], case["x0"], case["y0"], case["knots_x"],
                case["knots_y"], case["spacing"], case["bank"], " bypass" if case["bypass"] else "", case["knots"])

            bad = []
            mismatch = first_mismatch("matrix", model_matrices, matrices, wout)
            if mismatch:
                bad.append(mismatch)
            model_stokes = np.stack([observed[name].ravel() for name in ("s0", "s1", "s2")], axis=1)
            mismatch = first_mismatch("s0,s1,s2", model_stokes, stokes, wout)
            if mismatch:
                bad.append(mismatch)
            bad += bound_faults(matrices, grid, geometry)
            if bad:
                failed += 1
                print("case %3d FAIL %s: %s" % (index, label, "; ".join(bad)))
            else:
                passed += 1
                print("case %3d pass %s" % (index, label))
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed or passed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
