#!/usr/bin/env python3
"""Acquisition statistics of the synchronizer RTL against the generator's truth."""

import argparse
import math
import os
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import cases  # noqa: E402
import run_unit as ru  # noqa: E402
from run_unit import check  # noqa: E402

SYMBOL = 160
PARALLEL = 6
NOISE_LEVELS = (16.0, 150.0, 600.0)
FA_LIMIT = 1e-4
DET_LIMIT = 0.99
CFO_LIMIT = 0.01 * ru.TONE_HZ


def poisson_upper(k, n, conf=0.95):
    """Upper confidence bound on a rate per trial from k events in n trials."""
    lo, hi = 0.0, (k + 10.0 * math.sqrt(k + 1) + 10.0) / n
    for _ in range(100):
        mid = (lo + hi) / 2
        mean = mid * n
        cdf = sum(math.exp(-mean) * mean ** i / math.factorial(i) for i in range(k + 1))
        if cdf > 1 - conf:
            lo = mid
        else:
            hi = mid
    return hi


def binomial_lower(k, n, conf=0.95):
    """Clopper-Pearson lower bound on a probability from k successes in n trials."""
    if k == 0:
        return 0.0
    lo, hi = 0.0, 1.0
    for _ in range(60):
        p = (lo + hi) / 2
        tail = sum(math.comb(n, i) * p ** i * (1 - p) ** (n - i) for i in range(k, n + 1))
        if tail < 1 - conf:
            lo = p
        else:
            hi = p
    return lo


def run_sim(build, name, lines):
    # Keep each process's files apart, because make can run the unit test and these
    # statistics at once in the same folder, and both use the same run names.
    work = os.path.join(build, "runs-%d" % os.getpid())
    os.makedirs(work, exist_ok=True)
    stim = os.path.join(work, name + "_stim.txt")
    log = os.path.join(work, name + "_log.txt")
    with open(stim, "w") as f:
        f.write("\n".join(lines) + "\n")
    command = ru.bench_command(build, "tb_sync", name, stim, log)
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        return name, None, "(%s) %s" % (command[2], result.stderr[-2000:])
    return name, ru.parse(log), ""


def packet_batch(seed, n_packets, snr_db, received):
    """One stream of header-length packets in noise, each followed by an arm."""
    rng = np.random.default_rng(seed)
    layout, pos = [], 0
    for k in range(n_packets):
        pos += int(rng.integers(200, 500))
        layout.append(pos)
        pos += 384 + 576
    air = cases.Air(pos + 400, rng, 10 ** (-snr_db / 10))
    truths = []
    for k, start in enumerate(layout):
        truths.append(air.add(k % 2, start, float(rng.uniform(-295e3, 295e3)), 0.0, 1 if k % 4 < 2 else 3, 0,
                              received=received))
    i_part, q_part = air.adc(300.0)

    # arm after the fine load of each packet, as a header outcome would
    lines = ["C 1 1 %d %d 3 64" % (0x1800, cases.PLATEAU), "Q 1"]
    arm_at = {t["p0"] + 320: t for t in truths}
    bw_at = {t["start"] - 150: t["bw40"] for t in truths}
    for n in range(len(i_part)):
        if n in arm_at:
            lines.append("A")
        if n in bw_at:
            lines.append("C 1 %d %d %d 3 64" % (bw_at[n], 0x1800, cases.PLATEAU))
        vals = []
        for a in range(4):
            vals += [int(i_part[n, a]), int(q_part[n, a])]
        lines.append("S %d " % int(rng.integers(10, 13)) + " ".join(str(v) for v in vals))
    return lines, truths


def judge_packets(parsed, truths):
    ins, _, events, _, _ = parsed
    got = ru.rtl_events(ins, events, unwrap=True)
    dets = [e for e in got if e[0] == "DET"]
    detected = acquired = 0
    residual, outside = [], 0
    for t in truths:
        hit = [e for e in dets if t["start"] <= e[1] < t["p0"] + 320]
        detected += bool(hit)
        if not hit:
            print("INFO missed packet at sample %d: %s MHz, %+.0f Hz, %s" % (
                t["start"], "40" if t["bw40"] else "20", t["cfo"], "flat" if t.get("taps") == 1 else "3 taps"))
        tims = [e for e in got if e[0] == "TIM" and abs(e[2][0] - t["p0"]) <= 3]
        fines = [e for e in got if e[0] == "FINE" and tims and e[1] == tims[0][2][0] + 255]
        if tims and fines:
            acquired += 1
            total = (tims[0][2][1] + fines[0][2][0]) * ru.FS / ru.NCO_TURN
            residual.append(total - t["cfo"])
    for e in dets:
        if not any(t["start"] <= e[1] < t["p0"] + 320 for t in truths):
            outside += 1
    return detected, acquired, residual, outside


