#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

BUILD_ERROR = re.compile(r"No rule to make target|^%Error: Exiting due to|^\S+:\d+:\d+: error: |"
                         r"^FAIL tb-\w+: build$", re.M)
TEST_FAILED = re.compile(r"\bFAIL|[Aa]ssertion failed|\bERROR\b|watchdog")


def read_table(path):
    rows = []
    lines = open(path).read().splitlines()
    header = lines[0].split("\t")
    for line in lines[1:]:
        if line.strip():
            rows.append(dict(zip(header, line.split("\t"))))
    return rows


def read_waivers(path):
    waivers = {}
    if os.path.exists(path):
        for line in open(path):
            line = line.strip()
            if line and not line.startswith("#"):
                number, reason = line.split(None, 1)
                waivers[number] = reason
    return waivers


def copy_tree(root, target):
    if os.path.exists(target):
        shutil.rmtree(target)
    files = subprocess.run(["git", "ls-files"], cwd=root, capture_output=True, text=True,
                           check=True).stdout.splitlines()
    for name in files:
        os.makedirs(os.path.join(target, os.path.dirname(name)), exist_ok=True)
        shutil.copy2(os.path.join(root, name), os.path.join(target, name))


def copy_snapshot(snapshot, target):
    if os.path.exists(target):
        shutil.rmtree(target)
    shutil.copytree(snapshot, target, copy_function=shutil.copy2)


def build_shared(root, work):
    """Build the model libraries and the register-header object once for every copy.

    None of them depends on the RTL, so a copy that takes them still builds and tests its own
    mutated design in full.
    """
    shared = os.path.join(work, "prebuilt")
    command = (f"make --no-print-directory BUILD={shared} JOBS=2 "
               f"{shared}/model/liboui_model_dpi.a {shared}/model/liboui_model.so "
               f"{shared}/tb-c/oui_regs_dpi.o")
    result = subprocess.run(command, shell=True, cwd=root, capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout + result.stderr)
        return None
    return shared


def build_environment(work):
    """Return the environment of every build, with Verilator's C++ compiled through ccache.

    The cache lives in the work folder, and paths below it are hashed relative to the build
    folder, so a copy finds the objects of the primed copy beside it.
    """
    return dict(os.environ, OBJCACHE="ccache", CCACHE_DIR=os.path.join(work, "ccache"),
                CCACHE_BASEDIR=work, CCACHE_NOHASHDIR="true")


def make_command(targets, jobs, parallel=1):
    # Keep each generated .cpp on its own, because a concatenated group would change with
    # any mutated module and miss the cache.
    verilator = os.environ.get("VERILATOR", "verilator")
    return (f"make --no-print-directory -j{parallel} BUILD=build JOBS={jobs} "
            f"VERILATOR='{verilator} --output-groups 0' {targets}")


def bench_target(test):
    """Return the make target that builds a unit row's testbench without running it."""
    if test.startswith("test-unit-"):
        return f"unit-{test[len('test-unit-'):]}-build"
    return None


def prime_cache(rows, root, work, shared, jobs, environment):
    """Build every testbench the rows use once, unmutated, to fill the cache."""
    base = os.path.join(work, "base")
    copy_snapshot(root, base)
    take_shared(shared, base)
    targets = set()
    for row in rows:
        test = row["test"]
        if test.startswith("top:"):
            entry = [l.split() for l in open(os.path.join(base, "dv/tests/tests.txt"))
                     if l.split() and l.split()[0] == test[4:]]
            if entry:
                targets.add("tb-min" if entry[0][1] == "min" else "tb-default")
        elif bench_target(test):
            # check the target exists, because a unit without one still runs from cold
            target = bench_target(test)
            probe = subprocess.run(f"make -n BUILD=build {target}", shell=True, cwd=base,
                                   capture_output=True, text=True)
            if probe.returncode == 0:
                targets.add(target)
            else:
                print(f"mutants: no target {target}, the rows of {test} start cold", flush=True)
    command = make_command(" ".join(sorted(targets)), jobs, parallel=2)
    result = subprocess.run(command, shell=True, cwd=base, capture_output=True, text=True,
                            env=environment)
    open(os.path.join(work, "base.log"), "w").write(result.stdout + result.stderr)
    if result.returncode != 0:
        print(result.stdout[-4000:] + result.stderr[-4000:])
        return False
    shutil.rmtree(base, ignore_errors=True)
    return True


