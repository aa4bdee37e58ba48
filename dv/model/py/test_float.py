#!/usr/bin/env python3
# Ouidah-RX fixed-point against floating-point comparison

import argparse
import sys

import numpy as np

import oui_cmodel
import oui_float

SIGN_AGREE_MIN = 0.999
SNR_GAP_MAX_DB = 0.5


def run_packet(lib, seed, bw40, gi_short, nss, modu, snr_db, cfo_hz, profile, n_sym, smooth):
    """One packet through the C model and the float model on the same stream."""
    # set up one packet
    scn = oui_cmodel.new_scenario(lib)
    scn.seed = seed
    scn.cfg.smooth = smooth
    scn.n_pkts = 1
    pkt = scn.pkt[0]
    lib.oui_pkt_default(oui_cmodel.C.byref(pkt))
    pkt.bw40 = bw40
    pkt.gi_short = gi_short
    pkt.nss = nss
    pkt.mod = modu
    pkt.len = n_sym
    pkt.snr_db = snr_db
    pkt.cfo_hz = cfo_hz
    pkt.sfo_ppm = 0.0
    pkt.profile = profile
    pkt.chan_seed = 1000 + seed
    pkt.data_seed = 2000 + seed

    # run the C model
    model = oui_cmodel.Model(lib, scn)
    try:
        samples = model.samples()
        truth = model.truth(0, nss, n_sym)
        beats = [oui_cmodel.unpack_beat(d, u) for d, u, _ in model.beats()]
        tones = model.records("USER1")
    finally:
        model.close()

    # sort the fixed-point LLRs by symbol, tone and stream
    plan = oui_float.Plan(bw40)
    bits = oui_float.BITS_PER_TONE[modu]
    n_data = len(plan.data)
    fixed = np.zeros((n_sym, n_data, nss, bits))
    fixed_hdr = np.zeros(2 * n_data)
    seen = np.zeros((n_sym, n_data, nss), dtype=bool)
    tone_index = {int(k): d for d, k in enumerate(plan.data)}
    for b in beats:
        d = tone_index[b["tone"]]
        if b["hdr"]:
            fixed_hdr[b["sym"] * n_data + d] = b["llr"][0]
        else:
            fixed[b["sym"], d, b["stream"]] = b["llr"][:bits]
            seen[b["sym"], d, b["stream"]] = True

    # collect the equalized fixed-point symbols of the data tones
    fixed_est = np.full((n_sym, n_data, nss), np.nan, dtype=complex)
    for _, _, v in tones:
        tag, hdr, idx, d, stream, v_re, v_im, r = v
        if not hdr and r > 0:
            fixed_est[idx, d, stream] = (v_re + 1j * v_im) / r

    # run the float model on the same stream
    start = max(0, truth["stf"] - 200)
    receiver = oui_float.Receiver(bw40, gi_short, det_thr=scn.cfg.det_thr / 65536.0,
                                  plateau=max(scn.cfg.plateau_len, 1),
                                  loop_gain=scn.cfg.loop_gain, smooth=bool(smooth))
    out = receiver.run(samples[start:])
    return {"fixed": fixed, "fixed_hdr": fixed_hdr, "seen": seen, "float": out,
            "bits": truth["bits"].reshape(n_sym, nss, n_data, bits).transpose(0, 2, 1, 3),
            "fixed_est": fixed_est, "p0_err": out["p0"] + start - truth["p0"]}


