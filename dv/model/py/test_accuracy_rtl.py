#!/usr/bin/env python3
# Ouidah-RX use case 2 on the RTL

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

import numpy as np

import oui_cmodel
import oui_float

SNR_GAP_MAX_DB = 0.5
ERR_LINE = re.compile(r"accuracy: data symbol (\d+) ERR_ENERGY ((?:\d+ ?){4})$", re.MULTILINE)
VERDICT = re.compile(r"^TEST \S+ SEED \d+: (PASS|FAIL.*)$", re.MULTILINE)


def packet_set(nss, packets):
    """The packets of test_float.py for one stream count, CFO in whole hertz."""
    rng = np.random.default_rng(7 + 100 * (nss - 1))
    out = []
    for seed in range(1, packets + 1):
        cfo = float(rng.uniform(-100e3, 100e3))
        out.append({"seed": seed + 1000 * (nss - 1), "index": seed, "bw40": seed % 2,
                    "gi_short": (seed // 2) % 2, "mod": seed % 4, "smooth": (seed // 4) % 2,
                    "nss": nss, "cfo": int(round(cfo))})
    return out


def run_tb(tb, logs, pkt, symbols, timeout):
    """One packet through the testbench, returning the verdict and the energies read."""
    # run the accuracy test on the packet
    name = "nss%d_seed%d" % (pkt["nss"], pkt["seed"])
    log_path = os.path.join(logs, name + ".log")
    command = [tb, "+verilator+rand+reset+2", "+verilator+seed+%d" % pkt["seed"],
               "+test=accuracy", "+seed=%d" % pkt["seed"], "+nss=%d" % pkt["nss"],
               "+bw=%d" % (40 if pkt["bw40"] else 20), "+gi_short=%d" % pkt["gi_short"],
               "+mod=%d" % pkt["mod"], "+smooth=%d" % pkt["smooth"], "+cfo=%d" % pkt["cfo"],
               "+len=%d" % symbols]
    with open(log_path, "w", encoding="utf-8") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        try:
            code = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=timeout, check=False).returncode
        except subprocess.TimeoutExpired:
            code = None

    # read the verdict and the energies from the log
    with open(log_path, encoding="utf-8", errors="replace") as log:
        text = log.read()
    verdict = VERDICT.findall(text)
    if code is None:
        status = "time-out after %d s" % timeout
    elif not verdict:
        status = "no verdict, exit code %d" % code
    elif verdict[-1] != "PASS" or code != 0:
        status = verdict[-1]
    else:
        status = "PASS"
    energy = {}
    for sym, values in ERR_LINE.findall(text):
        energy[int(sym)] = [int(v) for v in values.split()]
    return status, energy, log_path


