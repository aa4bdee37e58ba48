#!/usr/bin/env python3
# Synthesis summary table

import argparse
import re
import sys
from pathlib import Path

SLACK_MARGIN = 300.0
SUMMARY_KEYS = ["design", "cells", "area", "macros", "worst_slack", "failing_ends"]
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\. .* Peak memory: (\d+)KB\.$")
PATH_LINE = re.compile(r"^path (-?[\d.]+) (\d+) (\S+) (\S+)$")
INSTANCE_LINE = re.compile(r"^instance (\S+) (-?[\d.]+|unconstrained)$")
PATH_HEAD = "== path list, slow corner"
INSTANCE_HEAD = "== worst slack per top-level instance, slow corner"
SUMMARY_HEAD = "== summary, slow corner, reset port excluded"


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text(errors="replace").splitlines()


def section(lines, start, end, path):
    try:
        first = lines.index(start)
        last = lines.index(end, first + 1)
    except ValueError:
        raise ReportError(f"no section '{start}' ending in '{end}' in {path}")
    return lines[first + 1:last]


def parse_sta(path, design):
    lines = read_lines(path)
    paths = []
    for line in section(lines, PATH_HEAD, INSTANCE_HEAD, path):
        match = PATH_LINE.match(line)
        if not match:
            raise ReportError(f"unparsed line in {path}: {line}")
        paths.append((float(match[1]), int(match[2]), match[3], match[4]))
    instances = {}
    for line in section(lines, INSTANCE_HEAD, SUMMARY_HEAD, path):
        match = INSTANCE_LINE.match(line)
        if not match:
            raise ReportError(f"unparsed line in {path}: {line}")
        instances[match[1]] = None if match[2] == "unconstrained" else float(match[2])
    summary = {}
    for line in section(lines, SUMMARY_HEAD, "== end", path):
        fields = line.split()
        if len(fields) != 2 or fields[0] not in SUMMARY_KEYS or fields[0] in summary:
            raise ReportError(f"unparsed line in {path}: {line}")
        summary[fields[0]] = fields[1]
    missing = [key for key in SUMMARY_KEYS if key not in summary]
    if missing:
        raise ReportError(f"no {', '.join(missing)} in {path}")
    if summary["design"] != design:
        raise ReportError(f"{path} times {summary['design']}, not {design}")
    try:
        result = {
            "cells": int(summary["cells"]),
            "area": float(summary["area"]),
            "macros": int(summary["macros"]),
            "slack": float(summary["worst_slack"]),
            "failing": int(summary["failing_ends"]),
        }
    except ValueError as error:
        raise ReportError(f"bad figure in {path}: {error}")
    # An unconstrained design reports an infinite slack and no paths
    if not paths or abs(result["slack"]) > 1e6:
        raise ReportError(f"no constrained path in {path}")
    result["paths"] = paths
    result["instances"] = instances
    return result


def parse_elapsed(path):
    for line in reversed(read_lines(path)):
        match = ELAPSED.match(line)
        if match:
            hours, minutes, seconds, peak_kb = match.groups()
            wall = int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
            return wall, int(peak_kb) / 1024
    raise ReportError(f"no elapsed time in {path}")


def parse_time_file(path):
    lines = read_lines(path)
    fields = lines[-1].split() if lines else []
    if len(fields) != 2:
        raise ReportError(f"unparsed time file {path}")
    return float(fields[0]), int(fields[1]) / 1024


def synth_cost(root, build, nickname, steps=("1_1_yosys_canonicalize", "1_2_yosys", "1_synth")):
    logs = root / "logs" / "asap7" / nickname / build
    wall = 0.0
    peak = 0.0
    for step in steps:
        step_wall, step_peak = parse_elapsed(logs / f"{step}.log")
        wall += step_wall
        peak = max(peak, step_peak)
    return wall, peak


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True, type=Path)
    parser.add_argument("--build", required=True)
    parser.add_argument("--shell", default="oui_rx_shell")
    parser.add_argument("designs", nargs="+")
    args = parser.parse_args()

    # Read every design, collecting all problems before failing
    rows = {}
    errors = []
    for design in args.designs:
        try:
            logs = args.dir / "logs" / "asap7" / design / args.build
            row = parse_sta(logs / "1_3_sta.log", design)
            row["sta_wall"], row["sta_peak"] = parse_time_file(logs / "1_3_sta.time")
            # The top's netlist comes from the shell run plus the join
            if design == "oui_rx":
                shell_wall, shell_peak = synth_cost(args.dir, args.build, args.shell,
                                                    ("1_1_yosys_canonicalize", "1_2_yosys"))
                join_wall, join_peak = synth_cost(args.dir, args.build, design)
                row["syn_wall"] = shell_wall + join_wall
                row["syn_peak"] = max(shell_peak, join_peak)
            else:
                row["syn_wall"], row["syn_peak"] = synth_cost(args.dir, args.build, design)
            rows[design] = row
        except ReportError as error:
            errors.append(str(error))

    # Each unit's worst register input inside the whole receiver
    top = rows.get("oui_rx")
    for design, row in rows.items():
        row["context"] = ""
        if top is None or design == "oui_rx":
            continue
        instance = "u_" + design.removeprefix("oui_")
        slack = top["instances"].get(instance)
        if slack is None:
            errors.append(f"no constrained register input of {instance} in the oui_rx timing")
        else:
            row["context"] = f"{slack:.1f}"

    # Print the table
    print(f"== synthesis, {args.build} build, slow corner (WC), before placement, data pins only")
    print(f"{'design':<10} {'cells':>9} {'area um2':>10} {'macros':>6} {'WNS ps':>9} {'in oui_rx':>9}"
          f" {'failing':>8} {'synth min':>9} {'synth MB':>8} {'sta min':>7} {'sta MB':>7}")
    for design in args.designs:
        if design not in rows:
            print(f"{design:<10} {'missing':>9}")
            continue
        row = rows[design]
        print(f"{design:<10} {row['cells']:>9,} {row['area']:>10.1f} {row['macros']:>6} {row['slack']:>9.1f}"
              f" {row['context']:>9} {row['failing']:>8} {row['syn_wall'] / 60:>9.1f} {row['syn_peak']:>8.0f}"
              f" {row['sta_wall'] / 60:>7.1f} {row['sta_peak']:>7.0f}")

    # List the worst paths of every design under the margin
    for design, row in rows.items():
        if row["slack"] >= SLACK_MARGIN:
            continue
        print(f"== worst paths of {design} (slack ps, logic depth, start, end)")
        for slack, depth, start, end in row["paths"]:
            print(f"{slack:>9.1f} {depth:>4} {start} -> {end}")

    # Fail on a missing figure or on any design that misses timing
    for error in errors:
        print(f"FAIL synth-report: {error}")
    late = [design for design, row in rows.items() if row["slack"] < 0]
    if late:
        print(f"FAIL synth: negative slack in {', '.join(late)}")
    if errors or late:
        return 1
    print("PASS synth: every design meets 2,500 ps at the slow corner")
    return 0


if __name__ == "__main__":
    sys.exit(main())