def check_transmitter(lib):
    """Compare the C transmitter with the float one on the same payload bits."""
    lib.oui_tx_build.argtypes = [oui_cmodel.C.c_void_p, oui_cmodel.C.c_void_p]
    lib.oui_tx_build.restype = oui_cmodel.C.c_int
    lib.oui_tx_free.argtypes = [oui_cmodel.C.c_void_p]
    passed = failed = 0
    for bw40, gi_short, nss, modu in ((1, 1, 4, 3), (0, 0, 2, 2), (1, 0, 3, 1), (0, 1, 1, 0)):
        # build the packet in C
        pkt = oui_cmodel.PktCfg()
        lib.oui_pkt_default(oui_cmodel.C.byref(pkt))
        pkt.bw40, pkt.gi_short, pkt.nss, pkt.mod, pkt.len = bw40, gi_short, nss, modu, 3
        pkt.data_seed = 11 + nss
        tx = oui_cmodel.STRUCTS["oui_tx_t"]()
        if lib.oui_tx_build(oui_cmodel.C.byref(tx), oui_cmodel.C.byref(pkt)) != 0:
            print("transmitter %d/%d/%d/%d: FAIL oui_tx_build" % (bw40, gi_short, nss, modu))
            failed += 1
            continue

        # send the same bits through the float transmitter
        n_data = len(oui_float.Plan(bw40).data)
        m = oui_float.BITS_PER_TONE[modu]
        count = pkt.len * nss * tx.n_bits
        bits = np.ctypeslib.as_array(tx.bits, shape=(count,)).astype(np.int64)
        bits = bits.reshape(pkt.len, nss, n_data, m)
        signal, truth = oui_float.transmit(bw40, gi_short, nss, modu, pkt.len, None, bits=bits)

        # compare the signals and the header
        c_signal = np.zeros((nss, tx.n_smp), dtype=complex)
        for a in range(nss):
            raw = np.ctypeslib.as_array(oui_cmodel.C.cast(tx.x[a], oui_cmodel.C.POINTER(
                oui_cmodel.C.c_double)), shape=(2 * tx.n_smp,))
            c_signal[a] = raw[0::2] + 1j * raw[1::2]
        info = tx.hdr_info
        lib.oui_tx_free(oui_cmodel.C.byref(tx))
        same_len = c_signal.shape == signal.shape
        diff = float(np.max(np.abs(c_signal - signal))) if same_len else float("inf")
        ok = same_len and diff < 1e-9 and info == truth["info"]
        passed += ok
        failed += not ok
        print("transmitter bw40=%d gi_short=%d nss=%d mod=%d: max difference %.2e, header %08x %s"
              % (bw40, gi_short, nss, modu, diff, info, "ok" if ok else "FAIL"))
    return passed, failed


