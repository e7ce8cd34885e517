#!/usr/bin/env python3
"""Fixed-point study of the polarization descriptors."""

import argparse
import math
import pathlib
import re
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parent.parent
ROM_FILE = ROOT / "rtl" / "dpl_pol_recip_rom.v"

STK_W = 19
STK_MIN = -(1 << (STK_W - 1))
STK_MAX = (1 << (STK_W - 1)) - 1
FLOOR_MAX = (1 << (STK_W - 1)) - 1

# Chosen datapath, as built in the RTL
CHOSEN = {
    "iter": 15,      # CORDIC iterations
    "guard": 3,      # fraction bits below the normalized 16-bit vector
    "angle": 20,     # angle fraction bits, in turns
    "seed": 7,       # reciprocal table index bits
    "nr": 1,         # Newton-Raphson iterations
}

NORM_W = 16          # vector and s0 mantissa width after normalization
INV_GAIN_W = 16      # fraction bits of the inverse CORDIC gain
DOLP_TARGET = 32     # DoLP16 codes (2^-11)
AOLP_TARGET = 0.05   # degrees
MAG_MIN = 16         # Stokes codes

# Largest value each RTL register holds: signed CORDIC x and y (22 bits),
# then unsigned magnitude, gained magnitude, reciprocal and product
RTL_LIMITS = {
    "cordic": (1 << 21) - 1,
    "cordic_x_min": 0,
    "magnitude": (1 << 16) - 1,
    "gained": (1 << 16) - 1,
    "recip": (1 << 16) - 1,
    "product": (1 << 32) - 1,
    "scaled": (1 << 20) - 1,
}


# Constants

def atan_table(cfg):
    """CORDIC angles atan(2^-i) in units of 2^-angle turns."""
    scale = 1 << cfg["angle"]
    return [int(round(math.atan(2.0 ** -i) / (2.0 * math.pi) * scale))
            for i in range(cfg["iter"])]


def cordic_gain(iterations):
    gain = 1.0
    for i in range(iterations):
        gain *= math.sqrt(1.0 + 2.0 ** (-2 * i))
    return gain


def inv_gain(cfg):
    return int(round((1 << INV_GAIN_W) / cordic_gain(cfg["iter"])))


def seed_table(cfg):
    """Reciprocal seeds for the mantissa range [1, 2), Q0.16.

    Entry k is 1/m at the midpoint of its interval, which is the constant
    with the smallest worst relative error over that interval.
    """
    bits = cfg["seed"]
    entries = []
    for k in range(1 << bits):
        mid = 1.0 + (k + 0.5) / (1 << bits)
        entries.append(min(0xFFFF, int(round(65536.0 / mid))))
    return entries


def error_shift(cfg):
    """Right shift that brings 2^31 - m*r0 into a signed 16-bit word."""
    if cfg["nr"] == 0:
        return 0
    seeds = np.array(seed_table(cfg), dtype=np.int64)
    mant = np.arange(1 << 15, 1 << 16, dtype=np.int64)
    r0 = seeds[(mant >> (15 - cfg["seed"])) & ((1 << cfg["seed"]) - 1)]
    err = np.abs((1 << 31) - mant * r0).max()
    shift = 0
    while (err >> shift) >= (1 << 15):
        shift += 1
    return shift


# Fixed-point model

def lzc(value, width):
    """Leading zeros of value in a width-bit field, width - 1 for zero."""
    count = np.full(value.shape, width - 1, dtype=np.int64)
    for bit in range(width - 1, 0, -1):
        hit = ((value >> bit) & 1).astype(bool) & (count == width - 1)
        count = np.where(hit, width - 1 - bit, count)
    return count


def track(peaks, name, value):
    if peaks is not None:
        peaks[name] = max(peaks.get(name, 0), int(value))