def packets(build, name, n_packets, snr_db, batches, received=True):
    per = max(1, n_packets // batches)
    jobs = [(100 * snr_db + 10 * received + b, per) for b in range(batches)]
    total = per * batches
    print("== %s: %d packets at %d dB %s SNR (on the long training, per receive antenna), CFO uniform in "
          "+/-295 kHz, flat and 3-tap Rayleigh, 20 and 40 MHz"
          % (name, total, snr_db, "received" if received else "mean"), flush=True)
    built = [packet_batch(seed, count, snr_db, received) for seed, count in jobs]
    with ThreadPoolExecutor(PARALLEL) as pool:
        runs = list(pool.map(lambda jb: run_sim(build, "%s%d" % (name, jb[0]), jb[1][0]), enumerate(built)))
    detected = acquired = outside = 0
    residual = []
    for (run_name, parsed, err), (_, truths) in zip(runs, built):
        if parsed is None:
            check(False, "%s: simulation %s failed %s" % (name, run_name, err))
            return None
        d, a, r, o = judge_packets(parsed, truths)
        detected += d
        acquired += a
        residual += r
        outside += o
    return total, detected, acquired, residual, outside


def detection(build, n_packets, batches):
    res = packets(build, "detect3db", n_packets, 3, batches)
    if res is None:
        return
    total, detected, acquired, _, outside = res
    rate = detected / total
    check(rate >= DET_LIMIT, "detect3db: detection %d of %d = %.2f%% (limit 99%%), 95%% lower bound %.2f%%"
          % (detected, total, 100 * rate, 100 * binomial_lower(detected, total)))
    print("INFO detect3db: acquired (p0 within 3 samples and fine CFO) %d of %d = %.2f%%, "
          "%d detections outside any packet" % (acquired, total, 100 * acquired / total, outside))

    # repeat at a mean SNR of 3 dB, where fades of the flat channel lower the received SNR
    res = packets(build, "fading3db", n_packets // 2, 3, batches, received=False)
    if res is None:
        return
    total, detected, acquired, _, _ = res
    print("INFO fading3db: detection %d of %d = %.2f%% at a mean SNR of 3 dB over Rayleigh fading, "
          "acquired %d, not judged against the 99%% target, which is read at the received SNR"
          % (detected, total, 100 * detected / total, acquired))


def residual_cfo(build, n_packets, batches):
    res = packets(build, "cfo15db", n_packets, 15, batches)
    if res is None:
        return
    total, detected, acquired, residual, _ = res
    rms = math.sqrt(sum(r * r for r in residual) / max(1, len(residual)))
    worst = max((abs(r) for r in residual), default=0.0)
    check(acquired == total, "cfo15db: %d of %d packets acquired" % (acquired, total))
    check(rms <= CFO_LIMIT, "cfo15db: residual CFO after fine estimation %.0f Hz rms, worst %.0f Hz, over %d "
          "packets (limit %.0f Hz rms, 1%% of the tone spacing)" % (rms, worst, len(residual), CFO_LIMIT))


def false_alarms(build, n_symbols, batches):
    per_level = n_symbols // len(NOISE_LEVELS)
    per_run = max(1, per_level // batches)
    print("== noise only: %d symbols of 160 samples at %s LSB rms per component, recommended settings"
          % (per_run * batches * len(NOISE_LEVELS), ", ".join("%g" % v for v in NOISE_LEVELS)), flush=True)

    # run the noise batches in parallel
    jobs = []
    for level in NOISE_LEVELS:
        for b in range(batches):
            lines = ["C 1 1 %d %d 3 64" % (0x1800, cases.PLATEAU), "Q 2",
                     "N %d %g %d 10 12" % (per_run * SYMBOL, level, 1000 * int(level) + b)]
            jobs.append(("noise%g_%d" % (level, b), lines, level))
    with ThreadPoolExecutor(PARALLEL) as pool:
        runs = list(pool.map(lambda j: run_sim(build, j[0], j[1]), jobs))

    # count the detections
    count, symbols = 0, 0
    for (run_name, parsed, err), job in zip(runs, jobs):
        if parsed is None:
            check(False, "noise: simulation %s failed %s" % (run_name, err))
            return
        dets = [e for e in parsed[2] if e[0] == "DET"]
        done = [e[2][0] for e in parsed[2] if e[0] == "NOISE"]
        if done != [per_run * SYMBOL]:
            check(False, "noise: run %s did not complete its %d sets" % (run_name, per_run * SYMBOL))
            return
        count += len(dets)
        symbols += per_run
        if dets:
            print("INFO noise: %d detection(s) in %s at %s" % (len(dets), run_name, [e[1] for e in dets]))

    # check the rate and its upper bound against the limit
    rate = count / symbols
    upper = poisson_upper(count, symbols)
    check(rate <= FA_LIMIT, "noise: %d false alarm(s) in %d noise-only symbols = %.2f per 10,000 symbols "
          "(limit 1 per 10,000), 95%% upper bound %.2f per 10,000" % (count, symbols, rate * 1e4, upper * 1e4))
    if upper > FA_LIMIT:
        print("INFO noise: %d symbols cannot show the limit at 95%% confidence; %d symbols without a false "
              "alarm would (make test-unit-sync-stats)" % (symbols, math.ceil(-math.log(0.05) / FA_LIMIT)))


def main():
    parser = argparse.ArgumentParser(description="Detection, residual CFO and false alarms of tb_sync")
    parser.add_argument("build", help="folder with the tb_sync binary")
    parser.add_argument("--packets", type=int, default=1000)
    parser.add_argument("--cfo-packets", type=int, default=400)
    parser.add_argument("--noise-symbols", type=int, default=31500)
    parser.add_argument("--batches", type=int, default=10)
    parser.add_argument("--jobs", type=int, default=PARALLEL, help="parallel runs")
    args = parser.parse_args()
    globals()["PARALLEL"] = args.jobs
    if args.packets:
        detection(args.build, args.packets, args.batches)
    if args.cfo_packets:
        residual_cfo(args.build, args.cfo_packets, args.batches)
    if args.noise_symbols:
        false_alarms(args.build, args.noise_symbols, args.batches)
    print("== %d failure(s)" % len(ru.failures))
    for f in ru.failures:
        print("FAILED: " + f)
    print("RESULT " + ("FAIL" if ru.failures else "PASS"))
    sys.exit(1 if ru.failures else 0)


if __name__ == "__main__":
    main()