def model_packet(lib, pkt, snr_db, symbols):
    """The same packet through the C model and the float model."""
    scn = oui_cmodel.new_scenario(lib)
    scn.seed = pkt["seed"]
    scn.cfg.smooth = pkt["smooth"]
    scn.n_pkts = 1
    cfg = scn.pkt[0]
    lib.oui_pkt_default(oui_cmodel.C.byref(cfg))
    cfg.bw40 = pkt["bw40"]
    cfg.gi_short = pkt["gi_short"]
    cfg.nss = pkt["nss"]
    cfg.mod = pkt["mod"]
    cfg.len = symbols
    cfg.snr_db = snr_db
    cfg.cfo_hz = float(pkt["cfo"])
    cfg.sfo_ppm = 0.0
    cfg.profile = oui_cmodel.CHAN_RAYLEIGH
    cfg.chan_seed = 1000 + pkt["seed"]
    cfg.data_seed = 2000 + pkt["seed"]

    model = oui_cmodel.Model(lib, scn)
    try:
        samples = model.samples()
        truth = model.truth(0, pkt["nss"], symbols)
        errors = model.records("USER0")
        tones = model.records("USER1")
    finally:
        model.close()

    # sum the model error energy per data symbol and the scaled constellation energy
    nss = pkt["nss"]
    err = {}
    for _, _, v in errors:
        if not v[1]:
            err[v[2]] = list(v[3:7])
    gain = np.zeros(nss)
    n_data = len(oui_float.Plan(pkt["bw40"]).data)
    fixed_est = np.full((symbols, n_data, nss), np.nan, dtype=complex)
    for _, _, v in tones:
        if not v[1]:
            gain[v[4]] += float(v[7]) ** 2 / 256.0
            if v[7] > 0:
                fixed_est[v[2], v[3], v[4]] = (v[5] + 1j * v[6]) / v[7]
    bits = truth["bits"].reshape(symbols, nss, n_data, -1).transpose(0, 2, 1, 3)
    sent = oui_float.map_bits(bits, pkt["mod"])

    start = max(0, truth["stf"] - 200)
    receiver = oui_float.Receiver(bool(pkt["bw40"]), bool(pkt["gi_short"]),
                                  det_thr=scn.cfg.det_thr / 65536.0,
                                  plateau=max(scn.cfg.plateau_len, 1),
                                  loop_gain=scn.cfg.loop_gain, smooth=bool(pkt["smooth"]))
    out = receiver.run(samples[start:])

    # compare unbiased estimates with the sent points, as make accuracy does for the C model
    power = np.sum(np.abs(sent) ** 2, axis=(0, 1))
    sent_gap = (10 * np.log10(power / np.sum(np.abs(out["est"] - sent) ** 2, axis=(0, 1)))
                - 10 * np.log10(power / np.sum(np.abs(fixed_est - sent) ** 2, axis=(0, 1))))
    return err, gain, out, sent_gap


