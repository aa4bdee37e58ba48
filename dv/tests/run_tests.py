#!/usr/bin/env python3
"""Run the top-level test list on the testbench builds."""

import argparse
import concurrent.futures
import hashlib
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


# one pattern of a signature, a regular expression between slashes after its kind
PATTERN = re.compile(r"(error|log)/((?:[^/\\]|\\.)*)/(?=\s|$)")
STAMP = re.compile(r"^\[\d+\] ", re.MULTILINE)
VERDICT = re.compile(r"^TEST \S+ SEED \d+: (PASS|FAIL \((\d+) errors?\) first: .*)$", re.MULTILINE)
TB_ERROR = re.compile(r"^\[\d+\] ERROR (.*)$", re.MULTILINE)
SIM_ERROR = re.compile(r"^.*(%Error|%Fatal|Assertion failed).*$", re.MULTILINE)

# the testbench's own stop after a FAIL verdict
FAIL_STOP = re.compile(r"^(\[\d+\] %Fatal: \S*oui_tb_top\.sv:\d+: Assertion failed in \S+: test failed"
                       r"|%Error: \S*oui_tb_top\.sv:\d+: Verilog \$stop)$")


def read_known(path):
    """Return the known failures, each a dictionary of its run, signature and reason.

    The signature holds one or more error/RE/ patterns and any number of log/RE/ patterns.
    """
    known = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            run, rest = (line.split(None, 1) + [""])[:2]
            entry = {"run": run, "where": f"{os.path.basename(path)}:{number}", "error": [],
                     "log": []}
            match = PATTERN.match(rest)
            while match:
                try:
                    entry[match.group(1)].append(re.compile(match.group(2), re.MULTILINE))
                except re.error as error:
                    raise ValueError(f"{path}:{number}: bad pattern {match.group(0)}: {error}")
                rest = rest[match.end():].lstrip()
                match = PATTERN.match(rest)
            if not entry["error"]:
                raise ValueError(f"{path}:{number}: a known issue needs an error/RE/ pattern")
            if not rest:
                raise ValueError(f"{path}:{number}: a known issue needs a reason")
            entry["reason"] = rest
            known.append(entry)
    return known


def read_outcome(log_path, code):
    """Return the exit code, verdict, error count, errors and time-free text of a run.

    The errors are the testbench's ERROR messages, then every simulator error or assertion
    line but the testbench's own stop after a FAIL verdict. A time-out has the code None.
    """
    try:
        with open(log_path, encoding="utf-8", errors="replace") as log:
            text = log.read()
    except OSError:
        text = ""
    outcome = {"code": code, "verdict": None, "count": None, "text": STAMP.sub("", text)}
    verdicts = VERDICT.findall(text)
    if len(verdicts) == 1:
        outcome["verdict"] = verdicts[0][0]
        outcome["count"] = int(verdicts[0][1] or 0)
    outcome["tb_errors"] = TB_ERROR.findall(text)
    outcome["sim_errors"] = [m.group(0) for m in SIM_ERROR.finditer(text)
                             if not FAIL_STOP.match(m.group(0))]
    return outcome


def match_errors(entry, errors):
    """Return None when every error matches an error pattern and every pattern an error."""
    for error in errors:
        if not any(pattern.search(error) for pattern in entry["error"]):
            return f"an error outside the signature: {error.strip()[:200]}"
    for pattern in entry["error"]:
        if not any(pattern.search(error) for error in errors):
            return f"no error matches error/{pattern.pattern}/"
    return None


def match_known(entry, outcome):
    """Return None when a failed run shows the signature of a known issue, else the reason not."""
    if outcome["code"] is None:
        return "the run timed out"
    if outcome["verdict"] is None:
        return "the run left no single verdict line"
    if not outcome["verdict"].startswith("FAIL") or outcome["code"] <= 0:
        return f"exit code {outcome['code']} after the verdict {outcome['verdict'][:40]}"
    if len(outcome["tb_errors"]) != outcome["count"]:
        return f"the log prints {len(outcome['tb_errors'])} of its {outcome['count']} errors"

    why = match_errors(entry, outcome["tb_errors"] + outcome["sim_errors"])
    if why:
        return why

    # find the log patterns in their order
    at = 0
    for pattern in entry["log"]:
        match = pattern.search(outcome["text"], at)
        if not match:
            return f"the log does not show log/{pattern.pattern}/ in order"
        at = match.end()
    return None


