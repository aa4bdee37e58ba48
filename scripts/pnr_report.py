#!/usr/bin/env python3
"""Unit layout summary"""

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text(errors="replace")


def parse_corners(path, stage):
    values = {}
    ports = {"input": [], "output": []}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if words[0] in ports and len(words) == 2:
            ports[words[0]].append(words[1])
            continue
        if len(words) != 2:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        try:
            values[words[0]] = float(words[1])
        except ValueError:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'") from None
    needed = ["cells", "macros", "core_area_um2", "utilization_pct", "clocks"]
    if stage == "final":
        needed.append("unrouted_nets")
    needed += [f"{c}_{k}_wns_ps" for c in CORNERS for k in ("setup", "hold")]
    missing = [k for k in needed if k not in values]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return values, ports


def sdc_port_delays(path):
    """Map each port named in an input or output delay to the set of min/max it has."""
    delays = {}
    port_list = re.compile(r"\[get_ports\s+(\{[^}]*\}|\S+)\]")
    for line in read_text(path).splitlines():
        words = line.split()
        if not words or words[0] not in ("set_input_delay", "set_output_delay"):
            continue
        kind = "input" if words[0] == "set_input_delay" else "output"
        sides = {s for s in ("min", "max") if f"-{s}" in words} or {"min", "max"}
        found = port_list.findall(line)
        if not found:
            raise ReportError(f"{path}: no port in '{line}'")
        for group in found:
            for name in group.strip("{}").split():
                delays.setdefault((kind, name.replace("\\", "")), set()).update(sides)
    return delays


def route_drc_count(log_dir, report_dir):
    metrics = log_dir / "5_2_route.json"
    data = json.loads(read_text(metrics))
    key = "detailedroute__route__drc_errors"
    if key not in data:
        raise ReportError(f"{metrics}: no {key}")
    count = int(data[key])
    # cross-check the metric against the router's own marker file
    drc_report = report_dir / "5_route_drc.rpt"
    if drc_report.is_file():
        markers = sum(1 for line in read_text(drc_report).splitlines() if line.startswith("violation type"))
        if markers != count:
            raise ReportError(f"{drc_report}: {markers} markers but the metric says {count}")
    return count


def run_figures(log_dir):
    elapsed = 0.0
    peak_kb = 0
    pattern = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")
    logs = sorted(log_dir.glob("[1-6]_*.log"))
    if not logs:
        raise ReportError(f"no step logs in {log_dir}")
    for log in logs:
        for line in read_text(log).splitlines():
            match = pattern.search(line)
            if match:
                hours, minutes, seconds, memory = match.groups()
                elapsed += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
                peak_kb = max(peak_kb, int(memory))
    return elapsed / 60.0, peak_kb / 1024.0 / 1024.0


def unit_line(base, unit, build, stage):
    variant = build if stage == "final" else f"{build}-grt"
    tail = Path(PLATFORM) / unit / variant
    report_dir = base / unit / "reports" / tail
    log_dir = base / unit / "logs" / tail
    result_dir = base / unit / "results" / tail

    corners_name = "7_corners.rpt" if stage == "final" else "7_corners_grt.rpt"
    values, ports = parse_corners(report_dir / corners_name, stage)
    if values["clocks"] < 1:
        raise ReportError(f"{unit}: no clock defined")

    # check every data port has a minimum and a maximum delay
    delays = sdc_port_delays(result_dir / ("6_final.sdc" if stage == "final" else "5_1_grt.sdc"))
    for kind in ("input", "output"):
        if not ports[kind]:
            raise ReportError(f"{unit}: no {kind} ports listed")
        for name in ports[kind]:
            have = delays.get((kind, name), set())
            if have != {"min", "max"}:
                lacking = " and ".join(sorted({"min", "max"} - have))
                raise ReportError(f"{unit}: {kind} {name} has no {lacking} delay")

    minutes, peak_gb = run_figures(log_dir)
    slacks = [values[f"{c}_{k}_wns_ps"] for c in CORNERS for k in ("setup", "hold")]
    if stage == "final":
        drc = route_drc_count(log_dir, report_dir)
        unrouted = f"{values['unrouted_nets']:.0f}"
        passed = drc == 0 and values["unrouted_nets"] == 0 and min(slacks) >= 0.0
    else:
        # global routing only: no detailed route, so the slack is the only goal checked
        drc = unrouted = "-"
        passed = min(slacks) >= 0.0
    row = [unit, build, f"{values['cells']:.0f}", f"{values['macros']:.0f}",
           f"{values['core_area_um2']:.0f}", f"{values['utilization_pct']:.1f}"]
    row += [f"{s:.1f}" for s in slacks]
    row += [f"{drc}", unrouted, f"{minutes:.0f}", f"{peak_gb:.1f}",
            "pass" if passed else "FAIL"]
    return row, passed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, type=Path, help="layout build folder")
    parser.add_argument("--stage", choices=("final", "grt"), default="final",
                        help="routed layout, or placement and global routing only")
    parser.add_argument("units", nargs="+", help="unit:build pairs")
    args = parser.parse_args()

    header = ["unit", "build", "cells", "macros", "core_um2", "util_%",
              "WC_setup", "WC_hold", "BC_setup", "BC_hold", "drc", "unrouted", "min", "peak_GB", "result"]
    rows = [header]
    failures = 0
    for pair in args.units:
        unit, _, build = pair.partition(":")
        print(f"reading {unit} ({build or 'no'} build)", file=sys.stderr)
        try:
            if not build:
                raise ReportError(f"{pair}: no build named")
            row, passed = unit_line(args.dir, unit, build, args.stage)
        except (ReportError, json.JSONDecodeError) as error:
            print(f"FAIL {unit}: {error}", file=sys.stderr)
            failures += 1
            continue
        rows.append(row)
        failures += 0 if passed else 1

    # print the table with slacks in ps
    widths = [max(len(r[i]) for r in rows) for i in range(len(header))]
    for row in rows:
        print("  ".join(cell.rjust(width) for cell, width in zip(row, widths)))
    print(f"{len(args.units) - failures} of {len(args.units)} units pass")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
