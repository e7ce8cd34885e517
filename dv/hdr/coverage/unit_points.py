#!/usr/bin/env python3
"""Check that every cover point of the HDR unit checkers is hit, or listed as unreached with a reason."""

import argparse
import os
import re
import sys

DATA_LINE = re.compile(r"^C '(.*)' (\d+)$")


def read_points(path, sources, skip):
    # Sum each checker's points over its instances, keyed by module and label
    points = {}
    with open(path, encoding="utf-8", errors="replace") as data:
        for text in data:
            match = DATA_LINE.match(text.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.partition("\x02")[::2] for item in match.group(1).split("\x01") if item)
            source = os.path.normpath(fields.get("f", ""))
            page = fields.get("page", "")
            if not (os.path.dirname(source) in sources or source in sources) or not page.startswith("v_user/"):
                continue
            module = os.path.basename(source)[: -len(".sv")]
            if module == skip:
                continue
            key = f"{module}.{fields.get('o') or 'line' + fields.get('l', '')}"
            points[key] = points.get(key, 0) + int(match.group(2))
    return points


def read_unreached(path):
    # Each line names a point as module.label and gives the reason
    unreached = {}
    problems = []
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split(None, 1)
            if len(words) < 2:
                problems.append(f"{path}:{number}: needs a point and a reason")
                continue
            unreached[words[0]] = words[1]
    return unreached, problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True)
    parser.add_argument("--checkers", nargs="+", default=["dv/hdr/checkers"],
                        help="checker folders, or single checker files, whose points are read")
    parser.add_argument("--cover-module", default="dpl_hdr_cover")
    parser.add_argument("--unreached", required=True)
    args = parser.parse_args()

    print(f"unit points: reading {args.data}", flush=True)
    sources = {os.path.normpath(source) for source in args.checkers}
    points = read_points(args.data, sources, args.cover_module)
    unreached, problems = read_unreached(args.unreached)
    failed = len(problems)
    for problem in problems:
        print(f"FAIL  {problem}", flush=True)
    if not points:
        failed += 1
        print(f"FAIL  no cover point of {' '.join(args.checkers)} in {args.data}", flush=True)

    # Report each point, and each listed point that is hit or no longer exists
    for key, count in sorted(points.items()):
        if key in unreached:
            ok = count == 0
            print(f"{'KNOWN' if ok else 'FAIL '} {key}: {count} hits, listed as unreached ({unreached[key]})", flush=True)
        else:
            ok = count > 0
            print(f"{'PASS ' if ok else 'FAIL '} {key}: {count} hits", flush=True)
        failed += not ok
    for key in sorted(set(unreached) - set(points)):
        failed += 1
        print(f"FAIL  {key} is listed as unreached but not measured", flush=True)

    hit = sum(1 for count in points.values() if count > 0)
    print(f"unit points: {hit} of {len(points)} hit, {len(unreached)} listed as unreached, {failed} failed", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
