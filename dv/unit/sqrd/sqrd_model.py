#!/usr/bin/env python3
"""Sorted QR stimulus and expected words."""

import random
import sys

import numpy as np


def seed_value(i):
    lo, hi = 1, 65536
    while hi - lo > 1:
        mid = (lo + hi) // 2
        if (2 * mid - 1) ** 2 * (2 * i + 1) <= 1 << 37:
            lo = mid
        else:
            hi = mid
    return lo


SEED = {i: seed_value(i) for i in range(16, 64)}


def rs(x, d):
    return x if d == 0 else (x + (1 << (d - 1))) >> d


def sat(x, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, x))


def rsqrt(x):
    j = (x.bit_length() - 1) >> 1
    m = x << (14 - 2 * j) if 2 * j <= 14 else x >> (2 * j - 14)
    y = SEED[m >> 10]
    for _ in range(2):
        t = (y * y + (1 << 14)) >> 15
        v = max(3 * (1 << 14) - ((m * t + (1 << 14)) >> 15), 0)
        y = min(65535, (y * v + (1 << 14)) >> 15)
    return y, j, m


def noise_terms(sigma2, floor):
    x = max(sigma2, 16 * floor, 1)
    y, j, m = rsqrt(x)
    sigma = min((1 << 20) - 1, (m * y + (1 << (26 - j))) >> (27 - j))
    w = y * y
    if w >= 1 << 29:
        inv_m, inv_e = min(65535, (w + (1 << 13)) >> 14), 12 + 2 * j
    else:
        inv_m, inv_e = min(65535, (w + (1 << 12)) >> 13), 13 + 2 * j
    return x, sigma, inv_m, inv_e


def mgs(h, nss, ms, sigma, x, inv_m, d):
    """h[s][a] complex integers; returns the layers of doc/sqrd.rst, Sorted QR."""
    # align sigma and the floor with the H exponent
    if d >= 2:
        sigma_v = min((1 << 19) - 1, sigma << (d - 2))
    else:
        sigma_v = rs(sigma, 2 - d)
    floor_v = min((1 << 44) - 1, x << (2 * d)) if d >= 0 else rs(x, -2 * d)

    # build the augmented matrix and its column norms
    rows = [[(0, 0)] * ms for _ in range(8)]
    for s in range(nss):
        for a in range(4):
            rows[a][s] = (4 * h[s][a][0], 4 * h[s][a][1])
        rows[4 + s][s] = (sigma_v, 0)
    norm = [sum(rows[r][s][0] ** 2 + rows[r][s][1] ** 2 for r in range(8)) for s in range(ms)]
    done = [s >= nss for s in range(ms)]
    layers = []
    rvs = []
    qfull = np.zeros((8, nss), complex)
    for k in range(nss):
        # pick the weakest column and correlate it with the rest
        p = min((s for s in range(ms) if not done[s]), key=lambda s: (norm[s], s))
        acc = []
        for s in range(ms):
            re = sum(rows[r][p][0] * rows[r][s][0] + rows[r][p][1] * rows[r][s][1] for r in range(8))
            im = sum(rows[r][p][0] * rows[r][s][1] - rows[r][p][1] * rows[r][s][0] for r in range(8))
            acc.append((re, im))

        # take r, its gain and the SNR from the reciprocal square root
        y, j, m = rsqrt(max(acc[p][0], floor_v, 1))
        r_diag = max(1, min((1 << 18) - 1, (m * y + (1 << (30 - j))) >> (31 - j)))
        snr = min(65535, (r_diag * inv_m + (1 << 16)) >> 17)
        r_gain = max(0, r_diag - rs(rs(floor_v, j) * y, 17))

        # project the remaining columns onto the pivot
        rv = [(0, 0)] * ms
        for s in range(ms):
            if not done[s] and s != p:
                c = (rs(acc[s][0], j), rs(acc[s][1], j))
                rv[s] = (sat(rs(c[0] * y, 15), 23), sat(rs(c[1] * y, 15), 23))
                norm[s] = max(0, norm[s] - rv[s][0] ** 2 - rv[s][1] ** 2)

        # form q and deflate the remaining columns
        done[p] = True
        q = []
        for r in range(8):
            g = (sat(rs(2 * rows[r][p][0] * y, j), 18), sat(rs(2 * rows[r][p][1] * y, j), 18))
            qfull[r, k] = complex(*g) / 65536.0
            if r < 4:
                q.append((sat(rs(g[0], 2), 16), sat(rs(g[1], 2), 16)))
            new = []
            for s in range(ms):
                if done[s]:
                    new.append((0, 0))
                    continue
                pre = rv[s][0] * g[0] - rv[s][1] * g[1]
                pim = rv[s][0] * g[1] + rv[s][1] * g[0]
                new.append((sat(rows[r][s][0] - rs(pre, 16), 20), sat(rows[r][s][1] - rs(pim, 16), 20)))
            rows[r] = new
        r_col = [(sat(rs(rvs[l][p][0], 2), 18), sat(rs(rvs[l][p][1], 2), 18)) for l in range(k)]
        layers.append(dict(q=q, r_diag=r_diag, r_gain=r_gain, snr=snr, order=p, r_col=r_col))
        rvs.append(rv)

    # leave the unused layers empty
    for k in range(nss, ms):
        layers.append(dict(q=[(0, 0)] * 4, r_diag=0, r_gain=0, snr=0, order=k, r_col=[]))
    return layers, sigma_v, qfull


