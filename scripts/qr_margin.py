#!/usr/bin/env python3
"""QR deadline and latency sweep."""

import argparse
import os
import re
import subprocess
import sys

# Left empty, a plusarg keeps the test's own value. That is MAX_STREAMS streams at the
# build's widest bandwidth with the 0.4 us GI, and for qr_deadline smoothing on.
CASES = [
    ("qr_max", "both", "+test=qr_deadline"),
    ("qr_cfo_pos", "both", "+test=qr_deadline +cfo=295000 +sfo=5000"),
    ("qr_cfo_neg", "both", "+test=qr_deadline +cfo=-295000 +sfo=-5000"),
    ("qr_flat", "both", "+test=qr_deadline +spread=0"),
    ("qr_spread_100", "both", "+test=qr_deadline +spread=100"),
    ("qr_no_smooth", "both", "+test=qr_deadline +smooth=0"),
    ("qr_lgi", "both", "+test=qr_deadline +gi_short=0"),
    ("qr_nss1_late", "both", "+test=qr_deadline +nss=1 +hdr_deadline=1"),
    ("qr_nss2", "default", "+test=qr_deadline +nss=2"),
    ("qr_nss3", "default", "+test=qr_deadline +nss=3"),
    ("qr_20", "default", "+test=qr_deadline +bw=20"),
    ("lat_max", "both", "+test=latency"),
    ("lat_cfo_pos", "both", "+test=latency +cfo=295000 +sfo=5000"),
    ("lat_cfo_neg", "both", "+test=latency +cfo=-295000 +sfo=-5000"),
    ("lat_spread_100", "both", "+test=latency +spread=100"),
    ("lat_long", "both", "+test=latency +len=200"),
    ("lat_nss3", "default", "+test=latency +nss=3"),
    ("lat_20", "default", "+test=latency +bw=20"),
]

MARGIN = re.compile(r"QR deadline: smallest margin (-?\d+) cycles over (\d+) packets")
LATENCY = re.compile(r"latency: \d+ symbols .*maximum (-?\d+) cycles \(([^)]*)\), limit (\d+)")
VERDICT = re.compile(r"^TEST \S+ SEED \d+: (PASS|FAIL.*)$", re.MULTILINE)


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build")
    parser.add_argument("--first", type=int, default=7001)
    parser.add_argument("--seeds", type=int, default=20)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="", help="regular expression on case names")
    return parser.parse_args()


def main():
    args = parse_args()
    cases = [c for c in CASES if re.search(args.only, c[0])]
    if not cases or args.seeds < 1:
        print("FAIL qr-margin: no case or no seed selected")
        return 1
    seeds = range(args.first, args.first + args.seeds)

    # write the run list
    folder = os.path.join(args.build, "qr-margin")
    os.makedirs(folder, exist_ok=True)
    runs = []
    with open(os.path.join(folder, "tests.txt"), "w", encoding="utf-8") as handle:
        for name, builds, plusargs in cases:
            for seed in seeds:
                handle.write(f"{name}_{seed} {builds} {plusargs} +seed={seed}\n")
                for build in ("default", "min") if builds == "both" else (builds,):
                    runs.append((name, build, seed, plusargs))
    print(f"== qr-margin: {len(cases)} cases, seeds {seeds[0]} to {seeds[-1]}, {len(runs)} runs",
          flush=True)

    # run the list, with no run excused as a known issue
    status = subprocess.run([sys.executable, "dv/tests/run_tests.py",
                             "--list", os.path.join(folder, "tests.txt"), "--known", os.devnull,
                             "--build", args.build, "--jobs", str(args.jobs),
                             "--timeout", str(args.timeout)], check=False).returncode

    # read each log
    failures = []
    worst = {}
    for name, build, seed, plusargs in runs:
        log = os.path.join(args.build, f"tb-{build}", "logs", f"{name}_{seed}.log")
        try:
            with open(log, encoding="utf-8", errors="replace") as handle:
                text = handle.read()
        except OSError:
            failures.append(f"{name}@{build} seed {seed}: no log {log}")
            continue
        verdict = VERDICT.findall(text)
        if verdict != ["PASS"]:
            failures.append(f"{name}@{build} seed {seed}: {verdict[-1] if verdict else 'no verdict'}")
        figures = []
        match = LATENCY.search(text)
        figures.append(("latency", int(match.group(1)) if match else None,
                        f" at {match.group(2)}" if match else ""))
        if name.startswith("qr_"):
            match = MARGIN.search(text)
            figures.append(("margin", int(match.group(1)) if match else None, ""))

        # keep the smallest margin and the largest latency
        for kind, value, where in figures:
            if value is None:
                failures.append(f"{name}@{build} seed {seed}: no {kind} figure in {log}")
                continue
            sign = 1 if kind == "margin" else -1
            for key in ((kind, build, name), (kind, build, "")):
                if key not in worst or sign * value < sign * worst[key][0]:
                    worst[key] = (value, seed, f"{name} {plusargs} +seed={seed}{where}")

    # print the worst figures
    for (kind, build, name), (value, seed, text) in sorted(worst.items()):
        if name:
            print(f"{kind} {build:7} {name:15} worst {value:5} cycles, seed {seed}")
    for (kind, build, name), (value, seed, text) in sorted(worst.items()):
        if not name:
            print(f"WORST {kind} {build}: {value} cycles, {text}")
    for line in failures:
        print(f"FAIL {line}")
    if status != 0 and not failures:
        failures.append("run_tests.py failed")
        print("FAIL qr-margin: run_tests.py failed")
    if failures:
        print(f"== qr-margin: FAIL, {len(failures)} problems in {len(runs)} runs")
    else:
        print(f"== qr-margin: {len(runs)} runs passed and measured")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
