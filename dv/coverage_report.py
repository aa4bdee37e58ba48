#!/usr/bin/env python3
"""Run one build's tests with coverage, report RTL lines and branches and the cover points."""

import argparse
import concurrent.futures
import fnmatch
import os
import re
import subprocess
import sys
import time
from collections import defaultdict

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "tests"))
import run_tests  # noqa: E402

def read_waivers(path):
    """Return [(file pattern, first line, last line, reason)]."""
    waivers = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 1)
            if len(fields) < 2:
                raise ValueError(f"{path}:{number}: a waiver needs a reason")
            match = re.fullmatch(r"([^:]+)(?::(\d+)(?:-(\d+))?)?", fields[0])
            if not match:
                raise ValueError(f"{path}:{number}: cannot parse '{fields[0]}'")
            first = int(match.group(2)) if match.group(2) else None
            last = int(match.group(3)) if match.group(3) else first
            waivers.append((match.group(1), first, last, fields[1]))
    return waivers


def read_bin_waivers(path, build):
    """Return [(bin pattern, reason)] of the build, from lines of pattern[@build] and reason."""
    waivers = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 1)
            if len(fields) < 2:
                raise ValueError(f"{path}:{number}: a bin waiver needs a reason")
            pattern, _, only = fields[0].partition("@")
            if only and only not in run_tests.BUILDS:
                raise ValueError(f"{path}:{number}: unknown build '{only}'")
            if not only or only == build:
                waivers.append((pattern, fields[1]))
    return waivers


def read_plan(path):
    """Return the cover points (covergroup.point) named in the test plan's cover point section."""
    points = []
    inside = False
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    for number, line in enumerate(lines):
        if number + 1 < len(lines) and re.fullmatch(r"-{3,}", lines[number + 1].strip()):
            inside = line.strip() == "Cover points"
            continue
        if inside:
            points.extend(re.findall(r"``(cg_\w+\.\w+)``", line))
    if not points:
        raise ValueError(f"{path}: no cover point in a 'Cover points' section")
    return points


def parse_point(key):
    """Split one coverage key into its fields."""
    fields = {}
    for item in key.split("\x01")[1:]:
        name, _, value = item.partition("\x02")
        fields[name] = value
    return fields