def take_shared(shared, copy):
    for folder in ("model", "tb-c"):
        shutil.copytree(os.path.join(shared, folder), os.path.join(copy, "build", folder),
                        copy_function=shutil.copy2)


def apply_fault(row, copy):
    path = os.path.join(copy, row["file"])
    lines = open(path).read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
    return True


def prove_row(row, root, work, timeout, inner_jobs):
    """Compare the original tree with the mutated one by the row's eqy script."""
    # set up the gold and mutated trees
    number = row["id"]
    folder = os.path.join(work, f"m{number}")
    if os.path.exists(folder):
        shutil.rmtree(folder)
    copy_snapshot(root, os.path.join(folder, "gold"))
    copy_snapshot(root, os.path.join(folder, "gate"))
    if not apply_fault(row, os.path.join(folder, "gate")):
        return number, "gone", "line no longer holds the old text"
    script = f"{row['test'][4:]}.eqy"
    source = os.path.join(root, "dv/mutants/eqy", script)
    if not os.path.exists(source):
        return number, "error", f"no dv/mutants/eqy/{script}"
    shutil.copy2(source, os.path.join(folder, script))

    # run the proof and read its verdict
    command = ["eqy", "-f", "-j", str(inner_jobs), script]
    try:
        result = subprocess.run(command, cwd=folder, capture_output=True, text=True,
                                timeout=timeout, env=dict(os.environ, TMPDIR="/tmp"))
    except FileNotFoundError:
        return number, "error", "eqy is not on PATH"
    except subprocess.TimeoutExpired:
        return number, "error", f"wall-clock time-out after {timeout} s"
    log = result.stdout + result.stderr
    open(os.path.join(work, f"m{number}.log"), "w").write(log)
    if result.returncode == 0 and "DONE (PASS, rc=0)" in log:
        shutil.rmtree(folder, ignore_errors=True)
        return number, "equivalent", f"proved by {script}"
    if "DONE (FAIL" in log:
        return number, "survived", f"{script} finds the mutant not equivalent or undecided"
    return number, "error", f"{script} did not finish its proof"


def run_row(row, root, work, timeout, shared, inner_jobs, environment):
    number = row["id"]
    if row["test"].startswith("eqy:"):
        return prove_row(row, root, work, timeout, inner_jobs)
    copy = os.path.join(work, f"m{number}")
    copy_snapshot(root, copy)

    # apply the one-line fault
    if not apply_fault(row, copy):
        return number, "gone", "line no longer holds the old text"
    take_shared(shared, copy)

    # run the named test
    test = row["test"]
    if test.startswith("top:"):
        name = test[4:]
        entry = [l for l in open(os.path.join(copy, "dv/tests/tests.txt"))
                 if l.split() and l.split()[0] == name]
        if not entry:
            return number, "error", f"no test {name} in the list"
        fields = entry[0].split()
        build = "min" if fields[1] == "min" else "default"
        open(os.path.join(copy, "mutant_list.txt"), "w").write(
            f"{name} {build} {' '.join(fields[2:])}\n")
        open(os.path.join(copy, "mutant_known.txt"), "w").write("")
        command = (make_command(f"tb-{build}", inner_jobs) + " && "
                   "python3 dv/tests/run_tests.py --list mutant_list.txt --known "
                   "mutant_known.txt --build build --jobs 1")
    else:
        command = make_command(test, inner_jobs)
    try:
        result = subprocess.run(command, shell=True, cwd=copy, capture_output=True, text=True,
                                timeout=timeout, env=environment)
    except subprocess.TimeoutExpired:
        return number, "error", f"wall-clock time-out after {timeout} s"
    log = result.stdout + result.stderr
    open(os.path.join(work, f"m{number}.log"), "w").write(log)
    if result.returncode == 0:
        return number, "survived", "the test passed"
    if BUILD_ERROR.search(log):
        return number, "error", "the mutant does not build"
    if not TEST_FAILED.search(log):
        return number, "error", "the run failed without a test failure"
    shutil.rmtree(copy, ignore_errors=True)
    return number, "killed", "the test failed"