def known_entries(known, name):
    """Return the known issues that name the run, by name@build or by name alone."""
    return [k for k in known if k["run"] in (name, name.split("@")[0])]


def known_verdict(known, name, outcome):
    """Return (entry, None) for the first known issue of the run whose signature matches.

    Return (None, why) when an entry names the run but none matches, and (None, None)
    when no entry names it.
    """
    entries = known_entries(known, name)
    why = None
    if entries and outcome is None:
        return None, "the run did not start"
    for entry in entries:
        why = match_known(entry, outcome)
        if why is None:
            return entry, None
    return None, why


def run_one(test, build_dir, timeout, bench_dir=None):
    """Run one test and return (name, passed, seconds, summary, outcome).

    The outcome is that of read_outcome, or None when the testbench is missing.
    """
    name, build, plusargs = test
    bench_dir = bench_dir or os.path.join(build_dir, f"tb-{build}")
    binary = os.path.join(bench_dir, "oui_tb")
    log_dir = os.path.join(bench_dir, "logs")
    os.makedirs(log_dir, exist_ok=True)
    log_path = os.path.join(log_dir, name.split("@")[0] + ".log")
    if not os.access(binary, os.X_OK):
        return name, False, 0.0, f"missing testbench {binary}", None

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
    outcome = read_outcome(log_path, code)
    if code is None:
        return name, False, seconds, f"time-out after {timeout} s, log {log_path}", outcome
    if code == 0 and outcome["verdict"] == "PASS":
        return name, True, seconds, "", outcome
    if outcome["verdict"] and outcome["verdict"] != "PASS":
        summary = outcome["verdict"]
    else:
        errors = outcome["tb_errors"] + outcome["sim_errors"]
        summary = errors[0] if errors else f"exit code {code}, no verdict line"
    return name, False, seconds, f"{summary.strip()[:300]} (log {log_path})", outcome


def file_digest(path):
    """Return the SHA-256 of a file."""
    digest = hashlib.sha256()
    with open(path, "rb") as handle:
        for block in iter(lambda: handle.read(1 << 20), b""):
            digest.update(block)
    return digest.hexdigest()


def coverage_file(cov_build, test):
    """Return the data file of one run of the coverage testbench."""
    name, build, _ = test
    return os.path.abspath(os.path.join(cov_build, f"dat-{build}", name.split("@")[0] + ".dat"))


def record_path(cov_build, build):
    return os.path.join(cov_build, f"dat-{build}", "runs.tsv")


def clear_coverage(cov_build, build):
    """Empty the data folder of a build, the record first."""
    folder = os.path.join(cov_build, f"dat-{build}")
    os.makedirs(folder, exist_ok=True)
    if os.path.exists(record_path(cov_build, build)):
        os.remove(record_path(cov_build, build))
    for name in os.listdir(folder):
        os.remove(os.path.join(folder, name))


def with_coverage(test, cov_build):
    name, build, plusargs = test
    return name, build, plusargs + [f"+verilator+coverage+file+{coverage_file(cov_build, test)}"]


