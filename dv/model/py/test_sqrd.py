#!/usr/bin/env python3
# Ouidah-RX sorted QR against double precision

import argparse
import sys

import numpy as np

import oui_cmodel

# Entries carry two fraction bits through up to three rounded updates, so a remainder column
# is exact to about one H-word LSB, which a unit-norm q turns into 1/r_kk.
Q_TOL = 2.0 ** -10
Q_TOL_ABS_LSB = 2.0
R_TOL_LSB = 2.0
R_TOL_REL = 2.0 ** -10
TIE_GAP = 0.01


def float_sqrd(h, sigma):
    """MMSE sorted QR of [H; sigma I] with the smallest-norm pivot, H shaped (4, nss)."""
    n = h.shape[1]
    q = np.vstack([h, sigma * np.eye(n)]).astype(complex)
    r = np.zeros((n, n), dtype=complex)
    order = list(range(n))
    norms = np.sum(np.abs(q) ** 2, axis=0)
    tie = False
    for i in range(n):
        rest = sorted(norms[i:])
        if len(rest) > 1 and rest[1] - rest[0] < TIE_GAP * rest[0]:
            tie = True
        k = i + int(np.argmin(norms[i:]))
        for arr in (q, r):
            arr[:, [i, k]] = arr[:, [k, i]]
        norms[[i, k]] = norms[[k, i]]
        order[i], order[k] = order[k], order[i]
        r[i, i] = np.linalg.norm(q[:, i])
        q[:, i] /= r[i, i]
        for col in range(i + 1, n):
            r[i, col] = np.vdot(q[:, i], q[:, col])
            q[:, col] -= r[i, col] * q[:, i]
            norms[col] -= abs(r[i, col]) ** 2
    return q[:4], r, order, tie


def check_packet(lib, seed, nss, bw40, smooth):
    # run one packet through the C model
    scn = oui_cmodel.new_scenario(lib)
    scn.seed = seed
    scn.n_pkts = 1
    scn.cfg.smooth = smooth
    pkt = scn.pkt[0]
    lib.oui_pkt_default(oui_cmodel.C.byref(pkt))
    pkt.bw40, pkt.nss, pkt.mod, pkt.len, pkt.snr_db = bw40, nss, 2, 2, 30.0
    pkt.profile = oui_cmodel.CHAN_RAYLEIGH
    pkt.chan_seed, pkt.data_seed = 300 + seed, 400 + seed
    model = oui_cmodel.Model(lib, scn)
    try:
        hread = model.records("USER2")
        qr = model.records("QR")
        sigma = model.records("SIGMA2")
        passes = model.records("H_PASS")
        max_streams = scn.max_streams
    finally:
        model.close()

    # take the noise variance of the data pass
    data = [p[2] for p in passes if p[2][4] == 1]
    if not data or not sigma:
        return 0, 0, 0, "no data pass"
    bank, expo = data[0][3], data[0][5]
    sigma2, sigma2_expo, floor = sigma[0][2][:3]
    shift = sigma2_expo - expo
    x = max(sigma2 & 0xFFFFFFFF, 16 * floor, 1)
    sigma_f = np.sqrt(x / 16.0) * 2.0 ** shift

    # compare every tone's QR word with the float sorted QR, skipping near ties
    words = {v[1]: v for _, _, v in qr if v[0] == bank}
    h_words = {v[1]: v for _, _, v in hread if v[0] == bank and v[2] == 1}
    n_off = max_streams * (max_streams - 1) // 2
    tones = compared = bad = 0
    first_bad = ""
    for u, hv in sorted(h_words.items()):
        tones += 1
        vals = np.array(hv[3:], dtype=float).reshape(max_streams, 4, 2)
        h = (vals[:nss, :, 0] + 1j * vals[:nss, :, 1]).T
        q_f, r_f, order_f, tie = float_sqrd(h, sigma_f)
        w = words[u][2:]
        q = np.array(w[:8 * max_streams], dtype=float).reshape(max_streams, 4, 2)
        pos = 8 * max_streams
        r_diag = np.array(w[pos:pos + max_streams], dtype=float)
        pos += max_streams
        r_off = np.array(w[pos:pos + 2 * n_off], dtype=float).reshape(n_off, 2)
        pos += 2 * n_off
        order = list(w[pos:pos + max_streams])
        if tie:
            continue
        compared += 1
        errors = []
        if order[:nss] != order_f:
            errors.append("order %s, float %s" % (order[:nss], order_f))
        else:
            for k in range(nss):
                qk = (q[k, :, 0] + 1j * q[k, :, 1]) / 2 ** 14
                if np.max(np.abs(qk - q_f[:, k])) > Q_TOL + Q_TOL_ABS_LSB / r_f[k, k].real:
                    errors.append("q layer %d off by %.2e" % (k, np.max(np.abs(qk - q_f[:, k]))))
                if abs(r_diag[k] - r_f[k, k].real) > R_TOL_LSB + R_TOL_REL * r_f[k, k].real:
                    errors.append("r_diag %d %d, float %.2f" % (k, r_diag[k], r_f[k, k].real))
                for j in range(k + 1, nss):
                    idx = k * (2 * max_streams - k - 1) // 2 + j - k - 1
                    ro = r_off[idx, 0] + 1j * r_off[idx, 1]
                    if abs(ro - r_f[k, j]) > R_TOL_LSB + R_TOL_REL * abs(r_f[k, k]):
                        errors.append("r_off (%d,%d) %s, float %s" % (k, j, ro, r_f[k, j]))
        if errors:
            bad += 1
            first_bad = first_bad or "tone u=%d: %s" % (u, "; ".join(errors))
    return tones, compared, bad, first_bad


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lib", default=None)
    parser.add_argument("--packets", type=int, default=3)
    args = parser.parse_args()
    lib = oui_cmodel.load(args.lib)
    passed = failed = 0
    for nss in (2, 3, 4):
        for seed in range(1, args.packets + 1):
            bw40 = seed % 2
            smooth = (seed // 2) % 2
            tones, compared, bad, first = check_packet(lib, seed, nss, bw40, smooth)
            ok = compared > 0 and bad == 0
            passed += ok
            failed += not ok
            detail = (" " + first) if first else ""
            print("nss=%d seed %d bw40=%d smooth=%d: %d tones, %d compared (near ties skipped), "
                  "%d outside the bounds %s%s" % (nss, seed, bw40, smooth, tones, compared, bad,
                                                   "ok" if ok else "FAIL", detail))
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