def reciprocal(mant, cfg):
    """Seed plus Newton-Raphson reciprocal of a Q1.15 mantissa, Q0.16."""
    seeds = np.array(seed_table(cfg), dtype=np.int64)
    index = (mant >> (15 - cfg["seed"])) & ((1 << cfg["seed"]) - 1)
    recip = seeds[index]
    shift = error_shift(cfg)
    for _ in range(cfg["nr"]):
        product = mant * recip
        err = ((1 << 31) - product) >> shift
        corr = recip * err + (1 << (30 - shift))
        recip = np.minimum(recip + (corr >> (31 - shift)), 0xFFFF)
    return recip


def model(s0, s1, s2, floor, pad, cfg=CHOSEN, peaks=None):
    """Return (dolp16, aolp16, clamp, below) for int64 arrays of codes.

    peaks, if given, collects the largest magnitude that each register of
    the datapath takes, so the sweep can check the RTL widths.
    """
    s0 = np.asarray(s0, dtype=np.int64)
    s1 = np.asarray(s1, dtype=np.int64)
    s2 = np.asarray(s2, dtype=np.int64)
    floor = np.asarray(floor, dtype=np.int64)
    pad = np.asarray(pad, dtype=bool)
    guard = cfg["guard"]
    angle = cfg["angle"]

    # Fold into the first quadrant
    neg1 = s1 < 0
    neg2 = s2 < 0
    mag1 = np.abs(s1)
    mag2 = np.abs(s2)
    below = s0 <= floor
    zero = (mag1 | mag2) == 0
    s0_low = s0 & ((1 << (STK_W - 1)) - 1)

    # Normalize the vector and s0
    vec_shift = lzc(mag1 | mag2, STK_W)
    s0_shift = lzc(s0_low, STK_W - 1)
    norm1 = (mag1 << vec_shift) & ((1 << STK_W) - 1)
    norm2 = (mag2 << vec_shift) & ((1 << STK_W) - 1)
    x = (norm1 >> (STK_W - NORM_W)) << guard
    y = (norm2 >> (STK_W - NORM_W)) << guard
    s0_norm = (s0_low << s0_shift) & ((1 << (STK_W - 1)) - 1)
    mant = np.minimum((s0_norm + 2) >> 2, 0xFFFF)

    # Vectoring CORDIC
    z = np.zeros_like(x)
    for i, step in enumerate(atan_table(cfg)):
        up = y >= 0
        x, y, z = (np.where(up, x + (y >> i), x - (y >> i)),
                   np.where(up, y - (x >> i), y + (x >> i)),
                   np.where(up, z + step, z - step))
        track(peaks, "cordic", np.abs(x).max(initial=0))
        track(peaks, "cordic", np.abs(y).max(initial=0))
        track(peaks, "cordic_x_min", -x.min(initial=0))

    # Angle of the full circle, then AoLP16
    half = 1 << (angle - 1)
    theta = np.where(neg1, half - z, z)
    theta = np.where(neg2, -theta, theta)
    theta = np.where(zero, 0, theta)
    aolp = ((theta + (1 << (angle - 17))) >> (angle - 16)) & 0xFFFF
    aolp = np.where(aolp == 0xFFFF, 0xFFFE, aolp)

    # Magnitude without the gain
    mag_shift = NORM_W + guard - 14
    mag = (x + (1 << (mag_shift - 1))) >> mag_shift
    gained = (mag * inv_gain(cfg) + (1 << 14)) >> 15

    # DoLP from the reciprocal of s0
    recip = reciprocal(mant, cfg)
    product = gained * recip
    track(peaks, "magnitude", mag.max(initial=0))
    track(peaks, "gained", gained.max(initial=0))
    track(peaks, "recip", recip.max(initial=0))
    track(peaks, "product", product.max(initial=0))
    track(peaks, "scaled", (product >> 12).max(initial=0))
    big = vec_shift < s0_shift
    scaled = (product >> 12) >> np.clip(vec_shift - s0_shift, 0, None)
    clamp = big | (scaled > (1 << 17))
    dolp = np.where(clamp, 0xFFFF, np.minimum((scaled + 1) >> 1, 0xFFFF))

    # Floor and pad
    invalid = below | pad
    dolp = np.where(invalid, 0, dolp)
    aolp = np.where(invalid, 0xFFFF, aolp)
    clamp = clamp & ~invalid
    below = below & ~pad
    return dolp, aolp, clamp, below