def check_float(h, nss, layers, sigma_v):
    """Compare with a double-precision decomposition in the same column order."""
    order = [layers[k]["order"] for k in range(nss)]
    a = np.zeros((8, nss), complex)
    for k, s in enumerate(order):
        for r in range(4):
            a[r, k] = complex(*h[s][r])
        a[4 + s, k] = sigma_v / 4.0
    q, r = np.linalg.qr(a)
    sign = np.sign(np.diag(r).real)
    q, r = q * sign, (r.T * sign).T
    # The reciprocal square root is good to about 2^-14, and that error scales with the column
    # norms, so the bounds are relative to the largest column.
    scale = max(np.linalg.norm(a, axis=0))
    worst = 0.0
    # A layer much weaker than the strongest column is dominated by rounding, so its q and the
    # entries it feeds are only checked on well-conditioned tones.
    weak = min(r[k, k].real for k in range(nss)) < 2 ** -6 * scale
    for k in range(nss):
        rd = layers[k]["r_diag"]
        err = abs(rd - r[k, k].real)
        worst = max(worst, err / scale)
        if err > 2 + 2 ** -9 * scale:
            raise SystemExit(f"sqrd_model: r_diag[{k}] {rd} against {r[k, k].real:.2f}")
        if weak:
            continue
        for a_i in range(4):
            got = complex(*layers[k]["q"][a_i]) / 16384.0
            if abs(got - q[a_i, k]) > 2 ** -13 + 2 ** -9 * scale / r[k, k].real:
                raise SystemExit(f"sqrd_model: q[{k}][{a_i}] {got} against {q[a_i, k]}")
        for l in range(k):
            got = complex(*layers[k]["r_col"][l])
            if abs(got - r[l, k]) > 2 + 2 ** -9 * scale:
                raise SystemExit(f"sqrd_model: r({l},{k}) {got} against {r[l, k]}")
    return worst, weak, scale / min(r[k, k].real for k in range(nss))


def main():
    """Usage: sqrd_model.py SEED OUTPUT [MAX_STREAMS BW40_EN]"""
    seed = int(sys.argv[1])
    ms = int(sys.argv[3]) if len(sys.argv) > 3 else 4
    bw40 = int(sys.argv[4]) if len(sys.argv) > 4 else 1
    rng = random.Random(seed)
    used = 114 if bw40 else 56
    nss = rng.randint(2, ms)
    sigma2 = rng.choice([rng.randint(1, 1 << 12), rng.randint(1 << 12, 1 << 24)])
    floor = rng.choice([0, 16, rng.randint(0, 4000)])
    sexpo = rng.randint(4, 9)
    hexpo = rng.randint(4, 9)
    smooth = rng.randint(0, 1)
    x, sigma, inv_m, inv_e = noise_terms(sigma2, floor)
    d = sexpo - hexpo
    snr_shift = inv_e - 17 + 2 * d
    print(f"sqrd_model: seed {seed} nss {nss} sigma2 {sigma2} floor {floor} exponents {sexpo}/{hexpo}")
    out = [f"C {sigma2} {floor} {sexpo} {hexpo} {nss - 1} {bw40} {smooth} {snr_shift}"]
    worst = 0.0
    weak_tones = 0
    worst_ortho = 0.0
    for u in range(used):
        kind = rng.random()
        level = rng.choice([8, 11, 13, 14])
        h = [[(sat(int(rng.gauss(0, 1) * (1 << level)), 16), sat(int(rng.gauss(0, 1) * (1 << level)), 16))
              for _ in range(4)] for _ in range(ms)]
        if kind < 0.1 and nss > 1:
            h[1] = [tuple(v) for v in h[0]]
        elif kind < 0.15:
            h[0] = [(0, 0)] * 4
        elif kind < 0.2:
            h = [[(-32768, 32767)] * 4 for _ in range(ms)]
        layers, sigma_v, qfull = mgs(h, nss, ms, sigma, x, inv_m, d)
        tone_worst, weak, cond = check_float(h, nss, layers, sigma_v)
        # Bound the orthogonality error by 2^-9 times the spread of the layers, because Q of the
        # augmented matrix, including its sigma rows, loses orthogonality in proportion to it.
        ortho = np.max(np.abs(qfull.conj().T @ qfull - np.eye(nss)))
        if not weak:
            worst_ortho = max(worst_ortho, ortho / cond)
            if ortho > 2 ** -9 * cond:
                raise SystemExit(f"sqrd_model: tone {u} |Q^H Q - I| = {ortho:.2e}")
        if sorted(lay["order"] for lay in layers) != list(range(ms)):
            raise SystemExit(f"sqrd_model: tone {u} order is not a permutation")
        worst = max(worst, tone_worst)
        weak_tones += weak
        out.append("H %d %s" % (u, " ".join(f"{v[0]} {v[1]}" for col in h for v in col)))
        r_off = []
        for i in range(ms):
            for j in range(i + 1, ms):
                r_off.append(layers[j]["r_col"][i] if j < nss else (0, 0))
        fields = [v for lay in layers for qv in lay["q"] for v in qv]
        fields += [lay["r_diag"] for lay in layers]
        fields += [lay["r_gain"] for lay in layers]
        fields += [v for pair in r_off for v in pair]
        fields += [lay["order"] for lay in layers]
        fields += [lay["snr"] for lay in layers]
        out.append("Q %d %s" % (u, " ".join(str(v) for v in fields)))
    with open(sys.argv[2], "w") as handle:
        handle.write("\n".join(out) + "\n")
    print(f"sqrd_model: {used} tones written ({weak_tones} nearly rank deficient), worst r_diag "
          f"error against double {worst:.2e} of the largest column norm, worst |Q^H Q - I| "
          f"{worst_ortho:.2e} of the layer spread")


if __name__ == "__main__":
    main()