def float_snr(out, modu, nss):
    """Per-stream SNR of the float detector output against its own decisions, gain weighted."""
    est = out["est"]
    sinr = out["sinr"]
    weight = sinr if nss == 1 else sinr ** 2 / (sinr + 1.0)
    decided = oui_float.slice_points(est, modu)
    error = np.sum(weight * np.abs(est - decided) ** 2, axis=(0, 1))
    return 10 * np.log10(np.sum(weight, axis=(0, 1)) / error)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lib", default=None)
    parser.add_argument("--tb", default="build/tb-default/oui_tb")
    parser.add_argument("--logs", default="build/accuracy-rtl")
    parser.add_argument("--packets", type=int, default=200)
    parser.add_argument("--snr", type=float, default=30.0)
    parser.add_argument("--symbols", type=int, default=6)
    parser.add_argument("--nss", default="1,2,3,4")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()

    began = time.time()
    lib = oui_cmodel.load(args.lib)
    os.makedirs(args.logs, exist_ok=True)
    if not os.access(args.tb, os.X_OK):
        print("FAIL: no testbench at %s" % args.tb)
        print("0 passed, 1 failed")
        return 1

    passed = failed = 0
    worst_packet = None
    worst_mean = None
    over_total = 0
    for nss in [int(v) for v in args.nss.split(",")]:
        print("== %d packets of %d stream%s at %.0f dB through the RTL"
              % (args.packets, nss, "s" if nss > 1 else "", args.snr), flush=True)
        pkts = packet_set(nss, args.packets)
        snr_rtl, snr_float = [], []
        over = over_sent = 0
        nss_worst_packet = 0.0
        nss_worst_mean = 0.0
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            runs = [pool.submit(run_tb, args.tb, args.logs, p, args.symbols, args.timeout)
                    for p in pkts]

            # run the float model here while the testbenches run in their own processes
            for pkt, run in zip(pkts, runs):
                name = "seed %d bw40=%d gi_short=%d nss=%d mod=%d smooth=%d cfo=%+d Hz" % (
                    pkt["seed"], pkt["bw40"], pkt["gi_short"], nss, pkt["mod"], pkt["smooth"],
                    pkt["cfo"])
                try:
                    err, gain, out, sent_gap = model_packet(lib, pkt, args.snr, args.symbols)
                    snr_f = float_snr(out, pkt["mod"], nss)
                except RuntimeError as exc:
                    run.result()
                    print("%s: FAIL model %s" % (name, exc), flush=True)
                    failed += 1
                    continue
                status, energy, log_path = run.result()
                problems = []
                if status != "PASS":
                    problems.append("testbench %s (%s)" % (status, log_path))
                if sorted(energy) != list(range(args.symbols)):
                    problems.append("error energy read after %d of %d data symbols"
                                    % (len(energy), args.symbols))
                elif any(energy[j] != err.get(j) for j in energy):
                    problems.append("ERR_ENERGY differs from the C model of the same stream")
                if problems:
                    print("%s: FAIL %s" % (name, ", ".join(problems)), flush=True)
                    failed += 1
                    continue

                total = np.array([sum(energy[j][s] for j in energy) for s in range(nss)],
                                 dtype=float)
                snr_x = 10 * np.log10(gain / np.maximum(total, 1e-30))
                gap = snr_f - snr_x
                snr_rtl.append(snr_x)
                snr_float.append(snr_f)
                over += int(np.sum(np.abs(gap) > SNR_GAP_MAX_DB))
                over_sent += int(np.sum(~(np.abs(sent_gap) <= SNR_GAP_MAX_DB)))
                nss_worst_packet = max(nss_worst_packet, float(np.max(np.abs(gap))))
                for s in range(nss):
                    if worst_packet is None or abs(gap[s]) > abs(worst_packet[0]):
                        worst_packet = (float(gap[s]), nss, s, pkt["seed"])
                passed += 1
                print("%s: SNR RTL %s dB float %s dB gap %s dB ok"
                      % (name, " ".join("%.2f" % v for v in snr_x),
                         " ".join("%.2f" % v for v in snr_f), " ".join("%+.2f" % v for v in gap)),
                      flush=True)

        # check the mean over the packets per stream against the bound of use case 2
        over_total += over
        for s in range(nss):
            if not snr_rtl:
                print("nss=%d stream %d: no packet measured FAIL" % (nss, s))
                failed += 1
                worst_mean = (float("nan"), nss, s)
                continue
            rtl_mean = float(np.mean([v[s] for v in snr_rtl]))
            float_mean = float(np.mean([v[s] for v in snr_float]))
            gap = float_mean - rtl_mean
            ok = abs(gap) <= SNR_GAP_MAX_DB
            print("nss=%d stream %d mean post-detection SNR over %d packets RTL %.2f dB float "
                  "%.2f dB, gap %+.2f dB (bound %.1f) %s"
                  % (nss, s, len(snr_rtl), rtl_mean, float_mean, gap, SNR_GAP_MAX_DB,
                     "ok" if ok else "FAIL"))
            passed += ok
            failed += not ok
            nss_worst_mean = max(nss_worst_mean, abs(gap))
            if worst_mean is None or (np.isfinite(worst_mean[0]) and abs(gap) > abs(worst_mean[0])):
                worst_mean = (gap, nss, s)
        print("nss=%d: worst mean gap %.2f dB, worst per-packet gap %.2f dB, %d of %d "
              "packet-streams differ by more than %.1f dB in one packet"
              % (nss, nss_worst_mean, nss_worst_packet, over, nss * len(snr_rtl),
                 SNR_GAP_MAX_DB), flush=True)
        print("nss=%d: against the sent points as make accuracy measures, %d of %d packet-streams "
              "of the C model differ by more than %.1f dB" % (nss, over_sent, nss * len(snr_rtl),
                                                              SNR_GAP_MAX_DB), flush=True)

    if worst_mean is not None:
        print("worst mean gap %+.2f dB (nss=%d stream %d), limit %.1f dB"
              % (worst_mean[0], worst_mean[1], worst_mean[2], SNR_GAP_MAX_DB))
    if worst_packet is not None:
        print("worst per-packet gap %+.2f dB (nss=%d stream %d seed %d), %d packet-streams "
              "over %.1f dB" % (worst_packet[0], worst_packet[1], worst_packet[2],
                               worst_packet[3], over_total, SNR_GAP_MAX_DB))
    print("wall time %.0f s with %d testbench processes" % (time.time() - began, args.jobs))
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