def write_record(cov_build, build, timeout, results):
    """Record the testbench, the runs and their data files once every run has ended.

    results holds (test, passed) for every run of the build. Coverage takes the data only
    while the record matches its testbench, list, time-out and data files.
    """
    binary = os.path.join(cov_build, f"tb-{build}", "oui_tb")
    if not os.path.isfile(binary):
        return False
    lines = [f"testbench\t{file_digest(binary)}", f"timeout\t{timeout}"]
    for test, ok in sorted(results):
        dat = coverage_file(cov_build, test)
        digest = file_digest(dat) if os.path.isfile(dat) else "-"
        lines.append("\t".join(["run", test[0], "PASS" if ok else "FAIL", digest,
                                 " ".join(test[2])]))
    path = record_path(cov_build, build)
    with open(path + ".new", "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    os.replace(path + ".new", path)
    return True


def read_record(cov_build, build, timeout, tests):
    """Return ([(name, passed, has data, data file)], None) from a matching record.

    Return (None, reason) when there is no record or it belongs to another testbench,
    list, time-out or data file.
    """
    path = record_path(cov_build, build)
    binary = os.path.join(cov_build, f"tb-{build}", "oui_tb")
    if not os.path.isfile(path):
        return None, f"there is no record {path}"
    if not os.path.isfile(binary):
        return None, f"there is no testbench {binary}"
    bench = None
    recorded_timeout = None
    runs = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle.read().splitlines():
            fields = line.split("\t")
            if fields[0] == "testbench" and len(fields) == 2:
                bench = fields[1]
            elif fields[0] == "timeout" and len(fields) == 2:
                recorded_timeout = fields[1]
            elif fields[0] == "run" and len(fields) == 5:
                runs[fields[1]] = (fields[2], fields[3], fields[4])
            else:
                return None, f"{path} holds an unknown line"
    if bench != file_digest(binary):
        return None, f"{binary} is not the testbench of the record"
    if recorded_timeout != str(timeout):
        return None, f"the record was run with another time-out"
    expected = {name: " ".join(plusargs) for name, _, plusargs in tests}
    if set(runs) != set(expected):
        return None, "the record holds other runs than the list"
    results = []
    for test in tests:
        verdict, digest, plusargs = runs[test[0]]
        if plusargs != expected[test[0]]:
            return None, f"{test[0]} was run with other plusargs"
        dat = coverage_file(cov_build, test)
        has_dat = os.path.isfile(dat)
        if has_dat != (digest != "-") or (has_dat and file_digest(dat) != digest):
            return None, f"{dat} is not the data file of the record"
        results.append((test[0], verdict == "PASS", has_dat, dat))
    return results, None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--cov-build", default="",
                        help="folder of the coverage testbenches and their data")
    parser.add_argument("--cov-tb", action="append", default=[], choices=BUILDS,
                        help="run this build's tests on the coverage testbench")
    args = parser.parse_args()
    if args.cov_tb and not args.cov_build:
        parser.error("--cov-tb needs --cov-build")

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

    # Record coverage only for a whole list, because coverage takes the record as its runs.
    if args.cov_tb and args.only:
        print("FAIL --only cannot be joined with --cov-tb")
        print("0 passed, 1 failed")
        return 1
    for build in args.cov_tb:
        clear_coverage(args.cov_build, build)
        print(f"== top-level tests: {build}-build runs on {args.cov_build}/tb-{build}, "
              f"coverage data in {args.cov_build}/dat-{build}", flush=True)

    # run the tests and report each as it ends
    print(f"== top-level tests: {len(tests)} runs on {args.jobs} jobs", flush=True)
    passed = failed = known_failed = 0
    done = 0
    covered = {build: [] for build in args.cov_tb}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for test in tests:
            if test[1] in covered:
                bench = os.path.join(args.cov_build, f"tb-{test[1]}")
                future = pool.submit(run_one, with_coverage(test, args.cov_build), args.build,
                                     args.timeout, bench)
            else:
                future = pool.submit(run_one, test, args.build, args.timeout)
            futures[future] = test
        for future in concurrent.futures.as_completed(futures):
            name, ok, seconds, summary, outcome = future.result()
            test = futures[future]
            if test[1] in covered:
                covered[test[1]].append((test, ok))
            done += 1
            listed = bool(known_entries(known, name))
            if ok:
                passed += 1
                note = "  (listed as a known issue, now passes)" if listed else ""
                print(f"[{done}/{len(tests)}] PASS  {name}  {seconds:.1f} s{note}", flush=True)
                continue
            failed += 1
            entry, why = known_verdict(known, name, outcome)
            if entry:
                known_failed += 1
                print(f"[{done}/{len(tests)}] KNOWN {name}  {seconds:.1f} s  {summary}", flush=True)
                print(f"        signature of {entry['where']} matched: "
                      f"{len(entry['error'])} error and {len(entry['log'])} log patterns",
                      flush=True)
                print(f"        known issue: {entry['reason']}", flush=True)
            else:
                print(f"[{done}/{len(tests)}] FAIL  {name}  {seconds:.1f} s  {summary}", flush=True)
                if why:
                    print(f"        listed as a known issue, but {why}", flush=True)

    # leave the coverage record for make coverage
    for build, results in covered.items():
        if write_record(args.cov_build, build, args.timeout, results):
            print(f"== top-level tests: recorded {len(results)} {build}-build runs in "
                  f"{record_path(args.cov_build, build)}", flush=True)

    # pass unless a failure is not a known issue
    if known_failed:
        print(f"{known_failed} of the failures are listed known issues")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed > known_failed else 0


if __name__ == "__main__":
    sys.exit(main())