def read_points(path):
    """Return [(fields, count)] from a Verilator coverage data file."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                raise ValueError(f"{path}:{number}: cannot parse coverage record")
            points.append((parse_point(match.group(1)), int(match.group(2))))
    return points


def span_of(fields):
    """Return the source lines of one point (key S, such as 60-62 or 63,65)."""
    numbers = []
    for item in fields.get("S", fields.get("l", "0")).split(","):
        first, _, last = item.partition("-")
        numbers.extend(range(int(first), int(last or first) + 1))
    return numbers


def unit_of(path):
    """Name the unit from the RTL path (rtl/<unit>/..., top-level files go to 'top')."""
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def run_tests_with_coverage(args):
    """Run every test of the build, each writing its own data file."""
    tests = [t for t in run_tests.read_list(args.list) if t[1] == args.tb_build]
    if not tests:
        raise ValueError(f"no {args.tb_build}-build test in the list")
    run_tests.clear_coverage(args.build, args.tb_build)

    print(f"== coverage: {len(tests)} {args.tb_build}-build runs on {args.jobs} jobs", flush=True)
    results = []
    recorded = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_tests.run_one, run_tests.with_coverage(test, args.build),
                               args.build, args.timeout): test
                   for test in tests}
        for done, future in enumerate(concurrent.futures.as_completed(futures), 1):
            name, ok, seconds, summary, _ = future.result()
            test = futures[future]
            dat = run_tests.coverage_file(args.build, test)
            verdict = "PASS" if ok else "FAIL"
            print(f"[{done}/{len(tests)}] {verdict}  {name}  {seconds:.1f} s"
                  f"{'' if ok else '  ' + summary}", flush=True)
            results.append((name, ok, os.path.isfile(dat), dat))
            recorded.append((test, ok))
    run_tests.write_record(args.build, args.tb_build, args.timeout, recorded)
    return results


def take_recorded_runs(args):
    """Return the runs of make test when their record matches, else run the list."""
    tests = [t for t in run_tests.read_list(args.list) if t[1] == args.tb_build]
    if not tests:
        raise ValueError(f"no {args.tb_build}-build test in the list")
    if not args.rerun:
        results, reason = run_tests.read_record(args.build, args.tb_build, args.timeout, tests)
        if results is not None:
            print(f"== coverage: taking the {len(results)} {args.tb_build}-build runs recorded in "
                  f"{run_tests.record_path(args.build, args.tb_build)}", flush=True)
            return results
        print(f"== coverage: running the list, because {reason}", flush=True)
    return run_tests_with_coverage(args)


def report_cover_points(bins, properties, plan, bin_waivers):
    """Print the cover point summary and return the shortfalls."""
    shortfall = []
    points = defaultdict(list)
    for name in bins:
        group, point, _ = name.split(".", 2)
        points[f"{group}.{point}"].append(name)
    groups = sorted({name.split(".")[0] for name in points})

    # check the plan and the data name the same points
    for point in plan:
        if point not in points:
            shortfall.append(f"cover point {point} of the test plan has no bin in the data")
    for point in sorted(points):
        if point not in plan:
            shortfall.append(f"cover point {point} is not in the test plan")

    # check every unhit bin has a waiver with a reason
    every = dict(bins)
    every.update(properties)
    used = set()
    waived_names = {}
    for index, (pattern, reason) in enumerate(bin_waivers):
        matched = [name for name in every if fnmatch.fnmatchcase(name, pattern)]
        if not matched:
            shortfall.append(f"bin waiver {pattern} matches no bin or cover property")
            continue
        used.add(index)
        for name in matched:
            if every[name] > 0:
                shortfall.append(f"waived bin {name} is hit, remove its waiver")
            waived_names[name] = reason
    missed = sorted(name for name, count in every.items() if count == 0 and name not in waived_names)
    hit = sum(1 for count in every.values() if count > 0)

    # print the cover point table
    print(f"\n== cover points: {len(points)} points in {len(groups)} covergroups, "
          f"{len(bins)} bins, {len(properties)} cover properties")
    print(f"{'point':<34} {'bins':>5} {'hit':>5} {'waived':>7}")
    for point in sorted(points):
        names = points[point]
        print(f"{point:<34} {len(names):>5} {sum(1 for n in names if bins[n] > 0):>5} "
              f"{sum(1 for n in names if n in waived_names):>7}")
    if properties:
        print(f"{'cover properties':<34} {len(properties):>5} "
              f"{sum(1 for n in properties if properties[n] > 0):>5} "
              f"{sum(1 for n in properties if n in waived_names):>7}")
    print(f"{'total':<34} {len(every):>5} {hit:>5} {len(waived_names):>7}")
    for name in sorted(waived_names):
        print(f"  waived {name}: {waived_names[name]}")
    for name in missed:
        print(f"  missed {name}")
    if missed:
        shortfall.append(f"{len(missed)} bins or cover properties missed without a waiver")
    if not every:
        shortfall.append("no cover point in the coverage data")
    return shortfall


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--tb-build", default="default", choices=run_tests.BUILDS)
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--bin-waivers", required=True)
    parser.add_argument("--plan", required=True, help="test plan with a 'Cover points' section")
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--no-run", action="store_true",
                        help="report from the data files of the last run")
    parser.add_argument("--rerun", action="store_true",
                        help="run the list even when make test has recorded its runs")
    args = parser.parse_args()
    start = time.time()

    try:
        waivers = read_waivers(args.waivers)
        bin_waivers = read_bin_waivers(args.bin_waivers, args.tb_build)
        plan = read_plan(args.plan)
        known = run_tests.read_known(args.known)
        if args.no_run:
            tests = [t for t in run_tests.read_list(args.list) if t[1] == args.tb_build]
            results = []
            for name, _, _ in tests:
                dat = os.path.join(args.build, f"dat-{args.tb_build}", name.split("@")[0] + ".dat")
                results.append((name, os.path.isfile(dat), os.path.isfile(dat), dat))
        else:
            results = take_recorded_runs(args)
    except (OSError, ValueError) as error:
        print(f"FAIL coverage: {error}")
        return 1

    # credit passing runs only
    passed = [r for r in results if r[1]]
    failed = [r for r in results if not r[1]]
    missing = [r for r in passed if not r[2]]
    if missing:
        for name, _, _, dat in missing:
            print(f"FAIL coverage: {name} passed but wrote no {dat}")
        return 1
    if not passed:
        print("FAIL coverage: no test passed, nothing to merge")
        return 1
    if failed:
        print(f"== coverage: {len(failed)} failing runs are not credited: "
              + ", ".join(sorted(r[0] for r in failed)))

    # merge and annotate
    merged = os.path.join(args.build, f"merged-{args.tb_build}.dat")
    annotate = os.path.join(args.build, f"annotate-{args.tb_build}")
    command = ["verilator_coverage", "--write", merged] + sorted(r[3] for r in passed)
    merge = subprocess.run(command, capture_output=True, text=True, check=False)
    if merge.returncode != 0 or not os.path.isfile(merged):
        print(f"FAIL coverage: verilator_coverage merge failed\n{merge.stderr.strip()}")
        return 1
    subprocess.run(["verilator_coverage", "--annotate", annotate, "--annotate-min", "1",
                    merged], capture_output=True, text=True, check=False)

    try:
        points = read_points(merged)
    except (OSError, ValueError) as error:
        print(f"FAIL coverage: {error}")
        return 1

    # sort the points into lines, branches and cover points
    lines = defaultdict(int)
    branches = defaultdict(int)
    bins = {}
    properties = {}
    bad_points = []
    waived = defaultdict(int)
    used_waivers = set()
    unknown = set()
    for fields, count in points:
        page = fields.get("page", "")
        path = os.path.relpath(fields.get("f", ""), ".") if fields.get("f") else ""
        if page.startswith("v_covergroup/"):
            name = fields.get("h", "")
            if name.startswith("__vlAnonCG_"):
                name = name[len("__vlAnonCG_"):]
            if name.count(".") < 2 or "bin" not in fields:
                bad_points.append(f"covergroup point without a group, point and bin: {name}")
                continue
            kind = fields.get("bin_type", "")
            if kind == "ignore":
                continue
            if kind == "illegal":
                if count:
                    bad_points.append(f"illegal bin {name} hit {count} times")
                continue
            if kind:
                bad_points.append(f"bin {name} of unknown type {kind}")
                continue
            bins[name] = bins.get(name, 0) + count
            continue
        if page.startswith("v_user/"):
            # Count a cover property as hit once any instance of its module hits it.
            name = f"{path}:{fields.get('o', '')}"
            if not fields.get("o"):
                bad_points.append(f"cover property without a name at {path}:{fields.get('l')}")
                continue
            properties[name] = max(properties.get(name, 0), count)
            continue
        if not page.startswith("v_line") and not page.startswith("v_branch"):
            unknown.add(page)
            continue
        if not path.startswith("rtl/"):
            continue
        number = int(fields.get("l", "0"))
        comment = fields.get("o", "")

        # drop waived points
        hit_waiver = None
        for index, (pattern, first, last, _) in enumerate(waivers):
            if fnmatch.fnmatch(path, pattern) and (first is None or first <= number <= last):
                hit_waiver = index
                break
        if hit_waiver is not None:
            used_waivers.add(hit_waiver)
            waived[path] += 1
            continue

        # Merge the instances of a module, counting a point as hit once any of them hits it.
        for source_line in span_of(fields):
            lines[(path, source_line)] = max(lines[(path, source_line)], count)
        if page.startswith("v_branch"):
            key = (path, number, fields.get("n", ""), comment)
            branches[key] = max(branches[key], count)

    if unknown:
        print("FAIL coverage: unknown coverage pages " + ", ".join(sorted(unknown)))
        return 1
    if bad_points:
        for item in bad_points:
            print(f"FAIL coverage: {item}")
        return 1
    stale = [w for i, w in enumerate(waivers) if i not in used_waivers]
    if stale:
        for pattern, first, _, _ in stale:
            print(f"FAIL coverage: waiver {pattern}{':' + str(first) if first else ''} "
                  "matches no coverage point")
        return 1
    if not lines:
        print("FAIL coverage: no RTL line point in the merged data")
        return 1

    # sum per file and per unit
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), count in lines.items():
        per_file[path][1] += 1
        per_file[path][0] += count > 0
    for (path, _, _, _), count in branches.items():
        per_file[path][3] += 1
        per_file[path][2] += count > 0
    per_unit = defaultdict(lambda: [0, 0, 0, 0])
    for path, figures in per_file.items():
        for index in range(4):
            per_unit[unit_of(path)][index] += figures[index]
    total = [sum(f[i] for f in per_unit.values()) for i in range(4)]

    print(f"\n== RTL coverage, {len(passed)} passing {args.tb_build}-build runs merged into {merged}")
    print(f"{'unit':<8} {'lines':>16} {'%':>7} {'branches':>16} {'%':>7}")
    for unit in sorted(per_unit):
        hit_l, all_l, hit_b, all_b = per_unit[unit]
        print(f"{unit:<8} {hit_l:>7} of {all_l:<5} {percent(hit_l, all_l):6.1f}% "
              f"{hit_b:>7} of {all_b:<5} {percent(hit_b, all_b):6.1f}%")
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    print(f"{'total':<8} {total[0]:>7} of {total[1]:<5} {line_pct:6.1f}% "
          f"{total[2]:>7} of {total[3]:<5} {branch_pct:6.1f}%")

    print("\n== least-covered files (lines)")
    ranked = sorted(per_file.items(), key=lambda item: percent(item[1][0], item[1][1]))
    for path, (hit_l, all_l, hit_b, all_b) in ranked[:10]:
        print(f"{path:<40} lines {percent(hit_l, all_l):6.1f}% ({all_l - hit_l} missed)  "
              f"branches {percent(hit_b, all_b):6.1f}% ({all_b - hit_b} missed)")

    # list every missed line and branch arm
    print("\n== missed points")
    for path in sorted(per_file):
        missed_lines = sorted(n for (p, n), c in lines.items() if p == path and c == 0)
        missed_arms = sorted((n, o) for (p, n, _, o), c in branches.items()
                             if p == path and c == 0)
        if missed_lines or missed_arms:
            print(f"{path}: lines {','.join(map(str, missed_lines)) or '-'}; arms "
                  + (", ".join(f"{n} {o}" for n, o in missed_arms) or "-"))
    if waived:
        print("\n== waived points: " + ", ".join(f"{p} {n}" for p, n in sorted(waived.items())))
    print(f"annotated sources in {annotate}")

    # check the cover points against the test plan and the bin waivers
    shortfall = []
    shortfall.extend(report_cover_points(bins, properties, plan, bin_waivers))

    if line_pct < args.goal:
        shortfall.append(f"lines {line_pct:.1f}% is {args.goal - line_pct:.1f} points "
                         f"below {args.goal:.0f}%")
    if branch_pct < args.goal:
        shortfall.append(f"branches {branch_pct:.1f}% is {args.goal - branch_pct:.1f} points "
                         f"below {args.goal:.0f}%")
    print(f"\n== coverage took {time.time() - start:.0f} s")
    if not shortfall:
        print("PASS coverage")
        return 0
    for item in shortfall:
        print(f"SHORTFALL {item}")
    for entry in known:
        if entry["run"] == "coverage" and run_tests.match_errors(entry, shortfall) is None:
            print(f"KNOWN coverage: signature of {entry['where']} matched: {entry['reason']}")
            return 0
    print("FAIL coverage")
    return 1


if __name__ == "__main__":
    sys.exit(main())
