#!/usr/bin/env python3
"""Formal proofs and their assertion testbenches."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))

# sby file, tasks
PROOFS = [
    ("dv/formal/fifo/fifo.sby", ["prove_d4", "prove_d3", "cover_d4"]),
    ("dv/formal/llr_buf/llr_buf.sby", ["prove_d4", "prove_d6", "prove_d8", "cover_d4"]),
    ("dv/formal/tbuf/tbuf.sby", ["prove", "cover"]),
    ("dv/formal/credit/credit.sby", ["prove", "cover"]),
]

# name, top, source files, files holding its assertions
BENCHES = [
    ("fifo", "oui_fifo_tb",
     ["rtl/lib/oui_fifo.sv", "dv/formal/fifo/oui_fifo_ref.sv",
      "dv/formal/fifo/oui_fifo_sva.sv", "dv/formal/fifo/oui_fifo_bench.sv",
      "dv/formal/fifo/oui_fifo_tb.sv"],
     ["dv/formal/fifo/oui_fifo_sva.sv"]),
    ("llr_buf", "oui_llr_buf_tb",
     ["rtl/oui_pkg.sv", "rtl/lib/oui_ram_1r1w.sv", "rtl/lib/oui_fifo.sv",
      "rtl/ctl/oui_ctl_llr_buf.sv", "dv/formal/llr_buf/oui_llr_buf_ref.sv",
      "dv/formal/llr_buf/oui_llr_buf_sva.sv", "dv/formal/llr_buf/oui_llr_buf_bench.sv",
      "dv/formal/llr_buf/oui_llr_buf_tb.sv"],
     ["dv/formal/llr_buf/oui_llr_buf_sva.sv"]),
    ("tbuf", "oui_tbuf_tb",
     ["rtl/oui_pkg.sv", "rtl/fft/oui_fft_pkg.sv", "rtl/lib/oui_ram_1r1w.sv",
      "rtl/fft/oui_fft_tbuf.sv", "dv/formal/tbuf/oui_tbuf_ref.sv",
      "dv/formal/tbuf/oui_tbuf_sva.sv", "dv/formal/tbuf/oui_tbuf_tb.sv"],
     ["dv/formal/tbuf/oui_tbuf_sva.sv", "dv/formal/tbuf/oui_tbuf_tb.sv"]),
    ("credit", "oui_credit_tb",
     ["rtl/oui_pkg.sv", "rtl/det/oui_det_pkg.sv", "rtl/det/oui_det_ctrl.sv",
      "dv/formal/credit/oui_credit_ref.sv", "dv/formal/credit/oui_credit_sva.sv",
      "dv/formal/credit/oui_credit_tb.sv"],
     ["dv/formal/credit/oui_credit_sva.sv"]),
]

LABEL = re.compile(r"^\s*([ac]_\w+)\s*:\s*$")

# random initial state of the benches
BENCH_SEED = 1


def log(msg):
    print(msg, flush=True)


def read_options(config):
    """Return mode, depth and engine of a task from the config that sby writes."""
    mode, depth, engine, section = None, None, None, None
    with open(config) as f:
        for line in f:
            line = line.strip()
            if line.startswith("["):
                section = line
            elif section == "[options]" and line.startswith("mode "):
                mode = line.split()[1]
            elif section == "[options]" and line.startswith("depth "):
                depth = int(line.split()[1])
            elif section == "[engines]" and line and engine is None:
                engine = line
    return mode, depth, engine


def model_checks(workdir):
    """Return the assert and cover cells of the prepared model."""
    asserts, covers = [], []
    path = os.path.join(workdir, "model", "design_prep.il")
    with open(path) as f:
        for line in f:
            m = re.match(r"\s*cell \$(assert|cover) \\(\S+)", line)
            if m:
                (asserts if m.group(1) == "assert" else covers).append(m.group(2))
    return asserts, covers


def run_proof(sby, task, build, timeout):
    """Run one sby task and return its rows (kind, name, result, ok)."""
    block = os.path.splitext(os.path.basename(sby))[0]
    # one folder per task: with --prefix the tasks of one .sby file share a status
    # database, and a task started with -f deletes it under a task still running
    workdir = os.path.join(build, f"{block}_{task}")
    cmd = ["sby", "-f", "-d", workdir, sby, task]
    start = time.time()
    try:
        out = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, timeout=timeout)
        text = out.stdout + out.stderr
    except subprocess.TimeoutExpired:
        return block, task, time.time() - start, "TIMEOUT", [
            ("task", f"{block}/{task}", f"timed out after {timeout} s", False)]
    elapsed = time.time() - start
    with open(os.path.join(build, f"{block}_{task}.log"), "w") as f:
        f.write(text)
    status_file = os.path.join(workdir, "status")
    if not os.path.exists(status_file):
        return block, task, elapsed, "ERROR", [
            ("task", f"{block}/{task}", "did not run, see log", False)]
    status = open(status_file).read().split()[0]
    try:
        mode, depth, engine = read_options(os.path.join(workdir, "config.sby"))
        asserts, covers = model_checks(workdir)
    except OSError:
        return block, task, elapsed, "ERROR", [
            ("task", f"{block}/{task}", "model not built, see log", False)]

    failed = set(re.findall(r"failed assertion \S+\.(\w+) at", text))
    reached = dict(re.findall(r"reached cover statement \S+\.(\w+) at \S+ step (\d+)", text))
    rows = []
    if mode == "prove":
        how = "PDR" if engine.startswith("abc pdr") else f"k-induction, depth {depth}"
        for name in asserts:
            if status == "PASS":
                rows.append(("assert", name, f"proved ({how})", True))
            elif name in failed:
                rows.append(("assert", name, "FAILED, counterexample in " + workdir, False))
            else:
                rows.append(("assert", name, f"undecided ({status})", False))
    elif mode == "bmc":
        for name in asserts:
            if status == "PASS":
                rows.append(("assert", name, f"passed to depth {depth}", True))
            elif name in failed:
                rows.append(("assert", name, "FAILED, counterexample in " + workdir, False))
            else:
                rows.append(("assert", name, f"undecided ({status})", False))
    elif mode == "cover":
        for name in covers:
            if name in reached:
                rows.append(("cover", name, f"reached at step {reached[name]}", True))
            else:
                rows.append(("cover", name, f"NOT reached within depth {depth}", False))
    if not rows:
        rows.append(("task", f"{block}/{task}", f"no checks in the model ({status})", False))
    return block, task, elapsed, status, rows


def run_bench(name, top, files, build, timeout):
    """Build and run one assertion testbench with Verilator."""
    mdir = os.path.join(build, f"vl_{name}")
    shutil.rmtree(mdir, ignore_errors=True)
    cmd = ["verilator", "--binary", "--assert", "--timing", "-Wall", "-Wno-fatal",
           "--x-assign", "unique", "--x-initial", "unique",
           "--top-module", top, "-Mdir", mdir, "-o", top, "rtl/lint_waivers.vlt"] + files
    start = time.time()
    logpath = os.path.join(build, f"vl_{name}.log")
    try:
        build_out = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True,
                                   timeout=timeout)
        text = build_out.stdout + build_out.stderr
        ok = build_out.returncode == 0
        if ok:
            run = [os.path.join(mdir, top), "+verilator+rand+reset+2",
                   f"+verilator+seed+{BENCH_SEED}"]
            sim = subprocess.run(run, cwd=ROOT, capture_output=True, text=True, timeout=timeout)
            text += " ".join(run) + "\n" + sim.stdout + sim.stderr
            ok = sim.returncode == 0 and f"{name}: PASS" in sim.stdout
            ok = ok and "Assertion failed" not in text and "%Error" not in text
    except subprocess.TimeoutExpired:
        text, ok = f"timed out after {timeout} s", False
    with open(logpath, "w") as f:
        f.write(text)
    summary = [line for line in text.splitlines() if line.startswith(f"{name}:")]
    errors = [line for line in text.splitlines() if "%Error" in line or "failed" in line]
    return name, time.time() - start, ok, summary, errors[:5], logpath


def source_labels(path):
    labels = []
    with open(os.path.join(ROOT, path)) as f:
        for line in f:
            m = LABEL.match(line)
            if m:
                labels.append(m.group(1))
    return labels


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=480)
    args = parser.parse_args()
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)

    for tool in ("sby", "yosys", "yosys-abc", "yices-smt2", "verilator"):
        if shutil.which(tool) is None:
            log(f"formal: FAIL, {tool} is not on PATH")
            return 1

    start = time.time()
    jobs = [(sby, task) for sby, tasks in PROOFS for task in tasks]
    total = len(jobs) + len(BENCHES)
    log(f"formal: {len(jobs)} sby tasks and {len(BENCHES)} Verilator benches, "
        f"{args.jobs} at a time")
    proofs, benches, done = [], [], 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for name, top, files, _ in BENCHES:
            futures[pool.submit(run_bench, name, top, files, build, args.timeout)] = "bench"
        for sby, task in jobs:
            futures[pool.submit(run_proof, sby, task, build, args.timeout)] = "proof"
        for future in concurrent.futures.as_completed(futures):
            done += 1
            result = future.result()
            if futures[future] == "proof":
                proofs.append(result)
                block, task, elapsed, status, _ = result
                log(f"[{done:2d}/{total}] sby {block}/{task}: {status} in {elapsed:.0f} s")
            else:
                benches.append(result)
                name, elapsed, ok, _, _, _ = result
                log(f"[{done:2d}/{total}] verilator {name}: {'PASS' if ok else 'FAIL'} "
                    f"in {elapsed:.0f} s, random initial state seed {BENCH_SEED}")

    failures = 0
    log("")
    log("SymbiYosys")
    seen = {}
    for block, task, _, _, rows in sorted(proofs):
        for kind, name, result, ok in rows:
            log(f"  {block:8s} {task:9s} {name:22s} {result}")
            seen.setdefault(block, set()).add(name)
            failures += not ok

    # every labelled check in a harness must have run in some task
    for sby, _ in PROOFS:
        block = os.path.splitext(os.path.basename(sby))[0]
        folder = os.path.dirname(sby)
        for fname in sorted(os.listdir(os.path.join(ROOT, folder))):
            if fname.endswith("_fv.sv"):
                for label in source_labels(os.path.join(folder, fname)):
                    if label not in seen.get(block, set()):
                        log(f"  {block:8s} {'-':9s} {label:22s} NOT RUN")
                        failures += 1

    log("")
    log("Verilator (concurrent SVA)")
    for name, _, ok, summary, errors, logpath in sorted(benches):
        for line in summary:
            log(f"  {line}")
        paths = dict((b[0], b[3]) for b in BENCHES)[name]
        labels = [lab for path in paths for lab in source_labels(path) if lab.startswith("a_")]
        for label in labels:
            log(f"  {name:8s} {label:22s} {'passed in simulation' if ok else 'FAILED'}")
        if not ok:
            failures += 1
            for line in errors:
                log(f"    {line}")
            log(f"    log: {logpath}")

    log("")
    log(f"formal: {'PASS' if failures == 0 else 'FAIL'}, {failures} failing or missing checks, "
        f"{time.time() - start:.0f} s")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