# Double-precision reference

def reference(s0, s1, s2):
    s0 = np.asarray(s0, dtype=np.float64)
    s1 = np.asarray(s1, dtype=np.float64)
    s2 = np.asarray(s2, dtype=np.float64)
    with np.errstate(divide="ignore", invalid="ignore"):
        dolp = np.hypot(s1, s2) / s0
    theta = np.degrees(np.arctan2(s2, s1))
    aolp = np.where(theta < 0, theta / 2 + 180.0, theta / 2)
    return dolp, aolp


def errors(s0, s1, s2, cfg, peaks=None):
    """Worst DoLP16 error (codes) and AoLP16 error (degrees) where bound."""
    dolp, aolp, _, _ = model(s0, s1, s2, 0, False, cfg, peaks)
    ref_dolp, ref_aolp = reference(s0, s1, s2)
    bound = (s0 > 0) & (np.hypot(s1, s2) >= MAG_MIN)
    ref_code = np.minimum(ref_dolp * 65536.0, 65535.0)
    dolp_err = np.abs(dolp - ref_code)[bound]
    diff = np.abs(aolp * (180.0 / 65536.0) - ref_aolp)
    aolp_err = np.minimum(diff, 180.0 - diff)[bound]
    return dolp_err.max(), aolp_err.max(), int(bound.sum())


# Sweep sets

def malus_set(bits, rng):
    """Stokes codes of the ideal analysis of quantized Malus intensities."""
    step = 1 << (12 - bits)
    full = ((1 << bits) - 1) * step
    levels = np.unique(np.round(np.geomspace(8, full, 48)).astype(np.int64))
    dolps = np.linspace(0.0, 1.0, 41)
    angles = np.radians(np.linspace(0.0, 180.0, 721, endpoint=False))
    mean, dolp, angle = np.meshgrid(levels, dolps, angles, indexing="ij")
    mean = mean.ravel() + rng.uniform(-0.5, 0.5, mean.size) * step
    dolp = dolp.ravel()
    angle = angle.ravel()
    intens = []
    for k in range(4):
        value = mean * (1.0 + dolp * np.cos(2.0 * angle - k * np.pi / 2))
        value = np.clip(np.round(value / step) * step, 0, full)
        intens.append(4 * value.astype(np.int64))
    i0, i45, i90, i135 = intens
    return i0 + i90, i0 - i90, i45 - i135


def range_set(rng, count):
    """Codes over the whole 19-bit range, magnitude tied to s0."""
    s0 = np.round(np.exp(rng.uniform(np.log(1), np.log(STK_MAX), count)))
    dolp = rng.uniform(0.0, 1.1, count)
    mag = np.minimum(s0 * dolp, STK_MAX * 1.4)
    angle = rng.uniform(-np.pi, np.pi, count)
    s1 = np.clip(np.round(mag * np.cos(angle)), STK_MIN, STK_MAX)
    s2 = np.clip(np.round(mag * np.sin(angle)), STK_MIN, STK_MAX)
    return s0.astype(np.int64), s1.astype(np.int64), s2.astype(np.int64)


def small_set():
    """Every vector with |s1|, |s2| <= 24 against a range of s0."""
    grid = np.arange(-24, 25, dtype=np.int64)
    s1, s2 = np.meshgrid(grid, grid, indexing="ij")
    s0 = np.array([17, 24, 34, 100, 1000, 40000, 262143], dtype=np.int64)
    s0, s1 = np.meshgrid(s0, s1.ravel(), indexing="ij")
    s2 = np.tile(s2.ravel(), s0.shape[0])
    return s0.ravel(), s1.ravel(), s2


