#!/usr/bin/env python3
"""Layout results against the release criteria"""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
CLOCK_PORT = "aclk"


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def read_metrics(path, keys):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error
    values = {}
    for key in keys:
        if key not in metrics:
            raise ReportError(f"{path}: no metric {key}")
        values[key] = float(metrics[key])
    return values


def read_corners(path):
    """Summary, worst path and failing ends per unit, by corner and check."""
    summary = {}
    worst = {}
    units = {}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        words = line.split()
        if not words or words[0] == "stage":
            continue
        if words[0] == "corner" and len(words) == 9:
            corner, check = words[1], words[2]
            summary[(corner, check)] = (float(words[4]), float(words[6]), int(words[8]))
        elif words[0] == "worst" and len(words) == 9 and words[6] == "->":
            worst[(words[1], words[2])] = (float(words[3]), words[4], words[5], words[7], words[8])
        elif words[0] == "unit" and len(words) == 5:
            units.setdefault((words[1], words[2]), {})[words[3]] = int(words[4])
        else:
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in summary or (corner, check) not in worst:
                raise ReportError(f"{path}: no {check} result at corner {corner}")
    return summary, worst, units


def read_unrouted(path):
    match = re.search(r"^nets (\d+) unrouted (\d+)$", read_text(path), re.M)
    if not match:
        raise ReportError(f"{path}: no count of unrouted nets")
    return int(match.group(1)), int(match.group(2))


def read_drc(path, metrics_path):
    """Count the router's violations; its list may hold a sample of them."""
    text = read_text(path)
    listed = len(re.findall(r"^\s*violation type:", text, re.M | re.I))
    if listed == 0 and text.strip():
        raise ReportError(f"{path}: holds text but no violation entries")
    counted = int(read_metrics(metrics_path, ("detailedroute__route__drc_errors",))[
        "detailedroute__route__drc_errors"])
    if (counted == 0) != (listed == 0) or listed > counted:
        raise ReportError(f"{path}: {listed} violations listed, {counted} in {metrics_path}")
    return counted


def read_ports(netlist_path, sdc_path, design):
    """Ports of the routed netlist that lack a minimum or a maximum delay."""
    netlist = read_text(netlist_path)
    header = re.search(rf"^module {design}\s*\((.*?)\);(.*?)^endmodule",
                       netlist, re.S | re.M)
    if not header:
        raise ReportError(f"{netlist_path}: no module {design}")
    ports = {}
    for direction, width, names in re.findall(
            r"^\s*(input|output)\s+(\[\d+:\d+\]\s+)?([^;]+);", header.group(2), re.M):
        for name in names.split(","):
            name = name.strip().lstrip("\\")
            if width:
                high, low = (int(bound) for bound in width.strip()[1:-1].split(":"))
                for bit in range(min(high, low), max(high, low) + 1):
                    ports[f"{name}[{bit}]"] = direction
            else:
                ports[name] = direction
    if not ports:
        raise ReportError(f"{netlist_path}: module {design} has no ports")

    delays = {}
    for line in read_text(sdc_path).splitlines():
        match = re.match(r"set_(input|output)_delay .*?-(min|max) .*\[get_ports \{(.+)\}\]$", line)
        if match:
            direction = "input" if match.group(1) == "input" else "output"
            for name in match.group(3).split():
                delays.setdefault((direction, name.lstrip("\\")), set()).add(match.group(2))
        elif line.startswith(("set_input_delay", "set_output_delay")):
            raise ReportError(f"{sdc_path}: cannot read '{line}'")

    missing = []
    for name, direction in sorted(ports.items()):
        if name == CLOCK_PORT:
            continue
        if delays.get((direction, name), set()) != {"min", "max"}:
            missing.append(name)
    return len(ports) - 1, missing


# Exit 1 on a failed criterion, 2 on a missing or unreadable report
def main():
    if len(sys.argv) != 3:
        print("usage: pnr_report.py WORK_DIR DESIGN")
        return 2
    work, design = Path(sys.argv[1]), sys.argv[2]
    logs = work / "logs/asap7" / design / "base"
    reports = work / "reports/asap7" / design / "base"
    results = work / "results/asap7" / design / "base"

    print(f"pnr-report: reading {work}")
    try:
        metrics = read_metrics(logs / "6_report.json", (
            "finish__design__instance__count",
            "finish__design__instance__area",
            "finish__design__instance__utilization"))
        summary, worst, units = read_corners(reports / "6_final_corners.rpt")
        nets, unrouted = read_unrouted(reports / "6_final_routing.rpt")
        drc = read_drc(reports / "5_route_drc.rpt", logs / "5_2_route.json")
        port_count, unconstrained = read_ports(results / "6_final.v", results / "6_final.sdc", design)
    except ReportError as error:
        print(f"pnr-report: FAIL, {error}")
        return 2

    failures = []
    rows = [
        ("instances, fill included", f"{metrics['finish__design__instance__count']:.0f}", ""),
        ("area (um2)", f"{metrics['finish__design__instance__area']:.0f}", ""),
        ("utilization", f"{100 * metrics['finish__design__instance__utilization']:.1f} %", ""),
        ("signal nets", f"{nets}", ""),
        ("unrouted nets", f"{unrouted}", "fail" if unrouted else "pass"),
        ("router DRC violations", f"{drc}", "fail" if drc else "pass"),
        ("ports with min and max delay",
         f"{port_count - len(unconstrained)} of {port_count}",
         "fail" if unconstrained else "pass"),
    ]
    if unrouted:
        failures.append(f"{unrouted} unrouted nets")
    if drc:
        failures.append(f"{drc} DRC violations")
    if unconstrained:
        failures.append("ports without both delays: " + " ".join(unconstrained[:8]))
    for corner in CORNERS:
        for check in CHECKS:
            wns, tns, failing = summary[(corner, check)]
            verdict = "fail" if wns < 0 else "pass"
            rows.append((f"{check} WNS / TNS at {corner} (ps)",
                         f"{wns:.1f} / {tns:.1f} ({failing} ends)", verdict))
            if wns < 0:
                failures.append(f"{check} slack {wns:.1f} ps at {corner}")

    width = max(len(row[0]) for row in rows)
    for name, value, verdict in rows:
        print(f"  {name:<{width}}  {value:<28} {verdict}")

    for corner in CORNERS:
        for check in CHECKS:
            slack, start_unit, start, end_unit, end = worst[(corner, check)]
            print(f"  worst {check} at {corner}: {slack:.1f} ps, {start} ({start_unit}) -> {end} ({end_unit})")
            by_unit = units.get((corner, check))
            if by_unit:
                counts = ", ".join(f"{unit} {count}" for unit, count in sorted(by_unit.items()))
                print(f"    failing ends by unit: {counts}")

    if failures:
        print("pnr-report: FAIL, " + "; ".join(failures))
        return 1
    print("pnr-report: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