def timed_row(*args):
    start = time.monotonic()
    return (*run_row(*args), time.monotonic() - start)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("table")
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--only", default="", help="comma-separated ids to run")
    parser.add_argument("--inner-jobs", type=int, default=1,
                        help="build jobs inside one row, so --jobs bounds the whole run")
    parser.add_argument("--eqy-only", action="store_true", help="run only the eqy rows")
    args = parser.parse_args()

    start = time.monotonic()
    rows = [row for row in read_table(args.table) if row["test"] != "-"]
    if args.only:
        rows = [row for row in rows if row["id"] in args.only.split(",")]
    if args.eqy_only:
        rows = [row for row in rows if row["test"].startswith("eqy:")]
    waivers = read_waivers(args.waivers)
    work = os.path.abspath(args.work)
    os.makedirs(work, exist_ok=True)

    # Take every row from one snapshot, so an edit made during the run reaches no row.
    snapshot = os.path.join(work, "source")
    copy_tree(os.getcwd(), snapshot)

    # Start the top-level rows first, because their full-design builds are the longest and
    # the unit and eqy rows fill the slots behind them.
    rows.sort(key=lambda row: (not row["test"].startswith("top:"), int(row["id"])))
    shared = None
    environment = build_environment(work)
    built = [row for row in rows if not row["test"].startswith("eqy:")]
    if built and not shutil.which("ccache"):
        print("mutants: FAIL, ccache is not on PATH")
        return 1
    if built:
        print("mutants: build the model libraries that every row takes", flush=True)
        shared = build_shared(snapshot, work)
        if shared is None:
            print("mutants: FAIL, the shared model library does not build")
            return 1
        print("mutants: build the unmutated testbenches once to fill the compiler cache",
              flush=True)
        prime_start = time.monotonic()
        if not prime_cache(built, snapshot, work, shared, args.jobs, environment):
            print("mutants: FAIL, the unmutated testbenches do not build")
            return 1
        print(f"mutants: cache filled in {time.monotonic() - prime_start:.0f} s", flush=True)
    print(f"mutants: {len(rows)} rows joined to CI, {args.jobs} at a time, "
          f"{args.inner_jobs} build jobs each", flush=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(timed_row, row, snapshot, work, args.timeout, shared,
                               args.inner_jobs, environment) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            number, outcome, detail, seconds = future.result()
            results.append((number, outcome))
            elapsed = time.monotonic() - start
            print(f"mutant {number}: {outcome} ({detail}), {seconds:.0f} s for the row, "
                  f"{elapsed:.0f} s into the run", flush=True)

    bad = 0
    for number, outcome in sorted(results, key=lambda item: int(item[0])):
        if outcome in ("killed", "equivalent"):
            continue
        if outcome == "survived" and number in waivers:
            print(f"mutant {number}: survivor waived, {waivers[number]}")
            continue
        bad += 1
    if built:
        stats = subprocess.run(["ccache", "--show-stats"], capture_output=True, text=True,
                               env=environment)
        print("mutants: compiler cache\n" + stats.stdout.strip(), flush=True)
    killed = sum(1 for _, outcome in results if outcome == "killed")
    proved = sum(1 for _, outcome in results if outcome == "equivalent")
    print(f"mutants: {killed} killed, {proved} proved equivalent, wall time "
          f"{time.monotonic() - start:.0f} s with --jobs {args.jobs}")
    print(f"{killed + proved} passed, {bad} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