def mantissa_set():
    """Every normalized s0 mantissa against full-scale vectors."""
    s0 = np.arange(1 << 17, 1 << 18, dtype=np.int64)
    angle = np.linspace(0.0, 2.0 * np.pi, s0.size, endpoint=False)
    mag = s0 * 0.999
    return (s0, np.round(mag * np.cos(angle)).astype(np.int64),
            np.round(mag * np.sin(angle)).astype(np.int64))


def extreme_set():
    """Codes at the ends of the 19-bit range, s0 from 1 upwards."""
    ends = np.array([STK_MIN, STK_MIN + 1, -1, 0, 1, STK_MAX - 1, STK_MAX],
                    dtype=np.int64)
    s0 = np.array([1, 2, 3, 4095, 65535, STK_MAX], dtype=np.int64)
    s0, s1, s2 = np.meshgrid(s0, ends, ends, indexing="ij")
    return s0.ravel(), s1.ravel(), s2.ravel()


def sweep(cfg, rng, report, peaks=None):
    worst_dolp = 0.0
    worst_aolp = 0.0
    sets = [("malus %d-bit" % b, malus_set(b, rng)) for b in (8, 10, 12)]
    sets.append(("full range", range_set(rng, 400000)))
    sets.append(("small vectors", small_set()))
    sets.append(("s0 mantissas", mantissa_set()))
    sets.append(("extremes", extreme_set()))
    for name, (s0, s1, s2) in sets:
        dolp_err, aolp_err, count = errors(s0, s1, s2, cfg, peaks)
        worst_dolp = max(worst_dolp, dolp_err)
        worst_aolp = max(worst_aolp, aolp_err)
        if report:
            print("  %-14s %8d points  DoLP16 %6.2f codes  AoLP16 %.5f deg"
                  % (name, count, dolp_err, aolp_err))
    return worst_dolp, worst_aolp


# Generated files

def write_rom(cfg, path):
    seeds = seed_table(cfg)
    bits = cfg["seed"]
    lines = [
        "// Reciprocal seed table",
        "// Generated by scripts/pol_study.py --rom; do not edit.",
        "",
        "module dpl_pol_recip_rom (",
        "    input  wire [%d:0] addr," % (bits - 1),
        "    output reg  [15:0] data",
        ");",
        "",
        "  always @(*) begin",
        "    case (addr)",
    ]
    for k, seed in enumerate(seeds):
        lines.append("      %d'd%d: data = 16'd%d;" % (bits, k, seed))
    lines += [
        "      default: data = 16'd0;",
        "    endcase",
        "  end",
        "",
        "endmodule",
        "",
    ]
    path.write_text("\n".join(lines))
    print("pol_study: wrote %s (%d entries)" % (path.relative_to(ROOT), len(seeds)))


def corner_vectors():
    """Directed cases: axes, wrap, zero vector, floor, clamp, extremes."""
    cases = []
    for s1, s2 in [(0, 0), (1000, 0), (0, 1000), (-1000, 0), (0, -1000),
                   (-1000, 1), (-1000, -1), (1000, -1), (1000, 1),
                   (STK_MIN, 0), (STK_MIN, STK_MIN), (STK_MAX, STK_MAX),
                   (STK_MIN, STK_MAX), (STK_MAX, STK_MIN), (16, 0), (0, -16),
                   (1, 0), (0, 1), (-1, -1), (11, 11)]:
        for s0 in (1, 2, 1000, 1414, 1415, 65536, STK_MAX):
            cases.append((s0, s1, s2, 0, 0))
    for floor in (0, 1, 100, 4095, FLOOR_MAX):
        for s0 in (floor - 1, floor, floor + 1, STK_MIN, STK_MAX):
            if STK_MIN <= s0 <= STK_MAX:
                cases.append((s0, 300, -200, floor, 0))
    for s0 in (1000, 40000, 262143):
        for dolp in (0.999, 0.9999, 1.0, 1.0001, 1.001):
            for deg in (0.0, 30.0, 90.0, 135.0, 179.99, 180.0, -0.01):
                a = math.radians(deg)
                s1 = int(round(s0 * dolp * math.cos(a)))
                s2 = int(round(s0 * dolp * math.sin(a)))
                cases.append((s0, min(max(s1, STK_MIN), STK_MAX),
                              min(max(s2, STK_MIN), STK_MAX), 0, 0))
    for s1 in (-5, 5, STK_MAX):
        cases.append((0, s1, 7, 0, 1))
        cases.append((STK_MAX, s1, 7, 10, 1))
    return cases


