#!/usr/bin/env python3
"""Run the top-level test list on the testbench builds."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

BUILDS = ("default", "min")


def read_list(path):
    """Return (name, build, plusargs) for every test line."""
    tests = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) < 2 or fields[1] not in BUILDS + ("both",):
                raise ValueError(f"{path}:{number}: cannot parse '{line}'")
            builds = BUILDS if fields[1] == "both" else (fields[1],)
            for build in builds:
                tests.append((f"{fields[0]}@{build}", build, fields[2:]))
    names = [name for name, _, _ in tests]
    if len(names) != len(set(names)):
        raise ValueError(f"{path}: duplicate test names")
    return tests


def read_known(path):
    """Return {name or name@build: reason}."""
    known = {}
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 1)
            if len(fields) < 2:
                raise ValueError(f"{path}:{number}: a known issue needs a reason")
            known[fields[0]] = fields[1]
    return known


def run_one(test, build_dir, timeout):
    """Run one test and return (name, passed, seconds, summary)."""
    name, build, plusargs = test
    binary = os.path.join(build_dir, f"tb-{build}", "oui_tb")
    log_dir = os.path.join(build_dir, f"tb-{build}", "logs")
    os.makedirs(log_dir, exist_ok=True)
    log_path = os.path.join(log_dir, name.split("@")[0] + ".log")
    if not os.access(binary, os.X_OK):
        return name, False, 0.0, f"missing testbench {binary}"

    # run with the test seed
    seed = "1"
    for arg in plusargs:
        match = re.match(r"\+seed=(\d+)$", arg)
        if match:
            seed = match.group(1)
    command = [binary, "+verilator+rand+reset+2", f"+verilator+seed+{seed}"] + plusargs
    start = time.time()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        try:
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=timeout, check=False)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = None
    seconds = time.time() - start

    # read the verdict
    with open(log_path, encoding="utf-8", errors="replace") as log:
        text = log.read()
    verdict = re.findall(r"^TEST \S+ SEED \d+: (PASS|FAIL.*)$", text, re.MULTILINE)
    if code is None:
        return name, False, seconds, f"time-out after {timeout} s, log {log_path}"
    if code == 0 and verdict == ["PASS"]:
        return name, True, seconds, ""
    if verdict and verdict[-1] != "PASS":
        summary = verdict[-1]
    else:
        errors = [l for l in text.splitlines() if "ERROR" in l or "%Error" in l]
        summary = errors[0] if errors else f"exit code {code}, no verdict line"
    return name, False, seconds, f"{summary.strip()[:300]} (log {log_path})"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="", help="regular expression on test names")
    args = parser.parse_args()

    # select the tests
    try:
        tests = read_list(args.list)
        known = read_known(args.known)
    except (OSError, ValueError) as error:
        print(f"FAIL cannot read the test list: {error}")
        print("0 passed, 1 failed")
        return 1
    if args.only:
        tests = [t for t in tests if re.search(args.only, t[0])]
    if not tests:
        print("FAIL no test selected")
        print("0 passed, 1 failed")
        return 1

    # run and report each test
    print(f"== top-level tests: {len(tests)} runs on {args.jobs} jobs", flush=True)
    passed = failed = known_failed = 0
    done = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, t, args.build, args.timeout) for t in tests]
        for future in concurrent.futures.as_completed(futures):
            name, ok, seconds, summary = future.result()
            done += 1
            reason = known.get(name) or known.get(name.split("@")[0])
            if ok:
                passed += 1
                note = "  (listed as a known issue, now passes)" if reason else ""
                print(f"[{done}/{len(tests)}] PASS  {name}  {seconds:.1f} s{note}", flush=True)
            elif reason:
                failed += 1
                known_failed += 1
                print(f"[{done}/{len(tests)}] KNOWN {name}  {seconds:.1f} s  {summary}", flush=True)
                print(f"        known issue: {reason}", flush=True)
            else:
                failed += 1
                print(f"[{done}/{len(tests)}] FAIL  {name}  {seconds:.1f} s  {summary}", flush=True)

    # fail on an unknown failure
    if known_failed:
        print(f"{known_failed} of the failures are listed known issues")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed > known_failed else 0


if __name__ == "__main__":
    sys.exit(main())