def run_streams(lib, nss, args):
    """Packets of one stream count. Returns passed, failed and the mean gap per stream."""
    passed = failed = agree = total = 0
    snr_fixed, snr_float, snr_float_all = [], [], []
    rng = np.random.default_rng(7 + 100 * (nss - 1))
    for seed in range(1, args.packets + 1):
        bw40 = seed % 2
        gi_short = (seed // 2) % 2
        modu = seed % 4
        smooth = (seed // 4) % 2
        cfo = float(rng.uniform(-100e3, 100e3))
        name = "seed %d bw40=%d gi_short=%d nss=%d mod=%d smooth=%d cfo=%+.0f Hz" % (
            seed, bw40, gi_short, nss, modu, smooth, cfo)
        try:
            res = run_packet(lib, seed + 1000 * (nss - 1), bw40, gi_short, nss, modu, args.snr,
                             cfo, oui_cmodel.CHAN_RAYLEIGH, args.symbols, smooth)
        except RuntimeError as err:
            print("%s: FAIL %s" % (name, err))
            failed += 1
            continue

        # Compare LLR signs, counting a zero fixed-point LLR as a disagreement.
        flt = res["float"]["llr"]
        fixed = res["fixed"]
        same = np.sign(fixed) == np.sign(flt)
        hdr_same = np.sign(res["fixed_hdr"]) == np.sign(res["float"]["hdr_llr"])

        # Leave out a float LLR under one nat (one LSB at the default scale) with SIC, because
        # the fixed point rounds it to 0 or 1 LSB and a near-tie decision may differ above it.
        counted = np.ones(same.shape, dtype=bool) if nss == 1 else np.abs(flt) >= 1.0
        n = int(counted.sum()) + hdr_same.size
        a = int(same[counted].sum() + hdr_same.sum())
        complete = bool(res["seen"].all()) and not np.isnan(res["fixed_est"]).any()

        # measure the post-detection SNR per stream of both models against the sent points
        sent = oui_float.map_bits(res["bits"], modu)
        power = np.sum(np.abs(sent) ** 2, axis=(0, 1))
        snr_f = 10 * np.log10(power / np.sum(np.abs(res["float"]["est"] - sent) ** 2, axis=(0, 1)))
        est_fixed = res["fixed_est"]
        snr_x = 10 * np.log10(power / np.sum(np.abs(est_fixed - sent) ** 2, axis=(0, 1)))

        # Fail a packet that the fixed-point model lost and keep it out of the totals.
        snr_float_all.append(snr_f)
        if complete:
            agree += a
            total += n
            snr_float.append(snr_f)
            snr_fixed.append(snr_x)

        # Apply the sign bound to the total over the packets only with several streams, because
        # a SIC decision that differs near a boundary spreads to the layers below it.
        ok = complete and (nss > 1 or a / n >= SIGN_AGREE_MIN)
        passed += ok
        failed += not ok
        print("%s: p0 %+d, signs %d/%d agree, SNR fixed %s dB float %s dB %s"
              % (name, res["p0_err"], a, n, " ".join("%.2f" % v for v in snr_x),
                 " ".join("%.2f" % v for v in snr_f), "ok" if ok else "FAIL"))

    # check the overall bounds
    ratio = agree / total if total else 0.0
    ok = total > 0 and ratio >= SIGN_AGREE_MIN
    print("nss=%d sign agreement %.5f over %d bits of %d complete packets (bound %.3f) %s"
          % (nss, ratio, total, len(snr_fixed), SIGN_AGREE_MIN, "ok" if ok else "FAIL"))
    passed += ok
    failed += not ok

    # compare the per-stream mean SNR of both models
    gaps = []
    for stream in range(nss):
        if snr_float_all:
            print("nss=%d stream %d mean float post-detection SNR over %d packets %.2f dB"
                  % (nss, stream, len(snr_float_all),
                     np.mean([v[stream] for v in snr_float_all])))
        fixed_mean = np.mean([v[stream] for v in snr_fixed]) if snr_fixed else float("nan")
        float_mean = np.mean([v[stream] for v in snr_float]) if snr_float else float("nan")
        gap = float(float_mean - fixed_mean)
        ok = bool(np.isfinite(gap) and abs(gap) <= SNR_GAP_MAX_DB)
        print("nss=%d stream %d mean post-detection SNR fixed %.2f dB float %.2f dB, gap %.2f dB "
              "(bound %.1f) %s" % (nss, stream, fixed_mean, float_mean, gap, SNR_GAP_MAX_DB,
                                   "ok" if ok else "FAIL"))
        gaps.append(gap)
        passed += ok
        failed += not ok
    return passed, failed, gaps


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lib", default=None)
    parser.add_argument("--packets", type=int, default=16)
    parser.add_argument("--snr", type=float, default=30.0)
    parser.add_argument("--symbols", type=int, default=6)
    parser.add_argument("--nss", default="1", help="stream counts, for example 1,2,3,4")
    args = parser.parse_args()

    # check the transmitter, then every stream count
    lib = oui_cmodel.load(args.lib)
    passed, failed = check_transmitter(lib)
    worst = None
    for nss in [int(v) for v in args.nss.split(",")]:
        print("== %d packets of %d stream%s at %.0f dB" % (args.packets, nss,
                                                          "s" if nss > 1 else "", args.snr))
        p, f, gaps = run_streams(lib, nss, args)
        passed += p
        failed += f
        for stream, gap in enumerate(gaps):
            bad = not np.isfinite(gap)
            if worst is None or bad or (np.isfinite(worst[0]) and abs(gap) > abs(worst[0])):
                worst = (gap, nss, stream)

    # report the figure of use case 2
    if worst is None:
        print("worst per-stream gap: none measured FAIL")
        failed += 1
    else:
        print("worst per-stream gap %.2f dB (nss=%d stream %d), limit %.1f dB %s"
              % (worst[0], worst[1], worst[2], SNR_GAP_MAX_DB,
                 "ok" if np.isfinite(worst[0]) and abs(worst[0]) <= SNR_GAP_MAX_DB else "FAIL"))
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