def write_vectors(path, count, seed, cfg):
    """Inputs and model outputs, one pixel a line."""
    rng = np.random.default_rng(seed)
    cases = corner_vectors()
    sweep_sets = [malus_set(b, rng) for b in (8, 10, 12)]
    sweep_sets += [small_set(), mantissa_set(), extreme_set()]
    for s0, s1, s2 in sweep_sets:
        pick = rng.choice(s0.size, min(s0.size, count // 16), replace=False)
        zeros = np.zeros(pick.size, dtype=np.int64)
        cases += list(zip(s0[pick], s1[pick], s2[pick], zeros, zeros))
    s0, s1, s2 = range_set(rng, count // 4)
    floor = np.where(rng.random(s0.size) < 0.1,
                     rng.integers(0, 2000, s0.size), 0)
    cases += list(zip(s0, s1, s2, floor, np.zeros(s0.size, dtype=np.int64)))
    rest = count - len(cases)
    if rest > 0:
        s0 = rng.integers(STK_MIN, STK_MAX + 1, rest)
        s1 = rng.integers(STK_MIN, STK_MAX + 1, rest)
        s2 = rng.integers(STK_MIN, STK_MAX + 1, rest)
        small = rng.random(rest) < 0.3
        s1 = np.where(small, s1 >> rng.integers(0, 18, rest), s1)
        s2 = np.where(small, s2 >> rng.integers(0, 18, rest), s2)
        floor = rng.integers(0, FLOOR_MAX + 1, rest) >> rng.integers(0, 18, rest)
        pad = (rng.random(rest) < 0.05).astype(np.int64)
        cases += list(zip(s0, s1, s2, floor, pad))
    arr = np.array(cases, dtype=np.int64)
    dolp, aolp, clamp, below = model(arr[:, 0], arr[:, 1], arr[:, 2],
                                     arr[:, 3], arr[:, 4], cfg)
    with open(path, "w") as out:
        for row, d, a, c, b in zip(arr, dolp, aolp, clamp, below):
            out.write("%d %d %d %d %d %d %d %d %d\n"
                      % (row[0], row[1], row[2], row[3], row[4], d, a, c, b))
    print("pol_study: wrote %d vectors to %s" % (len(arr), path))


# RTL constants

def rtl_param(path, name):
    text = (ROOT / "rtl" / path).read_text()
    match = re.search(r"\b%s\s*=\s*(?:\d+'d)?(\d+)" % name, text)
    if not match:
        raise SystemExit("pol_study: %s not found in rtl/%s" % (name, path))
    return int(match.group(1))


def check_rtl(cfg):
    """Compare the constants written in the RTL with the model's."""
    text = (ROOT / "rtl" / "dpl_pol_cordic.v").read_text()
    table = {int(k): int(v) for k, v in
             re.findall(r"(\d+): atan_step = \d+'d(\d+);", text)}
    rom = {int(k): int(v) for k, v in
           re.findall(r"\d+'d(\d+): data = 16'd(\d+);", ROM_FILE.read_text())}
    expected = {
        "ITER": (rtl_param("dpl_pol.v", "ITER"), cfg["iter"]),
        "GUARD": (rtl_param("dpl_pol_lane.v", "GUARD"), cfg["guard"]),
        "ANGLE_W": (rtl_param("dpl_pol_lane.v", "ANGLE_W"), cfg["angle"]),
        "NORM_W": (rtl_param("dpl_pol_lane.v", "NORM_W"), NORM_W),
        "INV_GAIN": (rtl_param("dpl_pol_lane.v", "INV_GAIN"), inv_gain(cfg)),
        "SEED_BITS": (rtl_param("dpl_pol_recip.v", "SEED_BITS"), cfg["seed"]),
        "ERROR_SHIFT": (rtl_param("dpl_pol_recip.v", "ERROR_SHIFT"),
                        error_shift(cfg)),
        "atan table": ([table.get(i) for i in range(cfg["iter"])],
                       atan_table(cfg)),
        "seed table": ([rom.get(i) for i in range(1 << cfg["seed"])],
                       seed_table(cfg)),
    }
    ok = True
    for name, (found, want) in expected.items():
        if found != want:
            print("pol_study: RTL %s is %s, model has %s" % (name, found, want))
            ok = False
    print("pol_study: RTL constants %s" % ("match" if ok else "DIFFER"))
    return ok


# Main

def variants():
    """Alternatives around the chosen point, one parameter at a time."""
    out = []
    for key, values in (("iter", (12, 13, 14, 16)), ("guard", (0, 1, 5)),
                        ("angle", (17, 18)), ("seed", (5, 6)),
                        ("nr", (0, 2))):
        for value in values:
            cfg = dict(CHOSEN)
            cfg[key] = value
            if key == "nr" and value == 0:
                cfg["seed"] = 10
            out.append(cfg)
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--variants", action="store_true",
                        help="also sweep the alternatives to the chosen widths")
    parser.add_argument("--rom", action="store_true",
                        help="write the reciprocal seed table")
    parser.add_argument("--vectors", metavar="FILE",
                        help="write test vectors with model outputs")
    parser.add_argument("--count", type=int, default=20000)
    args = parser.parse_args()

    if args.rom:
        write_rom(CHOSEN, ROM_FILE)
    if args.vectors:
        write_vectors(args.vectors, args.count, args.seed, CHOSEN)
        return 0

    rng = np.random.default_rng(args.seed)
    print("pol_study: chosen %s, gain 1/%.6f = %d/65536, error shift %d"
          % (CHOSEN, cordic_gain(CHOSEN["iter"]), inv_gain(CHOSEN),
             error_shift(CHOSEN)))
    peaks = {}
    worst_dolp, worst_aolp = sweep(CHOSEN, rng, True, peaks)
    print("pol_study: worst DoLP16 %.2f codes (target %d), AoLP16 %.5f deg"
          " (target %.2f)" % (worst_dolp, DOLP_TARGET, worst_aolp, AOLP_TARGET))
    ok = worst_dolp <= DOLP_TARGET and worst_aolp <= AOLP_TARGET
    ok = check_rtl(CHOSEN) and ok
    for name, limit in RTL_LIMITS.items():
        fits = peaks.get(name, 0) <= limit
        ok = ok and fits
        print("pol_study: peak %-12s %10d of %10d %s"
              % (name, peaks.get(name, 0), limit, "" if fits else "OVERFLOW"))

    if args.variants:
        print("pol_study: variants")
        for cfg in variants():
            d, a = sweep(cfg, np.random.default_rng(args.seed), False)
            changed = {k: v for k, v in cfg.items() if v != CHOSEN[k]}
            print("  %-28s DoLP16 %7.2f codes  AoLP16 %.5f deg"
                  % (changed, d, a))

    print("pol_study: %s" % ("passed" if ok else "FAILED"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
